// Tags every message with its per-numerology window verdicts and routes it by kind.
module cqf_win (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rx_msg_valid,
    output wire         rx_msg_ready,
    input  wire [ 63:0] rx_msg_data,
    input  wire [  7:0] rx_msg_keep,
    input  wire         rx_msg_first,
    input  wire         rx_msg_last,
    input  wire         rx_msg_ok,
    input  wire [249:0] rx_msg_hdr,
    // Window arithmetic is modulo 2^32 and the egress parameters are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [223:0] cfg_wset_active,
    input  wire [223:0] cfg_wset_prev,
    input  wire [ 63:0] cfg_wset_switch,
    input  wire [ 63:0] time_frame_start,
    input  wire [  7:0] time_frame_id,
    input  wire [ 31:0] time_frame_cnt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         cfg_epoch_stb,
    input  wire [ 31:0] time_next,
    input  wire         time_valid,
    output wire         win_cp_valid,
    input  wire         win_cp_ready,
    output wire [ 63:0] win_cp_data,
    output wire [  7:0] win_cp_keep,
    output wire         win_cp_first,
    output wire         win_cp_last,
    output wire         win_cp_ok,
    output wire [447:0] win_cp_hdr,
    output wire         win_up_valid,
    input  wire         win_up_ready,
    output wire [ 63:0] win_up_data,
    output wire [  7:0] win_up_keep,
    output wire         win_up_first,
    output wire         win_up_last,
    output wire         win_up_ok,
    output wire [447:0] win_up_hdr,
    output wire         win_dl_valid,
    input  wire         win_dl_ready,
    output wire [ 63:0] win_dl_data,
    output wire [  7:0] win_dl_keep,
    output wire         win_dl_first,
    output wire         win_dl_last,
    output wire         win_dl_ok,
    output wire [447:0] win_dl_hdr
);

  `include "cqf_defs.vh"
  `include "cqf_win.vh"

  // LOCAL TIME
  // The time base presents local time a cycle early, so this copy is local time.
  reg  [31:0] time_now_q;
  wire [31:0] time_now = time_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_q <= 32'd0;
    end else begin
      time_now_q <= time_next;
    end
  end

  localparam integer BeatW = 64 + 8 + 3;  // {data, keep, first, last, ok}
  localparam integer BeatOk = 0;
  localparam integer BeatLast = 1;
  localparam integer BeatFirst = 2;
  localparam integer BeatKeepLo = 3;
  localparam integer ResultW = CQF_NUM_MU * CQF_WR_W;
  localparam integer RxSetW = CQF_WP_TA3_MIN * CQF_WIN_W;

  // INPUT
  // Ready is held low until the first cycle after reset.
  reg  open_q;
  wire beat_in_ready;
  wire accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign rx_msg_ready = open_q && beat_in_ready;
  assign accept = rx_msg_valid && rx_msg_ready;

  // WINDOW PLANE
  wire [1:0] kind = rx_msg_hdr[CQF_MH_KIND_LO+:2];
  wire       dir = rx_msg_hdr[CQF_MH_DIR];
  wire [2:0] mu_mask = rx_msg_hdr[CQF_MH_MUMASK_LO+:CQF_NUM_MU];
  reg  [1:0] plane;

  always @(*) begin
    case (kind)
      CQF_KIND_UPLANE: plane = dir ? CQF_PLANE_DLU : CQF_WIN_PLANE_NONE;
      CQF_KIND_CPLANE: plane = dir ? CQF_PLANE_DLC : CQF_PLANE_ULC;
      default:         plane = CQF_WIN_PLANE_NONE;
    endcase
  end

  // FRAME REFERENCE
  // The copy follows the time base while it is valid and holds while the counters are
  // derived, because a step leaves the frame grid where it was and the time base's own
  // counters run on regardless until they are loaded again.
  localparam integer RefW = CQF_WIN_W + 8 + CQF_ABS_W;  // {count, id, start}
  localparam [CQF_WIN_W-1:0] EpochCut = CQF_WIN_EPOCH_CUT - 32'd1;  // the strobe trails the write

  wire [RefW-1:0] ref_live = {
    time_frame_cnt[CQF_ABS_W-1:0], time_frame_id, time_frame_start[CQF_WIN_W-1:0]
  };
  reg [RefW-1:0] ref_held_q;
  reg ref_seen_q;  // a valid cycle since reset
  reg [RefW-1:0] ref_old_q;  // frame of the epoch before the last write
  reg [CQF_WIN_W-1:0] epoch_cut_q;  // first arrival on the new epoch
  reg [CQF_WIN_OLD_W-1:0] old_left_q;  // cycles the old epoch's frame is kept

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_seen_q <= 1'b0;
      old_left_q <= {CQF_WIN_OLD_W{1'b0}};
    end else begin
      if (time_valid) begin
        ref_seen_q <= 1'b1;
      end
      if (cfg_epoch_stb && (time_valid || ref_seen_q)) begin
        old_left_q <= CQF_FRAME_CYC[CQF_WIN_OLD_W-1:0];
      end else if (old_left_q != {CQF_WIN_OLD_W{1'b0}}) begin
        old_left_q <= old_left_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (time_valid) begin
      ref_held_q <= ref_live;
    end
    if (cfg_epoch_stb) begin
      ref_old_q   <= time_valid ? ref_live : ref_held_q;
      epoch_cut_q <= time_now + EpochCut;
    end
  end

  // REFERENCE STAGE
  // A message is resolved on the epoch in force at its arrival, whatever cycle it is
  // taken in, so the reference is picked from the arrival one stage ahead.
  wire                  take_first = accept && rx_msg_first;
  wire [ CQF_WIN_W-1:0] cut_diff = rx_msg_hdr[CQF_MH_ARRIVAL_LO+:CQF_WIN_W] - epoch_cut_q;
  wire                  use_old = (old_left_q != {CQF_WIN_OLD_W{1'b0}}) && cut_diff[CQF_WIN_W-1];
  reg                   pre_valid_q;
  reg  [      RefW-1:0] pre_ref_q;
  reg                   pre_ref_valid_q;
  reg  [           1:0] pre_plane_q;
  reg  [           2:0] pre_mu_mask_q;
  reg  [CQF_TIME_W-1:0] pre_arrival_q;
  reg  [           7:0] pre_frame_q;
  reg  [           3:0] pre_subframe_q;
  reg  [           5:0] pre_slot_q;
  reg  [           5:0] pre_symbol_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
    end else begin
      pre_valid_q <= take_first;
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      pre_ref_q       <= use_old ? ref_old_q : time_valid ? ref_live : ref_held_q;
      pre_ref_valid_q <= use_old || time_valid || ref_seen_q;
      pre_plane_q     <= plane;
      pre_mu_mask_q   <= mu_mask;
      pre_arrival_q   <= rx_msg_hdr[CQF_MH_ARRIVAL_LO+:CQF_TIME_W];
      pre_frame_q     <= rx_msg_hdr[CQF_MH_FRAME_LO+:8];
      pre_subframe_q  <= rx_msg_hdr[CQF_MH_SUBF_LO+:4];
      pre_slot_q      <= rx_msg_hdr[CQF_MH_SLOT_LO+:6];
      pre_symbol_q    <= rx_msg_hdr[CQF_MH_SYM_LO+:6];
    end
  end

  // RESOLVERS, ONE PER NUMEROLOGY
  // Only first beats are resolved, so later beats of a message reuse its result.
  wire [ResultW-1:0] result;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CQF_NUM_MU-1:0] result_valid;  // the three resolvers run in step
  /* verilator lint_on UNUSEDSIGNAL */

  genvar m;
  generate
    for (m = 0; m < CQF_NUM_MU; m = m + 1) begin : g_resolve
      cqf_win_resolve u_resolve (
          .clk               (clk),
          .rst_n             (rst_n),
          .res_in_valid      (pre_valid_q),
          .res_in_mu         (m[CQF_MU_W-1:0]),
          .res_in_plane      (pre_mu_mask_q[m] ? pre_plane_q : CQF_WIN_PLANE_NONE),
          .res_in_arrival    (pre_arrival_q),
          .res_in_frame      (pre_frame_q),
          .res_in_subframe   (pre_subframe_q),
          .res_in_slot       (pre_slot_q),
          .res_in_symbol     (pre_symbol_q),
          .res_in_wset_active(cfg_wset_active[RxSetW-1:0]),
          .res_in_wset_prev  (cfg_wset_prev[RxSetW-1:0]),
          .res_in_wset_switch(cfg_wset_switch),
          .res_in_frame_start(pre_ref_q[0+:CQF_WIN_W]),
          .res_in_frame_id   (pre_ref_q[CQF_WIN_W+:8]),
          .res_in_frame_cnt  (pre_ref_q[CQF_WIN_W+8+:CQF_ABS_W]),
          .res_in_time_valid (pre_ref_valid_q),
          .res_out_valid     (result_valid[m]),
          .res_out_result    (result[m*CQF_WR_W+:CQF_WR_W])
      );
    end
  endgenerate

  // QUEUES
  // The beat queue bounds both header queues: a message holds a header entry
  // only while one of its beats is queued or it is the message still arriving.
  wire                    beat_out_valid;
  wire                    beat_out_ready;
  wire [       BeatW-1:0] beat_out;
  wire [    CQF_MH_W-1:0] hdr_out;
  wire                    result_out_valid;
  wire [     ResultW-1:0] result_out;
  wire                    message_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CQF_WIN_ADDR_W:0] beat_count;  // queue status, partly read by the bound checker
  wire [CQF_WIN_ADDR_W:0] hdr_count;
  wire [CQF_WIN_ADDR_W:0] result_count;
  wire                    hdr_in_ready;
  wire                    hdr_out_valid;
  wire                    result_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (BeatW),
      .DEPTH (CQF_WIN_DEPTH),
      .ADDR_W(CQF_WIN_ADDR_W)
  ) u_beat_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (accept),
      .fifo_in_ready (beat_in_ready),
      .fifo_in_data  ({rx_msg_data, rx_msg_keep, rx_msg_first, rx_msg_last, rx_msg_ok}),
      .fifo_out_valid(beat_out_valid),
      .fifo_out_ready(beat_out_ready),
      .fifo_out_data (beat_out),
      .fifo_count    (beat_count)
  );

  cqf_fifo #(
      .WIDTH (CQF_MH_W),
      .DEPTH (CQF_WIN_DEPTH),
      .ADDR_W(CQF_WIN_ADDR_W)
  ) u_hdr_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (accept && rx_msg_first),
      .fifo_in_ready (hdr_in_ready),
      .fifo_in_data  (rx_msg_hdr),
      .fifo_out_valid(hdr_out_valid),
      .fifo_out_ready(message_done),
      .fifo_out_data (hdr_out),
      .fifo_count    (hdr_count)
  );

  cqf_fifo #(
      .WIDTH (ResultW),
      .DEPTH (CQF_WIN_DEPTH),
      .ADDR_W(CQF_WIN_ADDR_W)
  ) u_result_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (result_valid[0]),
      .fifo_in_ready (result_in_ready),
      .fifo_in_data  (result),
      .fifo_out_valid(result_out_valid),
      .fifo_out_ready(message_done),
      .fifo_out_data (result_out),
      .fifo_count    (result_count)
  );

  // ROUTING
  wire [         1:0] out_kind = hdr_out[CQF_MH_KIND_LO+:2];
  wire                out_valid = beat_out_valid && result_out_valid;
  wire                to_cp = (out_kind == CQF_KIND_CPLANE);
  wire                to_up = (out_kind == CQF_KIND_UPLANE);
  wire                to_dl = !to_cp && !to_up;
  wire [CQF_WH_W-1:0] out_hdr = {result_out, hdr_out};

  assign beat_out_ready = result_out_valid
                        && ((to_cp && win_cp_ready) || (to_up && win_up_ready) || (to_dl && win_dl_ready));
  assign message_done = beat_out_valid && beat_out_ready && beat_out[BeatLast];

  assign win_cp_valid = out_valid && to_cp;
  assign win_cp_data = beat_out[BeatW-1-:64];
  assign win_cp_keep = beat_out[BeatKeepLo+:8];
  assign win_cp_first = beat_out[BeatFirst];
  assign win_cp_last = beat_out[BeatLast];
  assign win_cp_ok = beat_out[BeatOk];
  assign win_cp_hdr = out_hdr;

  assign win_up_valid = out_valid && to_up;
  assign win_up_data = beat_out[BeatW-1-:64];
  assign win_up_keep = beat_out[BeatKeepLo+:8];
  assign win_up_first = beat_out[BeatFirst];
  assign win_up_last = beat_out[BeatLast];
  assign win_up_ok = beat_out[BeatOk];
  assign win_up_hdr = out_hdr;

  assign win_dl_valid = out_valid && to_dl;
  assign win_dl_data = beat_out[BeatW-1-:64];
  assign win_dl_keep = beat_out[BeatKeepLo+:8];
  assign win_dl_first = beat_out[BeatFirst];
  assign win_dl_last = beat_out[BeatLast];
  assign win_dl_ok = beat_out[BeatOk];
  assign win_dl_hdr = out_hdr;

endmodule
