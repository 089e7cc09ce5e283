// Egress unit: job queues, deadline pick, frame store and the MAC crossing.
module cqf_tx (
    input  wire        clk_mac,
    input  wire        rst_mac_n,
    input  wire        clk_radio,
    input  wire        rst_radio_n,
    input  wire        rst_mac_raw_n,
    input  wire        rst_radio_raw_n,
    // jobs from the capture
    input  wire        cap_job_valid,
    output wire        cap_job_ready,
    input  wire [ 5:0] cap_job_stream,
    input  wire [103:0] cap_job_data,
    // packet requests to the builder
    output wire        tx_pkt_valid,
    input  wire        tx_pkt_ready,
    output wire [ 5:0] tx_pkt_stream,
    output wire        tx_pkt_first,
    output wire [103:0] tx_pkt_job,
    // frames from the builder
    input  wire        bld_eg_valid,
    output wire        bld_eg_ready,
    input  wire [63:0] bld_eg_data,
    input  wire [ 7:0] bld_eg_keep,
    input  wire        bld_eg_last,
    input  wire        bld_eg_job_last,
    // delay frames from owd and their egress timestamps
    input  wire        owd_eg_valid,
    output wire        owd_eg_ready,
    input  wire [63:0] owd_eg_data,
    input  wire [ 7:0] owd_eg_keep,
    input  wire        owd_eg_last,
    input  wire        owd_eg_launch,
    input  wire [31:0] owd_eg_at,
    output wire        tx_owd_ts_valid,
    output wire        tx_owd_ts_lost,
    output wire [79:0] tx_owd_ts,
    // MAC TX
    output wire        mac_tx_tvalid,
    input  wire        mac_tx_tready,
    output wire [63:0] mac_tx_tdata,
    output wire [ 7:0] mac_tx_tkeep,
    output wire        mac_tx_tlast,
    output wire        mac_tx_tuser,
    output wire [ 7:0] mac_tx_tag,
    input  wire        mac_txts_valid,
    input  wire [ 7:0] mac_txts_tag,
    input  wire [79:0] mac_txts_ts,
    // local time and counter events
    input  wire [63:0] time_next,
    input  wire        time_step_stb,
    input  wire        time_hold,       // a coming pps will step local time
    output wire        tx_ev_valid,
    input  wire        tx_ev_ready,
    output wire [10:0] tx_ev_id,
    output wire [ 7:0] tx_ev_inc,
    // launch announced by owd, and the lane of each delay timestamp
    input  wire        owd_hold_valid,
    input  wire [31:0] owd_hold_at,
    output wire        tx_owd_ts_launch
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_tx.vh"

  // LOCAL TIME
  // The time base presents local time a cycle early, so this copy is local time.
  // Whether the low word counted by one into a cycle is also found a cycle
  // early, from time_next, because the starts into the frame crossing take
  // it and have no room left for a 32-bit compare. The increment is taken
  // from this copy, since time_next comes late from the pps.
  reg  [63:0] time_now_q;
  reg         time_jump_q;  // the low word did not count by one into this cycle
  wire [63:0] time_now = time_now_q;
  wire [31:0] time_after = time_now_q[31:0] + 32'd1;

  always @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) begin
      time_now_q  <= 64'd0;
      time_jump_q <= 1'b0;
    end else begin
      time_now_q  <= time_next;
      time_jump_q <= (time_next[31:0] != time_after);
    end
  end

  // CROSSING RESETS
  // Either reset clears both sides of every crossing. The other domain's reset
  // reaches each side only through a synchronizer on that side's clock.
  wire xrst_mac_n;
  wire xrst_radio_n;
  wire mac_req_n;
  wire mac_state_n;
  wire radio_req_n;
  wire radio_state_n;

  cqf_xrst u_xrst_mac (
      .clk         (clk_mac),
      .rst_pin_n   (rst_mac_raw_n),
      .peer_req_n  (radio_req_n),
      .peer_state_n(radio_state_n),
      .xrst_req_n  (mac_req_n),
      .xrst_state_n(mac_state_n),
      .xrst_n      (xrst_mac_n)
  );

  cqf_xrst u_xrst_radio (
      .clk         (clk_radio),
      .rst_pin_n   (rst_radio_raw_n),
      .peer_req_n  (mac_req_n),
      .peer_state_n(mac_state_n),
      .xrst_req_n  (radio_req_n),
      .xrst_state_n(radio_state_n),
      .xrst_n      (xrst_radio_n)
  );

  // JOB QUEUES AND PICK
  wire store_room;
  wire frame_done;
  wire frame_job_last;

  // Local time is compared on its low word.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] time_unused = time_now;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_tx_jobq #(
      .STREAMS (CQF_NUM_STREAM),
      .STREAM_W(CQF_STREAM_W),
      .QDEPTH  (CQF_TX_QDEPTH),
      .QADDR_W (CQF_TX_QADDR_W)
  ) u_jobq (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .time_now_lo   (time_now[31:0]),
      .cap_job_valid (cap_job_valid),
      .cap_job_ready (cap_job_ready),
      .cap_job_stream(cap_job_stream),
      .cap_job_data  (cap_job_data),
      .tx_pkt_valid  (tx_pkt_valid),
      .tx_pkt_ready  (tx_pkt_ready),
      .tx_pkt_stream (tx_pkt_stream),
      .tx_pkt_first  (tx_pkt_first),
      .tx_pkt_job    (tx_pkt_job),
      .store_room    (store_room),
      .frame_done    (frame_done),
      .frame_job_last(frame_job_last)
  );

  // DELAY FRAMES
  wire        dly_valid;
  wire        dly_ready;
  wire [72:0] dly_beat;
  wire        dly_send;
  wire        dly_launch;
  wire        dly_hold;
  wire        dly_discard;
  wire        dly_quiet;

  cqf_tx_dly u_dly (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .time_now_lo   (time_now[31:0]),
      .time_jump     (time_jump_q),
      .time_step     (time_step_stb),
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
      .mac_quiet     (dly_quiet)
  );

  // FRAME STORE
  wire                   start_valid;
  wire [            5:0] start_stream;
  wire [           31:0] start_dead;
  wire [            7:0] ts_next_tag;
  wire                   ts_room;
  wire                   xf_wr_valid;
  wire                   xf_wr_ready;
  wire [CQF_TX_XF_W-1:0] xf_wr_data;
  wire                   xf_wr_open;

  cqf_tx_store #(
      .STORE_DEPTH (CQF_TX_STORE_DEPTH),
      .STORE_ADDR_W(CQF_TX_STORE_ADDR_W),
      .MAX_BEATS   (CQF_TX_MAX_BEATS)
  ) u_store (
      .clk            (clk_radio),
      .rst_n          (rst_radio_n),
      .time_now_lo    (time_now[31:0]),
      .time_jump      (time_jump_q),
      .req_taken      (tx_pkt_valid && tx_pkt_ready),
      .req_stream     (tx_pkt_stream),
      .req_dead       (tx_pkt_job[CQF_JB_DEAD_LO+:32]),
      .req_elig       (tx_pkt_job[CQF_JB_ELIG_LO+:32]),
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
      .mac_quiet      (dly_quiet),
      .ts_next_tag    (ts_next_tag),
      .ts_room        (ts_room),
      .start_valid    (start_valid),
      .start_stream   (start_stream),
      .start_dead     (start_dead),
      .xf_valid       (xf_wr_valid),
      .xf_ready       (xf_wr_ready),
      .xf_data        (xf_wr_data),
      .xf_open        (xf_wr_open)
  );

  // FRAME CROSSING
  wire                      xf_rd_valid;
  wire                      xf_rd_ready;
  wire [   CQF_TX_XF_W-1:0] xf_rd_data;
  wire                      xf_rd_open;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CQF_TX_XF_ADDR_W:0] xf_wr_level;  // the writer stops on ready alone
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_afifo #(
      .WIDTH (CQF_TX_XF_W),
      .DEPTH (CQF_TX_XF_DEPTH),
      .ADDR_W(CQF_TX_XF_ADDR_W)
  ) u_xf_afifo (
      .wr_clk        (clk_radio),
      .wr_rst_n      (xrst_radio_n),
      .afifo_wr_valid(xf_wr_valid),
      .afifo_wr_ready(xf_wr_ready),
      .afifo_wr_data (xf_wr_data),
      .afifo_wr_open (xf_wr_open),
      .afifo_wr_level(xf_wr_level),
      .rd_clk        (clk_mac),
      .rd_rst_n      (xrst_mac_n),
      .afifo_rd_valid(xf_rd_valid),
      .afifo_rd_ready(xf_rd_ready),
      .afifo_rd_data (xf_rd_data),
      .afifo_rd_open (xf_rd_open)
  );

  // MAC SIDE
  wire                   xt_wr_valid;
  wire                   xt_wr_ready;
  wire [CQF_TX_XT_W-1:0] xt_wr_data;
  wire                   xt_wr_open;
  wire                   mac_quiet;

  cqf_tx_mac u_mac (
      .clk_mac       (clk_mac),
      .rst_mac_n     (rst_mac_n),
      .xrst_mac_n    (xrst_mac_n),
      .xf_valid      (xf_rd_valid),
      .xf_ready      (xf_rd_ready),
      .xf_data       (xf_rd_data),
      .xf_open       (xf_rd_open),
      .mac_tx_tvalid (mac_tx_tvalid),
      .mac_tx_tready (mac_tx_tready),
      .mac_tx_tdata  (mac_tx_tdata),
      .mac_tx_tkeep  (mac_tx_tkeep),
      .mac_tx_tlast  (mac_tx_tlast),
      .mac_tx_tuser  (mac_tx_tuser),
      .mac_tx_tag    (mac_tx_tag),
      .mac_txts_valid(mac_txts_valid),
      .mac_txts_tag  (mac_txts_tag),
      .mac_txts_ts   (mac_txts_ts),
      .xt_valid      (xt_wr_valid),
      .xt_ready      (xt_wr_ready),
      .xt_data       (xt_wr_data),
      .xt_open       (xt_wr_open),
      .tx_quiet      (mac_quiet)
  );

  // MAC QUIET TIME AND STEP HOLD
  // Every frame waits on this side while the MAC side is quiet, so a launch
  // frame held past its cycle is dropped here instead of leaving late from
  // the crossing, and a second MAC reset in that time finds no frame to
  // lose. The synchronizer resets to quiet and the open crossing is
  // required as well, to avoid a stale low level just after a reopen.
  // Frames also wait while a step is coming, so that every frame in the
  // crossing has reached the MAC port before local time moves.
  wire mac_quiet_radio;

  cqf_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_quiet_sync (
      .clk     (clk_radio),
      .rst_n   (xrst_radio_n),
      .sync_in (mac_quiet),
      .sync_out(mac_quiet_radio)
  );

  assign dly_quiet = mac_quiet_radio || !xf_wr_open || time_hold;

  // TIMESTAMP CROSSING
  wire                      xt_rd_valid;
  wire                      xt_rd_ready;
  wire [   CQF_TX_XT_W-1:0] xt_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CQF_TX_XT_ADDR_W:0] xt_wr_level;  // a timestamp that finds it full is dropped
  wire                      xt_rd_open;  // opens with the frame crossing
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_afifo #(
      .WIDTH (CQF_TX_XT_W),
      .DEPTH (CQF_TX_XT_DEPTH),
      .ADDR_W(CQF_TX_XT_ADDR_W)
  ) u_xt_afifo (
      .wr_clk        (clk_mac),
      .wr_rst_n      (xrst_mac_n),
      .afifo_wr_valid(xt_wr_valid),
      .afifo_wr_ready(xt_wr_ready),
      .afifo_wr_data (xt_wr_data),
      .afifo_wr_open (xt_wr_open),
      .afifo_wr_level(xt_wr_level),
      .rd_clk        (clk_radio),
      .rd_rst_n      (xrst_radio_n),
      .afifo_rd_valid(xt_rd_valid),
      .afifo_rd_ready(xt_rd_ready),
      .afifo_rd_data (xt_rd_data),
      .afifo_rd_open (xt_rd_open)
  );

  // TIMESTAMP MATCHING
  wire [ 7:0] ts_oldest;
  wire [ 7:0] ts_count;
  wire        dts_hit;
  wire [ 7:0] dts_hit_tag;
  wire [79:0] dts_hit_ts;

  cqf_tx_ts u_ts (
      .clk         (clk_radio),
      .rst_n       (rst_radio_n),
      .xf_open     (xf_wr_open),
      .start_valid (start_valid),
      .start_stream(start_stream),
      .start_dead  (start_dead),
      .ts_next_tag (ts_next_tag),
      .ts_room     (ts_room),
      .ts_oldest   (ts_oldest),
      .ts_count    (ts_count),
      .dts_hit     (dts_hit),
      .dts_hit_tag (dts_hit_tag),
      .dts_hit_ts  (dts_hit_ts),
      .dly_discard (dly_discard),
      .xt_valid    (xt_rd_valid),
      .xt_ready    (xt_rd_ready),
      .xt_data     (xt_rd_data),
      .tx_ev_valid (tx_ev_valid),
      .tx_ev_ready (tx_ev_ready),
      .tx_ev_id    (tx_ev_id),
      .tx_ev_inc   (tx_ev_inc)
  );

  cqf_tx_dts u_dts (
      .clk             (clk_radio),
      .rst_n           (rst_radio_n),
      .dts_start       (start_valid && (start_stream == CQF_TX_DELAY_STREAM)),
      .dts_start_tag   (ts_next_tag),
      .dts_start_launch(dly_launch),
      .dts_discard     (dly_discard),
      .dts_hit         (dts_hit),
      .dts_hit_tag     (dts_hit_tag),
      .dts_hit_ts      (dts_hit_ts),
      .ts_oldest       (ts_oldest),
      .ts_count        (ts_count),
      .tx_owd_ts_valid (tx_owd_ts_valid),
      .tx_owd_ts_lost  (tx_owd_ts_lost),
      .tx_owd_ts       (tx_owd_ts),
      .tx_owd_ts_launch(tx_owd_ts_launch)
  );

endmodule
