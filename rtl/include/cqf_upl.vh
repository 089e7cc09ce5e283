// Local widths and record layouts of the downlink U-plane unit

// BYTE WINDOW
localparam integer UPL_RING_BYTES = 64;  // storage of a 32-byte window, written ahead of the push
localparam integer UPL_BEAT_BYTES = 8;
localparam integer UPL_BEAT_W = 74;  // {data, keep, last, ok}
localparam [5:0] UPL_WIN_ROOM = 6'd24;  // bytes left after a take that still let a beat in
localparam [5:0] UPL_BEAT_COUNT = 6'd8;  // a beat against the window count
localparam [13:0] UPL_BEAT_REMAIN = 14'd8;  // a beat against a byte count
localparam [5:0] UPL_SIZE_SKIP = 6'd24;  // data bytes skipped while the size is worked out

// MESSAGE LAYOUT
localparam [5:0] UPL_APP_HDR_BYTES = 6'd4;
localparam [2:0] UPL_SEC_HDR_BYTES = 3'd4;
localparam [2:0] UPL_SEC_COMP_HDR_BYTES = 3'd6;  // with udCompHdr and its reserved byte
localparam integer UPL_PRB_BYTES_U16 = 48;
localparam integer UPL_HDR_LEN_W = 3;
localparam integer UPL_SIZE_W = 6;  // bytes per PRB, 25 to 49
localparam integer UPL_BYTES_W = 14;
localparam integer UPL_NPRB_W = 10;  // parsed startPrbu and PRB counts
localparam integer UPL_SEC_NUM_W = 8;  // numPrbu field

// OCCUPANCY MAP
localparam integer UPL_MAP_W = 273;  // one bit per PRB of a context
localparam integer UPL_OCC_W = 32 + 273;  // {release, map}

// SECTION RECORDS, parse to resolve
localparam integer UPL_REC_W = 96;
localparam integer UPL_REC_TYPE_LO = 62;
localparam [1:0] UPL_REC_MSG = 2'd0;
localparam [1:0] UPL_REC_SEC = 2'd1;
localparam [1:0] UPL_REC_END = 2'd2;
// message record
localparam integer UPL_RM_RELEASE_LO = 64;  // [95:64]
localparam integer UPL_RM_CTX_LO = 52;  // [61:52]
localparam integer UPL_RM_TAG_LO = 36;  // [51:36]
localparam integer UPL_RM_SOF_LO = 4;  // [35:4]
localparam integer UPL_RM_KIND_LO = 1;  // [3:1]
localparam integer UPL_RM_ONTIME = 0;
// section record
localparam integer UPL_RS_START_LO = 52;  // [61:52] startPrbu
localparam integer UPL_RS_NUM_LO = 42;  // [51:42] resolved PRB count
localparam integer UPL_RS_COMP_LO = 34;  // [41:34]
localparam integer UPL_RS_SIZE_LO = 28;  // [33:28]
localparam integer UPL_RS_HDR_LO = 25;  // [27:25]
localparam integer UPL_RS_BYTES_LO = 11;  // [24:11] PRB data bytes
localparam integer UPL_RS_LOOKUP = 10;  // a lookup response goes with it
// end record
localparam integer UPL_RE_CORRUPT = 0;

// LOOKUP RESPONSES
localparam integer UPL_RSP_W = 91;  // {hit, entry}
localparam integer UPL_RSP_DEPTH = 8;
localparam integer UPL_RSP_ADDR_W = 3;

// OPS, resolve to move
localparam integer UPL_OP_W = 109;
localparam integer UPL_OP_TYPE_LO = 75;
localparam integer UPL_OP_BYTES_LO = 61;  // [74:61]
localparam integer UPL_OP_LEAD_LO = 53;  // [55:53] header bytes ahead of a fragment
localparam [1:0] UPL_OP_BEGIN = 2'd0;
localparam [1:0] UPL_OP_SKIP = 2'd1;
localparam [1:0] UPL_OP_FRAG = 2'd2;
localparam [1:0] UPL_OP_END = 2'd3;
// begin op
localparam integer UPL_OB_RELEASE_LO = 77;  // [108:77]
localparam integer UPL_OB_CTX_LO = 51;  // [60:51]
localparam integer UPL_OB_TAG_LO = 35;  // [50:35]
localparam integer UPL_OB_SOF_LO = 3;  // [34:3]
localparam integer UPL_OB_KIND_LO = 0;  // [2:0]
// fragment op carries the descriptor in [52:0]
localparam integer UPL_DESC_W = 53;
// end op
localparam integer UPL_OE_CORRUPT = 42;
localparam integer UPL_OE_NOMATCH_LO = 28;  // [41:28]
localparam integer UPL_OE_RANGE_LO = 14;  // [27:14]
localparam integer UPL_OE_DUP_LO = 0;  // [13:0]

// EVENTS
localparam integer UPL_EVCNT_W = 14;  // per-message event counts
localparam integer UPL_EV_KINDS = 7;  // nomatch, range, dup, exhaust, desc, busy, sealed
localparam integer UPL_EV_FIFO_W = 19;  // {id, inc}
localparam integer UPL_EVK_NOMATCH = 0;  // per-message count slots
localparam integer UPL_EVK_RANGE = 1;
localparam integer UPL_EVK_DUP = 2;
localparam integer UPL_EVK_EXHAUST = 3;
localparam integer UPL_EVK_DESC = 4;
localparam integer UPL_EVK_BUSY = 5;
localparam integer UPL_EVK_SEALED = 6;
localparam [7:0] UPL_EV_INC_MAX = 8'd255;

// FIFO SIZES
localparam integer UPL_BEAT_DEPTH = 32;
localparam integer UPL_BEAT_ADDR_W = 5;
localparam integer UPL_REC_DEPTH = 8;
localparam integer UPL_REC_ADDR_W = 3;
localparam integer UPL_OP_DEPTH = 8;
localparam integer UPL_OP_ADDR_W = 3;
localparam integer UPL_QUEUE_W = 19;  // {type, lead, bytes}, open stage to data stage
localparam integer UPL_QUEUE_DEPTH = 8;
localparam integer UPL_QUEUE_ADDR_W = 3;
localparam integer UPL_FLIGHT_DEPTH = 8;  // fragments opened and not yet moved
localparam integer UPL_FLIGHT_ADDR_W = 3;
localparam integer UPL_MSG_DEPTH = 4;  // ended messages, open stage to data stage
localparam integer UPL_MSG_ADDR_W = 2;

// buffer response codes
localparam [2:0] UPL_WR_ADMIT = 3'd0;
localparam [2:0] UPL_WR_NO_BLOCK = 3'd1;
localparam [2:0] UPL_WR_NO_DESC = 3'd2;
localparam [2:0] UPL_WR_CTX_DESC = 3'd3;
localparam [2:0] UPL_WR_CTX_BUSY = 3'd4;
localparam [2:0] UPL_WR_CTX_SEALED = 3'd5;
