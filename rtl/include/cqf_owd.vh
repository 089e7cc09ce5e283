// Delay measurement constants, included inside module bodies
/* verilator lint_off UNUSEDPARAM */

// ACTION TYPES
localparam [7:0]  CQF_DM_REQ        = 8'h00;
localparam [7:0]  CQF_DM_REQ_FUP    = 8'h01;
localparam [7:0]  CQF_DM_RESP       = 8'h02;
localparam [7:0]  CQF_DM_REMOTE     = 8'h03;
localparam [7:0]  CQF_DM_REMOTE_FUP = 8'h04;
localparam [7:0]  CQF_DM_FUP        = 8'h05;

// MESSAGE
localparam integer CQF_DM_BYTES     = 20;          // measurementId to compensationValue
localparam integer CQF_DM_FRAME_BYTES = 60;
localparam integer CQF_DM_BEATS     = 8;

// LAUNCH GRID
localparam [63:0] CQF_DM_LEAD       = 64'd3583;    // 2,048 cycles plus one grid step less one
localparam [31:0] CQF_DM_GRID       = 32'd1536;    // cycles per 3,125 ns
localparam [31:0] CQF_DM_GRID_SEC   = 32'd320000;  // grid steps per second
localparam [31:0] CQF_DM_GRID_NS    = 32'd3125;
localparam integer CQF_DM_HOLD      = 4096;        // cycles ahead of a launch with no other start

// PER-ID STATE, LSB first
localparam integer CQF_DM_ST_T1_LO  = 0;           // [79:0] egress time of the Request
localparam integer CQF_DM_ST_KNOWN  = 80;
localparam integer CQF_DM_ST_WAIT   = 81;
localparam integer CQF_DM_ST_GEN_LO = 82;          // [85:82] measurement generation
localparam integer CQF_DM_GEN_W     = 4;           // twice the frames out, so a generation is never reused while out
localparam integer CQF_DM_ST_W      = 86;

// RESULT, LSB first: last, minimum, maximum, count
localparam integer CQF_DM_RES_W     = 128;

// OUTSTANDING FRAMES: {request, two step, generation, id}
localparam integer CQF_DM_OUT_W     = 14;
localparam integer CQF_DM_OUTST     = 8;
localparam integer CQF_DM_OUTST_W   = 3;

/* verilator lint_on UNUSEDPARAM */
