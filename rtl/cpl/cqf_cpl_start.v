// C-plane message start: stream, verdict and slot chosen ahead of the input skid.
module cqf_cpl_start (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         win_cp_valid,
    output wire         win_cp_ready,
    input  wire [ 63:0] win_cp_data,
    input  wire [  7:0] win_cp_keep,
    input  wire         win_cp_first,
    input  wire         win_cp_last,
    input  wire         win_cp_ok,
    input  wire [447:0] win_cp_hdr,
    input  wire [511:0] cfg_eaxc_dl,
    input  wire [511:0] cfg_eaxc_ul,
    input  wire [ 63:0] cfg_stream_dl_en,
    input  wire [575:0] cfg_stream_dl_nprb,
    input  wire [ 63:0] cfg_stream_ul_en,
    input  wire [575:0] cfg_stream_ul_nprb,
    input  wire [1279:0] cfg_latency_dl,
    input  wire [ 63:0] time_now,
    output wire         cp_valid,
    input  wire         cp_ready,
    output wire [ 63:0] cp_data,
    output wire [  7:0] cp_keep,
    output wire         cp_first,
    output wire         cp_last,
    output wire         cp_ok,
    output wire [447:0] cp_hdr,
    output wire [  2:0] cp_kind,
    output wire [  5:0] cp_stream,
    output wire [ 15:0] cp_slot,
    output wire [  8:0] cp_nprb,
    output wire [ 31:0] cp_seal,
    output wire [ 31:0] cp_arrival
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_regs.vh"
  `include "cqf_cpl.vh"
  /* verilator lint_on UNUSEDPARAM */

  // START DECISION
  // The stream and verdict of a message are chosen from the window header
  // before the input skid, so that the word steps behind the skid start from
  // a registered decision. The configuration is therefore sampled when the
  // first beat enters the skid.
  wire win_dir = win_cp_hdr[CQF_MH_DIR];
  wire [CQF_EAXC_IDX_W-1:0] win_entry = win_cp_hdr[CQF_MH_EIDX_LO+:CQF_EAXC_IDX_W];
  wire [CQF_NUM_MU-1:0] win_mu_mask = win_cp_hdr[CQF_MH_MUMASK_LO+:CQF_NUM_MU];
  wire [7:0] win_stype = win_cp_hdr[CQF_MH_STYPE_LO+:8];
  wire                      win_type_ok = (win_stype == CPL_STYPE_0) ||
      (win_stype == CPL_STYPE_1) || (win_stype == CPL_STYPE_3);

  // STREAM SELECTION
  wire [CQF_MU_W-1:0] def_mu_dl = cfg_eaxc_dl[win_entry*32+CQF_EAXC_F_DEFMU_LO+:CQF_MU_W];
  wire [CQF_MU_W-1:0] def_mu_ul = cfg_eaxc_ul[win_entry*32+CQF_EAXC_F_DEFMU_LO+:CQF_MU_W];
  wire [CQF_MU_W-1:0] def_mu = win_dir ? def_mu_dl : def_mu_ul;
  reg [CQF_MU_W-1:0] sel_mu;
  reg [CQF_ABS_W-1:0] sel_slot;
  reg [CPL_TIME_W-1:0] sel_air;

  always @(*) begin
    if (win_mu_mask[0]) begin
      sel_mu = 2'd0;
    end else if (win_mu_mask[1]) begin
      sel_mu = 2'd1;
    end else if (win_mu_mask[2]) begin
      sel_mu = 2'd2;
    end else begin
      sel_mu = def_mu;
    end
    case (sel_mu)
      2'd1: begin
        sel_slot = win_cp_hdr[CQF_MH_W+CQF_WR_W+CQF_WR_ABS_SLOT_LO+:CQF_ABS_W];
        sel_air  = win_cp_hdr[CQF_MH_W+CQF_WR_W+CQF_WR_AIR_LO+:CPL_TIME_W];
      end
      2'd2: begin
        sel_slot = win_cp_hdr[CQF_MH_W+2*CQF_WR_W+CQF_WR_ABS_SLOT_LO+:CQF_ABS_W];
        sel_air  = win_cp_hdr[CQF_MH_W+2*CQF_WR_W+CQF_WR_AIR_LO+:CPL_TIME_W];
      end
      default: begin
        sel_slot = win_cp_hdr[CQF_MH_W+CQF_WR_ABS_SLOT_LO+:CQF_ABS_W];
        sel_air  = win_cp_hdr[CQF_MH_W+CQF_WR_AIR_LO+:CPL_TIME_W];
      end
    endcase
  end

  wire [CQF_STREAM_W-1:0] win_stream = {win_entry, sel_mu};

  // ENTRY LOOKUPS
  // Stream tables are read by entry first and by numerology last, so the
  // numerology pick, which waits for the default numerology, drives only a
  // four-way mux at the end of each lookup.
  localparam integer EntryMu = 1 << CQF_MU_W;
  wire [EntryMu*CQF_NUM_PRB_W-1:0] entry_nprb = win_dir ?
      cfg_stream_dl_nprb[win_entry*EntryMu*CQF_NUM_PRB_W+:EntryMu*CQF_NUM_PRB_W] :
      cfg_stream_ul_nprb[win_entry*EntryMu*CQF_NUM_PRB_W+:EntryMu*CQF_NUM_PRB_W];
  wire [CQF_NUM_PRB_W-1:0] win_nprb = entry_nprb[sel_mu*CQF_NUM_PRB_W+:CQF_NUM_PRB_W];

  // ENABLE STAMPS
  // A downlink message that arrived before its stream's enable rose is taken as
  // for a disabled stream. The stamp holds all 64 bits of local time, because a
  // step can move local time by any amount and the stamp must keep its place.
  // The message compares only the low word, which is exact while the stamp is
  // within 2^31 cycles of the arrival. A scan of one stream per cycle classes
  // each stamp by its full distance from local time, and a stamp 2^30 cycles
  // or more away settles the verdict without the compare.
  reg [CQF_NUM_STREAM-1:0] dl_en_q;
  reg [CQF_TIME_W-1:0] enabled_at_q[0:CQF_NUM_STREAM-1];
  reg [CQF_NUM_STREAM-1:0] past_q;  // stamp 2^30 or more behind local time
  reg [CQF_NUM_STREAM-1:0] ahead_q;  // stamp more than 2^30 ahead of local time
  wire [CQF_NUM_STREAM-1:0] en_rise = cfg_stream_dl_en & ~dl_en_q;
  localparam integer WordW = CQF_TIME_W - CPL_TIME_W;
  localparam integer HalfW = WordW / 2;
  integer s;

  // Scan stages: read, low word, middle half of the high word, then its top
  // half with the class. A rise of the stream in any stage cancels the result,
  // because it was formed from the old stamp. In the class stage the rise's own
  // write comes last and wins.
  reg [CQF_STREAM_W-1:0] scan_q;
  reg [CQF_STREAM_W-1:0] scan1_stream_q;
  reg scan1_valid_q;
  reg [CQF_TIME_W-1:0] scan1_stamp_q;
  reg [CQF_STREAM_W-1:0] scan2_stream_q;
  reg scan2_valid_q;
  reg scan2_borrow_q;
  reg [1:0] scan2_top_q;
  reg [WordW-1:0] scan2_time_hi_q;
  reg [WordW-1:0] scan2_stamp_hi_q;
  reg [CQF_STREAM_W-1:0] scan3_stream_q;
  reg scan3_valid_q;
  reg [1:0] scan3_top_q;
  reg scan3_borrow_q;
  reg scan3_mid_zero_q;  // distance bits 47 to 32 all clear
  reg scan3_mid_ones_q;  // distance bits 47 to 32 all set
  reg [HalfW-1:0] scan3_time_top_q;
  reg [HalfW-1:0] scan3_stamp_top_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_TIME_W-1:0] scan_diff_lo;  // only the top two bits are kept
  /* verilator lint_on UNUSEDSIGNAL */
  wire scan_borrow;
  wire [HalfW-1:0] scan_diff_mid;
  wire scan_borrow_mid;
  wire [HalfW-1:0] scan_diff_top;

  // Distance by word and half word
  assign {scan_borrow, scan_diff_lo} = {1'b0, time_now[CPL_TIME_W-1:0]} -
      {1'b0, scan1_stamp_q[CPL_TIME_W-1:0]};
  assign {scan_borrow_mid, scan_diff_mid} = {1'b0, scan2_time_hi_q[HalfW-1:0]} -
      {1'b0, scan2_stamp_hi_q[HalfW-1:0]} - {{HalfW{1'b0}}, scan2_borrow_q};
  assign scan_diff_top = scan3_time_top_q - scan3_stamp_top_q -
      {{(HalfW - 1) {1'b0}}, scan3_borrow_q};

  // Within 2^30 either way exactly when bits 63 to 30 of the distance agree.
  wire scan3_near =
      (scan3_mid_zero_q && (scan_diff_top == {HalfW{1'b0}}) && (scan3_top_q == 2'b00)) ||
      (scan3_mid_ones_q && (scan_diff_top == {HalfW{1'b1}}) && (scan3_top_q == 2'b11));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_en_q           <= {CQF_NUM_STREAM{1'b0}};
      past_q            <= {CQF_NUM_STREAM{1'b0}};
      ahead_q           <= {CQF_NUM_STREAM{1'b0}};
      scan_q            <= {CQF_STREAM_W{1'b0}};
      scan1_stream_q    <= {CQF_STREAM_W{1'b0}};
      scan1_valid_q     <= 1'b0;
      scan1_stamp_q     <= {CQF_TIME_W{1'b0}};
      scan2_stream_q    <= {CQF_STREAM_W{1'b0}};
      scan2_valid_q     <= 1'b0;
      scan2_borrow_q    <= 1'b0;
      scan2_top_q       <= 2'b00;
      scan2_time_hi_q   <= {WordW{1'b0}};
      scan2_stamp_hi_q  <= {WordW{1'b0}};
      scan3_stream_q    <= {CQF_STREAM_W{1'b0}};
      scan3_valid_q     <= 1'b0;
      scan3_top_q       <= 2'b00;
      scan3_borrow_q    <= 1'b0;
      scan3_mid_zero_q  <= 1'b0;
      scan3_mid_ones_q  <= 1'b0;
      scan3_time_top_q  <= {HalfW{1'b0}};
      scan3_stamp_top_q <= {HalfW{1'b0}};
      for (s = 0; s < CQF_NUM_STREAM; s = s + 1) begin
        enabled_at_q[s] <= {CQF_TIME_W{1'b0}};
      end
    end else begin
      dl_en_q <= cfg_stream_dl_en;

      // Read
      scan_q <= scan_q + 1'b1;
      scan1_stream_q <= scan_q;
      scan1_valid_q <= !en_rise[scan_q];
      scan1_stamp_q <= enabled_at_q[scan_q];

      // Low word
      scan2_stream_q <= scan1_stream_q;
      scan2_valid_q <= scan1_valid_q && !en_rise[scan1_stream_q];
      scan2_borrow_q <= scan_borrow;
      scan2_top_q <= scan_diff_lo[CPL_TIME_W-1-:2];
      scan2_time_hi_q <= time_now[CQF_TIME_W-1:CPL_TIME_W];
      scan2_stamp_hi_q <= scan1_stamp_q[CQF_TIME_W-1:CPL_TIME_W];

      // Middle half
      scan3_stream_q <= scan2_stream_q;
      scan3_valid_q <= scan2_valid_q && !en_rise[scan2_stream_q];
      scan3_top_q <= scan2_top_q;
      scan3_borrow_q <= scan_borrow_mid;
      scan3_mid_zero_q <= (scan_diff_mid == {HalfW{1'b0}});
      scan3_mid_ones_q <= (scan_diff_mid == {HalfW{1'b1}});
      scan3_time_top_q <= scan2_time_hi_q[WordW-1-:HalfW];
      scan3_stamp_top_q <= scan2_stamp_hi_q[WordW-1-:HalfW];

      // Top half and class
      if (scan3_valid_q) begin
        past_q[scan3_stream_q]  <= !scan3_near && !scan_diff_top[HalfW-1];
        ahead_q[scan3_stream_q] <= !scan3_near && scan_diff_top[HalfW-1];
      end

      for (s = 0; s < CQF_NUM_STREAM; s = s + 1) begin
        if (en_rise[s]) begin
          enabled_at_q[s] <= time_now;
          past_q[s]       <= 1'b0;
          ahead_q[s]      <= 1'b0;
        end
      end
    end
  end

  // SEAL OFFSET
  // Span from the reference symbol to symbol 13 of its slot, less the lead.
  // Symbol 0 of a slot that opens a half subframe carries the longer prefix.
  wire [CQF_SYM_W-1:0] win_start_sym = win_cp_hdr[CQF_MH_SYM_LO+:CQF_SYM_W];
  wire win_slot_odd = win_cp_hdr[CQF_MH_SLOT_LO];
  reg [CPL_SPAN_W-1:0] span_by_mu[0:EntryMu-1];
  integer m;

  always @(*) begin
    for (m = 0; m < EntryMu; m = m + 1) begin
      span_by_mu[m] = span_of(m[CQF_MU_W-1:0], win_start_sym, win_slot_odd);
    end
  end

  wire [CPL_SPAN_W-1:0] win_span = span_by_mu[sel_mu];

  function automatic [CPL_SPAN_W-1:0] span_of;
    input [CQF_MU_W-1:0] mu;
    input [CQF_SYM_W-1:0] start_sym;
    input slot_odd;
    case ({mu, start_sym})
      {2'd0, 4'd0}:  span_of = 20'sd455936;
      {2'd0, 4'd1}:  span_of = 20'sd420608;
      {2'd0, 4'd2}:  span_of = 20'sd385536;
      {2'd0, 4'd3}:  span_of = 20'sd350464;
      {2'd0, 4'd4}:  span_of = 20'sd315392;
      {2'd0, 4'd5}:  span_of = 20'sd280320;
      {2'd0, 4'd6}:  span_of = 20'sd245248;
      {2'd0, 4'd7}:  span_of = 20'sd210176;
      {2'd0, 4'd8}:  span_of = 20'sd174848;
      {2'd0, 4'd9}:  span_of = 20'sd139776;
      {2'd0, 4'd10}: span_of = 20'sd104704;
      {2'd0, 4'd11}: span_of = 20'sd69632;
      {2'd0, 4'd12}: span_of = 20'sd34560;
      {2'd1, 4'd0}:  span_of = 20'sd227712;
      {2'd1, 4'd1}:  span_of = 20'sd209920;
      {2'd1, 4'd2}:  span_of = 20'sd192384;
      {2'd1, 4'd3}:  span_of = 20'sd174848;
      {2'd1, 4'd4}:  span_of = 20'sd157312;
      {2'd1, 4'd5}:  span_of = 20'sd139776;
      {2'd1, 4'd6}:  span_of = 20'sd122240;
      {2'd1, 4'd7}:  span_of = 20'sd104704;
      {2'd1, 4'd8}:  span_of = 20'sd87168;
      {2'd1, 4'd9}:  span_of = 20'sd69632;
      {2'd1, 4'd10}: span_of = 20'sd52096;
      {2'd1, 4'd11}: span_of = 20'sd34560;
      {2'd1, 4'd12}: span_of = 20'sd17024;
      {2'd2, 4'd0}:  span_of = slot_odd ? 20'sd113472 : 20'sd113728;
      {2'd2, 4'd1}:  span_of = 20'sd104704;
      {2'd2, 4'd2}:  span_of = 20'sd95936;
      {2'd2, 4'd3}:  span_of = 20'sd87168;
      {2'd2, 4'd4}:  span_of = 20'sd78400;
      {2'd2, 4'd5}:  span_of = 20'sd69632;
      {2'd2, 4'd6}:  span_of = 20'sd60864;
      {2'd2, 4'd7}:  span_of = 20'sd52096;
      {2'd2, 4'd8}:  span_of = 20'sd43328;
      {2'd2, 4'd9}:  span_of = 20'sd34560;
      {2'd2, 4'd10}: span_of = 20'sd25792;
      {2'd2, 4'd11}: span_of = 20'sd17024;
      {2'd2, 4'd12}: span_of = 20'sd8256;
      default:       span_of = -20'sd512;
    endcase
  endfunction

  wire [EntryMu*CPL_LAT_W-1:0] entry_latency =
      cfg_latency_dl[win_entry*EntryMu*CPL_LAT_W+:EntryMu*CPL_LAT_W];
  wire [CPL_LAT_W-1:0] win_latency = entry_latency[sel_mu*CPL_LAT_W+:CPL_LAT_W];
  reg [CPL_TIME_W-1:0] entry_enabled_at[0:EntryMu-1];

  always @(*) begin
    for (m = 0; m < EntryMu; m = m + 1) begin
      entry_enabled_at[m] = enabled_at_q[{win_entry, m[CQF_MU_W-1:0]}][CPL_TIME_W-1:0];
    end
  end

  wire [CPL_TIME_W-1:0] win_enabled_at = entry_enabled_at[sel_mu];
  wire [EntryMu-1:0] entry_past = past_q[win_entry*EntryMu+:EntryMu];
  wire win_near = win_dir && !entry_past[sel_mu];

  // A downlink row of a disabled stream would never retire, so its sections
  // are not taken; an uplink message of a disabled stream is refused alike.
  // In the cycle of the rise the stamp is not yet written, and any message
  // then at the skid arrived before it. A stamp far ahead of local time is
  // after every arrival that has a defined verdict.
  // The kind is formed for each numerology of the entry and picked last.
  wire [EntryMu-1:0] entry_dl_enabled = cfg_stream_dl_en[win_entry*EntryMu+:EntryMu] &
      dl_en_q[win_entry*EntryMu+:EntryMu] & ~ahead_q[win_entry*EntryMu+:EntryMu];
  wire [EntryMu-1:0] entry_enabled = win_dir ? entry_dl_enabled :
      cfg_stream_ul_en[win_entry*EntryMu+:EntryMu];
  wire [1:0] verdict_by_mu[0:EntryMu-1];
  reg [2:0] kind_by_mu[0:EntryMu-1];

  assign verdict_by_mu[0] = win_cp_hdr[CQF_MH_W+CQF_WR_VERDICT_LO+:2];
  assign verdict_by_mu[1] = win_cp_hdr[CQF_MH_W+CQF_WR_W+CQF_WR_VERDICT_LO+:2];
  assign verdict_by_mu[2] = win_cp_hdr[CQF_MH_W+2*CQF_WR_W+CQF_WR_VERDICT_LO+:2];
  assign verdict_by_mu[3] = verdict_by_mu[0];

  always @(*) begin
    for (m = 0; m < EntryMu; m = m + 1) begin
      case (verdict_by_mu[m])
        CQF_VERDICT_ONTIME:
        kind_by_mu[m] = win_type_ok && entry_enabled[m] ? CQF_CK_ONTIME : CQF_CK_CORRUPT;
        CQF_VERDICT_EARLY: kind_by_mu[m] = CQF_CK_EARLY;
        CQF_VERDICT_LATE: kind_by_mu[m] = CQF_CK_LATE;
        default: kind_by_mu[m] = CQF_CK_CORRUPT;
      endcase
    end
  end

  wire [2:0] win_kind = (win_mu_mask == {CQF_NUM_MU{1'b0}}) ? CQF_CK_CORRUPT : kind_by_mu[sel_mu];

  // INPUT SKID
  // The window beat, its header and the start decision are registered ahead of
  // the word stage, because the window FIFO's read mux and both word steps do
  // not fit one cycle. Header bits that the parser does not read are trimmed by
  // synthesis. The span and the latency cross the skid apart, because their
  // difference does not fit behind the stream select and the latency mux.
  localparam integer StartW = 3 + CQF_STREAM_W + CQF_ABS_W + CQF_NUM_PRB_W + 2 * CPL_TIME_W
      + CPL_SPAN_W + CPL_LAT_W + 1;
  localparam integer SkidW = StartW + CQF_WH_W + 64 + 8 + 3;

  wire raw_valid;
  wire raw_ready;
  wire raw_first;
  wire [2:0] raw_kind;
  wire [CPL_TIME_W-1:0] raw_air;
  wire [CPL_TIME_W-1:0] raw_enabled_at;
  wire [CPL_SPAN_W-1:0] raw_span;
  wire [CPL_LAT_W-1:0] raw_latency;
  wire raw_near;

  cqf_skid #(
      .WIDTH(SkidW)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(win_cp_valid),
      .skid_in_ready(win_cp_ready),
      .skid_in_data({
        win_kind,
        win_stream,
        sel_slot,
        win_nprb,
        sel_air,
        win_enabled_at,
        win_span,
        win_latency,
        win_near,
        win_cp_hdr[CQF_WH_W-1:0],
        win_cp_data,
        win_cp_keep,
        win_cp_first,
        win_cp_last,
        win_cp_ok
      }),
      .skid_out_valid(raw_valid),
      .skid_out_ready(raw_ready),
      .skid_out_data({
        raw_kind,
        cp_stream,
        cp_slot,
        cp_nprb,
        raw_air,
        raw_enabled_at,
        raw_span,
        raw_latency,
        raw_near,
        cp_hdr,
        cp_data,
        cp_keep,
        raw_first,
        cp_last,
        cp_ok
      })
  );

  // START CHECK
  // The first beat of a message waits one cycle behind the skid while its
  // enable compare and the low half of its seal are registered. The high half
  // is added in the parser's item stage, which loads cp_seal with the first
  // beat. The seal add is split because a whole 32-bit add in either stage
  // leaves too little timing margin.
  localparam integer SealLoW = CPL_TIME_W / 2;
  localparam integer OffsetHiW = CPL_OFFSET_W - SealLoW;

  reg check_done_q;
  reg [2:0] kind_q;
  reg [SealLoW-1:0] seal_lo_q;
  reg [1:0] seal_carry_q;  // signed, -1 to 1
  reg [CPL_TIME_W-SealLoW-1:0] air_hi_q;
  reg [OffsetHiW-1:0] offset_hi_q;  // signed, span less latency above the low half
  reg [CPL_TIME_W-1:0] arrival_q;
  wire [CPL_TIME_W-1:0] raw_arrival = cp_hdr[CQF_MH_ARRIVAL_LO+:CPL_TIME_W];
  wire [CPL_TIME_W-1:0] enable_lead = raw_arrival - raw_enabled_at;
  wire hold = raw_first && !check_done_q;
  wire check = raw_valid && hold;

  // Low half of air + span - latency, with a carry of -1, 0 or 1
  wire [SealLoW+1:0] seal_lo_sum = {2'b00, raw_air[SealLoW-1:0]} +
      {2'b00, raw_span[SealLoW-1:0]} - {2'b00, raw_latency[SealLoW-1:0]};
  wire [OffsetHiW-1:0] raw_offset_hi = {
    {(OffsetHiW - CPL_SPAN_W + SealLoW) {raw_span[CPL_SPAN_W-1]}}, raw_span[CPL_SPAN_W-1:SealLoW]
  } - {{(OffsetHiW - CPL_LAT_W + SealLoW) {1'b0}}, raw_latency[CPL_LAT_W-1:SealLoW]};
  wire [CPL_TIME_W-SealLoW-1:0] seal_hi = air_hi_q +
      {{(CPL_TIME_W - SealLoW - OffsetHiW) {offset_hi_q[OffsetHiW-1]}}, offset_hi_q} +
      {{(CPL_TIME_W - SealLoW - 2) {seal_carry_q[1]}}, seal_carry_q};

  assign cp_valid = raw_valid && !hold;
  assign raw_ready = cp_ready && !hold;
  assign cp_first = raw_first;
  assign cp_kind = kind_q;
  assign cp_seal = {seal_hi, seal_lo_q};
  assign cp_arrival = arrival_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_done_q <= 1'b0;
      kind_q       <= CQF_CK_CORRUPT;
    end else if (check) begin
      check_done_q <= 1'b1;
      kind_q       <= ((raw_kind == CQF_CK_ONTIME) && raw_near && enable_lead[CPL_TIME_W-1]) ?
          CQF_CK_CORRUPT : raw_kind;
    end else if (cp_valid && cp_ready && raw_first) begin
      check_done_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (check) begin
      seal_lo_q    <= seal_lo_sum[SealLoW-1:0];
      seal_carry_q <= seal_lo_sum[SealLoW+1:SealLoW];
      air_hi_q     <= raw_air[CPL_TIME_W-1:SealLoW];
      offset_hi_q  <= raw_offset_hi;
      arrival_q    <= raw_arrival;
    end
  end

endmodule
