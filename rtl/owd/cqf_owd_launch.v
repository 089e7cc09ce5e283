// Launch cycle and t1 of one-step Requests, one measurement at a time.
module cqf_owd_launch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] time_now,
    input  wire        time_step,
    // start of a one-step measurement
    output wire        launch_idle,
    output wire        launch_pending,
    input  wire        launch_start,
    input  wire [63:0] launch_begin,
    // Request ready to be built, or dropped by a step before it was built
    output wire        launch_req_valid,
    output wire        launch_drop_valid,
    input  wire        launch_req_taken,
    output reg  [31:0] launch_at,
    output wire [79:0] launch_t1,
    // hold announced to tx until the Request's first beat is taken
    input  wire        launch_handed,
    output reg         owd_hold_valid
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] L_IDLE = 4'd0;
  localparam [3:0] L_AGE_LO = 4'd1;
  localparam [3:0] L_AGE_HI = 4'd2;
  localparam [3:0] L_BASE = 4'd3;
  localparam [3:0] L_GRID = 4'd4;
  localparam [3:0] L_SPACE = 4'd5;
  localparam [3:0] L_CYCLE = 4'd6;
  localparam [3:0] L_SECONDS = 4'd7;
  localparam [3:0] L_NS = 4'd8;
  localparam [3:0] L_REQ = 4'd9;
  localparam [3:0] L_EARLY = 4'd10;
  localparam [3:0] L_PICK = 4'd11;
  localparam [3:0] L_LEAD_LO = 4'd12;
  localparam [3:0] L_LEAD_HI = 4'd13;

  reg  [ 3:0] state_q;
  reg  [63:0] begin_q;  // start time, then the base of the launch
  reg  [63:0] take_q;  // local time when the start was taken
  reg  [31:0] age_lo_q;  // take less start, low word first
  reg         age_borrow_q;
  reg  [31:0] age_hi_q;
  reg         age_lo_big_q;
  reg  [63:0] grid_q;  // launch cycle over 1,536
  reg  [63:0] grid_min_q;  // earliest grid step of the next launch
  reg         grid_min_carry_q;
  reg         spaced_q;  // a launch was scheduled since reset and the last step
  reg         early_spaced_q;  // the grid step is before the earliest allowed, in parts
  reg         early_high_q;
  reg         early_equal_q;
  reg         early_low_q;
  reg         over_q;  // local time has passed the last launch plus its slack
  reg         dead_q;  // local time stepped while this launch was prepared
  reg  [47:0] sec_q;
  reg  [31:0] ns_q;
  reg         ns_carry_q;  // out of the low half, into the high half
  reg  [31:0] mul_a_q;
  reg  [11:0] mul_b_q;

  // DIVIDER
  reg         div_start;
  reg  [63:0] div_dividend;
  reg  [31:0] div_divisor;
  wire        div_done;
  wire [63:0] div_quotient;
  wire [31:0] div_remainder;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        div_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_owd_div u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_start    (div_start),
      .div_dividend (div_dividend),
      .div_divisor  (div_divisor),
      .div_busy     (div_busy),
      .div_done     (div_done),
      .div_quotient (div_quotient),
      .div_remainder(div_remainder)
  );

  // EARLIEST LAUNCH
  // A start older than CQF_DM_AGE_MAX is scheduled from the take instead,
  // so the hold is always announced before it begins. A start that a
  // backward step has put after the take is scheduled from the take.
  wire        start_future = age_hi_q[31];
  wire        start_old = !start_future && ((age_hi_q != 32'd0) || age_lo_big_q);

  // The base and the lead are picked into registers in one cycle and added in
  // two more, a word a cycle, so the divider starts from a register. The
  // picked base replaces the start time. The leads are below 2^32, so the
  // high word only takes the carry.
  reg  [31:0] lead_q;
  reg  [63:0] dividend_q;
  reg         dividend_carry_q;
  wire        pick_take = start_future || start_old;  // scheduled from the take
  wire [32:0] lead_lo = {1'b0, begin_q[31:0]} + {1'b0, lead_q};
  wire [31:0] lead_hi = begin_q[63:32] + {31'd0, dividend_carry_q};
  always @(*) begin
    div_start    = 1'b0;
    div_dividend = dividend_q;
    div_divisor  = CQF_DM_GRID;
    case (state_q)
      L_BASE: begin
        div_start = 1'b1;
      end
      L_CYCLE: begin
        div_start    = 1'b1;
        div_dividend = grid_q;
        div_divisor  = CQF_DM_GRID_SEC;
      end
      default: ;
    endcase
  end

  assign launch_idle       = (state_q == L_IDLE) && over_q;
  assign launch_pending    = (state_q != L_IDLE);
  assign launch_req_valid  = (state_q == L_REQ) && !dead_q && !time_step;
  assign launch_drop_valid = (state_q == L_REQ) && dead_q;
  assign launch_t1         = {sec_q, ns_q};

  // SCHEDULE
  // The next launch may not come before 11 grid steps (16,896 cycles) after
  // this one, so at most one egress hold falls in any 16,384 cycles. A step
  // of local time drops the launch being prepared and forgets the last one.
  wire        grid_early = early_spaced_q && (early_high_q || (early_equal_q && early_low_q));
  wire [31:0] since_launch = time_now[31:0] - launch_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= L_IDLE;
      spaced_q       <= 1'b0;
      over_q         <= 1'b1;
      dead_q         <= 1'b0;
      owd_hold_valid <= 1'b0;
    end else begin
      case (state_q)
        L_IDLE: begin
          dead_q <= 1'b0;
          if (launch_start) begin
            state_q <= L_AGE_LO;
          end
        end
        L_AGE_LO:  state_q <= L_AGE_HI;
        L_AGE_HI:  state_q <= L_PICK;
        L_PICK:    state_q <= L_LEAD_LO;
        L_LEAD_LO: state_q <= L_LEAD_HI;
        L_LEAD_HI: state_q <= L_BASE;
        L_BASE:    state_q <= L_GRID;
        L_GRID: begin
          if (div_done) begin
            state_q <= L_EARLY;
          end
        end
        L_EARLY:   state_q <= L_SPACE;
        L_SPACE:   state_q <= L_CYCLE;
        L_CYCLE: begin
          state_q <= L_SECONDS;
          if (!dead_q && !time_step) begin
            spaced_q       <= 1'b1;
            over_q         <= 1'b0;
            owd_hold_valid <= 1'b1;
          end
        end
        L_SECONDS: begin
          if (div_done) begin
            state_q <= L_NS;
          end
        end
        L_NS: begin
          if (mul_b_q == 12'd0) begin
            state_q <= L_REQ;
          end
        end
        L_REQ: begin
          if (launch_req_taken) begin
            state_q <= L_IDLE;
          end
        end
        default:   state_q <= L_IDLE;
      endcase

      if (launch_handed) begin
        owd_hold_valid <= 1'b0;
      end

      // Judged on the low word, and kept once seen, so a launch more than
      // 2^31 cycles old never reads as future.
      if ((state_q == L_IDLE) && !since_launch[31] && (since_launch > CQF_DM_SLACK)) begin
        over_q <= 1'b1;
      end

      if (time_step) begin
        spaced_q       <= 1'b0;
        over_q         <= 1'b1;
        owd_hold_valid <= 1'b0;
        if ((state_q != L_IDLE) && !((state_q == L_REQ) && launch_req_taken)) begin
          dead_q <= 1'b1;
        end
      end
    end
  end

  // AGE AND NANOSECOND ADDERS
  /* verilator lint_off UNUSEDSIGNAL */
  wire        add_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] age_lo;
  wire        age_lo_carry;
  wire [31:0] age_hi;

  // The nanoseconds are summed in two halves, the carry out of the low half
  // reaching the high half a cycle later. The last step has a zero multiplier
  // bit and adds nothing, so it takes in the final carry.
  wire [31:0] ns_addend = mul_b_q[0] ? mul_a_q : 32'd0;
  wire [16:0] ns_lo_sum = {1'b0, ns_q[15:0]} + {1'b0, ns_addend[15:0]};
  wire [15:0] ns_hi_sum = ns_q[31:16] + ns_addend[31:16] + {15'd0, ns_carry_q};

  cqf_add_cs #(
      .WIDTH(32)
  ) u_age_lo (
      .add_a   (take_q[31:0]),
      .add_b   (~begin_q[31:0]),
      .add_cin (1'b1),
      .add_sum (age_lo),
      .add_cout(age_lo_carry)
  );

  cqf_add_cs #(
      .WIDTH(32)
  ) u_age_hi (
      .add_a   (take_q[63:32]),
      .add_b   (~begin_q[63:32]),
      .add_cin (!age_borrow_q),
      .add_sum (age_hi),
      .add_cout(add_carry)
  );

  // DATAPATH
  always @(posedge clk) begin
    case (state_q)
      L_IDLE: begin
        if (launch_start) begin
          begin_q <= launch_begin;
          take_q  <= time_now;
        end
      end
      L_AGE_LO: begin
        age_lo_q     <= age_lo;
        age_borrow_q <= !age_lo_carry;
      end
      L_AGE_HI: begin
        age_hi_q     <= age_hi;
        age_lo_big_q <= (age_lo_q > CQF_DM_AGE_MAX);
      end
      L_PICK: begin
        if (pick_take) begin
          begin_q <= take_q;
        end
        lead_q <= start_old ? CQF_DM_LEAD_LATE[31:0] : CQF_DM_LEAD[31:0];
      end
      L_LEAD_LO: {dividend_carry_q, dividend_q[31:0]} <= lead_lo;
      L_LEAD_HI: dividend_q[63:32] <= lead_hi;
      L_GRID: begin
        if (div_done) begin
          grid_q <= div_quotient;
        end
      end
      // The 64-bit compare is formed a word at a time in a cycle of its own,
      // and the words are joined in the select.
      L_EARLY: begin
        early_spaced_q <= spaced_q;
        early_high_q   <= (grid_q[63:32] < grid_min_q[63:32]);
        early_equal_q  <= (grid_q[63:32] == grid_min_q[63:32]);
        early_low_q    <= (grid_q[31:0] < grid_min_q[31:0]);
      end
      L_SPACE: begin
        if (grid_early) begin
          grid_q <= grid_min_q;
        end
      end
      // The next launch's bound is summed a word a cycle, the high word while
      // the seconds are divided.
      L_CYCLE: begin
        launch_at <= {grid_q[21:0], 10'd0} + {grid_q[22:0], 9'd0};
        {grid_min_carry_q, grid_min_q[31:0]} <= {1'b0, grid_q[31:0]} + {1'b0, CQF_DM_SPACING[31:0]};
      end
      L_SECONDS: begin
        grid_min_q[63:32] <= grid_q[63:32] + CQF_DM_SPACING[63:32] + {31'd0, grid_min_carry_q};
        sec_q   <= div_quotient[47:0];
        mul_a_q <= div_remainder;
        mul_b_q <= CQF_DM_GRID_NS[11:0];
        ns_q    <= 32'd0;
        ns_carry_q <= 1'b0;
      end
      L_NS: begin
        {ns_carry_q, ns_q[15:0]} <= ns_lo_sum;
        ns_q[31:16] <= ns_hi_sum;
        mul_a_q <= {mul_a_q[30:0], 1'b0};
        mul_b_q <= {1'b0, mul_b_q[11:1]};
      end
      default:   ;
    endcase
  end

endmodule
