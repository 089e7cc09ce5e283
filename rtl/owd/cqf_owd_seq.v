// Job sequencer of the delay unit: steps each job through the per-id state, the arithmetic and the frame builder.
module cqf_owd_seq (
    input  wire         clk,
    input  wire         rst_n,
    output wire         seq_init,
    output wire         seq_idle,
    // next job
    input  wire         pick_lost,
    input  wire [  7:0] pick_lost_inc,
    input  wire         pick_launch_drop,
    input  wire         pick_launch,
    input  wire         pick_start,
    input  wire         pick_ts,
    input  wire         pick_rec,
    input  wire         rec_request,
    input  wire         rec_remote,
    input  wire         remote_room,
    // parsed messages
    output reg          rec_ready,
    input  wire         rec_drop,
    input  wire [  7:0] rec_id,
    input  wire [  7:0] rec_action,
    input  wire [ 79:0] rec_ts,
    input  wire [ 63:0] rec_cv,
    input  wire [ 79:0] rec_sof_ts,
    input  wire [ 63:0] rec_arrival,
    // queues
    input  wire         csr_dm_start_valid,
    output reg          start_pop,
    input  wire [ 72:0] start_out,
    output reg          remote_push,
    output wire [ 72:0] remote_start,
    output reg          ts_pop,
    input  wire [ 81:0] ts_out,
    output reg          out_push,
    output reg  [ 13:0] out_in,
    input  wire [ 13:0] out_head,
    output reg          lout_push,
    output wire [ 11:0] lout_in,
    input  wire [ 11:0] lout_head,
    output reg          ev_push,
    output reg  [  8:0] ev_in,
    output reg  [  7:0] ev_in_inc,
    // per-id state and kept Responses
    output reg          st_en,
    output reg          st_we,
    output reg          kept_we,
    output reg  [  7:0] st_addr,
    output reg  [ 86:0] st_wdata,
    input  wire [ 86:0] st_rdata,
    output wire [223:0] kept_wdata,
    input  wire [223:0] kept_rdata,
    // launch schedule
    output reg          launch_start,
    output wire [ 63:0] launch_begin,
    output reg          launch_req_taken,
    input  wire [ 79:0] launch_t1,
    // frame builder
    output reg          frame_start,
    output reg  [  7:0] frame_id,
    output reg  [  7:0] frame_action,
    output reg  [ 79:0] frame_ts,
    output reg  [ 63:0] frame_cv,
    output reg          frame_launch,
    // configuration
    input  wire [ 31:0] cfg_dm_rx_delay,
    input  wire [ 63:0] cfg_dm_resp_comp,
    input  wire [ 63:0] cfg_dm_req_comp,
    // results
    output wire [  7:0] res_init_addr,
    output wire         res_read,
    output wire         res_write,
    output wire [  7:0] res_id,
    output wire [ 31:0] res_delay
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STATES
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

  reg [             4:0] state_q;

  // JOB REGISTERS
  reg [             7:0] id_q;
  reg                    two_q;
  reg [CQF_DM_GEN_W-1:0] gen_q;
  reg [            79:0] time_q;  // message timeStamp or returned egress time
  reg                    ts_lost_q;
  reg [            63:0] cv_q;
  reg [            79:0] sof_q;  // ingress time of the message
  reg [            63:0] begin_q;  // start of a measurement, local time
  reg [             7:0] init_addr_q;
  reg [             7:0] launch_id_q;
  reg [CQF_DM_GEN_W-1:0] launch_gen_q;

  assign seq_init     = (state_q == S_INIT);
  assign seq_idle     = (state_q == S_IDLE);
  assign remote_start = {two_q, id_q, begin_q};
  assign lout_in      = {launch_gen_q, launch_id_q};
  assign kept_wdata   = {sof_q, time_q, cv_q};
  assign launch_begin = begin_q;

  // QUEUE HEADS AND RAM FIELDS
  wire                    ts_launch = ts_out[81];
  wire                    ts_lost = ts_out[80];
  wire                    start_two = start_out[CQF_DM_START_W-1];
  wire                    st_wait = st_rdata[CQF_DM_ST_WAIT];
  wire                    st_known = st_rdata[CQF_DM_ST_KNOWN];
  wire                    st_kept = st_rdata[CQF_DM_ST_KEPT];
  wire [CQF_DM_GEN_W-1:0] st_gen = st_rdata[CQF_DM_ST_GEN_LO+:CQF_DM_GEN_W];
  wire [            79:0] st_t1 = st_rdata[CQF_DM_ST_T1_LO+:CQF_PTP_W];
  wire [            79:0] kept_sof = kept_rdata[CQF_DM_KP_SOF_LO+:CQF_PTP_W];
  wire [            79:0] kept_t2 = kept_rdata[CQF_DM_KP_T2_LO+:CQF_PTP_W];
  wire [            63:0] kept_cv = kept_rdata[CQF_DM_KP_CV_LO+:64];

  wire                    head_req = out_head[CQF_DM_OUT_W-1];
  wire                    head_two = out_head[CQF_DM_OUT_W-2];
  wire [CQF_DM_GEN_W-1:0] head_gen = out_head[8+:CQF_DM_GEN_W];
  wire [             7:0] head_id = out_head[7:0];
  wire [CQF_DM_GEN_W-1:0] gen_next = st_gen + {{(CQF_DM_GEN_W - 1) {1'b0}}, 1'b1};

  // DELAY ARITHMETIC
  wire                    order_after;
  wire                    nsum_neg;
  wire                    nsum_big;
  wire                    mul_done;
  wire [            79:0] t2_stamp;
  wire [            31:0] delay;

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
        if (pick_lost) begin
          ev_push   = 1'b1;
          ev_in     = CQF_CG_DELAY_DROP;
          ev_in_inc = pick_lost_inc;
        end else if (pick_launch_drop) begin
          launch_req_taken = 1'b1;
          ev_push          = 1'b1;
          ev_in            = CQF_CG_TX_LOST;
        end else if (pick_launch) begin
          launch_req_taken = 1'b1;
          lout_push        = 1'b1;
          frame_start      = 1'b1;
          frame_id         = launch_id_q;
          frame_action     = CQF_DM_REQ;
          frame_ts         = launch_t1;
          frame_cv         = cfg_dm_req_comp;
          frame_launch     = 1'b1;
        end else if (pick_start) begin
          start_pop = 1'b1;
        end else if (pick_ts) begin
          ts_pop  = 1'b1;
          ev_push = !ts_lost;
          ev_in   = CQF_CG_DM_TX;
        end else if (pick_rec) begin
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
          if (pick_launch_drop) begin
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
        if (pick_launch_drop) begin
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

  // RESULTS
  assign res_init_addr = init_addr_q;
  assign res_read      = (state_q == S_RES_RD);
  assign res_write     = (state_q == S_RES_WR);
  assign res_id        = id_q;
  assign res_delay     = delay;

endmodule
