module cqf_buf_chk #(
    parameter int BLOCKS     = 6144,
    parameter int END_CREDIT = 0,
    parameter int VOID_SLOTS = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         init_q,
    // ports
    input logic         wr_open_valid,
    input logic         wr_open_ready,
    input logic [  9:0] wr_open_ctx,
    input logic [ 15:0] wr_open_tag,
    input logic [ 52:0] wr_open_desc,
    input logic [ 13:0] wr_open_bytes,
    input logic [ 31:0] wr_open_sof,
    input logic [ 31:0] time_now_lo,
    input logic         wr_rsp_valid,
    input logic [  2:0] wr_rsp_code,
    input logic         wr_data_valid,
    input logic         wr_data_ready,
    input logic [ 63:0] wr_data,
    input logic         wr_data_last,
    input logic         wr_end_valid,
    input logic         wr_end_ready,
    input logic         wr_end_commit,
    input logic         rd_seal_valid,
    input logic         rd_seal_ready,
    input logic [  9:0] rd_seal_ctx,
    input logic [ 15:0] rd_seal_tag,
    input logic [ 31:0] rd_seal_release,
    input logic         rd_seal_again,
    input logic         push_credit,
    input logic [ 31:0] push_due,
    input logic         rd_desc_valid,
    input logic         rd_desc_ready,
    input logic [ 79:0] rd_desc_data,
    input logic         rd_desc_last,
    input logic         rd_desc_empty,
    input logic         rd_blk_req_valid,
    input logic         rd_blk_req_ready,
    input logic [ 12:0] rd_blk_req_addr,
    input logic         rd_blk_valid,
    input logic         rd_blk_ready,
    input logic [511:0] rd_blk_data,
    input logic [ 12:0] rd_blk_next,
    input logic         rd_free_valid,
    input logic         rd_free_ready,
    input logic [  9:0] rd_free_ctx,
    input logic         buf_irq_exhaust,
    // internal
    input logic [ 13:0] blk_free_count,
    input logic [  2:0] blk_pf_count,
    input logic         blk_alloc_valid,
    input logic         blk_alloc_take,
    input logic [ 12:0] desc_free_count,
    input logic [  2:0] desc_pf_count,
    input logic         desc_alloc_valid,
    input logic         desc_alloc_take,
    input logic         end_step,
    input logic         frag_step,
    input logic         settle,
    input logic [  9:0] settle_descs,
    input logic [ 12:0] settle_blocks,
    input logic         e_link,
    input logic         e_return,
    input logic [  8:0] e_need,
    input logic         free_lists,
    input logic [ 12:0] cx_chain,
    input logic [  6:0] cx_dcnt,
    input logic [  9:0] c1_ctx_q,
    input logic [ 10:0] adm_ptr_q,
    input logic [ 10:0] end_ptr_q,
    input logic [ 10:0] done_ptr_q,
    input logic [ 10:0] inflight_q,
    input logic         admit,
    input logic [ 13:0] c1_bytes_q,
    input logic [  8:0] open_need,
    input logic         fast_link,
    input logic         fast_link_ok,
    input logic [  3:0] marks_held,
    input logic         slow_hold_q,
    input logic         open_issue,
    input logic         link_issue,
    input logic         end_push,
    input logic [ 31:0] end_due,
    input logic         end_last,
    input logic         wd_frag_start,
    input logic         wd_frag_done,
    input logic [ 13:0] res_blocks_q,
    input logic [ 13:0] res_descs_q,
    input logic [ 11:0] credq_count,
    input logic         credq_head_valid,
    input logic [ 31:0] credit_due,
    input logic [ 31:0] flush_due,
    input logic         apply_cred,
    input logic         pop_seal,
    input logic         pop_flush,
    input logic         at_open,
    input logic [ 31:0] cmd_time,
    input logic         ctx_wr_en,
    input logic [  9:0] ctx_wr_addr,
    input logic [123:0] ctx_wr_data,
    input logic         chained_q,
    input logic [123:0] chain_rec_q,
    input logic         pend_room,
    input logic         c1_conflict,
    input logic         replay_hold,
    // stale contexts
    input logic [ 63:0] flush_stream_en,
    input logic         admit_fresh,
    input logic [ 31:0] admit_release,
    input logic         drop_ok,
    input logic [ 31:0] drop_release,
    input logic [ 31:0] cx_release,
    input logic [  6:0] cx_cnt,
    // voided seal credits
    input logic [ 11:0] rd_desc_credit,
    input logic         rd_void_valid,
    input logic         rd_void_ready,
    input logic [ 10:0] rd_void_slot,
    input logic [  5:0] rd_void_stream,
    input logic         c1_seal,
    input logic         c1_again,
    input logic         again_new,
    input logic         again_push,
    input logic         again_open,
    input logic         free_push,
    input logic         unreserve,
    input logic         free_op,
    input logic         add_start,
    input logic         add_done,
    input logic         add_hit,
    input logic [ 10:0] add_slot,
    input logic [  9:0] add_descs,
    input logic [ 12:0] add_blocks,
    input logic         walk_empty,
    input logic [ 15:0] c1_tag_q,
    input logic [ 10:0] credq_wr_addr,
    input logic [ 54:0] push_data,
    input logic [ 54:0] credq_head,
    input logic         void_busy,
    input logic         void_full,
    input logic         void_done,
    input logic         void_hit,
    input logic [  9:0] void_descs,
    input logic [ 12:0] void_blocks,
    input logic         void_take,
    input logic [  5:0] void_take_stream,
    input logic [ 12:0] void_take_blocks,
    input logic [ 11:0] void_take_descs,
    input logic         flush_head_valid,
    input logic [  3:0] flush_head_entry,
    input logic [  2:0] flush_head_mask,
    // credits of again walks voided by a flush pass, and free records kept for a pass
    input logic         add_wait,
    input logic         own_wait,
    input logic         own_start,
    input logic [ 10:0] own_slot,
    input logic         own_done,
    input logic         open_free,
    input logic [  6:0] free_new_descs,
    input logic [ 12:0] free_res,
    input logic         free_left
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKE STABILITY
  property hold_valid(valid, ready);
    valid && !ready |=> valid;
  endproperty
  property hold_data(valid, ready, data);
    valid && !ready |=> $stable(
        data
    );
  endproperty

  a_open_hold :
  assert property (hold_valid(wr_open_valid, wr_open_ready));
  a_open_data :
  assert property (hold_data(
      wr_open_valid,
      wr_open_ready,
      {
        wr_open_ctx, wr_open_tag, wr_open_desc, wr_open_bytes, wr_open_sof
      }
  ));
  a_data_hold :
  assert property (hold_valid(wr_data_valid, wr_data_ready));
  a_data_data :
  assert property (hold_data(wr_data_valid, wr_data_ready, {wr_data, wr_data_last}));
  a_end_hold :
  assert property (hold_valid(wr_end_valid, wr_end_ready));
  a_end_data :
  assert property (hold_data(wr_end_valid, wr_end_ready, wr_end_commit));
  a_seal_hold :
  assert property (hold_valid(rd_seal_valid, rd_seal_ready));
  a_seal_data :
  assert property (hold_data(
      rd_seal_valid, rd_seal_ready, {rd_seal_ctx, rd_seal_tag, rd_seal_release, rd_seal_again}
  ));
  a_req_hold :
  assert property (hold_valid(rd_blk_req_valid, rd_blk_req_ready));
  a_req_data :
  assert property (hold_data(rd_blk_req_valid, rd_blk_req_ready, rd_blk_req_addr));
  a_free_hold :
  assert property (hold_valid(rd_free_valid, rd_free_ready));
  a_free_data :
  assert property (hold_data(rd_free_valid, rd_free_ready, rd_free_ctx));
  a_desc_hold :
  assert property (hold_valid(rd_desc_valid, rd_desc_ready));
  a_desc_data :
  assert property (hold_data(
      rd_desc_valid, rd_desc_ready, {rd_desc_data, rd_desc_last, rd_desc_empty}
  ));
  a_blk_hold :
  assert property (hold_valid(rd_blk_valid, rd_blk_ready));
  a_blk_data :
  assert property (hold_data(rd_blk_valid, rd_blk_ready, {rd_blk_data, rd_blk_next}));
  a_void_hold :
  assert property (hold_valid(rd_void_valid, rd_void_ready));
  a_void_data :
  assert property (hold_data(rd_void_valid, rd_void_ready, {rd_void_slot, rd_void_stream}));

  // CLOSED IN RESET AND WHILE INITIALIZING
  // The reset check starts at the second edge in reset, because the state is arbitrary until the
  // first edge has applied it.
  wire closed = !wr_open_ready && !wr_end_ready && !rd_seal_ready && !rd_free_ready && !rd_blk_req_ready && !wr_data_ready &&
      !rd_void_ready;
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> closed);
  a_init_closed :
  assert property (init_q |-> closed);

  // END CHAIN
  // A chained end step reads the held record, which must be the word the context RAM holds.
  logic [123:0] ctx_shadow[1024];

  always_ff @(posedge clk) begin
    if (ctx_wr_en) begin
      ctx_shadow[ctx_wr_addr] <= ctx_wr_data;
    end
  end

  a_chain_record :
  assert property (chained_q |-> chain_rec_q == ctx_shadow[c1_ctx_q]);
  a_chain_context :
  assert property (chained_q |-> c1_ctx_q == $past(c1_ctx_q));
  c_chain :
  cover property (chained_q ##1 chained_q);

  // Flags formed a cycle ahead
  a_ring_room :
  assert property (pend_room == ((adm_ptr_q - done_ptr_q) < 11'd1022));
  a_conflict_idle :
  assert property (c1_conflict |-> !replay_hold);

  // WRITER RULES
  a_bytes_nonzero :
  assert property (wr_open_valid |-> wr_open_bytes != 14'd0);
  a_ring_order :
  assert property ((adm_ptr_q - end_ptr_q) <= 11'd512);
  a_ring_held :
  assert property ((adm_ptr_q - done_ptr_q) <= 11'd1024 && (end_ptr_q - done_ptr_q) <= 11'd1024);
  a_marks_held :
  assert property (marks_held <= 4'd8);
  // A fragment linked in the background finds its context live, with no seal or flush
  // since its admission: an orphan group in one context is settled at its end, any other
  // group that may hold one is held in front of the commands, and seals and flushes of
  // the context wait for the links.
  a_fast_link :
  assert property (fast_link |-> fast_link_ok);
  // Nothing is taken from the command queue while an end holds it for its own links.
  a_slow_hold :
  assert property (slow_hold_q |-> !open_issue);
  a_irq_code :
  assert property (buf_irq_exhaust == (wr_rsp_valid && (wr_rsp_code == 3'd1 || wr_rsp_code == 3'd2)));
  a_rsp_code :
  assert property (wr_rsp_valid |-> wr_rsp_code <= 3'd5);
  a_res_blocks :
  assert property (int'(res_blocks_q) <= BLOCKS);
  a_res_descs :
  assert property (res_descs_q <= 14'd2048);
  a_desc_empty :
  assert property (rd_desc_valid && rd_desc_empty |-> rd_desc_last);
  // Each queued credit still holds a reserved descriptor, which bounds the queue. A voided
  // credit keeps one.
  a_credq_bound :
  assert property (int'(credq_count) <= int'(res_descs_q));
  a_end_once :
  assert property (frag_step |-> e_link != e_return);

  // CREDIT RETURN
  // A credit leaves the queue for an open that arrived at or after its due cycle, or
  // once local time is the margin past due. An overdue head leaves within two cycles.
  localparam logic [31:0] MARGIN = 32'd65536;

  function automatic bit late_by(input logic [31:0] later, input logic [31:0] earlier,
                                 input logic [31:0] cycles);
    logic [31:0] diff;
    diff = later - earlier;
    return !diff[31] && diff >= cycles;
  endfunction

  logic [31:0] time_prev;
  logic        judged;
  logic        overdue;
  logic        head_overdue;
  always_ff @(posedge clk) time_prev <= time_now_lo;
  logic        flush_judged;
  logic        flush_overdue;
  assign judged        = at_open && late_by(cmd_time, credit_due, 32'd0);
  assign overdue       = late_by(time_prev, credit_due, MARGIN);
  assign head_overdue  = credq_head_valid && late_by(time_now_lo, credit_due, MARGIN);
  assign flush_judged  = at_open && late_by(cmd_time, flush_due, 32'd0);
  assign flush_overdue = late_by(time_prev, flush_due, MARGIN);

  // Seal credits and flush credits leave their own queues, each by its own due cycle.
  a_credit_due :
  assert property (pop_seal |-> judged || overdue);
  a_flush_credit_due :
  assert property (pop_flush |-> flush_judged || flush_overdue);
  a_credit_one_queue :
  assert property (apply_cred == (pop_seal || pop_flush));
  a_credit_overdue :
  assert property (head_overdue && !apply_cred ##1 head_overdue |-> ##[0:1] apply_cred);
  // The late return is only safe while every open is judged within the margin.
  a_open_in_margin :
  assert property (at_open |-> !late_by(time_now_lo, cmd_time, MARGIN));

  // Credits must be queued in due order, since only the head is compared. Downlink
  // seals of empty contexts queue no credit and may come out of order. A symbol that the
  // release unit drops at a step back of 2^29 cycles or more goes back by 2^28 cycles
  // or more, with the release that the step gives it.
  function automatic bit order_kept(logic [31:0] later, logic [31:0] earlier);
    logic [31:0] diff = later - earlier;
    return !(diff >= 32'h8000_0000) || (diff < 32'hF000_0000);
  endfunction

  // The credit of a dropped context is due after its own release cycle and may go back
  // behind the credits queued before it, which only returns it later. It is left out of
  // the order.
  logic [31:0] last_release;
  logic        seen_release;
  logic [31:0] last_due;
  logic        seen_due;
  logic        push_drop;
  logic [31:0] push_drop_due;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_release <= 1'b0;
      last_release <= '0;
      seen_due     <= 1'b0;
      last_due     <= '0;
      push_drop    <= 1'b0;
    end else begin
      // Credits of drops, of frees that found new data, of missed adds and of again walks
      // keep the due time of their symbol and may go back.
      push_drop     <= drop_ok || free_push || (add_done && !add_hit) || again_push ||
          (again_open && cx_cnt != 7'd0);
      push_drop_due <= cx_release + 32'd8192;
      if (rd_seal_valid && rd_seal_ready && !rd_seal_again) begin
        seen_release <= 1'b1;
        last_release <= rd_seal_release;
      end
      if (push_credit && !push_drop) begin
        seen_due <= 1'b1;
        last_due <= push_due;
      end
    end
  end
  if (END_CREDIT != 0) begin : g_seal_order
    a_release_order :
    assert property (rd_seal_valid && !rd_seal_again && seen_release |->
                     order_kept(rd_seal_release, last_release));
  end else begin : g_credit_order
    a_credit_order :
    assert property (push_credit && !push_drop && seen_due |-> order_kept(push_due, last_due));
  end

  // AGAIN WALKS
  // An again walk reads a context sealed with its tag, or open with it after a seal that
  // found the context free, whose record is the checker's own copy in stage 1. It writes
  // the record and queues a credit only for data that came after the seal, and a credit
  // only if the seal queued none. It seals an open context as a seal would.
  wire [1:0] again_state = ctx_shadow[c1_ctx_q][1:0];
  wire again_match = (again_state == 2'd2 || (END_CREDIT == 0 && again_state == 2'd1)) &&
      (ctx_shadow[c1_ctx_q][17:2] == c1_tag_q);

  a_again_sealed :
  assert property (c1_again && !walk_empty |-> again_match);
  a_again_walks :
  assert property (c1_again && again_match && ctx_shadow[c1_ctx_q][44:38] != 7'd0 |-> !walk_empty);
  a_again_record :
  assert property (c1_again && !again_new && !again_open |-> !ctx_wr_en);
  a_again_credit :
  assert property (c1_again |=> (push_credit == $past(
      again_push || (again_open && cx_cnt != 7'd0)
  )) && rd_desc_credit == 12'd0);
  c_again_open :
  cover property (again_open && cx_cnt != 7'd0);
  // An add that misses its credit queues its counts as a credit of their own.
  a_add_miss :
  assert property (add_done && !add_hit |=> push_credit);
  c_add_miss :
  cover property (add_done && !add_hit);
  // Reservations leave the totals only through credits and settled aborts.
  a_free_keeps :
  assert property (free_op |-> !unreserve);
  c_again_new :
  cover property (again_new && !again_push);
  c_again_walk :
  cover property (c1_again && !walk_empty);
  c_again_empty :
  cover property (c1_again && walk_empty);

  // STALE CONTEXTS
  // A drop takes a context that holds a symbol whose release cycle has passed, and queues
  // its reservation due 8,192 cycles after that release cycle.
  a_drop_release :
  assert property (drop_ok |-> drop_release == cx_release && late_by(time_now_lo, cx_release, 0));
  a_drop_credit :
  assert property (drop_ok && cx_cnt != 7'd0 |=> push_credit && push_due == push_drop_due);
  a_drop_no_credit :
  assert property (drop_ok && cx_cnt == 7'd0 |=> !push_credit);

  // New data that a free finds with its stream enabled is due 8,192 cycles after the held
  // release cycle. A release cycle 2^28 cycles or more ahead of local time can only be
  // left from before a step back of 2^29 or more, and then the credit is due 16,383
  // cycles after the free, never before the local time loaded at that step plus 16,383.
  logic [31:0] free_due_exp;
  always_ff @(posedge clk) begin
    int held_age;
    held_age = int'(signed'(time_now_lo - cx_release));
    free_due_exp <= (held_age < -(1 << 28)) ? time_now_lo + 32'd16383 : cx_release + 32'd8192;
  end
  a_free_credit :
  assert property (free_push |=> push_credit && push_due == free_due_exp);
  a_drop_downlink :
  assert property (drop_ok |-> END_CREDIT == 0);

  // Every context opened for a symbol of an enabled stream is sealed, flushed or dropped
  // 6,144 cycles after the symbol's release cycle at the latest. The count of seals,
  // flushes and drops in the record tells whether the context still holds that symbol.
  // The check counts only where local time has run without a step from the admission,
  // and the admission was no later than 2,048 cycles after the release cycle.
  localparam logic [31:0] STALE_BOUND = 32'd6144;
  int          watch_ctx  [$];
  logic [31:0] watch_due  [$];
  logic [10:0] watch_gen  [$];
  int          watch_steps[$];
  int          steps;
  int          stale_checked;

  always @(posedge clk) begin
    if (time_now_lo != time_prev + 32'd1) steps++;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_ctx.delete();
      watch_due.delete();
      watch_gen.delete();
      watch_steps.delete();
    end else begin
      int          at;
      int          c;
      int          step_seen;
      logic [31:0] due;
      logic [10:0] gen;
      if (END_CREDIT == 0 && admit_fresh &&
          late_by(admit_release + STALE_BOUND - 32'd4096, time_now_lo, 0)) begin
        due = admit_release + STALE_BOUND;
        at  = watch_due.size();
        while (at > 0 && !late_by(due, watch_due[at-1], 0)) at--;
        watch_due.insert(at, due);
        watch_ctx.insert(at, int'(c1_ctx_q));
        watch_gen.insert(at, ctx_shadow[c1_ctx_q][116:106]);
        watch_steps.insert(at, steps);
      end
      while (watch_due.size() > 0 && late_by(time_now_lo, watch_due[0], 0)) begin
        c         = watch_ctx.pop_front();
        gen       = watch_gen.pop_front();
        step_seen = watch_steps.pop_front();
        void'(watch_due.pop_front());
        if (step_seen == steps) stale_checked++;
        a_stale_dropped :
        assert (step_seen != steps || !flush_stream_en[c/16] || ctx_shadow[c][1:0] != 2'd1 ||
                ctx_shadow[c][116:106] != gen)
        else $error("context %0d still open 6,144 cycles after its release", c);
      end
    end
  end

  c_drop :
  cover property (drop_ok);
  c_drop_orphan :
  cover property (drop_ok && (cx_cnt != cx_dcnt));

  // Beats of a fragment match its byte count and its blocks its reservation.
  int adm_bytes[$];
  int adm_need [$];
  int beats;
  int allocs;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats  <= 0;
      allocs <= 0;
      adm_bytes.delete();
      adm_need.delete();
    end else begin
      if (admit) begin
        adm_bytes.push_back(int'(c1_bytes_q));
        adm_need.push_back(int'(open_need));
      end
      if (wr_data_valid && wr_data_ready) begin
        if (wr_data_last) begin
          a_beats :
          assert (adm_bytes.size() != 0 && beats + 1 == (adm_bytes[0] + 7) / 8)
          else $error("fragment ended after %0d beats", beats + 1);
          a_allocs :
          assert (adm_need.size() != 0 && allocs + (blk_alloc_take ? 1 : 0) == adm_need[0])
          else $error("fragment took %0d blocks", allocs + (blk_alloc_take ? 1 : 0));
          if (adm_bytes.size() != 0) begin
            void'(adm_bytes.pop_front());
            void'(adm_need.pop_front());
          end
          beats  <= 0;
          allocs <= 0;
        end else begin
          beats  <= beats + 1;
          allocs <= allocs + (blk_alloc_take ? 1 : 0);
        end
      end
    end
  end

  // CONSERVATION
  // Every block and descriptor is free, prefetched, private to the writer or in one context.
  int blk_private;
  int blk_in_ctx;
  int desc_private;
  int desc_in_ctx;
  int ctx_blocks[1024];
  int ctx_descs[1024];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_private  <= 0;
      blk_in_ctx   <= 0;
      desc_private <= 0;
      desc_in_ctx  <= 0;
      for (int c = 0; c < 1024; c++) begin
        ctx_blocks[c] <= 0;
        ctx_descs[c]  <= 0;
      end
    end else begin
      // Every ended fragment leaves the writer, whether it is linked, returned or lost.
      blk_private <= blk_private + ((blk_alloc_valid && blk_alloc_take) ? 1 : 0)
                     - (frag_step ? int'(e_need) : 0) - (settle ? int'(settle_blocks) : 0);
      desc_private <= desc_private + ((desc_alloc_valid && desc_alloc_take) ? 1 : 0)
                      - (frag_step ? 1 : 0) - (settle ? int'(settle_descs) : 0);
      if (e_link) begin
        ctx_blocks[c1_ctx_q] <= ctx_blocks[c1_ctx_q] + int'(e_need);
        ctx_descs[c1_ctx_q]  <= ctx_descs[c1_ctx_q] + 1;
      end
      if (free_lists) begin
        a_chain :
        assert (int'(cx_chain) == ctx_blocks[c1_ctx_q] && int'(cx_dcnt) == ctx_descs[c1_ctx_q])
        else
          $error(
              "context %0d frees %0d blocks and %0d descriptors, holds %0d and %0d",
              c1_ctx_q,
              cx_chain,
              cx_dcnt,
              ctx_blocks[c1_ctx_q],
              ctx_descs[c1_ctx_q]
          );
        ctx_blocks[c1_ctx_q] <= 0;
        ctx_descs[c1_ctx_q]  <= 0;
      end
      blk_in_ctx <= blk_in_ctx + (e_link ? int'(e_need) : 0) - (free_lists ? ctx_blocks[c1_ctx_q] : 0);
      desc_in_ctx <= desc_in_ctx + (e_link ? 1 : 0) - (free_lists ? ctx_descs[c1_ctx_q] : 0);
    end
  end

  a_blk_conserved :
  assert property (int'(blk_free_count) + int'(blk_pf_count) + blk_private + blk_in_ctx == BLOCKS)
  else
    $error(
        "blocks: free %0d prefetch %0d private %0d contexts %0d",
        blk_free_count,
        blk_pf_count,
        blk_private,
        blk_in_ctx
    );
  a_desc_conserved :
  assert property (int'(desc_free_count) + int'(desc_pf_count) + desc_private + desc_in_ctx == 2048)
  else
    $error(
        "descriptors: free %0d prefetch %0d private %0d contexts %0d",
        desc_free_count,
        desc_pf_count,
        desc_private,
        desc_in_ctx
    );

  // READS OF HELD BLOCKS
  // A block that is read must still be held, so a free never overtakes a read of its
  // context. The block list checker keeps the owner of every block.
  a_read_held :
  assert property (rd_blk_req_valid && rd_blk_req_ready |->
                   u_store.u_blk_list.u_cqf_buf_list_chk.held(int'(rd_blk_req_addr)))
  else $error("read of block %0d, which no context holds", rd_blk_req_addr);

  // RESERVATIONS AHEAD OF THE LISTS
  // Within the egress bound of the specification a capture context is freed before any
  // credit that covers it is due, so no block or descriptor is held that is not also
  // reserved. A context still held at such a due time is late, which only happens past the
  // bound, and the checks wait until every late context has been freed.
  if (END_CREDIT != 0) begin : g_ahead
    logic [31:0] held_due   [1024];  // earliest credit due time over the context's fragments
    bit          late       [1024];
    int          late_count;
    logic [31:0] end_dues   [   $];
    int          watch_ctx  [   $];
    logic [31:0] watch_due  [   $];

    function automatic bit reached(input logic [31:0] now_lo, input logic [31:0] due);
      logic [31:0] diff;
      diff = now_lo - due;
      return !diff[31];
    endfunction

    // Descriptors a context holds after this edge. The conservation block updates ctx_descs
    // with nonblocking assignments at the same edge, so a link or free of this cycle is not
    // in it yet.
    function automatic int descs_after(input int c);
      if (free_lists && c == int'(c1_ctx_q)) return 0;
      return ctx_descs[c] + ((e_link && c == int'(c1_ctx_q)) ? 1 : 0);
    endfunction

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_count = 0;
        end_dues.delete();
        watch_ctx.delete();
        watch_due.delete();
        for (int c = 0; c < 1024; c++) begin
          late[c]     = 1'b0;
          held_due[c] = '0;
        end
      end else begin
        logic [31:0] due;
        int          at;
        // each end's credit time, for the fragments it links later
        if (end_push) end_dues.push_back(end_due + 32'd8192);
        due = (end_dues.size() != 0) ? end_dues[0] : 32'd0;
        if (end_step && end_last && end_dues.size() != 0) void'(end_dues.pop_front());

        // each linked fragment
        if (e_link && (ctx_descs[c1_ctx_q] == 0 || reached(held_due[c1_ctx_q], due))) begin
          held_due[c1_ctx_q] = due;
          at = watch_due.size();
          while (at > 0 && !reached(due, watch_due[at-1])) at--;
          watch_due.insert(at, due);
          watch_ctx.insert(at, int'(c1_ctx_q));
        end

        // a freed context
        if (free_lists && late[c1_ctx_q]) begin
          late[c1_ctx_q] = 1'b0;
          late_count--;
        end

        // contexts whose credit may come back
        while (watch_due.size() > 0 && reached(
            time_now_lo, watch_due[0]
        )) begin
          int c;
          c = watch_ctx.pop_front();
          if (descs_after(c) != 0 && !late[c] && held_due[c] == watch_due[0]) begin
            late[c] = 1'b1;
            late_count++;
          end
          void'(watch_due.pop_front());
        end
      end
    end

    a_blocks_reserved :
    assert property (late_count == 0 |-> blk_private + blk_in_ctx <= int'(res_blocks_q))
    else
      $error(
          "blocks held %0d (private %0d, contexts %0d) above the %0d reserved",
          blk_private + blk_in_ctx,
          blk_private,
          blk_in_ctx,
          res_blocks_q
      );
    a_descs_reserved :
    assert property (late_count == 0 |-> desc_private + desc_in_ctx <= int'(res_descs_q))
    else
      $error(
          "descriptors held %0d (private %0d, contexts %0d) above the %0d reserved",
          desc_private + desc_in_ctx,
          desc_private,
          desc_in_ctx,
          res_descs_q
      );
    c_context_late :
    cover property (late_count != 0);
  end

  // VOIDED SEAL CREDITS
  // The tag of a seal names the slot its credit is pushed to in the next cycle, and holds
  // for the whole descriptor stream.
  if (END_CREDIT == 0) begin : g_void
    a_tag_push :
    assert property (c1_seal && !c1_again |=> (push_credit == rd_desc_credit[11]) &&
                     (!push_credit || credq_wr_addr == rd_desc_credit[10:0]));
    a_tag_stable :
    assert property (rd_desc_valid && !$past(c1_seal) |-> $stable(rd_desc_credit));
    // The notice may wait only for a full table, a void under way, an add or a pass's void.
    a_void_ready :
    assert property (rd_void_valid && !rd_void_ready |->
                     init_q || void_busy || void_full || add_wait || own_wait);
    // Notices come in the order of the disabling writes, so when one waits on a full table,
    // every notice of the head event is in and its passes can free entries.
    a_void_full_later :
    assert property (rd_void_valid && void_full && flush_head_valid |->
                     rd_void_stream[5:2] != flush_head_entry || rd_void_stream[1:0] == 2'd3 ||
                     !flush_head_mask[rd_void_stream[1:0]]);
    c_void_full_wait :
    cover property (rd_void_valid && void_full && flush_head_valid);
  end else begin : g_no_void
    a_no_tag :
    assert property (rd_desc_credit == 12'd0 && !rd_void_ready);
  end

  // Each slot's pushed counts come back once. A void takes all of them but one descriptor,
  // which comes back with the pop.
  localparam logic [22:0] LEFT = {10'd1, 13'd0};

  a_push_desc :
  assert property (push_credit |-> push_data[54:45] != 10'd0);

  logic [22:0] slot_pushed[2048];
  bit          slot_voided[2048];
  logic [10:0] pop_slot;
  logic [10:0] void_slot;
  logic [10:0] add_slot_q;
  logic [22:0] add_counts_q;
  logic [ 5:0] void_stream_q;
  logic        void_own_q;
  int          table_descs[64];
  int          table_blocks[64];
  bit          table_used[64];
  int          table_entries;

  function automatic bit slot_queued(input logic [10:0] slot);
    logic [10:0] offset = slot - pop_slot;
    return int'(offset) < int'(credq_count);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_slot      <= '0;
      table_entries <= 0;
      for (int s = 0; s < 64; s++) begin
        table_used[s]   <= 1'b0;
        table_descs[s]  <= 0;
        table_blocks[s] <= 0;
      end
    end else begin
      int entries = table_entries;
      bit voided_now;
      if (rd_void_valid && rd_void_ready) begin
        void_slot     <= rd_void_slot;
        void_stream_q <= rd_void_stream;
        void_own_q    <= 1'b0;
      end
      if (own_start) begin
        void_slot  <= own_slot;
        void_own_q <= 1'b1;
      end
      if (END_CREDIT == 0 && push_credit) begin
        slot_pushed[credq_wr_addr] <= push_data[54:32];
        slot_voided[credq_wr_addr] <= 1'b0;
      end
      if (add_start) begin
        add_slot_q  <= add_slot;
        add_counts_q <= {add_descs, add_blocks};
      end
      if (add_done && add_hit) begin
        a_add_queued :
        assert (!slot_voided[add_slot_q] && slot_queued(add_slot_q))
        else $error("add to slot %0d found no queued credit", add_slot_q);
        slot_pushed[add_slot_q] <= slot_pushed[add_slot_q] + add_counts_q;
      end
      // A head voided in the cycle before its pop is reported in the pop's cycle.
      voided_now = slot_voided[pop_slot] || (void_done && void_hit && void_slot == pop_slot);
      if (END_CREDIT == 0 && pop_seal) begin
        a_pop_once :
        assert (credq_head[54:32] == (voided_now ? LEFT : slot_pushed[pop_slot]))
        else
          $error(
              "credit of slot %0d pops %h, pushed %h, voided %0d",
              pop_slot,
              credq_head[54:32],
              slot_pushed[pop_slot],
              voided_now
          );
        pop_slot <= pop_slot + 1'b1;
      end
      if (void_done) begin
        if (void_hit) begin
          a_void_once :
          assert (!slot_voided[void_slot] && slot_queued(void_slot) &&
                  {void_descs, void_blocks} == slot_pushed[void_slot] - LEFT)
          else
            $error(
                "void of slot %0d takes %0d descriptors and %0d blocks, pushed %h, voided %0d",
                void_slot,
                void_descs,
                void_blocks,
                slot_pushed[void_slot],
                slot_voided[void_slot]
            );
          slot_voided[void_slot] <= 1'b1;
          // A pass's own void goes to the pass and not to the table.
          if (!void_own_q) begin
            if (!table_used[void_stream_q]) entries++;
            table_used[void_stream_q]   <= 1'b1;
            table_descs[void_stream_q]  <= table_descs[void_stream_q] + int'(void_descs);
            table_blocks[void_stream_q] <= table_blocks[void_stream_q] + int'(void_blocks);
          end
        end else begin
          a_void_returned :
          assert (!slot_queued(void_slot) || slot_voided[void_slot])
          else $error("void of slot %0d missed its queued credit", void_slot);
        end
      end
      if (void_take) begin
        a_void_take :
        assert (table_used[void_take_stream] &&
                int'(void_take_descs) == table_descs[void_take_stream] &&
                int'(void_take_blocks) == table_blocks[void_take_stream])
        else
          $error(
              "pass of stream %0d takes %0d descriptors and %0d blocks, table holds %0d and %0d",
              void_take_stream,
              void_take_descs,
              void_take_blocks,
              table_descs[void_take_stream],
              table_blocks[void_take_stream]
          );
        entries--;
        table_used[void_take_stream]   <= 1'b0;
        table_descs[void_take_stream]  <= 0;
        table_blocks[void_take_stream] <= 0;
      end
      a_table_room :
      assert (entries <= VOID_SLOTS)
      else $error("%0d streams hold voided credits", entries);
      table_entries <= entries;
    end
  end

  // A pass's void starts only from a pass operation and is reported as its own.
  a_own_done :
  assert property (void_done |-> own_done == void_own_q);
  c_own_void :
  cover property (own_done && void_hit);

  // KEPT FREE RECORDS
  // A free record that still holds new data or a credit to void waits for its stream's
  // pass. The stream stays disabled until the flush is done, so no open of an enabled
  // stream may find such a record.
  a_open_after_pass :
  assert property (open_free |-> free_new_descs == 7'd0 && free_res == 13'd0 && !free_left)
  else
    $error(
        "open of context %0d takes a free record holding %0d descriptors, %0d blocks, void %0d",
        c1_ctx_q,
        free_new_descs,
        free_res,
        free_left
    );

  c_void_ram :
  cover property (void_done && void_hit && $past(credq_head_valid, 2) && slot_queued(void_slot));
  c_void_missed :
  cover property (void_done && !void_hit);

  // COVERAGE
  c_wait_blocks :
  cover property (wr_data_valid && !wr_data_ready && !blk_alloc_valid);
  c_ring_full :
  cover property ((adm_ptr_q - end_ptr_q) == 11'd512);
  c_link_behind_open :
  cover property (link_issue ##1 open_issue ##1 link_issue);
  c_slow_end :
  cover property ($rose(slow_hold_q));
  c_credit_overdue :
  cover property (apply_cred && !at_open);
  c_exhaust :
  cover property (wr_rsp_valid && wr_rsp_code == 3'd1);
  c_desc_empty :
  cover property (wr_rsp_valid && wr_rsp_code == 3'd2);
  c_desc_limit :
  cover property (wr_rsp_valid && wr_rsp_code == 3'd3);
  c_busy :
  cover property (wr_rsp_valid && wr_rsp_code == 3'd4);
  c_sealed :
  cover property (wr_rsp_valid && wr_rsp_code == 3'd5);
  c_orphan :
  cover property (frag_step && e_return && e_link == 1'b0 && inflight_q != 11'd0);
  c_settle_abort :
  cover property (settle && settle_descs > 10'd1);

endmodule

bind cqf_buf cqf_buf_chk #(
    .BLOCKS    (BLOCKS),
    .END_CREDIT(END_CREDIT),
    .VOID_SLOTS(CQF_VOID_SLOTS)
) u_cqf_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_q          (init_q),
    .wr_open_valid   (wr_open_valid),
    .wr_open_ready   (wr_open_ready),
    .wr_open_ctx     (wr_open_ctx),
    .wr_open_tag     (wr_open_tag),
    .wr_open_desc    (wr_open_desc),
    .wr_open_bytes   (wr_open_bytes),
    .wr_open_sof     (wr_open_sof),
    .time_now_lo     (time_now_lo),
    .wr_rsp_valid    (wr_rsp_valid),
    .wr_rsp_code     (wr_rsp_code),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (wr_data_ready),
    .wr_data         (wr_data),
    .wr_data_last    (wr_data_last),
    .wr_end_valid    (wr_end_valid),
    .wr_end_ready    (wr_end_ready),
    .wr_end_commit   (wr_end_commit),
    .rd_seal_valid   (rd_seal_valid),
    .rd_seal_ready   (rd_seal_ready),
    .rd_seal_ctx     (rd_seal_ctx),
    .rd_seal_tag     (rd_seal_tag),
    .rd_seal_release (rd_seal_release),
    .rd_seal_again   (rd_seal_again),
    .push_credit     (u_admit.credit_push_q),
    .push_due        (u_admit.credit_new_q[31:0]),
    .rd_desc_valid   (rd_desc_valid),
    .rd_desc_ready   (rd_desc_ready),
    .rd_desc_data    (rd_desc_data),
    .rd_desc_last    (rd_desc_last),
    .rd_desc_empty   (rd_desc_empty),
    .rd_blk_req_valid(rd_blk_req_valid),
    .rd_blk_req_ready(rd_blk_req_ready),
    .rd_blk_req_addr (rd_blk_req_addr),
    .rd_blk_valid    (rd_blk_valid),
    .rd_blk_ready    (rd_blk_ready),
    .rd_blk_data     (rd_blk_data),
    .rd_blk_next     (rd_blk_next),
    .rd_free_valid   (rd_free_valid),
    .rd_free_ready   (rd_free_ready),
    .rd_free_ctx     (rd_free_ctx),
    .buf_irq_exhaust (buf_irq_exhaust),
    .blk_free_count  (u_store.blk_free_count + (u_store.blk_ret_q ? u_store.blk_ret_count_q : 14'd0)),
    .blk_pf_count    (u_store.blk_pf_count),
    .blk_alloc_valid (u_store.blk_alloc_valid),
    .blk_alloc_take  (u_store.blk_alloc_take),
    .desc_free_count (u_store.desc_free_count + (u_store.desc_ret_q ? {1'b0, u_store.desc_ret_count_q} : 13'd0)),
    .desc_pf_count   (u_store.desc_pf_count),
    .desc_alloc_valid(u_store.desc_alloc_valid),
    .desc_alloc_take (u_store.desc_alloc_take),
    .end_step        (end_step),
    .frag_step       (end_step && !e_void),
    .settle          (end_settle),
    .settle_descs    (grp_count),
    .settle_blocks   (grp_blocks),
    .e_link          (e_link),
    .e_return        (e_return),
    .e_need          (e_need),
    .free_lists      (free_lists),
    .cx_chain        (cx_chain),
    .cx_dcnt         (cx_dcnt),
    .c1_ctx_q        (c1_ctx_q),
    .adm_ptr_q       (u_pend.adm_ptr_q),
    .end_ptr_q       (u_pend.ended_ptr_q),
    .done_ptr_q      (u_pend.done_ptr_q),
    .inflight_q      (inflight_q),
    .admit           (admit),
    .c1_bytes_q      (c1_bytes_q),
    .open_need       (open_need),
    .fast_link       (c1_end && !e_slow && !e_void),
    .fast_link_ok    ((cx_state != 2'd0) && (cx_gen == e_gen)),
    .marks_held      (u_pend.wr_mark_q - u_pend.done_mark_q),
    .slow_hold_q     (slow_hold_q),
    .open_issue      (go_open),
    .link_issue      (go_link),
    .end_push        (c1_endop && pend_group),
    .end_due         (c1_time_q),
    .end_last        (end_last),
    .wd_frag_start   (wd_frag_start),
    .wd_frag_done    (wd_frag_done),
    .res_blocks_q    (u_admit.res_blocks_q),
    .res_descs_q     (u_admit.res_descs_q),
    .credq_count     (u_admit.credq_count),
    .credq_head_valid(u_admit.credq_head_valid),
    .credit_due      (u_admit.credit_due),
    .flush_due       (u_admit.flush_due),
    .apply_cred      (apply_cred),
    .pop_seal        (u_admit.pop_seal),
    .pop_flush       (u_admit.pop_flush),
    .at_open         (at_open),
    .cmd_time        (hd_time),
    .ctx_wr_en       (ctx_wr_en),
    .ctx_wr_addr     (ctx_wr_addr),
    .ctx_wr_data     (ctx_wr_data),
    .chained_q       (chained_q),
    .chain_rec_q     (chain_rec_q),
    .pend_room       (pend_room),
    .c1_conflict     (c1_conflict),
    .replay_hold     (replay_hold),
    .flush_stream_en (flush_stream_en),
    .admit_fresh     (admit && !cx_live),
    .admit_release   (c1_release_q),
    .drop_ok         (drop_ok),
    .drop_release    (c1_time_q),
    .cx_release      (cx_release),
    .cx_cnt          (cx_cnt),
    .rd_desc_credit  (rd_desc_credit),
    .rd_void_valid   (rd_void_valid),
    .rd_void_ready   (rd_void_ready),
    .rd_void_slot    (rd_void_slot),
    .rd_void_stream  (rd_void_stream),
    .c1_seal         (c1_seal),
    .c1_again        (c1_again),
    .again_new       (again_new),
    .again_push      (again_push),
    .again_open      (again_open),
    .free_push       (free_push),
    .unreserve       (u_admit.adm_unreserve),
    .free_op         (c1_free),
    .add_start       (add_start),
    .add_done        (add_done),
    .add_hit         (add_hit),
    .add_slot        (add_slot),
    .add_descs       (add_descs),
    .add_blocks      (add_blocks),
    .walk_empty      (walk_empty),
    .c1_tag_q        (c1_tag_q),
    .credq_wr_addr   (u_admit.credq_wr_addr),
    .push_data       (u_admit.credit_new_q),
    .credq_head      (u_admit.credq_head),
    .void_busy       (void_busy),
    .void_full       (void_full),
    .void_done       (void_done),
    .void_hit        (void_hit),
    .void_descs      (void_descs),
    .void_blocks     (void_blocks),
    .void_take       (u_flush.void_take),
    .void_take_stream(u_flush.todo_stream),
    .void_take_blocks(u_flush.void_blocks),
    .void_take_descs (u_flush.void_descs),
    .flush_head_valid(u_flush.evq_valid),
    .flush_head_entry(u_flush.ev_entry),
    .add_wait        (add_wait),
    .own_wait        (own_wait),
    .own_start       (own_start),
    .own_slot        (void_slot),
    .own_done        (own_done),
    .open_free       (c1_open && !c1_stream_off && (cx_state == BUF_CTX_FREE)),
    .free_new_descs  (new_descs),
    .free_res        (raw_res),
    .free_left       (cx_credit[BUF_TG_LEFT]),
    .flush_head_mask (u_flush.ev_mask)
);

// Every item of a free list is in exactly one place: never handed out, on the
// linked list, in the prefetch FIFO, or held by the client.
module cqf_buf_list_chk #(
    parameter int ITEMS = 6144,
    parameter int IDX_W = 13,
    parameter int CNT_W = 14,
    parameter int PF_AW = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             list_ret_valid,
    input logic [IDX_W-1:0] list_ret_head,
    input logic [IDX_W-1:0] list_ret_tail,
    input logic [CNT_W-1:0] list_ret_count,
    input logic             list_alloc_valid,
    input logic             list_alloc_ready,
    input logic [IDX_W-1:0] list_alloc_index,
    input logic [CNT_W-1:0] list_free_count,
    input logic [  PF_AW:0] list_prefetch_count,
    input logic             ram_wr_en,
    input logic [IDX_W-1:0] ram_wr_addr,
    input logic [IDX_W-1:0] ram_wr_data,
    input logic             pop_linked,
    input logic             pop_virgin,
    input logic [IDX_W-1:0] head_q,
    input logic [CNT_W-1:0] linked_q,
    input logic [CNT_W-1:0] virgin_q,
    input logic [IDX_W-1:0] live_head
);

  typedef enum logic [1:0] {
    OWN_VIRGIN,
    OWN_LINKED,
    OWN_PREFETCH,
    OWN_CLIENT
  } owner_e;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OWNERSHIP MODEL
  owner_e             owner          [ITEMS];
  int                 position       [ITEMS];  // place on the linked list, counted from list_base
  int                 list_base;
  logic   [IDX_W-1:0] link_shadow    [ITEMS];
  int                 linked_count;
  int                 prefetch_count;
  int                 client_count;
  logic               take;
  logic               chain_ok;

  assign take = list_alloc_valid && list_alloc_ready;

  // Walks a returned chain through the link shadow and checks that the client
  // held every item once and that the chain ends at the tail.
  function automatic bit chain_owned(input logic [IDX_W-1:0] head, input logic [IDX_W-1:0] tail,
                                     input int count);
    bit seen[int];
    logic [IDX_W-1:0] node;
    if (count < 1 || count > ITEMS) return 1'b0;
    node = head;
    for (int step = 0; step < count; step++) begin
      if (int'(node) >= ITEMS || owner[node] != OWN_CLIENT || seen.exists(int'(node))) return 1'b0;
      seen[int'(node)] = 1'b1;
      if (step == count - 1) return node == tail;
      node = link_shadow[node];
    end
    return 1'b0;
  endfunction

  always_comb begin
    chain_ok = !list_ret_valid || chain_owned(list_ret_head, list_ret_tail, int'(list_ret_count));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int item = 0; item < ITEMS; item++) owner[item] <= OWN_VIRGIN;
      linked_count   <= 0;
      prefetch_count <= 0;
      client_count   <= 0;
      list_base      <= 0;
    end else begin
      automatic int returned = 0;
      if (list_ret_valid && chain_ok) begin
        automatic logic [IDX_W-1:0] node = list_ret_head;
        for (int step = 0; step < int'(list_ret_count); step++) begin
          owner[node] <= OWN_LINKED;
          position[node] <= list_base - int'(list_ret_count) + step;
          node = link_shadow[node];
        end
        returned = int'(list_ret_count);
      end
      list_base <= list_base - returned + (pop_linked ? 1 : 0);
      if (pop_virgin && int'(virgin_q) < ITEMS) owner[virgin_q[IDX_W-1:0]] <= OWN_PREFETCH;
      if (pop_linked) owner[head_q] <= OWN_PREFETCH;
      if (take && int'(list_alloc_index) < ITEMS) owner[list_alloc_index] <= OWN_CLIENT;
      linked_count   <= linked_count + returned - (pop_linked ? 1 : 0);
      prefetch_count <= prefetch_count + ((pop_virgin || pop_linked) ? 1 : 0) - (take ? 1 : 0);
      client_count   <= client_count + (take ? 1 : 0) - returned;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_wr_en) link_shadow[ram_wr_addr] <= ram_wr_data;
  end

  function automatic bit held(input int item);
    return item < ITEMS && owner[item] == OWN_CLIENT;
  endfunction

  // PROPERTIES
  a_virgin_pop :
  assert property (pop_virgin |-> int'(virgin_q) < ITEMS && owner[virgin_q[IDX_W-1:0]] == OWN_VIRGIN);
  a_linked_pop :
  assert property (pop_linked |-> int'(head_q) < ITEMS && owner[head_q] == OWN_LINKED);
  a_alloc_owner :
  assert property (list_alloc_valid |-> int'(list_alloc_index) < ITEMS
                   && owner[list_alloc_index] == OWN_PREFETCH);
  a_return_owner :
  assert property (list_ret_valid |-> chain_ok);
  a_linked_count :
  assert property (int'(linked_q) == linked_count);
  a_live_head :
  assert property (linked_q != '0 |-> int'(live_head) < ITEMS && owner[live_head] == OWN_LINKED
                   && position[live_head] == list_base);
  a_prefetch_count :
  assert property (int'(list_prefetch_count) == prefetch_count);
  a_virgin_count :
  assert property (int'(virgin_q) <= ITEMS);
  a_conserved :
  assert property (int'(list_free_count) + int'(list_prefetch_count) + client_count == ITEMS);

endmodule

bind cqf_buf_list cqf_buf_list_chk #(
    .ITEMS(ITEMS),
    .IDX_W(IDX_W),
    .CNT_W(CNT_W),
    .PF_AW(PF_AW)
) u_cqf_buf_list_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .list_ret_valid     (list_ret_valid),
    .list_ret_head      (list_ret_head),
    .list_ret_tail      (list_ret_tail),
    .list_ret_count     (list_ret_count),
    .list_alloc_valid   (list_alloc_valid),
    .list_alloc_ready   (list_alloc_ready),
    .list_alloc_index   (list_alloc_index),
    .list_free_count    (list_free_count),
    .list_prefetch_count(list_prefetch_count),
    .ram_wr_en          (ram_wr_en),
    .ram_wr_addr        (ram_wr_addr),
    .ram_wr_data        (ram_wr_data),
    .pop_linked         (pop_linked),
    .pop_virgin         (pop_virgin),
    .head_q             (head_q),
    .linked_q           (linked_q),
    .virgin_q           (virgin_q),
    .live_head          (live_head)
);
