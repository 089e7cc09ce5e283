// Egress frame store: whole frames from the builder, streamed into the crossing.
module cqf_tx_store #(
    parameter integer STORE_DEPTH  = 2048,
    parameter integer STORE_ADDR_W = 11,
    parameter integer MAX_BEATS    = 1128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] time_now_lo,
    input  wire        time_jump,        // the low word did not count by one into this cycle
    // request taken by the builder
    input  wire        req_taken,
    input  wire [ 5:0] req_stream,
    input  wire [31:0] req_dead,
    input  wire [31:0] req_elig,
    output reg         store_room,
    output reg         frame_done,
    output reg         frame_job_last,
    // frames from the builder
    input  wire        bld_eg_valid,
    output wire        bld_eg_ready,
    input  wire [63:0] bld_eg_data,
    input  wire [ 7:0] bld_eg_keep,
    input  wire        bld_eg_last,
    input  wire        bld_eg_job_last,
    // delay frames
    input  wire        dly_valid,
    output wire        dly_ready,
    input  wire [72:0] dly_beat,
    input  wire        dly_send,
    input  wire        dly_hold,
    input  wire        mac_quiet,        // the MAC side takes no new frame
    // tags and the outstanding-frame table
    input  wire [ 7:0] ts_next_tag,
    input  wire        ts_room,
    output wire        start_valid,
    output wire [ 5:0] start_stream,
    output wire [31:0] start_dead,
    // crossing write side
    output wire        xf_valid,
    input  wire        xf_ready,
    output wire [80:0] xf_data,
    input  wire        xf_open
);

  `include "cqf_defs.vh"
  `include "cqf_tx.vh"

  localparam integer PtrW = STORE_ADDR_W + 1;
  localparam integer MetaW = CQF_STREAM_W + 64;
  localparam integer SkidDepth = 4;
  localparam integer SkidAddrW = 2;
  localparam integer RoomCount = STORE_DEPTH - MAX_BEATS;
  localparam [PtrW-1:0] StoreFull = STORE_DEPTH[PtrW-1:0];
  localparam [PtrW-1:0] RoomBeats = RoomCount[PtrW-1:0];
  localparam [CQF_TX_META_ADDR_W:0] MetaFull = CQF_TX_META_DEPTH[CQF_TX_META_ADDR_W:0];
  localparam [SkidAddrW:0] SkidIssue = SkidDepth[SkidAddrW:0] - 1'b1;

  // WRITE SIDE
  reg  [PtrW-1:0] wr_ptr_q;
  reg  [PtrW-1:0] sealed_q;  // end of the last whole frame
  reg  [PtrW-1:0] rd_ptr_q;
  reg             expect_q;  // a requested frame is still arriving

  wire [PtrW-1:0] used = wr_ptr_q - rd_ptr_q;
  wire            bld_beat = bld_eg_valid && bld_eg_ready;

  assign bld_eg_ready = expect_q && (used != StoreFull);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= {PtrW{1'b0}};
      sealed_q       <= {PtrW{1'b0}};
      expect_q       <= 1'b0;
      frame_done     <= 1'b0;
      frame_job_last <= 1'b0;
    end else begin
      frame_done     <= bld_beat && bld_eg_last;
      frame_job_last <= bld_beat && bld_eg_last && bld_eg_job_last;
      if (req_taken) begin
        expect_q <= 1'b1;
      end else if (bld_beat && bld_eg_last) begin
        expect_q <= 1'b0;
      end
      if (bld_beat) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        if (bld_eg_last) begin
          sealed_q <= wr_ptr_q + 1'b1;
        end
      end
    end
  end

  // FRAMES WAITING FOR A START
  wire                        meta_valid;
  wire                        meta_pop;
  wire [           MetaW-1:0] meta_out;
  wire [CQF_TX_META_ADDR_W:0] meta_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        meta_in_ready;  // room is checked before a request
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (MetaW),
      .DEPTH (CQF_TX_META_DEPTH),
      .ADDR_W(CQF_TX_META_ADDR_W)
  ) u_meta (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (req_taken),
      .fifo_in_ready (meta_in_ready),
      .fifo_in_data  ({req_stream, req_dead, req_elig - 32'd1}),
      .fifo_out_valid(meta_valid),
      .fifo_out_ready(meta_pop),
      .fifo_out_data (meta_out),
      .fifo_count    (meta_count)
  );

  // A request is made only when the largest frame fits behind what is
  // stored, so the builder never waits for room in the middle of a frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_room <= 1'b0;
    end else begin
      store_room <= !expect_q && !req_taken && (used <= RoomBeats) && (meta_count != MetaFull);
    end
  end

  // STORE
  wire [CQF_TX_BEAT_W-1:0] ram_rd_data;
  wire                     rd_issue;

  cqf_ram_1r1w #(
      .DEPTH (STORE_DEPTH),
      .WIDTH (CQF_TX_BEAT_W),
      .ADDR_W(STORE_ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (bld_beat),
      .ram_wr_addr(wr_ptr_q[STORE_ADDR_W-1:0]),
      .ram_wr_data({bld_eg_last, bld_eg_keep, bld_eg_data}),
      .ram_rd_en  (rd_issue),
      .ram_rd_addr(rd_ptr_q[STORE_ADDR_W-1:0]),
      .ram_rd_data(ram_rd_data)
  );

  // READ SIDE
  // Only whole frames are read, one beat a cycle into a small skid, so a
  // frame once started reaches the crossing without a pause of its own.
  reg                      inflight_q;
  wire                     skid_valid;
  wire                     skid_ready;
  wire [CQF_TX_BEAT_W-1:0] skid_out;
  wire [      SkidAddrW:0] skid_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     skid_in_ready;  // issue is held back by the count
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_issue = (rd_ptr_q != sealed_q) &&
      ((skid_count + {{SkidAddrW{1'b0}}, inflight_q}) < SkidIssue);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q   <= {PtrW{1'b0}};
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= rd_issue;
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  cqf_fifo #(
      .WIDTH (CQF_TX_BEAT_W),
      .DEPTH (SkidDepth),
      .ADDR_W(SkidAddrW)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (inflight_q),
      .fifo_in_ready (skid_in_ready),
      .fifo_in_data  (ram_rd_data),
      .fifo_out_valid(skid_valid),
      .fifo_out_ready(skid_ready),
      .fifo_out_data (skid_out),
      .fifo_count    (skid_count)
  );

  // ELIGIBLE START
  // The stored frame at the head starts only in a cycle whose local time is
  // at or after its eligible time, whatever the pick saw. The compare is
  // registered against the eligible time less one, and it is void in a
  // cycle where local time did not count by one, in the first cycle after
  // reset and in the cycle after a new head appears.
  wire [31:0] head_elig_m1 = meta_out[31:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] to_elig = time_now_lo - head_elig_m1;  // only the sign is used
  /* verilator lint_on UNUSEDSIGNAL */
  reg         time_ok_q;
  reg         elig_q;
  wire        time_void = !time_ok_q || time_jump;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_ok_q <= 1'b0;
      elig_q    <= 1'b0;
    end else begin
      time_ok_q <= 1'b1;
      elig_q    <= meta_valid && !meta_pop && !to_elig[31];
    end
  end

  // CROSSING
  // A frame starts only with a free entry in the outstanding table. A delay
  // frame that may start goes ahead of the stored frames, which are also
  // held while a launch is near and while the MAC side is quiet. When the
  // crossing closes inside a frame, the rest of that frame is read and
  // dropped, and the next frame starts after it reopens.
  reg                      in_frame_q;
  reg                      in_delay_q;  // the frame in progress is a delay frame
  reg                      drop_q;
  reg  [ CQF_TX_TAG_W-1:0] tag_q;
  wire                     first = !in_frame_q;
  wire                     from_delay = in_frame_q ? in_delay_q : dly_send;
  wire                     src_valid = from_delay ? dly_valid : skid_valid;
  wire [CQF_TX_BEAT_W-1:0] src_beat = from_delay ? dly_beat : skid_out;
  wire                     src_last = src_beat[CQF_TX_BEAT_LAST];
  wire                     ul_start = meta_valid && elig_q && !time_void && !dly_hold && !mac_quiet;
  wire                     src_start = from_delay || ul_start;
  wire                     dropping = drop_q || (in_frame_q && !xf_open);
  wire                     push = xf_valid && xf_ready;

  assign xf_valid = src_valid && xf_open && !dropping && (in_frame_q || (ts_room && src_start));
  assign xf_data = {(first ? ts_next_tag : tag_q), src_beat};
  assign skid_ready = !from_delay && (push || (dropping && skid_valid));
  assign dly_ready = from_delay && (push || (dropping && dly_valid));
  assign start_valid = push && first;
  assign start_stream = from_delay ? CQF_TX_DELAY_STREAM : meta_out[64+:CQF_STREAM_W];
  assign start_dead = from_delay ? 32'd0 : meta_out[32+:32];
  assign meta_pop = start_valid && !from_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      in_delay_q <= 1'b0;
      drop_q     <= 1'b0;
      tag_q      <= {CQF_TX_TAG_W{1'b0}};
    end else begin
      if (dropping && src_valid) begin
        drop_q     <= !src_last;
        in_frame_q <= !src_last;
      end else if (dropping) begin
        drop_q <= 1'b1;
      end else if (push) begin
        in_frame_q <= !src_last;
      end
      if (start_valid) begin
        in_delay_q <= from_delay;
      end
      if (start_valid) begin
        tag_q <= ts_next_tag;
      end
    end
  end

endmodule
