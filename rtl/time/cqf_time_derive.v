// Frame and symbol counters derived from local time and the epoch by a shift-subtract divider.
module cqf_time_derive (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        derive_start,
    input  wire [63:0] now,
    input  wire [63:0] cfg_epoch,
    output wire        der_snap,
    output wire        der_load,
    output wire [63:0] der_epoch,
    output wire [31:0] der_cnt,
    output wire        der_frame_first,  // the target is a frame's first cycle
    output wire [63:0] der_start,
    output wire [ 3:0] der_sf,
    output wire [18:0] der_sf_left,
    output wire [17:0] der_n,
    output wire [47:0] der_left,
    output wire [95:0] der_air,
    output wire [47:0] der_abs,
    output wire [47:0] der_aslot,
    output wire [11:0] der_slot,
    output wire [11:0] der_symbol,
    output wire [ 2:0] der_stb
);

  `include "cqf_defs.vh"
  `include "cqf_time.vh"

  localparam integer SubW = 19;  // cycles left in a subframe
  localparam integer SymW = 16;  // cycles left in a symbol
  localparam integer PosW = 6;  // symbol index in a subframe
  localparam integer RemW = 23;  // divider remainder, below the largest divisor
  localparam integer QuotW = 32;
  localparam integer CountW = 7;
  localparam integer WaitW = 8;
  localparam integer WordW = 32;  // 64-bit sums are split into two words
  localparam integer HalfW = 16;
  localparam [PosW-1:0] SymPerSlot = CQF_SYM_PER_SLOT[PosW-1:0];
  localparam integer HalfOffW = CQF_DIV_SYMBOL_BITS;  // cycles into a half subframe

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StSnap = 4'd1;
  localparam [3:0] StTargetHi = 4'd2;
  localparam [3:0] StEpochLo = 4'd3;
  localparam [3:0] StEpochHi = 4'd4;
  localparam [3:0] StDivFrame = 4'd5;
  localparam [3:0] StStartLo = 4'd6;
  localparam [3:0] StStartHi = 4'd7;
  localparam [3:0] StDivSubframe = 4'd8;
  localparam [3:0] StBase = 4'd9;
  localparam [3:0] StMuSetup = 4'd10;
  localparam [3:0] StDivSymbol = 4'd11;
  localparam [3:0] StMuPick = 4'd12;
  localparam [3:0] StMuStore = 4'd13;
  localparam [3:0] StWait = 4'd14;
  localparam [3:0] StEpochMid = 4'd15;

  localparam [CountW-1:0] DivLast = 1;
  localparam [CQF_ABS_W-1:0] SubframesPerFrame = 10;
  localparam [SubW-1:0] SubframeCyc = CQF_SUBFRAME_CYC[SubW-1:0];
  localparam [SymW-1:0] LongCp = CQF_LONG_CP_CYC[SymW-1:0];

  integer mu;

  // NUMEROLOGY HELPERS
  function [SymW-1:0] sym_len;
    input [CQF_MU_W-1:0] m;
    begin
      sym_len = CQF_SYM_CYC_MU0[SymW-1:0] >> m;
    end
  endfunction

  function [PosW-1:0] half_pos;
    input [CQF_MU_W-1:0] m;
    begin
      half_pos = (SymPerSlot >> 1) << m;
    end
  endfunction

  // DERIVATION STATE
  reg [3:0] state_q;
  reg [CQF_MU_W-1:0] mu_q;
  reg [WaitW-1:0] wait_q;
  reg load_q;  // state_q is StWait with wait_q at one
  reg carry_q;
  reg half_borrow_q;  // borrow out of the low half of target minus epoch
  reg hi_borrow_q;  // borrow out of the low half of the high word
  reg hi_borrow_one_q;  // the same with one taken in
  reg [CQF_TIME_W-1:0] target_q;  // local time at which the derived state is loaded
  reg [WordW-1:0] target_hi_inc_q;  // high word of the snapshot plus one
  reg [CQF_TIME_W-1:0] epoch_q;  // taken at the snapshot
  reg [WordW-1:0] diff_hi_q;  // high word of target minus epoch, without a borrow
  reg [WordW-1:0] diff_hi_borrow_q;  // the same with the borrow taken
  reg [WordW-1:0] target_hi_borrow_q;  // high word of the target minus one
  reg [WordW-RemW-1:0] target_mid_borrow_q;  // low word of the target above the remainder, minus one
  reg [CQF_TIME_W-1:0] div_num_q;
  reg [RemW-1:0] div_rem_q;
  reg [RemW-1:0] div_den_q;
  reg [QuotW-1:0] div_quot_q;
  reg [CountW-1:0] div_count_q;
  reg [QuotW-1:0] der_cnt_q;
  reg [RemW-1:0] der_offset_q;  // cycles into the frame
  reg [CQF_TIME_W-1:0] der_start_q;
  reg [3:0] der_sf_q;
  reg [SubW-1:0] der_sf_left_q;  // cycles left in the subframe
  reg [CQF_ABS_W-1:0] der_base_q;  // subframe count, low bits
  reg [CQF_ABS_W-1:0] der_base_sym_q;  // first symbol of the subframe at mu_q
  reg [CQF_ABS_W-1:0] der_base_slot_q;  // first slot of the subframe at mu_q
  reg der_half_q;
  reg [HalfOffW-1:0] der_half_offset_q;
  reg der_cp_q;  // inside the extra CP of a half subframe
  reg [PosW-1:0] der_k_q;
  reg [SymW-1:0] der_elapsed_q;
  reg [PosW-1:0] der_n_q[0:CQF_NUM_MU-1];
  reg [SymW-1:0] der_left_q[0:CQF_NUM_MU-1];
  reg [31:0] der_air_q[0:CQF_NUM_MU-1];
  reg [CQF_ABS_W-1:0] der_abs_q[0:CQF_NUM_MU-1];
  reg [CQF_ABS_W-1:0] der_aslot_q[0:CQF_NUM_MU-1];
  reg [3:0] der_slot_q[0:CQF_NUM_MU-1];
  reg [3:0] der_symbol_q[0:CQF_NUM_MU-1];
  reg der_stb_q[0:CQF_NUM_MU-1];

  // HALF SUBFRAME
  wire second_half;
  wire [HalfOffW-1:0] half_offset;

  assign second_half = (div_rem_q[SubW-1:0] >= CQF_HALF_SUBFRAME_CYC[SubW-1:0]);
  assign half_offset = second_half ? div_rem_q[HalfOffW-1:0] - CQF_HALF_SUBFRAME_CYC[HalfOffW-1:0]
                                   : div_rem_q[HalfOffW-1:0];

  // DIVIDER STEP
  wire [RemW:0] div_shift;
  wire          div_fits;
  wire [RemW:0] div_diff;

  assign div_shift = {div_rem_q, div_num_q[CQF_TIME_W-1]};
  assign div_diff  = div_shift - {1'b0, div_den_q};
  assign div_fits  = !div_diff[RemW];

  // SYMBOL PICK
  reg [     PosW-1:0] pick_k;
  reg [     SymW-1:0] pick_elapsed;
  reg [     PosW-1:0] pick_n;
  reg [     SymW-1:0] pick_len;
  reg [          3:0] pick_slot;
  reg [          3:0] pick_symbol;
  reg [CQF_ABS_W-1:0] pick_abs;
  reg [CQF_ABS_W-1:0] pick_aslot;

  always @(*) begin
    if (der_cp_q) begin
      pick_k       = {PosW{1'b0}};
      pick_elapsed = der_half_offset_q[SymW-1:0];
    end else begin
      pick_k = div_quot_q[PosW-1:0];
      pick_elapsed = div_rem_q[SymW-1:0] + ((div_quot_q[PosW-1:0] == {PosW{1'b0}}) ? LongCp : {SymW{1'b0}});
    end
    pick_n   = der_k_q + (der_half_q ? half_pos(mu_q) : {PosW{1'b0}});
    pick_len = sym_len(mu_q) + ((der_k_q == {PosW{1'b0}}) ? LongCp : {SymW{1'b0}});
    if (pick_n >= 3 * SymPerSlot) begin
      pick_slot = 4'd3;
    end else if (pick_n >= 2 * SymPerSlot) begin
      pick_slot = 4'd2;
    end else if (pick_n >= SymPerSlot) begin
      pick_slot = 4'd1;
    end else begin
      pick_slot = 4'd0;
    end
    pick_symbol = pick_n[3:0] - pick_slot * SymPerSlot[3:0];
    pick_abs = der_base_sym_q + {{(CQF_ABS_W - PosW) {1'b0}}, pick_n};
    pick_aslot = der_base_slot_q + {{(CQF_ABS_W - 4) {1'b0}}, pick_slot};
  end

  // DERIVATION SEQUENCE
  wire mu_last = (mu_q == CQF_NUM_MU[CQF_MU_W-1:0] - 1'b1);
  wire wait_follows = (state_q == StWait) || ((state_q == StMuStore) && mu_last);
  wire wait_at_two = (wait_q == {{(WaitW - 2) {1'b0}}, 2'd2});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      mu_q    <= {CQF_MU_W{1'b0}};
      wait_q  <= {WaitW{1'b0}};
      load_q  <= 1'b0;
    end else begin
      wait_q <= wait_q - 1'b1;
      // The load cycle is flagged a cycle ahead, so the timeline's load select
      // comes from a register and not from derive_start.
      load_q <= wait_follows && wait_at_two && !derive_start;
      if (derive_start) begin
        state_q <= StSnap;
      end else begin
        case (state_q)
          StSnap: begin
            wait_q  <= CQF_DERIVE_CYC[WaitW-1:0] - 1'b1;
            state_q <= StTargetHi;
          end
          StTargetHi:    state_q <= StEpochLo;
          StEpochLo:     state_q <= StEpochMid;
          StEpochMid:    state_q <= StEpochHi;
          StEpochHi:     state_q <= StDivFrame;
          StDivFrame:    if (div_count_q == DivLast) state_q <= StStartLo;
          StStartLo:     state_q <= StStartHi;
          StStartHi:     state_q <= StDivSubframe;
          StDivSubframe: if (div_count_q == DivLast) state_q <= StBase;
          StBase: begin
            mu_q    <= {CQF_MU_W{1'b0}};
            state_q <= StMuSetup;
          end
          StMuSetup:     state_q <= StDivSymbol;
          StDivSymbol:   if (div_count_q == DivLast) state_q <= StMuPick;
          StMuPick:      state_q <= StMuStore;
          StMuStore: begin
            mu_q    <= mu_q + 1'b1;
            state_q <= mu_last ? StWait : StMuSetup;
          end
          StWait:        if (wait_q == {{(WaitW - 1) {1'b0}}, 1'b1}) state_q <= StIdle;
          default:       state_q <= StIdle;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    case (state_q)
      // The high word plus one is formed beside the low sum, in 16-bit halves, and
      // the carry of the low word picks it in the next state.
      StSnap: begin
        {carry_q, target_q[WordW-1:0]} <= {1'b0, now[WordW-1:0]} + {1'b0, CQF_DERIVE_CYC};
        target_q[CQF_TIME_W-1:WordW] <= now[CQF_TIME_W-1:WordW];
        target_hi_inc_q[HalfW-1:0] <= now[WordW+HalfW-1:WordW] + 1'b1;
        target_hi_inc_q[WordW-1:HalfW] <= now[CQF_TIME_W-1:WordW+HalfW]
            + {{(HalfW - 1) {1'b0}}, &now[WordW+HalfW-1:WordW]};
      end
      StTargetHi: begin
        if (carry_q) begin
          target_q[CQF_TIME_W-1:WordW] <= target_hi_inc_q;
        end
        target_mid_borrow_q <= target_q[WordW-1:RemW] - {{(WordW - RemW - 1) {1'b0}}, 1'b1};
        {half_borrow_q, div_num_q[HalfW-1:0]} <= {1'b0, target_q[HalfW-1:0]} - {1'b0, epoch_q[HalfW-1:0]};
      end
      // Both high words are formed beside the low word, and the borrow only
      // picks one, because a subtract with a borrow in does not fit the stage
      // ahead of the divider's input mux. Every word is taken in 16-bit halves,
      // one state apart.
      StEpochLo: begin
        {carry_q, div_num_q[WordW-1:HalfW]} <= {1'b0, target_q[WordW-1:HalfW]} - {1'b0, epoch_q[WordW-1:HalfW]}
                                              - {{HalfW{1'b0}}, half_borrow_q};
        {hi_borrow_q, diff_hi_q[HalfW-1:0]} <= {1'b0, target_q[WordW+HalfW-1:WordW]}
                                               - {1'b0, epoch_q[WordW+HalfW-1:WordW]};
        {hi_borrow_one_q, diff_hi_borrow_q[HalfW-1:0]} <= {1'b0, target_q[WordW+HalfW-1:WordW]}
                                                          - {1'b0, epoch_q[WordW+HalfW-1:WordW]}
                                                          - {{HalfW{1'b0}}, 1'b1};
      end
      StEpochMid: begin
        diff_hi_q[WordW-1:HalfW] <= target_q[CQF_TIME_W-1:WordW+HalfW] - epoch_q[CQF_TIME_W-1:WordW+HalfW]
                                    - {{(HalfW - 1) {1'b0}}, hi_borrow_q};
        diff_hi_borrow_q[WordW-1:HalfW] <= target_q[CQF_TIME_W-1:WordW+HalfW]
                                           - epoch_q[CQF_TIME_W-1:WordW+HalfW]
                                           - {{(HalfW - 1) {1'b0}}, hi_borrow_one_q};
      end
      StEpochHi: begin
        div_num_q[CQF_TIME_W-1:WordW] <= carry_q ? diff_hi_borrow_q : diff_hi_q;
        div_rem_q <= {RemW{1'b0}};
        div_den_q <= CQF_FRAME_CYC[RemW-1:0];
        div_count_q <= CQF_DIV_FRAME_BITS[CountW-1:0];
      end
      StStartLo: begin
        der_cnt_q <= div_quot_q;
        der_offset_q <= div_rem_q;
        {carry_q, der_start_q[RemW-1:0]} <= {1'b0, target_q[RemW-1:0]} - {1'b0, div_rem_q};
        target_hi_borrow_q <= target_q[CQF_TIME_W-1:WordW] - {{(WordW - 1) {1'b0}}, 1'b1};
      end
      // The remainder is only RemW bits wide, so the borrow out of its
      // subtract selects the upper bits of the frame start in the next state.
      StStartHi: begin
        der_start_q[WordW-1:RemW] <= carry_q ? target_mid_borrow_q : target_q[WordW-1:RemW];
        der_start_q[CQF_TIME_W-1:WordW] <= (carry_q && (target_q[WordW-1:RemW] == {(WordW - RemW) {1'b0}})) ?
            target_hi_borrow_q : target_q[CQF_TIME_W-1:WordW];
        div_num_q <= {der_offset_q, {(CQF_TIME_W - RemW) {1'b0}}};
        div_rem_q <= {RemW{1'b0}};
        div_den_q <= {{(RemW - SubW) {1'b0}}, SubframeCyc};
        div_count_q <= CQF_DIV_SUBFRAME_BITS[CountW-1:0];
      end
      StBase: begin
        der_sf_q <= div_quot_q[3:0];
        der_sf_left_q <= SubframeCyc - div_rem_q[SubW-1:0];
        der_base_q <= der_cnt_q[CQF_ABS_W-1:0] * SubframesPerFrame
                    + {{(CQF_ABS_W - 4) {1'b0}}, div_quot_q[3:0]};
        der_half_q <= second_half;
        der_half_offset_q <= half_offset;
        der_cp_q <= (half_offset < {{(HalfOffW - SymW) {1'b0}}, LongCp});
      end
      // The subframe's first symbol and slot at this numerology are taken here,
      // so the store state only adds the pick to them.
      StMuSetup: begin
        der_base_sym_q <= (der_base_q * {{(CQF_ABS_W - PosW) {1'b0}}, SymPerSlot}) << mu_q;
        der_base_slot_q <= der_base_q << mu_q;
        div_num_q <= {
          der_cp_q ? {HalfOffW{1'b0}} : der_half_offset_q - {{(HalfOffW - SymW) {1'b0}}, LongCp},
          {(CQF_TIME_W - HalfOffW) {1'b0}}
        };
        div_rem_q <= {RemW{1'b0}};
        div_den_q <= {{(RemW - SymW) {1'b0}}, sym_len(mu_q)};
        div_count_q <= CQF_DIV_SYMBOL_BITS[CountW-1:0];
      end
      StMuPick: begin
        der_k_q <= pick_k;
        der_elapsed_q <= pick_elapsed;
      end
      default: ;
    endcase

    if (state_q == StDivFrame || state_q == StDivSubframe || state_q == StDivSymbol) begin
      div_num_q   <= div_num_q << 1;
      div_rem_q   <= div_fits ? div_diff[RemW-1:0] : div_shift[RemW-1:0];
      div_quot_q  <= {div_quot_q[QuotW-2:0], div_fits};
      div_count_q <= div_count_q - 1'b1;
    end
    if (state_q == StMuStore) begin
      for (mu = 0; mu < CQF_NUM_MU; mu = mu + 1) begin
        if (mu_q == mu[CQF_MU_W-1:0]) begin
          der_n_q[mu]      <= pick_n;
          der_left_q[mu]   <= pick_len - der_elapsed_q;
          der_air_q[mu]    <= target_q[31:0] - {{(32 - SymW) {1'b0}}, der_elapsed_q};
          der_abs_q[mu]    <= pick_abs;
          der_aslot_q[mu]  <= pick_aslot;
          der_slot_q[mu]   <= pick_slot;
          der_symbol_q[mu] <= pick_symbol;
          der_stb_q[mu]    <= (der_elapsed_q == {SymW{1'b0}});
        end
      end
    end
  end

  // EPOCH SNAPSHOT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= {CQF_TIME_W{1'b0}};
    end else if (state_q == StSnap) begin
      epoch_q <= cfg_epoch;
    end
  end

  // OUTPUTS
  genvar m;
  generate
    for (m = 0; m < CQF_NUM_MU; m = m + 1) begin : g_der_out
      assign der_n[m*PosW+:PosW]               = der_n_q[m];
      assign der_left[m*SymW+:SymW]            = der_left_q[m];
      assign der_air[m*32+:32]                 = der_air_q[m];
      assign der_abs[m*CQF_ABS_W+:CQF_ABS_W]   = der_abs_q[m];
      assign der_aslot[m*CQF_ABS_W+:CQF_ABS_W] = der_aslot_q[m];
      assign der_slot[m*4+:4]                  = der_slot_q[m];
      assign der_symbol[m*4+:4]                = der_symbol_q[m];
      assign der_stb[m]                        = der_stb_q[m];
    end
  endgenerate

  assign der_snap = (state_q == StSnap);
  assign der_load = load_q;
  assign der_epoch = epoch_q;
  assign der_cnt = der_cnt_q;
  assign der_frame_first = (der_offset_q == {RemW{1'b0}});
  assign der_start = der_start_q;
  assign der_sf = der_sf_q;
  assign der_sf_left = der_sf_left_q;

endmodule
