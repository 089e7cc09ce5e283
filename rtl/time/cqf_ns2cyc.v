// PTP seconds and nanoseconds to radio cycles, pipelined over five stages.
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

  localparam integer ByteW = 8;
  localparam integer PieceW = 16;
  localparam integer ProdW = 2 * PieceW;
  localparam integer SecOddW = 11;  // width of CQF_SEC_CYC_ODD
  localparam integer SecByteProdW = ByteW + SecOddW;
  localparam integer SecProdW = PieceW + SecOddW;  // piece times CQF_SEC_CYC_ODD
  localparam integer SecW = CQF_TIME_W - CQF_SEC_CYC_SHIFT;  // bits of sec * 1875 that survive mod 2^64
  localparam integer LowW = 50;  // ns * recip, columns 0 to 49
  localparam integer CarryW = LowW - 32;
  localparam integer HighW = 40;  // ns * recip, columns 32 to 71
  localparam integer SecTopW = SecW - 2 * PieceW;
  localparam integer NsBytes = 4;
  localparam integer RecipBytes = 5;
  localparam integer SecBytes = 6;
  localparam integer QHighW = CQF_NS2CYC_Q_W - CQF_SEC_CYC_SHIFT;  // quotient bits added to seconds
  localparam integer SecUpW = SecW - QHighW;  // seconds bits that only take the carry

  // STAGE 1: BYTE PRODUCTS
  // Every product is 8 by 8 or 8 by 11 bits, so the stage fits behind an input port.
  reg valid_s1;
  reg [2*ByteW-1:0] frac_part_s1[0:NsBytes*RecipBytes-1];  // ns byte i times recip byte k at i*5+k
  reg [SecByteProdW-1:0] sec_part_s1[0:SecBytes-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= conv_in_valid;
    end
  end

  genvar i;
  genvar k;
  generate
    for (i = 0; i < NsBytes; i = i + 1) begin : g_ns_byte
      for (k = 0; k < RecipBytes; k = k + 1) begin : g_recip_byte
        always @(posedge clk) begin
          frac_part_s1[i*RecipBytes+k] <= conv_in_ns[i*ByteW+:ByteW] * CQF_NS2CYC_RECIP[k*ByteW+:ByteW];
        end
      end
    end
    for (i = 0; i < SecBytes; i = i + 1) begin : g_sec_byte
      always @(posedge clk) begin
        sec_part_s1[i] <= conv_in_sec[i*ByteW+:ByteW] * CQF_SEC_CYC_ODD;
      end
    end
  endgenerate

  // STAGE 2: PARTIAL PRODUCTS
  reg                 valid_s2;
  reg  [   ProdW-1:0] frac00_s2;  // ns[15:0] * recip[15:0], weight 2^0
  reg  [   ProdW-1:0] frac01_s2;  // weight 2^16
  reg  [   ProdW-1:0] frac10_s2;  // weight 2^16
  reg  [        23:0] frac02_s2;  // weight 2^32
  reg  [   ProdW-1:0] frac11_s2;  // weight 2^32
  reg  [        23:0] frac12_s2;  // weight 2^48
  reg  [SecProdW-1:0] sec0_s2;
  reg  [SecProdW-1:0] sec1_s2;
  reg  [ SecTopW-1:0] sec2_s2;  // only these bits survive the 2^64 wrap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SecProdW-1:0] sec2_full;  // upper bits fall off the 2^64 wrap
  /* verilator lint_on UNUSEDSIGNAL */

  // 16 by 16 product from its four byte products
  function [ProdW-1:0] piece_product;
    input [2*ByteW-1:0] low_low;
    input [2*ByteW-1:0] low_high;
    input [2*ByteW-1:0] high_low;
    input [2*ByteW-1:0] high_high;
    begin
      piece_product = {{PieceW{1'b0}}, low_low}
                    + {{ByteW{1'b0}}, low_high, {ByteW{1'b0}}}
                    + {{ByteW{1'b0}}, high_low, {ByteW{1'b0}}}
                    + {high_high, {PieceW{1'b0}}};
    end
  endfunction

  assign sec2_full = {{ByteW{1'b0}}, sec_part_s1[4]} + {sec_part_s1[5], {ByteW{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    frac00_s2 <= piece_product(frac_part_s1[0], frac_part_s1[1], frac_part_s1[5], frac_part_s1[6]);
    frac01_s2 <= piece_product(frac_part_s1[2], frac_part_s1[3], frac_part_s1[7], frac_part_s1[8]);
    frac10_s2 <= piece_product(
        frac_part_s1[10], frac_part_s1[11], frac_part_s1[15], frac_part_s1[16]
    );
    frac11_s2 <= piece_product(
        frac_part_s1[12], frac_part_s1[13], frac_part_s1[17], frac_part_s1[18]
    );
    frac02_s2 <= {{ByteW{1'b0}}, frac_part_s1[4]} + {frac_part_s1[9], {ByteW{1'b0}}};
    frac12_s2 <= {{ByteW{1'b0}}, frac_part_s1[14]} + {frac_part_s1[19], {ByteW{1'b0}}};
    sec0_s2 <= {{ByteW{1'b0}}, sec_part_s1[0]} + {sec_part_s1[1], {ByteW{1'b0}}};
    sec1_s2 <= {{ByteW{1'b0}}, sec_part_s1[2]} + {sec_part_s1[3], {ByteW{1'b0}}};
    sec2_s2 <= sec2_full[SecTopW-1:0];
  end

  // STAGE 3: COLUMN SUMS
  // The high columns are summed in two parts, and the carry out of the lower
  // part is added with the quotient in stage 4.
  reg                     valid_s3;
  reg  [      CarryW-1:0] frac_low_s3;
  reg  [        PieceW:0] frac_high_low_s3;  // columns 32 to 47 and their carry
  reg  [HighW-PieceW-1:0] frac_high_up_s3;  // columns 48 to 71
  reg  [        SecW-1:0] sec_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        LowW-1:0] frac_low_sum;  // columns 0 to 31 are final and never needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign frac_low_sum = {{(LowW - ProdW) {1'b0}}, frac00_s2}
                      + {{(LowW - ProdW - PieceW) {1'b0}}, frac01_s2, {PieceW{1'b0}}}
                      + {{(LowW - ProdW - PieceW) {1'b0}}, frac10_s2, {PieceW{1'b0}}};

  // The three seconds terms meet in one carry-save level, ahead of a single
  // carry-select add.
  wire [SecW-1:0] sec_term0 = {{(SecW - SecProdW) {1'b0}}, sec0_s2};
  wire [SecW-1:0] sec_term1 = {{(SecW - SecProdW - PieceW) {1'b0}}, sec1_s2, {PieceW{1'b0}}};
  wire [SecW-1:0] sec_term2 = {sec2_s2, {(2 * PieceW) {1'b0}}};
  wire [SecW-1:0] sec_save = sec_term0 ^ sec_term1 ^ sec_term2;
  wire [SecW-1:0] sec_carry = {
    (sec_term0[SecW-2:0] & sec_term1[SecW-2:0]) | (sec_term0[SecW-2:0] & sec_term2[SecW-2:0])
        | (sec_term1[SecW-2:0] & sec_term2[SecW-2:0]),
    1'b0
  };
  wire [SecW-1:0] sec_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire sec_wrap;  // seconds wrap with local time
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_add_cs #(
      .WIDTH(SecW),
      .SLICE(PieceW)
  ) u_sec_sum (
      .add_a   (sec_save),
      .add_b   (sec_carry),
      .add_cin (1'b0),
      .add_sum (sec_sum),
      .add_cout(sec_wrap)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    frac_low_s3 <= frac_low_sum[LowW-1:32];
    frac_high_low_s3 <= {1'b0, frac02_s2[PieceW-1:0]} + {1'b0, frac11_s2[PieceW-1:0]};
    frac_high_up_s3 <= {{(HighW - PieceW - 8) {1'b0}}, frac02_s2[23:PieceW]}
                     + {{(HighW - ProdW) {1'b0}}, frac11_s2[ProdW-1:PieceW]}
                     + frac12_s2;
    sec_s3 <= sec_sum;
  end

  // STAGE 4: QUOTIENT
  // The full product is below 2^72, so the high sum can wrap at 40 bits. The
  // seconds are incremented here as well, so the last stage only selects the
  // carry out of the quotient bits.
  reg                       valid_s4;
  reg  [CQF_NS2CYC_Q_W-1:0] cyc_frac_s4;
  reg  [          SecW-1:0] sec_s4;
  reg  [        SecUpW-1:0] sec_up_inc_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         HighW-1:0] frac_top;  // columns below the shift are the remainder
  /* verilator lint_on UNUSEDSIGNAL */

  assign frac_top = {frac_high_up_s3, frac_high_low_s3[PieceW-1:0]}
                  + {{(HighW - PieceW - 1) {1'b0}}, frac_high_low_s3[PieceW], {PieceW{1'b0}}}
                  + {{(HighW - CarryW) {1'b0}}, frac_low_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    cyc_frac_s4   <= frac_top[CQF_NS2CYC_SHIFT-32+:CQF_NS2CYC_Q_W];
    sec_s4        <= sec_s3;
    sec_up_inc_s4 <= sec_s3[SecW-1:QHighW] + 1'b1;
  end

  // STAGE 5: SECONDS PLUS FRACTION
  reg                   valid_s5;
  reg  [CQF_TIME_W-1:0] cyc_s5;
  wire [      QHighW:0] sec_low_sum;
  wire [    SecUpW-1:0] sec_up;

  assign sec_low_sum = {1'b0, sec_s4[QHighW-1:0]}
                     + {1'b0, cyc_frac_s4[CQF_NS2CYC_Q_W-1:CQF_SEC_CYC_SHIFT]};
  assign sec_up = sec_low_sum[QHighW] ? sec_up_inc_s4 : sec_s4[SecW-1:QHighW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    cyc_s5 <= {sec_up, sec_low_sum[QHighW-1:0], cyc_frac_s4[CQF_SEC_CYC_SHIFT-1:0]};
  end

  assign conv_out_valid = valid_s5;
  assign conv_out_cyc   = cyc_s5;

endmodule
