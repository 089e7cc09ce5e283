// C-plane message parser, two payload words per beat, with section checks.
// Downlink sections go to the table on the item port; uplink sections that
// pass the checks, and one end item per uplink message, go out on ul_*.
module cqf_cpl_parse (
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
    output wire         item_valid,
    input  wire         item_ready,
    output wire         item_start,
    output wire         item_sec,
    output wire         item_end,
    output wire [ 15:0] item_ticket,
    output wire [ 15:0] item_uticket,
    output wire [  5:0] item_stream,
    output wire [ 15:0] item_slot,
    output wire         item_dir,
    output wire         item_store,
    output wire [ 89:0] item_entry,
    output wire [  8:0] item_prb_last,
    output wire [  3:0] item_sym_last,
    output wire         item_ok,
    output wire         item_commit,
    output wire [  2:0] item_kind,
    output wire [ 15:0] item_ext,
    output wire [  7:0] item_ul_sec,
    output wire [ 31:0] item_seal,
    output wire [ 31:0] item_arrival,
    output wire         ul_valid,
    input  wire         ul_ready,
    output wire         ul_end,
    output wire         ul_commit,
    output wire [  5:0] ul_stream,
    output wire [ 15:0] ul_aslot,
    output wire [  7:0] ul_frame,
    output wire [  3:0] ul_subframe,
    output wire [  3:0] ul_slot,
    output wire [165:0] ul_sec
);

  `include "cqf_defs.vh"
  `include "cqf_regs.vh"
  `include "cqf_cpl.vh"
  `include "cqf_ul.vh"

  // MESSAGE START
  wire                     cp_valid;
  wire                     cp_ready;
  wire [             63:0] cp_data;
  wire [              7:0] cp_keep;
  wire                     cp_first;
  wire                     cp_last;
  wire                     cp_ok;
  wire [     CQF_WH_W-1:0] cp_hdr;
  wire [              2:0] start_kind;
  wire [ CQF_STREAM_W-1:0] start_stream;
  wire [    CQF_ABS_W-1:0] start_slot;
  wire [CQF_NUM_PRB_W-1:0] start_nprb;
  wire [   CPL_TIME_W-1:0] start_seal;
  wire [   CPL_TIME_W-1:0] start_arrival;

  cqf_cpl_start u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .win_cp_valid      (win_cp_valid),
      .win_cp_ready      (win_cp_ready),
      .win_cp_data       (win_cp_data),
      .win_cp_keep       (win_cp_keep),
      .win_cp_first      (win_cp_first),
      .win_cp_last       (win_cp_last),
      .win_cp_ok         (win_cp_ok),
      .win_cp_hdr        (win_cp_hdr),
      .cfg_eaxc_dl       (cfg_eaxc_dl),
      .cfg_eaxc_ul       (cfg_eaxc_ul),
      .cfg_stream_dl_en  (cfg_stream_dl_en),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .cfg_stream_ul_en  (cfg_stream_ul_en),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb),
      .cfg_latency_dl    (cfg_latency_dl),
      .time_now          (time_now),
      .cp_valid          (cp_valid),
      .cp_ready          (cp_ready),
      .cp_data           (cp_data),
      .cp_keep           (cp_keep),
      .cp_first          (cp_first),
      .cp_last           (cp_last),
      .cp_ok             (cp_ok),
      .cp_hdr            (cp_hdr),
      .cp_kind           (start_kind),
      .cp_stream         (start_stream),
      .cp_slot           (start_slot),
      .cp_nprb           (start_nprb),
      .cp_seal           (start_seal),
      .cp_arrival        (start_arrival)
  );

  // MESSAGE HEADER FIELDS
  wire                     hdr_dir = cp_hdr[CQF_MH_DIR];
  wire [   CQF_EAXC_W-1:0] hdr_eaxc = cp_hdr[CQF_MH_EAXC_LO+:CQF_EAXC_W];
  wire [             15:0] hdr_ticket = cp_hdr[CQF_MH_TICKET_LO+:16];
  wire [             15:0] hdr_uticket = cp_hdr[CQF_MH_UTICKET_LO+:16];
  wire [              5:0] hdr_start_sym = cp_hdr[CQF_MH_SYM_LO+:6];
  wire [              7:0] hdr_stype = cp_hdr[CQF_MH_STYPE_LO+:8];
  wire [              7:0] hdr_nsec = cp_hdr[CQF_MH_NSEC_LO+:8];
  wire [             15:0] hdr_len = cp_hdr[CQF_MH_LEN_LO+:16];
  wire [              7:0] hdr_frame = cp_hdr[CQF_MH_FRAME_LO+:8];
  wire [              3:0] hdr_subframe = cp_hdr[CQF_MH_SUBF_LO+:4];
  wire [              3:0] hdr_slot_id = cp_hdr[CQF_MH_SLOT_LO+:4];

  wire                     type0 = (hdr_stype == CPL_STYPE_0);
  wire                     type3 = (hdr_stype == CPL_STYPE_3);

  wire start_parse = (start_kind == CQF_CK_ONTIME);
  wire start_store = start_parse && hdr_dir && !type0;
  wire start_check = start_parse;
  // Uplink types 1 and 3 pass their sections to ulc, type 0 stores nothing.
  wire start_ul = start_parse && !hdr_dir && !type0;

  // MESSAGE CONTEXT
  reg [2:0] msg_kind_q;
  reg [CQF_STREAM_W-1:0] msg_stream_q;
  reg [CQF_ABS_W-1:0] msg_slot_q;
  reg [15:0] msg_ticket_q;
  reg msg_dir_q;
  reg msg_store_q;
  reg msg_check_q;
  reg [CQF_NUM_PRB_W-1:0] msg_nprb_q;
  reg [CQF_EAXC_W-1:0] msg_eaxc_q;
  reg [15:0] msg_rem_q;
  reg msg_ul_q;
  reg msg_type3_q;
  reg [7:0] msg_frame_q;
  reg [3:0] msg_subframe_q;
  reg [3:0] msg_slot_id_q;
  reg [15:0] msg_toff_q;
  reg [7:0] msg_fstr_q;
  reg [15:0] msg_cplen_q;
  reg [3:0] msg_filter_q;

  // PARSE STATE
  reg [CPL_PS_W-1:0] ps_state_q;
  reg [CPL_NSEC_W-1:0] ps_sec_left_q;
  reg [CPL_SKIP_W-1:0] ps_skip_left_q;
  reg [31:0] ps_w0_q;
  reg [31:0] ps_w1_q;
  reg [CPL_SSYM_W-1:0] ps_sym_q;
  reg ps_first_sec_q;
  reg [CQF_COMP_W-1:0] ps_comp_q;
  reg [CPL_EXTCNT_W-1:0] ps_ext_base_q;
  reg [1:0] ps_ext_hits_q;
  reg [CPL_NSEC_W-1:0] ps_sec_cnt_q;
  reg ps_bad_q;
  reg ps_ext_more_q;

  wire first = cp_first;
  wire [CPL_PS_W-1:0] in_state = first ? (start_parse ? CPL_PS_HDR0 : CPL_PS_DONE) : ps_state_q;

  // WORD PRESENCE
  // The presence of later beats comes from flags registered with the byte
  // count, so no compare of the count sits ahead of the word steps.
  reg rem_ge4_q;
  reg rem_ge8_q;
  wire [15:0] in_rem = first ? hdr_len : msg_rem_q;
  wire [15:0] next_rem = (in_rem >= 16'd8) ? in_rem - 16'd8 : 16'd0;
  wire head_hi_present = (&cp_keep[7:4]) && (hdr_len >= 16'd4);
  wire head_lo_present = (&cp_keep[3:0]) && (hdr_len >= 16'd8);
  wire body_hi_present = (&cp_keep[7:4]) && rem_ge4_q;
  wire body_lo_present = (&cp_keep[3:0]) && rem_ge8_q;

  // TWO WORD STEPS
  // The steps are built twice, once for a first beat from the header and
  // once for a later beat from the parse state, and the beat's first flag
  // picks between them last. The flag fans out to every parse register, and
  // ahead of the steps it made the extension count miss the clock.
  wire [CPL_PS_W-1:0] head_hi_state;
  wire [CPL_NSEC_W-1:0] head_hi_sec_left;
  wire [CPL_SKIP_W-1:0] head_hi_skip_left;
  wire [31:0] head_hi_w0;
  wire [31:0] head_hi_w1;
  wire [CPL_SSYM_W-1:0] head_hi_sym;
  wire head_hi_first_sec;
  wire [CQF_COMP_W-1:0] head_hi_comp;
  wire [CPL_NSEC_W-1:0] head_hi_sec_cnt;
  wire head_hi_bad;
  wire head_hi_ext_more;
  wire head_hi_sec_done;
  wire head_hi_ext_seen;

  wire [CPL_PS_W-1:0] head_lo_state;
  wire [CPL_NSEC_W-1:0] head_lo_sec_left;
  wire [CPL_SKIP_W-1:0] head_lo_skip_left;
  wire [31:0] head_lo_w0;
  wire [31:0] head_lo_w1;
  wire [CPL_SSYM_W-1:0] head_lo_sym;
  wire head_lo_first_sec;
  wire [CQF_COMP_W-1:0] head_lo_comp;
  wire [CPL_NSEC_W-1:0] head_lo_sec_cnt;
  wire head_lo_bad;
  wire head_lo_ext_more;
  wire head_lo_sec_done;
  wire head_lo_ext_seen;

  wire [CPL_PS_W-1:0] body_hi_state;
  wire [CPL_NSEC_W-1:0] body_hi_sec_left;
  wire [CPL_SKIP_W-1:0] body_hi_skip_left;
  wire [31:0] body_hi_w0;
  wire [31:0] body_hi_w1;
  wire [CPL_SSYM_W-1:0] body_hi_sym;
  wire body_hi_first_sec;
  wire [CQF_COMP_W-1:0] body_hi_comp;
  wire [CPL_NSEC_W-1:0] body_hi_sec_cnt;
  wire body_hi_bad;
  wire body_hi_ext_more;
  wire body_hi_sec_done;
  wire body_hi_ext_seen;

  wire [CPL_PS_W-1:0] body_lo_state;
  wire [CPL_NSEC_W-1:0] body_lo_sec_left;
  wire [CPL_SKIP_W-1:0] body_lo_skip_left;
  wire [31:0] body_lo_w0;
  wire [31:0] body_lo_w1;
  wire [CPL_SSYM_W-1:0] body_lo_sym;
  wire body_lo_first_sec;
  wire [CQF_COMP_W-1:0] body_lo_comp;
  wire [CPL_NSEC_W-1:0] body_lo_sec_cnt;
  wire body_lo_bad;
  wire body_lo_ext_more;
  wire body_lo_sec_done;
  wire body_lo_ext_seen;

  cqf_cpl_word u_head_hi (
      .word           (cp_data[63:32]),
      .word_present   (head_hi_present),
      .type0          (type0),
      .type3          (type3),
      .start_symbol_id(hdr_start_sym),
      .state_in       (start_parse ? CPL_PS_HDR0 : CPL_PS_DONE),
      .sec_left_in    (hdr_nsec),
      .skip_left_in   ({CPL_SKIP_W{1'b0}}),
      .sec_w0_in      (32'd0),
      .sec_w1_in      (32'd0),
      .sym_in         ({CPL_SSYM_W{1'b0}}),
      .first_sec_in   (1'b1),
      .comp_in        ({CQF_COMP_W{1'b0}}),
      .sec_cnt_in     ({CPL_NSEC_W{1'b0}}),
      .bad_in         (1'b0),
      .ext_more_in    (1'b0),
      .state_out      (head_hi_state),
      .sec_left_out   (head_hi_sec_left),
      .skip_left_out  (head_hi_skip_left),
      .sec_w0_out     (head_hi_w0),
      .sec_w1_out     (head_hi_w1),
      .sym_out        (head_hi_sym),
      .first_sec_out  (head_hi_first_sec),
      .comp_out       (head_hi_comp),
      .sec_cnt_out    (head_hi_sec_cnt),
      .bad_out        (head_hi_bad),
      .ext_more_out   (head_hi_ext_more),
      .sec_done       (head_hi_sec_done),
      .ext_seen       (head_hi_ext_seen)
  );

  cqf_cpl_word u_head_lo (
      .word           (cp_data[31:0]),
      .word_present   (head_lo_present),
      .type0          (type0),
      .type3          (type3),
      .start_symbol_id(hdr_start_sym),
      .state_in       (head_hi_state),
      .sec_left_in    (head_hi_sec_left),
      .skip_left_in   (head_hi_skip_left),
      .sec_w0_in      (head_hi_w0),
      .sec_w1_in      (head_hi_w1),
      .sym_in         (head_hi_sym),
      .first_sec_in   (head_hi_first_sec),
      .comp_in        (head_hi_comp),
      .sec_cnt_in     (head_hi_sec_cnt),
      .bad_in         (head_hi_bad),
      .ext_more_in    (head_hi_ext_more),
      .state_out      (head_lo_state),
      .sec_left_out   (head_lo_sec_left),
      .skip_left_out  (head_lo_skip_left),
      .sec_w0_out     (head_lo_w0),
      .sec_w1_out     (head_lo_w1),
      .sym_out        (head_lo_sym),
      .first_sec_out  (head_lo_first_sec),
      .comp_out       (head_lo_comp),
      .sec_cnt_out    (head_lo_sec_cnt),
      .bad_out        (head_lo_bad),
      .ext_more_out   (head_lo_ext_more),
      .sec_done       (head_lo_sec_done),
      .ext_seen       (head_lo_ext_seen)
  );

  cqf_cpl_word u_body_hi (
      .word           (cp_data[63:32]),
      .word_present   (body_hi_present),
      .type0          (type0),
      .type3          (type3),
      .start_symbol_id(hdr_start_sym),
      .state_in       (ps_state_q),
      .sec_left_in    (ps_sec_left_q),
      .skip_left_in   (ps_skip_left_q),
      .sec_w0_in      (ps_w0_q),
      .sec_w1_in      (ps_w1_q),
      .sym_in         (ps_sym_q),
      .first_sec_in   (ps_first_sec_q),
      .comp_in        (ps_comp_q),
      .sec_cnt_in     (ps_sec_cnt_q),
      .bad_in         (ps_bad_q),
      .ext_more_in    (ps_ext_more_q),
      .state_out      (body_hi_state),
      .sec_left_out   (body_hi_sec_left),
      .skip_left_out  (body_hi_skip_left),
      .sec_w0_out     (body_hi_w0),
      .sec_w1_out     (body_hi_w1),
      .sym_out        (body_hi_sym),
      .first_sec_out  (body_hi_first_sec),
      .comp_out       (body_hi_comp),
      .sec_cnt_out    (body_hi_sec_cnt),
      .bad_out        (body_hi_bad),
      .ext_more_out   (body_hi_ext_more),
      .sec_done       (body_hi_sec_done),
      .ext_seen       (body_hi_ext_seen)
  );

  cqf_cpl_word u_body_lo (
      .word           (cp_data[31:0]),
      .word_present   (body_lo_present),
      .type0          (type0),
      .type3          (type3),
      .start_symbol_id(hdr_start_sym),
      .state_in       (body_hi_state),
      .sec_left_in    (body_hi_sec_left),
      .skip_left_in   (body_hi_skip_left),
      .sec_w0_in      (body_hi_w0),
      .sec_w1_in      (body_hi_w1),
      .sym_in         (body_hi_sym),
      .first_sec_in   (body_hi_first_sec),
      .comp_in        (body_hi_comp),
      .sec_cnt_in     (body_hi_sec_cnt),
      .bad_in         (body_hi_bad),
      .ext_more_in    (body_hi_ext_more),
      .state_out      (body_lo_state),
      .sec_left_out   (body_lo_sec_left),
      .skip_left_out  (body_lo_skip_left),
      .sec_w0_out     (body_lo_w0),
      .sec_w1_out     (body_lo_w1),
      .sym_out        (body_lo_sym),
      .first_sec_out  (body_lo_first_sec),
      .comp_out       (body_lo_comp),
      .sec_cnt_out    (body_lo_sec_cnt),
      .bad_out        (body_lo_bad),
      .ext_more_out   (body_lo_ext_more),
      .sec_done       (body_lo_sec_done),
      .ext_seen       (body_lo_ext_seen)
  );

  // BEAT RESULT
  wire hi_present = first ? head_hi_present : body_hi_present;
  wire lo_present = first ? head_lo_present : body_lo_present;
  wire [CPL_PS_W-1:0] hi_state = first ? head_hi_state : body_hi_state;
  wire [31:0] hi_w0 = first ? head_hi_w0 : body_hi_w0;
  wire [31:0] hi_w1 = first ? head_hi_w1 : body_hi_w1;
  wire [CPL_SSYM_W-1:0] hi_sym = first ? head_hi_sym : body_hi_sym;
  wire [CQF_COMP_W-1:0] hi_comp = first ? head_hi_comp : body_hi_comp;
  wire hi_sec_done = first ? head_hi_sec_done : body_hi_sec_done;

  wire [CPL_PS_W-1:0] lo_state = first ? head_lo_state : body_lo_state;
  wire [CPL_NSEC_W-1:0] lo_sec_left = first ? head_lo_sec_left : body_lo_sec_left;
  wire [CPL_SKIP_W-1:0] lo_skip_left = first ? head_lo_skip_left : body_lo_skip_left;
  wire [31:0] lo_w0 = first ? head_lo_w0 : body_lo_w0;
  wire [31:0] lo_w1 = first ? head_lo_w1 : body_lo_w1;
  wire [CPL_SSYM_W-1:0] lo_sym = first ? head_lo_sym : body_lo_sym;
  wire lo_first_sec = first ? head_lo_first_sec : body_lo_first_sec;
  wire [CQF_COMP_W-1:0] lo_comp = first ? head_lo_comp : body_lo_comp;
  wire [CPL_NSEC_W-1:0] lo_sec_cnt = first ? head_lo_sec_cnt : body_lo_sec_cnt;
  wire lo_bad = first ? head_lo_bad : body_lo_bad;
  wire lo_ext_more = first ? head_lo_ext_more : body_lo_ext_more;
  wire lo_sec_done = first ? head_lo_sec_done : body_lo_sec_done;

  // EXTENSION COUNT
  // The count is kept as a base and the one or two extension headers of the
  // last beat, and is summed a cycle later, because the headers are known
  // too late in the beat for a 16-bit add. The sum saturates at 65,535.
  wire [1:0] head_ext_hits = {
    head_hi_ext_seen && head_lo_ext_seen, head_hi_ext_seen ^ head_lo_ext_seen
  };
  wire [1:0] body_ext_hits = {
    body_hi_ext_seen && body_lo_ext_seen, body_hi_ext_seen ^ body_lo_ext_seen
  };
  wire [1:0] beat_ext_hits = first ? head_ext_hits : body_ext_hits;
  wire [CPL_EXTCNT_W:0] ext_sum = {1'b0, ps_ext_base_q} +
      {{(CPL_EXTCNT_W - 1) {1'b0}}, ps_ext_hits_q};
  wire [CPL_EXTCNT_W-1:0] ext_cnt = ext_sum[CPL_EXTCNT_W] ? {CPL_EXTCNT_W{1'b1}} :
      ext_sum[CPL_EXTCNT_W-1:0];
  wire [CPL_EXTCNT_W-1:0] beat_ext_base = first ? {CPL_EXTCNT_W{1'b0}} : ext_cnt;

  // TYPE 3 COMMON HEADER AND freqOffset
  // timeOffset is the low half of the second header word, frameStructure and
  // cpLength the top three bytes of the third; freqOffset the top three bytes
  // of a section's third word.
  wire hi_hdr1 = hi_present && (in_state == CPL_PS_HDR1);
  wire lo_hdr1 = lo_present && (hi_state == CPL_PS_HDR1);
  wire hi_hdr2 = hi_present && (in_state == CPL_PS_HDR2);
  wire lo_hdr2 = lo_present && (hi_state == CPL_PS_HDR2);
  wire [15:0] toff_now = hi_hdr1 ? cp_data[47:32] : lo_hdr1 ? cp_data[15:0] :
      first ? 16'd0 : msg_toff_q;
  wire [7:0] fstr_now = hi_hdr2 ? cp_data[63:56] : lo_hdr2 ? cp_data[31:24] :
      first ? 8'd0 : msg_fstr_q;
  wire [15:0] cplen_now = hi_hdr2 ? cp_data[55:40] : lo_hdr2 ? cp_data[23:8] :
      first ? 16'd0 : msg_cplen_q;
  wire [CQF_FREQ_OFF_W-1:0] foff_now = hi_sec_done ? cp_data[63:40] : cp_data[31:8];

  // filterIndex is the low nibble of the first payload byte.
  wire [3:0] filter_now = first ? cp_data[59:56] : msg_filter_q;

  // BEAT INTAKE
  reg  s1_valid_q;
  reg  run_q;
  wire s1_pop;
  wire s1_ready = run_q && (!s1_valid_q || s1_pop);
  wire beat = cp_valid && s1_ready;
  wire beat_item = first || hi_sec_done || lo_sec_done || cp_last;

  assign cp_ready = s1_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_kind_q     <= 3'd0;
      msg_stream_q   <= {CQF_STREAM_W{1'b0}};
      msg_slot_q     <= {CQF_ABS_W{1'b0}};
      msg_ticket_q   <= 16'd0;
      msg_dir_q      <= 1'b0;
      msg_store_q    <= 1'b0;
      msg_check_q    <= 1'b0;
      msg_nprb_q     <= {CQF_NUM_PRB_W{1'b0}};
      msg_eaxc_q     <= {CQF_EAXC_W{1'b0}};
      msg_rem_q      <= 16'd0;
      rem_ge4_q      <= 1'b0;
      rem_ge8_q      <= 1'b0;
      msg_ul_q       <= 1'b0;
      msg_type3_q    <= 1'b0;
      msg_frame_q    <= 8'd0;
      msg_subframe_q <= 4'd0;
      msg_slot_id_q  <= 4'd0;
      msg_toff_q     <= 16'd0;
      msg_fstr_q     <= 8'd0;
      msg_cplen_q    <= 16'd0;
      msg_filter_q   <= 4'd0;
      ps_state_q     <= CPL_PS_DONE;
      ps_sec_left_q  <= {CPL_NSEC_W{1'b0}};
      ps_skip_left_q <= {CPL_SKIP_W{1'b0}};
      ps_w0_q        <= 32'd0;
      ps_w1_q        <= 32'd0;
      ps_sym_q       <= {CPL_SSYM_W{1'b0}};
      ps_first_sec_q <= 1'b1;
      ps_comp_q      <= {CQF_COMP_W{1'b0}};
      ps_ext_base_q  <= {CPL_EXTCNT_W{1'b0}};
      ps_ext_hits_q  <= 2'd0;
      ps_sec_cnt_q   <= {CPL_NSEC_W{1'b0}};
      ps_bad_q       <= 1'b0;
      ps_ext_more_q  <= 1'b0;
    end else if (beat) begin
      if (first) begin
        msg_kind_q   <= start_kind;
        msg_stream_q <= start_stream;
        msg_slot_q   <= start_slot;
        msg_ticket_q <= hdr_ticket;
        msg_dir_q    <= hdr_dir;
        msg_store_q  <= start_store;
        msg_check_q  <= start_check;
        msg_nprb_q   <= start_nprb;
        msg_eaxc_q   <= hdr_eaxc;
        msg_ul_q       <= start_ul;
        msg_type3_q    <= type3;
        msg_frame_q    <= hdr_frame;
        msg_subframe_q <= hdr_subframe;
        msg_slot_id_q  <= hdr_slot_id;
      end
      msg_toff_q     <= toff_now;
      msg_fstr_q     <= fstr_now;
      msg_cplen_q    <= cplen_now;
      msg_filter_q   <= filter_now;
      msg_rem_q      <= next_rem;
      rem_ge4_q      <= (in_rem >= 16'd12);
      rem_ge8_q      <= (in_rem >= 16'd16);
      ps_state_q     <= lo_state;
      ps_sec_left_q  <= lo_sec_left;
      ps_skip_left_q <= lo_skip_left;
      ps_w0_q        <= lo_w0;
      ps_w1_q        <= lo_w1;
      ps_sym_q       <= lo_sym;
      ps_first_sec_q <= lo_first_sec;
      ps_comp_q      <= lo_comp;
      ps_ext_base_q  <= beat_ext_base;
      ps_ext_hits_q  <= beat_ext_hits;
      ps_sec_cnt_q   <= lo_sec_cnt;
      ps_bad_q       <= lo_bad;
      ps_ext_more_q  <= lo_ext_more;
    end
  end

  // ITEM REGISTER
  reg                     s1_start_q;
  reg                     s1_sec_q;
  reg                     s1_end_q;
  reg [              2:0] s1_kind_q;
  reg [ CQF_STREAM_W-1:0] s1_stream_q;
  reg [    CQF_ABS_W-1:0] s1_slot_q;
  reg [             15:0] s1_ticket_q;
  reg [             15:0] s1_uticket_q;  // read with start items only
  reg [   CPL_TIME_W-1:0] s1_seal_q;  // read with start items only
  reg [   CPL_TIME_W-1:0] s1_arrival_q;  // read with start items only
  reg                     s1_dir_q;
  reg                     s1_store_q;
  reg                     s1_check_q;
  reg [CQF_NUM_PRB_W-1:0] s1_nprb_q;
  reg [   CQF_EAXC_W-1:0] s1_eaxc_q;
  reg [             31:0] s1_w0_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [             31:0] s1_w1_q;  // ef is consumed by the word parser
  /* verilator lint_on UNUSEDSIGNAL */
  reg [   CPL_SSYM_W-1:0] s1_sym_q;
  reg [   CQF_COMP_W-1:0] s1_comp_q;
  reg                     s1_ok_q;
  reg                     s1_bad_q;
  reg [     CPL_PS_W-1:0] s1_state_q;  // parse state after the beat
  reg [ CPL_EXTCNT_W-1:0] s1_ext_base_q;
  reg [              1:0] s1_ext_hits_q;
  reg                     s1_ul_q;
  reg                     s1_type3_q;
  reg [              7:0] s1_frame_q;
  reg [              3:0] s1_subframe_q;
  reg [              3:0] s1_slot_id_q;
  reg [             15:0] s1_toff_q;
  reg [              7:0] s1_fstr_q;
  reg [             15:0] s1_cplen_q;
  reg [              3:0] s1_filter_q;
  reg [CQF_FREQ_OFF_W-1:0] s1_foff_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= beat && beat_item;
    end
  end

  // Payload fields are not reset, so the item register stays a plain data path. They
  // load with every beat, because they are only read with s1_valid_q and the item
  // decode comes too late to gate them.
  always @(posedge clk) begin
    if (beat) begin
      s1_start_q   <= first;
      s1_sec_q     <= hi_sec_done || lo_sec_done;
      s1_end_q     <= cp_last;
      s1_kind_q    <= first ? start_kind : msg_kind_q;
      s1_stream_q  <= first ? start_stream : msg_stream_q;
      s1_slot_q    <= first ? start_slot : msg_slot_q;
      s1_ticket_q  <= first ? hdr_ticket : msg_ticket_q;
      s1_uticket_q <= hdr_uticket;
      s1_seal_q    <= start_seal;
      s1_arrival_q <= start_arrival;
      s1_dir_q     <= first ? hdr_dir : msg_dir_q;
      s1_store_q   <= first ? start_store : msg_store_q;
      s1_check_q   <= first ? start_check : msg_check_q;
      s1_nprb_q    <= first ? start_nprb : msg_nprb_q;
      s1_eaxc_q    <= first ? hdr_eaxc : msg_eaxc_q;
      s1_w0_q      <= hi_sec_done ? hi_w0 : lo_w0;
      s1_w1_q      <= hi_sec_done ? hi_w1 : lo_w1;
      s1_sym_q     <= hi_sec_done ? hi_sym : lo_sym;
      s1_comp_q    <= hi_sec_done ? hi_comp : lo_comp;
      s1_ok_q      <= cp_ok;
      s1_bad_q     <= lo_bad;
      s1_state_q   <= lo_state;
      s1_ext_base_q <= beat_ext_base;
      s1_ext_hits_q <= beat_ext_hits;
      s1_ul_q       <= first ? start_ul : msg_ul_q;
      s1_type3_q    <= first ? type3 : msg_type3_q;
      s1_frame_q    <= first ? hdr_frame : msg_frame_q;
      s1_subframe_q <= first ? hdr_subframe : msg_subframe_q;
      s1_slot_id_q  <= first ? hdr_slot_id : msg_slot_id_q;
      s1_toff_q     <= toff_now;
      s1_fstr_q     <= fstr_now;
      s1_cplen_q    <= cplen_now;
      s1_filter_q   <= filter_now;
      s1_foff_q     <= foff_now;
    end
  end

  // SECTION FIELDS
  wire [CQF_SECTION_ID_W-1:0] sec_id = s1_w0_q[CPL_W0_SECID_LO+:CQF_SECTION_ID_W];
  wire sec_rb = s1_w0_q[CPL_W0_RB];
  wire [CPL_STARTPRBC_W-1:0] sec_start = s1_w0_q[CPL_W0_START_LO+:CPL_STARTPRBC_W];
  wire [CPL_NUMPRBC_W-1:0] sec_num = s1_w0_q[CPL_W0_NUM_LO+:CPL_NUMPRBC_W];
  wire [CQF_REMASK_W-1:0] sec_remask = s1_w1_q[CPL_W1_REMASK_LO+:CQF_REMASK_W];
  wire [CQF_SYM_W-1:0] sec_nsym = s1_w1_q[CPL_W1_NSYM_LO+:CQF_SYM_W];
  wire [CQF_BEAM_W-1:0] sec_beam = s1_w1_q[CPL_W1_BEAM_LO+:CQF_BEAM_W];

  // PRB RANGE
  wire [CPL_STARTPRBC_W-1:0] nprb_ext = {1'b0, s1_nprb_q};
  wire start_past = (sec_start >= nprb_ext);
  wire [CPL_STARTPRBC_W:0] end_excl = {1'b0, sec_start} + {3'b000, sec_num};
  wire num_all = (sec_num == {CPL_NUMPRBC_W{1'b0}});
  wire prb_bad = start_past || (!num_all && (end_excl > {1'b0, nprb_ext}));
  wire [CQF_NUM_PRB_W-1:0]   num_resolved = num_all ? s1_nprb_q - sec_start[CQF_NUM_PRB_W-1:0] : {1'b0, sec_num};
  wire [CQF_PRB_W-1:0]       prb_last = num_all ? s1_nprb_q - 9'd1 : sec_start[CQF_PRB_W-1:0] + {1'b0, sec_num} - 9'd1;

  // SYMBOL RANGE
  wire [CPL_SSYM_W:0] sym_end_excl = {1'b0, s1_sym_q} + {2'b00, sec_nsym};
  wire sym_bad = (sec_nsym == {CQF_SYM_W{1'b0}}) || (sym_end_excl > {1'b0, CPL_LAST_SYM} + 6'd1);
  wire [CQF_SYM_W-1:0] sym_last = sym_end_excl[CQF_SYM_W-1:0] - 4'd1;

  // udCompHdr
  wire comp_u16 = (s1_comp_q == CQF_COMP_HDR_U16);
  wire comp_bfp = (s1_comp_q[3:0] == CQF_COMP_METH_BFP) && (s1_comp_q[7] || (s1_comp_q[7:4] == 4'd0));
  wire comp_bad = (s1_store_q || s1_ul_q) && !(comp_u16 || comp_bfp);

  wire sec_bad = sec_rb || sym_bad || prb_bad || comp_bad;

  // MESSAGE VERDICT
  // The compare of the parse state with DONE sits behind the item register to
  // keep it off the path through both word steps.
  wire msg_bad = s1_bad_q || (s1_state_q != CPL_PS_DONE);
  reg prep_bad_q;
  wire sec_rejected = s1_sec_q && s1_check_q && sec_bad;
  wire any_sec_bad = (prep_bad_q && !s1_start_q) || sec_rejected;
  wire ontime = (s1_kind_q == CQF_CK_ONTIME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_bad_q <= 1'b0;
    end else if (s1_pop) begin
      prep_bad_q <= any_sec_bad && !s1_end_q;
    end
  end

  // UPLINK ITEMS
  // An item register holding an uplink section and its message's end gives
  // two uplink items, the section first; the table takes it with the last.
  // A section that fails its checks keeps its turn and waits for the queue's
  // ready with its valid low, so the section checks stay out of the pop and
  // of the load enable of the item register. The queue's ready does not wait
  // for valid.
  reg  ul_half_q;
  wire ul_sec_turn = s1_ul_q && s1_sec_q;
  wire ul_end_need = s1_ul_q && s1_end_q;
  wire ul_need = ul_sec_turn || ul_end_need;
  wire ul_final = !(ul_sec_turn && ul_end_need) || ul_half_q;
  wire ul_sec_dropped = ul_sec_turn && !ul_half_q && sec_bad;
  wire ul_sec_only = ul_sec_turn && !ul_end_need;

  assign ul_valid = s1_valid_q && ul_need && (!ul_final || item_ready) &&
      !(ul_sec_dropped && (ul_sec_only || !ul_final));
  assign s1_pop = s1_valid_q && ul_final && (!ul_need || ul_ready) && item_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_half_q <= 1'b0;
    end else if (s1_pop) begin
      ul_half_q <= 1'b0;
    end else if (s1_valid_q && !ul_final && ul_ready) begin
      ul_half_q <= 1'b1;
    end
  end

  assign ul_end      = ul_end_need && ul_final;
  assign ul_commit   = s1_ok_q && !msg_bad;
  assign ul_stream   = s1_stream_q;
  assign ul_aslot    = s1_slot_q;
  assign ul_frame    = s1_frame_q;
  assign ul_subframe = s1_subframe_q;
  assign ul_slot     = s1_slot_id_q;
  // Type 1 has no type 3 fields, they go out as zero.
  assign ul_sec[CQF_UI_ENTRY_LO+:CQF_ENTRY_W] = item_entry;
  assign ul_sec[CQF_UI_STYPE_LO+:8] = s1_type3_q ? CPL_STYPE_3 : CPL_STYPE_1;
  assign ul_sec[CQF_UI_FSTR_LO+:8] = s1_type3_q ? s1_fstr_q : 8'd0;
  assign ul_sec[CQF_UI_TOFF_LO+:16] = s1_type3_q ? s1_toff_q : 16'd0;
  assign ul_sec[CQF_UI_CPLEN_LO+:16] = s1_type3_q ? s1_cplen_q : 16'd0;
  assign ul_sec[CQF_UI_FOFF_LO+:CQF_FREQ_OFF_W] = s1_type3_q ? s1_foff_q : {CQF_FREQ_OFF_W{1'b0}};
  assign ul_sec[CQF_UI_FILT_LO+:4] = s1_filter_q;

  // ITEM EXTENSION COUNT
  wire [CPL_EXTCNT_W:0] item_ext_sum = {1'b0, s1_ext_base_q} +
      {{(CPL_EXTCNT_W - 1) {1'b0}}, s1_ext_hits_q};
  wire [CPL_EXTCNT_W-1:0] item_ext_cnt = item_ext_sum[CPL_EXTCNT_W] ? {CPL_EXTCNT_W{1'b1}} :
      item_ext_sum[CPL_EXTCNT_W-1:0];

  // ITEM OUT
  assign item_valid = s1_valid_q && ul_final && (!ul_need || ul_ready);
  assign item_start = s1_start_q;
  assign item_sec = s1_sec_q && s1_store_q && !sec_bad;
  assign item_end = s1_end_q;
  assign item_ticket = s1_ticket_q;
  assign item_uticket = s1_uticket_q;
  assign item_seal = s1_seal_q;
  assign item_arrival = s1_arrival_q;
  assign item_stream = s1_stream_q;
  assign item_slot = s1_slot_q;
  assign item_dir = s1_dir_q;
  assign item_store = s1_store_q;
  assign item_prb_last = prb_last;
  assign item_sym_last = sym_last;
  assign item_ok = s1_ok_q;
  assign item_commit = s1_ok_q && s1_store_q && !msg_bad;
  assign item_kind = (ontime && (msg_bad || any_sec_bad)) ? CQF_CK_CORRUPT : s1_kind_q;
  assign item_ext = msg_bad ? {CPL_EXTCNT_W{1'b0}} : item_ext_cnt;
  // Uplink sections are counted by ulc when stored.
  assign item_ul_sec = {CPL_NSEC_W{1'b0}};

  assign item_entry = {
    1'b1,
    sec_id,
    sec_start[CQF_PRB_W-1:0],
    num_resolved,
    sec_remask,
    s1_sym_q[CQF_SYM_W-1:0],
    sec_nsym,
    sec_beam,
    s1_comp_q,
    s1_eaxc_q
  };

endmodule
