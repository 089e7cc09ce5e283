// Byte mover that opens fragments ahead of their data and drives the buffer writer port.
module cqf_upl_move (
    input  wire        clk,
    input  wire        rst_n,
    // ops from the resolver
    input  wire        op_valid,
    output wire        op_ready,
    input  wire [108:0] op_data,
    // raw message beats
    input  wire        beat_valid,
    output wire        beat_ready,
    input  wire [73:0] beat_data,
    // buffer writer port
    output wire        upl_wr_open_valid,
    input  wire        upl_wr_open_ready,
    output wire [ 9:0] upl_wr_open_ctx,
    output wire [15:0] upl_wr_open_tag,
    output wire [52:0] upl_wr_open_desc,
    output wire [13:0] upl_wr_open_bytes,
    output wire [31:0] upl_wr_open_sof,
    output wire [31:0] upl_wr_open_release,
    input  wire        upl_wr_rsp_valid,
    input  wire [ 2:0] upl_wr_rsp_code,
    output wire        upl_wr_data_valid,
    input  wire        upl_wr_data_ready,
    output wire [63:0] upl_wr_data,
    output wire        upl_wr_data_last,
    output reg         upl_wr_end_valid,
    input  wire        upl_wr_end_ready,
    output wire        upl_wr_end_commit,
    // fragment answers and message end to the resolver
    output wire        frag_valid,
    output wire        frag_admitted,
    output wire [ 8:0] frag_start,
    output wire [ 8:0] frag_num,
    output wire        frag_par,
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

  localparam [2:0] D_IDLE = 3'd0;
  localparam [2:0] D_SKIP = 3'd1;
  localparam [2:0] D_DATA = 3'd2;
  localparam [2:0] D_WAIT = 3'd3;
  localparam [2:0] D_END = 3'd4;
  localparam [2:0] D_EVENT = 3'd5;
  localparam integer FRAG_POS_W = 2 * CQF_PRB_W;  // {numPrb, startPrb}
  localparam integer MSG_W = CQF_STREAM_W + 4 + 3 * UPL_EVCNT_W;  // {stream, kind, corrupt, counts}

  // OPEN STAGE
  // The open stage keeps its own message registers, so the next message opens while
  // the data stage still ends the one before. Its first open waits until that end has
  // been taken, because an end closes every fragment opened since the end before.
  wire [1:0] op_type = op_data[UPL_OP_TYPE_LO+:2];
  wire [UPL_BYTES_W-1:0] op_bytes = op_data[UPL_OP_BYTES_LO+:UPL_BYTES_W];
  wire op_frag = (op_type == UPL_OP_FRAG);
  wire op_begin = (op_type == UPL_OP_BEGIN);
  wire op_end = (op_type == UPL_OP_END);
  wire queue_in_ready;
  wire queue_out_valid;
  wire queue_out_ready;
  wire [UPL_QUEUE_W-1:0] queue_out_data;
  wire msg_in_ready;
  reg [2:0] state_q;
  reg [UPL_FLIGHT_ADDR_W:0] flight_q;
  reg [CQF_CTX_W-1:0] open_ctx_q;
  reg [15:0] open_tag_q;
  reg [31:0] open_sof_q;
  reg [31:0] open_release_q;
  reg [2:0] open_kind_q;
  reg open_par_q;  // toggles with every message
  reg open_opened_q;  // the message opened a fragment
  reg end_owed_q;  // an end is still due before the next open
  wire flight_room = (flight_q != UPL_FLIGHT_DEPTH[UPL_FLIGHT_ADDR_W:0]);
  wire open_free = queue_in_ready && flight_room && !end_owed_q;
  wire op_hold = op_end && !msg_in_ready;
  wire open_take = upl_wr_open_valid && upl_wr_open_ready;
  wire op_take = op_valid && op_ready;
  wire end_take = upl_wr_end_valid && upl_wr_end_ready;

  assign upl_wr_open_valid = op_valid && op_frag && open_free;
  assign op_ready = queue_in_ready && !op_hold && (!op_frag || (open_free && upl_wr_open_ready));
  assign upl_wr_open_ctx = open_ctx_q;
  assign upl_wr_open_tag = open_tag_q;
  assign upl_wr_open_desc = op_data[UPL_DESC_W-1:0];
  assign upl_wr_open_bytes = op_bytes;
  assign upl_wr_open_sof = open_sof_q;
  assign upl_wr_open_release = open_release_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ctx_q    <= {CQF_CTX_W{1'b0}};
      open_tag_q    <= 16'd0;
      open_sof_q    <= 32'd0;
      open_release_q <= 32'd0;
      open_kind_q   <= 3'd0;
      open_par_q    <= 1'b0;
      open_opened_q <= 1'b0;
      end_owed_q    <= 1'b0;
    end else begin
      if (op_take && op_begin) begin
        open_ctx_q    <= op_data[UPL_OB_CTX_LO+:CQF_CTX_W];
        open_tag_q    <= op_data[UPL_OB_TAG_LO+:16];
        open_sof_q    <= op_data[UPL_OB_SOF_LO+:32];
        open_release_q <= op_data[UPL_OB_RELEASE_LO+:32];
        open_kind_q   <= op_data[UPL_OB_KIND_LO+:3];
        open_par_q    <= !open_par_q;
        open_opened_q <= 1'b0;
      end
      if (open_take) begin
        open_opened_q <= 1'b1;
      end
      if (op_take && op_end && open_opened_q) begin
        end_owed_q <= 1'b1;
      end else if (end_take) begin
        end_owed_q <= 1'b0;
      end
    end
  end

  // FIFO status that the flight limit makes redundant
  /* verilator lint_off UNUSEDSIGNAL */
  wire answer_in_ready;
  wire answer_out_valid;
  wire verdict_in_ready;
  wire [UPL_QUEUE_ADDR_W:0] queue_count;
  wire [UPL_FLIGHT_ADDR_W:0] answer_count;
  wire [UPL_FLIGHT_ADDR_W:0] verdict_count;
  wire msg_out_valid;  // a message record waits for every end entry
  wire [UPL_MSG_ADDR_W:0] msg_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The application header of a begin op is skipped like any other header, and only a
  // fragment carries a lead.
  wire [1:0] queue_type = op_begin ? UPL_OP_SKIP : op_type;
  wire [UPL_HDR_LEN_W-1:0] queue_lead = op_frag ? op_data[UPL_OP_LEAD_LO+:UPL_HDR_LEN_W]
      : {UPL_HDR_LEN_W{1'b0}};

  cqf_fifo #(
      .WIDTH (UPL_QUEUE_W),
      .DEPTH (UPL_QUEUE_DEPTH),
      .ADDR_W(UPL_QUEUE_ADDR_W)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (op_take),
      .fifo_in_ready (queue_in_ready),
      .fifo_in_data  ({queue_type, queue_lead, op_bytes}),
      .fifo_out_valid(queue_out_valid),
      .fifo_out_ready(queue_out_ready),
      .fifo_out_data (queue_out_data),
      .fifo_count    (queue_count)
  );

  // MESSAGE RECORDS, open stage to data stage
  wire [MSG_W-1:0] msg_out_data;
  wire msg_corrupt = msg_out_data[3*UPL_EVCNT_W];

  cqf_fifo #(
      .WIDTH (MSG_W),
      .DEPTH (UPL_MSG_DEPTH),
      .ADDR_W(UPL_MSG_ADDR_W)
  ) u_msg (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(op_take && op_end),
      .fifo_in_ready(msg_in_ready),
      .fifo_in_data({
        open_ctx_q[CQF_CTX_W-1-:CQF_STREAM_W],
        open_kind_q,
        op_data[UPL_OE_CORRUPT],
        op_data[UPL_OE_DUP_LO+:UPL_EVCNT_W],
        op_data[UPL_OE_RANGE_LO+:UPL_EVCNT_W],
        op_data[UPL_OE_NOMATCH_LO+:UPL_EVCNT_W]
      }),
      .fifo_out_valid(msg_out_valid),
      .fifo_out_ready(msg_done),
      .fifo_out_data(msg_out_data),
      .fifo_count(msg_count)
  );

  // ANSWERS IN OPEN ORDER
  wire [FRAG_POS_W:0] answer_out_data;
  wire verdict_out_valid;
  wire verdict_out_ready;
  wire [2:0] verdict_out_code;
  wire verdict_take;
  wire verdict_bypass;

  cqf_fifo #(
      .WIDTH (FRAG_POS_W + 1),
      .DEPTH (UPL_FLIGHT_DEPTH),
      .ADDR_W(UPL_FLIGHT_ADDR_W)
  ) u_answer (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (open_take),
      .fifo_in_ready (answer_in_ready),
      .fifo_in_data  ({open_par_q, op_data[FRAG_POS_W-1:0]}),
      .fifo_out_valid(answer_out_valid),
      .fifo_out_ready(upl_wr_rsp_valid),
      .fifo_out_data (answer_out_data),
      .fifo_count    (answer_count)
  );

  // An answer that finds its fragment waiting at the head of the data stage goes there
  // directly, so the first beat leaves in the answer's cycle.
  cqf_fifo #(
      .WIDTH (3),
      .DEPTH (UPL_FLIGHT_DEPTH),
      .ADDR_W(UPL_FLIGHT_ADDR_W)
  ) u_verdict (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (upl_wr_rsp_valid && !verdict_bypass),
      .fifo_in_ready (verdict_in_ready),
      .fifo_in_data  (upl_wr_rsp_code),
      .fifo_out_valid(verdict_out_valid),
      .fifo_out_ready(verdict_out_ready),
      .fifo_out_data (verdict_out_code),
      .fifo_count    (verdict_count)
  );

  assign frag_valid = upl_wr_rsp_valid;
  assign frag_admitted = (upl_wr_rsp_code == UPL_WR_ADMIT);
  assign frag_start = answer_out_data[CQF_PRB_W-1:0];
  assign frag_num = answer_out_data[CQF_PRB_W+:CQF_NUM_PRB_W];
  assign frag_par = answer_out_data[FRAG_POS_W];

  // BYTE WINDOW
  reg  [              5:0] take;
  wire [             63:0] head;
  wire [              5:0] count;
  wire                     ended;
  wire                     window_ok;
  wire                     exhausted = ended && (count == 6'd0);
  wire [              5:0] position;
  wire [              5:0] first;
  wire [             63:0] first_hot = 64'd1 << first;
  wire                     room;
  reg  [UPL_HDR_LEN_W-1:0] lead_q;  // header bytes ahead of the fragment's first beat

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
      .window_room    (room),
      .window_done    (msg_done),
      .window_first   (first_hot),
      .window_position(position),
      .window_head    (head),
      .window_count   (count),
      .window_ended   (ended),
      .window_ok      (window_ok)
  );

  // DATA STAGE
  reg [UPL_BYTES_W-1:0] remain_q;
  reg [3:0] need_q;  // remaining bytes, capped at one beat
  reg last_q;  // the rest fits in one beat
  reg opened_q;  // the message opened a fragment
  reg [UPL_EVCNT_W-1:0] refused_q[0:3];  // exhaust, desc, busy, sealed
  wire commit = window_ok && !msg_corrupt;
  wire [1:0] next_type = queue_out_data[UPL_QUEUE_W-1-:2];
  wire [UPL_HDR_LEN_W-1:0] next_lead = queue_out_data[UPL_BYTES_W+:UPL_HDR_LEN_W];
  wire [UPL_BYTES_W-1:0] next_bytes = queue_out_data[UPL_BYTES_W-1:0];
  integer k;

  // VERDICT OF THE NEXT FRAGMENT
  // A fragment takes its verdict when it is loaded, or in D_WAIT if the answer has not
  // come by then.
  wire waiting = (state_q == D_WAIT);
  wire verdict_here = verdict_out_valid || upl_wr_rsp_valid;
  wire [2:0] verdict_code = verdict_out_valid ? verdict_out_code : upl_wr_rsp_code;
  wire verdict_admitted = (verdict_code == UPL_WR_ADMIT);
  wire load_frag;
  wire load_verdict = load_frag && !waiting && verdict_here;
  assign verdict_take = (waiting && verdict_here) || load_verdict;
  assign verdict_bypass = verdict_take && !verdict_out_valid;
  assign verdict_out_ready = verdict_take && verdict_out_valid;
  wire refuse = verdict_take && !verdict_admitted;
  wire refuse_waiting = waiting && verdict_here && !verdict_admitted;
  wire data_phase = (state_q == D_DATA) || (waiting && verdict_here && verdict_admitted);

  assign upl_wr_end_commit = commit;
  assign msg_done = (state_q == D_EVENT) && (event_ready || !window_ok);
  assign msg_commit = commit;

  assign event_stream = msg_out_data[MSG_W-1-:CQF_STREAM_W];
  assign event_kind = msg_out_data[3*UPL_EVCNT_W+1+:3];
  assign event_corrupt = msg_corrupt;
  assign event_counts = {
    refused_q[3], refused_q[2], refused_q[1], refused_q[0], msg_out_data[3*UPL_EVCNT_W-1:0]
  };

  // BYTES PER CYCLE
  // A fragment's first beat is read past its lead, so the header goes in the same cycle.
  wire [ 3:0] need = need_q;
  wire [ 3:0] avail = (count > UPL_BEAT_COUNT) ? UPL_BEAT_COUNT[3:0] : count[3:0];
  wire [ 3:0] skip_take = (avail < need) ? avail : need;
  wire [ 5:0] lead_need = {3'd0, lead_q} + {2'd0, need};
  wire        data_ready_out = (count >= lead_need) || ended;
  wire [ 5:0] data_take = (count < lead_need) ? count : lead_need;
  reg         move_valid;
  wire        move_ready;
  reg  [63:0] move_data;
  wire        move_take = move_valid && move_ready;
  reg  [63:0] byte_mask;

  assign first = position + {3'd0, lead_q};

  // WINDOW ROOM
  // The room after the take is worked out per state from registers, so the skid's ready
  // and the buffer's answer are its only late terms. Past 24 bytes in the window a data
  // beat has all its bytes and takes its lead and need exactly.
  wire [5:0] need_room = {2'd0, need_q} + UPL_WIN_ROOM;
  wire [5:0] lead_need_room = lead_need + UPL_WIN_ROOM;
  assign room = (count <= UPL_WIN_ROOM) || (state_q == D_END)
      || ((state_q == D_SKIP) && (count <= need_room))
      || (data_phase && move_ready && (count <= lead_need_room));

  // A cut message pads the fragment with zeros.
  wire [ 5:0] count_past_lead = (count > {3'd0, lead_q}) ? count - {3'd0, lead_q} : 6'd0;

  always @(*) begin
    for (k = 0; k < UPL_BEAT_BYTES; k = k + 1) begin
      byte_mask[63-8*k-:8] = ((k < need) && (k < count_past_lead)) ? 8'hff : 8'h00;
    end
  end

  // The next op is loaded in the cycle the current one finishes, so fragments follow each
  // other without a gap. A fragment waits for its answer in D_WAIT.
  wire skip_done = exhausted || (last_q && (need_q == skip_take));
  wire data_done = move_take && last_q;
  wire op_free = (state_q == D_IDLE) || ((state_q == D_SKIP) && skip_done) ||
      (data_phase && data_done);
  wire load = op_free && queue_out_valid;
  assign load_frag = load && (next_type == UPL_OP_FRAG);

  assign queue_out_ready = load;

  always @(*) begin
    take             = 6'd0;
    move_valid       = 1'b0;
    move_data        = head & byte_mask;
    upl_wr_end_valid = 1'b0;
    event_valid      = 1'b0;
    if (data_phase) begin
      move_valid = data_ready_out;
      take = (data_ready_out && move_ready) ? data_take : 6'd0;
    end
    case (state_q)
      D_SKIP:  take = {2'd0, skip_take};
      D_END: begin
        take = count;
        upl_wr_end_valid = ended && opened_q && !upl_wr_data_valid;
      end
      D_EVENT: event_valid = window_ok;
      default: ;
    endcase
  end

  // The buffer's write ready is taken through a skid register, so it never reaches the
  // window shift. The end waits until the skid has drained.
  cqf_skid #(
      .WIDTH(65)
  ) u_data_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (move_valid),
      .skid_in_ready (move_ready),
      .skid_in_data  ({last_q, move_data}),
      .skid_out_valid(upl_wr_data_valid),
      .skid_out_ready(upl_wr_data_ready),
      .skid_out_data ({upl_wr_data_last, upl_wr_data})
  );

  // NEXT BYTE COUNT
  reg [UPL_BYTES_W-1:0] remain_next;

  always @(*) begin
    remain_next = remain_q;
    // A refused fragment is skipped together with its lead.
    if (load) begin
      remain_next = (load_verdict && !verdict_admitted) ? next_bytes + {11'd0, next_lead} :
          next_bytes;
    end else if (refuse_waiting) begin
      remain_next = remain_q + {11'd0, lead_q};
    end else if (state_q == D_SKIP) begin
      remain_next = exhausted ? {UPL_BYTES_W{1'b0}} : remain_q - {10'd0, skip_take};
    end else if (data_phase && move_take) begin
      // A cut message still finishes the fragment, padded with zeros.
      remain_next = remain_q - {10'd0, need};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_q <= {UPL_BYTES_W{1'b0}};
      need_q   <= 4'd0;
      last_q   <= 1'b1;
      lead_q   <= {UPL_HDR_LEN_W{1'b0}};
    end else begin
      if (load) begin
        lead_q <= (load_frag && !(load_verdict && !verdict_admitted)) ? next_lead
            : {UPL_HDR_LEN_W{1'b0}};
      end else if (move_take || refuse_waiting) begin
        lead_q <= {UPL_HDR_LEN_W{1'b0}};
      end
      remain_q <= remain_next;
      need_q   <= (remain_next < UPL_BEAT_REMAIN) ? remain_next[3:0] : UPL_BEAT_REMAIN[3:0];
      last_q   <= (remain_next <= UPL_BEAT_REMAIN);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= D_IDLE;
    end else begin
      case (state_q)
        D_WAIT: begin
          if (verdict_here) begin
            state_q <= verdict_admitted ? D_DATA : D_SKIP;
          end
        end
        D_END: begin
          if (ended && (!opened_q || end_take)) begin
            state_q <= D_EVENT;
          end
        end
        D_EVENT: begin
          if (msg_done) begin
            state_q <= D_IDLE;
          end
        end
        default: ;
      endcase

      if (op_free) begin
        state_q <= D_IDLE;
      end
      if (load) begin
        case (next_type)
          UPL_OP_SKIP: state_q <= D_SKIP;
          UPL_OP_FRAG: state_q <= !load_verdict ? D_WAIT : (verdict_admitted ? D_DATA : D_SKIP);
          default:     state_q <= D_END;
        endcase
      end
    end
  end

  // FLIGHT COUNT AND REFUSALS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= {(UPL_FLIGHT_ADDR_W + 1) {1'b0}};
      opened_q <= 1'b0;
      for (k = 0; k < 4; k = k + 1) begin
        refused_q[k] <= {UPL_EVCNT_W{1'b0}};
      end
    end else begin
      flight_q <= flight_q + {{UPL_FLIGHT_ADDR_W{1'b0}}, open_take}
          - {{UPL_FLIGHT_ADDR_W{1'b0}}, verdict_take};

      if (msg_done) begin
        opened_q <= 1'b0;
        for (k = 0; k < 4; k = k + 1) begin
          refused_q[k] <= {UPL_EVCNT_W{1'b0}};
        end
      end else begin
        if (load_frag) begin
          opened_q <= 1'b1;
        end
        if (refuse) begin
          case (verdict_code)
            UPL_WR_NO_BLOCK, UPL_WR_NO_DESC: refused_q[0] <= refused_q[0] + 1'b1;
            UPL_WR_CTX_DESC: refused_q[1] <= refused_q[1] + 1'b1;
            UPL_WR_CTX_BUSY: refused_q[2] <= refused_q[2] + 1'b1;
            UPL_WR_CTX_SEALED: refused_q[3] <= refused_q[3] + 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

endmodule
