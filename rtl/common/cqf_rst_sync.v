// Reset synchronizer, asynchronous assertion and synchronous release.
module cqf_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-2:0] chain_q;
  reg              out_q;  // drives reset pins only

  integer i;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      chain_q <= {(STAGES - 1) {1'b0}};
      out_q   <= 1'b0;
    end else begin
      chain_q[0] <= 1'b1;
      for (i = 1; i < STAGES - 1; i = i + 1) begin
        chain_q[i] <= chain_q[i-1];
      end
      out_q <= chain_q[STAGES-2];
    end
  end

  assign rst_out_n = out_q;

endmodule
