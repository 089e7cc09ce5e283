// Next state of a visited stream timeline, from the action decided for it.
module cqf_rel_next (
    input  wire [  3:0] next_action,
    input  wire [  5:0] next_last_pos,       // last symbol position in a subframe
    input  wire [ 15:0] next_subframe_syms,
    input  wire [  3:0] next_slot_syms,      // slots in a subframe
    input  wire [331:0] state,
    input  wire [ 89:0] pub_here,
    input  wire [ 89:0] place_here,          // position, or the symbol before it when withdrawn
    input  wire [ 89:0] region_end,          // symbol 13 of the position's slot
    input  wire [  3:0] region_jumped,
    input  wire [ 31:0] target,
    input  wire [ 89:0] dest,
    input  wire [ 16:0] leap_count,
    input  wire [ 31:0] air_step,
    input  wire [ 31:0] air_jump,
    input  wire [  2:0] step_flags,          // BACK, HUGE and FAR of the last step
    input  wire         step_neg,            // the last step was backward
    input  wire         step_drop,           // the last step was backward by 2^29 cycles or more
    input  wire         keep_place,
    input  wire         keep_floor,
    input  wire         stepping,
    input  wire         held,
    input  wire         walk_forward,
    input  wire         replay_start,
    input  wire         drop_start,
    input  wire         back_one,
    input  wire         place_back,          // a walk's place goes back to its parked release
    input  wire [ 89:0] place_prev,
    input  wire         prev_counted,
    input  wire         prev_after_low,
    input  wire         place_ahead,
    input  wire         quiet,
    output reg  [331:0] state_next
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELDS
  wire [3:0] st_symbol = state[REL_ST_SYMBOL_LO+:4];
  wire [3:0] st_slot = state[REL_ST_SLOT_LO+:4];
  wire [3:0] st_subframe = state[REL_ST_SUBF_LO+:4];
  wire [7:0] st_frame = state[REL_ST_FRAME_LO+:8];
  wire [5:0] st_pos = state[REL_ST_POS_LO+:6];
  wire [15:0] st_slotabs = state[REL_ST_SLOTABS_LO+:16];
  wire [15:0] st_abs = state[REL_ST_ABS_LO+:16];
  wire [15:0] st_count = state[REL_ST_COUNT_LO+:16];
  wire st_pass = state[REL_ST_PASS];
  wire st_next_step = state[REL_ST_NEXT];
  wire st_drain = state[REL_ST_DRAIN];
  wire [REL_ST_POSITION_W-1:0] place_kept = state[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W];

  // STEP AND JUMP
  wire pos_wrap = (st_pos == next_last_pos);
  wire last_symbol = (st_symbol == 4'd13);
  wire last_subframe = (st_subframe == 4'd9);
  wire [3:0] next_subframe = last_subframe ? 4'd0 : st_subframe + 4'd1;
  wire [7:0] next_frame = last_subframe ? st_frame + 8'd1 : st_frame;
  wire [15:0] subframe_syms = next_subframe_syms;

  always @(*) begin
    state_next = state;
    case (next_action)
      REL_ACT_START: begin
        if (keep_place && stepping) begin
          state_next[REL_ST_NEXT]               = 1'b1;
          state_next[REL_ST_NEXT_TARGET_LO+:32] = target;
          state_next[REL_ST_NEXT_FLAGS_LO+:3]   = step_flags;
          state_next[REL_ST_NEXT_DROP]          = step_drop;
          state_next[REL_ST_NEXT_NEG]           = step_neg;
        end else begin
          // A drop starts at the place, which is the symbol before the position when a
          // queued release was withdrawn.
          if (!keep_floor || (replay_start && !drop_start)) begin
            state_next[REL_ST_POSITION_W-1:0] = pub_here;
          end else if (drop_start) begin
            state_next[REL_ST_POSITION_W-1:0] = place_here;
          end
          if (!held) begin
            state_next[REL_ST_NEXT_TARGET_LO+:32] = target;
          end
          if (!keep_place) begin
            state_next[REL_ST_RUN] = 1'b0;
          end
          state_next[REL_ST_TARGET_LO+:32] = target;
          state_next[REL_ST_SEEK] = 1'b1;
          state_next[REL_ST_PASS] = keep_place;
          state_next[REL_ST_LEAPT] = 1'b0;
          state_next[REL_ST_REGION] = keep_floor;
          state_next[REL_ST_FLOOR_LO+:16] = keep_floor ? place_here[REL_ST_ABS_LO+:16] :
              pub_here[REL_ST_ABS_LO+:16];
          state_next[REL_ST_FLOOR_SLOT_LO+:16] = keep_floor ? place_here[REL_ST_SLOTABS_LO+:16] :
              pub_here[REL_ST_SLOTABS_LO+:16];
          state_next[REL_ST_FLOOR_END] = place_here[REL_ST_SYMBOL_LO+:4] == 4'd13;
          state_next[REL_ST_ORIGIN_OK] = 1'b1;
          // A forward step during a walk keeps the walk's place, and drains first. So
          // does a drop, which drains the walk's symbols before the place's.
          if (!walk_forward && !(drop_start && state[REL_ST_REPLAY])) begin
            state_next[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W] = replay_start ? place_here : pub_here;
            state_next[REL_ST_REPLAY] = replay_start;
          end else if (place_back) begin
            state_next[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W] = place_prev;
          end
          state_next[REL_ST_DRAIN] = walk_forward || drop_start;
          state_next[REL_ST_DROP] = drop_start;
          state_next[REL_ST_DROP_WALK] = drop_start && state[REL_ST_REPLAY];
          state_next[REL_ST_COUNT_LO+:16] = {15'd0, keep_place && prev_counted && !back_one};
          state_next[REL_ST_LEAP_LO+:17] = 17'd0;
          state_next[REL_ST_FAR] = step_flags[0];
          state_next[REL_ST_HUGE] = step_flags[1];
          state_next[REL_ST_BACK] = step_flags[2];
          state_next[REL_ST_NEG] = step_neg;
          state_next[REL_ST_NEXT] = 1'b0;
          state_next[REL_ST_NEXT_DROP] = 1'b0;
          state_next[REL_ST_NEXT_NEG] = 1'b0;
          state_next[REL_ST_STEPPED] = keep_place;
          // A released symbol still waiting behind the scheduler may be counted at a
          // later step, unless this one counts it.
          state_next[REL_ST_LAST_REL] = keep_place && prev_after_low && !prev_counted && !back_one
              && state[REL_ST_LAST_REL];
        end
      end
      // At the end of a pass a later step takes over from the same place, with no
      // origin of its own. A later step back of 2^29 cycles or more first drops the
      // data held from there, as at its own restart.
      REL_ACT_FOUND: begin
        state_next[REL_ST_LEAP_LO+:17] = 17'd0;
        if (st_pass && st_next_step) begin
          state_next[REL_ST_TARGET_LO+:32] = state[REL_ST_NEXT_TARGET_LO+:32];
          {state_next[REL_ST_BACK], state_next[REL_ST_HUGE], state_next[REL_ST_FAR]} =
              state[REL_ST_NEXT_FLAGS_LO+:3];
          state_next[REL_ST_NEG] = state[REL_ST_NEXT_NEG];
          state_next[REL_ST_NEXT] = 1'b0;
          state_next[REL_ST_NEXT_DROP] = 1'b0;
          state_next[REL_ST_NEXT_NEG] = 1'b0;
          state_next[REL_ST_LEAPT] = 1'b0;
          state_next[REL_ST_ORIGIN_OK] = 1'b0;
          state_next[REL_ST_FLOOR_LO+:16] = st_abs;
          state_next[REL_ST_FLOOR_SLOT_LO+:16] = st_slotabs;
          state_next[REL_ST_COUNT_LO+:16] = 16'd0;
          if (state[REL_ST_NEXT_DROP]) begin
            state_next[REL_ST_FLOOR_END] = last_symbol;
            state_next[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W] = state[REL_ST_POSITION_W-1:0];
            state_next[REL_ST_ORIGIN_OK] = 1'b1;
            state_next[REL_ST_REPLAY] = 1'b1;
            state_next[REL_ST_REGION] = 1'b1;
            state_next[REL_ST_DRAIN] = 1'b1;
            state_next[REL_ST_DROP] = 1'b1;
          end else if (place_ahead) begin
            state_next[REL_ST_POSITION_W-1:0] = pub_here;
            state_next[REL_ST_ORIGIN_LO+:REL_ST_POSITION_W] = state[REL_ST_POSITION_W-1:0];
            state_next[REL_ST_ORIGIN_OK] = 1'b1;
            state_next[REL_ST_REPLAY] = 1'b1;
          end
        end else begin
          state_next[REL_ST_SEEK]   = 1'b0;
          state_next[REL_ST_PASS]   = 1'b0;
          state_next[REL_ST_REPLAY] = 1'b0;
        end
      end
      // The place becomes the floor. A walk drain that found the place passed leaps from
      // it to the symbol published then.
      REL_ACT_RESUME: begin
        state_next[REL_ST_POSITION_W-1:0] = place_kept;
        state_next[REL_ST_REPLAY] = 1'b0;
        state_next[REL_ST_FLOOR_LO+:16] = place_kept[REL_ST_ABS_LO+:16];
        state_next[REL_ST_FLOOR_SLOT_LO+:16] = place_kept[REL_ST_SLOTABS_LO+:16];
        state_next[REL_ST_DRAIN] = 1'b0;
        state_next[REL_ST_DROP] = 1'b0;
        if (st_drain) begin
          state_next[REL_ST_ORIGIN_OK] = 1'b0;
        end
      end
      REL_ACT_PLACE: begin
        state_next[REL_ST_POSITION_W-1:0] = place_kept;
        state_next[REL_ST_FLOOR_LO+:16] = place_kept[REL_ST_ABS_LO+:16];
        state_next[REL_ST_FLOOR_SLOT_LO+:16] = place_kept[REL_ST_SLOTABS_LO+:16];
        state_next[REL_ST_FLOOR_END] = place_kept[REL_ST_SYMBOL_LO+:4] == 4'd13;
        state_next[REL_ST_DROP_WALK] = 1'b0;
      end
      REL_ACT_REJOIN: begin
        state_next[REL_ST_POSITION_W-1:0] = pub_here;
        state_next[REL_ST_DRAIN] = 1'b0;
      end
      REL_ACT_UNDRAIN: state_next[REL_ST_DRAIN] = 1'b0;
      REL_ACT_TAIL: begin
        state_next[REL_ST_POSITION_W-1:0] = region_end;
        state_next[REL_ST_LAST_REL] = 1'b0;
        if (!quiet) begin
          state_next[REL_ST_COUNT_LO+:16] = st_count + {12'd0, region_jumped};
        end
      end
      // The leap end becomes the floor, so it and the symbols after it are sealed.
      REL_ACT_LEAP: begin
        state_next[REL_ST_POSITION_W-1:0] = dest;
        state_next[REL_ST_FLOOR_LO+:16]   = dest[REL_ST_ABS_LO+:16];
        state_next[REL_ST_LEAPT]          = 1'b1;
        state_next[REL_ST_LEAP_LO+:17]    = leap_count;
      end
      REL_ACT_JUMP: begin
        state_next[REL_ST_AIR_LO+:32]     = air_jump;
        state_next[REL_ST_ABS_LO+:16]     = st_abs + subframe_syms;
        state_next[REL_ST_SLOTABS_LO+:16] = st_slotabs + {12'd0, next_slot_syms};
        state_next[REL_ST_SUBF_LO+:4]     = next_subframe;
        state_next[REL_ST_FRAME_LO+:8]    = next_frame;
        state_next[REL_ST_COUNT_LO+:16]   = st_count + (st_pass ? subframe_syms : 16'd0);
      end
      REL_ACT_STEP, REL_ACT_RELEASE, REL_ACT_SKIP: begin
        state_next[REL_ST_AIR_LO+:32] = air_step;
        state_next[REL_ST_ABS_LO+:16] = st_abs + 16'd1;
        state_next[REL_ST_POS_LO+:6] = pos_wrap ? 6'd0 : st_pos + 6'd1;
        state_next[REL_ST_SYMBOL_LO+:4] = last_symbol ? 4'd0 : st_symbol + 4'd1;
        if (last_symbol) begin
          state_next[REL_ST_SLOTABS_LO+:16] = st_slotabs + 16'd1;
          state_next[REL_ST_SLOT_LO+:4]     = pos_wrap ? 4'd0 : st_slot + 4'd1;
        end
        if (pos_wrap) begin
          state_next[REL_ST_SUBF_LO+:4]  = next_subframe;
          state_next[REL_ST_FRAME_LO+:8] = next_frame;
        end
        state_next[REL_ST_RUN]      = state[REL_ST_RUN] || (next_action == REL_ACT_RELEASE);
        state_next[REL_ST_LAST_REL] = (next_action == REL_ACT_RELEASE);
        if ((next_action == REL_ACT_SKIP) && !quiet) begin
          state_next[REL_ST_COUNT_LO+:16] = st_count + 16'd1;
        end
      end
      default:         ;
    endcase
  end

endmodule
