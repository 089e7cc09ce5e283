// Synchronous FIFO with valid/ready on both sides and registered output.
module cqf_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 8,
    parameter integer ADDR_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_in_valid,
    output wire             fifo_in_ready,
    input  wire [WIDTH-1:0] fifo_in_data,
    output wire             fifo_out_valid,
    input  wire             fifo_out_ready,
    output wire [WIDTH-1:0] fifo_out_data,
    output wire [ADDR_W:0]  fifo_count
);

  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0]   count_q;

  wire push = fifo_in_valid && fifo_in_ready;
  wire pop  = fifo_out_valid && fifo_out_ready;

  assign fifo_in_ready  = (count_q != DEPTH[ADDR_W:0]);
  assign fifo_out_valid = (count_q != {(ADDR_W + 1){1'b0}});
  assign fifo_out_data  = mem[rd_ptr_q];
  assign fifo_count     = count_q;

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= fifo_in_data;
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1){1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      case ({push, pop})
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

endmodule
