// Earliest-deadline tree, one level of pairwise compares per cycle.
module cqf_tx_edf #(
    parameter integer LEAVES  = 64,
    parameter integer INDEX_W = 6
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [   LEAVES-1:0] edf_valid,
    input  wire [LEAVES*32-1:0] edf_key,
    output wire                 edf_win,
    output wire [  INDEX_W-1:0] edf_index
);

  function is_before;
    input [31:0] a;
    input [31:0] b;
    begin
      is_before = ($signed(a - b) < 32'sd0);
    end
  endfunction

  // Keys are compared as signed 32-bit differences. The left node of a pair
  // has the lower index and keeps a tie.
  genvar level;
  genvar node;
  generate
    for (level = 0; level < INDEX_W; level = level + 1) begin : g_level
      localparam integer Nodes = LEAVES >> (level + 1);

      wire [        2*Nodes-1:0] in_valid;
      wire [     2*Nodes*32-1:0] in_key;
      wire [2*Nodes*INDEX_W-1:0] in_index;
      reg  [          Nodes-1:0] valid_q;
      // The root key is read by nothing.
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [       Nodes*32-1:0] key_q;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [  Nodes*INDEX_W-1:0] index_q;

      if (level == 0) begin : g_leaves
        assign in_valid = edf_valid;
        assign in_key   = edf_key;
        for (node = 0; node < 2 * Nodes; node = node + 1) begin : g_index
          localparam [INDEX_W-1:0] Leaf = node;
          assign in_index[node*INDEX_W+:INDEX_W] = Leaf;
        end
      end else begin : g_inner
        assign in_valid = g_level[level-1].valid_q;
        assign in_key   = g_level[level-1].key_q;
        assign in_index = g_level[level-1].index_q;
      end

      for (node = 0; node < Nodes; node = node + 1) begin : g_node
        wire        left_valid = in_valid[2*node];
        wire        right_valid = in_valid[2*node+1];
        wire [31:0] left_key = in_key[2*node*32+:32];
        wire [31:0] right_key = in_key[(2*node+1)*32+:32];
        wire        take_right = right_valid && (!left_valid || is_before(right_key, left_key));

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q[node] <= 1'b0;
          end else begin
            valid_q[node] <= left_valid || right_valid;
          end
        end

        always @(posedge clk) begin
          key_q[node*32+:32] <= take_right ? right_key : left_key;
          index_q[node*INDEX_W+:INDEX_W] <= take_right ?
              in_index[(2*node+1)*INDEX_W+:INDEX_W] : in_index[2*node*INDEX_W+:INDEX_W];
        end
      end
    end
  endgenerate

  assign edf_win   = g_level[INDEX_W-1].valid_q[0];
  assign edf_index = g_level[INDEX_W-1].index_q[INDEX_W-1:0];

endmodule
