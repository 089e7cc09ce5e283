module cqf_buf_flush_chk #(
    parameter int END_CREDIT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_q,
    input logic [63:0] flush_stream_en,
    input logic        buf_flush_busy,
    // context engine
    input logic        ctx_wr_en,
    input logic [ 9:0] ctx_wr_addr,
    input logic [ 1:0] ctx_wr_state,
    input logic [ 6:0] ctx_wr_cnt,
    input logic [12:0] ctx_wr_res,
    input logic [ 9:0] c1_ctx_q,
    input logic        admit,
    input logic [ 8:0] open_need,
    input logic        e_unres,
    input logic [12:0] e_need_b,
    input logic        end_unres,
    input logic [ 9:0] grp_count,
    input logic [12:0] grp_blocks,
    input logic        seal_ok,
    input logic        flush_ok,
    input logic        drop_ok,
    input logic [ 6:0] cx_cnt,
    input logic [12:0] cx_res,
    // reservations and credits
    input logic [13:0] res_blocks_q,
    input logic [13:0] res_descs_q,
    input logic        credit_push,
    input logic [ 54:0] credit_new,
    input logic        end_step,
    input logic        end_last,
    input logic        pop_seal,
    input logic        pop_flush,
    input logic [13:0] cred_blocks,
    input logic [13:0] cred_descs,
    input logic        flq_push,
    input logic [56:0] flq_push_data,
    input logic [12:0] acc_blocks_q,
    input logic [11:0] acc_descs_q,
    input logic        evq_push,
    input logic        evq_in_ready,
    input logic [63:0] fall,
    // ends, pass operations and due times
    input logic        c1_end,
    input logic        e_orphan,
    input logic        e_link,
    input logic        take_flush,
    input logic        take_other,
    input logic        c1_flush,
    input logic        held_freed,
    input logic [ 9:0] held_q,
    input logic [31:0] time_now_lo,
    input logic [31:0] fall_due,
    // voided seal credits
    input logic        void_done,
    input logic        void_hit,
    input logic        void_own,  // a pass's void, whose counts go straight to the pass
    input logic [ 9:0] void_descs,
    input logic [12:0] void_blocks,
    input logic        void_take,
    input logic [11:0] void_take_descs,
    input logic [12:0] void_take_blocks,
    // new data of held symbols added to queued seal credits
    input logic        again_merge,
    input logic        add_done,
    input logic        add_hit,
    input logic [ 9:0] add_descs,
    input logic [12:0] add_blocks
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ADMISSION
  // Reservations credited at packet ends have no flush, so that buffer keeps every stream on.
  a_end_credit_no_flush :
  assert property ((END_CREDIT != 0) |-> (flush_stream_en == '1));
  a_no_admit_off :
  assert property (admit |-> flush_stream_en[c1_ctx_q[9:4]]);
  a_evq_room :
  assert property (evq_push |-> evq_in_ready);
  // One write disables the streams of one entry at most.
  logic [15:0] fall_entries;
  always_comb for (int n = 0; n < 16; n++) fall_entries[n] = |fall[4*n+:4];
  a_fall_one_entry :
  assert property ($onehot0(fall_entries));
  // The due time of a fall is picked a cycle later from a registered compare.
  a_falls_apart :
  assert property (|fall |=> !(|fall));

  // RESERVATIONS
  // Every reserved block and descriptor belongs to one open or sealed context not yet
  // credited, to a queued seal, drop or flush credit, or to the flush pass being summed.
  // With END_CREDIT a committed end moves its fragment into the group of its packet,
  // which becomes one credit at the packet's last end, and a seal credits nothing.
  logic end_keep;
  int   group_blocks;
  int   group_descs;
  assign end_keep = (END_CREDIT != 0) && end_step && !e_unres;
  int ctx_res[1024];
  int ctx_cnt[1024];
  int in_ctx_blocks;
  int in_ctx_descs;
  int credit_blocks;
  int credit_descs;
  int void_table_blocks;  // moved out of queued seal credits, waiting for their pass
  int void_table_descs;
  int add_blocks_held;  // on their way into a queued seal credit
  int add_descs_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 1024; c++) begin
        ctx_res[c] <= 0;
        ctx_cnt[c] <= 0;
      end
      in_ctx_blocks <= 0;
      in_ctx_descs  <= 0;
      group_blocks  <= 0;
      group_descs   <= 0;
      credit_blocks <= 0;
      credit_descs  <= 0;
      void_table_blocks <= 0;
      add_blocks_held <= 0;
      add_descs_held <= 0;
      void_table_descs  <= 0;
    end else begin
      if (admit) begin
        ctx_res[c1_ctx_q] <= ctx_res[c1_ctx_q] + int'(open_need);
        ctx_cnt[c1_ctx_q] <= ctx_cnt[c1_ctx_q] + 1;
      end
      if (e_unres) begin
        ctx_res[c1_ctx_q] <= ctx_res[c1_ctx_q] - int'(e_need_b);
        ctx_cnt[c1_ctx_q] <= ctx_cnt[c1_ctx_q] - 1;
      end
      if (end_unres) begin
        // The settled abort restores the counts from before its group, which must be
        // the counts less the group's.
        if (END_CREDIT == 0) begin
          a_settle_counts :
          assert (int'(ctx_wr_res) == ctx_res[c1_ctx_q] - int'(grp_blocks) &&
                  int'(ctx_wr_cnt) == ctx_cnt[c1_ctx_q] - int'(grp_count))
          else
            $error(
                "context %0d settled to %0d blocks and %0d descriptors, expected %0d and %0d",
                c1_ctx_q,
                ctx_wr_res,
                ctx_wr_cnt,
                ctx_res[c1_ctx_q] - int'(grp_blocks),
                ctx_cnt[c1_ctx_q] - int'(grp_count)
            );
        end
        ctx_res[c1_ctx_q] <= ctx_res[c1_ctx_q] - int'(grp_blocks);
        ctx_cnt[c1_ctx_q] <= ctx_cnt[c1_ctx_q] - int'(grp_count);
      end
      if ((END_CREDIT == 0) && (seal_ok || flush_ok || drop_ok)) begin
        a_ctx_res :
        assert (int'(cx_res) == ctx_res[c1_ctx_q] && int'(cx_cnt) == ctx_cnt[c1_ctx_q])
        else
          $error(
              "context %0d holds %0d blocks and %0d descriptors, reserved %0d and %0d",
              c1_ctx_q,
              cx_res,
              cx_cnt,
              ctx_res[c1_ctx_q],
              ctx_cnt[c1_ctx_q]
          );
        ctx_res[c1_ctx_q] <= 0;
        ctx_cnt[c1_ctx_q] <= 0;
      end
      if (END_CREDIT == 0) begin
        in_ctx_blocks <= in_ctx_blocks + (admit ? int'(open_need) : 0) -
            (e_unres ? int'(e_need_b) : 0) - (end_unres ? int'(grp_blocks) : 0) -
            ((seal_ok || flush_ok || drop_ok) ? int'(cx_res) : 0);
        in_ctx_descs <= in_ctx_descs + (admit ? 1 : 0) - (e_unres ? 1 : 0) -
            (end_unres ? int'(grp_count) : 0) -
            ((seal_ok || flush_ok || drop_ok) ? int'(cx_cnt) : 0);
      end else begin
        // An end settled at once or linked in the background queues its admitted total
        // at once, or gives it back.
        in_ctx_blocks <= in_ctx_blocks + (admit ? int'(open_need) : 0) -
            ((e_unres || end_keep) ? int'(e_need_b) : 0) - (end_unres ? int'(grp_blocks) : 0) -
            ((credit_push && !end_last) ? int'(credit_new[44:32]) : 0);
        in_ctx_descs <= in_ctx_descs + (admit ? 1 : 0) - ((e_unres || end_keep) ? 1 : 0) -
            (end_unres ? int'(grp_count) : 0) -
            ((credit_push && !end_last) ? int'(credit_new[54:45]) : 0);
        if (end_step) begin
          group_blocks <= end_last ? 0 : group_blocks + (end_keep ? int'(e_need_b) : 0);
          group_descs  <= end_last ? 0 : group_descs + (end_keep ? 1 : 0);
        end
      end
      add_blocks_held <= add_blocks_held + (again_merge ? int'(cx_res) : 0) -
          (add_done ? int'(add_blocks) : 0);
      add_descs_held <= add_descs_held + (again_merge ? int'(cx_cnt) : 0) -
          (add_done ? int'(add_descs) : 0);
      credit_blocks <= credit_blocks + (credit_push ? int'(credit_new[44:32]) : 0) +
          ((add_done && add_hit) ? int'(add_blocks) : 0) +
          (flq_push ? int'(flq_push_data[44:32]) : 0) -
          ((pop_seal || pop_flush) ? int'(cred_blocks) : 0) -
          ((void_done && void_hit) ? int'(void_blocks) : 0);
      credit_descs <= credit_descs + (credit_push ? int'(credit_new[54:45]) : 0) +
          ((add_done && add_hit) ? int'(add_descs) : 0) +
          (flq_push ? int'(flq_push_data[56:45]) : 0) -
          ((pop_seal || pop_flush) ? int'(cred_descs) : 0) -
          ((void_done && void_hit) ? int'(void_descs) : 0);
      void_table_blocks <= void_table_blocks +
          ((void_done && void_hit && !void_own) ? int'(void_blocks) : 0) -
          (void_take ? int'(void_take_blocks) : 0);
      void_table_descs <= void_table_descs +
          ((void_done && void_hit && !void_own) ? int'(void_descs) : 0) -
          (void_take ? int'(void_take_descs) : 0);
    end
  end

  a_res_blocks_kept :
  assert property (int'(res_blocks_q) ==
                   in_ctx_blocks + group_blocks + credit_blocks + void_table_blocks +
                   add_blocks_held + int'(acc_blocks_q))
  else
    $error(
        "reserved blocks %0d: contexts %0d ended %0d credits %0d voided %0d flush pass %0d",
        res_blocks_q,
        in_ctx_blocks,
        group_blocks,
        credit_blocks,
        void_table_blocks,
        acc_blocks_q
    );
  a_res_descs_kept :
  assert property (int'(res_descs_q) ==
                   in_ctx_descs + group_descs + credit_descs + void_table_descs +
                   add_descs_held + int'(acc_descs_q))
  else
    $error(
        "reserved descriptors %0d: contexts %0d ended %0d credits %0d voided %0d flush pass %0d",
        res_descs_q,
        in_ctx_descs,
        group_descs,
        credit_descs,
        void_table_descs,
        acc_descs_q
    );

  // DONE
  // Busy falls only once every context of the streams disabled since it rose is free.
  logic [ 1:0] ctx_state[1024];
  logic [63:0] flushed;
  logic        busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 1024; c++) ctx_state[c] <= 2'd0;
      flushed <= '0;
      busy_q  <= 1'b0;
    end else begin
      busy_q <= buf_flush_busy;
      if (ctx_wr_en && !init_q) ctx_state[ctx_wr_addr] <= ctx_wr_state;
      if (busy_q && !buf_flush_busy) begin
        for (int c = 0; c < 1024; c++) begin
          if (flushed[c/16]) begin
            a_done_free :
            assert (ctx_state[c] == 2'd0)
            else $error("flush done with context %0d in state %0d", c, ctx_state[c]);
          end
        end
        flushed <= fall;
      end else begin
        flushed <= flushed | fall;
      end
    end
  end

  // ORPHANS
  // A fragment whose stream was flushed before its message ended keeps its reservation
  // for the flush credit, whether the message ends good or bad.
  a_orphan_end_keeps :
  assert property (c1_end && e_orphan |-> !e_unres && !e_link);

  // PASS OPERATIONS
  // A pass operation takes a cycle that no other request wants, and only one is out, so
  // it holds up an open or end by one engine operation at most.
  int pass_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_out <= 0;
    else pass_out <= pass_out + (take_flush ? 1 : 0) - (c1_flush ? 1 : 0);
  end

  a_pass_one_out :
  assert property (pass_out <= 1);
  a_pass_idle_slot :
  assert property (take_flush |-> !take_other);
  a_held_freed_counted :
  assert property (held_freed |-> held_q != 10'd0);

  // DUE ORDER
  // Flush credits fall due in the order of their writes while the previous due time is
  // less than the credit margin behind local time.
  logic [31:0] prev_due;
  logic        prev_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_due   <= '0;
    end else if (evq_push) begin
      if (prev_valid && $signed(time_now_lo - prev_due) < 32'sd65536) begin
        a_due_order :
        assert ($signed(fall_due - prev_due) >= 0)
        else $error("flush credit due at %0d before the previous one at %0d", fall_due, prev_due);
      end
      prev_valid <= 1'b1;
      prev_due   <= fall_due;
    end
  end

  c_flush_pass :
  cover property (flush_ok);
  c_flush_credit :
  cover property (pop_flush);

endmodule

bind cqf_buf cqf_buf_flush_chk #(
    .END_CREDIT(END_CREDIT)
) u_cqf_buf_flush_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_q         (init_q),
    .flush_stream_en(flush_stream_en),
    .buf_flush_busy (buf_flush_busy),
    .ctx_wr_en      (ctx_wr_en),
    .ctx_wr_addr    (ctx_wr_addr),
    .ctx_wr_state   (ctx_wr_data[1:0]),
    .ctx_wr_cnt     (ctx_wr_data[BUF_CX_CNT_LO+:BUF_CCNT_W] - ctx_wr_data[BUF_CX_SCNT_LO+:BUF_CCNT_W]),
    .ctx_wr_res     (ctx_wr_data[BUF_CX_RES_LO+:13]),
    .c1_ctx_q       (c1_ctx_q),
    .admit          (admit),
    .open_need      (open_need),
    .e_unres        (e_unres),
    .e_need_b       (e_need_b),
    .end_unres      (end_unres),
    .grp_count      (grp_count),
    .grp_blocks     (grp_blocks),
    .seal_ok        (seal_ok || again_open || again_new || held_new || free_push || flush_left),
    .flush_ok       (flush_ok),
    .drop_ok        (drop_ok),
    .cx_cnt         (new_descs),
    .cx_res         (raw_res),
    .res_blocks_q   (u_admit.res_blocks_q),
    .res_descs_q    (u_admit.res_descs_q),
    .credit_push    (u_admit.credit_push),
    .credit_new     (u_admit.credit_new),
    .end_step       (end_step && e_slow),
    .end_last       (end_last && e_slow),
    .pop_seal       (u_admit.pop_seal),
    .pop_flush      (u_admit.pop_flush),
    .cred_blocks    (u_admit.cred_blocks),
    .cred_descs     (u_admit.cred_descs),
    .flq_push       (fl_credit_valid && fl_credit_ready),
    .flq_push_data  (fl_credit_data),
    .acc_blocks_q   (u_flush.acc_blocks_q + (u_flush.op_add_q ? u_flush.op_blocks_q : 13'd0)),
    .acc_descs_q    (u_flush.acc_descs_q + (u_flush.op_add_q ? {5'd0, u_flush.op_descs_q} : 12'd0)),
    .evq_push       (u_flush.ev_push_q),
    .evq_in_ready   (u_flush.evq_in_ready),
    .fall           (u_flush.fall),
    .c1_end         (c1_end),
    .e_orphan       (e_orphan),
    .e_link         (e_link),
    .take_flush     (u_cmd.take_flush),
    .take_other     (u_cmd.take_seal || u_cmd.take_free || u_cmd.take_end || take_open),
    .c1_flush       (c1_flush),
    .held_freed     (u_flush.held_freed),
    .held_q         (u_flush.held_q),
    .time_now_lo    (time_now_lo),
    .fall_due       (u_flush.ev_in_q[BUF_EV_DUE_LO+:32]),
    .void_done      (void_done),
    .void_hit       (void_hit),
    .void_own       (own_done),
    .void_descs     (void_descs),
    .void_blocks    (void_blocks),
    .void_take      (u_flush.void_take),
    .void_take_descs(u_flush.void_descs),
    .void_take_blocks(u_flush.void_blocks),
    .again_merge    (again_merge),
    .add_done       (add_done),
    .add_hit        (add_hit),
    .add_descs      (add_descs),
    .add_blocks     (add_blocks)
);
