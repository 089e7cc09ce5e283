// Op queue whose head entry is held in a register ahead of the storage.
module cqf_upl_opq #(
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
    output wire [ ADDR_W:0] fifo_count
);

  reg              head_valid_q;
  reg  [WIDTH-1:0] head_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the body never fills
  wire             body_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             body_out_valid;
  wire [WIDTH-1:0] body_out_data;
  wire [ ADDR_W:0] body_count;

  // The body only holds entries behind a valid head, so the queue holds DEPTH entries
  // exactly when the body holds one fewer. The body keeps DEPTH entries of storage, a
  // power of two, and one of them stays unused.
  wire             push = fifo_in_valid && fifo_in_ready;
  wire             head_free = !head_valid_q || fifo_out_ready;
  wire             head_from_body = head_free && body_out_valid;
  wire             head_from_input = head_free && !body_out_valid && push;

  assign fifo_in_ready  = (body_count != DEPTH[ADDR_W:0] - 1'b1);
  assign fifo_out_valid = head_valid_q;
  assign fifo_out_data  = head_q;
  assign fifo_count     = body_count + {{ADDR_W{1'b0}}, head_valid_q};

  cqf_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_body (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (push && !head_from_input),
      .fifo_in_ready (body_in_ready),
      .fifo_in_data  (fifo_in_data),
      .fifo_out_valid(body_out_valid),
      .fifo_out_ready(head_from_body),
      .fifo_out_data (body_out_data),
      .fifo_count    (body_count)
  );

  // HEAD ENTRY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= body_out_valid || push;
    end
  end

  always @(posedge clk) begin
    if (head_from_body) begin
      head_q <= body_out_data;
    end else if (head_from_input) begin
      head_q <= fifo_in_data;
    end
  end

endmodule
