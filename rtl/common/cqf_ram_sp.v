// Single-port RAM wrapper with one cycle of read latency.
module cqf_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // MACRO SELECTION
  localparam integer KIND_256X256 = 0;
  localparam integer KIND_64X256 = 1;
  localparam integer KIND_2048X39 = 2;

`ifdef CQF_MACROS
  localparam integer MAX_FLOP_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > MAX_FLOP_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  localparam integer KIND = (DEPTH <= 64) ? KIND_64X256 :
      (WIDTH <= 39 && DEPTH > 256) ? KIND_2048X39 : KIND_256X256;
  localparam integer MACRO_DEPTH = (KIND == KIND_64X256) ? 64 : (KIND == KIND_2048X39) ? 2048 : 256;
  localparam integer MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 : 256;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer FULL_W = SLICES * MACRO_WIDTH;
  localparam integer ADDR_PAD_W = ADDR_W + MACRO_ADDR_W + BANK_W;

  generate
    if (USE_MACRO == 0) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // A read past the last entry of a depth that is not a power of two
      // returns zero, so that every tool gives the same value.
      localparam [ADDR_W:0] DEPTH_END = DEPTH[ADDR_W:0];
      wire addr_inside = ({1'b0, ram_addr} < DEPTH_END);

      // A write returns no read data, so rdata holds its last value.
      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem[ram_addr] <= ram_wdata;
          end else begin
            rdata_q <= addr_inside ? mem[ram_addr] : {WIDTH{1'b0}};
          end
        end
      end

      assign ram_rdata = rdata_q;

    end else begin : g_macros

      // ADDRESS SPLIT
      // The address is zero-extended so that every depth splits the same way,
      // and its top bits are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ADDR_PAD_W-1:0] addr_pad = {{(MACRO_ADDR_W + BANK_W) {1'b0}}, ram_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] macro_addr = addr_pad[MACRO_ADDR_W-1:0];
      wire [BANK_W-1:0] bank = (BANKS > 1) ? addr_pad[MACRO_ADDR_W+:BANK_W] : {BANK_W{1'b0}};
      wire [FULL_W-1:0] wdata_pad;
      wire [BANKS*FULL_W-1:0] bank_rdata;

      // Read only by the mux of a multi-bank array.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BANKS-1:0] bank_ce_all;
      /* verilator lint_on UNUSEDSIGNAL */

      if (FULL_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(FULL_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_no_pad
        assign wdata_pad = ram_wdata;
      end

      // MACRO ARRAY
      genvar b;
      genvar s;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = b;
        wire bank_ce = ram_en && (bank == BANK_ID);
        assign bank_ce_all[b] = bank_ce;
        for (s = 0; s < SLICES; s = s + 1) begin : g_slice
          wire [MACRO_WIDTH-1:0] slice_wdata = wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] slice_rdata;
          if (KIND == KIND_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end else if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          assign bank_rdata[b*FULL_W+s*MACRO_WIDTH+:MACRO_WIDTH] = slice_rdata;
        end
      end

      // READ MUX
      // Pad bits of the last slice are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FULL_W-1:0] rdata_full;
      /* verilator lint_on UNUSEDSIGNAL */

      if (BANKS > 1) begin : g_bank_mux
        reg [BANKS-1:0] rd_hot_q;
        reg [FULL_W-1:0] rd_or;
        integer bank_index;

        // A one-hot select keeps the wide mux shallow. It follows the last
        // read, because every macro output holds its value until the next
        // read of that macro.
        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            rd_hot_q <= bank_ce_all;
          end
        end

        always @(*) begin
          rd_or = {FULL_W{1'b0}};
          for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
            rd_or = rd_or | ({FULL_W{rd_hot_q[bank_index]}} & bank_rdata[bank_index*FULL_W+:FULL_W]);
          end
        end

        assign rdata_full = rd_or;
      end else begin : g_one_bank
        assign rdata_full = bank_rdata;
      end

      assign ram_rdata = rdata_full[WIDTH-1:0];

    end
  endgenerate

endmodule
