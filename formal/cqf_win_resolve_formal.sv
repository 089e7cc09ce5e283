module cqf_win_resolve_formal #(
    parameter int CHECK = 0  // 0 every result field, 1 verdict, 2 air time, 3 absolute slot and symbol
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [  1:0] in_mu,
    input logic [  1:0] in_plane,
    input logic [ 63:0] in_arrival,
    input logic [  7:0] in_frame,
    input logic [  3:0] in_subframe,
    input logic [  5:0] in_slot,
    input logic [  5:0] in_symbol,
    input logic [159:0] in_wset_active,
    input logic [159:0] in_wset_prev,
    input logic [ 63:0] in_wset_switch,
    input logic [ 31:0] in_frame_start,
    input logic [  7:0] in_frame_id,
    input logic [ 15:0] in_frame_cnt,
    input logic         in_time_valid,
    input logic [  1:0] ref_step,        // reference frame from the current one, -1 to 1
    input logic [  7:0] frame_delta      // d, message frame from the reference frame
);

  localparam int Latency = 6;
  localparam logic [31:0] FrameCycles = 32'd4915200;
  localparam logic [31:0] SubframeCycles = 32'd491520;
  localparam logic [31:0] LongCp = 32'd256;
  localparam logic [1:0] PlaneDlc = 2'd0;
  localparam logic [1:0] PlaneUlc = 2'd2;
  localparam logic [1:0] PlaneNone = 2'd3;
  localparam logic [1:0] Ontime = 2'd0;
  localparam logic [1:0] Early = 2'd1;
  localparam logic [1:0] Late = 2'd2;
  localparam logic [1:0] NoVerdict = 2'd3;
  localparam logic [31:0] MaxUp = 32'd491008;  // 14 symbols at 15 kHz
  localparam logic [31:0] MaxUpAdv = 32'd1473024;  // 42 symbols at 15 kHz
  localparam logic [31:0] MaxUl = 32'h4000_0000;  // keeps UL windows inside half the modulus

  // DESIGN
  logic        out_valid;
  logic [65:0] out_result;

  cqf_win_resolve dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .res_in_valid      (in_valid),
      .res_in_mu         (in_mu),
      .res_in_plane      (in_plane),
      .res_in_arrival    (in_arrival),
      .res_in_frame      (in_frame),
      .res_in_subframe   (in_subframe),
      .res_in_slot       (in_slot),
      .res_in_symbol     (in_symbol),
      .res_in_wset_active(in_wset_active),
      .res_in_wset_prev  (in_wset_prev),
      .res_in_wset_switch(in_wset_switch),
      .res_in_frame_start(in_frame_start),
      .res_in_frame_id   (in_frame_id),
      .res_in_frame_cnt  (in_frame_cnt),
      .res_in_time_valid (in_time_valid),
      .res_out_valid     (out_valid),
      .res_out_result    (out_result)
  );

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REFERENCE FRAME AND FRAME DELTA
  // The reference frame is chosen freely and must contain the arrival, and d
  // is chosen freely and must give the message's frameId.
  logic signed [31:0] step_wide;
  logic signed [31:0] delta_wide;
  logic        [31:0] ref_start;
  logic        [ 7:0] ref_id;

  assign step_wide  = {{30{ref_step[1]}}, ref_step};
  assign delta_wide = {{24{frame_delta[7]}}, frame_delta};
  assign ref_start  = in_frame_start + step_wide * FrameCycles;
  assign ref_id     = in_frame_id + {{6{ref_step[1]}}, ref_step};

  always_comb begin
    assume (ref_step != 2'b10);
    assume (in_arrival[31:0] - ref_start < FrameCycles);
    assume (in_frame == ref_id + frame_delta);
    assume (in_mu != 2'd3);
  end

  // LEGAL WINDOW SETS
  // Sets are held to the commit limits, so no arrival can be both early and late.
  function automatic logic legal_set(input logic [159:0] wset);
    logic [31:0] min_up, max_up, adv_dl, min_ul, max_ul;
    min_up = wset[0+:32];
    max_up = wset[32+:32];
    adv_dl = wset[64+:32];
    min_ul = wset[96+:32];
    max_ul = wset[128+:32];
    return min_up <= max_up && max_up <= MaxUp && adv_dl <= MaxUpAdv - max_up
        && min_ul <= max_ul && max_ul <= MaxUl;
  endfunction

  always_comb begin
    assume (legal_set(in_wset_active));
    assume (legal_set(in_wset_prev));
  end

  // EXPECTED AIR TIME
  logic        fields_ok;
  logic [ 5:0] sym_index;
  logic [31:0] sym_len;
  logic [ 5:0] half_index;
  logic [31:0] sym_start;
  logic [31:0] air;

  assign fields_ok  = in_subframe <= 4'd9 && in_slot < (6'd1 << in_mu) && in_symbol <= 6'd13;
  assign sym_index  = in_slot * 6'd14 + in_symbol;
  assign half_index = 6'd7 << in_mu;

  always_comb begin
    case (in_mu)
      2'd0:    sym_len = 32'd35072;
      2'd1:    sym_len = 32'd17536;
      default: sym_len = 32'd8768;
    endcase
  end

  assign sym_start = {26'd0, sym_index} * sym_len
                   + LongCp * ({31'd0, sym_index >= 6'd1} + {31'd0, sym_index >= half_index + 6'd1});
  assign air = ref_start + delta_wide * FrameCycles + {28'd0, in_subframe} * SubframeCycles + sym_start;

  // EXPECTED ABSOLUTE SLOT AND SYMBOL
  logic [15:0] frame_count;
  logic [15:0] abs_slot;
  logic [15:0] abs_symbol;

  assign frame_count = in_frame_cnt + step_wide[15:0] + delta_wide[15:0];
  assign abs_slot = ((frame_count * 16'd10 + {12'd0, in_subframe}) << in_mu) + {10'd0, in_slot};
  assign abs_symbol = abs_slot * 16'd14 + {10'd0, in_symbol};

  // EXPECTED VERDICT
  logic [159:0] wset;
  logic [ 31:0] window_min;
  logic [ 31:0] window_max;
  logic [ 31:0] early_edge;
  logic [ 31:0] late_edge;
  logic         before_early;
  logic         after_late;
  logic [  1:0] verdict;

  assign wset = (in_arrival >= in_wset_switch) ? in_wset_active : in_wset_prev;

  always_comb begin
    case (in_plane)
      PlaneDlc: begin
        window_min = wset[0+:32] + wset[64+:32];
        window_max = wset[32+:32] + wset[64+:32];
      end
      PlaneUlc: begin
        window_min = wset[96+:32];
        window_max = wset[128+:32];
      end
      default: begin
        window_min = wset[0+:32];
        window_max = wset[32+:32];
      end
    endcase
  end

  assign early_edge = air - window_max;
  assign late_edge = air - window_min;
  assign before_early = $signed(in_arrival[31:0] - early_edge) < 0;
  assign after_late = $signed(in_arrival[31:0] - late_edge) > 0;

  always_comb begin
    if (in_plane == PlaneNone || !fields_ok) verdict = NoVerdict;
    else if (!in_time_valid) verdict = Late;
    else if (before_early) verdict = Early;
    else if (after_late) verdict = Late;
    else verdict = Ontime;
  end

  // EXPECTED RESULT PIPELINE
  logic [Latency-1:0] exp_valid_q;
  logic [Latency-1:0] exp_check_q;  // fields legal, result defined
  logic [        1:0] exp_verdict_q                                [Latency];
  logic [       31:0] exp_air_q                                    [Latency];
  logic [       15:0] exp_slot_q                                   [Latency];
  logic [       15:0] exp_symbol_q                                 [Latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_valid_q <= '0;
    else exp_valid_q <= {exp_valid_q[Latency-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    exp_check_q      <= {exp_check_q[Latency-2:0], fields_ok};
    exp_verdict_q[0] <= verdict;
    exp_air_q[0]     <= air;
    exp_slot_q[0]    <= abs_slot;
    exp_symbol_q[0]  <= abs_symbol;
    for (int stage = 1; stage < Latency; stage++) begin
      exp_verdict_q[stage] <= exp_verdict_q[stage-1];
      exp_air_q[stage]     <= exp_air_q[stage-1];
      exp_slot_q[stage]    <= exp_slot_q[stage-1];
      exp_symbol_q[stage]  <= exp_symbol_q[stage-1];
    end
  end

  // AIR TIME INSIDE THE PIPELINE
  // The air task proves the resolver's stage 4 air time, and the verdict task
  // takes it as given, which keeps the verdict proof small.
  localparam int AirStage = 3;
  logic air_known;
  assign air_known = exp_valid_q[AirStage] && exp_check_q[AirStage];

  always_comb begin
    if (CHECK == 1 && air_known) assume (dut.air_s4 == exp_air_q[AirStage]);
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && CHECK == 2 && air_known) begin
      a_air_stage : assert (dut.air_s4 == exp_air_q[AirStage]);
    end
  end

  // PROPERTIES
  logic       exp_valid;
  logic       exp_check;
  logic [1:0] out_verdict;

  assign exp_valid   = exp_valid_q[Latency-1];
  assign exp_check   = exp_check_q[Latency-1];
  assign out_verdict = out_result[1:0];

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      a_valid : assert (out_valid == exp_valid);
      if (exp_valid && (CHECK == 0 || CHECK == 1)) begin
        a_verdict : assert (out_verdict == exp_verdict_q[Latency-1]);
      end
      if (exp_valid && exp_check && (CHECK == 0 || CHECK == 2)) begin
        a_air : assert (out_result[65:34] == exp_air_q[Latency-1]);
      end
      if (exp_valid && exp_check && (CHECK == 0 || CHECK == 3)) begin
        a_abs_slot : assert (out_result[33:18] == exp_slot_q[Latency-1]);
        a_abs_symbol : assert (out_result[17:2] == exp_symbol_q[Latency-1]);
      end
    end
  end

  // REACHABILITY
  logic judged;
  assign judged = started_q && rst_n && in_valid && fields_ok && in_time_valid && in_plane != PlaneNone;

  always_ff @(posedge clk) begin
    if (judged) begin
      c_early : cover (verdict == Early);
      c_early_edge : cover (verdict == Ontime && in_arrival[31:0] == early_edge);
      c_late_edge : cover (verdict == Ontime && in_arrival[31:0] == late_edge);
      c_late : cover (verdict == Late);
      c_previous_frame : cover (ref_step == 2'b11 && frame_delta == 8'h80);
      c_next_frame : cover (ref_step == 2'b01 && frame_delta == 8'h7f);
      c_previous_set : cover (in_arrival < in_wset_switch && verdict == Ontime);
    end
  end

endmodule
