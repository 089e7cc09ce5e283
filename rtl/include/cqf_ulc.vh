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

// COUNTS
localparam integer ULC_CNT_W        = 8;           // per message, up to 255 sections
localparam integer ULC_LK_LAT       = 2;           // lookup request to response, cycles

/* verilator lint_on UNUSEDPARAM */
