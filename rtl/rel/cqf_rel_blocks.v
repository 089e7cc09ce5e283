// Block reads of the walked fragments of both lanes in request order, and the frees of each context.
module cqf_rel_blocks (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] req_valid,
    output wire [ 1:0] req_pop,
    input  wire [81:0] req_data,
    input  wire        walk_tag_valid,
    input  wire [ 5:0] walk_tag,
    input  wire        dec_drop_valid,
    input  wire [ 5:0] dec_drop_seq,
    input  wire [63:0] dec_drop_set,      // the same drop, one-hot by walk tag
    input  wire        dec_drop_park,     // the symbol is parked, so its context stays
    input  wire        sym_start_valid,   // the symbol's first beat leaves
    input  wire [ 5:0] sym_start_seq,
    input  wire [ 3:0] blk_release,       // block words each lane dropped this cycle
    output wire        rd_blk_req_valid,
    input  wire        rd_blk_req_ready,
    output wire [12:0] rd_blk_req_addr,
    input  wire        rd_blk_valid,
    output wire        rd_blk_ready,
    input  wire [12:0] rd_blk_next,
    output wire [ 5:0] blk_seq,
    output wire        rd_free_valid,
    input  wire        rd_free_ready,
    output wire [ 9:0] rd_free_ctx,
    input  wire        skip_free_push,
    output wire        skip_free_ready,
    input  wire [ 9:0] skip_free_ctx,
    input  wire        park_free_valid,   // a parked release gives up its context
    output wire        park_free_ready,
    input  wire [ 9:0] park_free_ctx,
    input  wire        read_open,         // a release of this context was sealed
    input  wire [ 9:0] read_open_ctx,
    input  wire [ 9:0] read_probe_ctx,
    output wire        read_probe_held
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BLOCK REQUESTS
  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_ISSUE = 2'd1;
  localparam [1:0] GEN_FREE = 2'd2;
  localparam integer FLIGHT_DEPTH = 8;

  reg [1:0] gen_state_q[0:REL_LANES-1];
  reg [12:0] gen_addr_q[0:REL_LANES-1];
  reg [REL_LANES-1:0] gen_have_addr_q;
  reg [REL_BLK_COUNT_W-1:0] gen_left_q[0:REL_LANES-1];
  reg [2:0] reserved_q[0:REL_LANES-1];  // block words requested and not yet dropped
  reg [REL_SEQ_W-1:0] gen_seq_q[0:REL_LANES-1];
  reg [9:0] gen_ctx_q[0:REL_LANES-1];
  reg [REL_LANES-1:0] gen_end_q;
  reg [REL_LANES-1:0] gen_skip_q;
  reg [REL_LANES-1:0] gen_masked_q;  // drop mask bit of the chain's walk tag
  wire [3:0] flight_count;
  wire flight_valid;
  wire [REL_FL_W-1:0] flight_data;
  wire flight_pop;
  wire blk_take;
  wire flight_room = (flight_count < FLIGHT_DEPTH[3:0]);

  // The rest of a dropped symbol is not read. A chain waiting for a link is left only
  // once the link is back, so no late link can land on the next chain.
  // A request already presented is held until taken, and the lane that presented
  // it keeps the port.
  reg [REL_NUM_SEQ-1:0] drop_mask_q;
  wire [REL_NUM_SEQ-1:0] walk_clear = {{(REL_NUM_SEQ - 1) {1'b0}}, walk_tag_valid} << walk_tag;
  reg req_held_q;
  reg held_lane_q;
  reg turn_q;  // lane that goes first when both can act
  wire [REL_LANES-1:0] gen_drop;
  wire [REL_LANES-1:0] abandon;
  wire [REL_LANES-1:0] want_issue;
  wire [REL_LANES-1:0] want_free;
  wire [REL_LANES-1:0] link_take;
  wire [REL_LANES-1:0] req_frag;
  wire [REL_SEQ_W-1:0] req_seq[0:REL_LANES-1];

  genvar g;
  generate
    for (g = 0; g < REL_LANES; g = g + 1) begin : g_req
      assign req_frag[g] = req_data[g*REL_REQ_W+REL_REQ_FRAG];
      assign req_seq[g] = req_data[g*REL_REQ_W+REL_REQ_SEQ_LO+:REL_SEQ_W];
      assign gen_drop[g] = gen_masked_q[g] && !(req_held_q && (held_lane_q == g));
      assign abandon[g] = (gen_state_q[g] == GEN_ISSUE) && gen_have_addr_q[g] && gen_drop[g];
      assign want_issue[g] = (gen_state_q[g] == GEN_ISSUE) && gen_have_addr_q[g] && !gen_drop[g]
                          && (reserved_q[g] < REL_BLKQ_DEPTH[2:0]) && flight_room;
      assign want_free[g] = (gen_state_q[g] == GEN_FREE) && flight_room;
    end
  endgenerate

  // One lane acts per cycle, because the requests in flight take one entry a cycle.
  wire [REL_LANES-1:0] want = want_issue | want_free;
  wire lane = req_held_q ? held_lane_q : (want[turn_q] ? turn_q : !turn_q);
  wire issue_ok = want_issue[lane];
  wire issue = issue_ok && rd_blk_req_ready;
  wire issue_final = issue && (gen_left_q[lane] == {{(REL_BLK_COUNT_W - 1) {1'b0}}, 1'b1});
  wire free_push = want_free[lane];
  wire lane_moves = issue || free_push;

  assign req_pop[0] = (abandon[0] && !gen_end_q[0])
                    || (!lane && ((issue_final && !gen_end_q[0]) || free_push));
  assign req_pop[1] = (abandon[1] && !gen_end_q[1])
                    || (lane && ((issue_final && !gen_end_q[1]) || free_push));

  // A request stays at the head of its queue until its chain is done with it, so its
  // fields are taken when the chain loads it, and the mask bit of its tag is kept
  // beside them.
  // The lane's drop of block words comes late, so the reserved count is formed
  // with the issue first.
  wire [2:0] reserved_issued[0:REL_LANES-1];
  assign reserved_issued[0] = reserved_q[0] + {2'd0, issue && !lane};
  assign reserved_issued[1] = reserved_q[1] + {2'd0, issue && lane};

  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_end_q    <= {REL_LANES{1'b0}};
      gen_skip_q   <= {REL_LANES{1'b0}};
      gen_masked_q <= {REL_LANES{1'b0}};
    end else begin
      for (l = 0; l < REL_LANES; l = l + 1) begin
        if ((gen_state_q[l] == GEN_IDLE) && req_valid[l]) begin
          gen_end_q[l]  <= req_data[l*REL_REQ_W+REL_REQ_END];
          gen_skip_q[l] <= req_data[l*REL_REQ_W+REL_REQ_SKIP];
        end
        gen_masked_q[l] <= rel_mask_next(
            drop_mask_q,
            walk_tag_valid,
            walk_tag,
            dec_drop_valid,
            dec_drop_seq,
            (gen_state_q[l] == GEN_IDLE) ? req_seq[l] : gen_seq_q[l]
        );
      end
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < REL_LANES; l = l + 1) begin
      if ((gen_state_q[l] == GEN_IDLE) && req_valid[l]) begin
        gen_seq_q[l] <= req_seq[l];
        gen_ctx_q[l] <= req_data[l*REL_REQ_W+REL_REQ_CTX_LO+:10];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_mask_q <= {REL_NUM_SEQ{1'b0}};
      req_held_q  <= 1'b0;
      held_lane_q <= 1'b0;
      turn_q      <= 1'b0;
    end else begin
      req_held_q  <= rd_blk_req_valid && !rd_blk_req_ready;
      held_lane_q <= lane;
      if (lane_moves) begin
        turn_q <= !lane;
      end
      drop_mask_q <= (drop_mask_q & ~walk_clear) | dec_drop_set;
    end
  end
  assign rd_blk_req_valid = issue_ok;
  assign rd_blk_req_addr  = gen_addr_q[lane];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_have_addr_q <= {REL_LANES{1'b0}};
      for (l = 0; l < REL_LANES; l = l + 1) begin
        gen_state_q[l] <= GEN_IDLE;
        gen_left_q[l]  <= {REL_BLK_COUNT_W{1'b0}};
        gen_addr_q[l]  <= 13'd0;
        reserved_q[l]  <= 3'd0;
      end
    end else begin
      for (l = 0; l < REL_LANES; l = l + 1) begin
        case (blk_release[2*l+:2])
          2'd0: reserved_q[l] <= reserved_issued[l];
          2'd1: reserved_q[l] <= reserved_issued[l] - 3'd1;
          default: reserved_q[l] <= reserved_issued[l] - 3'd2;
        endcase
        case (gen_state_q[l])
          GEN_IDLE: begin
            if (req_valid[l]) begin
              gen_addr_q[l]      <= req_data[l*REL_REQ_W+REL_REQ_BLOCK_LO+:13];
              gen_left_q[l]      <= req_data[l*REL_REQ_W+REL_REQ_COUNT_LO+:REL_BLK_COUNT_W];
              gen_have_addr_q[l] <= req_frag[l];
              gen_state_q[l]     <= req_frag[l] ? GEN_ISSUE : GEN_FREE;
            end
          end
          GEN_ISSUE: begin
            if (abandon[l]) begin
              gen_have_addr_q[l] <= 1'b0;
              gen_state_q[l]     <= gen_end_q[l] ? GEN_FREE : GEN_IDLE;
            end else if (issue && (lane == l[0])) begin
              gen_left_q[l]      <= gen_left_q[l] - 1'b1;
              gen_have_addr_q[l] <= 1'b0;
              if (issue_final) begin
                gen_state_q[l] <= gen_end_q[l] ? GEN_FREE : GEN_IDLE;
              end
            end
            if (link_take[l]) begin
              gen_addr_q[l]      <= rd_blk_next;
              gen_have_addr_q[l] <= 1'b1;
            end
          end
          default: begin
            if (free_push && (lane == l[0])) begin
              gen_state_q[l] <= GEN_IDLE;
            end
          end
        endcase
      end
    end
  end

  // IN FLIGHT
  wire                flight_push = lane_moves;
  wire [REL_FL_W-1:0] flight_in = {
    gen_skip_q[lane], gen_seq_q[lane], gen_ctx_q[lane], free_push, !issue_final
  };
  wire                flight_is_free = flight_data[REL_FL_FREE];
  wire                flight_skip = flight_data[REL_FL_SKIP];
  wire                free_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                flight_in_ready;  // flight_room gates every push
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (REL_FL_W),
      .DEPTH (FLIGHT_DEPTH),
      .ADDR_W(3)
  ) u_flight (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (flight_push),
      .fifo_in_ready (flight_in_ready),
      .fifo_in_data  (flight_in),
      .fifo_out_valid(flight_valid),
      .fifo_out_ready(flight_pop),
      .fifo_out_data (flight_data),
      .fifo_count    (flight_count)
  );

  // The lane of a returned word is bit 0 of its walk tag.
  assign rd_blk_ready = flight_valid && !flight_is_free;
  assign blk_take     = rd_blk_valid && rd_blk_ready;
  assign blk_seq      = flight_data[REL_FL_SEQ_LO+:REL_SEQ_W];
  assign link_take[0] = blk_take && flight_data[REL_FL_LINK] && !blk_seq[0];
  assign link_take[1] = blk_take && flight_data[REL_FL_LINK] && blk_seq[0];
  assign flight_pop   = blk_take || (flight_valid && flight_is_free && (free_ready || !flight_skip));

  // FREES AFTER THE PORT
  // A walked symbol can be parked at the port long after its last read, and it is
  // loaded again from its context, so the free of a walk waits here, by walk tag, until
  // the symbol starts or is dropped, and is cancelled when it is parked. A tag comes
  // back only after 32 more walks of its lane, by when its symbol has left the port.
  reg  [REL_NUM_SEQ-1:0] began_q;  // by walk tag, the first beat has left
  reg  [REL_NUM_SEQ-1:0] park_mask_q;
  reg  [REL_NUM_SEQ-1:0] wait_q;  // the last read is back and the free waits
  reg  [  CQF_CTX_W-1:0] wait_ctx_q                                      [0:REL_NUM_SEQ-1];
  reg  [REL_NUM_SEQ-1:0] wait_done;
  reg                    done_any;
  reg  [  REL_SEQ_W-1:0] done_seq;
  wire                   flight_wait = flight_valid && flight_is_free && !flight_skip;
  wire                   flight_free = flight_valid && flight_is_free && flight_skip;
  wire                   done_push = done_any && !flight_free;
  integer                w;

  always @(*) begin
    done_any = 1'b0;
    done_seq = {REL_SEQ_W{1'b0}};
    for (w = REL_NUM_SEQ - 1; w >= 0; w = w - 1) begin
      wait_done[w] = wait_q[w] && (began_q[w] || drop_mask_q[w]) && !park_mask_q[w];
      if (wait_done[w]) begin
        done_any = 1'b1;
        done_seq = w[REL_SEQ_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      began_q     <= {REL_NUM_SEQ{1'b0}};
      park_mask_q <= {REL_NUM_SEQ{1'b0}};
      wait_q      <= {REL_NUM_SEQ{1'b0}};
    end else begin
      if (walk_tag_valid) begin
        began_q[walk_tag]     <= 1'b0;
        park_mask_q[walk_tag] <= 1'b0;
      end
      if (sym_start_valid) begin
        began_q[sym_start_seq] <= 1'b1;
      end
      if (dec_drop_park) begin
        park_mask_q <= (park_mask_q & ~walk_clear) | dec_drop_set;
      end
      wait_q <= wait_q & ~park_mask_q;
      if (done_push && free_ready) begin
        wait_q[done_seq] <= 1'b0;
      end
      if (flight_wait) begin
        wait_q[flight_data[REL_FL_SEQ_LO+:REL_SEQ_W]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (flight_wait) begin
      wait_ctx_q[flight_data[REL_FL_SEQ_LO+:REL_SEQ_W]] <= flight_data[REL_FL_CTX_LO+:10];
    end
  end

  // FREES
  // Frees come from the walks, from the walker for a symbol it skipped, from the loader
  // for a skipped job, and for a parked release that is void or dropped.
  wire       walk_free_valid;
  wire [9:0] walk_free_ctx;
  wire       walk_free_pop;
  wire       skip_free_valid;
  wire [9:0] skip_free_out;
  wire       skip_free_pop;
  reg        free_hold_q;  // a presented free keeps its source until taken
  reg        free_src_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] free_count;
  wire [1:0] skip_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (CQF_CTX_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (flight_free || done_push),
      .fifo_in_ready (free_ready),
      .fifo_in_data  (flight_free ? flight_data[REL_FL_CTX_LO+:10] : wait_ctx_q[done_seq]),
      .fifo_out_valid(walk_free_valid),
      .fifo_out_ready(walk_free_pop),
      .fifo_out_data (walk_free_ctx),
      .fifo_count    (free_count)
  );

  // The loader's push is a state of its own, so a parked release's free takes the
  // cycles between.
  wire skip_in_ready;
  assign skip_free_ready = skip_in_ready;
  assign park_free_ready = skip_in_ready && !skip_free_push;

  cqf_fifo #(
      .WIDTH (CQF_CTX_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_skip_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (skip_free_push || park_free_valid),
      .fifo_in_ready (skip_in_ready),
      .fifo_in_data  (skip_free_push ? skip_free_ctx : park_free_ctx),
      .fifo_out_valid(skip_free_valid),
      .fifo_out_ready(skip_free_pop),
      .fifo_out_data (skip_free_out),
      .fifo_count    (skip_free_count)
  );

  wire free_src = free_hold_q ? free_src_q : !walk_free_valid;
  assign rd_free_valid = free_src ? skip_free_valid : walk_free_valid;
  assign rd_free_ctx   = free_src ? skip_free_out : walk_free_ctx;
  assign walk_free_pop = !free_src && rd_free_ready;
  assign skip_free_pop = free_src && rd_free_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_hold_q <= 1'b0;
      free_src_q  <= 1'b0;
    end else begin
      free_hold_q <= rd_free_valid && !rd_free_ready;
      free_src_q  <= free_src;
    end
  end

  // CONTEXTS STILL READ
  // A context sealed for a release is held from its seal until its own free leaves,
  // which follows its last read and the symbol's start. The loader neither seals nor
  // frees a skipped symbol of a held context, because that free would overtake the reads.
  // No other free names a held context, so every free taken clears the bit.
  reg [CQF_NUM_CTX-1:0] held_q;
  wire free_taken = rd_free_valid && rd_free_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {CQF_NUM_CTX{1'b0}};
    end else begin
      if (free_taken) begin
        held_q[rd_free_ctx] <= 1'b0;
      end
      if (read_open) begin
        held_q[read_open_ctx] <= 1'b1;
      end
    end
  end

  assign read_probe_held = held_q[read_probe_ctx] && !(free_taken && (rd_free_ctx == read_probe_ctx));

endmodule
