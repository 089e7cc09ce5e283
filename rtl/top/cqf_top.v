// Fronthaul termination top level: ingress, windows, downlink and uplink paths, egress and registers.
module cqf_top (
    // clocks and resets
    input  wire         clk_mac,
    input  wire         rst_mac_n,
    input  wire         clk_radio,
    input  wire         rst_radio_n,
    // MAC RX, clk_mac
    input  wire         mac_rx_tvalid,
    output wire         mac_rx_tready,
    input  wire [63:0]  mac_rx_tdata,
    input  wire [7:0]   mac_rx_tkeep,
    input  wire         mac_rx_tlast,
    input  wire         mac_rx_tuser,
    input  wire [79:0]  mac_rx_sof_ts,
    // MAC TX, clk_mac
    output wire         mac_tx_tvalid,
    input  wire         mac_tx_tready,
    output wire [63:0]  mac_tx_tdata,
    output wire [7:0]   mac_tx_tkeep,
    output wire         mac_tx_tlast,
    output wire         mac_tx_tuser,
    output wire [7:0]   mac_tx_tag,
    input  wire         mac_txts_valid,
    input  wire [7:0]   mac_txts_tag,
    input  wire [79:0]  mac_txts_ts,
    // beamformer, clk_radio
    output wire         bf_tvalid,
    input  wire         bf_tready,
    output wire [127:0] bf_tdata,
    output wire         bf_first,
    output wire         bf_tlast,
    output wire [5:0]   bf_stream,
    output wire [1:0]   bf_mu,
    output wire [7:0]   bf_frame,
    output wire [3:0]   bf_subframe,
    output wire [3:0]   bf_slot,
    output wire [3:0]   bf_symbol,
    output wire [8:0]   bf_prb,
    output wire [14:0]  bf_beam,
    // FFT and PRACH, clk_radio
    input  wire         fft_tvalid,
    output wire         fft_tready,
    input  wire [127:0] fft_tdata,
    input  wire         fft_tlast,
    input  wire [5:0]   fft_stream,
    input  wire [7:0]   fft_frame,
    input  wire [3:0]   fft_subframe,
    input  wire [3:0]   fft_slot,
    input  wire [3:0]   fft_symbol,
    input  wire [8:0]   fft_prb,
    input  wire         prach_tvalid,
    output wire         prach_tready,
    input  wire [127:0] prach_tdata,
    input  wire         prach_tlast,
    input  wire [5:0]   prach_stream,
    input  wire [7:0]   prach_frame,
    input  wire [3:0]   prach_subframe,
    input  wire [3:0]   prach_slot,
    input  wire [3:0]   prach_symbol,
    input  wire [8:0]   prach_prb,
    // uplink section commands, clk_radio
    output wire         ulcmd_tvalid,
    input  wire         ulcmd_tready,
    output wire [5:0]   ulcmd_stream,
    output wire [7:0]   ulcmd_section_type,
    output wire [7:0]   ulcmd_frame,
    output wire [3:0]   ulcmd_subframe,
    output wire [3:0]   ulcmd_slot,
    output wire [3:0]   ulcmd_start_symbol,
    output wire [3:0]   ulcmd_num_symbol,
    output wire [11:0]  ulcmd_section_id,
    output wire [8:0]   ulcmd_start_prb,
    output wire [8:0]   ulcmd_num_prb,
    output wire [11:0]  ulcmd_remask,
    output wire [14:0]  ulcmd_beam,
    output wire [23:0]  ulcmd_freq_offset,
    output wire [7:0]   ulcmd_frame_structure,
    output wire [15:0]  ulcmd_time_offset,
    output wire [15:0]  ulcmd_cp_length,
    // time, clk_radio
    input  wire         tod_valid,
    input  wire [47:0]  tod_sec,
    input  wire [31:0]  tod_ns,
    input  wire         pps,
    // APB4, clk_radio
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [15:0]  paddr,
    input  wire [31:0]  pwdata,
    input  wire [3:0]   pstrb,
    input  wire [2:0]   pprot,
    output wire         pready,
    output wire [31:0]  prdata,
    output wire         pslverr,
    output wire         irq
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"

  // RESETS
  wire rst_mac_sync_n;
  wire rst_radio_sync_n;

  cqf_rst_sync u_rst_mac (
      .clk      (clk_mac),
      .rst_in_n (rst_mac_n),
      .rst_out_n(rst_mac_sync_n)
  );

  cqf_rst_sync u_rst_radio (
      .clk      (clk_radio),
      .rst_in_n (rst_radio_n),
      .rst_out_n(rst_radio_sync_n)
  );

  // CONFIGURATION
  wire                    cfg_promisc;
  wire                    cfg_bcast;
  wire [47:0]             cfg_mac_da;
  wire [15:0]             cfg_ethertype;
  wire                    cfg_vlan_untagged;
  wire                    cfg_vlan_tagged;
  wire [3:0]              cfg_vlan_vid_en;
  wire [47:0]             cfg_vlan_vid;
  wire [15:0]             cfg_eaxc_fields;
  wire [511:0]            cfg_eaxc_dl;
  wire [511:0]            cfg_eaxc_ul;
  wire [63:0]             cfg_stream_dl_en;
  wire [575:0]            cfg_stream_dl_nprb;
  wire [1279:0]           cfg_latency_dl;
  wire [63:0]             cfg_epoch;
  wire                    cfg_epoch_stb;
  wire [CQF_WSET_W-1:0]   cfg_wset_active;
  wire [CQF_WSET_W-1:0]   cfg_wset_prev;
  wire [63:0]             cfg_wset_switch;
  wire [63:0]             cfg_stream_ul_en;
  wire [575:0]            cfg_stream_ul_nprb;
  wire [47:0]             cfg_mac_sa;
  wire [47:0]             cfg_ul_da;
  wire                    cfg_ul_vlan_en;
  wire [15:0]             cfg_ul_vlan_tci;
  wire [CQF_MTU_W-1:0]    cfg_ul_mtu;

  // TIME BASE
  wire [63:0]             time_next;  // local time one cycle ahead
  wire                    time_valid;
  wire                    time_frame_stb;
  wire [7:0]              time_frame_id;
  wire [31:0]             time_frame_cnt;
  wire [63:0]             time_frame_start;
  wire [2:0]              time_sym_stb;
  wire [47:0]             time_sym_abs;
  wire [47:0]             time_sym_aslot;
  wire [95:0]             time_sym_air;
  wire [17:0]             time_sym_pos;
  wire [11:0]             time_sym_subframe;
  wire [11:0]             time_sym_slot;
  wire [11:0]             time_sym_symbol;
  wire [23:0]             time_sym_frame;
  wire                    time_step_stb;
  wire [63:0]             time_step_size;

  // MESSAGE BUSES
  wire                    rx_msg_valid;
  wire                    rx_msg_ready;
  wire [63:0]             rx_msg_data;
  wire [7:0]              rx_msg_keep;
  wire                    rx_msg_first;
  wire                    rx_msg_last;
  wire                    rx_msg_ok;
  wire [CQF_MH_W-1:0]     rx_msg_hdr;

  wire                    win_cp_valid;
  wire                    win_cp_ready;
  wire [63:0]             win_cp_data;
  wire [7:0]              win_cp_keep;
  wire                    win_cp_first;
  wire                    win_cp_last;
  wire                    win_cp_ok;
  wire [CQF_WH_W-1:0]     win_cp_hdr;

  wire                    win_up_valid;
  wire                    win_up_ready;
  wire [63:0]             win_up_data;
  wire [7:0]              win_up_keep;
  wire                    win_up_first;
  wire                    win_up_last;
  wire                    win_up_ok;
  wire [CQF_WH_W-1:0]     win_up_hdr;

  wire                    win_dl_valid;
  wire                    win_dl_ready;
  wire [63:0]             win_dl_data;
  wire [7:0]              win_dl_keep;
  wire                    win_dl_first;
  wire                    win_dl_last;
  wire                    win_dl_ok;
  wire [CQF_WH_W-1:0]     win_dl_hdr;

  // SECTION LOOKUP AND RETIRE
  wire                    upl_lk_valid;
  wire                    upl_lk_ready;
  wire [5:0]              upl_lk_stream;
  wire [15:0]             upl_lk_slot;
  wire [11:0]             upl_lk_section_id;
  wire [3:0]              upl_lk_symbol;
  wire [31:0]             upl_lk_arrival;
  wire                    cpl_lk_rsp_valid;
  wire                    cpl_lk_rsp_hit;
  wire [CQF_ENTRY_W-1:0]  cpl_lk_rsp_entry;
  wire [15:0]             cpl_resolved_ticket;
  wire [15:0]             upl_looked_up;
  wire                    rel_retire_valid;
  wire [5:0]              rel_retire_stream;
  wire [15:0]             rel_retire_slot;

  // BUFFER WRITER
  wire                    upl_wr_open_valid;
  wire                    upl_wr_open_ready;
  wire [9:0]              upl_wr_open_ctx;
  wire [15:0]             upl_wr_open_tag;
  wire [52:0]             upl_wr_open_desc;
  wire [13:0]             upl_wr_open_bytes;
  wire [31:0]             upl_wr_open_sof;
  wire [31:0]             upl_wr_open_release;
  wire                    upl_wr_rsp_valid;
  wire [2:0]              upl_wr_rsp_code;
  wire                    upl_wr_data_valid;
  wire                    upl_wr_data_ready;
  wire [63:0]             upl_wr_data;
  wire                    upl_wr_data_last;
  wire                    upl_wr_end_valid;
  wire                    upl_wr_end_ready;
  wire                    upl_wr_end_commit;

  // BUFFER READER
  wire                    rd_seal_valid;
  wire                    rd_seal_ready;
  wire [9:0]              rd_seal_ctx;
  wire [15:0]             rd_seal_tag;
  wire [31:0]             rd_seal_release;
  wire                    rd_seal_again;
  wire                    rd_desc_valid;
  wire                    rd_desc_ready;
  wire [79:0]             rd_desc_data;
  wire                    rd_desc_last;
  wire                    rd_desc_empty;
  wire [11:0]             rd_desc_credit;
  wire                    rd_void_valid;
  wire                    rd_void_ready;
  wire [10:0]             rd_void_slot;
  wire [5:0]              rd_void_stream;
  wire                    rd_blk_req_valid;
  wire                    rd_blk_req_ready;
  wire [12:0]             rd_blk_req_addr;
  wire                    rd_blk_valid;
  wire                    rd_blk_ready;
  wire [511:0]            rd_blk_data;
  wire [12:0]             rd_blk_next;
  wire                    rd_free_valid;
  wire                    rd_free_ready;
  wire [9:0]              rd_free_ctx;
  wire [12:0]             buf_used_blocks;
  wire [12:0]             buf_peak_blocks;

  // UPLINK SECTIONS AND LOOKUP
  wire                    cpl_ul_valid;
  wire                    cpl_ul_ready;
  wire                    cpl_ul_end;
  wire                    cpl_ul_commit;
  wire [5:0]              cpl_ul_stream;
  wire [15:0]             cpl_ul_aslot;
  wire [7:0]              cpl_ul_frame;
  wire [3:0]              cpl_ul_subframe;
  wire [3:0]              cpl_ul_slot;
  wire [CQF_UI_W-1:0]     cpl_ul_sec;
  wire                    cap_lk_valid;
  wire                    cap_lk_ready;
  wire [5:0]              cap_lk_stream;
  wire [15:0]             cap_lk_aslot;
  wire [3:0]              cap_lk_symbol;
  wire                    ulc_lk_rsp_valid;
  wire [31:0]             ulc_lk_rsp_mask;
  wire [32*CQF_US_W-1:0]  ulc_lk_rsp_sec;
  wire [3:0]              ulc_lk_rsp_filter;
  wire [23:0]             ulc_lk_rsp_offset;

  // CAPTURE BUFFER WRITER
  wire                    cap_wr_open_valid;
  wire                    cap_wr_open_ready;
  wire [9:0]              cap_wr_open_ctx;
  wire [15:0]             cap_wr_open_tag;
  wire [52:0]             cap_wr_open_desc;
  wire [13:0]             cap_wr_open_bytes;
  wire [31:0]             cap_wr_open_sof;
  wire                    cap_wr_rsp_valid;
  wire [2:0]              cap_wr_rsp_code;
  wire                    cap_wr_data_valid;
  wire                    cap_wr_data_ready;
  wire [63:0]             cap_wr_data;
  wire                    cap_wr_data_last;
  wire                    cap_wr_end_valid;
  wire                    cap_wr_end_ready;
  wire                    cap_wr_end_commit;
  wire [31:0]             cap_wr_end_due;

  // CAPTURE BUFFER READER
  wire                    ulrd_seal_valid;
  wire                    ulrd_seal_ready;
  wire [9:0]              ulrd_seal_ctx;
  wire [15:0]             ulrd_seal_tag;
  wire                    ulrd_desc_valid;
  wire                    ulrd_desc_ready;
  wire [79:0]             ulrd_desc_data;
  wire                    ulrd_desc_last;
  wire                    ulrd_desc_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // the capture buffer queues no seal credit
  wire [11:0]             ulrd_desc_credit;
  wire                    ulrd_void_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    ulrd_blk_req_valid;
  wire                    ulrd_blk_req_ready;
  wire [12:0]             ulrd_blk_req_addr;
  wire                    ulrd_blk_valid;
  wire                    ulrd_blk_ready;
  wire [511:0]            ulrd_blk_data;
  wire [12:0]             ulrd_blk_next;
  wire                    ulrd_free_valid;
  wire                    ulrd_free_ready;
  wire [9:0]              ulrd_free_ctx;
  wire [12:0]             ulbuf_used_blocks;
  wire [12:0]             ulbuf_peak_blocks;
  wire                    ulbuf_irq_exhaust;

  // JOBS, PACKET REQUESTS AND FRAMES
  wire                    cap_job_valid;
  wire                    cap_job_ready;
  wire [5:0]              cap_job_stream;
  wire [CQF_JB_W-1:0]     cap_job_data;
  wire                    tx_pkt_valid;
  wire                    tx_pkt_ready;
  wire [5:0]              tx_pkt_stream;
  wire                    tx_pkt_first;
  wire [CQF_JB_W-1:0]     tx_pkt_job;
  wire                    bld_eg_valid;
  wire                    bld_eg_ready;
  wire [63:0]             bld_eg_data;
  wire [7:0]              bld_eg_keep;
  wire                    bld_eg_last;
  wire                    bld_eg_job_last;

  // COUNTER EVENTS AND INTERRUPT CAUSES
  wire                    rx_ev_valid;
  wire                    rx_ev_ready;
  wire [10:0]             rx_ev_id;
  wire [7:0]              rx_ev_inc;
  wire                    time_ev_valid;
  wire                    time_ev_ready;
  wire [10:0]             time_ev_id;
  wire [7:0]              time_ev_inc;
  wire                    cpl_ev_valid;
  wire                    cpl_ev_ready;
  wire [10:0]             cpl_ev_id;
  wire [7:0]              cpl_ev_inc;
  wire                    upl_ev_valid;
  wire                    upl_ev_ready;
  wire [10:0]             upl_ev_id;
  wire [7:0]              upl_ev_inc;
  wire                    rel_ev_valid;
  wire                    rel_ev_ready;
  wire [10:0]             rel_ev_id;
  wire [7:0]              rel_ev_inc;
  wire                    owd_ev_valid;
  wire                    owd_ev_ready;
  wire [10:0]             owd_ev_id;
  wire [7:0]              owd_ev_inc;

  // delay measurement
  wire [31:0]             cfg_dm_rx_delay;
  wire [63:0]             cfg_dm_resp_comp;
  wire [63:0]             cfg_dm_req_comp;
  wire                    csr_dm_start_valid;
  wire [8:0]              csr_dm_start;
  wire                    owd_dm_start_room;
  wire                    csr_dm_req_valid;
  wire                    csr_dm_req_clear;
  wire [9:0]              csr_dm_req_index;
  wire                    owd_dm_rsp_valid;
  wire [31:0]             owd_dm_rsp_data;
  wire                    owd_eg_valid;
  wire                    owd_eg_ready;
  wire [63:0]             owd_eg_data;
  wire [7:0]              owd_eg_keep;
  wire                    owd_eg_last;
  wire                    owd_eg_launch;
  wire [31:0]             owd_eg_at;
  wire                    tx_owd_ts_valid;
  wire                    tx_owd_ts_lost;
  wire [79:0]             tx_owd_ts;
  wire                    tx_owd_ts_launch;
  wire                    owd_hold_valid;
  wire [31:0]             owd_hold_at;
  wire                    ulc_ev_valid;
  wire                    ulc_ev_ready;
  wire [10:0]             ulc_ev_id;
  wire [7:0]              ulc_ev_inc;
  wire                    cap_ev_valid;
  wire                    cap_ev_ready;
  wire [10:0]             cap_ev_id;
  wire [7:0]              cap_ev_inc;
  wire                    tx_ev_valid;
  wire                    tx_ev_ready;
  wire [10:0]             tx_ev_id;
  wire [7:0]              tx_ev_inc;
  wire                    time_irq_step;
  wire                    time_hold_egress;
  wire                    buf_irq_exhaust;
  wire                    buf_flush_busy;
  wire                    ulbuf_flush_busy;
  wire                    upl_flush_busy;
  wire [63:0]             rel_stream_busy;
  wire                    rx_irq_overflow;
  wire                    rx_irq_abort;
  wire                    ulc_irq_cmd_drop;
  wire                    rel_irq_missed;

  // INGRESS
  cqf_rx u_rx (
      .clk_mac          (clk_mac),
      .clk_radio        (clk_radio),
      .rst_mac_n        (rst_mac_sync_n),
      .rst_radio_n      (rst_radio_sync_n),
      .rst_mac_raw_n    (rst_mac_n),
      .rst_radio_raw_n  (rst_radio_n),
      .mac_rx_tvalid    (mac_rx_tvalid),
      .mac_rx_tready    (mac_rx_tready),
      .mac_rx_tdata     (mac_rx_tdata),
      .mac_rx_tkeep     (mac_rx_tkeep),
      .mac_rx_tlast     (mac_rx_tlast),
      .mac_rx_tuser     (mac_rx_tuser),
      .mac_rx_sof_ts    (mac_rx_sof_ts),
      .cfg_promisc      (cfg_promisc),
      .cfg_bcast        (cfg_bcast),
      .cfg_mac_da       (cfg_mac_da),
      .cfg_ethertype    (cfg_ethertype),
      .cfg_vlan_untagged(cfg_vlan_untagged),
      .cfg_vlan_tagged  (cfg_vlan_tagged),
      .cfg_vlan_vid_en  (cfg_vlan_vid_en),
      .cfg_vlan_vid     (cfg_vlan_vid),
      .cfg_eaxc_fields  (cfg_eaxc_fields),
      .cfg_eaxc_dl      (cfg_eaxc_dl),
      .cfg_eaxc_ul      (cfg_eaxc_ul),
      .rx_msg_valid     (rx_msg_valid),
      .rx_msg_ready     (rx_msg_ready),
      .rx_msg_data      (rx_msg_data),
      .rx_msg_keep      (rx_msg_keep),
      .rx_msg_first     (rx_msg_first),
      .rx_msg_last      (rx_msg_last),
      .rx_msg_ok        (rx_msg_ok),
      .rx_msg_hdr       (rx_msg_hdr),
      .rx_ev_valid      (rx_ev_valid),
      .rx_ev_ready      (rx_ev_ready),
      .rx_ev_id         (rx_ev_id),
      .rx_ev_inc        (rx_ev_inc),
      .rx_irq_overflow  (rx_irq_overflow),
      .rx_irq_abort     (rx_irq_abort)
  );

  // TIME BASE
  cqf_time u_time (
      .clk              (clk_radio),
      .rst_n            (rst_radio_sync_n),
      .tod_valid        (tod_valid),
      .tod_sec          (tod_sec),
      .tod_ns           (tod_ns),
      .pps              (pps),
      .cfg_epoch        (cfg_epoch),
      .cfg_epoch_stb    (cfg_epoch_stb),
      .time_next        (time_next),
      .time_valid       (time_valid),
      .time_frame_stb   (time_frame_stb),
      .time_frame_id    (time_frame_id),
      .time_frame_cnt   (time_frame_cnt),
      .time_frame_start (time_frame_start),
      .time_sym_stb     (time_sym_stb),
      .time_sym_abs     (time_sym_abs),
      .time_sym_aslot   (time_sym_aslot),
      .time_sym_air     (time_sym_air),
      .time_sym_pos     (time_sym_pos),
      .time_sym_subframe(time_sym_subframe),
      .time_sym_slot    (time_sym_slot),
      .time_sym_symbol  (time_sym_symbol),
      .time_sym_frame   (time_sym_frame),
      .time_step_stb    (time_step_stb),
      .time_step_size   (time_step_size),
      .time_ev_valid    (time_ev_valid),
      .time_ev_ready    (time_ev_ready),
      .time_ev_id       (time_ev_id),
      .time_ev_inc      (time_ev_inc),
      .time_irq_step    (time_irq_step),
      .time_hold_egress (time_hold_egress)
  );

  // WINDOWS
  cqf_win u_win (
      .clk             (clk_radio),
      .rst_n           (rst_radio_sync_n),
      .rx_msg_valid    (rx_msg_valid),
      .rx_msg_ready    (rx_msg_ready),
      .rx_msg_data     (rx_msg_data),
      .rx_msg_keep     (rx_msg_keep),
      .rx_msg_first    (rx_msg_first),
      .rx_msg_last     (rx_msg_last),
      .rx_msg_ok       (rx_msg_ok),
      .rx_msg_hdr      (rx_msg_hdr),
      .cfg_wset_active (cfg_wset_active),
      .cfg_wset_prev   (cfg_wset_prev),
      .cfg_wset_switch (cfg_wset_switch),
      .time_frame_start(time_frame_start),
      .time_frame_id   (time_frame_id),
      .time_frame_cnt  (time_frame_cnt),
      .cfg_epoch_stb   (cfg_epoch_stb),
      .time_next       (time_next[31:0]),
      .time_valid      (time_valid),
      .win_cp_valid    (win_cp_valid),
      .win_cp_ready    (win_cp_ready),
      .win_cp_data     (win_cp_data),
      .win_cp_keep     (win_cp_keep),
      .win_cp_first    (win_cp_first),
      .win_cp_last     (win_cp_last),
      .win_cp_ok       (win_cp_ok),
      .win_cp_hdr      (win_cp_hdr),
      .win_up_valid    (win_up_valid),
      .win_up_ready    (win_up_ready),
      .win_up_data     (win_up_data),
      .win_up_keep     (win_up_keep),
      .win_up_first    (win_up_first),
      .win_up_last     (win_up_last),
      .win_up_ok       (win_up_ok),
      .win_up_hdr      (win_up_hdr),
      .win_dl_valid    (win_dl_valid),
      .win_dl_ready    (win_dl_ready),
      .win_dl_data     (win_dl_data),
      .win_dl_keep     (win_dl_keep),
      .win_dl_first    (win_dl_first),
      .win_dl_last     (win_dl_last),
      .win_dl_ok       (win_dl_ok),
      .win_dl_hdr      (win_dl_hdr)
  );

  // C-PLANE
  cqf_cpl u_cpl (
      .clk                (clk_radio),
      .rst_n              (rst_radio_sync_n),
      .win_cp_valid       (win_cp_valid),
      .win_cp_ready       (win_cp_ready),
      .win_cp_data        (win_cp_data),
      .win_cp_keep        (win_cp_keep),
      .win_cp_first       (win_cp_first),
      .win_cp_last        (win_cp_last),
      .win_cp_ok          (win_cp_ok),
      .win_cp_hdr         (win_cp_hdr),
      .cfg_stream_dl_en   (cfg_stream_dl_en),
      .cfg_stream_dl_nprb (cfg_stream_dl_nprb),
      .cfg_eaxc_dl        (cfg_eaxc_dl),
      .cfg_eaxc_ul        (cfg_eaxc_ul),
      .cfg_latency_dl     (cfg_latency_dl),
      .time_next          (time_next),
      .cfg_stream_ul_en   (cfg_stream_ul_en),
      .cfg_stream_ul_nprb (cfg_stream_ul_nprb),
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
      .cpl_ul_valid       (cpl_ul_valid),
      .cpl_ul_ready       (cpl_ul_ready),
      .cpl_ul_end         (cpl_ul_end),
      .cpl_ul_commit      (cpl_ul_commit),
      .cpl_ul_stream      (cpl_ul_stream),
      .cpl_ul_aslot       (cpl_ul_aslot),
      .cpl_ul_frame       (cpl_ul_frame),
      .cpl_ul_subframe    (cpl_ul_subframe),
      .cpl_ul_slot        (cpl_ul_slot),
      .cpl_ul_sec         (cpl_ul_sec),
      .cpl_ev_valid       (cpl_ev_valid),
      .cpl_ev_ready       (cpl_ev_ready),
      .cpl_ev_id          (cpl_ev_id),
      .cpl_ev_inc         (cpl_ev_inc)
  );

  // DOWNLINK U-PLANE
  cqf_upl u_upl (
      .clk                (clk_radio),
      .rst_n              (rst_radio_sync_n),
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
      .cpl_resolved_ticket(cpl_resolved_ticket),
      .upl_looked_up      (upl_looked_up),
      .upl_wr_open_valid  (upl_wr_open_valid),
      .upl_wr_open_ready  (upl_wr_open_ready),
      .upl_wr_open_ctx    (upl_wr_open_ctx),
      .upl_wr_open_tag    (upl_wr_open_tag),
      .upl_wr_open_desc   (upl_wr_open_desc),
      .upl_wr_open_bytes  (upl_wr_open_bytes),
      .upl_wr_open_sof    (upl_wr_open_sof),
      .upl_wr_open_release(upl_wr_open_release),
      .upl_wr_rsp_valid   (upl_wr_rsp_valid),
      .upl_wr_rsp_code    (upl_wr_rsp_code),
      .upl_wr_data_valid  (upl_wr_data_valid),
      .upl_wr_data_ready  (upl_wr_data_ready),
      .upl_wr_data        (upl_wr_data),
      .upl_wr_data_last   (upl_wr_data_last),
      .upl_wr_end_valid   (upl_wr_end_valid),
      .upl_wr_end_ready   (upl_wr_end_ready),
      .upl_wr_end_commit  (upl_wr_end_commit),
      .upl_ev_valid       (upl_ev_valid),
      .upl_ev_ready       (upl_ev_ready),
      .upl_ev_id          (upl_ev_id),
      .upl_ev_inc         (upl_ev_inc),
      .upl_flush_busy     (upl_flush_busy)
  );

  // DOWNLINK BUFFER
  cqf_buf #(
      .BLOCKS(CQF_DL_BLOCKS)
  ) u_dl_buf (
      .clk             (clk_radio),
      .rst_n           (rst_radio_sync_n),
      .wr_open_valid   (upl_wr_open_valid),
      .wr_open_ready   (upl_wr_open_ready),
      .wr_open_ctx     (upl_wr_open_ctx),
      .wr_open_tag     (upl_wr_open_tag),
      .wr_open_desc    (upl_wr_open_desc),
      .wr_open_bytes   (upl_wr_open_bytes),
      .wr_open_sof     (upl_wr_open_sof),
      .wr_open_release (upl_wr_open_release),
      .time_next_lo    (time_next[31:0]),
      .wr_rsp_valid    (upl_wr_rsp_valid),
      .wr_rsp_code     (upl_wr_rsp_code),
      .wr_data_valid   (upl_wr_data_valid),
      .wr_data_ready   (upl_wr_data_ready),
      .wr_data         (upl_wr_data),
      .wr_data_last    (upl_wr_data_last),
      .wr_end_valid    (upl_wr_end_valid),
      .wr_end_ready    (upl_wr_end_ready),
      .wr_end_commit   (upl_wr_end_commit),
      .wr_end_due      (32'd0),
      .rd_seal_valid   (rd_seal_valid),
      .rd_seal_ready   (rd_seal_ready),
      .rd_seal_ctx     (rd_seal_ctx),
      .rd_seal_tag     (rd_seal_tag),
      .rd_seal_release (rd_seal_release),
      .rd_seal_again   (rd_seal_again),
      .rd_desc_valid   (rd_desc_valid),
      .rd_desc_ready   (rd_desc_ready),
      .rd_desc_data    (rd_desc_data),
      .rd_desc_last    (rd_desc_last),
      .rd_desc_empty   (rd_desc_empty),
      .rd_desc_credit  (rd_desc_credit),
      .rd_blk_req_valid(rd_blk_req_valid),
      .rd_blk_req_ready(rd_blk_req_ready),
      .rd_blk_req_addr (rd_blk_req_addr),
      .rd_blk_valid    (rd_blk_valid),
      .rd_blk_ready    (rd_blk_ready),
      .rd_blk_data     (rd_blk_data),
      .rd_blk_next     (rd_blk_next),
      .rd_free_valid   (rd_free_valid),
      .rd_free_ready   (rd_free_ready),
      .rd_free_ctx     (rd_free_ctx),
      .rd_void_valid   (rd_void_valid),
      .rd_void_ready   (rd_void_ready),
      .rd_void_slot    (rd_void_slot),
      .rd_void_stream  (rd_void_stream),
      .buf_used_blocks (buf_used_blocks),
      .buf_peak_blocks (buf_peak_blocks),
      .buf_irq_exhaust (buf_irq_exhaust),
      .flush_stream_en (cfg_stream_dl_en),
      .flush_rel_busy  (rel_stream_busy),
      .buf_flush_busy  (buf_flush_busy)
  );

  // RELEASE
  cqf_rel u_rel (
      .clk               (clk_radio),
      .rst_n             (rst_radio_sync_n),
      .cfg_stream_dl_en  (cfg_stream_dl_en),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .cfg_latency_dl    (cfg_latency_dl),
      .time_next         (time_next),
      .time_valid        (time_valid),
      .time_sym_stb      (time_sym_stb),
      .time_sym_abs      (time_sym_abs),
      .time_sym_aslot    (time_sym_aslot),
      .time_sym_air      (time_sym_air),
      .time_sym_pos      (time_sym_pos),
      .time_sym_subframe (time_sym_subframe),
      .time_sym_slot     (time_sym_slot),
      .time_sym_symbol   (time_sym_symbol),
      .time_sym_frame    (time_sym_frame),
      .time_step_stb     (time_step_stb),
      .time_step_size    (time_step_size),
      .rd_seal_valid     (rd_seal_valid),
      .rd_seal_ready     (rd_seal_ready),
      .rd_seal_ctx       (rd_seal_ctx),
      .rd_seal_tag       (rd_seal_tag),
      .rd_seal_release   (rd_seal_release),
      .rd_seal_again     (rd_seal_again),
      .rd_desc_valid     (rd_desc_valid),
      .rd_desc_ready     (rd_desc_ready),
      .rd_desc_data      (rd_desc_data),
      .rd_desc_last      (rd_desc_last),
      .rd_desc_empty     (rd_desc_empty),
      .rd_desc_credit    (rd_desc_credit),
      .rd_blk_req_valid  (rd_blk_req_valid),
      .rd_blk_req_ready  (rd_blk_req_ready),
      .rd_blk_req_addr   (rd_blk_req_addr),
      .rd_blk_valid      (rd_blk_valid),
      .rd_blk_ready      (rd_blk_ready),
      .rd_blk_data       (rd_blk_data),
      .rd_blk_next       (rd_blk_next),
      .rd_free_valid     (rd_free_valid),
      .rd_free_ready     (rd_free_ready),
      .rd_free_ctx       (rd_free_ctx),
      .rd_void_valid     (rd_void_valid),
      .rd_void_ready     (rd_void_ready),
      .rd_void_slot      (rd_void_slot),
      .rd_void_stream    (rd_void_stream),
      .rel_retire_valid  (rel_retire_valid),
      .rel_retire_stream (rel_retire_stream),
      .rel_retire_slot   (rel_retire_slot),
      .bf_tvalid         (bf_tvalid),
      .bf_tready         (bf_tready),
      .bf_tdata          (bf_tdata),
      .bf_first          (bf_first),
      .bf_tlast          (bf_tlast),
      .bf_stream         (bf_stream),
      .bf_mu             (bf_mu),
      .bf_frame          (bf_frame),
      .bf_subframe       (bf_subframe),
      .bf_slot           (bf_slot),
      .bf_symbol         (bf_symbol),
      .bf_prb            (bf_prb),
      .bf_beam           (bf_beam),
      .rel_ev_valid      (rel_ev_valid),
      .rel_ev_ready      (rel_ev_ready),
      .rel_ev_id         (rel_ev_id),
      .rel_ev_inc        (rel_ev_inc),
      .rel_irq_missed    (rel_irq_missed),
      .rel_stream_busy   (rel_stream_busy)
  );

  // UPLINK C-PLANE
  cqf_ulc u_ulc (
      .clk                  (clk_radio),
      .rst_n                (rst_radio_sync_n),
      .cpl_ul_valid         (cpl_ul_valid),
      .cpl_ul_ready         (cpl_ul_ready),
      .cpl_ul_end           (cpl_ul_end),
      .cpl_ul_commit        (cpl_ul_commit),
      .cpl_ul_stream        (cpl_ul_stream),
      .cpl_ul_aslot         (cpl_ul_aslot),
      .cpl_ul_frame         (cpl_ul_frame),
      .cpl_ul_subframe      (cpl_ul_subframe),
      .cpl_ul_slot          (cpl_ul_slot),
      .cpl_ul_sec           (cpl_ul_sec),
      .time_valid           (time_valid),
      .time_sym_aslot       (time_sym_aslot),
      .cfg_stream_ul_en     (cfg_stream_ul_en),
      .cfg_epoch_stb        (cfg_epoch_stb),
      .cap_lk_valid         (cap_lk_valid),
      .cap_lk_ready         (cap_lk_ready),
      .cap_lk_stream        (cap_lk_stream),
      .cap_lk_aslot         (cap_lk_aslot),
      .cap_lk_symbol        (cap_lk_symbol),
      .ulc_lk_rsp_valid     (ulc_lk_rsp_valid),
      .ulc_lk_rsp_mask      (ulc_lk_rsp_mask),
      .ulc_lk_rsp_sec       (ulc_lk_rsp_sec),
      .ulc_lk_rsp_filter    (ulc_lk_rsp_filter),
      .ulc_lk_rsp_offset    (ulc_lk_rsp_offset),
      .ulcmd_tvalid         (ulcmd_tvalid),
      .ulcmd_tready         (ulcmd_tready),
      .ulcmd_stream         (ulcmd_stream),
      .ulcmd_section_type   (ulcmd_section_type),
      .ulcmd_frame          (ulcmd_frame),
      .ulcmd_subframe       (ulcmd_subframe),
      .ulcmd_slot           (ulcmd_slot),
      .ulcmd_start_symbol   (ulcmd_start_symbol),
      .ulcmd_num_symbol     (ulcmd_num_symbol),
      .ulcmd_section_id     (ulcmd_section_id),
      .ulcmd_start_prb      (ulcmd_start_prb),
      .ulcmd_num_prb        (ulcmd_num_prb),
      .ulcmd_remask         (ulcmd_remask),
      .ulcmd_beam           (ulcmd_beam),
      .ulcmd_freq_offset    (ulcmd_freq_offset),
      .ulcmd_frame_structure(ulcmd_frame_structure),
      .ulcmd_time_offset    (ulcmd_time_offset),
      .ulcmd_cp_length      (ulcmd_cp_length),
      .ulc_irq_cmd_drop     (ulc_irq_cmd_drop),
      .ulc_ev_valid         (ulc_ev_valid),
      .ulc_ev_ready         (ulc_ev_ready),
      .ulc_ev_id            (ulc_ev_id),
      .ulc_ev_inc           (ulc_ev_inc)
  );

  // UPLINK CAPTURE
  cqf_ulp_cap u_cap (
      .clk              (clk_radio),
      .rst_n            (rst_radio_sync_n),
      .fft_tvalid       (fft_tvalid),
      .fft_tready       (fft_tready),
      .fft_tdata        (fft_tdata),
      .fft_tlast        (fft_tlast),
      .fft_stream       (fft_stream),
      .fft_frame        (fft_frame),
      .fft_subframe     (fft_subframe),
      .fft_slot         (fft_slot),
      .fft_symbol       (fft_symbol),
      .fft_prb          (fft_prb),
      .prach_tvalid     (prach_tvalid),
      .prach_tready     (prach_tready),
      .prach_tdata      (prach_tdata),
      .prach_tlast      (prach_tlast),
      .prach_stream     (prach_stream),
      .prach_frame      (prach_frame),
      .prach_subframe   (prach_subframe),
      .prach_slot       (prach_slot),
      .prach_symbol     (prach_symbol),
      .prach_prb        (prach_prb),
      .time_next        (time_next),
      .time_valid       (time_valid),
      .time_frame_start (time_frame_start),
      .time_frame_id    (time_frame_id),
      .time_frame_cnt   (time_frame_cnt),
      .cfg_stream_ul_en (cfg_stream_ul_en),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb),
      .cfg_wset_active  (cfg_wset_active),
      .cap_lk_valid     (cap_lk_valid),
      .cap_lk_ready     (cap_lk_ready),
      .cap_lk_stream    (cap_lk_stream),
      .cap_lk_aslot     (cap_lk_aslot),
      .cap_lk_symbol    (cap_lk_symbol),
      .ulc_lk_rsp_valid (ulc_lk_rsp_valid),
      .ulc_lk_rsp_mask  (ulc_lk_rsp_mask),
      .ulc_lk_rsp_sec   (ulc_lk_rsp_sec),
      .ulc_lk_rsp_filter(ulc_lk_rsp_filter),
      .ulc_lk_rsp_offset(ulc_lk_rsp_offset),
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

  // CAPTURE BUFFER
  cqf_buf #(
      .BLOCKS    (CQF_UL_BLOCKS),
      .END_CREDIT(1)
  ) u_ul_buf (
      .clk             (clk_radio),
      .rst_n           (rst_radio_sync_n),
      .wr_open_valid   (cap_wr_open_valid),
      .wr_open_ready   (cap_wr_open_ready),
      .wr_open_ctx     (cap_wr_open_ctx),
      .wr_open_tag     (cap_wr_open_tag),
      .wr_open_desc    (cap_wr_open_desc),
      .wr_open_bytes   (cap_wr_open_bytes),
      .wr_open_sof     (cap_wr_open_sof),
      .wr_open_release (32'd0),
      .time_next_lo    (time_next[31:0]),
      .wr_rsp_valid    (cap_wr_rsp_valid),
      .wr_rsp_code     (cap_wr_rsp_code),
      .wr_data_valid   (cap_wr_data_valid),
      .wr_data_ready   (cap_wr_data_ready),
      .wr_data         (cap_wr_data),
      .wr_data_last    (cap_wr_data_last),
      .wr_end_valid    (cap_wr_end_valid),
      .wr_end_ready    (cap_wr_end_ready),
      .wr_end_commit   (cap_wr_end_commit),
      .wr_end_due      (cap_wr_end_due),
      .rd_seal_valid   (ulrd_seal_valid),
      .rd_seal_ready   (ulrd_seal_ready),
      .rd_seal_ctx     (ulrd_seal_ctx),
      .rd_seal_tag     (ulrd_seal_tag),
      .rd_seal_release (32'd0),
      .rd_seal_again   (1'b0),
      .rd_desc_valid   (ulrd_desc_valid),
      .rd_desc_ready   (ulrd_desc_ready),
      .rd_desc_data    (ulrd_desc_data),
      .rd_desc_last    (ulrd_desc_last),
      .rd_desc_empty   (ulrd_desc_empty),
      .rd_desc_credit  (ulrd_desc_credit),
      .rd_blk_req_valid(ulrd_blk_req_valid),
      .rd_blk_req_ready(ulrd_blk_req_ready),
      .rd_blk_req_addr (ulrd_blk_req_addr),
      .rd_blk_valid    (ulrd_blk_valid),
      .rd_blk_ready    (ulrd_blk_ready),
      .rd_blk_data     (ulrd_blk_data),
      .rd_blk_next     (ulrd_blk_next),
      .rd_free_valid   (ulrd_free_valid),
      .rd_free_ready   (ulrd_free_ready),
      .rd_free_ctx     (ulrd_free_ctx),
      .rd_void_valid   (1'b0),
      .rd_void_ready   (ulrd_void_ready),
      .rd_void_slot    (11'd0),
      .rd_void_stream  (6'd0),
      .buf_used_blocks (ulbuf_used_blocks),
      .buf_peak_blocks (ulbuf_peak_blocks),
      .buf_irq_exhaust (ulbuf_irq_exhaust),
      .flush_stream_en ({CQF_NUM_STREAM{1'b1}}),
      .flush_rel_busy  ({CQF_NUM_STREAM{1'b0}}),
      .buf_flush_busy  (ulbuf_flush_busy)
  );

  // UPLINK PACKET BUILD
  cqf_ulp_bld u_bld (
      .clk               (clk_radio),
      .rst_n             (rst_radio_sync_n),
      .tx_pkt_valid      (tx_pkt_valid),
      .tx_pkt_ready      (tx_pkt_ready),
      .tx_pkt_stream     (tx_pkt_stream),
      .tx_pkt_first      (tx_pkt_first),
      .tx_pkt_job        (tx_pkt_job),
      .bld_eg_valid      (bld_eg_valid),
      .bld_eg_ready      (bld_eg_ready),
      .bld_eg_data       (bld_eg_data),
      .bld_eg_keep       (bld_eg_keep),
      .bld_eg_last       (bld_eg_last),
      .bld_eg_job_last   (bld_eg_job_last),
      .rd_seal_valid     (ulrd_seal_valid),
      .rd_seal_ready     (ulrd_seal_ready),
      .rd_seal_ctx       (ulrd_seal_ctx),
      .rd_seal_tag       (ulrd_seal_tag),
      .rd_desc_valid     (ulrd_desc_valid),
      .rd_desc_ready     (ulrd_desc_ready),
      .rd_desc_data      (ulrd_desc_data),
      .rd_desc_last      (ulrd_desc_last),
      .rd_desc_empty     (ulrd_desc_empty),
      .rd_blk_req_valid  (ulrd_blk_req_valid),
      .rd_blk_req_ready  (ulrd_blk_req_ready),
      .rd_blk_req_addr   (ulrd_blk_req_addr),
      .rd_blk_valid      (ulrd_blk_valid),
      .rd_blk_ready      (ulrd_blk_ready),
      .rd_blk_data       (ulrd_blk_data),
      .rd_blk_next       (ulrd_blk_next),
      .rd_free_valid     (ulrd_free_valid),
      .rd_free_ready     (ulrd_free_ready),
      .rd_free_ctx       (ulrd_free_ctx),
      .cfg_mac_sa        (cfg_mac_sa),
      .cfg_ul_da         (cfg_ul_da),
      .cfg_ul_vlan_en    (cfg_ul_vlan_en),
      .cfg_ul_vlan_tci   (cfg_ul_vlan_tci),
      .cfg_ethertype     (cfg_ethertype),
      .cfg_ul_mtu        (cfg_ul_mtu),
      .cfg_eaxc_ul       (cfg_eaxc_ul),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb)
  );

  // EGRESS
  cqf_tx u_tx (
      .clk_mac        (clk_mac),
      .rst_mac_n      (rst_mac_sync_n),
      .clk_radio      (clk_radio),
      .rst_radio_n    (rst_radio_sync_n),
      .rst_mac_raw_n  (rst_mac_n),
      .rst_radio_raw_n(rst_radio_n),
      .cap_job_valid  (cap_job_valid),
      .cap_job_ready  (cap_job_ready),
      .cap_job_stream (cap_job_stream),
      .cap_job_data   (cap_job_data),
      .tx_pkt_valid   (tx_pkt_valid),
      .tx_pkt_ready   (tx_pkt_ready),
      .tx_pkt_stream  (tx_pkt_stream),
      .tx_pkt_first   (tx_pkt_first),
      .tx_pkt_job     (tx_pkt_job),
      .bld_eg_valid   (bld_eg_valid),
      .bld_eg_ready   (bld_eg_ready),
      .bld_eg_data    (bld_eg_data),
      .bld_eg_keep    (bld_eg_keep),
      .bld_eg_last    (bld_eg_last),
      .bld_eg_job_last(bld_eg_job_last),
      .owd_eg_valid   (owd_eg_valid),
      .owd_eg_ready   (owd_eg_ready),
      .owd_eg_data    (owd_eg_data),
      .owd_eg_keep    (owd_eg_keep),
      .owd_eg_last    (owd_eg_last),
      .owd_eg_launch  (owd_eg_launch),
      .owd_eg_at      (owd_eg_at),
      .tx_owd_ts_valid(tx_owd_ts_valid),
      .tx_owd_ts_lost (tx_owd_ts_lost),
      .tx_owd_ts      (tx_owd_ts),
      .mac_tx_tvalid  (mac_tx_tvalid),
      .mac_tx_tready  (mac_tx_tready),
      .mac_tx_tdata   (mac_tx_tdata),
      .mac_tx_tkeep   (mac_tx_tkeep),
      .mac_tx_tlast   (mac_tx_tlast),
      .mac_tx_tuser   (mac_tx_tuser),
      .mac_tx_tag     (mac_tx_tag),
      .mac_txts_valid (mac_txts_valid),
      .mac_txts_tag   (mac_txts_tag),
      .mac_txts_ts    (mac_txts_ts),
      .time_next      (time_next),
      .time_step_stb  (time_step_stb),
      .time_hold      (time_hold_egress),
      .tx_ev_valid    (tx_ev_valid),
      .tx_ev_ready    (tx_ev_ready),
      .tx_ev_id       (tx_ev_id),
      .tx_ev_inc      (tx_ev_inc),
      .owd_hold_valid (owd_hold_valid),
      .owd_hold_at    (owd_hold_at),
      .tx_owd_ts_launch(tx_owd_ts_launch)
  );

  // DELAY MESSAGES
  cqf_owd u_owd (
      .clk               (clk_radio),
      .rst_n             (rst_radio_sync_n),
      .time_next         (time_next),
      .time_step_stb     (time_step_stb),
      .win_dl_valid      (win_dl_valid),
      .win_dl_ready      (win_dl_ready),
      .win_dl_data       (win_dl_data),
      .win_dl_keep       (win_dl_keep),
      .win_dl_first      (win_dl_first),
      .win_dl_last       (win_dl_last),
      .win_dl_ok         (win_dl_ok),
      .win_dl_hdr        (win_dl_hdr),
      .cfg_mac_sa        (cfg_mac_sa),
      .cfg_ul_da         (cfg_ul_da),
      .cfg_ul_vlan_en    (cfg_ul_vlan_en),
      .cfg_ul_vlan_tci   (cfg_ul_vlan_tci),
      .cfg_ethertype     (cfg_ethertype),
      .cfg_dm_rx_delay   (cfg_dm_rx_delay),
      .cfg_dm_resp_comp  (cfg_dm_resp_comp),
      .cfg_dm_req_comp   (cfg_dm_req_comp),
      .csr_dm_start_valid(csr_dm_start_valid),
      .csr_dm_start      (csr_dm_start),
      .owd_dm_start_room (owd_dm_start_room),
      .csr_dm_req_valid  (csr_dm_req_valid),
      .csr_dm_req_clear  (csr_dm_req_clear),
      .csr_dm_req_index  (csr_dm_req_index),
      .owd_dm_rsp_valid  (owd_dm_rsp_valid),
      .owd_dm_rsp_data   (owd_dm_rsp_data),
      .owd_eg_valid      (owd_eg_valid),
      .owd_eg_ready      (owd_eg_ready),
      .owd_eg_data       (owd_eg_data),
      .owd_eg_keep       (owd_eg_keep),
      .owd_eg_last       (owd_eg_last),
      .owd_eg_launch     (owd_eg_launch),
      .owd_eg_at         (owd_eg_at),
      .tx_owd_ts_valid   (tx_owd_ts_valid),
      .tx_owd_ts_lost    (tx_owd_ts_lost),
      .tx_owd_ts         (tx_owd_ts),
      .owd_ev_valid      (owd_ev_valid),
      .owd_ev_ready      (owd_ev_ready),
      .owd_ev_id         (owd_ev_id),
      .owd_ev_inc        (owd_ev_inc),
      .owd_hold_valid    (owd_hold_valid),
      .owd_hold_at       (owd_hold_at),
      .tx_owd_ts_launch  (tx_owd_ts_launch)
  );

  // REGISTERS
  cqf_csr u_csr (
      .clk               (clk_radio),
      .rst_n             (rst_radio_sync_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .cfg_promisc       (cfg_promisc),
      .cfg_bcast         (cfg_bcast),
      .cfg_mac_da        (cfg_mac_da),
      .cfg_ethertype     (cfg_ethertype),
      .cfg_vlan_untagged (cfg_vlan_untagged),
      .cfg_vlan_tagged   (cfg_vlan_tagged),
      .cfg_vlan_vid_en   (cfg_vlan_vid_en),
      .cfg_vlan_vid      (cfg_vlan_vid),
      .cfg_eaxc_fields   (cfg_eaxc_fields),
      .cfg_eaxc_dl       (cfg_eaxc_dl),
      .cfg_eaxc_ul       (cfg_eaxc_ul),
      .cfg_stream_dl_en  (cfg_stream_dl_en),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .cfg_latency_dl    (cfg_latency_dl),
      .cfg_epoch         (cfg_epoch),
      .cfg_epoch_stb     (cfg_epoch_stb),
      .cfg_wset_active   (cfg_wset_active),
      .cfg_wset_prev     (cfg_wset_prev),
      .cfg_wset_switch   (cfg_wset_switch),
      .cfg_stream_ul_en  (cfg_stream_ul_en),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb),
      .cfg_mac_sa        (cfg_mac_sa),
      .cfg_ul_da         (cfg_ul_da),
      .cfg_ul_vlan_en    (cfg_ul_vlan_en),
      .cfg_ul_vlan_tci   (cfg_ul_vlan_tci),
      .cfg_ul_mtu        (cfg_ul_mtu),
      .cfg_dm_rx_delay   (cfg_dm_rx_delay),
      .cfg_dm_resp_comp  (cfg_dm_resp_comp),
      .cfg_dm_req_comp   (cfg_dm_req_comp),
      .csr_dm_start_valid(csr_dm_start_valid),
      .csr_dm_start      (csr_dm_start),
      .owd_dm_start_room (owd_dm_start_room),
      .csr_dm_req_valid  (csr_dm_req_valid),
      .csr_dm_req_clear  (csr_dm_req_clear),
      .csr_dm_req_index  (csr_dm_req_index),
      .owd_dm_rsp_valid  (owd_dm_rsp_valid),
      .owd_dm_rsp_data   (owd_dm_rsp_data),
      .time_next         (time_next),
      .time_valid        (time_valid),
      .time_frame_stb    (time_frame_stb),
      .time_frame_start  (time_frame_start),
      .time_step_stb     (time_step_stb),
      .time_step_size    (time_step_size),
      .buf_used_blocks   (buf_used_blocks),
      .buf_peak_blocks   (buf_peak_blocks),
      .ulbuf_used_blocks (ulbuf_used_blocks),
      .ulbuf_peak_blocks (ulbuf_peak_blocks),
      .rx_ev_valid       (rx_ev_valid),
      .rx_ev_ready       (rx_ev_ready),
      .rx_ev_id          (rx_ev_id),
      .rx_ev_inc         (rx_ev_inc),
      .time_ev_valid     (time_ev_valid),
      .time_ev_ready     (time_ev_ready),
      .time_ev_id        (time_ev_id),
      .time_ev_inc       (time_ev_inc),
      .cpl_ev_valid      (cpl_ev_valid),
      .cpl_ev_ready      (cpl_ev_ready),
      .cpl_ev_id         (cpl_ev_id),
      .cpl_ev_inc        (cpl_ev_inc),
      .upl_ev_valid      (upl_ev_valid),
      .upl_ev_ready      (upl_ev_ready),
      .upl_ev_id         (upl_ev_id),
      .upl_ev_inc        (upl_ev_inc),
      .rel_ev_valid      (rel_ev_valid),
      .rel_ev_ready      (rel_ev_ready),
      .rel_ev_id         (rel_ev_id),
      .rel_ev_inc        (rel_ev_inc),
      .owd_ev_valid      (owd_ev_valid),
      .owd_ev_ready      (owd_ev_ready),
      .owd_ev_id         (owd_ev_id),
      .owd_ev_inc        (owd_ev_inc),
      .ulc_ev_valid      (ulc_ev_valid),
      .ulc_ev_ready      (ulc_ev_ready),
      .ulc_ev_id         (ulc_ev_id),
      .ulc_ev_inc        (ulc_ev_inc),
      .cap_ev_valid      (cap_ev_valid),
      .cap_ev_ready      (cap_ev_ready),
      .cap_ev_id         (cap_ev_id),
      .cap_ev_inc        (cap_ev_inc),
      .tx_ev_valid       (tx_ev_valid),
      .tx_ev_ready       (tx_ev_ready),
      .tx_ev_id          (tx_ev_id),
      .tx_ev_inc         (tx_ev_inc),
      .time_irq_step     (time_irq_step),
      .buf_irq_exhaust   (buf_irq_exhaust),
      .rx_irq_overflow   (rx_irq_overflow),
      .rel_irq_missed    (rel_irq_missed),
      .rx_irq_abort      (rx_irq_abort),
      .ulc_irq_cmd_drop  (ulc_irq_cmd_drop),
      .irq               (irq),
      .buf_flush_busy    (buf_flush_busy),
      .upl_flush_busy    (upl_flush_busy)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The capture buffer has no interrupt cause of its own.
  wire unused_irq = &{1'b0, ulbuf_irq_exhaust, ulbuf_flush_busy};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
