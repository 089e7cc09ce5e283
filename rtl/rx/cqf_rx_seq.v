// SEQ_ID history per plane, eAxC and DU port, and the case of each frame against it.
module cqf_rx_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_rd_en,
    input  wire [ 7:0] seq_rd_addr,
    input  wire        seq_c3_valid,
    input  wire [ 7:0] seq_c3_addr,
    input  wire [ 7:0] seq_id,
    input  wire        seq_c4_valid,
    input  wire        seq_c4_check,
    output wire        seq_c4_dup,
    output reg         seq_c5_update,
    output reg  [39:0] seq_c5_state,
    output reg  [31:0] seq_c5_miss_bits,
    output reg  [ 7:0] seq_c5_miss_more,
    output reg         seq_c5_reorder,
    input  wire        seq_wr_req,
    input  wire [ 7:0] seq_wr_addr,
    input  wire [39:0] seq_wr_state
);

  `include "cqf_rx.vh"

  localparam [7:0] SeqHistW8 = CQF_RX_SEQ_HIST_W[7:0];

  // HISTORY RAM
  reg  [ CQF_RX_SEQ_DEPTH-1:0] known_q;
  reg                          wr_en_q;
  reg  [CQF_RX_SEQ_ADDR_W-1:0] wr_addr_q;
  reg  [     CQF_RX_SEQ_W-1:0] wr_data_q;
  wire [     CQF_RX_SEQ_W-1:0] ram_rd;

  cqf_ram_1r1w #(
      .DEPTH (CQF_RX_SEQ_DEPTH),
      .WIDTH (CQF_RX_SEQ_W),
      .ADDR_W(CQF_RX_SEQ_ADDR_W)
  ) u_seq_ram (
      .clk        (clk),
      .ram_wr_en  (wr_en_q),
      .ram_wr_addr(wr_addr_q),
      .ram_wr_data(wr_data_q),
      .ram_rd_en  (seq_rd_en),
      .ram_rd_addr(seq_rd_addr),
      .ram_rd_data(ram_rd)
  );

  // WRITE AND FORWARD
  // The previous frame may commit while this one reads, so the last write is
  // forwarded when it hits the same context.
  reg                         last_wr_q;
  reg [CQF_RX_SEQ_ADDR_W-1:0] last_wr_addr_q;
  reg [     CQF_RX_SEQ_W-1:0] last_wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q        <= 1'b0;
      wr_addr_q      <= {CQF_RX_SEQ_ADDR_W{1'b0}};
      wr_data_q      <= {CQF_RX_SEQ_W{1'b0}};
      known_q        <= {CQF_RX_SEQ_DEPTH{1'b0}};
      last_wr_q      <= 1'b0;
      last_wr_addr_q <= {CQF_RX_SEQ_ADDR_W{1'b0}};
      last_wr_data_q <= {CQF_RX_SEQ_W{1'b0}};
    end else begin
      wr_en_q   <= seq_wr_req;
      wr_addr_q <= seq_wr_addr;
      wr_data_q <= seq_wr_state;
      if (seq_wr_req) begin
        known_q[seq_wr_addr] <= 1'b1;
        last_wr_q            <= 1'b1;
        last_wr_addr_q       <= seq_wr_addr;
        last_wr_data_q       <= seq_wr_state;
      end
    end
  end

  // DISTANCE
  wire                    fwd = last_wr_q && (last_wr_addr_q == seq_c3_addr);
  wire [CQF_RX_SEQ_W-1:0] state_now = fwd ? last_wr_data_q : ram_rd;
  wire [             7:0] dist_now = seq_id - state_now[CQF_RX_SEQ_HIST_W+:8];
  wire [             7:0] back_now = 8'd0 - dist_now;  // 1 to 128 when behind

  reg                     known_c4;
  reg  [CQF_RX_SEQ_W-1:0] state_c4;
  reg  [             7:0] dist_c4;
  reg  [             7:0] back_c4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_c4 <= 1'b0;
      state_c4 <= {CQF_RX_SEQ_W{1'b0}};
      dist_c4  <= 8'd0;
      back_c4  <= 8'd0;
    end else if (seq_c3_valid) begin
      known_c4 <= known_q[seq_c3_addr];
      state_c4 <= state_now;
      dist_c4  <= dist_now;
      back_c4  <= back_now;
    end
  end

  // CASE
  wire [7:0] expect_id = state_c4[CQF_RX_SEQ_HIST_W+:8];
  wire [CQF_RX_SEQ_HIST_W-1:0] hist = state_c4[0+:CQF_RX_SEQ_HIST_W];
  wire [4:0] back_bit = back_c4[4:0] - 5'd1;  // history bit of a value behind
  wire ahead = !dist_c4[7];
  wire in_hist = dist_c4[7] && (back_c4 <= SeqHistW8);
  wire seen = in_hist && hist[back_bit];
  wire [7:0] dist1 = dist_c4 + 8'd1;
  wire [CQF_RX_SEQ_HIST_W-1:0] hist_shifted = (dist1 >= SeqHistW8) ? {CQF_RX_SEQ_HIST_W{1'b0}} :
      (hist << dist1[4:0]);
  wire [CQF_RX_SEQ_HIST_W-1:0] leave_mask = (dist_c4 >= 8'd31) ? {CQF_RX_SEQ_HIST_W{1'b1}} :
      ~({CQF_RX_SEQ_HIST_W{1'b1}} >> (dist_c4[4:0] + 5'd1));

  assign seq_c4_dup = known_c4 && !ahead && seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_c5_update    <= 1'b0;
      seq_c5_state     <= {CQF_RX_SEQ_W{1'b0}};
      seq_c5_miss_bits <= {CQF_RX_SEQ_HIST_W{1'b0}};
      seq_c5_miss_more <= 8'd0;
      seq_c5_reorder   <= 1'b0;
    end else if (seq_c4_valid) begin
      seq_c5_update    <= 1'b0;
      seq_c5_state     <= state_c4;
      seq_c5_miss_bits <= {CQF_RX_SEQ_HIST_W{1'b0}};
      seq_c5_miss_more <= 8'd0;
      seq_c5_reorder   <= 1'b0;
      if (seq_c4_check) begin
        if (!known_c4) begin
          // Values below the first SEQ_ID are taken as received, so the
          // first advance counts nothing missing.
          seq_c5_update <= 1'b1;
          seq_c5_state  <= {seq_id + 8'd1, {CQF_RX_SEQ_HIST_W{1'b1}}};
        end else if (ahead) begin
          seq_c5_update <= 1'b1;
          seq_c5_state <= {seq_id + 8'd1, hist_shifted | {{(CQF_RX_SEQ_HIST_W - 1) {1'b0}}, 1'b1}};
          seq_c5_miss_bits <= ~hist & leave_mask;
          seq_c5_miss_more <= (dist_c4 > 8'd31) ? dist_c4 - 8'd31 : 8'd0;
        end else if (in_hist && !seen) begin
          seq_c5_update <= 1'b1;
          seq_c5_state <= {
            expect_id, hist | ({{(CQF_RX_SEQ_HIST_W - 1) {1'b0}}, 1'b1} << back_bit)
          };
          seq_c5_reorder <= 1'b1;
        end else if (!seen) begin
          seq_c5_reorder <= 1'b1;
        end
      end
    end
  end

endmodule
