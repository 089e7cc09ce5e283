// Free list of buffer items with its link RAM and a prefetch FIFO.
module cqf_buf_list #(
    parameter integer ITEMS = 6144,
    parameter integer IDX_W = 13,
    parameter integer CNT_W = 14,
    parameter integer PF_DEPTH = 4,
    parameter integer PF_AW = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    // link write for chains outside the free list, ignored during a return
    input  wire             list_lk_wr_valid,
    input  wire [IDX_W-1:0] list_lk_wr_addr,
    input  wire [IDX_W-1:0] list_lk_wr_data,
    // link read, data in the next cycle only
    input  wire             list_lk_rd_valid,
    input  wire [IDX_W-1:0] list_lk_rd_addr,
    output wire [IDX_W-1:0] list_lk_rd_data,
    // return a chain of items
    input  wire             list_ret_valid,
    input  wire [IDX_W-1:0] list_ret_head,
    input  wire [IDX_W-1:0] list_ret_tail,
    input  wire [CNT_W-1:0] list_ret_count,
    // allocation
    output wire             list_alloc_valid,
    input  wire             list_alloc_ready,
    output wire [IDX_W-1:0] list_alloc_index,
    // status
    output wire [CNT_W-1:0] list_free_count,
    output wire [  PF_AW:0] list_prefetch_count
);

  localparam [CNT_W-1:0] ITEMS_C = ITEMS[CNT_W-1:0];

  reg [IDX_W-1:0] head_q;
  reg [CNT_W-1:0] linked_q;  // items on the linked list
  reg [CNT_W-1:0] virgin_q;  // items handed out at least once since reset
  reg pop_wait_q;  // link of the popped head arrives this cycle

  wire [IDX_W-1:0] ram_rd_data;
  wire [IDX_W-1:0] live_head = pop_wait_q ? ram_rd_data : head_q;

  // PREFETCH
  // The next free item is written in place at the write pointer in every cycle that the
  // queue has room, from flops only, so a late pop decision moves the pointer and count
  // and never the stored index.
  reg [IDX_W-1:0] pf_mem[0:PF_DEPTH-1];
  reg [PF_AW-1:0] pf_wr_q;
  reg [PF_AW-1:0] pf_rd_q;
  reg [PF_AW:0] pf_count_q;

  wire have_linked = (linked_q != {CNT_W{1'b0}});
  wire have_virgin = (virgin_q != ITEMS_C);
  wire pf_room = (pf_count_q != PF_DEPTH[PF_AW:0]);
  wire [IDX_W-1:0] pf_next = have_linked ? head_q : virgin_q[IDX_W-1:0];

  // Returns and client reads take the cycle, so a pop waits behind them.
  wire pop_ready = have_linked && !pop_wait_q && !list_lk_rd_valid && pf_room;
  wire pop_linked = pop_ready && !list_ret_valid;
  wire pop_virgin = !have_linked && !pop_wait_q && have_virgin && !list_ret_valid && pf_room;
  wire pf_push = pop_linked || pop_virgin;
  wire pf_pop = (pf_count_q != {(PF_AW + 1) {1'b0}}) && list_alloc_ready;

  always @(posedge clk) begin
    if (pf_room) begin
      pf_mem[pf_wr_q] <= pf_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_wr_q    <= {PF_AW{1'b0}};
      pf_rd_q    <= {PF_AW{1'b0}};
      pf_count_q <= {(PF_AW + 1) {1'b0}};
    end else begin
      if (pf_push) begin
        pf_wr_q <= pf_wr_q + 1'b1;
      end
      if (pf_pop) begin
        pf_rd_q <= pf_rd_q + 1'b1;
      end
      case ({
        pf_push, pf_pop
      })
        2'b10:   pf_count_q <= pf_count_q + 1'b1;
        2'b01:   pf_count_q <= pf_count_q - 1'b1;
        default: pf_count_q <= pf_count_q;
      endcase
    end
  end

  assign list_alloc_valid = (pf_count_q != {(PF_AW + 1) {1'b0}});
  assign list_alloc_index = pf_mem[pf_rd_q];

  // LINK RAM
  wire             ram_wr_en = list_ret_valid || list_lk_wr_valid;
  wire [IDX_W-1:0] ram_wr_addr = list_ret_valid ? list_ret_tail : list_lk_wr_addr;
  wire [IDX_W-1:0] ram_wr_data = list_ret_valid ? live_head : list_lk_wr_data;
  wire             ram_rd_en = list_lk_rd_valid || pop_linked;
  wire [IDX_W-1:0] ram_rd_addr = list_lk_rd_valid ? list_lk_rd_addr : head_q;

  cqf_ram_1r1w #(
      .DEPTH (ITEMS),
      .WIDTH (IDX_W),
      .ADDR_W(IDX_W)
  ) u_link (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data)
  );

  assign list_lk_rd_data = ram_rd_data;

  // LIST STATE
  // A return and a pop never meet, so the late return count is added on its own and
  // the two outcomes are picked after the adders.
  wire [CNT_W-1:0] linked_returned = linked_q + list_ret_count;
  wire [CNT_W-1:0] linked_popped = linked_q - {{(CNT_W - 1) {1'b0}}, pop_ready};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= {IDX_W{1'b0}};
      linked_q   <= {CNT_W{1'b0}};
      virgin_q   <= {CNT_W{1'b0}};
      pop_wait_q <= 1'b0;
    end else begin
      pop_wait_q <= pop_linked;

      if (list_ret_valid) begin
        head_q <= list_ret_head;
      end else if (pop_wait_q) begin
        head_q <= ram_rd_data;
      end

      linked_q <= list_ret_valid ? linked_returned : linked_popped;

      if (pop_virgin) begin
        virgin_q <= virgin_q + 1'b1;
      end
    end
  end

  assign list_free_count     = linked_q + (ITEMS_C - virgin_q);
  assign list_prefetch_count = pf_count_q;

endmodule
