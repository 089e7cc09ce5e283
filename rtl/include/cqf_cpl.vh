// C-plane parser and section table constants (included inside module bodies)

// Each cpl module uses a subset of these constants.
/* verilator lint_off UNUSEDPARAM */

// PARSER WORD STATES
localparam integer CPL_PS_W = 4;
localparam [3:0] CPL_PS_HDR0 = 4'd0;  // dataDirection .. startSymbolId
localparam [3:0] CPL_PS_HDR1 = 4'd1;  // numberOfSections, sectionType ..
localparam [3:0] CPL_PS_HDR2 = 4'd2;  // frameStructure, cpLength .. (types 0 and 3)
localparam [3:0] CPL_PS_SEC0 = 4'd3;
localparam [3:0] CPL_PS_SEC1 = 4'd4;
localparam [3:0] CPL_PS_SEC2 = 4'd5;  // freqOffset (type 3)
localparam [3:0] CPL_PS_EXT = 4'd6;  // extension header word
localparam [3:0] CPL_PS_SKIP = 4'd7;  // extension body
localparam [3:0] CPL_PS_DONE = 4'd8;

// SECTION TYPES
localparam [7:0] CPL_STYPE_0 = 8'd0;
localparam [7:0] CPL_STYPE_1 = 8'd1;
localparam [7:0] CPL_STYPE_3 = 8'd3;

// EXTENSION TYPES WITH A 16-BIT extLen
localparam [6:0] CPL_EXT_BFW_FLEX = 7'd11;
localparam [6:0] CPL_EXT_19 = 7'd19;
localparam [6:0] CPL_EXT_20 = 7'd20;

// SECTION WORD FIELDS, MSB FIRST ON THE WIRE
localparam integer CPL_W0_SECID_LO = 20;  // [31:20]
localparam integer CPL_W0_RB = 19;
localparam integer CPL_W0_SYMINC = 18;
localparam integer CPL_W0_START_LO = 8;  // [17:8] startPrbc
localparam integer CPL_W0_NUM_LO = 0;  // [7:0] numPrbc
localparam integer CPL_W1_REMASK_LO = 20;  // [31:20]
localparam integer CPL_W1_NSYM_LO = 16;  // [19:16]
localparam integer CPL_W1_EF = 15;
localparam integer CPL_W1_BEAM_LO = 0;  // [14:0]
localparam integer CPL_STARTPRBC_W = 10;
localparam integer CPL_NUMPRBC_W = 8;

// COUNT WIDTHS
localparam integer CPL_NSEC_W = 8;
localparam integer CPL_EXTCNT_W = 16;
localparam integer CPL_SKIP_W = 16;
localparam integer CPL_SSYM_W = 5;  // running start symbol, saturates at 31
localparam [4:0] CPL_LAST_SYM = 5'd13;

// ROW SEAL
localparam integer CPL_TIME_W = 32;  // low word of local time
localparam integer CPL_LAT_W = 20;  // LATENCY_DL
localparam integer CPL_SPAN_W = 20;  // signed, reference symbol to symbol 13 less the lead
localparam integer CPL_OFFSET_W = 22;  // signed, span less lead and latency
localparam integer CPL_SEAL_TOP_W = 8;  // seal bits kept in flops for the row sweep

// ITEM QUEUE (parser to table)
localparam integer CPL_ITEM_DEPTH = 8;
localparam integer CPL_ITEM_ADDR_W = 3;

// UPLINK ITEM QUEUE (parser to ulc)
localparam integer CPL_UL_DEPTH = 4;
localparam integer CPL_UL_ADDR_W = 2;

// MESSAGE SUMMARY QUEUE (table to events)
localparam integer CPL_SUM_DEPTH = 4;
localparam integer CPL_SUM_ADDR_W = 2;

// ROW CHECK RESULTS
localparam [1:0] CPL_RC_STORE = 2'd0;
localparam [1:0] CPL_RC_STALE = 2'd1;
localparam [1:0] CPL_RC_FULL = 2'd2;
localparam [1:0] CPL_RC_OVERLAP = 2'd3;

// TABLE STATES
localparam integer CPL_TS_W = 3;
localparam [2:0] CPL_TS_IDLE = 3'd0;
localparam [2:0] CPL_TS_READ = 3'd1;
localparam [2:0] CPL_TS_LOAD = 3'd2;
localparam [2:0] CPL_TS_RUN = 3'd3;
localparam [2:0] CPL_TS_WRITE = 3'd4;
localparam [2:0] CPL_TS_FIN = 3'd5;
localparam [2:0] CPL_TS_CHECK = 3'd6;

localparam integer CPL_ROW_W = CQF_ROW_SECTIONS * CQF_ENTRY_W;
localparam integer CPL_EV_INC_MAX = 255;

/* verilator lint_on UNUSEDPARAM */
