module cqf_tx_dly_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] time_now_lo,
    input logic        owd_eg_valid,
    input logic [63:0] owd_eg_data,
    input logic [ 7:0] owd_eg_keep,
    input logic        owd_eg_last,
    input logic        owd_eg_launch,
    input logic [31:0] owd_eg_at,
    input logic        dly_ready
);

  // DESIGN
  logic        owd_eg_ready;
  logic        dly_valid;
  logic [72:0] dly_beat;
  logic        dly_send;
  logic        dly_hold;

  cqf_tx_dly dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_now_lo  (time_now_lo),
      .owd_eg_valid (owd_eg_valid),
      .owd_eg_ready (owd_eg_ready),
      .owd_eg_data  (owd_eg_data),
      .owd_eg_keep  (owd_eg_keep),
      .owd_eg_last  (owd_eg_last),
      .owd_eg_launch(owd_eg_launch),
      .owd_eg_at    (owd_eg_at),
      .dly_valid    (dly_valid),
      .dly_ready    (dly_ready),
      .dly_beat     (dly_beat),
      .dly_send     (dly_send),
      .dly_hold     (dly_hold)
  );

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ENVIRONMENT
  // Local time counts by one. owd sends frames of eight beats with a launch
  // time near local time, and the crossing writer takes beats only of a
  // frame it may start or has started.
  logic [31:0] time_prev_q;
  logic [ 2:0] in_beat_q;
  logic        out_frame_q;

  always_ff @(posedge clk) time_prev_q <= time_now_lo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q   <= 3'd0;
      out_frame_q <= 1'b0;
    end else begin
      if (owd_eg_valid && owd_eg_ready) in_beat_q <= in_beat_q + 3'd1;
      if (dly_valid && dly_ready) out_frame_q <= !dly_beat[72];
    end
  end

  always_comb begin
    if (started_q && rst_n) assume (time_now_lo == time_prev_q + 32'd1);
    assume (owd_eg_last == (in_beat_q == 3'd7));
    assume ((owd_eg_at - time_now_lo + 32'h0010_0000) < 32'h0020_0000);
    if (dly_ready) assume (out_frame_q || dly_send);
  end

  // PROPERTIES
  // at is the head frame's launch time, kept less one in the queue.
  logic        head_launch;
  logic [31:0] head_at;
  logic [31:0] since_at;
  logic        popped_q;

  assign head_launch = dut.meta_valid && dut.meta_out[32];
  assign head_at     = dut.meta_out[31:0] + 32'd1;
  assign since_at    = time_now_lo - head_at;

  // The compares are registered, so a head is judged from its second cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped_q <= 1'b1;
    else popped_q <= dut.beat_out_last || !dut.meta_valid;
  end

  // A launch frame leaves within 2^23 cycles of its time, which keeps the
  // signed compares away from their wrap.
  always_comb begin
    if (head_launch) assume ((since_at + 32'h0080_0000) < 32'h0100_0000);
  end

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // queue bookkeeping, which the induction needs
      a_meta_count : assert (dut.u_meta.count_q <= 3'd4);
      a_meta_ptrs : assert ((dut.u_meta.wr_ptr_q - dut.u_meta.rd_ptr_q) == dut.u_meta.count_q[1:0]);
      // never early
      a_not_early : assert (!(dly_send && head_launch) || !since_at[31]);
      // on time at the exact cycle
      a_on_time : assert (!(head_launch && since_at == 32'd0 && dut.whole_q != 3'd0 && !popped_q) || dly_send);
      // never later than 64 cycles after it, and a late head is dropped
      a_not_late : assert (!(dly_send && head_launch) || since_at[31] || (since_at <= 32'd64));
      a_out_frame : assert (out_frame_q == dut.head_out_q);
      a_discard_alone : assert (!(dut.discard_q && dut.head_out_q));
      a_late : assert (!(dut.late_q || dut.discard_q) || (head_launch && !since_at[31] && (since_at > 32'd64)));
      // the hold covers the 4,096 cycles before the launch
      a_hold : assert (!(head_launch && !popped_q && (since_at[31] && since_at >= 32'hFFFF_F000)) || dly_hold);
    end
  end

  // COVER
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      c_launch : cover (dly_send && head_launch && since_at == 32'd0);
      c_two : cover (dly_send && head_launch && dut.whole_q == 3'd2);
    end
  end

endmodule
