module cqf_tx_room_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        xf_open,
    input logic        start_valid,
    input logic [ 5:0] start_stream,
    input logic [31:0] start_dead,
    input logic        dly_discard,
    input logic        xt_valid,
    input logic [89:0] xt_data,
    input logic        tx_ev_ready
);

  // DESIGN
  logic [ 7:0] ts_next_tag;
  logic        ts_room;
  logic [ 7:0] ts_oldest;
  logic [ 7:0] ts_count;
  logic        dts_hit;
  logic [ 7:0] dts_hit_tag;
  logic [79:0] dts_hit_ts;
  logic        xt_ready;
  logic        tx_ev_valid;
  logic [10:0] tx_ev_id;
  logic [ 7:0] tx_ev_inc;

  cqf_tx_ts dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .xf_open     (xf_open),
      .start_valid (start_valid),
      .start_stream(start_stream),
      .start_dead  (start_dead),
      .ts_next_tag (ts_next_tag),
      .ts_room     (ts_room),
      .ts_oldest   (ts_oldest),
      .ts_count    (ts_count),
      .dts_hit     (dts_hit),
      .dts_hit_tag (dts_hit_tag),
      .dts_hit_ts  (dts_hit_ts),
      .dly_discard (dly_discard),
      .xt_valid    (xt_valid),
      .xt_ready    (xt_ready),
      .xt_data     (xt_data),
      .tx_ev_valid (tx_ev_valid),
      .tx_ev_ready (tx_ev_ready),
      .tx_ev_id    (tx_ev_id),
      .tx_ev_inc   (tx_ev_inc)
  );

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ENVIRONMENT
  // Records carry any tag and flags. The store starts a frame only with
  // room and only while the crossing is open.
  always_comb begin
    if (start_valid) assume (ts_room && xf_open);
  end

  // PROPERTIES
  // The room flag equals the room of the ring after every cycle.
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      a_count_limit : assert (ts_count <= 8'd32);
      a_room_exact : assert (ts_room == (ts_count != 8'd32));
    end
  end

  // a full ring, a start into its last entry, and a hit that frees a full ring
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      c_full : cover (ts_count == 8'd32);
      c_last_start : cover (start_valid && ts_count == 8'd31);
      c_full_hit : cover (ts_count == 8'd32 && dut.rec_resolve && xf_open);
    end
  end

endmodule

// The converter is left out, because nothing proved here depends on it.
module cqf_ns2cyc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        conv_in_valid,
    input  wire [47:0] conv_in_sec,
    input  wire [31:0] conv_in_ns,
    output wire        conv_out_valid,
    output wire [63:0] conv_out_cyc
);
  assign conv_out_valid = 1'b0;
  assign conv_out_cyc   = 64'd0;
endmodule
