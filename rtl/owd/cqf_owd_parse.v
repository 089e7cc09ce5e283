// Field extraction and format checks of eCPRI delay measurement messages.
module cqf_owd_parse (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         parse_enable,
    // messages from win
    input  wire         win_dl_valid,
    output wire         win_dl_ready,
    input  wire [ 63:0] win_dl_data,
    input  wire [  7:0] win_dl_keep,
    input  wire         win_dl_first,
    input  wire         win_dl_last,
    input  wire         win_dl_ok,
    input  wire [447:0] win_dl_hdr,
    // one record per committed message
    output reg          rec_valid,
    input  wire         rec_ready,
    output reg          rec_drop,
    output reg  [  7:0] rec_id,
    output reg  [  7:0] rec_action,
    output reg  [ 79:0] rec_ts,
    output reg  [ 63:0] rec_cv,
    output reg  [ 79:0] rec_sof_ts,
    output reg  [ 63:0] rec_arrival,
    output wire         rec_lost
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The window results and most header fields are not used by delay messages.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [447:0] hdr_unused = win_dl_hdr;
  wire [  7:0] keep_unused = win_dl_keep;  // only the fourth byte of the third beat counts
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [  1:0] beat_q;  // beats seen, saturating at 3
  reg  [ 47:0] sec_q;
  reg  [ 31:0] ns_q;
  reg  [ 63:0] cv_q;
  reg  [  7:0] id_q;
  reg  [  7:0] action_q;

  wire         take = win_dl_valid && win_dl_ready;
  wire [  1:0] beat = win_dl_first ? 2'd0 : beat_q;
  wire [ 15:0] hdr_len = win_dl_hdr[CQF_MH_LEN_LO+:16];

  reg          fresh_q;  // the record holds fields not yet checked
  reg          open_q;

  // Messages are never held up, because win_dl shares the bus from rx with
  // the U-plane. A message that ends while the record is still taken, or
  // before the RAMs are cleared, is dropped and reported on rec_lost.
  wire         slot_busy = !parse_enable || fresh_q || (rec_valid && !rec_ready);
  wire         message_end = take && win_dl_last && win_dl_ok;
  wire         keep_message = message_end && !slot_busy;

  assign win_dl_ready = open_q;
  assign rec_lost     = message_end && slot_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // FIELDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 2'd0;
    end else if (take) begin
      beat_q <= (beat == 2'd3) ? 2'd3 : beat + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      case (beat)
        2'd0: begin
          id_q     <= win_dl_data[63:56];
          action_q <= win_dl_data[55:48];
          sec_q    <= win_dl_data[47:0];
        end
        2'd1: begin
          ns_q        <= win_dl_data[63:32];
          cv_q[63:32] <= win_dl_data[31:0];
        end
        2'd2:    cv_q[31:0] <= win_dl_data[63:32];
        default: ;
      endcase
    end
  end

  // FORMAT CHECKS
  // The 20 bytes end in the third beat, so a message is long enough if it
  // has a fourth beat or its third beat holds at least four bytes.
  wire long_enough = (beat == 2'd3) || ((beat == 2'd2) && win_dl_keep[4]);
  wire short = !long_enough || (hdr_len < CQF_DM_BYTES[15:0]);

  reg  short_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      fresh_q   <= 1'b0;
      short_q   <= 1'b0;
    end else begin
      fresh_q <= 1'b0;
      if (keep_message) begin
        fresh_q <= 1'b1;
        short_q <= short;
      end
      if (fresh_q) begin
        rec_valid <= 1'b1;
      end else if (rec_ready) begin
        rec_valid <= 1'b0;
      end
    end
  end

  // RECORD
  // The last beat's fields land a cycle after the beat, so the record is
  // formed from the field registers one cycle later.
  always @(posedge clk) begin
    if (keep_message) begin
      rec_sof_ts  <= win_dl_hdr[CQF_MH_PTP_LO+:CQF_PTP_W];
      rec_arrival <= win_dl_hdr[CQF_MH_ARRIVAL_LO+:CQF_TIME_W];
    end
    if (fresh_q) begin
      rec_drop   <= short_q || (action_q > CQF_DM_FUP) || (ns_q >= CQF_NS_PER_SEC);
      rec_id     <= id_q;
      rec_action <= action_q;
      rec_ts     <= {sec_q, ns_q};
      rec_cv     <= cv_q;
    end
  end

endmodule
