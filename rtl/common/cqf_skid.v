// Two-entry skid register that cuts the ready path and passes one beat per cycle.
module cqf_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             skid_in_valid,
    output wire             skid_in_ready,
    input  wire [WIDTH-1:0] skid_in_data,
    output wire             skid_out_valid,
    input  wire             skid_out_ready,
    output wire [WIDTH-1:0] skid_out_data
);

  reg             run_q;
  reg             main_valid_q;
  reg             spare_valid_q;
  reg [WIDTH-1:0] main_q;
  reg [WIDTH-1:0] spare_q;

  wire push = skid_in_valid && skid_in_ready;
  wire main_free = !main_valid_q || skid_out_ready;

  // Ready depends on registers only, so the source never sees the sink's ready.
  assign skid_in_ready  = run_q && !spare_valid_q;
  assign skid_out_valid = main_valid_q;
  assign skid_out_data  = main_q;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (main_free) begin
        main_valid_q  <= spare_valid_q || push;
        spare_valid_q <= 1'b0;
      end else if (push) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always @(posedge clk) begin
    if (main_free) begin
      main_q <= spare_valid_q ? spare_q : skid_in_data;
    end
    if (push && !main_free) begin
      spare_q <= skid_in_data;
    end
  end

endmodule
