// Delay frames ahead of the frame crossing: answers in order, and one launch frame on its cycle.
module cqf_tx_dly (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] time_now_lo,
    input  wire        time_jump,       // the low word did not count by one into this cycle
    input  wire        time_step,       // a step of local time, reported late
    // frames from owd
    input  wire        owd_eg_valid,
    output wire        owd_eg_ready,
    input  wire [63:0] owd_eg_data,
    input  wire [ 7:0] owd_eg_keep,
    input  wire        owd_eg_last,
    input  wire        owd_eg_launch,
    input  wire [31:0] owd_eg_at,
    // beats toward the crossing
    output wire        dly_valid,
    input  wire        dly_ready,
    output wire [72:0] dly_beat,
    output wire        dly_send,        // the selected frame may start now
    output wire        dly_launch,      // the selected frame is the launch frame
    output reg         dly_hold,        // no other frame may start
    output wire        dly_discard,     // a launch frame missed its cycle
    // launch announced by owd before its frame
    input  wire        owd_hold_valid,
    input  wire [31:0] owd_hold_at,
    input  wire        mac_quiet        // the MAC side takes no new frame
);

  `include "cqf_defs.vh"
  `include "cqf_tx.vh"

  localparam [31:0] SlackLess1 = CQF_TX_DLY_SLACK - 32'd1;

  // INPUT
  // A frame flagged launch on its first beat goes to the launch slot, which
  // takes a first beat only when empty. Every other frame is an answer.
  reg  alive_q;
  reg  in_frame_q;
  reg  in_launch_q;
  wire lane_launch = in_frame_q ? in_launch_q : owd_eg_launch;
  wire ans_in_ready;
  wire slot_in_ready;
  reg  slot_held_q;  // a launch frame is in the slot, from its first beat in to its last beat out

  assign owd_eg_ready = alive_q &&
      (lane_launch ? (slot_in_ready && (in_frame_q || !slot_held_q)) : ans_in_ready);

  wire beat_in = owd_eg_valid && owd_eg_ready;
  wire ans_beat_in = beat_in && !lane_launch;
  wire slot_beat_in = beat_in && lane_launch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q     <= 1'b0;
      in_frame_q  <= 1'b0;
      in_launch_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (beat_in) begin
        in_frame_q  <= !owd_eg_last;
        in_launch_q <= lane_launch;
      end
    end
  end

  // LANES
  reg                             out_frame_q;  // a frame is being read by the crossing writer
  reg                             out_launch_q;
  reg                             discard_q;
  wire                            sel_launch;
  wire                            ans_valid;
  wire                            slot_valid;
  wire [       CQF_TX_BEAT_W-1:0] ans_out;
  wire [       CQF_TX_BEAT_W-1:0] slot_out;
  wire                            ans_pop = !sel_launch && ans_valid && dly_ready;
  wire                            slot_take = sel_launch && slot_valid && dly_ready;
  wire                            slot_pop = slot_take || (discard_q && slot_valid);
  wire                            ans_pop_last = ans_pop && ans_out[CQF_TX_BEAT_LAST];
  wire                            slot_pop_last = slot_pop && slot_out[CQF_TX_BEAT_LAST];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     CQF_TX_DLY_ADDR_W:0] ans_count;
  wire [CQF_TX_DLY_SLOT_ADDR_W:0] slot_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (CQF_TX_BEAT_W),
      .DEPTH (CQF_TX_DLY_DEPTH),
      .ADDR_W(CQF_TX_DLY_ADDR_W)
  ) u_answers (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ans_beat_in),
      .fifo_in_ready (ans_in_ready),
      .fifo_in_data  ({owd_eg_last, owd_eg_keep, owd_eg_data}),
      .fifo_out_valid(ans_valid),
      .fifo_out_ready(ans_pop),
      .fifo_out_data (ans_out),
      .fifo_count    (ans_count)
  );

  cqf_fifo #(
      .WIDTH (CQF_TX_BEAT_W),
      .DEPTH (CQF_TX_DLY_SLOT),
      .ADDR_W(CQF_TX_DLY_SLOT_ADDR_W)
  ) u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (slot_beat_in),
      .fifo_in_ready (slot_in_ready),
      .fifo_in_data  ({owd_eg_last, owd_eg_keep, owd_eg_data}),
      .fifo_out_valid(slot_valid),
      .fifo_out_ready(slot_pop),
      .fifo_out_data (slot_out),
      .fifo_count    (slot_count)
  );

  // WHOLE FRAMES
  reg [ 2:0] ans_whole_q;  // answers stored complete
  reg        slot_whole_q;
  reg        slot_started_q;  // the launch frame's first beat has left
  reg [31:0] slot_at_q;  // launch time less one, so the registered compares meet it
  reg [31:0] slot_at_late_q;  // the same plus CQF_TX_DLY_SLACK

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_whole_q    <= 3'd0;
      slot_held_q    <= 1'b0;
      slot_whole_q   <= 1'b0;
      slot_started_q <= 1'b0;
    end else begin
      ans_whole_q <= ans_whole_q + {2'd0, ans_beat_in && owd_eg_last} - {2'd0, ans_pop_last};
      if (slot_beat_in && !in_frame_q) begin
        slot_held_q <= 1'b1;
      end else if (slot_pop_last) begin
        slot_held_q <= 1'b0;
      end
      if (slot_beat_in && owd_eg_last) begin
        slot_whole_q <= 1'b1;
      end else if (slot_pop_last) begin
        slot_whole_q <= 1'b0;
      end
      if (slot_take) begin
        slot_started_q <= !slot_out[CQF_TX_BEAT_LAST];
      end
    end
  end

  always @(posedge clk) begin
    if (slot_beat_in && !in_frame_q) begin
      slot_at_q      <= owd_eg_at - 32'd1;
      slot_at_late_q <= owd_eg_at + SlackLess1;
    end
  end

  // ANNOUNCED LAUNCH
  // owd announces the launch well before its frame comes, and drops the
  // announcement the cycle after the first beat is taken, so the slot and
  // the announcement overlap by a cycle and the hold never lapses.
  reg        announced_q;
  reg [31:0] announced_at_q;
  reg [31:0] announced_at_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced_q <= 1'b0;
    end else begin
      announced_q <= owd_hold_valid;
    end
  end

  always @(posedge clk) begin
    announced_at_q      <= owd_hold_at - 32'd1;
    announced_at_late_q <= owd_hold_at + SlackLess1;
  end

  // TIME STEPS
  // A launch frame that has not started when local time steps is dropped,
  // because its cycle belongs to the old timeline. The step is seen here in
  // the cycle the low word jumps, before any compare below can act on it,
  // and again on the time base's late report, which also covers a step
  // that leaves the low word counting.
  reg  time_ok_q;
  reg  stepped_q;  // the launch frame in or entering the slot is dropped
  reg  stale_q;  // the announced launch is dropped by owd
  wire time_moved = time_ok_q && time_jump;
  wire launch_entering = owd_eg_valid && owd_eg_launch && !in_frame_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_ok_q <= 1'b0;
      stepped_q <= 1'b0;
      stale_q   <= 1'b0;
    end else begin
      time_ok_q <= 1'b1;
      if ((time_moved || time_step) && (owd_hold_valid || announced_q)) begin
        stale_q <= 1'b1;
      end else if (!owd_hold_valid) begin
        stale_q <= 1'b0;
      end
      if ((time_moved || time_step) &&
          ((slot_held_q && !slot_started_q && !slot_pop_last) || launch_entering)) begin
        stepped_q <= 1'b1;
      end else if (slot_pop_last && discard_q) begin
        stepped_q <= 1'b0;
      end
    end
  end

  // LAUNCH TIMING
  // All compares are registered. The hold covers the cycles from the launch
  // less CQF_TX_DLY_HOLD to the launch plus CQF_TX_DLY_SLACK while the launch
  // frame has not started, and go_q and late_q judge the frame in the slot.
  // Each launch gives two distances, to its cycle and to its cycle plus
  // CQF_TX_DLY_SLACK, from copies registered as it is loaded. Every test
  // below is then a sign, a zero or a 12-bit compare after one carry-select
  // subtraction, and the slot flag picks among the results.
  wire        slot_waiting = slot_held_q && !slot_started_q;
  wire        pending = (slot_waiting && !stepped_q) || (announced_q && !stale_q);
  wire [31:0] slot_to;  // to the launch, less one
  wire [31:0] announced_to;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] slot_to_late;  // to the end of the slack, less one, of which only the sign is read
  wire [31:0] announced_to_late;
  wire [ 3:0] to_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_add_cs #(
      .WIDTH(32)
  ) u_slot_to (
      .add_a   (slot_at_q),
      .add_b   (~time_now_lo),
      .add_cin (1'b1),
      .add_sum (slot_to),
      .add_cout(to_carry[0])
  );

  cqf_add_cs #(
      .WIDTH(32)
  ) u_slot_to_late (
      .add_a   (slot_at_late_q),
      .add_b   (~time_now_lo),
      .add_cin (1'b1),
      .add_sum (slot_to_late),
      .add_cout(to_carry[1])
  );

  cqf_add_cs #(
      .WIDTH(32)
  ) u_announced_to (
      .add_a   (announced_at_q),
      .add_b   (~time_now_lo),
      .add_cin (1'b1),
      .add_sum (announced_to),
      .add_cout(to_carry[2])
  );

  cqf_add_cs #(
      .WIDTH(32)
  ) u_announced_to_late (
      .add_a   (announced_at_late_q),
      .add_b   (~time_now_lo),
      .add_cin (1'b1),
      .add_sum (announced_to_late),
      .add_cout(to_carry[3])
  );

  // A launch at most CQF_TX_DLY_HOLD ahead, which fits 12 bits.
  function near_hold;
    input [31:0] to;
    begin
      near_hold = (to[31:12] == 20'd0) && (to[11:0] <= CQF_TX_DLY_HOLD[11:0]);
    end
  endfunction

  // At or past the launch its distance is negative or zero. Past the slack
  // the later distance is negative too, and it cannot wrap there.
  wire slot_due = slot_to[31] || (slot_to == 32'd0);
  wire slot_late = slot_to[31] && slot_to_late[31];
  wire slot_hold = (slot_to[31] && !slot_to_late[31]) || near_hold(slot_to);
  wire announced_hold = (announced_to[31] && !announced_to_late[31]) || near_hold(announced_to);
  reg  go_q;
  reg  late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q     <= 1'b0;
      late_q   <= 1'b0;
      dly_hold <= 1'b0;
    end else begin
      go_q     <= slot_waiting && slot_due;
      late_q   <= slot_waiting && slot_late;
      dly_hold <= pending && (slot_held_q ? slot_hold : announced_hold);
    end
  end

  // LATE LAUNCH FRAMES
  // A launch frame that has not entered the crossing by its cycle plus
  // CQF_TX_DLY_SLACK is read out of the slot and dropped, because its t1
  // would no longer be the time it leaves.
  assign dly_discard = (late_q || stepped_q) && slot_whole_q && !slot_started_q && !discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (dly_discard) begin
      discard_q <= 1'b1;
    end else if (slot_pop_last) begin
      discard_q <= 1'b0;
    end
  end

  // OUTPUT
  // Between frames the launch frame goes first once due. An answer goes
  // whenever one is whole and no hold is on, except in the cycle of a
  // discard, which takes the tag queue's one write that cycle. Neither
  // starts while the MAC side is quiet, so a launch frame held over its
  // cycle plus CQF_TX_DLY_SLACK is dropped like any late one.
  wire launch_send = slot_whole_q && go_q && !late_q && !discard_q && !slot_started_q &&
      !stepped_q && !time_moved && !time_step && !mac_quiet;
  wire answer_send = (ans_whole_q != 3'd0) && !dly_hold && !dly_discard && !mac_quiet;

  assign sel_launch = out_frame_q ? out_launch_q : launch_send;
  assign dly_send   = launch_send || answer_send;
  assign dly_launch = sel_launch;
  assign dly_valid  = sel_launch ? slot_valid : ans_valid;
  assign dly_beat   = sel_launch ? slot_out : ans_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_frame_q  <= 1'b0;
      out_launch_q <= 1'b0;
    end else if (slot_take || ans_pop) begin
      out_frame_q  <= !dly_beat[CQF_TX_BEAT_LAST];
      out_launch_q <= sel_launch;
    end
  end

endmodule
