module cqf_tx_chk (
    input logic        clk_mac,
    input logic        clk_radio,
    input logic        rst_mac_n,
    input logic        rst_radio_n,
    input logic        cap_job_ready,
    input logic        tx_pkt_valid,
    input logic        tx_pkt_ready,
    input logic [ 5:0] tx_pkt_stream,
    input logic        tx_pkt_first,
    input logic [103:0] tx_pkt_job,
    input logic        bld_eg_valid,
    input logic        bld_eg_ready,
    input logic        bld_eg_last,
    input logic        bld_eg_job_last,
    input logic        mac_tx_tvalid,
    input logic        mac_tx_tready,
    input logic [63:0] mac_tx_tdata,
    input logic [ 7:0] mac_tx_tkeep,
    input logic        mac_tx_tlast,
    input logic        mac_tx_tuser,
    input logic [ 7:0] mac_tx_tag,
    input logic [63:0] time_now,
    input logic        time_step_stb,
    input logic        tx_ev_valid,
    input logic        tx_ev_ready,
    input logic [10:0] tx_ev_id,
    input logic [ 7:0] tx_ev_inc,
    input logic        xrst_mac_n,
    input logic        pop,
    input logic [ 4:0] pop_count,
    input logic        pop_started,
    input logic [ 2:0] inprog_count,
    input logic        store_push,
    input logic [11:0] store_used,
    input logic        bundle_push,
    input logic        bundle_room,
    input logic        conv_valid,
    input logic        conv_expected,
    input logic [ 7:0] outstanding,
    input logic        room,
    input logic        out_live,
    input logic        ts_valid,
    input logic        ts_taken,
    input logic        due_push,
    input logic        due_room,
    input logic        dly_hold,
    input logic        frame_start,
    input logic [ 5:0] frame_stream,
    input logic        launch_start,
    input logic [ 7:0] launch_tag,
    input logic [31:0] launch_at,
    input logic [31:0] frame_elig,
    input logic        frame_quiet,
    input logic        time_hold
);

  // RADIO SIDE
  default clocking @(posedge clk_radio);
  endclocking
  default disable iff (!rst_radio_n);

  logic pkt_held_q;  // request shown and not taken in the last cycle
  logic frame_open_q;  // a builder frame has begun and not ended

  always_ff @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) begin
      pkt_held_q   <= 1'b0;
      frame_open_q <= 1'b0;
    end else begin
      pkt_held_q <= tx_pkt_valid && !tx_pkt_ready;
      if (bld_eg_valid && bld_eg_ready) frame_open_q <= !bld_eg_last;
    end
  end

  logic [31:0] time_prev_q;
  logic [ 1:0] counted_q;  // local time counted by one in the last two cycles

  always_ff @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) begin
      counted_q <= 2'b00;
    end else begin
      counted_q <= {counted_q[0], time_now[31:0] == time_prev_q + 1'b1};
    end
  end

  always_ff @(posedge clk_radio) time_prev_q <= time_now[31:0];

  wire [31:0] since_eligible = time_now[31:0] - tx_pkt_job[67:36];
  wire        counting = counted_q[0] && (time_now[31:0] == time_prev_q + 1'b1);
  wire [31:0] since_start_eligible = time_now[31:0] - frame_elig;

  // The egress hold: a request is shown only once its job is eligible. It is
  // judged on local time of two cycles before, so a step in between is let
  // through.
  a_pkt_hold :
  assert property (tx_pkt_valid && !pkt_held_q && counting |-> !since_eligible[31]);
  a_pkt_stable :
  assert property (tx_pkt_valid && !tx_pkt_ready |=> tx_pkt_valid && $stable(
      {tx_pkt_stream, tx_pkt_first, tx_pkt_job}
  ));
  a_ev_stable :
  assert property (tx_ev_valid && !tx_ev_ready |=> tx_ev_valid && $stable({tx_ev_id, tx_ev_inc}));
  a_ev_nonzero :
  assert property (tx_ev_valid |-> tx_ev_inc != 8'd0);

  // Every pop ends a job that was started and is the head of a non-empty
  // queue, and clears its started flag, so a job is popped once.
  a_pop_once :
  assert property (pop |-> pop_started && (pop_count != 5'd0));
  a_pop_on_job_last :
  assert property (pop |-> $past(
      bld_eg_valid && bld_eg_ready && bld_eg_last && bld_eg_job_last, 2
  ));
  a_inprog_limit :
  assert property (inprog_count <= 3'd4);
  a_store_room :
  assert property (store_push |-> store_used < 12'd2048);
  a_bundle_room :
  assert property (bundle_push |-> bundle_room);
  a_conv_aligned :
  assert property (conv_valid == conv_expected);
  a_outstanding_limit :
  assert property (outstanding <= 8'd32);
  // The room flag is kept without the count, so check it against the count.
  a_room_exact :
  assert property (room == (outstanding != 8'd32));
  a_start_room :
  assert property (frame_start |-> room);
  // No uplink frame enters the crossing inside a delay launch hold.
  a_hold_no_uplink :
  assert property (dly_hold && frame_start |-> frame_stream == 6'd63);
  // An uplink frame enters the crossing only at or after its eligible time,
  // on local time of that cycle, and no frame enters while the MAC side is
  // quiet.
  a_start_eligible :
  assert property (frame_start && frame_stream != 6'd63 |-> !since_start_eligible[31]);
  a_start_not_quiet :
  assert property (frame_start |-> !frame_quiet);
  // Nothing enters while a coming pps will step local time.
  a_step_hold_no_start :
  assert property (time_hold |-> !frame_start);
  // A step of local time ends the hold, and the next launch is prepared
  // for far longer than two cycles.
  a_step_ends_hold :
  assert property (time_step_stb |-> ##2 !dly_hold);

  // No port takes a transfer while the logic behind it is in reset.
  a_no_job_in_reset :
  assert property (@(posedge clk_radio) !rst_radio_n |-> !cap_job_ready);
  a_no_frame_in_reset :
  assert property (@(posedge clk_radio) !rst_radio_n |-> !bld_eg_ready);

  c_pkt_stall :
  cover property (tx_pkt_valid && !tx_pkt_ready);
  c_frame_stall :
  cover property (frame_open_q && !bld_eg_valid);
  c_four_started :
  cover property (inprog_count == 3'd4);

  // MAC SIDE
  logic       mac_inside_q;  // first beat taken, last beat not yet
  logic [7:0] tag_next_q;

  always_ff @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) mac_inside_q <= 1'b0;
    else if (mac_tx_tvalid && mac_tx_tready) mac_inside_q <= !mac_tx_tlast;
  end

  always_ff @(posedge clk_mac or negedge xrst_mac_n) begin
    if (!xrst_mac_n) tag_next_q <= 8'd0;
    else if (mac_tx_tvalid && mac_tx_tready && !mac_inside_q && out_live)
      tag_next_q <= mac_tx_tag + 1'b1;
  end

  a_mac_stable :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n)
      mac_tx_tvalid && !mac_tx_tready |=> mac_tx_tvalid && $stable(
      {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, mac_tx_tuser, mac_tx_tag}
  ));
  a_mac_no_gap :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n) mac_inside_q |-> mac_tx_tvalid);
  a_mac_user_last :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n)
      mac_tx_tvalid && mac_tx_tuser |-> mac_tx_tlast);
  a_mac_full_beats :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n)
      mac_tx_tvalid && !mac_tx_tlast |-> mac_tx_tkeep == 8'hFF);
  a_mac_tag_order :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n || !xrst_mac_n)
      mac_tx_tvalid && !mac_inside_q && out_live |-> mac_tx_tag == tag_next_q);
  a_ts_kept :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n) ts_valid |-> ts_taken);
  a_due_room :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n) due_push |-> due_room);

  // LAUNCH AT THE MAC PORT
  // A launch frame's first beat is presented from its cycle to 64 cycles
  // after, in local time. The MAC can only excuse it by holding up the
  // frame ahead, which then ends at or after the launch cycle.
  logic        launch_out_q;  // a launch frame is in the crossing
  logic [ 7:0] launch_tag_q;
  logic [31:0] launch_at_q;
  logic        mac_held_q;  // a beat was presented and not taken
  logic        mac_ended_q;
  logic [31:0] mac_end_time_q;  // local time of the last frame end
  logic        mac_first_beat;
  logic [31:0] end_after_launch;

  assign mac_first_beat   = mac_tx_tvalid && !mac_inside_q && out_live;
  assign end_after_launch = mac_end_time_q - launch_at_q;

  always_ff @(posedge clk_radio or negedge xrst_mac_n) begin
    if (!xrst_mac_n) begin
      launch_out_q <= 1'b0;
    end else if (launch_start) begin
      launch_out_q <= 1'b1;
      launch_tag_q <= launch_tag;
      launch_at_q  <= launch_at;
    end else if (mac_tx_tvalid && mac_tx_tready && mac_tx_tlast && mac_tx_tag == launch_tag_q) begin
      // cleared on the last beat, well after the first beat is judged on
      // the slower MAC clock
      launch_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) begin
      mac_held_q  <= 1'b0;
      mac_ended_q <= 1'b0;
    end else begin
      mac_held_q <= mac_tx_tvalid && !mac_tx_tready;
      if (mac_tx_tvalid && mac_tx_tready && mac_tx_tlast) begin
        mac_ended_q    <= 1'b1;
        mac_end_time_q <= time_now[31:0];
      end
    end
  end

  a_launch_at_mac :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n || !xrst_mac_n || !rst_radio_n)
      launch_out_q && mac_first_beat && !mac_held_q && mac_tx_tag == launch_tag_q &&
      !(mac_ended_q && !end_after_launch[31]) && !time_step_stb |->
      (time_now[31:0] - launch_at_q) <= 32'd64);

  // CROSSING TO MAC PORT
  // A frame's first beat is presented to the MAC from 8 to 64 cycles of
  // clk_radio after it entered the crossing, unless the MAC held a beat
  // since then. Cycles are counted on clk_radio, not local time, so steps
  // do not matter.
  logic [31:0] radio_cycle_q;
  logic [31:0] entry_cycle_q[256];
  logic [31:0] mac_held_cycle_q;  // last radio cycle seen with a held beat
  logic        mac_held_seen_q;
  logic [31:0] mac_end_cycle_q;  // radio cycle of the last frame end
  logic [31:0] entry_age;

  always_ff @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) radio_cycle_q <= 32'd0;
    else radio_cycle_q <= radio_cycle_q + 1'b1;
  end

  always_ff @(posedge clk_radio) begin
    if (frame_start) entry_cycle_q[launch_tag] <= radio_cycle_q;
  end

  always_ff @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) begin
      mac_held_seen_q <= 1'b0;
    end else if (mac_tx_tvalid && !mac_tx_tready) begin
      mac_held_seen_q  <= 1'b1;
      mac_held_cycle_q <= radio_cycle_q;
    end
  end

  always_ff @(posedge clk_mac) begin
    if (mac_tx_tvalid && mac_tx_tready && mac_tx_tlast) mac_end_cycle_q <= radio_cycle_q;
  end

  assign entry_age = radio_cycle_q - entry_cycle_q[mac_tx_tag];

  a_entry_to_mac :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n || !xrst_mac_n || !rst_radio_n)
      mac_first_beat && !mac_held_q && radio_cycle_q > 32'd4096 &&
      !(mac_held_seen_q && mac_held_cycle_q >= entry_cycle_q[mac_tx_tag]) |->
      entry_age >= 32'd8 && entry_age <= 32'd64);
  // A launch frame that finds the MAC port idle reaches it within 24 cycles,
  // which the launch's 40-cycle entry limit relies on.
  a_launch_lag :
  assert property (@(posedge clk_mac) disable iff (!rst_mac_n || !xrst_mac_n || !rst_radio_n)
      launch_out_q && mac_first_beat && mac_tx_tag == launch_tag_q && !mac_held_q &&
      radio_cycle_q > 32'd4096 && mac_ended_q &&
      !(mac_held_seen_q && mac_held_cycle_q >= entry_cycle_q[mac_tx_tag]) &&
      mac_end_cycle_q < entry_cycle_q[mac_tx_tag] |-> entry_age <= 32'd24);

  c_mac_abort :
  cover property (@(posedge clk_mac) mac_tx_tvalid && mac_tx_tready && mac_tx_tuser);
  c_mac_stall :
  cover property (@(posedge clk_mac) mac_inside_q && !mac_tx_tready);

endmodule

bind cqf_tx cqf_tx_chk u_tx_chk (
    .clk_mac        (clk_mac),
    .clk_radio      (clk_radio),
    .rst_mac_n      (rst_mac_n),
    .rst_radio_n    (rst_radio_n),
    .cap_job_ready  (cap_job_ready),
    .tx_pkt_valid   (tx_pkt_valid),
    .tx_pkt_ready   (tx_pkt_ready),
    .tx_pkt_stream  (tx_pkt_stream),
    .tx_pkt_first   (tx_pkt_first),
    .tx_pkt_job     (tx_pkt_job),
    .bld_eg_valid   (bld_eg_valid),
    .bld_eg_ready   (bld_eg_ready),
    .bld_eg_last    (bld_eg_last),
    .bld_eg_job_last(bld_eg_job_last),
    .mac_tx_tvalid  (mac_tx_tvalid),
    .mac_tx_tready  (mac_tx_tready),
    .mac_tx_tdata   (mac_tx_tdata),
    .mac_tx_tkeep   (mac_tx_tkeep),
    .mac_tx_tlast   (mac_tx_tlast),
    .mac_tx_tuser   (mac_tx_tuser),
    .mac_tx_tag     (mac_tx_tag),
    .time_now       (time_now),
    .time_step_stb  (time_step_stb),
    .tx_ev_valid    (tx_ev_valid),
    .tx_ev_ready    (tx_ev_ready),
    .tx_ev_id       (tx_ev_id),
    .tx_ev_inc      (tx_ev_inc),
    .xrst_mac_n     (xrst_mac_n),
    .pop            (u_jobq.pop_q),
    .pop_count      (u_jobq.sel_count),
    .pop_started    (u_jobq.inprog_q[u_jobq.sel_stream_q]),
    .inprog_count   (u_jobq.inprog_cnt_q),
    .store_push     (u_store.bld_beat),
    .store_used     (u_store.used),
    .bundle_push    (u_ts.bn_push),
    .bundle_room    (u_ts.bn_in_ready),
    .conv_valid     (u_ts.conv_out_valid),
    .conv_expected  (u_ts.valid_p[5] && (u_ts.rec_p[5][47] || u_ts.rec_p[5][46])),
    .outstanding    (u_ts.count),
    .room           (u_ts.free_q),
    .out_live       (u_mac.out_live_q),
    .ts_valid       (u_mac.ts_take),
    .ts_taken       (u_mac.xt_ready),
    .due_push       (u_mac.out_beat && u_mac.out_last_q && u_mac.out_live_q),
    .due_room       (u_mac.due_in_ready),
    .dly_hold       (dly_hold),
    .frame_start    (u_store.start_valid),
    .frame_stream   (u_store.start_stream),
    .launch_start   (u_store.start_valid && dly_launch),
    .launch_tag     (ts_next_tag),
    .launch_at      (u_dly.slot_at_q + 32'd1),
    .frame_elig     (u_store.head_elig_m1 + 32'd1),
    .frame_quiet    (u_store.mac_quiet),
    .time_hold      (time_hold)
);
