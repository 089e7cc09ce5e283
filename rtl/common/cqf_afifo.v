// Asynchronous FIFO with gray-coded pointers and a per-side open flag.
module cqf_afifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    // write side
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             afifo_wr_valid,
    output wire             afifo_wr_ready,
    input  wire [WIDTH-1:0] afifo_wr_data,
    output wire             afifo_wr_open,
    output wire [ ADDR_W:0] afifo_wr_level,
    // read side
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    output wire             afifo_rd_valid,
    input  wire             afifo_rd_ready,
    output wire [WIDTH-1:0] afifo_rd_data,
    output wire             afifo_rd_open
);

  localparam integer PtrW = ADDR_W + 1;
  localparam integer PtrStages = 3;

  // Each side is reset on its own clock, the other domain's reset arriving
  // through a two-flop synchronizer. A pointer cleared by a reset takes three
  // flops to reach the other side, so that side is already closed when a
  // mixed or cleared value could show. A side leaves reset only after the
  // other side has been reset and released, so it opens at the next edge.

  // Storage is a flat register vector, not an array, because the two clocks
  // rule out a RAM macro and synthesis refuses arrays of this size.
  reg     [DEPTH*WIDTH-1:0] store_q;

  reg     [       PtrW-1:0] wr_bin_q;
  reg     [       PtrW-1:0] wr_gray_q;
  reg     [       PtrW-1:0] rd_bin_q;
  reg     [       PtrW-1:0] rd_gray_q;
  wire    [       PtrW-1:0] rd_gray_wr;  // read pointer seen by the write side
  wire    [       PtrW-1:0] wr_gray_rd;  // write pointer seen by the read side
  reg     [       PtrW-1:0] rd_bin_wr;
  reg     [       PtrW-1:0] wr_bin_rd;
  reg                       wr_open_q;
  reg                       rd_open_q;
  integer                   i;
  integer                   e;

  // GRAY TO BINARY
  always @(*) begin
    rd_bin_wr[PtrW-1] = rd_gray_wr[PtrW-1];
    wr_bin_rd[PtrW-1] = wr_gray_rd[PtrW-1];
    for (i = PtrW - 2; i >= 0; i = i - 1) begin
      rd_bin_wr[i] = rd_bin_wr[i+1] ^ rd_gray_wr[i];
      wr_bin_rd[i] = wr_bin_rd[i+1] ^ wr_gray_rd[i];
    end
  end

  // WRITE SIDE
  wire [PtrW-1:0] wr_level = wr_bin_q - rd_bin_wr;
  wire            wr_full = (wr_level == DEPTH[PtrW-1:0]);
  wire            wr_push = afifo_wr_valid && afifo_wr_ready;
  wire [PtrW-1:0] wr_bin_next = wr_bin_q + 1'b1;

  assign afifo_wr_ready = wr_open_q && !wr_full;
  assign afifo_wr_open  = wr_open_q;
  assign afifo_wr_level = wr_level;

  // The entry at the write pointer is written in every cycle with room, not
  // only on a push, so the valid, which comes late, reaches the pointers alone
  // and not the enable of every word. The reader cannot see that entry until
  // the pointer has passed it, and the last write before then is the push.
  always @(posedge wr_clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (afifo_wr_ready && (wr_bin_q[ADDR_W-1:0] == e[ADDR_W-1:0])) begin
        store_q[e*WIDTH+:WIDTH] <= afifo_wr_data;
      end
    end
  end

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= {PtrW{1'b0}};
      wr_gray_q <= {PtrW{1'b0}};
      wr_open_q <= 1'b0;
    end else begin
      if (wr_push) begin
        wr_bin_q  <= wr_bin_next;
        wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
      end
      wr_open_q <= 1'b1;
    end
  end

  cqf_sync #(
      .WIDTH (PtrW),
      .STAGES(PtrStages)
  ) u_sync_rd_ptr (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .sync_in (rd_gray_q),
      .sync_out(rd_gray_wr)
  );

  // READ SIDE
  wire            rd_empty = (wr_bin_rd == rd_bin_q);
  wire            rd_pop = afifo_rd_valid && afifo_rd_ready;
  wire [PtrW-1:0] rd_bin_next = rd_bin_q + 1'b1;

  // The head word is masked while it is not valid, because the writer fills
  // the head entry of an empty FIFO on its own clock.
  assign afifo_rd_valid = rd_open_q && !rd_empty;
  assign afifo_rd_data  = store_q[rd_bin_q[ADDR_W-1:0]*WIDTH+:WIDTH] & {WIDTH{afifo_rd_valid}};
  assign afifo_rd_open  = rd_open_q;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= {PtrW{1'b0}};
      rd_gray_q <= {PtrW{1'b0}};
      rd_open_q <= 1'b0;
    end else begin
      if (rd_pop) begin
        rd_bin_q  <= rd_bin_next;
        rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
      end
      rd_open_q <= 1'b1;
    end
  end

  cqf_sync #(
      .WIDTH (PtrW),
      .STAGES(PtrStages)
  ) u_sync_wr_ptr (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .sync_in (wr_gray_q),
      .sync_out(wr_gray_rd)
  );

endmodule
