module cqf_cpl_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          win_cp_valid,
    input logic          win_cp_ready,
    input logic [  63:0] win_cp_data,
    input logic [   7:0] win_cp_keep,
    input logic          win_cp_first,
    input logic          win_cp_last,
    input logic          win_cp_ok,
    input logic          upl_lk_valid,
    input logic          upl_lk_ready,
    input logic [   5:0] upl_lk_stream,
    input logic [  15:0] upl_lk_slot,
    input logic [  11:0] upl_lk_section_id,
    input logic [   3:0] upl_lk_symbol,
    input logic          cpl_lk_rsp_valid,
    input logic          cpl_lk_rsp_hit,
    input logic [  89:0] cpl_lk_rsp_entry,
    input logic [  15:0] cpl_resolved_ticket,
    input logic [  15:0] upl_looked_up,
    input logic [  15:0] msg_uticket,
    input logic          cpl_ev_valid,
    input logic          cpl_ev_ready,
    input logic [  10:0] cpl_ev_id,
    input logic [   7:0] cpl_ev_inc,
    input logic [   2:0] table_state,
    input logic          ram_en,
    input logic          ram_we,
    input logic [   7:0] ram_addr,
    input logic [  31:0] work_seal,
    input logic          item_valid,
    input logic          item_ready,
    input logic          item_start,
    input logic          item_end,
    input logic          held_valid,
    input logic [   7:0] held_row,
    input logic [   7:0] msg_row,
    input logic          sec_move,
    input logic          ins2_valid,
    input logic          ins2_prev_clash,
    input logic [   1:0] row_check,
    input logic          msg_stale,
    input logic [  89:0] ins2_entry,
    input logic [   8:0] ins2_prb_last,
    input logic [   3:0] ins2_sym_last,
    input logic [  31:0] ins2_free,
    input logic [  31:0] free_onehot,
    input logic [2879:0] work_row
);

  `include "cqf_defs.vh"
  `include "cqf_cpl.vh"

  // INGRESS HANDSHAKE
  property hold_beat;
    @(posedge clk) disable iff (!rst_n)
      win_cp_valid && !win_cp_ready |=> !rst_n || win_cp_valid
        && $stable(
        {win_cp_data, win_cp_keep, win_cp_first, win_cp_last, win_cp_ok}
    );
  endproperty
  a_hold_beat :
  assume property (hold_beat);

  // LOOKUP REQUEST AND RESPONSE
  property hold_lookup;
    @(posedge clk) disable iff (!rst_n)
      upl_lk_valid && !upl_lk_ready |=> !rst_n || upl_lk_valid
        && $stable(
        {upl_lk_stream, upl_lk_slot, upl_lk_section_id, upl_lk_symbol}
    );
  endproperty
  a_hold_lookup :
  assume property (hold_lookup);

  // An insert takes the port at most once while a lookup waits.
  a_lookup_progress :
  assert property (@(posedge clk) disable iff (!rst_n) upl_lk_valid && !upl_lk_ready && $past(
      rst_n
  ) |=> upl_lk_ready);
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_lk_valid && upl_lk_ready |-> ##2 !rst_n || cpl_lk_rsp_valid);
  a_rsp_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_lk_rsp_valid |-> $past(
      upl_lk_valid && upl_lk_ready, 2
  ));
  a_hit_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_lk_rsp_valid && cpl_lk_rsp_hit |-> cpl_lk_rsp_entry[CQF_EN_VALID]);
  a_miss_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_lk_rsp_valid && !cpl_lk_rsp_hit |-> cpl_lk_rsp_entry == '0);

  // EVENTS
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_ev_valid && !cpl_ev_ready |=> !rst_n || cpl_ev_valid && $stable(
      {cpl_ev_id, cpl_ev_inc}
  ));
  a_ev_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ev_valid |-> cpl_ev_inc != 8'd0);

  // TICKETS
  a_resolve_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && cpl_resolved_ticket != $past(
      cpl_resolved_ticket
  ) |-> $past(
      table_state
  ) == CPL_TS_FIN);

  // A row is written only once every earlier U-plane message has made its lookups.
  logic [15:0] looked_up_lead;
  assign looked_up_lead = upl_looked_up - msg_uticket;
  a_write_after_lookups :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !looked_up_lead[15]);
  // The wait for U-plane lookups stays inside the bound of the specification, except while the
  // buffer clears its records after a reset.
  localparam int WAIT_LIMIT = 512;
  localparam int SETTLE = 2048;
  int wait_cycles;
  int since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= 0;
      since_reset <= 0;
    end else begin
      if (since_reset < SETTLE) since_reset <= since_reset + 1;
      wait_cycles <= (table_state == CPL_TS_WRITE && !ram_en && looked_up_lead[15]) ? wait_cycles + 1 : 0;
    end
  end
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == SETTLE |-> wait_cycles < WAIT_LIMIT);
  a_looked_up_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
    upl_looked_up == $past(upl_looked_up) || upl_looked_up == $past(upl_looked_up) + 16'd1);

  // RAM PORT AND ITEM ORDER
  a_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_we |-> ram_en && table_state == CPL_TS_WRITE);
  a_start_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    item_valid && item_ready && table_state == CPL_TS_IDLE |-> item_start);
  a_no_start_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    item_valid && item_ready && table_state == CPL_TS_RUN |-> !item_start);

  // The held copy may only stand for a row once its own write has landed.
  a_held_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_state == CPL_TS_WRITE && !ram_we |-> !held_valid || held_row != msg_row);

  // HELD ROW COHERENCE
  // The shadow words are not reset, as the RAM is not. A row counts only once
  // it has been written since the last reset.
  logic [CQF_NUM_ROW-1:0] shadow_written_q;
  logic [CPL_TIME_W+CPL_ROW_W-1:0] shadow_word_q[CQF_NUM_ROW];
  logic held_coherent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_written_q <= '0;
    end else if (ram_en && ram_we) begin
      shadow_written_q[ram_addr] <= 1'b1;
    end
  end
  always_ff @(posedge clk) begin
    if (ram_en && ram_we) shadow_word_q[ram_addr] <= {work_seal, work_row};
  end
  assign held_coherent = shadow_written_q[held_row] && shadow_word_q[held_row] == {work_seal, work_row};

  // Between messages the working copy must equal the held row's last write, because a message to that row skips the read.
  a_held_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_state == CPL_TS_IDLE && held_valid |-> held_coherent);

  // REDUCE BYPASS
  // The reduce of a section must decide as if its compare had waited for the
  // previous reduce. The reference is taken from the working row, which holds
  // every earlier section of the message by the reduce cycle.
  localparam int N = CQF_ROW_SECTIONS;
  localparam int EW = CQF_ENTRY_W;
  logic [N-1:0] row_valid;
  logic [N-1:0] row_clash;
  logic [N-1:0] lowest_free;
  logic [  1:0] expected_check;
  always_comb begin
    logic [EW-1:0] entry;
    logic [8:0] prb_last;
    logic [3:0] sym_last;
    lowest_free = '0;
    for (int i = 0; i < N; i++) begin
      entry = work_row[i*EW+:EW];
      prb_last = entry[CQF_EN_START_LO+:9] + entry[CQF_EN_NUM_LO+:9] - 9'd1;
      sym_last = entry[CQF_EN_SSYM_LO+:4] + entry[CQF_EN_NSYM_LO+:4] - 4'd1;
      row_valid[i] = entry[CQF_EN_VALID];
      row_clash[i] = entry[CQF_EN_VALID]
          && (entry[CQF_EN_SSYM_LO+:4] <= ins2_sym_last)
          && (ins2_entry[CQF_EN_SSYM_LO+:4] <= sym_last)
          && ((entry[CQF_EN_SECID_LO+:12] == ins2_entry[CQF_EN_SECID_LO+:12])
              || ((entry[CQF_EN_START_LO+:9] <= ins2_prb_last)
                  && (ins2_entry[CQF_EN_START_LO+:9] <= prb_last)));
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (!row_valid[i]) lowest_free = N'(1) << i;
    end
    if (msg_stale) expected_check = CPL_RC_STALE;
    else if (&row_valid) expected_check = CPL_RC_FULL;
    else if (|row_clash) expected_check = CPL_RC_OVERLAP;
    else expected_check = CPL_RC_STORE;
  end

  a_reduce_as_serial :
  assert property (@(posedge clk) disable iff (!rst_n) ins2_valid |-> row_check == expected_check);
  a_reduce_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ins2_valid && row_check == CPL_RC_STORE |-> free_onehot == lowest_free);
  // The section compared beside a storing reduce never sees that slot free.
  logic [N-1:0] stored_slot_q;
  logic stored_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_slot_q <= '0;
      stored_q <= 1'b0;
    end else begin
      stored_q <= ins2_valid && row_check == CPL_RC_STORE;
      stored_slot_q <= free_onehot;
    end
  end
  // The slot register is loaded a stage early and must stay the lowest free bit.
  logic [N-1:0] ins2_lowest;
  always_comb begin
    ins2_lowest = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (ins2_free[i]) ins2_lowest = N'(1) << i;
    end
  end
  a_slot_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n) ins2_valid |-> free_onehot == ins2_lowest);
  a_bypass_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    ins2_valid && stored_q |-> (ins2_free & stored_slot_q) == '0);

  // RESET
  // Checked from the second edge in reset, because the state is arbitrary until the first edge has applied it
  a_reset_closed :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !win_cp_ready && !upl_lk_ready && !cpl_ev_valid &&
                   !cpl_lk_rsp_valid);

  // COVERAGE
  c_write_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    table_state == CPL_TS_WRITE && !ram_en && looked_up_lead[15]);
  c_lookup_vs_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    upl_lk_valid && !upl_lk_ready && table_state == CPL_TS_WRITE);
  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
    table_state == CPL_TS_IDLE && held_valid ##1 table_state == CPL_TS_CHECK);
  c_held_idle :
  cover property (@(posedge clk) disable iff (!rst_n) table_state == CPL_TS_IDLE && held_valid);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) sec_move && ins2_valid);
  c_bypass_clash :
  cover property (@(posedge clk) disable iff (!rst_n) ins2_valid && ins2_prev_clash);
  c_bypass_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    ins2_valid && stored_q && row_check == CPL_RC_FULL);
  c_end_item :
  cover property (@(posedge clk) disable iff (!rst_n) item_valid && item_ready && item_end);

endmodule

bind cqf_cpl cqf_cpl_chk u_cpl_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .win_cp_valid       (win_cp_valid),
    .win_cp_ready       (win_cp_ready),
    .win_cp_data        (win_cp_data),
    .win_cp_keep        (win_cp_keep),
    .win_cp_first       (win_cp_first),
    .win_cp_last        (win_cp_last),
    .win_cp_ok          (win_cp_ok),
    .upl_lk_valid       (upl_lk_valid),
    .upl_lk_ready       (upl_lk_ready),
    .upl_lk_stream      (upl_lk_stream),
    .upl_lk_slot        (upl_lk_slot),
    .upl_lk_section_id  (upl_lk_section_id),
    .upl_lk_symbol      (upl_lk_symbol),
    .cpl_lk_rsp_valid   (cpl_lk_rsp_valid),
    .cpl_lk_rsp_hit     (cpl_lk_rsp_hit),
    .cpl_lk_rsp_entry   (cpl_lk_rsp_entry),
    .cpl_resolved_ticket(cpl_resolved_ticket),
    .upl_looked_up      (upl_looked_up),
    .msg_uticket        (u_table.msg_uticket_q),
    .cpl_ev_valid       (cpl_ev_valid),
    .cpl_ev_ready       (cpl_ev_ready),
    .cpl_ev_id          (cpl_ev_id),
    .cpl_ev_inc         (cpl_ev_inc),
    .table_state        (u_table.state_q),
    .ram_en             (u_table.ram_en),
    .ram_we             (u_table.ram_we),
    .ram_addr           (u_table.ram_addr),
    .work_seal          (u_table.work_seal_q),
    .item_valid         (u_table.item1_valid_q),
    .item_ready         (u_table.item1_pop),
    .item_start         (u_table.item1_start_q),
    .item_end           (u_table.item1_end_q),
    .held_valid         (u_table.held_valid_q),
    .held_row           (u_table.held_row_q),
    .msg_row            (u_table.msg_row),
    .sec_move           (u_table.sec_move),
    .ins2_valid         (u_table.ins2_valid_q),
    .ins2_prev_clash    (u_table.ins2_prev_clash_q),
    .row_check          (u_table.row_check),
    .msg_stale          (u_table.msg_stale_q),
    .ins2_entry         (u_table.ins2_entry_q),
    .ins2_prb_last      (u_table.ins2_prb_last_q),
    .ins2_sym_last      (u_table.ins2_sym_last_q),
    .ins2_free          (u_table.ins2_free_q),
    .free_onehot        (u_table.free_onehot),
    .work_row           (u_table.ram_wdata)
);

// Enable stamp classes at the start decision, against the full distance of local time from the stamp.
module cqf_cpl_start_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_now,
    input logic        take,
    input logic        downlink,
    input logic        enabled,
    input logic        past,
    input logic        ahead,
    input logic [63:0] stamp
);

  localparam longint QUARTER = 64'sd1 << 30;
  localparam longint FRAME = 64'sd4915200;
  localparam longint BIG_STEP = 64'sd1 << 29;
  localparam longint SCAN_ROUND = 68;  // 64 streams and the four scan stages
  localparam int SETTLE = 128;

  // Cycles since local time last moved by anything but one, and since it last moved by 2^29 or more
  int since_jump;
  int since_big;
  logic started_q;
  logic [63:0] time_last_q;
  longint jump;
  assign jump = longint'(time_now - time_last_q - 64'd1);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_jump  <= 0;
      since_big   <= 0;
      started_q   <= 1'b0;
      time_last_q <= '0;
    end else begin
      started_q   <= 1'b1;
      time_last_q <= time_now;
      if (started_q && jump != 0) since_jump <= 0;
      else if (since_jump < SETTLE) since_jump <= since_jump + 1;
      if (started_q && (jump >= BIG_STEP || jump <= -BIG_STEP)) since_big <= 0;
      else if (since_big < SETTLE) since_big <= since_big + 1;
    end
  end

  longint distance;
  logic checked;
  assign distance = longint'(time_now - stamp);
  assign checked = take && downlink && enabled;

  // A class formed since the last jump is off by no more than one scan round.
  a_class_near :
  assert property (@(posedge clk) disable iff (!rst_n) checked && since_jump == SETTLE && !past && !ahead |->
                   distance >= -QUARTER && distance < QUARTER + SCAN_ROUND);
  a_class_past :
  assert property (@(posedge clk) disable iff (!rst_n) checked && since_jump == SETTLE && past |->
                   distance >= QUARTER);
  a_class_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) checked && since_jump == SETTLE && ahead |->
                   distance < -QUARTER + SCAN_ROUND);
  a_class_one_of :
  assert property (@(posedge clk) disable iff (!rst_n) !(past && ahead));

  // Across a smaller step the class still gives the verdict of every arrival within a frame.
  a_class_exact :
  assert property (@(posedge clk) disable iff (!rst_n) checked && since_big == SETTLE |->
                   (past ? distance >= FRAME : ahead ? distance <= -FRAME :
                    distance > -(QUARTER * 2 - FRAME) && distance < QUARTER * 2 - FRAME));

  c_past :
  cover property (@(posedge clk) disable iff (!rst_n) checked && past);
  c_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) checked && ahead);
  c_near_after_step :
  cover property (@(posedge clk) disable iff (!rst_n) checked && !past && !ahead && since_jump < SETTLE);

endmodule

bind cqf_cpl_start cqf_cpl_start_chk u_start_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .time_now(time_now),
    .take    (win_cp_valid && win_cp_ready && win_cp_first),
    .downlink(win_dir),
    .enabled (cfg_stream_dl_en[win_stream] && dl_en_q[win_stream]),
    .past    (past_q[win_stream]),
    .ahead   (ahead_q[win_stream]),
    .stamp   (enabled_at_q[win_stream])
);
