// C-plane unit: message parser, downlink section table, uplink section items and
// counter events.
module cqf_cpl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         win_cp_valid,
    output wire         win_cp_ready,
    input  wire [ 63:0] win_cp_data,
    input  wire [  7:0] win_cp_keep,
    input  wire         win_cp_first,
    input  wire         win_cp_last,
    input  wire         win_cp_ok,
    input  wire [447:0] win_cp_hdr,
    input  wire [ 63:0] cfg_stream_dl_en,
    input  wire [575:0] cfg_stream_dl_nprb,
    input  wire [ 63:0] cfg_stream_ul_en,
    input  wire [575:0] cfg_stream_ul_nprb,
    input  wire [511:0] cfg_eaxc_dl,
    input  wire [511:0] cfg_eaxc_ul,
    input  wire [1279:0] cfg_latency_dl,
    input  wire [ 63:0] time_next,
    input  wire         upl_lk_valid,
    output wire         upl_lk_ready,
    input  wire [  5:0] upl_lk_stream,
    input  wire [ 15:0] upl_lk_slot,
    input  wire [ 11:0] upl_lk_section_id,
    input  wire [  3:0] upl_lk_symbol,
    input  wire [ 31:0] upl_lk_arrival,
    output wire         cpl_lk_rsp_valid,
    output wire         cpl_lk_rsp_hit,
    output wire [ 89:0] cpl_lk_rsp_entry,
    input  wire         rel_retire_valid,
    input  wire [  5:0] rel_retire_stream,
    input  wire [ 15:0] rel_retire_slot,
    output wire [ 15:0] cpl_resolved_ticket,
    input  wire [ 15:0] upl_looked_up,
    output wire         cpl_ul_valid,
    input  wire         cpl_ul_ready,
    output wire         cpl_ul_end,
    output wire         cpl_ul_commit,
    output wire [  5:0] cpl_ul_stream,
    output wire [ 15:0] cpl_ul_aslot,
    output wire [  7:0] cpl_ul_frame,
    output wire [  3:0] cpl_ul_subframe,
    output wire [  3:0] cpl_ul_slot,
    output wire [165:0] cpl_ul_sec,
    output wire         cpl_ev_valid,
    input  wire         cpl_ev_ready,
    output wire [ 10:0] cpl_ev_id,
    output wire [  7:0] cpl_ev_inc
);

  `include "cqf_defs.vh"
  `include "cqf_cpl.vh"
  `include "cqf_ul.vh"

  localparam integer ITEM_W = 3 + 32 + CQF_STREAM_W + CQF_ABS_W + 2 + CQF_ENTRY_W + CQF_PRB_W
      + CQF_SYM_W + 2 + 3 + CPL_EXTCNT_W + CPL_NSEC_W + 2 * CPL_TIME_W;
  localparam integer UL_W = 2 + CQF_STREAM_W + CQF_ABS_W + 8 + 4 + 4 + CQF_UI_W;

  // LOCAL TIME
  reg [CQF_TIME_W-1:0] time_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_q <= {CQF_TIME_W{1'b0}};
    end else begin
      time_now_q <= time_next;
    end
  end

  // PARSER
  wire                    pi_valid;
  wire                    pi_ready;
  wire                    pi_start;
  wire                    pi_sec;
  wire                    pi_end;
  wire [            15:0] pi_ticket;
  wire [            15:0] pi_uticket;
  wire [CQF_STREAM_W-1:0] pi_stream;
  wire [   CQF_ABS_W-1:0] pi_slot;
  wire                    pi_dir;
  wire                    pi_store;
  wire [ CQF_ENTRY_W-1:0] pi_entry;
  wire [   CQF_PRB_W-1:0] pi_prb_last;
  wire [   CQF_SYM_W-1:0] pi_sym_last;
  wire                    pi_ok;
  wire                    pi_commit;
  wire [             2:0] pi_kind;
  wire [CPL_EXTCNT_W-1:0] pi_ext;
  wire [  CPL_NSEC_W-1:0] pi_ul_sec;
  wire [  CPL_TIME_W-1:0] pi_seal;
  wire [  CPL_TIME_W-1:0] pi_arrival;
  wire                    pu_valid;
  wire                    pu_ready;
  wire                    pu_end;
  wire                    pu_commit;
  wire [CQF_STREAM_W-1:0] pu_stream;
  wire [   CQF_ABS_W-1:0] pu_aslot;
  wire [             7:0] pu_frame;
  wire [             3:0] pu_subframe;
  wire [             3:0] pu_slot;
  wire [    CQF_UI_W-1:0] pu_sec;

  cqf_cpl_parse u_parse (
      .clk               (clk),
      .rst_n             (rst_n),
      .win_cp_valid      (win_cp_valid),
      .win_cp_ready      (win_cp_ready),
      .win_cp_data       (win_cp_data),
      .win_cp_keep       (win_cp_keep),
      .win_cp_first      (win_cp_first),
      .win_cp_last       (win_cp_last),
      .win_cp_ok         (win_cp_ok),
      .win_cp_hdr        (win_cp_hdr),
      .cfg_eaxc_dl       (cfg_eaxc_dl),
      .cfg_eaxc_ul       (cfg_eaxc_ul),
      .cfg_stream_dl_en  (cfg_stream_dl_en),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .cfg_stream_ul_en  (cfg_stream_ul_en),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb),
      .cfg_latency_dl    (cfg_latency_dl),
      .time_now          (time_now_q),
      .item_valid        (pi_valid),
      .item_ready        (pi_ready),
      .item_start        (pi_start),
      .item_sec          (pi_sec),
      .item_end          (pi_end),
      .item_ticket       (pi_ticket),
      .item_uticket      (pi_uticket),
      .item_stream       (pi_stream),
      .item_slot         (pi_slot),
      .item_dir          (pi_dir),
      .item_store        (pi_store),
      .item_entry        (pi_entry),
      .item_prb_last     (pi_prb_last),
      .item_sym_last     (pi_sym_last),
      .item_ok           (pi_ok),
      .item_commit       (pi_commit),
      .item_kind         (pi_kind),
      .item_ext          (pi_ext),
      .item_ul_sec       (pi_ul_sec),
      .item_seal         (pi_seal),
      .item_arrival      (pi_arrival),
      .ul_valid          (pu_valid),
      .ul_ready          (pu_ready),
      .ul_end            (pu_end),
      .ul_commit         (pu_commit),
      .ul_stream         (pu_stream),
      .ul_aslot          (pu_aslot),
      .ul_frame          (pu_frame),
      .ul_subframe       (pu_subframe),
      .ul_slot           (pu_slot),
      .ul_sec            (pu_sec)
  );

  // UPLINK ITEM QUEUE (parser to ulc)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_UL_ADDR_W:0] uq_count;  // the queue stalls the parser when full, occupancy is not needed
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (UL_W),
      .DEPTH (CPL_UL_DEPTH),
      .ADDR_W(CPL_UL_ADDR_W)
  ) u_ul_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(pu_valid),
      .fifo_in_ready(pu_ready),
      .fifo_in_data({
        pu_end, pu_commit, pu_stream, pu_aslot, pu_frame, pu_subframe, pu_slot, pu_sec
      }),
      .fifo_out_valid(cpl_ul_valid),
      .fifo_out_ready(cpl_ul_ready),
      .fifo_out_data({
        cpl_ul_end,
        cpl_ul_commit,
        cpl_ul_stream,
        cpl_ul_aslot,
        cpl_ul_frame,
        cpl_ul_subframe,
        cpl_ul_slot,
        cpl_ul_sec
      }),
      .fifo_count(uq_count)
  );

  // ITEM QUEUE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_ITEM_ADDR_W:0] iq_count;  // the queue stalls the parser when full, occupancy is not needed
  /* verilator lint_on UNUSEDSIGNAL */
  wire iq_valid;
  wire iq_ready;
  wire [ITEM_W-1:0] iq_data;

  cqf_fifo #(
      .WIDTH (ITEM_W),
      .DEPTH (CPL_ITEM_DEPTH),
      .ADDR_W(CPL_ITEM_ADDR_W)
  ) u_item_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(pi_valid),
      .fifo_in_ready(pi_ready),
      .fifo_in_data({
        pi_start,
        pi_sec,
        pi_end,
        pi_ticket,
        pi_uticket,
        pi_stream,
        pi_slot,
        pi_dir,
        pi_store,
        pi_entry,
        pi_prb_last,
        pi_sym_last,
        pi_ok,
        pi_commit,
        pi_kind,
        pi_ext,
        pi_ul_sec,
        pi_seal,
        pi_arrival
      }),
      .fifo_out_valid(iq_valid),
      .fifo_out_ready(iq_ready),
      .fifo_out_data(iq_data),
      .fifo_count(iq_count)
  );

  wire                    tq_start;
  wire                    tq_sec;
  wire                    tq_end;
  wire [            15:0] tq_ticket;
  wire [            15:0] tq_uticket;
  wire [CQF_STREAM_W-1:0] tq_stream;
  wire [   CQF_ABS_W-1:0] tq_slot;
  wire                    tq_dir;
  wire                    tq_store;
  wire [ CQF_ENTRY_W-1:0] tq_entry;
  wire [   CQF_PRB_W-1:0] tq_prb_last;
  wire [   CQF_SYM_W-1:0] tq_sym_last;
  wire                    tq_ok;
  wire                    tq_commit;
  wire [             2:0] tq_kind;
  wire [CPL_EXTCNT_W-1:0] tq_ext;
  wire [  CPL_NSEC_W-1:0] tq_ul_sec;
  wire [  CPL_TIME_W-1:0] tq_seal;
  wire [  CPL_TIME_W-1:0] tq_arrival;

  assign {tq_start, tq_sec, tq_end, tq_ticket, tq_uticket, tq_stream, tq_slot, tq_dir, tq_store, tq_entry,
          tq_prb_last, tq_sym_last, tq_ok, tq_commit, tq_kind, tq_ext, tq_ul_sec, tq_seal, tq_arrival} = iq_data;

  // TABLE
  wire                    sum_valid;
  wire                    sum_ready;
  wire [             1:0] sum_plane;
  wire [CQF_STREAM_W-1:0] sum_stream;
  wire [             2:0] sum_kind;
  wire [CPL_EXTCNT_W-1:0] sum_ext;
  wire [  CPL_NSEC_W-1:0] sum_stale;
  wire [  CPL_NSEC_W-1:0] sum_full;
  wire [  CPL_NSEC_W-1:0] sum_overlap;
  wire [  CPL_NSEC_W-1:0] sum_ul_sec;

  cqf_cpl_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .item_valid         (iq_valid),
      .item_ready         (iq_ready),
      .item_start         (tq_start),
      .item_sec           (tq_sec),
      .item_end           (tq_end),
      .item_ticket        (tq_ticket),
      .item_uticket       (tq_uticket),
      .item_stream        (tq_stream),
      .item_slot          (tq_slot),
      .item_dir           (tq_dir),
      .item_store         (tq_store),
      .item_entry         (tq_entry),
      .item_prb_last      (tq_prb_last),
      .item_sym_last      (tq_sym_last),
      .item_ok            (tq_ok),
      .item_commit        (tq_commit),
      .item_kind          (tq_kind),
      .item_ext           (tq_ext),
      .item_ul_sec        (tq_ul_sec),
      .item_seal          (tq_seal),
      .item_arrival       (tq_arrival),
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
      .rel_retire_valid   (rel_retire_valid),
      .rel_retire_stream  (rel_retire_stream),
      .rel_retire_slot    (rel_retire_slot),
      .cpl_resolved_ticket(cpl_resolved_ticket),
      .upl_looked_up      (upl_looked_up),
      .sum_valid          (sum_valid),
      .sum_ready          (sum_ready),
      .sum_plane          (sum_plane),
      .sum_stream         (sum_stream),
      .sum_kind           (sum_kind),
      .sum_ext            (sum_ext),
      .sum_stale          (sum_stale),
      .sum_full           (sum_full),
      .sum_overlap        (sum_overlap),
      .sum_ul_sec         (sum_ul_sec),
      .cfg_stream_dl_en   (cfg_stream_dl_en),
      .time_top           (time_now_q[CPL_TIME_W-1-:CPL_SEAL_TOP_W])
  );

  // EVENTS
  cqf_cpl_event u_event (
      .clk         (clk),
      .rst_n       (rst_n),
      .sum_valid   (sum_valid),
      .sum_ready   (sum_ready),
      .sum_plane   (sum_plane),
      .sum_stream  (sum_stream),
      .sum_kind    (sum_kind),
      .sum_ext     (sum_ext),
      .sum_stale   (sum_stale),
      .sum_full    (sum_full),
      .sum_overlap (sum_overlap),
      .sum_ul_sec  (sum_ul_sec),
      .cpl_ev_valid(cpl_ev_valid),
      .cpl_ev_ready(cpl_ev_ready),
      .cpl_ev_id   (cpl_ev_id),
      .cpl_ev_inc  (cpl_ev_inc)
  );

endmodule
