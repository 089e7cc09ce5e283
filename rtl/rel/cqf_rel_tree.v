// Registered tournament tree that gives the live leaf with the earliest 32-bit key.
module cqf_rel_tree #(
    parameter integer LEAVES = 64,
    parameter integer DATA_W = 6
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [       LEAVES-1:0] leaf_live,
    input  wire [    LEAVES*32-1:0] leaf_key,
    input  wire [LEAVES*DATA_W-1:0] leaf_data,
    output wire                     root_live,
    output wire [             31:0] root_key,
    output wire [       DATA_W-1:0] root_data
);

  // One level per cycle. Node n has children 2n and 2n+1, and nodes LEAVES/2 to
  // LEAVES-1 take their children from the leaves. Equal keys go to the left.
  localparam integer NODE_W = 1 + 32 + DATA_W;  // {live, key, data}

  // The key compare is the sign of a 32-bit difference. Its high half is formed
  // with and without the borrow of the low half and picked by it, because one
  // 32-bit subtract does not fit a tree level at the radio clock.
  /* verilator lint_off UNUSEDSIGNAL */
  function [NODE_W-1:0] pick;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    reg left_live;
    reg right_live;
    reg [31:0] left_key;
    reg [31:0] right_key;
    reg low_borrow;
    reg [15:0] high_diff;
    reg [15:0] high_diff_borrow;
    reg left_first;
    begin
      left_live = left[NODE_W-1];
      right_live = right[NODE_W-1];
      left_key = left[DATA_W+:32];
      right_key = right[DATA_W+:32];
      low_borrow = (left_key[15:0] < right_key[15:0]);
      high_diff = left_key[31:16] - right_key[31:16];
      high_diff_borrow = left_key[31:16] + ~right_key[31:16];
      left_first = left_live && (!right_live || (left_key == right_key) ||
          (low_borrow ? high_diff_borrow[15] : high_diff[15]));
      pick = left_first ? left : right;
      pick[NODE_W-1] = left_live || right_live;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [NODE_W-1:0] node_q   [1:LEAVES-1];
  reg     [NODE_W-1:0] node_next[1:LEAVES-1];
  wire    [NODE_W-1:0] leaf     [0:LEAVES-1];
  integer              n;

  genvar g;
  generate
    for (g = 0; g < LEAVES; g = g + 1) begin : g_leaf
      assign leaf[g] = {leaf_live[g], leaf_key[g*32+:32], leaf_data[g*DATA_W+:DATA_W]};
    end
  endgenerate

  always @(*) begin
    for (n = 1; n < LEAVES; n = n + 1) begin
      if (n >= LEAVES / 2) begin
        node_next[n] = pick(leaf[2*n-LEAVES], leaf[2*n+1-LEAVES]);
      end else begin
        node_next[n] = pick(node_q[2*n], node_q[2*n+1]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 1; n < LEAVES; n = n + 1) begin
        node_q[n] <= {NODE_W{1'b0}};
      end
    end else begin
      for (n = 1; n < LEAVES; n = n + 1) begin
        node_q[n] <= node_next[n];
      end
    end
  end

  assign root_live = node_q[1][NODE_W-1];
  assign root_key  = node_q[1][DATA_W+:32];
  assign root_data = node_q[1][DATA_W-1:0];

endmodule
