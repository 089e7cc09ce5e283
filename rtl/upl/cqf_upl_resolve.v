// Section matching against the occupancy map, planning one fragment per run of new PRBs.
module cqf_upl_resolve (
    input  wire        clk,
    input  wire        rst_n,
    output wire        resolve_ready,  // occupancy map cleared after reset
    // records and lookup responses from the parser
    input  wire        rec_valid,
    output reg         rec_ready,
    input  wire [95:0] rec_data,
    input  wire        rsp_valid,
    output reg         rsp_ready,
    input  wire [90:0] rsp_data,
    // ops to the mover
    output reg         op_valid,
    input  wire        op_ready,
    output reg  [108:0] op_data,
    // fragment answers and message ends from the mover
    input  wire        frag_valid,
    input  wire        frag_admitted,
    input  wire [ 8:0] frag_start,
    input  wire [ 8:0] frag_num,
    input  wire        frag_par,
    input  wire        msg_done,
    input  wire        msg_commit,
    // flush of disabled streams
    input  wire [63:0] stream_en,
    output wire        flush_busy
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] R_IDLE = 4'd1;
  localparam [3:0] R_READ = 4'd2;
  localparam [3:0] R_DROP = 4'd3;
  localparam [3:0] R_CHECK = 4'd4;
  localparam [3:0] R_MASK = 4'd5;
  localparam [3:0] R_WALK = 4'd6;
  localparam [3:0] R_EMIT = 4'd7;
  localparam [3:0] R_END = 4'd8;
  localparam integer GROUPS = 18;  // 16-bit groups covering the map
  localparam integer PAD_W = 16 * GROUPS;

  reg [3:0] state_q;
  reg sweeping_q;
  reg [CQF_CTX_W-1:0] sweep_q;

  // MESSAGE STATE
  reg [CQF_CTX_W-1:0] ctx_q;
  reg [15:0] tag_q;
  reg [31:0] sof_q;
  reg [31:0] release_q;  // keys the occupancy map
  reg [2:0] kind_q;
  reg ontime_q;
  reg corrupt_q;
  reg [UPL_MAP_W-1:0] taken_q;
  reg [UPL_MAP_W-1:0] pending_q;
  reg [UPL_MAP_W-1:0] opened_q;  // PRBs the message opened
  reg par_q;  // toggles with every message, as the mover's answers do
  wire [511:0] taken_all = {{(512 - UPL_MAP_W) {1'b0}}, taken_q};
  reg [UPL_EVCNT_W-1:0] nomatch_q;
  reg [UPL_EVCNT_W-1:0] range_q;
  reg [UPL_EVCNT_W-1:0] dup_q;

  // SECTION STATE
  reg [UPL_NPRB_W-1:0] start_q;
  reg [UPL_NPRB_W-1:0] num_q;
  reg [10:0] sec_end_q;  // start plus count, added as the record is taken
  reg [7:0] comp_q;
  reg [UPL_SIZE_W-1:0] size_q;
  reg [UPL_HDR_LEN_W-1:0] hdr_len_q;
  reg [UPL_BYTES_W-1:0] bytes_q;
  reg hit_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [89:0] entry_q;  // sectionId, symbols and eAxC were matched by the table
  /* verilator lint_on UNUSEDSIGNAL */
  reg [8:0] pos_q;
  reg [8:0] run_start_q;
  reg [8:0] run_len_q;
  reg run_taken_q;
  reg [PAD_W-1:0] edge_q;  // run starts of the section still ahead of pos_q
  reg walk_taken_q;  // stored state of the PRB at pos_q

  wire [1:0] rec_type = rec_data[UPL_REC_TYPE_LO+:2];
  wire [10:0] sec_end = sec_end_q;
  wire [8:0] entry_start = entry_q[CQF_EN_START_LO+:CQF_PRB_W];
  wire [9:0] entry_end = {1'b0, entry_start} + {1'b0, entry_q[CQF_EN_NUM_LO+:CQF_NUM_PRB_W]};
  wire section_empty = (num_q == {UPL_NPRB_W{1'b0}});
  wire in_range = (start_q >= {1'b0, entry_start}) && (sec_end <= {1'b0, entry_end});
  wire [UPL_DESC_W-1:0] desc = {
    entry_q[CQF_EN_BEAM_LO+:CQF_BEAM_W],
    entry_q[CQF_EN_REMASK_LO+:CQF_REMASK_W],
    comp_q,
    run_len_q,
    run_start_q
  };
  wire [UPL_DESC_W-1:0] desc_whole = {
    entry_q[CQF_EN_BEAM_LO+:CQF_BEAM_W],
    entry_q[CQF_EN_REMASK_LO+:CQF_REMASK_W],
    comp_q,
    num_q[8:0],
    start_q[8:0]
  };
  wire [UPL_BYTES_W-1:0] run_bytes = run_len_q * size_q;  // at most 273 x 49
  wire [UPL_BYTES_W-1:0] skip_bytes = bytes_q + {11'd0, hdr_len_q};

  // MOVER ANSWERS
  // Fragment answers and message ends are registered before they touch the PRB maps,
  // because the answer queue's read mux and the mask decode do not fit one cycle. Both
  // move by one cycle, so an answer still lands before its message end.
  reg frag_valid_q;
  reg frag_admitted_q;
  reg [8:0] frag_start_q;
  reg [9:0] frag_end_q;
  reg frag_par_q;
  reg done_q;
  reg commit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_valid_q    <= 1'b0;
      frag_admitted_q <= 1'b0;
      done_q          <= 1'b0;
      commit_q        <= 1'b0;
    end else begin
      frag_valid_q    <= frag_valid;
      frag_admitted_q <= frag_valid && frag_admitted;
      done_q          <= msg_done;
      commit_q        <= msg_done && msg_commit;
    end
  end

  always @(posedge clk) begin
    if (frag_valid) begin
      frag_par_q   <= frag_par;
      frag_start_q <= frag_start;
      frag_end_q   <= {1'b0, frag_start} + {1'b0, frag_num};
    end
  end

  // OPEN MESSAGE
  // A message leaves the resolver with its end op and stays open until the mover has ended
  // it, while the next message is resolved. A next message of the same context and symbol
  // goes on from the live maps, and its sections wait for the PRBs the open message opened
  // until that message ends, because an aborted message takes its PRBs back. One of
  // another context reads its own map. One of the same context and another symbol waits.
  reg prev_open_q;
  reg prev_par_q;
  reg [CQF_CTX_W-1:0] prev_ctx_q;
  reg [31:0] prev_release_q;
  reg prev_ontime_q;
  reg prev_fell_q;
  reg [UPL_MAP_W-1:0] prev_map_q;
  reg share_q;  // the live maps follow the open message's answers
  reg [UPL_MAP_W-1:0] held_q;  // PRBs opened by the open message, when the maps are shared
  reg forward_q;  // the message taken goes on from the live maps
  reg forward_clear_q;  // with its stored PRBs cleared by a fall of its stream
  wire end_take = (state_q == R_END) && op_ready && (!prev_open_q || done_q);

  // FLUSH CLEAR
  // The map entries of a disabled stream are marked stale when its enable falls and
  // read as empty until the next message end writes them, so no message waits for a
  // clear. A message whose stream falls before the mover has ended it writes nothing.
  reg [CQF_NUM_STREAM-1:0] dl_en_q;
  reg [CQF_NUM_CTX-1:0] stale_q;
  reg msg_fell_q;
  wire [CQF_NUM_STREAM-1:0] fall = dl_en_q & ~stream_en;
  wire [CQF_CTX_W-1:0] rec_ctx = rec_data[UPL_RM_CTX_LO+:CQF_CTX_W];
  wire [CQF_STREAM_W-1:0] rec_stream = rec_ctx[CQF_CTX_W-1:CQF_SYM_W];
  wire [CQF_STREAM_W-1:0] msg_stream = ctx_q[CQF_CTX_W-1:CQF_SYM_W];
  wire [CQF_STREAM_W-1:0] prev_stream = prev_ctx_q[CQF_CTX_W-1:CQF_SYM_W];
  wire rec_same_ctx = prev_open_q && (rec_ctx == prev_ctx_q);
  wire rec_forward = rec_same_ctx && (rec_data[UPL_RM_RELEASE_LO+:32] == prev_release_q);
  wire msg_take = (state_q == R_IDLE) && rec_valid && rec_ready && (rec_type == UPL_REC_MSG);
  wire map_write = done_q && commit_q && prev_ontime_q && !prev_fell_q && stream_en[prev_stream];
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_en_q     <= {CQF_NUM_STREAM{1'b0}};
      stale_q     <= {CQF_NUM_CTX{1'b0}};
      msg_fell_q  <= 1'b0;
      prev_fell_q <= 1'b0;
    end else begin
      dl_en_q <= stream_en;
      if (msg_take) begin
        msg_fell_q <= fall[rec_stream];
      end else if (fall[msg_stream]) begin
        msg_fell_q <= 1'b1;
      end
      if (end_take) begin
        prev_fell_q <= msg_fell_q || fall[msg_stream];
      end else if (fall[prev_stream]) begin
        prev_fell_q <= 1'b1;
      end
      for (c = 0; c < CQF_NUM_CTX; c = c + 1) begin
        if (fall[c/16]) begin
          stale_q[c] <= 1'b1;
        end else if (map_write && (prev_ctx_q == c[CQF_CTX_W-1:0])) begin
          stale_q[c] <= 1'b0;
        end
      end
    end
  end

  assign flush_busy = |fall;

  // OCCUPANCY RAM
  reg ram_wr_en;
  reg [CQF_CTX_W-1:0] ram_wr_addr;
  reg [UPL_OCC_W-1:0] ram_wr_data;
  wire ram_rd_en = msg_take && !rec_forward;
  wire [UPL_OCC_W-1:0] ram_rd_data;

  // Reads come only at a message take, which waits while a write is due, and writes only
  // at a message end or during the sweep after reset, so one port serves both.
  cqf_ram_sp #(
      .DEPTH (CQF_NUM_CTX),
      .WIDTH (UPL_OCC_W),
      .ADDR_W(CQF_CTX_W)
  ) u_occupancy (
      .clk      (clk),
      .ram_en   (ram_wr_en || ram_rd_en),
      .ram_we   (ram_wr_en),
      .ram_addr (ram_wr_en ? ram_wr_addr : rec_ctx),
      .ram_wdata(ram_wr_data),
      .ram_rdata(ram_rd_data)
  );

  always @(*) begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = prev_ctx_q;
    ram_wr_data = {prev_release_q, prev_map_q};
    if (sweeping_q) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_q;
      ram_wr_data = {UPL_OCC_W{1'b0}};
    end else if (map_write) begin
      ram_wr_en = 1'b1;
    end
  end

  assign resolve_ready = !sweeping_q;

  // PRB MASKS
  reg [UPL_MAP_W-1:0] sec_mask_d;
  reg [UPL_MAP_W-1:0] sec_mask;  // registered in R_CHECK, read from R_MASK on
  reg [UPL_MAP_W-1:0] frag_mask;
  reg [PAD_W-1:0] change;
  integer i;

  always @(*) begin
    for (i = 0; i < UPL_MAP_W; i = i + 1) begin
      sec_mask_d[i] = (i >= start_q) && (i < sec_end);
      frag_mask[i]  = (i >= frag_start_q) && (i < frag_end_q);
    end
  end

  wire sec_new = !(|(sec_mask & taken_q));
  wire sec_stored = !(|(sec_mask & ~taken_q));

  // The section's PRB mask is registered in the check cycle, because the range
  // compares, the pending test and the map updates behind it do not fit one cycle.
  always @(posedge clk) begin
    if (state_q == R_CHECK) begin
      sec_mask <= sec_mask_d;
    end
  end

  // RUN STARTS
  // Every PRB of the section whose stored state differs from the one below it
  // starts a run. The set is taken once, when the walk begins, and each walk
  // step takes its lowest member, so no step reads the map at pos_q. The PRBs
  // ahead of pos_q keep their state through the walk, because the mover only
  // answers for runs already emitted. A PRB above the section's first has its
  // lower neighbour in the mask too.
  always @(*) begin
    change = {PAD_W{1'b0}};
    for (i = 1; i < UPL_MAP_W; i = i + 1) begin
      change[i] = (taken_q[i] != taken_q[i-1]) && sec_mask[i] && sec_mask[i-1];
    end
  end

  // NEXT RUN BOUNDARY
  // Each group finds its lowest start on its own, and the lowest group with one is picked
  // by a one-hot select, so no group's bits pass through a mux before the encoders.
  reg     [  GROUPS-1:0] group_any;
  reg     [  GROUPS-1:0] group_first;
  reg     [  GROUPS-1:0] group_below;
  reg     [   PAD_W-1:0] group_low;  // lowest start of each group
  reg     [9*GROUPS-1:0] group_end;  // its PRB
  reg     [         8:0] run_end;
  reg     [   PAD_W-1:0] edge_next;
  integer                bit_index;

  always @(*) begin
    group_end = {(9 * GROUPS) {1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_any[i]        = |edge_q[16*i+:16];
      group_low[16*i+:16] = edge_q[16*i+:16] & (~edge_q[16*i+:16] + 16'd1);
      for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
        if (edge_q[16*i+bit_index]) group_end[9*i+:9] = {i[4:0], bit_index[3:0]};
      end
    end
    group_below[0] = 1'b0;
    for (i = 1; i < GROUPS; i = i + 1) begin
      group_below[i] = group_below[i-1] || group_any[i-1];
    end
    group_first = group_any & ~group_below;
    run_end = (|group_any) ? 9'd0 : sec_end[8:0];
    for (i = 0; i < GROUPS; i = i + 1) begin
      run_end = run_end | ({9{group_first[i]}} & group_end[9*i+:9]);
    end
    for (i = 0; i < PAD_W; i = i + 1) begin
      edge_next[i] = edge_q[i] && !(group_first[i/16] && group_low[i]);
    end
  end

  // OP OUT AND RECORD POP
  always @(*) begin
    op_valid  = 1'b0;
    op_data   = {UPL_OP_W{1'b0}};
    rec_ready = 1'b0;
    rsp_ready = 1'b0;
    case (state_q)
      R_IDLE: begin
        if (rec_valid) begin
          case (rec_type)
            UPL_REC_MSG:
            rec_ready = !(rec_same_ctx && !rec_forward) && !done_q &&
                !(sweeping_q && rec_data[UPL_RM_ONTIME]);
            UPL_REC_SEC: begin
              rec_ready = !ontime_q || rsp_valid;
              rsp_ready = ontime_q && rec_data[UPL_RS_LOOKUP];
            end
            default: rec_ready = 1'b1;
          endcase
        end
      end
      R_READ: begin
        op_valid = 1'b1;
        op_data[UPL_OP_TYPE_LO+:2] = UPL_OP_BEGIN;
        op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W] = {8'd0, UPL_APP_HDR_BYTES};
        op_data[UPL_OB_CTX_LO+:CQF_CTX_W] = ctx_q;
        op_data[UPL_OB_TAG_LO+:16] = tag_q;
        op_data[UPL_OB_SOF_LO+:32] = sof_q;
        op_data[UPL_OB_RELEASE_LO+:32] = release_q;
        op_data[UPL_OB_KIND_LO+:3] = kind_q;
      end
      R_DROP: begin
        op_valid = 1'b1;
        op_data[UPL_OP_TYPE_LO+:2] = UPL_OP_SKIP;
        op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W] = skip_bytes;
      end
      R_MASK: begin
        // A section whose PRBs are all new is one fragment that carries its header as a
        // lead, and one whose PRBs are all stored is skipped whole. Only a mixed one is walked.
        op_valid = !(|(sec_mask & (pending_q | held_q)));
        if (sec_new) begin
          op_data[UPL_OP_TYPE_LO+:2] = UPL_OP_FRAG;
          op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W] = bytes_q;
          op_data[UPL_OP_LEAD_LO+:UPL_HDR_LEN_W] = hdr_len_q;
          op_data[UPL_DESC_W-1:0] = desc_whole;
        end else if (sec_stored) begin
          op_data[UPL_OP_TYPE_LO+:2] = UPL_OP_SKIP;
          op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W] = skip_bytes;
        end else begin
          op_data[UPL_OP_TYPE_LO+:2] = UPL_OP_SKIP;
          op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W] = {11'd0, hdr_len_q};
        end
      end
      R_EMIT: begin
        op_valid = 1'b1;
        op_data[UPL_OP_TYPE_LO+:2] = run_taken_q ? UPL_OP_SKIP : UPL_OP_FRAG;
        op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W] = run_bytes;
        op_data[UPL_DESC_W-1:0] = desc;
      end
      R_END: begin
        // The open message must have ended, because its map waits in the open registers.
        op_valid = !prev_open_q || done_q;
        op_data[UPL_OP_TYPE_LO+:2] = UPL_OP_END;
        op_data[UPL_OE_CORRUPT] = corrupt_q;
        op_data[UPL_OE_NOMATCH_LO+:UPL_EVCNT_W] = nomatch_q;
        op_data[UPL_OE_RANGE_LO+:UPL_EVCNT_W] = range_q;
        op_data[UPL_OE_DUP_LO+:UPL_EVCNT_W] = dup_q;
      end
      default: ;
    endcase
  end

  // SECTION WALK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= R_IDLE;
      sweeping_q  <= 1'b1;
      sweep_q     <= {CQF_CTX_W{1'b0}};
      ctx_q       <= {CQF_CTX_W{1'b0}};
      tag_q       <= 16'd0;
      sof_q       <= 32'd0;
      release_q   <= 32'd0;
      kind_q      <= 3'd0;
      ontime_q    <= 1'b0;
      corrupt_q   <= 1'b0;
      nomatch_q   <= {UPL_EVCNT_W{1'b0}};
      range_q     <= {UPL_EVCNT_W{1'b0}};
      dup_q       <= {UPL_EVCNT_W{1'b0}};
      start_q     <= {UPL_NPRB_W{1'b0}};
      num_q       <= {UPL_NPRB_W{1'b0}};
      sec_end_q   <= 11'd0;
      comp_q      <= 8'd0;
      size_q      <= {UPL_SIZE_W{1'b0}};
      hdr_len_q   <= {UPL_HDR_LEN_W{1'b0}};
      bytes_q     <= {UPL_BYTES_W{1'b0}};
      hit_q       <= 1'b0;
      entry_q     <= 90'd0;
      pos_q       <= 9'd0;
      run_start_q <= 9'd0;
      run_len_q   <= 9'd0;
      run_taken_q <= 1'b0;
    end else begin
      // Messages that are not on time pass while the map is cleared, so the
      // ingress keeps draining in the first cycles after a reset.
      if (sweeping_q) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == {CQF_CTX_W{1'b1}}) begin
          sweeping_q <= 1'b0;
        end
      end

      case (state_q)
        R_IDLE: begin
          if (rec_valid && rec_ready) begin
            case (rec_type)
              UPL_REC_MSG: begin
                ctx_q    <= rec_data[UPL_RM_CTX_LO+:CQF_CTX_W];
                tag_q    <= rec_data[UPL_RM_TAG_LO+:16];
                sof_q    <= rec_data[UPL_RM_SOF_LO+:32];
                release_q <= rec_data[UPL_RM_RELEASE_LO+:32];
                kind_q   <= rec_data[UPL_RM_KIND_LO+:3];
                ontime_q <= rec_data[UPL_RM_ONTIME];
                state_q  <= R_READ;
              end
              UPL_REC_SEC: begin
                start_q   <= rec_data[UPL_RS_START_LO+:UPL_NPRB_W];
                num_q     <= rec_data[UPL_RS_NUM_LO+:UPL_NPRB_W];
                sec_end_q <= {1'b0, rec_data[UPL_RS_START_LO+:UPL_NPRB_W]}
                    + {1'b0, rec_data[UPL_RS_NUM_LO+:UPL_NPRB_W]};
                comp_q    <= rec_data[UPL_RS_COMP_LO+:8];
                size_q    <= rec_data[UPL_RS_SIZE_LO+:UPL_SIZE_W];
                hdr_len_q <= rec_data[UPL_RS_HDR_LO+:UPL_HDR_LEN_W];
                bytes_q   <= rec_data[UPL_RS_BYTES_LO+:UPL_BYTES_W];
                hit_q     <= rsp_data[90];
                entry_q   <= rsp_data[89:0];
                state_q   <= ontime_q ? R_CHECK : R_DROP;
              end
              default: begin
                corrupt_q <= rec_data[UPL_RE_CORRUPT];
                state_q   <= R_END;
              end
            endcase
          end
        end
        R_READ: begin
          // The counts are cleared here rather than at the take, whose ready is late.
          nomatch_q <= {UPL_EVCNT_W{1'b0}};
          range_q   <= {UPL_EVCNT_W{1'b0}};
          dup_q     <= {UPL_EVCNT_W{1'b0}};
          if (op_ready) begin
            state_q <= R_IDLE;
          end
        end
        R_DROP: begin
          if (op_ready) begin
            state_q <= R_IDLE;
          end
        end
        R_CHECK: begin
          // An empty section counts as out of range whether or not it matched.
          if (section_empty) begin
            range_q <= range_q + 1'b1;
            state_q <= R_DROP;
          end else if (!hit_q) begin
            nomatch_q <= nomatch_q + 1'b1;
            state_q   <= R_DROP;
          end else if (!in_range) begin
            range_q <= range_q + 1'b1;
            state_q <= R_DROP;
          end else begin
            state_q <= R_MASK;
          end
        end
        R_MASK: begin
          if (op_valid && op_ready) begin
            if (!sec_new) begin
              dup_q <= dup_q + 1'b1;
            end
            pos_q   <= start_q[8:0];
            state_q <= (sec_new || sec_stored) ? R_IDLE : R_WALK;
          end
        end
        R_WALK: begin
          run_start_q <= pos_q;
          run_len_q   <= run_end - pos_q;
          run_taken_q <= walk_taken_q;
          pos_q       <= run_end;
          state_q     <= R_EMIT;
        end
        R_EMIT: begin
          if (op_ready) begin
            state_q <= (pos_q == sec_end[8:0]) ? R_IDLE : R_WALK;
          end
        end
        R_END: begin
          if (end_take) begin
            state_q <= R_IDLE;
          end
        end
        default: state_q <= R_IDLE;
      endcase
    end
  end

  // WALK STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q       <= {PAD_W{1'b0}};
      walk_taken_q <= 1'b0;
    end else if (state_q == R_MASK && op_valid && op_ready) begin
      edge_q       <= change;
      walk_taken_q <= taken_all[start_q[8:0]];
    end else if (state_q == R_WALK) begin
      edge_q       <= edge_next;
      walk_taken_q <= !walk_taken_q;
    end
  end

  // OPEN MESSAGE STATE
  wire mask_take = (state_q == R_MASK) && op_valid && op_ready;
  wire [UPL_MAP_W-1:0] sec_opened = sec_mask & ~taken_q;
  wire cur_answer = frag_valid_q && ((frag_par_q == par_q) || share_q);
  wire prev_answer = frag_valid_q && prev_open_q && (frag_par_q == prev_par_q);
  reg [UPL_MAP_W-1:0] taken_next;
  reg [UPL_MAP_W-1:0] pending_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_q           <= 1'b0;
      prev_open_q     <= 1'b0;
      prev_par_q      <= 1'b0;
      prev_ctx_q      <= {CQF_CTX_W{1'b0}};
      prev_release_q  <= 32'd0;
      prev_ontime_q   <= 1'b0;
      share_q         <= 1'b0;
      forward_q       <= 1'b0;
      forward_clear_q <= 1'b0;
    end else begin
      if (msg_take) begin
        par_q           <= !par_q;
        forward_q       <= rec_forward;
        forward_clear_q <= prev_fell_q || fall[rec_stream];
      end
      if (end_take) begin
        prev_open_q   <= 1'b1;
        prev_par_q    <= par_q;
        prev_ctx_q    <= ctx_q;
        prev_release_q <= release_q;
        prev_ontime_q <= ontime_q;
        share_q       <= 1'b1;
      end else if (done_q) begin
        prev_open_q <= 1'b0;
        share_q     <= 1'b0;
      end else if (msg_take) begin
        share_q <= rec_forward;
      end
    end
  end

  always @(posedge clk) begin
    if (end_take) begin
      prev_map_q <= taken_next;
    end else if (prev_answer && frag_admitted_q) begin
      prev_map_q <= prev_map_q | frag_mask;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= {UPL_MAP_W{1'b0}};
      opened_q <= {UPL_MAP_W{1'b0}};
    end else if (state_q == R_READ) begin
      held_q   <= (forward_q && !done_q) ? opened_q : {UPL_MAP_W{1'b0}};
      opened_q <= {UPL_MAP_W{1'b0}};
    end else begin
      if (done_q) begin
        held_q <= {UPL_MAP_W{1'b0}};
      end
      if (mask_take) begin
        opened_q <= opened_q | sec_opened;
      end
    end
  end

  // PENDING AND STORED PRBS
  always @(*) begin
    taken_next   = taken_q;
    pending_next = pending_q;
    if ((state_q == R_READ) && !forward_q) begin
      taken_next = ((ram_rd_data[UPL_MAP_W+:32] == release_q) && !stale_q[ctx_q]) ?
          ram_rd_data[UPL_MAP_W-1:0] : {UPL_MAP_W{1'b0}};
      pending_next = {UPL_MAP_W{1'b0}};
    end else begin
      if ((state_q == R_READ) && forward_clear_q) begin
        taken_next = {UPL_MAP_W{1'b0}};
      end
      if (mask_take) begin
        pending_next = pending_next | sec_opened;
      end
      if (cur_answer) begin
        pending_next = pending_next & ~frag_mask;
        if (frag_admitted_q) begin
          taken_next = taken_next | frag_mask;
        end
      end
      // An open message that stored nothing takes back the PRBs it opened. Until the
      // read cycle has passed, they are still the opened set.
      if (done_q && !map_write) begin
        taken_next = taken_next & ~(((state_q == R_READ) && forward_q) ? opened_q : held_q);
      end
    end
  end

  always @(posedge clk) begin
    taken_q <= taken_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {UPL_MAP_W{1'b0}};
    end else begin
      pending_q <= pending_next;
    end
  end

endmodule
