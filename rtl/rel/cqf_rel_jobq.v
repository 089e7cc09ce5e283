// Job queue of the release scheduler: one slot per stream, popped earliest seal first.
module cqf_rel_jobq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] queue_now,
    input  wire [63:0] en_fall,           // enable cleared this cycle
    input  wire        visit_valid,
    input  wire [ 5:0] visit_stream,
    input  wire        emit,
    input  wire [91:0] emit_job,
    input  wire [31:0] emit_seal,
    input  wire        withdraw,          // drop the job of the visited slot
    input  wire        rekey,             // key the job of the visited slot with emit_seal
    input  wire [ 5:0] probe_stream,      // stream two cycles ahead of the visit
    output wire        slot_busy,
    output wire        slot_far,
    input  wire        again_valid,       // a parked release is offered
    input  wire [31:0] again_seal,
    input  wire [91:0] again_job,
    input  wire [ 5:0] again_ticket,
    output wire        again_take,
    output wire        job_valid,
    input  wire        job_ready,
    input  wire        out_void,          // the popped job was dropped at a disable
    output wire [91:0] job_data,
    output wire [91:0] job_fresh,         // job_data when job_again is low
    output wire        job_again,
    output wire        job_new,           // job_fresh was read at the last edge
    output wire [ 5:0] job_ticket,
    output wire [63:0] queue_stream_busy
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = CQF_NUM_STREAM;

  // STREAM SLOTS
  // Each stream holds at most one job, so the sweep never waits on a full queue.
  // A popped slot keeps a lower bound on the stream's next seal until the sweep
  // visits it again, so no job passes a symbol that is still being found.
  // The visit and the pop are registered before they reach the slots, so each slot
  // only compares a registered index. A slot is therefore written a cycle after the
  // decision, and the pop hold below covers that cycle.
  reg [NS-1:0] slot_valid_q;
  reg [NS-1:0] slot_pend_q;
  reg [NS-1:0] slot_counted_q;  // a skip job counted missed, which a flush keeps
  reg [31:0] slot_key_q[0:NS-1];
  wire pop;
  wire [5:0] pop_idx;
  wire [31:0] pop_bound;

  assign slot_busy = slot_valid_q[visit_stream];
  wire emit_ok = emit && !slot_busy;
  wire visit_free = visit_valid && !slot_busy;

  reg visit_free_q;
  reg withdraw_q;
  reg rekey_q;
  reg emit_ok_q;
  reg [5:0] emit_stream_q;
  reg [31:0] emit_seal_q;
  reg [REL_JOB_W-1:0] emit_job_q;
  reg pop_q;
  reg [5:0] pop_idx_q;
  wire emit_counted;
  reg [31:0] pop_bound_q;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_free_q <= 1'b0;
      withdraw_q   <= 1'b0;
      rekey_q      <= 1'b0;
      emit_ok_q    <= 1'b0;
      pop_q        <= 1'b0;
    end else begin
      visit_free_q <= visit_free;
      withdraw_q   <= withdraw && slot_busy;
      rekey_q      <= rekey && slot_busy;
      emit_ok_q    <= emit_ok;
      pop_q        <= pop;
    end
  end

  always @(posedge clk) begin
    emit_stream_q <= visit_stream;
    emit_seal_q   <= emit_seal;
    emit_job_q    <= emit_job;
    pop_idx_q     <= pop_idx;
    pop_bound_q   <= pop_bound;
  end

  assign emit_counted = emit_job_q[REL_JOB_SKIP] && !emit_job_q[REL_JOB_QUIET];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= {NS{1'b0}};
      slot_pend_q    <= {NS{1'b0}};
      slot_counted_q <= {NS{1'b0}};
    end else begin
      for (i = 0; i < NS; i = i + 1) begin
        if (emit_ok_q && (emit_stream_q == i[5:0])) begin
          slot_counted_q[i] <= emit_counted;
        end
        if ((visit_free_q || withdraw_q) && (emit_stream_q == i[5:0])) begin
          slot_valid_q[i] <= emit_ok_q;
          slot_pend_q[i]  <= 1'b0;
        end
        if (pop_q && (pop_idx_q == i[5:0])) begin
          slot_valid_q[i] <= 1'b0;
          slot_pend_q[i]  <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NS; i = i + 1) begin
      if ((emit_ok_q || (rekey_q && slot_valid_q[i])) && (emit_stream_q == i[5:0])) begin
        slot_key_q[i] <= emit_seal_q;
      end
      if (pop_q && (pop_idx_q == i[5:0])) begin
        slot_key_q[i] <= pop_bound_q;
      end
    end
  end

  // WITHDRAW WINDOW
  // A job may be withdrawn only while its key is at least REL_WITHDRAW_CYC ahead, so
  // that neither the pop nor the tree, which shows the empty slot 7 cycles late, can
  // still reach it. The key is picked two cycles ahead of the visit, and only a pop
  // can change it meanwhile, which clears the slot first.
  reg [31:0] probe_key_q;
  reg probe_far_q;

  always @(posedge clk) begin
    probe_key_q <= slot_key_q[probe_stream];
    probe_far_q <= !rel_sum3_neg(probe_key_q, ~queue_now, ~REL_WITHDRAW_CYC, 1'b1, 1'b1);
  end

  assign slot_far = slot_busy && probe_far_q;

  // JOB RAM
  wire [REL_JOB_W-1:0] job_rd;

  cqf_ram_1r1w #(
      .DEPTH (NS),
      .WIDTH (REL_JOB_W),
      .ADDR_W(CQF_STREAM_W)
  ) u_jobs (
      .clk        (clk),
      .ram_wr_en  (emit_ok_q),
      .ram_wr_addr(emit_stream_q),
      .ram_wr_data(emit_job_q),
      .ram_rd_en  (pop),
      .ram_rd_addr(pop_idx),
      .ram_rd_data(job_rd)
  );

  // EARLIEST SLOT
  // A pending slot is live with no job, so its bound holds every later job.
  wire [NS-1:0] leaf_live = slot_valid_q | slot_pend_q;
  wire [NS*32-1:0] leaf_key;
  wire [NS*(1+CQF_STREAM_W)-1:0] leaf_data;  // {job, index}
  wire win_live;
  wire [31:0] win_key;
  wire [CQF_STREAM_W:0] win_data;

  genvar g;
  generate
    for (g = 0; g < NS; g = g + 1) begin : g_leaf
      assign leaf_key[g*32+:32] = slot_key_q[g];
      assign leaf_data[g*(1+CQF_STREAM_W)+:1+CQF_STREAM_W] = {slot_valid_q[g], g[CQF_STREAM_W-1:0]};
    end
  endgenerate

  cqf_rel_tree #(
      .LEAVES(NS),
      .DATA_W(1 + CQF_STREAM_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .leaf_live(leaf_live),
      .leaf_key (leaf_key),
      .leaf_data(leaf_data),
      .root_live(win_live),
      .root_key (win_key),
      .root_data(win_data)
  );

  // POP
  // The tree shows a slot change only after REL_TREE_LAT cycles, so a pop, or a
  // job that is due at once, holds the next pop that long.
  wire win_job = win_data[CQF_STREAM_W];
  // A job from the RAM pops a cycle before its key is due, because the loader waits a
  // cycle for the window compare of the read. Its seal thus keeps its cycle.
  wire win_due = !rel_sum3_neg(queue_now, ~win_key, 32'd1, 1'b1, 1'b1);  // now + 2 - key
  // A skip job may be sealed after a job with a later seal, whose release it then
  // carries, so only a release that is due at once holds the next pop.
  wire insert_due = emit_ok_q && !emit_job_q[REL_JOB_SKIP] && rel_sum3_neg(
      emit_seal_q, ~queue_now, ~(REL_TREE_LAT + 32'd2), 1'b1, 1'b0
  );
  reg [2:0] pop_wait_q;
  reg out_valid_q;

  // PARKED RELEASE
  // A parked release leaves before the root when its seal is earlier than the root's
  // key, so every job keeps seal order. Its compare with the root runs beside the root's
  // own due compare, and both are taken only once the root is settled.
  reg out_again_q;
  reg [REL_JOB_W-1:0] again_job_q;
  reg [5:0] again_ticket_q;
  // The offer holds its seal from its load on and is presented a cycle later, so the
  // seal less one is taken into a register and the due compare has two terms.
  reg [31:0] again_before_q;

  always @(posedge clk) begin
    again_before_q <= again_seal - 32'd1;
  end

  wire again_due = !rel_diff_neg(queue_now, again_before_q);  // now + 1 - seal
  wire again_first = !win_live || rel_diff_neg(again_seal, win_key);
  wire pop_again = again_valid && again_first && again_due && (pop_wait_q == 3'd0) && !out_valid_q;

  always @(posedge clk) begin
    if (pop_again) begin
      again_job_q    <= again_job;
      again_ticket_q <= again_ticket;
    end
  end

  // The next pop waits for the tree anyway, so it also waits for the job to be taken.
  assign pop = win_live && win_job && win_due && (pop_wait_q == 3'd0) && !out_valid_q && !pop_again;
  assign pop_idx = win_data[CQF_STREAM_W-1:0];
  assign pop_bound = win_key + REL_PEND_GAP_CYC;
  assign again_take = pop_again;
  assign job_valid = out_valid_q;
  assign job_data = out_again_q ? again_job_q : job_rd;
  assign job_fresh = job_rd;
  assign job_again = out_again_q;
  assign job_new = pop_q;
  assign job_ticket = again_ticket_q;

  wire pop_drop;  // the job popped belongs to a flushed stream
  wire out_drop;  // a fall in the cycle of the read, with the key still ahead

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_wait_q  <= 3'd0;
      out_valid_q <= 1'b0;
      out_again_q <= 1'b0;
    end else begin
      if (pop || insert_due) begin
        pop_wait_q <= REL_TREE_LAT[2:0];
      end else if (pop_wait_q != 3'd0) begin
        pop_wait_q <= pop_wait_q - 3'd1;
      end
      if ((pop && !pop_drop) || pop_again) begin
        out_valid_q <= 1'b1;
        out_again_q <= pop_again;
      end else if (job_ready || out_drop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // FLUSH
  // A disabled stream keeps the job in its slot only if the job was already due, so
  // exactly the symbols sealed by then are released. Each slot counts down to its key.
  // A skip job of a step's pass is kept as well, because the disable does not cancel
  // the count of the step.
  reg [6:0] slot_wait_q[0:NS-1];
  reg [NS-1:0] slot_drop_q;
  wire [31:0] emit_ahead = rel_add_split(emit_seal_q, ~queue_now, 1'b0);  // seal - now - 1
  wire [6:0] emit_wait = emit_ahead[31] ? 7'd0 : ((|emit_ahead[30:7]) ? 7'h7F : emit_ahead[6:0]);
  reg [NS-1:0] slot_late;  // key still ahead at the fall
  integer f;

  // A slot popped in the cycle before still shows valid, but its job is gone, and a
  // job being written is not shown yet.
  always @(*) begin
    for (f = 0; f < NS; f = f + 1) begin
      slot_late[f] = en_fall[f] && ((slot_valid_q[f] && (slot_wait_q[f] != 7'd0)
          && !slot_counted_q[f] && !(pop_q && (pop_idx_q == f[5:0])))
          || (emit_ok_q && (emit_stream_q == f[5:0]) && (emit_wait != 7'd0) && !emit_counted));
    end
  end

  assign pop_drop = slot_drop_q[pop_idx] || slot_late[pop_idx];

  // The job read is judged as its slot would be for one more cycle, which the early
  // pop adds ahead of the loader. The loader takes no job in that cycle.
  assign out_drop = pop_q && en_fall[pop_idx_q] && (slot_wait_q[pop_idx_q] != 7'd0)
      && !slot_counted_q[pop_idx_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_drop_q <= {NS{1'b0}};
      for (f = 0; f < NS; f = f + 1) begin
        slot_wait_q[f] <= 7'd0;
      end
    end else begin
      for (f = 0; f < NS; f = f + 1) begin
        if ((emit_ok_q || rekey_q) && (emit_stream_q == f[5:0])) begin
          slot_wait_q[f] <= emit_wait;
        end else if (slot_wait_q[f] != 7'd0) begin
          slot_wait_q[f] <= slot_wait_q[f] - 7'd1;
        end
      end
      slot_drop_q <= (slot_drop_q | slot_late) & ~({{(NS - 1) {1'b0}}, pop_q} << pop_idx_q);
    end
  end

  assign queue_stream_busy = (slot_valid_q & ~slot_drop_q) |
      ({{(NS - 1) {1'b0}}, emit_ok_q} << emit_stream_q) |
      ({{(NS - 1) {1'b0}}, out_valid_q && !out_void} << job_data[REL_JOB_STREAM_LO+:CQF_STREAM_W]);

endmodule
