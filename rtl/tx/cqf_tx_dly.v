// Delay-frame queue with the launch hold ahead of the frame crossing.
module cqf_tx_dly (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] time_now_lo,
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
    output wire        dly_send,       // the head frame may start now
    output reg         dly_hold,       // no other frame may start
    output wire        dly_discard     // a launch frame missed its cycle
);

  `include "cqf_defs.vh"
  `include "cqf_tx.vh"

  // BEATS AND FRAME TIMES
  // A frame's launch time is kept less one, so the registered compare below
  // lets the first beat go in the cycle that equals owd_eg_at.
  reg                             alive_q;
  reg                             in_frame_q;
  reg  [                     2:0] whole_q;  // frames stored complete
  wire                            beat_in = owd_eg_valid && owd_eg_ready;
  reg                             discard_q;
  wire                            beat_out = dly_valid && (dly_ready || discard_q);
  wire                            beat_out_last = beat_out && dly_beat[CQF_TX_BEAT_LAST];
  wire                            beat_in_ready;
  wire                            meta_valid;
  wire [                    32:0] meta_out;
  wire                            meta_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     CQF_TX_DLY_ADDR_W:0] beat_count;
  wire [CQF_TX_DLY_META_ADDR_W:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A first beat also waits for a frame time entry. The beats of the head
  // frame leave before its entry does, so the beat queue can have room for a
  // fifth frame while the four entries are still taken.
  assign owd_eg_ready = alive_q && beat_in_ready && (in_frame_q || meta_in_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q    <= 1'b0;
      in_frame_q <= 1'b0;
      whole_q    <= 3'd0;
    end else begin
      alive_q <= 1'b1;
      if (beat_in) begin
        in_frame_q <= !owd_eg_last;
      end
      whole_q <= whole_q + {2'd0, beat_in && owd_eg_last} - {2'd0, beat_out_last};
    end
  end

  cqf_fifo #(
      .WIDTH (CQF_TX_BEAT_W),
      .DEPTH (CQF_TX_DLY_DEPTH),
      .ADDR_W(CQF_TX_DLY_ADDR_W)
  ) u_beats (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (beat_in),
      .fifo_in_ready (beat_in_ready),
      .fifo_in_data  ({owd_eg_last, owd_eg_keep, owd_eg_data}),
      .fifo_out_valid(dly_valid),
      .fifo_out_ready(dly_ready || discard_q),
      .fifo_out_data (dly_beat),
      .fifo_count    (beat_count)
  );

  cqf_fifo #(
      .WIDTH (33),
      .DEPTH (CQF_TX_DLY_META),
      .ADDR_W(CQF_TX_DLY_META_ADDR_W)
  ) u_meta (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (beat_in && !in_frame_q),
      .fifo_in_ready (meta_in_ready),
      .fifo_in_data  ({owd_eg_launch, owd_eg_at - 32'd1}),
      .fifo_out_valid(meta_valid),
      .fifo_out_ready(beat_out_last),
      .fifo_out_data (meta_out),
      .fifo_count    (meta_count)
  );

  // LAUNCH TIMING
  // Both compares are registered, and go_q is cleared for the cycle after a
  // frame leaves so that the next head is judged on its own time.
  wire        head_launch = meta_valid && meta_out[32];
  wire [31:0] to_launch = meta_out[31:0] - time_now_lo;
  wire [31:0] past_launch = time_now_lo - meta_out[31:0];  // cycles since the launch, plus one
  reg         go_q;
  reg         late_q;
  reg         head_out_q;  // the head frame has entered the crossing

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q     <= 1'b0;
      dly_hold <= 1'b0;
      late_q   <= 1'b0;
    end else begin
      go_q <= !beat_out_last && head_launch && (to_launch[31] || (to_launch == 32'd0));
      dly_hold <= !beat_out_last && head_launch && (to_launch[31] || (to_launch <= CQF_TX_DLY_HOLD));
      late_q <= !beat_out_last && head_launch && !past_launch[31] && (past_launch > CQF_TX_DLY_SLACK);
    end
  end

  // LATE LAUNCH FRAMES
  // A launch frame that has not entered the crossing by its cycle plus
  // CQF_TX_DLY_SLACK is read out here and dropped, because its t1 would no
  // longer be the time it leaves.
  assign dly_discard = late_q && !head_out_q && !discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_out_q <= 1'b0;
      discard_q  <= 1'b0;
    end else begin
      if (beat_out) begin
        head_out_q <= !beat_out_last && !discard_q;
      end
      if (dly_discard) begin
        discard_q <= 1'b1;
      end else if (beat_out_last) begin
        discard_q <= 1'b0;
      end
    end
  end

  assign dly_send = meta_valid && (whole_q != 3'd0) && (!meta_out[32] || go_q) && !late_q && !discard_q;

endmodule
