// Local constants of the register unit

// Each csr module uses a subset of these constants.
/* verilator lint_off UNUSEDPARAM */

// EVENT PORTS
localparam integer CSR_NUM_EV    = 9;              // rx, time, cpl, upl, rel, owd, ulc, cap, tx
localparam integer CSR_EV_IDX_W  = 4;
localparam [3:0]   CSR_LAST_EV   = 4'd8;
localparam integer CSR_EV_INC_W  = 8;
localparam integer CSR_CNT_W     = 32;

// INTERRUPTS
localparam integer CSR_NUM_IRQ   = 9;

// DOWNLINK FLUSH
localparam [1:0]   CSR_FLUSH_SETTLE = 2'd3;  // cycles before the units' busy flags are trusted

// EPOCH HOLD
localparam integer CSR_EPOCH_HOLD_W = 14;
localparam [13:0]  CSR_EPOCH_HOLD   = 14'd12334;  // zero at W + 12,335, enabled again from W + 12,336

// WRITABLE FIELDS AND RESET VALUES
localparam [31:0] CSR_EAXC_MASK       = 32'hFF7F_FFFF;
localparam [31:0] CSR_VLAN_CTRL_RESET = 32'h0000_0001;
localparam [15:0] CSR_EAXC_FIELDS_RESET = 16'h8440;
localparam integer CSR_VLAN_CTRL_TAGGED = 1;
localparam integer CSR_VLAN_CTRL_VIDEN_LO = 4;
localparam integer CSR_VID_W     = 12;
localparam integer CSR_NUM_VID   = 4;
localparam integer CSR_WIN_CTRL_COMMIT  = 0;
localparam integer CSR_WIN_CTRL_PENDING = 1;
localparam integer CSR_WIN_CTRL_REFUSED = 2;
localparam integer CSR_STATUS_VALID   = 0;
localparam integer CSR_STATUS_PENDING = 1;
localparam integer CSR_BUF_PEAK_LO    = 16;
localparam [2:0]  CSR_MU_RESERVED     = 3'd3;
localparam integer CSR_UL_VLAN_W      = 17;          // [11:0] VID, [15:13] PCP, [16] enable
localparam integer CSR_UL_VLAN_PCP_LO = 13;
localparam [16:0] CSR_UL_VLAN_MASK    = 17'h1_EFFF;

// WINDOW LIMITS, cycles, indexed by the highest enabled numerology
localparam [31:0] CSR_LIM_MAX_UP_MU0  = 32'd491008;  // 14 symbols
localparam [31:0] CSR_LIM_MAX_UP_MU1  = 32'd245504;
localparam [31:0] CSR_LIM_MAX_UP_MU2  = 32'd122752;
localparam [32:0] CSR_LIM_CP_SUM_MU0  = 33'd1473024; // 42 symbols
localparam [32:0] CSR_LIM_CP_SUM_MU1  = 33'd736512;
localparam [32:0] CSR_LIM_CP_SUM_MU2  = 33'd368256;
localparam [31:0] CSR_LIM_CP_UL_MU0   = 32'd983040;  // two slots
localparam [31:0] CSR_LIM_CP_UL_MU1   = 32'd491520;
localparam [31:0] CSR_LIM_CP_UL_MU2   = 32'd245760;
localparam [31:0] CSR_LIM_TA3_MU0     = 32'd552960;  // 16 symbols less the credit delay
localparam [31:0] CSR_LIM_TA3_MU1     = 32'd272384;
localparam [31:0] CSR_LIM_TA3_MU2     = 32'd132096;

// WINDOW COMMIT STATES
localparam [2:0] CSR_WS_IDLE   = 3'd0;
localparam [2:0] CSR_WS_SCAN   = 3'd1;
localparam [2:0] CSR_WS_LIMIT  = 3'd2;
localparam [2:0] CSR_WS_DECIDE = 3'd3;
localparam [2:0] CSR_WS_ARMED  = 3'd4;

/* verilator lint_on UNUSEDPARAM */
