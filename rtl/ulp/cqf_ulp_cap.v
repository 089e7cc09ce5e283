// Uplink capture: takes FFT and PRACH packets, compresses the PRBs of their sections and writes them to the capture buffer.
module cqf_ulp_cap (
    input  wire          clk,
    input  wire          rst_n,
    // FFT port
    input  wire          fft_tvalid,
    output wire          fft_tready,
    input  wire [ 127:0] fft_tdata,
    input  wire          fft_tlast,
    input  wire [   5:0] fft_stream,
    input  wire [   7:0] fft_frame,
    input  wire [   3:0] fft_subframe,
    input  wire [   3:0] fft_slot,
    input  wire [   3:0] fft_symbol,
    input  wire [   8:0] fft_prb,
    // PRACH port
    input  wire          prach_tvalid,
    output wire          prach_tready,
    input  wire [ 127:0] prach_tdata,
    input  wire          prach_tlast,
    input  wire [   5:0] prach_stream,
    input  wire [   7:0] prach_frame,
    input  wire [   3:0] prach_subframe,
    input  wire [   3:0] prach_slot,
    input  wire [   3:0] prach_symbol,
    input  wire [   8:0] prach_prb,
    // time base
    input  wire [  63:0] time_next,
    input  wire          time_valid,
    input  wire [  63:0] time_frame_start,
    input  wire [   7:0] time_frame_id,
    input  wire [  31:0] time_frame_cnt,
    // configuration
    input  wire [  63:0] cfg_stream_ul_en,
    input  wire [ 575:0] cfg_stream_ul_nprb,
    input  wire [ 223:0] cfg_wset_active,
    // section lookup
    output wire          cap_lk_valid,
    input  wire          cap_lk_ready,
    output wire [   5:0] cap_lk_stream,
    output wire [  15:0] cap_lk_aslot,
    output wire [   3:0] cap_lk_symbol,
    input  wire          ulc_lk_rsp_valid,
    input  wire [  31:0] ulc_lk_rsp_mask,
    input  wire [1599:0] ulc_lk_rsp_sec,
    input  wire [   3:0] ulc_lk_rsp_filter,
    input  wire [  23:0] ulc_lk_rsp_offset,
    // capture buffer writer
    output wire          cap_wr_open_valid,
    input  wire          cap_wr_open_ready,
    output wire [   9:0] cap_wr_open_ctx,
    output wire [  15:0] cap_wr_open_tag,
    output wire [  52:0] cap_wr_open_desc,
    output wire [  13:0] cap_wr_open_bytes,
    output wire [  31:0] cap_wr_open_sof,
    input  wire          cap_wr_rsp_valid,
    input  wire [   2:0] cap_wr_rsp_code,
    output wire          cap_wr_data_valid,
    input  wire          cap_wr_data_ready,
    output wire [  63:0] cap_wr_data,
    output wire          cap_wr_data_last,
    output wire          cap_wr_end_valid,
    input  wire          cap_wr_end_ready,
    output wire          cap_wr_end_commit,
    output wire [  31:0] cap_wr_end_due,
    // jobs to tx
    output wire          cap_job_valid,
    input  wire          cap_job_ready,
    output wire [   5:0] cap_job_stream,
    output wire [ 103:0] cap_job_data,
    // counter events
    output wire          cap_ev_valid,
    input  wire          cap_ev_ready,
    output wire [  10:0] cap_ev_id,
    output wire [   7:0] cap_ev_inc
);

  `include "cqf_ulp.vh"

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

  // Only the low words of the frame start and count enter the modular arithmetic.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        31:0] frame_start_hi_unused = time_frame_start[63:32];
  wire [        15:0] frame_cnt_hi_unused = time_frame_cnt[31:16];
  /* verilator lint_on UNUSEDSIGNAL */

  // FRONT END
  wire                beat_valid;
  wire                beat_ready;
  wire [ULP_BT_W-1:0] beat_data;
  wire                pkt_valid;
  wire                pkt_ready;
  wire [ULP_PK_W-1:0] pkt_data;
  wire                sec_valid;
  wire                sec_ready;
  wire [      1659:0] sec_data;

  cqf_ulp_cap_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .fft_tvalid        (fft_tvalid),
      .fft_tready        (fft_tready),
      .fft_tdata         (fft_tdata),
      .fft_tlast         (fft_tlast),
      .fft_stream        (fft_stream),
      .fft_frame         (fft_frame),
      .fft_subframe      (fft_subframe),
      .fft_slot          (fft_slot),
      .fft_symbol        (fft_symbol),
      .fft_prb           (fft_prb),
      .prach_tvalid      (prach_tvalid),
      .prach_tready      (prach_tready),
      .prach_tdata       (prach_tdata),
      .prach_tlast       (prach_tlast),
      .prach_stream      (prach_stream),
      .prach_frame       (prach_frame),
      .prach_subframe    (prach_subframe),
      .prach_slot        (prach_slot),
      .prach_symbol      (prach_symbol),
      .prach_prb         (prach_prb),
      .time_now          (time_now),
      .time_valid        (time_valid),
      .time_frame_start  (time_frame_start[31:0]),
      .time_frame_id     (time_frame_id),
      .time_frame_cnt    (time_frame_cnt[15:0]),
      .cfg_stream_ul_en  (cfg_stream_ul_en),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb),
      .cap_lk_valid      (cap_lk_valid),
      .cap_lk_ready      (cap_lk_ready),
      .cap_lk_stream     (cap_lk_stream),
      .cap_lk_aslot      (cap_lk_aslot),
      .cap_lk_symbol     (cap_lk_symbol),
      .ulc_lk_rsp_valid  (ulc_lk_rsp_valid),
      .ulc_lk_rsp_mask   (ulc_lk_rsp_mask),
      .ulc_lk_rsp_sec    (ulc_lk_rsp_sec),
      .ulc_lk_rsp_filter (ulc_lk_rsp_filter),
      .ulc_lk_rsp_offset (ulc_lk_rsp_offset),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat_data         (beat_data),
      .pkt_valid         (pkt_valid),
      .pkt_ready         (pkt_ready),
      .pkt_data          (pkt_data),
      .sec_valid         (sec_valid),
      .sec_ready         (sec_ready),
      .sec_data          (sec_data)
  );

  // SELECTOR
  wire                comp_in_valid;
  wire                comp_in_ready;
  wire [       127:0] comp_in_data;
  wire                comp_in_last;
  wire [         7:0] comp_in_comp;
  wire [        11:0] comp_in_remask;
  wire                side_in_valid;
  wire                side_in_ready;
  wire [ULP_SD_W-1:0] side_in_data;
  wire                ctx_valid;
  wire                ctx_ready;
  wire [ULP_CTX_W-1:0] ctx_data;

  cqf_ulp_cap_sel u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (beat_data),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt_data      (pkt_data),
      .sec_valid     (sec_valid),
      .sec_ready     (sec_ready),
      .sec_data      (sec_data),
      .comp_in_valid (comp_in_valid),
      .comp_in_ready (comp_in_ready),
      .comp_in_data  (comp_in_data),
      .comp_in_last  (comp_in_last),
      .comp_in_comp  (comp_in_comp),
      .comp_in_remask(comp_in_remask),
      .side_valid    (side_in_valid),
      .side_ready    (side_in_ready),
      .side_data     (side_in_data),
      .ctx_valid     (ctx_valid),
      .ctx_ready     (ctx_ready),
      .ctx_data      (ctx_data)
  );

  // COMPRESSOR AND PRB RECORDS
  wire                 comp_out_valid;
  wire                 comp_out_ready;
  wire [        391:0] comp_out_data;
  wire [          5:0] comp_out_bytes;
  wire                 side_valid;
  wire                 side_ready;
  wire [ ULP_SD_W-1:0] side_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_SIDE_AW:0] side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_ulp_comp u_comp (
      .clk           (clk),
      .rst_n         (rst_n),
      .comp_in_valid (comp_in_valid),
      .comp_in_ready (comp_in_ready),
      .comp_in_data  (comp_in_data),
      .comp_in_last  (comp_in_last),
      .comp_in_comp  (comp_in_comp),
      .comp_in_remask(comp_in_remask),
      .comp_out_valid(comp_out_valid),
      .comp_out_ready(comp_out_ready),
      .comp_out_data (comp_out_data),
      .comp_out_bytes(comp_out_bytes)
  );

  cqf_fifo #(
      .WIDTH (ULP_SD_W),
      .DEPTH (ULP_SIDE_DEPTH),
      .ADDR_W(ULP_SIDE_AW)
  ) u_side (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (side_in_valid),
      .fifo_in_ready (side_in_ready),
      .fifo_in_data  (side_in_data),
      .fifo_out_valid(side_valid),
      .fifo_out_ready(side_ready),
      .fifo_out_data (side_data),
      .fifo_count    (side_count)
  );

  // PACKER
  wire                    stage_wr_en;
  wire [ULP_STAGE_AW-1:0] stage_wr_addr;
  wire [           127:0] stage_wr_data;
  wire                    stage_rd_en;
  wire [ULP_STAGE_AW-1:0] stage_rd_addr;
  wire [           127:0] stage_rd_data;
  wire [  ULP_STAGE_AW:0] stage_rd_ptr;
  wire                    run_in_valid;
  wire                    run_in_ready;
  wire [    ULP_RN_W-1:0] run_in_data;
  wire                    run_pack_valid;
  wire                    run_pack_ready;
  wire [    ULP_RN_W-1:0] run_pack_data;

  cqf_ulp_cap_pack u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .side_valid    (side_valid),
      .side_ready    (side_ready),
      .side_data     (side_data),
      .comp_out_valid(comp_out_valid),
      .comp_out_ready(comp_out_ready),
      .comp_out_data (comp_out_data),
      .comp_out_bytes(comp_out_bytes),
      .stage_wr_en   (stage_wr_en),
      .stage_wr_addr (stage_wr_addr),
      .stage_wr_data (stage_wr_data),
      .stage_rd_ptr  (stage_rd_ptr),
      .run_valid     (run_pack_valid),
      .run_ready     (run_pack_ready),
      .run_data      (run_pack_data)
  );

  // The packer's item decode reaches the run queue through a skid register.
  cqf_skid #(
      .WIDTH(ULP_RN_W)
  ) u_run_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (run_pack_valid),
      .skid_in_ready (run_pack_ready),
      .skid_in_data  (run_pack_data),
      .skid_out_valid(run_in_valid),
      .skid_out_ready(run_in_ready),
      .skid_out_data (run_in_data)
  );

  // STAGING RAM
  cqf_ram_1r1w #(
      .DEPTH (ULP_STAGE_WORDS),
      .WIDTH (128),
      .ADDR_W(ULP_STAGE_AW)
  ) u_stage (
      .clk        (clk),
      .ram_wr_en  (stage_wr_en),
      .ram_wr_addr(stage_wr_addr),
      .ram_wr_data(stage_wr_data),
      .ram_rd_en  (stage_rd_en),
      .ram_rd_addr(stage_rd_addr),
      .ram_rd_data(stage_rd_data)
  );

  // RUN QUEUE
  wire                 run_valid;
  wire                 run_ready;
  wire [ ULP_RN_W-1:0] run_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_RUNQ_AW:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (ULP_RN_W),
      .DEPTH (ULP_RUNQ_DEPTH),
      .ADDR_W(ULP_RUNQ_AW)
  ) u_runq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (run_in_valid),
      .fifo_in_ready (run_in_ready),
      .fifo_in_data  (run_in_data),
      .fifo_out_valid(run_valid),
      .fifo_out_ready(run_ready),
      .fifo_out_data (run_data),
      .fifo_count    (run_count)
  );

  // WRITER
  cqf_ulp_cap_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_valid        (run_valid),
      .run_ready        (run_ready),
      .run_data         (run_data),
      .ctx_valid        (ctx_valid),
      .ctx_ready        (ctx_ready),
      .ctx_data         (ctx_data),
      .stage_rd_en      (stage_rd_en),
      .stage_rd_addr    (stage_rd_addr),
      .stage_rd_data    (stage_rd_data),
      .stage_rd_ptr     (stage_rd_ptr),
      .cfg_wset_active  (cfg_wset_active),
      .cap_wr_open_valid(cap_wr_open_valid),
      .cap_wr_open_ready(cap_wr_open_ready),
      .cap_wr_open_ctx  (cap_wr_open_ctx),
      .cap_wr_open_tag  (cap_wr_open_tag),
      .cap_wr_open_desc (cap_wr_open_desc),
      .cap_wr_open_bytes(cap_wr_open_bytes),
      .cap_wr_open_sof  (cap_wr_open_sof),
      .cap_wr_rsp_valid (cap_wr_rsp_valid),
      .cap_wr_rsp_code  (cap_wr_rsp_code),
      .cap_wr_data_valid(cap_wr_data_valid),
      .cap_wr_data_ready(cap_wr_data_ready),
      .cap_wr_data      (cap_wr_data),
      .cap_wr_data_last (cap_wr_data_last),
      .cap_wr_end_valid (cap_wr_end_valid),
      .cap_wr_end_ready (cap_wr_end_ready),
      .cap_wr_end_commit(cap_wr_end_commit),
      .cap_wr_end_due   (cap_wr_end_due),
      .cap_job_valid    (cap_job_valid),
      .cap_job_ready    (cap_job_ready),
      .cap_job_stream   (cap_job_stream),
      .cap_job_data     (cap_job_data),
      .cap_ev_valid     (cap_ev_valid),
      .cap_ev_ready     (cap_ev_ready),
      .cap_ev_id        (cap_ev_id),
      .cap_ev_inc       (cap_ev_inc)
  );

endmodule
