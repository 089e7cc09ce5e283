// Compressed IQ buffer with reservation-based admission and per-context chains.
module cqf_buf #(
    parameter integer BLOCKS     = 6144,
    parameter integer END_CREDIT = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    // writer
    input  wire         wr_open_valid,
    output wire         wr_open_ready,
    input  wire [  9:0] wr_open_ctx,
    input  wire [ 15:0] wr_open_tag,
    input  wire [ 52:0] wr_open_desc,
    input  wire [ 13:0] wr_open_bytes,
    input  wire [ 31:0] wr_open_sof,
    input  wire [ 31:0] wr_open_release,
    input  wire [ 31:0] time_next_lo,
    output wire         wr_rsp_valid,
    output wire [  2:0] wr_rsp_code,
    input  wire         wr_data_valid,
    output wire         wr_data_ready,
    input  wire [ 63:0] wr_data,
    input  wire         wr_data_last,
    input  wire         wr_end_valid,
    output wire         wr_end_ready,
    input  wire         wr_end_commit,
    input  wire [ 31:0] wr_end_due,
    // reader
    input  wire         rd_seal_valid,
    output wire         rd_seal_ready,
    input  wire [  9:0] rd_seal_ctx,
    input  wire [ 15:0] rd_seal_tag,
    input  wire [ 31:0] rd_seal_release,
    input  wire         rd_seal_again,    // walk a sealed context again, change nothing
    output wire         rd_desc_valid,
    input  wire         rd_desc_ready,
    output wire [ 79:0] rd_desc_data,
    output wire         rd_desc_last,
    output wire         rd_desc_empty,
    output wire [ 11:0] rd_desc_credit,   // {queued, slot} of the seal's credit
    input  wire         rd_blk_req_valid,
    output wire         rd_blk_req_ready,
    input  wire [ 12:0] rd_blk_req_addr,
    output wire         rd_blk_valid,
    input  wire         rd_blk_ready,
    output wire [511:0] rd_blk_data,
    output wire [ 12:0] rd_blk_next,
    input  wire         rd_free_valid,
    output wire         rd_free_ready,
    input  wire [  9:0] rd_free_ctx,
    input  wire         rd_void_valid,    // a sealed symbol dropped unreleased by a disable
    output wire         rd_void_ready,
    input  wire [ 10:0] rd_void_slot,
    input  wire [  5:0] rd_void_stream,
    // status
    output wire [ 12:0] buf_used_blocks,
    output wire [ 12:0] buf_peak_blocks,
    output wire         buf_irq_exhaust,
    // flush
    input  wire [ 63:0] flush_stream_en,
    input  wire [ 63:0] flush_rel_busy,
    output wire         buf_flush_busy
);

  `include "cqf_defs.vh"
  `include "cqf_buf.vh"

  // LOCAL TIME
  // The time base presents local time a cycle early, so this copy is local time.
  reg  [31:0] time_now_lo_q;
  wire [31:0] time_now_lo = time_now_lo_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_lo_q <= 32'd0;
    end else begin
      time_now_lo_q <= time_next_lo;
    end
  end

  localparam integer BLK_W = CQF_BLK_IDX_W;
  localparam integer DESC_W = CQF_DESC_IDX_W;
  localparam integer CTX_W = CQF_CTX_W;
  localparam [CTX_W-1:0] LAST_CTX = CQF_NUM_CTX[CTX_W-1:0] - 1'b1;

  // INITIALIZATION
  // Context records come up unknown, so every one is cleared before a port opens.
  reg             init_q;
  reg [CTX_W-1:0] init_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_ctx_q <= {CTX_W{1'b0}};
    end else if (init_q) begin
      init_ctx_q <= init_ctx_q + 1'b1;
      if (init_ctx_q == LAST_CTX) begin
        init_q <= 1'b0;
      end
    end
  end

  // COMMAND QUEUE
  wire                   cmd_valid;
  wire                   cmd_pop;
  wire [            1:0] cmd_kind;
  wire [      CTX_W-1:0] cmd_ctx;
  wire [  BUF_TAG_W-1:0] cmd_tag;
  wire [           31:0] cmd_time;
  wire [           31:0] cmd_release;
  wire [BUF_BYTES_W-1:0] cmd_bytes;
  wire [BUF_FDESC_W-1:0] cmd_desc;
  wire                   cmd_commit;
  wire                   take_open;

  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  reg  [   BUF_RING_W:0] inflight_q;  // opens accepted and not yet refused or linked
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   BUF_RING_W:0] undecided_q;  // opens accepted and not yet answered
  wire                   data_due;

  wire                   fl_req_valid;
  wire                   fl_req_ready;
  wire [      CTX_W-1:0] fl_req_ctx;
  wire [      CTX_W-1:0] grp_ctx;

  cqf_buf_cmd u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_accept     (!init_q),
      .cmd_end_allowed((undecided_q == {(BUF_RING_W + 1) {1'b0}}) && !data_due),
      .rd_seal_valid  (rd_seal_valid),
      .rd_seal_ready  (rd_seal_ready),
      .rd_seal_ctx    (rd_seal_ctx),
      .rd_seal_tag    (rd_seal_tag),
      .rd_seal_release(rd_seal_release),
      .rd_seal_again  (rd_seal_again),
      .rd_free_valid  (rd_free_valid),
      .rd_free_ready  (rd_free_ready),
      .rd_free_ctx    (rd_free_ctx),
      .wr_end_valid   (wr_end_valid),
      .wr_end_ready   (wr_end_ready),
      .wr_end_commit  (wr_end_commit),
      .wr_end_due     (wr_end_due),
      .wr_end_ctx     (grp_ctx),
      .wr_open_valid  (wr_open_valid),
      .wr_open_ready  (wr_open_ready),
      .wr_open_ctx    (wr_open_ctx),
      .wr_open_tag    (wr_open_tag),
      .wr_open_desc   (wr_open_desc),
      .wr_open_bytes  (wr_open_bytes),
      .wr_open_sof    (wr_open_sof),
      .wr_open_release(wr_open_release),
      .fl_req_valid   (fl_req_valid),
      .fl_req_ready   (fl_req_ready),
      .fl_req_ctx     (fl_req_ctx),
      .take_open      (take_open),
      .cmd_valid      (cmd_valid),
      .cmd_pop        (cmd_pop),
      .cmd_kind       (cmd_kind),
      .cmd_ctx        (cmd_ctx),
      .cmd_tag        (cmd_tag),
      .cmd_time       (cmd_time),
      .cmd_release    (cmd_release),
      .cmd_bytes      (cmd_bytes),
      .cmd_desc       (cmd_desc),
      .cmd_commit     (cmd_commit)
  );

  // REPLAYED COMMANDS
  // An open that finds its context open for another symbol goes back to cqf_buf_stale
  // with the command issued behind it, and both are replayed ahead of the queue.
  localparam integer RP_W = 2 + 1 + 1 + 1 + CTX_W + BUF_TAG_W + 32 + 32 + BUF_BYTES_W + BUF_FDESC_W;

  wire replaying;
  wire replay_hold;
  wire [RP_W-1:0] replay_entry;

  // An open at or after the seal of its own symbol is refused whatever its context holds.
  // The check is made on the queue head alone and carried with a replayed open, so the
  // adder never sits behind the replay select.
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the modular difference is used
  wire [31:0] cmd_seal_age = cmd_time - cmd_release + CQF_LEAD_CYC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cmd_late = (END_CREDIT == 0) && !cmd_seal_age[31];

  wire hd_valid = replaying || (!replay_hold && cmd_valid);
  wire [RP_W-1:0] cmd_entry = {
    cmd_kind,
    cmd_commit,
    1'b0,
    cmd_late,
    cmd_ctx,
    cmd_tag,
    cmd_time,
    cmd_release,
    cmd_bytes,
    cmd_desc
  };

  // The engine decodes the head from two selects. The replay state picks the few fields
  // that steer the issue, and the hold picks the fields that only stage 1 stores. The two
  // agree whenever a command issues, because a hold that is not a replay leaves no head.
  wire [1:0] rp_kind = replay_entry[RP_W-1-:2];
  wire rp_commit = replay_entry[RP_W-3];
  wire [CTX_W-1:0] rp_ctx = replay_entry[RP_W-6-:CTX_W];
  wire [31:0] rp_time = replay_entry[BUF_FDESC_W+BUF_BYTES_W+32+:32];
  wire [1:0] hd_kind = replaying ? rp_kind : cmd_kind;
  wire hd_commit = replaying ? rp_commit : cmd_commit;
  wire [CTX_W-1:0] hd_ctx = replaying ? rp_ctx : cmd_ctx;

  wire [RP_W-1:0] hd_entry = replay_hold ? replay_entry : cmd_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // steering fields come from the replay state
  wire [1:0] hd_kind_data;
  wire hd_commit_data;
  wire [CTX_W-1:0] hd_ctx_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire hd_judged;
  wire hd_late;
  wire [BUF_TAG_W-1:0] hd_tag;
  wire [31:0] hd_time;
  wire [31:0] hd_release;
  wire [BUF_BYTES_W-1:0] hd_bytes;
  wire [BUF_FDESC_W-1:0] hd_desc;
  assign {hd_kind_data, hd_commit_data, hd_judged, hd_late, hd_ctx_data, hd_tag, hd_time,
          hd_release, hd_bytes, hd_desc} = hd_entry;

  // CREDITS
  wire [CQF_DESC_IDX_W-1:0] credit_slot;
  wire void_start;
  wire void_busy;
  wire void_done;
  wire void_hit;
  wire [9:0] void_descs;
  wire [BLK_W-1:0] void_blocks;
  wire void_hold;
  wire void_full;
  wire add_wait;  // an add to a queued seal credit waits for the credit queue
  wire add_start;
  wire add_done;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire add_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CQF_DESC_IDX_W-1:0] add_slot;
  wire [9:0] add_descs;
  wire [BLK_W-1:0] add_blocks;
  wire [31:0] add_release;
  wire [5:0] void_stream;
  wire [CQF_DESC_IDX_W-1:0] void_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire own_wait;  // a flush pass has a void of an again walk's credit to start
  wire own_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire own_done;
  wire fl_credit_valid;
  wire fl_credit_ready;
  wire [BUF_FC_W-1:0] fl_credit_data;
  wire credit_ready;
  wire credit_known;  // head present or queue empty
  wire credit_stale_q;
  wire [BUF_NEED_W-1:0] open_need;

  // CONTEXT ENGINE, STAGE 0
  // The record is read in stage 0 and written back in stage 1. An operation can follow
  // the one in stage 1 at once, because a read of the context being written takes the
  // written record from chain_rec_q. Opens go first, and the linking of ended fragments
  // takes every cycle they leave. Seals, frees, flush passes and ends do not follow one
  // another directly, and an open does not follow a seal or an end, whose credit it may
  // need.
  reg c1_q;
  reg [2:0] c1_op_q;
  reg [CTX_W-1:0] c1_ctx_q;

  localparam [2:0] OP_OPEN = 3'd0;
  localparam [2:0] OP_SEAL = 3'd1;
  localparam [2:0] OP_FREE = 3'd2;
  localparam [2:0] OP_FLUSH = 3'd3;
  localparam [2:0] OP_END = 3'd4;
  localparam [2:0] OP_LINK = 3'd5;
  localparam [2:0] OP_DROP = 3'd6;
  localparam [2:0] OP_SWEEP = 3'd7;

  // Drops of stale contexts, from judged opens and from the sweep
  wire drop_q;
  wire [CTX_W-1:0] drop_ctx_q;
  wire [BUF_GEN_W-1:0] drop_gen_q;
  wire [31:0] drop_release_q;
  wire sweep_force_q;  // the sweep has waited its share
  wire sweep_id_q;
  wire [CTX_W-1:0] sweep_ctx_q;

  wire at_open = hd_valid && (hd_kind == BUF_CMD_OPEN);
  wire at_end = hd_valid && (hd_kind == BUF_CMD_END);
  wire at_seal = hd_valid && (hd_kind == BUF_CMD_SEAL);
  wire at_free = hd_valid && (hd_kind == BUF_CMD_FREE) && !hd_commit;
  wire at_flush = hd_valid && (hd_kind == BUF_CMD_FREE) && hd_commit;
  // The sweep's turn never delays an open, whose answer time the writer sees.
  wire sweep_turn = sweep_force_q && !drop_q && !at_open;
  wire walk_busy;
  wire wd_link_busy;

  wire pend_room;
  wire pend_group;
  wire grp_single;
  wire mark_room;
  wire mark_hit;
  wire bg_valid;
  wire [BUF_BG_W-1:0] bg_rec;
  reg slow_hold_q;  // an end that cannot be settled or linked in the background holds the commands
  reg dirty_q;  // the fragments waiting for an end may have become orphans

  wire c1_idle = !c1_q;
  wire c1_credits = c1_q && ((c1_op_q == OP_SEAL) || (c1_op_q == OP_END) || (c1_op_q == OP_DROP));
  wire c1_serial = c1_q && (c1_op_q != OP_OPEN) && (c1_op_q != OP_LINK) && (c1_op_q != OP_SWEEP);
  wire s0_ok = !init_q && !credit_stale_q;
  wire cmd_ok = s0_ok && hd_valid && !slow_hold_q && !drop_q && !sweep_turn;

  // Credits change the totals in stage 0, so they take a cycle with stage 1 empty.
  // Links hold back while an open waits for its credits, so that stage 1 empties.
  wire credit_judged_wait = !slow_hold_q && at_open && credit_ready;
  wire credit_judged = !init_q && c1_idle && credit_judged_wait;
  wire credit_late = !init_q && c1_idle && credit_stale_q;
  wire apply_cred = credit_judged || credit_late;

  wire go_open = cmd_ok && at_open && credit_known && !credit_ready && !c1_credits && pend_room;
  wire go_end = cmd_ok && at_end && !c1_serial && mark_room && !wd_link_busy;
  wire go_drop = s0_ok && drop_q && !slow_hold_q && !c1_serial && !mark_hit && !wd_link_busy &&
      !credit_judged_wait && !add_wait;
  wire go_seal = cmd_ok && at_seal && !c1_serial && !walk_busy && !mark_hit && !add_wait;
  wire go_free = cmd_ok && at_free && !c1_serial && !wd_link_busy && !mark_hit && !add_wait;
  wire go_flush = cmd_ok && at_flush && !c1_serial && !mark_hit && !wd_link_busy;
  wire go_cmd = go_open || go_end || go_seal || go_free || go_flush;
  wire go_link = s0_ok && bg_valid && !go_cmd && !go_drop && !sweep_turn &&
      !credit_judged_wait && !wd_link_busy;
  // The sweep reads a record in a cycle that nothing else takes. When it has waited
  // BUF_SWEEP_SHARE - 1 cycles it goes ahead of links and of every command but an open,
  // so that linking at line rate cannot starve it.
  wire go_sweep = (END_CREDIT == 0) && s0_ok && !drop_q && !go_link && !credit_judged_wait &&
      (sweep_turn || !hd_valid);
  wire issue = go_cmd || go_link || go_drop || go_sweep;

  // An end of a group in one context is settled by the end operation itself: the group
  // is an orphan or not as a whole, so an abort or an orphan returns every block and
  // descriptor at once, and a commit is linked in the background. A group over several
  // contexts that only commits and that no seal, flush or disable has touched is also
  // linked in the background. Any other end keeps the commands behind it waiting until
  // its fragments are done, with the orphan checks of each.
  wire end_fast = grp_single || (hd_commit && !dirty_q);
  wire end_slow = go_end && pend_group && !end_fast;

  // The link decision comes last, so every address is compared with stage 1 before it,
  // and the link only picks a result. The picks are AND-ORs and not muxes, so that
  // synthesis does not merge the compares again.
  wire [CTX_W-1:0] bg_ctx = bg_rec[BUF_BG_W-1-:CTX_W];
  wire hd_first = hd_valid && !sweep_turn;
  wire [CTX_W-1:0] base_rd_addr = drop_q ? drop_ctx_q : (hd_first ? hd_ctx : sweep_ctx_q);
  wire [CTX_W-1:0] ctx_rd_addr = go_link ? bg_ctx : base_rd_addr;

  wire hd_hit = (replaying && (rp_ctx == c1_ctx_q)) || (!replaying && (cmd_ctx == c1_ctx_q));
  wire base_hit = (drop_q && (drop_ctx_q == c1_ctx_q)) || (!drop_q && hd_first && hd_hit) ||
      (!drop_q && !hd_first && (sweep_ctx_q == c1_ctx_q));
  wire chain_hit = c1_q && ((go_link && (bg_ctx == c1_ctx_q)) || (!go_link && base_hit));

  assign cmd_pop = go_cmd && !replaying;

  // CONTEXT RAM
  wire ctx_wr_en;
  wire [CTX_W-1:0] ctx_wr_addr;
  wire [BUF_CX_W-1:0] ctx_wr_data;
  wire [BUF_CX_W-1:0] ctx_rd_data;

  cqf_ram_1r1w #(
      .DEPTH (CQF_NUM_CTX),
      .WIDTH (BUF_CX_W),
      .ADDR_W(CTX_W)
  ) u_ctx (
      .clk        (clk),
      .ram_wr_en  (ctx_wr_en),
      .ram_wr_addr(ctx_wr_addr),
      .ram_wr_data(ctx_wr_data),
      .ram_rd_en  (issue),
      .ram_rd_addr(ctx_rd_addr),
      .ram_rd_data(ctx_rd_data)
  );

  // CONTEXT ENGINE, STAGE 1
  // The command's fields travel with it, because the queue head moves on at the issue.
  reg [BUF_TAG_W-1:0] c1_tag_q;
  reg [31:0] c1_time_q;
  reg [31:0] c1_release_q;
  reg c1_late_q;
  reg c1_judged_q;
  reg [BUF_GEN_W-1:0] c1_gen_q;  // count of the drop's context when it was judged stale
  reg c1_sweep_id_q;
  reg [BUF_BYTES_W-1:0] c1_bytes_q;
  reg [BUF_FDESC_W-1:0] c1_desc_q;
  reg c1_commit_q;
  reg c1_slow_q;
  reg c1_single_q;

  // A read of the context that stage 1 writes in the same cycle returns the old word, so
  // the record written is held here and read in its place.
  reg chained_q;
  reg [BUF_CX_W-1:0] chain_rec_q;
  wire [BUF_CX_W-1:0] cx_rec = chained_q ? chain_rec_q : ctx_rd_data;

  wire [1:0] cx_state = cx_rec[BUF_CX_STATE_LO+:2];
  wire cx_live = (cx_state != BUF_CTX_FREE);
  wire [BUF_TAG_W-1:0] cx_tag = cx_rec[BUF_CX_TAG_LO+:BUF_TAG_W];
  wire [BUF_CCNT_W-1:0] cx_cnt = cx_live ? cx_rec[BUF_CX_CNT_LO+:BUF_CCNT_W] : {BUF_CCNT_W{1'b0}};
  wire [BLK_W-1:0] cx_res = cx_live ? cx_rec[BUF_CX_RES_LO+:BLK_W] : {BLK_W{1'b0}};
  wire [BUF_CCNT_W-1:0] cx_dcnt = cx_live ? cx_rec[BUF_CX_DCNT_LO+:BUF_CCNT_W] : {BUF_CCNT_W{1'b0}};
  wire [DESC_W-1:0] cx_dhead = cx_rec[BUF_CX_DHEAD_LO+:DESC_W];
  wire [DESC_W-1:0] cx_dtail = cx_rec[BUF_CX_DTAIL_LO+:DESC_W];
  wire [BLK_W-1:0] cx_bhead = cx_rec[BUF_CX_BHEAD_LO+:BLK_W];
  wire [BLK_W-1:0] cx_btail = cx_rec[BUF_CX_BTAIL_LO+:BLK_W];
  wire [BLK_W-1:0] cx_chain = cx_live ? cx_rec[BUF_CX_CHAIN_LO+:BLK_W] : {BLK_W{1'b0}};
  wire [BUF_GEN_W-1:0] cx_gen = cx_rec[BUF_CX_GEN_LO+:BUF_GEN_W];
  wire [31:0] cx_release;
  wire [BUF_TG_W-1:0] cx_credit;
  wire cx_tag_match = (cx_tag == c1_tag_q);
  wire cx_has_desc = (cx_dcnt != {BUF_CCNT_W{1'b0}});

  // Record sums are formed on the raw fields and a free record's zeros are chosen
  // after them, so the state decode runs beside the adders and not in front.
  wire [BUF_CCNT_W-1:0] raw_cnt = cx_rec[BUF_CX_CNT_LO+:BUF_CCNT_W];
  wire [BLK_W-1:0] raw_res = cx_rec[BUF_CX_RES_LO+:BLK_W];
  wire [BUF_CCNT_W-1:0] raw_dcnt = cx_rec[BUF_CX_DCNT_LO+:BUF_CCNT_W];
  wire [BLK_W-1:0] raw_chain = cx_rec[BUF_CX_CHAIN_LO+:BLK_W];
  wire [BUF_CCNT_W-1:0] raw_scnt = cx_rec[BUF_CX_SCNT_LO+:BUF_CCNT_W];
  // Descriptors admitted since the context's credit was queued. Its blocks are in RES.
  wire [BUF_CCNT_W-1:0] new_descs = raw_cnt - raw_scnt;
  wire has_new = (raw_cnt != raw_scnt);
  wire [BLK_W-1:0] open_need_b = {{(BLK_W - BUF_NEED_W) {1'b0}}, open_need};

  wire [2:0] open_code;

  wire c1_open = c1_q && (c1_op_q == OP_OPEN);
  wire c1_end = c1_q && (c1_op_q == OP_LINK);
  wire c1_seal = c1_q && (c1_op_q == OP_SEAL);
  wire c1_free = c1_q && (c1_op_q == OP_FREE);
  wire c1_flush = c1_q && (c1_op_q == OP_FLUSH);
  wire c1_endop = c1_q && (c1_op_q == OP_END);
  wire c1_drop = c1_q && (c1_op_q == OP_DROP);
  wire c1_sweep = c1_q && (c1_op_q == OP_SWEEP);
  wire c1_conflict;
  wire c1_answer = c1_open && !c1_conflict;
  wire admit = c1_open && (open_code == BUF_RSP_OK);

  // FRAGMENT BEING LINKED
  reg [BUF_BG_W-1:0] e_rec_q;
  localparam integer EF = BUF_BG_FLAGS;
  wire e_slow = e_rec_q[BUF_BG_SLOW];
  wire e_commit = e_rec_q[BUF_BG_COMMIT];
  wire e_last_rec = e_rec_q[BUF_BG_LAST];
  wire e_void = e_rec_q[BUF_BG_VOID];
  wire [DESC_W-1:0] e_didx = e_rec_q[EF+BUF_RD_DIDX_LO+:DESC_W];
  wire [BLK_W-1:0] e_last = e_rec_q[EF+BUF_RD_LAST_LO+:BLK_W];
  wire [BLK_W-1:0] e_first = e_rec_q[EF+BUF_RD_FIRST_LO+:BLK_W];
  wire [BUF_FDESC_W-1:0] e_desc_q = e_rec_q[EF+BUF_RD_W+BUF_RO_DESC_LO+:BUF_FDESC_W];
  wire [BUF_BYTES_W-1:0] e_bytes_q = e_rec_q[EF+BUF_RD_W+BUF_RO_BYTES_LO+:BUF_BYTES_W];
  wire [BUF_NEED_W-1:0] e_need = e_rec_q[EF+BUF_RD_W+BUF_RO_NEED_LO+:BUF_NEED_W];
  wire [BUF_GEN_W-1:0] e_gen = e_rec_q[EF+BUF_RD_W+BUF_RO_GEN_LO+:BUF_GEN_W];

  wire end_step = c1_end;
  wire end_last = c1_end && e_last_rec;

  // An end that links in the background has no orphans. An end held in front of the
  // commands checks each fragment: its context was sealed or flushed since admission
  // (state or count of seals and flushes changed), or its stream is disabled.
  // The stream is held one-hot, so the check is an AND-OR of the enables and not a
  // mux on the context register. Both streams that stage 0 can read are decoded in every
  // cycle, and the operation in stage 1 picks one, so the link decision stays out of the
  // decode.
  reg [CQF_NUM_STREAM-1:0] c1_stream_hot_q;
  reg [CQF_NUM_STREAM-1:0] c1_link_hot_q;
  wire c1_stream_off = (c1_end && !(|(c1_link_hot_q & flush_stream_en))) ||
      (!c1_end && !(|(c1_stream_hot_q & flush_stream_en)));
  assign c1_conflict = (END_CREDIT == 0) && c1_open && !c1_judged_q && !c1_stream_off &&
      (cx_state == BUF_CTX_OPEN) && !cx_tag_match;
  wire e_orphan = e_slow && (!cx_live || (cx_gen != e_gen) || c1_stream_off);
  wire e_link = c1_end && !e_void && !e_orphan && e_commit;
  wire e_return = c1_end && !e_void && (e_orphan || !e_commit);
  wire e_unres = c1_end && !e_void && !e_orphan && !e_commit;
  wire [BLK_W-1:0] e_need_b = {{(BLK_W - BUF_NEED_W) {1'b0}}, e_need};

  // SETTLED END
  // A group in one context is an orphan as a whole if its context was sealed or flushed
  // since the admissions, or its stream is disabled at the end. An abort or an orphan is
  // settled here: its blocks and descriptors go back as one chain each, and an abort
  // that is no orphan gives back its reservation in the record and the totals. Seals,
  // flushes and frees of the context cannot come between, because they follow the end.
  wire [BUF_GEN_W-1:0] grp_gen;
  wire [9:0] grp_count;
  wire [BLK_W-1:0] grp_blocks;
  wire [BLK_W-1:0] grp_first_blk;
  wire [BLK_W-1:0] grp_last_blk;
  wire [DESC_W-1:0] grp_first_desc;
  wire [DESC_W-1:0] grp_last_desc;
  wire grp_orphan = !cx_live || (cx_gen != grp_gen) || c1_stream_off;
  wire end_settle = c1_endop && c1_single_q && (!c1_commit_q || grp_orphan);
  wire end_unres = end_settle && !grp_orphan;
  wire end_keep = c1_commit_q || (c1_single_q && grp_orphan);
  // Nothing but the group's own admissions changes the counts of its context until an
  // end that is no orphan, so an abort restores the counts from before the group's first
  // admission and needs no subtraction behind the context RAM.
  // The copy is taken a cycle late, which keeps it off the admission decision.
  reg first_admit_q;
  reg [BUF_CCNT_W-1:0] c2_cnt_q;
  reg [BLK_W-1:0] c2_res_q;
  reg [BUF_CCNT_W-1:0] base_cnt_q;
  reg [BLK_W-1:0] base_res_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_admit_q <= 1'b0;
    end else begin
      first_admit_q <= admit && !pend_group;
    end
  end

  always @(posedge clk) begin
    c2_cnt_q <= cx_cnt;
    c2_res_q <= cx_res;
    if (first_admit_q) begin
      base_cnt_q <= c2_cnt_q;
      base_res_q <= c2_res_q;
    end
  end

  // seal and free
  // A seal carries its again bit in the commit bit, and its gate is a registered term,
  // so the state and tag compares stay the last logic in front of the record write.
  wire c1_again = c1_seal && c1_commit_q;
  wire seal_ok = c1_seal && !c1_commit_q && (cx_state == BUF_CTX_OPEN) && cx_tag_match;
  // A symbol whose context was free at its seal can take data again after a backward
  // step in a context that opens as usual. Its again walk then seals that context as a
  // seal would, and the credit is the buffer's own, since the release unit keeps the
  // empty seal's tag.
  wire again_open = (END_CREDIT == 0) && c1_again && (cx_state == BUF_CTX_OPEN) && cx_tag_match;
  wire again_ok = c1_again && (cx_state == BUF_CTX_SEALED) && cx_tag_match;
  wire free_ok = c1_free && (cx_state == BUF_CTX_SEALED);
  // A flush frees an open context at once and leaves a sealed one to the release unit.
  wire flush_ok = c1_flush && (cx_state == BUF_CTX_OPEN);
  wire flush_held = c1_flush && (cx_state == BUF_CTX_SEALED);

  // held data again
  // A sealed context that took data after a backward step hands it on at its again
  // walk, into the seal's own queued credit (or a new one if the seal queued none), or
  // at a flush pass, into the flush credit. Fragments of it not linked by then become
  // orphans, as at a seal. A free that still finds new data leaves it in the free record
  // for the pass if the stream is disabled, and queues it as a credit otherwise. No
  // reservation leaves the totals except through a credit.
  // The capture buffer refuses every open of a sealed context, so it has none of this.
  wire held_data = (END_CREDIT == 0) && has_new;
  wire credit_queued = cx_credit[CQF_CREDIT_TAG_W-1];
  wire again_new = again_ok && held_data;
  wire held_new = flush_held && held_data;
  wire free_new = free_ok && held_data;
  wire free_keep = free_new && c1_stream_off;
  wire free_push = free_new && !c1_stream_off;
  wire again_merge = again_new && credit_queued;
  wire again_push = again_new && !credit_queued;

  // A free of a disabled stream before the held release cycle drops the symbol unreleased.
  // The release unit voids only the seal credits it was told of, so the credit that an
  // again walk queued for a symbol sealed empty is left to the stream's pass, which voids
  // it into the flush credit. A free after that cycle is of a released symbol, and one
  // after the pass has gone by keeps the credit, due as queued.
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the top bits are used
  wire [31:0] held_age = time_now_lo - cx_release;
  /* verilator lint_on UNUSEDSIGNAL */
  wire free_visited;
  wire free_void = free_ok && c1_stream_off && held_age[31] && cx_credit[BUF_TG_OWN] &&
      credit_queued && !free_visited;
  wire flush_void = (END_CREDIT == 0) && c1_flush && !cx_live && cx_credit[BUF_TG_LEFT];
  wire flush_left = c1_flush && !cx_live && (held_data || cx_credit[BUF_TG_LEFT]);

  // New data freed with its stream enabled is due 8,192 cycles after the held release
  // cycle. A release cycle 2^28 cycles or more ahead is left from before a step back of
  // 2^29 or more, whose credits are due at the local time loaded plus 16,383. The free
  // comes after that step, so its own local time is used, which is never early.
  wire held_far = held_age[31] && (held_age[30:28] != 3'b111);
  wire [31:0] free_due = held_far ? time_now_lo + BUF_FAR_CREDIT_CYC :
      cx_release + CQF_CREDIT_CYC;
  // A drop acts only if the context still holds the symbol judged stale, of an enabled
  // stream. Its credit is queued like a seal's, due after that symbol's release cycle.
  wire drop_ok = c1_drop && (cx_state == BUF_CTX_OPEN) && (cx_gen == c1_gen_q) && !c1_stream_off;
  // A free, flush or drop acts on a live record, so its counts are taken raw, without the live gate.
  wire free_lists = (free_ok || flush_ok || drop_ok) && (raw_dcnt != {BUF_CCNT_W{1'b0}});

  // PENDING RING
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire marks_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wd_frag_start;
  wire [BLK_W-1:0] wd_frag_first;
  wire [DESC_W-1:0] wd_frag_desc;
  wire wd_frag_done;
  wire [BLK_W-1:0] wd_frag_last;
  wire ring_full;

  wire wd_frag_chain;

  cqf_buf_pend #(
      .BLK_W (BLK_W),
      .DESC_W(DESC_W),
      .GEN_W (BUF_GEN_W),
      .BG_W  (BUF_BG_W)
  ) u_pend (
      .clk           (clk),
      .rst_n         (rst_n),
      .pend_admit    (admit),
      .pend_ctx_in   (c1_ctx_q),
      .pend_gen_in   (cx_gen),
      .pend_need_in  (open_need),
      .pend_bytes_in (c1_bytes_q),
      .pend_desc_in  (c1_desc_q),
      .pend_full     (ring_full),
      .pend_room     (pend_room),
      .pend_group    (pend_group),
      .grp_ctx       (grp_ctx),
      .grp_single    (grp_single),
      .grp_gen       (grp_gen),
      .grp_count     (grp_count),
      .grp_blocks    (grp_blocks),
      .grp_first_blk (grp_first_blk),
      .grp_last_blk  (grp_last_blk),
      .grp_first_desc(grp_first_desc),
      .grp_last_desc (grp_last_desc),
      .wd_frag_start (wd_frag_start),
      .wd_frag_first (wd_frag_first),
      .wd_frag_desc  (wd_frag_desc),
      .wd_frag_done  (wd_frag_done),
      .wd_frag_last  (wd_frag_last),
      .pend_data_due (data_due),
      .wd_frag_chain (wd_frag_chain),
      .mark_push     (c1_endop && pend_group),
      .mark_slow     (c1_slow_q),
      .mark_commit   (c1_commit_q),
      .mark_void     (end_settle),
      .mark_room     (mark_room),
      .mark_check_ctx(drop_q ? drop_ctx_q : hd_ctx),
      .mark_hit      (mark_hit),
      .marks_idle    (marks_idle),
      .bg_valid      (bg_valid),
      .bg_take       (go_link),
      .bg_rec        (bg_rec),
      .bg_done       (end_step),
      .bg_done_last  (end_last)
  );

  // record update
  reg [BUF_CX_W-1:0] cx_next;
  always @(*) begin
    cx_next = cx_rec;
    if (c1_open) begin
      // a free context opens, a sealed one stays sealed
      cx_next[BUF_CX_STATE_LO+:2] = {cx_state[1], !cx_state[1]};
      cx_next[BUF_CX_TAG_LO+:BUF_TAG_W] = c1_tag_q;
      cx_next[BUF_CX_CNT_LO+:BUF_CCNT_W] = cx_live ? raw_cnt + 1'b1 : {{(BUF_CCNT_W - 1) {1'b0}}, 1'b1};
      cx_next[BUF_CX_RES_LO+:BLK_W] = cx_live ? raw_res + open_need_b : open_need_b;
      cx_next[BUF_CX_SCNT_LO+:BUF_CCNT_W] = cx_live ? raw_scnt : {BUF_CCNT_W{1'b0}};
      cx_next[BUF_CX_DCNT_LO+:BUF_CCNT_W] = cx_dcnt;
      cx_next[BUF_CX_CHAIN_LO+:BLK_W] = cx_chain;
    end
    if (e_unres) begin
      cx_next[BUF_CX_CNT_LO+:BUF_CCNT_W] = cx_live ? raw_cnt - 1'b1 : {BUF_CCNT_W{1'b1}};
      cx_next[BUF_CX_RES_LO+:BLK_W] = cx_live ? raw_res - e_need_b : {BLK_W{1'b0}} - e_need_b;
    end
    if (end_unres) begin
      cx_next[BUF_CX_CNT_LO+:BUF_CCNT_W] = base_cnt_q;
      cx_next[BUF_CX_RES_LO+:BLK_W] = base_res_q;
    end
    if (e_link) begin
      cx_next[BUF_CX_DCNT_LO+:BUF_CCNT_W] = cx_live ? raw_dcnt + 1'b1 :
          {{(BUF_CCNT_W - 1) {1'b0}}, 1'b1};
      cx_next[BUF_CX_DTAIL_LO+:DESC_W] = e_didx;
      cx_next[BUF_CX_BTAIL_LO+:BLK_W] = e_last;
      cx_next[BUF_CX_CHAIN_LO+:BLK_W] = cx_live ? raw_chain + e_need_b : e_need_b;
      if (!cx_has_desc) begin
        cx_next[BUF_CX_DHEAD_LO+:DESC_W] = e_didx;
        cx_next[BUF_CX_BHEAD_LO+:BLK_W]  = e_first;
      end
    end
    if (seal_ok || again_open || again_new || held_new) begin
      cx_next[BUF_CX_STATE_LO+:2] = BUF_CTX_SEALED;
      cx_next[BUF_CX_RES_LO+:BLK_W] = {BLK_W{1'b0}};
      cx_next[BUF_CX_SCNT_LO+:BUF_CCNT_W] = raw_cnt;
      cx_next[BUF_CX_GEN_LO+:BUF_GEN_W] = cx_gen + 1'b1;
    end
    if (free_ok || flush_ok || drop_ok || flush_left) begin
      cx_next = {BUF_CX_W{1'b0}};
      cx_next[BUF_CX_GEN_LO+:BUF_GEN_W] = ((free_ok && !free_new) || flush_left) ? cx_gen :
          cx_gen + 1'b1;
    end
    if (free_keep) begin
      cx_next[BUF_CX_CNT_LO+:BUF_CCNT_W]  = raw_cnt;
      cx_next[BUF_CX_SCNT_LO+:BUF_CCNT_W] = raw_scnt;
      cx_next[BUF_CX_RES_LO+:BLK_W]       = raw_res;
    end
  end

  assign ctx_wr_en   = init_q || admit || e_unres || end_unres || e_link || seal_ok || again_open ||
      free_ok || flush_ok || drop_ok || again_new || held_new || flush_left;
  assign ctx_wr_addr = init_q ? init_ctx_q : c1_ctx_q;
  assign ctx_wr_data = init_q ? {BUF_CX_W{1'b0}} : cx_next;

  // RELEASE CYCLES AND CREDIT TAGS
  // The downlink record also keeps the release cycle of the symbol held, from its first
  // admission, and the tag of the credit that its seal or again walk queued. Each sits in
  // a RAM of its own and is read and bypassed with the record. A tag left by a free is
  // cleared by the pass that voids it, and a pass that frees an open context clears
  // the tag too, so no stale one is left for a later pass.
  wire tag_write = seal_ok || again_open || again_push || free_ok || flush_left || flush_ok;
  reg [BUF_TG_W-1:0] credit_next;
  always @(*) begin
    credit_next = {BUF_TG_W{1'b0}};
    if (seal_ok || again_open) begin
      credit_next[CQF_CREDIT_TAG_W-1:0] = {cx_cnt != {BUF_CCNT_W{1'b0}}, credit_slot};
      credit_next[BUF_TG_OWN] = again_open;
    end else if (again_push) begin
      credit_next[CQF_CREDIT_TAG_W-1:0] = {1'b1, credit_slot};
      credit_next[BUF_TG_OWN] = 1'b1;
    end else if (free_ok) begin
      credit_next = cx_credit;
      credit_next[BUF_TG_LEFT] = free_void;
    end
  end
  wire [31:0] release_next = (c1_open && !cx_live) ? c1_release_q : cx_release;

  generate
    if (END_CREDIT == 0) begin : g_release
      wire [31:0] release_rd_data;
      reg  [31:0] chain_release_q;

      cqf_ram_1r1w #(
          .DEPTH (CQF_NUM_CTX),
          .WIDTH (32),
          .ADDR_W(CTX_W)
      ) u_release (
          .clk        (clk),
          .ram_wr_en  (init_q || admit),
          .ram_wr_addr(ctx_wr_addr),
          .ram_wr_data(init_q ? 32'd0 : release_next),
          .ram_rd_en  (issue),
          .ram_rd_addr(ctx_rd_addr),
          .ram_rd_data(release_rd_data)
      );

      always @(posedge clk) begin
        chain_release_q <= release_next;
      end

      assign cx_release = chained_q ? chain_release_q : release_rd_data;

      // The tags are read in every cycle and used only in stage 1, so the issue, which
      // arrives late and already drives the record's read, does not load this RAM.
      wire [BUF_TG_W-1:0] credit_rd_data;
      reg  [BUF_TG_W-1:0] chain_credit_q;

      cqf_ram_1r1w #(
          .DEPTH (CQF_NUM_CTX),
          .WIDTH (BUF_TG_W),
          .ADDR_W(CTX_W)
      ) u_credit_tag (
          .clk        (clk),
          .ram_wr_en  (init_q || tag_write),
          .ram_wr_addr(ctx_wr_addr),
          .ram_wr_data(init_q ? {BUF_TG_W{1'b0}} : credit_next),
          .ram_rd_en  (1'b1),
          .ram_rd_addr(ctx_rd_addr),
          .ram_rd_data(credit_rd_data)
      );

      always @(posedge clk) begin
        chain_credit_q <= tag_write ? credit_next : cx_credit;
      end

      assign cx_credit = chained_q ? chain_credit_q : credit_rd_data;
    end else begin : g_no_release
      /* verilator lint_off UNUSEDSIGNAL */  // the capture buffer keeps no release cycle
      wire [31:0] release_unused = release_next;
      wire [BUF_TG_W:0] credit_unused = {tag_write, credit_next};
      /* verilator lint_on UNUSEDSIGNAL */
      assign cx_release = 32'd0;
      assign cx_credit  = {BUF_TG_W{1'b0}};
    end
  endgenerate

  // STAGE REGISTERS
  reg [CQF_NUM_STREAM-1:0] en_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_seen_q <= {CQF_NUM_STREAM{1'b0}};
    end else begin
      en_seen_q <= flush_stream_en;
    end
  end

  reg [2:0] op_next;
  always @(*) begin
    if (go_link) begin
      op_next = OP_LINK;
    end else if (go_drop) begin
      op_next = OP_DROP;
    end else if (go_sweep) begin
      op_next = OP_SWEEP;
    end else if (at_end) begin
      op_next = OP_END;
    end else if (at_seal) begin
      op_next = OP_SEAL;
    end else if (at_free) begin
      op_next = OP_FREE;
    end else if (at_flush) begin
      op_next = OP_FLUSH;
    end else begin
      op_next = OP_OPEN;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_q            <= 1'b0;
      c1_op_q         <= OP_OPEN;
      c1_ctx_q        <= {CTX_W{1'b0}};
      c1_stream_hot_q <= {CQF_NUM_STREAM{1'b0}};
      c1_link_hot_q   <= {CQF_NUM_STREAM{1'b0}};
      chained_q       <= 1'b0;
      slow_hold_q     <= 1'b0;
      dirty_q         <= 1'b0;
    end else begin
      // The command issued behind an open that goes back to be replayed is cancelled.
      c1_q      <= issue && !(go_cmd && c1_conflict);
      chained_q <= issue && chain_hit;
      if (issue) begin
        c1_op_q  <= op_next;
        c1_ctx_q <= ctx_rd_addr;
      end
      c1_stream_hot_q <= {{(CQF_NUM_STREAM - 1) {1'b0}}, 1'b1} << base_rd_addr[CTX_W-1:4];
      c1_link_hot_q   <= {{(CQF_NUM_STREAM - 1) {1'b0}}, 1'b1} << bg_ctx[CTX_W-1:4];
      if (end_slow) begin
        slow_hold_q <= 1'b1;
      end else if (end_last && e_slow) begin
        slow_hold_q <= 1'b0;
      end
      // A disable, or a seal or flush of a context with fragments admitted since its
      // last linked end, can make orphans of the fragments waiting for an end.
      if (go_end) begin
        dirty_q <= 1'b0;
      end else if ((|(en_seen_q & ~flush_stream_en)) ||
                   ((seal_ok || again_open || flush_ok || drop_ok || again_new || held_new ||
                     free_new) &&
                    (raw_cnt != raw_dcnt))) begin
        dirty_q <= 1'b1;
      end
    end
  end

  // The held word is the record as the RAM keeps it. Without a write, cx_next differs from
  // the record only after a refused open and only in the fields an open sets, so the late
  // answer selects those fields alone.
  wire open_kept = c1_open && !admit;
  reg [BUF_CX_W-1:0] chain_next;
  always @(*) begin
    chain_next = cx_next;
    if (open_kept) begin
      chain_next[BUF_CX_STATE_LO+:2]        = cx_rec[BUF_CX_STATE_LO+:2];
      chain_next[BUF_CX_TAG_LO+:BUF_TAG_W]  = cx_rec[BUF_CX_TAG_LO+:BUF_TAG_W];
      chain_next[BUF_CX_CNT_LO+:BUF_CCNT_W]  = raw_cnt;
      chain_next[BUF_CX_RES_LO+:BLK_W]       = raw_res;
      chain_next[BUF_CX_SCNT_LO+:BUF_CCNT_W] = raw_scnt;
      chain_next[BUF_CX_DCNT_LO+:BUF_CCNT_W] = raw_dcnt;
      chain_next[BUF_CX_CHAIN_LO+:BLK_W]     = raw_chain;
    end
  end

  always @(posedge clk) begin
    chain_rec_q <= chain_next;
    if (go_cmd) begin
      c1_tag_q     <= hd_tag;
      c1_time_q    <= hd_time;
      c1_release_q <= hd_release;
      c1_late_q    <= hd_late;
      c1_judged_q  <= hd_judged;
      c1_bytes_q   <= hd_bytes;
      c1_desc_q    <= hd_desc;
      c1_commit_q  <= hd_commit;
      c1_slow_q    <= !end_fast;
      c1_single_q  <= grp_single && pend_group;
    end
    if (go_drop) begin
      c1_time_q <= drop_release_q;
      c1_gen_q  <= drop_gen_q;
    end
    if (go_sweep) begin
      c1_sweep_id_q <= sweep_id_q;
    end
    if (go_link) begin
      e_rec_q <= bg_rec;
    end
  end

  // STALE CONTEXTS
  wire [RP_W-1:0] conflict_entry = {
    BUF_CMD_OPEN,
    1'b0,
    1'b1,
    c1_late_q,
    c1_ctx_q,
    c1_tag_q,
    c1_time_q,
    c1_release_q,
    c1_bytes_q,
    c1_desc_q
  };

  // The capture buffer judges no open stale and sweeps nothing.
  generate
    if (END_CREDIT == 0) begin : g_stale
      cqf_buf_stale #(
          .ENTRY_W(RP_W)
      ) u_stale (
          .clk             (clk),
          .rst_n           (rst_n),
          .time_next_lo    (time_next_lo),
          .stl_conflict    (c1_conflict),
          .stl_open_entry  (conflict_entry),
          .stl_behind_entry(cmd_entry),
          .stl_arrival     (c1_time_q),
          .stl_ctx         (c1_ctx_q),
          .stl_cx_release  (cx_release),
          .stl_cx_gen      (cx_gen),
          .stl_cx_held     ((cx_state == BUF_CTX_OPEN) && !c1_stream_off),
          .stl_go_cmd      (go_cmd),
          .stl_go_drop     (go_drop),
          .stl_go_sweep    (go_sweep),
          .stl_swept       (c1_sweep),
          .stl_swept_id    (c1_sweep_id_q),
          .stl_replaying   (replaying),
          .stl_hold        (replay_hold),
          .stl_entry       (replay_entry),
          .stl_drop        (drop_q),
          .stl_drop_ctx    (drop_ctx_q),
          .stl_drop_gen    (drop_gen_q),
          .stl_drop_release(drop_release_q),
          .stl_sweep_force (sweep_force_q),
          .stl_sweep_id    (sweep_id_q),
          .stl_sweep_ctx   (sweep_ctx_q)
      );
    end else begin : g_no_stale
      /* verilator lint_off UNUSEDSIGNAL */
      wire [RP_W+1:0] stale_unused = {conflict_entry, c1_sweep, c1_sweep_id_q};
      /* verilator lint_on UNUSEDSIGNAL */
      assign replaying      = 1'b0;
      assign replay_hold    = 1'b0;
      assign replay_entry   = {RP_W{1'b0}};
      assign drop_q         = 1'b0;
      assign drop_ctx_q     = {CTX_W{1'b0}};
      assign drop_gen_q     = {BUF_GEN_W{1'b0}};
      assign drop_release_q = 32'd0;
      assign sweep_force_q  = 1'b0;
      assign sweep_id_q     = 1'b0;
      assign sweep_ctx_q    = {CTX_W{1'b0}};
    end
  endgenerate

  // ADMISSION AND RESERVATIONS
  cqf_buf_admit #(
      .BLOCKS    (BLOCKS),
      .END_CREDIT(END_CREDIT)
  ) u_admit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .adm_cmd_time        (cmd_time),
      .adm_replay_time     (rp_time),
      .adm_replaying       (replaying),
      .adm_cmd_bytes       (hd_bytes),
      .adm_c1_time         (c1_time_q),
      .adm_time_now_lo     (time_now_lo),
      .adm_cx_live         (cx_live),
      .adm_cx_tag_match    (cx_tag_match),
      .adm_cx_state        (cx_state),
      .adm_cx_cnt          (cx_cnt),
      .adm_cx_res          (cx_res),
      .adm_new_descs       (new_descs),
      .adm_ring_full       (ring_full),
      .adm_open            (c1_answer),
      .adm_late            (c1_late_q),
      .adm_seal            (seal_ok || again_open || drop_ok),
      .adm_again_push      (again_push || free_push),
      .adm_free_push       (free_push),
      .adm_free_due        (free_due),
      .adm_end_fast        (c1_endop && !c1_slow_q),
      .adm_end_keep        (end_keep),
      .adm_grp_descs       (grp_count),
      .adm_grp_blocks      (grp_blocks),
      .adm_end_step        (end_step && e_slow),
      .adm_end_last        (end_last && e_slow),
      .adm_end_blocks      (e_need_b),
      .adm_unreserve       (e_unres || end_unres),
      .adm_unreserve_blocks(c1_endop ? grp_blocks : e_need_b),
      .adm_unreserve_descs (c1_endop ? grp_count : 10'd1),
      .adm_apply_credit    (apply_cred),
      .adm_code            (open_code),
      .adm_need            (open_need),
      .adm_credit_ready    (credit_ready),
      .adm_credit_known    (credit_known),
      .adm_credit_stale    (credit_stale_q),
      .buf_used_blocks     (buf_used_blocks),
      .buf_peak_blocks     (buf_peak_blocks),
      .buf_irq_exhaust     (buf_irq_exhaust),
      .adm_apply_judged    (credit_judged),
      .adm_stream_off      (c1_stream_off),
      .adm_fl_valid        (fl_credit_valid),
      .adm_fl_ready        (fl_credit_ready),
      .adm_fl_data         (fl_credit_data),
      .adm_credit_slot     (credit_slot),
      .adm_void_start      (void_start),
      .adm_void_slot       (void_slot),
      .adm_void_busy       (void_busy),
      .adm_void_done       (void_done),
      .adm_void_hit        (void_hit),
      .adm_void_descs      (void_descs),
      .adm_void_blocks     (void_blocks),
      .adm_add_start       (add_start),
      .adm_add_slot        (add_slot),
      .adm_add_descs       (add_descs),
      .adm_add_blocks      (add_blocks),
      .adm_add_release     (add_release),
      .adm_add_done        (add_done),
      .adm_add_hit         (add_hit)
  );

  // FLUSH
  cqf_buf_flush #(
      .VOIDS((END_CREDIT == 0) ? 1 : 0)
  ) u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .fl_stream_en   (flush_stream_en),
      .fl_rel_busy    (flush_rel_busy),
      .fl_seal_valid  (rd_seal_valid),
      .fl_seal_stream (rd_seal_ctx[CTX_W-1:4]),
      .fl_time_lo     (time_now_lo),
      .fl_req_valid   (fl_req_valid),
      .fl_req_ready   (fl_req_ready),
      .fl_req_ctx     (fl_req_ctx),
      .fl_op_valid    (c1_flush),
      .fl_op_open     (flush_ok),
      .fl_op_held     (flush_held),
      .fl_op_left     (flush_left),
      .fl_op_void     (flush_void),
      .fl_op_descs    (new_descs),
      .fl_op_blocks   (raw_res),
      .fl_freed       (free_ok),
      .fl_freed_ctx   (c1_ctx_q),
      .fl_freed_passed(free_visited),
      .fl_credit_valid(fl_credit_valid),
      .fl_credit_ready(fl_credit_ready),
      .fl_credit_data (fl_credit_data),
      .fl_busy        (buf_flush_busy),
      .fl_void_hold   (void_hold),
      .fl_void_add    (void_done && void_hit && !own_done),
      .fl_own_done    (own_done),
      .fl_own_hit     (void_hit),
      .fl_void_stream (void_stream),
      .fl_void_descs  (void_descs),
      .fl_void_blocks (void_blocks),
      .fl_void_full   (void_full)
  );

  // RESPONSES
  reg       rsp_valid_q;
  reg [2:0] rsp_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_code_q  <= BUF_RSP_OK;
    end else begin
      rsp_valid_q <= c1_answer;
      if (c1_answer) begin
        rsp_code_q <= open_code;
      end
    end
  end

  assign wr_rsp_valid = rsp_valid_q;
  assign wr_rsp_code  = rsp_code_q;

  // STORAGE
  // A return comes from a free, a flush, a settled end or a fragment, never two, so its
  // fields are picked by the operation alone and only the valid waits for the record.
  wire free_sel = c1_free || c1_flush || c1_drop;
  wire blk_lk_eng = e_link && cx_has_desc;
  wire blk_ret_valid = e_return || free_lists || end_settle;
  wire [BLK_W-1:0] blk_ret_head = free_sel ? cx_bhead : (c1_endop ? grp_first_blk : e_first);
  wire [BLK_W-1:0] blk_ret_tail = free_sel ? cx_btail : (c1_endop ? grp_last_blk : e_last);
  wire [BLK_W:0] blk_ret_count = free_sel ? {1'b0, raw_chain} :
      (c1_endop ? {1'b0, grp_blocks} : {1'b0, e_need_b});
  wire [DESC_W-1:0] desc_ret_head = free_sel ? cx_dhead : (c1_endop ? grp_first_desc : e_didx);
  wire [DESC_W-1:0] desc_ret_tail = free_sel ? cx_dtail : (c1_endop ? grp_last_desc : e_didx);
  wire [DESC_W:0] desc_ret_count = free_sel ? {{(DESC_W + 1 - BUF_CCNT_W) {1'b0}}, raw_dcnt} :
      (c1_endop ? {{(DESC_W - 9) {1'b0}}, grp_count} : {{DESC_W{1'b0}}, 1'b1});

  wire [BUF_RDESC_W-1:0] info_wr_data = {e_bytes_q, e_first, e_desc_q};
  wire walk_empty = !(seal_ok || again_ok || again_open) || !cx_has_desc;

  cqf_buf_store #(
      .BLOCKS(BLOCKS),
      .BLK_W (BLK_W),
      .DESC_W(DESC_W)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .st_open           (!init_q),
      .wr_data_valid     (wr_data_valid),
      .wr_data_ready     (wr_data_ready),
      .wr_data           (wr_data),
      .wr_data_last      (wr_data_last),
      .st_frag_avail     (data_due),
      .st_frag_chain     (wd_frag_chain),
      .st_frag_start     (wd_frag_start),
      .st_frag_first     (wd_frag_first),
      .st_frag_desc      (wd_frag_desc),
      .st_frag_done      (wd_frag_done),
      .st_frag_last      (wd_frag_last),
      .st_link_busy      (wd_link_busy),
      .st_blk_link_valid (blk_lk_eng),
      .st_blk_link_addr  (cx_btail),
      .st_blk_link_data  (e_first),
      .st_blk_ret_valid  (blk_ret_valid),
      .st_blk_ret_head   (blk_ret_head),
      .st_blk_ret_tail   (blk_ret_tail),
      .st_blk_ret_count  (blk_ret_count),
      .st_desc_link_valid(blk_lk_eng),
      .st_desc_link_addr (cx_dtail),
      .st_desc_link_data (e_didx),
      .st_desc_ret_valid (blk_ret_valid),
      .st_desc_ret_head  (desc_ret_head),
      .st_desc_ret_tail  (desc_ret_tail),
      .st_desc_ret_count (desc_ret_count),
      .st_info_wr_en     (e_link),
      .st_info_wr_addr   (e_didx),
      .st_info_wr_data   (info_wr_data),
      .st_walk_start     (c1_seal),
      .st_walk_empty     (walk_empty),
      .st_walk_head      (cx_dhead),
      .st_walk_count     (cx_dcnt),
      .st_walk_busy      (walk_busy),
      .rd_desc_valid     (rd_desc_valid),
      .rd_desc_ready     (rd_desc_ready),
      .rd_desc_data      (rd_desc_data),
      .rd_desc_last      (rd_desc_last),
      .rd_desc_empty     (rd_desc_empty),
      .rd_blk_req_valid  (rd_blk_req_valid),
      .rd_blk_req_ready  (rd_blk_req_ready),
      .rd_blk_req_addr   (rd_blk_req_addr),
      .rd_blk_valid      (rd_blk_valid),
      .rd_blk_ready      (rd_blk_ready),
      .rd_blk_data       (rd_blk_data),
      .rd_blk_next       (rd_blk_next)
  );

  // OPEN COUNTS
  // Both counts are formed ahead of the answer, which comes late in stage 1.
  wire [BUF_RING_W:0] undecided_more = undecided_q + {{BUF_RING_W{1'b0}}, take_open};
  wire [BUF_RING_W:0] undecided_less = undecided_q - {{BUF_RING_W{1'b0}}, !take_open};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q  <= {(BUF_RING_W + 1) {1'b0}};
      undecided_q <= {(BUF_RING_W + 1) {1'b0}};
    end else begin
      inflight_q <= inflight_q + {{BUF_RING_W{1'b0}}, take_open}
                    - {{BUF_RING_W{1'b0}}, (c1_answer && !admit) || (end_step && !e_void)}
                    - (end_settle ? {1'b0, grp_count} : {(BUF_RING_W + 1) {1'b0}});
      undecided_q <= c1_answer ? undecided_less : undecided_more;
    end
  end

  // SEAL CREDIT TAG AND VOIDS
  // The tag is taken in the seal's stage 1 and holds for its whole descriptor stream,
  // because the next seal waits for the walk to end.
  generate
    if (END_CREDIT == 0) begin : g_void
      reg [CQF_CREDIT_TAG_W-1:0] seal_credit_q;
      reg [5:0] void_stream_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seal_credit_q <= {CQF_CREDIT_TAG_W{1'b0}};
        end else if (c1_seal) begin
          seal_credit_q <= (seal_ok && (cx_cnt != {BUF_CCNT_W{1'b0}})) ? {1'b1, credit_slot} :
              {CQF_CREDIT_TAG_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (void_start) begin
          void_stream_q <= rd_void_stream;
        end
      end

      // A pass's void of an again walk's credit goes ahead of the next notice, and its
      // counts go to the pass and not to the table.
      reg own_wait_q;
      reg own_run_q;
      reg [CQF_DESC_IDX_W-1:0] own_slot_q;

      assign own_start = own_wait_q && !void_busy && !add_wait;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          own_wait_q <= 1'b0;
          own_run_q  <= 1'b0;
        end else begin
          if (flush_void) begin
            own_wait_q <= 1'b1;
          end else if (own_start) begin
            own_wait_q <= 1'b0;
          end
          if (own_start) begin
            own_run_q <= 1'b1;
          end else if (void_done) begin
            own_run_q <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (flush_void) begin
          own_slot_q <= cx_credit[CQF_DESC_IDX_W-1:0];
        end
      end

      assign rd_desc_credit = seal_credit_q;
      assign void_stream = void_stream_q;
      assign rd_void_ready = !init_q && !void_busy && !void_full && !add_wait && !own_wait_q;
      assign void_start = (rd_void_valid && rd_void_ready) || own_start;
      assign void_slot = own_wait_q ? own_slot_q : rd_void_slot;
      assign own_done = own_run_q && void_done;
      assign own_wait = own_wait_q;
      assign void_hold = void_busy;

      // An add waits for a void under way and holds back the next void notice. Seals,
      // frees and drops wait until it is done, so that a credit it has to push in place
      // of a missed one never meets theirs, and there is never a second add.
      reg add_wait_q;
      reg add_run_q;
      reg [CQF_DESC_IDX_W-1:0] add_slot_q;
      reg [BUF_CCNT_W-1:0] add_descs_q;
      reg [BLK_W-1:0] add_blocks_q;
      reg [31:0] add_release_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          add_wait_q <= 1'b0;
          add_run_q  <= 1'b0;
        end else begin
          if (again_merge) begin
            add_wait_q <= 1'b1;
          end else if (add_done) begin
            add_wait_q <= 1'b0;
          end
          if (add_start) begin
            add_run_q <= 1'b1;
          end else if (add_done) begin
            add_run_q <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (again_merge) begin
          add_slot_q    <= cx_credit[CQF_DESC_IDX_W-1:0];
          add_descs_q   <= new_descs;
          add_blocks_q  <= cx_res;
          add_release_q <= c1_time_q;
        end
      end

      assign add_wait = add_wait_q;
      assign add_start = add_wait_q && !add_run_q && !void_busy;
      assign add_slot = add_slot_q;
      assign add_descs = {{(10 - BUF_CCNT_W) {1'b0}}, add_descs_q};
      assign add_blocks = add_blocks_q;
      assign add_release = add_release_q;
    end else begin : g_no_void
      /* verilator lint_off UNUSEDSIGNAL */  // the capture buffer queues no seal credits
      wire [2*CQF_DESC_IDX_W+11:0] void_unused = {
        credit_slot,
        rd_void_valid,
        rd_void_slot,
        rd_void_stream,
        void_full,
        void_busy,
        again_merge,
        add_done,
        flush_void
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign rd_desc_credit = {CQF_CREDIT_TAG_W{1'b0}};
      assign rd_void_ready = 1'b0;
      assign void_start = 1'b0;
      assign void_hold = 1'b0;
      assign void_stream = 6'd0;
      assign void_slot = {CQF_DESC_IDX_W{1'b0}};
      assign own_done = 1'b0;
      assign own_wait = 1'b0;
      assign own_start = 1'b0;
      assign add_wait = 1'b0;
      assign add_start = 1'b0;
      assign add_slot = {CQF_DESC_IDX_W{1'b0}};
      assign add_descs = 10'd0;
      assign add_blocks = {BLK_W{1'b0}};
      assign add_release = 32'd0;
    end
  endgenerate

endmodule
