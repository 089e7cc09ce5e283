// Unpacks fragment bytes into four REs per beat and presents each symbol on its release cycle.
module cqf_rel_dec (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] dec_now,
    input  wire         time_valid,
    input  wire         blk_push,
    input  wire [511:0] blk_data,
    input  wire [  2:0] blk_seq,
    output wire [  1:0] blk_release,
    input  wire         seg_valid,
    output wire         seg_ready,
    input  wire [ 92:0] seg_data,
    input  wire         sym_valid,
    output wire         sym_ready,
    input  wire [ 93:0] sym_data,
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
    output wire [  2:0] dec_drop_seq,
    input  wire         walk_tag_valid,
    input  wire [  2:0] walk_tag
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_BYTES = CQF_BLOCK_BYTES;
  localparam integer MANT_N = 2 * CQF_RE_PER_BEAT;

  // BLOCK WINDOW
  reg     [CQF_BLOCK_W-1:0] blkq_q       [0:REL_BLKQ_DEPTH-1];
  reg     [  REL_SEQ_W-1:0] blkq_seq_q   [0:REL_BLKQ_DEPTH-1];
  reg     [            2:0] blkq_count_q;
  reg     [            1:0] blk_pop;
  integer                   i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blkq_count_q <= 3'd0;
    end else begin
      blkq_count_q <= blkq_count_q - {1'b0, blk_pop} + {2'd0, blk_push};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < REL_BLKQ_DEPTH; i = i + 1) begin
      if ((i[2:0] + {1'b0, blk_pop}) < blkq_count_q) begin
        if (i + 2 < REL_BLKQ_DEPTH && blk_pop == 2'd2) begin
          blkq_q[i]     <= blkq_q[i+2];
          blkq_seq_q[i] <= blkq_seq_q[i+2];
        end else if (i + 1 < REL_BLKQ_DEPTH && blk_pop == 2'd1) begin
          blkq_q[i]     <= blkq_q[i+1];
          blkq_seq_q[i] <= blkq_seq_q[i+1];
        end
      end else if (blk_push && ((i[2:0] + {1'b0, blk_pop}) == blkq_count_q)) begin
        blkq_q[i]     <= blk_data;
        blkq_seq_q[i] <= blk_seq;
      end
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
  wire [31:0] seg_release = seg_data[REL_SEG_REL_LO+:32];
  wire [31:0] seg_len = (CQF_SYM_CYC_MU0 >> seg_data[REL_SEG_MU_LO+:2])
                      + (seg_data[REL_SEG_LONG] ? CQF_LONG_CP_CYC : 32'd0);

  reg [8:0] prb_idx_q;
  reg [1:0] beat_q;
  reg [5:0] off_q;
  reg [3:0] exp_q;
  reg s1_valid_q;
  reg s2_valid_q;
  reg seg_seen_q;
  reg seg_late_q;
  reg [REL_NUM_SEQ-1:0] drop_mask_q;  // symbols being dropped, by walk tag
  wire port_drop;
  wire [REL_SEQ_W-1:0] port_drop_seq;
  wire [REL_OUT_ADDR_W:0] out_count;

  // A symbol whose first beat could reach the port only after its window has passed
  // is dropped before it is written, with its blocks, so it never holds up the next.
  wire seg_sym_start = (seg_prb == 9'd0) && (prb_idx_q == 9'd0) && (beat_q == 2'd0);
  wire drop_start = seg_valid && seg_seen_q && seg_sym_start && seg_late_q && !drop_mask_q[seg_seq];
  wire seg_dropped = drop_mask_q[seg_seq];
  wire head_blk_dropped = (blkq_count_q != 3'd0) && drop_mask_q[blkq_seq_q[0]];
  assign dec_drop_valid = drop_start || port_drop;
  assign dec_drop_seq   = port_drop ? port_drop_seq : seg_seq;

  wire seg_bfp = (seg_comp[3:0] == CQF_COMP_METH_BFP);
  wire [4:0] seg_width = (seg_comp[7:4] == REL_UNCOMP_W) ? 5'd16 : {1'b0, seg_comp[7:4]};
  wire beat_has_exp = seg_bfp && (beat_q == 2'd0);
  wire [6:0] need = {1'b0, off_q} + {2'd0, seg_width} + {6'd0, beat_has_exp};
  wire        bytes_ready = seg_zero
                         || ((blkq_count_q != 3'd0) && (need <= WORD_BYTES[6:0]))
                         || (blkq_count_q >= 3'd2);
  wire        out_room = ({1'b0, out_count} + {6'd0, s1_valid_q} + {6'd0, s2_valid_q})
                      < REL_OUT_DEPTH[7:0];
  wire seg_go = seg_valid && (seg_seen_q || !seg_sym_start) && !drop_start && !seg_dropped;
  wire fire = seg_go && !head_blk_dropped && bytes_ready && out_room;
  wire seg_end = (prb_idx_q == seg_count - 9'd1) && (beat_q == 2'd2);
  wire seg_skip = seg_valid && (drop_start || seg_dropped);
  assign seg_ready = (fire && seg_end) || seg_skip;

  // The window holds the head word and the next, byte 0 of the head at the top.
  wire [2*CQF_BLOCK_W-1:0] window = {blkq_q[0], blkq_q[1]};
  wire [8*REL_BEAT_BYTES_MAX-1:0] window_bytes =
      window[(2*CQF_BLOCK_W-1)-{23'd0, off_q, 3'd0}-:8*REL_BEAT_BYTES_MAX];

  always @(*) begin
    blk_pop = 2'd0;
    if (head_blk_dropped) begin
      blk_pop = 2'd1;
    end else if (fire && !seg_zero) begin
      if (seg_end) begin
        blk_pop = (need > WORD_BYTES[6:0]) ? 2'd2 : 2'd1;
      end else if (need >= WORD_BYTES[6:0]) begin
        blk_pop = 2'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_idx_q   <= 9'd0;
      beat_q      <= 2'd0;
      off_q       <= 6'd0;
      exp_q       <= 4'd0;
      seg_seen_q  <= 1'b0;
      seg_late_q  <= 1'b0;
      drop_mask_q <= {REL_NUM_SEQ{1'b0}};
    end else begin
      seg_seen_q <= seg_valid && !seg_ready;
      seg_late_q <= $signed(dec_now - seg_release) >= $signed(seg_len - 32'd4);
      if (drop_start) begin
        drop_mask_q[seg_seq] <= 1'b1;
      end
      // A tag is reused only after its old blocks have gone, so a new walk clears it.
      if (walk_tag_valid) begin
        drop_mask_q[walk_tag] <= 1'b0;
      end
      if (port_drop) begin
        drop_mask_q[port_drop_seq] <= 1'b1;
      end
      if (seg_skip) begin
        prb_idx_q <= 9'd0;
        beat_q    <= 2'd0;
        off_q     <= 6'd0;
      end else if (fire) begin
        if (beat_q == 2'd2) begin
          beat_q    <= 2'd0;
          prb_idx_q <= seg_end ? 9'd0 : prb_idx_q + 9'd1;
        end else begin
          beat_q <= beat_q + 2'd1;
        end
        if (!seg_zero) begin
          off_q <= seg_end ? 6'd0 : need[5:0];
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

  always @(posedge clk) begin
    if (fire) begin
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

  reg     [         15:0] s2_val_q   [0:MANT_N-1];
  reg     [          3:0] s2_exp_q;
  reg     [          3:0] s2_mask_q;
  reg     [          8:0] s2_prb_q;
  reg     [         14:0] s2_beam_q;
  reg                     s2_first_q;
  reg                     s2_last_q;
  reg     [REL_SEQ_W-1:0] s2_seq_q;
  integer                 m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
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

  // OUTPUT FIFO
  wire                  out_valid;
  wire                  out_pop;
  wire [REL_BEAT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  out_in_ready;  // out_room reserves a place for every beat in flight
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (REL_BEAT_W),
      .DEPTH (REL_OUT_DEPTH),
      .ADDR_W(REL_OUT_ADDR_W)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (s2_valid_q),
      .fifo_in_ready (out_in_ready),
      .fifo_in_data  ({s2_seq_q, s2_last_q, s2_first_q, s2_beam_q, s2_prb_q, beat_data}),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(out_pop),
      .fifo_out_data (out_data),
      .fifo_count    (out_count)
  );

  // SYMBOLS AT THE OUTPUT
  // Release flags are computed a cycle ahead from the next head entry, so the next
  // symbol can start in the cycle after the last beat of the one before.
  reg [REL_SYM_W-1:0] ent_q[0:1];
  reg [1:0] ent_valid_q;
  reg [REL_NUM_SEQ-1:0] dropped_q;  // by walk tag
  reg open_q;
  reg exact_q;
  reg too_late_q;
  reg started_q;
  reg discard_q;

  wire [REL_SEQ_W-1:0] ent0_seq = ent_q[0][REL_JOB_W+:REL_SEQ_W];
  wire [REL_SEQ_W-1:0] ent1_seq = ent_q[1][REL_JOB_W+:REL_SEQ_W];
  wire head_first = out_valid && out_data[REL_BEAT_FIRST];
  wire head_last = out_data[REL_BEAT_LAST];
  wire [REL_SEQ_W-1:0] head_seq = out_data[REL_BEAT_SEQ_LO+:REL_SEQ_W];
  wire head_mine = out_valid && (head_seq == ent0_seq);
  wire ent0_dropped = ent_valid_q[0] && dropped_q[ent0_seq];
  wire ent1_dropped = ent_valid_q[1] && dropped_q[ent1_seq];
  wire waiting = ent_valid_q[0] && !ent0_dropped && head_first && !started_q && !discard_q;
  wire first_ok = waiting && time_valid && open_q && !too_late_q;
  wire missed_now = waiting && too_late_q;
  assign bf_tvalid = (started_q && out_valid) || first_ok;
  // A symbol found missed only at the port is drained here and cut off in the decoder.
  assign out_pop   = (bf_tvalid && bf_tready) || (discard_q && head_mine);
  wire discard_cut = discard_q && out_valid && !head_mine;
  wire cur_done = (out_pop && head_last) || discard_cut;
  assign port_drop = missed_now;
  assign port_drop_seq = ent0_seq;

  // Dropped symbols leave without a beat, two at most in one cycle.
  wire remove0 = cur_done || ent0_dropped;
  wire remove1 = remove0 && ent1_dropped;
  wire [1:0] ent_left = remove1 ? 2'b00 : remove0 ? {1'b0, ent_valid_q[1]} : ent_valid_q;
  assign sym_ready = !ent_left[1];
  wire sym_take = sym_valid && sym_ready;
  reg [REL_SYM_W-1:0] ent_next[0:1];
  reg [1:0] ent_valid_next;

  always @(*) begin
    ent_next[0] = remove0 ? ent_q[1] : ent_q[0];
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

  wire [REL_SYM_W-1:0] head_next = ent_next[0];
  wire [31:0] ahead = dec_now - head_next[REL_JOB_REL_LO+:32];
  wire [31:0] head_len = (CQF_SYM_CYC_MU0 >> head_next[REL_JOB_STREAM_LO+:2])
                       + (head_next[REL_JOB_LONG] ? CQF_LONG_CP_CYC : 32'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= 2'b00;
      dropped_q   <= {REL_NUM_SEQ{1'b0}};
      open_q      <= 1'b0;
      exact_q     <= 1'b0;
      too_late_q  <= 1'b0;
      started_q   <= 1'b0;
      discard_q   <= 1'b0;
      out_late    <= 1'b0;
      out_missed  <= 1'b0;
    end else begin
      ent_valid_q <= ent_valid_next;
      if (ent0_dropped) begin
        dropped_q[ent0_seq] <= 1'b0;
      end
      if (remove1) begin
        dropped_q[ent1_seq] <= 1'b0;
      end
      if (drop_start) begin
        dropped_q[seg_seq] <= 1'b1;
      end
      open_q     <= $signed(ahead) >= -1;
      exact_q    <= (ahead == 32'hFFFF_FFFF);
      too_late_q <= $signed(ahead) >= $signed(head_len - 32'd1);
      if (cur_done) begin
        started_q <= 1'b0;
        discard_q <= 1'b0;
      end else begin
        if (first_ok) begin
          started_q <= 1'b1;
        end
        if (missed_now) begin
          discard_q <= 1'b1;
        end
      end
      out_late   <= first_ok && !exact_q;
      out_missed <= missed_now || drop_start;
    end
  end

  always @(posedge clk) begin
    ent_q[0] <= ent_next[0];
    ent_q[1] <= ent_next[1];
  end

  // BEAMFORMER PORT
  // The record also carries fields that only the scheduler and the loader use.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REL_SYM_W-1:0] cur = ent_q[0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign bf_tdata    = out_data[REL_BEAT_DATA_W-1:0];
  assign bf_first    = out_data[REL_BEAT_FIRST];
  assign bf_tlast    = head_last;
  assign bf_prb      = out_data[REL_BEAT_PRB_LO+:9];
  assign bf_beam     = out_data[REL_BEAT_BEAM_LO+:15];
  assign bf_stream   = cur[REL_JOB_STREAM_LO+:6];
  assign bf_mu       = cur[REL_JOB_STREAM_LO+:2];
  assign bf_frame    = cur[REL_JOB_FRAME_LO+:8];
  assign bf_subframe = cur[REL_JOB_SUBF_LO+:4];
  assign bf_slot     = cur[REL_JOB_SLOT_LO+:4];
  assign bf_symbol   = cur[REL_JOB_SYMBOL_LO+:4];

endmodule
