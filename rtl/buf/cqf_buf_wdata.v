// Writer data path of the buffer: packs beats into blocks and chains them.
module cqf_buf_wdata #(
    parameter integer BLK_W  = 13,
    parameter integer DESC_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    // fragment bytes
    input  wire              wr_data_valid,
    output wire              wr_data_ready,
    input  wire [      63:0] wr_data,
    input  wire              wr_data_last,
    // an admitted fragment is waiting for its data
    input  wire              wd_frag_avail,
    input  wire              wd_frag_chain,   // linked behind the fragment before
    // allocations
    input  wire              wd_blk_valid,
    output wire              wd_blk_take,
    input  wire [ BLK_W-1:0] wd_blk_index,
    input  wire              wd_desc_valid,
    output wire              wd_desc_take,
    input  wire [DESC_W-1:0] wd_desc_index,
    // block link writes
    output wire              wd_link_valid,
    input  wire              wd_link_grant,
    output wire [ BLK_W-1:0] wd_link_addr,
    output wire [ BLK_W-1:0] wd_link_data,
    output wire              wd_dlink_valid,  // with the block link and its grant
    output wire [DESC_W-1:0] wd_dlink_addr,
    output wire [DESC_W-1:0] wd_dlink_data,
    // data RAM writes
    output wire              wd_ram_valid,
    input  wire              wd_ram_grant,
    output wire [ BLK_W-1:0] wd_ram_addr,
    output wire [     511:0] wd_ram_data,
    // fragment progress
    output wire              wd_frag_start,
    output wire [ BLK_W-1:0] wd_frag_first,
    output wire [DESC_W-1:0] wd_frag_desc,
    output wire              wd_frag_done,
    output wire [ BLK_W-1:0] wd_frag_last,
    output wire              wd_idle
);

  `include "cqf_buf.vh"

  localparam [BUF_BEAT_IDX_W-1:0] LAST_BEAT = BUF_BEATS_BLK[BUF_BEAT_IDX_W-1:0] - 1'b1;

  reg [BUF_BEAT_IDX_W-1:0] beat_q;
  reg in_frag_q;
  reg [BLK_W-1:0] block_q;
  reg [511:0] staging_q;
  reg ram_valid_q;
  reg [BLK_W-1:0] ram_addr_q;
  reg [511:0] ram_data_q;
  reg link_valid_q;
  reg [BLK_W-1:0] link_addr_q;
  reg [BLK_W-1:0] link_data_q;
  reg dlink_valid_q;
  reg [DESC_W-1:0] dlink_addr_q;
  reg [DESC_W-1:0] dlink_data_q;
  reg [DESC_W-1:0] desc_q;

  // BEAT ACCEPTANCE
  wire new_block = (beat_q == {BUF_BEAT_IDX_W{1'b0}});
  wire completes = (beat_q == LAST_BEAT) || wr_data_last;
  // A new block is linked to the one before it, inside a fragment and from one fragment
  // of a group to the next, and the link register must be free for it.
  wire links = in_frag_q || wd_frag_chain;
  wire can_alloc = wd_blk_valid && (!links || !link_valid_q) && (in_frag_q || wd_desc_valid);

  assign wr_data_ready = wd_frag_avail && (!new_block || can_alloc) && (!completes || !ram_valid_q);

  wire             take = wr_data_valid && wr_data_ready;
  wire [BLK_W-1:0] target = new_block ? wd_blk_index : block_q;

  assign wd_blk_take  = take && new_block;
  assign wd_desc_take = take && new_block && !in_frag_q;

  // PACKING
  reg     [511:0] word;
  integer         k;
  always @(*) begin
    word = staging_q;
    for (k = 0; k < BUF_BEATS_BLK; k = k + 1) begin
      if (beat_q == k[BUF_BEAT_IDX_W-1:0]) begin
        word[511-64*k-:64] = wr_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= {BUF_BEAT_IDX_W{1'b0}};
      in_frag_q     <= 1'b0;
      block_q       <= {BLK_W{1'b0}};
      staging_q     <= 512'd0;
      ram_valid_q   <= 1'b0;
      ram_addr_q    <= {BLK_W{1'b0}};
      ram_data_q    <= 512'd0;
      link_valid_q  <= 1'b0;
      link_addr_q   <= {BLK_W{1'b0}};
      link_data_q   <= {BLK_W{1'b0}};
      dlink_valid_q <= 1'b0;
      dlink_addr_q  <= {DESC_W{1'b0}};
      dlink_data_q  <= {DESC_W{1'b0}};
      desc_q        <= {DESC_W{1'b0}};
    end else begin
      if (wd_ram_grant) begin
        ram_valid_q <= 1'b0;
      end
      if (wd_link_grant) begin
        link_valid_q  <= 1'b0;
        dlink_valid_q <= 1'b0;
      end

      // The word is loaded whenever it could complete a block and its register is free,
      // so the late take decision stays off the 512 enables. It counts only once taken.
      if (wr_data_valid && completes && !ram_valid_q) begin
        ram_addr_q <= target;
        ram_data_q <= word;
      end

      if (take) begin
        block_q   <= target;
        in_frag_q <= !wr_data_last;

        if (new_block && links) begin
          link_valid_q <= 1'b1;
          link_addr_q  <= block_q;
          link_data_q  <= wd_blk_index;
        end
        if (!in_frag_q) begin
          desc_q <= wd_desc_index;
        end
        if (!in_frag_q && wd_frag_chain) begin
          dlink_valid_q <= 1'b1;
          dlink_addr_q  <= desc_q;
          dlink_data_q  <= wd_desc_index;
        end

        if (completes) begin
          ram_valid_q <= 1'b1;
          staging_q   <= 512'd0;
          beat_q      <= {BUF_BEAT_IDX_W{1'b0}};
        end else begin
          staging_q <= word;
          beat_q    <= beat_q + 1'b1;
        end
      end
    end
  end

  assign wd_link_valid  = link_valid_q;
  assign wd_link_addr   = link_addr_q;
  assign wd_link_data   = link_data_q;
  assign wd_dlink_valid = dlink_valid_q;
  assign wd_dlink_addr  = dlink_addr_q;
  assign wd_dlink_data  = dlink_data_q;
  assign wd_ram_valid   = ram_valid_q;
  assign wd_ram_addr    = ram_addr_q;
  assign wd_ram_data    = ram_data_q;

  assign wd_frag_start  = take && !in_frag_q;
  assign wd_frag_first  = wd_blk_index;
  assign wd_frag_desc   = wd_desc_index;
  assign wd_frag_done   = take && wr_data_last;
  assign wd_frag_last   = target;
  assign wd_idle        = !in_frag_q && !ram_valid_q && !link_valid_q;

endmodule
