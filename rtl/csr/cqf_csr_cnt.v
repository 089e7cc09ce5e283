// Counter RAM with a read-modify-write pipeline fed by the unit event ports.
module cqf_csr_cnt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 8:0] cnt_ev_valid,
    output wire [ 8:0] cnt_ev_ready,
    input  wire [98:0] cnt_ev_id,
    input  wire [71:0] cnt_ev_inc,
    input  wire        cnt_rd_valid,
    input  wire [10:0] cnt_rd_index,
    output reg         cnt_rsp_valid,
    output reg  [31:0] cnt_rsp_data
);

  `include "cqf_defs.vh"
  `include "cqf_csr.vh"

  // PORT REGISTERS
  // Every port is taken through a skid register, so a unit never sees the
  // grant in the cycle that it is made.
  localparam integer EV_W = CQF_CNT_IDX_W + CSR_EV_INC_W;

  wire [CSR_NUM_EV-1:0] arb_valid;
  wire [CSR_NUM_EV-1:0] arb_ready;
  wire [CSR_NUM_EV*CQF_CNT_IDX_W-1:0] arb_id;
  wire [CSR_NUM_EV*CSR_EV_INC_W-1:0] arb_inc;

  genvar g;
  generate
    for (g = 0; g < CSR_NUM_EV; g = g + 1) begin : g_port
      wire [EV_W-1:0] port_in = {
        cnt_ev_id[g*CQF_CNT_IDX_W+:CQF_CNT_IDX_W], cnt_ev_inc[g*CSR_EV_INC_W+:CSR_EV_INC_W]
      };
      wire [EV_W-1:0] port_out;

      assign arb_id[g*CQF_CNT_IDX_W+:CQF_CNT_IDX_W] = port_out[EV_W-1-:CQF_CNT_IDX_W];
      assign arb_inc[g*CSR_EV_INC_W+:CSR_EV_INC_W]  = port_out[CSR_EV_INC_W-1:0];

      cqf_skid #(
          .WIDTH(EV_W)
      ) u_skid (
          .clk           (clk),
          .rst_n         (rst_n),
          .skid_in_valid (cnt_ev_valid[g]),
          .skid_in_ready (cnt_ev_ready[g]),
          .skid_in_data  (port_in),
          .skid_out_valid(arb_valid[g]),
          .skid_out_ready(arb_ready[g]),
          .skid_out_data (port_out)
      );
    end
  endgenerate

  // ROUND ROBIN
  localparam integer PORT_SLOTS = 1 << CSR_EV_IDX_W;

  wire [PORT_SLOTS*CQF_CNT_IDX_W-1:0] id_padded = {
    {((PORT_SLOTS - CSR_NUM_EV) * CQF_CNT_IDX_W) {1'b0}}, arb_id
  };
  wire [PORT_SLOTS*CSR_EV_INC_W-1:0] inc_padded = {
    {((PORT_SLOTS - CSR_NUM_EV) * CSR_EV_INC_W) {1'b0}}, arb_inc
  };

  // The pointer is kept as a mask of the ports from it on. The first valid
  // port in the mask wins, or the first valid port when none is in it, so
  // the grant is two short priority chains instead of a loop of modular adds.
  reg [CSR_NUM_EV-1:0] rr_mask_q;
  reg [CSR_NUM_EV-1:0] grant_first;
  reg [CSR_EV_IDX_W-1:0] grant_index;
  reg first_found;
  integer k;

  wire [CSR_NUM_EV-1:0] valid_in_mask = arb_valid & rr_mask_q;
  wire [CSR_NUM_EV-1:0] candidates = (|valid_in_mask) ? valid_in_mask : arb_valid;
  wire grant_any = |arb_valid;

  always @(*) begin
    grant_first = {CSR_NUM_EV{1'b0}};
    grant_index = {CSR_EV_IDX_W{1'b0}};
    first_found = 1'b0;
    for (k = 0; k < CSR_NUM_EV; k = k + 1) begin
      grant_first[k] = candidates[k] && !first_found;
      if (grant_first[k]) begin
        grant_index = k[CSR_EV_IDX_W-1:0];
      end
      first_found = first_found || candidates[k];
    end
  end

  wire [CSR_NUM_EV-1:0] grant = grant_first;

  // A pending APB read takes the slot, so no event is accepted in that cycle.
  assign arb_ready = cnt_rd_valid ? {CSR_NUM_EV{1'b0}} : grant;

  wire take_event = grant_any && !cnt_rd_valid;

  // After a grant the mask holds the ports above it, and none after the last.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {CSR_NUM_EV{1'b1}};
    end else if (take_event) begin
      rr_mask_q <= ~((grant << 1) -{{(CSR_NUM_EV - 1) {1'b0}}, 1'b1});
    end
  end

  // STAGE 1: RAM READ
  reg                      s1_valid_q;
  reg                      s1_read_q;
  reg  [CQF_CNT_IDX_W-1:0] s1_id_q;
  reg  [ CSR_EV_INC_W-1:0] s1_inc_q;

  reg                      s2_valid_q;
  reg                      s2_read_q;
  reg  [CQF_CNT_IDX_W-1:0] s2_id_q;
  reg  [ CSR_EV_INC_W-1:0] s2_inc_q;
  reg                      s2_live_q;

  reg                      s3_valid_q;
  reg                      s3_read_q;
  reg  [CQF_CNT_IDX_W-1:0] s3_id_q;
  reg  [ CSR_EV_INC_W-1:0] s3_inc_q;
  reg                      s3_live_q;
  reg                      s3_fwd4_q;
  reg                      s3_fwd5_q;
  reg                      s3_fwd6_q;
  reg  [    CSR_CNT_W-1:0] s3_data_q;

  reg                      s4_valid_q;
  reg  [CQF_CNT_IDX_W-1:0] s4_id_q;
  reg  [    CSR_CNT_W-1:0] s4_sum_q;

  reg                      s5_valid_q;
  reg  [CQF_CNT_IDX_W-1:0] s5_id_q;
  reg  [    CSR_CNT_W-1:0] s5_sum_q;

  reg  [    CSR_CNT_W-1:0] s6_sum_q;

  reg  [  CQF_NUM_CNT-1:0] live_q;  // counter written since reset
  wire [    CSR_CNT_W-1:0] ram_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_read_q  <= 1'b0;
      s1_id_q    <= {CQF_CNT_IDX_W{1'b0}};
      s1_inc_q   <= {CSR_EV_INC_W{1'b0}};
    end else begin
      s1_valid_q <= cnt_rd_valid || grant_any;
      s1_read_q  <= cnt_rd_valid;
      if (cnt_rd_valid) begin
        s1_id_q  <= cnt_rd_index;
        s1_inc_q <= {CSR_EV_INC_W{1'b0}};
      end else if (grant_any) begin
        s1_id_q  <= id_padded[grant_index*CQF_CNT_IDX_W+:CQF_CNT_IDX_W];
        s1_inc_q <= inc_padded[grant_index*CSR_EV_INC_W+:CSR_EV_INC_W];
      end
    end
  end

  // STAGE 2: RAM DATA
  // The read data is registered before the add, because the bank select of the
  // RAM and a 32-bit add do not fit one cycle. The read of stage 1 therefore
  // misses the writes of the three operations ahead of it, whose sums stand in
  // stages 4 to 6 when it adds.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_read_q  <= 1'b0;
      s2_id_q    <= {CQF_CNT_IDX_W{1'b0}};
      s2_inc_q   <= {CSR_EV_INC_W{1'b0}};
      s2_live_q  <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_read_q  <= 1'b0;
      s3_id_q    <= {CQF_CNT_IDX_W{1'b0}};
      s3_inc_q   <= {CSR_EV_INC_W{1'b0}};
      s3_live_q  <= 1'b0;
      s3_fwd4_q  <= 1'b0;
      s3_fwd5_q  <= 1'b0;
      s3_fwd6_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_read_q  <= s1_read_q;
      s2_id_q    <= s1_id_q;
      s2_inc_q   <= s1_inc_q;
      s2_live_q  <= live_q[s1_id_q];
      s3_valid_q <= s2_valid_q;
      s3_read_q  <= s2_read_q;
      s3_id_q    <= s2_id_q;
      s3_inc_q   <= s2_inc_q;
      s3_live_q  <= s2_live_q;
      s3_fwd4_q  <= s3_valid_q && !s3_read_q && (s3_id_q == s2_id_q);
      s3_fwd5_q  <= s4_valid_q && (s4_id_q == s2_id_q);
      s3_fwd6_q  <= s5_valid_q && (s5_id_q == s2_id_q);
    end
  end

  always @(posedge clk) begin
    s3_data_q <= ram_rd_data;
  end

  // STAGE 3: FORWARD AND ADD
  reg [CSR_CNT_W-1:0] s3_base;

  always @(*) begin
    if (s3_fwd4_q) begin
      s3_base = s4_sum_q;
    end else if (s3_fwd5_q) begin
      s3_base = s5_sum_q;
    end else if (s3_fwd6_q) begin
      s3_base = s6_sum_q;
    end else if (s3_live_q) begin
      s3_base = s3_data_q;
    end else begin
      s3_base = {CSR_CNT_W{1'b0}};
    end
  end

  // One adder follows the forward, split into carry-select slices, because a
  // 32-bit ripple chain after the select does not fit the cycle.
  wire [CSR_CNT_W-1:0] s3_inc_wide = {{(CSR_CNT_W - CSR_EV_INC_W) {1'b0}}, s3_inc_q};
  wire [CSR_CNT_W-1:0] s3_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire s3_carry;  // counters wrap
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_add_cs #(
      .WIDTH(CSR_CNT_W)
  ) u_add (
      .add_a   (s3_base),
      .add_b   (s3_inc_wide),
      .add_cin (1'b0),
      .add_sum (s3_sum),
      .add_cout(s3_carry)
  );

  // STAGE 4: WRITE BACK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q    <= 1'b0;
      s4_id_q       <= {CQF_CNT_IDX_W{1'b0}};
      s4_sum_q      <= {CSR_CNT_W{1'b0}};
      s5_valid_q    <= 1'b0;
      s5_id_q       <= {CQF_CNT_IDX_W{1'b0}};
      s5_sum_q      <= {CSR_CNT_W{1'b0}};
      s6_sum_q      <= {CSR_CNT_W{1'b0}};
      cnt_rsp_valid <= 1'b0;
      cnt_rsp_data  <= {CSR_CNT_W{1'b0}};
    end else begin
      s4_valid_q    <= s3_valid_q && !s3_read_q;
      s4_id_q       <= s3_id_q;
      s4_sum_q      <= s3_sum;
      s5_valid_q    <= s4_valid_q;
      s5_id_q       <= s4_id_q;
      s5_sum_q      <= s4_sum_q;
      s6_sum_q      <= s5_sum_q;
      cnt_rsp_valid <= s3_valid_q && s3_read_q;
      if (s3_valid_q && s3_read_q) begin
        cnt_rsp_data <= s3_base;
      end
    end
  end

  // Counters have no reset in the RAM, so a flag per counter marks those
  // written since reset and the others read as zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {CQF_NUM_CNT{1'b0}};
    end else if (s4_valid_q) begin
      live_q[s4_id_q] <= 1'b1;
    end
  end

  cqf_ram_1r1w #(
      .DEPTH (CQF_NUM_CNT),
      .WIDTH (CSR_CNT_W),
      .ADDR_W(CQF_CNT_IDX_W)
  ) u_cnt_ram (
      .clk        (clk),
      .ram_wr_en  (s4_valid_q),
      .ram_wr_addr(s4_id_q),
      .ram_wr_data(s4_sum_q),
      .ram_rd_en  (s1_valid_q),
      .ram_rd_addr(s1_id_q),
      .ram_rd_data(ram_rd_data)
  );

endmodule
