// Reset also disables the properties, which is a synchronous use.
/* verilator lint_off SYNCASYNCNET */
module cqf_time_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tod_valid,
    input logic        pps,
    input logic [63:0] tod_cyc_q,
    input logic [63:0] now_inc_q,
    input logic        tod_differs_q,
    input logic [63:0] time_now,
    input logic [63:0] time_next,
    input logic        time_valid,
    input logic        aligned_q,
    input logic        derive_start,
    input logic [ 3:0] state_q,
    input logic [ 7:0] wait_q,
    input logic        load_q,
    input logic [ 2:0] time_sym_stb,
    input logic        time_frame_stb,
    input logic        time_step_stb,
    input logic        time_irq_step,
    input logic        time_ev_valid,
    input logic        time_ev_ready,
    input logic [10:0] time_ev_id,
    input logic [ 7:0] time_ev_inc,
    input logic        time_hold_egress
);

  localparam int TOD_LEAD = 6;  // ToD capture to its pps, in cycles
  localparam int DERIVE_MAX = 200;
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StSnap = 4'd1;
  localparam logic [3:0] StWait = 4'd14;

  // ENVIRONMENT
  // The ToD word must be converted before the edge that uses it.
  a_tod_ahead_of_pps :
  assert property (@(posedge clk) disable iff (!rst_n) tod_valid |=> !pps [* (TOD_LEAD - 1)]);

  // LOCAL TIME
  // Attempts start one cycle after reset, because the counter is still held in the release cycle.
  logic started_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  a_time_counts :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && !pps |=> time_now == $past(
      time_now
  ) + 64'd1);
  a_time_loads :
  assert property (@(posedge clk) disable iff (!rst_n) pps |=> time_now == $past(tod_cyc_q));

  // every unit registers the early copy, so it must be exactly the next cycle's time
  a_time_next :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |=> time_now == $past(time_next));
  // the step compare is registered a cycle ahead of the pps that uses it
  a_tod_differs :
  assert property (@(posedge clk) disable iff (!rst_n) tod_differs_q == (tod_cyc_q != now_inc_q));
  a_now_inc :
  assert property (@(posedge clk) disable iff (!rst_n) now_inc_q == time_now + 64'd1);
  a_invalid_before_pps :
  assert property (@(posedge clk) disable iff (!rst_n) !aligned_q |-> !time_valid);
  a_valid_drops :
  assert property (@(posedge clk) disable iff (!rst_n) derive_start |=> !time_valid);

  // DERIVATION
  // The sequence must reach its wait state before the load cycle comes round.
  a_derive_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q != StIdle && state_q != StSnap && state_q != StWait) |-> wait_q > 8'd1);

  // the registered load flag marks the last wait cycle exactly
  a_load_flag :
  assert property (@(posedge clk) disable iff (!rst_n) load_q == (state_q == StWait && wait_q == 8'd1));

  int unsigned invalid_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_cycles <= 0;
    end else if (derive_start || time_valid || !aligned_q) begin
      invalid_cycles <= 0;
    end else begin
      invalid_cycles <= invalid_cycles + 1;
    end
  end

  a_derive_bound :
  assert property (@(posedge clk) disable iff (!rst_n) invalid_cycles < DERIVE_MAX);

  // STROBES
  a_sym_stb_valid :
  assert property (@(posedge clk) disable iff (!rst_n) time_sym_stb != 3'd0 |-> time_valid);
  a_frame_stb_valid :
  assert property (@(posedge clk) disable iff (!rst_n) time_frame_stb |-> time_valid);
  a_frame_has_symbols :
  assert property (@(posedge clk) disable iff (!rst_n) time_frame_stb |-> time_sym_stb == 3'b111);
  a_step_irq :
  assert property (@(posedge clk) disable iff (!rst_n) time_step_stb == time_irq_step);

  // EVENTS
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_ev_valid && !time_ev_ready |=> time_ev_valid && $stable(
      time_ev_id
  ) && $stable(
      time_ev_inc
  ));
  a_ev_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) time_ev_valid |-> time_ev_inc != 8'd0);

  // EGRESS HOLD
  // With the ToD word captured exactly TOD_STEP_LEAD cycles before its pps,
  // a pps that moves local time, or the first alignment, finds the hold on
  // in every cycle from 8 after the capture. Time after the pps is taken
  // from the counter here, not from the design's step report.
  localparam int TOD_STEP_LEAD = 128;
  localparam int HOLD_START = 8;

  int unsigned since_capture;
  logic        hold_kept_q;  // the hold has been on since HOLD_START

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_capture <= 0;
      hold_kept_q   <= 1'b0;
    end else begin
      if (tod_valid) begin
        since_capture <= 1;
      end else if (since_capture != 0 && since_capture < 1024) begin
        since_capture <= since_capture + 1;
      end
      if (since_capture + 1 == HOLD_START) begin
        hold_kept_q <= 1'b1;
      end else if (!time_hold_egress) begin
        hold_kept_q <= 1'b0;
      end
    end
  end

  a_hold_before_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      pps && since_capture == TOD_STEP_LEAD && (!aligned_q || tod_cyc_q != time_now + 64'd1)
      |-> hold_kept_q && time_hold_egress);
  a_hold_ends_at_pps :
  assert property (@(posedge clk) disable iff (!rst_n) pps |=> !time_hold_egress);
  a_hold_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_capture != 0 && since_capture < HOLD_START |-> !time_hold_egress);

  c_step :
  cover property (@(posedge clk) disable iff (!rst_n) time_step_stb);
  c_hold_before_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      pps && since_capture == TOD_STEP_LEAD && aligned_q && time_hold_egress);
  c_frame :
  cover property (@(posedge clk) disable iff (!rst_n) time_frame_stb);

endmodule

bind cqf_time cqf_time_chk u_time_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tod_valid     (tod_valid),
    .pps           (pps),
    .tod_cyc_q     (tod_cyc_q),
    .now_inc_q     (now_inc_q),
    .tod_differs_q (tod_differs_q),
    .time_now      (now_q),
    .time_next     (time_next),
    .time_valid    (time_valid),
    .aligned_q     (aligned_q),
    .derive_start  (derive_start),
    .state_q       (u_derive.state_q),
    .wait_q        (u_derive.wait_q),
    .load_q        (u_derive.load_q),
    .time_sym_stb  (time_sym_stb),
    .time_frame_stb(time_frame_stb),
    .time_step_stb (time_step_stb),
    .time_irq_step (time_irq_step),
    .time_ev_valid (time_ev_valid),
    .time_ev_ready (time_ev_ready),
    .time_ev_id    (time_ev_id),
    .time_ev_inc   (time_ev_inc),
    .time_hold_egress(time_hold_egress)
);
