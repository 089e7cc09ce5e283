// One-way delay measurement: responder, initiator and per-id state.
module cqf_owd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] time_next,
    input  wire         time_step_stb,
    // delay messages from win
    input  wire         win_dl_valid,
    output wire         win_dl_ready,
    input  wire [ 63:0] win_dl_data,
    input  wire [  7:0] win_dl_keep,
    input  wire         win_dl_first,
    input  wire         win_dl_last,
    input  wire         win_dl_ok,
    input  wire [447:0] win_dl_hdr,
    // configuration
    input  wire [ 47:0] cfg_mac_sa,
    input  wire [ 47:0] cfg_ul_da,
    input  wire         cfg_ul_vlan_en,
    input  wire [ 15:0] cfg_ul_vlan_tci,
    input  wire [ 15:0] cfg_ethertype,
    input  wire [ 31:0] cfg_dm_rx_delay,
    input  wire [ 63:0] cfg_dm_resp_comp,
    input  wire [ 63:0] cfg_dm_req_comp,
    // register side port
    input  wire         csr_dm_start_valid,
    input  wire [  8:0] csr_dm_start,
    output wire         owd_dm_start_room,
    input  wire         csr_dm_req_valid,
    input  wire         csr_dm_req_clear,
    input  wire [  9:0] csr_dm_req_index,
    output wire         owd_dm_rsp_valid,
    output wire [ 31:0] owd_dm_rsp_data,
    // frames to tx
    output wire         owd_eg_valid,
    input  wire         owd_eg_ready,
    output wire [ 63:0] owd_eg_data,
    output wire [  7:0] owd_eg_keep,
    output wire         owd_eg_last,
    output wire         owd_eg_launch,
    output wire [ 31:0] owd_eg_at,
    // egress timestamps, one per frame in start order
    input  wire         tx_owd_ts_valid,
    input  wire         tx_owd_ts_lost,
    input  wire [ 79:0] tx_owd_ts,
    // counter events
    output wire         owd_ev_valid,
    input  wire         owd_ev_ready,
    output wire [ 10:0] owd_ev_id,
    output wire [  7:0] owd_ev_inc,
    // launch hold announced to tx, and the lane of each egress timestamp
    output wire         owd_hold_valid,
    output wire [ 31:0] owd_hold_at,
    input  wire         tx_owd_ts_launch
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LOCAL TIME
  // The time base presents local time a cycle early, so this copy is local time.
  reg  [63:0] time_now_q;
  wire [63:0] time_now = time_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_q <= 64'd0;
    end else begin
      time_now_q <= time_next;
    end
  end


  // PARSER
  wire        seq_init;  // per-id state being cleared
  wire        rec_valid;
  wire        rec_ready;
  wire        rec_drop;
  wire [ 7:0] rec_id;
  wire [ 7:0] rec_action;
  wire [79:0] rec_ts;
  wire [63:0] rec_cv;
  wire [79:0] rec_sof_ts;
  wire [63:0] rec_arrival;
  wire        rec_lost;

  cqf_owd_parse u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .parse_enable(!seq_init),
      .win_dl_valid(win_dl_valid),
      .win_dl_ready(win_dl_ready),
      .win_dl_data (win_dl_data),
      .win_dl_keep (win_dl_keep),
      .win_dl_first(win_dl_first),
      .win_dl_last (win_dl_last),
      .win_dl_ok   (win_dl_ok),
      .win_dl_hdr  (win_dl_hdr),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .rec_drop    (rec_drop),
      .rec_id      (rec_id),
      .rec_action  (rec_action),
      .rec_ts      (rec_ts),
      .rec_cv      (rec_cv),
      .rec_sof_ts  (rec_sof_ts),
      .rec_arrival (rec_arrival),
      .rec_lost    (rec_lost)
  );

  // QUEUES
  wire [CQF_DM_START_ADDR_W:0] start_count;
  wire                         remote_held;  // a waiting Remote Request holds a start place

  wire                         start_pop;
  wire                         remote_push;
  wire [   CQF_DM_START_W-1:0] remote_start;
  wire                         starts_full;
  wire                         start_valid;
  wire [   CQF_DM_START_W-1:0] start_out;
  wire                         ts_pop;
  wire                         ts_valid;
  wire [                 81:0] ts_out;
  wire                         out_push;
  wire [     CQF_DM_OUT_W-1:0] out_in;
  wire [     CQF_DM_OUT_W-1:0] out_head;
  wire                         lout_push;
  wire [    CQF_DM_LOUT_W-1:0] lout_in;
  wire [    CQF_DM_LOUT_W-1:0] lout_head;
  wire                         out_room;
  wire                         lout_room;
  wire                         ev_push;
  wire [                  8:0] ev_in;
  wire [                  7:0] ev_in_inc;
  wire                         ev_room;

  cqf_owd_queues u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_now),
      .csr_dm_start_valid(csr_dm_start_valid),
      .csr_dm_start      (csr_dm_start),
      .owd_dm_start_room (owd_dm_start_room),
      .remote_push       (remote_push),
      .remote_start      (remote_start),
      .starts_full       (starts_full),
      .remote_held       (remote_held),
      .start_count       (start_count),
      .start_valid       (start_valid),
      .start_pop         (start_pop),
      .start_out         (start_out),
      .tx_owd_ts_valid   (tx_owd_ts_valid),
      .tx_owd_ts_lost    (tx_owd_ts_lost),
      .tx_owd_ts         (tx_owd_ts),
      .tx_owd_ts_launch  (tx_owd_ts_launch),
      .ts_valid          (ts_valid),
      .ts_pop            (ts_pop),
      .ts_out            (ts_out),
      .out_push          (out_push),
      .out_in            (out_in),
      .out_head          (out_head),
      .lout_push         (lout_push),
      .lout_in           (lout_in),
      .lout_head         (lout_head),
      .out_room          (out_room),
      .lout_room         (lout_room),
      .ev_push           (ev_push),
      .ev_in             (ev_in),
      .ev_in_inc         (ev_in_inc),
      .ev_room           (ev_room),
      .owd_ev_valid      (owd_ev_valid),
      .owd_ev_ready      (owd_ev_ready),
      .owd_ev_id         (owd_ev_id),
      .owd_ev_inc        (owd_ev_inc)
  );

  wire                   ts_launch = ts_out[81];
  wire                   ts_lost = ts_out[80];
  wire                   start_two = start_out[CQF_DM_START_W-1];

  // PER-ID STATE AND KEPT RESPONSES
  // Both RAMs are addressed by the id and read together. The kept Response
  // is only read where the state says one is kept, so it is never cleared.
  wire                   st_en;
  wire                   st_we;
  wire                   kept_we;
  wire [            7:0] st_addr;
  wire [CQF_DM_ST_W-1:0] st_wdata;
  wire [CQF_DM_ST_W-1:0] st_rdata;
  wire [CQF_DM_KP_W-1:0] kept_wdata;
  wire [CQF_DM_KP_W-1:0] kept_rdata;

  cqf_ram_sp #(
      .DEPTH (256),
      .WIDTH (CQF_DM_ST_W),
      .ADDR_W(8)
  ) u_state (
      .clk      (clk),
      .ram_en   (st_en),
      .ram_we   (st_we),
      .ram_addr (st_addr),
      .ram_wdata(st_wdata),
      .ram_rdata(st_rdata)
  );

  cqf_ram_sp #(
      .DEPTH (256),
      .WIDTH (CQF_DM_KP_W),
      .ADDR_W(8)
  ) u_kept (
      .clk      (clk),
      .ram_en   (st_en && (kept_we || !st_we)),
      .ram_we   (kept_we),
      .ram_addr (st_addr),
      .ram_wdata(kept_wdata),
      .ram_rdata(kept_rdata)
  );

  // LAUNCH SCHEDULE
  wire        launch_idle;
  wire        launch_pending;
  wire        launch_start;
  wire [63:0] launch_begin;
  wire        launch_req_valid;
  wire        launch_drop_valid;
  wire        launch_req_taken;
  wire [31:0] launch_at;
  wire [79:0] launch_t1;

  cqf_owd_launch u_launch (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_now         (time_now),
      .time_step        (time_step_stb),
      .launch_idle      (launch_idle),
      .launch_pending   (launch_pending),
      .launch_start     (launch_start),
      .launch_begin     (launch_begin),
      .launch_req_valid (launch_req_valid),
      .launch_drop_valid(launch_drop_valid),
      .launch_req_taken (launch_req_taken),
      .launch_at        (launch_at),
      .launch_t1        (launch_t1),
      .launch_handed    (owd_eg_valid && owd_eg_ready && owd_eg_launch),
      .owd_hold_valid   (owd_hold_valid)
  );

  assign owd_hold_at = launch_at;

  // FRAME BUILDER
  wire        frame_start;
  wire [ 7:0] frame_id;
  wire [ 7:0] frame_action;
  wire [79:0] frame_ts;
  wire [63:0] frame_cv;
  wire        frame_launch;
  wire        frame_busy;

  cqf_owd_frame u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_mac_sa     (cfg_mac_sa),
      .cfg_ul_da      (cfg_ul_da),
      .cfg_ul_vlan_en (cfg_ul_vlan_en),
      .cfg_ul_vlan_tci(cfg_ul_vlan_tci),
      .cfg_ethertype  (cfg_ethertype),
      .frame_start    (frame_start),
      .frame_id       (frame_id),
      .frame_action   (frame_action),
      .frame_ts       (frame_ts),
      .frame_cv       (frame_cv),
      .frame_launch   (frame_launch),
      .frame_at       (launch_at),
      .frame_busy     (frame_busy),
      .owd_eg_valid   (owd_eg_valid),
      .owd_eg_ready   (owd_eg_ready),
      .owd_eg_data    (owd_eg_data),
      .owd_eg_keep    (owd_eg_keep),
      .owd_eg_last    (owd_eg_last),
      .owd_eg_launch  (owd_eg_launch),
      .owd_eg_at      (owd_eg_at)
  );

  // OLDEST FRAME OUT
  wire       head_req = out_head[CQF_DM_OUT_W-1];
  wire       head_two = out_head[CQF_DM_OUT_W-2];

  // NEXT JOB
  wire       seq_idle;
  wire       pick_lost;
  wire [7:0] pick_lost_inc;
  wire       pick_launch_drop;
  wire       pick_launch;
  wire       pick_start;
  wire       pick_ts;
  wire       pick_rec;
  wire       rec_request;
  wire       rec_remote;
  wire       remote_room;

  cqf_owd_pick u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .pick_idle        (seq_idle),
      .rec_valid        (rec_valid),
      .rec_drop         (rec_drop),
      .rec_action       (rec_action),
      .rec_lost         (rec_lost),
      .start_valid      (start_valid),
      .start_two        (start_two),
      .start_count      (start_count),
      .starts_full      (starts_full),
      .remote_push      (remote_push),
      .ts_valid         (ts_valid),
      .ts_launch        (ts_launch),
      .ts_lost          (ts_lost),
      .head_req         (head_req),
      .head_two         (head_two),
      .out_room         (out_room),
      .lout_room        (lout_room),
      .ev_room          (ev_room),
      .frame_busy       (frame_busy),
      .launch_idle      (launch_idle),
      .launch_pending   (launch_pending),
      .launch_req_valid (launch_req_valid),
      .launch_drop_valid(launch_drop_valid),
      .pick_lost        (pick_lost),
      .pick_lost_inc    (pick_lost_inc),
      .pick_launch_drop (pick_launch_drop),
      .pick_launch      (pick_launch),
      .pick_start       (pick_start),
      .pick_ts          (pick_ts),
      .pick_rec         (pick_rec),
      .pick_rec_request (rec_request),
      .pick_rec_remote  (rec_remote),
      .pick_remote_room (remote_room),
      .pick_remote_held (remote_held)
  );

  // JOB SEQUENCER
  wire [ 7:0] res_init_addr;
  wire        res_read;
  wire        res_write;
  wire [ 7:0] res_id;
  wire [31:0] res_delay;

  cqf_owd_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_idle          (seq_idle),
      .pick_lost         (pick_lost),
      .pick_lost_inc     (pick_lost_inc),
      .pick_launch_drop  (pick_launch_drop),
      .pick_launch       (pick_launch),
      .pick_start        (pick_start),
      .pick_ts           (pick_ts),
      .pick_rec          (pick_rec),
      .rec_request       (rec_request),
      .rec_remote        (rec_remote),
      .remote_room       (remote_room),
      .rec_ready         (rec_ready),
      .rec_drop          (rec_drop),
      .rec_id            (rec_id),
      .rec_action        (rec_action),
      .rec_ts            (rec_ts),
      .rec_cv            (rec_cv),
      .rec_sof_ts        (rec_sof_ts),
      .rec_arrival       (rec_arrival),
      .csr_dm_start_valid(csr_dm_start_valid),
      .start_pop         (start_pop),
      .start_out         (start_out),
      .remote_push       (remote_push),
      .remote_start      (remote_start),
      .ts_pop            (ts_pop),
      .ts_out            (ts_out),
      .out_push          (out_push),
      .out_in            (out_in),
      .out_head          (out_head),
      .lout_push         (lout_push),
      .lout_in           (lout_in),
      .lout_head         (lout_head),
      .ev_push           (ev_push),
      .ev_in             (ev_in),
      .ev_in_inc         (ev_in_inc),
      .st_en             (st_en),
      .st_we             (st_we),
      .kept_we           (kept_we),
      .st_addr           (st_addr),
      .st_wdata          (st_wdata),
      .st_rdata          (st_rdata),
      .kept_wdata        (kept_wdata),
      .kept_rdata        (kept_rdata),
      .launch_start      (launch_start),
      .launch_begin      (launch_begin),
      .launch_req_taken  (launch_req_taken),
      .launch_t1         (launch_t1),
      .frame_start       (frame_start),
      .frame_id          (frame_id),
      .frame_action      (frame_action),
      .frame_ts          (frame_ts),
      .frame_cv          (frame_cv),
      .frame_launch      (frame_launch),
      .cfg_dm_rx_delay   (cfg_dm_rx_delay),
      .cfg_dm_resp_comp  (cfg_dm_resp_comp),
      .cfg_dm_req_comp   (cfg_dm_req_comp),
      .seq_init          (seq_init),
      .res_init_addr     (res_init_addr),
      .res_read          (res_read),
      .res_write         (res_write),
      .res_id            (res_id),
      .res_delay         (res_delay)
  );

  // RESULTS AND REGISTER SIDE PORT
  cqf_owd_res u_res (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_init        (seq_init),
      .res_init_addr   (res_init_addr),
      .res_read        (res_read),
      .res_write       (res_write),
      .res_id          (res_id),
      .res_delay       (res_delay),
      .csr_dm_req_valid(csr_dm_req_valid),
      .csr_dm_req_clear(csr_dm_req_clear),
      .csr_dm_req_index(csr_dm_req_index),
      .owd_dm_rsp_valid(owd_dm_rsp_valid),
      .owd_dm_rsp_data (owd_dm_rsp_data)
  );

endmodule
