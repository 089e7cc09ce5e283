module cqf_owd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        win_dl_valid,
    input logic        win_dl_ready,
    input logic        owd_eg_valid,
    input logic        owd_eg_ready,
    input logic [63:0] owd_eg_data,
    input logic [ 7:0] owd_eg_keep,
    input logic        owd_eg_last,
    input logic        owd_eg_launch,
    input logic [31:0] owd_eg_at,
    input logic        owd_ev_valid,
    input logic        owd_ev_ready,
    input logic [10:0] owd_ev_id,
    input logic        owd_dm_rsp_valid,
    input logic        csr_dm_req_valid,
    input logic        request_taken,
    input logic        response_start,
    input logic        frame_start,
    input logic        ts_push,
    input logic        ts_room
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [3:0] beat_q;  // beats of the frame in progress
  logic       answer_q;  // a Request waits for its Response
  logic       side_q;  // a result access waits for its answer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= 4'd0;
      answer_q <= 1'b0;
      side_q   <= 1'b0;
    end else begin
      if (owd_eg_valid && owd_eg_ready) beat_q <= owd_eg_last ? 4'd0 : beat_q + 4'd1;
      if (request_taken) answer_q <= 1'b1;
      else if (response_start) answer_q <= 1'b0;
      if (csr_dm_req_valid) side_q <= 1'b1;
      else if (owd_dm_rsp_valid) side_q <= 1'b0;
    end
  end

  // HANDSHAKES
  a_no_message_in_reset :
  assert property (@(posedge clk) !rst_n |-> !win_dl_ready);
  a_eg_stable :
  assert property (owd_eg_valid && !owd_eg_ready |=> owd_eg_valid && $stable(
      {owd_eg_data, owd_eg_keep, owd_eg_last, owd_eg_launch, owd_eg_at}
  ));
  a_ev_stable :
  assert property (owd_ev_valid && !owd_ev_ready |=> owd_ev_valid && $stable(owd_ev_id));
  a_ts_room :
  assert property (ts_push |-> ts_room);

  // FRAMES
  // Every delay frame is 60 bytes, eight beats with four bytes in the last.
  a_frame_length :
  assert property (owd_eg_valid |-> owd_eg_last == (beat_q == 4'd7));
  a_frame_keep :
  assert property (owd_eg_valid |-> owd_eg_keep == (owd_eg_last ? 8'hF0 : 8'hFF));
  a_launch_first :
  assert property (owd_eg_valid && owd_eg_launch |-> beat_q == 4'd0);

  // RESPONSES
  // The responder handles one message at a time, so each Request has its
  // Response frame started before the next message is taken.
  a_one_response :
  assert property (response_start |-> answer_q);
  a_response_bound :
  assert property (request_taken |-> ##[1:8] response_start);
  a_response_before_next :
  assert property (answer_q |-> !request_taken);

  // REGISTER SIDE
  a_side_bound :
  assert property (csr_dm_req_valid |-> ##[1:8] owd_dm_rsp_valid);
  a_side_single :
  assert property (side_q |-> !csr_dm_req_valid);

  c_launch :
  cover property (owd_eg_valid && owd_eg_ready && owd_eg_launch);
  c_eg_stall :
  cover property (owd_eg_valid && !owd_eg_ready);
  c_two_frames :
  cover property (frame_start ##[1:20] frame_start);
endmodule

module cqf_tx_dly_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] time_now_lo,
    input logic        owd_eg_ready,
    input logic        start_valid,
    input logic        start_delay,
    input logic        start_launch,
    input logic [31:0] start_at_less1,
    input logic        dly_hold,
    input logic        go,
    input logic        send,
    input logic        in_frame,
    input logic        ts_room,
    input logic        xf_open,
    input logic        xf_ready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [31:0] since_at = time_now_lo - start_at_less1 - 32'd1;

  a_no_delay_frame_in_reset :
  assert property (@(posedge clk) !rst_n |-> !owd_eg_ready);
  // A launch frame never enters the crossing before its cycle, and enters
  // exactly at it when the crossing is free then.
  a_launch_not_early :
  assert property (start_valid && start_delay && start_launch |-> !since_at[31]);
  a_launch_on_time :
  assert property (go && !$past(go) && send && !in_frame && ts_room && xf_open && xf_ready |->
      start_valid && start_delay);
  a_hold :
  assert property (dly_hold && !go |-> !start_valid);

  c_launch_exact :
  cover property (start_valid && start_delay && start_launch && since_at == 32'd0);
endmodule

bind cqf_owd cqf_owd_chk u_owd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .win_dl_valid    (win_dl_valid),
    .win_dl_ready    (win_dl_ready),
    .owd_eg_valid    (owd_eg_valid),
    .owd_eg_ready    (owd_eg_ready),
    .owd_eg_data     (owd_eg_data),
    .owd_eg_keep     (owd_eg_keep),
    .owd_eg_last     (owd_eg_last),
    .owd_eg_launch   (owd_eg_launch),
    .owd_eg_at       (owd_eg_at),
    .owd_ev_valid    (owd_ev_valid),
    .owd_ev_ready    (owd_ev_ready),
    .owd_ev_id       (owd_ev_id),
    .owd_dm_rsp_valid(owd_dm_rsp_valid),
    .csr_dm_req_valid(csr_dm_req_valid),
    .request_taken   (rec_ready && !rec_drop && (rec_action <= 8'h01)),
    .response_start  (frame_start && (frame_action == 8'h02)),
    .frame_start     (frame_start),
    .ts_push         (tx_owd_ts_valid),
    .ts_room         (ts_in_ready)
);

bind cqf_tx cqf_tx_dly_chk u_tx_dly_chk (
    .clk           (clk_radio),
    .rst_n         (rst_radio_n),
    .time_now_lo   (time_now[31:0]),
    .owd_eg_ready  (owd_eg_ready),
    .start_valid   (u_store.start_valid),
    .start_delay   (u_store.from_delay),
    .start_launch  (u_dly.meta_out[32]),
    .start_at_less1(u_dly.meta_out[31:0]),
    .dly_hold      (dly_hold),
    .go            (u_dly.go_q),
    .send          (u_dly.dly_send),
    .in_frame      (u_store.in_frame_q),
    .ts_room       (u_store.ts_room),
    .xf_open       (u_store.xf_open),
    .xf_ready      (u_store.xf_ready)
);
