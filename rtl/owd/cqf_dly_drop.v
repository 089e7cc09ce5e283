// Drops eCPRI delay messages and counts them while delay measurement is not built.
module cqf_dly_drop (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        win_dl_valid,
    output wire        win_dl_ready,
    input  wire        win_dl_last,
    input  wire        win_dl_ok,
    output wire        owd_ev_valid,
    input  wire        owd_ev_ready,
    output wire [10:0] owd_ev_id,
    output wire [7:0]  owd_ev_inc
);

  `include "cqf_defs.vh"

  reg pending_q;

  // A beat is taken only while no count waits, so none is lost.
  wire ev_push = win_dl_valid && win_dl_ready && win_dl_last && win_dl_ok;

  assign win_dl_ready = !pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (ev_push) begin
      pending_q <= 1'b1;
    end else if (owd_ev_ready) begin
      pending_q <= 1'b0;
    end
  end

  assign owd_ev_valid = pending_q;
  assign owd_ev_id    = {CQF_PLANE_GLOBAL, CQF_CG_DELAY_DROP};
  assign owd_ev_inc   = 8'd1;

endmodule
