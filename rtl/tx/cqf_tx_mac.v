// MAC side of the egress crossing: frame output, timestamp return and timeouts.
module cqf_tx_mac (
    input  wire        clk_mac,
    input  wire        rst_mac_n,
    input  wire        xrst_mac_n,
    // frame crossing read side
    input  wire        xf_valid,
    output wire        xf_ready,
    input  wire [80:0] xf_data,
    input  wire        xf_open,
    // MAC TX
    output wire        mac_tx_tvalid,
    input  wire        mac_tx_tready,
    output wire [63:0] mac_tx_tdata,
    output wire [ 7:0] mac_tx_tkeep,
    output wire        mac_tx_tlast,
    output wire        mac_tx_tuser,
    output wire [ 7:0] mac_tx_tag,
    // MAC timestamps
    input  wire        mac_txts_valid,
    input  wire [ 7:0] mac_txts_tag,
    input  wire [79:0] mac_txts_ts,
    // timestamp crossing write side
    output wire        xt_valid,
    input  wire        xt_ready,
    output wire [89:0] xt_data,
    input  wire        xt_open,
    output reg         tx_quiet         // no frame may start, registered for the radio side
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_tx.vh"

  localparam integer TagW = CQF_TX_TAG_W;
  localparam integer TimeW = CQF_TX_MTIME_W;
  localparam integer DueW = TagW + TimeW;
  localparam [CQF_TX_PF_ADDR_W:0] StartBeats = CQF_TX_START_BEATS[CQF_TX_PF_ADDR_W:0];
  localparam [TimeW-1:0] Timeout = CQF_TX_TS_TIMEOUT[TimeW-1:0];
  localparam [CQF_TX_QUIET_W-1:0] Quiet = CQF_TX_QUIET[CQF_TX_QUIET_W-1:0];

  // PREFETCH
  wire                      pf_valid;
  wire                      pf_ready;
  wire [   CQF_TX_XF_W-1:0] pf_out;
  wire [CQF_TX_PF_ADDR_W:0] pf_count;
  reg  [CQF_TX_PF_ADDR_W:0] pf_lasts_q;  // last beats in the prefetch
  wire                      pf_push = xf_valid && xf_ready;
  wire                      pf_pop = pf_valid && pf_ready;
  wire                      pf_last = pf_out[CQF_TX_BEAT_LAST];

  cqf_fifo #(
      .WIDTH (CQF_TX_XF_W),
      .DEPTH (CQF_TX_PF_DEPTH),
      .ADDR_W(CQF_TX_PF_ADDR_W)
  ) u_prefetch (
      .clk           (clk_mac),
      .rst_n         (xrst_mac_n),
      .fifo_in_valid (xf_valid),
      .fifo_in_ready (xf_ready),
      .fifo_in_data  (xf_data),
      .fifo_out_valid(pf_valid),
      .fifo_out_ready(pf_ready),
      .fifo_out_data (pf_out),
      .fifo_count    (pf_count)
  );

  always @(posedge clk_mac or negedge xrst_mac_n) begin
    if (!xrst_mac_n) begin
      pf_lasts_q <= {(CQF_TX_PF_ADDR_W + 1) {1'b0}};
    end else begin
      case ({
        pf_push && xf_data[CQF_TX_BEAT_LAST], pf_pop && pf_last
      })
        2'b10:   pf_lasts_q <= pf_lasts_q + 1'b1;
        2'b01:   pf_lasts_q <= pf_lasts_q - 1'b1;
        default: pf_lasts_q <= pf_lasts_q;
      endcase
    end
  end

  // OUTPUT BEAT
  // A frame starts only with StartBeats of it in the prefetch, or all of it.
  // The store side writes a started frame at one beat per radio cycle, which
  // is faster than this clock, so the lead covers the pointer synchronizers
  // and the frame runs to its end without an idle cycle. A frame cut by a
  // radio reset is ended with one beat that has tuser set.
  reg out_valid_q;
  reg [63:0] out_data_q;
  reg [7:0] out_keep_q;
  reg out_last_q;
  reg out_user_q;
  reg [TagW-1:0] out_tag_q;
  reg out_live_q;  // beat came through the open crossing
  reg inside_q;  // a frame is started and its last beat not loaded
  reg cut_q;

  wire load = !out_valid_q || mac_tx_tready;
  wire abort_now = inside_q && (cut_q || !xf_open);
  wire start_ok = (pf_count >= StartBeats) || (pf_lasts_q != {(CQF_TX_PF_ADDR_W + 1) {1'b0}});
  wire quiet;
  wire take = load && !abort_now && pf_valid && (inside_q || (start_ok && !quiet));
  wire out_beat = out_valid_q && mac_tx_tready;

  assign pf_ready = take;

  always @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_user_q  <= 1'b0;
      out_live_q  <= 1'b0;
      inside_q    <= 1'b0;
      cut_q       <= 1'b0;
    end else begin
      if (load && abort_now) begin
        out_valid_q <= 1'b1;
        out_last_q  <= 1'b1;
        out_user_q  <= 1'b1;
        out_live_q  <= 1'b0;
        inside_q    <= 1'b0;
      end else if (take) begin
        out_valid_q <= 1'b1;
        out_last_q  <= pf_last;
        out_user_q  <= 1'b0;
        out_live_q  <= xf_open;
        inside_q    <= !pf_last;
      end else begin
        if (load) begin
          out_valid_q <= 1'b0;
        end
        if (!xf_open) begin
          out_live_q <= 1'b0;
        end
      end
      cut_q <= (cut_q || (inside_q && !xf_open)) && !(load && abort_now);
    end
  end

  always @(posedge clk_mac) begin
    if (load && abort_now) begin
      out_data_q <= 64'd0;
      out_keep_q <= 8'hFF;
    end else if (take) begin
      out_data_q <= pf_out[CQF_TX_BEAT_DATA_LO+:64];
      out_keep_q <= pf_out[CQF_TX_BEAT_KEEP_LO+:8];
      out_tag_q  <= pf_out[CQF_TX_XF_TAG_LO+:TagW];
    end
  end

  assign mac_tx_tvalid = out_valid_q;
  assign mac_tx_tdata  = out_data_q;
  assign mac_tx_tkeep  = out_keep_q;
  assign mac_tx_tlast  = out_last_q;
  assign mac_tx_tuser  = out_user_q;
  assign mac_tx_tag    = out_tag_q;

  // FRAMES SENT
  // started_q is the tag after the last frame started. A timestamp whose tag
  // lies from uncovered_q up to the last started frame is known. It covers
  // that frame and every older one, which the radio side then resolves
  // itself.
  reg [TagW-1:0] started_q;
  reg [TagW-1:0] uncovered_q;
  reg [TimeW-1:0] mac_time_q;
  reg [CQF_TX_QUIET_W-1:0] quiet_q;
  wire [TagW-1:0] due_tag;
  wire due_report;
  wire [TagW-1:0] ts_ahead = mac_txts_tag - uncovered_q;
  wire [TagW-1:0] window = started_q - uncovered_q;
  wire ts_known = (ts_ahead < window);
  wire ts_take = mac_txts_valid && xt_open && !quiet;
  wire ts_push = ts_take && xt_ready;
  wire ts_covers = ts_push && ts_known;

  // The MAC may still return timestamps of frames sent before a radio reset
  // after the crossing has reopened. For CQF_TX_QUIET cycles after a reopen
  // no frame starts and every timestamp is dropped, so an old tag can never
  // be taken for a new frame.
  assign quiet = (quiet_q != {CQF_TX_QUIET_W{1'b0}});

  always @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) begin
      quiet_q <= Quiet;
    end else if (!xt_open) begin
      quiet_q <= Quiet;
    end else if (quiet) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  always @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) begin
      tx_quiet <= 1'b1;
    end else begin
      tx_quiet <= quiet || !xt_open;
    end
  end

  always @(posedge clk_mac or negedge xrst_mac_n) begin
    if (!xrst_mac_n) begin
      started_q   <= {TagW{1'b0}};
      uncovered_q <= {TagW{1'b0}};
      mac_time_q  <= {TimeW{1'b0}};
    end else begin
      mac_time_q <= mac_time_q + 1'b1;
      if (take && !inside_q) begin
        started_q <= pf_out[CQF_TX_XF_TAG_LO+:TagW] + 1'b1;
      end
      if (ts_covers) begin
        uncovered_q <= mac_txts_tag + 1'b1;
      end else if (due_report) begin
        uncovered_q <= due_tag + 1'b1;
      end
    end
  end

  // TIMEOUTS
  // Every frame whose last beat went out waits here until a timestamp
  // covers it, or until CQF_TX_TS_TIMEOUT cycles have passed, when the radio
  // side is told that its timestamp is missing.
  wire                       due_valid;
  wire                       due_ready;
  wire [           DueW-1:0] due_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       due_in_ready;  // the outstanding limit bounds the entries
  wire [CQF_TX_DUE_ADDR_W:0] due_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign due_tag = due_out[TimeW+:TagW];
  wire [TimeW-1:0] due_age = mac_time_q - due_out[TimeW-1:0];
  wire [ TagW-1:0] due_behind = uncovered_q - due_tag;
  wire             due_covered = (due_behind != {TagW{1'b0}}) && !due_behind[TagW-1];
  wire             due_expired = (due_age > Timeout);
  assign due_report = due_valid && !due_covered && due_expired && !ts_take && xt_ready;

  assign due_ready  = due_valid && (due_covered || due_report);

  cqf_fifo #(
      .WIDTH (DueW),
      .DEPTH (CQF_TX_DUE_DEPTH),
      .ADDR_W(CQF_TX_DUE_ADDR_W)
  ) u_due (
      .clk           (clk_mac),
      .rst_n         (xrst_mac_n),
      .fifo_in_valid (out_beat && out_last_q && out_live_q),
      .fifo_in_ready (due_in_ready),
      .fifo_in_data  ({out_tag_q, mac_time_q}),
      .fifo_out_valid(due_valid),
      .fifo_out_ready(due_ready),
      .fifo_out_data (due_out),
      .fifo_count    (due_count)
  );

  // RECORDS TO THE RADIO SIDE
  // A timestamp goes first because the MAC cannot hold it. One that finds
  // the crossing full is dropped and does not cover its frame, which then
  // times out instead.
  assign xt_valid = ts_take || due_report;
  assign xt_data = ts_take ? {ts_known, 1'b0, mac_txts_tag, mac_txts_ts} :
      {2'b01, due_tag, {CQF_PTP_W{1'b0}}};

endmodule
