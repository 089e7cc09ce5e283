// Resolves a message's frame, subframe, slot and symbol to its air time and judges it against its window.
module cqf_win_resolve (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         res_in_valid,
    input  wire [  1:0] res_in_mu,
    input  wire [  1:0] res_in_plane,        // CQF_PLANE_DLC, DLU, ULC or none
    input  wire [ 63:0] res_in_arrival,
    input  wire [  7:0] res_in_frame,
    input  wire [  3:0] res_in_subframe,
    input  wire [  5:0] res_in_slot,
    input  wire [  5:0] res_in_symbol,
    input  wire [159:0] res_in_wset_active,  // reception parameters of the set
    input  wire [159:0] res_in_wset_prev,
    input  wire [ 63:0] res_in_wset_switch,
    input  wire [ 31:0] res_in_frame_start,  // low bits of the current frame start
    input  wire [  7:0] res_in_frame_id,
    input  wire [ 15:0] res_in_frame_cnt,    // low bits of the frame count
    input  wire         res_in_time_valid,
    output wire         res_out_valid,
    output wire [ 65:0] res_out_result       // CQF_WR_* fields
);

  `include "cqf_defs.vh"
  `include "cqf_win.vh"

  localparam integer W = CQF_WIN_W;
  localparam integer RxSetW = CQF_WP_TA3_MIN * W;
  localparam integer TotalW = 9;  // frames from the current one, -129 to 128
  localparam integer MulW = 16;
  localparam [3:0] LastSubframe = 4'd9;
  localparam [5:0] SymPerSlot = CQF_SYM_PER_SLOT[5:0];
  localparam [15:0] SubframesPerFrame = 16'd10;
  localparam integer HalfW = W / 2;

  // WINDOW OF THE PLANE
  // The downlink C-plane advance is added two stages later, so the first stage
  // only selects fields of the configuration bus.
  function [3*W-1:0] plane_window;  // {advance, max, min}
    input [1:0] plane;
    input [RxSetW-1:0] wset;
    reg [W-1:0] min_up;
    reg [W-1:0] max_up;
    begin
      min_up = wset[CQF_WP_T2A_MIN_UP*W+:W];
      max_up = wset[CQF_WP_T2A_MAX_UP*W+:W];
      case (plane)
        CQF_PLANE_DLC: plane_window = {wset[CQF_WP_TCP_ADV_DL*W+:W], max_up, min_up};
        CQF_PLANE_ULC:
        plane_window = {
          {W{1'b0}}, wset[CQF_WP_T2A_MAX_CP_UL*W+:W], wset[CQF_WP_T2A_MIN_CP_UL*W+:W]
        };
        default: plane_window = {{W{1'b0}}, max_up, min_up};
      endcase
    end
  endfunction

  // STAGE 1: OFFSET IN FRAME, FIELD CHECKS, WINDOWS
  reg            valid_s1;
  reg  [  W-1:0] offset_s1;  // arrival minus current frame start
  reg  [  W-1:0] arrival_s1;
  reg  [  W-1:0] start_s1;
  reg  [    7:0] frame_s1;
  reg  [    7:0] frame_id_s1;
  reg  [   15:0] frame_cnt_s1;
  reg  [    3:0] subframe_s1;
  reg  [    1:0] slot_s1;
  reg  [    3:0] symbol_s1;
  reg  [    5:0] pos_s1;  // symbol index in the subframe
  reg  [    1:0] mu_s1;
  reg            none_s1;
  reg            bad_s1;
  reg            time_valid_s1;
  reg            switch_hi_gt_s1;
  reg            switch_hi_eq_s1;
  reg            switch_lo_ge_s1;
  reg  [3*W-1:0] window_active_s1;
  reg  [3*W-1:0] window_prev_s1;
  wire [    5:0] slot_limit;

  assign slot_limit = 6'd1 << res_in_mu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= res_in_valid;
    end
  end

  always @(posedge clk) begin
    offset_s1 <= res_in_arrival[W-1:0] - res_in_frame_start[W-1:0];
    arrival_s1 <= res_in_arrival[W-1:0];
    start_s1 <= res_in_frame_start[W-1:0];
    frame_s1 <= res_in_frame;
    frame_id_s1 <= res_in_frame_id;
    frame_cnt_s1 <= res_in_frame_cnt;
    subframe_s1 <= res_in_subframe;
    slot_s1 <= res_in_slot[1:0];
    symbol_s1 <= res_in_symbol[3:0];
    pos_s1 <= {4'd0, res_in_slot[1:0]} * SymPerSlot + {2'd0, res_in_symbol[3:0]};
    mu_s1 <= res_in_mu;
    none_s1 <= (res_in_plane == CQF_WIN_PLANE_NONE);
    bad_s1 <= (res_in_subframe > LastSubframe) || (res_in_slot >= slot_limit) || (res_in_symbol >= SymPerSlot);
    time_valid_s1 <= res_in_time_valid;
    switch_hi_gt_s1 <= res_in_arrival[CQF_TIME_W-1:W] > res_in_wset_switch[CQF_TIME_W-1:W];
    switch_hi_eq_s1 <= res_in_arrival[CQF_TIME_W-1:W] == res_in_wset_switch[CQF_TIME_W-1:W];
    switch_lo_ge_s1 <= res_in_arrival[W-1:0] >= res_in_wset_switch[W-1:0];
    window_active_s1 <= plane_window(res_in_plane, res_in_wset_active);
    window_prev_s1 <= plane_window(res_in_plane, res_in_wset_prev);
  end

  // STAGE 2: REFERENCE FRAME AND FRAME DELTA
  // The reference frame is the current one, or its neighbour when the arrival
  // falls outside it. The delta to the message's frameId is then taken in
  // [-128, 127] around the reference, and both are summed.
  reg               valid_s2;
  reg  [TotalW-1:0] total_s2;
  reg  [     W-1:0] symbol_start_s2;
  reg  [     W-1:0] arrival_s2;
  reg  [     W-1:0] start_s2;
  reg  [      15:0] frame_cnt_s2;
  reg  [       3:0] subframe_s2;
  reg  [       1:0] slot_s2;
  reg  [       3:0] symbol_s2;
  reg  [       1:0] mu_s2;
  reg               none_s2;
  reg               bad_s2;
  reg               time_valid_s2;
  reg  [     W-1:0] win_min_s2;
  reg  [     W-1:0] win_max_s2;
  reg  [     W-1:0] win_adv_s2;
  wire [       1:0] adjust;  // -1, 0 or +1 frames, two's complement
  wire [       7:0] delta;
  wire [      12:0] pos_odd;
  wire [     W-1:0] long_cp;
  wire              use_active;
  wire [       5:0] half_pos;

  assign adjust = offset_s1[W-1] ? 2'b11 : (offset_s1 >= CQF_FRAME_CYC) ? 2'b01 : 2'b00;
  assign delta = frame_s1 - (frame_id_s1 + {{6{adjust[1]}}, adjust});
  assign pos_odd = pos_s1 * CQF_SYM_CYC_ODD;
  assign half_pos = (SymPerSlot >> 1) << mu_s1;
  assign long_cp = CQF_LONG_CP_CYC * ({31'd0, (pos_s1 >= 6'd1)} + {31'd0, (pos_s1 > half_pos)});
  assign use_active = switch_hi_gt_s1 || (switch_hi_eq_s1 && switch_lo_ge_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    total_s2 <= {{(TotalW - 2) {adjust[1]}}, adjust} + {delta[7], delta};
    symbol_start_s2 <= (({{(W - 13) {1'b0}}, pos_odd} << CQF_SYM_CYC_SHIFT) >> mu_s1) + long_cp;
    arrival_s2 <= arrival_s1;
    start_s2 <= start_s1;
    frame_cnt_s2 <= frame_cnt_s1;
    subframe_s2 <= subframe_s1;
    slot_s2 <= slot_s1;
    symbol_s2 <= symbol_s1;
    mu_s2 <= mu_s1;
    none_s2 <= none_s1;
    bad_s2 <= bad_s1;
    time_valid_s2 <= time_valid_s1;
    {win_adv_s2, win_max_s2, win_min_s2} <= use_active ? window_active_s1 : window_prev_s1;
  end

  // STAGE 3: FRAME AND SUBFRAME MULTIPLES
  reg               valid_s3;
  reg [   MulW-1:0] frame_mul_s3;  // total * 75, signed
  reg [        7:0] subframe_mul_s3;
  reg [      W-1:0] base_s3;
  reg [       15:0] frame_cnt_s3;
  reg [        3:0] subframe_s3;
  reg [        1:0] slot_s3;
  reg [        3:0] symbol_s3;
  reg [        1:0] mu_s3;
  reg               none_s3;
  reg               bad_s3;
  reg               time_valid_s3;
  // Each reach (arrival plus window edge) is summed half a word per stage, the
  // lower half here and the upper half with its carry in stage 4.
  reg [  HalfW+1:0] late_low_s3;
  reg [  HalfW+1:0] early_low_s3;
  reg [W-HalfW-1:0] arrival_high_s3;
  reg [W-HalfW-1:0] win_min_high_s3;
  reg [W-HalfW-1:0] win_max_high_s3;
  reg [W-HalfW-1:0] win_adv_high_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    frame_mul_s3 <= {{(MulW - TotalW) {total_s2[TotalW-1]}}, total_s2} * {9'd0, CQF_FRAME_CYC_HI};
    subframe_mul_s3 <= subframe_s2 * CQF_SUBFRAME_CYC_HI;
    base_s3 <= start_s2 + symbol_start_s2;
    frame_cnt_s3 <= frame_cnt_s2 + {{(16 - TotalW) {total_s2[TotalW-1]}}, total_s2};
    subframe_s3 <= subframe_s2;
    slot_s3 <= slot_s2;
    symbol_s3 <= symbol_s2;
    mu_s3 <= mu_s2;
    none_s3 <= none_s2;
    bad_s3 <= bad_s2;
    time_valid_s3 <= time_valid_s2;
    late_low_s3 <= {2'b00, arrival_s2[HalfW-1:0]} + {2'b00, win_min_s2[HalfW-1:0]}
                 + {2'b00, win_adv_s2[HalfW-1:0]};
    early_low_s3 <= {2'b00, arrival_s2[HalfW-1:0]} + {2'b00, win_max_s2[HalfW-1:0]}
                  + {2'b00, win_adv_s2[HalfW-1:0]};
    arrival_high_s3 <= arrival_s2[W-1:HalfW];
    win_min_high_s3 <= win_min_s2[W-1:HalfW];
    win_max_high_s3 <= win_max_s2[W-1:HalfW];
    win_adv_high_s3 <= win_adv_s2[W-1:HalfW];
  end

  // STAGE 4: AIR TIME
  reg         valid_s4;
  reg [W-1:0] air_s4;
  reg [ 15:0] subframe_cnt_s4;  // (frame count * 10 + subframe) mod 2^16
  reg [  1:0] slot_s4;
  reg [  3:0] symbol_s4;
  reg [  1:0] mu_s4;
  reg         none_s4;
  reg         bad_s4;
  reg         time_valid_s4;
  reg [W-1:0] late_reach_s4;  // arrival plus window minimum
  reg [W-1:0] early_reach_s4;  // arrival plus window maximum

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    air_s4 <= base_s3 + {frame_mul_s3, {CQF_FRAME_CYC_SHIFT{1'b0}}}
            + {9'd0, subframe_mul_s3, {CQF_SUBFRAME_CYC_SHIFT{1'b0}}};
    subframe_cnt_s4 <= frame_cnt_s3 * SubframesPerFrame + {12'd0, subframe_s3};
    slot_s4 <= slot_s3;
    symbol_s4 <= symbol_s3;
    mu_s4 <= mu_s3;
    none_s4 <= none_s3;
    bad_s4 <= bad_s3;
    time_valid_s4 <= time_valid_s3;
    late_reach_s4 <= {
      arrival_high_s3 + win_min_high_s3 + win_adv_high_s3
          + {{(W - HalfW - 2) {1'b0}}, late_low_s3[HalfW+1:HalfW]},
      late_low_s3[HalfW-1:0]
    };
    early_reach_s4 <= {
      arrival_high_s3 + win_max_high_s3 + win_adv_high_s3
          + {{(W - HalfW - 2) {1'b0}}, early_low_s3[HalfW+1:HalfW]},
      early_low_s3[HalfW-1:0]
    };
  end

  // STAGE 5: MARGINS TO THE WINDOW EDGES, ABSOLUTE SLOT
  // Each margin is kept as its low half with the carry, and its high half
  // for both carries. The carry picks the high half in the verdict, so the
  // select and its fan-out stay out of the subtraction's stage.
  reg                 valid_s5;
  reg [      HalfW:0] early_low_s5;  // early margin, negative when before the early edge
  reg [  W-HalfW-1:0] early_high_s5;
  reg [  W-HalfW-1:0] early_high_carry_s5;
  reg [      HalfW:0] late_low_s5;  // late margin, positive when after the late edge
  reg [  W-HalfW-1:0] late_high_s5;
  reg [  W-HalfW-1:0] late_high_carry_s5;
  reg [        W-1:0] air_s5;
  reg [CQF_ABS_W-1:0] abs_slot_s5;
  reg [          3:0] symbol_s5;
  reg                 none_s5;
  reg                 bad_s5;
  reg                 time_valid_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    early_low_s5 <= {1'b0, early_reach_s4[HalfW-1:0]} + {1'b0, ~air_s4[HalfW-1:0]} + 1'b1;
    early_high_s5 <= early_reach_s4[W-1:HalfW] + ~air_s4[W-1:HalfW];
    early_high_carry_s5 <= early_reach_s4[W-1:HalfW] + ~air_s4[W-1:HalfW] + 1'b1;
    late_low_s5 <= {1'b0, late_reach_s4[HalfW-1:0]} + {1'b0, ~air_s4[HalfW-1:0]} + 1'b1;
    late_high_s5 <= late_reach_s4[W-1:HalfW] + ~air_s4[W-1:HalfW];
    late_high_carry_s5 <= late_reach_s4[W-1:HalfW] + ~air_s4[W-1:HalfW] + 1'b1;
    air_s5 <= air_s4;
    abs_slot_s5 <= (subframe_cnt_s4 << mu_s4) + {14'd0, slot_s4};
    symbol_s5 <= symbol_s4;
    none_s5 <= none_s4;
    bad_s5 <= bad_s4;
    time_valid_s5 <= time_valid_s4;
  end

  // STAGE 6: VERDICT
  reg                  valid_s6;
  reg  [          1:0] verdict_s6;
  reg  [CQF_ABS_W-1:0] abs_symbol_s6;
  reg  [CQF_ABS_W-1:0] abs_slot_s6;
  reg  [        W-1:0] air_s6;
  reg  [          1:0] verdict;
  wire [  W-HalfW-1:0] early_high = early_low_s5[HalfW] ? early_high_carry_s5 : early_high_s5;
  wire [  W-HalfW-1:0] late_high = late_low_s5[HalfW] ? late_high_carry_s5 : late_high_s5;
  wire [        W-1:0] early_margin = {early_high, early_low_s5[HalfW-1:0]};
  wire [        W-1:0] late_margin = {late_high, late_low_s5[HalfW-1:0]};

  always @(*) begin
    if (none_s5 || bad_s5) begin
      verdict = CQF_VERDICT_NONE;
    end else if (!time_valid_s5) begin
      verdict = CQF_VERDICT_LATE;
    end else if (early_margin[W-1]) begin
      verdict = CQF_VERDICT_EARLY;
    end else if (!late_margin[W-1] && (late_margin != {W{1'b0}})) begin
      verdict = CQF_VERDICT_LATE;
    end else begin
      verdict = CQF_VERDICT_ONTIME;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    verdict_s6    <= verdict;
    abs_symbol_s6 <= abs_slot_s5 * {10'd0, SymPerSlot} + {12'd0, symbol_s5};
    abs_slot_s6   <= abs_slot_s5;
    air_s6        <= air_s5;
  end

  assign res_out_valid  = valid_s6;
  assign res_out_result = {air_s6, abs_slot_s6, abs_symbol_s6, verdict_s6};

endmodule
