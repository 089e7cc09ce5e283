// Egress timestamps of delay frames, returned to owd in frame order.
module cqf_tx_dts (
    input  wire        clk,
    input  wire        rst_n,
    // delay frames handed to the crossing
    input  wire        dts_start,
    input  wire [ 7:0] dts_start_tag,
    input  wire        dts_start_launch,
    input  wire        dts_discard,       // a launch frame dropped before the crossing
    // timestamps matched to delay frames
    input  wire        dts_hit,
    input  wire [ 7:0] dts_hit_tag,
    input  wire [79:0] dts_hit_ts,
    // unresolved tags of the outstanding table
    input  wire [ 7:0] ts_oldest,
    input  wire [ 7:0] ts_count,
    // reports to owd
    output reg         tx_owd_ts_valid,
    output reg         tx_owd_ts_lost,
    output reg  [79:0] tx_owd_ts,
    output reg         tx_owd_ts_launch
);

  `include "cqf_defs.vh"
  `include "cqf_tx.vh"

  // A tag is resolved once it has left the outstanding table, either by its
  // own timestamp or as lost. A crossing close empties the table, and no
  // frame starts for CQF_TX_QUIET MAC cycles after it reopens, so the old
  // tags drain before new ones can alias them.
  wire                        tag_valid;
  wire [                 9:0] tag_out;
  wire                        tag_launch = tag_out[9];
  wire                        tag_dropped = tag_out[8];
  wire [                 7:0] tag_head = tag_out[7:0];
  wire                        hit_valid;
  wire [                87:0] hit_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        tag_in_ready;  // owd keeps at most CQF_TX_DLY_OUTST frames out
  wire                        hit_in_ready;
  wire [CQF_TX_DLY_OUTST_W:0] tag_count;
  wire [CQF_TX_DLY_OUTST_W:0] hit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                 7:0] behind = tag_head - ts_oldest;
  wire                        resolved = tag_valid && (tag_dropped || (behind >= ts_count));
  wire                        matched = !tag_dropped && hit_valid && (hit_head[87:80] == tag_head);

  cqf_fifo #(
      .WIDTH (10),
      .DEPTH (CQF_TX_DLY_OUTST),
      .ADDR_W(CQF_TX_DLY_OUTST_W)
  ) u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (dts_start || dts_discard),
      .fifo_in_ready (tag_in_ready),
      .fifo_in_data  ({dts_discard || dts_start_launch, dts_discard, dts_start_tag}),
      .fifo_out_valid(tag_valid),
      .fifo_out_ready(resolved),
      .fifo_out_data (tag_out),
      .fifo_count    (tag_count)
  );

  cqf_fifo_wide #(
      .WIDTH (88),
      .DEPTH (CQF_TX_DLY_OUTST),
      .ADDR_W(CQF_TX_DLY_OUTST_W)
  ) u_hits (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (dts_hit),
      .fifo_in_ready (hit_in_ready),
      .fifo_in_data  ({dts_hit_tag, dts_hit_ts}),
      .fifo_out_valid(hit_valid),
      .fifo_out_ready(resolved && matched),
      .fifo_out_data (hit_head),
      .fifo_count    (hit_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_owd_ts_valid <= 1'b0;
      tx_owd_ts_lost  <= 1'b0;
    end else begin
      tx_owd_ts_valid <= resolved;
      tx_owd_ts_lost  <= !matched;
    end
  end

  always @(posedge clk) begin
    tx_owd_ts        <= hit_head[79:0];
    tx_owd_ts_launch <= tag_launch;
  end

endmodule
