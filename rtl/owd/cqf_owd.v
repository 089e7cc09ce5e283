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

  localparam [4:0] S_INIT = 5'd0;
  localparam [4:0] S_IDLE = 5'd1;
  localparam [4:0] S_TS_RD = 5'd2;
  localparam [4:0] S_TS_ORD = 5'd3;
  localparam [4:0] S_TS_CHK = 5'd4;
  localparam [4:0] S_T2_ADD = 5'd5;
  localparam [4:0] S_T2_FIX = 5'd6;
  localparam [4:0] S_RESP_RD = 5'd7;
  localparam [4:0] S_RESP_ORD = 5'd8;
  localparam [4:0] S_RESP_CHK = 5'd9;
  localparam [4:0] S_DLY_PREP = 5'd10;
  localparam [4:0] S_MUL = 5'd11;
  localparam [4:0] S_DLY_NS = 5'd12;
  localparam [4:0] S_DLY_CV = 5'd13;
  localparam [4:0] S_DLY_COMP = 5'd14;
  localparam [4:0] S_RES_RD = 5'd15;
  localparam [4:0] S_RES_WR = 5'd16;
  localparam [4:0] S_START_RD = 5'd17;
  localparam [4:0] S_START_WR = 5'd18;
  localparam [4:0] S_REMOTE = 5'd19;
  localparam [4:0] S_TS_SUB = 5'd20;
  localparam [4:0] S_RESP_SUB = 5'd21;
  localparam [4:0] S_T2_CMP = 5'd22;
  localparam [4:0] S_TS_SUB2 = 5'd23;
  localparam [4:0] S_RESP_SUB2 = 5'd24;

  reg  [ 4:0] state_q;

  // PARSER
  wire        rec_valid;
  reg         rec_ready;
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
      .parse_enable(state_q != S_INIT),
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

  // JOB REGISTERS
  reg  [                  7:0] id_q;
  reg                          two_q;
  reg  [     CQF_DM_GEN_W-1:0] gen_q;
  reg  [                 79:0] time_q;  // message timeStamp or returned egress time
  reg                          ts_lost_q;
  reg  [                 63:0] cv_q;
  reg  [                 79:0] sof_q;  // ingress time of the message
  reg  [                 63:0] begin_q;  // start of a measurement, local time
  reg  [                  7:0] init_addr_q;
  reg  [                  7:0] launch_id_q;
  reg  [     CQF_DM_GEN_W-1:0] launch_gen_q;

  // QUEUES
  wire [CQF_DM_START_ADDR_W:0] start_count;
  reg                          remote_held_q;  // a waiting Remote Request holds a start place

  reg                          start_pop;
  reg                          remote_push;
  wire                         starts_full;
  wire                         start_valid;
  wire [   CQF_DM_START_W-1:0] start_out;
  reg                          ts_pop;
  wire                         ts_valid;
  wire [                 81:0] ts_out;
  reg                          out_push;
  reg  [     CQF_DM_OUT_W-1:0] out_in;
  wire [     CQF_DM_OUT_W-1:0] out_head;
  reg                          lout_push;
  wire [    CQF_DM_LOUT_W-1:0] lout_head;
  wire                         out_room;
  wire                         lout_room;
  reg                          ev_push;
  reg  [                  8:0] ev_in;
  reg  [                  7:0] ev_in_inc;
  wire                         ev_room;

  cqf_owd_queues u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_now),
      .csr_dm_start_valid(csr_dm_start_valid),
      .csr_dm_start      (csr_dm_start),
      .owd_dm_start_room (owd_dm_start_room),
      .remote_push       (remote_push),
      .remote_start      ({two_q, id_q, begin_q}),
      .starts_full       (starts_full),
      .remote_held       (remote_held_q),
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
      .lout_in           ({launch_gen_q, launch_id_q}),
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
  reg                    st_en;
  reg                    st_we;
  reg                    kept_we;
  reg  [            7:0] st_addr;
  reg  [CQF_DM_ST_W-1:0] st_wdata;
  wire [CQF_DM_ST_W-1:0] st_rdata;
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
      .ram_wdata({sof_q, time_q, cv_q}),
      .ram_rdata(kept_rdata)
  );

  wire                    st_wait = st_rdata[CQF_DM_ST_WAIT];
  wire                    st_known = st_rdata[CQF_DM_ST_KNOWN];
  wire                    st_kept = st_rdata[CQF_DM_ST_KEPT];
  wire [CQF_DM_GEN_W-1:0] st_gen = st_rdata[CQF_DM_ST_GEN_LO+:CQF_DM_GEN_W];
  wire [            79:0] st_t1 = st_rdata[CQF_DM_ST_T1_LO+:CQF_PTP_W];
  wire [            79:0] kept_sof = kept_rdata[CQF_DM_KP_SOF_LO+:CQF_PTP_W];
  wire [            79:0] kept_t2 = kept_rdata[CQF_DM_KP_T2_LO+:CQF_PTP_W];
  wire [            63:0] kept_cv = kept_rdata[CQF_DM_KP_CV_LO+:64];

  // LAUNCH SCHEDULE
  wire                    launch_idle;
  wire                    launch_pending;
  reg                     launch_start;
  wire                    launch_req_valid;
  wire                    launch_drop_valid;
  reg                     launch_req_taken;
  wire [            31:0] launch_at;
  wire [            79:0] launch_t1;

  cqf_owd_launch u_launch (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_now         (time_now),
      .time_step        (time_step_stb),
      .launch_idle      (launch_idle),
      .launch_pending   (launch_pending),
      .launch_start     (launch_start),
      .launch_begin     (begin_q),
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
  reg         frame_start;
  reg  [ 7:0] frame_id;
  reg  [ 7:0] frame_action;
  reg  [79:0] frame_ts;
  reg  [63:0] frame_cv;
  reg         frame_launch;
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

  // JOB CONDITIONS
  wire head_req = out_head[CQF_DM_OUT_W-1];
  wire head_two = out_head[CQF_DM_OUT_W-2];
  wire [CQF_DM_GEN_W-1:0] head_gen = out_head[8+:CQF_DM_GEN_W];
  wire [7:0] head_id = out_head[7:0];
  wire [CQF_DM_GEN_W-1:0] gen_next = st_gen + {{(CQF_DM_GEN_W - 1) {1'b0}}, 1'b1};
  wire answer_room = !frame_busy && out_room;

  // No answer build starts while a one-step Request is prepared, so the
  // builder is free for it before its hold begins.
  wire build_room = answer_room && !launch_pending;

  wire ts_answer = !ts_launch && head_req && head_two && !ts_lost;  // a Follow_Up follows
  wire rec_request = !rec_drop && ((rec_action == CQF_DM_REQ) || (rec_action == CQF_DM_REQ_FUP));
  wire rec_remote = !rec_drop && ((rec_action == CQF_DM_REMOTE) || (rec_action == CQF_DM_REMOTE_FUP));
  wire rec_take = rec_valid && ev_room && (!rec_request || build_room);
  wire launch_take = launch_req_valid && answer_room && lout_room;
  wire launch_drop = launch_drop_valid && ev_room;

  // MESSAGE AND START ORDER
  // A waiting message goes ahead of starts that joined the queue after it
  // took the waiting place, unless it is a Request waiting for room. A
  // Remote Request takes its place in the start queue on arrival.
  localparam [CQF_DM_START_ADDR_W:0] NoStart = {(CQF_DM_START_ADDR_W + 1) {1'b0}};

  reg rec_placed_q;
  reg [CQF_DM_START_ADDR_W:0] rec_ahead_q;  // starts queued before the waiting message
  wire rec_new = rec_valid && !rec_placed_q;
  wire [CQF_DM_START_ADDR_W:0] rec_ahead = rec_new ? start_count : rec_ahead_q;
  wire rec_first = rec_valid && (rec_ahead == NoStart) && !(rec_request && !build_room);
  wire remote_room = rec_new ? !starts_full : remote_held_q;

  // A one-step Remote Request goes ahead of timestamps and starts, so its
  // own start is taken early enough to announce the hold in time.
  wire rec_urgent = rec_take && !rec_drop && (rec_action == CQF_DM_REMOTE);
  wire ts_take = ts_valid && ev_room && !rec_urgent && (!ts_answer || (!frame_busy && !launch_pending));
  wire start_take = start_valid && ev_room && !rec_first && !rec_urgent &&
      (start_two ? build_room : launch_idle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_placed_q  <= 1'b0;
      rec_ahead_q   <= NoStart;
      remote_held_q <= 1'b0;
    end else begin
      rec_placed_q <= rec_valid && !rec_ready;
      rec_ahead_q <= rec_ahead - {{CQF_DM_START_ADDR_W{1'b0}}, start_pop && (rec_ahead != NoStart)};
      if (rec_new && rec_remote && !starts_full) begin
        remote_held_q <= 1'b1;
      end
      if (remote_push || (rec_ready && !remote_room)) begin
        remote_held_q <= 1'b0;
      end
    end
  end

  // DELAY ARITHMETIC
  wire        order_after;
  wire        nsum_neg;
  wire        nsum_big;
  wire        mul_done;
  wire [79:0] t2_stamp;
  wire [31:0] delay;

  cqf_owd_calc u_calc (
      .clk             (clk),
      .calc_ord        ((state_q == S_TS_ORD) || (state_q == S_RESP_ORD)),
      .calc_ord_ts     (state_q == S_TS_ORD),
      .calc_sub        ((state_q == S_TS_SUB) || (state_q == S_RESP_SUB)),
      .calc_sub_hi     ((state_q == S_TS_SUB2) || (state_q == S_RESP_SUB2)),
      .calc_t2_add     (state_q == S_T2_ADD),
      .calc_t2_fix     (state_q == S_T2_FIX),
      .calc_prep       (state_q == S_DLY_PREP),
      .calc_mul        (state_q == S_MUL),
      .calc_ns         (state_q == S_DLY_NS),
      .calc_cv         (state_q == S_DLY_CV),
      .job_time        (time_q),
      .job_sof         (sof_q),
      .job_cv          (cv_q[47:0]),
      .st_t1           (st_t1),
      .kept_t2         (kept_t2),
      .cfg_dm_rx_delay (cfg_dm_rx_delay),
      .cfg_dm_req_comp (cfg_dm_req_comp[47:0]),
      .calc_order_after(order_after),
      .calc_nsum_neg   (nsum_neg),
      .calc_nsum_big   (nsum_big),
      .calc_mul_done   (mul_done),
      .calc_t2         (t2_stamp),
      .calc_delay      (delay)
  );

  // MESSAGES LOST WHILE BUSY
  // Drops are summed here and leave as one event in an idle cycle, ahead of
  // any job, because the parser cannot wait for room in the event queue.
  reg [15:0] lost_q;
  wire lost_drain = (state_q == S_IDLE) && ev_room && (lost_q != 16'd0);
  wire [7:0] lost_inc = (lost_q[15:8] != 8'd0) ? 8'hFF : lost_q[7:0];
  wire [15:0] lost_left = lost_q - (lost_drain ? {8'd0, lost_inc} : 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 16'd0;
    end else if (rec_lost && (lost_left != 16'hFFFF)) begin
      lost_q <= lost_left + 16'd1;
    end else begin
      lost_q <= lost_left;
    end
  end

  // CONTROL
  always @(*) begin
    rec_ready        = 1'b0;
    start_pop        = 1'b0;
    remote_push      = 1'b0;
    ts_pop           = 1'b0;
    out_push         = 1'b0;
    lout_push        = 1'b0;
    out_in           = {1'b0, 1'b0, gen_q, id_q};
    ev_push          = 1'b0;
    ev_in            = CQF_CG_DM_RX;
    ev_in_inc        = 8'd1;
    st_en            = 1'b0;
    st_we            = 1'b0;
    kept_we          = 1'b0;
    st_addr          = id_q;
    st_wdata         = st_rdata;
    launch_start     = 1'b0;
    launch_req_taken = 1'b0;
    frame_start      = 1'b0;
    frame_id         = id_q;
    frame_action     = CQF_DM_RESP;
    frame_ts         = t2_stamp;
    frame_cv         = cfg_dm_resp_comp;
    frame_launch     = 1'b0;
    case (state_q)
      S_INIT: begin
        st_en    = 1'b1;
        st_we    = 1'b1;
        st_addr  = init_addr_q;
        st_wdata = {CQF_DM_ST_W{1'b0}};
      end
      S_IDLE: begin
        if (lost_drain) begin
          ev_push   = 1'b1;
          ev_in     = CQF_CG_DELAY_DROP;
          ev_in_inc = lost_inc;
        end else if (launch_drop) begin
          launch_req_taken = 1'b1;
          ev_push          = 1'b1;
          ev_in            = CQF_CG_TX_LOST;
        end else if (launch_take) begin
          launch_req_taken = 1'b1;
          lout_push        = 1'b1;
          frame_start      = 1'b1;
          frame_id         = launch_id_q;
          frame_action     = CQF_DM_REQ;
          frame_ts         = launch_t1;
          frame_cv         = cfg_dm_req_comp;
          frame_launch     = 1'b1;
        end else if (start_take) begin
          start_pop = 1'b1;
        end else if (ts_take) begin
          ts_pop  = 1'b1;
          ev_push = !ts_lost;
          ev_in   = CQF_CG_DM_TX;
        end else if (rec_take) begin
          rec_ready = 1'b1;
          ev_push   = 1'b1;
          ev_in     = (rec_drop || (rec_remote && !remote_room)) ? CQF_CG_DELAY_DROP : CQF_CG_DM_RX;
        end
      end
      S_TS_RD, S_RESP_RD, S_START_RD: begin
        st_en = 1'b1;
      end
      S_TS_CHK: begin
        if (st_wait && !st_known && (st_gen == gen_q)) begin
          st_en                    = 1'b1;
          st_we                    = 1'b1;
          st_wdata[CQF_DM_ST_KEPT] = 1'b0;
          if (ts_lost_q) begin
            st_wdata[CQF_DM_ST_WAIT] = 1'b0;
          end else begin
            st_wdata[CQF_DM_ST_KNOWN]            = 1'b1;
            st_wdata[CQF_DM_ST_T1_LO+:CQF_PTP_W] = time_q;
            st_wdata[CQF_DM_ST_WAIT]             = !(st_kept && order_after);
            frame_start                          = two_q;
            out_push                             = two_q;
          end
          ev_push = st_kept && (ts_lost_q || !order_after);
          ev_in   = CQF_CG_DM_UNMATCHED;
        end
        frame_action = CQF_DM_FUP;
        frame_ts     = time_q;
        frame_cv     = cfg_dm_req_comp;
      end
      S_RESP_CHK: begin
        if (st_wait && st_known && order_after) begin
          st_en                    = 1'b1;
          st_we                    = 1'b1;
          st_wdata[CQF_DM_ST_WAIT] = 1'b0;
        end else if (st_wait && !st_known) begin
          st_en                    = 1'b1;
          st_we                    = 1'b1;
          kept_we                  = 1'b1;
          st_wdata[CQF_DM_ST_KEPT] = 1'b1;
          ev_push                  = st_kept;
          ev_in                    = CQF_CG_DM_UNMATCHED;
        end else begin
          ev_push = 1'b1;
          ev_in   = CQF_CG_DM_UNMATCHED;
        end
      end
      S_T2_FIX: begin
        if (!nsum_neg && !nsum_big) begin
          frame_start = 1'b1;
          out_push    = 1'b1;
        end
      end
      S_START_WR: begin
        st_en        = 1'b1;
        st_we        = 1'b1;
        st_wdata     = {1'b0, gen_next, 1'b1, 1'b0, {CQF_PTP_W{1'b0}}};
        ev_push      = st_kept;
        ev_in        = CQF_CG_DM_UNMATCHED;
        launch_start = !two_q;
        frame_start  = two_q;
        out_push     = two_q;
        out_in       = {1'b1, 1'b1, gen_next, id_q};
        frame_action = CQF_DM_REQ_FUP;
        frame_ts     = {CQF_PTP_W{1'b0}};
        frame_cv     = 64'd0;
      end
      S_REMOTE: begin
        remote_push = !csr_dm_start_valid;
      end
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_INIT;
      init_addr_q <= 8'd0;
    end else begin
      case (state_q)
        S_INIT: begin
          init_addr_q <= init_addr_q + 8'd1;
          if (init_addr_q == 8'd255) begin
            state_q <= S_IDLE;
          end
        end
        S_IDLE: begin
          if (launch_drop && !lost_drain) begin
            state_q <= S_TS_RD;
          end else if (start_pop) begin
            state_q <= S_START_RD;
          end else if (ts_pop) begin
            state_q <= (ts_launch || head_req) ? S_TS_RD : S_IDLE;
          end else if (rec_ready && rec_request) begin
            state_q <= S_T2_ADD;
          end else if (rec_ready && !rec_drop && (rec_action == CQF_DM_RESP)) begin
            state_q <= S_RESP_RD;
          end else if (rec_ready && rec_remote && remote_room) begin
            state_q <= S_REMOTE;
          end
        end
        S_TS_RD:    state_q <= S_TS_ORD;
        S_TS_ORD:   state_q <= S_TS_SUB;
        S_TS_SUB:   state_q <= S_TS_SUB2;
        S_TS_SUB2:  state_q <= S_TS_CHK;
        S_TS_CHK: begin
          if (st_wait && !st_known && (st_gen == gen_q) && !ts_lost_q && st_kept && order_after) begin
            state_q <= S_DLY_PREP;
          end else begin
            state_q <= S_IDLE;
          end
        end
        S_T2_ADD:   state_q <= S_T2_CMP;
        S_T2_CMP:   state_q <= S_T2_FIX;
        S_T2_FIX: begin
          state_q <= frame_start ? S_IDLE : S_T2_CMP;
        end
        S_RESP_RD:  state_q <= S_RESP_ORD;
        S_RESP_ORD: state_q <= S_RESP_SUB;
        S_RESP_SUB: state_q <= S_RESP_SUB2;
        S_RESP_SUB2: state_q <= S_RESP_CHK;
        S_RESP_CHK: state_q <= (st_wait && st_known && order_after) ? S_DLY_PREP : S_IDLE;
        S_DLY_PREP: state_q <= S_MUL;
        S_MUL: begin
          if (mul_done) begin
            state_q <= S_DLY_NS;
          end
        end
        S_DLY_NS:   state_q <= S_DLY_CV;
        S_DLY_CV:   state_q <= S_DLY_COMP;
        S_DLY_COMP: state_q <= S_RES_RD;
        S_RES_RD:   state_q <= S_RES_WR;
        S_RES_WR:   state_q <= S_IDLE;
        S_START_RD: state_q <= S_START_WR;
        S_START_WR: state_q <= S_IDLE;
        S_REMOTE: begin
          if (remote_push) begin
            state_q <= S_IDLE;
          end
        end
        default:    state_q <= S_IDLE;
      endcase
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    case (state_q)
      // The wide job registers load in every idle cycle, picked only between
      // the sources that fill them, so the take decision enables none of them.
      // Each job reads only what its own source wrote.
      S_IDLE: begin
        time_q  <= ts_pop ? ts_out[79:0] : rec_ts;
        cv_q    <= rec_cv;
        sof_q   <= rec_sof_ts;
        begin_q <= start_pop ? start_out[63:0] : rec_arrival;
        if (launch_drop && !lost_drain) begin
          id_q      <= launch_id_q;
          two_q     <= 1'b0;
          gen_q     <= launch_gen_q;
          ts_lost_q <= 1'b1;
        end else if (start_pop) begin
          id_q  <= start_out[71:64];
          two_q <= start_two;
        end else if (ts_pop) begin
          id_q      <= ts_launch ? lout_head[7:0] : head_id;
          two_q     <= !ts_launch && head_two;
          gen_q     <= ts_launch ? lout_head[8+:CQF_DM_GEN_W] : head_gen;
          ts_lost_q <= ts_lost;
        end else if (rec_ready) begin
          id_q  <= rec_id;
          two_q <= (rec_action == CQF_DM_REMOTE_FUP);
        end
      end
      S_TS_ORD: begin
        cv_q  <= kept_cv;
        sof_q <= kept_sof;
      end
      S_START_WR: begin
        gen_q <= gen_next;
        if (!two_q) begin
          launch_id_q  <= id_q;
          launch_gen_q <= gen_next;
        end
      end
      default: ;
    endcase
  end

  // RESULTS AND REGISTER SIDE PORT
  cqf_owd_res u_res (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_init        (state_q == S_INIT),
      .res_init_addr   (init_addr_q),
      .res_read        (state_q == S_RES_RD),
      .res_write       (state_q == S_RES_WR),
      .res_id          (id_q),
      .res_delay       (delay),
      .csr_dm_req_valid(csr_dm_req_valid),
      .csr_dm_req_clear(csr_dm_req_clear),
      .csr_dm_req_index(csr_dm_req_index),
      .owd_dm_rsp_valid(owd_dm_rsp_valid),
      .owd_dm_rsp_data (owd_dm_rsp_data)
  );

endmodule
