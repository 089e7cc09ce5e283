// Release unit: streams every enabled downlink symbol to the beamformer on its release cycle.
module cqf_rel (
    input wire clk,
    input wire rst_n,
    input wire [63:0] cfg_stream_dl_en,
    input wire [575:0] cfg_stream_dl_nprb,
    input wire [1279:0] cfg_latency_dl,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] time_next,  // release arithmetic is modulo 2^32
    /* verilator lint_on UNUSEDSIGNAL */
    input wire time_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] time_sym_stb,  // the sweep reads the published symbol instead
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [47:0] time_sym_abs,
    input wire [47:0] time_sym_aslot,
    input wire [95:0] time_sym_air,
    input wire [17:0] time_sym_pos,
    input wire [11:0] time_sym_subframe,
    input wire [11:0] time_sym_slot,
    input wire [11:0] time_sym_symbol,
    input wire [23:0] time_sym_frame,
    input wire time_step_stb,
    input wire [63:0] time_step_size,
    output wire rd_seal_valid,
    input wire rd_seal_ready,
    output wire rd_seal_again,
    output wire [9:0] rd_seal_ctx,
    output wire [15:0] rd_seal_tag,
    output wire [31:0] rd_seal_release,
    input wire rd_desc_valid,
    output wire rd_desc_ready,
    input wire [79:0] rd_desc_data,
    input wire rd_desc_last,
    input wire rd_desc_empty,
    input wire [11:0] rd_desc_credit,
    output wire rd_blk_req_valid,
    input wire rd_blk_req_ready,
    output wire [12:0] rd_blk_req_addr,
    input wire rd_blk_valid,
    output wire rd_blk_ready,
    input wire [511:0] rd_blk_data,
    input wire [12:0] rd_blk_next,
    output wire rd_free_valid,
    input wire rd_free_ready,
    output wire [9:0] rd_free_ctx,
    output wire rd_void_valid,
    input wire rd_void_ready,
    output wire [10:0] rd_void_slot,
    output wire [5:0] rd_void_stream,
    output wire rel_retire_valid,
    output wire [5:0] rel_retire_stream,
    output wire [15:0] rel_retire_slot,
    output wire bf_tvalid,
    input wire bf_tready,
    output wire [127:0] bf_tdata,
    output wire bf_first,
    output wire bf_tlast,
    output wire [5:0] bf_stream,
    output wire [1:0] bf_mu,
    output wire [7:0] bf_frame,
    output wire [3:0] bf_subframe,
    output wire [3:0] bf_slot,
    output wire [3:0] bf_symbol,
    output wire [8:0] bf_prb,
    output wire [14:0] bf_beam,
    output reg rel_ev_valid,
    input wire rel_ev_ready,
    output reg [10:0] rel_ev_id,
    output reg [7:0] rel_ev_inc,
    output reg rel_irq_missed,
    output wire [63:0] rel_stream_busy
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LOCAL TIME
  // The time base presents local time a cycle early, so this copy is local time.
  reg  [31:0] time_now_q;
  wire [31:0] time_now = time_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_q <= 32'd0;
    end else begin
      time_now_q <= time_next[31:0];
    end
  end

  wire [         31:0] now = time_now;

  wire                 job_valid;
  wire                 job_ready;
  reg                  job_void_q;
  wire                 job_hold;
  wire [REL_JOB_W-1:0] job_data;
  wire [REL_JOB_W-1:0] job_fresh;
  wire                 job_new;
  wire                 skip_valid;
  wire [         15:0] skip_count;
  wire                 sym_valid;
  wire                 sym_ready;
  wire [REL_SYM_W-1:0] sym_data;
  wire                 load_missed;
  wire                 walk_missed;
  wire [REL_SEQ_W-1:0] blk_seq;
  wire                 dec_drop_valid;
  wire [REL_SEQ_W-1:0] dec_drop_seq;
  wire [REL_NUM_SEQ-1:0] dec_drop_set;
  wire                 walk_tag_valid;
  wire [REL_SEQ_W-1:0] walk_tag;
  wire                 out_late;
  wire                 out_missed;
  wire                 step_drop;
  wire [         63:0] sched_busy;
  wire                 ticket_take;
  wire                 ticket_tag_valid;
  wire [          5:0] ticket_tag_id;
  wire                 ticket_skip_valid;
  wire [          5:0] ticket_skip_id;
  wire                 head_end;
  wire                 head_park;
  wire [          5:0] head_end_ticket;
  wire                 second_end;
  wire                 second_park;
  wire [          5:0] second_end_ticket;
  wire                 park_drop_arm;
  wire                 park_drop;
  wire                 start_valid;
  wire [REL_SEQ_W-1:0] start_seq;
  wire                 dec_drop_park;
  wire                 again_valid;
  wire [         31:0] again_seal;
  wire [REL_JOB_W-1:0] again_job;
  wire [          5:0] again_ticket;
  wire                 again_take;
  wire                 job_again;
  wire [          5:0] job_ticket;
  wire                 park_free_valid;
  wire                 park_free_ready;
  wire [          9:0] park_free_ctx;
  reg  [         63:0] park_stream_q;
  reg                  ticket_ready_q;
  reg  [          5:0] ticket_id_q;
  reg  [         63:0] ticket_void_q;

  cqf_rel_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_stream_dl_en (cfg_stream_dl_en),
      .cfg_latency_dl   (cfg_latency_dl),
      .sched_now        (now),
      .time_valid       (time_valid),
      .time_sym_abs     (time_sym_abs),
      .time_sym_aslot   (time_sym_aslot),
      .time_sym_air     (time_sym_air),
      .time_sym_pos     (time_sym_pos),
      .time_sym_subframe(time_sym_subframe),
      .time_sym_slot    (time_sym_slot),
      .time_sym_symbol  (time_sym_symbol),
      .time_sym_frame   (time_sym_frame),
      .time_step_stb    (time_step_stb),
      .step_size        (time_step_size),
      .again_valid      (again_valid),
      .again_seal       (again_seal),
      .again_job        (again_job),
      .again_ticket     (again_ticket),
      .again_take       (again_take),
      .park_stream      (park_stream_q),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_void         (job_void_q),
      .job_data         (job_data),
      .job_fresh        (job_fresh),
      .job_again        (job_again),
      .job_new          (job_new),
      .job_ticket       (job_ticket),
      .skip_valid       (skip_valid),
      .skip_count       (skip_count),
      .sched_stream_busy(sched_busy),
      .sched_step_drop  (step_drop)
  );

  // LANES
  wire [REL_LANES-1:0] seg_valid;
  wire [REL_LANES-1:0] seg_ready;
  wire [REL_LANES*REL_SEG_W-1:0] seg_data;
  wire [2*REL_LANES-1:0] blk_release;

  cqf_rel_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_now         (now),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_data          (job_data),
      .job_fresh         (job_fresh),
      .job_again         (job_again),
      .job_new           (job_new),
      .job_ticket        (job_ticket),
      .job_hold          (job_hold),
      .job_void          (job_void_q),
      .rd_seal_valid     (rd_seal_valid),
      .rd_seal_ready     (rd_seal_ready),
      .rd_seal_again     (rd_seal_again),
      .rd_seal_ctx       (rd_seal_ctx),
      .rd_seal_tag       (rd_seal_tag),
      .rd_seal_release   (rd_seal_release),
      .rd_desc_valid     (rd_desc_valid),
      .rd_desc_ready     (rd_desc_ready),
      .rd_desc_data      (rd_desc_data),
      .rd_desc_last      (rd_desc_last),
      .rd_desc_empty     (rd_desc_empty),
      .ticket_ready      (ticket_ready_q),
      .ticket_id         (ticket_id_q),
      .ticket_take       (ticket_take),
      .ticket_tag_valid  (ticket_tag_valid),
      .ticket_tag_id     (ticket_tag_id),
      .ticket_skip_valid (ticket_skip_valid),
      .ticket_skip_id    (ticket_skip_id),
      .rd_blk_req_valid  (rd_blk_req_valid),
      .rd_blk_req_ready  (rd_blk_req_ready),
      .rd_blk_req_addr   (rd_blk_req_addr),
      .rd_blk_valid      (rd_blk_valid),
      .rd_blk_ready      (rd_blk_ready),
      .rd_blk_next       (rd_blk_next),
      .rd_free_valid     (rd_free_valid),
      .rd_free_ready     (rd_free_ready),
      .rd_free_ctx       (rd_free_ctx),
      .rel_retire_valid  (rel_retire_valid),
      .rel_retire_stream (rel_retire_stream),
      .rel_retire_slot   (rel_retire_slot),
      .seg_valid         (seg_valid),
      .seg_ready         (seg_ready),
      .seg_data          (seg_data),
      .sym_valid         (sym_valid),
      .sym_ready         (sym_ready),
      .sym_data          (sym_data),
      .blk_release       (blk_release),
      .blk_seq           (blk_seq),
      .dec_drop_valid    (dec_drop_valid),
      .dec_drop_seq      (dec_drop_seq),
      .dec_drop_set      (dec_drop_set),
      .dec_drop_park     (dec_drop_park),
      .sym_start_valid   (start_valid),
      .sym_start_seq     (start_seq),
      .park_free_valid   (park_free_valid),
      .park_free_ready   (park_free_ready),
      .park_free_ctx     (park_free_ctx),
      .walk_tag_valid    (walk_tag_valid),
      .walk_tag          (walk_tag),
      .load_missed       (load_missed),
      .walk_missed       (walk_missed)
  );

  cqf_rel_dec u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_now          (now),
      .time_valid       (time_valid),
      .time_step_stb    (time_step_stb),
      .step_drop        (step_drop),
      .blk_push         (rd_blk_valid && rd_blk_ready),
      .blk_data         (rd_blk_data),
      .blk_seq          (blk_seq),
      .blk_release      (blk_release),
      .seg_valid        (seg_valid),
      .seg_ready        (seg_ready),
      .seg_data         (seg_data),
      .sym_valid        (sym_valid),
      .sym_ready        (sym_ready),
      .sym_data         (sym_data),
      .ticket_void      (ticket_void_q),
      .head_end         (head_end),
      .head_park        (head_park),
      .head_end_ticket  (head_end_ticket),
      .second_end       (second_end),
      .second_park      (second_park),
      .second_end_ticket(second_end_ticket),
      .park_drop_arm    (park_drop_arm),
      .park_drop        (park_drop),
      .start_valid      (start_valid),
      .start_seq        (start_seq),
      .bf_tvalid        (bf_tvalid),
      .bf_tready        (bf_tready),
      .bf_tdata         (bf_tdata),
      .bf_first         (bf_first),
      .bf_tlast         (bf_tlast),
      .bf_stream        (bf_stream),
      .bf_mu            (bf_mu),
      .bf_frame         (bf_frame),
      .bf_subframe      (bf_subframe),
      .bf_slot          (bf_slot),
      .bf_symbol        (bf_symbol),
      .bf_prb           (bf_prb),
      .bf_beam          (bf_beam),
      .out_late         (out_late),
      .out_missed       (out_missed),
      .dec_drop_valid   (dec_drop_valid),
      .dec_drop_seq     (dec_drop_seq),
      .dec_drop_set     (dec_drop_set),
      .dec_drop_park    (dec_drop_park),
      .walk_tag_valid   (walk_tag_valid),
      .walk_tag         (walk_tag)
  );

  // EVENT ACCUMULATORS
  // Events are summed while the counter port is busy and sent as increments of up to 255.
  // An increment is loaded only into an empty port register, so the ready of the counter
  // port, which arrives late, never reaches the sums. The port is therefore loaded at
  // most every other cycle.
  localparam [REL_EV_ACC_W-1:0] INC_MAX = 255;

  localparam integer AddW = 17;  // a leap's count plus three single events
  localparam integer HalfW = REL_MISS_ACC_W / 2;
  localparam [HalfW-1:0] HALF_MAX = {HalfW{1'b1}};

  reg [REL_EV_ACC_W-1:0] late_acc_q;
  reg late_add_q;  // late event of the cycle before
  reg [HalfW-1:0] missed_low_q;
  reg [HalfW-1:0] missed_high_q;
  reg [1:0] missed_carry_q;  // -1, 0 or +1 owed by the low half to the high half
  reg [AddW-1:0] missed_add_q;  // events of the cycle before
  reg [7:0] missed_sent_q;  // part loaded into the port in the cycle before

  // The high half with its carry is never negative, so it is zero only in these two ways.
  wire missed_high_zero = ((missed_high_q == {HalfW{1'b0}}) && (missed_carry_q == 2'b00))
                        || ((missed_high_q == {{(HalfW - 1) {1'b0}}, 1'b1}) && (missed_carry_q == 2'b11));
  wire missed_any = !missed_high_zero || (missed_low_q != {HalfW{1'b0}});
  wire missed_over = !missed_high_zero || (missed_low_q[HalfW-1:8] != {(HalfW - 8) {1'b0}});
  wire ev_load = !rel_ev_valid;
  wire send_missed = ev_load && missed_any;
  wire send_late = ev_load && !send_missed && (late_acc_q != {REL_EV_ACC_W{1'b0}});
  wire [7:0] missed_part = missed_over ? INC_MAX[7:0] : missed_low_q[7:0];
  wire late_over = |late_acc_q[REL_EV_ACC_W-1:8];
  wire [7:0] late_part = late_over ? INC_MAX[7:0] : late_acc_q[7:0];
  wire [REL_EV_ACC_W-1:0] late_add = {{(REL_EV_ACC_W - 1) {1'b0}}, late_add_q};
  wire [REL_EV_ACC_W-1:0] late_keep = late_acc_q + late_add;
  wire [REL_EV_ACC_W-1:0] late_send = late_over ? late_acc_q - INC_MAX + late_add : late_add;
  // The events are summed a cycle ahead of the accumulator.
  wire [AddW-1:0] missed_add = (skip_valid ? {1'b0, skip_count} : {AddW{1'b0}})
                             + {{(AddW - 1) {1'b0}}, load_missed}
                             + {{(AddW - 1) {1'b0}}, walk_missed}
                             + {{(AddW - 1) {1'b0}}, out_missed};

  // The low half hands its carry or borrow to the high half a cycle later, and a
  // part sent is taken off a cycle later with the events of that cycle, so every
  // add is 16 bits wide from flops and the load decision reaches none of them.
  // The port register is full in the cycle after a load, so no load reads the sum
  // before its part is off. The sum stops at 2^32 - 1, which the counts of every
  // stream at once do not reach.
  wire [HalfW+1:0] missed_low_sum = {2'b00, missed_low_q} + {2'b00, missed_add_q[HalfW-1:0]}
                                  - {{(HalfW - 6) {1'b0}}, missed_sent_q};
  wire [HalfW-1:0] missed_high_sum = missed_high_q
                                   + {{(HalfW - 2) {missed_carry_q[1]}}, missed_carry_q}
                                   + {{(HalfW - 1) {1'b0}}, missed_add_q[HalfW]};

  // The high half gains at most two, so its carry out is found from its top value
  // alone, ahead of the sum.
  wire missed_high_top = &missed_high_q[HalfW-1:1];
  wire missed_full = missed_high_top && (missed_high_q[0]
      ? (missed_carry_q == 2'b01) || (missed_carry_q == 2'b00 && missed_add_q[HalfW])
      : (missed_carry_q == 2'b01) && missed_add_q[HalfW]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_acc_q     <= {REL_EV_ACC_W{1'b0}};
      late_add_q     <= 1'b0;
      missed_low_q   <= {HalfW{1'b0}};
      missed_high_q  <= {HalfW{1'b0}};
      missed_carry_q <= 2'b00;
      missed_add_q   <= {AddW{1'b0}};
      missed_sent_q  <= 8'd0;
      rel_ev_valid   <= 1'b0;
      rel_ev_id      <= {CQF_CNT_IDX_W{1'b0}};
      rel_ev_inc     <= 8'd0;
      rel_irq_missed <= 1'b0;
    end else begin
      late_acc_q    <= send_late ? late_send : late_keep;
      late_add_q    <= out_late;
      missed_add_q  <= missed_add;
      missed_sent_q <= send_missed ? missed_part : 8'd0;
      if (missed_full) begin
        missed_low_q   <= HALF_MAX;
        missed_high_q  <= HALF_MAX;
        missed_carry_q <= 2'b00;
      end else begin
        missed_low_q   <= missed_low_sum[HalfW-1:0];
        missed_high_q  <= missed_high_sum;
        missed_carry_q <= missed_low_sum[HalfW+1:HalfW];
      end
      if (ev_load) begin
        rel_ev_valid <= send_missed || send_late;
        rel_ev_id    <= {CQF_PLANE_GLOBAL, send_missed ? CQF_CG_REL_MISSED : CQF_CG_REL_LATE};
        rel_ev_inc   <= send_missed ? missed_part[7:0] : late_part;
      end else if (rel_ev_ready) begin
        rel_ev_valid <= 1'b0;
      end
      rel_irq_missed <= skip_valid || load_missed || walk_missed || out_missed;
    end
  end

  // SEALED RELEASES
  // Every release from the loader to the port holds a ticket with its stream, release
  // cycle and the credit tag of its seal. A backward step can leave such a release with
  // its cycle far ahead, so at a disable the tickets are judged against the write, not
  // when their symbols reach the port.
  localparam integer TicketN = REL_TICKET_N;
  localparam integer TicketW = REL_TICKET_W;
  localparam [31:0] VoidAhead = ~(CQF_LEAD_CYC + 32'd2);  // release - now - 514 >= 0

  reg [TicketN-1:0] ticket_busy_q;  // held by a release not yet started or dropped
  reg [TicketN-1:0] ticket_tagged_q;  // the credit tag is in
  reg [TicketN-1:0] ticket_notice_q;  // a void notice waits to be presented
  reg [TicketN-1:0] ticket_ahead_q;  // release after local time of the cycle before plus 514
  reg [TicketN-1:0] ticket_parked_q;  // left the port far ahead of its release, context kept
  reg [TicketN-1:0] ticket_flush_q;  // parked, and a step back of 2^29 cycles or more drops it
  reg [TicketN-1:0] ticket_again_q;  // loaded again from its park
  reg [5:0] ticket_stream_q[0:TicketN-1];
  reg [3:0] ticket_symbol_q[0:TicketN-1];  // context within the stream
  reg [31:0] ticket_release_q[0:TicketN-1];
  reg [CQF_CREDIT_TAG_W-1:0] ticket_credit_q[0:TicketN-1];
  reg [5:0] ticket_batch_q[0:TicketN-1];  // disable that voided the ticket
  reg [TicketN-1:0] ticket_serve_q;  // the ticket's disable is the one being served
  reg [5:0] batch_next_q;
  reg [5:0] batch_serve_q;
  reg [63:0] void_en_q;
  reg [63:0] void_en_last_q;
  reg [63:0] void_busy_q;
  reg rd_void_valid_q;
  reg [10:0] rd_void_slot_q;
  reg [5:0] rd_void_stream_q;
  reg offer_valid_q;
  reg [TicketW-1:0] offer_id_q;
  reg park_free_valid_q;
  reg [TicketW-1:0] park_free_id_q;
  integer t;

  // The enable falls at W + 1 and is seen here at W + 2, against local time of W + 1.
  wire [63:0] void_fall = void_en_last_q & ~void_en_q;

  reg [TicketN-1:0] ticket_void_set;
  reg [TicketN-1:0] ticket_notice_set;
  reg [TicketN-1:0] ticket_free;

  // The ticket offered to the loader is free, and the fields and job record below are
  // read only while a ticket is held, so they are written for every job at the loader
  // and the take stays off their enables.
  wire ticket_write = ticket_ready_q && job_valid;
  reg [TicketN-1:0] ticket_spare;  // free and not the ticket offered to the loader
  reg [TicketN-1:0] ticket_give_up;  // parked, and its context is to be freed
  reg [63:0] void_pending;
  reg [TicketN-1:0] ticket_due;  // notice of the disable being served
  reg batch_open;  // the served disable still has a notice or a tag to come
  always @(*) begin
    batch_open   = 1'b0;
    void_pending = void_fall;
    if (rd_void_valid_q) begin
      void_pending[rd_void_stream_q] = 1'b1;
    end
    for (t = 0; t < TicketN; t = t + 1) begin
      ticket_void_set[t] = ticket_busy_q[t] && !ticket_void_q[t] && ticket_ahead_q[t]
          && void_fall[ticket_stream_q[t]];
      ticket_notice_set[t] = (ticket_void_set[t] && ticket_tagged_q[t]
          && ticket_credit_q[t][CQF_CREDIT_TAG_W-1]) || (ticket_tag_valid
          && (ticket_tag_id == t[TicketW-1:0]) && (ticket_void_q[t] || ticket_void_set[t])
          && rd_desc_credit[CQF_CREDIT_TAG_W-1]);
      ticket_free[t] = !ticket_busy_q[t] && !ticket_notice_q[t];
      ticket_spare[t] = ticket_free[t] && (ticket_id_q != t[TicketW-1:0]);
      ticket_give_up[t] = ticket_parked_q[t] && (ticket_void_q[t] || ticket_flush_q[t])
          && !(offer_valid_q && (offer_id_q == t[TicketW-1:0]))
          && !(park_free_valid_q && (park_free_id_q == t[TicketW-1:0]));
      if (ticket_notice_q[t] || (ticket_void_q[t] && !ticket_tagged_q[t])) begin
        void_pending[ticket_stream_q[t]] = 1'b1;
        if (ticket_serve_q[t]) begin
          batch_open = 1'b1;
        end
      end
      if (ticket_parked_q[t] && ticket_void_q[t]) begin
        void_pending[ticket_stream_q[t]] = 1'b1;
      end
      ticket_due[t] = ticket_notice_q[t] && ticket_serve_q[t];
    end
  end

  // NOTICE PICK
  // Notices leave in the order of the disables, so the buffer, which flushes in that
  // order, always has room for the notices of the oldest flush that waits.
  reg notice_any;
  reg [TicketW-1:0] notice_id;
  // The loader's take comes late, so the next free ticket is picked both with and
  // without the one it may take.
  reg free_any;
  reg [TicketW-1:0] free_id;
  reg spare_any;
  reg [TicketW-1:0] spare_id;
  reg give_up_any;
  reg [TicketW-1:0] give_up_id;
  reg [TicketN-1:0] ticket_give_up_q;
  always @(*) begin
    notice_any  = 1'b0;
    notice_id   = {TicketW{1'b0}};
    free_any    = 1'b0;
    free_id     = {TicketW{1'b0}};
    spare_any   = 1'b0;
    spare_id    = {TicketW{1'b0}};
    give_up_any = 1'b0;
    give_up_id  = {TicketW{1'b0}};
    for (t = TicketN - 1; t >= 0; t = t - 1) begin
      if (ticket_due[t]) begin
        notice_any = 1'b1;
        notice_id  = t[TicketW-1:0];
      end
      if (ticket_spare[t]) begin
        spare_any = 1'b1;
        spare_id  = t[TicketW-1:0];
      end
      if (ticket_free[t]) begin
        free_any = 1'b1;
        free_id  = t[TicketW-1:0];
      end
      if (ticket_give_up_q[t]) begin
        give_up_any = 1'b1;
        give_up_id  = t[TicketW-1:0];
      end
    end
  end

  // The pick is registered and the notice's fields are read from it in the next cycle.
  // A pick is skipped in the cycle of each load, whose ticket is still due then. The
  // buffer takes a notice at most every five cycles, so this costs no notice time.
  reg notice_pick_valid_q;
  reg [TicketW-1:0] notice_pick_id_q;
  wire notice_load = notice_pick_valid_q && (!rd_void_valid_q || rd_void_ready);
  wire batch_new = |ticket_void_set;
  wire batch_done = !batch_open && (batch_serve_q != batch_next_q);

  // SERVED DISABLE
  // Each ticket keeps the compare of its disable with the one being served, for both
  // outcomes of this cycle's move, so the notice pick starts from a register.
  wire [5:0] batch_serve_inc = batch_serve_q + 6'd1;
  wire batch_new_served = batch_done ? (batch_next_q == batch_serve_inc) : (batch_next_q == batch_serve_q);
  reg [TicketN-1:0] ticket_serve_next;

  always @(*) begin
    for (t = 0; t < TicketN; t = t + 1) begin
      if (ticket_void_set[t]) begin
        ticket_serve_next[t] = batch_new_served;
      end else begin
        ticket_serve_next[t] = batch_done ? (ticket_batch_q[t] == batch_serve_inc) : ticket_serve_q[t];
      end
    end
  end

  // PARKED RELEASES
  // A symbol far ahead of its release leaves the decoder's entries parked. Its ticket
  // keeps the job record and its context stays sealed and held, and the parked release
  // with the earliest release cycle is offered to the scheduler's queue once it is due.
  // The queue loads it again ahead of any job with a later seal.
  wire park_set = head_park || second_park;
  wire [TicketW-1:0] park_id = head_park ? head_end_ticket : second_end_ticket;
  wire park_free_take = park_free_valid_q && park_free_ready;

  // A tournament tree finds the earliest parked release that is neither void, dropped
  // nor on offer.
  reg [TicketN-1:0] park_live;
  wire [TicketN*32-1:0] park_key;
  wire [TicketN*TicketW-1:0] park_index;
  wire root_live;
  wire [31:0] root_release;
  wire [TicketW-1:0] root_id;

  always @(*) begin
    for (t = 0; t < TicketN; t = t + 1) begin
      park_live[t] = ticket_parked_q[t] && !ticket_void_q[t] && !ticket_flush_q[t]
          && !(offer_valid_q && (offer_id_q == t[TicketW-1:0]));
    end
  end

  genvar g;
  generate
    for (g = 0; g < TicketN; g = g + 1) begin : g_park_leaf
      assign park_key[g*32+:32] = ticket_release_q[g];
      assign park_index[g*TicketW+:TicketW] = g[TicketW-1:0];
    end
  endgenerate

  cqf_rel_tree #(
      .LEAVES(TicketN),
      .DATA_W(TicketW)
  ) u_park_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .leaf_live(park_live),
      .leaf_key (park_key),
      .leaf_data(park_index),
      .root_live(root_live),
      .root_key (root_release),
      .root_data(root_id)
  );

  // OFFER
  // The root is due once its release is at most 520 cycles ahead, so the offer is in
  // place before the queue pops it, 514 cycles ahead as a job of the scheduler. The root shows an
  // offered ticket as gone only after the tree's latency, so the next offer waits as
  // long. An offer whose ticket is void or dropped, or whose release a backward step has
  // moved ahead again, is withdrawn. The job record is read in the cycle after the load,
  // so the offer is presented from then on.
  localparam [31:0] OfferAhead = CQF_LEAD_CYC + REL_AGAIN_LEAD_CYC;
  wire root_due = !rel_sum3_neg(now, ~root_release, OfferAhead, 1'b1, 1'b0);  // now + 520 - release
  reg [2:0] offer_wait_q;
  reg offer_settled_q;
  reg [31:0] offer_release_q;
  reg [31:0] offer_seal_q;
  wire offer_load = !offer_valid_q && (offer_wait_q == 3'd0) && root_live && root_due;
  wire offer_far = rel_sum3_neg(now, ~offer_release_q, OfferAhead, 1'b1, 1'b0);
  wire offer_drop = ticket_void_q[offer_id_q] || ticket_flush_q[offer_id_q] || offer_far;
  wire offer_keep = offer_valid_q && !again_take && !offer_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q   <= 1'b0;
      offer_settled_q <= 1'b0;
      offer_wait_q    <= 3'd0;
    end else begin
      offer_valid_q   <= offer_load || offer_keep;
      offer_settled_q <= offer_keep;
      if (offer_load) begin
        offer_wait_q <= REL_TREE_LAT[2:0];
      end else if (offer_wait_q != 3'd0) begin
        offer_wait_q <= offer_wait_q - 3'd1;
      end
    end
  end

  // The offer's fields follow the root while no offer is held, so the due compare
  // stays off their enables. They are read only while the offer is valid.
  always @(posedge clk) begin
    if (!offer_valid_q) begin
      offer_id_q      <= root_id;
      offer_release_q <= root_release;
      offer_seal_q    <= root_release - (CQF_LEAD_CYC + 32'd1);  // keyed as the scheduler's jobs
    end
  end

  // The job record is read only for an offer, so it waits in a RAM.
  cqf_ram_1r1w #(
      .DEPTH (TicketN),
      .WIDTH (REL_JOB_W),
      .ADDR_W(TicketW)
  ) u_parked_jobs (
      .clk        (clk),
      .ram_wr_en  (ticket_write),
      .ram_wr_addr(ticket_id_q),
      .ram_wr_data(job_data),
      .ram_rd_en  (offer_load),
      .ram_rd_addr(root_id),
      .ram_rd_data(again_job)
  );

  assign again_valid  = offer_valid_q && offer_settled_q;
  assign again_seal   = offer_seal_q;
  assign again_ticket = offer_id_q;

  // GIVING UP A PARKED RELEASE
  // A void parked release, and every parked release at a step back of 2^29 cycles or
  // more, frees its context through the loader's free queue and gives back its ticket.
  // A release parked while such a step's window is open is dropped as well.
  // The candidates are registered ahead of the pick to keep the offer's compare off the
  // context mux. A candidate a cycle old is safe, because this register excludes its own
  // ticket up to the cycle of its take, and the offer withdraws a void or dropped ticket
  // before it is presented.
  reg [9:0] park_free_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_give_up_q <= {TicketN{1'b0}};
    end else begin
      ticket_give_up_q <= ticket_give_up;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_free_valid_q <= 1'b0;
    end else if (!park_free_valid_q || park_free_ready) begin
      park_free_valid_q <= give_up_any && !park_free_valid_q;
    end
  end

  always @(posedge clk) begin
    if (!park_free_valid_q) begin
      park_free_id_q  <= give_up_id;
      park_free_ctx_q <= {ticket_stream_q[give_up_id], ticket_symbol_q[give_up_id]};
    end
  end

  assign park_free_valid = park_free_valid_q;
  assign park_free_ctx   = park_free_ctx_q;

  // STREAMS WITH A PARKED RELEASE
  // A stream holds at most one parked release, which is the symbol before its place in the
  // scheduler. It stays so once loaded again, until it starts or is dropped.
  reg [63:0] park_stream;

  always @(*) begin
    park_stream = 64'd0;
    for (t = 0; t < TicketN; t = t + 1) begin
      if ((ticket_parked_q[t] || (ticket_again_q[t] && ticket_busy_q[t])) && !ticket_void_q[t]) begin
        park_stream[ticket_stream_q[t]] = 1'b1;
      end
    end
  end

  // TICKET STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_busy_q    <= {TicketN{1'b0}};
      ticket_void_q    <= {TicketN{1'b0}};
      ticket_tagged_q  <= {TicketN{1'b0}};
      ticket_notice_q  <= {TicketN{1'b0}};
      ticket_ahead_q   <= {TicketN{1'b0}};
      ticket_parked_q  <= {TicketN{1'b0}};
      ticket_flush_q   <= {TicketN{1'b0}};
      ticket_again_q   <= {TicketN{1'b0}};
      park_stream_q    <= 64'd0;
      ticket_ready_q   <= 1'b0;
      ticket_id_q      <= {TicketW{1'b0}};
      void_en_q        <= 64'd0;
      void_en_last_q   <= 64'd0;
      void_busy_q      <= 64'd0;
      rd_void_valid_q  <= 1'b0;
      rd_void_slot_q   <= 11'd0;
      rd_void_stream_q <= 6'd0;
      batch_next_q     <= 6'd0;
      batch_serve_q    <= 6'd0;
      ticket_serve_q   <= {TicketN{1'b0}};
      notice_pick_valid_q <= 1'b0;
      notice_pick_id_q    <= {TicketW{1'b0}};
    end else begin
      notice_pick_valid_q <= notice_any && !notice_load;
      notice_pick_id_q    <= notice_id;
      if (batch_new) begin
        batch_next_q <= batch_next_q + 6'd1;
      end
      if (batch_done) begin
        batch_serve_q <= batch_serve_inc;
      end
      ticket_serve_q <= ticket_serve_next;
      void_en_q      <= cfg_stream_dl_en;
      void_en_last_q <= void_en_q;
      void_busy_q    <= void_pending;
      ticket_ready_q <= ticket_take ? spare_any : free_any;
      ticket_id_q    <= ticket_take ? spare_id : free_id;
      park_stream_q  <= park_stream;
      for (t = 0; t < TicketN; t = t + 1) begin
        ticket_ahead_q[t] <= !rel_sum3_neg(
            ticket_release_q[t], ~now, VoidAhead, 1'b1, 1'b1
        ) && !(ticket_take && (ticket_id_q == t[TicketW-1:0]));
        if (ticket_take && (ticket_id_q == t[TicketW-1:0])) begin
          ticket_busy_q[t]   <= 1'b1;
          ticket_void_q[t]   <= 1'b0;
          ticket_tagged_q[t] <= 1'b0;
          ticket_parked_q[t] <= 1'b0;
          ticket_flush_q[t]  <= 1'b0;
          ticket_again_q[t]  <= 1'b0;
        end else begin
          if ((ticket_skip_valid && (ticket_skip_id == t[TicketW-1:0]))
              || (head_end && !head_park && (head_end_ticket == t[TicketW-1:0]))
              || (second_end && !second_park && (second_end_ticket == t[TicketW-1:0]))
              || (park_free_take && (park_free_id_q == t[TicketW-1:0]))) begin
            ticket_busy_q[t] <= 1'b0;
          end
          if (ticket_void_set[t]) begin
            ticket_void_q[t] <= 1'b1;
          end
          if (ticket_tag_valid && (ticket_tag_id == t[TicketW-1:0])) begin
            ticket_tagged_q[t] <= 1'b1;
          end
          if (park_set && (park_id == t[TicketW-1:0])) begin
            ticket_parked_q[t] <= 1'b1;
            ticket_flush_q[t]  <= park_drop;
          end else if ((again_take && (offer_id_q == t[TicketW-1:0]))
                       || (park_free_take && (park_free_id_q == t[TicketW-1:0]))) begin
            ticket_parked_q[t] <= 1'b0;
            ticket_flush_q[t]  <= 1'b0;
            ticket_again_q[t]  <= again_take && (offer_id_q == t[TicketW-1:0]);
          end else if (park_drop_arm && ticket_parked_q[t]) begin
            ticket_flush_q[t] <= 1'b1;
          end
        end
        if (ticket_notice_set[t]) begin
          ticket_notice_q[t] <= 1'b1;
        end else if (notice_load && (notice_pick_id_q == t[TicketW-1:0])) begin
          ticket_notice_q[t] <= 1'b0;
        end
      end
      if (notice_load) begin
        rd_void_valid_q  <= 1'b1;
        rd_void_slot_q   <= ticket_credit_q[notice_pick_id_q][10:0];
        rd_void_stream_q <= ticket_stream_q[notice_pick_id_q];
      end else if (rd_void_ready) begin
        rd_void_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ticket_take) begin
      ticket_stream_q[ticket_id_q] <= job_data[REL_JOB_STREAM_LO+:6];
    end
    if (ticket_write) begin
      ticket_symbol_q[ticket_id_q]  <= job_data[REL_JOB_ABS_LO+:4];
      ticket_release_q[ticket_id_q] <= job_data[REL_JOB_REL_LO+:32];
    end
    if (ticket_tag_valid) begin
      ticket_credit_q[ticket_tag_id] <= rd_desc_credit;
    end
    for (t = 0; t < TicketN; t = t + 1) begin
      if (ticket_void_set[t]) begin
        ticket_batch_q[t] <= batch_next_q;
      end
    end
  end

  // WAITING JOB
  // A job popped before a backward step can wait at the loader's input, behind walks
  // that the port holds up, with its release far ahead. The loader takes no job while
  // an enable falls and in the cycle after, so the job seen then is judged against the
  // write as the tickets are. A dropped job takes no ticket and is neither sealed nor
  // counted, and its context is left to the buffer's flush pass.
  reg job_ahead_q;  // release after local time of the cycle before plus 514
  reg [5:0] job_stream_q;
  reg fall_seen_q;
  wire fall_now = |(void_en_q & ~cfg_stream_dl_en);
  wire job_drop = job_ahead_q && void_fall[job_stream_q] && job_valid;

  assign job_hold = fall_now || fall_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ahead_q <= 1'b0;
      fall_seen_q <= 1'b0;
      job_void_q  <= 1'b0;
    end else begin
      job_ahead_q <= job_valid && !job_new && !job_data[REL_JOB_SKIP] && !job_again && !rel_sum3_neg(
          job_data[REL_JOB_REL_LO+:32], ~now, VoidAhead, 1'b1, 1'b1
      );
      fall_seen_q <= fall_now;
      job_void_q  <= (job_void_q || job_drop) && !(job_valid && job_ready);
    end
  end

  always @(posedge clk) begin
    job_stream_q <= job_data[REL_JOB_STREAM_LO+:6];
  end

  assign rd_void_valid   = rd_void_valid_q;
  assign rd_void_slot    = rd_void_slot_q;
  assign rd_void_stream  = rd_void_stream_q;
  assign rel_stream_busy = sched_busy | void_busy_q;

endmodule
