module cqf_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic [ 8:0] ev_valid,
    input logic [ 8:0] ev_ready,
    input logic [98:0] ev_id,
    input logic [71:0] ev_inc,
    input logic [ 8:0] arb_valid,
    input logic [ 8:0] arb_ready,
    input logic [ 8:0] irq_status,
    input logic [ 8:0] irq_enable,
    input logic        irq,
    input logic        epoch_stb,
    input logic        dm_start_valid,
    input logic        dm_req_valid,
    input logic        hold_start,
    input logic        epoch_hold,
    input logic        flush_busy,
    input logic [63:0] stream_dl_en,
    input logic [63:0] tab_stream_dl_en
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire setup = psel && !penable;
  wire access = psel && penable;
  wire counter_addr = (paddr[15:13] == 3'b001);
  wire result_addr = (paddr[15:12] == 4'h4);

  // APB REQUESTER RULES
  wire [52:0] request = {paddr, pwrite, pwdata, pstrb};

  a_setup_then_access :
  assert property (setup |=> access);
  a_setup_stable :
  assert property (setup |=> $stable(request));
  a_wait_stable :
  assert property (access && !pready |=> access && $stable(request));

  // APB COMPLETER RULES
  a_slverr_at_end :
  assert property (pslverr |-> access && pready);
  // A request whose setup phase fell in reset waits one cycle more.
  a_one_wait :
  assert property (setup && $past(rst_n) && !(!pwrite && counter_addr) && !result_addr |=>
                   !pready ##1 pready);
  a_counter_read_bound :
  assert property (setup && !pwrite && counter_addr |-> ##[1:16] pready);
  a_result_bound :
  assert property (setup && result_addr |-> ##[1:16] pready);
  a_access_bound :
  assert property (access |-> ##[0:17] pready);

  // EVENT PORTS
  // The grant is checked behind the port registers, where the arbiter sees the ports.
  a_one_grant :
  assert property ($onehot0(arb_ready));
  a_ready_needs_valid :
  assert property ((arb_ready & ~arb_valid) == 9'd0);

  for (genvar p = 0; p < 9; p++) begin : g_port
    a_valid_holds :
    assert property (ev_valid[p] && !ev_ready[p] |=> ev_valid[p]);
    a_id_holds :
    assert property (ev_valid[p] && !ev_ready[p] |=> $stable(ev_id[11*p+:11]));
    a_inc_holds :
    assert property (ev_valid[p] && !ev_ready[p] |=> $stable(ev_inc[8*p+:8]));
    a_served :
    assert property (ev_valid[p] |-> ##[0:16] ev_ready[p]);
  end

  // INTERRUPTS
  a_irq_level :
  assert property (irq == $past(|(irq_status & irq_enable)));

  // DOWNLINK ENABLES
  // The buffer takes the streams of one entry per fall, and falls three cycles apart.
  logic [63:0] dl_en_q;
  logic [15:0] entry_fall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_en_q <= '0;
    end else begin
      dl_en_q <= stream_dl_en;
    end
  end

  always_comb for (int e = 0; e < 16; e++) entry_fall[e] = |(dl_en_q[4*e+:4] & ~stream_dl_en[4*e+:4]);

  a_one_entry_falls :
  assert property ($onehot0(entry_fall));
  a_hold_falls_apart :
  assert property (epoch_hold && (entry_fall != 16'd0) |=> (entry_fall == 16'd0) [* 2]);

  // EPOCH HOLD
  // Cycles from the last write that started or moved a hold, and from the write that
  // started it, each 1 in the cycle after the write and saturated
  logic [14:0] since_hold_start;
  logic [14:0] since_hold_first;
  logic        hold_fell_q;  // an entry has fallen since the hold started
  wire         hold_first = hold_start && !epoch_hold;
  wire         staggering = epoch_hold && (since_hold_first <= 15'd48);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_hold_start <= '1;
      since_hold_first <= '1;
      hold_fell_q      <= 1'b0;
    end else begin
      if (hold_start) begin
        since_hold_start <= 15'd1;
      end else if (since_hold_start != '1) begin
        since_hold_start <= since_hold_start + 15'd1;
      end
      if (hold_first) begin
        since_hold_first <= 15'd1;
        hold_fell_q      <= 1'b0;
      end else begin
        if (since_hold_first != '1) begin
          since_hold_first <= since_hold_first + 15'd1;
        end
        if (staggering && (entry_fall != 16'd0)) begin
          hold_fell_q <= 1'b1;
        end
      end
    end
  end

  // Entry e is disabled from W + 3e + 1 and keeps its enables until then
  for (genvar e = 0; e < 16; e++) begin : g_entry
    a_hold_entry_off :
    assert property (epoch_hold && (since_hold_first > 3 * e) |-> stream_dl_en[4*e+:4] == 4'd0);
    a_hold_entry_kept :
    assert property (epoch_hold && (since_hold_first <= 3 * e) |->
        stream_dl_en[4*e+:4] == dl_en_q[4*e+:4]);
  end

  a_hold_masks :
  assert property (epoch_hold && (since_hold_first >= 15'd46) |-> stream_dl_en == 64'd0);
  a_hold_no_rise :
  assert property (epoch_hold |-> (stream_dl_en & ~dl_en_q) == 64'd0);
  a_registers_outside_hold :
  assert property (!epoch_hold |-> stream_dl_en == tab_stream_dl_en);
  a_hold_busy_through :
  assert property (staggering && (hold_fell_q || (entry_fall != 16'd0)) |-> flush_busy);
  a_hold_from_write :
  assert property (since_hold_start <= 15'd12335 |-> epoch_hold);
  a_hold_lifts :
  assert property (since_hold_start > 15'd12335 && !flush_busy |-> !epoch_hold);
  a_hold_lifts_idle :
  assert property ($fell(epoch_hold) |-> !flush_busy);

  // QUIET IN RESET
  // Checked from the second edge in reset, because the state is arbitrary until the first edge has applied it
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !epoch_stb && !dm_start_valid && !dm_req_valid);

endmodule

module cqf_csr_wset_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic       land_tag,
    input logic       conv_out_valid,
    input logic       wset_commit,
    input logic       wset_irq_switch,
    input logic       wset_irq_refused
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  `include "cqf_csr.vh"

  wire checking = (state == CSR_WS_SCAN) || (state == CSR_WS_LIMIT) || (state == CSR_WS_DECIDE);

  // CONVERTER AND OUTCOMES
  a_tag_matches_converter :
  assert property (land_tag |-> conv_out_valid);
  a_one_outcome :
  assert property (!(wset_irq_switch && wset_irq_refused));
  a_check_bounded :
  assert property (wset_commit ##1 !wset_commit [* 80] |-> !checking);

endmodule

bind cqf_csr cqf_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .ev_valid({tx_ev_valid, cap_ev_valid, ulc_ev_valid, owd_ev_valid, rel_ev_valid, upl_ev_valid,
               cpl_ev_valid, time_ev_valid, rx_ev_valid}),
    .ev_ready({tx_ev_ready, cap_ev_ready, ulc_ev_ready, owd_ev_ready, rel_ev_ready, upl_ev_ready,
               cpl_ev_ready, time_ev_ready, rx_ev_ready}),
    .ev_id({tx_ev_id, cap_ev_id, ulc_ev_id, owd_ev_id, rel_ev_id, upl_ev_id, cpl_ev_id, time_ev_id,
            rx_ev_id}),
    .ev_inc({tx_ev_inc, cap_ev_inc, ulc_ev_inc, owd_ev_inc, rel_ev_inc, upl_ev_inc, cpl_ev_inc,
             time_ev_inc, rx_ev_inc}),
    .arb_valid(u_cnt.arb_valid),
    .arb_ready(u_cnt.arb_ready),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable),
    .irq(irq),
    .epoch_stb(cfg_epoch_stb),
    .dm_start_valid(csr_dm_start_valid),
    .dm_req_valid(csr_dm_req_valid),
    .hold_start(hold_start),
    .epoch_hold(epoch_hold_q),
    .flush_busy(flush_busy),
    .stream_dl_en(cfg_stream_dl_en),
    .tab_stream_dl_en(tab_stream_dl_en)
);

bind cqf_csr_wset cqf_csr_wset_chk u_wset_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .state           (state_q),
    .land_tag        (tag_valid_q[TAG_DEPTH-1]),
    .conv_out_valid  (conv_out_valid),
    .wset_commit     (wset_commit),
    .wset_irq_switch (wset_irq_switch),
    .wset_irq_refused(wset_irq_refused)
);
