// Crossing reset of one clock side, taken from either domain's reset on this clock.
module cqf_xrst (
    input  wire clk,
    input  wire rst_pin_n,     // raw reset of this domain
    input  wire peer_req_n,    // reset request of the other side
    input  wire peer_state_n,  // crossing reset state of the other side
    output wire xrst_req_n,
    output wire xrst_state_n,
    output wire xrst_n
);

  // REQUEST FROM THE OTHER SIDE
  // The other domain's reset reaches this side only through two flops on this
  // clock, so the side closes at the second or third edge after the request
  // falls. Every pointer synchronizer has three flops, so the side is closed
  // by the time a pointer cleared by that reset can reach its logic.
  reg req_sync_q;
  reg state_q;

  always @(posedge clk or negedge rst_pin_n) begin
    if (!rst_pin_n) begin
      req_sync_q <= 1'b0;
      state_q    <= 1'b0;
    end else begin
      req_sync_q <= peer_req_n;
      state_q    <= req_sync_q;
    end
  end

  assign xrst_state_n = state_q;

  // STATE OF THE OTHER SIDE
  wire peer_up;

  cqf_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_sync_state (
      .clk     (clk),
      .rst_n   (rst_pin_n),
      .sync_in (peer_state_n),
      .sync_out(peer_up)
  );

  // OWN REQUEST
  // A reset of this domain keeps the request low until the other side has
  // been seen in reset, so a pulse of any length reaches it.
  reg req_q;

  always @(posedge clk or negedge rst_pin_n) begin
    if (!rst_pin_n) begin
      req_q <= 1'b0;
    end else if (!peer_up) begin
      req_q <= 1'b1;
    end
  end

  assign xrst_req_n = req_q;

  // SIDE RESET
  // Released once the own request is done and the other side is out of its
  // crossing reset, so neither side opens onto pointers from before a reset.
  // It takes the first request flop through a gate, which costs a few
  // picoseconds of resolution time, so that it falls at the same edge as the
  // state.
  reg out_q;  // drives reset pins only

  always @(posedge clk or negedge rst_pin_n) begin
    if (!rst_pin_n) begin
      out_q <= 1'b0;
    end else begin
      out_q <= req_sync_q && req_q && peer_up;
    end
  end

  assign xrst_n = out_q;

endmodule
