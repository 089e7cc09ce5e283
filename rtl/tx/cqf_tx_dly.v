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
    output reg         dly_hold        // no other frame may start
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
  wire                            beat_out = dly_valid && dly_ready;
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
      .fifo_out_ready(dly_ready),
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
  reg         go_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q     <= 1'b0;
      dly_hold <= 1'b0;
    end else begin
      go_q <= !beat_out_last && head_launch && (to_launch[31] || (to_launch == 32'd0));
      dly_hold <= !beat_out_last && head_launch && (to_launch[31] || (to_launch <= CQF_TX_DLY_HOLD));
    end
  end

  assign dly_send = meta_valid && (whole_q != 3'd0) && (!meta_out[32] || go_q);

endmodule
