// Record queue of the packet builder kept in a two-port RAM.
module cqf_ulp_bld_ring #(
    parameter integer WIDTH  = 88,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             ring_in_valid,
    output wire             ring_in_ready,
    input  wire [WIDTH-1:0] ring_in_data,
    output wire             ring_out_valid,
    input  wire             ring_out_ready,
    output wire [WIDTH-1:0] ring_out_data
);

  reg  [ADDR_W-1:0] wr_ptr_q;
  reg  [ADDR_W-1:0] rd_ptr_q;
  reg  [  ADDR_W:0] stored_q;  // written and not yet read from the RAM
  reg               out_valid_q;

  wire              push = ring_in_valid && ring_in_ready;
  wire              pop = ring_out_valid && ring_out_ready;

  // The RAM output holds its word until the next read, so it serves as the
  // output register and a read is issued only when that word is gone.
  wire              fetch = (stored_q != {(ADDR_W + 1) {1'b0}}) && (!out_valid_q || pop);

  assign ring_in_ready  = (stored_q != DEPTH[ADDR_W:0]);
  assign ring_out_valid = out_valid_q;

  cqf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (push),
      .ram_wr_addr(wr_ptr_q),
      .ram_wr_data(ring_in_data),
      .ram_rd_en  (fetch),
      .ram_rd_addr(rd_ptr_q),
      .ram_rd_data(ring_out_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= {ADDR_W{1'b0}};
      rd_ptr_q    <= {ADDR_W{1'b0}};
      stored_q    <= {(ADDR_W + 1) {1'b0}};
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, fetch};
      if (fetch) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

endmodule
