// Pending fragment ring of the buffer: fragments waiting for their end, then for their links.
module cqf_buf_pend #(
    parameter integer BLK_W  = 13,
    parameter integer DESC_W = 11,
    parameter integer GEN_W  = 11,
    parameter integer BG_W   = 138
) (
    input  wire              clk,
    input  wire              rst_n,
    // admissions from the context engine
    input  wire              pend_admit,
    input  wire [       9:0] pend_ctx_in,
    input  wire [ GEN_W-1:0] pend_gen_in,
    input  wire [       8:0] pend_need_in,
    input  wire [      13:0] pend_bytes_in,
    input  wire [      52:0] pend_desc_in,
    output wire              pend_full,       // the limit of fragments waiting for an end
    output wire              pend_room,       // a ring slot for every open that can be in flight
    output wire              pend_group,      // fragments wait for an end
    // the waiting group as a whole
    output wire [       9:0] grp_ctx,
    output wire              grp_single,      // one context, one seal count
    output wire [ GEN_W-1:0] grp_gen,
    output wire [       9:0] grp_count,
    output wire [ BLK_W-1:0] grp_blocks,
    output wire [ BLK_W-1:0] grp_first_blk,
    output wire [ BLK_W-1:0] grp_last_blk,
    output wire [DESC_W-1:0] grp_first_desc,
    output wire [DESC_W-1:0] grp_last_desc,
    // fragment data from the writer
    input  wire              wd_frag_start,
    input  wire [ BLK_W-1:0] wd_frag_first,
    input  wire [DESC_W-1:0] wd_frag_desc,
    input  wire              wd_frag_done,
    input  wire [ BLK_W-1:0] wd_frag_last,
    output wire              pend_data_due,   // an admitted fragment still has data to come
    output wire              wd_frag_chain,   // the next fragment joins the group
    // ends
    input  wire              mark_push,
    input  wire              mark_slow,
    input  wire              mark_commit,
    input  wire              mark_void,       // settled at the end
    output wire              mark_room,
    input  wire [       9:0] mark_check_ctx,
    output wire              mark_hit,        // an end still linking may hold that context
    output wire              marks_idle,
    // records for linking
    output wire              bg_valid,
    input  wire              bg_take,
    output wire [  BG_W-1:0] bg_rec,
    input  wire              bg_done,
    input  wire              bg_done_last
);

  `include "cqf_defs.vh"
  `include "cqf_buf.vh"

  localparam integer CTX_W = CQF_CTX_W;
  localparam integer RW = BUF_RING_W;
  localparam integer MW = BUF_MARKS_W;

  // POINTERS
  // Fragments are admitted at adm_ptr_q, get their data at dat_ptr_q, are ended up to
  // ended_ptr_q, read for linking at fetch_ptr_q and done at done_ptr_q.
  reg  [        RW:0] adm_ptr_q;
  reg  [        RW:0] dat_ptr_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  reg  [        RW:0] ended_ptr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        RW:0] fetch_ptr_q;
  reg  [        RW:0] done_ptr_q;
  reg  [BUF_PEND_W:0] waiting_q;  // admitted since the last end

  reg                 pend_room_q;
  localparam [RW:0] ROOM_C = BUF_RING[RW:0] - {{(RW - 1) {1'b0}}, 2'd2};

  assign pend_full     = waiting_q[BUF_PEND_W];
  assign pend_room     = pend_room_q;
  assign pend_group    = (waiting_q != {(BUF_PEND_W + 1) {1'b0}});
  assign pend_data_due = (dat_ptr_q != adm_ptr_q);

  // GROUP
  // An end remembers the context of its fragments, or that they span several, so that a
  // seal or flush waits only for the ends that may still link into its context. A group
  // in one context whose fragments share one count of seals and flushes can be settled by
  // its end at once, from the sums and the chain ends kept here. The group fields follow
  // each admission a cycle late, which keeps them off the admission decision. An end
  // comes at least two cycles after its group's last admission, behind that fragment's
  // last beat.
  reg             adm_q;
  reg             adm_first_q;
  reg [CTX_W-1:0] adm_ctx_q;
  reg [GEN_W-1:0] adm_gen_q;
  reg [      8:0] adm_need_q;
  reg [CTX_W-1:0] grp_ctx_q;
  reg             grp_multi_q;
  reg [GEN_W-1:0] grp_gen_q;
  reg             grp_mixed_q;
  reg [BLK_W-1:0] grp_blocks_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_q <= 1'b0;
    end else begin
      adm_q <= pend_admit;
    end
  end

  always @(posedge clk) begin
    if (pend_admit) begin
      adm_first_q <= !pend_group;
      adm_ctx_q   <= pend_ctx_in;
      adm_gen_q   <= pend_gen_in;
      adm_need_q  <= pend_need_in;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_ctx_q    <= {CTX_W{1'b0}};
      grp_multi_q  <= 1'b0;
      grp_gen_q    <= {GEN_W{1'b0}};
      grp_mixed_q  <= 1'b0;
      grp_blocks_q <= {BLK_W{1'b0}};
    end else if (adm_q) begin
      grp_ctx_q <= adm_ctx_q;
      grp_multi_q <= !adm_first_q && (grp_multi_q || (grp_ctx_q != adm_ctx_q));
      grp_gen_q <= adm_gen_q;
      grp_mixed_q <= !adm_first_q && (grp_mixed_q || (grp_gen_q != adm_gen_q));
      grp_blocks_q <= (adm_first_q ? {BLK_W{1'b0}} : grp_blocks_q) +
          {{(BLK_W - 9) {1'b0}}, adm_need_q};
    end else if (mark_push) begin
      grp_blocks_q <= {BLK_W{1'b0}};
    end
  end

  assign grp_ctx    = grp_ctx_q;
  assign grp_single = !grp_multi_q && !grp_mixed_q;
  assign grp_gen    = grp_gen_q;
  assign grp_count  = waiting_q;
  assign grp_blocks = grp_blocks_q;

  // The writer chains each fragment of the group to the one before it, so an end that
  // settles the group returns all of its blocks and descriptors as one chain each.
  reg              chain_q;
  reg [ BLK_W-1:0] grp_first_blk_q;
  reg [ BLK_W-1:0] grp_last_blk_q;
  reg [DESC_W-1:0] grp_first_desc_q;
  reg [DESC_W-1:0] grp_last_desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= 1'b0;
    end else if (wd_frag_done) begin
      chain_q <= 1'b1;
    end else if (mark_push) begin
      chain_q <= 1'b0;
    end
  end

  assign wd_frag_chain = chain_q;

  // RING RAMS
  // The admission fields and the data fields of a slot are written at different times,
  // so each has a RAM of its own, and both are read together for linking.
  reg  [ BLK_W-1:0] first_q;
  reg  [DESC_W-1:0] didx_q;
  wire [ BLK_W-1:0] frag_first = wd_frag_start ? wd_frag_first : first_q;
  wire [DESC_W-1:0] frag_didx = wd_frag_start ? wd_frag_desc : didx_q;

  always @(posedge clk) begin
    if (wd_frag_start) begin
      first_q <= wd_frag_first;
      didx_q  <= wd_frag_desc;
    end
    if (wd_frag_start && !chain_q) begin
      grp_first_blk_q  <= wd_frag_first;
      grp_first_desc_q <= wd_frag_desc;
    end
    if (wd_frag_done) begin
      grp_last_blk_q  <= wd_frag_last;
      grp_last_desc_q <= frag_didx;
    end
  end

  assign grp_first_blk  = grp_first_blk_q;
  assign grp_last_blk   = grp_last_blk_q;
  assign grp_first_desc = grp_first_desc_q;
  assign grp_last_desc  = grp_last_desc_q;

  wire fetch;
  wire [BUF_RO_W-1:0] ro_rd_data;
  wire [BUF_RD_W-1:0] rd_rd_data;

  cqf_ram_1r1w #(
      .DEPTH (BUF_RING),
      .WIDTH (BUF_RO_W),
      .ADDR_W(RW)
  ) u_ring_open (
      .clk        (clk),
      .ram_wr_en  (pend_admit),
      .ram_wr_addr(adm_ptr_q[RW-1:0]),
      .ram_wr_data({pend_ctx_in, pend_gen_in, pend_need_in, pend_bytes_in, pend_desc_in}),
      .ram_rd_en  (fetch),
      .ram_rd_addr(fetch_ptr_q[RW-1:0]),
      .ram_rd_data(ro_rd_data)
  );

  cqf_ram_1r1w #(
      .DEPTH (BUF_RING),
      .WIDTH (BUF_RD_W),
      .ADDR_W(RW)
  ) u_ring_data (
      .clk        (clk),
      .ram_wr_en  (wd_frag_done),
      .ram_wr_addr(dat_ptr_q[RW-1:0]),
      .ram_wr_data({frag_first, wd_frag_last, frag_didx}),
      .ram_rd_en  (fetch),
      .ram_rd_addr(fetch_ptr_q[RW-1:0]),
      .ram_rd_data(rd_rd_data)
  );

  // END MARKS
  // Each end that ended fragments leaves a mark with the ring position after its last
  // one. A mark is fetched from at fetch_mark_q and stays pending until its last record
  // has been linked. A settled end has nothing to link, so its mark is fetched as a
  // single record that moves both pointers past the group.
  reg  [         RW:0] mark_end                          [0:BUF_MARKS-1];
  reg  [    CTX_W-1:0] mark_ctx                          [0:BUF_MARKS-1];
  reg                  mark_multi                        [0:BUF_MARKS-1];
  reg                  mark_slow_q                       [0:BUF_MARKS-1];
  reg                  mark_commit_q                     [0:BUF_MARKS-1];
  reg                  mark_void_q                       [0:BUF_MARKS-1];
  reg  [BUF_MARKS-1:0] mark_live_q;
  reg  [         MW:0] wr_mark_q;
  reg  [         MW:0] fetch_mark_q;
  reg  [         MW:0] done_mark_q;

  wire [       MW-1:0] wr_slot = wr_mark_q[MW-1:0];
  wire [       MW-1:0] fetch_slot = fetch_mark_q[MW-1:0];
  wire [       MW-1:0] done_slot = done_mark_q[MW-1:0];

  assign mark_room  = ((wr_mark_q - done_mark_q) != BUF_MARKS[MW:0]);
  assign marks_idle = (mark_live_q == {BUF_MARKS{1'b0}});

  always @(posedge clk) begin
    if (mark_push) begin
      mark_end[wr_slot]      <= adm_ptr_q;
      mark_ctx[wr_slot]      <= grp_ctx_q;
      mark_multi[wr_slot]    <= grp_multi_q;
      mark_slow_q[wr_slot]   <= mark_slow;
      mark_commit_q[wr_slot] <= mark_commit;
      mark_void_q[wr_slot]   <= mark_void;
    end
  end

  reg [BUF_MARKS-1:0] hits;
  integer m;
  always @(*) begin
    for (m = 0; m < BUF_MARKS; m = m + 1) begin
      hits[m] = mark_live_q[m] && !mark_void_q[m] &&
          (mark_multi[m] || (mark_ctx[m] == mark_check_ctx));
    end
  end

  assign mark_hit = |hits;

  // FETCH
  // Records are read ahead into a queue of four, counting the read in flight.
  reg                     f1_q;
  reg  [BUF_BG_FLAGS-1:0] f1_flags_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the fetch keeps a place for every read
  wire                    candq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the count bound below keeps the queue from filling
  wire [             2:0] candq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    fetch_void = mark_void_q[fetch_slot];
  wire                    fetch_last = fetch_void || ((fetch_ptr_q + 1'b1) == mark_end[fetch_slot]);
  assign fetch = (fetch_mark_q != wr_mark_q) && (({1'b0, candq_count} + {3'b000, f1_q}) < 4'd4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_q       <= 1'b0;
      f1_flags_q <= {BUF_BG_FLAGS{1'b0}};
    end else begin
      f1_q <= fetch;
      if (fetch) begin
        f1_flags_q[BUF_BG_SLOW]   <= mark_slow_q[fetch_slot];
        f1_flags_q[BUF_BG_COMMIT] <= mark_commit_q[fetch_slot];
        f1_flags_q[BUF_BG_LAST]   <= fetch_last;
        f1_flags_q[BUF_BG_VOID]   <= fetch_void;
      end
    end
  end

  cqf_fifo #(
      .WIDTH (BUF_BG_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_candq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (f1_q),
      .fifo_in_ready (candq_in_ready),
      .fifo_in_data  ({ro_rd_data, rd_rd_data, f1_flags_q}),
      .fifo_out_valid(bg_valid),
      .fifo_out_ready(bg_take),
      .fifo_out_data (bg_rec),
      .fifo_count    (candq_count)
  );

  // RING ROOM
  // The room is formed from the pointers of the next cycle, with and without an
  // admission, so the admission only picks one.
  wire [RW:0] done_next = !bg_done ? done_ptr_q :
      (bg_done_last ? mark_end[done_slot] : done_ptr_q + 1'b1);
  wire [RW:0] held_next = adm_ptr_q - done_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_room_q <= 1'b1;
    end else begin
      pend_room_q <= pend_admit ? (held_next < ROOM_C - 1'b1) : (held_next < ROOM_C);
    end
  end

  // POINTER UPDATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ptr_q    <= {(RW + 1) {1'b0}};
      dat_ptr_q    <= {(RW + 1) {1'b0}};
      ended_ptr_q  <= {(RW + 1) {1'b0}};
      fetch_ptr_q  <= {(RW + 1) {1'b0}};
      done_ptr_q   <= {(RW + 1) {1'b0}};
      waiting_q    <= {(BUF_PEND_W + 1) {1'b0}};
      wr_mark_q    <= {(MW + 1) {1'b0}};
      fetch_mark_q <= {(MW + 1) {1'b0}};
      done_mark_q  <= {(MW + 1) {1'b0}};
      mark_live_q  <= {BUF_MARKS{1'b0}};
    end else begin
      if (pend_admit) begin
        adm_ptr_q <= adm_ptr_q + 1'b1;
        waiting_q <= waiting_q + 1'b1;
      end
      if (mark_push) begin
        ended_ptr_q <= adm_ptr_q;
        waiting_q   <= {(BUF_PEND_W + 1) {1'b0}};
        wr_mark_q   <= wr_mark_q + 1'b1;
      end
      if (wd_frag_done) begin
        dat_ptr_q <= dat_ptr_q + 1'b1;
      end
      if (fetch) begin
        fetch_ptr_q <= fetch_void ? mark_end[fetch_slot] : fetch_ptr_q + 1'b1;
        if (fetch_last) begin
          fetch_mark_q <= fetch_mark_q + 1'b1;
        end
      end
      if (bg_done) begin
        done_ptr_q <= bg_done_last ? mark_end[done_slot] : done_ptr_q + 1'b1;
        if (bg_done_last) begin
          done_mark_q <= done_mark_q + 1'b1;
        end
      end
      for (m = 0; m < BUF_MARKS; m = m + 1) begin
        if (mark_push && (wr_slot == m[MW-1:0])) begin
          mark_live_q[m] <= 1'b1;
        end else if (bg_done && bg_done_last && (done_slot == m[MW-1:0])) begin
          mark_live_q[m] <= 1'b0;
        end
      end
    end
  end

endmodule
