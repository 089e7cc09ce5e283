// Flush of disabled streams, one pass over each stream's contexts and one credit per write.
module cqf_buf_flush #(
    parameter integer VOIDS = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] fl_stream_en,
    input  wire [63:0] fl_rel_busy,      // the release unit still has a symbol to seal
    input  wire        fl_seal_valid,
    input  wire [ 5:0] fl_seal_stream,
    input  wire [31:0] fl_time_lo,
    // pass operations through the command queue
    output wire        fl_req_valid,
    input  wire        fl_req_ready,
    output wire [ 9:0] fl_req_ctx,
    input  wire        fl_op_valid,
    input  wire        fl_op_open,
    input  wire        fl_op_held,
    input  wire        fl_op_left,       // a free context that kept new data of its held symbol
    input  wire        fl_op_void,       // and left a credit to void, whose counts follow
    input  wire [ 6:0] fl_op_descs,
    input  wire [12:0] fl_op_blocks,
    input  wire        fl_freed,
    input  wire [ 9:0] fl_freed_ctx,
    output wire        fl_freed_passed,  // the pass of its stream has gone by the freed context
    // credits to admission
    output wire        fl_credit_valid,
    input  wire        fl_credit_ready,
    output wire [56:0] fl_credit_data,
    output wire        fl_busy,
    // voided seal credits
    input  wire        fl_void_hold,     // a void notice is on its way to the table
    input  wire        fl_void_add,
    input  wire        fl_own_done,      // the void of a pass operation is done
    input  wire        fl_own_hit,
    input  wire [ 5:0] fl_void_stream,
    input  wire [ 9:0] fl_void_descs,
    input  wire [12:0] fl_void_blocks,
    output wire        fl_void_full
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_buf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = CQF_NUM_STREAM;

  // DISABLE EVENTS
  // One APB write disables the streams of at most one entry, so an event is the
  // entry, its numerology mask and the due cycle of its credit.
  reg  [NS-1:0] en_q;
  wire [NS-1:0] fall = en_q & ~fl_stream_en;
  reg  [   3:0] fall_entry;
  integer n;

  always @(*) begin
    fall_entry = 4'd0;
    for (n = CQF_NUM_EAXC - 1; n >= 0; n = n - 1) begin
      if (|fall[4*n+:4]) begin
        fall_entry = n[3:0];
      end
    end
  end

  wire [ 2:0] fall_mask = fall[{fall_entry, 2'b00}+:3];

  // DUE TIMES
  // A credit is never due before the one queued ahead of it, because the admission
  // only looks at the head. The previous due time is dropped once it is far in the
  // past, where the modular compare would turn. A fall is held for a cycle while the
  // compare with the previous due time is registered, so the due time of the event is
  // picked from registers. Falls come at least three cycles apart, one APB write each.
  reg  [31:0] due_base_q;  // write cycle plus the credit delay
  reg  [31:0] last_due_q;
  reg         last_valid_q;
  reg         last_past_q;
  reg         fall_q;
  reg  [ 3:0] fall_entry_q;
  reg  [ 2:0] fall_mask_q;
  reg  [31:0] fall_base_q;
  reg         keep_last_q;
  wire [31:0] due_ahead = last_due_q - due_base_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the high bits are used
  wire [31:0] due_lag = fl_time_lo - last_due_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        keep_last = last_valid_q && !due_ahead[31] && (due_ahead != 32'd0);
  wire [31:0] fall_due = keep_last_q ? last_due_q : fall_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_base_q   <= 32'd0;
      last_due_q   <= 32'd0;
      last_valid_q <= 1'b0;
      last_past_q  <= 1'b0;
      fall_q       <= 1'b0;
      keep_last_q  <= 1'b0;
    end else begin
      due_base_q  <= fl_time_lo + BUF_FLUSH_CREDIT_CYC;
      last_past_q <= !(|fall) && !fall_q && !due_lag[31] && (due_lag[30:16] != 15'd0);
      fall_q      <= |fall;
      keep_last_q <= keep_last;
      if (fall_q) begin
        last_due_q   <= fall_due;
        last_valid_q <= 1'b1;
      end else if (last_past_q) begin
        last_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (|fall) begin
      fall_entry_q <= fall_entry;
      fall_mask_q  <= fall_mask;
      fall_base_q  <= due_base_q;
    end
  end

  wire                evq_valid;
  wire [BUF_EV_W-1:0] evq_data;
  wire                evq_pop;
  wire                evq_out_valid;
  wire                evq_out_ready;
  wire [BUF_EV_W-1:0] evq_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire                evq_in_ready;
  wire [BUF_EVQ_AW:0] evq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= {NS{1'b0}};
    end else begin
      en_q <= fl_stream_en;
    end
  end

  // The event is registered before the queue, because the due time's compare and
  // mux do not fit in front of the queue's write decode. Every stream falls at most
  // once per busy period, so the queue cannot overflow.
  reg                ev_push_q;
  reg [BUF_EV_W-1:0] ev_in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_push_q <= 1'b0;
    end else begin
      ev_push_q <= fall_q;
    end
  end

  always @(posedge clk) begin
    if (fall_q) begin
      ev_in_q <= {fall_due, fall_entry_q, fall_mask_q};
    end
  end

  cqf_fifo #(
      .WIDTH (BUF_EV_W),
      .DEPTH (BUF_EVQ_DEPTH),
      .ADDR_W(BUF_EVQ_AW)
  ) u_evq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ev_push_q),
      .fifo_in_ready (evq_in_ready),
      .fifo_in_data  (ev_in_q),
      .fifo_out_valid(evq_out_valid),
      .fifo_out_ready(evq_out_ready),
      .fifo_out_data (evq_out_data),
      .fifo_count    (evq_count)
  );

  // The head event is held in a skid register, so the pass and its requests to the
  // command queue start from flops and not from the queue's read mux.
  cqf_skid #(
      .WIDTH(BUF_EV_W)
  ) u_ev_head (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (evq_out_valid),
      .skid_in_ready (evq_out_ready),
      .skid_in_data  (evq_out_data),
      .skid_out_valid(evq_valid),
      .skid_out_ready(evq_pop),
      .skid_out_data (evq_data)
  );

  // PASSES
  // A stream is passed over once the release unit has sealed every symbol it keeps,
  // so the pass never frees a context that is still to be sealed. Each context is one
  // request that the command queue takes in a cycle with no other request, and only
  // one is out at a time, so a pass never holds up an open or end for more than one
  // engine operation. The request is offered from registers, because it is written
  // into the command queue in the cycle it is taken.
  reg [2:0] done_mask_q;  // numerologies of the head event already passed
  reg op_wait_q;  // a pass operation is in the command queue or the engine
  reg [3:0] sym_q;  // next context of the stream
  reg [12:0] acc_blocks_q;
  reg [11:0] acc_descs_q;
  reg credit_wait_q;

  wire [31:0] ev_due = evq_data[BUF_EV_DUE_LO+:32];
  wire [3:0] ev_entry = evq_data[BUF_EV_ENTRY_LO+:4];
  wire [2:0] ev_mask = evq_data[BUF_EV_MASK_LO+:3];
  wire [2:0] todo = ev_mask & ~done_mask_q;
  wire [1:0] todo_mu = todo[0] ? 2'd0 : (todo[1] ? 2'd1 : 2'd2);
  wire [5:0] todo_stream = {ev_entry, todo_mu};
  wire rel_hold = fl_rel_busy[todo_stream] || (fl_seal_valid && (fl_seal_stream == todo_stream)) ||
      fl_void_hold;

  reg clear_q;  // the release unit has nothing left to seal for the stream

  reg req_q;
  reg [9:0] req_ctx_q;
  reg own_wait_q;  // a pass operation's void is under way
  wire offer = evq_valid && !req_q && !op_wait_q && !own_wait_q && !credit_wait_q &&
      (todo != 3'd0) && clear_q;

  assign fl_req_valid = req_q;
  assign fl_req_ctx   = req_ctx_q;

  wire req_take = fl_req_valid && fl_req_ready;
  wire pass_end = fl_op_valid && (sym_q == 4'hF);
  reg op_add_q;
  wire ev_passed = evq_valid && !req_q && !op_wait_q && !op_add_q && !own_wait_q &&
      !credit_wait_q && (todo == 3'd0);
  // Voided counts can hold blocks without a descriptor, because a void leaves one
  // descriptor in its seal credit.
  wire credit_some = (acc_descs_q != 12'd0) || (acc_blocks_q != 13'd0);
  wire credit_push = credit_wait_q && fl_credit_ready;

  assign evq_pop = (ev_passed && !credit_some) || credit_push;
  assign fl_credit_valid = credit_wait_q;
  assign fl_credit_data = {acc_descs_q, acc_blocks_q, ev_due};

  // VOIDED SEAL CREDITS
  // The counts of sealed symbols that the release unit dropped unreleased wait here,
  // one entry per stream, and join the credit of the stream's pass at its first
  // request. The pass starts only when no notice is on its way, so the lookup of the
  // head stream can be registered.
  localparam integer NV = CQF_VOID_SLOTS;

  wire void_take;
  wire [12:0] void_blocks;
  wire [11:0] void_descs;

  generate
    if (VOIDS != 0) begin : g_void
      reg [NV-1:0] valid_q;
      reg [6*NV-1:0] stream_q;
      reg [13*NV-1:0] blocks_q;
      reg [12*NV-1:0] descs_q;
      reg look_hit_q;
      reg [NV-1:0] look_sel_q;
      reg [12:0] look_blocks_q;
      reg [11:0] look_descs_q;

      // entry of a new notice
      reg [NV-1:0] add_match;
      reg [NV-1:0] add_free;
      reg [NV-1:0] add_sel;
      integer v;

      always @(*) begin
        add_free = {NV{1'b0}};
        for (v = 0; v < NV; v = v + 1) begin
          add_match[v] = valid_q[v] && (stream_q[6*v+:6] == fl_void_stream);
        end
        for (v = NV - 1; v >= 0; v = v - 1) begin
          if (!valid_q[v]) begin
            add_free = {{(NV - 1) {1'b0}}, 1'b1} << v;
          end
        end
        add_sel = (|add_match) ? add_match : add_free;
      end

      // lookup of the head stream
      reg [NV-1:0] look_match;
      reg [12:0] look_blocks;
      reg [11:0] look_descs;

      always @(*) begin
        look_blocks = 13'd0;
        look_descs  = 12'd0;
        for (v = 0; v < NV; v = v + 1) begin
          look_match[v] = valid_q[v] && (stream_q[6*v+:6] == todo_stream);
          if (look_match[v]) begin
            look_blocks = look_blocks | blocks_q[13*v+:13];
            look_descs  = look_descs | descs_q[12*v+:12];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q    <= {NV{1'b0}};
          look_hit_q <= 1'b0;
        end else begin
          look_hit_q <= |look_match;
          for (v = 0; v < NV; v = v + 1) begin
            if (fl_void_add && add_sel[v]) begin
              valid_q[v] <= 1'b1;
            end else if (void_take && look_sel_q[v]) begin
              valid_q[v] <= 1'b0;
            end
          end
        end
      end

      always @(posedge clk) begin
        look_sel_q    <= look_match;
        look_blocks_q <= look_blocks;
        look_descs_q  <= look_descs;
        for (v = 0; v < NV; v = v + 1) begin
          if (fl_void_add && add_sel[v]) begin
            stream_q[6*v+:6]  <= fl_void_stream;
            blocks_q[13*v+:13] <= add_match[v] ? blocks_q[13*v+:13] + fl_void_blocks :
                fl_void_blocks;
            descs_q[12*v+:12] <= add_match[v] ? descs_q[12*v+:12] + {2'd0, fl_void_descs} :
                {2'd0, fl_void_descs};
          end
        end
      end

      assign void_take    = offer && (sym_q == 4'd0) && look_hit_q;
      assign void_blocks  = look_blocks_q;
      assign void_descs   = look_descs_q;
      assign fl_void_full = &valid_q;
    end else begin : g_no_void
      /* verilator lint_off UNUSEDSIGNAL */  // this buffer takes no voids
      wire [29:0] void_unused = {fl_void_add, fl_void_stream, fl_void_descs, fl_void_blocks};
      /* verilator lint_on UNUSEDSIGNAL */
      assign void_take    = 1'b0;
      assign void_blocks  = 13'd0;
      assign void_descs   = 12'd0;
      assign fl_void_full = 1'b1;
    end
  endgenerate

  // A stream that has fallen never holds the release unit again, so the check can be
  // registered, and it starts over whenever the head stream changes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else if (pass_end || evq_pop) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= evq_valid && (todo != 3'd0) && !rel_hold;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else if (req_take) begin
      req_q <= 1'b0;
    end else if (offer) begin
      req_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (offer) begin
      req_ctx_q <= {todo_stream, sym_q};
    end
  end

  // The counts of a pass operation are added a cycle later, because they come from the
  // record behind the context RAM's bank select. The next operation's offer can then
  // meet them with the void table's counts.
  reg [ 6:0] op_descs_q;
  reg [12:0] op_blocks_q;

  wire own_add = fl_own_done && fl_own_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_add_q   <= 1'b0;
      own_wait_q <= 1'b0;
    end else begin
      op_add_q <= fl_op_valid && (fl_op_open || fl_op_held || fl_op_left);
      if (fl_op_valid && fl_op_void) begin
        own_wait_q <= 1'b1;
      end else if (fl_own_done) begin
        own_wait_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    op_descs_q  <= fl_op_descs;
    op_blocks_q <= fl_op_blocks;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_mask_q   <= 3'd0;
      op_wait_q     <= 1'b0;
      sym_q         <= 4'd0;
      acc_blocks_q  <= 13'd0;
      acc_descs_q   <= 12'd0;
      credit_wait_q <= 1'b0;
    end else begin
      if (req_take) begin
        op_wait_q <= 1'b1;
      end else if (fl_op_valid) begin
        op_wait_q <= 1'b0;
        sym_q     <= sym_q + 4'd1;
      end
      if (pass_end) begin
        done_mask_q[todo_mu] <= 1'b1;
      end
      if (op_add_q || void_take || own_add) begin
        acc_blocks_q <= acc_blocks_q + (op_add_q ? op_blocks_q : 13'd0) +
            (void_take ? void_blocks : 13'd0) + (own_add ? fl_void_blocks : 13'd0);
        acc_descs_q <= acc_descs_q + (op_add_q ? {5'd0, op_descs_q} : 12'd0) +
            (void_take ? void_descs : 12'd0) + (own_add ? {2'd0, fl_void_descs} : 12'd0);
      end
      if (ev_passed && credit_some) begin
        credit_wait_q <= 1'b1;
      end
      if (evq_pop) begin
        credit_wait_q <= 1'b0;
        done_mask_q   <= 3'd0;
        acc_blocks_q  <= 13'd0;
        acc_descs_q   <= 12'd0;
      end
    end
  end

  // HELD CONTEXTS
  // A pass leaves the contexts that the release unit sealed before the disable, and
  // the flush is done once every one of them has been freed. Frees interleave with
  // the pass, so only a free of a context that the pass has already visited counts.
  reg [NS-1:0] flushed_q;
  reg [9:0] held_q;
  wire [5:0] freed_stream = fl_freed_ctx[9:4];
  wire freed_visited = flushed_q[freed_stream] ||
      ((freed_stream == todo_stream) && (fl_freed_ctx[3:0] < sym_q));
  wire held_freed = fl_freed && freed_visited;

  assign fl_freed_passed = freed_visited;
  wire held_found = fl_op_valid && fl_op_held;
  wire idle = !evq_valid && !evq_out_valid && !fall_q && !ev_push_q && !op_wait_q &&
      (held_q == 10'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= {NS{1'b0}};
      held_q    <= 10'd0;
    end else begin
      if (pass_end) begin
        flushed_q[todo_stream] <= 1'b1;
      end else if (idle) begin
        flushed_q <= {NS{1'b0}};
      end
      held_q <= held_q + {9'd0, held_found} - {9'd0, held_freed};
    end
  end

  assign fl_busy = !idle || (|fall);

endmodule
