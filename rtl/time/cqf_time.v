// Local time, frame and per-numerology symbol timelines aligned at 1PPS.
module cqf_time (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tod_valid,
    input  wire [47:0] tod_sec,
    input  wire [31:0] tod_ns,
    input  wire        pps,
    input  wire [63:0] cfg_epoch,
    input  wire        cfg_epoch_stb,
    output wire [63:0] time_next,
    output wire        time_valid,
    output wire        time_frame_stb,
    output wire [ 7:0] time_frame_id,
    output wire [31:0] time_frame_cnt,
    output wire [63:0] time_frame_start,
    output wire [ 2:0] time_sym_stb,
    output wire [47:0] time_sym_abs,
    output wire [47:0] time_sym_aslot,
    output wire [95:0] time_sym_air,
    output wire [17:0] time_sym_pos,
    output wire [11:0] time_sym_subframe,
    output wire [11:0] time_sym_slot,
    output wire [11:0] time_sym_symbol,
    output wire [23:0] time_sym_frame,
    output wire        time_step_stb,
    output wire [63:0] time_step_size,
    output wire        time_ev_valid,
    input  wire        time_ev_ready,
    output wire [10:0] time_ev_id,
    output wire [ 7:0] time_ev_inc,
    output wire        time_irq_step,
    output wire        time_hold_egress
);

  `include "cqf_defs.vh"
  `include "cqf_time.vh"

  localparam integer SubW = 19;  // cycles left in a subframe
  localparam integer SymW = 16;  // cycles left in a symbol
  localparam integer PosW = 6;  // symbol index in a subframe
  localparam integer QuotW = 32;
  localparam integer WordW = 32;  // 64-bit sums are split into two words
  localparam [PosW-1:0] SymPerSlot = CQF_SYM_PER_SLOT[PosW-1:0];
  localparam [3:0] LastSymbol = CQF_SYM_PER_SLOT[3:0] - 4'd1;
  localparam [SubW-1:0] SubframeCyc = CQF_SUBFRAME_CYC[SubW-1:0];
  localparam [SymW-1:0] LongCp = CQF_LONG_CP_CYC[SymW-1:0];
  localparam [10:0] StepEventId = {CQF_PLANE_GLOBAL, CQF_CG_TIME_STEP};

  integer mu;

  // QUARTER DECREMENT
  // A 64-bit value minus one is formed per 16-bit quarter, and a quarter takes
  // the borrow only when every quarter below it is zero. A full-width borrow
  // chain does not fit a stage at the slow corner.
  localparam integer QuarterW = 16;
  localparam integer Quarters = CQF_TIME_W / QuarterW;

  function [CQF_TIME_W-1:0] quarter_dec;
    input [CQF_TIME_W-1:0] value;
    integer quarter;
    begin
      for (quarter = 0; quarter < Quarters; quarter = quarter + 1) begin
        quarter_dec[quarter*QuarterW+:QuarterW] = value[quarter*QuarterW+:QuarterW] - 1'b1;
      end
    end
  endfunction

  function [Quarters-1:0] quarter_zero;
    input [CQF_TIME_W-1:0] value;
    integer quarter;
    begin
      for (quarter = 0; quarter < Quarters; quarter = quarter + 1) begin
        quarter_zero[quarter] = (value[quarter*QuarterW+:QuarterW] == {QuarterW{1'b0}});
      end
    end
  endfunction

  function [CQF_TIME_W-1:0] quarter_pick;
    input [CQF_TIME_W-1:0] value;
    input [CQF_TIME_W-1:0] value_dec;
    input [Quarters-1:0] value_zero;
    reg borrow;
    integer quarter;
    begin
      borrow = 1'b1;
      for (quarter = 0; quarter < Quarters; quarter = quarter + 1) begin
        quarter_pick[quarter*QuarterW+:QuarterW] = borrow ? value_dec[quarter*QuarterW+:QuarterW]
                                                          : value[quarter*QuarterW+:QuarterW];
        borrow = borrow && value_zero[quarter];
      end
    end
  endfunction

  // PLUS-ONE MATCH
  // sum == value + 1 is tested without a carry chain. The carry into each bit
  // must be value ^ sum there, and the carry out of the bit below is
  // value & ~sum, with a carry of one into bit 0.
  function plus_one_match;
    input [CQF_TIME_W-1:0] value;
    input [CQF_TIME_W-1:0] sum;
    begin
      plus_one_match = ((value ^ sum) == {value[CQF_TIME_W-2:0] & ~sum[CQF_TIME_W-2:0], 1'b1});
    end
  endfunction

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

  function [PosW-1:0] last_pos;
    input [CQF_MU_W-1:0] m;
    begin
      last_pos = (SymPerSlot << m) - 6'd1;
    end
  endfunction

  // TOD CAPTURE
  wire                  conv_valid;
  wire [CQF_TIME_W-1:0] conv_cyc;
  reg  [CQF_TIME_W-1:0] tod_cyc_q;
  reg                   tod_new_q;

  cqf_ns2cyc u_ns2cyc (
      .clk           (clk),
      .rst_n         (rst_n),
      .conv_in_valid (tod_valid),
      .conv_in_sec   (tod_sec),
      .conv_in_ns    (tod_ns),
      .conv_out_valid(conv_valid),
      .conv_out_cyc  (conv_cyc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_cyc_q <= {CQF_TIME_W{1'b0}};
      tod_new_q <= 1'b0;
    end else begin
      tod_new_q <= conv_valid;
      if (conv_valid) begin
        tod_cyc_q <= conv_cyc;
      end
    end
  end

  // LOCAL TIME
  // now_inc_q is always now_q + 1, so the next cycle's time is a choice of two
  // registers. Both increments are formed in 16-bit carry-select slices.
  reg  [CQF_TIME_W-1:0] now_q;
  reg  [CQF_TIME_W-1:0] now_inc_q;
  reg                   aligned_q;
  wire [CQF_TIME_W-1:0] now_inc;
  wire [CQF_TIME_W-1:0] now_inc_next;
  wire [CQF_TIME_W-1:0] tod_inc_next;
  wire [CQF_TIME_W-1:0] now_next;  // local time of the next cycle
  wire                  step_hit;
  wire                  derive_start;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  now_inc_wrap;  // local time is modulo 2^64
  wire                  tod_inc_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_add_cs #(
      .WIDTH(CQF_TIME_W),
      .SLICE(QuarterW)
  ) u_now_inc (
      .add_a   (now_inc_q),
      .add_b   ({CQF_TIME_W{1'b0}}),
      .add_cin (1'b1),
      .add_sum (now_inc_next),
      .add_cout(now_inc_wrap)
  );

  cqf_add_cs #(
      .WIDTH(CQF_TIME_W),
      .SLICE(QuarterW)
  ) u_tod_inc (
      .add_a   (tod_cyc_q),
      .add_b   ({CQF_TIME_W{1'b0}}),
      .add_cin (1'b1),
      .add_sum (tod_inc_next),
      .add_cout(tod_inc_wrap)
  );

  assign now_inc  = now_inc_q;
  assign now_next = pps ? tod_cyc_q : now_inc_q;

  // STEP COMPARE
  // tod_differs_q always equals (tod_cyc_q != now_inc_q). It is formed a cycle
  // ahead from the values both registers take next, with and without a pps,
  // so the pps input only picks the result and gates the derivation start.
  // Both next values of now_inc_q are a register plus one, which is matched
  // directly to keep the increments out of this path.
  wire [CQF_TIME_W-1:0] tod_cyc_next = conv_valid ? conv_cyc : tod_cyc_q;
  wire                  tod_differs_count = !plus_one_match(now_inc_q, tod_cyc_next);
  wire                  tod_differs_load = !plus_one_match(tod_cyc_q, tod_cyc_next);
  reg                   tod_differs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_differs_q <= 1'b1;  // 0 against 1 out of reset
    end else begin
      tod_differs_q <= pps ? tod_differs_load : tod_differs_count;
    end
  end

  // A word equal to local time plus one is no step.
  assign step_hit = pps && aligned_q && tod_differs_q;
  assign derive_start = (pps && (!aligned_q || tod_differs_q)) || (cfg_epoch_stb && aligned_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q     <= {CQF_TIME_W{1'b0}};
      now_inc_q <= {{(CQF_TIME_W - 1) {1'b0}}, 1'b1};
      aligned_q <= 1'b0;
    end else begin
      now_q     <= now_next;
      now_inc_q <= pps ? tod_inc_next : now_inc_next;
      if (pps) begin
        aligned_q <= 1'b1;
      end
    end
  end

  // EGRESS HOLD
  cqf_time_hold #(
      .LEAD (CQF_TOD_LEAD),
      .GRACE(CQF_TOD_GRACE)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .tod_valid  (tod_valid),
      .tod_new    (tod_new_q),
      .tod_cyc    (tod_cyc_q),
      .pps        (pps),
      .aligned    (aligned_q),
      .now        (now_q),
      .hold_egress(time_hold_egress)
  );

  // STEP SIZE
  // New minus now + 1 is new + ~now, formed over three cycles, so the report
  // trails the edge. The low 32 bits are added in 16-bit halves. The high
  // word is formed both as new + ~now and as new - now (the same plus one),
  // and the carry of the low word picks one.
  localparam integer HalfW = 16;
  localparam integer ByteW = 8;
  localparam integer UpperW = CQF_TIME_W - HalfW;

  reg                   step_s1;
  reg                   step_s2;
  reg  [     HalfW-1:0] step_lo_s1;
  reg                   step_carry_s1;
  reg  [    UpperW-1:0] step_new_s1;
  reg  [    UpperW-1:0] step_now_s1;
  reg  [     HalfW-1:0] step_lo_s2;
  reg  [     HalfW-1:0] step_mid_s2;
  reg                   step_carry_s2;
  reg  [     WordW-1:0] step_hi_s2;  // carry 0
  reg  [     WordW-1:0] step_hi_inc_s2;  // carry 1
  reg                   step_stb_q;
  reg  [CQF_TIME_W-1:0] step_size_q;
  wire [     WordW-1:0] step_hi_sum;
  wire [     WordW-1:0] step_hi_inc_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  step_hi_wrap;  // the step size is modulo 2^64
  wire                  step_hi_inc_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  // The high words take 8-bit carry-select slices, one add in the stage.
  cqf_add_cs #(
      .WIDTH(WordW),
      .SLICE(ByteW)
  ) u_step_hi (
      .add_a   (step_new_s1[UpperW-1:HalfW]),
      .add_b   (~step_now_s1[UpperW-1:HalfW]),
      .add_cin (1'b0),
      .add_sum (step_hi_sum),
      .add_cout(step_hi_wrap)
  );

  cqf_add_cs #(
      .WIDTH(WordW),
      .SLICE(ByteW)
  ) u_step_hi_inc (
      .add_a   (step_new_s1[UpperW-1:HalfW]),
      .add_b   (~step_now_s1[UpperW-1:HalfW]),
      .add_cin (1'b1),
      .add_sum (step_hi_inc_sum),
      .add_cout(step_hi_inc_wrap)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1    <= 1'b0;
      step_s2    <= 1'b0;
      step_stb_q <= 1'b0;
    end else begin
      step_s1    <= step_hit;
      step_s2    <= step_s1;
      step_stb_q <= step_s2;
    end
  end

  always @(posedge clk) begin
    {step_carry_s1, step_lo_s1} <= {1'b0, tod_cyc_q[HalfW-1:0]} + {1'b0, ~now_q[HalfW-1:0]};
    step_new_s1 <= tod_cyc_q[CQF_TIME_W-1:HalfW];
    step_now_s1 <= now_q[CQF_TIME_W-1:HalfW];
    {step_carry_s2, step_mid_s2} <= {1'b0, step_new_s1[HalfW-1:0]}
        + {1'b0, ~step_now_s1[HalfW-1:0]} + {{HalfW{1'b0}}, step_carry_s1};
    step_lo_s2 <= step_lo_s1;
    step_hi_s2 <= step_hi_sum;
    step_hi_inc_s2 <= step_hi_inc_sum;
    if (step_s2) begin
      step_size_q <= {step_carry_s2 ? step_hi_inc_s2 : step_hi_s2, step_mid_s2, step_lo_s2};
    end
  end

  // STEP EVENTS
  // Steps that arrive while an event waits are added to the next one, so none is lost.
  reg        ev_valid_q;
  reg  [7:0] ev_inc_q;
  reg  [7:0] ev_pending_q;
  wire [8:0] ev_sum;
  wire [7:0] ev_sum_sat;

  assign ev_sum = {1'b0, ev_pending_q} + {8'd0, step_stb_q};
  assign ev_sum_sat = ev_sum[8] ? 8'hFF : ev_sum[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q   <= 1'b0;
      ev_inc_q     <= 8'd0;
      ev_pending_q <= 8'd0;
    end else if (!ev_valid_q || time_ev_ready) begin
      ev_valid_q   <= (ev_sum_sat != 8'd0);
      ev_inc_q     <= ev_sum_sat;
      ev_pending_q <= 8'd0;
    end else begin
      ev_pending_q <= ev_sum_sat;
    end
  end

  // DERIVATION
  wire                            der_snap;
  wire                            der_load;
  wire [          CQF_TIME_W-1:0] der_epoch;
  wire [               QuotW-1:0] der_cnt;
  wire                            der_frame_first;
  wire [          CQF_TIME_W-1:0] der_start;
  wire [                     3:0] der_sf;
  wire [                SubW-1:0] der_sf_left;
  wire [     CQF_NUM_MU*PosW-1:0] der_n;
  wire [     CQF_NUM_MU*SymW-1:0] der_left;
  wire [       CQF_NUM_MU*32-1:0] der_air;
  wire [CQF_NUM_MU*CQF_ABS_W-1:0] der_abs;
  wire [CQF_NUM_MU*CQF_ABS_W-1:0] der_aslot;
  wire [        CQF_NUM_MU*4-1:0] der_slot;
  wire [        CQF_NUM_MU*4-1:0] der_symbol;
  wire [          CQF_NUM_MU-1:0] der_stb;

  cqf_time_derive u_derive (
      .clk            (clk),
      .rst_n          (rst_n),
      .derive_start   (derive_start),
      .now            (now_q),
      .cfg_epoch      (cfg_epoch),
      .der_snap       (der_snap),
      .der_load       (der_load),
      .der_epoch      (der_epoch),
      .der_cnt        (der_cnt),
      .der_frame_first(der_frame_first),
      .der_start      (der_start),
      .der_sf         (der_sf),
      .der_sf_left    (der_sf_left),
      .der_n          (der_n),
      .der_left       (der_left),
      .der_air        (der_air),
      .der_abs        (der_abs),
      .der_aslot      (der_aslot),
      .der_slot       (der_slot),
      .der_symbol     (der_symbol),
      .der_stb        (der_stb)
  );

  // EPOCH REACHED
  // When the epoch lies ahead, t - EPOCH wraps through zero there and frame 0
  // restarts, which the running counters would not follow. The timeline is
  // reset to frame 0 in that cycle.
  reg  [CQF_TIME_W-1:0] epoch_dec_q;
  reg  [  Quarters-1:0] epoch_zero_q;
  reg  [CQF_TIME_W-1:0] epoch_last_q;
  wire                  epoch_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_dec_q  <= {CQF_TIME_W{1'b1}};
      epoch_zero_q <= {Quarters{1'b1}};
      epoch_last_q <= {CQF_TIME_W{1'b1}};
    end else begin
      if (der_snap) begin
        epoch_dec_q  <= quarter_dec(cfg_epoch);
        epoch_zero_q <= quarter_zero(cfg_epoch);
      end
      epoch_last_q <= quarter_pick(der_epoch, epoch_dec_q, epoch_zero_q);
    end
  end

  assign epoch_hit = (now_q == epoch_last_q);

  // LIVE TIMELINE
  // A derivation start in the load cycle does not cancel the load, to keep
  // the pps off the select of every timeline register. valid_q falls in that
  // cycle, and the restarted derivation, or the epoch reset, rewrites each
  // register the load wrote before valid_q rises again.
  wire load = der_load;

  reg valid_q;
  reg [SubW-1:0] sub_left_q;
  reg [3:0] sf_q;
  reg [QuotW-1:0] frame_cnt_q;
  reg [CQF_TIME_W-1:0] frame_start_q;
  reg frame_stb_q;
  reg [PosW-1:0] sym_n_q[0:CQF_NUM_MU-1];
  reg [SymW-1:0] sym_left_q[0:CQF_NUM_MU-1];
  reg [31:0] sym_air_q[0:CQF_NUM_MU-1];
  reg [CQF_ABS_W-1:0] sym_abs_q[0:CQF_NUM_MU-1];
  reg [CQF_ABS_W-1:0] sym_aslot_q[0:CQF_NUM_MU-1];
  reg [3:0] sym_slot_q[0:CQF_NUM_MU-1];
  reg [3:0] sym_symbol_q[0:CQF_NUM_MU-1];
  reg sym_stb_q[0:CQF_NUM_MU-1];
  wire sub_end = (sub_left_q == {{(SubW - 1) {1'b0}}, 1'b1});
  wire frame_end = sub_end && (sf_q == CQF_LAST_SUBFRAME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (derive_start) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_left_q    <= SubframeCyc;
      sf_q          <= 4'd0;
      frame_cnt_q   <= {QuotW{1'b0}};
      frame_start_q <= {CQF_TIME_W{1'b0}};
      frame_stb_q   <= 1'b0;
    end else if (load) begin
      sub_left_q    <= der_sf_left;
      sf_q          <= der_sf;
      frame_cnt_q   <= der_cnt;
      frame_start_q <= der_start;
      frame_stb_q   <= der_frame_first;
    end else if (epoch_hit) begin
      sub_left_q    <= SubframeCyc;
      sf_q          <= 4'd0;
      frame_cnt_q   <= {QuotW{1'b0}};
      frame_start_q <= now_inc;
      frame_stb_q   <= 1'b1;
    end else begin
      sub_left_q  <= sub_end ? SubframeCyc : sub_left_q - 1'b1;
      frame_stb_q <= frame_end;
      if (sub_end) begin
        sf_q <= (sf_q == CQF_LAST_SUBFRAME) ? 4'd0 : sf_q + 1'b1;
      end
      if (frame_end) begin
        frame_cnt_q   <= frame_cnt_q + 1'b1;
        frame_start_q <= now_inc;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (mu = 0; mu < CQF_NUM_MU; mu = mu + 1) begin
        sym_n_q[mu]      <= {PosW{1'b0}};
        sym_left_q[mu]   <= sym_len(mu[CQF_MU_W-1:0]) + LongCp;
        sym_air_q[mu]    <= 32'd0;
        sym_abs_q[mu]    <= {CQF_ABS_W{1'b0}};
        sym_aslot_q[mu]  <= {CQF_ABS_W{1'b0}};
        sym_slot_q[mu]   <= 4'd0;
        sym_symbol_q[mu] <= 4'd0;
        sym_stb_q[mu]    <= 1'b0;
      end
    end else begin
      for (mu = 0; mu < CQF_NUM_MU; mu = mu + 1) begin
        if (load) begin
          sym_n_q[mu]      <= der_n[mu*PosW+:PosW];
          sym_left_q[mu]   <= der_left[mu*SymW+:SymW];
          sym_air_q[mu]    <= der_air[mu*32+:32];
          sym_abs_q[mu]    <= der_abs[mu*CQF_ABS_W+:CQF_ABS_W];
          sym_aslot_q[mu]  <= der_aslot[mu*CQF_ABS_W+:CQF_ABS_W];
          sym_slot_q[mu]   <= der_slot[mu*4+:4];
          sym_symbol_q[mu] <= der_symbol[mu*4+:4];
          sym_stb_q[mu]    <= der_stb[mu];
        end else if (epoch_hit) begin
          sym_n_q[mu]      <= {PosW{1'b0}};
          sym_left_q[mu]   <= sym_len(mu[CQF_MU_W-1:0]) + LongCp;
          sym_air_q[mu]    <= now_inc[31:0];
          sym_abs_q[mu]    <= {CQF_ABS_W{1'b0}};
          sym_aslot_q[mu]  <= {CQF_ABS_W{1'b0}};
          sym_slot_q[mu]   <= 4'd0;
          sym_symbol_q[mu] <= 4'd0;
          sym_stb_q[mu]    <= 1'b1;
        end else if (sym_left_q[mu] == {{(SymW - 1) {1'b0}}, 1'b1}) begin
          sym_stb_q[mu] <= 1'b1;
          sym_air_q[mu] <= now_inc[31:0];
          sym_abs_q[mu] <= sym_abs_q[mu] + 1'b1;
          // The last symbol of a subframe is symbol 13 as well, so the wrap needs no case of its own.
          if (sym_symbol_q[mu] == LastSymbol) begin
            sym_aslot_q[mu] <= sym_aslot_q[mu] + 1'b1;
          end
          if (sym_n_q[mu] == last_pos(mu[CQF_MU_W-1:0])) begin
            sym_n_q[mu]      <= {PosW{1'b0}};
            sym_slot_q[mu]   <= 4'd0;
            sym_symbol_q[mu] <= 4'd0;
            sym_left_q[mu]   <= sym_len(mu[CQF_MU_W-1:0]) + LongCp;
          end else begin
            sym_n_q[mu] <= sym_n_q[mu] + 1'b1;
            if (sym_symbol_q[mu] == LastSymbol) begin
              sym_slot_q[mu]   <= sym_slot_q[mu] + 1'b1;
              sym_symbol_q[mu] <= 4'd0;
            end else begin
              sym_symbol_q[mu] <= sym_symbol_q[mu] + 1'b1;
            end
            if (sym_n_q[mu] + 1'b1 == half_pos(mu[CQF_MU_W-1:0])) begin
              sym_left_q[mu] <= sym_len(mu[CQF_MU_W-1:0]) + LongCp;
            end else begin
              sym_left_q[mu] <= sym_len(mu[CQF_MU_W-1:0]);
            end
          end
        end else begin
          sym_stb_q[mu]  <= 1'b0;
          sym_left_q[mu] <= sym_left_q[mu] - 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  genvar m;
  generate
    for (m = 0; m < CQF_NUM_MU; m = m + 1) begin : g_sym_out
      assign time_sym_stb[m]           = sym_stb_q[m] && valid_q;
      assign time_sym_abs[m*16+:16]    = sym_abs_q[m];
      assign time_sym_aslot[m*16+:16]  = sym_aslot_q[m];
      assign time_sym_air[m*32+:32]    = sym_air_q[m];
      assign time_sym_pos[m*6+:6]      = sym_n_q[m];
      assign time_sym_subframe[m*4+:4] = sf_q;
      assign time_sym_slot[m*4+:4]     = sym_slot_q[m];
      assign time_sym_symbol[m*4+:4]   = sym_symbol_q[m];
      assign time_sym_frame[m*8+:8]    = frame_cnt_q[7:0];
    end
  endgenerate

  assign time_next        = now_next;
  assign time_valid       = valid_q;
  assign time_frame_stb   = frame_stb_q && valid_q;
  assign time_frame_id    = frame_cnt_q[7:0];
  assign time_frame_cnt   = frame_cnt_q;
  assign time_frame_start = frame_start_q;
  assign time_step_stb    = step_stb_q;
  assign time_step_size   = step_size_q;
  assign time_ev_valid    = ev_valid_q;
  assign time_ev_id       = StepEventId;
  assign time_ev_inc      = ev_inc_q;
  assign time_irq_step    = step_stb_q;

endmodule
