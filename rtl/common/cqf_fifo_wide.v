// Synchronous FIFO for wide words whose push is decided late in the cycle.
module cqf_fifo_wide #(
    parameter integer WIDTH  = 128,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_in_valid,
    output wire             fifo_in_ready,
    input  wire [WIDTH-1:0] fifo_in_data,
    output wire             fifo_out_valid,
    input  wire             fifo_out_ready,
    output wire [WIDTH-1:0] fifo_out_data,
    output wire [ ADDR_W:0] fifo_count
);

  reg  [ WIDTH-1:0] mem                                    [0:DEPTH-1];
  reg  [ADDR_W-1:0] wr_ptr_q;
  reg  [ADDR_W-1:0] rd_ptr_q;
  reg  [  ADDR_W:0] count_q;
  reg               full_q;

  wire              push = fifo_in_valid && !full_q;
  wire              pop = fifo_out_valid && fifo_out_ready;

  assign fifo_in_ready  = !full_q;
  assign fifo_out_valid = (count_q != {(ADDR_W + 1) {1'b0}});
  assign fifo_out_data  = mem[rd_ptr_q];
  assign fifo_count     = count_q;

  // TAIL ENTRY
  // The free entry at the write pointer takes the input in every cycle that
  // the queue has room, so the push reaches only the pointer and the count,
  // never the enables of the storage.
  always @(posedge clk) begin
    if (!full_q) begin
      mem[wr_ptr_q] <= fifo_in_data;
    end
  end

  // POINTERS
  wire [ADDR_W:0] count_next = count_q + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
      full_q   <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= (count_next == DEPTH[ADDR_W:0]);
    end
  end

endmodule
