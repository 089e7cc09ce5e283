// Buffer storage: data RAM, block and descriptor lists, descriptor records and both clients.
module cqf_buf_store #(
    parameter integer BLOCKS = 6144,
    parameter integer BLK_W  = 13,
    parameter integer DESC_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              st_open,             // context records cleared
    // writer
    input  wire              wr_data_valid,
    output wire              wr_data_ready,
    input  wire [      63:0] wr_data,
    input  wire              wr_data_last,
    input  wire              st_frag_avail,
    input  wire              st_frag_chain,
    output wire              st_frag_start,
    output wire [ BLK_W-1:0] st_frag_first,
    output wire [DESC_W-1:0] st_frag_desc,
    output wire              st_frag_done,
    output wire [ BLK_W-1:0] st_frag_last,
    output wire              st_link_busy,        // a writer link waits for the link port
    // list work of the context engine
    input  wire              st_blk_link_valid,
    input  wire [ BLK_W-1:0] st_blk_link_addr,
    input  wire [ BLK_W-1:0] st_blk_link_data,
    input  wire              st_blk_ret_valid,
    input  wire [ BLK_W-1:0] st_blk_ret_head,
    input  wire [ BLK_W-1:0] st_blk_ret_tail,
    input  wire [   BLK_W:0] st_blk_ret_count,
    input  wire              st_desc_link_valid,
    input  wire [DESC_W-1:0] st_desc_link_addr,
    input  wire [DESC_W-1:0] st_desc_link_data,
    input  wire              st_desc_ret_valid,
    input  wire [DESC_W-1:0] st_desc_ret_head,
    input  wire [DESC_W-1:0] st_desc_ret_tail,
    input  wire [  DESC_W:0] st_desc_ret_count,
    input  wire              st_info_wr_en,
    input  wire [DESC_W-1:0] st_info_wr_addr,
    input  wire [      79:0] st_info_wr_data,
    // descriptor walk
    input  wire              st_walk_start,
    input  wire              st_walk_empty,
    input  wire [DESC_W-1:0] st_walk_head,
    input  wire [       6:0] st_walk_count,
    output wire              st_walk_busy,
    // reader
    output wire              rd_desc_valid,
    input  wire              rd_desc_ready,
    output wire [      79:0] rd_desc_data,
    output wire              rd_desc_last,
    output wire              rd_desc_empty,
    input  wire              rd_blk_req_valid,
    output wire              rd_blk_req_ready,
    input  wire [      12:0] rd_blk_req_addr,
    output wire              rd_blk_valid,
    input  wire              rd_blk_ready,
    output wire [     511:0] rd_blk_data,
    output wire [      12:0] rd_blk_next
);

  `include "cqf_defs.vh"
  `include "cqf_buf.vh"

  // WRITER DATA PATH
  wire              blk_alloc_valid;
  wire              blk_alloc_take;
  wire [ BLK_W-1:0] blk_alloc_index;
  wire              desc_alloc_valid;
  wire              desc_alloc_take;
  wire [DESC_W-1:0] desc_alloc_index;
  wire              wd_link_valid;
  wire              wd_link_grant;
  wire [ BLK_W-1:0] wd_link_addr;
  wire [ BLK_W-1:0] wd_link_data;
  wire              wd_dlink_valid;
  wire [DESC_W-1:0] wd_dlink_addr;
  wire [DESC_W-1:0] wd_dlink_data;
  wire              wd_ram_valid;
  wire              wd_ram_grant;
  wire [ BLK_W-1:0] wd_ram_addr;
  wire [     511:0] wd_ram_data;
  /* verilator lint_off UNUSEDSIGNAL */  // ends no longer wait for the last block's writes
  wire              wd_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_buf_wdata #(
      .BLK_W (BLK_W),
      .DESC_W(DESC_W)
  ) u_wdata (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_data_valid (wr_data_valid),
      .wr_data_ready (wr_data_ready),
      .wr_data       (wr_data),
      .wr_data_last  (wr_data_last),
      .wd_frag_avail (st_frag_avail),
      .wd_frag_chain (st_frag_chain),
      .wd_blk_valid  (blk_alloc_valid),
      .wd_blk_take   (blk_alloc_take),
      .wd_blk_index  (blk_alloc_index),
      .wd_desc_valid (desc_alloc_valid),
      .wd_desc_take  (desc_alloc_take),
      .wd_desc_index (desc_alloc_index),
      .wd_link_valid (wd_link_valid),
      .wd_link_grant (wd_link_grant),
      .wd_link_addr  (wd_link_addr),
      .wd_link_data  (wd_link_data),
      .wd_dlink_valid(wd_dlink_valid),
      .wd_dlink_addr (wd_dlink_addr),
      .wd_dlink_data (wd_dlink_data),
      .wd_ram_valid  (wd_ram_valid),
      .wd_ram_grant  (wd_ram_grant),
      .wd_ram_addr   (wd_ram_addr),
      .wd_ram_data   (wd_ram_data),
      .wd_frag_start (st_frag_start),
      .wd_frag_first (st_frag_first),
      .wd_frag_desc  (st_frag_desc),
      .wd_frag_done  (st_frag_done),
      .wd_frag_last  (st_frag_last),
      .wd_idle       (wd_idle)
  );

  // ENGINE LIST WORK
  // The engine's links and returns are registered before the lists, because they come
  // from the context record behind the bank select of its RAM. The engine sends a link or
  // a return in one cycle, never both, so the registered pair never meets either.
  reg              blk_lk_q;
  reg [ BLK_W-1:0] blk_lk_addr_q;
  reg [ BLK_W-1:0] blk_lk_data_q;
  reg              blk_ret_q;
  reg [ BLK_W-1:0] blk_ret_head_q;
  reg [ BLK_W-1:0] blk_ret_tail_q;
  reg [   BLK_W:0] blk_ret_count_q;
  reg              desc_lk_q;
  reg [DESC_W-1:0] desc_lk_addr_q;
  reg [DESC_W-1:0] desc_lk_data_q;
  reg              desc_ret_q;
  reg [DESC_W-1:0] desc_ret_head_q;
  reg [DESC_W-1:0] desc_ret_tail_q;
  reg [  DESC_W:0] desc_ret_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_lk_q   <= 1'b0;
      blk_ret_q  <= 1'b0;
      desc_lk_q  <= 1'b0;
      desc_ret_q <= 1'b0;
    end else begin
      blk_lk_q   <= st_blk_link_valid;
      blk_ret_q  <= st_blk_ret_valid;
      desc_lk_q  <= st_desc_link_valid;
      desc_ret_q <= st_desc_ret_valid;
    end
  end

  always @(posedge clk) begin
    blk_lk_addr_q    <= st_blk_link_addr;
    blk_lk_data_q    <= st_blk_link_data;
    blk_ret_head_q   <= st_blk_ret_head;
    blk_ret_tail_q   <= st_blk_ret_tail;
    blk_ret_count_q  <= st_blk_ret_count;
    desc_lk_addr_q   <= st_desc_link_addr;
    desc_lk_data_q   <= st_desc_link_data;
    desc_ret_head_q  <= st_desc_ret_head;
    desc_ret_tail_q  <= st_desc_ret_tail;
    desc_ret_count_q <= st_desc_ret_count;
  end

  // BLOCK LIST
  // The writer's links take the link port in every cycle the engine leaves free. The
  // engine sends its block and descriptor list work together, so one grant serves both.
  wire [    BLK_W-1:0] blk_lk_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [BUF_TOT_W-1:0] blk_free_count;
  wire [          2:0] blk_pf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 blk_rd_en;
  wire [    BLK_W-1:0] blk_rd_addr;

  assign wd_link_grant = wd_link_valid && !blk_lk_q && !blk_ret_q;
  assign st_link_busy  = wd_link_valid;

  cqf_buf_list #(
      .ITEMS   (BLOCKS),
      .IDX_W   (BLK_W),
      .CNT_W   (BUF_TOT_W),
      .PF_DEPTH(4),
      .PF_AW   (2)
  ) u_blk_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_lk_wr_valid   (blk_lk_q || wd_link_grant),
      .list_lk_wr_addr    (blk_lk_q ? blk_lk_addr_q : wd_link_addr),
      .list_lk_wr_data    (blk_lk_q ? blk_lk_data_q : wd_link_data),
      .list_lk_rd_valid   (blk_rd_en),
      .list_lk_rd_addr    (blk_rd_addr),
      .list_lk_rd_data    (blk_lk_rd_data),
      .list_ret_valid     (blk_ret_q),
      .list_ret_head      (blk_ret_head_q),
      .list_ret_tail      (blk_ret_tail_q),
      .list_ret_count     (blk_ret_count_q),
      .list_alloc_valid   (blk_alloc_valid),
      .list_alloc_ready   (blk_alloc_take),
      .list_alloc_index   (blk_alloc_index),
      .list_free_count    (blk_free_count),
      .list_prefetch_count(blk_pf_count)
  );

  // DESCRIPTOR LIST
  wire [DESC_W-1:0] desc_lk_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [DESC_W+1:0] desc_free_count;
  wire [       2:0] desc_pf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              desc_rd_en;
  wire [DESC_W-1:0] desc_rd_addr;

  cqf_buf_list #(
      .ITEMS   (CQF_NUM_DESC),
      .IDX_W   (DESC_W),
      .CNT_W   (DESC_W + 2),
      .PF_DEPTH(4),
      .PF_AW   (2)
  ) u_desc_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_lk_wr_valid   (desc_lk_q || (wd_link_grant && wd_dlink_valid)),
      .list_lk_wr_addr    (desc_lk_q ? desc_lk_addr_q : wd_dlink_addr),
      .list_lk_wr_data    (desc_lk_q ? desc_lk_data_q : wd_dlink_data),
      .list_lk_rd_valid   (desc_rd_en),
      .list_lk_rd_addr    (desc_rd_addr),
      .list_lk_rd_data    (desc_lk_rd_data),
      .list_ret_valid     (desc_ret_q),
      .list_ret_head      (desc_ret_head_q),
      .list_ret_tail      (desc_ret_tail_q),
      .list_ret_count     ({1'b0, desc_ret_count_q}),
      .list_alloc_valid   (desc_alloc_valid),
      .list_alloc_ready   (desc_alloc_take),
      .list_alloc_index   (desc_alloc_index),
      .list_free_count    (desc_free_count),
      .list_prefetch_count(desc_pf_count)
  );

  // DESCRIPTOR RECORDS
  wire              info_rd_en;
  wire [DESC_W-1:0] info_rd_addr;
  wire [      79:0] info_rd_data;

  cqf_ram_1r1w #(
      .DEPTH (CQF_NUM_DESC),
      .WIDTH (BUF_RDESC_W),
      .ADDR_W(DESC_W)
  ) u_info (
      .clk        (clk),
      .ram_wr_en  (st_info_wr_en),
      .ram_wr_addr(st_info_wr_addr),
      .ram_wr_data(st_info_wr_data),
      .ram_rd_en  (info_rd_en),
      .ram_rd_addr(info_rd_addr),
      .ram_rd_data(info_rd_data)
  );

  // READER
  wire             rd_ram_valid;
  wire             rd_ram_grant;
  wire [BLK_W-1:0] rd_ram_addr;
  wire [    511:0] data_rd;

  cqf_buf_rd #(
      .BLK_W (BLK_W),
      .DESC_W(DESC_W)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_open         (st_open),
      .rd_walk_start   (st_walk_start),
      .rd_walk_empty   (st_walk_empty),
      .rd_walk_head    (st_walk_head),
      .rd_walk_count   (st_walk_count),
      .rd_walk_busy    (st_walk_busy),
      .rd_desc_valid   (rd_desc_valid),
      .rd_desc_ready   (rd_desc_ready),
      .rd_desc_data    (rd_desc_data),
      .rd_desc_last    (rd_desc_last),
      .rd_desc_empty   (rd_desc_empty),
      .rd_info_en      (info_rd_en),
      .rd_info_addr    (info_rd_addr),
      .rd_info_data    (info_rd_data),
      .rd_dlink_en     (desc_rd_en),
      .rd_dlink_addr   (desc_rd_addr),
      .rd_dlink_data   (desc_lk_rd_data),
      .rd_blk_req_valid(rd_blk_req_valid),
      .rd_blk_req_ready(rd_blk_req_ready),
      .rd_blk_req_addr (rd_blk_req_addr),
      .rd_blk_valid    (rd_blk_valid),
      .rd_blk_ready    (rd_blk_ready),
      .rd_blk_data     (rd_blk_data),
      .rd_blk_next     (rd_blk_next),
      .rd_ram_valid    (rd_ram_valid),
      .rd_ram_grant    (rd_ram_grant),
      .rd_ram_addr     (rd_ram_addr),
      .rd_ram_data     (data_rd),
      .rd_blink_en     (blk_rd_en),
      .rd_blink_addr   (blk_rd_addr),
      .rd_blink_data   (blk_lk_rd_data)
  );

  // DATA RAM
  // Writer and reader alternate when both ask, so neither waits more than a cycle.
  reg reader_turn_q;
  assign wd_ram_grant = wd_ram_valid && (!rd_ram_valid || !reader_turn_q);
  assign rd_ram_grant = rd_ram_valid && (!wd_ram_valid || reader_turn_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_turn_q <= 1'b0;
    end else if (wd_ram_valid && rd_ram_valid) begin
      reader_turn_q <= !reader_turn_q;
    end
  end

  cqf_ram_sp #(
      .DEPTH (BLOCKS),
      .WIDTH (CQF_BLOCK_W),
      .ADDR_W(BLK_W)
  ) u_data (
      .clk      (clk),
      .ram_en   (wd_ram_grant || rd_ram_grant),
      .ram_we   (wd_ram_grant),
      .ram_addr (wd_ram_grant ? wd_ram_addr : rd_ram_addr),
      .ram_wdata(wd_ram_data),
      .ram_rdata(data_rd)
  );

endmodule
