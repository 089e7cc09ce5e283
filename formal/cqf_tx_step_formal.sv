module cqf_tx_step_formal #(
    parameter int LEAD         = 128,
    parameter int GRACE        = 16,
    parameter int CONV_LAT     = 6,
    parameter int STORE_DEPTH  = 16,
    parameter int STORE_ADDR_W = 4,
    parameter int MAX_BEATS    = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tod_valid,
    input logic [63:0] tod_word,
    input logic        mac_quiet,
    input logic        req_taken,
    input logic [ 5:0] req_stream,
    input logic [31:0] req_dead,
    input logic [31:0] req_elig,
    input logic        bld_eg_valid,
    input logic [63:0] bld_eg_data,
    input logic [ 7:0] bld_eg_keep,
    input logic        bld_eg_last,
    input logic        bld_eg_job_last,
    input logic        owd_eg_valid,
    input logic [63:0] owd_eg_data,
    input logic [ 7:0] owd_eg_keep,
    input logic        owd_eg_last,
    input logic        owd_eg_launch,
    input logic [31:0] owd_eg_at,
    input logic        owd_hold_valid,
    input logic [31:0] owd_hold_at,
    input logic        time_step,
    input logic [ 7:0] ts_next_tag,
    input logic        ts_room,
    input logic        xf_ready,
    input logic        xf_open
);

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // SERVO
  // A word is captured exactly LEAD cycles before its pps, with no other
  // capture or pps in between. The converter's output is taken as the word
  // itself, delivered CONV_LAT cycles after the capture.
  localparam int CountW = 9;
  localparam logic [CountW-1:0] CountTop = CountW'(LEAD + GRACE + 1);

  logic [CountW-1:0] since_cap_q;  // cycles since the capture, saturating
  logic              cap_seen_q;
  logic [      63:0] word_q;
  logic              pps;
  logic              tod_new;

  assign pps = cap_seen_q && (since_cap_q == CountW'(LEAD));
  assign tod_new = cap_seen_q && (since_cap_q == CountW'(CONV_LAT));

  always_comb begin
    if (tod_valid) assume (!cap_seen_q || since_cap_q >= CountW'(LEAD));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_cap_q <= '0;
      cap_seen_q  <= 1'b0;
    end else if (tod_valid) begin
      since_cap_q <= CountW'(1);
      cap_seen_q  <= 1'b1;
    end else if (cap_seen_q && since_cap_q != CountTop) begin
      since_cap_q <= since_cap_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tod_valid) word_q <= tod_word;
  end

  // LOCAL TIME
  // As the time base counts it, loading the word in the cycle after the pps.
  // The counting flag is registered from the next value, as the unit does.
  logic [63:0] now_q;
  logic [63:0] now_next;
  logic        aligned_q;
  logic        jump_q;

  assign now_next = pps ? word_q : now_q + 64'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q     <= '0;
      aligned_q <= 1'b0;
      jump_q    <= 1'b0;
    end else begin
      now_q  <= now_next;
      jump_q <= (now_next[31:0] != now_q[31:0] + 32'd1);
      if (pps) aligned_q <= 1'b1;
    end
  end

  // REFERENCE STEP
  // Whether the pending pps moves local time, from plain 64-bit sums.
  logic [63:0] expect_q;  // local time after the pps if it does not step
  logic        ref_step;

  always_ff @(posedge clk) begin
    if (tod_valid) expect_q <= now_q + 64'(LEAD + 1);
  end

  assign ref_step = !aligned_q || (word_q != expect_q);

  // DESIGN
  logic hold_egress;

  cqf_time_hold #(
      .LEAD (LEAD),
      .GRACE(GRACE)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .tod_valid  (tod_valid),
      .tod_new    (tod_new),
      .tod_cyc    (word_q),
      .pps        (pps),
      .aligned    (aligned_q),
      .now        (now_q),
      .hold_egress(hold_egress)
  );

  logic        egress_quiet;
  logic        owd_eg_ready;
  logic        dly_valid;
  logic        dly_ready;
  logic [72:0] dly_beat;
  logic        dly_send;
  logic        dly_launch;
  logic        dly_hold;
  logic        dly_discard;

  assign egress_quiet = mac_quiet || hold_egress;

  cqf_tx_dly u_dly (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_now_lo   (now_q[31:0]),
      .time_jump     (jump_q),
      .time_step     (time_step),
      .owd_eg_valid  (owd_eg_valid),
      .owd_eg_ready  (owd_eg_ready),
      .owd_eg_data   (owd_eg_data),
      .owd_eg_keep   (owd_eg_keep),
      .owd_eg_last   (owd_eg_last),
      .owd_eg_launch (owd_eg_launch),
      .owd_eg_at     (owd_eg_at),
      .dly_valid     (dly_valid),
      .dly_ready     (dly_ready),
      .dly_beat      (dly_beat),
      .dly_send      (dly_send),
      .dly_launch    (dly_launch),
      .dly_hold      (dly_hold),
      .dly_discard   (dly_discard),
      .owd_hold_valid(owd_hold_valid),
      .owd_hold_at   (owd_hold_at),
      .mac_quiet     (egress_quiet)
  );

  logic        store_room;
  logic        frame_done;
  logic        frame_job_last;
  logic        bld_eg_ready;
  logic        start_valid;
  logic [ 5:0] start_stream;
  logic [31:0] start_dead;
  logic        xf_valid;
  logic [80:0] xf_data;

  cqf_tx_store #(
      .STORE_DEPTH (STORE_DEPTH),
      .STORE_ADDR_W(STORE_ADDR_W),
      .MAX_BEATS   (MAX_BEATS)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_now_lo    (now_q[31:0]),
      .time_jump      (jump_q),
      .req_taken      (req_taken),
      .req_stream     (req_stream),
      .req_dead       (req_dead),
      .req_elig       (req_elig),
      .store_room     (store_room),
      .frame_done     (frame_done),
      .frame_job_last (frame_job_last),
      .bld_eg_valid   (bld_eg_valid),
      .bld_eg_ready   (bld_eg_ready),
      .bld_eg_data    (bld_eg_data),
      .bld_eg_keep    (bld_eg_keep),
      .bld_eg_last    (bld_eg_last),
      .bld_eg_job_last(bld_eg_job_last),
      .dly_valid      (dly_valid),
      .dly_ready      (dly_ready),
      .dly_beat       (dly_beat),
      .dly_send       (dly_send),
      .dly_hold       (dly_hold),
      .mac_quiet      (egress_quiet),
      .ts_next_tag    (ts_next_tag),
      .ts_room        (ts_room),
      .start_valid    (start_valid),
      .start_stream   (start_stream),
      .start_dead     (start_dead),
      .xf_valid       (xf_valid),
      .xf_ready       (xf_ready),
      .xf_data        (xf_data),
      .xf_open        (xf_open)
  );

  // BUILDER
  logic [3:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_q <= 4'd0;
    else if (bld_eg_valid && bld_eg_ready) beats_q <= bld_eg_last ? 4'd0 : beats_q + 1'b1;
  end

  always_comb begin
    if (req_taken) assume (store_room && req_stream != 6'd63);
    if (bld_eg_valid && beats_q == 4'(MAX_BEATS - 1)) assume (bld_eg_last);
  end

  // NO START BEFORE A STEP
  // No frame, uplink or delay, starts into the crossing from 8 cycles after
  // a capture whose pps steps up to the pps itself. With the first beat at
  // the MAC port at most 64 cycles after the start, every frame started
  // before the hold has reached the port before local time moves.
  logic in_hold_window;

  assign in_hold_window = cap_seen_q && ref_step && (since_cap_q >= CountW'(8))
      && (since_cap_q <= CountW'(LEAD));

  always_comb begin
    if (rst_n && start_valid) assert (!in_hold_window);
    if (rst_n && start_valid) assert (!egress_quiet);
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) cover (start_valid && cap_seen_q && ref_step && since_cap_q == CountW'(7));
    if (rst_n) cover (start_valid && cap_seen_q && ref_step && since_cap_q == CountW'(LEAD + 1));
    if (rst_n) cover (start_valid && cap_seen_q && !ref_step && since_cap_q == CountW'(LEAD));
    if (rst_n) cover (start_valid && dly_launch && cap_seen_q && since_cap_q == CountW'(7));
  end

  // STEPS TO INDUCTION
  // The hold's pipeline and counter follow the servo's count.
  always_comb begin
    if (rst_n) begin
      assert (since_cap_q <= CountTop && cap_seen_q == (since_cap_q != '0));
      assert (u_hold.check_q == (cap_seen_q && since_cap_q == CountW'(CONV_LAT + 1)));
      if (!cap_seen_q) assert (u_hold.due_q == '0);
      if (cap_seen_q && since_cap_q <= CountW'(LEAD + GRACE)) begin
        assert (u_hold.due_q == 9'(LEAD + GRACE) - 9'(since_cap_q));
      end
      if (cap_seen_q && since_cap_q > CountW'(LEAD + GRACE)) assert (u_hold.due_q == '0);
      if (cap_seen_q && since_cap_q >= CountW'(2)) assert (u_hold.pps_next_q == expect_q);
      if (cap_seen_q && since_cap_q >= CountW'(3) && since_cap_q <= CountW'(LEAD)) begin
        assert (u_hold.same_q == {word_q[63:48] == expect_q[63:48], word_q[47:32] == expect_q[47:32],
                                  word_q[31:16] == expect_q[31:16], word_q[15:0] == expect_q[15:0]});
      end
      if (!cap_seen_q || since_cap_q < CountW'(8) || since_cap_q > CountW'(LEAD)) begin
        assert (!u_hold.hold_q);
      end
      if (in_hold_window) assert (u_hold.hold_q);
    end
  end

endmodule
