// Ingress constants, included inside module bodies
/* verilator lint_off UNUSEDPARAM */

// INGRESS FIFO ENTRY, LSB first
localparam integer CQF_RX_ENT_DATA_LO = 0;         // [63:0]
localparam integer CQF_RX_ENT_KEEP_LO = 64;        // [71:64]
localparam integer CQF_RX_ENT_LAST   = 72;
localparam integer CQF_RX_ENT_ABORT  = 73;         // MAC error, cut or lost frame
localparam integer CQF_RX_ENT_OVF    = 74;         // cut or lost because the FIFO was full
localparam integer CQF_RX_ENT_SOF_LO = 75;         // [154:75], first beat only
localparam integer CQF_RX_ENT_W      = 155;
localparam integer CQF_RX_AFIFO_DEPTH  = 64;
localparam integer CQF_RX_AFIFO_ADDR_W = 6;

// HEADER CAPTURE
localparam integer CQF_RX_HDR_BEATS  = 5;          // frame bytes 0 to 39
localparam integer CQF_RX_HDR_BYTES  = 40;
localparam integer CQF_RX_BEAT_CNT_W = 13;
localparam integer CQF_RX_BYTE_CNT_W = 16;
localparam integer CQF_RX_ECPRI_OFS  = 14;         // eCPRI common header, untagged
localparam integer CQF_RX_VLAN_BYTES = 4;

// PAYLOAD QUEUE ENTRY: {ok, end, keep, data}
localparam integer CQF_RX_PQ_W       = 74;
localparam integer CQF_RX_PQ_DEPTH   = 32;          // covers the checker latency of a new frame
localparam integer CQF_RX_PQ_ADDR_W  = 5;
localparam integer CQF_RX_PQ_MARGIN  = 7;          // beats in flight behind the room check

// DECISION QUEUE ENTRY: {forward, header record}
localparam integer CQF_RX_DQ_DEPTH   = 16;
localparam integer CQF_RX_DQ_ADDR_W  = 4;

// EVENT QUEUE ENTRY: {id, inc}
localparam integer CQF_RX_EV_W       = 19;
localparam integer CQF_RX_EV_DEPTH   = 8;
localparam integer CQF_RX_EV_ADDR_W  = 3;

// DROP REASONS, in check order
localparam [3:0] CQF_RX_WHY_NONE   = 4'd0;
localparam [3:0] CQF_RX_WHY_DA     = 4'd1;
localparam [3:0] CQF_RX_WHY_VLAN   = 4'd2;
localparam [3:0] CQF_RX_WHY_ETYPE  = 4'd3;
localparam [3:0] CQF_RX_WHY_HDR    = 4'd4;
localparam [3:0] CQF_RX_WHY_TYPE   = 4'd5;
localparam [3:0] CQF_RX_WHY_SUBSEQ = 4'd6;
localparam [3:0] CQF_RX_WHY_EAXC   = 4'd7;
localparam [3:0] CQF_RX_WHY_UPDIR  = 4'd8;
localparam [3:0] CQF_RX_WHY_DUP    = 4'd9;

// SEQ_ID STATE: {expected[7:0], history[31:0]} per {plane, entry, DU_port}
localparam integer CQF_RX_SEQ_W      = 40;
localparam integer CQF_RX_SEQ_HIST_W = 32;
localparam integer CQF_RX_SEQ_ADDR_W = 8;
localparam integer CQF_RX_SEQ_DEPTH  = 256;        // plane code 3 unused

/* verilator lint_on UNUSEDPARAM */
