// Launch cycle and t1 of one-step Requests, one measurement at a time.
module cqf_owd_launch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] time_now_lo,
    // start of a one-step measurement
    output wire        launch_idle,
    input  wire        launch_start,
    input  wire [63:0] launch_begin,
    // Request ready to be built
    output wire        launch_req_valid,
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

  localparam [2:0] L_IDLE = 3'd0;
  localparam [2:0] L_GRID = 3'd1;
  localparam [2:0] L_SPACE = 3'd2;
  localparam [2:0] L_CYCLE = 3'd3;
  localparam [2:0] L_SECONDS = 3'd4;
  localparam [2:0] L_NS = 3'd5;
  localparam [2:0] L_REQ = 3'd6;

  reg  [ 2:0] state_q;
  reg  [63:0] grid_q;  // launch cycle over 1,536
  reg  [63:0] grid_min_q;  // earliest grid step of the next launch
  reg         spaced_q;  // a launch was scheduled since reset
  reg         over_q;  // local time has passed the last launch plus its slack
  reg  [47:0] sec_q;
  reg  [31:0] ns_q;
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

  always @(*) begin
    div_start    = 1'b0;
    div_dividend = launch_begin + CQF_DM_LEAD;
    div_divisor  = CQF_DM_GRID;
    case (state_q)
      L_IDLE:  div_start = launch_start;
      L_CYCLE: begin
        div_start    = 1'b1;
        div_dividend = grid_q;
        div_divisor  = CQF_DM_GRID_SEC;
      end
      default: ;
    endcase
  end

  assign launch_idle      = (state_q == L_IDLE) && over_q;
  assign launch_req_valid = (state_q == L_REQ);
  assign launch_t1        = {sec_q, ns_q};

  // SCHEDULE
  // The next launch may not come before 11 grid steps (16,896 cycles) after
  // this one, so at most one egress hold falls in any 16,384 cycles.
  wire        grid_early = spaced_q && (grid_q < grid_min_q);
  wire [31:0] since_launch = time_now_lo - launch_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= L_IDLE;
      spaced_q       <= 1'b0;
      over_q         <= 1'b1;
      owd_hold_valid <= 1'b0;
    end else begin
      case (state_q)
        L_IDLE: begin
          if (launch_start) begin
            state_q <= L_GRID;
          end
        end
        L_GRID: begin
          if (div_done) begin
            state_q <= L_SPACE;
          end
        end
        L_SPACE: state_q <= L_CYCLE;
        L_CYCLE: begin
          state_q        <= L_SECONDS;
          spaced_q       <= 1'b1;
          over_q         <= 1'b0;
          owd_hold_valid <= 1'b1;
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
        default: state_q <= L_IDLE;
      endcase

      if (launch_handed) begin
        owd_hold_valid <= 1'b0;
      end

      // Judged on the low word, and kept once seen, so a launch more than
      // 2^31 cycles old never reads as future.
      if ((state_q == L_IDLE) && !since_launch[31] && (since_launch > CQF_DM_SLACK)) begin
        over_q <= 1'b1;
      end
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    case (state_q)
      L_GRID: begin
        if (div_done) begin
          grid_q <= div_quotient;
        end
      end
      L_SPACE: begin
        if (grid_early) begin
          grid_q <= grid_min_q;
        end
      end
      L_CYCLE: begin
        launch_at  <= {grid_q[21:0], 10'd0} + {grid_q[22:0], 9'd0};
        grid_min_q <= grid_q + CQF_DM_SPACING;
      end
      L_SECONDS: begin
        sec_q   <= div_quotient[47:0];
        mul_a_q <= div_remainder;
        mul_b_q <= CQF_DM_GRID_NS[11:0];
        ns_q    <= 32'd0;
      end
      L_NS: begin
        if (mul_b_q[0]) begin
          ns_q <= ns_q + mul_a_q;
        end
        mul_a_q <= {mul_a_q[30:0], 1'b0};
        mul_b_q <= {1'b0, mul_b_q[11:1]};
      end
      default: ;
    endcase
  end

endmodule
