// Two-port RAM wrapper, one read and one write port on one clock.
module cqf_ram_1r1w #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  // MACRO SELECTION
  // Large arrays map to register-file macros, which take a read and a write
  // in the same cycle. Two single-port macros could only do so by holding a
  // copy each and blocking the read during every write.
  localparam integer KIND_128X64 = 0;
  localparam integer KIND_64X64 = 1;

`ifdef CQF_MACROS
  localparam integer MAX_FLOP_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > MAX_FLOP_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // Narrow words are packed several to a macro row, and the bit write mask
  // of the macro writes one of them alone.
  localparam integer MACRO_WIDTH = 64;
  localparam integer LANES_FIT = (WIDTH < MACRO_WIDTH) ? MACRO_WIDTH / WIDTH : 1;
  localparam integer LANE_W = $clog2(LANES_FIT + 1) - 1;
  localparam integer LANES = 1 << LANE_W;
  localparam integer LANE_SEL_W = (LANE_W > 0) ? LANE_W : 1;
  localparam integer ROWS = (DEPTH + LANES - 1) / LANES;
  localparam integer ROW_W = WIDTH * LANES;

  localparam integer KIND = (ROWS <= 64) ? KIND_64X64 : KIND_128X64;
  localparam integer MACRO_DEPTH = (KIND == KIND_64X64) ? 64 : 128;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer BANKS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer SLICES = (ROW_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer FULL_W = SLICES * MACRO_WIDTH;
  localparam integer ADDR_PAD_W = ADDR_W + LANE_SEL_W + MACRO_ADDR_W + BANK_W;

  generate
    if (USE_MACRO == 0) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          mem[ram_wr_addr] <= ram_wr_data;
        end
      end

      // A read past the last entry of a depth that is not a power of two
      // returns zero, so that every tool gives the same value.
      localparam [ADDR_W:0] DEPTH_END = DEPTH[ADDR_W:0];
      wire rd_inside = ({1'b0, ram_rd_addr} < DEPTH_END);

      // A read of the address being written returns the old word.
      always @(posedge clk) begin
        if (ram_rd_en) begin
          rd_data_q <= rd_inside ? mem[ram_rd_addr] : {WIDTH{1'b0}};
        end
      end

      assign ram_rd_data = rd_data_q;

    end else begin : g_macros

      // ADDRESS SPLIT
      // The address is zero-extended so that every depth splits the same way,
      // and its top bits are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ADDR_PAD_W-1:0] wr_addr_pad = {
        {(LANE_SEL_W + MACRO_ADDR_W + BANK_W) {1'b0}}, ram_wr_addr
      };
      wire [ADDR_PAD_W-1:0] rd_addr_pad = {
        {(LANE_SEL_W + MACRO_ADDR_W + BANK_W) {1'b0}}, ram_rd_addr
      };
      wire [ADDR_PAD_W-1:0] wr_row_addr = wr_addr_pad >> LANE_W;
      wire [ADDR_PAD_W-1:0] rd_row_addr = rd_addr_pad >> LANE_W;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LANE_SEL_W-1:0] wr_lane = (LANE_W > 0) ? wr_addr_pad[LANE_SEL_W-1:0] : {LANE_SEL_W{1'b0}};
      wire [MACRO_ADDR_W-1:0] wr_macro_addr = wr_row_addr[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] rd_macro_addr = rd_row_addr[MACRO_ADDR_W-1:0];
      wire [BANK_W-1:0] wr_bank = (BANKS > 1) ? wr_row_addr[MACRO_ADDR_W+:BANK_W] : {BANK_W{1'b0}};
      wire [BANK_W-1:0] rd_bank = (BANKS > 1) ? rd_row_addr[MACRO_ADDR_W+:BANK_W] : {BANK_W{1'b0}};
      wire [BANKS*FULL_W-1:0] bank_rd_data;

      // Read only by the mux of a multi-bank array.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BANKS-1:0] bank_ren_all;
      /* verilator lint_on UNUSEDSIGNAL */

      // WRITE LANES
      reg [FULL_W-1:0] wr_data_row;
      reg [FULL_W-1:0] wr_mask_row;
      integer lane;

      always @(*) begin
        wr_data_row = {FULL_W{1'b0}};
        wr_mask_row = {FULL_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          wr_data_row[lane*WIDTH+:WIDTH] = ram_wr_data;
          wr_mask_row[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == lane[LANE_SEL_W-1:0]}};
        end
      end

      // MACRO ARRAY
      genvar b;
      genvar s;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = b;
        wire bank_wen = ram_wr_en && (wr_bank == BANK_ID);
        wire bank_ren = ram_rd_en && (rd_bank == BANK_ID);
        assign bank_ren_all[b] = bank_ren;
        for (s = 0; s < SLICES; s = s + 1) begin : g_slice
          wire [MACRO_WIDTH-1:0] slice_wr_data = wr_data_row[s*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] slice_wr_mask = wr_mask_row[s*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] slice_rd_data;
          if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_ren),
                .raddr_in (rd_macro_addr),
                .rdata_out(slice_rd_data),
                .wen_in   (bank_wen),
                .waddr_in (wr_macro_addr),
                .wdata_in (slice_wr_data),
                .wmask_in (slice_wr_mask)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_ren),
                .raddr_in (rd_macro_addr),
                .rdata_out(slice_rd_data),
                .wen_in   (bank_wen),
                .waddr_in (wr_macro_addr),
                .wdata_in (slice_wr_data),
                .wmask_in (slice_wr_mask)
            );
          end
          assign bank_rd_data[b*FULL_W+s*MACRO_WIDTH+:MACRO_WIDTH] = slice_rd_data;
        end
      end

      // READ MUX
      // Pad bits of the last slice are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FULL_W-1:0] rd_row;
      /* verilator lint_on UNUSEDSIGNAL */

      if (BANKS > 1) begin : g_bank_mux
        reg [BANKS-1:0] rd_hot_q;
        reg [FULL_W-1:0] rd_or;
        integer bank_index;

        // A one-hot select keeps the wide mux shallow. It follows the last
        // read, because every macro output holds its value until the next
        // read of that macro.
        always @(posedge clk) begin
          if (ram_rd_en) begin
            rd_hot_q <= bank_ren_all;
          end
        end

        always @(*) begin
          rd_or = {FULL_W{1'b0}};
          for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
            rd_or = rd_or | ({FULL_W{rd_hot_q[bank_index]}} & bank_rd_data[bank_index*FULL_W+:FULL_W]);
          end
        end

        assign rd_row = rd_or;
      end else begin : g_one_bank
        assign rd_row = bank_rd_data;
      end

      if (LANE_W > 0) begin : g_lanes
        wire [LANE_SEL_W-1:0] rd_lane = rd_addr_pad[LANE_SEL_W-1:0];
        reg  [LANE_SEL_W-1:0] rd_lane_q;

        always @(posedge clk) begin
          if (ram_rd_en) begin
            rd_lane_q <= rd_lane;
          end
        end

        assign ram_rd_data = rd_row[rd_lane_q*WIDTH+:WIDTH];
      end else begin : g_one_lane
        assign ram_rd_data = rd_row[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
