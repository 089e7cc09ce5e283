module cqf_tx_dly_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] time_now_lo,
    input logic        time_step,
    input logic        owd_eg_valid,
    input logic [63:0] owd_eg_data,
    input logic [ 7:0] owd_eg_keep,
    input logic        owd_eg_last,
    input logic        owd_eg_launch,
    input logic [31:0] owd_eg_at,
    input logic        dly_ready,
    input logic        owd_hold_valid,
    input logic [31:0] owd_hold_at,
    input logic        mac_quiet
);

  // DESIGN
  // The unit registers the counting test a cycle ahead, which gives the
  // same flag as this compare with the cycle before.
  logic [31:0] time_prev_q;
  logic        owd_eg_ready;
  logic        dly_valid;
  logic [72:0] dly_beat;
  logic        dly_send;
  logic        dly_launch;
  logic        dly_hold;
  logic        dly_discard;

  cqf_tx_dly dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_now_lo   (time_now_lo),
      .time_jump     (time_now_lo != time_prev_q + 32'd1),
      .time_step     (time_step),
      .owd_eg_valid  (owd_eg_valid),
      .owd_eg_ready  (owd_eg_ready),
      .owd_eg_data   (owd_eg_data),
      .owd_eg_keep   (owd_eg_keep),
      .owd_eg_last   (owd_eg_last),
      .owd_eg_launch (owd_eg_launch),
      .owd_eg_at     (owd_eg_at),
      .dly_valid     (dly_valid),
      .dly_ready     (dly_ready),
      .dly_beat      (dly_beat),
      .dly_send      (dly_send),
      .dly_launch    (dly_launch),
      .dly_hold      (dly_hold),
      .dly_discard   (dly_discard),
      .owd_hold_valid(owd_hold_valid),
      .owd_hold_at   (owd_hold_at),
      .mac_quiet     (mac_quiet)
  );

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ENVIRONMENT
  // Local time counts by one or jumps anywhere, and every jump is reported
  // on time_step three cycles later. A report may also come alone, for a
  // step that leaves the low word counting. owd sends frames of eight beats,
  // flags a launch frame on its first beat and keeps offering it until it
  // is taken. It announces a launch with its time near local time, before
  // the frame and after the last report, keeps the announcement until the
  // first beat is taken, and drops it the cycle after a report. The
  // crossing writer takes beats only of a frame it may start or has
  // started.
  logic [ 2:0] in_beat_q;
  logic        in_launch_q;
  logic        out_frame_q;
  logic        out_launch_q;
  logic        hold_valid_q;
  logic [31:0] hold_at_q;
  logic        first_in;
  logic        launch_in;
  logic        launch_in_q;
  logic        jump;
  logic [ 2:0] jump_hist_q;
  logic        step_q;
  logic [ 3:0] step_age_q;  // cycles since the last report, saturating
  logic        offer_q;  // a launch first beat was offered and not taken
  logic        fresh_q;  // the announcement came after the last report
  logic        time_ok_q;

  assign first_in  = owd_eg_valid && owd_eg_ready && (in_beat_q == 3'd0);
  assign launch_in = first_in && owd_eg_launch;
  assign jump      = time_ok_q && (time_now_lo != time_prev_q + 32'd1);

  always_ff @(posedge clk) time_prev_q <= time_now_lo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q    <= 3'd0;
      in_launch_q  <= 1'b0;
      out_frame_q  <= 1'b0;
      out_launch_q <= 1'b0;
      hold_valid_q <= 1'b0;
      launch_in_q  <= 1'b0;
      jump_hist_q  <= 3'd0;
      step_q       <= 1'b0;
      step_age_q   <= 4'hF;
      offer_q      <= 1'b0;
      fresh_q      <= 1'b0;
      time_ok_q    <= 1'b0;
    end else begin
      time_ok_q   <= 1'b1;
      launch_in_q <= launch_in;
      if (owd_eg_valid && owd_eg_ready) in_beat_q <= in_beat_q + 3'd1;
      if (first_in) in_launch_q <= owd_eg_launch;
      if (dly_valid && dly_ready) begin
        out_frame_q  <= !dly_beat[72];
        out_launch_q <= dly_launch;
      end
      hold_valid_q <= owd_hold_valid;
      hold_at_q    <= owd_hold_at;
      jump_hist_q  <= {jump_hist_q[1:0], jump};
      step_q       <= time_step;
      if (time_step) step_age_q <= 4'd0;
      else if (step_age_q != 4'hF) step_age_q <= step_age_q + 4'd1;
      offer_q <= owd_eg_valid && owd_eg_launch && !owd_eg_ready;
      if (time_step) fresh_q <= 1'b0;
      else if (owd_hold_valid && !hold_valid_q) fresh_q <= 1'b1;
    end
  end

  always_comb begin
    if (jump_hist_q[2] && rst_n) assume (time_step);
    assume (owd_eg_last == (in_beat_q == 3'd7));
    if (owd_eg_valid && in_beat_q != 3'd0) assume (!owd_eg_launch);
    if (offer_q && rst_n) assume (owd_eg_valid && owd_eg_launch);
    if (owd_eg_valid && owd_eg_launch && !offer_q) begin
      assume (owd_hold_valid && (hold_valid_q ? fresh_q : !time_step) && owd_eg_at == owd_hold_at);
    end
    if (owd_eg_valid && owd_eg_launch && owd_hold_valid) assume (owd_eg_at == owd_hold_at);
    if (hold_valid_q && owd_hold_valid && rst_n) assume (owd_hold_at == hold_at_q);
    if (hold_valid_q && !owd_hold_valid && rst_n) assume (launch_in_q || step_q);
    if (step_q) assume (!owd_hold_valid);
    if (owd_hold_valid && !hold_valid_q) begin
      assume ((owd_hold_at - time_now_lo + 32'h0010_0000) < 32'h0020_0000);
      assume (step_age_q >= 4'd8 && !time_step);
    end
    if (dly_ready) assume (out_frame_q || dly_send);
  end

  // PROPERTIES
  // Times in the slot are kept less one.
  logic [31:0] since_slot;
  logic [31:0] since_prev;
  logic [31:0] pending_at_prev_q;
  logic        pending_prev_q;
  logic        waiting_prev_q;
  logic        launch_start;
  logic        answer_start;

  assign since_slot   = time_now_lo - dut.slot_at_q - 32'd1;
  assign since_prev   = time_now_lo - pending_at_prev_q - 32'd1;
  assign launch_start = dly_valid && dly_ready && dly_launch && !out_frame_q;
  assign answer_start = dly_valid && dly_ready && !dly_launch && !out_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_prev_q <= 1'b0;
      waiting_prev_q <= 1'b0;
    end else begin
      pending_prev_q <= dut.pending;
      waiting_prev_q <= dut.slot_waiting;
    end
  end

  always_ff @(posedge clk) pending_at_prev_q <= dut.slot_held_q ? dut.slot_at_q : dut.announced_at_q;

  // A launch frame in the slot or offered when local time jumps or a step
  // is reported is doomed, and a launch frame that is not leaves within
  // 2^23 cycles of its time, which keeps the signed compares away from
  // their wrap.
  logic doomed_q;
  logic counting;

  assign counting = !jump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) doomed_q <= 1'b0;
    else if ((jump || time_step) && ((dut.slot_held_q && !dut.slot_started_q && !dut.slot_pop_last) ||
        (owd_eg_valid && owd_eg_launch && in_beat_q == 3'd0)))
      doomed_q <= 1'b1;
    else if (dut.slot_pop_last && !dut.slot_started_q) doomed_q <= 1'b0;
  end

  always_comb begin
    if (dut.slot_held_q && !doomed_q) assume ((since_slot + 32'h0080_0000) < 32'h0100_0000);
  end

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // queue bookkeeping, which the induction needs
      a_slot_count : assert (dut.u_slot.count_q <= 4'd8);
      a_slot_ptrs : assert ((dut.u_slot.wr_ptr_q - dut.u_slot.rd_ptr_q) == dut.u_slot.count_q[2:0]);
      a_ans_count : assert (dut.u_answers.count_q <= 6'd32);
      a_ans_ptrs :
      assert ((dut.u_answers.wr_ptr_q - dut.u_answers.rd_ptr_q) == dut.u_answers.count_q[4:0]);
      a_in_frame : assert (dut.in_frame_q == (in_beat_q != 3'd0));
      a_in_lane : assert (!dut.in_frame_q || (dut.in_launch_q == in_launch_q));
      a_out_frame : assert (out_frame_q == dut.out_frame_q);
      a_out_lane : assert (!out_frame_q || (out_launch_q == dut.out_launch_q));
      a_started : assert (dut.slot_started_q == (out_frame_q && out_launch_q));
      a_started_held : assert (!dut.slot_started_q || dut.slot_whole_q);
      a_discard_alone : assert (!(dut.discard_q && dut.slot_started_q));
      a_discard_held : assert (!dut.discard_q || dut.slot_held_q);
      a_whole_held : assert (!dut.slot_whole_q || dut.slot_held_q);
      a_slot_empty : assert (dut.slot_held_q || dut.u_slot.count_q == 4'd0);
      // the copies shifted by the slack follow their launch times
      a_slot_late_copy :
      assert (!dut.slot_held_q || (dut.slot_at_late_q == dut.slot_at_q + 32'd40));
      a_announced_late_copy : assert (dut.announced_at_late_q == dut.announced_at_q + 32'd40);
      a_slot_filling :
      assert (!(dut.slot_held_q && !dut.slot_whole_q) ||
          (dut.in_frame_q && dut.in_launch_q && dut.u_slot.count_q == {1'b0, in_beat_q}));
      a_slot_whole :
      assert (!(dut.slot_whole_q && !dut.slot_started_q && !dut.discard_q) ||
          dut.u_slot.count_q == 4'd8);
      a_slot_in_frame :
      assert (!(dut.in_frame_q && dut.in_launch_q) || (dut.slot_held_q && !dut.slot_whole_q));
      a_late :
      assert (doomed_q || !counting || !dut.slot_held_q || !(dut.late_q || dut.discard_q) ||
          (!since_slot[31] && (since_slot > 32'd40)));
      a_time_ok : assert (dut.time_ok_q == time_ok_q);
      a_doomed : assert (doomed_q == dut.stepped_q);
      a_doomed_frame :
      assert (!doomed_q || (dut.slot_held_q && !dut.slot_started_q) ||
          (owd_eg_valid && owd_eg_launch && in_beat_q == 3'd0));
      // a launch frame waiting at a step never leaves, and the hold ends
      // two cycles after the report
      a_step_no_launch : assert (!launch_start || !doomed_q);
      a_step_ends_hold : assert (step_age_q != 4'd1 || !dly_hold);
      // never early, never more than 40 cycles late, on time at the exact cycle
      a_not_early : assert (!launch_start || !since_slot[31]);
      a_not_late : assert (!launch_start || (since_slot <= 32'd40));
      a_on_time :
      assert (!(waiting_prev_q && dut.slot_held_q && dut.slot_whole_q &&
          since_slot == 32'd0 && !doomed_q && counting && !time_step && !mac_quiet) ||
          dut.launch_send);
      // nothing starts while the MAC side is quiet
      a_quiet_no_start : assert (!mac_quiet || !(answer_start || launch_start));
      // the hold covers the 2,048 cycles before the launch and the 40 after,
      // no more, and no answer starts inside it
      a_hold_covers :
      assert (!(counting && pending_prev_q && ($signed(
          since_prev
      ) >= -32'sd2048) && ($signed(
          since_prev
      ) <= 32'sd40)) || dly_hold);
      a_hold_inside :
      assert (!(dly_hold && counting) || (pending_prev_q && ($signed(
          since_prev
      ) >= -32'sd2048) && ($signed(
          since_prev
      ) <= 32'sd40)));
      a_answer_not_held : assert (!answer_start || !dly_hold);
      a_discard_no_start : assert (!dly_discard || !(answer_start || launch_start));
    end
  end

  // The slot holds one frame, whose last beat is the entry before the
  // write pointer once the frame is whole, and no valid entry is last before.
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      for (int k = 0; k < 8; k++) begin
        if (k < dut.u_slot.count_q) begin
          assert (dut.u_slot.mem[dut.u_slot.rd_ptr_q+3'(k)][72] ==
              (dut.slot_whole_q && (dut.u_slot.rd_ptr_q + 3'(k) == dut.u_slot.wr_ptr_q - 3'd1)));
        end
      end
    end
  end

  // COVER
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      c_launch : cover (launch_start && since_slot == 32'd0);
      c_answer_then_launch : cover (launch_start && dut.ans_whole_q == 3'd1);
      c_hold_announced : cover (dly_hold && !dut.slot_held_q);
      c_step_discard : cover (doomed_q && dly_discard);
      c_quiet_discard : cover (!doomed_q && dly_discard && mac_quiet);
    end
  end

endmodule
