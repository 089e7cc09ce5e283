// Handshake and bookkeeping checks for the downlink U-plane unit.
module cqf_upl_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         win_up_valid,
    input logic         win_up_ready,
    input logic         win_up_first,
    input logic         win_up_last,
    input logic [ 63:0] win_up_data,
    input logic         upl_lk_valid,
    input logic         upl_lk_ready,
    input logic [  5:0] upl_lk_stream,
    input logic [ 15:0] upl_lk_slot,
    input logic [ 11:0] upl_lk_section_id,
    input logic [  3:0] upl_lk_symbol,
    input logic [ 31:0] upl_lk_arrival,
    input logic         cpl_lk_rsp_valid,
    input logic         upl_wr_open_valid,
    input logic         upl_wr_open_ready,
    input logic [  9:0] upl_wr_open_ctx,
    input logic [ 15:0] upl_wr_open_tag,
    input logic [ 52:0] upl_wr_open_desc,
    input logic [ 13:0] upl_wr_open_bytes,
    input logic [ 31:0] upl_wr_open_sof,
    input logic [ 31:0] upl_wr_open_release,
    input logic         upl_wr_rsp_valid,
    input logic [  2:0] upl_wr_rsp_code,
    input logic         upl_wr_data_valid,
    input logic         upl_wr_data_ready,
    input logic [ 63:0] upl_wr_data,
    input logic         upl_wr_data_last,
    input logic         upl_wr_end_valid,
    input logic         upl_wr_end_ready,
    input logic         upl_wr_end_commit,
    input logic         upl_ev_valid,
    input logic         upl_ev_ready,
    input logic [ 10:0] upl_ev_id,
    input logic [  7:0] upl_ev_inc,
    input logic         rsp_in_valid,
    input logic         rsp_in_ready,
    input logic         resolve_ready,
    input logic [272:0] resolve_taken,
    input logic [272:0] resolve_pending,
    input logic [272:0] resolve_held,
    input logic [272:0] resolve_section,
    input logic         resolve_mask_take,
    // queues inside the unit
    input logic         beat_in_valid,
    input logic         beat_in_ready,
    input logic         rec_in_valid,
    input logic         rec_in_ready,
    input logic [ 95:0] rec_in_data,
    input logic         op_in_valid,
    input logic         op_in_ready,
    input logic [108:0] op_in_data,
    // parser and mover windows
    input logic [  3:0] parse_state,
    input logic [  5:0] parse_take,
    input logic [  5:0] parse_count,
    input logic         parse_pending,
    input logic [ 95:0] parse_pend_rec,
    input logic [  5:0] move_take,
    input logic [  5:0] move_count,
    input logic [  2:0] move_state,
    input logic [  2:0] move_lead,
    input logic         move_beat,
    input logic         move_load,
    input logic [  3:0] move_flight,
    input logic         move_head_frag,
    input logic         move_head_answered,
    input logic         move_end_op,
    input logic         move_open_opened,
    input logic         move_room,
    input logic         parse_room,
    input logic         parse_header_load,
    input logic [  5:0] parse_read_pos,
    input logic [  5:0] parse_read_expect,  // head plus the bytes left of the section
    input logic         parse_msg_push  // a message record with a section
);

  // OUTSTANDING REQUESTS
  localparam int OPEN_LIMIT = 32;  // opens the buffer can hold unanswered or awaiting data
  int lk_outstanding;
  int wr_outstanding;
  int data_left;  // admitted fragments whose data is still due
  int open_bytes[$];  // opened fragments awaiting their answer, in open order
  int admit_beats[$];  // admitted fragments awaiting data, in open order
  int beat_count;  // beats already sent of the oldest admitted fragment
  int head_beats;
  always_comb head_beats = (admit_beats.size() != 0) ? admit_beats[0] : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_outstanding <= 0;
      wr_outstanding <= 0;
      data_left      <= 0;
      beat_count     <= 0;
      open_bytes.delete();
      admit_beats.delete();
    end else begin
      lk_outstanding <= lk_outstanding + (upl_lk_valid && upl_lk_ready) - cpl_lk_rsp_valid;
      wr_outstanding <= wr_outstanding + (upl_wr_open_valid && upl_wr_open_ready) - upl_wr_rsp_valid;
      data_left <= data_left + (upl_wr_rsp_valid && upl_wr_rsp_code == 3'd0)
          - (upl_wr_data_valid && upl_wr_data_ready && upl_wr_data_last);
      if (upl_wr_data_valid && upl_wr_data_ready) begin
        if (upl_wr_data_last) begin
          beat_count <= 0;
          void'(admit_beats.pop_front());
        end else begin
          beat_count <= beat_count + 1;
        end
      end
      if (upl_wr_rsp_valid && open_bytes.size() != 0) begin
        if (upl_wr_rsp_code == 3'd0) admit_beats.push_back((open_bytes[0] + 7) / 8);
        void'(open_bytes.pop_front());
      end
      if (upl_wr_open_valid && upl_wr_open_ready) begin
        open_bytes.push_back(int'(upl_wr_open_bytes));
      end
    end
  end

  // SOURCES HOLD UNTIL READY
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_lk_valid && !upl_lk_ready |=> upl_lk_valid
      && $stable(
      {upl_lk_stream, upl_lk_slot, upl_lk_section_id, upl_lk_symbol, upl_lk_arrival}
  ));
  a_open_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_open_valid && !upl_wr_open_ready |=> upl_wr_open_valid
      && $stable(
      {upl_wr_open_ctx, upl_wr_open_tag, upl_wr_open_desc, upl_wr_open_bytes, upl_wr_open_sof,
       upl_wr_open_release}
  ));
  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_data_valid && !upl_wr_data_ready |=> upl_wr_data_valid
      && $stable(
      {upl_wr_data, upl_wr_data_last}
  ));
  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_end_valid && !upl_wr_end_ready |=> upl_wr_end_valid && $stable(
      upl_wr_end_commit
  ));
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_ev_valid && !upl_ev_ready |=> upl_ev_valid && $stable(
      {upl_ev_id, upl_ev_inc}
  ));

  // BUFFER WRITER ORDER
  // Opens run ahead of data, answers come in open order, and only admitted
  // fragments send data, each whole before the next.
  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_open_valid |-> wr_outstanding + data_left < OPEN_LIMIT);
  a_wr_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) upl_wr_rsp_valid |-> wr_outstanding > 0);
  a_data_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) upl_wr_data_valid |-> data_left > 0);
  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_data_valid |-> upl_wr_data_last == (beat_count + 1 == head_beats));
  a_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_end_valid |-> wr_outstanding == 0 && data_left == 0 && !upl_wr_data_valid);
  a_end_alone :
  assert property (@(posedge clk) disable iff (!rst_n) upl_wr_end_valid |-> !upl_wr_open_valid);
  a_ev_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) upl_ev_valid |-> upl_ev_inc != 8'd0);

  // LOOKUP RESPONSES ALWAYS FIT
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_lk_rsp_valid |-> lk_outstanding > 0);
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_valid |-> rsp_in_ready);

  // NOTHING IS STORED WHILE THE MAP IS CLEARED
  a_no_store_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) !resolve_ready |-> !upl_wr_open_valid);

  // A PRB IS EITHER STORED OR IN FLIGHT
  a_pending_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    (resolve_taken & resolve_pending) == '0);

  // MESSAGE BOUNDARIES
  // An end closes every fragment opened since the end before, so once the open stage has
  // passed the end op of a message that opened a fragment, no open may go out until that
  // end has been taken. A section leaves only with none of its PRBs held for the open
  // message.
  logic end_owed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_owed <= 1'b0;
    else if (move_end_op && move_open_opened) end_owed <= 1'b1;
    else if (upl_wr_end_valid && upl_wr_end_ready) end_owed <= 1'b0;
  end
  a_open_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) upl_wr_open_valid |-> !end_owed);
  a_end_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_end_op && move_open_opened |-> !end_owed);
  a_held_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    resolve_mask_take |-> (resolve_section & resolve_held) == '0);

  // WINDOWS AND QUEUES INSIDE THE UNIT
  localparam logic [3:0] ParseTicket = 4'd2;
  localparam logic [2:0] MoveSkip = 3'd1;
  localparam logic [2:0] MoveData = 3'd2;
  localparam logic [2:0] MoveWait = 3'd3;

  a_parse_take :
  assert property (@(posedge clk) disable iff (!rst_n) parse_take <= parse_count);
  a_move_take :
  assert property (@(posedge clk) disable iff (!rst_n) move_take <= move_count);
  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_room == ((move_count - move_take) <= 6'd24));
  a_parse_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_room == ((parse_count - parse_take) <= 6'd24));
  a_header_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_header_load == (win_up_valid && win_up_ready && win_up_first));
  a_read_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_state inside {4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd7, 4'd9}
        |-> parse_read_pos == parse_read_expect);
  a_beat_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_in_valid && beat_in_ready) == (win_up_valid && win_up_ready));
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_in_valid && !rec_in_ready |=> rec_in_valid && $stable(
      rec_in_data
  ));
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_in_valid && !op_in_ready |=> op_in_valid && $stable(
      op_in_data
  ));
  a_pend_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_pending && !(rec_in_valid && rec_in_ready) |=> $stable(
      parse_pend_rec
  ));
  // RELEASE READY
  // The release is registered two cycles after the first beat is taken, so a message
  // record with a section must not be pushed before the third cycle.
  int since_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first <= 0;
    end else if (win_up_valid && win_up_ready && win_up_first) begin
      since_first <= 1;
    end else if (since_first < 4) begin
      since_first <= since_first + 1;
    end
  end

  a_release_ready :
  assert property (@(posedge clk) disable iff (!rst_n) parse_msg_push |-> since_first >= 3);
  c_release_tight :
  cover property (@(posedge clk) disable iff (!rst_n) parse_msg_push && since_first == 3);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) move_flight <= 4'd8);
  // A lead is skipped only with a fragment's first beat, and then cleared.
  a_lead_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_lead != 3'd0 |-> move_state == MoveData || move_state == MoveWait);
  a_lead_once :
  assert property (@(posedge clk) disable iff (!rst_n) move_beat && !move_load |=> move_lead == 3'd0);

  // STALL ACCOUNT
  // Cycles in which win offers a beat that the unit does not take, by cause, reported at the
  // end of the run.
  localparam logic [3:0] ParseLookup = 4'd3;
  localparam logic [3:0] ParseCollect = 4'd4;
  longint offered;
  longint stalled;
  longint by_ticket;
  longint by_buffer;
  longint by_answer;
  longint by_mover;
  longint by_boundary;
  longint by_resolver;
  longint by_lookup;
  longint by_parser;
  logic   buffer_holds;
  logic   lookup_holds;
  always_comb
    buffer_holds = (upl_wr_data_valid && !upl_wr_data_ready)
      || (upl_wr_open_valid && !upl_wr_open_ready) || (upl_wr_end_valid && !upl_wr_end_ready);
  always_comb
    lookup_holds = (parse_state == ParseLookup) || (parse_state == ParseCollect)
      || (upl_lk_valid && !upl_lk_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered     <= 0;
      stalled     <= 0;
      by_ticket   <= 0;
      by_buffer   <= 0;
      by_answer   <= 0;
      by_mover    <= 0;
      by_boundary <= 0;
      by_resolver <= 0;
      by_lookup   <= 0;
      by_parser   <= 0;
    end else if (win_up_valid) begin
      offered <= offered + 1;
      if (!win_up_ready) begin
        stalled <= stalled + 1;
        if (parse_state == ParseTicket) by_ticket <= by_ticket + 1;
        else if (beat_in_ready && rec_in_valid && !rec_in_ready) by_resolver <= by_resolver + 1;
        else if (beat_in_ready && lookup_holds) by_lookup <= by_lookup + 1;
        else if (beat_in_ready) by_parser <= by_parser + 1;
        else if (buffer_holds) by_buffer <= by_buffer + 1;
        else if (move_head_frag && !move_head_answered) by_answer <= by_answer + 1;
        else if (move_state == MoveSkip || move_state == MoveData) by_mover <= by_mover + 1;
        else by_boundary <= by_boundary + 1;
      end
    end
  end

  final begin
    $display(
        "upl_chk: %0d cycles with a beat offered, %0d held: ticket %0d, buffer %0d, answer %0d, mover %0d, message boundary %0d, resolver %0d, lookup %0d, parser %0d",
        offered, stalled, by_ticket, by_buffer, by_answer, by_mover, by_boundary, by_resolver,
        by_lookup, by_parser);
  end

  // COVERAGE
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) upl_wr_rsp_valid && upl_wr_rsp_code != 3'd0);
  c_abort_end :
  cover property (@(posedge clk) disable iff (!rst_n) upl_wr_end_valid && !upl_wr_end_commit);
  c_open_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) upl_wr_open_valid && upl_wr_data_valid);
  c_data_stall :
  cover property (@(posedge clk) disable iff (!rst_n) upl_wr_data_valid && !upl_wr_data_ready);

endmodule

bind cqf_upl cqf_upl_chk u_upl_chk (
    .resolve_taken     (u_resolve.taken_q),
    .resolve_held      (u_resolve.held_q),
    .resolve_section   (u_resolve.sec_mask),
    .resolve_mask_take (u_resolve.mask_take),
    .move_end_op       (u_move.op_take && u_move.op_end),
    .move_open_opened  (u_move.open_opened_q),
    .resolve_pending   (u_resolve.pending_q),
    .parse_state       (u_parse.state_q),
    .parse_take        (u_parse.take),
    .parse_count       (u_parse.count),
    .parse_pending     (u_parse.sec_pending_q),
    .parse_pend_rec    (u_parse.pend_rec_q),
    .move_take         (u_move.take),
    .move_count        (u_move.count),
    .move_state        (u_move.state_q),
    .move_lead         (u_move.lead_q),
    .move_beat         (u_move.move_take),
    .move_load         (u_move.load),
    .move_flight       (u_move.flight_q),
    .move_head_frag    (u_move.state_q == 3'd3),
    .move_head_answered(u_move.verdict_take),
    .move_room         (u_move.room),
    .parse_room        (u_parse.room),
    .parse_header_load (u_parse.header_load),
    .parse_read_pos    (u_parse.read_pos_q),
    .parse_read_expect (u_parse.position + u_parse.remain_q[5:0]),
    .parse_msg_push    (u_parse.rec_push && !u_parse.sec_pending_q
        && (u_parse.rec_next[62+:2] == 2'd0) && u_parse.has_first_q),
    .*
);
