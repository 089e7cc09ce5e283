// Uplink section table constants (included inside module bodies)

// Each ulc module uses a subset of these constants.
/* verilator lint_off UNUSEDPARAM */

// ROW ENTRY IN THE RAM, LSB first: the capture's CQF_US_* fields, then the
// symbols and the valid bit. beamId and freqOffset are only needed by the
// section commands and stay in the working row.
localparam integer ULC_EN_SSYM_LO   = 50;          // [53:50] start symbol after symInc
localparam integer ULC_EN_NSYM_LO   = 54;          // [57:54] numSymbol
localparam integer ULC_EN_VALID     = 58;
localparam integer ULC_EN_W         = 59;
localparam integer ULC_ROW_W        = 32 * ULC_EN_W;

// TABLE STATES
localparam integer ULC_TS_W         = 3;
localparam [2:0]   ULC_TS_IDLE      = 3'd0;        // no message open
localparam [2:0]   ULC_TS_READ      = 3'd1;        // row read on the RAM port
localparam [2:0]   ULC_TS_LOAD      = 3'd2;        // row into the working copy
localparam [2:0]   ULC_TS_RUN       = 3'd3;        // sections checked, end awaited
localparam [2:0]   ULC_TS_WRITE     = 3'd4;        // row write on the RAM port
localparam [2:0]   ULC_TS_CMD       = 3'd5;        // stored sections sent on ulcmd

// ROW CHECK RESULTS
localparam [1:0]   ULC_RC_STORE     = 2'd0;
localparam [1:0]   ULC_RC_STALE     = 2'd1;
localparam [1:0]   ULC_RC_FULL      = 2'd2;
localparam [1:0]   ULC_RC_OVERLAP   = 2'd3;

// SECTION COMMAND, queued for ulcmd_*, LSB first
localparam integer ULC_CMD_REMASK_LO = 0;          // [11:0]
localparam integer ULC_CMD_NUM_LO    = 12;         // [20:12] resolved PRB count
localparam integer ULC_CMD_START_LO  = 21;         // [29:21] startPrbc
localparam integer ULC_CMD_SECID_LO  = 30;         // [41:30]
localparam integer ULC_CMD_SSYM_LO   = 42;         // [45:42] start symbol after symInc
localparam integer ULC_CMD_NSYM_LO   = 46;         // [49:46] numSymbol
localparam integer ULC_CMD_BEAM_LO   = 50;         // [64:50]
localparam integer ULC_CMD_FOFF_LO   = 65;         // [88:65] freqOffset
localparam integer ULC_CMD_CPLEN_LO  = 89;         // [104:89] cpLength
localparam integer ULC_CMD_TOFF_LO   = 105;        // [120:105] timeOffset
localparam integer ULC_CMD_FSTR_LO   = 121;        // [128:121] frameStructure
localparam integer ULC_CMD_SLOT_LO   = 129;        // [132:129]
localparam integer ULC_CMD_SUBF_LO   = 133;        // [136:133]
localparam integer ULC_CMD_FRAME_LO  = 137;        // [144:137]
localparam integer ULC_CMD_STREAM_LO = 145;        // [150:145]
localparam integer ULC_CMD_TYPE3     = 151;        // section type 3, else 1
localparam integer ULC_CMD_W         = 152;
localparam integer ULC_CMD_DEPTH     = 16;
localparam integer ULC_CMD_ADDR_W    = 4;

// PRACH EXTENSION
localparam integer ULC_EXT_W        = 5;           // extension, slots
localparam integer ULC_EXT_MAX      = 31;
localparam integer ULC_SPAN_W       = 6;           // row life, 2 + extension
localparam [5:0]   ULC_SPAN_BASE    = 6'd2;
localparam integer ULC_TC_W         = 17;          // timeOffset + cpLength
localparam integer ULC_OCC_W        = 19;          // numSymbol * PRACH symbol
localparam integer ULC_S_W          = 20;          // occasion end, samples
localparam integer ULC_SLOT_SAMPLES = 30720;       // slot at mu 0

// COUNTS
localparam integer ULC_CNT_W        = 8;           // per message, up to 255 sections
localparam integer ULC_LK_LAT       = 2;           // lookup request to response, cycles

// EPOCH WRITE
localparam integer ULC_EPOCH_HOLD   = 1024;        // cycles with no live row, strobe included
localparam integer ULC_HOLD_W       = 10;

/* verilator lint_on UNUSEDPARAM */
