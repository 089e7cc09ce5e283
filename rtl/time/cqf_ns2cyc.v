// PTP seconds and nanoseconds to radio cycles, pipelined over four stages.
module cqf_ns2cyc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        conv_in_valid,
    input  wire [47:0] conv_in_sec,
    input  wire [31:0] conv_in_ns,
    output wire        conv_out_valid,
    output wire [63:0] conv_out_cyc
);

  `include "cqf_defs.vh"
  `include "cqf_time.vh"

  localparam integer PieceW = 16;
  localparam integer ProdW = 2 * PieceW;
  localparam integer SecProdW = PieceW + 11;  // piece times CQF_SEC_CYC_ODD
  localparam integer SecW = CQF_TIME_W - CQF_SEC_CYC_SHIFT;  // bits of sec * 1875 that survive mod 2^64
  localparam integer LowW = 50;  // ns * recip, columns 0 to 49
  localparam integer CarryW = LowW - 32;
  localparam integer HighW = 40;  // ns * recip, columns 32 to 71
  localparam integer SecTopW = SecW - 2 * PieceW;

  // RECIPROCAL PIECES
  localparam [15:0] Recip0 = CQF_NS2CYC_RECIP[15:0];
  localparam [15:0] Recip1 = CQF_NS2CYC_RECIP[31:16];
  localparam [7:0] Recip2 = CQF_NS2CYC_RECIP[39:32];

  // STAGE 1: PARTIAL PRODUCTS
  reg                 valid_s1;
  reg  [   ProdW-1:0] frac00_s1;  // ns[15:0] * recip[15:0], weight 2^0
  reg  [   ProdW-1:0] frac01_s1;  // weight 2^16
  reg  [   ProdW-1:0] frac10_s1;  // weight 2^16
  reg  [        23:0] frac02_s1;  // weight 2^32
  reg  [   ProdW-1:0] frac11_s1;  // weight 2^32
  reg  [        23:0] frac12_s1;  // weight 2^48
  reg  [SecProdW-1:0] sec0_s1;
  reg  [SecProdW-1:0] sec1_s1;
  reg  [ SecTopW-1:0] sec2_s1;  // only these bits survive the 2^64 wrap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SecProdW-1:0] sec2_full;  // upper bits fall off the 2^64 wrap
  /* verilator lint_on UNUSEDSIGNAL */

  assign sec2_full = conv_in_sec[47:32] * CQF_SEC_CYC_ODD;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= conv_in_valid;
    end
  end

  always @(posedge clk) begin
    frac00_s1 <= conv_in_ns[15:0] * Recip0;
    frac01_s1 <= conv_in_ns[15:0] * Recip1;
    frac10_s1 <= conv_in_ns[31:16] * Recip0;
    frac02_s1 <= conv_in_ns[15:0] * Recip2;
    frac11_s1 <= conv_in_ns[31:16] * Recip1;
    frac12_s1 <= conv_in_ns[31:16] * Recip2;
    sec0_s1   <= conv_in_sec[15:0] * CQF_SEC_CYC_ODD;
    sec1_s1   <= conv_in_sec[31:16] * CQF_SEC_CYC_ODD;
    sec2_s1   <= sec2_full[SecTopW-1:0];
  end

  // STAGE 2: COLUMN SUMS
  reg               valid_s2;
  reg  [CarryW-1:0] frac_low_s2;
  reg  [ HighW-1:0] frac_high_s2;
  reg  [  SecW-1:0] sec_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  LowW-1:0] frac_low_sum;  // columns 0 to 31 are final and never needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign frac_low_sum = {{(LowW - ProdW) {1'b0}}, frac00_s1}
                      + {{(LowW - ProdW - PieceW) {1'b0}}, frac01_s1, {PieceW{1'b0}}}
                      + {{(LowW - ProdW - PieceW) {1'b0}}, frac10_s1, {PieceW{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    frac_low_s2 <= frac_low_sum[LowW-1:32];
    frac_high_s2 <= {{(HighW - 24) {1'b0}}, frac02_s1}
                  + {{(HighW - ProdW) {1'b0}}, frac11_s1}
                  + {frac12_s1, {PieceW{1'b0}}};
    sec_s2 <= {{(SecW - SecProdW) {1'b0}}, sec0_s1}
            + {{(SecW - SecProdW - PieceW) {1'b0}}, sec1_s1, {PieceW{1'b0}}}
            + {sec2_s1, {(2 * PieceW) {1'b0}}};
  end

  // STAGE 3: QUOTIENT
  // The full product is below 2^72, so the high sum can wrap at 40 bits.
  reg                       valid_s3;
  reg  [CQF_NS2CYC_Q_W-1:0] cyc_frac_s3;
  reg  [          SecW-1:0] sec_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         HighW-1:0] frac_top;  // columns below the shift are the remainder
  /* verilator lint_on UNUSEDSIGNAL */

  assign frac_top = frac_high_s2 + {{(HighW - CarryW) {1'b0}}, frac_low_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    cyc_frac_s3 <= frac_top[CQF_NS2CYC_SHIFT-32+:CQF_NS2CYC_Q_W];
    sec_s3      <= sec_s2;
  end

  // STAGE 4: SECONDS PLUS FRACTION
  reg                  valid_s4;
  reg [CQF_TIME_W-1:0] cyc_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    cyc_s4 <= {
      sec_s3 + {{(SecW - (CQF_NS2CYC_Q_W - CQF_SEC_CYC_SHIFT)) {1'b0}},
                         cyc_frac_s3[CQF_NS2CYC_Q_W-1:CQF_SEC_CYC_SHIFT]},
      cyc_frac_s3[CQF_SEC_CYC_SHIFT-1:0]
    };
  end

  assign conv_out_valid = valid_s4;
  assign conv_out_cyc   = cyc_s4;

endmodule
