// Per-stream release timelines, swept round robin into a queue ordered by seal time.
module cqf_rel_sched (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  63:0] cfg_stream_dl_en,
    input  wire [1279:0] cfg_latency_dl,
    input  wire [  31:0] sched_now,
    input  wire          time_valid,
    input  wire [  47:0] time_sym_abs,
    input  wire [  47:0] time_sym_aslot,
    input  wire [  95:0] time_sym_air,
    input  wire [  17:0] time_sym_pos,
    input  wire [  11:0] time_sym_subframe,
    input  wire [  11:0] time_sym_slot,
    input  wire [  11:0] time_sym_symbol,
    input  wire [  23:0] time_sym_frame,
    input  wire          time_step_stb,
    input  wire [  63:0] step_size,
    input  wire          again_valid,
    input  wire [  31:0] again_seal,
    input  wire [  91:0] again_job,
    input  wire [   5:0] again_ticket,
    output wire          again_take,
    input  wire [  63:0] park_stream,         // the release before the stream's place is parked
    output wire          job_valid,
    input  wire          job_ready,
    input  wire          job_void,
    output wire [  91:0] job_data,
    output wire [  91:0] job_fresh,
    output wire          job_again,
    output wire          job_new,
    output wire [   5:0] job_ticket,
    output reg           skip_valid,
    output reg  [  15:0] skip_count,
    output wire [  63:0] sched_stream_busy,
    output wire          sched_step_drop      // the last step was backward by 2^29 cycles or more
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_regs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = CQF_NUM_STREAM;
  localparam integer WordW = 32;
  localparam integer TargetLowW = CQF_LATENCY_W;  // target bits summed in stage 1
  localparam integer TargetHighW = WordW - TargetLowW;

  // EDGES THAT RESTART A TIMELINE
  reg  [            5:0] scan_q;
  reg  [         NS-1:0] active_q;
  wire [         NS-1:0] en_q;
  wire [         NS-1:0] pend_q;
  wire [         NS-1:0] pend_fresh_q;  // the restart follows an enable
  wire [REL_STAMP_W-1:0] scan_stamp;
  wire                   after_step_q;  // the last restart follows a step
  wire                   step_far_q;  // the last step was far forward
  wire                   step_huge_q;  // the last step was very far forward
  wire                   step_back_q;  // the last step was far backward
  wire                   valid_held_q;  // the timeline was valid in the cycle before as well
  wire                   step_neg_q;  // the last step was backward
  wire                   step_drop_q;  // the last step was backward by 2^29 cycles or more
  wire [           31:0] step_low_q;  // symbols up to here count as released at a step
  wire [           31:0] step_low_next;
  wire [           31:0] drop_release;  // release carried by a symbol dropped at that step

  cqf_rel_edges u_edges (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_stream_dl_en(cfg_stream_dl_en),
      .sched_now       (sched_now),
      .time_valid      (time_valid),
      .time_step_stb   (time_step_stb),
      .step_size       (step_size),
      .scan_stream     (scan_q),
      .valid_held      (valid_held_q),
      .edge_en         (en_q),
      .edge_pend       (pend_q),
      .edge_fresh      (pend_fresh_q),
      .scan_stamp      (scan_stamp),
      .after_step      (after_step_q),
      .step_far        (step_far_q),
      .step_huge       (step_huge_q),
      .step_back       (step_back_q),
      .step_neg        (step_neg_q),
      .step_drop       (step_drop_q),
      .step_drop_now   (sched_step_drop),
      .step_low        (step_low_q),
      .step_low_next   (step_low_next),
      .drop_release    (drop_release)
  );

  // PARKED RELEASES
  // A drop frees a parked release at once, maybe before the stream's restart visit, so
  // each stream's bit is held from the fall of the timeline until that visit.
  reg [NS-1:0] park_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_seen_q <= {NS{1'b0}};
    end else begin
      park_seen_q <= park_stream | (park_seen_q & (pend_q | {NS{!valid_held_q}}));
    end
  end

  // VISIT, SCAN
  wire [                  1:0] scan_mu = scan_q[1:0];
  wire [                 19:0] scan_latency = cfg_latency_dl[scan_q*CQF_LATENCY_W+:CQF_LATENCY_W];
  wire [      REL_STAMP_W-1:0] scan_delta = sched_now[REL_STAMP_W-1:0] - scan_stamp;
  wire [REL_ST_POSITION_W-1:0] pub_now;

  cqf_rel_pub u_pub (
      .pub_mu           (scan_mu),
      .time_sym_abs     (time_sym_abs),
      .time_sym_aslot   (time_sym_aslot),
      .time_sym_air     (time_sym_air),
      .time_sym_pos     (time_sym_pos),
      .time_sym_subframe(time_sym_subframe),
      .time_sym_slot    (time_sym_slot),
      .time_sym_symbol  (time_sym_symbol),
      .time_sym_frame   (time_sym_frame),
      .pub_position     (pub_now)
  );

  // VISIT, STAGE 0
  reg                         v0_valid_q;
  reg [                  5:0] v0_stream_q;
  reg                         v0_en_q;
  reg                         v0_pend_q;
  reg                         v0_fresh_q;
  reg                         v0_active_q;
  reg                         v0_tvalid_q;
  reg                         v0_park_q;
  reg [                 31:0] v0_now_q;
  reg [                 31:0] v0_start_q;  // now + start gap
  reg [      REL_STAMP_W-1:0] v0_delta_q;
  reg [                 19:0] v0_latency_q;
  reg [REL_ST_POSITION_W-1:0] v0_pub_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q      <= 6'd0;
      v0_valid_q  <= 1'b0;
      v0_stream_q <= 6'd0;
      v0_en_q     <= 1'b0;
      v0_pend_q   <= 1'b0;
      v0_fresh_q  <= 1'b0;
      v0_active_q <= 1'b0;
      v0_tvalid_q <= 1'b0;
      v0_park_q   <= 1'b0;
    end else begin
      scan_q      <= scan_q + 6'd1;
      v0_valid_q  <= 1'b1;
      v0_stream_q <= scan_q;
      v0_en_q     <= cfg_stream_dl_en[scan_q] && (scan_mu != REL_MU_INVALID[1:0]);
      v0_pend_q   <= pend_q[scan_q];
      v0_fresh_q  <= pend_fresh_q[scan_q];
      v0_active_q <= active_q[scan_q];
      v0_tvalid_q <= valid_held_q;
      v0_park_q   <= park_seen_q[scan_q];
    end
  end

  always @(posedge clk) begin
    v0_now_q     <= sched_now;
    v0_start_q   <= sched_now + REL_START_GAP_CYC;
    v0_delta_q   <= scan_delta;
    v0_latency_q <= scan_latency;
    v0_pub_q     <= pub_now;
  end

  // STATE RAM
  wire [REL_ST_W-1:0] st_rd;
  wire                st_wr_en;
  wire [         5:0] st_wr_addr;
  wire [REL_ST_W-1:0] st_wr_data;

  cqf_ram_1r1w #(
      .DEPTH (NS),
      .WIDTH (REL_ST_W),
      .ADDR_W(CQF_STREAM_W)
  ) u_state (
      .clk        (clk),
      .ram_wr_en  (st_wr_en),
      .ram_wr_addr(st_wr_addr),
      .ram_wr_data(st_wr_data),
      .ram_rd_en  (1'b1),
      .ram_rd_addr(scan_q),
      .ram_rd_data(st_rd)
  );

  // A backward step during a replay walk starts from the place the walk was heading for.
  // A forward step keeps the walk position, whose symbols are sealed first, and so does
  // a step back of 2^29 cycles or more, which drops them.
  wire walk_back = v0_pend_q && st_rd[REL_ST_REPLAY] && after_step_q && step_neg_q && !step_drop_q;
  wire [REL_ST_W-1:0] st_rd_place = {
    st_rd[REL_ST_W-1:REL_ST_POSITION_W], st_rd[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W]
  };

  // VISIT, STAGE 1
  // Bias and target are formed from the time captured at the scan.
  reg v1_valid_q;
  reg [5:0] v1_stream_q;
  reg v1_en_q;
  reg v1_pend_q;
  reg v1_fresh_q;
  reg v1_active_q;
  reg v1_tvalid_q;
  reg v1_park_q;
  reg [31:0] v1_bias_q;  // now + LEAD + latency
  // The target (restart moment + gap + latency) is summed over the latency
  // bits in stage 1, and the upper bits take the signed carry in stage 2.
  reg [TargetLowW-1:0] v1_target_low_q;
  reg [1:0] v1_target_carry_q;  // -1, 0 or +1
  reg [TargetHighW-1:0] v1_target_high_q;
  reg [31:0] v1_latlead_q;  // latency + LEAD + 1
  reg [19:0] v1_latency_q;
  reg [REL_ST_W-1:0] v1_st_q;
  reg [REL_ST_POSITION_W-1:0] v1_pub_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid_q  <= 1'b0;
      v1_stream_q <= 6'd0;
      v1_en_q     <= 1'b0;
      v1_pend_q   <= 1'b0;
      v1_fresh_q  <= 1'b0;
      v1_active_q <= 1'b0;
      v1_tvalid_q <= 1'b0;
      v1_park_q   <= 1'b0;
    end else begin
      v1_valid_q  <= v0_valid_q;
      v1_stream_q <= v0_stream_q;
      v1_en_q     <= v0_en_q;
      v1_pend_q   <= v0_pend_q;
      v1_fresh_q  <= v0_fresh_q;
      v1_active_q <= v0_active_q;
      v1_tvalid_q <= v0_tvalid_q;
      v1_park_q   <= v0_park_q;
    end
  end

  always @(posedge clk) begin
    v1_bias_q <= v0_now_q + CQF_LEAD_CYC + {12'd0, v0_latency_q};
    {v1_target_carry_q, v1_target_low_q} <= {2'b00, v0_start_q[TargetLowW-1:0]}
                                           - {{(TargetLowW + 2 - REL_STAMP_W) {1'b0}}, v0_delta_q}
                                           + {2'b00, v0_latency_q};
    v1_target_high_q <= v0_start_q[WordW-1:TargetLowW];
    // Jobs leave the queue a cycle ahead, so the seal is presented on its cycle.
    v1_latlead_q <= CQF_LEAD_CYC + 32'd1 + {12'd0, v0_latency_q};
    v1_latency_q <= v0_latency_q;
    v1_st_q <= walk_back ? st_rd_place : st_rd;
    v1_pub_q <= v0_pub_q;
  end

  // VISIT, STAGE 1 ARITHMETIC
  wire [1:0] v1_mu = v1_stream_q[1:0];
  wire [31:0] st_air = v1_st_q[REL_ST_AIR_LO+:32];
  wire [15:0] st_abs = v1_st_q[REL_ST_ABS_LO+:16];
  wire [5:0] st_pos = v1_st_q[REL_ST_POS_LO+:6];
  wire [31:0] st_target = v1_st_q[REL_ST_TARGET_LO+:32];
  // Outside a pass the field of a later step's target holds the target of the start,
  // from which the quiet rule counts.
  wire [31:0] st_quiet_target = v1_st_q[REL_ST_NEXT_TARGET_LO+:32];
  wire [15:0] st_floor = v1_st_q[REL_ST_FLOOR_LO+:16];
  wire [15:0] st_count = v1_st_q[REL_ST_COUNT_LO+:16];
  wire [16:0] st_leap = v1_st_q[REL_ST_LEAP_LO+:17];
  wire [5:0] half_pos = 6'd7 << v1_mu;
  wire [5:0] v1_last_pos = (6'd14 << v1_mu) - 6'd1;
  wire st_long = (st_pos == 6'd0) || (st_pos == half_pos);
  wire [31:0] sym_len = rel_sym_len(v1_mu, st_long);
  wire [5:0] prev_pos = (st_pos == 6'd0) ? v1_last_pos : st_pos - 6'd1;
  wire prev_long = (prev_pos == 6'd0) || (prev_pos == half_pos);
  wire [31:0] prev_len = rel_sym_len(v1_mu, prev_long);

  // The leap ends at the published symbol taken at the restart, or at the one
  // published now when a later step is served.
  wire [REL_ST_POSITION_W-1:0] dest = v1_st_q[REL_ST_ORIGIN_OK] ?
      v1_st_q[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W] : v1_pub_q;
  wire [31:0] dest_air = dest[REL_ST_AIR_LO+:32];
  wire [15:0] dest_abs = dest[REL_ST_ABS_LO+:16];

  // What a pass holds back for the end of the seek: the leap, limited so that the
  // step counts at most 65,535 symbols of the stream with those counted one by one.
  wire [31:0] place_air = v1_st_q[REL_ST_ORIGIN_LO+REL_ST_AIR_LO+:32];
  wire [5:0] place_pos = v1_st_q[REL_ST_ORIGIN_LO+REL_ST_POS_LO+:6];
  wire [5:0] place_prev_pos = (place_pos == 6'd0) ? v1_last_pos : place_pos - 6'd1;
  wire place_prev_long = (place_prev_pos == 6'd0) || (place_prev_pos == half_pos);
  wire [31:0] place_prev_len = rel_sym_len(v1_mu, place_prev_long);

  wire [15:0] count_room = ~st_count;
  wire [15:0] found_count = (st_leap[16] || (st_leap[15:0] > count_room)) ? count_room : st_leap[15:0];

  reg v2_valid_q;
  reg [5:0] v2_stream_q;
  reg v2_en_q;
  reg v2_pend_q;
  reg v2_fresh_q;
  reg v2_active_q;
  reg v2_tvalid_q;
  reg v2_park_q;
  reg [REL_ST_W-1:0] v2_st_q;
  reg v2_seal_past_q;
  reg v2_slot_past_q;  // the seals up to a subframe after the position have passed
  reg v2_quiet_ok_q;  // a symbol not released here may hold data
  reg v2_at_place_q;  // the replay walk has reached its place
  reg v2_place_ahead_q;  // the position starts after the published symbol
  reg [31:0] v2_air_step_q;
  reg [31:0] v2_air_jump_q;
  reg [31:0] v2_release_q;
  reg [31:0] v2_seal_q;
  reg v2_seal_due_q;
  reg v2_target_met_q;
  reg v2_target_jump_ok_q;
  reg v2_near_floor_q;  // the position is less than REL_FLUSH_SYMS past the floor
  reg v2_last_symbol_q;
  // Constants of the numerology, registered so that stage 2 decodes no mu.
  reg [5:0] v2_last_pos_q;
  reg [3:0] v2_slot_syms_q;
  reg [3:0] v2_last_slot_q;
  reg [15:0] v2_subframe_syms_q;
  reg [15:0] v2_leap_span_q;
  reg [31:0] v2_target_q;
  reg [31:0] v2_prev_air_q;  // air time of the symbol before the position
  reg [31:0] v2_low_bound_q;  // step_low + latency + 1, with step_low of stage 2
  reg [31:0] v2_place_prev_air_q;  // air time of the symbol before the place
  reg v2_started_q;  // the stream's start gap ended before the step
  reg [REL_ST_POSITION_W-1:0] v2_dest_q;
  reg v2_dest_ahead_q;  // the leap end starts after the position
  reg v2_dest_early_q;  // the leap end starts before the target
  reg [15:0] v2_leap_syms_q;  // symbols leapt over, modulo 2^16
  reg [31:0] v2_leap_cyc_q;  // cycles leapt over, modulo 2^32
  reg [15:0] v2_found_count_q;
  reg [REL_ST_POSITION_W-1:0] v2_pub_q;

  // Slot ends of the region that a restart seals.
  wire region_tail;
  wire region_drop_tail;
  wire [REL_ST_POSITION_W-1:0] region_end;
  wire [3:0] region_jumped;
  wire region_dest_later;
  wire region_pub_past;
  wire region_place_slot;

  cqf_rel_region u_region (
      .clk              (clk),
      .read_mu          (v0_stream_q[1:0]),
      .read_symbol      (st_rd[REL_ST_SYMBOL_LO+:4]),
      .read_odd_slot    (st_rd[REL_ST_SLOT_LO]),
      .position         (v1_st_q[REL_ST_POSITION_W-1:0]),
      .floor_slot       (v1_st_q[REL_ST_FLOOR_SLOT_LO+:16]),
      .floor_end        (v1_st_q[REL_ST_FLOOR_END]),
      .pub_air          (v1_pub_q[REL_ST_AIR_LO+:32]),
      .dest_slot        (dest[REL_ST_SLOTABS_LO+:16]),
      .place_air        (place_air),
      .place_slot       (v1_st_q[REL_ST_ORIGIN_LO+REL_ST_SLOTABS_LO+:16]),
      .region_tail      (region_tail),
      .region_drop_tail (region_drop_tail),
      .region_end       (region_end),
      .region_jumped    (region_jumped),
      .region_dest_later(region_dest_later),
      .region_pub_past  (region_pub_past),
      .region_place_slot(region_place_slot)
  );

  wire [31:0] seal_diff = rel_add_split(st_air, ~v1_bias_q, 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_valid_q <= 1'b0;
    end else begin
      v2_valid_q <= v1_valid_q;
    end
  end

  always @(posedge clk) begin
    v2_stream_q <= v1_stream_q;
    v2_en_q <= v1_en_q;
    v2_pend_q <= v1_pend_q;
    v2_fresh_q <= v1_fresh_q;
    v2_active_q <= v1_active_q;
    v2_tvalid_q <= v1_tvalid_q;
    v2_park_q <= v1_park_q;
    v2_st_q <= v1_st_q;
    v2_seal_past_q <= seal_diff[31];
    v2_slot_past_q <= rel_sum3_neg(st_air, ~v1_bias_q, CQF_SUBFRAME_CYC, 1'b1, 1'b0);
    // air - (start target - gap + quiet) >= 0
    v2_quiet_ok_q <= !rel_sum3_neg(
        st_air, ~st_quiet_target, REL_START_GAP_CYC - REL_QUIET_CYC, 1'b1, 1'b0
    );
    v2_at_place_q <= (st_air == place_air);
    v2_place_ahead_q <= rel_diff_neg(v1_pub_q[REL_ST_AIR_LO+:32], st_air);
    v2_air_step_q <= st_air + sym_len;
    v2_air_jump_q <= st_air + CQF_SUBFRAME_CYC;
    v2_release_q <= st_air - {12'd0, v1_latency_q};
    v2_seal_q <= st_air - v1_latlead_q;
    v2_seal_due_q <= $signed(seal_diff) < $signed(REL_HORIZON_CYC);
    v2_target_met_q <= !rel_diff_neg(st_air, st_target);
    v2_target_jump_ok_q <= rel_sum3_neg(st_air, CQF_SUBFRAME_CYC, ~st_target, 1'b0, 1'b1);
    v2_near_floor_q <= ((st_abs - st_floor) < REL_FLUSH_SYMS);
    v2_last_symbol_q <= (v1_st_q[REL_ST_SYMBOL_LO+:4] == 4'd13);
    v2_last_pos_q <= v1_last_pos;
    v2_slot_syms_q <= 4'd1 << v1_mu;
    v2_last_slot_q <= (4'd1 << v1_mu) - 4'd1;
    v2_subframe_syms_q <= 16'd14 << v1_mu;
    v2_leap_span_q <= CQF_SYM_CYC_MU0[15:0] >> v1_mu;
    v2_target_q <= {
      v1_target_high_q + {{(TargetHighW - 2) {v1_target_carry_q[1]}}, v1_target_carry_q},
      v1_target_low_q
    };
    v2_prev_air_q <= rel_add_split(st_air, ~prev_len, 1'b1);
    v2_low_bound_q <= rel_add_split(step_low_next, {12'd0, v1_latency_q}, 1'b1);
    v2_place_prev_air_q <= rel_add_split(place_air, ~place_prev_len, 1'b1);
    // step_low - (target - latency) >= 0
    v2_started_q <= !rel_sum3_neg(step_low_q, ~st_target, {12'd0, v1_latency_q}, 1'b1, 1'b0);
    v2_dest_q <= dest;
    v2_dest_ahead_q <= !rel_diff_neg(dest_air, st_air) && (dest_air != st_air);
    v2_dest_early_q <= rel_diff_neg(dest_air, st_target);
    v2_leap_syms_q <= dest_abs - st_abs;
    v2_leap_cyc_q <= rel_add_split(dest_air, ~st_air, 1'b1);
    v2_found_count_q <= found_count;
    v2_pub_q <= v1_pub_q;
  end

  // VISIT, STAGE 2
  wire [3:0] st_symbol = v2_st_q[REL_ST_SYMBOL_LO+:4];
  wire [3:0] st_slot = v2_st_q[REL_ST_SLOT_LO+:4];
  wire [3:0] st_subframe = v2_st_q[REL_ST_SUBF_LO+:4];
  wire [7:0] st_frame = v2_st_q[REL_ST_FRAME_LO+:8];
  wire [15:0] st_slotabs = v2_st_q[REL_ST_SLOTABS_LO+:16];
  wire [15:0] st2_abs = v2_st_q[REL_ST_ABS_LO+:16];
  wire st_pass = v2_st_q[REL_ST_PASS];
  wire st_seek = v2_st_q[REL_ST_SEEK];
  wire st_leapt = v2_st_q[REL_ST_LEAPT];
  wire st_far = v2_st_q[REL_ST_FAR];
  wire st_huge = v2_st_q[REL_ST_HUGE];
  wire st_back = v2_st_q[REL_ST_BACK];
  wire st_replay = v2_st_q[REL_ST_REPLAY];
  wire st_drain = v2_st_q[REL_ST_DRAIN];
  wire st_drop = v2_st_q[REL_ST_DROP];
  wire last_symbol = v2_last_symbol_q;
  wire [15:0] subframe_syms = v2_subframe_syms_q;

  // A restart after a step keeps the place of a stream that was running, which the
  // start rule of an enable or of the first valid timeline does not. A stream still
  // passing over the symbols of an earlier step takes the new step after that pass.
  wire after_step = after_step_q && !v2_fresh_q;
  wire stepping = st_seek && st_pass && !st_replay;

  // A step back of 2^29 cycles or more that waits for a pass puts the seals the pass
  // still takes that far ahead, so the pass keys them now.
  wire pass_drop = stepping && v2_st_q[REL_ST_NEXT] && v2_st_q[REL_ST_NEXT_DROP];
  wire running = v2_active_q && !(st_seek && !st_pass)
      && (v2_st_q[REL_ST_RUN] || v2_st_q[REL_ST_STEPPED] || v2_started_q);
  wire keep_place = after_step && running;

  // A stream enabled but not yet running can hold data from its start on, so a restart
  // keeps the start's quiet rule, and a step seeks from its floor.
  wire held = v2_active_q && !running && !v2_fresh_q;
  wire keep_floor = keep_place || (after_step && held);

  // A forward step during a replay walk first seals the symbols from the walk position
  // that can hold data, because the restart passes them.
  wire walk_forward = keep_floor && st_replay && !step_neg_q;

  // The symbol before the position was released and its release cycle falls after
  // the step's local time, so it is dropped behind the scheduler and counted there,
  // unless it still comes after the restart.
  // The bound is summed in stage 1 from the next step_low, so stage 2 only compares.
  wire prev_after_low = !rel_diff_neg(v2_prev_air_q, v2_low_bound_q);
  wire prev_before_cut = step_far_q || rel_diff_neg(v2_prev_air_q, v2_target_q);
  wire prev_counted = v2_st_q[REL_ST_LAST_REL] && !step_back_q && prev_after_low && prev_before_cut;

  // Past the first symbols of a pass, which can hold data and are sealed and freed
  // one by one, the seek leaps once to its origin and holds the count of the leap
  // until it ends. Whole subframes far from the target are counted at once.
  wire near_floor = v2_near_floor_q;
  wire seek_done = v2_target_met_q || (st_pass && st_back);
  wire leap = !near_floor && !st_leapt && v2_dest_early_q && (v2_dest_ahead_q || (st_far && st_pass));
  wire pass_skip = st_pass && (near_floor || !v2_target_jump_ok_q);
  wire quiet_skip = v2_quiet_ok_q && !v2_seal_past_q;

  // A held seek from the floor seals the first symbols whose seal a forward step passed
  // over, since data can have been admitted to them before the step.
  wire floor_skip = !st_pass && near_floor && !st_leapt && v2_quiet_ok_q && v2_seal_past_q;

  // Rows can be live up to the third slot after the floor's, so a seek that would pass
  // several symbols there at once moves to each slot end instead and seals it.
  wire in_tail = !near_floor && region_tail && v2_st_q[REL_ST_REGION] && !st_leapt;
  wire tail_skip = in_tail && last_symbol && (st_pass || v2_seal_past_q);
  wire tail_jump = in_tail && !last_symbol && (v2_target_jump_ok_q || (leap && region_dest_later));

  // A walk drain takes the 16 symbols from the walk position and the slot ends after
  // them. It jumps to a slot end only when the seals up to it have passed, since a later
  // symbol can still receive data, and steps over the others one by one.
  wire drain_tail_jump = region_tail && v2_slot_past_q && !region_place_slot;
  wire drain_tail_step = region_tail && v2_seal_past_q;
  wire pub_ahead = !v2_place_ahead_q && (v2_pub_q[REL_ST_AIR_LO+:32] != v2_st_q[REL_ST_AIR_LO+:32]);

  // The leap count is exact below 2^16 symbols. A leap of 2^16 symbols or more spans
  // at least 2^16 symbol lengths, and one of fewer spans less than 1.5 times that,
  // so the cycles leapt over tell which it is.
  wire [31:0] leap_span = {v2_leap_span_q, 16'd0};
  wire [31:0] leap_span_half = {1'b0, leap_span[31:1]};
  wire leap_over_span = (v2_leap_cyc_q >= leap_span);
  wire leap_over_wrap = ({1'b0, v2_leap_cyc_q} >= ({1'b0, leap_span} + {1'b0, leap_span_half}));
  wire leap_full = st_huge || leap_over_wrap || (leap_over_span && !v2_leap_syms_q[15]);
  wire [16:0] leap_count = leap_full ? 17'h10000 : {1'b0, v2_leap_syms_q};

  reg [3:0] action;
  always @(*) begin
    action = REL_ACT_NONE;
    if (v2_valid_q) begin
      if (!v2_en_q && !(v2_active_q && stepping)) begin
        action = REL_ACT_OFF;
      end else if (!v2_tvalid_q) begin
        action = REL_ACT_NONE;
      end else if (v2_pend_q && v2_en_q) begin
        action = REL_ACT_START;
      end else if (!v2_active_q) begin
        action = REL_ACT_NONE;
      end else if (st_replay && st_drop && st_drain) begin
        if (v2_st_q[REL_ST_DROP_WALK] && (v2_at_place_q || (region_place_slot && !near_floor))) begin
          action = REL_ACT_PLACE;
        end else if (near_floor || (region_drop_tail && last_symbol)) begin
          action = REL_ACT_SKIP;
        end else if (region_drop_tail) begin
          action = REL_ACT_TAIL;
        end else if (v2_st_q[REL_ST_DROP_WALK]) begin
          action = REL_ACT_PLACE;
        end else begin
          action = REL_ACT_REJOIN;
        end
      end else if (st_replay) begin
        if (!st_pass && v2_target_met_q && !st_drain) begin
          action = REL_ACT_FOUND;
        end else if (v2_at_place_q) begin
          action = REL_ACT_RESUME;
        end else if (st_drain) begin
          if (near_floor) begin
            action = REL_ACT_SKIP;
          end else if (region_tail && last_symbol && v2_seal_past_q) begin
            action = REL_ACT_SKIP;
          end else if (drain_tail_jump) begin
            action = REL_ACT_TAIL;
          end else if (drain_tail_step) begin
            action = REL_ACT_STEP;
          end else if (region_tail) begin
            action = REL_ACT_UNDRAIN;
          end else if (region_pub_past) begin
            action = REL_ACT_RESUME;
          end else if (pub_ahead) begin
            action = REL_ACT_REJOIN;
          end else begin
            action = REL_ACT_UNDRAIN;
          end
        end else if (!quiet_skip && !(st_drop && v2_quiet_ok_q)) begin
          action = REL_ACT_STEP;
        end else if (v2_seal_due_q) begin
          action = REL_ACT_SKIP;
        end
      end else if (st_seek) begin
        if (seek_done) begin
          action = REL_ACT_FOUND;
        end else if (tail_skip) begin
          action = REL_ACT_SKIP;
        end else if (tail_jump) begin
          action = REL_ACT_TAIL;
        end else if (leap && !in_tail) begin
          action = REL_ACT_LEAP;
        end else if (pass_skip) begin
          action = REL_ACT_SKIP;
        end else if (floor_skip) begin
          action = REL_ACT_SKIP;
        end else if (v2_target_jump_ok_q) begin
          action = REL_ACT_JUMP;
        end else if (!quiet_skip) begin
          action = REL_ACT_STEP;
        end else if (v2_seal_due_q) begin
          action = REL_ACT_SKIP;
        end
      end else if (v2_seal_due_q) begin
        action = REL_ACT_RELEASE;
      end
    end
  end

  // Step one symbol or jump one subframe, which keeps the position in the subframe.
  wire [REL_ST_POSITION_W-1:0] pub_here = v2_pub_q;

  // After a backward step the symbols from the published one up to the place were
  // emitted before the step and come again, so the stream walks over them and reseals
  // those that can hold data before it goes on from its place. Skip jobs of a walk or
  // of a start are not counted missed.
  wire replay_start = keep_floor && step_neg_q && v2_place_ahead_q;

  // A walk of 2^16 symbols or more would meet the absolute numbers of the place's data
  // again, so a step back of 2^29 cycles or more first drops the 16 symbols from the
  // place, at once and with the step's own release, and then walks from the symbol
  // published at the drain's end.
  wire drop_start = replay_start && step_drop_q;
  wire quiet = st_replay || !st_pass;

  // A parked release, or one loaded again from its park, is the symbol before the place
  // of its walk, or before the position once the walk has reached the place.
  wire drop_parked = drop_start && v2_park_q;

  // A job still in its slot at a backward step has not been sealed, so it is withdrawn
  // and the walk starts at once. A released symbol before the position then becomes
  // the place, and the walk emits it again when it gets there.
  wire slot_far;
  wire withdraw = (action == REL_ACT_START) && !(keep_place && stepping) && replay_start && slot_far
      && (st_replay || v2_st_q[REL_ST_LAST_REL] || held || drop_parked);
  // A release popped just before a step back of 2^29 cycles or more is dropped by the
  // decoder, and a parked one is freed, so the place goes back to it, and it is released
  // when it comes again. In a walk the kept place moves back, and the position with it
  // when the walk stands on the place.
  wire drop_prev = drop_start && !st_replay && (v2_st_q[REL_ST_LAST_REL] || v2_park_q)
      && prev_after_low;
  wire place_back = drop_parked && st_replay;
  wire back_one = (withdraw && (!st_replay || drop_start)) || drop_prev || (place_back && v2_at_place_q);
  wire [REL_ST_POSITION_W-1:0] prev_here;
  wire [REL_ST_POSITION_W-1:0] place_prev;

  cqf_rel_prev u_prev (
      .prev_last_pos (v2_last_pos_q),
      .prev_last_slot(v2_last_slot_q),
      .position      (v2_st_q[REL_ST_POSITION_W-1:0]),
      .prev_air      (v2_prev_air_q),
      .prev_position (prev_here)
  );

  cqf_rel_prev u_place_prev (
      .prev_last_pos (v2_last_pos_q),
      .prev_last_slot(v2_last_slot_q),
      .position      (v2_st_q[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W]),
      .prev_air      (v2_place_prev_air_q),
      .prev_position (place_prev)
  );

  wire [REL_ST_POSITION_W-1:0] place_here = back_one ? prev_here : v2_st_q[REL_ST_POSITION_W-1:0];

  // VISIT, STAGE 3
  // The next state is formed a cycle after the decision, from registered inputs, and
  // written a cycle later. The sweep reads a stream again only 64 cycles after its
  // visit, so the state RAM needs no bypass.
  reg [3:0] v3_action_q;
  reg [5:0] v3_last_pos_q;
  reg [15:0] v3_subframe_syms_q;
  reg [3:0] v3_slot_syms_q;
  reg [REL_ST_W-1:0] v3_st_q;
  reg [REL_ST_POSITION_W-1:0] v3_pub_q;
  reg [REL_ST_POSITION_W-1:0] v3_place_q;
  reg [REL_ST_POSITION_W-1:0] v3_region_end_q;
  reg [3:0] v3_region_jumped_q;
  reg [31:0] v3_target_q;
  reg [REL_ST_POSITION_W-1:0] v3_dest_q;
  reg [16:0] v3_leap_count_q;
  reg [31:0] v3_air_step_q;
  reg [31:0] v3_air_jump_q;
  reg [2:0] v3_step_flags_q;
  reg v3_step_neg_q;
  reg v3_step_drop_q;
  reg v3_keep_place_q;
  reg v3_keep_floor_q;
  reg v3_stepping_q;
  reg v3_held_q;
  reg v3_walk_forward_q;
  reg v3_replay_start_q;
  reg v3_drop_start_q;
  reg v3_back_one_q;
  reg v3_place_back_q;
  reg v3_prev_counted_q;
  reg v3_prev_after_low_q;
  reg v3_place_ahead_q;
  reg v3_quiet_q;
  reg [REL_ST_POSITION_W-1:0] v3_place_prev_q;
  reg [5:0] v3_stream_q;
  reg v3_wr_en_q;
  wire st_wr_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_wr_en_q <= 1'b0;
    end else begin
      v3_wr_en_q <= st_wr_now;
    end
  end

  always @(posedge clk) begin
    v3_action_q <= action;
    v3_last_pos_q <= v2_last_pos_q;
    v3_subframe_syms_q <= v2_subframe_syms_q;
    v3_slot_syms_q <= v2_slot_syms_q;
    v3_st_q <= v2_st_q;
    v3_pub_q <= pub_here;
    v3_place_q <= place_here;
    v3_region_end_q <= region_end;
    v3_region_jumped_q <= region_jumped;
    v3_target_q <= v2_target_q;
    v3_dest_q <= v2_dest_q;
    v3_leap_count_q <= leap_count;
    v3_air_step_q <= v2_air_step_q;
    v3_air_jump_q <= v2_air_jump_q;
    v3_step_flags_q <= {step_back_q, step_huge_q, step_far_q};
    v3_step_neg_q <= step_neg_q;
    v3_step_drop_q <= step_drop_q;
    v3_keep_place_q <= keep_place;
    v3_keep_floor_q <= keep_floor;
    v3_stepping_q <= stepping;
    v3_held_q <= held;
    v3_walk_forward_q <= walk_forward;
    v3_replay_start_q <= replay_start;
    v3_drop_start_q <= drop_start;
    v3_back_one_q <= back_one;
    v3_place_back_q <= place_back;
    v3_prev_counted_q <= prev_counted;
    v3_prev_after_low_q <= prev_after_low;
    v3_place_ahead_q <= v2_place_ahead_q;
    v3_quiet_q <= quiet;
    v3_place_prev_q <= place_prev;
    v3_stream_q <= v2_stream_q;
  end

  wire [REL_ST_W-1:0] st_next;

  cqf_rel_next u_next (
      .next_action       (v3_action_q),
      .next_last_pos     (v3_last_pos_q),
      .next_subframe_syms(v3_subframe_syms_q),
      .next_slot_syms    (v3_slot_syms_q),
      .state             (v3_st_q),
      .pub_here          (v3_pub_q),
      .place_here        (v3_place_q),
      .region_end        (v3_region_end_q),
      .region_jumped     (v3_region_jumped_q),
      .target            (v3_target_q),
      .dest              (v3_dest_q),
      .leap_count        (v3_leap_count_q),
      .air_step          (v3_air_step_q),
      .air_jump          (v3_air_jump_q),
      .step_flags        (v3_step_flags_q),
      .step_neg          (v3_step_neg_q),
      .step_drop         (v3_step_drop_q),
      .keep_place        (v3_keep_place_q),
      .keep_floor        (v3_keep_floor_q),
      .stepping          (v3_stepping_q),
      .held              (v3_held_q),
      .walk_forward      (v3_walk_forward_q),
      .replay_start      (v3_replay_start_q),
      .drop_start        (v3_drop_start_q),
      .back_one          (v3_back_one_q),
      .place_back        (v3_place_back_q),
      .place_prev        (v3_place_prev_q),
      .prev_counted      (v3_prev_counted_q),
      .prev_after_low    (v3_prev_after_low_q),
      .place_ahead       (v3_place_ahead_q),
      .quiet             (v3_quiet_q),
      .state_next        (st_next)
  );


  // JOB QUEUE
  wire slot_busy;  // the stream's slot still holds a job
  wire drop_job = st_drop && st_drain;

  // After a forward step a symbol whose seal has passed needs no skip job, since the
  // buffer and the section table drop its data and rows by time. The sign is that of
  // the step whose pass runs, because a later step waits for the pass to end. The seals
  // of a step back of 2^29 cycles or more are still taken, because they carry the
  // step's release.
  wire skip_dead = (action == REL_ACT_SKIP) && v2_seal_past_q && !v2_st_q[REL_ST_NEG] && !st_drop
      && !pass_drop;
  wire emit = ((action == REL_ACT_RELEASE) || ((action == REL_ACT_SKIP) && !skip_dead))
      && cfg_stream_dl_en[v2_stream_q];

  // A disable does not cancel the count of a step, so a stream disabled during a pass
  // goes on with it to its end and counts the skips it can no longer emit. A restart
  // meanwhile, after an epoch write or a later step, is not taken, since the stream is
  // disabled. A skip that needs no job is counted the same way.
  wire skip_lost = (action == REL_ACT_SKIP) && !quiet
      && (!cfg_stream_dl_en[v2_stream_q] || skip_dead);

  wire [REL_JOB_W-1:0] new_job = {
    action == REL_ACT_SKIP,
    (action == REL_ACT_SKIP) && quiet,
    st_symbol,
    st_slot,
    st_subframe,
    st_frame,
    drop_job ? drop_release : v2_release_q,
    st_slotabs,
    st2_abs,
    v2_stream_q
  };

  // A skip job whose seal has passed is keyed now, so that it leaves at once and the
  // bound it leaves in its slot holds no other job. A step back of 2^29 cycles or more
  // that waits for a pass also keys the pass's job still in its slot now.
  wire rekey = (action == REL_ACT_START) && keep_place && stepping && step_drop_q;
  wire key_now = ((action == REL_ACT_SKIP) && (v2_seal_past_q || drop_job || pass_drop)) || rekey;
  wire [31:0] emit_key = key_now ? sched_now : v2_seal_q;

  assign st_wr_now  = (action != REL_ACT_NONE) && (action != REL_ACT_OFF) && !(emit && slot_busy);
  assign st_wr_en   = v3_wr_en_q;
  assign st_wr_addr = v3_stream_q;
  assign st_wr_data = st_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= {NS{1'b0}};
      skip_valid <= 1'b0;
      skip_count <= 16'd0;
    end else begin
      skip_valid <= 1'b0;
      if (action == REL_ACT_OFF) begin
        active_q[v2_stream_q] <= 1'b0;
      end
      if (action == REL_ACT_START) begin
        active_q[v2_stream_q] <= 1'b1;
      end
      if (action == REL_ACT_JUMP && st_pass) begin
        skip_valid <= 1'b1;
        skip_count <= subframe_syms;
      end
      if (action == REL_ACT_TAIL && !quiet) begin
        skip_valid <= 1'b1;
        skip_count <= {12'd0, region_jumped};
      end
      if (action == REL_ACT_FOUND && st_pass) begin
        skip_valid <= (v2_found_count_q != 16'd0);
        skip_count <= v2_found_count_q;
      end
      if (skip_lost) begin
        skip_valid <= 1'b1;
        skip_count <= 16'd1;
      end
    end
  end

  cqf_rel_jobq u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .queue_now        (sched_now),
      .en_fall          (en_q & ~cfg_stream_dl_en),
      .visit_valid      (v2_valid_q),
      .visit_stream     (v2_stream_q),
      .emit             (emit),
      .emit_job         (new_job),
      .emit_seal        (emit_key),
      .withdraw         (withdraw),
      .rekey            (rekey),
      .probe_stream     (v0_stream_q),
      .slot_busy        (slot_busy),
      .slot_far         (slot_far),
      .again_valid      (again_valid),
      .again_seal       (again_seal),
      .again_job        (again_job),
      .again_ticket     (again_ticket),
      .again_take       (again_take),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .out_void         (job_void),
      .job_data         (job_data),
      .job_fresh        (job_fresh),
      .job_again        (job_again),
      .job_new          (job_new),
      .job_ticket       (job_ticket),
      .queue_stream_busy(sched_stream_busy)
  );

endmodule
