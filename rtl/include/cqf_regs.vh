// Register offsets (byte addresses on the APB port)

// Only csr uses most of these.
/* verilator lint_off UNUSEDPARAM */

localparam [15:0] CQF_REG_ID            = 16'h0000;
localparam [15:0] CQF_REG_CTRL          = 16'h0004;
localparam [15:0] CQF_REG_STATUS        = 16'h0008;
localparam [15:0] CQF_REG_IRQ_STATUS    = 16'h0010;
localparam [15:0] CQF_REG_IRQ_ENABLE    = 16'h0014;
localparam [15:0] CQF_REG_MAC_DA_LO     = 16'h0020;
localparam [15:0] CQF_REG_MAC_DA_HI     = 16'h0024;
localparam [15:0] CQF_REG_ETHERTYPE     = 16'h0028;
localparam [15:0] CQF_REG_VLAN_CTRL     = 16'h002C;
localparam [15:0] CQF_REG_VLAN_VID0     = 16'h0030;
localparam [15:0] CQF_REG_EAXC_FIELDS   = 16'h0040;
localparam [15:0] CQF_REG_EPOCH_LO      = 16'h0050;
localparam [15:0] CQF_REG_EPOCH_HI      = 16'h0054;
localparam [15:0] CQF_REG_T2A_MIN_UP    = 16'h0060;
localparam [15:0] CQF_REG_T2A_MAX_UP    = 16'h0064;
localparam [15:0] CQF_REG_TCP_ADV_DL    = 16'h0068;
localparam [15:0] CQF_REG_T2A_MIN_CP_UL = 16'h006C;
localparam [15:0] CQF_REG_T2A_MAX_CP_UL = 16'h0070;
localparam [15:0] CQF_REG_TA3_MIN       = 16'h0074;
localparam [15:0] CQF_REG_TA3_MAX       = 16'h0078;
localparam [15:0] CQF_REG_WIN_CTRL      = 16'h007C;
localparam [15:0] CQF_REG_TIME_LO       = 16'h0080;
localparam [15:0] CQF_REG_TIME_HI       = 16'h0084;
localparam [15:0] CQF_REG_TIME_STEP_LO  = 16'h0088;
localparam [15:0] CQF_REG_TIME_STEP_HI  = 16'h008C;
localparam [15:0] CQF_REG_BUF_STATUS    = 16'h0090;
localparam [15:0] CQF_REG_UL_BUF_STATUS = 16'h0094;
localparam [15:0] CQF_REG_DL_FLUSH      = 16'h0098;
localparam [15:0] CQF_REG_MAC_SA_LO     = 16'h00A0;
localparam [15:0] CQF_REG_MAC_SA_HI     = 16'h00A4;
localparam [15:0] CQF_REG_UL_DA_LO      = 16'h00A8;
localparam [15:0] CQF_REG_UL_DA_HI      = 16'h00AC;
localparam [15:0] CQF_REG_UL_VLAN       = 16'h00B0;
localparam [15:0] CQF_REG_UL_MTU        = 16'h00B4;
localparam [15:0] CQF_REG_DM_START      = 16'h00C0;
localparam [15:0] CQF_REG_DM_RX_DELAY   = 16'h00C4;
localparam [15:0] CQF_REG_DM_RESP_COMP_LO = 16'h00C8;
localparam [15:0] CQF_REG_DM_RESP_COMP_HI = 16'h00CC;
localparam [15:0] CQF_REG_DM_REQ_COMP_LO  = 16'h00D0;
localparam [15:0] CQF_REG_DM_REQ_COMP_HI  = 16'h00D4;
localparam [15:0] CQF_REG_EAXC_DL0      = 16'h0100;
localparam [15:0] CQF_REG_EAXC_UL0      = 16'h0140;
localparam [15:0] CQF_REG_STREAM_DL0    = 16'h0400;
localparam [15:0] CQF_REG_LATENCY_DL0   = 16'h0500;
localparam [15:0] CQF_REG_STREAM_UL0    = 16'h0600;
localparam [15:0] CQF_REG_COUNTER0      = 16'h2000;
localparam [15:0] CQF_REG_DM_RESULT0    = 16'h4000;

localparam [31:0] CQF_ID_VALUE          = 32'h43514601;

// register fields
localparam integer CQF_EAXC_F_EN        = 16;
localparam integer CQF_EAXC_F_MUMASK_LO = 17;
localparam integer CQF_EAXC_F_DEFMU_LO  = 20;
localparam integer CQF_EAXC_F_UPCOMP    = 22;
localparam integer CQF_EAXC_F_STATIC_LO = 24;
localparam integer CQF_STREAM_F_EN      = 31;
localparam integer CQF_LATENCY_W        = 20;
localparam integer CQF_UL_VLAN_F_EN     = 16;
localparam [13:0]  CQF_UL_MTU_RESET     = 14'd1500;
localparam [13:0]  CQF_UL_MTU_MIN       = 14'd1500;
localparam [13:0]  CQF_UL_MTU_MAX       = 14'd9000;

/* verilator lint_on UNUSEDPARAM */
