module cqf_event_bound_chk #(
    parameter int BOUND = 2048
) (
    input logic clk_mac,
    input logic clk_radio,
    input logic rst_mac_n,
    input logic rst_radio_n,
    input logic mac_rx_tvalid,
    input logic mac_rx_tready,
    input logic overflow,
    input logic rx_ev_valid,
    input logic rx_ev_ready,
    input logic cpl_ev_valid,
    input logic cpl_ev_ready,
    input logic upl_ev_valid,
    input logic upl_ev_ready,
    input logic ulc_ev_valid,
    input logic ulc_ev_ready
);

  default clocking cb @(posedge clk_radio);
  endclocking
  default disable iff (!rst_radio_n || !rst_mac_n);

  // LAST INGRESS BEAT
  // Events carry no ticket, so each one taken from a C- or U-plane port is
  // held to the latest beat seen at the MAC port. That beat is no earlier
  // than the last byte of the event's own message, so a late event fails
  // at least once the ingress has gone quiet.
  longint radio_cycle = 0;
  longint mac_beat = 0;
  longint reset_seen = 0;
  longint oldest = 0;
  bit overflowed = 1'b0;

  always @(posedge clk_radio) begin
    radio_cycle <= radio_cycle + 1;
  end

  always @(posedge clk_mac) begin
    if (mac_rx_tvalid && mac_rx_tready) begin
      mac_beat <= radio_cycle;
    end
  end

  // A reset restarts the count, because frames cut by it are counted once
  // the core leaves reset.
  always @(posedge clk_radio) begin
    if (!rst_radio_n || !rst_mac_n) begin
      reset_seen <= radio_cycle;
    end
  end

  // The bound holds only while the ingress FIFO does not overflow, so the
  // check stops at the first overflow until the next reset.
  always @(posedge clk_radio) begin
    if (!rst_radio_n || !rst_mac_n) begin
      overflowed <= 1'b0;
    end else if (overflow) begin
      overflowed <= 1'b1;
    end
  end

  longint since;

  always_comb since = radio_cycle - ((mac_beat > reset_seen) ? mac_beat : reset_seen);

  wire [3:0] taken = {
    ulc_ev_valid && ulc_ev_ready,
    upl_ev_valid && upl_ev_ready,
    cpl_ev_valid && cpl_ev_ready,
    rx_ev_valid && rx_ev_ready
  };

  // EVENT AGE
  a_event_bound :
  assert property (taken != 4'd0 && !overflowed && !overflow |-> since <= BOUND)
  else $error("event taken on ports %b %0d cycles after the last ingress beat", $sampled(taken),
              $sampled(since));

  always @(posedge clk_radio) begin
    if (rst_radio_n && rst_mac_n && taken != 4'd0 && !overflowed && since > oldest) begin
      oldest <= since;
    end
  end

  final $display("event bound: latest event %0d cycles after the last ingress beat", oldest);

endmodule

bind cqf_top cqf_event_bound_chk u_cqf_event_bound_chk (
    .clk_mac      (clk_mac),
    .clk_radio    (clk_radio),
    .rst_mac_n    (rst_mac_sync_n),
    .rst_radio_n  (rst_radio_sync_n),
    .mac_rx_tvalid(mac_rx_tvalid),
    .mac_rx_tready(mac_rx_tready),
    .overflow     (u_rx.u_ovf.ovf_irq_overflow),
    .rx_ev_valid  (rx_ev_valid),
    .rx_ev_ready  (rx_ev_ready),
    .cpl_ev_valid (cpl_ev_valid),
    .cpl_ev_ready (cpl_ev_ready),
    .upl_ev_valid (upl_ev_valid),
    .upl_ev_ready (upl_ev_ready),
    .ulc_ev_valid (ulc_ev_valid),
    .ulc_ev_ready (ulc_ev_ready)
);
