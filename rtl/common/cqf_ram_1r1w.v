// Two-port RAM wrapper, one read and one write port on one clock.
module cqf_ram_1r1w #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [WIDTH-1:0]  ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output reg  [WIDTH-1:0]  ram_rd_data
);

  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_wr_en) begin
      mem[ram_wr_addr] <= ram_wr_data;
    end
  end

  // A read of the address being written returns the old word.
  always @(posedge clk) begin
    if (ram_rd_en) begin
      ram_rd_data <= mem[ram_rd_addr];
    end
  end

endmodule
