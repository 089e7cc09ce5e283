module cqf_tx_hold_store_formal #(
    parameter int STORE_DEPTH  = 16,
    parameter int STORE_ADDR_W = 4,
    parameter int MAX_BEATS    = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] time_now_lo,
    input logic        req_taken,
    input logic [ 5:0] req_stream,
    input logic [31:0] req_dead,
    input logic [31:0] req_elig,
    input logic        bld_eg_valid,
    input logic [63:0] bld_eg_data,
    input logic [ 7:0] bld_eg_keep,
    input logic        bld_eg_last,
    input logic        bld_eg_job_last,
    input logic        dly_valid,
    input logic [72:0] dly_beat,
    input logic        dly_send,
    input logic        dly_hold,
    input logic        mac_quiet,
    input logic [ 7:0] ts_next_tag,
    input logic        ts_room,
    input logic        xf_ready,
    input logic        xf_open
);

  // DESIGN
  // The unit registers the counting test a cycle ahead, which gives the
  // same flag as this compare with the cycle before.
  logic [31:0] time_prev_q;
  logic        store_room;
  logic        frame_done;
  logic        frame_job_last;
  logic        bld_eg_ready;
  logic        dly_ready;
  logic        start_valid;
  logic [ 5:0] start_stream;
  logic [31:0] start_dead;
  logic        xf_valid;
  logic [80:0] xf_data;

  cqf_tx_store #(
      .STORE_DEPTH (STORE_DEPTH),
      .STORE_ADDR_W(STORE_ADDR_W),
      .MAX_BEATS   (MAX_BEATS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_now_lo    (time_now_lo),
      .time_jump      (time_now_lo != time_prev_q + 32'd1),
      .req_taken      (req_taken),
      .req_stream     (req_stream),
      .req_dead       (req_dead),
      .req_elig       (req_elig),
      .store_room     (store_room),
      .frame_done     (frame_done),
      .frame_job_last (frame_job_last),
      .bld_eg_valid   (bld_eg_valid),
      .bld_eg_ready   (bld_eg_ready),
      .bld_eg_data    (bld_eg_data),
      .bld_eg_keep    (bld_eg_keep),
      .bld_eg_last    (bld_eg_last),
      .bld_eg_job_last(bld_eg_job_last),
      .dly_valid      (dly_valid),
      .dly_ready      (dly_ready),
      .dly_beat       (dly_beat),
      .dly_send       (dly_send),
      .dly_hold       (dly_hold),
      .mac_quiet      (mac_quiet),
      .ts_next_tag    (ts_next_tag),
      .ts_room        (ts_room),
      .start_valid    (start_valid),
      .start_stream   (start_stream),
      .start_dead     (start_dead),
      .xf_valid       (xf_valid),
      .xf_ready       (xf_ready),
      .xf_data        (xf_data),
      .xf_open        (xf_open)
  );

  always_ff @(posedge clk) time_prev_q <= time_now_lo;

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // JOB QUEUE AND BUILDER
  // Local time is free and may jump either way in any cycle. A request comes
  // only while the store has room, as the pick checks, and names an uplink
  // stream. The builder sends frames of at most MAX_BEATS beats.
  logic [3:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_q <= 4'd0;
    else if (bld_eg_valid && bld_eg_ready) beats_q <= bld_eg_last ? 4'd0 : beats_q + 1'b1;
  end

  always_comb begin
    if (req_taken) assume (store_room && req_stream != 6'd63);
    if (bld_eg_valid && beats_q == 4'(MAX_BEATS - 1)) assume (bld_eg_last);
  end

  // EGRESS HOLD AT THE CROSSING
  // An uplink frame's first beat enters the crossing only in a cycle whose
  // local time is at or after the eligible time of its request, and never
  // while the MAC side is quiet or a launch hold is on. A frame eligible
  // 2^31 cycles or more before reads as eligible in the future, which the
  // signed window of the specification allows.
  logic [31:0] since_eligible;
  logic        uplink_start;

  assign uplink_start   = start_valid && !dut.from_delay;
  assign since_eligible = time_now_lo - dut.head_elig_m1 - 32'd1;

  always_comb begin
    if (rst_n && uplink_start) assert (!since_eligible[31]);
    if (rst_n && uplink_start) assert (!mac_quiet && !dly_hold);
  end

  // The meta entry of every request carries its eligible time less one.
  localparam int MetaW = 70;
  logic [MetaW-1:0] meta_in;

  assign meta_in = dut.u_meta.fifo_in_data;

  always_comb begin
    if (rst_n && req_taken) assert (meta_in[31:0] + 32'd1 == req_elig);
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) cover (uplink_start && since_eligible == 32'd0);
    if (rst_n) cover (dut.meta_valid && dut.elig_q && dut.time_void && time_now_lo < time_prev_q);
    if (rst_n) cover (start_valid && dut.from_delay && dut.meta_valid);
  end

  // STEPS TO INDUCTION
  // The meta queue's count matches its pointers, so its head only changes
  // on a pop.
  always_comb begin
    if (rst_n) begin
      assert (dut.u_meta.count_q <= 4'd8);
      assert (3'(dut.u_meta.wr_ptr_q - dut.u_meta.rd_ptr_q) == dut.u_meta.count_q[2:0]);
    end
  end

endmodule
