// Shared widths, counts, encodings and time constants of the block
// (included inside module bodies)

// Every unit uses a subset of these constants.
/* verilator lint_off UNUSEDPARAM */

// TIME BASE
localparam integer CQF_TIME_W       = 64;          // local time, radio cycles
localparam integer CQF_WIN_W        = 32;          // modular window arithmetic
localparam integer CQF_PTP_SEC_W    = 48;
localparam integer CQF_PTP_NS_W     = 32;
localparam integer CQF_PTP_W        = 80;          // {seconds, nanoseconds}
localparam [31:0]  CQF_CYC_PER_SEC  = 32'd491520000;
localparam [31:0]  CQF_FRAME_CYC    = 32'd4915200;
localparam [31:0]  CQF_SUBFRAME_CYC = 32'd491520;
localparam [31:0]  CQF_FRAME_WRAP_CYC = 32'd1258291200; // 256 frames
localparam [31:0]  CQF_NS_PER_SEC   = 32'd1000000000;
localparam integer CQF_GRID_CYC     = 1536;        // cycles that are a whole number of ns
localparam integer CQF_GRID_NS      = 3125;
localparam [31:0]  CQF_SYM_CYC_MU0  = 32'd35072;
localparam [31:0]  CQF_SYM_CYC_MU1  = 32'd17536;
localparam [31:0]  CQF_SYM_CYC_MU2  = 32'd8768;
localparam [31:0]  CQF_LONG_CP_CYC  = 32'd256;     // extra CP, first symbol of each half subframe

// NUMEROLOGY
localparam integer CQF_MU_W         = 2;
localparam integer CQF_NUM_MU       = 3;           // 15, 30 and 60 kHz
localparam integer CQF_SYM_PER_SLOT = 14;
localparam integer CQF_ABS_W        = 16;          // absolute symbol and slot counts

// STREAMS
localparam integer CQF_EAXC_W       = 16;
localparam integer CQF_NUM_EAXC     = 16;          // eAxC ID entries per direction
localparam integer CQF_EAXC_IDX_W   = 4;
localparam integer CQF_STREAM_W     = 6;           // {eAxC entry, mu}; mu code 3 never used
localparam integer CQF_NUM_STREAM   = 64;
localparam integer CQF_DU_PORT_MAX_W = 2;          // SEQ_ID contexts per DU_port value
localparam integer CQF_NUM_DU_PORT  = 4;

// CARRIER AND SECTIONS
localparam integer CQF_PRB_W        = 9;           // 0 to 272
localparam integer CQF_NUM_PRB_W    = 9;           // resolved count, 1 to 273
localparam integer CQF_MAX_PRB      = 273;
localparam integer CQF_DL_MIN_PRB   = 3;           // smallest downlink carrier the release unit sustains
localparam integer CQF_SECTION_ID_W = 12;
localparam integer CQF_REMASK_W     = 12;
localparam integer CQF_SYM_W        = 4;
localparam integer CQF_BEAM_W       = 15;
localparam integer CQF_COMP_W       = 8;           // udCompHdr
localparam integer CQF_FREQ_OFF_W   = 24;
localparam integer CQF_RE_PER_PRB   = 12;
localparam integer CQF_RE_PER_BEAT  = 4;
localparam integer CQF_BEAT_PER_PRB = 3;

// udCompHdr
localparam [3:0]   CQF_COMP_METH_NONE = 4'd0;
localparam [3:0]   CQF_COMP_METH_BFP  = 4'd1;
localparam [7:0]   CQF_COMP_HDR_U16   = 8'h00;     // uncompressed, 16-bit
localparam [7:0]   CQF_COMP_HDR_BFP9  = 8'h91;

// SECTION TABLE
localparam integer CQF_ROW_SECTIONS = 32;
localparam integer CQF_ROW_SLOTS    = 4;           // slots ahead
localparam integer CQF_ROW_IDX_W    = 8;           // {stream, slot mod 4}
localparam integer CQF_NUM_ROW      = 256;
localparam integer CQF_ENTRY_W      = 90;          // packed entry, see cqf_entry fields below
// entry field offsets, LSB first
localparam integer CQF_EN_VALID     = 89;
localparam integer CQF_EN_SECID_LO  = 77;          // [88:77]
localparam integer CQF_EN_START_LO  = 68;          // [76:68] startPrbc
localparam integer CQF_EN_NUM_LO    = 59;          // [67:59] resolved numPrbc
localparam integer CQF_EN_REMASK_LO = 47;          // [58:47]
localparam integer CQF_EN_SSYM_LO   = 43;          // [46:43] startSymbol after symInc
localparam integer CQF_EN_NSYM_LO   = 39;          // [42:39] numSymbol
localparam integer CQF_EN_BEAM_LO   = 24;          // [38:24]
localparam integer CQF_EN_COMP_LO   = 16;          // [23:16] udCompHdr
localparam integer CQF_EN_EAXC_LO   = 0;           // [15:0] eAxC ID as received

// BUFFERS
localparam integer CQF_BLOCK_BYTES  = 64;
localparam integer CQF_BLOCK_W      = 512;
localparam integer CQF_DL_BLOCKS    = 6144;
localparam integer CQF_UL_BLOCKS    = 5120;
localparam integer CQF_BLK_IDX_W    = 13;
localparam integer CQF_NUM_DESC     = 2048;
localparam integer CQF_DESC_IDX_W   = 11;
localparam integer CQF_CTX_DESC_MAX = 64;
localparam integer CQF_CTX_W        = 10;          // {stream, abs symbol mod 16}
localparam integer CQF_NUM_CTX      = 1024;
localparam integer CQF_CREDIT_TAG_W = 12;          // {queued, seal credit queue slot}
localparam integer CQF_VOID_SLOTS   = 4;           // streams whose voided counts wait for their flush pass

// FIXED TIMING OF THE SPECIFICATION (radio cycles)
localparam [31:0]  CQF_LEAD_CYC     = 32'd512;     // seal and fetch ahead of release
localparam [31:0]  CQF_TPROC_CYC    = 32'd2560;    // U-plane late edge to release, minimum
localparam [31:0]  CQF_CREDIT_CYC   = 32'd8192;    // reservation credit after release

// MESSAGE KINDS
localparam [1:0]   CQF_KIND_UPLANE  = 2'd0;
localparam [1:0]   CQF_KIND_CPLANE  = 2'd1;
localparam [1:0]   CQF_KIND_DELAY   = 2'd2;

// eCPRI
localparam [15:0]  CQF_ETHERTYPE_ECPRI = 16'hAEFE;
localparam [15:0]  CQF_ETHERTYPE_VLAN  = 16'h8100;
localparam [7:0]   CQF_ECPRI_IQ     = 8'd0;
localparam [7:0]   CQF_ECPRI_RTC    = 8'd2;
localparam [7:0]   CQF_ECPRI_DELAY  = 8'd5;

// WINDOW VERDICTS
localparam [1:0]   CQF_VERDICT_ONTIME = 2'd0;
localparam [1:0]   CQF_VERDICT_EARLY  = 2'd1;
localparam [1:0]   CQF_VERDICT_LATE   = 2'd2;
localparam [1:0]   CQF_VERDICT_NONE   = 2'd3;      // no stream at this mu

// WINDOW SET, packed in cycles: {ta3_max, ta3_min, t2a_max_cp_ul, t2a_min_cp_ul, tcp_adv_dl, t2a_max_up, t2a_min_up}
localparam integer CQF_WIN_PARAMS   = 7;
localparam integer CQF_WSET_W       = 7 * 32;
localparam integer CQF_WP_T2A_MIN_UP    = 0;
localparam integer CQF_WP_T2A_MAX_UP    = 1;
localparam integer CQF_WP_TCP_ADV_DL    = 2;
localparam integer CQF_WP_T2A_MIN_CP_UL = 3;
localparam integer CQF_WP_T2A_MAX_CP_UL = 4;
localparam integer CQF_WP_TA3_MIN       = 5;
localparam integer CQF_WP_TA3_MAX       = 6;

// COUNTERS: index {plane, stream, kind} or {2'b11, global id}
localparam integer CQF_CNT_IDX_W    = 11;
localparam integer CQF_NUM_CNT      = 2048;
localparam [1:0]   CQF_PLANE_DLC    = 2'd0;
localparam [1:0]   CQF_PLANE_DLU    = 2'd1;
localparam [1:0]   CQF_PLANE_ULC    = 2'd2;
localparam [1:0]   CQF_PLANE_GLOBAL = 2'd3;
localparam [2:0]   CQF_CK_ONTIME    = 3'd0;
localparam [2:0]   CQF_CK_EARLY     = 3'd1;
localparam [2:0]   CQF_CK_LATE      = 3'd2;
localparam [2:0]   CQF_CK_CORRUPT   = 3'd3;
localparam [2:0]   CQF_CK_DUPLICATE = 3'd4;        // SEQ counters sit at stream {entry, 2'b11}
localparam [2:0]   CQF_CK_MISSING   = 3'd5;
localparam [2:0]   CQF_CK_REORDER   = 3'd6;
localparam [2:0]   CQF_CK_EXTENSION = 3'd7;
// global counter ids (low 9 bits, plane 3)
localparam [8:0]   CQF_CG_FILTER_DA    = 9'd0;
localparam [8:0]   CQF_CG_FILTER_VLAN  = 9'd1;
localparam [8:0]   CQF_CG_FILTER_ETYPE = 9'd2;
localparam [8:0]   CQF_CG_ECPRI_HDR    = 9'd3;
localparam [8:0]   CQF_CG_ECPRI_TYPE   = 9'd4;
localparam [8:0]   CQF_CG_UNKNOWN_EAXC = 9'd5;
localparam [8:0]   CQF_CG_ABORT        = 9'd6;
localparam [8:0]   CQF_CG_OVERFLOW     = 9'd7;
localparam [8:0]   CQF_CG_LENGTH       = 9'd8;
localparam [8:0]   CQF_CG_DELAY_DROP   = 9'd9;
localparam [8:0]   CQF_CG_SEQ_DU_PORT  = 9'd10;
localparam [8:0]   CQF_CG_DL_EXHAUST   = 9'd11;
localparam [8:0]   CQF_CG_DL_DESC      = 9'd12;
localparam [8:0]   CQF_CG_CTX_BUSY     = 9'd13;
localparam [8:0]   CQF_CG_CTX_SEALED   = 9'd14;
localparam [8:0]   CQF_CG_ROW_FULL     = 9'd15;
localparam [8:0]   CQF_CG_ROW_OVERLAP  = 9'd16;
localparam [8:0]   CQF_CG_ROW_STALE    = 9'd17;
localparam [8:0]   CQF_CG_UP_NOMATCH   = 9'd18;
localparam [8:0]   CQF_CG_UP_RANGE     = 9'd19;
localparam [8:0]   CQF_CG_REL_LATE     = 9'd20;
localparam [8:0]   CQF_CG_REL_MISSED   = 9'd21;
localparam [8:0]   CQF_CG_TIME_STEP    = 9'd22;
localparam [8:0]   CQF_CG_UP_DIR       = 9'd23;
localparam [8:0]   CQF_CG_UL_SECTION   = 9'd24;
localparam [8:0]   CQF_CG_UP_DUP_PRB   = 9'd25;
localparam [8:0]   CQF_CG_SEQ_SUBSEQ   = 9'd26;
localparam [8:0]   CQF_CG_UL_CAP_DROP  = 9'd27;
localparam [8:0]   CQF_CG_UL_CAP_ORDER = 9'd28;
localparam [8:0]   CQF_CG_UL_EXHAUST   = 9'd29;
localparam [8:0]   CQF_CG_TX_LOST      = 9'd30;
localparam [8:0]   CQF_CG_TX_TS_UNKNOWN = 9'd31;
localparam [8:0]   CQF_CG_DM_RX        = 9'd32;
localparam [8:0]   CQF_CG_DM_TX        = 9'd33;
localparam [8:0]   CQF_CG_DM_UNMATCHED = 9'd34;
localparam [8:0]   CQF_CG_UL_CMD_DROP  = 9'd35;
// uplink egress counts in plane 2 at streams with mu below 3
localparam [2:0]   CQF_CK_UL_SENT   = 3'd4;
localparam [2:0]   CQF_CK_UL_LATE   = 3'd5;

// INTERRUPT CAUSES
localparam integer CQF_IRQ_W         = 9;
localparam integer CQF_IRQ_TIME_STEP = 0;
localparam integer CQF_IRQ_EXHAUST   = 1;
localparam integer CQF_IRQ_OVERFLOW  = 2;
localparam integer CQF_IRQ_REL_MISS  = 3;
localparam integer CQF_IRQ_WIN_REFUSED = 4;
localparam integer CQF_IRQ_WIN_SWITCH  = 5;
localparam integer CQF_IRQ_ABORT     = 6;
localparam integer CQF_IRQ_FLUSH_DONE = 7;
localparam integer CQF_IRQ_UL_CMD_DROP = 8;

// MESSAGE HEADER, rx to win, LSB first
localparam integer CQF_MH_KIND_LO   = 0;           // [1:0]
localparam integer CQF_MH_DIR       = 2;           // dataDirection, 1 = downlink
localparam integer CQF_MH_EAXC_LO   = 3;           // [18:3] eAxC ID as received
localparam integer CQF_MH_EIDX_LO   = 19;          // [22:19] matched entry
localparam integer CQF_MH_MUMASK_LO = 23;          // [25:23] candidate numerologies
localparam integer CQF_MH_SEQ_LO    = 26;          // [33:26]
localparam integer CQF_MH_TICKET_LO = 34;          // [49:34]
localparam integer CQF_MH_ARRIVAL_LO = 50;         // [113:50] SOF in radio cycles
localparam integer CQF_MH_PTP_LO    = 114;         // [193:114] SOF as received
// A C-plane message carries the U-plane tickets issued before it in the low bits of
// the PTP field, which only delay messages read.
localparam integer CQF_MH_UTICKET_LO = 114;        // [129:114]
localparam integer CQF_MH_FRAME_LO  = 194;         // [201:194]
localparam integer CQF_MH_SUBF_LO   = 202;         // [205:202]
localparam integer CQF_MH_SLOT_LO   = 206;         // [211:206]
localparam integer CQF_MH_SYM_LO    = 212;         // [217:212] symbolId or startSymbolId
localparam integer CQF_MH_STYPE_LO  = 218;         // [225:218]
localparam integer CQF_MH_NSEC_LO   = 226;         // [233:226]
localparam integer CQF_MH_LEN_LO    = 234;         // [249:234] bytes from the first payload byte
localparam integer CQF_MH_W         = 250;

// WINDOW RESULT per numerology, appended by win
localparam integer CQF_WR_VERDICT_LO = 0;          // [1:0]
localparam integer CQF_WR_ABS_SYM_LO = 2;          // [17:2]
localparam integer CQF_WR_ABS_SLOT_LO = 18;        // [33:18]
localparam integer CQF_WR_AIR_LO    = 34;          // [65:34] air time of the reference symbol
localparam integer CQF_WR_W         = 66;
localparam integer CQF_WH_W         = CQF_MH_W + 3 * CQF_WR_W; // mu n result at CQF_MH_W + n*CQF_WR_W

// CONVERTER
localparam integer CQF_NS2CYC_LAT   = 5;

/* verilator lint_on UNUSEDPARAM */
