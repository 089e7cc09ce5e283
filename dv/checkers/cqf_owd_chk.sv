module cqf_owd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_now,
    input logic        time_step,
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
    input logic        frame_launch,
    input logic        frame_busy,
    input logic        ts_push,
    input logic        ts_room,
    input logic        launch_start,
    input logic [63:0] launch_begin,
    input logic        launch_scheduled,
    input logic        launch_dead,
    input logic        launch_dropped,
    input logic [63:0] launch_grid,
    input logic        hold_valid,
    input logic [31:0] hold_at,
    input logic        state_write,
    input logic [ 7:0] state_addr,
    input logic [86:0] state_data,
    input logic        delay_begin,
    input logic        t1_write,
    input logic [ 7:0] job_id,
    input logic [ 3:0] job_gen,
    input logic [79:0] job_t1,
    input logic [79:0] job_t2,
    input logic [79:0] job_ingress,
    input logic [ 3:0] start_count,
    input logic        start_pop,
    input logic        message_valid,
    input logic        message_taken,
    input logic        message_needs_room,
    input logic        message_remote,
    input logic        ts_pop,
    input logic        build_room,
    input logic [15:0] lost_count,
    input logic [15:0] lost_before,  // the count without the last drop
    input logic        lost_held,
    input logic        lost_any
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

  // LOST MESSAGES
  // A drop joins the count a cycle late, and only where it cannot wrap.
  a_lost_held_fits :
  assert property (lost_held |-> lost_before != 16'hFFFF);
  a_lost_any :
  assert property (lost_any == (lost_count != 16'd0));

  // LAUNCH CYCLES
  // Each launch cycle is rebuilt here in 64 bits from its grid step when it
  // is scheduled: it is the first grid cycle at least 4,096 cycles after the
  // start (or after the take, when a backward step put the start later),
  // 2,304 after the take and 16,896 after the previous launch since the
  // last step. Every launch frame carries its low word.
  logic [63:0] launch_cycle;
  logic [63:0] launch_begin_q;
  logic [63:0] launch_take_q;
  logic [63:0] last_launch_q;
  logic        launched_q;
  logic [63:0] start_eff;
  logic [63:0] earliest;

  assign launch_cycle = launch_grid * 64'd1536;
  assign start_eff = (launch_begin_q > launch_take_q) ? launch_take_q : launch_begin_q;

  always_comb begin
    earliest = start_eff + 64'd4096;
    if (launch_take_q + 64'd2304 > earliest) earliest = launch_take_q + 64'd2304;
    if (launched_q && (last_launch_q + 64'd16896 > earliest)) earliest = last_launch_q + 64'd16896;
  end

  always_ff @(posedge clk) begin
    if (launch_start) begin
      launch_begin_q <= launch_begin;
      launch_take_q  <= time_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 1'b0;
    end else if (time_step) begin
      launched_q <= 1'b0;
    end else if (launch_scheduled && !launch_dead) begin
      launched_q    <= 1'b1;
      last_launch_q <= launch_cycle;
    end
  end

  a_launch_earliest :
  assert property (launch_scheduled && !launch_dead |-> launch_cycle >= earliest);
  a_launch_smallest :
  assert property (launch_scheduled && !launch_dead |-> launch_cycle - 64'd1536 < earliest);
  // A launch frame that a step overtook can still be offered while the
  // next launch is scheduled, so its time is checked when first offered.
  logic offered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offered_q <= 1'b0;
    else offered_q <= owd_eg_valid && owd_eg_launch && !owd_eg_ready;
  end

  a_launch_at :
  assert property (owd_eg_valid && owd_eg_launch && !offered_q |-> owd_eg_at == launch_cycle[31:0]);
  a_hold_at :
  assert property (hold_valid |-> hold_at == launch_cycle[31:0]);

  // LAUNCHES AND TIME STEPS
  // A step drops the launch being prepared and its hold, and no answer is
  // built between a one-step start and its Request's build or drop.
  logic preparing_q;
  logic stepped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preparing_q <= 1'b0;
      stepped_q   <= 1'b0;
    end else begin
      if (launch_start) preparing_q <= 1'b1;
      else if ((frame_start && frame_launch) || launch_dropped) preparing_q <= 1'b0;
      if (launch_start) stepped_q <= 1'b0;
      else if (time_step && preparing_q) stepped_q <= 1'b1;
    end
  end

  a_step_ends_hold :
  assert property (time_step |=> !hold_valid);
  a_step_drops_launch :
  assert property (frame_start && frame_launch |-> !stepped_q && !time_step);
  a_dropped_after_step :
  assert property (launch_dropped |-> stepped_q);
  a_no_answer_while_preparing :
  assert property (frame_start && !frame_launch |-> !preparing_q);
  // the builder reloads its frame register only between frames
  a_start_between_frames :
  assert property (frame_start |-> !frame_busy);

  // START QUEUE
  // A waiting Remote Request holds one place, so no more than five starts
  // wait, and a start is taken ahead of a waiting message only if it was
  // queued before that message, or the message is a Request without room.
  logic       placed_q;
  logic [3:0] ahead_q;
  logic [3:0] ahead;

  assign ahead = (message_valid && !placed_q) ? start_count : ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q <= 1'b0;
      ahead_q  <= 4'd0;
    end else begin
      placed_q <= message_valid && !message_taken;
      ahead_q  <= ahead - 4'((start_pop && (ahead != 4'd0)) ? 1 : 0);
    end
  end

  a_start_limit :
  assert property (start_count <= 4'd5);
  a_remote_first :
  assert property ((start_pop || ts_pop) |-> !message_valid || !message_remote);
  a_start_order :
  assert property (start_pop && message_valid |-> (ahead != 4'd0) || (message_needs_room && !build_room));

  // CURRENT REQUEST
  // A shadow of the per-id state follows every write. A delay is formed only
  // from the t1 held for its id, of a Response that came in after it, and a
  // t1 is written only from the egress time of the id's current Request.
  logic [79:0] shadow_t1  [256];
  logic        shadow_known[256];
  logic [ 3:0] shadow_gen [256];

  always_ff @(posedge clk) begin
    if (state_write) begin
      shadow_t1[state_addr]    <= state_data[79:0];
      shadow_known[state_addr] <= state_data[80];
      shadow_gen[state_addr]   <= state_data[85:82];
    end
  end

  function automatic logic ptp_later(logic [79:0] a, logic [79:0] b);
    return (a[79:32] > b[79:32]) || ((a[79:32] == b[79:32]) && (a[31:0] > b[31:0]));
  endfunction

  a_delay_current_t1 :
  assert property (delay_begin |-> shadow_known[job_id] && (shadow_t1[job_id] == job_t1));
  a_delay_after_t1 :
  assert property (delay_begin |-> ptp_later(job_ingress, job_t1) && ptp_later(job_t2, job_t1));
  a_t1_current :
  assert property (t1_write |-> job_gen == shadow_gen[job_id]);

  c_launch :
  cover property (owd_eg_valid && owd_eg_ready && owd_eg_launch);
  c_delay_from_kept :
  cover property (t1_write ##1 delay_begin);
  c_eg_stall :
  cover property (owd_eg_valid && !owd_eg_ready);
  c_two_frames :
  cover property (frame_start ##[1:20] frame_start);
  c_launch_dropped :
  cover property (launch_dropped);
  c_start_behind_message :
  cover property (message_valid && (ahead == 4'd0) && (start_count != 4'd0) && !message_needs_room);
endmodule

module cqf_tx_dly_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] time_now_lo,
    input logic        owd_eg_ready,
    input logic        start_valid,
    input logic        start_delay,
    input logic        start_launch,
    input logic [31:0] slot_at_less1,
    input logic        pending,
    input logic [31:0] pending_at_less1,
    input logic        dly_hold,
    input logic        go,
    input logic        launch_send,
    input logic        in_frame,
    input logic        ts_room,
    input logic        xf_open,
    input logic        xf_ready,
    input logic        discard,
    input logic        slot_waiting
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [31:0] time_prev_q;
  logic [31:0] pending_at_prev_q;
  logic        counted_q;  // local time counted by one into this cycle
  logic [11:0] hold_cycles_q;

  always_ff @(posedge clk) begin
    time_prev_q       <= time_now_lo;
    pending_at_prev_q <= pending_at_less1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q     <= 1'b0;
      hold_cycles_q <= 12'd0;
    end else begin
      counted_q <= 1'b1;
      if (!dly_hold || (time_now_lo != time_prev_q + 32'd1)) hold_cycles_q <= 12'd0;
      else if (hold_cycles_q != 12'hFFF) hold_cycles_q <= hold_cycles_q + 12'd1;
    end
  end

  wire        counting = counted_q && (time_now_lo == time_prev_q + 32'd1);
  wire [31:0] since_slot = time_now_lo - slot_at_less1 - 32'd1;
  wire [31:0] since_prev = time_now_lo - pending_at_prev_q - 32'd1;  // of the previous cycle's launch

  a_no_delay_frame_in_reset :
  assert property (@(posedge clk) !rst_n |-> !owd_eg_ready);
  // A launch frame enters the crossing between its cycle and 40 cycles
  // after it, and exactly at it when the crossing is free then.
  a_launch_not_early :
  assert property (start_valid && start_delay && start_launch |-> !since_slot[31]);
  a_launch_not_late :
  assert property (start_valid && start_delay && start_launch |-> since_slot <= 32'd40);
  a_launch_on_time :
  assert property (go && !$past(go) && launch_send && !in_frame && ts_room && xf_open && xf_ready |->
      start_valid && start_delay && start_launch);
  // Nothing but the launch frame starts inside a hold, which covers the
  // 2,048 cycles before the launch and the 40 after it, and no more.
  a_hold_no_start :
  assert property (dly_hold && start_valid |-> start_delay && start_launch);
  a_hold_covers :
  assert property ($past(pending) && counting && ($signed(since_prev) >= -32'sd2048) &&
      ($signed(since_prev) <= 32'sd40) |-> dly_hold);
  a_hold_inside :
  assert property (dly_hold && counting |-> $past(pending) && ($signed(since_prev) >= -32'sd2048) &&
      ($signed(since_prev) <= 32'sd40));
  a_hold_length :
  assert property (hold_cycles_q <= 12'd2089);
  a_discard_alone :
  assert property (discard |-> !(start_valid && start_delay));

  // A launch frame waiting when local time jumps never starts.
  logic jumped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) jumped_q <= 1'b0;
    else if (!slot_waiting) jumped_q <= 1'b0;
    else if (counted_q && (time_now_lo != time_prev_q + 32'd1)) jumped_q <= 1'b1;
  end

  a_step_no_launch :
  assert property (start_valid && start_delay && start_launch |-> !jumped_q);

  c_launch_exact :
  cover property (start_valid && start_delay && start_launch && since_slot == 32'd0);
  c_answer_after_hold :
  cover property (dly_hold ##1 !dly_hold ##[0:16] (start_valid && start_delay && !start_launch));
  c_step_drop :
  cover property (jumped_q && discard);
endmodule

bind cqf_owd cqf_owd_chk u_owd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .time_now        (time_now),
    .time_step       (time_step_stb),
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
    .frame_launch    (frame_launch),
    .frame_busy      (frame_busy),
    .ts_push         (tx_owd_ts_valid),
    .ts_room         (u_queues.ts_in_ready),
    .launch_start        (launch_start),
    .launch_begin        (u_seq.begin_q),
    .launch_scheduled    (u_launch.state_q == 4'd6),
    .launch_dead         (u_launch.dead_q),
    .launch_dropped      (pick_launch_drop),
    .launch_grid         (u_launch.grid_q),
    .hold_valid          (owd_hold_valid),
    .hold_at             (owd_hold_at),
    .state_write         (st_en && st_we),
    .state_addr          (st_addr),
    .state_data          (st_wdata),
    .delay_begin         (u_seq.state_q == 5'd10),
    .t1_write            (st_en && st_we && st_wdata[80] && (u_seq.state_q == 5'd4)),
    .job_id              (u_seq.id_q),
    .job_gen             (u_seq.gen_q),
    .job_t1              (u_seq.u_calc.t1_q),
    .job_t2              (u_seq.u_calc.t2_q),
    .job_ingress         (u_seq.sof_q),
    .start_count         (start_count),
    .start_pop           (start_pop),
    .message_valid       (rec_valid),
    .message_taken       (rec_ready),
    .message_needs_room  (rec_request),
    .message_remote      (!rec_drop && (rec_action == 8'h03)),
    .ts_pop              (ts_pop),
    .build_room          (u_pick.build_room),
    .lost_count          (u_pick.lost_count),
    .lost_before         (u_pick.lost_q - {8'd0, u_pick.lost_take_q}),
    .lost_held           (u_pick.lost_new_q),
    .lost_any            (u_pick.lost_any_q)
);

bind cqf_tx cqf_tx_dly_chk u_tx_dly_chk (
    .clk             (clk_radio),
    .rst_n           (rst_radio_n),
    .time_now_lo     (time_now[31:0]),
    .owd_eg_ready    (owd_eg_ready),
    .start_valid     (u_store.start_valid),
    .start_delay     (u_store.from_delay),
    .start_launch    (u_dly.dly_launch),
    .slot_at_less1   (u_dly.slot_at_q),
    .pending         (u_dly.pending),
    .pending_at_less1(u_dly.slot_held_q ? u_dly.slot_at_q : u_dly.announced_at_q),
    .dly_hold        (dly_hold),
    .go              (u_dly.go_q),
    .launch_send     (u_dly.launch_send),
    .in_frame        (u_store.in_frame_q),
    .ts_room         (u_store.ts_room),
    .xf_open         (u_store.xf_open),
    .xf_ready        (u_store.xf_ready),
    .discard         (dly_discard),
    .slot_waiting    (u_dly.slot_waiting)
);
