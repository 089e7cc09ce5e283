// Reset also disables the properties, which is a synchronous use.
/* verilator lint_off SYNCASYNCNET */
module cqf_win_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_msg_valid,
    input logic         rx_msg_ready,
    input logic [ 63:0] rx_msg_data,
    input logic         rx_msg_first,
    input logic         rx_msg_last,
    input logic [249:0] rx_msg_hdr,
    input logic         win_cp_valid,
    input logic         win_cp_ready,
    input logic [ 63:0] win_cp_data,
    input logic         win_cp_last,
    input logic [447:0] win_cp_hdr,
    input logic         win_up_valid,
    input logic         win_up_ready,
    input logic [ 63:0] win_up_data,
    input logic         win_up_last,
    input logic [447:0] win_up_hdr,
    input logic         win_dl_valid,
    input logic         win_dl_ready,
    input logic [ 63:0] win_dl_data,
    input logic         win_dl_last,
    input logic [447:0] win_dl_hdr,
    input logic         beat_out_valid,
    input logic         hdr_in_ready,
    input logic         hdr_out_valid,
    input logic         result_in_ready,
    input logic         result_out_valid,
    input logic [  2:0] result_valid
);

  // RESET
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_msg_ready);

  // INPUT
  // The header must hold for the whole message, because only the first beat is resolved.
  logic [249:0] in_hdr_q;
  logic         in_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
    end else if (rx_msg_valid && rx_msg_ready) begin
      in_open_q <= !rx_msg_last;
      if (rx_msg_first) in_hdr_q <= rx_msg_hdr;
    end
  end

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_msg_valid && !rx_msg_ready |=> rx_msg_valid && $stable(
      rx_msg_data
  ) && $stable(
      rx_msg_hdr
  ));
  a_in_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_msg_valid && in_open_q |-> !rx_msg_first && rx_msg_hdr == in_hdr_q);
  a_in_first :
  assert property (@(posedge clk) disable iff (!rst_n) rx_msg_valid && !in_open_q |-> rx_msg_first);

  // QUEUES
  a_resolvers_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == 3'b000 || result_valid == 3'b111);
  a_hdr_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_msg_valid && rx_msg_ready && rx_msg_first |-> hdr_in_ready);
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid[0] |-> result_in_ready);
  a_result_has_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) result_out_valid |-> hdr_out_valid);
  a_beat_has_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) beat_out_valid |-> hdr_out_valid);

  // OUTPUTS
  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {win_cp_valid, win_up_valid, win_dl_valid}
  ));
  a_cp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_cp_valid && !win_cp_ready |=> win_cp_valid && $stable(
      win_cp_data
  ) && $stable(
      win_cp_hdr
  ));
  a_up_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_up_valid && !win_up_ready |=> win_up_valid && $stable(
      win_up_data
  ) && $stable(
      win_up_hdr
  ));
  a_dl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_dl_valid && !win_dl_ready |=> win_dl_valid && $stable(
      win_dl_data
  ) && $stable(
      win_dl_hdr
  ));
  a_cp_hdr_in_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_cp_valid && win_cp_ready && !win_cp_last ##1 win_cp_valid |-> $stable(
      win_cp_hdr
  ));
  a_up_hdr_in_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_up_valid && win_up_ready && !win_up_last ##1 win_up_valid |-> $stable(
      win_up_hdr
  ));

  a_dl_hdr_in_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_dl_valid && win_dl_ready && !win_dl_last ##1 win_dl_valid |-> $stable(
      win_dl_hdr
  ));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      win_cp_valid && win_cp_ready && win_cp_last ##1 win_cp_valid);

endmodule

bind cqf_win cqf_win_chk u_win_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_msg_valid    (rx_msg_valid),
    .rx_msg_ready    (rx_msg_ready),
    .rx_msg_data     (rx_msg_data),
    .rx_msg_first    (rx_msg_first),
    .rx_msg_last     (rx_msg_last),
    .rx_msg_hdr      (rx_msg_hdr),
    .win_cp_valid    (win_cp_valid),
    .win_cp_ready    (win_cp_ready),
    .win_cp_data     (win_cp_data),
    .win_cp_last     (win_cp_last),
    .win_cp_hdr      (win_cp_hdr),
    .win_up_valid    (win_up_valid),
    .win_up_ready    (win_up_ready),
    .win_up_data     (win_up_data),
    .win_up_last     (win_up_last),
    .win_up_hdr      (win_up_hdr),
    .win_dl_valid    (win_dl_valid),
    .win_dl_ready    (win_dl_ready),
    .win_dl_data     (win_dl_data),
    .win_dl_last     (win_dl_last),
    .win_dl_hdr      (win_dl_hdr),
    .beat_out_valid  (beat_out_valid),
    .hdr_in_ready    (hdr_in_ready),
    .hdr_out_valid   (hdr_out_valid),
    .result_in_ready (result_in_ready),
    .result_out_valid(result_out_valid),
    .result_valid    (result_valid)
);
