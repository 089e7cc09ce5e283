// One-way delay measurement: responder, initiator and per-id state.
module cqf_owd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] time_now,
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
    // egress timestamps, one per frame in order
    input  wire         tx_owd_ts_valid,
    input  wire         tx_owd_ts_lost,
    input  wire [ 79:0] tx_owd_ts,
    // counter events
    output wire         owd_ev_valid,
    input  wire         owd_ev_ready,
    output wire [ 10:0] owd_ev_id,
    output wire [  7:0] owd_ev_inc
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [4:0] S_INIT = 5'd0;
  localparam [4:0] S_IDLE = 5'd1;
  localparam [4:0] S_TS_RD = 5'd2;
  localparam [4:0] S_TS_CHK = 5'd3;
  localparam [4:0] S_T2_ADD = 5'd4;
  localparam [4:0] S_T2_FIX = 5'd5;
  localparam [4:0] S_RESP_RD = 5'd6;
  localparam [4:0] S_RESP_CHK = 5'd7;
  localparam [4:0] S_MUL = 5'd8;
  localparam [4:0] S_DLY_NS = 5'd9;
  localparam [4:0] S_DLY_CV = 5'd10;
  localparam [4:0] S_DLY_COMP = 5'd11;
  localparam [4:0] S_RES_RD = 5'd12;
  localparam [4:0] S_RES_WR = 5'd13;
  localparam [4:0] S_START_RD = 5'd14;
  localparam [4:0] S_START_WR = 5'd15;
  localparam [4:0] S_GRID = 5'd16;
  localparam [4:0] S_LAUNCH = 5'd17;
  localparam [4:0] S_SECONDS = 5'd18;
  localparam [4:0] S_REQ = 5'd19;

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

  // STARTS FROM DM_START
  // The pulse comes a cycle after the write's access phase, so the start is
  // stamped with local time less one. The room is judged at the setup phase
  // of the next write, which can be the cycle of this pulse, so the pulse
  // counts as taken.
  reg         start_pop;
  wire        start_valid;
  wire [72:0] start_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        start_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 2:0] start_count;

  assign owd_dm_start_room = (start_count < 3'd3) || ((start_count == 3'd3) && !csr_dm_start_valid);

  cqf_fifo #(
      .WIDTH (73),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_starts (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (csr_dm_start_valid),
      .fifo_in_ready (start_in_ready),
      .fifo_in_data  ({csr_dm_start, time_now - 64'd1}),
      .fifo_out_valid(start_valid),
      .fifo_out_ready(start_pop),
      .fifo_out_data (start_out),
      .fifo_count    (start_count)
  );

  // EGRESS TIMESTAMPS AND OUTSTANDING FRAMES
  // At most CQF_DM_OUTST frames are in tx, and each gets exactly one report,
  // so the report queue never overflows.
  reg                     ts_pop;
  reg                     out_push;
  reg  [CQF_DM_OUT_W-1:0] out_in;
  wire                    ts_valid;
  wire [            80:0] ts_out;
  wire [CQF_DM_OUT_W-1:0] out_head;
  wire [CQF_DM_OUTST_W:0] out_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    out_valid;  // a report always has its frame
  wire                    ts_in_ready;
  wire                    out_in_ready;
  wire [CQF_DM_OUTST_W:0] ts_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (81),
      .DEPTH (CQF_DM_OUTST),
      .ADDR_W(CQF_DM_OUTST_W)
  ) u_ts (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tx_owd_ts_valid),
      .fifo_in_ready (ts_in_ready),
      .fifo_in_data  ({tx_owd_ts_lost, tx_owd_ts}),
      .fifo_out_valid(ts_valid),
      .fifo_out_ready(ts_pop),
      .fifo_out_data (ts_out),
      .fifo_count    (ts_count)
  );

  cqf_fifo #(
      .WIDTH (CQF_DM_OUT_W),
      .DEPTH (CQF_DM_OUTST),
      .ADDR_W(CQF_DM_OUTST_W)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_push),
      .fifo_in_ready (out_in_ready),
      .fifo_in_data  (out_in),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(ts_pop),
      .fifo_out_data (out_head),
      .fifo_count    (out_count)
  );

  wire       out_room = (out_count != CQF_DM_OUTST[CQF_DM_OUTST_W:0]);

  // COUNTER EVENTS
  reg         ev_push;
  reg  [ 8:0] ev_in;
  reg  [ 7:0] ev_in_inc;
  wire [16:0] ev_out;
  wire [ 2:0] ev_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire       ev_in_ready;  // a job starts only with room for its events
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (17),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ev_push),
      .fifo_in_ready (ev_in_ready),
      .fifo_in_data  ({ev_in_inc, ev_in}),
      .fifo_out_valid(owd_ev_valid),
      .fifo_out_ready(owd_ev_ready),
      .fifo_out_data (ev_out),
      .fifo_count    (ev_count)
  );

  assign owd_ev_id  = {CQF_PLANE_GLOBAL, ev_out[8:0]};
  assign owd_ev_inc = ev_out[16:9];

  // PER-ID STATE
  reg                    st_en;
  reg                    st_we;
  reg  [            7:0] st_addr;
  reg  [CQF_DM_ST_W-1:0] st_wdata;
  wire [CQF_DM_ST_W-1:0] st_rdata;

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

  wire        st_wait = st_rdata[CQF_DM_ST_WAIT];
  wire        st_known = st_rdata[CQF_DM_ST_KNOWN];
  wire [CQF_DM_GEN_W-1:0] st_gen = st_rdata[CQF_DM_ST_GEN_LO+:CQF_DM_GEN_W];
  wire [79:0] st_t1 = st_rdata[CQF_DM_ST_T1_LO+:CQF_PTP_W];

  // JOB REGISTERS
  reg  [ 7:0] id_q;
  reg         two_q;
  reg  [CQF_DM_GEN_W-1:0] gen_q;
  reg  [79:0] time_q;  // message timeStamp or returned egress time
  reg         ts_lost_q;
  reg  [63:0] cv_q;
  reg  [79:0] sof_q;
  reg  [63:0] begin_q;  // start of a measurement, local time
  reg  [47:0] sec_q;
  reg  [33:0] nsum_q;  // signed
  reg  [31:0] at_q;
  reg  [63:0] grid_q;  // launch cycle over 1,536
  reg  [63:0] mul_a_q;
  reg  [31:0] mul_b_q;
  reg  [63:0] acc_q;
  reg  [ 4:0] mul_ret_q;
  reg  [ 7:0] init_addr_q;

  // DIVIDER AND FRAME BUILDER
  reg         div_start;
  reg  [63:0] div_dividend;
  reg  [31:0] div_divisor;
  wire        div_done;
  wire [63:0] div_quotient;
  wire [31:0] div_remainder;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        div_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_owd_div u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_start    (div_start),
      .div_dividend (div_dividend),
      .div_divisor  (div_divisor),
      .div_busy     (div_busy),
      .div_done     (div_done),
      .div_quotient (div_quotient),
      .div_remainder(div_remainder)
  );

  reg         frame_start;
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
      .frame_id       (id_q),
      .frame_action   (frame_action),
      .frame_ts       (frame_ts),
      .frame_cv       (frame_cv),
      .frame_launch   (frame_launch),
      .frame_at       (at_q),
      .frame_busy     (frame_busy),
      .owd_eg_valid   (owd_eg_valid),
      .owd_eg_ready   (owd_eg_ready),
      .owd_eg_data    (owd_eg_data),
      .owd_eg_keep    (owd_eg_keep),
      .owd_eg_last    (owd_eg_last),
      .owd_eg_launch  (owd_eg_launch),
      .owd_eg_at      (owd_eg_at)
  );

  wire                    head_req = out_head[CQF_DM_OUT_W-1];
  wire                    head_two = out_head[CQF_DM_OUT_W-2];
  wire [CQF_DM_GEN_W-1:0] head_gen = out_head[8+:CQF_DM_GEN_W];
  wire [ 7:0] head_id = out_head[7:0];
  wire [CQF_DM_GEN_W-1:0] gen_next = st_gen + {{(CQF_DM_GEN_W - 1) {1'b0}}, 1'b1};
  wire        ev_room = (ev_count <= 3'd2);
  wire        job_room = ev_room && !frame_busy;

  wire [47:0] t_sec_diff = time_q[79:32] - st_t1[79:32];
  wire [32:0] t_ns_diff = {1'b0, time_q[31:0]} - {1'b0, st_t1[31:0]};
  wire        nsum_neg = nsum_q[33];
  wire        nsum_big = !nsum_neg && (nsum_q[32:0] >= {1'b0, CQF_NS_PER_SEC});

  // MESSAGES LOST WHILE BUSY
  // Drops are summed here and leave as one event in an idle cycle, ahead of
  // any job, because the parser cannot wait for room in the event queue.
  reg  [15:0] lost_q;
  wire        lost_drain = (state_q == S_IDLE) && ev_room && (lost_q != 16'd0);
  wire [ 7:0] lost_inc = (lost_q[15:8] != 8'd0) ? 8'hFF : lost_q[7:0];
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
    rec_ready    = 1'b0;
    start_pop    = 1'b0;
    ts_pop       = 1'b0;
    out_push     = 1'b0;
    out_in       = {1'b0, 1'b0, gen_q, id_q};
    ev_push      = 1'b0;
    ev_in        = CQF_CG_DM_RX;
    ev_in_inc    = 8'd1;
    st_en        = 1'b0;
    st_we        = 1'b0;
    st_addr      = id_q;
    st_wdata     = st_rdata;
    div_start    = 1'b0;
    div_dividend = begin_q + CQF_DM_LEAD;
    div_divisor  = CQF_DM_GRID;
    frame_start  = 1'b0;
    frame_action = CQF_DM_RESP;
    frame_ts     = {sec_q, nsum_q[31:0]};
    frame_cv     = cfg_dm_resp_comp;
    frame_launch = 1'b0;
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
        end else if (job_room && ts_valid) begin
          ts_pop  = 1'b1;
          ev_push = !ts_out[80];
          ev_in   = CQF_CG_DM_TX;
        end else if (job_room && out_room && rec_valid) begin
          rec_ready = 1'b1;
          ev_push   = 1'b1;
          ev_in     = rec_drop ? CQF_CG_DELAY_DROP : CQF_CG_DM_RX;
        end else if (job_room && out_room && start_valid) begin
          start_pop = 1'b1;
        end
      end
      S_TS_RD, S_RESP_RD, S_START_RD: begin
        st_en = 1'b1;
      end
      S_TS_CHK: begin
        if (st_wait && !st_known && (st_gen == gen_q)) begin
          st_en = 1'b1;
          st_we = 1'b1;
          if (ts_lost_q) begin
            st_wdata[CQF_DM_ST_WAIT] = 1'b0;
          end else begin
            st_wdata[CQF_DM_ST_KNOWN]            = 1'b1;
            st_wdata[CQF_DM_ST_T1_LO+:CQF_PTP_W] = time_q;
            frame_start                          = two_q;
            out_push                             = two_q;
          end
        end
        frame_action = CQF_DM_FUP;
        frame_ts     = time_q;
        frame_cv     = cfg_dm_req_comp;
      end
      S_RESP_CHK: begin
        if (st_wait && st_known) begin
          st_en                    = 1'b1;
          st_we                    = 1'b1;
          st_wdata[CQF_DM_ST_WAIT] = 1'b0;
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
        st_wdata     = {gen_next, 1'b1, 1'b0, {CQF_PTP_W{1'b0}}};
        frame_start  = two_q;
        out_push     = two_q;
        out_in       = {1'b1, 1'b1, gen_next, id_q};
        frame_action = CQF_DM_REQ_FUP;
        frame_ts     = {CQF_PTP_W{1'b0}};
        frame_cv     = 64'd0;
        div_start    = !two_q;
      end
      S_LAUNCH: begin
        div_start    = 1'b1;
        div_dividend = grid_q;
        div_divisor  = CQF_DM_GRID_SEC;
      end
      S_REQ: begin
        frame_start  = 1'b1;
        out_push     = 1'b1;
        out_in       = {1'b1, 1'b0, gen_q, id_q};
        frame_action = CQF_DM_REQ;
        frame_ts     = {sec_q, acc_q[31:0]};
        frame_cv     = cfg_dm_req_comp;
        frame_launch = 1'b1;
      end
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_INIT;
      init_addr_q <= 8'd0;
      mul_ret_q   <= S_IDLE;
    end else begin
      case (state_q)
        S_INIT: begin
          init_addr_q <= init_addr_q + 8'd1;
          if (init_addr_q == 8'd255) begin
            state_q <= S_IDLE;
          end
        end
        S_IDLE: begin
          if (ts_pop) begin
            state_q <= head_req ? S_TS_RD : S_IDLE;
          end else if (rec_ready && !rec_drop) begin
            case (rec_action)
              CQF_DM_REQ, CQF_DM_REQ_FUP:       state_q <= S_T2_ADD;
              CQF_DM_RESP:                      state_q <= S_RESP_RD;
              CQF_DM_REMOTE, CQF_DM_REMOTE_FUP: state_q <= S_START_RD;
              default:                          state_q <= S_IDLE;
            endcase
          end else if (start_pop) begin
            state_q <= S_START_RD;
          end
        end
        S_TS_RD:    state_q <= S_TS_CHK;
        S_TS_CHK:   state_q <= S_IDLE;
        S_T2_ADD:   state_q <= S_T2_FIX;
        S_T2_FIX: begin
          if (frame_start) begin
            state_q <= S_IDLE;
          end
        end
        S_RESP_RD:  state_q <= S_RESP_CHK;
        S_RESP_CHK: begin
          state_q   <= (st_wait && st_known) ? S_MUL : S_IDLE;
          mul_ret_q <= S_DLY_NS;
        end
        S_MUL: begin
          if (mul_b_q == 32'd0) begin
            state_q <= mul_ret_q;
          end
        end
        S_DLY_NS:   state_q <= S_DLY_CV;
        S_DLY_CV:   state_q <= S_DLY_COMP;
        S_DLY_COMP: state_q <= S_RES_RD;
        S_RES_RD:   state_q <= S_RES_WR;
        S_RES_WR:   state_q <= S_IDLE;
        S_START_RD: state_q <= S_START_WR;
        S_START_WR: state_q <= two_q ? S_IDLE : S_GRID;
        S_GRID: begin
          if (div_done) begin
            state_q   <= S_MUL;
            mul_ret_q <= S_LAUNCH;
          end
        end
        S_LAUNCH:   state_q <= S_SECONDS;
        S_SECONDS: begin
          if (div_done) begin
            state_q   <= S_MUL;
            mul_ret_q <= S_REQ;
          end
        end
        S_REQ:      state_q <= S_IDLE;
        default:    state_q <= S_IDLE;
      endcase
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        if (ts_pop) begin
          id_q   <= head_id;
          two_q  <= head_two;
          gen_q     <= head_gen;
          time_q    <= ts_out[79:0];
          ts_lost_q <= ts_out[80];
        end else if (rec_ready) begin
          id_q    <= rec_id;
          two_q   <= (rec_action == CQF_DM_REMOTE_FUP);
          time_q  <= rec_ts;
          cv_q    <= rec_cv;
          sof_q   <= rec_sof_ts;
          begin_q <= rec_arrival;
        end else if (start_pop) begin
          id_q    <= start_out[71:64];
          two_q   <= start_out[72];
          begin_q <= start_out[63:0];
        end
      end
      S_T2_ADD: begin
        sec_q  <= sof_q[79:32];
        nsum_q <= {2'b00, sof_q[31:0]} + {{2{cfg_dm_rx_delay[31]}}, cfg_dm_rx_delay};
      end
      S_T2_FIX: begin
        if (nsum_neg) begin
          nsum_q <= nsum_q + {2'b00, CQF_NS_PER_SEC};
          sec_q  <= sec_q - 48'd1;
        end else if (nsum_big) begin
          nsum_q <= nsum_q - {2'b00, CQF_NS_PER_SEC};
          sec_q  <= sec_q + 48'd1;
        end
      end
      S_RESP_CHK: begin
        mul_a_q <= {{16{t_sec_diff[47]}}, t_sec_diff};
        mul_b_q <= CQF_NS_PER_SEC;
        acc_q   <= 64'd0;
        nsum_q  <= {t_ns_diff[32], t_ns_diff};
      end
      S_MUL: begin
        if (mul_b_q[0]) begin
          acc_q <= acc_q + mul_a_q;
        end
        mul_a_q <= {mul_a_q[62:0], 1'b0};
        mul_b_q <= {1'b0, mul_b_q[31:1]};
      end
      S_DLY_NS: acc_q <= acc_q + {{30{nsum_q[33]}}, nsum_q};
      S_DLY_CV: acc_q <= {acc_q[47:0], 16'd0} - cv_q;
      S_DLY_COMP: acc_q <= acc_q - cfg_dm_req_comp;
      S_START_WR: gen_q <= gen_next;
      S_GRID: begin
        grid_q  <= div_quotient;
        mul_a_q <= div_quotient;
        mul_b_q <= CQF_DM_GRID;
        acc_q   <= 64'd0;
      end
      S_LAUNCH: at_q <= acc_q[31:0];
      S_SECONDS: begin
        sec_q   <= div_quotient[47:0];
        mul_a_q <= {32'd0, div_remainder};
        mul_b_q <= CQF_DM_GRID_NS;
        acc_q   <= 64'd0;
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
      .res_delay       (acc_q[47:16]),
      .csr_dm_req_valid(csr_dm_req_valid),
      .csr_dm_req_clear(csr_dm_req_clear),
      .csr_dm_req_index(csr_dm_req_index),
      .owd_dm_rsp_valid(owd_dm_rsp_valid),
      .owd_dm_rsp_data (owd_dm_rsp_data)
  );

endmodule
