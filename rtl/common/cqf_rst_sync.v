// Reset synchronizer, asynchronous assertion and synchronous release.
module cqf_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-1:0] rst_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_q <= {STAGES{1'b0}};
    end else begin
      rst_q <= {rst_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = rst_q[STAGES-1];

endmodule
