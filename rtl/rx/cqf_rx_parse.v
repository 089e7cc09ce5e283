// Radio side of ingress: beat intake, header capture and payload realignment.
module cqf_rx_parse (
    input  wire         clk,
    input  wire         rst_n,
    // crossing read side
    input  wire         afifo_rd_valid,
    output wire         afifo_rd_ready,
    input  wire [154:0] afifo_rd_data,
    input  wire         afifo_rd_open,
    // flow control
    input  wire         parse_room,
    input  wire         chk_start,
    input  wire         chk_commit,
    // arrival conversion
    output wire         conv_in_valid,
    output wire [ 47:0] conv_in_sec,
    output wire [ 31:0] conv_in_ns,
    // header and frame end to the checker
    output reg          hdr_valid,
    output reg  [319:0] hdr_bytes,
    output reg  [ 79:0] hdr_sof,
    output wire         end_valid,
    output wire         end_abort,
    output wire         end_ovf,
    output wire         end_length_bad,
    // payload queue
    output wire         pq_valid,
    output wire [ 73:0] pq_data
);

  `include "cqf_defs.vh"
  `include "cqf_rx.vh"

  localparam integer IdxW = 3;
  localparam [IdxW-1:0] IdxMax = 3'd7;
  localparam integer HdrLastBeat = CQF_RX_HDR_BEATS - 1;
  localparam [IdxW-1:0] IdxHdrLast = HdrLastBeat[IdxW-1:0];
  localparam [IdxW-1:0] IdxType = 3'd2;  // beat that completes the type field
  localparam integer HdrW = 8 * CQF_RX_HDR_BYTES;
  localparam [2:0] PayloadWordsIq = 3'd5;  // byte 22, types 0 and 2, untagged
  localparam [2:0] PayloadWordsDelay = 3'd4;  // byte 18
  localparam [16:0] HdrEnd = 17'd18;  // end of the eCPRI common header, untagged
  localparam [16:0] VlanBytes = 17'd4;

  // CROSSING STATE
  // A MAC-side reset closes the read side of the crossing. Its open flag is
  // delayed here, and a frame in progress is ended with an abort once the
  // flag is seen low, so a beat taken just before the close never commits.
  wire open_seen;

  cqf_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_open (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (afifo_rd_open),
      .sync_out(open_seen)
  );

  // INTAKE
  reg mid_q;  // a frame has started and not ended
  reg token_q;  // checker has taken the last header
  reg [1:0] open_frames_q;  // frames not yet committed
  reg bubble_q;  // idle cycle after every frame end
  reg [IdxW-1:0] next_idx_q;
  reg [CQF_RX_BEAT_CNT_W-1:0] next_beats_q;

  // A frame may start once the checker holds the previous header, and may end
  // once the frame before that has committed. Two frames overlap at most.
  wire ent_last = afifo_rd_data[CQF_RX_ENT_LAST];
  wire none_open = (open_frames_q == 2'd0);
  wire one_open = (open_frames_q <= 2'd1);
  wire may_pop = mid_q ? (!ent_last || one_open) : (token_q && (ent_last ? none_open : one_open));
  wire pop = afifo_rd_valid && open_seen && parse_room && !bubble_q && may_pop;
  wire cut = mid_q && !open_seen && !bubble_q && one_open;
  wire [7:0] ent_keep = afifo_rd_data[CQF_RX_ENT_KEEP_LO+:8];
  reg [63:0] ent_mask;
  integer b;

  assign afifo_rd_ready = pop;

  always @(*) begin
    for (b = 0; b < 8; b = b + 1) begin
      ent_mask[8*b+:8] = {8{ent_keep[b]}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q         <= 1'b0;
      token_q       <= 1'b1;
      open_frames_q <= 2'd0;
      bubble_q      <= 1'b0;
      next_idx_q    <= {IdxW{1'b0}};
      next_beats_q  <= {CQF_RX_BEAT_CNT_W{1'b0}};
    end else begin
      bubble_q <= (pop && ent_last) || cut;
      if (pop && !mid_q) begin
        token_q <= 1'b0;
      end else if (chk_start) begin
        token_q <= 1'b1;
      end
      if ((pop && !mid_q) && !chk_commit) begin
        open_frames_q <= open_frames_q + 2'd1;
      end else if (!(pop && !mid_q) && chk_commit) begin
        open_frames_q <= open_frames_q - 2'd1;
      end
      if (pop) begin
        mid_q        <= !ent_last;
        next_idx_q   <= (!mid_q) ? 3'd1 : ((next_idx_q == IdxMax) ? IdxMax : next_idx_q + 1'b1);
        next_beats_q <= (!mid_q) ? 1 : next_beats_q + 1'b1;
      end else if (cut) begin
        mid_q <= 1'b0;
      end
    end
  end

  // STAGE 1: REGISTERED BEAT
  // The beat fields load from the FIFO head whether or not it is popped, because the pop
  // decision comes too late after the head read. They are only read with valid_s1. The
  // arrival time follows the head until a frame's first beat is popped and holds from
  // then until the checker has taken it.
  reg                         valid_s1;
  reg                         first_s1;
  reg                         last_s1;
  reg                         abort_s1;
  reg                         ovf_s1;
  reg [                 63:0] data_s1;
  reg [                  7:0] keep_s1;
  reg [             IdxW-1:0] idx_s1;
  reg [CQF_RX_BEAT_CNT_W-1:0] beats_s1;  // beats before this one

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
      abort_s1 <= 1'b0;
      ovf_s1   <= 1'b0;
      data_s1  <= 64'd0;
      keep_s1  <= 8'd0;
      idx_s1   <= {IdxW{1'b0}};
      beats_s1 <= {CQF_RX_BEAT_CNT_W{1'b0}};
      hdr_sof  <= {CQF_PTP_W{1'b0}};
    end else begin
      valid_s1 <= pop || cut;
      if (cut) begin
        first_s1 <= 1'b0;
        last_s1  <= 1'b1;
        abort_s1 <= 1'b1;
        ovf_s1   <= 1'b0;
        data_s1  <= 64'd0;
        keep_s1  <= 8'd0;
        idx_s1   <= next_idx_q;
        beats_s1 <= next_beats_q;
      end else if (afifo_rd_valid) begin
        first_s1 <= !mid_q;
        last_s1  <= ent_last;
        abort_s1 <= afifo_rd_data[CQF_RX_ENT_ABORT];
        ovf_s1   <= afifo_rd_data[CQF_RX_ENT_OVF];
        data_s1  <= afifo_rd_data[CQF_RX_ENT_DATA_LO+:64] & ent_mask;
        keep_s1  <= ent_keep;
        idx_s1   <= mid_q ? next_idx_q : {IdxW{1'b0}};
        beats_s1 <= mid_q ? next_beats_q : {CQF_RX_BEAT_CNT_W{1'b0}};
      end
      if (!mid_q && token_q && afifo_rd_valid) begin
        hdr_sof <= afifo_rd_data[CQF_RX_ENT_SOF_LO+:CQF_PTP_W];
      end
    end
  end

  assign conv_in_valid = valid_s1 && first_s1;
  assign conv_in_sec   = hdr_sof[CQF_PTP_NS_W+:CQF_PTP_SEC_W];
  assign conv_in_ns    = hdr_sof[0+:CQF_PTP_NS_W];

  // HEADER CAPTURE
  reg     [HdrW-1:0] hdr_next;
  integer            slot;

  always @(*) begin
    hdr_next = first_s1 ? {HdrW{1'b0}} : hdr_bytes;
    for (slot = 0; slot < CQF_RX_HDR_BEATS; slot = slot + 1) begin
      if (idx_s1 == slot[IdxW-1:0]) begin
        hdr_next[HdrW-64-64*slot+:64] = data_s1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
      hdr_bytes <= {HdrW{1'b0}};
    end else begin
      hdr_valid <= valid_s1 && ((idx_s1 == IdxHdrLast) || (last_s1 && (idx_s1 < IdxHdrLast)));
      if (valid_s1 && (idx_s1 <= IdxHdrLast)) begin
        hdr_bytes <= hdr_next;
      end
    end
  end

  // PAYLOAD OFFSET
  // The payload starts at byte 18, 22 or 26, so it sits two or six bytes
  // into beat 2 or 3 and the realigner needs only those two shifts.
  wire vlan_now = (hdr_bytes[HdrW-8*12-1-:16] == CQF_ETHERTYPE_VLAN);
  wire [7:0] type_now = vlan_now ? data_s1[63-8*3-:8] : hdr_bytes[HdrW-8*15-1-:8];
  wire [2:0] ofs_now = ((type_now == CQF_ECPRI_DELAY) ? PayloadWordsDelay : PayloadWordsIq) +
      {2'd0, vlan_now};  // in 4-byte words, plus two bytes
  reg [1:0] start_q;  // beat holding the first payload byte
  reg shift_six_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q     <= 2'd2;
      shift_six_q <= 1'b1;
    end else if (valid_s1 && (idx_s1 == IdxType)) begin
      start_q     <= ofs_now[2:1];
      shift_six_q <= ofs_now[0];
    end
  end

  // REALIGN
  reg [47:0] prev_q;  // bytes 2 to 7 of the previous beat
  wire past_start = (idx_s1 > {1'b0, start_q});
  wire at_start = (idx_s1 == {1'b0, start_q});
  wire [63:0] join_data = shift_six_q ? {prev_q[15:0], data_s1[63:16]} :
      {prev_q[47:0], data_s1[63:48]};
  wire [7:0] join_keep = shift_six_q ? {2'b11, keep_s1[7:2]} : {6'b111111, keep_s1[7:6]};
  wire [63:0] tail_data = shift_six_q ? {data_s1[15:0], 48'd0} : {data_s1[47:0], 16'd0};
  wire [7:0] tail_keep = shift_six_q ? {keep_s1[1:0], 6'd0} : {keep_s1[5:0], 2'd0};
  wire tail_left = shift_six_q ? keep_s1[1] : keep_s1[5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= 48'd0;
    end else if (valid_s1) begin
      prev_q <= data_s1[47:0];
    end
  end

  // STAGE 2: QUEUE ENTRY AND FRAME END
  reg                         push_s2;
  reg                         end_s2;  // this entry ends the frame
  reg [                 63:0] data_s2;
  reg [                  7:0] keep_s2;
  reg                         frame_end_s2;
  reg                         abort_s2;
  reg                         ovf_s2;
  reg [CQF_RX_BYTE_CNT_W-1:0] bytes_s2;
  reg                         tail_s2;  // a flush beat follows this entry
  reg                         flush_q;
  reg [                 63:0] flush_data_q;
  reg [                  7:0] flush_keep_q;
  reg                         flush_ok_q;
  reg [                  3:0] ones;

  always @(*) begin
    ones = 4'd0;
    for (b = 0; b < 8; b = b + 1) begin
      ones = ones + {3'd0, keep_s1[b]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s2      <= 1'b0;
      end_s2       <= 1'b0;
      data_s2      <= 64'd0;
      keep_s2      <= 8'd0;
      frame_end_s2 <= 1'b0;
      abort_s2     <= 1'b0;
      ovf_s2       <= 1'b0;
      bytes_s2     <= {CQF_RX_BYTE_CNT_W{1'b0}};
      tail_s2      <= 1'b0;
      flush_q      <= 1'b0;
      flush_data_q <= 64'd0;
      flush_keep_q <= 8'd0;
    end else begin
      push_s2      <= 1'b0;
      end_s2       <= 1'b0;
      tail_s2      <= 1'b0;
      frame_end_s2 <= valid_s1 && last_s1;
      flush_q      <= push_s2 && tail_s2;
      if (valid_s1 && last_s1) begin
        abort_s2 <= abort_s1;
        ovf_s2   <= ovf_s1;
        bytes_s2 <= {beats_s1, 3'd0} + {{(CQF_RX_BYTE_CNT_W - 4) {1'b0}}, ones};
      end
      if (valid_s1 && past_start) begin
        push_s2      <= 1'b1;
        end_s2       <= last_s1 && !tail_left;
        data_s2      <= join_data;
        keep_s2      <= join_keep;
        tail_s2      <= last_s1 && tail_left;
        flush_data_q <= tail_data;
        flush_keep_q <= tail_keep;
      end else if (valid_s1 && at_start && last_s1) begin
        push_s2 <= 1'b1;
        end_s2  <= 1'b1;
        data_s2 <= tail_data;
        keep_s2 <= tail_keep;
      end else if (valid_s1 && last_s1) begin
        push_s2 <= 1'b1;
        end_s2  <= 1'b1;
        data_s2 <= 64'd0;
        keep_s2 <= 8'd0;
      end
    end
  end

  // LENGTH CHECK
  wire vlan_s2 = (hdr_bytes[HdrW-8*12-1-:16] == CQF_ETHERTYPE_VLAN);
  wire [15:0] psize_s2 = vlan_s2 ? hdr_bytes[HdrW-8*20-1-:16] : hdr_bytes[HdrW-8*16-1-:16];
  wire [CQF_RX_BYTE_CNT_W:0] need_s2 = {1'b0, psize_s2} + HdrEnd + (vlan_s2 ? VlanBytes : 17'd0);
  wire length_bad_s2 = (need_s2 > {1'b0, bytes_s2});
  wire ok_s2 = !abort_s2 && !length_bad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_ok_q <= 1'b0;
    end else if (frame_end_s2) begin
      flush_ok_q <= ok_s2;
    end
  end

  assign end_valid = frame_end_s2;
  assign end_abort = abort_s2;
  assign end_ovf = ovf_s2;
  assign end_length_bad = length_bad_s2;

  assign pq_valid = push_s2 || flush_q;
  assign pq_data        = flush_q ? {flush_ok_q, 1'b1, flush_keep_q, flush_data_q} :
      {ok_s2 && end_s2, end_s2, keep_s2, data_s2};

endmodule
