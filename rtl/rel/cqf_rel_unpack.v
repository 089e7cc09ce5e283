// One release lane: unpacks fragment bytes into four REs per beat and queues the beats for the port.
module cqf_rel_unpack (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] dec_now,
    input  wire         blk_push,
    input  wire [511:0] blk_data,
    input  wire [  5:0] blk_seq,
    output wire [  1:0] blk_release,
    input  wire         seg_valid,
    output wire         seg_ready,
    input  wire [ 92:0] seg_data,
    input  wire         walk_tag_valid,
    input  wire [  5:0] walk_tag,
    input  wire         drop_valid,      // every drop of the unit
    input  wire [  5:0] drop_seq,
    input  wire [ 63:0] drop_set,        // the same drop, one-hot by walk tag
    input  wire         drop_busy,       // another drop takes the bus this cycle
    output wire         seg_drop_start,  // a symbol dropped before its first beat
    output wire [  5:0] seg_drop_seq,
    input  wire         lane_pop,        // the port took the head beat
    input  wire         lane_jump,       // drop the oldest symbol of the lane
    input  wire         jump_is_head,    // the jump is of the decoder's head entry
    input  wire [  5:0] jump_head_seq,   // tag of the head entry
    input  wire [  5:0] jump_next_seq,   // tag of the entry behind it
    output wire         head_valid,
    output wire [159:0] head_beat
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_BYTES = CQF_BLOCK_BYTES;
  localparam integer MANT_N = 2 * CQF_RE_PER_BEAT;

  // BLOCK WINDOW
  // Words are written in place and read at the read pointer, so a pop moves
  // only the pointers and the count.
  localparam integer BLK_PTR_W = 2;

  reg [CQF_BLOCK_W-1:0] blk_word_q                                  [0:REL_BLKQ_DEPTH-1];
  reg [  REL_SEQ_W-1:0] blk_word_seq_q                              [0:REL_BLKQ_DEPTH-1];
  reg [  BLK_PTR_W-1:0] blk_wr_q;
  reg [  BLK_PTR_W-1:0] blk_rd_q;
  reg [  BLK_PTR_W-1:0] blk_rd_next_q;  // the read pointer plus one
  reg [            2:0] blkq_count_q;
  reg [            1:0] blk_pop;

  // The pop comes late, so each outcome of the count is formed first.
  wire [            2:0] count_pushed = blkq_count_q + {2'd0, blk_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blkq_count_q  <= 3'd0;
      blk_wr_q      <= {BLK_PTR_W{1'b0}};
      blk_rd_q      <= {BLK_PTR_W{1'b0}};
      blk_rd_next_q <= {{(BLK_PTR_W - 1) {1'b0}}, 1'b1};
    end else begin
      blk_wr_q <= blk_wr_q + {{(BLK_PTR_W - 1) {1'b0}}, blk_push};
      case (blk_pop)
        2'd0: begin
          blkq_count_q <= count_pushed;
        end
        2'd1: begin
          blkq_count_q  <= count_pushed - 3'd1;
          blk_rd_q      <= blk_rd_next_q;
          blk_rd_next_q <= blk_rd_next_q + 2'd1;
        end
        default: begin
          blkq_count_q  <= count_pushed - 3'd2;
          blk_rd_q      <= blk_rd_q + 2'd2;
          blk_rd_next_q <= blk_rd_next_q + 2'd2;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (blk_push) begin
      blk_word_q[blk_wr_q]     <= blk_data;
      blk_word_seq_q[blk_wr_q] <= blk_seq;
    end
  end

  assign blk_release = blk_pop;

  // SEGMENT WALK
  wire seg_zero = seg_data[REL_SEG_ZERO];
  wire [8:0] seg_prb = seg_data[REL_SEG_PRB_LO+:9];
  wire [8:0] seg_count = seg_data[REL_SEG_COUNT_LO+:9];
  wire [7:0] seg_comp = seg_data[REL_SEG_COMP_LO+:8];
  wire [11:0] seg_remask = seg_data[REL_SEG_REMASK_LO+:12];
  wire [14:0] seg_beam = seg_data[REL_SEG_BEAM_LO+:15];
  wire seg_last = seg_data[REL_SEG_LAST];
  wire [REL_SEQ_W-1:0] seg_seq = seg_data[REL_SEG_SEQ_LO+:REL_SEQ_W];
  wire [31:0] seg_late_at = seg_data[REL_SEG_LATE_LO+:32];

  reg [8:0] prb_idx_q;
  reg [1:0] beat_q;
  reg [5:0] off_q;
  reg [3:0] exp_q;
  reg s1_valid_q;
  reg s2_valid_q;
  reg seg_seen_q;  // the head was also in place the cycle before
  reg seg_late_q;
  reg seg_open_q;  // the head segment starts at PRB 0
  reg seg_masked_q;  // drop mask bit of the head segment's tag
  reg [REL_SEQ_W-1:0] last_seq_q;  // tag of the last head segment
  reg last_masked_q;  // drop mask bit of that tag
  reg [REL_NUM_SEQ-1:0] drop_mask_q;  // symbols being dropped, by walk tag
  wire [REL_NUM_SEQ-1:0] walk_clear = {{(REL_NUM_SEQ - 1) {1'b0}}, walk_tag_valid} << walk_tag;

  // A symbol whose first beat could reach the port only after its window has passed
  // is dropped before it is written, with its blocks, so it never holds up the next.
  // The late flag, the PRB compare and the mask bit of the head segment are
  // registered off the segment queue, so a symbol starts only once its head segment
  // has been in place for a cycle.
  wire seg_sym_start = (seg_prb == 9'd0) && (prb_idx_q == 9'd0) && (beat_q == 2'd0);
  wire seg_settled = seg_seen_q;
  wire drop_ready = seg_valid && seg_settled && seg_open_q && (prb_idx_q == 9'd0) && (beat_q == 2'd0)
                  && seg_late_q && !seg_masked_q;
  wire drop_start = drop_ready && !drop_busy;
  wire seg_dropped = drop_mask_q[seg_seq];
  wire head_blk_dropped = (blkq_count_q != 3'd0) && drop_mask_q[blk_word_seq_q[blk_rd_q]];
  assign seg_drop_start = drop_start;
  assign seg_drop_seq   = seg_seq;

  wire seg_bfp = (seg_comp[3:0] == CQF_COMP_METH_BFP);
  wire [4:0] seg_width = (seg_comp[7:4] == REL_UNCOMP_W) ? 5'd16 : {1'b0, seg_comp[7:4]};
  wire beat_has_exp = seg_bfp && (beat_q == 2'd0);
  wire [5:0] need = off_q + {1'b0, seg_width} + {5'd0, beat_has_exp};  // modulo the word

  // The beat's width is compared with the room left in the head word, for both
  // values of the exponent byte, so no add sits between the segment and the pop.
  wire [6:0] room = WORD_BYTES[6:0] - {1'b0, off_q};
  wire [6:0] room_less = room - 7'd1;
  wire width_below = ({2'd0, seg_width} < room);
  wire width_within = ({2'd0, seg_width} <= room);
  wire width_below_less = ({2'd0, seg_width} < room_less);
  wire need_fits = beat_has_exp ? width_below : width_within;  // need <= WORD_BYTES
  wire need_fills = beat_has_exp ? !width_below_less : !width_below;  // need >= WORD_BYTES
  wire        bytes_ready = seg_zero
                         || ((blkq_count_q != 3'd0) && need_fits)
                         || (blkq_count_q >= 3'd2);
  wire [REL_OUT_ADDR_W:0] out_count;
  wire out_room = ({1'b0, out_count} + {{REL_OUT_ADDR_W{1'b0}}, s1_valid_q}
                + {{REL_OUT_ADDR_W{1'b0}}, s2_valid_q}) < REL_OUT_DEPTH[REL_OUT_ADDR_W+1:0];
  // A head that is not settled and does not start a symbol continues the symbol of
  // the head before it, so the fire takes the mask bit of that head and not the
  // lookup behind the queue's read select.
  wire head_masked = seg_settled ? seg_masked_q : last_masked_q;
  wire seg_go = seg_valid && (seg_settled || !seg_sym_start) && !drop_start && !head_masked;
  wire fire = seg_go && !head_blk_dropped && bytes_ready && out_room;
  wire [8:0] prb_idx_next = prb_idx_q + 9'd1;
  wire seg_end = (prb_idx_next == seg_count) && (beat_q == 2'd2);
  wire seg_skip = seg_valid && (drop_start || seg_dropped);
  assign seg_ready = (fire && seg_end) || seg_skip;

  // The window holds the head word and the next, byte 0 of the head at the top.
  wire [2*CQF_BLOCK_W-1:0] window = {blk_word_q[blk_rd_q], blk_word_q[blk_rd_next_q]};
  wire [8*REL_BEAT_BYTES_MAX-1:0] window_bytes =
      window[(2*CQF_BLOCK_W-1)-{23'd0, off_q, 3'd0}-:8*REL_BEAT_BYTES_MAX];

  always @(*) begin
    blk_pop = 2'd0;
    if (head_blk_dropped) begin
      blk_pop = 2'd1;
    end else if (fire && !seg_zero) begin
      if (seg_end) begin
        blk_pop = need_fits ? 2'd1 : 2'd2;
      end else if (need_fills) begin
        blk_pop = 2'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_idx_q    <= 9'd0;
      beat_q       <= 2'd0;
      off_q        <= 6'd0;
      exp_q        <= 4'd0;
      seg_seen_q   <= 1'b0;
      seg_late_q   <= 1'b0;
      seg_open_q   <= 1'b0;
      seg_masked_q <= 1'b0;
      last_seq_q   <= {REL_SEQ_W{1'b0}};
      last_masked_q <= 1'b0;
      drop_mask_q  <= {REL_NUM_SEQ{1'b0}};
    end else begin
      seg_seen_q <= seg_valid && !seg_ready;
      seg_late_q <= !rel_diff_neg(dec_now, seg_late_at);
      seg_open_q <= (seg_prb == 9'd0);
      seg_masked_q <= rel_mask_next(
          drop_mask_q, walk_tag_valid, walk_tag, drop_valid, drop_seq, seg_seq
      );
      last_masked_q <= rel_mask_next(
          drop_mask_q, walk_tag_valid, walk_tag, drop_valid, drop_seq, seg_valid ? seg_seq : last_seq_q
      );
      if (seg_valid) begin
        last_seq_q <= seg_seq;
      end
      // A tag is reused only after its old blocks have gone, so a new walk clears it.
      drop_mask_q <= (drop_mask_q & ~walk_clear) | drop_set;
      if (seg_skip) begin
        prb_idx_q <= 9'd0;
        beat_q    <= 2'd0;
        off_q     <= 6'd0;
      end else if (fire) begin
        if (beat_q == 2'd2) begin
          beat_q    <= 2'd0;
          prb_idx_q <= seg_end ? 9'd0 : prb_idx_next;
        end else begin
          beat_q <= beat_q + 2'd1;
        end
        if (!seg_zero) begin
          off_q <= seg_end ? 6'd0 : need;
        end
        if (beat_has_exp && !seg_zero) begin
          exp_q <= window_bytes[8*REL_BEAT_BYTES_MAX-8+:4];
        end
      end
    end
  end

  // STAGE 1, BYTES
  reg  [REL_BEAT_DATA_W-1:0] s1_mant_q;
  reg  [                3:0] s1_exp_q;
  reg  [                4:0] s1_width_q;
  reg                        s1_zero_q;
  reg  [                3:0] s1_mask_q;
  reg  [                8:0] s1_prb_q;
  reg  [               14:0] s1_beam_q;
  reg                        s1_first_q;
  reg                        s1_last_q;
  reg  [      REL_SEQ_W-1:0] s1_seq_q;

  wire [                8:0] beat_prb = seg_prb + prb_idx_q;
  reg  [                3:0] beat_mask;
  always @(*) begin
    case (beat_q)
      2'd0: beat_mask = {seg_remask[8], seg_remask[9], seg_remask[10], seg_remask[11]};
      2'd1: beat_mask = {seg_remask[4], seg_remask[5], seg_remask[6], seg_remask[7]};
      default: beat_mask = {seg_remask[0], seg_remask[1], seg_remask[2], seg_remask[3]};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= fire;
    end
  end

  // The stage loads in every cycle. The next stage takes it only in the cycle
  // after a fire, and an enable would carry the whole fire decision to every bit.
  always @(posedge clk) begin
    s1_mant_q  <= beat_has_exp ? window_bytes[8*REL_BEAT_BYTES_MAX-9-:REL_BEAT_DATA_W]
                               : window_bytes[8*REL_BEAT_BYTES_MAX-1-:REL_BEAT_DATA_W];
    s1_exp_q <= !seg_bfp ? 4'd0 : beat_has_exp ? window_bytes[8*REL_BEAT_BYTES_MAX-8+:4] : exp_q;
    s1_width_q <= seg_width;
    s1_zero_q <= seg_zero;
    s1_mask_q <= seg_zero ? 4'd0 : beat_mask;
    s1_prb_q <= beat_prb;
    s1_beam_q <= seg_zero ? 15'd0 : seg_beam;
    s1_first_q <= (beat_prb == 9'd0) && (beat_q == 2'd0);
    s1_last_q <= seg_last && seg_end;
    s1_seq_q <= seg_seq;
  end

  // STAGE 2, MANTISSAS
  // Mantissa m of a beat sits m * w bits below the top, sign-extended from w bits.
  function automatic [15:0] mantissa;
    input [REL_BEAT_DATA_W-1:0] bytes;
    input [4:0] width;
    input integer m;
    begin
      case (width)
        5'd8: mantissa = {{8{bytes[127-m*8]}}, bytes[127-m*8-:8]};
        5'd9: mantissa = {{7{bytes[127-m*9]}}, bytes[127-m*9-:9]};
        5'd10: mantissa = {{6{bytes[127-m*10]}}, bytes[127-m*10-:10]};
        5'd11: mantissa = {{5{bytes[127-m*11]}}, bytes[127-m*11-:11]};
        5'd12: mantissa = {{4{bytes[127-m*12]}}, bytes[127-m*12-:12]};
        5'd13: mantissa = {{3{bytes[127-m*13]}}, bytes[127-m*13-:13]};
        5'd14: mantissa = {{2{bytes[127-m*14]}}, bytes[127-m*14-:14]};
        5'd15: mantissa = {{1{bytes[127-m*15]}}, bytes[127-m*15-:15]};
        default: mantissa = bytes[127-m*16-:16];
      endcase
    end
  endfunction

  reg     [         15:0] s2_val_q    [0:MANT_N-1];
  reg     [          3:0] s2_exp_q;
  reg     [          3:0] s2_mask_q;
  reg     [          8:0] s2_prb_q;
  reg     [         14:0] s2_beam_q;
  reg                     s2_first_q;
  reg                     s2_last_q;
  reg     [REL_SEQ_W-1:0] s2_seq_q;
  reg                     s2_masked_q;
  integer                 m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_masked_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_masked_q <= rel_mask_next(
          drop_mask_q,
          walk_tag_valid,
          walk_tag,
          drop_valid,
          drop_seq,
          s1_valid_q ? s1_seq_q : s2_seq_q
      );
    end
  end

  always @(posedge clk) begin
    if (s1_valid_q) begin
      for (m = 0; m < MANT_N; m = m + 1) begin
        s2_val_q[m] <= s1_zero_q ? 16'd0 : mantissa(s1_mant_q, s1_width_q, m);
      end
      s2_exp_q   <= s1_exp_q;
      s2_mask_q  <= s1_mask_q;
      s2_prb_q   <= s1_prb_q;
      s2_beam_q  <= s1_beam_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      s2_seq_q   <= s1_seq_q;
    end
  end

  // STAGE 3, SCALE AND MASK
  reg [REL_BEAT_DATA_W-1:0] beat_data;
  integer re;
  always @(*) begin
    for (re = 0; re < CQF_RE_PER_BEAT; re = re + 1) begin
      beat_data[32*re+:16]    = s2_mask_q[re] ? (s2_val_q[2*re] << s2_exp_q) : 16'd0;
      beat_data[32*re+16+:16] = s2_mask_q[re] ? (s2_val_q[2*re+1] << s2_exp_q) : 16'd0;
    end
  end

  // Beats of a dropped symbol are not written from the next cycle on. The mask
  // bit is registered with the stage, so the push is known early in the cycle.
  wire                  out_push = s2_valid_q && !s2_masked_q;
  wire [REL_BEAT_W-1:0] out_in = {s2_seq_q, s2_last_q, s2_first_q, s2_beam_q, s2_prb_q, beat_data};

  // OUTPUT QUEUE
  // A symbol is dropped at the port only as the oldest symbol of the lane or as
  // the one right behind the oldest, counting dropped ones as gone.
  // - The oldest moves the read pointer past its beats.
  // - A newest one moves the write pointer back to its first place.
  // - Any other is skipped when the oldest leaves. The symbols skipped that way
  //   are consecutive, so one place to skip to is enough.
  localparam integer PTR_W = REL_OUT_ADDR_W + 1;
  localparam integer END_N = REL_NUM_SEQ / REL_LANES;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] sym_end_q[0:END_N-1];
  reg end_pend_q;  // a symbol end not yet in the table
  reg [REL_SEQ_W-2:0] end_pend_seq_q;  // tag without its lane bit
  reg [PTR_W-1:0] end_pend_ptr_q;
  reg [REL_NUM_SEQ-1:0] has_beats_q;  // by walk tag
  reg [REL_SEQ_W-1:0] tail_seq_q;  // tag of the newest beat
  reg [PTR_W-1:0] tail_start_q;  // first place of the newest symbol
  reg skip_valid_q;  // dropped symbols wait behind the oldest
  reg [PTR_W-1:0] skip_to_q;

  wire [PTR_W-1:0] wr_step = wr_ptr_q + 1'b1;
  wire [PTR_W-1:0] rd_step = rd_ptr_q + 1'b1;
  wire [REL_SEQ_W-1:0] head_seq = head_beat[REL_BEAT_SEQ_LO+:REL_SEQ_W];
  wire head_last = head_beat[REL_BEAT_LAST];

  assign out_count  = wr_ptr_q - rd_ptr_q;
  assign head_valid = (wr_ptr_q != rd_ptr_q);

  // DROP CASES
  // The port drops the decoder's head entry or the one behind it. Each case is
  // worked out from registers with and without a pop, and the drop and the pop,
  // which wait for the port handshake, pick the outcome last.
  // The RAM is read every cycle at the next head place, so its output register
  // holds the head beat. A beat written to that place in the same cycle is read
  // back old, and is taken from the write instead, so each case also compares
  // its read places with the write place.
  wire [REL_SEQ_W-1:0] case_seq[0:1];
  assign case_seq[0] = jump_head_seq;
  assign case_seq[1] = jump_next_seq;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_case
      wire [REL_SEQ_W-1:0] seq = case_seq[c];
      wire push_dropped = out_push && (s2_seq_q == seq);
      wire push_other = out_push && (s2_seq_q != seq);
      wire head_dropped = head_valid && (head_seq == seq);
      wire has_beats = has_beats_q[seq];
      wire tail_dropped = has_beats && (tail_seq_q == seq);
      wire [PTR_W-1:0] dropped_end = sym_end_q[seq[REL_SEQ_W-1:1]];

      // the end of the dropped symbol when beats of a later one are in place or arriving
      wire [PTR_W-1:0] later_end = tail_dropped ? wr_ptr_q : dropped_end;
      wire drop_oldest = head_dropped;
      wire drop_newest = !head_dropped && (push_dropped || (tail_dropped && !push_other));
      wire drop_middle = !head_dropped && !push_dropped && has_beats && !(tail_dropped && !push_other);
      wire skip_now = skip_valid_q || drop_middle;
      wire [PTR_W-1:0] skip_to = drop_middle ? later_end : skip_to_q;
      wire [PTR_W-1:0] oldest_end = push_dropped ? wr_step : later_end;
      wire [PTR_W-1:0] wr_next = !drop_newest ? (out_push ? wr_step : wr_ptr_q)
                               : tail_dropped ? tail_start_q : wr_ptr_q;

      wire skip_held = drop_oldest && skip_now;
      wire skip_popped = (head_last || drop_oldest) && skip_now;
      wire [PTR_W-1:0] rd_held = skip_held ? skip_to : drop_oldest ? oldest_end : rd_ptr_q;
      wire [PTR_W-1:0] rd_popped = skip_popped ? skip_to : drop_oldest ? oldest_end : rd_step;

      wire skip_to_hit = drop_middle ? (tail_dropped || (wr_ptr_q == dropped_end))
                                     : (wr_ptr_q == skip_to_q);
      wire oldest_end_hit = !push_dropped && (tail_dropped || (wr_ptr_q == dropped_end));
      wire same_held = skip_held ? skip_to_hit : drop_oldest ? oldest_end_hit : (wr_ptr_q == rd_ptr_q);
      wire same_popped = skip_popped ? skip_to_hit : drop_oldest ? oldest_end_hit : (wr_ptr_q == rd_step);
    end
  endgenerate

  // no drop
  wire skip_leaves = head_last && skip_valid_q;
  wire [PTR_W-1:0] rd_popped_kept = skip_leaves ? skip_to_q : rd_step;
  wire same_popped_kept = skip_leaves ? (wr_ptr_q == skip_to_q) : (wr_ptr_q == rd_step);
  wire [PTR_W-1:0] wr_next_kept = out_push ? wr_step : wr_ptr_q;

  // late picks
  wire jump_head = lane_jump && jump_is_head;
  wire jump_next = lane_jump && !jump_is_head;

  wire [PTR_W-1:0] rd_held = jump_head ? g_case[0].rd_held : jump_next ? g_case[1].rd_held : rd_ptr_q;
  wire [PTR_W-1:0] rd_popped = jump_head ? g_case[0].rd_popped
                             : jump_next ? g_case[1].rd_popped : rd_popped_kept;
  wire [PTR_W-1:0] rd_next = lane_pop ? rd_popped : rd_held;
  wire same_held = jump_head ? g_case[0].same_held
                 : jump_next ? g_case[1].same_held : (wr_ptr_q == rd_ptr_q);
  wire same_popped = jump_head ? g_case[0].same_popped
                   : jump_next ? g_case[1].same_popped : same_popped_kept;
  wire same_place = lane_pop ? same_popped : same_held;
  wire [PTR_W-1:0] wr_next = jump_head ? g_case[0].wr_next : jump_next ? g_case[1].wr_next : wr_next_kept;

  wire drop_oldest = jump_head ? g_case[0].drop_oldest : jump_next && g_case[1].drop_oldest;
  wire drop_middle = jump_head ? g_case[0].drop_middle : jump_next && g_case[1].drop_middle;
  wire [PTR_W-1:0] later_end = jump_is_head ? g_case[0].later_end : g_case[1].later_end;
  wire oldest_leaves = (lane_pop && head_last) || drop_oldest;

  wire [REL_BEAT_W-1:0] ram_head;
  reg head_from_write_q;
  reg [REL_BEAT_W-1:0] head_write_q;

  cqf_ram_1r1w #(
      .DEPTH (REL_OUT_DEPTH),
      .WIDTH (REL_BEAT_W),
      .ADDR_W(REL_OUT_ADDR_W)
  ) u_out_ram (
      .clk        (clk),
      .ram_wr_en  (out_push),
      .ram_wr_addr(wr_ptr_q[REL_OUT_ADDR_W-1:0]),
      .ram_wr_data(out_in),
      .ram_rd_en  (1'b1),
      .ram_rd_addr(rd_next[REL_OUT_ADDR_W-1:0]),
      .ram_rd_data(ram_head)
  );

  // The copy is read only in the cycle after a push, so it loads in every cycle.
  always @(posedge clk) begin
    head_write_q <= out_in;
  end

  assign head_beat = head_from_write_q ? head_write_q : ram_head;

  // An end is written to the table a cycle after its beat, to keep the write
  // pointer off the table's fan-out. A drop reads the table only once a later
  // symbol has a beat, by when the end is in place. A beat that a rewind throws
  // away still marks its symbol, which is never dropped again, so only the write
  // pointer waits for the drop.
  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q          <= {PTR_W{1'b0}};
      rd_ptr_q          <= {PTR_W{1'b0}};
      has_beats_q       <= {REL_NUM_SEQ{1'b0}};
      tail_seq_q        <= {REL_SEQ_W{1'b0}};
      tail_start_q      <= {PTR_W{1'b0}};
      skip_valid_q      <= 1'b0;
      skip_to_q         <= {PTR_W{1'b0}};
      end_pend_q        <= 1'b0;
      end_pend_seq_q    <= {(REL_SEQ_W - 1) {1'b0}};
      end_pend_ptr_q    <= {PTR_W{1'b0}};
      head_from_write_q <= 1'b0;
      for (t = 0; t < END_N; t = t + 1) begin
        sym_end_q[t] <= {PTR_W{1'b0}};
      end
    end else begin
      wr_ptr_q          <= wr_next;
      rd_ptr_q          <= rd_next;
      head_from_write_q <= out_push && same_place;
      if (oldest_leaves) begin
        skip_valid_q <= 1'b0;
      end else if (drop_middle) begin
        skip_valid_q <= 1'b1;
        skip_to_q    <= later_end;
      end
      if (walk_tag_valid) begin
        has_beats_q[walk_tag] <= 1'b0;
      end
      if (out_push) begin
        has_beats_q[s2_seq_q] <= 1'b1;
        tail_seq_q            <= s2_seq_q;
        if (!has_beats_q[s2_seq_q]) begin
          tail_start_q <= wr_ptr_q;
        end
      end
      end_pend_q     <= out_push && s2_last_q;
      end_pend_seq_q <= s2_seq_q[REL_SEQ_W-1:1];
      end_pend_ptr_q <= wr_step;
      if (end_pend_q) begin
        sym_end_q[end_pend_seq_q] <= end_pend_ptr_q;
      end
    end
  end

endmodule
