// Ingress overflow count crossed from the MAC side and sent as OVERFLOW and ABORT events.
module cqf_rx_ovf (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] ovf_gray,
    input  wire        ovf_room,
    input  wire        ovf_slot,
    output wire        ovf_push,
    output wire [18:0] ovf_data,
    output reg         ovf_irq_overflow,
    output reg         ovf_irq_abort
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CountW = 8;
  localparam [1:0] StIdle = 2'd0;
  localparam [1:0] StOverflow = 2'd1;
  localparam [1:0] StAbort = 2'd2;

  // CROSSING
  // Three flops, as for the FIFO pointers, because a MAC reset clears the
  // count at once and this side closes only at the second or third edge.
  wire [CountW-1:0] gray_sync;

  cqf_sync #(
      .WIDTH (CountW),
      .STAGES(3)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (ovf_gray),
      .sync_out(gray_sync)
  );

  reg [CountW-1:0] count_sync;
  integer bit_index;

  always @(*) begin
    count_sync[CountW-1] = gray_sync[CountW-1];
    for (bit_index = CountW - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      count_sync[bit_index] = count_sync[bit_index+1] ^ gray_sync[bit_index];
    end
  end

  // EVENTS
  // The frames cut since the last batch go out as one OVERFLOW and one ABORT
  // event, each with the batch size as its increment.
  reg [1:0] state_q;
  reg [CountW-1:0] seen_q;
  reg [CountW-1:0] batch_q;
  wire start = (state_q == StIdle) && (count_sync != seen_q) && ovf_room;

  assign ovf_push = (state_q != StIdle) && ovf_slot;
  assign ovf_data = {
    (state_q == StOverflow) ? {CQF_PLANE_GLOBAL, CQF_CG_OVERFLOW} : {CQF_PLANE_GLOBAL, CQF_CG_ABORT},
    batch_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= StIdle;
      seen_q           <= {CountW{1'b0}};
      batch_q          <= {CountW{1'b0}};
      ovf_irq_overflow <= 1'b0;
      ovf_irq_abort    <= 1'b0;
    end else begin
      ovf_irq_overflow <= start;
      ovf_irq_abort    <= start;
      if (start) begin
        seen_q  <= count_sync;
        batch_q <= count_sync - seen_q;
        state_q <= StOverflow;
      end else if (ovf_push) begin
        state_q <= (state_q == StOverflow) ? StAbort : StIdle;
      end
    end
  end

endmodule
