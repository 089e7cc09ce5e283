// Egress timestamp matching against the outstanding-frame table, and its counter events.
module cqf_tx_ts (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        xf_open,
    // frames handed to the crossing
    input  wire        start_valid,
    input  wire [ 5:0] start_stream,
    input  wire [31:0] start_dead,
    output wire [ 7:0] ts_next_tag,
    output wire        ts_room,
    output wire [ 7:0] ts_oldest,
    output wire [ 7:0] ts_count,
    // timestamps of delay frames
    output wire        dts_hit,
    output wire [ 7:0] dts_hit_tag,
    output wire [79:0] dts_hit_ts,
    input  wire        dly_discard,
    // records from the MAC side
    input  wire        xt_valid,
    output wire        xt_ready,
    input  wire [89:0] xt_data,
    // counter events
    output wire        tx_ev_valid,
    input  wire        tx_ev_ready,
    output wire [10:0] tx_ev_id,
    output wire [ 7:0] tx_ev_inc
);

  `include "cqf_defs.vh"
  `include "cqf_tx.vh"

  localparam integer TagW = CQF_TX_TAG_W;
  localparam integer IdxW = CQF_TX_OUTST_W;
  localparam integer PipeW = 1 + 1 + 8 + CQF_STREAM_W + 32;  // {sent, unknown, lost, stream, dead}
  localparam integer Stages = 5;  // conversion latency
  localparam integer RoomCount = CQF_TX_BN_DEPTH - Stages - 6;  // s0, s6, s7, the loss count, room_q
  localparam [TagW-1:0] OutstFull = CQF_TX_OUTST[TagW-1:0];
  localparam [CQF_TX_BN_ADDR_W:0] BnRoom = RoomCount[CQF_TX_BN_ADDR_W:0];

  // OUTSTANDING FRAMES
  // Tags are handed out in order and resolved in order, so the table is a
  // ring from the oldest unresolved tag to the next tag.
  reg  [           TagW-1:0] oldest_q;
  reg  [           TagW-1:0] next_q;
  reg  [ CQF_TX_OUTST*6-1:0] stream_q;
  reg  [CQF_TX_OUTST*32-1:0] dead_q;
  reg  [                7:0] pending_lost_q;  // lost to a crossing reset, not yet queued
  reg                        free_q;  // the ring has a free entry
  wire [           TagW-1:0] count = next_q - oldest_q;

  assign ts_next_tag = next_q;
  assign ts_room     = free_q;
  assign ts_oldest   = oldest_q;
  assign ts_count    = count;

  // The entry at next_q is written in every cycle with room, not only on a
  // start, so the start, which comes late, does not reach the enables of the
  // table. The entry joins the table only when next_q passes it, and the last
  // write before then is the start's.
  always @(posedge clk) begin
    if (ts_room) begin
      stream_q[next_q[IdxW-1:0]*6+:6] <= start_stream;
      dead_q[next_q[IdxW-1:0]*32+:32] <= start_dead;
    end
  end

  // RECORD
  // A record is registered before it is matched, because the crossing's
  // read mux and the first stage of the converter do not fit in one cycle.
  // A timestamp resolves its own tag and passes over every older one. It
  // matches only a frame that the MAC side has started. A missing timestamp
  // reported by the MAC side resolves its tag and every older one as lost,
  // unless a timestamp got there first. A record still held when the
  // crossing closes is dropped, because its frames are counted by the close.
  reg                    room_q;
  reg                    bundle_valid_s7;
  reg                    rec_valid_q;
  reg  [CQF_TX_XT_W-1:0] rec_q;
  wire                   push_pending = !bundle_valid_s7 && (pending_lost_q != 8'd0);
  wire                   rec_pop = xt_valid && xt_ready;
  wire                   rec_due = rec_q[CQF_TX_XT_DUE];
  wire [       TagW-1:0] rec_tag = rec_q[CQF_TX_XT_TAG_LO+:TagW];
  wire [       TagW-1:0] rec_behind = rec_tag - oldest_q;
  wire                   rec_known = rec_due || rec_q[CQF_TX_XT_KNOWN];
  wire                   rec_hit = rec_known && (rec_behind < count);
  wire [       TagW-1:0] rec_after = rec_tag + 1'b1;
  wire [            7:0] rec_lost = rec_due ? rec_after - oldest_q : rec_behind;
  wire                   rec_keep = rec_valid_q && xf_open && (rec_hit || !rec_due);
  wire                   rec_delay = (stream_q[rec_tag[IdxW-1:0]*6+:6] == CQF_TX_DELAY_STREAM);

  assign dts_hit     = rec_keep && rec_hit && !rec_due && rec_delay;
  assign dts_hit_tag = rec_tag;
  assign dts_hit_ts  = rec_q[CQF_TX_XT_NS_LO+:CQF_PTP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_pop;
    end
  end

  always @(posedge clk) begin
    if (rec_pop) begin
      rec_q <= xt_data;
    end
  end

  assign xt_ready = xf_open && room_q;

  // A hit always frees at least one entry, and a start is only taken with
  // room, so the room flag is set by a hit, cleared by a start into the last
  // entry and kept otherwise. The count after the hit is never formed.
  wire rec_resolve = rec_valid_q && rec_hit;
  wire last_entry = (count == OutstFull - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q       <= {TagW{1'b0}};
      next_q         <= {TagW{1'b0}};
      pending_lost_q <= 8'd0;
      free_q         <= 1'b1;
    end else if (!xf_open) begin
      oldest_q       <= {TagW{1'b0}};
      next_q         <= {TagW{1'b0}};
      pending_lost_q <= (push_pending ? 8'd0 : pending_lost_q) + count + {7'd0, dly_discard};
      free_q         <= 1'b1;
    end else begin
      free_q <= rec_resolve || (start_valid ? !last_entry : free_q);
      if (start_valid) begin
        next_q <= next_q + 1'b1;
      end
      if (rec_resolve) begin
        oldest_q <= rec_after;
      end
      pending_lost_q <= (push_pending ? 8'd0 : pending_lost_q) + {7'd0, dly_discard};
    end
  end

  // CONVERSION
  // Deadlines are compared on the low word. The valid bit runs alongside the
  // record pipeline and is only checked against it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     conv_out_valid;
  wire    [CQF_TIME_W-1:0] conv_out_cyc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      Stages:1] valid_p;
  reg     [     PipeW-1:0] rec_p          [1:Stages];
  integer                  k;

  cqf_ns2cyc u_ns2cyc (
      .clk           (clk),
      .rst_n         (rst_n),
      .conv_in_valid (rec_keep && !rec_due),
      .conv_in_sec   (rec_q[CQF_TX_XT_SEC_LO+:CQF_PTP_SEC_W]),
      .conv_in_ns    (rec_q[CQF_TX_XT_NS_LO+:CQF_PTP_NS_W]),
      .conv_out_valid(conv_out_valid),
      .conv_out_cyc  (conv_out_cyc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p <= {Stages{1'b0}};
    end else begin
      valid_p <= {valid_p[Stages-1:1], rec_keep};
    end
  end

  always @(posedge clk) begin
    rec_p[1] <= {
      rec_hit && !rec_due,
      !rec_hit && !rec_due,
      rec_hit ? rec_lost : 8'd0,
      stream_q[rec_tag[IdxW-1:0]*6+:6],
      dead_q[rec_tag[IdxW-1:0]*32+:32]
    };
    for (k = 2; k <= Stages; k = k + 1) begin
      rec_p[k] <= rec_p[k-1];
    end
  end

  // LATENESS
  // The difference is registered before its sign and zero test, which
  // together with the subtraction miss the clock. It is kept as its low half
  // with the borrow, and its high half for both borrows, which the borrow
  // picks in the test.
  reg valid_s6;
  reg [16:0] ahead_low_s6;  // egress time minus deadline
  reg [15:0] ahead_high_s6;
  reg [15:0] ahead_high_borrow_s6;
  reg [CQF_TX_BN_W-1:0] fields_s6;
  reg [CQF_TX_BN_W-1:0] bundle_s7;
  wire [PipeW-1:0] rec_s5 = rec_p[Stages];
  wire sent_s6 = fields_s6[CQF_TX_BN_SENT];
  wire [15:0] ahead_high = ahead_low_s6[16] ? ahead_high_borrow_s6 : ahead_high_s6;
  wire                   late_s6 = sent_s6 && !ahead_high[15] &&
      ((ahead_high != 16'd0) || (ahead_low_s6[15:0] != 16'd0));
  wire delay_s5 = (rec_s5[32+:CQF_STREAM_W] == CQF_TX_DELAY_STREAM);
  wire sent_s5 = rec_s5[PipeW-1] && !delay_s5;
  reg empty_s7;  // a delay frame's own timestamp, which goes to owd only

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6        <= 1'b0;
      bundle_valid_s7 <= 1'b0;
    end else begin
      valid_s6        <= valid_p[Stages];
      bundle_valid_s7 <= valid_s6;
    end
  end

  always @(posedge clk) begin
    ahead_low_s6 <= {1'b0, conv_out_cyc[15:0]} - {1'b0, rec_s5[15:0]};
    ahead_high_s6 <= conv_out_cyc[31:16] - rec_s5[31:16];
    ahead_high_borrow_s6 <= conv_out_cyc[31:16] - rec_s5[31:16] - 16'd1;
    fields_s6 <= {rec_s5[32+:CQF_STREAM_W], 1'b0, sent_s5, rec_s5[PipeW-2], rec_s5[38+:8]};
    bundle_s7 <= fields_s6 | {{(CQF_TX_BN_W - CQF_TX_BN_LATE - 1) {1'b0}}, late_s6, {CQF_TX_BN_LATE{1'b0}}};
    empty_s7 <= !sent_s6 && !fields_s6[CQF_TX_BN_UNKNOWN] && (fields_s6[CQF_TX_BN_LOST_LO+:8] == 8'd0);
  end

  // EVENT BUNDLES
  // A record is taken only while the bundle queue can hold every record in
  // flight behind it and the reset loss count, so the pipeline never stalls.
  wire bn_push = (bundle_valid_s7 && !empty_s7) || push_pending;
  wire [      CQF_TX_BN_W-1:0] bn_in = bundle_valid_s7 ? bundle_s7 :
      {{(CQF_TX_BN_W - 8) {1'b0}}, pending_lost_q};
  wire bn_valid;
  wire bn_pop;
  wire [CQF_TX_BN_W-1:0] bn_out;
  wire [CQF_TX_BN_ADDR_W:0] bn_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire bn_in_ready;  // room is reserved ahead, see room_q
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= (bn_count <= BnRoom);
    end
  end

  cqf_fifo #(
      .WIDTH (CQF_TX_BN_W),
      .DEPTH (CQF_TX_BN_DEPTH),
      .ADDR_W(CQF_TX_BN_ADDR_W)
  ) u_bundles (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (bn_push),
      .fifo_in_ready (bn_in_ready),
      .fifo_in_data  (bn_in),
      .fifo_out_valid(bn_valid),
      .fifo_out_ready(bn_pop),
      .fifo_out_data (bn_out),
      .fifo_count    (bn_count)
  );

  // EVENTS
  // Each bundle gives its events in the order lost, unknown, sent, late, and
  // every bundle has at least one.
  reg [3:0] done_q;
  wire [3:0] want = {
    bn_out[CQF_TX_BN_LATE],
    bn_out[CQF_TX_BN_SENT],
    bn_out[CQF_TX_BN_UNKNOWN],
    bn_out[CQF_TX_BN_LOST_LO+:8] != 8'd0
  } & ~done_q;
  wire [3:0] pick = want & (~want + 1'b1);
  wire [5:0] ev_stream = bn_out[CQF_TX_BN_STREAM_LO+:CQF_STREAM_W];
  wire ev_take = tx_ev_valid && tx_ev_ready;

  assign tx_ev_valid = bn_valid;
  assign bn_pop = ev_take && (want == pick);
  assign tx_ev_id = pick[0] ? {CQF_PLANE_GLOBAL, CQF_CG_TX_LOST} :
      pick[1] ? {CQF_PLANE_GLOBAL, CQF_CG_TX_TS_UNKNOWN} :
      pick[2] ? {CQF_PLANE_ULC, ev_stream, CQF_CK_UL_SENT} : {CQF_PLANE_ULC, ev_stream, CQF_CK_UL_LATE};
  assign tx_ev_inc = pick[0] ? bn_out[CQF_TX_BN_LOST_LO+:8] : 8'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 4'd0;
    end else if (bn_pop) begin
      done_q <= 4'd0;
    end else if (ev_take) begin
      done_q <= done_q | pick;
    end
  end

endmodule
