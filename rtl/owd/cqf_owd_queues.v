// Start, timestamp, outstanding-frame and event queues of the delay unit.
module cqf_owd_queues (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] time_now,
    // starts from DM_START and Remote Requests
    input  wire        csr_dm_start_valid,
    input  wire [ 8:0] csr_dm_start,
    output wire        owd_dm_start_room,
    input  wire        remote_push,
    input  wire [72:0] remote_start,
    output wire        starts_full,
    input  wire        remote_held,
    output wire [ 3:0] start_count,
    output wire        start_valid,
    input  wire        start_pop,
    output wire [72:0] start_out,
    // egress timestamps from tx
    input  wire        tx_owd_ts_valid,
    input  wire        tx_owd_ts_lost,
    input  wire [79:0] tx_owd_ts,
    input  wire        tx_owd_ts_launch,
    output wire        ts_valid,
    input  wire        ts_pop,
    output wire [81:0] ts_out,
    // frames out, per lane
    input  wire        out_push,
    input  wire [13:0] out_in,
    output wire [13:0] out_head,
    input  wire        lout_push,
    input  wire [11:0] lout_in,
    output wire [11:0] lout_head,
    output wire        out_room,
    output wire        lout_room,
    // counter events
    input  wire        ev_push,
    input  wire [ 8:0] ev_in,
    input  wire [ 7:0] ev_in_inc,
    output wire        ev_room,
    output wire        owd_ev_valid,
    input  wire        owd_ev_ready,
    output wire [10:0] owd_ev_id,
    output wire [ 7:0] owd_ev_inc
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // START QUEUE
  // DM_START pulses come a cycle after the write's access phase, so the
  // start is stamped with local time less one. csr judges room at the setup
  // phase of the next write, which can be the cycle of this pulse, so the
  // pulse counts as taken. A Remote Request judged in the same window can
  // land behind it, which the spare places absorb.
  /* verilator lint_off UNUSEDSIGNAL */
  wire start_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [CQF_DM_START_ADDR_W:0] StartsFull = CQF_DM_STARTS[CQF_DM_START_ADDR_W:0];
  localparam [CQF_DM_START_ADDR_W:0] StartsLast = StartsFull - 1'b1;

  wire start_push = csr_dm_start_valid || remote_push;
  // The write cycle is formed in carry-select slices, since a 64-bit
  // decrement ripples past the cycle.
  wire [63:0] time_before;
  /* verilator lint_off UNUSEDSIGNAL */
  wire before_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_add_cs #(
      .WIDTH(64)
  ) u_before (
      .add_a   (time_now),
      .add_b   ({64{1'b1}}),
      .add_cin (1'b0),
      .add_sum (time_before),
      .add_cout(before_carry)
  );

  wire [CQF_DM_START_W-1:0] start_in = csr_dm_start_valid ?
      {csr_dm_start, time_before} : remote_start;
  assign starts_full = (start_count >= StartsFull) || ((start_count == StartsLast) && csr_dm_start_valid);

  // A waiting Remote Request holds its place until it is pushed.
  wire [CQF_DM_START_ADDR_W:0] start_taken = start_count + {{CQF_DM_START_ADDR_W{1'b0}}, remote_held};

  assign owd_dm_start_room = (start_taken < StartsLast) ||
      ((start_taken == StartsLast) && !csr_dm_start_valid);

  cqf_fifo #(
      .WIDTH (CQF_DM_START_W),
      .DEPTH (CQF_DM_START_DEPTH),
      .ADDR_W(CQF_DM_START_ADDR_W)
  ) u_starts (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (start_push),
      .fifo_in_ready (start_in_ready),
      .fifo_in_data  (start_in),
      .fifo_out_valid(start_valid),
      .fifo_out_ready(start_pop),
      .fifo_out_data (start_out),
      .fifo_count    (start_count)
  );

  // EGRESS TIMESTAMPS AND OUTSTANDING FRAMES
  // tx reports every delay frame once, in the order the frames started, with
  // the lane it came from. Each lane keeps its own frames in build order, and
  // the two together never hold more than CQF_DM_OUTST, so the report queue
  // never overflows.
  wire [ CQF_DM_OUTST_W:0] out_count;
  wire [CQF_DM_LOUTST_W:0] lout_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     out_valid;  // a report always has its frame
  wire                     lout_valid;
  wire                     ts_in_ready;
  wire                     out_in_ready;
  wire                     lout_in_ready;
  wire [ CQF_DM_OUTST_W:0] ts_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                     ts_launch = ts_out[81];

  cqf_fifo #(
      .WIDTH (82),
      .DEPTH (CQF_DM_OUTST),
      .ADDR_W(CQF_DM_OUTST_W)
  ) u_ts (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tx_owd_ts_valid),
      .fifo_in_ready (ts_in_ready),
      .fifo_in_data  ({tx_owd_ts_launch, tx_owd_ts_lost, tx_owd_ts}),
      .fifo_out_valid(ts_valid),
      .fifo_out_ready(ts_pop),
      .fifo_out_data (ts_out),
      .fifo_count    (ts_count)
  );

  cqf_fifo #(
      .WIDTH (CQF_DM_OUT_W),
      .DEPTH (CQF_DM_OUTST),
      .ADDR_W(CQF_DM_OUTST_W)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_push),
      .fifo_in_ready (out_in_ready),
      .fifo_in_data  (out_in),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(ts_pop && !ts_launch),
      .fifo_out_data (out_head),
      .fifo_count    (out_count)
  );

  cqf_fifo #(
      .WIDTH (CQF_DM_LOUT_W),
      .DEPTH (CQF_DM_LOUTST),
      .ADDR_W(CQF_DM_LOUTST_W)
  ) u_lout (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (lout_push),
      .fifo_in_ready (lout_in_ready),
      .fifo_in_data  (lout_in),
      .fifo_out_valid(lout_valid),
      .fifo_out_ready(ts_pop && ts_launch),
      .fifo_out_data (lout_head),
      .fifo_count    (lout_count)
  );

  wire [CQF_DM_OUTST_W+1:0] out_total = {1'b0, out_count} + {{CQF_DM_OUTST_W{1'b0}}, lout_count};
  assign out_room  = (out_total < CQF_DM_OUTST[CQF_DM_OUTST_W+1:0]);
  assign lout_room = (lout_count != CQF_DM_LOUTST[CQF_DM_LOUTST_W:0]);

  // COUNTER EVENTS
  wire [16:0] ev_out;
  wire [ 2:0] ev_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        ev_in_ready;  // a job starts only with room for its events
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (17),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ev_push),
      .fifo_in_ready (ev_in_ready),
      .fifo_in_data  ({ev_in_inc, ev_in}),
      .fifo_out_valid(owd_ev_valid),
      .fifo_out_ready(owd_ev_ready),
      .fifo_out_data (ev_out),
      .fifo_count    (ev_count)
  );

  assign ev_room    = (ev_count <= 3'd2);
  assign owd_ev_id  = {CQF_PLANE_GLOBAL, ev_out[8:0]};
  assign owd_ev_inc = ev_out[16:9];

endmodule
