// Capture front end: port arbitration, packet resolution, whole-packet checks and the section lookup.
module cqf_ulp_cap_in (
    input  wire          clk,
    input  wire          rst_n,
    // FFT port
    input  wire          fft_tvalid,
    output wire          fft_tready,
    input  wire [ 127:0] fft_tdata,
    input  wire          fft_tlast,
    input  wire [   5:0] fft_stream,
    input  wire [   7:0] fft_frame,
    input  wire [   3:0] fft_subframe,
    input  wire [   3:0] fft_slot,
    input  wire [   3:0] fft_symbol,
    input  wire [   8:0] fft_prb,
    // PRACH port
    input  wire          prach_tvalid,
    output wire          prach_tready,
    input  wire [ 127:0] prach_tdata,
    input  wire          prach_tlast,
    input  wire [   5:0] prach_stream,
    input  wire [   7:0] prach_frame,
    input  wire [   3:0] prach_subframe,
    input  wire [   3:0] prach_slot,
    input  wire [   3:0] prach_symbol,
    input  wire [   8:0] prach_prb,
    // time base and configuration
    input  wire [  63:0] time_now,
    input  wire          time_valid,
    input  wire [  31:0] time_frame_start,    // low word
    input  wire [   7:0] time_frame_id,
    input  wire [  15:0] time_frame_cnt,      // low bits
    input  wire [  63:0] cfg_stream_ul_en,
    input  wire [ 575:0] cfg_stream_ul_nprb,
    // section lookup
    output wire          cap_lk_valid,
    input  wire          cap_lk_ready,
    output wire [   5:0] cap_lk_stream,
    output wire [  15:0] cap_lk_aslot,
    output wire [   3:0] cap_lk_symbol,
    input  wire          ulc_lk_rsp_valid,
    input  wire [  31:0] ulc_lk_rsp_mask,
    input  wire [1599:0] ulc_lk_rsp_sec,
    input  wire [   3:0] ulc_lk_rsp_filter,
    input  wire [  23:0] ulc_lk_rsp_offset,
    // beats, packets and their sections to the selector
    output wire          beat_valid,
    input  wire          beat_ready,
    output wire [ 138:0] beat_data,
    output wire          pkt_valid,
    input  wire          pkt_ready,
    output wire [ 115:0] pkt_data,
    output wire          sec_valid,
    input  wire          sec_ready,
    output wire [1659:0] sec_data             // {offset, filterIndex, mask, entries}
);

  `include "cqf_defs.vh"
  `include "cqf_win.vh"
  `include "cqf_ulp.vh"
  `include "cqf_ul.vh"

  localparam integer AUX_W = 6 + 32 + 1 + 9 + 1 + 1 + 8 + 4 + 4 + 4;
  localparam integer LKQ_W = ULP_PK_W + CQF_ABS_W;
  localparam integer SEC_W = 24 + 4 + 32 + 32 * CQF_US_W;
  localparam [ULP_PKT_AW:0] PKT_LIMIT = ULP_PKT_DEPTH[ULP_PKT_AW:0];
  localparam [ULP_SECQ_AW+1:0] SECQ_LIMIT = ULP_SECQ_DEPTH[ULP_SECQ_AW+1:0];

  // PORT ARBITRATION
  // A packet holds its port until its tlast beat. Between packets the port not
  // served last wins when both wait.
  reg in_pkt_q;
  reg sel_q;  // 1 when PRACH holds the input
  reg last_prach_q;  // PRACH was served last
  reg [ULP_PKT_AW:0] inflight_q;  // packets taken and not yet looked up
  wire beatq_ready;
  wire aux_ready;

  wire pick_prach = in_pkt_q ? sel_q : (prach_tvalid && (!fft_tvalid || !last_prach_q));
  wire src_valid = pick_prach ? prach_tvalid : fft_tvalid;
  wire src_last = pick_prach ? prach_tlast : fft_tlast;
  wire first_room = (inflight_q != PKT_LIMIT) && aux_ready;
  reg live_q;  // out of reset, so no beat is taken while in it
  wire src_ready = live_q && beatq_ready && (in_pkt_q || first_room);
  wire take = src_valid && src_ready;
  wire take_first = take && !in_pkt_q;

  assign fft_tready   = !pick_prach && src_ready;
  assign prach_tready = pick_prach && src_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pkt_q     <= 1'b0;
      sel_q        <= 1'b0;
      last_prach_q <= 1'b0;
    end else if (take) begin
      in_pkt_q <= !src_last;
      sel_q    <= pick_prach;
      if (take_first) begin
        last_prach_q <= pick_prach;
      end
    end
  end

  // SELECTED PORT
  wire [127:0] src_data = pick_prach ? prach_tdata : fft_tdata;
  wire [8:0] src_prb = pick_prach ? prach_prb : fft_prb;
  wire [5:0] src_stream = pick_prach ? prach_stream : fft_stream;
  wire [7:0] src_frame = pick_prach ? prach_frame : fft_frame;
  wire [3:0] src_subframe = pick_prach ? prach_subframe : fft_subframe;
  wire [3:0] src_slot = pick_prach ? prach_slot : fft_slot;
  wire [3:0] src_symbol = pick_prach ? prach_symbol : fft_symbol;

  // BEAT QUEUE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_BEATQ_AW:0] beatq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (ULP_BT_W),
      .DEPTH (ULP_BEATQ_DEPTH),
      .ADDR_W(ULP_BEATQ_AW)
  ) u_beatq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (take),
      .fifo_in_ready (beatq_ready),
      .fifo_in_data  ({src_last, !in_pkt_q, src_prb, src_data}),
      .fifo_out_valid(beat_valid),
      .fifo_out_ready(beat_ready),
      .fifo_out_data (beat_data),
      .fifo_count    (beatq_count)
  );

  // FIRST BEAT FIELDS
  wire [1:0] src_mu = src_stream[CQF_MU_W-1:0];
  wire [3:0] slot_limit = 4'd1 << src_mu;
  wire src_bad = (src_subframe > 4'd9) || (src_slot >= slot_limit) ||
      (src_symbol >= CQF_SYM_PER_SLOT[3:0]) || (src_mu == 2'd3);
  wire src_en = cfg_stream_ul_en[src_stream];
  wire [8:0] src_nprb = cfg_stream_ul_nprb[CQF_NUM_PRB_W*src_stream+:CQF_NUM_PRB_W];
  wire [AUX_W-1:0] aux_in = {
    src_symbol,
    src_slot,
    src_subframe,
    src_frame,
    time_valid,
    src_bad,
    src_nprb,
    src_en,
    time_now[31:0],
    src_stream
  };

  // RESOLUTION
  wire res_valid;
  wire [65:0] res_result;

  cqf_win_resolve u_resolve (
      .clk               (clk),
      .rst_n             (rst_n),
      .res_in_valid      (take_first),
      .res_in_mu         (src_mu),
      .res_in_plane      (CQF_WIN_PLANE_NONE),
      .res_in_arrival    (time_now),
      .res_in_frame      (src_frame),
      .res_in_subframe   (src_subframe),
      .res_in_slot       ({2'b00, src_slot}),
      .res_in_symbol     ({2'b00, src_symbol}),
      .res_in_wset_active(160'd0),
      .res_in_wset_prev  (160'd0),
      .res_in_wset_switch(64'd0),
      .res_in_frame_start(time_frame_start),
      .res_in_frame_id   (time_frame_id),
      .res_in_frame_cnt  (time_frame_cnt),
      .res_in_time_valid (time_valid),
      .res_out_valid     (res_valid),
      .res_out_result    (res_result)
  );

  // The resolver has no backpressure, so the first-beat fields wait beside it
  // and the packet credit keeps room for every result.
  wire                aux_valid;
  wire [   AUX_W-1:0] aux_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_PKT_AW:0] aux_count;
  wire                aux_valid_unused = aux_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (AUX_W),
      .DEPTH (ULP_PKT_DEPTH),
      .ADDR_W(ULP_PKT_AW)
  ) u_aux (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (take_first),
      .fifo_in_ready (aux_ready),
      .fifo_in_data  (aux_in),
      .fifo_out_valid(aux_valid),
      .fifo_out_ready(res_valid),
      .fifo_out_data (aux_out),
      .fifo_count    (aux_count)
  );

  // WHOLE-PACKET CHECKS
  // Each stream keeps the air time of its last captured symbol, and a packet
  // must be strictly after it as a signed 32-bit difference. Disabling the
  // stream forgets it, and so does the sweep below once it is far from local
  // time. The table is read one stage ahead of the compare, so a write made
  // in the cycle of that read is taken from the write register instead.
  // The verdict is registered in stage 2 before it sets the valid flag, and
  // the table is written a cycle later again from the write register,
  // because the compare and the write enables of all 64 rows do not fit one
  // cycle. The compare takes the two writes not yet in the table from those
  // registers, with their stream matches found a stage ahead. A read in the
  // cycle of a table write takes the write register's value.
  reg [AUX_W-1:0] aux_s1;
  reg [65:0] res_s1;
  reg valid_s1;
  reg [31:0] read_air_s1;
  reg read_valid_s1;
  reg match_s2_s1;  // the stage 2 write is of this stream
  reg match_wrote_s1;  // the write register is of this stream
  reg write_s2;
  reg [5:0] stream_s2;
  reg [31:0] air_s2;
  reg wrote_q;
  reg [5:0] wrote_stream_q;
  reg [31:0] wrote_air_q;

  reg [31:0] last_air_q[0:CQF_NUM_STREAM-1];
  reg [CQF_NUM_STREAM-1:0] last_valid_q;
  wire [5:0] res_stream = aux_out[0+:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= res_valid;
    end
  end

  always @(posedge clk) begin
    aux_s1 <= aux_out;
    res_s1 <= res_result;
    read_air_s1   <= (wrote_q && (wrote_stream_q == res_stream)) ? wrote_air_q : last_air_q[res_stream];
    read_valid_s1 <= last_valid_q[res_stream];
    match_s2_s1 <= (aux_s1[0+:6] == res_stream);
    match_wrote_s1 <= (stream_s2 == res_stream);
  end

  wire [5:0] aux_stream = aux_s1[0+:6];
  wire [31:0] aux_sof = aux_s1[6+:32];
  wire aux_en = aux_s1[38];
  wire [8:0] aux_nprb = aux_s1[39+:9];
  wire aux_bad = aux_s1[48];
  wire aux_time_valid = aux_s1[49];
  wire [7:0] aux_frame = aux_s1[50+:8];
  wire [3:0] aux_subframe = aux_s1[58+:4];
  wire [3:0] aux_slot = aux_s1[62+:4];
  wire [3:0] aux_symbol = aux_s1[66+:4];

  wire [15:0] res_sym = res_s1[CQF_WR_ABS_SYM_LO+:CQF_ABS_W];
  wire [15:0] res_slot = res_s1[CQF_WR_ABS_SLOT_LO+:CQF_ABS_W];
  wire [31:0] res_air = res_s1[CQF_WR_AIR_LO+:CQF_WIN_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] res_verdict_unused = res_s1[CQF_WR_VERDICT_LO+:2];  // no window here
  /* verilator lint_on UNUSEDSIGNAL */

  // The distance to each candidate last symbol is formed on its own, and the
  // forward picks among the results, so no write decision stands in front of
  // the subtraction.
  wire forward_s2 = write_s2 && match_s2_s1;
  wire forward_wrote = wrote_q && match_wrote_s1;
  wire [31:0] since_s2 = res_air - air_s2;
  wire [31:0] since_wrote = res_air - wrote_air_q;
  wire [31:0] since_read = res_air - read_air_s1;
  wire not_after_s2 = since_s2[31] || (since_s2 == 32'd0);
  wire not_after_wrote = since_wrote[31] || (since_wrote == 32'd0);
  wire not_after_read = read_valid_s1 && (since_read[31] || (since_read == 32'd0));
  wire not_after = forward_s2 ? not_after_s2 : forward_wrote ? not_after_wrote : not_after_read;
  wire drop = aux_bad || !aux_time_valid || !aux_en || not_after;
  wire write = valid_s1 && !drop;
  integer s;

  // AGE SWEEP
  // One stream a cycle, so each is seen every 64 cycles. A last symbol whose
  // air time is 2^28 cycles or more from local time, either way, is
  // forgotten. Without this a stream left idle past the range of the signed
  // compare above, or moved past it by a ToD step, would drop its captures.
  // A write to the stream while its row is in the sweep cancels the clear.
  localparam [3:0] AgeNear = 4'h0;
  localparam [3:0] AgeNearBefore = 4'hF;

  reg [5:0] sweep_q;
  reg [5:0] sweep_stream_s1;
  reg [31:0] sweep_air_s1;
  reg sweep_hit_s1;
  reg [5:0] sweep_stream_s2;
  reg sweep_stale_s2;
  reg sweep_hit_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] sweep_age = time_now[31:0] - sweep_air_s1;  // only the top bits are used
  /* verilator lint_on UNUSEDSIGNAL */
  wire sweep_far = (sweep_age[31:28] != AgeNear) && (sweep_age[31:28] != AgeNearBefore);
  wire        sweep_write_s0 = (write_s2 && (stream_s2 == sweep_q)) ||
      (wrote_q && (wrote_stream_q == sweep_q));
  wire        sweep_write_s1 = (write_s2 && (stream_s2 == sweep_stream_s1)) ||
      (wrote_q && (wrote_stream_q == sweep_stream_s1));

  always @(posedge clk) begin
    sweep_stream_s1 <= sweep_q;
    sweep_air_s1    <= last_air_q[sweep_q];
    sweep_stream_s2 <= sweep_stream_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q        <= 6'd0;
      sweep_hit_s1   <= 1'b0;
      sweep_stale_s2 <= 1'b0;
      sweep_hit_s2   <= 1'b0;
    end else begin
      sweep_q        <= sweep_q + 1'b1;
      sweep_hit_s1   <= sweep_write_s0;
      sweep_stale_s2 <= sweep_far;
      sweep_hit_s2   <= sweep_hit_s1 || sweep_write_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q   <= {CQF_NUM_STREAM{1'b0}};
      write_s2       <= 1'b0;
      stream_s2      <= 6'd0;
      air_s2         <= 32'd0;
      wrote_q        <= 1'b0;
      wrote_stream_q <= 6'd0;
      wrote_air_q    <= 32'd0;
      for (s = 0; s < CQF_NUM_STREAM; s = s + 1) begin
        last_air_q[s] <= 32'd0;
      end
    end else begin
      write_s2  <= write;
      stream_s2 <= aux_stream;
      air_s2    <= res_air;
      wrote_q   <= write_s2;
      last_valid_q <= last_valid_q & cfg_stream_ul_en;
      if (sweep_stale_s2 && !sweep_hit_s2) begin
        last_valid_q[sweep_stream_s2] <= 1'b0;
      end
      if (write_s2) begin
        last_valid_q[stream_s2] <= 1'b1;
        wrote_stream_q          <= stream_s2;
        wrote_air_q             <= air_s2;
      end
      if (wrote_q) begin
        last_air_q[wrote_stream_q] <= wrote_air_q;
      end
    end
  end

  wire [ULP_PK_W-1:0] pkt_record = {
    aux_nprb,
    aux_symbol,
    aux_slot,
    aux_subframe,
    aux_frame,
    aux_sof,
    res_air,
    res_sym,
    aux_stream,
    drop
  };

  // LOOKUP QUEUE
  wire lkq_valid;
  wire lkq_ready;
  wire [LKQ_W-1:0] lkq_out;
  wire lkq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_PKT_AW:0] lkq_count;
  wire lkq_ready_unused = lkq_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (LKQ_W),
      .DEPTH (ULP_PKT_DEPTH),
      .ADDR_W(ULP_PKT_AW)
  ) u_lkq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (valid_s1),
      .fifo_in_ready (lkq_ready),
      .fifo_in_data  ({res_slot, pkt_record}),
      .fifo_out_valid(lkq_valid),
      .fifo_out_ready(lkq_pop),
      .fifo_out_data (lkq_out),
      .fifo_count    (lkq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {(ULP_PKT_AW + 1) {1'b0}};
    end else begin
      inflight_q <= inflight_q + {{ULP_PKT_AW{1'b0}}, take_first} - {{ULP_PKT_AW{1'b0}}, lkq_pop};
    end
  end

  // LOOKUP
  // A request goes out only while its answer has a free place, because answers
  // cannot be held back. Requests leave through a skid register, so that ulc
  // indexes its row flags from flops, and one counts as out from the time it
  // enters the skid.
  reg [ULP_SECQ_AW+1:0] lk_out_q;
  wire [ULP_SECQ_AW:0] secq_count;
  wire secq_in_ready;
  wire pktq_in_ready;
  wire [ULP_PK_W-1:0] lkq_pkt = lkq_out[ULP_PK_W-1:0];
  wire lkq_drop = lkq_pkt[ULP_PK_DROP];
  wire lk_room = (lk_out_q + {1'b0, secq_count}) < SECQ_LIMIT;
  wire lk_send = lkq_valid && !lkq_drop && pktq_in_ready && lk_room;
  wire lk_skid_ready;
  wire lk_push = lk_send && lk_skid_ready;
  wire [CQF_ABS_W+CQF_STREAM_W+3:0] lk_request = {
    lkq_out[ULP_PK_W+:CQF_ABS_W],
    lkq_pkt[ULP_PK_STREAM_LO+:CQF_STREAM_W],
    lkq_pkt[ULP_PK_SYMID_LO+:4]
  };

  assign lkq_pop = lk_push || (lkq_valid && lkq_drop && pktq_in_ready);

  cqf_skid #(
      .WIDTH(CQF_ABS_W + CQF_STREAM_W + 4)
  ) u_lk_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (lk_send),
      .skid_in_ready (lk_skid_ready),
      .skid_in_data  (lk_request),
      .skid_out_valid(cap_lk_valid),
      .skid_out_ready(cap_lk_ready),
      .skid_out_data ({cap_lk_aslot, cap_lk_stream, cap_lk_symbol})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_out_q <= {(ULP_SECQ_AW + 2) {1'b0}};
    end else begin
      lk_out_q <= lk_out_q + {{(ULP_SECQ_AW + 1) {1'b0}}, lk_push}
                  - {{(ULP_SECQ_AW + 1) {1'b0}}, ulc_lk_rsp_valid};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_PKT_AW:0] pktq_count;
  wire secq_in_ready_unused = secq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (ULP_PK_W),
      .DEPTH (ULP_PKT_DEPTH),
      .ADDR_W(ULP_PKT_AW)
  ) u_pktq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (lkq_pop),
      .fifo_in_ready (pktq_in_ready),
      .fifo_in_data  (lkq_pkt),
      .fifo_out_valid(pkt_valid),
      .fifo_out_ready(pkt_ready),
      .fifo_out_data (pkt_data),
      .fifo_count    (pktq_count)
  );

  cqf_fifo #(
      .WIDTH (SEC_W),
      .DEPTH (ULP_SECQ_DEPTH),
      .ADDR_W(ULP_SECQ_AW)
  ) u_secq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ulc_lk_rsp_valid),
      .fifo_in_ready (secq_in_ready),
      .fifo_in_data  ({ulc_lk_rsp_offset, ulc_lk_rsp_filter, ulc_lk_rsp_mask, ulc_lk_rsp_sec}),
      .fifo_out_valid(sec_valid),
      .fifo_out_ready(sec_ready),
      .fifo_out_data (sec_data),
      .fifo_count    (secq_count)
  );

endmodule
