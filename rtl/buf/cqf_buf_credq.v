// Queue of reservation credits in due order, held in a RAM with the head shown.
module cqf_buf_credq #(
    parameter integer DEPTH  = 2048,
    parameter integer ADDR_W = 11,
    parameter integer WIDTH  = 52
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             credq_push,
    input  wire [WIDTH-1:0] credq_push_data,
    output wire             credq_head_valid,
    output wire [WIDTH-1:0] credq_head_data,
    input  wire             credq_pop,
    output wire             credq_empty,
    output wire [ ADDR_W:0] credq_count
);

  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] stored_q;  // entries in the RAM not yet read
  reg fetch_q;  // a read is on its way to the head register
  reg head_valid_q;
  reg [WIDTH-1:0] head_q;
  wire [WIDTH-1:0] ram_rd_data;

  // The head is a register loaded from the RAM a cycle after the read, so the bank
  // select of a macro RAM never reaches the due compares behind the head.
  wire fetch = (!head_valid_q || credq_pop) && !fetch_q && (stored_q != {(ADDR_W + 1) {1'b0}});

  // The pop is late, so both counts are formed ahead and the fetch only picks one.
  wire [ADDR_W:0] stored_kept = stored_q + {{ADDR_W{1'b0}}, credq_push};
  wire [ADDR_W:0] stored_taken = stored_q - {{ADDR_W{1'b0}}, !credq_push};

  cqf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (credq_push),
      .ram_wr_addr(wr_ptr_q),
      .ram_wr_data(credq_push_data),
      .ram_rd_en  (fetch),
      .ram_rd_addr(rd_ptr_q),
      .ram_rd_data(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_W{1'b0}};
      rd_ptr_q     <= {ADDR_W{1'b0}};
      stored_q     <= {(ADDR_W + 1) {1'b0}};
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (credq_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= fetch ? stored_taken : stored_kept;
      fetch_q  <= fetch;
      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (credq_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_q) begin
      head_q <= ram_rd_data;
    end
  end

  assign credq_head_valid = head_valid_q;
  assign credq_head_data  = head_q;
  assign credq_empty      = !head_valid_q && !fetch_q && (stored_q == {(ADDR_W + 1) {1'b0}});
  assign credq_count      = stored_q + {{ADDR_W{1'b0}}, head_valid_q || fetch_q};

endmodule
