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
    input  wire [WIDTH-1:0]  ram_wdata,
    output reg  [WIDTH-1:0]  ram_rdata
);

  reg [WIDTH-1:0] mem [0:DEPTH-1];

  // A write returns no read data; rdata holds its last value.
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem[ram_addr];
      end
    end
  end

endmodule
