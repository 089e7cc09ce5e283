// Local constants of the release unit (included inside module bodies)

// SCHEDULER
localparam [31:0]  REL_START_GAP_CYC = 32'd4096;   // first release after enable or timeline valid
localparam [31:0]  REL_HORIZON_CYC  = 32'd96;      // one sweep plus pipeline and stall margin
localparam integer REL_STAMP_W      = 8;           // visit distance from an enable edge
localparam [31:0]  REL_TREE_LAT     = 32'd7;       // slot change to the root of the earliest-slot tree
localparam [31:0]  REL_PEND_GAP_CYC = 32'd8192;    // below the shortest symbol
localparam [5:0]   REL_MU_INVALID   = 6'd3;
localparam [15:0]  REL_FLUSH_SYMS   = 16'd16;      // symbols past a restart floor that may hold data
localparam [31:0]  REL_QUIET_CYC    = 32'd2048;    // unreleased symbols from here past a restart are sealed
localparam [31:0]  REL_WITHDRAW_CYC = 32'd32;      // least seal lead of a job withdrawn at a restart
localparam [31:0]  REL_STEP_OPEN_CYC = 32'd65536;  // step window kept past the restart, over a symbol
localparam integer REL_FAR_STEP_BIT = 30;          // a step of 2^30 cycles or more either way is far
localparam integer REL_DROP_STEP_BIT = 29;         // a step back of 2^29 or more drops the held data
localparam [31:0]  REL_DROP_DUE_CYC = 32'd16384;   // credit of a dropped symbol after the step's 1PPS
localparam [31:0]  REL_SEAL_BACK_CYC = 32'h1000_0000;  // a seal this far behind the last is a drop
localparam [15:0]  REL_STEP_MISS_MAX = 16'd65535;  // symbols a step counts per stream at most

// SCHEDULER ACTIONS, one per visit
localparam [3:0]   REL_ACT_NONE     = 4'd0;
localparam [3:0]   REL_ACT_OFF      = 4'd1;
localparam [3:0]   REL_ACT_START    = 4'd2;
localparam [3:0]   REL_ACT_FOUND    = 4'd3;
localparam [3:0]   REL_ACT_JUMP     = 4'd4;
localparam [3:0]   REL_ACT_STEP     = 4'd5;
localparam [3:0]   REL_ACT_RELEASE  = 4'd6;
localparam [3:0]   REL_ACT_SKIP     = 4'd7;
localparam [3:0]   REL_ACT_LEAP     = 4'd8;
localparam [3:0]   REL_ACT_RESUME   = 4'd9;
localparam [3:0]   REL_ACT_TAIL     = 4'd10;
localparam [3:0]   REL_ACT_REJOIN   = 4'd11;
localparam [3:0]   REL_ACT_UNDRAIN  = 4'd12;
localparam [3:0]   REL_ACT_PLACE    = 4'd13;

// STREAM STATE, LSB first
localparam integer REL_ST_SYMBOL_LO = 0;           // [3:0]
localparam integer REL_ST_SLOT_LO   = 4;           // [7:4]
localparam integer REL_ST_SUBF_LO   = 8;           // [11:8]
localparam integer REL_ST_FRAME_LO  = 12;          // [19:12]
localparam integer REL_ST_POS_LO    = 20;          // [25:20]
localparam integer REL_ST_AIR_LO    = 26;          // [57:26]
localparam integer REL_ST_SLOTABS_LO = 58;         // [73:58]
localparam integer REL_ST_ABS_LO    = 74;          // [89:74]
localparam integer REL_ST_POSITION_W = 90;         // [89:0] the fields above
localparam integer REL_ST_TARGET_LO = 90;          // [121:90] earliest air time while seeking
localparam integer REL_ST_FLOOR_LO  = 122;         // [137:122] first symbol of the step's pass, or leap end
localparam integer REL_ST_PASS      = 138;         // the seek passes over the symbols of a step
localparam integer REL_ST_SEEK      = 139;
localparam integer REL_ST_LEAPT     = 140;         // the seek has leapt to its origin
localparam integer REL_ST_ORIGIN_LO = 141;         // [230:141] published symbol at the restart
localparam integer REL_ST_ORIGIN_OK = 231;         // else the seek leaps to the published symbol
localparam integer REL_ST_COUNT_LO  = 232;         // [247:232] symbols of the step counted one by one
localparam integer REL_ST_LEAP_LO   = 248;         // [264:248] leap count, 2^16 for 65,536 or more
localparam integer REL_ST_FAR       = 265;         // the step is forward by 2^30 cycles or more
localparam integer REL_ST_HUGE      = 266;         // the step is forward by 3 * 2^30 cycles or more
localparam integer REL_ST_BACK      = 267;         // the step is backward by 2^30 cycles or more
localparam integer REL_ST_NEXT      = 268;         // a later step waits for this one's pass to end
localparam integer REL_ST_NEXT_TARGET_LO = 269;    // [300:269]
localparam integer REL_ST_NEXT_FLAGS_LO = 301;     // [303:301] FAR, HUGE and BACK of the later step
localparam integer REL_ST_RUN       = 304;         // a symbol was released since the start
localparam integer REL_ST_STEPPED   = 305;         // restarted by a step since the start
localparam integer REL_ST_LAST_REL  = 306;         // the symbol before the position was released
localparam integer REL_ST_REPLAY    = 307;         // walking up to the place held in the origin
localparam integer REL_ST_FLOOR_SLOT_LO = 308;     // [323:308] absolute slot of the floor
localparam integer REL_ST_DRAIN     = 324;         // sealing the walk's symbols that may hold data
localparam integer REL_ST_REGION    = 325;         // the floor may hold data, so the seek seals the slot ends
localparam integer REL_ST_DROP      = 326;         // the drain drops the place's data at a far backward step
localparam integer REL_ST_NEXT_DROP = 327;         // the later step is backward by 2^29 cycles or more
localparam integer REL_ST_DROP_WALK = 328;         // the drop drain takes the walk's symbols before the place's
localparam integer REL_ST_FLOOR_END = 329;         // the floor is symbol 13 of its slot
localparam integer REL_ST_NEG       = 330;         // the step of the pass is backward
localparam integer REL_ST_NEXT_NEG  = 331;         // the later step is backward
localparam integer REL_ST_W         = 332;

// JOB AND SYMBOL RECORD, LSB first
localparam integer REL_JOB_STREAM_LO = 0;          // [5:0]
localparam integer REL_JOB_ABS_LO   = 6;           // [21:6]
localparam integer REL_JOB_SLOTABS_LO = 22;        // [37:22]
localparam integer REL_JOB_REL_LO   = 38;          // [69:38] release cycle
localparam integer REL_JOB_FRAME_LO = 70;          // [77:70]
localparam integer REL_JOB_SUBF_LO  = 78;          // [81:78]
localparam integer REL_JOB_SLOT_LO  = 82;          // [85:82]
localparam integer REL_JOB_SYMBOL_LO = 86;         // [89:86]
localparam integer REL_JOB_QUIET    = 90;          // skip job of a symbol that is not counted missed
localparam integer REL_JOB_SKIP     = 91;          // passed over after a restart, sealed and freed only
localparam integer REL_JOB_W        = 92;
localparam integer REL_SEQ_W        = 6;           // walk tag, lane in bit 0
localparam integer REL_NUM_SEQ      = 64;
localparam integer REL_LANES        = 2;
// A release holds a ticket from the loader until it starts or is dropped, and a parked
// release keeps it until it is loaded again. At most 21 are in flight and a step parks
// at most the 21 in flight at it. The rest cover void notices not yet presented.
localparam integer REL_TICKET_N     = 64;
localparam integer REL_TICKET_W     = 6;
localparam [31:0]  REL_AGAIN_LEAD_CYC = 32'd8;     // a parked release is offered this far ahead of its pop
localparam integer REL_SYM_SEQ_LO   = REL_JOB_W;
localparam integer REL_SYM_NPRB_LO  = REL_JOB_W + REL_SEQ_W;
localparam integer REL_SYM_TICKET_LO = REL_JOB_W + REL_SEQ_W + CQF_NUM_PRB_W;
localparam integer REL_SYM_W        = REL_SYM_TICKET_LO + REL_TICKET_W;  // {ticket, numPrb, seq, job}
localparam integer REL_SYM_DEPTH    = 16;          // walked symbols queued ahead of the decoder

// READ DESCRIPTOR FIELDS
localparam integer REL_RD_START_LO  = 0;           // [8:0]
localparam integer REL_RD_NUM_LO    = 9;           // [17:9]
localparam integer REL_RD_COMP_LO   = 18;          // [25:18]
localparam integer REL_RD_REMASK_LO = 26;          // [37:26]
localparam integer REL_RD_BEAM_LO   = 38;          // [52:38]
localparam integer REL_RD_BLOCK_LO  = 53;          // [65:53]
localparam integer REL_RD_BYTES_LO  = 66;          // [79:66]

// MATCH ARRAY
localparam integer REL_BANKS        = 2;
localparam integer REL_MATCH_IDX_W  = 6;
localparam integer REL_MATCH_N      = 64;
localparam integer REL_END_W        = 10;          // startPrb + numPrb
localparam integer REL_PAY_W        = 71;          // descriptor without startPrb, plus block and bytes
localparam integer REL_PAY_NUM_LO   = 0;           // [8:0]
localparam integer REL_PAY_COMP_LO  = 9;           // [16:9]
localparam integer REL_PAY_REMASK_LO = 17;         // [28:17]
localparam integer REL_PAY_BEAM_LO  = 29;          // [43:29]
localparam integer REL_PAY_BLOCK_LO = 44;          // [56:44]
localparam integer REL_PAY_BYTES_LO = 57;          // [70:57]

// SEGMENT, walker to decoder, LSB first
localparam integer REL_SEG_ZERO     = 0;
localparam integer REL_SEG_PRB_LO   = 1;           // [9:1] first PRB
localparam integer REL_SEG_COUNT_LO = 10;          // [18:10] PRBs
localparam integer REL_SEG_COMP_LO  = 19;          // [26:19]
localparam integer REL_SEG_REMASK_LO = 27;         // [38:27]
localparam integer REL_SEG_BEAM_LO  = 39;          // [53:39]
localparam integer REL_SEG_LAST     = 54;          // last segment of the symbol
localparam integer REL_SEG_SEQ_LO   = 55;          // [60:55]
localparam integer REL_SEG_LATE_LO  = 61;          // [92:61] time from which the symbol is dropped
localparam integer REL_SEG_W        = 93;

// BLOCK REQUEST LIST, walker to fetcher
localparam integer REL_REQ_FRAG     = 0;
localparam integer REL_REQ_BLOCK_LO = 1;           // [13:1]
localparam integer REL_REQ_COUNT_LO = 14;          // [22:14] blocks
localparam integer REL_REQ_END      = 23;          // free the context after this entry
localparam integer REL_REQ_CTX_LO   = 24;          // [33:24]
localparam integer REL_REQ_SEQ_LO   = 34;          // [39:34]
localparam integer REL_REQ_SKIP     = 40;          // free of a symbol skipped by the walker
localparam integer REL_REQ_W        = 41;
localparam integer REL_BLK_COUNT_W  = 9;

// IN FLIGHT, one per block request or context free, in request order
localparam integer REL_FL_LINK      = 0;           // the chain waits for this block's link
localparam integer REL_FL_FREE      = 1;           // no request, free the context
localparam integer REL_FL_CTX_LO    = 2;           // [11:2]
localparam integer REL_FL_SEQ_LO    = 12;          // [17:12], lane in bit 12
localparam integer REL_FL_SKIP      = 18;          // the free waits for no port decision
localparam integer REL_FL_W         = 19;

// DECODER AND OUTPUT
localparam integer REL_BLKQ_DEPTH   = 4;           // block words held or requested
localparam integer REL_BEAT_BYTES_MAX = 17;        // exponent plus 16 mantissa bytes
localparam integer REL_OUT_DEPTH    = 64;          // beats per lane
localparam integer REL_OUT_ADDR_W   = 6;
localparam integer REL_BEAT_DATA_W  = 128;
localparam integer REL_BEAT_PRB_LO  = 128;         // [136:128]
localparam integer REL_BEAT_BEAM_LO = 137;         // [151:137]
localparam integer REL_BEAT_FIRST   = 152;
localparam integer REL_BEAT_LAST    = 153;
localparam integer REL_BEAT_SEQ_LO  = 154;         // [159:154]
localparam integer REL_BEAT_W       = 160;
localparam [3:0]   REL_UNCOMP_W     = 4'd0;        // udCompHdr width code 0 is 16 bits

// EVENTS
localparam integer REL_EV_ACC_W     = 16;
localparam integer REL_MISS_ACC_W   = 32;          // leaps of every stream at once, 65,535 symbols each

// SYMBOL LENGTH
function [31:0] rel_sym_len(input [1:0] mu, input long_cp);
  rel_sym_len = (CQF_SYM_CYC_MU0 >> mu) + (long_cp ? CQF_LONG_CP_CYC : 32'd0);
endfunction

// A symbol starts no later than its release plus the nominal length, whatever its CP.
function [31:0] rel_window(input [1:0] mu);
  rel_window = CQF_SYM_CYC_MU0 >> mu;
endfunction

// SPLIT COMPARES
// A 32-bit ripple sum does not fit a stage at the slow corner, so the upper half
// is formed for both carries of the lower half and picked by it. The sum with
// the carry is written as a - ~b, so that synthesis does not build it by
// incrementing the plain sum behind the lower half's carry.
function [31:0] rel_add_split(input [31:0] a, input [31:0] b, input carry_in);
  reg [16:0] low;
  reg [15:0] high_plain;
  reg [15:0] high_carry;
  begin
    low = {1'b0, a[15:0]} + {1'b0, b[15:0]} + {16'd0, carry_in};
    high_plain = a[31:16] + b[31:16];
    high_carry = a[31:16] - ~b[31:16];
    rel_add_split = {low[16] ? high_carry : high_plain, low[15:0]};
  end
endfunction

// sign of a + b + carry_in
/* verilator lint_off UNUSEDSIGNAL */
function rel_sum_neg(input [31:0] a, input [31:0] b, input carry_in);
  reg [16:0] low;
  reg [15:0] high_plain;
  reg [15:0] high_carry;
  begin
    low = {1'b0, a[15:0]} + {1'b0, b[15:0]} + {16'd0, carry_in};
    high_plain = a[31:16] + b[31:16];
    high_carry = a[31:16] - ~b[31:16];
    rel_sum_neg = low[16] ? high_carry[15] : high_plain[15];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// drop mask bit of a walk tag in the next cycle
function rel_mask_next(input [REL_NUM_SEQ-1:0] mask, input clear, input [REL_SEQ_W-1:0] clear_seq,
                       input set, input [REL_SEQ_W-1:0] set_seq, input [REL_SEQ_W-1:0] seq);
  rel_mask_next = (mask[seq] && !(clear && (clear_seq == seq))) || (set && (set_seq == seq));
endfunction

// sign of a - b
function rel_diff_neg(input [31:0] a, input [31:0] b);
  rel_diff_neg = rel_sum_neg(a, ~b, 1'b1);
endfunction

// sign of a + b + c + carry_low + carry_in, one carry-save level ahead of the split sum
function rel_sum3_neg(input [31:0] a, input [31:0] b, input [31:0] c, input carry_low,
                      input carry_in);
  reg [31:0] sum;
  reg [31:0] carry;
  begin
    sum = a ^ b ^ c;
    carry = {((a[30:0] & b[30:0]) | (a[30:0] & c[30:0]) | (b[30:0] & c[30:0])), carry_low};
    rel_sum3_neg = rel_sum_neg(sum, carry, carry_in);
  end
endfunction
