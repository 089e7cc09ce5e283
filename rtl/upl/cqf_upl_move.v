// Byte mover that realigns fragment data and drives the buffer writer port.
module cqf_upl_move (
    input  wire        clk,
    input  wire        rst_n,
    // ops from the resolver
    input  wire        op_valid,
    output reg         op_ready,
    input  wire [76:0] op_data,
    // raw message beats
    input  wire        beat_valid,
    output wire        beat_ready,
    input  wire [73:0] beat_data,
    // buffer writer port
    output reg         upl_wr_open_valid,
    input  wire        upl_wr_open_ready,
    output wire [ 9:0] upl_wr_open_ctx,
    output wire [15:0] upl_wr_open_tag,
    output wire [52:0] upl_wr_open_desc,
    output wire [13:0] upl_wr_open_bytes,
    output wire [31:0] upl_wr_open_sof,
    input  wire        upl_wr_rsp_valid,
    input  wire [ 2:0] upl_wr_rsp_code,
    output reg         upl_wr_data_valid,
    input  wire        upl_wr_data_ready,
    output reg  [63:0] upl_wr_data,
    output wire        upl_wr_data_last,
    output reg         upl_wr_end_valid,
    input  wire        upl_wr_end_ready,
    output wire        upl_wr_end_commit,
    // fragment answers and message end to the resolver
    output wire        frag_valid,
    output wire        frag_admitted,
    output wire [ 8:0] frag_start,
    output wire [ 8:0] frag_num,
    output wire        msg_done,
    output wire        msg_commit,
    // per-message events
    output reg         event_valid,
    input  wire        event_ready,
    output wire [ 5:0] event_stream,
    output wire [ 2:0] event_kind,
    output wire        event_corrupt,
    output wire [97:0] event_counts        // UPL_EV_KINDS counts, nomatch lowest
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] M_IDLE = 3'd0;
  localparam [2:0] M_SKIP = 3'd1;
  localparam [2:0] M_OPEN = 3'd2;
  localparam [2:0] M_RSP = 3'd3;
  localparam [2:0] M_DATA = 3'd4;
  localparam [2:0] M_DRAIN = 3'd5;
  localparam [2:0] M_END = 3'd6;
  localparam [2:0] M_EVENT = 3'd7;

  reg  [ 2:0] state_q;

  // BYTE WINDOW
  reg  [ 3:0] take;
  wire [63:0] head;
  wire [ 4:0] count;
  wire        ended;
  wire        window_ok;
  wire        exhausted = ended && (count == 5'd0);

  cqf_upl_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_in_valid(beat_valid),
      .window_in_ready(beat_ready),
      .window_in_data (beat_data[73:10]),
      .window_in_keep (beat_data[9:2]),
      .window_in_last (beat_data[1]),
      .window_in_ok   (beat_data[0]),
      .window_take    (take),
      .window_done    (msg_done),
      .window_head    (head),
      .window_count   (count),
      .window_ended   (ended),
      .window_ok      (window_ok)
  );

  // MESSAGE AND FRAGMENT STATE
  reg     [  CQF_CTX_W-1:0] ctx_q;
  reg     [           15:0] tag_q;
  reg     [           31:0] sof_q;
  reg     [            2:0] kind_q;
  reg                       corrupt_q;
  reg                       opened_q;  // a fragment was opened in this message
  reg     [ UPL_DESC_W-1:0] desc_q;
  reg     [UPL_BYTES_W-1:0] frag_bytes_q;
  reg     [UPL_BYTES_W-1:0] remain_q;
  reg     [UPL_EVCNT_W-1:0] count_q                                            [0:UPL_EV_KINDS-1];
  wire    [            1:0] op_type = op_data[UPL_OP_TYPE_LO+:2];
  wire    [UPL_BYTES_W-1:0] op_bytes = op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W];
  wire                      commit = window_ok && !corrupt_q;
  integer                   k;

  assign upl_wr_open_ctx = ctx_q;
  assign upl_wr_open_tag = tag_q;
  assign upl_wr_open_desc = desc_q;
  assign upl_wr_open_bytes = frag_bytes_q;
  assign upl_wr_open_sof = sof_q;
  assign upl_wr_data_last = (remain_q <= UPL_BEAT_REMAIN);
  assign upl_wr_end_commit = commit;

  assign frag_valid = (state_q == M_RSP) && upl_wr_rsp_valid;
  assign frag_admitted = (upl_wr_rsp_code == UPL_WR_ADMIT);
  assign frag_start = desc_q[CQF_PRB_W-1:0];
  assign frag_num = desc_q[CQF_PRB_W+:CQF_NUM_PRB_W];
  assign msg_done = (state_q == M_EVENT) && (event_ready || !window_ok);
  assign msg_commit = commit;

  assign event_stream = ctx_q[CQF_CTX_W-1-:CQF_STREAM_W];
  assign event_kind = kind_q;
  assign event_corrupt = corrupt_q;
  genvar g;
  generate
    for (g = 0; g < UPL_EV_KINDS; g = g + 1) begin : g_counts
      assign event_counts[UPL_EVCNT_W*g+:UPL_EVCNT_W] = count_q[g];
    end
  endgenerate

  // BYTES PER CYCLE
  wire [ 3:0] need = (remain_q < UPL_BEAT_REMAIN) ? remain_q[3:0] : UPL_BEAT_REMAIN[3:0];
  wire [ 3:0] avail = (count > UPL_BEAT_COUNT) ? UPL_BEAT_COUNT[3:0] : count[3:0];
  wire [ 3:0] skip_take = (avail < need) ? avail : need;
  wire        data_ready_out = (count >= {1'b0, need}) || ended;
  reg  [63:0] byte_mask;

  always @(*) begin
    for (k = 0; k < UPL_BEAT_BYTES; k = k + 1) begin
      byte_mask[63-8*k-:8] = ((k < need) && (k < count)) ? 8'hff : 8'h00;
    end
  end

  always @(*) begin
    take              = 4'd0;
    op_ready          = 1'b0;
    upl_wr_open_valid = 1'b0;
    upl_wr_data_valid = 1'b0;
    upl_wr_data       = head & byte_mask;
    upl_wr_end_valid  = 1'b0;
    event_valid       = 1'b0;
    case (state_q)
      M_IDLE:  op_ready = 1'b1;
      M_SKIP:  take = skip_take;
      M_OPEN:  upl_wr_open_valid = 1'b1;
      M_DATA: begin
        upl_wr_data_valid = data_ready_out;
        take = (data_ready_out && upl_wr_data_ready) ? skip_take : 4'd0;
      end
      M_DRAIN: take = avail;
      M_END:   upl_wr_end_valid = 1'b1;
      M_EVENT: event_valid = window_ok;
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= M_IDLE;
      ctx_q        <= {CQF_CTX_W{1'b0}};
      tag_q        <= 16'd0;
      sof_q        <= 32'd0;
      kind_q       <= 3'd0;
      corrupt_q    <= 1'b0;
      opened_q     <= 1'b0;
      desc_q       <= {UPL_DESC_W{1'b0}};
      frag_bytes_q <= {UPL_BYTES_W{1'b0}};
      remain_q     <= {UPL_BYTES_W{1'b0}};
      for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
        count_q[k] <= {UPL_EVCNT_W{1'b0}};
      end
    end else begin
      case (state_q)
        M_IDLE: begin
          if (op_valid) begin
            remain_q <= op_bytes;
            case (op_type)
              UPL_OP_BEGIN: begin
                ctx_q     <= op_data[UPL_OB_CTX_LO+:CQF_CTX_W];
                tag_q     <= op_data[UPL_OB_TAG_LO+:16];
                sof_q     <= op_data[UPL_OB_SOF_LO+:32];
                kind_q    <= op_data[UPL_OB_KIND_LO+:3];
                corrupt_q <= 1'b0;
                opened_q  <= 1'b0;
                for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
                  count_q[k] <= {UPL_EVCNT_W{1'b0}};
                end
                state_q <= M_SKIP;
              end
              UPL_OP_SKIP: state_q <= M_SKIP;
              UPL_OP_FRAG: begin
                desc_q       <= op_data[UPL_DESC_W-1:0];
                frag_bytes_q <= op_bytes;
                state_q      <= M_OPEN;
              end
              default: begin
                corrupt_q  <= op_data[UPL_OE_CORRUPT];
                count_q[UPL_EVK_NOMATCH] <= op_data[UPL_OE_NOMATCH_LO+:UPL_EVCNT_W];
                count_q[UPL_EVK_RANGE] <= op_data[UPL_OE_RANGE_LO+:UPL_EVCNT_W];
                count_q[UPL_EVK_DUP] <= op_data[UPL_OE_DUP_LO+:UPL_EVCNT_W];
                state_q    <= M_DRAIN;
              end
            endcase
          end
        end
        M_SKIP: begin
          // Bytes past the message end are counted off without data.
          if (exhausted || (remain_q == {10'd0, skip_take})) begin
            remain_q <= {UPL_BYTES_W{1'b0}};
            state_q  <= M_IDLE;
          end else begin
            remain_q <= remain_q - {10'd0, skip_take};
          end
        end
        M_OPEN: begin
          if (upl_wr_open_ready) begin
            opened_q <= 1'b1;
            state_q  <= M_RSP;
          end
        end
        M_RSP: begin
          if (upl_wr_rsp_valid) begin
            case (upl_wr_rsp_code)
              UPL_WR_NO_BLOCK, UPL_WR_NO_DESC:
              count_q[UPL_EVK_EXHAUST] <= count_q[UPL_EVK_EXHAUST] + 1'b1;
              UPL_WR_CTX_DESC: count_q[UPL_EVK_DESC] <= count_q[UPL_EVK_DESC] + 1'b1;
              UPL_WR_CTX_BUSY: count_q[UPL_EVK_BUSY] <= count_q[UPL_EVK_BUSY] + 1'b1;
              UPL_WR_CTX_SEALED: count_q[UPL_EVK_SEALED] <= count_q[UPL_EVK_SEALED] + 1'b1;
              default: ;
            endcase
            state_q <= (upl_wr_rsp_code == UPL_WR_ADMIT) ? M_DATA : M_SKIP;
          end
        end
        M_DATA: begin
          // A cut message still finishes the fragment, padded with zeros.
          if (upl_wr_data_valid && upl_wr_data_ready) begin
            remain_q <= remain_q - {10'd0, need};
            if (remain_q == {10'd0, need}) begin
              state_q <= M_IDLE;
            end
          end
        end
        M_DRAIN: begin
          if (ended && (count == {1'b0, avail})) begin
            state_q <= opened_q ? M_END : M_EVENT;
          end
        end
        M_END: begin
          if (upl_wr_end_ready) begin
            state_q <= M_EVENT;
          end
        end
        M_EVENT: begin
          if (msg_done) begin
            state_q <= M_IDLE;
          end
        end
        default: state_q <= M_IDLE;
      endcase
    end
  end

endmodule
