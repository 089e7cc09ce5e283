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
localparam [63:0] CQF_DM_LEAD       = 64'd5631;    // 4,096 cycles plus one grid step less one
localparam [63:0] CQF_DM_LEAD_LATE  = 64'd3839;    // 2,304 cycles after the take, plus one grid step less one
localparam [31:0] CQF_DM_AGE_MAX    = 32'd1792;    // start age above which the take time decides
localparam [31:0] CQF_DM_GRID       = 32'd1536;    // cycles per 3,125 ns
localparam [31:0] CQF_DM_GRID_SEC   = 32'd320000;  // grid steps per second
localparam [31:0] CQF_DM_GRID_NS    = 32'd3125;
localparam [63:0] CQF_DM_SPACING    = 64'd11;      // grid steps from one launch to the next, at least
localparam [31:0] CQF_DM_SLACK      = 32'd64;      // cycles after a launch that its Request may still start

// PER-ID STATE, LSB first
localparam integer CQF_DM_ST_T1_LO  = 0;           // [79:0] egress time of the Request
localparam integer CQF_DM_ST_KNOWN  = 80;
localparam integer CQF_DM_ST_WAIT   = 81;
localparam integer CQF_DM_ST_GEN_LO = 82;          // [85:82] measurement generation
localparam integer CQF_DM_GEN_W     = 4;           // twice the frames out, so a generation is never reused while out
localparam integer CQF_DM_ST_KEPT   = 86;          // a Response waits for the egress time
localparam integer CQF_DM_ST_W      = 87;

// KEPT RESPONSE, LSB first
localparam integer CQF_DM_KP_CV_LO  = 0;           // [63:0] compensationValue
localparam integer CQF_DM_KP_T2_LO  = 64;          // [143:64] timeStamp
localparam integer CQF_DM_KP_SOF_LO = 144;         // [223:144] ingress time
localparam integer CQF_DM_KP_W      = 224;

// RESULT, LSB first: last, minimum, maximum, count
localparam integer CQF_DM_RES_W     = 128;

// OUTSTANDING FRAMES: answers {request, two step, generation, id}, launches {generation, id}
localparam integer CQF_DM_OUT_W     = 14;
localparam integer CQF_DM_OUTST     = 8;           // delay frames in tx at most, both lanes
localparam integer CQF_DM_OUTST_W   = 3;
localparam integer CQF_DM_LOUT_W    = 12;
localparam integer CQF_DM_LOUTST    = 2;           // the last launch's report can still be due at the next
localparam integer CQF_DM_LOUTST_W  = 1;

// START QUEUE: {two step, id, start time}
localparam integer CQF_DM_START_W   = 73;
localparam integer CQF_DM_STARTS    = 4;
localparam integer CQF_DM_START_DEPTH = 8;         // room for pushes judged before a concurrent write lands
localparam integer CQF_DM_START_ADDR_W = 3;

/* verilator lint_on UNUSEDPARAM */
