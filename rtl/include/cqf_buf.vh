// Buffer widths, encodings and limits

// Each module of the unit uses only part of these.
/* verilator lint_off UNUSEDPARAM */

// ADMISSION CODES
localparam [2:0] BUF_RSP_OK = 3'd0;
localparam [2:0] BUF_RSP_EXHAUST = 3'd1;
localparam [2:0] BUF_RSP_DESC_EMPTY = 3'd2;
localparam [2:0] BUF_RSP_DESC_LIMIT = 3'd3;
localparam [2:0] BUF_RSP_CTX_BUSY = 3'd4;
localparam [2:0] BUF_RSP_CTX_SEALED = 3'd5;

// CONTEXT STATES
localparam [1:0] BUF_CTX_FREE = 2'd0;
localparam [1:0] BUF_CTX_OPEN = 2'd1;
localparam [1:0] BUF_CTX_SEALED = 2'd2;

// COMMAND KINDS
localparam [1:0] BUF_CMD_OPEN = 2'd0;
localparam [1:0] BUF_CMD_END = 2'd1;
localparam [1:0] BUF_CMD_SEAL = 2'd2;
localparam [1:0] BUF_CMD_FREE = 2'd3;

// FIELD WIDTHS
localparam integer BUF_TAG_W = 16;
localparam integer BUF_BYTES_W = 14;
localparam integer BUF_FDESC_W = 53;  // descriptor as written by the writer
localparam integer BUF_RDESC_W = 80;  // {bytes, first block, descriptor}
localparam integer BUF_NEED_W = 9;  // blocks of one fragment, up to 256
localparam integer BUF_CCNT_W = 7;  // descriptors of one context, up to 64
localparam integer BUF_TOT_W = 14;  // totals with one bit of headroom
localparam integer BUF_BEATS_BLK = 8;
localparam integer BUF_BEAT_IDX_W = 3;
localparam integer BUF_BLK_SHIFT = 6;  // log2 of the block size in bytes

// WRITER
localparam integer BUF_PEND = 512;  // admitted fragments that may wait for an end
localparam integer BUF_PEND_W = 9;
localparam integer BUF_RING = 1024;  // ring slots, waiting fragments and ended ones not yet linked
localparam integer BUF_RING_W = 10;
localparam integer BUF_MARKS = 8;  // ends whose fragments are still being linked
localparam integer BUF_MARKS_W = 3;
localparam integer BUF_CMDQ_DEPTH = 4;
localparam integer BUF_CMDQ_AW = 2;

// RING RECORDS, LSB first
localparam integer BUF_RO_DESC_LO = 0;  // [52:0]
localparam integer BUF_RO_BYTES_LO = 53;  // [66:53]
localparam integer BUF_RO_NEED_LO = 67;  // [75:67]
localparam integer BUF_RO_GEN_LO = 76;  // [86:76]
localparam integer BUF_RO_CTX_LO = 87;  // [96:87]
localparam integer BUF_RO_W = 97;  // written at admission
localparam integer BUF_RD_DIDX_LO = 0;  // [10:0]
localparam integer BUF_RD_LAST_LO = 11;  // [23:11]
localparam integer BUF_RD_FIRST_LO = 24;  // [36:24]
localparam integer BUF_RD_W = 37;  // written with the last beat
localparam integer BUF_BG_SLOW = 0;  // fragment flags of a record taken for linking
localparam integer BUF_BG_COMMIT = 1;
localparam integer BUF_BG_LAST = 2;
localparam integer BUF_BG_VOID = 3;  // an end that was settled whole, nothing left to link
localparam integer BUF_BG_FLAGS = 4;
localparam integer BUF_BG_W = BUF_RO_W + BUF_RD_W + BUF_BG_FLAGS;

// CREDITS
localparam [31:0] CQF_CREDIT_MARGIN = 32'd65536;  // returned without an open this long after due

// STALE CONTEXTS
localparam [31:0] BUF_STALE_CYC = 32'd2048;  // an open context this long past its release is dropped
localparam integer BUF_SWEEP_SHARE = 4;  // the sweep takes at least one engine cycle in four

// FLUSH
localparam [31:0] BUF_FLUSH_CREDIT_CYC = 32'd16384;  // flush credit due after the disabling write
localparam integer BUF_EV_MASK_LO = 0;  // [2:0] numerologies disabled
localparam integer BUF_EV_ENTRY_LO = 3;  // [6:3]
localparam integer BUF_EV_DUE_LO = 7;  // [38:7]
localparam integer BUF_EV_W = 39;
localparam integer BUF_EVQ_DEPTH = 64;
localparam integer BUF_EVQ_AW = 6;
localparam integer BUF_FC_DUE_LO = 0;  // [31:0]
localparam integer BUF_FC_BLK_LO = 32;  // [44:32]
localparam integer BUF_FC_DESC_LO = 45;  // [56:45]
localparam integer BUF_FC_W = 57;
localparam integer BUF_FLQ_DEPTH = 64;  // flush credits not yet returned
localparam integer BUF_FLQ_AW = 6;

// COMMAND, LSB first
localparam integer BUF_CM_COMMIT = 0;  // end: commit, free: flush pass, seal: walk again
localparam integer BUF_CM_DESC_LO = 1;  // [53:1]
localparam integer BUF_CM_BYTES_LO = 54;  // [67:54]
localparam integer BUF_CM_TIME_LO = 68;  // [99:68] arrival, release or deadline cycle
localparam integer BUF_CM_TAG_LO = 100;  // [115:100]
localparam integer BUF_CM_CTX_LO = 116;  // [125:116]
localparam integer BUF_CM_KIND_LO = 126;  // [127:126]
localparam integer BUF_CM_REL_LO = 128;  // [159:128] open: release cycle of the symbol
localparam integer BUF_CMD_W = 160;

// CONTEXT RECORD, LSB first
localparam integer BUF_CX_STATE_LO = 0;  // [1:0]
localparam integer BUF_CX_TAG_LO = 2;  // [17:2]
localparam integer BUF_CX_CNT_LO = 18;  // [24:18] admitted descriptors, pending included
localparam integer BUF_CX_RES_LO = 25;  // [37:25] reserved blocks not yet in a queued credit
localparam integer BUF_CX_DCNT_LO = 38;  // [44:38] committed descriptors
localparam integer BUF_CX_DHEAD_LO = 45;  // [55:45]
localparam integer BUF_CX_DTAIL_LO = 56;  // [66:56]
localparam integer BUF_CX_BHEAD_LO = 67;  // [79:67]
localparam integer BUF_CX_BTAIL_LO = 80;  // [92:80]
localparam integer BUF_CX_CHAIN_LO = 93;  // [105:93] committed blocks
localparam integer BUF_CX_GEN_LO = 106;  // [116:106] counts seals, flushes and drops of the context
localparam integer BUF_CX_SCNT_LO = 117;  // [123:117] descriptors already in a queued credit
localparam integer BUF_CX_W = 124;
// A sealed context can take data again after a backward step. Its new descriptors are
// CNT minus SCNT and its new blocks RES, until an again walk adds them to the seal's
// queued credit or a flush moves them to the flush credit.
// The count must not come back to a fragment's value while the fragment is in the pending
// ring. Each seal or flush after the first needs another admission to the context (an
// again walk, a flush of a sealed context or a free counts only when new data came), and
// the ring holds at most 1,024 fragments, so 11 bits never wrap within one lifetime.
localparam integer BUF_GEN_W = 11;

// CREDIT TAG OF A SEALED CONTEXT, LSB first
// {queued, slot} as the release unit gets it, then two bits of the buffer's own.
localparam integer BUF_TG_OWN = 12;  // an again walk's credit, unknown to the release unit
localparam integer BUF_TG_LEFT = 13;  // a free left that credit for the flush pass to void
localparam integer BUF_TG_W = 14;
localparam [31:0] BUF_FAR_CREDIT_CYC = 32'd16383;  // new data freed after a step back of 2^29

// CREDIT, LSB first
localparam integer BUF_CR_DUE_LO = 0;  // [31:0]
localparam integer BUF_CR_BLK_LO = 32;  // [44:32]
localparam integer BUF_CR_DESC_LO = 45;  // [54:45], one end may hold every waiting fragment
localparam integer BUF_CR_DESC_W = 10;
localparam integer BUF_CR_W = 55;

/* verilator lint_on UNUSEDPARAM */
