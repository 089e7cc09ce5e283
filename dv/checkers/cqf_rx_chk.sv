module cqf_rx_chk (
    input logic         clk_mac,
    input logic         clk_radio,
    input logic         rst_radio_n,
    input logic         rst_mac_raw_n,
    input logic         rst_radio_raw_n,
    input logic         mac_rx_tready,
    input logic         wr_valid,
    input logic         wr_ready,
    input logic         rx_msg_valid,
    input logic         rx_msg_ready,
    input logic [ 63:0] rx_msg_data,
    input logic [  7:0] rx_msg_keep,
    input logic         rx_msg_first,
    input logic         rx_msg_last,
    input logic         rx_msg_ok,
    input logic [249:0] rx_msg_hdr,
    input logic         rx_ev_valid,
    input logic         rx_ev_ready,
    input logic [ 10:0] rx_ev_id,
    input logic [  7:0] rx_ev_inc,
    input logic         rx_irq_overflow,
    input logic         rx_irq_abort,
    input logic         pq_push,
    input logic         pq_in_ready,
    input logic         dq_push,
    input logic         dq_in_ready,
    input logic         ev_push,
    input logic         ev_in_ready,
    input logic         end_valid,
    input logic         end_pending,
    input logic         dec_valid,
    input logic         dec_pending,
    input logic         commit_now,
    input logic         seq_write_now,
    input logic         seq_read_use,
    input logic [  1:0] open_frames,
    input logic         fifo_valid,
    input logic         fifo_pop,
    input logic         parse_room,
    input logic         xrst_radio_n,
    input logic         head_in_valid,
    input logic         head_in_ready,
    input logic [154:0] head_in_data,
    input logic [154:0] head_data
);

  // MAC PORT
  wire both_raw_high = rst_mac_raw_n && rst_radio_raw_n;

  // The low check starts at the second edge in reset, because the state is arbitrary until the
  // first edge has applied it.
  a_tready_low_in_reset :
  assert property (@(posedge clk_mac) !both_raw_high ##1 !both_raw_high |-> !mac_rx_tready);
  a_tready_after_reset :
  assert property (@(posedge clk_mac) both_raw_high [* 16] |-> mac_rx_tready);
  a_no_write_when_full :
  assert property (@(posedge clk_mac) disable iff (!both_raw_high) wr_valid |-> wr_ready);

  // MESSAGE BUS
  default clocking cb @(posedge clk_radio);
  endclocking
  default disable iff (!rst_radio_n);

  logic         msg_open_q;
  logic [249:0] msg_hdr_q;

  always_ff @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) begin
      msg_open_q <= 1'b0;
      msg_hdr_q  <= '0;
    end else if (rx_msg_valid && rx_msg_ready) begin
      msg_open_q <= !rx_msg_last;
      if (rx_msg_first) msg_hdr_q <= rx_msg_hdr;
    end
  end

  wire [79:0] msg_beat = {rx_msg_data, rx_msg_keep, rx_msg_first, rx_msg_last, rx_msg_ok};

  a_msg_hold :
  assert property (rx_msg_valid && !rx_msg_ready |=> rx_msg_valid && $stable(
      msg_beat
  ) && $stable(
      rx_msg_hdr
  ));
  a_msg_first_opens :
  assert property (rx_msg_valid && rx_msg_first |-> !msg_open_q);
  a_msg_inside :
  assert property (rx_msg_valid && !rx_msg_first |-> msg_open_q);
  a_msg_hdr_stable :
  assert property (rx_msg_valid && !rx_msg_first |-> rx_msg_hdr == msg_hdr_q);
  a_msg_full_beats :
  assert property (rx_msg_valid && !rx_msg_last |-> rx_msg_keep == 8'hFF);
  a_msg_leading_keep :
  assert property (rx_msg_valid |-> ((rx_msg_keep << 1) & ~rx_msg_keep) == 8'h00);

  // EVENTS AND INTERRUPTS
  a_ev_hold :
  assert property (rx_ev_valid && !rx_ev_ready |=> rx_ev_valid && $stable({rx_ev_id, rx_ev_inc}));
  a_ev_nonzero :
  assert property (rx_ev_valid |-> rx_ev_inc != 8'd0);
  a_overflow_is_abort :
  assert property (rx_irq_overflow |-> rx_irq_abort);

  // INTERNAL QUEUES AND PAIRING
  a_pq_room :
  assert property (pq_push |-> pq_in_ready);
  a_dq_room :
  assert property (dq_push |-> dq_in_ready);
  a_ev_room :
  assert property (ev_push |-> ev_in_ready);
  a_end_paired :
  assert property (end_valid |-> !end_pending || commit_now);
  a_decision_paired :
  assert property (dec_valid |-> !dec_pending || commit_now);
  a_seq_no_race :
  assert property (seq_write_now |-> !seq_read_use);
  // The parser waits for the checker at most one pipeline length.
  a_intake_progress :
  assert property (fifo_valid && parse_room |-> ##[0:32] (fifo_pop || !parse_room));
  a_two_frames_at_most :
  assert property (open_frames <= 2'd2);

  // FIFO HEAD
  a_head_pop_valid :
  assert property (@(posedge clk_radio) disable iff (!xrst_radio_n) fifo_pop |-> fifo_valid);
  a_head_held :
  assert property (@(posedge clk_radio) disable iff (!xrst_radio_n)
      fifo_valid && !fifo_pop |=> fifo_valid && $stable(head_data));
  a_head_loads :
  assert property (@(posedge clk_radio) disable iff (!xrst_radio_n)
      head_in_valid && head_in_ready |=> fifo_valid && head_data == $past(head_in_data));
  a_head_refill :
  assert property (@(posedge clk_radio) disable iff (!xrst_radio_n)
      !fifo_valid || fifo_pop |-> head_in_ready);

  c_overflow :
  cover property (rx_irq_overflow);
  c_abort_message :
  cover property (rx_msg_valid && rx_msg_ready && rx_msg_last && !rx_msg_ok);
  c_msg_stall :
  cover property (rx_msg_valid && !rx_msg_ready);

endmodule

module cqf_afifo_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic            wr_clk,
    input logic            wr_rst_n,
    input logic            rd_clk,
    input logic            rd_rst_n,
    input logic            wr_push,
    input logic            rd_pop,
    input logic            rd_empty,
    input logic [ADDR_W:0] wr_level,
    input logic [ADDR_W:0] wr_gray,
    input logic [ADDR_W:0] rd_gray
);

  a_level_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_level <= DEPTH);
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);
  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);
  a_pop_not_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |-> !rd_empty);

endmodule

bind cqf_rx cqf_rx_chk u_rx_chk (
    .clk_mac        (clk_mac),
    .clk_radio      (clk_radio),
    .rst_radio_n    (rst_radio_n),
    .rst_mac_raw_n  (rst_mac_raw_n),
    .rst_radio_raw_n(rst_radio_raw_n),
    .mac_rx_tready  (mac_rx_tready),
    .wr_valid       (wr_valid),
    .wr_ready       (wr_ready),
    .rx_msg_valid   (rx_msg_valid),
    .rx_msg_ready   (rx_msg_ready),
    .rx_msg_data    (rx_msg_data),
    .rx_msg_keep    (rx_msg_keep),
    .rx_msg_first   (rx_msg_first),
    .rx_msg_last    (rx_msg_last),
    .rx_msg_ok      (rx_msg_ok),
    .rx_msg_hdr     (rx_msg_hdr),
    .rx_ev_valid    (rx_ev_valid),
    .rx_ev_ready    (rx_ev_ready),
    .rx_ev_id       (rx_ev_id),
    .rx_ev_inc      (rx_ev_inc),
    .rx_irq_overflow(rx_irq_overflow),
    .rx_irq_abort   (rx_irq_abort),
    .pq_push        (pq_push),
    .pq_in_ready    (pq_in_ready),
    .dq_push        (dq_push),
    .dq_in_ready    (dq_in_ready),
    .ev_push        (ev_push),
    .ev_in_ready    (ev_in_ready),
    .end_valid      (end_valid),
    .end_pending    (u_check.end_q),
    .dec_valid      (u_check.valid_c5),
    .dec_pending    (u_check.dec_q),
    .commit_now     (u_check.commit_now),
    .seq_write_now  (u_check.u_seq.wr_en_q),
    .seq_read_use   (u_check.valid_c3),
    .open_frames    (u_parse.open_frames_q),
    .fifo_valid     (head_valid_q),
    .fifo_pop       (head_ready),
    .parse_room     (room_q),
    .xrst_radio_n   (xrst_radio_n),
    .head_in_valid  (rd_valid),
    .head_in_ready  (rd_ready),
    .head_in_data   (rd_data),
    .head_data      (head_data_q)
);

bind cqf_afifo cqf_afifo_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_afifo_chk (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .wr_push (wr_push),
    .rd_pop  (rd_pop),
    .rd_empty(rd_empty),
    .wr_level(afifo_wr_level),
    .wr_gray (wr_gray_q),
    .rd_gray (rd_gray_q)
);
