// Decodes symbols in two lanes used in turn and presents each symbol on its release cycle.
module cqf_rel_dec (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] dec_now,
    input  wire         time_valid,
    input  wire         time_step_stb,
    input  wire         step_drop,        // the step is backward by 2^29 cycles or more
    input  wire         blk_push,
    input  wire [511:0] blk_data,
    input  wire [  5:0] blk_seq,
    output wire [  3:0] blk_release,
    input  wire [  1:0] seg_valid,
    output wire [  1:0] seg_ready,
    input  wire [185:0] seg_data,
    input  wire         sym_valid,
    output wire         sym_ready,
    input  wire [112:0] sym_data,
    input  wire [ 63:0] ticket_void,      // by ticket, the release is dropped for a disable
    output wire         head_end,         // the head entry starts, is dropped or is parked
    output wire         head_park,
    output wire [  5:0] head_end_ticket,
    output wire         second_end,       // the entry behind it is dropped or parked
    output wire         second_park,
    output wire [  5:0] second_end_ticket,
    output wire         park_drop_arm,    // parked releases lose their data to this step
    output wire         park_drop,        // a release parked now loses its data
    output wire         start_valid,      // a symbol's first beat leaves
    output wire [  5:0] start_seq,
    output wire         bf_tvalid,
    input  wire         bf_tready,
    output wire [127:0] bf_tdata,
    output wire         bf_first,
    output wire         bf_tlast,
    output wire [  5:0] bf_stream,
    output wire [  1:0] bf_mu,
    output wire [  7:0] bf_frame,
    output wire [  3:0] bf_subframe,
    output wire [  3:0] bf_slot,
    output wire [  3:0] bf_symbol,
    output wire [  8:0] bf_prb,
    output wire [ 14:0] bf_beam,
    output reg          out_late,
    output reg          out_missed,
    output wire         dec_drop_valid,
    output wire [  5:0] dec_drop_seq,
    output wire [ 63:0] dec_drop_set,     // the same drop, one-hot by walk tag
    output wire         dec_drop_park,    // the dropped symbol is parked, so its context stays
    input  wire         walk_tag_valid,
    input  wire [  5:0] walk_tag
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LANES
  // Consecutive symbols are in different lanes. A symbol dropped at the port has
  // beats in its lane, so its lane removes them. One dropped before its first beat
  // has none.
  wire [REL_LANES-1:0] lane_head_valid;
  wire [REL_BEAT_W-1:0] lane_head[0:REL_LANES-1];
  wire [REL_LANES-1:0] lane_pop;
  wire [REL_LANES-1:0] lane_jump;
  wire [REL_LANES-1:0] lane_drop_start;
  wire [REL_SEQ_W-1:0] lane_drop_seq[0:REL_LANES-1];
  wire [REL_LANES-1:0] lane_drop_busy;
  wire port_drop;
  wire port_park;
  wire [REL_SEQ_W-1:0] port_drop_seq;
  wire out_valid;
  wire out_pop;
  reg [REL_BEAT_W-1:0] out_data;
  reg [REL_LANES-1:0] head_lane_q;  // one-hot, lane of a valid head entry
  reg data_lane_q;  // lane of the last valid head entry
  wire jump_is_head;  // the port drops the head entry, else the second
  wire [REL_SEQ_W-1:0] ent0_seq;
  wire [REL_SEQ_W-1:0] ent1_seq;
  wire remove0;
  wire remove1;
  wire ent0_dropped;
  wire drop0;  // the head entry leaves without its beats
  wire drop1;

  // One drop a cycle reaches the masks, the port's first, then lane 0's.
  assign lane_drop_busy[0] = port_drop;
  assign lane_drop_busy[1] = port_drop || lane_drop_start[0];
  wire drop_start = lane_drop_start[0] || lane_drop_start[1];
  wire [REL_SEQ_W-1:0] seg_seq = lane_drop_start[0] ? lane_drop_seq[0] : lane_drop_seq[1];
  assign dec_drop_valid = drop_start || port_drop;
  assign dec_drop_seq   = port_drop ? port_drop_seq : seg_seq;
  assign dec_drop_park  = port_drop && port_park;

  genvar g;
  generate
    for (g = 0; g < REL_LANES; g = g + 1) begin : g_lane
      assign lane_pop[g] = out_pop && head_lane_q[g];
      assign lane_jump[g] = port_drop && (port_drop_seq[0] == g);

      // A whole net on the port keeps the equivalence reference free of part joins.
      wire [REL_BEAT_W-1:0] head_beat;
      assign lane_head[g] = head_beat;

      cqf_rel_unpack u_unpack (
          .clk           (clk),
          .rst_n         (rst_n),
          .dec_now       (dec_now),
          .blk_push      (blk_push && (blk_seq[0] == g)),
          .blk_data      (blk_data),
          .blk_seq       (blk_seq),
          .blk_release   (blk_release[2*g+:2]),
          .seg_valid     (seg_valid[g]),
          .seg_ready     (seg_ready[g]),
          .seg_data      (seg_data[g*REL_SEG_W+:REL_SEG_W]),
          .walk_tag_valid(walk_tag_valid),
          .walk_tag      (walk_tag),
          .drop_valid    (dec_drop_valid),
          .drop_seq      (dec_drop_seq),
          .drop_set      (dec_drop_set),
          .drop_busy     (lane_drop_busy[g]),
          .seg_drop_start(lane_drop_start[g]),
          .seg_drop_seq  (lane_drop_seq[g]),
          .lane_pop      (lane_pop[g]),
          .lane_jump     (lane_jump[g]),
          .jump_is_head  (jump_is_head),
          .jump_head_seq (ent0_seq),
          .jump_next_seq (ent1_seq),
          .head_valid    (lane_head_valid[g]),
          .head_beat     (head_beat)
      );
    end
  endgenerate

  // HEAD SELECT
  // The handshake reaches the lane pointers through the valid and the beat
  // flags, so those are picked by a one-hot of their own. The beat itself is
  // picked by another register to keep the wide select off that path.
  assign out_valid = |(head_lane_q & lane_head_valid);

  always @(*) begin
    out_data = lane_head[data_lane_q];
    out_data[REL_BEAT_FIRST] = (head_lane_q[0] && lane_head[0][REL_BEAT_FIRST])
        || (head_lane_q[1] && lane_head[1][REL_BEAT_FIRST]);
    out_data[REL_BEAT_LAST] = (head_lane_q[0] && lane_head[0][REL_BEAT_LAST])
        || (head_lane_q[1] && lane_head[1][REL_BEAT_LAST]);
  end

  // STEP WINDOW
  // After a step, every symbol still waiting whose release cycle lies after the last
  // cycle of the old timeline and before the restart point is dropped as missed.
  // The restart point is taken in the same cycle as the scheduler's, when the timeline
  // becomes valid again, so a symbol due after the old timeline is held until the
  // window flags are registered. A step back of 2^29 cycles or more drops the data of
  // a symbol sealed before it, so its window ends a start gap after the old timeline
  // instead, and what it drops is not counted.
  reg step_valid_q;  // time_valid a cycle ago
  reg step_seen_q;  // a step since the timeline fell
  reg step_wait_q;  // a step whose window is not yet known
  reg step_settle_q;
  reg step_armed_q;
  reg step_quiet_q;  // the window drops the data of a step back of 2^29 cycles or more
  reg [31:0] step_open_q;  // restart point, from which the window closes
  reg [31:0] step_last_q;  // local time of the last valid cycle
  reg [31:0] step_low_q;  // released up to here on the old timeline
  reg [31:0] step_cut_q;  // first release cycle of the restart
  wire step_fall = step_valid_q && !time_valid;
  wire step_rise = time_valid && !step_valid_q;
  wire step_arm = step_rise && (step_seen_q || time_step_stb);
  wire [31:0] step_age = dec_now - step_open_q;
  // Release cycles are compared modulo 2^32, so the window is closed once every symbol
  // in it is past its own window anyway.
  wire step_expired = $signed(step_age) >= $signed(REL_STEP_OPEN_CYC);
  wire step_holding = step_wait_q || step_settle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q  <= 1'b0;
      step_seen_q   <= 1'b0;
      step_wait_q   <= 1'b0;
      step_settle_q <= 1'b0;
      step_armed_q  <= 1'b0;
      step_quiet_q  <= 1'b0;
    end else begin
      step_valid_q  <= time_valid;
      step_settle_q <= step_arm;
      if (step_rise) begin
        step_seen_q <= 1'b0;
        step_wait_q <= 1'b0;
      end else if (time_step_stb) begin
        step_seen_q <= 1'b1;
        step_wait_q <= 1'b1;
      end else if (step_fall) begin
        step_seen_q <= 1'b0;
      end
      if (step_arm) begin
        step_armed_q <= 1'b1;
        step_quiet_q <= step_drop;
      end else if (step_fall || step_expired) begin
        step_armed_q <= 1'b0;
        step_quiet_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (time_valid) begin
      step_last_q <= dec_now;
    end
    if (step_fall) begin
      step_low_q <= step_last_q;
    end
    if (step_arm) begin
      step_open_q <= dec_now + REL_START_GAP_CYC;
      step_cut_q  <= step_drop ? step_low_q + REL_START_GAP_CYC : dec_now + REL_START_GAP_CYC;
    end
  end

  assign park_drop_arm = step_arm && step_drop;
  assign park_drop     = step_quiet_q;

  // Each compare is one split subtract, with the equality beside it.
  function after;  // signed(a - b) > 0
    input [31:0] a;
    input [31:0] b;
    begin
      after = !rel_diff_neg(a, b) && (a != b);
    end
  endfunction

  // The carry of an increment runs through the trailing ones, so b == a + 1 is
  // checked bit by bit without an adder.
  function is_next;
    input [31:0] a;
    input [31:0] b;
    reg [31:0] flip;
    integer k;
    begin
      flip[0] = 1'b1;
      for (k = 1; k < 32; k = k + 1) begin
        flip[k] = flip[k-1] && a[k-1];
      end
      is_next = ((a ^ b) == flip);
    end
  endfunction

  function step_held;  // may be in a window not yet known
    input holding;
    input [31:0] low;
    input [31:0] release_cycle;
    begin
      step_held = holding && after(release_cycle, low);
    end
  endfunction

  function step_passed;  // passed over by the restart after a step
    input armed;
    input [31:0] low;
    input [31:0] cut;
    input [31:0] release_cycle;
    begin
      step_passed = armed && after(release_cycle, low) && rel_diff_neg(release_cycle, cut);
    end
  endfunction

  // SYMBOLS AT THE OUTPUT
  // Release flags are computed a cycle ahead from the next head entry, so the next
  // symbol can start in the cycle after the last beat of the one before.
  reg [REL_SYM_W-1:0] ent_q[0:1];
  reg [1:0] ent_valid_q;
  reg [REL_NUM_SEQ-1:0] dropped_q;  // by walk tag
  reg [1:0] ent_dropped_q;  // dropped_q at the tag of each entry
  reg [3:0] flags_first_q;  // {far, open, exact, too late} of each place
  reg [3:0] flags_second_q;
  reg [3:0] flags_incoming_q;
  reg [1:0] flags_pick_q;
  reg void_first_q;  // void flags of the places, picked as the release flags are
  reg void_incoming_q;
  reg void_second_q;
  wire head_open;
  wire head_exact;
  wire head_too_late;
  wire head_far;
  reg late1_q;  // the second entry can no longer start within its window, or a step passed it over
  reg started_q;
  wire head_void;
  reg void_behind_q;  // the second entry is dropped for a disable
  reg park_behind_q;  // the second entry is far ahead of its release
  reg [10:0] left_q;  // beats of the started symbol not yet taken

  assign ent0_seq = ent_q[0][REL_SYM_SEQ_LO+:REL_SEQ_W];
  assign ent1_seq = ent_q[1][REL_SYM_SEQ_LO+:REL_SEQ_W];
  wire [8:0] ent0_nprb = ent_q[0][REL_SYM_NPRB_LO+:9];
  wire [10:0] ent0_beats = {2'd0, ent0_nprb} + {1'b0, ent0_nprb, 1'b0};
  wire head_first = out_valid && out_data[REL_BEAT_FIRST];
  wire head_last = out_data[REL_BEAT_LAST];
  assign ent0_dropped = ent_valid_q[0] && ent_dropped_q[0];
  wire ent1_dropped = ent_valid_q[1] && ent_dropped_q[1];
  wire waiting = ent_valid_q[0] && !ent0_dropped && head_first && !started_q;
  wire first_ok = waiting && time_valid && head_open && !head_too_late && !head_void;
  wire missed_now = waiting && (head_too_late || head_void);
  // A symbol held far ahead of its release cycle, which only a backward step leaves in
  // the entries, is parked. It leaves like a dropped one, so it holds up no other, and its
  // ticket and context stay until the symbol is loaded again.
  wire park_now = waiting && time_valid && head_far && !head_too_late && !head_void;
  wire leave_now = missed_now || park_now;
  // The entry behind one still on the port is missed once its window has passed.
  wire behind_leaves = late1_q || void_behind_q || (park_behind_q && time_valid);
  wire missed_next = ent_valid_q[1] && !ent1_dropped && behind_leaves && !leave_now;
  wire park_next = missed_next && !late1_q && !void_behind_q;
  assign bf_tvalid = (started_q && out_valid) || first_ok;
  assign out_pop   = bf_tvalid && bf_tready;
  wire cur_done = out_pop && head_last;
  assign port_drop = leave_now || missed_next;
  assign port_park = park_now || park_next;
  assign port_drop_seq = leave_now ? ent0_seq : ent1_seq;

  // The masks take the drop as a one-hot of the tag, formed from each source's own
  // decode and gated by its late decision, so no select of tags sits ahead of the
  // decode.
  wire [REL_NUM_SEQ-1:0] ent0_hot = {{(REL_NUM_SEQ - 1) {1'b0}}, 1'b1} << ent0_seq;
  wire [REL_NUM_SEQ-1:0] ent1_hot = {{(REL_NUM_SEQ - 1) {1'b0}}, 1'b1} << ent1_seq;
  wire [REL_NUM_SEQ-1:0] lane0_hot = {{(REL_NUM_SEQ - 1) {1'b0}}, 1'b1} << lane_drop_seq[0];
  wire [REL_NUM_SEQ-1:0] lane1_hot = {{(REL_NUM_SEQ - 1) {1'b0}}, 1'b1} << lane_drop_seq[1];
  assign dec_drop_set = ({REL_NUM_SEQ{leave_now}} & ent0_hot)
      | ({REL_NUM_SEQ{missed_next}} & ent1_hot)
      | ({REL_NUM_SEQ{lane_drop_start[0]}} & lane0_hot)
      | ({REL_NUM_SEQ{lane_drop_start[1]}} & lane1_hot);

  // A dropped entry leaves in the cycle its drop is known, and its lane skips its
  // beats at once. When the head ends as the entry behind it is dropped, the
  // incoming record becomes the head, so it can start in the next cycle.
  assign drop0 = ent0_dropped || leave_now;
  assign drop1 = ent1_dropped || missed_next;
  assign remove0 = cur_done || drop0;
  assign remove1 = drop1;
  wire keep0 = ent_valid_q[0] && !remove0;
  wire keep1 = ent_valid_q[1] && !remove1;
  wire [1:0] ent_left = keep0 ? {keep1, 1'b1} : {1'b0, keep1};
  assign sym_ready = !ent_left[1];
  wire sym_take = sym_valid && sym_ready;
  reg [REL_SYM_W-1:0] ent_next[0:1];
  reg [1:0] ent_valid_next;

  always @(*) begin
    ent_next[0] = keep0 ? ent_q[0] : ent_q[1];
    ent_next[1] = ent_q[1];
    ent_valid_next = ent_left;
    if (sym_take) begin
      if (!ent_left[0]) begin
        ent_next[0]       = sym_data;
        ent_valid_next[0] = 1'b1;
      end else begin
        ent_next[1]       = sym_data;
        ent_valid_next[1] = 1'b1;
      end
    end
  end

  // TICKETS
  // A ticket is given back once, when its symbol starts or leaves unsent, and a parked
  // symbol keeps it. A started head keeps its record but no longer owns the ticket.
  wire [REL_TICKET_W-1:0] ent0_ticket = ent_q[0][REL_SYM_TICKET_LO+:REL_TICKET_W];
  wire [REL_TICKET_W-1:0] ent1_ticket = ent_q[1][REL_SYM_TICKET_LO+:REL_TICKET_W];
  wire [REL_TICKET_W-1:0] incoming_ticket = sym_data[REL_SYM_TICKET_LO+:REL_TICKET_W];
  assign head_end          = !started_q && (first_ok || drop0);
  assign head_park         = park_now;
  assign head_end_ticket   = ent0_ticket;
  assign second_end        = drop1;
  assign second_park       = park_next;
  assign second_end_ticket = ent1_ticket;
  assign start_valid       = first_ok;
  assign start_seq         = ent0_seq;

  // HEAD RELEASE FLAGS
  // The flags are registered for every entry that can become the head, and the
  // pick is registered beside them, because the pick waits for the port handshake
  // and must not sit ahead of the time compare.
  function [2:0] head_flags;  // {open, exact, too late}
    input [31:0] now;
    input [31:0] release_cycle;
    input [1:0] mu;
    reg [31:0] window;
    begin
      window = rel_window(mu);
      head_flags = {
        !rel_sum3_neg(now, ~release_cycle, 32'd1, 1'b0, 1'b1),
        is_next(now, release_cycle),
        !rel_sum3_neg(now, ~release_cycle, ~window, 1'b1, 1'b1)
      };
    end
  endfunction

  wire [31:0] first_release = ent_q[0][REL_JOB_REL_LO+:32];
  wire [31:0] second_release = ent_q[1][REL_JOB_REL_LO+:32];
  wire [31:0] incoming_release = sym_data[REL_JOB_REL_LO+:32];
  wire step_first = step_passed(step_armed_q, step_low_q, step_cut_q, first_release);
  wire step_second = step_passed(step_armed_q, step_low_q, step_cut_q, second_release);
  wire step_incoming = step_passed(step_armed_q, step_low_q, step_cut_q, incoming_release);
  wire port_quiet = port_park || (leave_now ? (head_void || (step_quiet_q && step_first))
      : (void_behind_q || (step_quiet_q && step_second)));
  wire held_first = step_held(step_holding, step_low_q, first_release);
  wire held_second = step_held(step_holding, step_low_q, second_release);
  wire held_incoming = step_held(step_holding, step_low_q, incoming_release);
  // The far flags are used a cycle after their compare, so a symbol is parked while its
  // release is at least 513 cycles ahead, which no release loaded on time ever is.
  localparam [31:0] ParkAhead = ~(CQF_LEAD_CYC + 32'd2);
  wire far_first = !rel_sum3_neg(first_release, ~dec_now, ParkAhead, 1'b1, 1'b1);
  wire far_second = !rel_sum3_neg(second_release, ~dec_now, ParkAhead, 1'b1, 1'b1);
  wire far_incoming = !rel_sum3_neg(incoming_release, ~dec_now, ParkAhead, 1'b1, 1'b1);
  wire [2:0] time_first = head_flags(dec_now, first_release, ent_q[0][REL_JOB_STREAM_LO+:2]);
  wire [2:0] time_second = head_flags(dec_now, second_release, ent_q[1][REL_JOB_STREAM_LO+:2]);
  wire [2:0] time_incoming = head_flags(dec_now, incoming_release, sym_data[REL_JOB_STREAM_LO+:2]);
  wire [3:0] flags_first = {
    far_first && !step_holding,
    time_first[2] && !held_first,
    time_first[1],
    time_first[0] || step_first
  };
  wire [3:0] flags_second = {
    far_second && !step_holding,
    time_second[2] && !held_second,
    time_second[1],
    time_second[0] || step_second
  };
  wire [3:0] flags_incoming = {
    far_incoming && !step_holding,
    time_incoming[2] && !held_incoming,
    time_incoming[1],
    time_incoming[0] || step_incoming
  };
  localparam [1:0] PickFirst = 2'd0;
  localparam [1:0] PickSecond = 2'd1;
  localparam [1:0] PickIncoming = 2'd2;

  wire [1:0] flags_pick = keep0 ? PickFirst : keep1 ? PickSecond : PickIncoming;

  // DROPPED ENTRIES
  // The dropped bit of each place that can fill an entry is formed from the tag
  // vector and its update, and the entries pick theirs as the flags are picked. This
  // keeps the tag lookup off the port's drop decision.
  wire [REL_SEQ_W-1:0] incoming_seq = sym_data[REL_SYM_SEQ_LO+:REL_SEQ_W];

  function dropped_next;
    input [REL_NUM_SEQ-1:0] dropped;
    input clear0;
    input [REL_SEQ_W-1:0] clear0_seq;
    input clear1;
    input [REL_SEQ_W-1:0] clear1_seq;
    input set;
    input [REL_SEQ_W-1:0] set_seq;
    input [REL_SEQ_W-1:0] seq;
    begin
      dropped_next = (dropped[seq] && !(clear0 && (clear0_seq == seq))
          && !(clear1 && (clear1_seq == seq))) || (set && (set_seq == seq));
    end
  endfunction

  wire dropped_first = dropped_next(
      dropped_q, ent0_dropped, ent0_seq, ent1_dropped, ent1_seq, drop_start, seg_seq, ent0_seq
  );
  wire dropped_second = dropped_next(
      dropped_q, ent0_dropped, ent0_seq, ent1_dropped, ent1_seq, drop_start, seg_seq, ent1_seq
  );
  wire dropped_incoming = dropped_next(
      dropped_q, ent0_dropped, ent0_seq, ent1_dropped, ent1_seq, drop_start, seg_seq, incoming_seq
  );
  wire [1:0] ent_dropped_next = {
    (keep0 && keep1) ? dropped_second : dropped_incoming,
    keep0 ? dropped_first : keep1 ? dropped_second : dropped_incoming
  };
  wire [3:0] head_state = (flags_pick_q == PickFirst) ? flags_first_q
                        : (flags_pick_q == PickIncoming) ? flags_incoming_q : flags_second_q;

  assign head_void     = (flags_pick_q == PickFirst) ? void_first_q
                       : (flags_pick_q == PickIncoming) ? void_incoming_q : void_second_q;

  assign head_far      = head_state[3];
  assign head_open     = head_state[2];
  assign head_exact    = head_state[1];
  assign head_too_late = head_state[0];

  // The second entry cannot start before the beats left of the first have gone, nor
  // within the next two cycles. The flag is used a cycle later, so it is kept only
  // while both entries stay in place.
  wire [10:0] beats_ahead = (started_q && (left_q > 11'd2)) ? left_q : 11'd2;
  // now - release + beats_ahead - window - 1, summed by two carry-save levels and one split add
  wire [31:0] second_len = rel_window(ent_q[1][REL_JOB_STREAM_LO+:2]);
  wire [31:0] second_release_inv = ~second_release;
  wire [31:0] second_len_inv = ~second_len;
  wire [31:0] second_part_sum = dec_now ^ second_release_inv ^ second_len_inv;
  wire [31:0] second_part_carry = {
    (dec_now[30:0] & second_release_inv[30:0]) | (dec_now[30:0] & second_len_inv[30:0])
        | (second_release_inv[30:0] & second_len_inv[30:0]),
    1'b1
  };
  wire second_late = !rel_sum3_neg(
      second_part_sum, second_part_carry, {21'd0, beats_ahead}, 1'b0, 1'b0
  );
  wire second_missed = second_late || step_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q   <= 2'b00;
      dropped_q     <= {REL_NUM_SEQ{1'b0}};
      ent_dropped_q <= 2'b00;

      flags_first_q    <= 4'd0;
      flags_second_q   <= 4'd0;
      flags_incoming_q <= 4'd0;
      flags_pick_q     <= PickFirst;
      void_first_q     <= 1'b0;
      void_second_q    <= 1'b0;
      void_incoming_q  <= 1'b0;
      void_behind_q    <= 1'b0;
      park_behind_q    <= 1'b0;

      late1_q     <= 1'b0;
      started_q   <= 1'b0;
      left_q      <= 11'd0;
      out_late    <= 1'b0;
      out_missed  <= 1'b0;
    end else begin
      ent_valid_q   <= ent_valid_next;
      ent_dropped_q <= ent_dropped_next;
      if (ent0_dropped) begin
        dropped_q[ent0_seq] <= 1'b0;
      end
      if (ent1_dropped) begin
        dropped_q[ent1_seq] <= 1'b0;
      end
      if (drop_start) begin
        dropped_q[seg_seq] <= 1'b1;
      end
      flags_first_q    <= flags_first;
      flags_second_q   <= flags_second;
      flags_incoming_q <= flags_incoming;
      flags_pick_q     <= flags_pick;
      void_first_q     <= ticket_void[ent0_ticket];
      void_second_q    <= ticket_void[ent1_ticket];
      void_incoming_q  <= ticket_void[incoming_ticket];
      void_behind_q    <= ent_valid_q[1] && !remove0 && !remove1 && ticket_void[ent1_ticket];
      park_behind_q    <= ent_valid_q[1] && !remove0 && !remove1 && far_second && !step_holding;

      late1_q          <= ent_valid_q[1] && !remove0 && !remove1 && second_missed;
      if (cur_done) begin
        started_q <= 1'b0;
      end else if (first_ok) begin
        started_q <= 1'b1;
      end
      if (first_ok) begin
        left_q <= ent0_beats - {10'd0, out_pop};
      end else if (out_pop) begin
        left_q <= left_q - 11'd1;
      end
      out_late   <= first_ok && !head_exact;
      out_missed <= (port_drop && !port_quiet) || drop_start;
    end
  end

  always @(posedge clk) begin
    ent_q[0] <= ent_next[0];
    ent_q[1] <= ent_next[1];
  end

  // HEAD LANE
  wire next_lane = ent_next[0][REL_SYM_SEQ_LO];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_lane_q <= {REL_LANES{1'b0}};
      data_lane_q <= 1'b0;
    end else begin
      head_lane_q <= {ent_valid_next[0] && next_lane, ent_valid_next[0] && !next_lane};
      if (ent_valid_next[0]) begin
        data_lane_q <= next_lane;
      end
    end
  end

  assign jump_is_head = leave_now;

  // BEAMFORMER PORT
  // The record also carries fields that only the scheduler and the loader use.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REL_SYM_W-1:0] cur = ent_q[0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign bf_tdata    = out_data[REL_BEAT_DATA_W-1:0];
  // The output queue's entries are not reset, so its flags are gated to
  // leave reset with known values.
  assign bf_first    = bf_tvalid && out_data[REL_BEAT_FIRST];
  assign bf_tlast    = bf_tvalid && head_last;
  assign bf_prb      = out_data[REL_BEAT_PRB_LO+:9];
  assign bf_beam     = out_data[REL_BEAT_BEAM_LO+:15];
  assign bf_stream   = cur[REL_JOB_STREAM_LO+:6];
  assign bf_mu       = cur[REL_JOB_STREAM_LO+:2];
  assign bf_frame    = cur[REL_JOB_FRAME_LO+:8];
  assign bf_subframe = cur[REL_JOB_SUBF_LO+:4];
  assign bf_slot     = cur[REL_JOB_SLOT_LO+:4];
  assign bf_symbol   = cur[REL_JOB_SYMBOL_LO+:4];

endmodule
