module cqf_buf_list_formal #(
    parameter int ITEMS = 16,
    parameter int IDX_W = 4,
    parameter int CNT_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             lk_wr_valid,
    input logic [IDX_W-1:0] lk_wr_addr,
    input logic [IDX_W-1:0] lk_wr_data,
    input logic             lk_rd_valid,
    input logic [IDX_W-1:0] lk_rd_addr,
    input logic             ret_valid,
    input logic [IDX_W-1:0] ret_head,
    input logic [IDX_W-1:0] ret_tail,
    input logic [CNT_W-1:0] ret_count,
    input logic             alloc_ready
);

  localparam int PfDepth = 4;
  localparam int PfAw = 2;

  // DESIGN
  logic             alloc_valid;
  logic [IDX_W-1:0] alloc_index;
  logic [IDX_W-1:0] lk_rd_data;
  logic [CNT_W-1:0] free_count;
  logic [   PfAw:0] prefetch_count;

  cqf_buf_list #(
      .ITEMS   (ITEMS),
      .IDX_W   (IDX_W),
      .CNT_W   (CNT_W),
      .PF_DEPTH(PfDepth),
      .PF_AW   (PfAw)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_lk_wr_valid   (lk_wr_valid),
      .list_lk_wr_addr    (lk_wr_addr),
      .list_lk_wr_data    (lk_wr_data),
      .list_lk_rd_valid   (lk_rd_valid),
      .list_lk_rd_addr    (lk_rd_addr),
      .list_lk_rd_data    (lk_rd_data),
      .list_ret_valid     (ret_valid),
      .list_ret_head      (ret_head),
      .list_ret_tail      (ret_tail),
      .list_ret_count     (ret_count),
      .list_alloc_valid   (alloc_valid),
      .list_alloc_ready   (alloc_ready),
      .list_alloc_index   (alloc_index),
      .list_free_count    (free_count),
      .list_prefetch_count(prefetch_count)
  );

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // CLIENT
  // The client holds what it was given and not yet returned, links only its
  // own items and returns only chains it linked itself.
  logic [ITEMS-1:0]            held_q;
  logic [ITEMS-1:0][IDX_W-1:0] client_link_q;
  logic [ITEMS-1:0]            linked_by_client_q;  // link written since the item was taken
  logic                        take;
  logic [ITEMS-1:0][IDX_W-1:0] chain_node;
  logic [ITEMS-1:0]            chain_items;
  logic                        chain_distinct;
  logic [CNT_W-1:0]            held_total;

  assign take = alloc_valid && alloc_ready;

  always_comb begin
    chain_node[0] = ret_head;
    for (int step = 1; step < ITEMS; step++) chain_node[step] = client_link_q[chain_node[step-1]];
    chain_items = '0;
    chain_distinct = 1'b1;
    for (int step = 0; step < ITEMS; step++) begin
      if (step < ret_count && chain_node[step] < ITEMS) chain_items[chain_node[step]] = 1'b1;
      if (step < ret_count && chain_node[step] >= ITEMS) chain_distinct = 1'b0;
      for (int later = step + 1; later < ITEMS; later++) begin
        if (later < ret_count && chain_node[step] == chain_node[later]) chain_distinct = 1'b0;
      end
    end
    held_total = '0;
    for (int item = 0; item < ITEMS; item++) held_total += {{(CNT_W - 1) {1'b0}}, held_q[item]};
  end

  always_comb begin
    if (!rst_n) assume (!lk_wr_valid && !lk_rd_valid && !ret_valid);
    if (lk_wr_valid) begin
      assume (!ret_valid);
      assume (lk_wr_addr < ITEMS && held_q[lk_wr_addr]);
      assume (lk_wr_data < ITEMS && held_q[lk_wr_data]);
    end
    if (lk_rd_valid) assume (lk_rd_addr < ITEMS);
    if (ret_valid) begin
      assume (ret_count != '0 && ret_count <= ITEMS);
      assume (ret_head < ITEMS && ret_tail < ITEMS);
      assume (chain_node[ret_count-1] == ret_tail);
      assume (chain_distinct && (chain_items & ~held_q) == '0);
      for (int step = 0; step < ITEMS - 1; step++) begin
        if (step + 1 < ret_count) assume (linked_by_client_q[chain_node[step]]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      linked_by_client_q <= '0;
    end else begin
      for (int item = 0; item < ITEMS; item++) begin
        if (take && alloc_index == item) held_q[item] <= 1'b1;
        else if (ret_valid && chain_items[item]) held_q[item] <= 1'b0;
        if (take && alloc_index == item) linked_by_client_q[item] <= 1'b0;
        else if (lk_wr_valid && lk_wr_addr == item) linked_by_client_q[item] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lk_wr_valid && !ret_valid) client_link_q[lk_wr_addr] <= lk_wr_data;
  end

  // GHOST OWNERS AND LIST RANKS
  // Each item has one owner, and each item on the linked list has a rank, its
  // distance from the live head. Both follow the list's own events.
  typedef enum logic [1:0] {
    OWN_VIRGIN,
    OWN_LINKED,
    OWN_PREFETCH,
    OWN_CLIENT
  } owner_e;

  owner_e [ITEMS-1:0]            owner_q;
  logic   [ITEMS-1:0][CNT_W-1:0] rank_q;
  logic   [ITEMS-1:0][CNT_W-1:0] chain_rank;
  logic                          pop_linked;
  logic                          pop_virgin;
  logic   [IDX_W-1:0]            head;
  logic   [IDX_W-1:0]            virgin_next;

  assign pop_linked  = dut.pop_linked;
  assign pop_virgin  = dut.pop_virgin;
  assign head        = dut.head_q;
  assign virgin_next = dut.virgin_q[IDX_W-1:0];

  always_comb begin
    chain_rank = '0;
    for (int step = ITEMS - 1; step >= 0; step--) begin
      if (step < ret_count) chain_rank[chain_node[step]] = CNT_W'(step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= {ITEMS{OWN_VIRGIN}};
    end else begin
      for (int item = 0; item < ITEMS; item++) begin
        if (ret_valid && chain_items[item]) begin
          owner_q[item] <= OWN_LINKED;
          rank_q[item]  <= chain_rank[item];
        end else if (owner_q[item] == OWN_LINKED) begin
          if (ret_valid) rank_q[item] <= rank_q[item] + ret_count;
          if (pop_linked) rank_q[item] <= rank_q[item] - 1'b1;
        end
        if (pop_linked && head == item) owner_q[item] <= OWN_PREFETCH;
        if (pop_virgin && virgin_next == item) owner_q[item] <= OWN_PREFETCH;
        if (take && alloc_index == item) owner_q[item] <= OWN_CLIENT;
      end
    end
  end

  // RTL VIEW
  logic [  ITEMS-1:0][IDX_W-1:0] link;
  logic [PfDepth-1:0][IDX_W-1:0] pf_node;
  logic [  ITEMS-1:0]            is_linked;
  logic [  ITEMS-1:0]            is_prefetch;
  logic [  ITEMS-1:0]            is_client;
  logic [  ITEMS-1:0]            in_prefetch;
  logic                          ranks_distinct;
  logic                          prefetch_distinct;
  logic [     PfAw:0]            pf_fill;
  logic [  CNT_W-1:0]            linked_total;
  logic [  CNT_W-1:0]            prefetch_total;
  logic [  IDX_W-1:0]            live_head;

  always_comb begin
    for (int item = 0; item < ITEMS; item++) link[item] = dut.u_link.g_flops.mem[item];
    live_head = dut.live_head;
    pf_fill   = dut.pf_count_q;
    for (int slot = 0; slot < PfDepth; slot++) begin
      pf_node[slot] = dut.pf_mem[dut.pf_rd_q+PfAw'(slot)];
    end

    linked_total   = '0;
    prefetch_total = '0;
    for (int item = 0; item < ITEMS; item++) begin
      is_linked[item]   = owner_q[item] == OWN_LINKED;
      is_prefetch[item] = owner_q[item] == OWN_PREFETCH;
      is_client[item]   = owner_q[item] == OWN_CLIENT;
      linked_total += CNT_W'(is_linked[item]);
      prefetch_total += CNT_W'(is_prefetch[item]);
    end

    ranks_distinct = 1'b1;
    for (int item = 0; item < ITEMS; item++) begin
      for (int other = item + 1; other < ITEMS; other++) begin
        if (is_linked[item] && is_linked[other] && rank_q[item] == rank_q[other])
          ranks_distinct = 1'b0;
      end
    end

    in_prefetch = '0;
    prefetch_distinct = 1'b1;
    for (int slot = 0; slot < PfDepth; slot++) begin
      if (slot < pf_fill && pf_node[slot] < ITEMS) in_prefetch[pf_node[slot]] = 1'b1;
      if (slot < pf_fill && pf_node[slot] >= ITEMS) prefetch_distinct = 1'b0;
      for (int later = slot + 1; later < PfDepth; later++) begin
        if (later < pf_fill && pf_node[slot] == pf_node[later]) prefetch_distinct = 1'b0;
      end
    end
  end

  // PROPERTIES
  // The ghost owner of every item matches where the list keeps it: the linked
  // list walked from the live head holds exactly the linked items, once each.
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      a_client : assert (is_client == held_q);
      a_linked_count : assert (linked_total == dut.linked_q);
      a_prefetch_count : assert (prefetch_total == CNT_W'(pf_fill));
      a_prefetch_set : assert (prefetch_distinct && in_prefetch == is_prefetch);
      a_prefetch_ptrs :
      assert (PfAw'(dut.pf_rd_q + pf_fill[PfAw-1:0]) == dut.pf_wr_q);
      a_prefetch_fill : assert (pf_fill <= PfDepth);
      a_ranks : assert (ranks_distinct);
      a_virgin_range : assert (dut.virgin_q <= ITEMS);
      if (dut.linked_q != '0)
        a_head : assert (live_head < ITEMS && is_linked[live_head] && rank_q[live_head] == '0);
      for (int item = 0; item < ITEMS; item++) begin
        assert ((owner_q[item] == OWN_VIRGIN) == (item >= dut.virgin_q));
        if (is_linked[item]) assert (rank_q[item] < dut.linked_q);
        if (is_linked[item] && rank_q[item] + 1'b1 < dut.linked_q) begin
          assert (link[item] < ITEMS && is_linked[link[item]] && rank_q[link[item]] == rank_q[item] + 1'b1);
        end
        if (is_client[item] && linked_by_client_q[item]) assert (link[item] == client_link_q[item]);
      end
      a_conserved : assert (free_count + prefetch_count + held_total == ITEMS);
      if (alloc_valid) a_alloc_free : assert (alloc_index < ITEMS && !held_q[alloc_index]);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      c_chain_returned : cover (ret_valid && ret_count >= 2 && dut.linked_q != '0);
      c_all_linked : cover (dut.linked_q == ITEMS);
      c_reused : cover (take && dut.virgin_q == ITEMS && dut.linked_q != '0);
      c_return_in_pop : cover (ret_valid && dut.pop_wait_q);
    end
  end

endmodule
