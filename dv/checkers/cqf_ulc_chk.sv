module cqf_ulc_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          cpl_ul_valid,
    input logic          cpl_ul_ready,
    input logic          cpl_ul_end,
    input logic          cpl_ul_commit,
    input logic [   5:0] cpl_ul_stream,
    input logic [  15:0] cpl_ul_aslot,
    input logic [   7:0] cpl_ul_frame,
    input logic [   3:0] cpl_ul_subframe,
    input logic [   3:0] cpl_ul_slot,
    input logic [ 165:0] cpl_ul_sec,
    input logic          epoch_stb,
    input logic          cap_lk_valid,
    input logic          cap_lk_ready,
    input logic [   5:0] cap_lk_stream,
    input logic [  15:0] cap_lk_aslot,
    input logic [   3:0] cap_lk_symbol,
    input logic          ulc_lk_rsp_valid,
    input logic [  31:0] ulc_lk_rsp_mask,
    input logic [1599:0] ulc_lk_rsp_sec,
    input logic          ulcmd_tvalid,
    input logic          ulcmd_tready,
    input logic [ 158:0] ulcmd_fields,
    input logic [   7:0] ulcmd_section_type,
    input logic [   3:0] ulcmd_start_symbol,
    input logic [   3:0] ulcmd_num_symbol,
    input logic [   8:0] ulcmd_start_prb,
    input logic [   8:0] ulcmd_num_prb,
    input logic          ulc_ev_valid,
    input logic          ulc_ev_ready,
    input logic [  10:0] ulc_ev_id,
    input logic [   7:0] ulc_ev_inc,
    input logic [   2:0] state,
    input logic          ram_en,
    input logic          ram_we,
    input logic [  31:0] work_valid,
    input logic [  31:0] work_pend,
    input logic [1855:0] work_entry,       // 32 entries of 58 bits, ULC_EN_* without valid
    input logic [ 287:0] work_plast,
    input logic [ 127:0] work_slast,
    input logic [   7:0] cnt_store,
    input logic          r_valid,
    input logic          x_valid,
    input logic [   4:0] msg_ext,
    input logic [   7:0] msg_row,
    input logic          msg_stale,
    input logic [ 255:0] row_valid,
    input logic          rows_off
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_ulc.vh"

  localparam int N = 32;
  localparam int FW = ULC_EN_W - 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT HANDSHAKES
  a_hold_item :
  assume property (cpl_ul_valid && !cpl_ul_ready |=> cpl_ul_valid && $stable(
      {cpl_ul_end, cpl_ul_commit, cpl_ul_stream, cpl_ul_aslot, cpl_ul_frame, cpl_ul_subframe,
       cpl_ul_slot, cpl_ul_sec}
  ));
  a_hold_lookup :
  assume property (cap_lk_valid && !cap_lk_ready |=> cap_lk_valid && $stable(
      {cap_lk_stream, cap_lk_aslot, cap_lk_symbol}
  ));

  // An insert holds the RAM port for one cycle at a time, so a lookup waits at most one.
  a_lookup_progress :
  assert property (cap_lk_valid && !cap_lk_ready && $past(rst_n) |=> cap_lk_ready);

  // ONE RESPONSE PER REQUEST, IN ORDER, AT A FIXED LATENCY
  a_rsp_latency :
  assert property (cap_lk_valid && cap_lk_ready |-> ##(ULC_LK_LAT) !rst_n || ulc_lk_rsp_valid);
  a_rsp_only_on_request :
  assert property (ulc_lk_rsp_valid |-> $past(cap_lk_valid && cap_lk_ready, ULC_LK_LAT));

  // A matching entry has a PRB count; others are zero.
  for (genvar e = 0; e < N; e++) begin : g_rsp
    a_rsp_entry :
    assert property (ulc_lk_rsp_valid |-> (ulc_lk_rsp_mask[e] ?
        ulc_lk_rsp_sec[CQF_US_W*e+CQF_US_NUM_LO+:9] != 9'd0 : ulc_lk_rsp_sec[CQF_US_W*e+:CQF_US_W] == '0));
  end

  // COMMANDS
  a_cmd_hold :
  assert property (ulcmd_tvalid && !ulcmd_tready |=> ulcmd_tvalid && $stable(ulcmd_fields));
  a_cmd_type :
  assert property (ulcmd_tvalid |-> ulcmd_section_type == 8'd1 || ulcmd_section_type == 8'd3);
  a_cmd_symbols :
  assert property (ulcmd_tvalid |-> ulcmd_num_symbol != 4'd0 &&
      {1'b0, ulcmd_start_symbol} + {1'b0, ulcmd_num_symbol} <= 5'd14);
  a_cmd_prbs :
  assert property (ulcmd_tvalid |-> ulcmd_num_prb != 9'd0 &&
      {1'b0, ulcmd_start_prb} + {1'b0, ulcmd_num_prb} <= 10'd273);

  // The table moves one pending section per cycle and never waits for the port.
  a_cmd_move_bounded :
  assert property ($rose(state == ULC_TS_CMD) |-> ##[1:33] state != ULC_TS_CMD);

  // PRACH EXTENSION
  // The extension of a message only grows, and is settled before the row write.
  a_ext_grows :
  assert property (state == ULC_TS_RUN && $past(state == ULC_TS_RUN) |-> msg_ext >= $past(msg_ext));
  a_ext_settled :
  assert property (state == ULC_TS_WRITE |-> !x_valid && !r_valid);

  // EVENTS
  a_ev_hold :
  assert property (ulc_ev_valid && !ulc_ev_ready |=> ulc_ev_valid && $stable({ulc_ev_id, ulc_ev_inc}));
  a_ev_nonzero :
  assert property (ulc_ev_valid |-> ulc_ev_inc != 8'd0);
  a_ev_global :
  assert property (ulc_ev_valid |-> ulc_ev_id[10:9] == CQF_PLANE_GLOBAL);

  // RAM PORT
  a_write_state :
  assert property (ram_we |-> ram_en && state == ULC_TS_WRITE);

  // ROW INVARIANTS OF THE WORKING COPY
  // A row fills from entry 0 and loses no entry, so its valid entries are
  // contiguous; pending entries are valid and counted.
  wire open_msg = (state == ULC_TS_RUN) || (state == ULC_TS_WRITE) || (state == ULC_TS_CMD);

  a_contiguous :
  assert property (open_msg |-> (work_valid & (work_valid + 32'd1)) == 32'd0);
  a_pend_valid :
  assert property ((work_pend & ~work_valid) == 32'd0);
  a_pend_count :
  assert property (state == ULC_TS_RUN || state == ULC_TS_WRITE |-> $countones(work_pend) == cnt_store);
  a_pend_idle :
  assert property (state == ULC_TS_IDLE || state == ULC_TS_READ || state == ULC_TS_LOAD
      |-> work_pend == 32'd0);

  // No two valid entries share a symbol with the same sectionId or a PRB.
  function automatic logic clash(int a, int b);
    logic [FW-1:0] ea, eb;
    logic [3:0] sa, sb;
    logic [8:0] pa, pb;
    ea = work_entry[FW*a+:FW];
    eb = work_entry[FW*b+:FW];
    sa = ea[ULC_EN_SSYM_LO+:4];
    sb = eb[ULC_EN_SSYM_LO+:4];
    pa = ea[CQF_US_START_LO+:9];
    pb = eb[CQF_US_START_LO+:9];
    return (sa <= work_slast[4*b+:4]) && (sb <= work_slast[4*a+:4])
        && ((ea[CQF_US_SECID_LO+:12] == eb[CQF_US_SECID_LO+:12])
            || ((pa <= work_plast[9*b+:9]) && (pb <= work_plast[9*a+:9])));
  endfunction

  logic row_clash;
  always_comb begin
    row_clash = 1'b0;
    for (int a = 0; a < N; a++) begin
      for (int b = a + 1; b < N; b++) begin
        if (work_valid[a] && work_valid[b] && clash(a, b)) row_clash = 1'b1;
      end
    end
  end

  a_no_clash :
  assert property (open_msg && !r_valid |-> !row_clash);

  // The cached last PRB and symbol follow the entry.
  for (genvar e = 0; e < N; e++) begin : g_cache
    a_cache :
    assert property (open_msg && work_valid[e] |->
        work_plast[9*e+:9] == work_entry[FW*e+CQF_US_START_LO+:9] + work_entry[FW*e+CQF_US_NUM_LO+:9] - 9'd1
        && work_slast[4*e+:4] == work_entry[FW*e+ULC_EN_SSYM_LO+:4] + work_entry[FW*e+ULC_EN_NSYM_LO+:4] - 4'd1);
  end

  // EPOCH WRITE
  // The strobe is high in the cycle after the write's access phase, W + 1,
  // and no row is live in it: a lookup then finds no entry, a message loaded
  // then starts from an empty row and is not stale, and every row flag is
  // clear in the next cycle.
  a_epoch_lookup :
  assert property (epoch_stb && cap_lk_valid && cap_lk_ready |-> ##(ULC_LK_LAT)
      !rst_n || ulc_lk_rsp_mask == '0);
  a_epoch_load :
  assert property (epoch_stb && state == ULC_TS_LOAD |=> work_valid == '0 && !msg_stale);
  a_epoch_rows :
  assert property (epoch_stb |=> row_valid == '0);

  // The rows stay ended for ULC_EPOCH_HOLD cycles from the strobe, and then
  // only a row write can make a row valid.
  a_epoch_hold_start :
  assert property (epoch_stb |-> rows_off [* ULC_EPOCH_HOLD]);
  a_epoch_hold_end :
  assert property (epoch_stb ##1 !epoch_stb [* ULC_EPOCH_HOLD - 1] |=> !rows_off || epoch_stb);
  a_epoch_hold_rows :
  assert property (rows_off |=> row_valid == '0);
  a_epoch_hold_lookup :
  assert property (rows_off && cap_lk_valid && cap_lk_ready |-> ##(ULC_LK_LAT)
      !rst_n || ulc_lk_rsp_mask == '0);

  // A message whose insert met the hold, from its row read to its row
  // write, leaves its row ended.
  logic met_hold_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) met_hold_q <= 1'b0;
    else if (state == ULC_TS_READ) met_hold_q <= rows_off;
    else if (rows_off) met_hold_q <= 1'b1;
  end

  a_epoch_hold_write :
  assert property (ram_we && (met_hold_q || rows_off) |=> !row_valid[$past(msg_row)]);
  a_row_valid_source :
  assert property (!$past(ram_we) && $past(rst_n) |-> (row_valid & ~$past(row_valid)) == '0);

  // RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_closed :
      assert (!cpl_ul_ready && !cap_lk_ready && !ulcmd_tvalid && !ulc_ev_valid && !ulc_lk_rsp_valid);
    end
  end

  // COVERAGE
  c_commit_store :
  cover property (state == ULC_TS_WRITE);
  c_lookup_waits :
  cover property (cap_lk_valid && !cap_lk_ready);
  c_cmd_stall :
  cover property (ulcmd_tvalid && !ulcmd_tready);
  c_drop :
  cover property (cpl_ul_valid && cpl_ul_ready && cpl_ul_end && !cpl_ul_commit);
  c_epoch_lookup :
  cover property (epoch_stb && cap_lk_valid && cap_lk_ready);
  c_epoch_open_message :
  cover property (epoch_stb && state != ULC_TS_IDLE);
  c_epoch_hold_write :
  cover property (ram_we && (met_hold_q || rows_off));

endmodule

bind cqf_ulc cqf_ulc_chk u_ulc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cpl_ul_valid      (cpl_ul_valid),
    .cpl_ul_ready      (cpl_ul_ready),
    .cpl_ul_end        (cpl_ul_end),
    .cpl_ul_commit     (cpl_ul_commit),
    .cpl_ul_stream     (cpl_ul_stream),
    .cpl_ul_aslot      (cpl_ul_aslot),
    .cpl_ul_frame      (cpl_ul_frame),
    .cpl_ul_subframe   (cpl_ul_subframe),
    .cpl_ul_slot       (cpl_ul_slot),
    .cpl_ul_sec        (cpl_ul_sec),
    .epoch_stb         (cfg_epoch_stb),
    .cap_lk_valid      (cap_lk_valid),
    .cap_lk_ready      (cap_lk_ready),
    .cap_lk_stream     (cap_lk_stream),
    .cap_lk_aslot      (cap_lk_aslot),
    .cap_lk_symbol     (cap_lk_symbol),
    .ulc_lk_rsp_valid  (ulc_lk_rsp_valid),
    .ulc_lk_rsp_mask   (ulc_lk_rsp_mask),
    .ulc_lk_rsp_sec    (ulc_lk_rsp_sec),
    .ulcmd_tvalid      (ulcmd_tvalid),
    .ulcmd_tready      (ulcmd_tready),
    .ulcmd_fields      ({
      ulcmd_stream,
      ulcmd_section_type,
      ulcmd_frame,
      ulcmd_subframe,
      ulcmd_slot,
      ulcmd_start_symbol,
      ulcmd_num_symbol,
      ulcmd_section_id,
      ulcmd_start_prb,
      ulcmd_num_prb,
      ulcmd_remask,
      ulcmd_beam,
      ulcmd_freq_offset,
      ulcmd_frame_structure,
      ulcmd_time_offset,
      ulcmd_cp_length
    }),
    .ulcmd_section_type(ulcmd_section_type),
    .ulcmd_start_symbol(ulcmd_start_symbol),
    .ulcmd_num_symbol  (ulcmd_num_symbol),
    .ulcmd_start_prb   (ulcmd_start_prb),
    .ulcmd_num_prb     (ulcmd_num_prb),
    .ulc_ev_valid      (ulc_ev_valid),
    .ulc_ev_ready      (ulc_ev_ready),
    .ulc_ev_id         (ulc_ev_id),
    .ulc_ev_inc        (ulc_ev_inc),
    .state             (state_q),
    .ram_en            (ram_en),
    .ram_we            (ram_we),
    .work_valid        (work_valid_q),
    .work_pend         (work_pend_q),
    .work_entry        ({
      work_entry_q[31], work_entry_q[30], work_entry_q[29], work_entry_q[28], work_entry_q[27],
      work_entry_q[26], work_entry_q[25], work_entry_q[24], work_entry_q[23], work_entry_q[22],
      work_entry_q[21], work_entry_q[20], work_entry_q[19], work_entry_q[18], work_entry_q[17],
      work_entry_q[16], work_entry_q[15], work_entry_q[14], work_entry_q[13], work_entry_q[12],
      work_entry_q[11], work_entry_q[10], work_entry_q[9], work_entry_q[8], work_entry_q[7],
      work_entry_q[6], work_entry_q[5], work_entry_q[4], work_entry_q[3], work_entry_q[2],
      work_entry_q[1], work_entry_q[0]
    }),
    .work_plast        ({
      work_plast_q[31], work_plast_q[30], work_plast_q[29], work_plast_q[28], work_plast_q[27],
      work_plast_q[26], work_plast_q[25], work_plast_q[24], work_plast_q[23], work_plast_q[22],
      work_plast_q[21], work_plast_q[20], work_plast_q[19], work_plast_q[18], work_plast_q[17],
      work_plast_q[16], work_plast_q[15], work_plast_q[14], work_plast_q[13], work_plast_q[12],
      work_plast_q[11], work_plast_q[10], work_plast_q[9], work_plast_q[8], work_plast_q[7],
      work_plast_q[6], work_plast_q[5], work_plast_q[4], work_plast_q[3], work_plast_q[2],
      work_plast_q[1], work_plast_q[0]
    }),
    .work_slast        ({
      work_slast_q[31], work_slast_q[30], work_slast_q[29], work_slast_q[28], work_slast_q[27],
      work_slast_q[26], work_slast_q[25], work_slast_q[24], work_slast_q[23], work_slast_q[22],
      work_slast_q[21], work_slast_q[20], work_slast_q[19], work_slast_q[18], work_slast_q[17],
      work_slast_q[16], work_slast_q[15], work_slast_q[14], work_slast_q[13], work_slast_q[12],
      work_slast_q[11], work_slast_q[10], work_slast_q[9], work_slast_q[8], work_slast_q[7],
      work_slast_q[6], work_slast_q[5], work_slast_q[4], work_slast_q[3], work_slast_q[2],
      work_slast_q[1], work_slast_q[0]
    }),
    .cnt_store         (cnt_store_q),
    .r_valid           (r_valid_q),
    .x_valid           (x_valid_q),
    .msg_ext           (msg_ext_q),
    .msg_row           (msg_row),
    .msg_stale         (msg_stale_q),
    .row_valid         (u_rows.row_valid_q),
    .rows_off          (u_rows.rows_off)
);
