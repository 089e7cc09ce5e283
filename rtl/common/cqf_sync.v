// Multi-flop synchronizer for a level signal.
module cqf_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);

  reg [WIDTH-1:0] sync_q [0:STAGES-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < STAGES; i = i + 1) begin
        sync_q[i] <= RESET_VALUE;
      end
    end else begin
      sync_q[0] <= sync_in;
      for (i = 1; i < STAGES; i = i + 1) begin
        sync_q[i] <= sync_q[i-1];
      end
    end
  end

  assign sync_out = sync_q[STAGES-1];

endmodule
