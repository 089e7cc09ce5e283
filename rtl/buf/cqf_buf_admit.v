// Buffer admission of opens against the block and descriptor reservations, and their credits.
module cqf_buf_admit #(
    parameter integer BLOCKS     = 6144,
    parameter integer END_CREDIT = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] adm_cmd_time,          // queue head
    input  wire [31:0] adm_replay_time,       // replayed open, taken while adm_replaying
    input  wire        adm_replaying,
    input  wire [31:0] adm_c1_time,           // the time field of the command in stage 1
    input  wire [13:0] adm_cmd_bytes,
    input  wire [31:0] adm_time_now_lo,
    input  wire        adm_cx_live,
    input  wire        adm_cx_tag_match,
    input  wire [ 1:0] adm_cx_state,
    input  wire [ 6:0] adm_cx_cnt,
    input  wire [12:0] adm_cx_res,
    input  wire [ 6:0] adm_new_descs,         // admitted descriptors not yet in a queued credit
    input  wire        adm_ring_full,
    input  wire        adm_open,
    input  wire        adm_late,              // the open arrived at or after its symbol's seal
    input  wire        adm_seal,
    input  wire        adm_again_push,        // new data of a sealed context with no queued credit
    input  wire        adm_free_push,         // the push is a free's, due as below
    input  wire [31:0] adm_free_due,
    input  wire        adm_end_fast,          // settled or linked in the background
    input  wire        adm_end_keep,          // the group keeps its reservation
    input  wire [ 9:0] adm_grp_descs,         // admitted since the last end
    input  wire [12:0] adm_grp_blocks,
    input  wire        adm_end_step,
    input  wire        adm_end_last,
    input  wire [12:0] adm_end_blocks,
    input  wire        adm_unreserve,
    input  wire [12:0] adm_unreserve_blocks,
    input  wire [ 9:0] adm_unreserve_descs,
    input  wire        adm_apply_credit,
    output reg  [ 2:0] adm_code,
    output wire [ 8:0] adm_need,
    output wire        adm_credit_ready,
    output wire        adm_credit_known,
    output wire        adm_credit_stale,
    output wire [12:0] buf_used_blocks,
    output wire [12:0] buf_peak_blocks,
    output wire        buf_irq_exhaust,
    input  wire        adm_apply_judged,
    input  wire        adm_stream_off,
    input  wire        adm_fl_valid,
    output wire        adm_fl_ready,
    input  wire [56:0] adm_fl_data,
    output wire [10:0] adm_credit_slot,       // slot of the next seal credit
    input  wire        adm_void_start,
    input  wire [10:0] adm_void_slot,
    output wire        adm_void_busy,
    output wire        adm_void_done,
    output wire        adm_void_hit,
    output wire [ 9:0] adm_void_descs,
    output wire [12:0] adm_void_blocks,
    input  wire        adm_add_start,
    input  wire [10:0] adm_add_slot,
    input  wire [ 9:0] adm_add_descs,
    input  wire [12:0] adm_add_blocks,
    input  wire [31:0] adm_add_release,
    output wire        adm_add_done,
    output wire        adm_add_hit
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_buf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BLK_W = CQF_BLK_IDX_W;
  localparam integer DESC_W = CQF_DESC_IDX_W;
  localparam [BUF_TOT_W-1:0] BLOCKS_C = BLOCKS[BUF_TOT_W-1:0];
  localparam [BUF_TOT_W-1:0] DESCS_C = CQF_NUM_DESC[BUF_TOT_W-1:0];
  localparam [BUF_CCNT_W-1:0] CTX_DESC_MAX = CQF_CTX_DESC_MAX[BUF_CCNT_W-1:0];

  // CREDIT HEAD
  wire credq_head_valid;
  wire [BUF_CR_W-1:0] credq_head;
  wire credq_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [DESC_W:0] credq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] credit_due = credq_head[BUF_CR_DUE_LO+:32];
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the modular difference is used
  wire [31:0] credit_age = adm_cmd_time - credit_due;
  wire [31:0] credit_age_rp = adm_replay_time - credit_due;
  /* verilator lint_on UNUSEDSIGNAL */

  // FLUSH CREDIT HEAD
  // Flush credits are due in the order of their disabling writes, so they keep a queue
  // of their own beside the seal credits, and an open takes every due head of both.
  wire flq_head_valid;
  wire [BUF_FC_W-1:0] flq_head;
  wire flq_empty;
  wire [BUF_FLQ_AW:0] flq_count;
  wire [31:0] flush_due = flq_head[BUF_FC_DUE_LO+:32];
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the modular difference is used
  wire [31:0] flush_age = adm_cmd_time - flush_due;
  wire [31:0] flush_age_rp = adm_replay_time - flush_due;
  /* verilator lint_on UNUSEDSIGNAL */

  // Both heads of the engine are compared and the replay state picks a sign. The pick is
  // an AND-OR and not a mux, so that synthesis does not merge the subtractions again.
  wire seal_ready = credq_head_valid && ((adm_replaying && !credit_age_rp[31]) ||
      (!adm_replaying && !credit_age[31]));
  wire flush_ready = flq_head_valid && ((adm_replaying && !flush_age_rp[31]) ||
      (!adm_replaying && !flush_age[31]));
  assign adm_credit_ready = seal_ready || flush_ready;
  // A credit on its way into the queue matters only when the queue is empty, because
  // credits return from the head alone.
  reg credit_push_q;
  assign adm_credit_known = (credq_head_valid || (credq_empty && !credit_push_q)) &&
                            (flq_empty || flq_head_valid);
  assign adm_fl_ready = (flq_count != BUF_FLQ_DEPTH[BUF_FLQ_AW:0]);

  // A credit no open has taken is returned CQF_CREDIT_MARGIN after it fell due, so its
  // age never reaches the sign bit and the status falls while no fragment arrives. The
  // compare is registered, which holds because the head only moves on a pop.
  wire [31:0] credit_lag = adm_time_now_lo - credit_due;
  wire credit_overdue = !credit_lag[31] && (credit_lag >= CQF_CREDIT_MARGIN);
  wire [31:0] flush_lag = adm_time_now_lo - flush_due;
  wire flush_overdue = !flush_lag[31] && (flush_lag >= CQF_CREDIT_MARGIN);
  reg seal_stale_q;
  reg flush_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_stale_q  <= 1'b0;
      flush_stale_q <= 1'b0;
    end else begin
      seal_stale_q  <= credq_head_valid && !adm_apply_credit && credit_overdue;
      flush_stale_q <= flq_head_valid && !adm_apply_credit && flush_overdue;
    end
  end

  assign adm_credit_stale = seal_stale_q || flush_stale_q;

  wire pop_seal = adm_apply_credit && (adm_apply_judged ? seal_ready : seal_stale_q);
  wire pop_flush = adm_apply_credit && !pop_seal;

  // OPEN CHECK
  reg [BUF_TOT_W-1:0] res_blocks_q;
  reg [BUF_TOT_W-1:0] res_descs_q;
  reg [BLK_W-1:0] peak_q;

  // The head command stays in place from stage 0 to stage 1, so its block count is
  // formed in stage 0 and the check starts from a register.
  reg [BUF_NEED_W-1:0] need_q;

  always @(posedge clk) begin
    need_q <= {1'b0, adm_cmd_bytes[BUF_BYTES_W-1:BUF_BLK_SHIFT]} +
              {{(BUF_NEED_W - 1) {1'b0}}, |adm_cmd_bytes[BUF_BLK_SHIFT-1:0]};
  end

  assign adm_need = need_q;
  wire [BUF_TOT_W-1:0] blocks_after = res_blocks_q + {{(BUF_TOT_W - BUF_NEED_W) {1'b0}}, adm_need};

  // A disabled stream takes no fragment, and the refusal counts as a seal. A downlink
  // context sealed with the same symbol is refused by time alone, because after a
  // backward step its seal cycle comes again and the data before it joins the held
  // context. The capture buffer has no seal time and refuses by state.
  wire sealed_by_state = (END_CREDIT != 0) && (adm_cx_state == BUF_CTX_SEALED);

  always @(*) begin
    if (adm_stream_off) begin
      adm_code = BUF_RSP_CTX_SEALED;
    end else if (adm_cx_live && !adm_cx_tag_match) begin
      adm_code = BUF_RSP_CTX_BUSY;
    end else if (adm_late || sealed_by_state) begin
      adm_code = BUF_RSP_CTX_SEALED;
    end else if ((adm_cx_cnt >= CTX_DESC_MAX) || adm_ring_full) begin
      adm_code = BUF_RSP_DESC_LIMIT;
    end else if (blocks_after > BLOCKS_C) begin
      adm_code = BUF_RSP_EXHAUST;
    end else if (res_descs_q >= DESCS_C) begin
      adm_code = BUF_RSP_DESC_EMPTY;
    end else begin
      adm_code = BUF_RSP_OK;
    end
  end

  wire                admit = adm_open && (adm_code == BUF_RSP_OK);

  // CREDIT QUEUE
  // Sized for the descriptor pool: every queued credit still holds at least one reserved
  // descriptor, so the queue cannot overflow.
  wire                credit_push;
  wire [BUF_CR_W-1:0] credit_new;
  // Both due times are formed and one is picked after the adds, because the free's
  // choice comes from the record.
  wire [        31:0] seal_due = adm_c1_time + CQF_CREDIT_CYC;
  wire [        31:0] credit_new_due = ((END_CREDIT == 0) && adm_free_push) ? adm_free_due :
      seal_due;

  // An add that finds its credit gone (a forward step let it fall due before the again
  // walk) queues its counts as a credit of their own, due as the one it missed.
  wire add_miss = adm_add_done && !adm_add_hit;

  generate
    if (END_CREDIT != 0) begin : g_end_credit
      // End group total
      // The fragments of one end are credited together, due after the time that the end
      // carries. An end that is settled at once or linked in the background keeps every
      // fragment it admitted or none, so its total is the sum since the last end. An end
      // held in front of the commands sums the fragments that keep their reservation as
      // it goes and queues the total after its last one.
      reg [BUF_CR_DESC_W-1:0] grp_descs_q;
      reg [BLK_W-1:0] grp_blocks_q;
      // The sums with the fragment are formed ahead of its orphan check, which picks one.
      wire grp_keep = adm_end_step && !adm_unreserve;
      wire [BUF_CR_DESC_W-1:0] grp_descs_more = grp_descs_q + 1'b1;
      wire [BLK_W-1:0] grp_blocks_more = grp_blocks_q + adm_end_blocks;
      wire [BUF_CR_DESC_W-1:0] grp_descs = grp_keep ? grp_descs_more : grp_descs_q;
      wire [BLK_W-1:0] grp_blocks = grp_keep ? grp_blocks_more : grp_blocks_q;
      wire step_any = grp_keep ? (grp_descs_more != {BUF_CR_DESC_W{1'b0}}) :
          (grp_descs_q != {BUF_CR_DESC_W{1'b0}});
      wire step_push = adm_end_last && step_any;
      wire fast_push = adm_end_fast && adm_end_keep && (adm_grp_descs != {BUF_CR_DESC_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grp_descs_q  <= {BUF_CR_DESC_W{1'b0}};
          grp_blocks_q <= {BLK_W{1'b0}};
        end else begin
          if (adm_end_step) begin
            grp_descs_q  <= adm_end_last ? {BUF_CR_DESC_W{1'b0}} : grp_descs;
            grp_blocks_q <= adm_end_last ? {BLK_W{1'b0}} : grp_blocks;
          end
        end
      end

      assign credit_push = step_push || fast_push;
      assign credit_new  = adm_end_fast ? {adm_grp_descs, adm_grp_blocks, credit_new_due} :
          {grp_descs, grp_blocks, credit_new_due};

      /* verilator lint_off UNUSEDSIGNAL */  // a seal credits nothing here
      wire [54:0] seal_unused = {
        adm_seal, adm_again_push, adm_cx_res, adm_new_descs, add_miss, adm_add_release
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_seal_credit
      assign credit_push = (adm_seal && (adm_cx_cnt != {BUF_CCNT_W{1'b0}})) || adm_again_push ||
          add_miss;
      assign credit_new = add_miss ?
          {adm_add_descs, adm_add_blocks, adm_add_release + CQF_CREDIT_CYC} :
          {{(BUF_CR_DESC_W - BUF_CCNT_W) {1'b0}}, adm_new_descs, adm_cx_res, credit_new_due};

      /* verilator lint_off UNUSEDSIGNAL */  // ends credit nothing here
      wire [39:0] end_unused = {
        adm_end_fast,
        adm_end_keep,
        adm_grp_descs,
        adm_grp_blocks,
        adm_end_step,
        adm_end_last,
        adm_end_blocks
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // The push is registered, because the seal check and the record select that decide
  // it do not fit in front of the queue's counts. Opens wait for it (adm_credit_known).
  // The credit itself is registered in every cycle, so the late push stays off its
  // enables.
  reg [BUF_CR_W-1:0] credit_new_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_push_q <= 1'b0;
    end else begin
      credit_push_q <= credit_push;
    end
  end

  always @(posedge clk) begin
    credit_new_q <= credit_new;
  end

  // The credit of a seal in stage 1 is pushed in the next cycle, behind any push
  // under way.
  wire [DESC_W-1:0] credq_wr_addr;
  wire [BUF_CR_W-BUF_CR_BLK_LO-1:0] void_take;

  assign adm_credit_slot = credq_wr_addr + {{(DESC_W - 1) {1'b0}}, credit_push_q};

  cqf_buf_credq #(
      .DEPTH  (CQF_NUM_DESC),
      .ADDR_W (DESC_W),
      .WIDTH  (BUF_CR_W),
      .VOIDS  ((END_CREDIT == 0) ? 1 : 0),
      .KEEP_W (BUF_CR_BLK_LO),
      .LEFT_LO(BUF_CR_DESC_LO)
  ) u_credq (
      .clk             (clk),
      .rst_n           (rst_n),
      .credq_push      (credit_push_q),
      .credq_push_data (credit_new_q),
      .credq_wr_addr   (credq_wr_addr),
      .credq_head_valid(credq_head_valid),
      .credq_head_data (credq_head),
      .credq_pop       (pop_seal),
      .credq_empty     (credq_empty),
      .credq_count     (credq_count),
      .credq_void_start(adm_void_start),
      .credq_void_slot (adm_void_slot),
      .credq_void_busy (adm_void_busy),
      .credq_void_done (adm_void_done),
      .credq_void_hit  (adm_void_hit),
      .credq_void_take (void_take),
      .credq_add_start (adm_add_start),
      .credq_add_slot  (adm_add_slot),
      .credq_add_counts({adm_add_descs, adm_add_blocks}),
      .credq_add_done  (adm_add_done),
      .credq_add_hit   (adm_add_hit)
  );

  assign {adm_void_descs, adm_void_blocks} = void_take;

  // Flush credits are never voided.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUF_FLQ_AW-1:0] flq_wr_addr;
  wire flq_void_busy;
  wire flq_void_done;
  wire flq_void_hit;
  wire [BUF_FC_W-BUF_FC_BLK_LO-1:0] flq_void_take;
  wire flq_add_done;
  wire flq_add_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_buf_credq #(
      .DEPTH (BUF_FLQ_DEPTH),
      .ADDR_W(BUF_FLQ_AW),
      .WIDTH (BUF_FC_W)
  ) u_flq (
      .clk             (clk),
      .rst_n           (rst_n),
      .credq_push      (adm_fl_valid && adm_fl_ready),
      .credq_push_data (adm_fl_data),
      .credq_wr_addr   (flq_wr_addr),
      .credq_head_valid(flq_head_valid),
      .credq_head_data (flq_head),
      .credq_pop       (pop_flush),
      .credq_empty     (flq_empty),
      .credq_count     (flq_count),
      .credq_void_start(1'b0),
      .credq_void_slot ({BUF_FLQ_AW{1'b0}}),
      .credq_void_busy (flq_void_busy),
      .credq_void_done (flq_void_done),
      .credq_void_hit  (flq_void_hit),
      .credq_void_take (flq_void_take),
      .credq_add_start (1'b0),
      .credq_add_slot  ({BUF_FLQ_AW{1'b0}}),
      .credq_add_counts({(BUF_FC_W - BUF_FC_BLK_LO) {1'b0}}),
      .credq_add_done  (flq_add_done),
      .credq_add_hit   (flq_add_hit)
  );

  // RESERVATION TOTALS
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [BUF_TOT_W-1:0] cred_blocks = pop_flush ? {1'b0, flq_head[BUF_FC_BLK_LO+:BLK_W]}
                                               : {1'b0, credq_head[BUF_CR_BLK_LO+:BLK_W]};
  wire [BUF_TOT_W-1:0] cred_descs = pop_flush ?
      {{(BUF_TOT_W - DESC_W - 1) {1'b0}}, flq_head[BUF_FC_DESC_LO+:DESC_W+1]} :
      {{(BUF_TOT_W - BUF_CR_DESC_W) {1'b0}}, credq_head[BUF_CR_DESC_LO+:BUF_CR_DESC_W]};
  /* verilator lint_on UNUSEDSIGNAL */
  // The totals less either head are formed ahead of the credit compare, which picks one
  // by an AND-OR, so that synthesis does not merge the subtractions behind it.
  wire [BUF_TOT_W-1:0] blocks_less_seal = res_blocks_q - {1'b0, credq_head[BUF_CR_BLK_LO+:BLK_W]};
  wire [BUF_TOT_W-1:0] blocks_less_flush = res_blocks_q - {1'b0, flq_head[BUF_FC_BLK_LO+:BLK_W]};
  wire [BUF_TOT_W-1:0] descs_less_seal = res_descs_q -
      {{(BUF_TOT_W - BUF_CR_DESC_W) {1'b0}}, credq_head[BUF_CR_DESC_LO+:BUF_CR_DESC_W]};
  wire [BUF_TOT_W-1:0] descs_less_flush = res_descs_q -
      {{(BUF_TOT_W - DESC_W - 1) {1'b0}}, flq_head[BUF_FC_DESC_LO+:DESC_W+1]};
  wire [BUF_TOT_W-1:0] blocks_less_cred = ({BUF_TOT_W{pop_flush}} & blocks_less_flush) |
      ({BUF_TOT_W{!pop_flush}} & blocks_less_seal);
  wire [BUF_TOT_W-1:0] descs_less_cred = ({BUF_TOT_W{pop_flush}} & descs_less_flush) |
      ({BUF_TOT_W{!pop_flush}} & descs_less_seal);
  reg exhaust_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_blocks_q <= {BUF_TOT_W{1'b0}};
      res_descs_q  <= {BUF_TOT_W{1'b0}};
      peak_q       <= {BLK_W{1'b0}};
      exhaust_q    <= 1'b0;
    end else begin
      exhaust_q <= adm_open && ((adm_code == BUF_RSP_EXHAUST) || (adm_code == BUF_RSP_DESC_EMPTY));
      if (adm_apply_credit) begin
        res_blocks_q <= blocks_less_cred;
        res_descs_q  <= descs_less_cred;
      end else if (admit) begin
        res_blocks_q <= blocks_after;
        res_descs_q  <= res_descs_q + 1'b1;
        if (blocks_after[BLK_W-1:0] > peak_q) begin
          peak_q <= blocks_after[BLK_W-1:0];
        end
      end else if (adm_unreserve) begin
        res_blocks_q <= res_blocks_q - {1'b0, adm_unreserve_blocks};
        res_descs_q  <= res_descs_q - {{(BUF_TOT_W - 10) {1'b0}}, adm_unreserve_descs};
      end
    end
  end

  assign buf_used_blocks = res_blocks_q[BLK_W-1:0];
  assign buf_peak_blocks = peak_q;
  assign buf_irq_exhaust = exhaust_q;

endmodule
