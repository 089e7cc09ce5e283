// Delay arithmetic: order of a Response and its Request, t2 and the delay.
module cqf_owd_calc (
    input  wire        clk,
    // steps, one per cycle of the job
    input  wire        calc_ord,
    input  wire        calc_ord_ts,       // a kept Response against a returned t1
    input  wire        calc_sub,
    input  wire        calc_sub_hi,
    input  wire        calc_t2_add,
    input  wire        calc_t2_fix,
    input  wire        calc_prep,
    input  wire        calc_mul,
    input  wire        calc_ns,
    input  wire        calc_cv,
    // operands
    input  wire [79:0] job_time,          // message timeStamp or returned egress time
    input  wire [79:0] job_sof,           // ingress time of the message
    input  wire [47:0] job_cv,
    input  wire [79:0] st_t1,
    input  wire [79:0] kept_t2,
    input  wire [31:0] cfg_dm_rx_delay,
    input  wire [47:0] cfg_dm_req_comp,
    // results
    output wire        calc_order_after,
    output wire        calc_nsum_neg,
    output wire        calc_nsum_big,
    output wire        calc_mul_done,
    output wire [79:0] calc_t2,
    output wire [31:0] calc_delay
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REGISTERS
  reg [79:0] t1_q;
  reg [79:0] t2_q;
  reg [47:0] order_sec_q;  // ingress time of the Response less t1
  reg        order_borrow_q;  // out of the low half of the seconds
  reg        stamp_borrow_q;
  reg        order_ns_borrow_q;
  reg        stamp_ns_borrow_q;
  reg [32:0] order_ns_q;
  reg [47:0] stamp_sec_q;  // timeStamp of the Response less t1
  reg [32:0] stamp_ns_q;
  reg [23:0] sec_lo_q;
  reg [23:0] sec_hi_q;
  reg        sec_up_q;  // carry into the high half of the seconds
  reg        sec_down_q;  // borrow from the high half
  reg [23:0] sec_lo_next_q;
  reg [23:0] sec_lo_prev_q;
  reg        sec_lo_zero_q;
  reg        sec_lo_full_q;
  reg [23:0] sec_hi_next_q;
  reg [23:0] sec_hi_prev_q;
  reg [33:0] nsum_q;  // signed
  reg [31:0] mul_a_q;
  reg [31:0] mul_b_q;
  reg        comp_borrow_q;  // borrow of the second subtraction out of the low 16 bits
  reg [31:0] comp_q;  // DM_REQ_COMP[47:16], taken with its low bits

  // ORDER OF A RESPONSE AND ITS REQUEST
  // A Response counts only if it came in after its Request went out. The
  // times are registered in the order step, a kept ingress time in the
  // job's own register, so no select stands in front of the subtractions.
  // The seconds and the nanoseconds are each subtracted in two halves, a
  // cycle apart.
  localparam integer HALF = 24;

  wire [79:0] order_t1 = calc_ord_ts ? job_time : st_t1;
  wire [79:0] order_t2 = calc_ord_ts ? kept_t2 : job_time;

  wire [HALF:0] order_sec_lo = {1'b0, job_sof[32+:HALF]} - {1'b0, t1_q[32+:HALF]};
  wire [HALF:0] stamp_sec_lo = {1'b0, t2_q[32+:HALF]} - {1'b0, t1_q[32+:HALF]};
  wire [HALF-1:0] order_sec_hi = job_sof[79-:HALF] - t1_q[79-:HALF] -
      {{(HALF - 1) {1'b0}}, order_borrow_q};
  wire [HALF-1:0] stamp_sec_hi = t2_q[79-:HALF] - t1_q[79-:HALF] -
      {{(HALF - 1) {1'b0}}, stamp_borrow_q};
  wire [16:0] order_ns_lo = {1'b0, job_sof[15:0]} - {1'b0, t1_q[15:0]};
  wire [16:0] stamp_ns_lo = {1'b0, t2_q[15:0]} - {1'b0, t1_q[15:0]};
  wire [16:0] order_ns_hi = {1'b0, job_sof[31:16]} - {1'b0, t1_q[31:16]} -
      {16'd0, order_ns_borrow_q};
  wire [16:0] stamp_ns_hi = {1'b0, t2_q[31:16]} - {1'b0, t1_q[31:16]} - {16'd0, stamp_ns_borrow_q};

  wire        in_after = (!order_sec_q[47] && (order_sec_q != 48'd0)) ||
      ((order_sec_q == 48'd0) && !order_ns_q[32] && (order_ns_q != 33'd0));
  wire        stamp_after = (!stamp_sec_q[47] && (stamp_sec_q != 48'd0)) ||
      ((stamp_sec_q == 48'd0) && !stamp_ns_q[32] && (stamp_ns_q != 33'd0));

  // A Response also needs a timeStamp after t1, which refuses most late
  // Responses to a replaced Request.
  wire order_after = in_after && stamp_after;

  wire [16:0] low_sum = {1'b0, job_cv[15:0]} + {1'b0, cfg_dm_req_comp[15:0]};

  // T2 AND DELAY ADDERS
  // The sums of t2 are formed in carry-select slices, each on its own adder.
  localparam [33:0] NsPerSecWide = {2'b00, CQF_NS_PER_SEC};

  wire [33:0] t2_sum;
  wire [33:0] nsum_up;
  wire [33:0] nsum_down;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2:0] sum_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_add_cs #(
      .WIDTH(34)
  ) u_t2_sum (
      .add_a   ({2'b00, job_sof[31:0]}),
      .add_b   ({{2{cfg_dm_rx_delay[31]}}, cfg_dm_rx_delay}),
      .add_cin (1'b0),
      .add_sum (t2_sum),
      .add_cout(sum_carry[0])
  );

  cqf_add_cs #(
      .WIDTH(34)
  ) u_nsum_up (
      .add_a   (nsum_q),
      .add_b   (NsPerSecWide),
      .add_cin (1'b0),
      .add_sum (nsum_up),
      .add_cout(sum_carry[1])
  );

  cqf_add_cs #(
      .WIDTH(34)
  ) u_nsum_down (
      .add_a   (nsum_q),
      .add_b   (~NsPerSecWide),
      .add_cin (1'b1),
      .add_sum (nsum_down),
      .add_cout(sum_carry[2])
  );

  // DELAY ACCUMULATOR
  // The multiply, the nanoseconds and the two compensation terms share one
  // accumulator. Each addend is picked a cycle ahead and registered, and the
  // carry out of the low half reaches the high half a cycle later, so every
  // add is 16 bits wide from flops. The zero addend after the last one takes
  // in that carry, so the delay is whole two cycles after the last step.
  reg  [31:0] addend_q;
  reg         addend_cin_q;
  reg  [15:0] acc_lo_q;
  reg  [15:0] acc_hi_q;
  reg         acc_carry_q;  // out of the low half, into the high half
  reg  [31:0] addend;
  reg         addend_cin;
  wire [16:0] acc_lo_sum = {1'b0, acc_lo_q} + {1'b0, addend_q[15:0]} + {16'd0, addend_cin_q};
  wire [15:0] acc_hi_sum = acc_hi_q + addend_q[31:16] + {15'd0, acc_carry_q};

  always @(*) begin
    addend     = 32'd0;
    addend_cin = 1'b0;
    if (calc_mul) begin
      addend = calc_mul_done ? nsum_q[31:0] : mul_b_q[0] ? mul_a_q : 32'd0;
    end else if (calc_ns) begin
      addend     = ~job_cv[47:16];
      addend_cin = (low_sum == 17'd0);
    end else if (calc_cv) begin
      addend     = ~comp_q;
      addend_cin = !comp_borrow_q;
    end
  end

  always @(posedge clk) begin
    if (calc_prep) begin
      addend_q     <= 32'd0;
      addend_cin_q <= 1'b0;
      acc_lo_q     <= 16'd0;
      acc_hi_q     <= 16'd0;
      acc_carry_q  <= 1'b0;
    end else begin
      addend_q                <= addend;
      addend_cin_q            <= addend_cin;
      {acc_carry_q, acc_lo_q} <= acc_lo_sum;
      acc_hi_q                <= acc_hi_sum;
    end
  end

  // A non-negative sum stays below 2^33, so the sign of nsum_down tells
  // whether it has reached a second.
  wire nsum_neg = nsum_q[33];
  wire nsum_big = !nsum_neg && !nsum_down[33];

  // The carry into seconds is decided a cycle ahead of the fix, because the
  // answer build that follows the fix loads the whole frame.
  reg  nsum_neg_q;
  reg  nsum_big_q;

  always @(posedge clk) begin
    nsum_neg_q <= nsum_neg;
    nsum_big_q <= nsum_big;
  end

  assign calc_order_after = order_after;
  assign calc_nsum_neg    = nsum_neg_q;
  assign calc_nsum_big    = nsum_big_q;
  assign calc_mul_done    = (mul_b_q == 32'd0);
  assign calc_t2          = {sec_hi_q, sec_lo_q, nsum_q[31:0]};
  assign calc_delay       = {acc_hi_q, acc_lo_q};  // bits [47:16] of the delay

  // DATAPATH
  always @(posedge clk) begin
    if (calc_ord) begin
      t1_q <= order_t1;
      t2_q <= order_t2;
    end
    if (calc_sub) begin
      order_sec_q[HALF-1:0] <= order_sec_lo[HALF-1:0];
      order_borrow_q        <= order_sec_lo[HALF];
      stamp_sec_q[HALF-1:0] <= stamp_sec_lo[HALF-1:0];
      stamp_borrow_q        <= stamp_sec_lo[HALF];
      order_ns_q[15:0]      <= order_ns_lo[15:0];
      order_ns_borrow_q     <= order_ns_lo[16];
      stamp_ns_q[15:0]      <= stamp_ns_lo[15:0];
      stamp_ns_borrow_q     <= stamp_ns_lo[16];
    end
    if (calc_sub_hi) begin
      order_sec_q[47:HALF] <= order_sec_hi;
      stamp_sec_q[47:HALF] <= stamp_sec_hi;
      order_ns_q[32:16]    <= order_ns_hi;
      stamp_ns_q[32:16]    <= stamp_ns_hi;
    end
    // A fix moves the low half of the seconds at once and the high half in the
    // compare step after it, which always comes before the next fix or the answer.
    // Both take a neighbour registered in the cycle before, because the seconds
    // stay still for at least a cycle between two moves.
    if (calc_t2_add) begin
      sec_lo_q   <= job_sof[32+:24];
      sec_hi_q   <= job_sof[56+:24];
      sec_up_q   <= 1'b0;
      sec_down_q <= 1'b0;
      nsum_q     <= t2_sum;
    end else begin
      if (sec_up_q) begin
        sec_hi_q <= sec_hi_next_q;
      end else if (sec_down_q) begin
        sec_hi_q <= sec_hi_prev_q;
      end
      sec_up_q   <= 1'b0;
      sec_down_q <= 1'b0;
      if (calc_t2_fix) begin
        if (nsum_neg_q) begin
          nsum_q     <= nsum_up;
          sec_lo_q   <= sec_lo_prev_q;
          sec_down_q <= sec_lo_zero_q;
        end else if (nsum_big_q) begin
          nsum_q   <= nsum_down;
          sec_lo_q <= sec_lo_next_q;
          sec_up_q <= sec_lo_full_q;
        end
      end
    end

    // Seconds neighbours
    sec_lo_next_q <= sec_lo_q + 24'd1;
    sec_lo_prev_q <= sec_lo_q - 24'd1;
    sec_lo_zero_q <= (sec_lo_q == 24'd0);
    sec_lo_full_q <= (sec_lo_q == 24'hFFFFFF);
    sec_hi_next_q <= sec_hi_q + 24'd1;
    sec_hi_prev_q <= sec_hi_q - 24'd1;

    // Only bits [47:16] of the delay are kept, so the product and the nanoseconds are
    // summed in their low 32 bits, and the low 16 bits of tCV2 and DM_REQ_COMP only
    // lend their borrows, one to each of the two subtractions that follow. The stamp
    // differences are t2 less t1, taken in the order check, so the multiplier starts
    // from flops.
    if (calc_prep) begin
      mul_a_q <= stamp_sec_q[31:0];
      mul_b_q <= CQF_NS_PER_SEC;
      nsum_q  <= {stamp_ns_q[32], stamp_ns_q};
    end
    if (calc_mul) begin
      mul_a_q <= {mul_a_q[30:0], 1'b0};
      mul_b_q <= {1'b0, mul_b_q[31:1]};
    end
    if (calc_ns) begin
      comp_borrow_q <= (low_sum > 17'h10000);
      comp_q <= cfg_dm_req_comp[47:16];
    end
  end

endmodule
