// Downlink U-plane unit, binding sections to C-plane entries and storing their new PRBs.
module cqf_upl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         win_up_valid,
    output wire         win_up_ready,
    input  wire [ 63:0] win_up_data,
    input  wire [  7:0] win_up_keep,
    input  wire         win_up_first,
    input  wire         win_up_last,
    input  wire         win_up_ok,
    input  wire [447:0] win_up_hdr,
    input  wire [ 63:0] cfg_stream_dl_en,
    input  wire [575:0] cfg_stream_dl_nprb,
    input  wire [511:0] cfg_eaxc_dl,
    input  wire [1279:0] cfg_latency_dl,
    output wire         upl_lk_valid,
    input  wire         upl_lk_ready,
    output wire [  5:0] upl_lk_stream,
    output wire [ 15:0] upl_lk_slot,
    output wire [ 11:0] upl_lk_section_id,
    output wire [  3:0] upl_lk_symbol,
    output wire [ 31:0] upl_lk_arrival,
    input  wire         cpl_lk_rsp_valid,
    input  wire         cpl_lk_rsp_hit,
    input  wire [ 89:0] cpl_lk_rsp_entry,
    input  wire [ 15:0] cpl_resolved_ticket,
    output wire [ 15:0] upl_looked_up,
    output wire         upl_wr_open_valid,
    input  wire         upl_wr_open_ready,
    output wire [  9:0] upl_wr_open_ctx,
    output wire [ 15:0] upl_wr_open_tag,
    output wire [ 52:0] upl_wr_open_desc,
    output wire [ 13:0] upl_wr_open_bytes,
    output wire [ 31:0] upl_wr_open_sof,
    output wire [ 31:0] upl_wr_open_release,
    input  wire         upl_wr_rsp_valid,
    input  wire [  2:0] upl_wr_rsp_code,
    output wire         upl_wr_data_valid,
    input  wire         upl_wr_data_ready,
    output wire [ 63:0] upl_wr_data,
    output wire         upl_wr_data_last,
    output wire         upl_wr_end_valid,
    input  wire         upl_wr_end_ready,
    output wire         upl_wr_end_commit,
    output wire         upl_ev_valid,
    input  wire         upl_ev_ready,
    output wire [ 10:0] upl_ev_id,
    output wire [  7:0] upl_ev_inc,
    output wire         upl_flush_busy
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire                                resolve_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // PARSER TO MOVER AND RESOLVER
  wire                                beat_in_valid;
  wire                                beat_in_ready;
  wire [              UPL_BEAT_W-1:0] beat_in_data;
  wire                                beat_out_valid;
  wire                                beat_out_ready;
  wire [              UPL_BEAT_W-1:0] beat_out_data;
  wire                                rec_in_valid;
  wire                                rec_in_ready;
  wire [               UPL_REC_W-1:0] rec_in_data;
  wire                                rec_out_valid;
  wire                                rec_out_ready;
  wire [               UPL_REC_W-1:0] rec_out_data;
  wire                                rsp_in_valid;
  wire                                rsp_in_ready;
  wire [               UPL_RSP_W-1:0] rsp_in_data;
  wire                                rsp_out_valid;
  wire                                rsp_out_ready;
  wire [               UPL_RSP_W-1:0] rsp_out_data;
  wire [            UPL_RSP_ADDR_W:0] rsp_count;

  // RESOLVER TO MOVER
  wire                                op_in_valid;
  wire                                op_in_ready;
  wire [                UPL_OP_W-1:0] op_in_data;
  wire                                op_out_valid;
  wire                                op_out_ready;
  wire [                UPL_OP_W-1:0] op_out_data;
  wire                                frag_valid;
  wire                                frag_admitted;
  wire [                         8:0] frag_start;
  wire [                         8:0] frag_num;
  wire                                frag_par;
  wire                                msg_done;
  wire                                msg_commit;

  // MOVER TO EVENTS
  wire                                event_valid;
  wire                                event_ready;
  wire [                         5:0] event_stream;
  wire [                         2:0] event_kind;
  wire                                event_corrupt;
  wire [UPL_EVCNT_W*UPL_EV_KINDS-1:0] event_counts;

  // Occupancy depths are unused by the consumers, only the credit count is read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           UPL_BEAT_ADDR_W:0] beat_count;
  wire [            UPL_REC_ADDR_W:0] rec_count;
  wire [             UPL_OP_ADDR_W:0] op_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_upl_parse u_parse (
      .clk                (clk),
      .rst_n              (rst_n),
      .win_up_valid       (win_up_valid),
      .win_up_ready       (win_up_ready),
      .win_up_data        (win_up_data),
      .win_up_keep        (win_up_keep),
      .win_up_first       (win_up_first),
      .win_up_last        (win_up_last),
      .win_up_ok          (win_up_ok),
      .win_up_hdr         (win_up_hdr),
      .cfg_stream_dl_en   (cfg_stream_dl_en),
      .cfg_stream_dl_nprb (cfg_stream_dl_nprb),
      .cfg_eaxc_dl        (cfg_eaxc_dl),
      .cfg_latency_dl     (cfg_latency_dl),
      .cpl_resolved_ticket(cpl_resolved_ticket),
      .upl_looked_up      (upl_looked_up),
      .beat_valid         (beat_in_valid),
      .beat_ready         (beat_in_ready),
      .beat_data          (beat_in_data),
      .upl_lk_valid       (upl_lk_valid),
      .upl_lk_ready       (upl_lk_ready),
      .upl_lk_stream      (upl_lk_stream),
      .upl_lk_slot        (upl_lk_slot),
      .upl_lk_section_id  (upl_lk_section_id),
      .upl_lk_symbol      (upl_lk_symbol),
      .upl_lk_arrival     (upl_lk_arrival),
      .cpl_lk_rsp_valid   (cpl_lk_rsp_valid),
      .cpl_lk_rsp_hit     (cpl_lk_rsp_hit),
      .cpl_lk_rsp_entry   (cpl_lk_rsp_entry),
      .rec_valid          (rec_in_valid),
      .rec_ready          (rec_in_ready),
      .rec_data           (rec_in_data),
      .rsp_valid          (rsp_in_valid),
      .rsp_ready          (rsp_in_ready),
      .rsp_data           (rsp_in_data),
      .rsp_count          (rsp_count)
  );

  // QUEUES
  // The parser decides late in the cycle whether a beat goes in, so the beat queue writes
  // its free entry in every cycle and the push reaches only its pointers. The op queue
  // holds its head in a register, because the mover drives the writer port from it.
  cqf_fifo_wide #(
      .WIDTH (UPL_BEAT_W),
      .DEPTH (UPL_BEAT_DEPTH),
      .ADDR_W(UPL_BEAT_ADDR_W)
  ) u_beat_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (beat_in_valid),
      .fifo_in_ready (beat_in_ready),
      .fifo_in_data  (beat_in_data),
      .fifo_out_valid(beat_out_valid),
      .fifo_out_ready(beat_out_ready),
      .fifo_out_data (beat_out_data),
      .fifo_count    (beat_count)
  );

  cqf_fifo #(
      .WIDTH (UPL_REC_W),
      .DEPTH (UPL_REC_DEPTH),
      .ADDR_W(UPL_REC_ADDR_W)
  ) u_rec_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rec_in_valid),
      .fifo_in_ready (rec_in_ready),
      .fifo_in_data  (rec_in_data),
      .fifo_out_valid(rec_out_valid),
      .fifo_out_ready(rec_out_ready),
      .fifo_out_data (rec_out_data),
      .fifo_count    (rec_count)
  );

  cqf_fifo #(
      .WIDTH (UPL_RSP_W),
      .DEPTH (UPL_RSP_DEPTH),
      .ADDR_W(UPL_RSP_ADDR_W)
  ) u_rsp_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rsp_in_valid),
      .fifo_in_ready (rsp_in_ready),
      .fifo_in_data  (rsp_in_data),
      .fifo_out_valid(rsp_out_valid),
      .fifo_out_ready(rsp_out_ready),
      .fifo_out_data (rsp_out_data),
      .fifo_count    (rsp_count)
  );

  cqf_upl_opq #(
      .WIDTH (UPL_OP_W),
      .DEPTH (UPL_OP_DEPTH),
      .ADDR_W(UPL_OP_ADDR_W)
  ) u_op_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (op_in_valid),
      .fifo_in_ready (op_in_ready),
      .fifo_in_data  (op_in_data),
      .fifo_out_valid(op_out_valid),
      .fifo_out_ready(op_out_ready),
      .fifo_out_data (op_out_data),
      .fifo_count    (op_count)
  );

  cqf_upl_resolve u_resolve (
      .clk          (clk),
      .rst_n        (rst_n),
      .resolve_ready(resolve_ready),
      .rec_valid    (rec_out_valid),
      .rec_ready    (rec_out_ready),
      .rec_data     (rec_out_data),
      .rsp_valid    (rsp_out_valid),
      .rsp_ready    (rsp_out_ready),
      .rsp_data     (rsp_out_data),
      .op_valid     (op_in_valid),
      .op_ready     (op_in_ready),
      .op_data      (op_in_data),
      .frag_valid   (frag_valid),
      .frag_admitted(frag_admitted),
      .frag_start   (frag_start),
      .frag_num     (frag_num),
      .frag_par     (frag_par),
      .msg_done     (msg_done),
      .msg_commit   (msg_commit),
      .stream_en    (cfg_stream_dl_en),
      .flush_busy   (upl_flush_busy)
  );

  cqf_upl_move u_move (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (op_out_valid),
      .op_ready         (op_out_ready),
      .op_data          (op_out_data),
      .beat_valid       (beat_out_valid),
      .beat_ready       (beat_out_ready),
      .beat_data        (beat_out_data),
      .upl_wr_open_valid(upl_wr_open_valid),
      .upl_wr_open_ready(upl_wr_open_ready),
      .upl_wr_open_ctx  (upl_wr_open_ctx),
      .upl_wr_open_tag  (upl_wr_open_tag),
      .upl_wr_open_desc (upl_wr_open_desc),
      .upl_wr_open_bytes(upl_wr_open_bytes),
      .upl_wr_open_sof  (upl_wr_open_sof),
      .upl_wr_open_release(upl_wr_open_release),
      .upl_wr_rsp_valid (upl_wr_rsp_valid),
      .upl_wr_rsp_code  (upl_wr_rsp_code),
      .upl_wr_data_valid(upl_wr_data_valid),
      .upl_wr_data_ready(upl_wr_data_ready),
      .upl_wr_data      (upl_wr_data),
      .upl_wr_data_last (upl_wr_data_last),
      .upl_wr_end_valid (upl_wr_end_valid),
      .upl_wr_end_ready (upl_wr_end_ready),
      .upl_wr_end_commit(upl_wr_end_commit),
      .frag_valid       (frag_valid),
      .frag_admitted    (frag_admitted),
      .frag_start       (frag_start),
      .frag_num         (frag_num),
      .frag_par         (frag_par),
      .msg_done         (msg_done),
      .msg_commit       (msg_commit),
      .event_valid      (event_valid),
      .event_ready      (event_ready),
      .event_stream     (event_stream),
      .event_kind       (event_kind),
      .event_corrupt    (event_corrupt),
      .event_counts     (event_counts)
  );

  cqf_upl_event u_event (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_valid  (event_valid),
      .load_ready  (event_ready),
      .load_stream (event_stream),
      .load_kind   (event_kind),
      .load_corrupt(event_corrupt),
      .load_counts (event_counts),
      .upl_ev_valid(upl_ev_valid),
      .upl_ev_ready(upl_ev_ready),
      .upl_ev_id   (upl_ev_id),
      .upl_ev_inc  (upl_ev_inc)
  );

endmodule
