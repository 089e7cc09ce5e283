// Uplink row flags, their liveness and sweep, and the capture's lookup pipeline.
module cqf_ulc_rows (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          time_valid,
    input  wire [  47:0] time_sym_aslot,
    input  wire [  63:0] cfg_stream_ul_en,
    input  wire          cfg_epoch_stb,
    // the message's row, read and written by the insert
    input  wire [   7:0] msg_row,
    input  wire [   5:0] msg_stream,
    input  wire [  15:0] msg_aslot,
    input  wire          row_read,
    output wire          load_live,
    output wire          load_stale,
    output wire [   4:0] load_ext,
    output reg           load_occ_q,
    input  wire          row_write,
    input  wire [   3:0] msg_filter,
    input  wire [   4:0] msg_ext,
    input  wire          msg_occ,
    // lookup, with the RAM row it read
    input  wire          lk_grant,
    input  wire [   5:0] cap_lk_stream,
    input  wire [  15:0] cap_lk_aslot,
    input  wire [   3:0] cap_lk_symbol,
    input  wire [1887:0] ram_rdata,
    output wire          rsp_valid,
    output wire [  31:0] rsp_mask,
    output wire [1599:0] rsp_sec,
    output wire [   3:0] rsp_filter,
    output wire [  23:0] rsp_offset
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_ulc.vh"

  localparam integer N = CQF_ROW_SECTIONS;
  localparam integer EW = ULC_EN_W;

  integer i;

  wire [CQF_ROW_IDX_W-1:0] lk_row = {cap_lk_stream, cap_lk_aslot[1:0]};

  // ROW FLAGS
  reg [CQF_NUM_ROW-1:0] row_valid_q;
  reg [CQF_ABS_W-1:0] row_tag_q[0:CQF_NUM_ROW-1];
  reg [3:0] row_filter_q[0:CQF_NUM_ROW-1];  // filterIndex of the last message stored
  reg [ULC_SPAN_W-1:0] row_span_q[0:CQF_NUM_ROW-1];  // slots of life, 2 + extension
  reg [CQF_NUM_ROW-1:0] row_occ_q;  // holds a type 3 section

  // Current absolute slot at a numerology (mu 3 has no stream).
  function [CQF_ABS_W-1:0] slot_now;
    input [CQF_MU_W-1:0] mu;
    input [3*CQF_ABS_W-1:0] aslot;
    begin
      case (mu)
        2'd1:    slot_now = aslot[CQF_ABS_W+:CQF_ABS_W];
        2'd2:    slot_now = aslot[2*CQF_ABS_W+:CQF_ABS_W];
        default: slot_now = aslot[0+:CQF_ABS_W];
      endcase
    end
  endfunction

  // Row of slot tag is over once now is tag + span or later (signed distance).
  function slot_over;
    input [CQF_ABS_W-1:0] tag;
    input [ULC_SPAN_W-1:0] span;
    input [CQF_ABS_W-1:0] now;
    reg [CQF_ABS_W-1:0] gap;
    begin
      gap = now - tag;
      slot_over = !gap[CQF_ABS_W-1] && ((gap[CQF_ABS_W-1:ULC_SPAN_W] != 0)
          || (gap[ULC_SPAN_W-1:0] >= span));
    end
  endfunction

  // Whether a row of this stream with these flags is live now. The age is
  // judged against the current slot of every numerology, and the stream's
  // numerology picks the result, so the pick stays behind the subtractions.
  function row_live;
    input [CQF_STREAM_W-1:0] stream;
    input valid;
    input [CQF_ABS_W-1:0] tag;
    input [ULC_SPAN_W-1:0] span;
    input [CQF_NUM_STREAM-1:0] stream_en;
    input tvalid;
    input [3*CQF_ABS_W-1:0] aslot;
    reg [2:0] over;
    begin
      over[0] = slot_over(tag, span, slot_now(2'd0, aslot));
      over[1] = slot_over(tag, span, slot_now(2'd1, aslot));
      over[2] = slot_over(tag, span, slot_now(2'd2, aslot));
      row_live = valid && stream_en[stream] &&
          !(tvalid && ((stream[CQF_MU_W-1:0] == 2'd1) ? over[1]
                     : (stream[CQF_MU_W-1:0] == 2'd2) ? over[2] : over[0]));
    end
  endfunction

  // EPOCH HOLD
  // An epoch write ends every row from the strobe on, as a disable ends the
  // rows of its stream, and keeps them all ended for ULC_EPOCH_HOLD cycles.
  // A message judged on the old grid can still reach the table in that time
  // with a slot of the old grid, so its row write must not bring a row back.
  // The strobe and the last cycle of the flag are not counted down.
  localparam integer HoldCount = ULC_EPOCH_HOLD - 2;

  reg epoch_hold_q;
  reg [ULC_HOLD_W-1:0] epoch_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_hold_q <= 1'b0;
      epoch_left_q <= {ULC_HOLD_W{1'b0}};
    end else if (cfg_epoch_stb) begin
      epoch_hold_q <= 1'b1;
      epoch_left_q <= HoldCount[ULC_HOLD_W-1:0];
    end else if (epoch_hold_q) begin
      epoch_hold_q <= (epoch_left_q != {ULC_HOLD_W{1'b0}});
      epoch_left_q <= epoch_left_q - 1'b1;
    end
  end

  wire rows_off = cfg_epoch_stb || epoch_hold_q;
  wire [CQF_NUM_STREAM-1:0] row_stream_en = cfg_stream_ul_en & {CQF_NUM_STREAM{!rows_off}};

  // A message whose insert meets the hold writes its row as ended.
  reg msg_off_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_off_q <= 1'b0;
    end else if (row_read) begin
      msg_off_q <= rows_off;
    end else if (rows_off) begin
      msg_off_q <= 1'b1;
    end
  end

  // LOAD: liveness and slot tag of the message's row, read with the row
  // The tag is taken in the read cycle. Only a row write changes it, and this
  // insert owns the only one.
  reg [ CQF_ABS_W-1:0] load_tag_q;
  reg [ULC_SPAN_W-1:0] load_span_q;

  always @(posedge clk) begin
    if (row_read) begin
      load_tag_q  <= row_tag_q[msg_row];
      load_span_q <= row_span_q[msg_row];
      load_occ_q  <= row_occ_q[msg_row];
    end
  end

  // A span of 2 to 33 leaves an extension of 0 to 31 in five bits.
  assign load_ext = load_span_q[ULC_EXT_W-1:0] - ULC_SPAN_BASE[ULC_EXT_W-1:0];
  assign load_live = row_live(
      msg_stream,
      row_valid_q[msg_row],
      load_tag_q,
      load_span_q,
      row_stream_en,
      time_valid,
      time_sym_aslot
  );
  assign load_stale = load_live && (load_tag_q != msg_aslot);

  // ROW FLAGS AND SWEEP
  // The sweep reads one row's flags per cycle and clears its valid flag a
  // cycle later if the row is dead, unless the row was written meanwhile.
  reg [CQF_ROW_IDX_W-1:0] sweep_row_q;
  reg [CQF_ROW_IDX_W-1:0] sw1_row_q;
  reg [CQF_ABS_W-1:0] sw1_tag_q;
  reg [ULC_SPAN_W-1:0] sw1_span_q;
  reg sw1_valid_q;

  wire sw_written_now = row_write && (msg_row == sweep_row_q);
  wire sw1_written_now = row_write && (msg_row == sw1_row_q);
  wire sw1_kill = sw1_valid_q && !sw1_written_now && !row_live(
      sw1_row_q[CQF_ROW_IDX_W-1:2],
      1'b1,
      sw1_tag_q,
      sw1_span_q,
      row_stream_en,
      time_valid,
      time_sym_aslot
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= {CQF_NUM_ROW{1'b0}};
      row_occ_q   <= {CQF_NUM_ROW{1'b0}};
      for (i = 0; i < CQF_NUM_ROW; i = i + 1) begin
        row_tag_q[i]    <= {CQF_ABS_W{1'b0}};
        row_filter_q[i] <= 4'd0;
        row_span_q[i]   <= ULC_SPAN_BASE;
      end
      sweep_row_q <= {CQF_ROW_IDX_W{1'b0}};
      sw1_row_q   <= {CQF_ROW_IDX_W{1'b0}};
      sw1_tag_q   <= {CQF_ABS_W{1'b0}};
      sw1_span_q  <= ULC_SPAN_BASE;
      sw1_valid_q <= 1'b0;
    end else begin
      sweep_row_q <= sweep_row_q + 1'b1;
      sw1_row_q   <= sweep_row_q;
      sw1_tag_q   <= row_tag_q[sweep_row_q];
      sw1_span_q  <= row_span_q[sweep_row_q];
      sw1_valid_q <= row_valid_q[sweep_row_q] && !sw_written_now;
      if (sw1_kill) begin
        row_valid_q[sw1_row_q] <= 1'b0;
      end
      // A disabled stream's rows die at once, so none comes back when it is enabled again.
      for (i = 0; i < CQF_NUM_ROW; i = i + 1) begin
        if (!row_stream_en[i>>2]) begin
          row_valid_q[i] <= 1'b0;
        end
      end
      if (row_write) begin
        row_valid_q[msg_row] <= !rows_off && !msg_off_q;
        row_tag_q[msg_row]   <= msg_aslot;
        row_filter_q[msg_row] <= msg_filter;
        row_span_q[msg_row]   <= {1'b0, msg_ext} + ULC_SPAN_BASE;
        row_occ_q[msg_row]    <= msg_occ;
      end
    end
  end

  // LOOKUP
  // The row's tag and liveness are read with the RAM row, in the request's
  // cycle, in which no row write can happen because the lookup has the port.
  // Liveness is judged on the requested slot, which only counts where it equals
  // the tag, so the age check runs beside the row mux instead of after it.
  reg lk1_valid_q;
  reg lk1_tag_ok_q;
  reg [CQF_SYM_W-1:0] lk1_sym_q;
  reg [3:0] lk1_filter_q;
  reg [ULC_EXT_W-1:0] lk1_ext_q;
  reg lk1_occ_q;
  reg [CQF_MU_W-1:0] lk1_mu_q;

  wire [ULC_SPAN_W-1:0] lk_span = row_span_q[lk_row];
  wire lk_tag_ok = row_live(
      cap_lk_stream,
      row_valid_q[lk_row],
      cap_lk_aslot,
      lk_span,
      row_stream_en,
      time_valid,
      time_sym_aslot
  ) && (row_tag_q[lk_row] == cap_lk_aslot);
  reg rsp_valid_q;
  reg [N-1:0] rsp_mask_q;
  reg [3:0] rsp_filter_q;
  reg [23:0] rsp_offset_q;

  // The jobs of a row with a PRACH occasion count from k + 1 slots after their
  // air time, which is past the end of the occasion; a slot is 15 << (15 - mu)
  // cycles. Only a type 3 section gives a row an extension.
  wire [ULC_EXT_W:0] lk1_slots = {1'b0, lk1_ext_q} + {{ULC_EXT_W{1'b0}}, lk1_occ_q};
  wire [9:0] lk1_slots15 = {lk1_slots, 4'd0} - {4'd0, lk1_slots};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [24:0] lk1_offset_wide = {lk1_slots15, 15'd0} >> lk1_mu_q;  // at most 32 slots at mu 0
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] lk1_offset = lk1_offset_wide[23:0];
  reg [N*CQF_US_W-1:0] rsp_sec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk1_valid_q  <= 1'b0;
      lk1_tag_ok_q <= 1'b0;
      lk1_sym_q    <= {CQF_SYM_W{1'b0}};
      lk1_filter_q <= 4'd0;
      lk1_ext_q    <= {ULC_EXT_W{1'b0}};
      lk1_occ_q    <= 1'b0;
      lk1_mu_q     <= {CQF_MU_W{1'b0}};
    end else begin
      lk1_valid_q <= lk_grant;
      if (lk_grant) begin
        lk1_tag_ok_q <= lk_tag_ok;
        lk1_sym_q    <= cap_lk_symbol;
        lk1_filter_q <= row_filter_q[lk_row];
        lk1_ext_q    <= lk_span[ULC_EXT_W-1:0] - ULC_SPAN_BASE[ULC_EXT_W-1:0];
        lk1_occ_q    <= row_occ_q[lk_row];
        lk1_mu_q     <= cap_lk_stream[CQF_MU_W-1:0];
      end
    end
  end

  reg [N-1:0] lk_mask;
  reg [CQF_SYM_W:0] lk_sym_end;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      lk_sym_end = {1'b0, ram_rdata[i*EW+ULC_EN_SSYM_LO+:CQF_SYM_W]}
          + {1'b0, ram_rdata[i*EW+ULC_EN_NSYM_LO+:CQF_SYM_W]};
      lk_mask[i] = lk1_tag_ok_q && ram_rdata[i*EW+ULC_EN_VALID]
          && (ram_rdata[i*EW+ULC_EN_SSYM_LO+:CQF_SYM_W] <= lk1_sym_q)
          && ({1'b0, lk1_sym_q} < lk_sym_end);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q  <= 1'b0;
      rsp_mask_q   <= {N{1'b0}};
      rsp_filter_q <= 4'd0;
      rsp_offset_q <= 24'd0;
    end else begin
      rsp_valid_q <= lk1_valid_q;
      if (lk1_valid_q) begin
        rsp_mask_q   <= lk_mask;
        rsp_filter_q <= lk1_filter_q;
        rsp_offset_q <= lk1_tag_ok_q ? lk1_offset : 24'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (lk1_valid_q) begin
      for (i = 0; i < N; i = i + 1) begin
        rsp_sec_q[i*CQF_US_W+:CQF_US_W] <= lk_mask[i] ? ram_rdata[i*EW+:CQF_US_W]
            : {CQF_US_W{1'b0}};
      end
    end
  end

  assign rsp_valid  = rsp_valid_q;
  assign rsp_mask   = rsp_mask_q;
  assign rsp_sec    = rsp_sec_q;
  assign rsp_filter = rsp_filter_q;
  assign rsp_offset = rsp_offset_q;

endmodule
