`timescale 1ps / 1ps

module cqf_top_chk (
    input logic         clk_mac,
    input logic         rst_mac_n,
    input logic         clk_radio,
    input logic         rst_radio_n,
    input logic         mac_rx_tvalid,
    input logic         mac_rx_tready,
    input logic [ 63:0] mac_rx_tdata,
    input logic [  7:0] mac_rx_tkeep,
    input logic         mac_rx_tlast,
    input logic         mac_rx_tuser,
    input logic [ 79:0] mac_rx_sof_ts,
    input logic         mac_tx_tvalid,
    input logic         mac_tx_tready,
    input logic [ 63:0] mac_tx_tdata,
    input logic [  7:0] mac_tx_tkeep,
    input logic         mac_tx_tlast,
    input logic         mac_tx_tuser,
    input logic [  7:0] mac_tx_tag,
    input logic         bf_tvalid,
    input logic         bf_tready,
    input logic [127:0] bf_tdata,
    input logic         bf_first,
    input logic         bf_tlast,
    input logic [  5:0] bf_stream,
    input logic [  1:0] bf_mu,
    input logic [  7:0] bf_frame,
    input logic [  3:0] bf_subframe,
    input logic [  3:0] bf_slot,
    input logic [  3:0] bf_symbol,
    input logic [  8:0] bf_prb,
    input logic [ 14:0] bf_beam,
    input logic         fft_tvalid,
    input logic         fft_tready,
    input logic         prach_tvalid,
    input logic         prach_tready,
    input logic         ulcmd_tvalid,
    input logic         ulcmd_tready,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic         pready,
    input logic [ 31:0] prdata,
    input logic         pslverr,
    input logic         irq
);

  // MAC RX
  property p_mac_rx_stable;
    @(posedge clk_mac) disable iff (!rst_mac_n)
    mac_rx_tvalid && !mac_rx_tready |=> mac_rx_tvalid &&
        $stable(
        {mac_rx_tdata, mac_rx_tkeep, mac_rx_tlast, mac_rx_tuser, mac_rx_sof_ts}
    );
  endproperty
  a_mac_rx_stable :
  assert property (p_mac_rx_stable)
  else $error("mac_rx changed while stalled");

  a_mac_rx_ready_known :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n) !$isunknown(mac_rx_tready))
  else $error("mac_rx_tready unknown");

  // MAC TX
  property p_mac_tx_stable;
    @(posedge clk_mac) disable iff (!rst_mac_n)
    mac_tx_tvalid && !mac_tx_tready |=> mac_tx_tvalid &&
        $stable(
        {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, mac_tx_tuser, mac_tx_tag}
    );
  endproperty
  a_mac_tx_stable :
  assert property (p_mac_tx_stable)
  else $error("mac_tx changed while stalled");

  // BEAMFORMER
  property p_bf_stable;
    @(posedge clk_radio) disable iff (!rst_radio_n)
    bf_tvalid && !bf_tready |=> bf_tvalid && $stable(
        {
        bf_tdata, bf_first, bf_tlast, bf_stream, bf_mu, bf_frame, bf_subframe, bf_slot, bf_symbol,
        bf_prb, bf_beam
    }
    );
  endproperty
  a_bf_stable :
  assert property (p_bf_stable)
  else $error("bf changed while stalled");

  a_bf_valid_known :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n) !$isunknown(bf_tvalid))
  else $error("bf_tvalid unknown");

  a_bf_sideband_known :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n) bf_tvalid |-> !$isunknown(
      {bf_tdata, bf_first, bf_tlast, bf_stream, bf_prb, bf_beam}
  ))
  else $error("bf beat unknown");

  // UPLINK, HELD IDLE
  a_ulcmd_stable :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n)
      ulcmd_tvalid && !ulcmd_tready |=> ulcmd_tvalid)
  else $error("ulcmd_tvalid dropped while stalled");

  a_fft_stable :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n)
      fft_tvalid && !fft_tready |=> fft_tvalid)
  else $error("fft_tvalid dropped while stalled");

  a_prach_stable :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n)
      prach_tvalid && !prach_tready |=> prach_tvalid)
  else $error("prach_tvalid dropped while stalled");

  a_fft_ready_known :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n) !$isunknown(
      {fft_tready, prach_tready, ulcmd_tvalid}
  ))
  else $error("uplink handshake unknown");

  // APB
  a_apb_setup :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n)
      psel && !penable |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("APB setup not followed by access");

  a_apb_hold :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("APB access changed while waiting");

  a_apb_ready_known :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else $error("APB response unknown");

  a_apb_rdata_known :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n)
      psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("APB read data unknown");

  a_irq_known :
  assert property (@(posedge clk_radio) disable iff (!rst_radio_n) !$isunknown(irq))
  else $error("irq unknown");

  // PORT COVER POINTS
  localparam int RadioPoints = 6;
  localparam int MacPoints = 2;
  localparam string RadioName[RadioPoints] = '{
      "bf_stall",
      "bf_symbols_back_to_back",
      "bf_nonzero_beam",
      "irq_rise",
      "apb_slverr",
      "apb_wait"
  };
  localparam string MacName[MacPoints] = '{"mac_rx_ready_low", "mac_rx_bad_frame"};
  // The counts start at zero once and are only added to, across resets
  /* verilator lint_off PROCASSINIT */
  longint radio_hits[RadioPoints] = '{default: 0};
  longint mac_hits[MacPoints] = '{default: 0};
  /* verilator lint_on PROCASSINIT */
  logic bf_last_seen_q;
  logic irq_q;

  always @(posedge clk_radio) begin
    if (rst_radio_n) begin
      if (bf_tvalid && !bf_tready) radio_hits[0] <= radio_hits[0] + 1;
      if (bf_tvalid && bf_tready && bf_first && bf_last_seen_q) radio_hits[1] <= radio_hits[1] + 1;
      if (bf_tvalid && bf_tready && bf_beam != 0) radio_hits[2] <= radio_hits[2] + 1;
      if (irq && !irq_q) radio_hits[3] <= radio_hits[3] + 1;
      if (psel && penable && pready && pslverr) radio_hits[4] <= radio_hits[4] + 1;
      if (psel && penable && !pready) radio_hits[5] <= radio_hits[5] + 1;
    end
    bf_last_seen_q <= bf_tvalid && bf_tready && bf_tlast;
    irq_q <= irq;
  end

  always @(posedge clk_mac) begin
    if (rst_mac_n && rst_radio_n) begin
      if (mac_rx_tvalid && !mac_rx_tready) mac_hits[0] <= mac_hits[0] + 1;
      if (mac_rx_tvalid && mac_rx_tready && mac_rx_tlast && mac_rx_tuser)
        mac_hits[1] <= mac_hits[1] + 1;
    end
  end

  final begin
    automatic string never = "";
    for (int i = 0; i < RadioPoints; i++) begin
      if (radio_hits[i] == 0) never = {never, " ", RadioName[i]};
    end
    for (int i = 0; i < MacPoints; i++) begin
      if (mac_hits[i] == 0) never = {never, " ", MacName[i]};
    end
    $display("cover: port points never hit:%s", never);
  end

endmodule

bind cqf_top cqf_top_chk u_cqf_top_chk (.*);
