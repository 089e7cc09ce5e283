// Handshake and bookkeeping checks for the downlink U-plane unit.
module cqf_upl_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         win_up_valid,
    input logic         win_up_ready,
    input logic         win_up_last,
    input logic [ 63:0] win_up_data,
    input logic         upl_lk_valid,
    input logic         upl_lk_ready,
    input logic [  5:0] upl_lk_stream,
    input logic [ 15:0] upl_lk_slot,
    input logic [ 11:0] upl_lk_section_id,
    input logic [  3:0] upl_lk_symbol,
    input logic         cpl_lk_rsp_valid,
    input logic         upl_wr_open_valid,
    input logic         upl_wr_open_ready,
    input logic [  9:0] upl_wr_open_ctx,
    input logic [ 15:0] upl_wr_open_tag,
    input logic [ 52:0] upl_wr_open_desc,
    input logic [ 13:0] upl_wr_open_bytes,
    input logic [ 31:0] upl_wr_open_sof,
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
    input logic         resolve_open,
    input logic [272:0] resolve_taken,
    input logic [272:0] resolve_pending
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
      {upl_lk_stream, upl_lk_slot, upl_lk_section_id, upl_lk_symbol}
  ));
  a_open_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upl_wr_open_valid && !upl_wr_open_ready |=> upl_wr_open_valid
      && $stable(
      {upl_wr_open_ctx, upl_wr_open_tag, upl_wr_open_desc, upl_wr_open_bytes, upl_wr_open_sof}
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
    resolve_open |-> (resolve_taken & resolve_pending) == '0);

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
    .resolve_open   (u_resolve.open_q),
    .resolve_taken  (u_resolve.taken_q),
    .resolve_pending(u_resolve.pending_q),
    .*
);
