// Capture writer: opens each run in the capture buffer, sends its bytes, ends the packet and posts the job.
module cqf_ulp_cap_wr (
    input  wire         clk,
    input  wire         rst_n,
    // closed runs and packet ends
    input  wire         run_valid,
    output wire         run_ready,
    input  wire [ 69:0] run_data,
    // packet records
    input  wire         ctx_valid,
    output wire         ctx_ready,
    input  wire [143:0] ctx_data,
    // staging RAM reads
    output wire         stage_rd_en,
    output wire [  9:0] stage_rd_addr,
    input  wire [127:0] stage_rd_data,
    output wire [ 10:0] stage_rd_ptr,
    input  wire [223:0] cfg_wset_active,
    // capture buffer writer
    output wire         cap_wr_open_valid,
    input  wire         cap_wr_open_ready,
    output wire [  9:0] cap_wr_open_ctx,
    output wire [ 15:0] cap_wr_open_tag,
    output wire [ 52:0] cap_wr_open_desc,
    output wire [ 13:0] cap_wr_open_bytes,
    output wire [ 31:0] cap_wr_open_sof,
    input  wire         cap_wr_rsp_valid,
    input  wire [  2:0] cap_wr_rsp_code,
    output wire         cap_wr_data_valid,
    input  wire         cap_wr_data_ready,
    output wire [ 63:0] cap_wr_data,
    output wire         cap_wr_data_last,
    output wire         cap_wr_end_valid,
    input  wire         cap_wr_end_ready,
    output wire         cap_wr_end_commit,
    output wire [ 31:0] cap_wr_end_due,
    // jobs and counter events
    output wire         cap_job_valid,
    input  wire         cap_job_ready,
    output wire [  5:0] cap_job_stream,
    output wire [103:0] cap_job_data,
    output wire         cap_ev_valid,
    input  wire         cap_ev_ready,
    output wire [ 10:0] cap_ev_id,
    output wire [  7:0] cap_ev_inc
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_ulp.vh"

  localparam integer FLIGHT_W = 1 + 2 + 14;  // {end, order, drop, bytes}
  localparam [15:0] INC_MAX = 16'd255;
  localparam [1:0] D_IDLE = 2'd0;
  localparam [1:0] D_DATA = 2'd1;
  localparam [1:0] D_END = 2'd2;

  // OPENS
  // Opens run ahead of the data, but never past a packet end, because the
  // buffer takes an end only once every open before it is answered and fed.
  wire        run_end = run_data[ULP_RN_END];
  wire [13:0] run_bytes = run_data[ULP_RN_BYTES_LO+:14];
  wire [ 5:0] ctx_stream = ctx_data[ULP_PK_STREAM_LO+:CQF_STREAM_W];
  wire [15:0] ctx_sym = ctx_data[ULP_PK_SYM_LO+:CQF_ABS_W];
  reg         end_wait_q;
  reg  [15:0] exhaust_q;  // refusals not yet sent as an event
  wire        flight_ready;
  wire        verdict_in_ready;

  wire        issue_ok = run_valid && !end_wait_q && flight_ready;
  wire        open_take = cap_wr_open_valid && cap_wr_open_ready;
  wire        end_push = issue_ok && run_end;

  assign cap_wr_open_valid = issue_ok && !run_end && ctx_valid;
  assign cap_wr_open_ctx   = {ctx_stream, ctx_sym[3:0]};
  assign cap_wr_open_tag   = ctx_sym;
  assign cap_wr_open_desc  = run_data[ULP_RN_DESC_LO+:ULP_DESC_W];
  assign cap_wr_open_bytes = run_bytes;
  assign cap_wr_open_sof   = ctx_data[ULP_PK_SOF_LO+:32];
  assign run_ready         = open_take || end_push;

  // FRAGMENTS IN FLIGHT
  wire                   flight_valid;
  wire                   flight_pop;
  wire [   FLIGHT_W-1:0] flight_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_FLIGHT_AW:0] flight_count;
  wire [ULP_FLIGHT_AW:0] verdict_count;
  wire                   verdict_in_ready_unused = verdict_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (FLIGHT_W),
      .DEPTH (ULP_FLIGHT_DEPTH),
      .ADDR_W(ULP_FLIGHT_AW)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(open_take || end_push),
      .fifo_in_ready(flight_ready),
      .fifo_in_data  (run_end ? {1'b1, run_data[ULP_RN_ORDER], run_data[ULP_RN_DROP], 14'd0}
                              : {1'b0, 2'b00, run_bytes}),
      .fifo_out_valid(flight_valid),
      .fifo_out_ready(flight_pop),
      .fifo_out_data(flight_out),
      .fifo_count(flight_count)
  );

  // Answers cannot be held back; the flight queue bounds them.
  wire verdict_valid;
  wire verdict_pop;
  wire verdict_admit;

  cqf_fifo #(
      .WIDTH (1),
      .DEPTH (ULP_FLIGHT_DEPTH),
      .ADDR_W(ULP_FLIGHT_AW)
  ) u_verdict (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (cap_wr_rsp_valid),
      .fifo_in_ready (verdict_in_ready),
      .fifo_in_data  (cap_wr_rsp_code == 3'd0),
      .fifo_out_valid(verdict_valid),
      .fifo_out_ready(verdict_pop),
      .fifo_out_data (verdict_admit),
      .fifo_count    (verdict_count)
  );

  // DRAIN
  reg [1:0] state_q;
  reg [10:0] beats_left_q;
  reg [9:0] words_left_q;  // words still to read
  reg half_q;
  reg [ULP_STAGE_AW:0] rd_ptr_q;
  reg admitted_q;  // the packet kept a fragment
  reg drop_ev_q;
  reg order_ev_q;
  reg job_valid_q;
  reg read_wait_q;  // a read returns this cycle
  // A PRACH occasion counts its job times from later. Its offset is added to
  // the air time from registered copies, because the context queue's read
  // and the add do not fit one cycle.
  reg [31:0] air_raw_q;
  reg [23:0] air_offset_q;
  wire [31:0] ta3_min = cfg_wset_active[CQF_WP_TA3_MIN*32+:32];
  wire [31:0] ta3_max = cfg_wset_active[CQF_WP_TA3_MAX*32+:32];

  wire fl_end = flight_out[FLIGHT_W-1];
  wire fl_order = flight_out[FLIGHT_W-2];
  wire fl_drop = flight_out[FLIGHT_W-3];
  wire [13:0] fl_bytes = flight_out[13:0];
  wire [9:0] fl_words = fl_bytes[13:4] + {9'd0, |fl_bytes[3:0]};
  wire [10:0] fl_beats = fl_bytes[13:3] + {10'd0, |fl_bytes[2:0]};

  wire load_run = (state_q == D_IDLE) && flight_valid && !fl_end && verdict_valid;
  wire        load_end = (state_q == D_IDLE) && flight_valid && fl_end && !job_valid_q &&
                         !drop_ev_q && !order_ev_q;

  assign flight_pop  = load_run || (cap_wr_end_valid && cap_wr_end_ready);
  assign verdict_pop = load_run;

  // word buffer
  wire         wbuf_ready;
  wire         wbuf_valid;
  wire [127:0] wbuf_data;
  wire         wbuf_pop;
  wire [  1:0] wbuf_count;
  wire         room = ({1'b0, wbuf_count} + {2'b00, read_wait_q}) < 3'd2;

  assign stage_rd_en   = (state_q == D_DATA) && (words_left_q != 10'd0) && room;
  assign stage_rd_addr = rd_ptr_q[ULP_STAGE_AW-1:0];
  assign stage_rd_ptr  = rd_ptr_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire wbuf_ready_unused = wbuf_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (128),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (read_wait_q),
      .fifo_in_ready (wbuf_ready),
      .fifo_in_data  (stage_rd_data),
      .fifo_out_valid(wbuf_valid),
      .fifo_out_ready(wbuf_pop),
      .fifo_out_data (wbuf_data),
      .fifo_count    (wbuf_count)
  );

  wire beat_take = cap_wr_data_valid && cap_wr_data_ready;
  wire beat_last = (beats_left_q == 11'd1);

  assign cap_wr_data_valid = (state_q == D_DATA) && wbuf_valid;
  assign cap_wr_data       = half_q ? wbuf_data[63:0] : wbuf_data[127:64];
  assign cap_wr_data_last  = beat_last;
  assign wbuf_pop          = beat_take && (half_q || beat_last);

  // The job times are summed in registers behind the air time, which follows the
  // registered copies, so an end is offered from the third cycle of D_END.
  reg end_wait_air_q;
  reg end_armed_q;

  assign cap_wr_end_valid  = (state_q == D_END) && end_armed_q;
  assign cap_wr_end_commit = 1'b1;
  assign ctx_ready         = cap_wr_end_valid && cap_wr_end_ready;

  wire end_take = cap_wr_end_valid && cap_wr_end_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wait_air_q <= 1'b0;
      end_armed_q <= 1'b0;
    end else begin
      end_wait_air_q <= (state_q == D_END) && !end_take;
      end_armed_q <= end_wait_air_q && (state_q == D_END) && !end_take;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= D_IDLE;
      beats_left_q <= 11'd0;
      words_left_q <= 10'd0;
      half_q       <= 1'b0;
      rd_ptr_q     <= {(ULP_STAGE_AW + 1) {1'b0}};
      read_wait_q  <= 1'b0;
      admitted_q   <= 1'b0;
      end_wait_q   <= 1'b0;
      air_raw_q    <= 32'd0;
      air_offset_q <= 24'd0;
    end else begin
      read_wait_q <= stage_rd_en;
      if (stage_rd_en) begin
        rd_ptr_q     <= rd_ptr_q + 1'b1;
        words_left_q <= words_left_q - 10'd1;
      end

      if (end_push) begin
        end_wait_q <= 1'b1;
      end

      case (state_q)
        D_IDLE: begin
          if (load_run) begin
            if (verdict_admit) begin
              state_q      <= D_DATA;
              beats_left_q <= fl_beats;
              words_left_q <= fl_words;
              half_q       <= 1'b0;
              admitted_q   <= 1'b1;
            end else begin
              rd_ptr_q <= rd_ptr_q + {1'b0, fl_words};
            end
          end else if (load_end) begin
            state_q <= D_END;
            air_raw_q    <= ctx_data[ULP_PK_AIR_LO+:32];
            air_offset_q <= ctx_data[ULP_CTX_OFFSET_LO+:24];
          end
        end
        D_DATA: begin
          if (beat_take) begin
            beats_left_q <= beats_left_q - 11'd1;
            half_q       <= !half_q;
            if (beat_last) begin
              state_q <= D_IDLE;
            end
          end
        end
        D_END: begin
          if (end_take) begin
            state_q    <= D_IDLE;
            admitted_q <= 1'b0;
            end_wait_q <= 1'b0;
          end
        end
        default: state_q <= D_IDLE;
      endcase
    end
  end

  // JOB
  // Eligible time and deadline use the window set of the cycle before the end is taken,
  // and the end carries the same deadline for the packet's credit in the buffer.
  reg  [                  5:0] job_stream_q;
  reg  [         CQF_JB_W-1:0] job_data_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CQF_WP_TA3_MIN*32-1:0] rx_windows_unused = cfg_wset_active[CQF_WP_TA3_MIN*32-1:0];
  wire                         ctx_drop_unused = ctx_data[ULP_PK_DROP];
  wire [                  8:0] ctx_nprb_unused = ctx_data[ULP_PK_NPRB_LO+:9];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (end_take) begin
      job_valid_q <= admitted_q;
    end else if (cap_job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  // Every sum is kept as two 16-bit halves. The carry of the air time's low half
  // enters the next add of the high half, and the carry of each job time enters its
  // high half as the job is loaded.
  reg  [16:0] air_lo_q;
  reg  [15:0] air_hi_q;
  reg  [16:0] eligible_lo_q;
  reg  [15:0] eligible_hi_q;
  reg  [16:0] deadline_lo_q;
  reg  [15:0] deadline_hi_q;
  wire [31:0] eligible = {eligible_hi_q + {15'd0, eligible_lo_q[16]}, eligible_lo_q[15:0]};
  wire [31:0] deadline = {deadline_hi_q + {15'd0, deadline_lo_q[16]}, deadline_lo_q[15:0]};

  always @(posedge clk) begin
    air_lo_q <= {1'b0, air_raw_q[15:0]} + {1'b0, air_offset_q[15:0]};
    air_hi_q <= air_raw_q[31:16] + {8'd0, air_offset_q[23:16]};
    eligible_lo_q <= {1'b0, air_lo_q[15:0]} + {1'b0, ta3_min[15:0]};
    eligible_hi_q <= air_hi_q + ta3_min[31:16] + {15'd0, air_lo_q[16]};
    deadline_lo_q <= {1'b0, air_lo_q[15:0]} + {1'b0, ta3_max[15:0]};
    deadline_hi_q <= air_hi_q + ta3_max[31:16] + {15'd0, air_lo_q[16]};
    if (end_take) begin
      job_stream_q <= ctx_stream;
      job_data_q <= {
        ctx_data[ULP_CTX_FILT_LO+:4],
        deadline,
        eligible,
        ctx_data[ULP_PK_SYMID_LO+:4],
        ctx_data[ULP_PK_SLOT_LO+:4],
        ctx_data[ULP_PK_SUBF_LO+:4],
        ctx_data[ULP_PK_FRAME_LO+:8],
        ctx_sym
      };
    end
  end

  assign cap_wr_end_due = deadline;
  assign cap_job_valid  = job_valid_q;
  assign cap_job_stream = job_stream_q;
  assign cap_job_data   = job_data_q;

  // EVENTS
  reg         ev_valid_q;
  reg  [ 8:0] ev_global_q;
  reg  [ 7:0] ev_inc_q;
  wire        ev_ready;
  wire        ev_free = !ev_valid_q || ev_ready;
  wire        refused = cap_wr_rsp_valid && (cap_wr_rsp_code != 3'd0);
  wire        load_exhaust = ev_free && (exhaust_q != 16'd0);
  wire [15:0] exhaust_part = (exhaust_q > INC_MAX) ? INC_MAX : exhaust_q;
  wire        load_drop = ev_free && !load_exhaust && drop_ev_q;
  wire        load_order = ev_free && !load_exhaust && !drop_ev_q && order_ev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q  <= 1'b0;
      ev_global_q <= 9'd0;
      ev_inc_q    <= 8'd0;
      exhaust_q   <= 16'd0;
      drop_ev_q   <= 1'b0;
      order_ev_q  <= 1'b0;
    end else begin
      if (ev_free) begin
        ev_valid_q <= load_exhaust || load_drop || load_order;
      end
      if (load_exhaust) begin
        ev_global_q <= CQF_CG_UL_EXHAUST;
        ev_inc_q    <= exhaust_part[7:0];
      end else if (load_drop) begin
        ev_global_q <= CQF_CG_UL_CAP_DROP;
        ev_inc_q    <= 8'd1;
      end else if (load_order) begin
        ev_global_q <= CQF_CG_UL_CAP_ORDER;
        ev_inc_q    <= 8'd1;
      end
      exhaust_q <= exhaust_q - (load_exhaust ? exhaust_part : 16'd0) + {15'd0, refused};

      if (end_take) begin
        drop_ev_q  <= fl_drop;
        order_ev_q <= fl_order;
      end else begin
        if (load_drop) begin
          drop_ev_q <= 1'b0;
        end
        if (load_order) begin
          order_ev_q <= 1'b0;
        end
      end
    end
  end

  // The counter arbiter grants in the same cycle, so its ready is taken through a
  // skid register to keep the grant off the refusal count.
  wire [8:0] ev_global_out;

  cqf_skid #(
      .WIDTH(17)
  ) u_ev_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (ev_valid_q),
      .skid_in_ready (ev_ready),
      .skid_in_data  ({ev_global_q, ev_inc_q}),
      .skid_out_valid(cap_ev_valid),
      .skid_out_ready(cap_ev_ready),
      .skid_out_data ({ev_global_out, cap_ev_inc})
  );

  assign cap_ev_id = {CQF_PLANE_GLOBAL, ev_global_out};

endmodule
