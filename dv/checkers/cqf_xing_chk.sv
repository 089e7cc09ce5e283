`timescale 1ps / 1ps

package cqf_xing_pkg;

  localparam int Radio = 0;
  localparam int Mac = 1;

  longint unsigned compares[2];  // half cycles checked
  int unsigned changes;  // half cycles in which a signal moved off the edge
  int unsigned signals;  // signals that did so at least once

endpackage

module cqf_xing_probe #(
    parameter string Name = "",
    parameter int Domain = 0,
    parameter int Width = 1
) (
    input logic clk,
    input logic pin,
    input logic enable,
    input logic [Width-1:0] value
);
  import cqf_xing_pkg::*;

  logic [Width-1:0] after_rise;
  logic [Width-1:0] at_fall;
  logic enable_after_rise;
  logic enable_at_fall;
  bit rise_taken = 1'b0;
  bit fall_taken = 1'b0;
  int unsigned pin_falls = 0;
  int unsigned falls_at_rise;
  int unsigned falls_at_fall;
  time rise_time;
  time fall_time;
  time last_change = 0;
  bit reported = 1'b0;

  always @(negedge pin) pin_falls++;
  always @(value) last_change = $time;

  function automatic void judge(input logic [Width-1:0] earlier, input logic [Width-1:0] later,
                                input time earlier_time, input string half);
    compares[Domain]++;
    if (later === earlier) return;
    changes++;
    if (reported) return;
    reported = 1'b1;
    signals++;
    $error("%s changed between clock edges in the %s half: %h at %0t ps, %h at %0t ps, last change at %0t ps",
           Name, half, earlier, earlier_time, later, $time, last_change);
  endfunction

  // RISING EDGE
  // The value before the edge is read as the edge wakes this block, ahead of the nonblocking updates
  // of the same time step. The value after it is read 1 ps later, so a change at the edge is legal.
  always @(posedge clk) begin
    if (fall_taken && pin && pin_falls == falls_at_fall && enable_at_fall && enable)
      judge(at_fall, value, fall_time, "second");
    fall_taken = 1'b0;
    #1;
    after_rise = value;
    enable_after_rise = enable;
    rise_time = $time;
    falls_at_rise = pin_falls;
    rise_taken = pin;
  end

  // FALLING EDGE
  always @(negedge clk) begin
    at_fall = value;
    enable_at_fall = enable;
    fall_time = $time;
    if (rise_taken && pin && pin_falls == falls_at_rise && enable_after_rise && enable_at_fall)
      judge(after_rise, at_fall, rise_time, "first");
    rise_taken = 1'b0;
    falls_at_fall = pin_falls;
    fall_taken = pin;
  end

endmodule

module cqf_xing_chk (
    input logic clk_radio,
    input logic rst_radio_n,
    input logic clk_mac,
    input logic rst_mac_n
);
  import cqf_xing_pkg::*;

`define CQF_XING_RADIO(instance, path, qualifier = 1'b1) \
  cqf_xing_probe #(.Name(`"path`"), .Domain(Radio), .Width($bits(path))) instance ( \
      .clk(clk_radio), .pin(rst_radio_n), .enable(qualifier), .value(path));
`define CQF_XING_MAC(instance, path, qualifier = 1'b1) \
  cqf_xing_probe #(.Name(`"path`"), .Domain(Mac), .Width($bits(path))) instance ( \
      .clk(clk_mac), .pin(rst_mac_n), .enable(qualifier), .value(path));

  // Read data is compared only while its valid is high. A write into the slot under the read pointer
  // of an empty FIFO moves it at the writer's edge, which is normal for these FIFOs.

  // READ BY THE RADIO DOMAIN
  `CQF_XING_RADIO(u_rx_rd_valid, u_rx.u_afifo.afifo_rd_valid)
  `CQF_XING_RADIO(u_rx_rd_data, u_rx.u_afifo.afifo_rd_data, u_rx.u_afifo.afifo_rd_valid)
  `CQF_XING_RADIO(u_rx_rd_open, u_rx.u_afifo.afifo_rd_open)
  `CQF_XING_RADIO(u_rx_overflow, u_rx.u_ovf.u_sync.sync_out)
  `CQF_XING_RADIO(u_rx_parse_open, u_rx.u_parse.u_sync_open.sync_out)
  `CQF_XING_RADIO(u_xf_wr_ready, u_tx.u_xf_afifo.afifo_wr_ready)
  `CQF_XING_RADIO(u_xf_wr_open, u_tx.u_xf_afifo.afifo_wr_open)
  `CQF_XING_RADIO(u_xf_wr_level, u_tx.u_xf_afifo.afifo_wr_level)
  `CQF_XING_RADIO(u_xt_rd_valid, u_tx.u_xt_afifo.afifo_rd_valid)
  `CQF_XING_RADIO(u_xt_rd_data, u_tx.u_xt_afifo.afifo_rd_data, u_tx.u_xt_afifo.afifo_rd_valid)
  `CQF_XING_RADIO(u_xt_rd_open, u_tx.u_xt_afifo.afifo_rd_open)
  `CQF_XING_RADIO(u_tx_quiet, u_tx.u_quiet_sync.sync_out)

  // CROSSING RESETS, RADIO SIDE
  `CQF_XING_RADIO(u_rx_xrst_radio_state, u_rx.u_xrst_radio.xrst_state_n)
  `CQF_XING_RADIO(u_rx_xrst_radio, u_rx.u_xrst_radio.xrst_n)
  `CQF_XING_RADIO(u_rx_xrst_radio_req, u_rx.u_xrst_radio.xrst_req_n)
  `CQF_XING_RADIO(u_rx_xrst_radio_peer, u_rx.u_xrst_radio.u_sync_state.sync_out)
  `CQF_XING_RADIO(u_tx_xrst_radio_state, u_tx.u_xrst_radio.xrst_state_n)
  `CQF_XING_RADIO(u_tx_xrst_radio, u_tx.u_xrst_radio.xrst_n)
  `CQF_XING_RADIO(u_tx_xrst_radio_req, u_tx.u_xrst_radio.xrst_req_n)
  `CQF_XING_RADIO(u_tx_xrst_radio_peer, u_tx.u_xrst_radio.u_sync_state.sync_out)

  // RADIO OUTPUTS
  `CQF_XING_RADIO(u_bf_tvalid, cqf_top.bf_tvalid)
  `CQF_XING_RADIO(u_bf_tdata, cqf_top.bf_tdata)
  `CQF_XING_RADIO(u_bf_first, cqf_top.bf_first)
  `CQF_XING_RADIO(u_bf_tlast, cqf_top.bf_tlast)
  `CQF_XING_RADIO(u_bf_stream, cqf_top.bf_stream)
  `CQF_XING_RADIO(u_bf_mu, cqf_top.bf_mu)
  `CQF_XING_RADIO(u_bf_frame, cqf_top.bf_frame)
  `CQF_XING_RADIO(u_bf_subframe, cqf_top.bf_subframe)
  `CQF_XING_RADIO(u_bf_slot, cqf_top.bf_slot)
  `CQF_XING_RADIO(u_bf_symbol, cqf_top.bf_symbol)
  `CQF_XING_RADIO(u_bf_prb, cqf_top.bf_prb)
  `CQF_XING_RADIO(u_bf_beam, cqf_top.bf_beam)
  `CQF_XING_RADIO(u_fft_tready, cqf_top.fft_tready)
  `CQF_XING_RADIO(u_prach_tready, cqf_top.prach_tready)
  `CQF_XING_RADIO(u_ulcmd_tvalid, cqf_top.ulcmd_tvalid)
  `CQF_XING_RADIO(u_ulcmd_stream, cqf_top.ulcmd_stream)
  `CQF_XING_RADIO(u_ulcmd_section_type, cqf_top.ulcmd_section_type)
  `CQF_XING_RADIO(u_ulcmd_frame, cqf_top.ulcmd_frame)
  `CQF_XING_RADIO(u_ulcmd_subframe, cqf_top.ulcmd_subframe)
  `CQF_XING_RADIO(u_ulcmd_slot, cqf_top.ulcmd_slot)
  `CQF_XING_RADIO(u_ulcmd_start_symbol, cqf_top.ulcmd_start_symbol)
  `CQF_XING_RADIO(u_ulcmd_num_symbol, cqf_top.ulcmd_num_symbol)
  `CQF_XING_RADIO(u_ulcmd_section_id, cqf_top.ulcmd_section_id)
  `CQF_XING_RADIO(u_ulcmd_start_prb, cqf_top.ulcmd_start_prb)
  `CQF_XING_RADIO(u_ulcmd_num_prb, cqf_top.ulcmd_num_prb)
  `CQF_XING_RADIO(u_ulcmd_remask, cqf_top.ulcmd_remask)
  `CQF_XING_RADIO(u_ulcmd_beam, cqf_top.ulcmd_beam)
  `CQF_XING_RADIO(u_ulcmd_freq_offset, cqf_top.ulcmd_freq_offset)
  `CQF_XING_RADIO(u_ulcmd_frame_structure, cqf_top.ulcmd_frame_structure)
  `CQF_XING_RADIO(u_ulcmd_time_offset, cqf_top.ulcmd_time_offset)
  `CQF_XING_RADIO(u_ulcmd_cp_length, cqf_top.ulcmd_cp_length)
  `CQF_XING_RADIO(u_pready, cqf_top.pready)
  `CQF_XING_RADIO(u_prdata, cqf_top.prdata)
  `CQF_XING_RADIO(u_pslverr, cqf_top.pslverr)
  `CQF_XING_RADIO(u_irq, cqf_top.irq)

  // READ BY THE MAC DOMAIN
  `CQF_XING_MAC(u_rx_wr_ready, u_rx.u_afifo.afifo_wr_ready)
  `CQF_XING_MAC(u_rx_wr_open, u_rx.u_afifo.afifo_wr_open)
  `CQF_XING_MAC(u_rx_wr_level, u_rx.u_afifo.afifo_wr_level)
  `CQF_XING_MAC(u_xf_rd_valid, u_tx.u_xf_afifo.afifo_rd_valid)
  `CQF_XING_MAC(u_xf_rd_data, u_tx.u_xf_afifo.afifo_rd_data, u_tx.u_xf_afifo.afifo_rd_valid)
  `CQF_XING_MAC(u_xf_rd_open, u_tx.u_xf_afifo.afifo_rd_open)
  `CQF_XING_MAC(u_xt_wr_ready, u_tx.u_xt_afifo.afifo_wr_ready)
  `CQF_XING_MAC(u_xt_wr_open, u_tx.u_xt_afifo.afifo_wr_open)
  `CQF_XING_MAC(u_xt_wr_level, u_tx.u_xt_afifo.afifo_wr_level)

  // CROSSING RESETS, MAC SIDE
  `CQF_XING_MAC(u_rx_xrst_mac_state, u_rx.u_xrst_mac.xrst_state_n)
  `CQF_XING_MAC(u_rx_xrst_mac, u_rx.u_xrst_mac.xrst_n)
  `CQF_XING_MAC(u_rx_xrst_mac_req, u_rx.u_xrst_mac.xrst_req_n)
  `CQF_XING_MAC(u_rx_xrst_mac_peer, u_rx.u_xrst_mac.u_sync_state.sync_out)
  `CQF_XING_MAC(u_tx_xrst_mac_state, u_tx.u_xrst_mac.xrst_state_n)
  `CQF_XING_MAC(u_tx_xrst_mac, u_tx.u_xrst_mac.xrst_n)
  `CQF_XING_MAC(u_tx_xrst_mac_req, u_tx.u_xrst_mac.xrst_req_n)
  `CQF_XING_MAC(u_tx_xrst_mac_peer, u_tx.u_xrst_mac.u_sync_state.sync_out)

  // MAC OUTPUTS
  `CQF_XING_MAC(u_mac_rx_tready, cqf_top.mac_rx_tready)
  `CQF_XING_MAC(u_mac_tx_tvalid, cqf_top.mac_tx_tvalid)
  `CQF_XING_MAC(u_mac_tx_tdata, cqf_top.mac_tx_tdata)
  `CQF_XING_MAC(u_mac_tx_tkeep, cqf_top.mac_tx_tkeep)
  `CQF_XING_MAC(u_mac_tx_tlast, cqf_top.mac_tx_tlast)
  `CQF_XING_MAC(u_mac_tx_tuser, cqf_top.mac_tx_tuser)
  `CQF_XING_MAC(u_mac_tx_tag, cqf_top.mac_tx_tag)

`undef CQF_XING_RADIO
`undef CQF_XING_MAC

  // VERDICT
  // A run that never compared a half cycle of either clock has checked nothing, so it fails.
  final begin
    $display("xing_chk: %0d radio and %0d MAC signal half cycles compared, %0d off-edge changes on %0d signals",
             compares[Radio], compares[Mac], changes, signals);
    if (compares[Radio] == 0 || compares[Mac] == 0)
      $error("xing_chk: no half cycle compared in one of the domains");
  end

endmodule

// The checker is bound in the simulator only. In the Verilator build for line
// coverage its 1 ps sample delays changed how the design's crossings were
// scheduled, and dm_responder and dl_16_entries then sent wrong data there.
`ifndef VERILATOR
bind cqf_top cqf_xing_chk u_xing_chk (
    .clk_radio  (clk_radio),
    .rst_radio_n(rst_radio_n),
    .clk_mac    (clk_mac),
    .rst_mac_n  (rst_mac_n)
);
`endif
