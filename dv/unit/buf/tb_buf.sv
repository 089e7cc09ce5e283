module tb_buf;

`ifdef BUF_BLOCKS
  localparam int BLOCKS = `BUF_BLOCKS;
`else
  localparam int BLOCKS = 512;
`endif
`ifdef BUF_END_CREDIT
  localparam int END_CREDIT = 1;
`else
  localparam int END_CREDIT = 0;
`endif
  localparam int NUM_CTX = 1024;
  localparam int NUM_DESC = 2048;
  localparam int CREDIT_CYC = 8192;
  localparam int FAR_CREDIT_CYC = 16383;
  localparam int CREDIT_MARGIN = 65536;
  localparam int FLUSH_CREDIT_CYC = 16384;
  localparam int NUM_STREAM = 64;
  localparam int RING = 512;
  localparam int WATCHDOG_CYC = 600000;
  localparam int STALL_CYC = 40000;

  // CODES
  localparam int RSP_OK = 0;
  localparam int RSP_EXHAUST = 1;
  localparam int RSP_DESC_EMPTY = 2;
  localparam int RSP_DESC_LIMIT = 3;
  localparam int RSP_BUSY = 4;
  localparam int RSP_SEALED = 5;
  localparam int ST_FREE = 0;
  localparam int ST_OPEN = 1;
  localparam int ST_SEALED = 2;

  // DUT
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         wr_open_valid = 1'b0;
  logic         wr_open_ready;
  logic [  9:0] wr_open_ctx = '0;
  logic [ 15:0] wr_open_tag = '0;
  logic [ 52:0] wr_open_desc = '0;
  logic [ 13:0] wr_open_bytes = 14'd1;
  logic [ 31:0] wr_open_sof = '0;
  logic [ 31:0] wr_open_release = '0;
  logic [ 31:0] time_now_lo;
  logic         wr_rsp_valid;
  logic [  2:0] wr_rsp_code;
  logic         wr_data_valid = 1'b0;
  logic         wr_data_ready;
  logic [ 63:0] wr_data = '0;
  logic         wr_data_last = 1'b0;
  logic         wr_end_valid = 1'b0;
  logic         wr_end_ready;
  logic         wr_end_commit = 1'b0;
  logic [ 31:0] wr_end_due = '0;
  logic         rd_seal_valid = 1'b0;
  logic         rd_seal_ready;
  logic [  9:0] rd_seal_ctx = '0;
  logic [ 15:0] rd_seal_tag = '0;
  logic [ 31:0] rd_seal_release = '0;
  logic         rd_seal_again = 1'b0;
  logic         rd_desc_valid;
  logic         rd_desc_ready = 1'b0;
  logic [ 79:0] rd_desc_data;
  logic         rd_desc_last;
  logic         rd_desc_empty;
  logic [ 11:0] rd_desc_credit;
  logic         rd_blk_req_valid = 1'b0;
  logic         rd_blk_req_ready;
  logic [ 12:0] rd_blk_req_addr = '0;
  logic         rd_blk_valid;
  logic         rd_blk_ready = 1'b0;
  logic [511:0] rd_blk_data;
  logic [ 12:0] rd_blk_next;
  logic         rd_free_valid = 1'b0;
  logic         rd_free_ready;
  logic [  9:0] rd_free_ctx = '0;
  logic         rd_void_valid = 1'b0;
  logic         rd_void_ready;
  logic [ 10:0] rd_void_slot = '0;
  logic [  5:0] rd_void_stream = '0;
  logic [ 12:0] buf_used_blocks;
  logic [ 12:0] buf_peak_blocks;
  logic         buf_irq_exhaust;
  logic [ 63:0] flush_stream_en = '1;
  logic [ 63:0] flush_rel_busy = '0;
  logic         buf_flush_busy;

  always #5 clk = ~clk;

  // Reset falls before the first edge, so the design never runs from its start state.
  initial #2 rst_n = 1'b0;

  cqf_buf #(
      .BLOCKS    (BLOCKS),
      .END_CREDIT(END_CREDIT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_open_valid   (wr_open_valid),
      .wr_open_ready   (wr_open_ready),
      .wr_open_ctx     (wr_open_ctx),
      .wr_open_tag     (wr_open_tag),
      .wr_open_desc    (wr_open_desc),
      .wr_open_bytes   (wr_open_bytes),
      .wr_open_sof     (wr_open_sof),
      .wr_open_release (wr_open_release),
      .time_next_lo    (time_now_lo + 32'd1),
      .wr_rsp_valid    (wr_rsp_valid),
      .wr_rsp_code     (wr_rsp_code),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_data_last    (wr_data_last),
      .wr_end_valid    (wr_end_valid),
      .wr_end_ready    (wr_end_ready),
      .wr_end_commit   (wr_end_commit),
      .wr_end_due      (wr_end_due),
      .rd_seal_valid   (rd_seal_valid),
      .rd_seal_ready   (rd_seal_ready),
      .rd_seal_ctx     (rd_seal_ctx),
      .rd_seal_tag     (rd_seal_tag),
      .rd_seal_release (rd_seal_release),
      .rd_seal_again   (rd_seal_again),
      .rd_desc_valid   (rd_desc_valid),
      .rd_desc_ready   (rd_desc_ready),
      .rd_desc_data    (rd_desc_data),
      .rd_desc_last    (rd_desc_last),
      .rd_desc_empty   (rd_desc_empty),
      .rd_desc_credit  (rd_desc_credit),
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
      .rd_void_valid   (rd_void_valid),
      .rd_void_ready   (rd_void_ready),
      .rd_void_slot    (rd_void_slot),
      .rd_void_stream  (rd_void_stream),
      .buf_used_blocks (buf_used_blocks),
      .buf_peak_blocks (buf_peak_blocks),
      .buf_irq_exhaust (buf_irq_exhaust),
      .flush_stream_en (flush_stream_en),
      .flush_rel_busy  (flush_rel_busy),
      .buf_flush_busy  (buf_flush_busy)
  );

  // RANDOM SOURCE
  // A private xorshift keeps runs identical across simulators for one seed.
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // FRAGMENTS
  class frag_c;
    int          ctx;
    int          tag;
    int          sof;
    int          release_cyc;
    int          bytes;
    int          need;
    logic [52:0] desc;
    byte         data   [];
    bit          orphan;
  endclass

  class walk_c;
    frag_c items[$];
    int    credit;  // expected rd_desc_credit, {queued, slot}
  endclass

  // REFERENCE MODEL
  int    m_state        [   NUM_CTX];
  int    m_tag          [   NUM_CTX];
  int    m_count        [   NUM_CTX];
  int    m_res          [   NUM_CTX];  // blocks that no queued credit covers
  int    m_credited     [   NUM_CTX];  // descriptors already in a queued credit
  int    m_cslot        [   NUM_CTX];  // slot of the seal credit, -1 for none
  int    m_release      [   NUM_CTX];  // release cycle of the symbol held
  bit    m_own          [   NUM_CTX];  // the credit slot holds an again walk's credit
  bit    m_left         [   NUM_CTX];  // a free left that credit for the pass to void
  bit    m_visited      [   NUM_CTX];  // passed since its stream was last disabled
  frag_c m_list         [   NUM_CTX] [         $];
  frag_c m_pending      [         $];
  int    m_res_blocks;
  int    m_res_descs;
  int    m_peak;
  int    cq_due         [         $];
  int    cq_blocks      [         $];
  int    cq_descs       [         $];
  int    cq_slot        [         $];
  int    m_slot;  // slot of the next seal credit
  // counts of voided seal credits per stream, waiting for the stream's pass
  int    vt_blocks      [NUM_STREAM];
  int    vt_descs       [NUM_STREAM];
  // flush credits, and the disables whose passes are still to come
  int    fq_due         [         $];
  int    fq_blocks      [         $];
  int    fq_descs       [         $];
  bit    m_off          [NUM_STREAM];
  int    ev_due         [         $];
  bit    ev_left        [         $] [NUM_STREAM];
  int    ev_blocks;
  int    ev_descs;
  int    flush_passes;
  int    flush_freed;
  int    flush_refused;
  int    flush_ops;
  int    stale_drops;
  int    m_last_due;
  bit    m_last_valid;

  // expected responses with the totals after each open
  int    exp_code       [         $];
  int    exp_used       [         $];
  int    exp_peak       [         $];
  // expected descriptor lists, one per seal
  walk_c exp_walk       [         $];
  int    hw_code        [         $];

  int    errors;
  int    opens_done;
  int    code_seen      [         6];
  int    commits;
  int    aborts;
  int    walks;
  int    orphans;
  int    blocks_checked;
  int    now;
  int    last_progress;

  function automatic void model_reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      m_state[c] = ST_FREE;
      m_tag[c]   = 0;
      m_count[c] = 0;
      m_res[c]   = 0;
      m_credited[c] = 0;
      m_cslot[c] = -1;
      m_release[c] = 0;
      m_own[c] = 0;
      m_left[c] = 0;
      m_visited[c] = 0;
      m_list[c].delete();
    end
    m_pending.delete();
    m_res_blocks = 0;
    m_res_descs  = 0;
    m_peak       = 0;
    cq_due.delete();
    cq_blocks.delete();
    cq_descs.delete();
    cq_slot.delete();
    m_slot = 0;
    foreach (vt_blocks[s]) begin
      vt_blocks[s] = 0;
      vt_descs[s]  = 0;
    end
    fq_due.delete();
    fq_blocks.delete();
    fq_descs.delete();
    foreach (m_off[s]) m_off[s] = 0;
    ev_due.delete();
    ev_left.delete();
    ev_blocks = 0;
    ev_descs = 0;
    m_last_valid = 0;
    exp_code.delete();
    exp_used.delete();
    exp_peak.delete();
    exp_walk.delete();
    hw_code.delete();
  endfunction

  // Seal credits in queue order, each in the slot after the last.
  int slot_blocks[NUM_DESC];  // counts pushed to each slot, kept after the pop
  int slot_descs[NUM_DESC];

  function automatic void cq_push(int due, int blocks, int descs);
    slot_blocks[m_slot] = blocks;
    slot_descs[m_slot]  = descs;
    slot_voided[m_slot] = 0;
    cq_due.push_back(due);
    cq_blocks.push_back(blocks);
    cq_descs.push_back(descs);
    cq_slot.push_back(m_slot);
    m_slot = (m_slot + 1) % NUM_DESC;
  endfunction

  function automatic void cq_pop();
    m_res_blocks -= cq_blocks[0];
    m_res_descs -= cq_descs[0];
    void'(cq_due.pop_front());
    void'(cq_blocks.pop_front());
    void'(cq_descs.pop_front());
    void'(cq_slot.pop_front());
  endfunction

  // A void takes the counts out of its credit if that is still queued, but one descriptor
  // that stays with the credit, and holds them for the pass of its stream.
  bit slot_voided[NUM_DESC];
  int voids_taken;
  int voids_missed;
  int own_voids;

  // In the race case the model pops the overdue credit a cycle or two before the buffer
  // does, so the void is judged when the buffer reports it. Either outcome is right, as
  // long as the counts go exactly one way.
  bit void_race = 0;
  int race_slot;
  int race_stream;
  int race_hits;
  int race_misses;

  function automatic void model_race(bit hit);
    bit queued = 0;
    foreach (cq_slot[i]) if (cq_slot[i] == race_slot) queued = 1;
    if (queued) begin
      if (!hit) begin
        $error("void of slot %0d missed a credit not yet due", race_slot);
        errors++;
      end
      model_void(race_slot, race_stream);
    end else if (hit) begin
      m_res_blocks += slot_blocks[race_slot];
      m_res_descs += slot_descs[race_slot] - 1;
      vt_blocks[race_stream] += slot_blocks[race_slot];
      vt_descs[race_stream] += slot_descs[race_slot] - 1;
      voids_taken++;
    end else begin
      voids_missed++;
    end
    if (hit) race_hits++;
    else race_misses++;
  endfunction

  function automatic void model_void(int slot, int stream);
    foreach (cq_slot[i]) begin
      if (cq_slot[i] == slot && !slot_voided[slot]) begin
        vt_blocks[stream] += cq_blocks[i];
        vt_descs[stream] += cq_descs[i] - 1;
        cq_blocks[i] = 0;
        cq_descs[i]  = 1;
        slot_voided[slot] = 1;
        voids_taken++;
        return;
      end
    end
    voids_missed++;
  endfunction

  // Open as the specification judges it: credits first, then the refusal checks in order.
  frag_c open_q[$];

  function automatic void model_credits(int sof);
    while (cq_due.size() > 0 && signed'(32'(sof - cq_due[0])) >= 0) cq_pop();
    while (fq_due.size() > 0 && signed'(32'(sof - fq_due[0])) >= 0) begin
      m_res_blocks -= fq_blocks[0];
      m_res_descs -= fq_descs[0];
      void'(fq_due.pop_front());
      void'(fq_blocks.pop_front());
      void'(fq_descs.pop_front());
    end
  endfunction

  // A downlink context open for a symbol whose release cycle has passed is dropped: its
  // fragments still arriving become orphans, and its reservation is one credit due
  // CREDIT_CYC after that release cycle.
  function automatic void model_drop(int ctx);
    if (m_state[ctx] != ST_OPEN) return;
    if (m_count[ctx] != 0) cq_push(m_release[ctx] + CREDIT_CYC, m_res[ctx], m_count[ctx]);
    foreach (m_pending[i]) begin
      if (m_pending[i].ctx == ctx) m_pending[i].orphan = 1;
    end
    m_state[ctx] = ST_FREE;
    m_count[ctx] = 0;
    m_res[ctx]   = 0;
    m_list[ctx].delete();
    stale_drops++;
  endfunction

  function automatic void model_open(frag_c f);
    int code;
    model_credits(f.sof);
    if (END_CREDIT == 0 && !m_off[f.ctx/16] && m_state[f.ctx] == ST_OPEN &&
        m_tag[f.ctx] != f.tag && signed'(32'(f.sof - m_release[f.ctx])) >= 0) begin
      model_drop(f.ctx);
      model_credits(f.sof);
    end
    if (m_off[f.ctx/16]) code = RSP_SEALED;
    else if (m_state[f.ctx] != ST_FREE && m_tag[f.ctx] != f.tag) code = RSP_BUSY;
    else if (END_CREDIT == 0 && signed'(32'(f.sof - (f.release_cyc - 512))) >= 0) code = RSP_SEALED;
    else if (END_CREDIT != 0 && m_state[f.ctx] == ST_SEALED) code = RSP_SEALED;
    else if (m_count[f.ctx] >= 64 || m_pending.size() >= RING) code = RSP_DESC_LIMIT;
    else if (m_res_blocks + f.need > BLOCKS) code = RSP_EXHAUST;
    else if (m_res_descs + 1 > NUM_DESC) code = RSP_DESC_EMPTY;
    else code = RSP_OK;
    if (code == RSP_OK) begin
      // A free context that kept new data for its pass loses it to the open.
      if (m_state[f.ctx] == ST_FREE) begin
        m_release[f.ctx] = f.release_cyc;
        m_left[f.ctx] = 0;
        m_count[f.ctx] = 0;
        m_credited[f.ctx] = 0;
        m_res[f.ctx] = 0;
      end
      // A sealed downlink context takes data before its seal cycle and stays sealed.
      if (m_state[f.ctx] != ST_SEALED) m_state[f.ctx] = ST_OPEN;
      m_tag[f.ctx]   = f.tag;
      m_count[f.ctx] += 1;
      m_res[f.ctx] += f.need;
      m_res_blocks += f.need;
      m_res_descs += 1;
      if (m_res_blocks > m_peak) m_peak = m_res_blocks;
      f.orphan = 0;
      m_pending.push_back(f);
    end
    if ($test$plusargs("trace"))
      $display(
          "%0d open ctx %0d tag %0d bytes %0d sof %0d -> %0d used %0d",
          now,
          f.ctx,
          f.tag,
          f.bytes,
          f.sof,
          code,
          m_res_blocks
      );
    exp_code.push_back(code);
    exp_used.push_back(m_res_blocks);
    exp_peak.push_back(m_peak);
  endfunction

  // A credit no open has taken comes back once local time is the margin past due.
  function automatic void model_overdue(logic [31:0] time_now);
    if (m_last_valid && signed'(32'(time_now - 32'(m_last_due))) >= CREDIT_MARGIN) m_last_valid = 0;
    while (cq_due.size() > 0 && signed'(32'(time_now - 32'(cq_due[0]))) >= CREDIT_MARGIN) cq_pop();
    while (fq_due.size() > 0 && signed'(32'(time_now - 32'(fq_due[0]))) >= CREDIT_MARGIN) begin
      m_res_blocks -= fq_blocks[0];
      m_res_descs -= fq_descs[0];
      void'(fq_due.pop_front());
      void'(fq_blocks.pop_front());
      void'(fq_descs.pop_front());
    end
  endfunction

  // A disable stops the streams at once: their fragments still arriving become orphans,
  // and their credit is due a fixed time after the disable, never before the previous one.
  function automatic void model_disable(logic [63:0] fall, logic [31:0] time_now);
    bit left[NUM_STREAM];
    int due = int'(time_now) + FLUSH_CREDIT_CYC - 1;
    if (m_last_valid && signed'(32'(m_last_due - due)) > 0) due = m_last_due;
    m_last_due   = due;
    m_last_valid = 1;
    for (int s = 0; s < NUM_STREAM; s++) begin
      left[s] = fall[s];
      if (fall[s]) begin
        m_off[s] = 1;
        for (int c = 16 * s; c < 16 * s + 16; c++) m_visited[c] = 0;
        foreach (m_pending[i]) begin
          if (m_pending[i].ctx / 16 == s) m_pending[i].orphan = 1;
        end
      end
    end
    ev_due.push_back(due);
    ev_left.push_back(left);
    if ($test$plusargs("trace")) $display("%0d disable %h", now, fall);
  endfunction

  // A pass frees the open contexts of its stream one at a time and leaves the sealed ones
  // to the reader.
  function automatic void model_pass(int ctx);
    int s = ctx / 16;
    if (ctx % 16 == 0) begin
      ev_blocks += vt_blocks[s];
      ev_descs += vt_descs[s];
      vt_blocks[s] = 0;
      vt_descs[s]  = 0;
    end
    m_visited[ctx] = 1;
    // an again walk's credit left by a free, all but one descriptor
    if (m_state[ctx] == ST_FREE && m_left[ctx]) begin
      foreach (cq_slot[i]) begin
        if (cq_slot[i] == m_cslot[ctx] && !slot_voided[m_cslot[ctx]]) begin
          ev_blocks += cq_blocks[i];
          ev_descs += cq_descs[i] - 1;
          cq_blocks[i] = 0;
          cq_descs[i] = 1;
          slot_voided[m_cslot[ctx]] = 1;
          own_voids++;
        end
      end
      m_left[ctx] = 0;
    end
    if (m_state[ctx] == ST_OPEN) begin
      ev_blocks += m_res[ctx];
      ev_descs += m_count[ctx];
      foreach (m_pending[i]) begin
        if (m_pending[i].ctx == ctx) m_pending[i].orphan = 1;
      end
      m_state[ctx] = ST_FREE;
      m_count[ctx] = 0;
      m_res[ctx]   = 0;
      m_list[ctx].delete();
    end else if (END_CREDIT == 0 && m_count[ctx] != m_credited[ctx]) begin
      // new data of a sealed context, or kept by a free one, joins the flush credit
      ev_blocks += m_res[ctx];
      ev_descs += m_count[ctx] - m_credited[ctx];
      take_new(ctx);
      if (m_state[ctx] == ST_FREE) begin
        m_count[ctx] = 0;
        m_credited[ctx] = 0;
      end
    end
    flush_ops++;
    if (ctx % 16 != 15) return;
    flush_passes++;
    if (ev_left.size() == 0 || !ev_left[0][s]) begin
      $error("pass of stream %0d with no disable waiting for it", s);
      errors++;
      return;
    end
    ev_left[0][s] = 0;
    for (int t = 0; t < NUM_STREAM; t++) if (ev_left[0][t]) return;
    if (ev_descs != 0 || ev_blocks != 0) begin
      fq_due.push_back(ev_due[0]);
      fq_blocks.push_back(ev_blocks);
      fq_descs.push_back(ev_descs);
    end
    void'(ev_due.pop_front());
    void'(ev_left.pop_front());
    ev_blocks = 0;
    ev_descs  = 0;
  endfunction

  // With END_CREDIT every fragment that keeps its reservation is credited at the end.
  function automatic void model_end(bit commit, int due_base);
    int group_blocks = 0;
    int group_descs = 0;
    foreach (m_pending[i]) begin
      frag_c f = m_pending[i];
      if (f.orphan || commit) begin
        group_blocks += f.need;
        group_descs += 1;
      end
      if (!f.orphan) begin
        if (commit) begin
          m_list[f.ctx].push_back(f);
        end else begin
          m_count[f.ctx] -= 1;
          m_res[f.ctx] -= f.need;
          m_res_blocks -= f.need;
          m_res_descs -= 1;
        end
      end
    end
    m_pending.delete();
    if (END_CREDIT != 0 && group_descs != 0) cq_push(due_base + CREDIT_CYC, group_blocks, group_descs);
  endfunction

  function automatic void model_seal(int ctx, int tag, int release_cyc);
    walk_c walk = new();
    walk.credit = 0;
    if (m_state[ctx] == ST_OPEN && m_tag[ctx] == tag) begin
      m_state[ctx] = ST_SEALED;
      m_cslot[ctx] = -1;
      m_own[ctx] = 0;
      if (END_CREDIT == 0 && m_count[ctx] != 0) begin
        walk.credit = 32'h800 | m_slot;
        m_cslot[ctx] = m_slot;
        cq_push(release_cyc + CREDIT_CYC, m_res[ctx], m_count[ctx]);
      end
      if (END_CREDIT == 0) begin
        m_res[ctx] = 0;
        m_credited[ctx] = m_count[ctx];
      end
      foreach (m_pending[i]) begin
        if (m_pending[i].ctx == ctx) begin
          m_pending[i].orphan = 1;
          orphans++;
        end
      end
      walk.items = m_list[ctx];
    end
    exp_walk.push_back(walk);
  endfunction

  // New data of a sealed context is handed on: its fragments still arriving become
  // orphans, and nothing is left uncredited.
  function automatic void take_new(int ctx);
    foreach (m_pending[i]) begin
      if (m_pending[i].ctx == ctx) m_pending[i].orphan = 1;
    end
    m_credited[ctx] = m_count[ctx];
    m_res[ctx] = 0;
  endfunction

  // An again walk gives the descriptors of a context sealed with its tag, with no credit.
  // Data that the context took since its seal joins the seal's credit while it is
  // queued, and is otherwise queued as a credit of its own, due after the release cycle
  // that the request carries. A downlink context open with its tag is sealed as a seal
  // would, with a credit of its own and no tag. Any other context gives one empty beat.
  function automatic void model_again(int ctx, int tag, int release_cyc);
    walk_c walk = new();
    bit added = 0;
    walk.credit = 0;
    if (END_CREDIT == 0 && m_state[ctx] == ST_OPEN && m_tag[ctx] == tag) begin
      model_seal(ctx, tag, release_cyc);
      walk = exp_walk.pop_back();
      walk.credit = 0;
      m_own[ctx] = 1;
    end else if (m_state[ctx] == ST_SEALED && m_tag[ctx] == tag) begin
      walk.items = m_list[ctx];
      if (END_CREDIT == 0 && m_count[ctx] != m_credited[ctx]) begin
        foreach (cq_slot[i]) begin
          if (m_cslot[ctx] >= 0 && cq_slot[i] == m_cslot[ctx]) begin
            cq_blocks[i] += m_res[ctx];
            cq_descs[i] += m_count[ctx] - m_credited[ctx];
            slot_blocks[cq_slot[i]] += m_res[ctx];
            slot_descs[cq_slot[i]] += m_count[ctx] - m_credited[ctx];
            added = 1;
          end
        end
        if (!added) begin
          if (m_cslot[ctx] < 0) begin
            m_cslot[ctx] = m_slot;
            m_own[ctx] = 1;
          end
          cq_push(release_cyc + CREDIT_CYC, m_res[ctx], m_count[ctx] - m_credited[ctx]);
        end
        take_new(ctx);
      end
    end
    exp_walk.push_back(walk);
  endfunction

  // A free that finds new data keeps it for the pass of a disabled stream, or queues it
  // due after the held release cycle (after the free, for a release cycle 2^28 cycles or
  // more ahead, left from before a step back of 2^29 or more). A free of a disabled stream before the held
  // release cycle also leaves an again walk's credit for the pass to void.
  function automatic void model_free(int ctx, logic [31:0] time_now);
    if (m_state[ctx] == ST_SEALED) begin
      int age = int'(signed'(time_now - 32'(m_release[ctx])));
      m_state[ctx] = ST_FREE;
      m_left[ctx] = END_CREDIT == 0 && m_off[ctx/16] && !m_visited[ctx] && m_own[ctx] &&
          m_cslot[ctx] >= 0 && age < 0;
      // The capture buffer credits at the ends and keeps nothing for a free.
      if (END_CREDIT != 0) m_credited[ctx] = m_count[ctx];
      if (m_count[ctx] != m_credited[ctx] && !m_off[ctx/16]) begin
        if (age < -(1 << 28))
          cq_push(int'(time_now) + FAR_CREDIT_CYC, m_res[ctx], m_count[ctx] - m_credited[ctx]);
        else cq_push(m_release[ctx] + CREDIT_CYC, m_res[ctx], m_count[ctx] - m_credited[ctx]);
        take_new(ctx);
      end else if (m_count[ctx] != m_credited[ctx]) begin
        foreach (m_pending[i]) begin
          if (m_pending[i].ctx == ctx) m_pending[i].orphan = 1;
        end
      end
      if (m_count[ctx] == m_credited[ctx]) begin
        m_count[ctx] = 0;
        m_credited[ctx] = 0;
        m_res[ctx] = 0;
      end
      m_list[ctx].delete();
    end
  endfunction

  // MONITOR
  // Requests are applied to the model in the order the buffer accepted them.
  frag_c drv_open_frag;
  logic [63:0] en_seen;

  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) en_seen <= '0;
    else en_seen <= flush_stream_en;
    if (rst_n) begin
      model_overdue(time_now_lo);
      if ((en_seen & ~flush_stream_en) != '0)
        model_disable(en_seen & ~flush_stream_en, time_now_lo);
      for (int s = 0; s < NUM_STREAM; s++) if (flush_stream_en[s] && !en_seen[s]) m_off[s] = 0;
      // Each pass operation takes its place among the requests in the command queue.
      if (dut.fl_req_valid && dut.fl_req_ready) model_pass(int'(dut.fl_req_ctx));
      if (rd_void_valid && rd_void_ready && !void_race) model_void(int'(rd_void_slot), int'(rd_void_stream));
      if (dut.void_done && void_race) model_race(dut.void_hit);
      if (rd_seal_valid && rd_seal_ready) begin
        if (rd_seal_again) model_again(int'(rd_seal_ctx), int'(rd_seal_tag), int'(rd_seal_release));
        else model_seal(int'(rd_seal_ctx), int'(rd_seal_tag), int'(rd_seal_release));
        last_progress <= now;
      end
      if (rd_free_valid && rd_free_ready) begin
        model_free(int'(rd_free_ctx), time_now_lo);
        last_progress <= now;
      end
      if (wr_end_valid && wr_end_ready) begin
        model_end(wr_end_commit, int'(wr_end_due));
        last_progress <= now;
      end
      if (wr_open_valid && wr_open_ready) begin
        model_open(drv_open_frag);
        last_progress <= now;
      end
      if (wr_rsp_valid) begin
        if (exp_code.size() == 0) begin
          $error("response %0d with no open outstanding", wr_rsp_code);
          errors++;
        end else begin
          int code;
          int used;
          int peak;
          code = exp_code.pop_front();
          used = exp_used.pop_front();
          peak = exp_peak.pop_front();
          if (int'(wr_rsp_code) != code) begin
            $error("open %0d: code %0d, expected %0d", opens_done, wr_rsp_code, code);
            errors++;
          end
          hw_code.push_back(int'(wr_rsp_code));
          code_seen[wr_rsp_code]++;
          opens_done++;
          if (int'(buf_used_blocks) != used || int'(buf_peak_blocks) != peak) begin
            $error("used %0d peak %0d, expected %0d and %0d", buf_used_blocks, buf_peak_blocks,
                   used, peak);
            errors++;
          end
        end
      end
      if (wr_data_valid && wr_data_ready) last_progress <= now;
      if (rd_desc_valid && rd_desc_ready) last_progress <= now;
      if (rd_blk_valid && rd_blk_ready) last_progress <= now;
    end
  end

  // LOCAL TIME
  // Local time follows the cycle count, and a scenario may move it ahead in steps.
  int unsigned time_skip = 0;
  assign time_now_lo = 32'(now) + 32'(time_skip);

  // WATCHDOG
  always @(posedge clk) begin
    if (now > WATCHDOG_CYC) begin
      $error("watchdog: %0d cycles", now);
      $finish;
    end
    if (rst_n && now - last_progress > STALL_CYC) begin
      $display("open %b/%b end %b/%b data %b/%b seal %b/%b free %b/%b desc %b/%b blk %b/%b",
               wr_open_valid, wr_open_ready, wr_end_valid, wr_end_ready, wr_data_valid,
               wr_data_ready, rd_seal_valid, rd_seal_ready, rd_free_valid, rd_free_ready,
               rd_desc_valid, rd_desc_ready, rd_blk_valid, rd_blk_ready);
      $error("no transfer for %0d cycles", STALL_CYC);
      $finish;
    end
  end

  // RESET HANDLING
  // A reset in mid-traffic stops every driver at its next cycle; each returns at once.
  int epoch = 0;
  // Each driver works for the epoch it started in, so a transfer begun after a reset
  // by a cut-off driver is dropped as well.
  int writer_epoch = 0;
  int reader_epoch = 0;

  function automatic void sync_epochs();
    writer_epoch = epoch;
    reader_epoch = epoch;
  endfunction

  task automatic idle_ports();
    wr_open_valid    = 0;
    wr_data_valid    = 0;
    wr_end_valid     = 0;
    rd_seal_valid    = 0;
    rd_seal_again    = 0;
    rd_blk_req_valid = 0;
    rd_free_valid    = 0;
    rd_void_valid    = 0;
    rd_desc_ready    = 0;
    rd_blk_ready     = 0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    $display("%0d reset for %0d cycles", now, cycles);
    rst_n = 0;
    epoch++;
    idle_ports();
    repeat (cycles) @(negedge clk);
    // Drivers that were cut off have returned by now; clear what they left up.
    idle_ports();
    model_reset();
    rst_n = 1;
  endtask

  // CREDIT TIMES
  // Release cycles, or with END_CREDIT the times that ends carry, trail the clock so that
  // credits fall due soon. Random traffic may give an end an earlier time than the last.
  int release_clock = -1000000;
  int credit_lead = CREDIT_CYC - 1500;
  int due_jitter_pct = 0;

  function automatic void next_credit_time();
    release_clock += range(1, 64);
    if (release_clock < now - credit_lead) release_clock = now - credit_lead;
  endfunction

  // WRITER DRIVER
  int ctx_pool[$];
  int ctx_symbol[NUM_CTX];  // symbol the writer currently targets per context
  int base_sof;
  // A release cycle far ahead of the arrival keeps contexts from being judged stale.
  logic [31:0] open_release_ahead = 32'h2000_0000;

  task automatic send_open(frag_c f, int sof, output bit ok);
    int my_epoch = writer_epoch;
    f.sof = sof;
    drv_open_frag = f;
    wr_open_ctx = 10'(f.ctx);
    wr_open_tag = 16'(f.tag);
    wr_open_bytes = 14'(f.bytes);
    wr_open_desc = f.desc;
    wr_open_sof = 32'(sof);
    f.release_cyc = sof + int'(open_release_ahead);
    wr_open_release = 32'(f.release_cyc);
    wr_open_valid = 1;
    do begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
    end while (!wr_open_ready);
    @(negedge clk);
    wr_open_valid = 0;
    ok = 1;
  endtask

  task automatic wait_code(output int code, output bit ok);
    int my_epoch = writer_epoch;
    while (hw_code.size() == 0) begin
      @(negedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
    end
    code = hw_code.pop_front();
    ok   = 1;
  endtask

  task automatic send_data(frag_c f, int gap_pct, output bit ok);
    int my_epoch = writer_epoch;
    int beats = (f.bytes + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      while (chance(
          gap_pct
      )) begin
        @(negedge clk);
        if (epoch != my_epoch) begin
          ok = 0;
          return;
        end
      end
      for (int k = 0; k < 8; k++) begin
        wr_data[63-8*k-:8] = (b * 8 + k < f.bytes) ? f.data[b*8+k] : 8'(rnd());
      end
      wr_data_last  = (b == beats - 1);
      wr_data_valid = 1;
      do begin
        @(posedge clk);
        if (epoch != my_epoch) begin
          ok = 0;
          return;
        end
      end while (!wr_data_ready);
      @(negedge clk);
      wr_data_valid = 0;
    end
    ok = 1;
  endtask

  task automatic send_end(bit commit, output bit ok);
    int my_epoch = writer_epoch;
    if (END_CREDIT != 0) begin
      next_credit_time();
      wr_end_due = 32'(release_clock - (chance(due_jitter_pct) ? range(1, 3000) : 0));
    end
    wr_end_commit = commit;
    wr_end_valid  = 1;
    do begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
    end while (!wr_end_ready);
    @(negedge clk);
    wr_end_valid = 0;
    ok = 1;
  endtask

  function automatic frag_c make_frag(int ctx, int tag, int bytes);
    frag_c f = new();
    f.ctx   = ctx;
    f.tag   = tag & 32'hffff;
    f.bytes = bytes;
    f.need  = (bytes + 63) / 64;
    f.desc  = {21'(rnd()), 32'(rnd())};
    f.data  = new[bytes];
    foreach (f.data[i]) f.data[i] = 8'(rnd());
    return f;
  endfunction

  // One message: its opens back to back, then the data of the admitted ones, then the end.
  task automatic send_message(int nfrag, int min_bytes, int max_bytes, int sof, int commit_pct,
                              int busy_pct, int gap_pct, output bit ok);
    frag_c frags[$];
    int    code;
    for (int i = 0; i < nfrag; i++) begin
      int ctx = ctx_pool[range(0, ctx_pool.size()-1)];
      int tag = ctx_symbol[ctx];
      if (chance(busy_pct)) tag = tag + 16 * range(1, 3);
      frags.push_back(make_frag(ctx, tag, range(min_bytes, max_bytes)));
    end
    foreach (frags[i]) begin
      send_open(frags[i], sof + i, ok);
      if (!ok) return;
    end
    foreach (frags[i]) begin
      wait_code(code, ok);
      if (!ok) return;
      if (code == RSP_OK) begin
        send_data(frags[i], gap_pct, ok);
        if (!ok) return;
      end
    end
    send_end(chance(commit_pct), ok);
    if (ok) begin
      if (wr_end_commit) commits++;
      else aborts++;
    end
  endtask

  // READER DRIVER
  int block_waits = 0;
  int last_credit;  // tag of the last seal read
  int beats_taken = 0;
  int beats_held = 0;  // offered and refused although a block was at hand

  always @(posedge clk) begin
    if (rst_n && wr_data_valid && !wr_data_ready && !dut.u_store.blk_alloc_valid) block_waits++;
    if (rst_n && wr_data_valid && wr_data_ready) beats_taken++;
    if (rst_n && wr_data_valid && !wr_data_ready && dut.u_store.blk_alloc_valid) beats_held++;
    if ($test$plusargs("trace") && now % 500 == 0)
      $display(
          "%0d used %0d free %0d credits %0d",
          now,
          buf_used_blocks,
          dut.u_store.blk_free_count,
          dut.u_admit.credq_count
      );
  end

  task automatic read_block(int addr, output logic [511:0] data, output int next, output bit ok);
    int my_epoch = reader_epoch;
    rd_blk_req_addr  = 13'(addr);
    rd_blk_req_valid = 1;
    do begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
    end while (!rd_blk_req_ready);
    @(negedge clk);
    rd_blk_req_valid = 0;
    forever begin
      rd_blk_ready = chance(70);
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
      if (rd_blk_valid && rd_blk_ready) begin
        data = rd_blk_data;
        next = int'(rd_blk_next);
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    rd_blk_ready = 0;
    ok = 1;
  endtask

  int again_walks = 0;

  // Beats of the last walk as {empty, last, data}, with no data on an empty beat
  logic [81:0] walk_beats[$];

  task automatic walk_context(int ctx, int tag, bit again, int release_cyc, int lag,
                              output bit ok);
    int    my_epoch = reader_epoch;
    walk_c walk;
    logic [79:0] descs[$];
    bit    empty_seen;
    int    index;

    // seal or again
    rd_seal_ctx     = 10'(ctx);
    rd_seal_tag     = 16'(tag);
    rd_seal_release = 32'(release_cyc);
    rd_seal_again   = again;
    rd_seal_valid   = 1;
    do begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
    end while (!rd_seal_ready);
    @(negedge clk);
    rd_seal_valid = 0;
    rd_seal_again = 0;
    if ($test$plusargs("trace"))
      $display("%0d seal taken, %0d walks expected", now, exp_walk.size());
    walk = exp_walk.pop_front();

    // descriptors
    empty_seen = 0;
    walk_beats.delete();
    forever begin
      rd_desc_ready = chance(80);
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
      if (rd_desc_valid && rd_desc_ready) begin
        if (int'(rd_desc_credit) != walk.credit) begin
          $error("context %0d: credit tag %h, expected %h", ctx, rd_desc_credit, walk.credit);
          errors++;
        end
        last_credit = walk.credit;
        walk_beats.push_back({rd_desc_empty, rd_desc_last, rd_desc_empty ? 80'd0 : rd_desc_data});
        if (rd_desc_empty) empty_seen = 1;
        else descs.push_back(rd_desc_data);
        if (rd_desc_last) break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    rd_desc_ready = 0;
    walks++;
    if (again) again_walks++;
    if ($test$plusargs("trace")) $display("%0d %0d descriptors taken", now, descs.size());

    if (walk.items.size() == 0 && !empty_seen) begin
      $error("context %0d: descriptors where none were expected", ctx);
      errors++;
    end
    if (walk.items.size() != 0 && (empty_seen || descs.size() != walk.items.size())) begin
      $error("context %0d: %0d descriptors, expected %0d", ctx, descs.size(), walk.items.size());
      errors++;
    end

    // blocks, compared byte for byte
    index = 0;
    foreach (descs[i]) begin
      frag_c f;
      int    addr;
      int    next;
      logic [511:0] word;
      if (i >= walk.items.size()) break;
      f = walk.items[i];
      if (int'(descs[i][79:66]) != f.bytes || descs[i][52:0] !== f.desc) begin
        $error("context %0d descriptor %0d: bytes %0d desc %h, expected %0d %h", ctx, i,
               descs[i][79:66], descs[i][52:0], f.bytes, f.desc);
        errors++;
        continue;
      end
      addr = int'(descs[i][65:53]);
      for (int b = 0; b < f.need; b++) begin
        repeat (lag) @(negedge clk);
        read_block(addr, word, next, ok);
        if ($test$plusargs("trace")) $display("%0d block %0d read ok %0d", now, addr, ok);
        if (!ok) return;
        for (int k = 0; k < 64 && b * 64 + k < f.bytes; k++) begin
          if (word[511-8*k-:8] !== f.data[b*64+k]) begin
            $error("context %0d fragment %0d byte %0d: %h, expected %h", ctx, i, b * 64 + k,
                   word[511-8*k-:8], f.data[b*64+k]);
            errors++;
            break;
          end
        end
        blocks_checked++;
        addr = next;
      end
    end

    ok = 1;
  endtask

  task automatic seal_and_read(int ctx, int tag, int lag, output bit ok);
    if (END_CREDIT == 0) next_credit_time();
    walk_context(ctx, tag, 0, release_clock, lag, ok);
  endtask

  task automatic free_context(int ctx, output bit ok);
    int my_epoch = reader_epoch;
    rd_free_ctx   = 10'(ctx);
    rd_free_valid = 1;
    do begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 0;
        return;
      end
    end while (!rd_free_ready);
    @(negedge clk);
    rd_free_valid = 0;
    ok = 1;
  endtask

  // An again walk between a seal and its free, as the release unit makes for a held
  // symbol. In the capture buffer its release cycle is far ahead, which breaks the seal
  // order if it is counted. In the downlink buffer an again walk that finds the context
  // open seals it with a credit, so its release cycle keeps the seal order there.
  int again_pct = 0;
  localparam int AGAIN_AHEAD = (END_CREDIT == 0) ? 0 : 1 << 26;

  task automatic read_context(int ctx, int tag, int lag, output bit ok);
    seal_and_read(ctx, tag, lag, ok);
    if (ok && again_pct != 0 && chance(again_pct))
      walk_context(ctx, tag, 1, release_clock + AGAIN_AHEAD, lag, ok);
    if (ok) free_context(ctx, ok);
  endtask

  // TRAFFIC
  task automatic writer_loop(int messages, int nmax, int min_bytes, int max_bytes, int commit_pct,
                             int busy_pct, int gap_pct, int sof_lag, int pause);
    bit ok;
    for (int m = 0; m < messages && epoch == writer_epoch; m++) begin
      send_message(range(1, nmax), min_bytes, max_bytes, now - range(0, sof_lag), commit_pct,
                   busy_pct, gap_pct, ok);
      if ($test$plusargs("trace")) $display("%0d writer message %0d ok %0d", now, m, ok);
      if (!ok) return;
      repeat (range(0, pause)) @(negedge clk);
    end
  endtask

  // With END_CREDIT a credit can fall due before its context is read, so the reader goes
  // on until the writer is done, which may be waiting for the blocks it frees.
  bit writer_busy = 0;

  task automatic reader_loop(int seals, int wrong_pct, int lag, int pause);
    bit ok;
    for (int s = 0; epoch == reader_epoch; s++) begin
      int ctx;
      int tag;
      bit wrong;
      if (s >= seals && (END_CREDIT == 0 || !writer_busy)) break;
      ctx   = ctx_pool[range(0, ctx_pool.size()-1)];
      tag   = (m_state[ctx] == ST_OPEN) ? m_tag[ctx] : ctx_symbol[ctx];
      wrong = chance(wrong_pct);
      if (wrong) tag = tag + 16;
      read_context(ctx, tag & 32'hffff, lag, ok);
      if ($test$plusargs("trace")) $display("%0d reader seal %0d ok %0d", now, s, ok);
      if (!ok) return;
      // The context moves on to its next symbol once read.
      if (!wrong && chance(70)) ctx_symbol[ctx] = tag + 16;
      repeat (range(0, pause)) @(negedge clk);
    end
  endtask

  task automatic drain_all();
    bit ok;
    foreach (ctx_pool[i]) begin
      int ctx = ctx_pool[i];
      int tag = (m_state[ctx] == ST_OPEN) ? m_tag[ctx] : ctx_symbol[ctx];
      read_context(ctx, tag & 32'hffff, 0, ok);
      ctx_symbol[ctx] = tag + 16;
    end
  endtask

  function automatic void pool(int n, int stride);
    ctx_pool.delete();
    for (int i = 0; i < n; i++) ctx_pool.push_back((i * stride + 3) % NUM_CTX);
  endfunction

  task automatic wait_open();
    do @(negedge clk); while (dut.init_q);
    sync_epochs();
  endtask

  // SCENARIOS
  // Random traffic on a small pool of contexts, so contexts are busy, sealed and full.
  task automatic run_random(int messages, int seals);
    due_jitter_pct = 20;
    fork
      begin
        writer_busy = 1;
        writer_loop(messages, 6, 1, 700, 85, 10, 20, 3000, 20);
        writer_busy = 0;
      end
      reader_loop(seals, 10, 0, 120);
    join
    due_jitter_pct = 0;
  endtask

  // Credits due before the blocks come back: a context fills the buffer and is sealed with
  // its credit already due, so the next fragment is admitted and its data must wait.
  task automatic run_block_wait();
    bit ok;
    int fill_bytes = (BLOCKS * 2 > 16320) ? 16320 : BLOCKS * 2;
    int code;
    int waits_before = block_waits;
    frag_c f;
    int saved = credit_lead;
    // Start empty, so nothing reserved earlier hides the wait.
    apply_reset(2);
    wait_open();
    pool(2, 11);
    base_sof = now;
    while (m_res_blocks + fill_bytes / 64 <= BLOCKS && m_count[ctx_pool[0]] < 64) begin
      send_message(1, fill_bytes, fill_bytes, base_sof, 100, 0, 0, ok);
    end
    credit_lead = CREDIT_CYC + 20000;
    fork
      read_context(ctx_pool[0], m_tag[ctx_pool[0]], 30, ok);
      begin
        // End credits were due 1,500 cycles after each end.
        repeat ((END_CREDIT != 0) ? 2000 : 20) @(negedge clk);
        f = make_frag(ctx_pool[1] + 1, ctx_pool[1] + 1, 1024);
        send_open(f, now, ok);
        wait_code(code, ok);
        if (code == RSP_OK) send_data(f, 0, ok);
        send_end(1, ok);
      end
    join
    credit_lead = saved;
    ctx_symbol[ctx_pool[0]] += 16;
    ctx_pool.push_back(ctx_pool[1] + 1);
    drain_all();
    if (block_waits == waits_before) begin
      $error("the writer never waited for a block");
      errors++;
    end
  endtask

  // Requests on a context in the wrong state change nothing: a free before the seal, a seal
  // with another tag, a second seal, and opens while sealed.
  task automatic run_odd_requests();
    bit ok;
    int ctx;
    int tag;
    pool(1, 501);
    ctx = ctx_pool[0];
    tag = ctx_symbol[ctx];
    send_message(3, 1, 300, now, 100, 0, 0, ok);
    free_context(ctx, ok);
    seal_and_read(ctx, tag + 16, 0, ok);
    send_message(2, 1, 300, now, 100, 0, 0, ok);
    seal_and_read(ctx, tag, 0, ok);
    seal_and_read(ctx, tag, 0, ok);
    send_message(1, 1, 300, now, 100, 0, 0, ok);
    send_message(1, 1, 300, now, 100, 100, 0, ok);
    free_context(ctx, ok);
    seal_and_read(ctx, tag, 0, ok);
    free_context(ctx, ok);
    ctx_symbol[ctx] = tag + 16;
    send_message(2, 1, 300, now, 100, 0, 0, ok);
    drain_all();
  endtask

  // Sixty-four fragments and more into one context.
  task automatic run_desc_limit();
    bit ok;
    pool(1, 1);
    for (int m = 0; m < 5; m++) begin
      send_message(16, 1, 40, now, 100, 0, 0, ok);
    end
    drain_all();
  endtask

  // Every descriptor reserved: 2,048 one-block fragments over 33 contexts, then one more.
  task automatic run_desc_pool();
    bit ok;
    pool(40, 7);
    base_sof = now;
    for (int c = 0; c < 33; c++) begin
      for (int m = 0; m < 2; m++) begin
        frag_c frags[$];
        int code;
        for (int i = 0; i < 32; i++) begin
          frags.push_back(make_frag(ctx_pool[c], ctx_symbol[ctx_pool[c]], range(1, 64)));
          send_open(frags[i], base_sof, ok);
        end
        foreach (frags[i]) begin
          wait_code(code, ok);
          if (code == RSP_OK) send_data(frags[i], 0, ok);
        end
        send_end(1, ok);
      end
    end
    drain_all();
  endtask

  // Opens are never held back: 512 one-block fragments over eight contexts wait for one
  // end, and an open of a ninth context is refused until that end is taken.
  task automatic run_pending_limit();
    bit ok;
    frag_c frags[$];
    frag_c extra;
    int code;
    apply_reset(2);
    wait_open();
    pool(9, 1);
    for (int i = 0; i < RING; i++) begin
      frags.push_back(make_frag(ctx_pool[i%8], ctx_symbol[ctx_pool[i%8]], range(1, 64)));
      send_open(frags[i], now, ok);
    end
    foreach (frags[i]) begin
      wait_code(code, ok);
      if (code != RSP_OK) begin
        $error("open %0d of %0d before the end: code %0d", i, RING, code);
        errors++;
      end
      if (code == RSP_OK) send_data(frags[i], 0, ok);
    end

    extra = make_frag(ctx_pool[8], ctx_symbol[ctx_pool[8]], 64);
    send_open(extra, now, ok);
    wait_code(code, ok);
    if (code != RSP_DESC_LIMIT) begin
      $error("open with %0d fragments waiting: code %0d, expected %0d", RING, code, RSP_DESC_LIMIT);
      errors++;
    end
    send_end(1, ok);

    extra = make_frag(ctx_pool[8], ctx_symbol[ctx_pool[8]], 64);
    send_open(extra, now, ok);
    wait_code(code, ok);
    // With 512 blocks the waiting fragments hold every block, so the open may find them
    // exhausted, but never the limit of fragments waiting for an end.
    if (code == RSP_DESC_LIMIT) begin
      $error("open after the end: code %0d", code);
      errors++;
    end
    if (code == RSP_OK) send_data(extra, 0, ok);
    send_end(0, ok);
    drain_all();
  endtask

  // A message of 300 one-block fragments over eight contexts is committed, and the next
  // message's opens follow at once, to the same contexts. They are answered within the
  // open latency while the first message's fragments are still being linked.
  localparam int OPEN_LATENCY = 5;  // cycles from the take of an open to its answer
  // The first open after an end of the capture buffer also waits for the end's credit to
  // reach an empty credit queue, and opens sent back to back behind it keep that delay.
  localparam int END_WAIT = (END_CREDIT != 0) ? 3 : 0;

  task automatic run_line_rate();
    bit ok;
    int code;
    frag_c first[$];
    frag_c second[$];
    apply_reset(2);
    wait_open();
    pool(8, 1);
    for (int i = 0; i < 300; i++) begin
      first.push_back(make_frag(ctx_pool[i%8], ctx_symbol[ctx_pool[i%8]], range(1, 64)));
    end
    for (int i = 0; i < 40; i++) begin
      second.push_back(make_frag(ctx_pool[(i*3)%8], ctx_symbol[ctx_pool[(i*3)%8]], range(1, 64)));
    end
    foreach (first[i]) begin
      send_open(first[i], now, ok);
    end
    foreach (first[i]) begin
      wait_code(code, ok);
      if (code == RSP_OK) send_data(first[i], 0, ok);
    end
    send_end(1, ok);
    if (ok) commits++;
    linking_answers    = 0;
    linking_wait_max   = 0;
    linking_first_wait = 0;
    foreach (second[i]) begin
      send_open(second[i], now, ok);
    end
    foreach (second[i]) begin
      wait_code(code, ok);
      if (code == RSP_OK) send_data(second[i], 0, ok);
    end
    send_end(1, ok);
    if (ok) commits++;
    if (linking_answers == 0) begin
      $error("no open was answered while the 300 fragments were linked");
      errors++;
    end
    if (linking_wait_max > OPEN_LATENCY + END_WAIT || linking_first_wait > OPEN_LATENCY + END_WAIT) begin
      $error("opens answered after %0d cycles (the first after %0d) while fragments were linked",
             linking_wait_max, linking_first_wait);
      errors++;
    end
    $display("%0d opens answered during the links, the first within %0d cycles, the rest within %0d",
             linking_answers, linking_first_wait, linking_wait_max);
    pool(8, 37);
    drain_all();
  endtask

  // ENDS AND THE LINK WORK BEHIND THEM
  // Opens, data and end of a list of fragments, the opens back to back from the first cycle.
  task automatic send_group(frag_c frags[$], int sof, bit commit, output bit ok);
    int code;
    foreach (frags[i]) begin
      send_open(frags[i], sof, ok);
      if (!ok) return;
    end
    foreach (frags[i]) begin
      wait_code(code, ok);
      if (!ok) return;
      if (code == RSP_OK) send_data(frags[i], 0, ok);
      if (!ok) return;
    end
    send_end(commit, ok);
    if (ok && commit) commits++;
    else if (ok) aborts++;
  endtask

  function automatic int count_codes(int code);
    return code_seen[code];
  endfunction

  // Links, settled fragments and pass operations of one watched context.
  int watch_ctx = -1;
  int watch_links;
  int watch_settled;
  int watch_expect;
  int watch_passes;
  int settled_ends;
  int held_ends;

  always @(posedge clk) begin
    if (rst_n && dut.end_settle) settled_ends++;
    if (rst_n && dut.end_slow) held_ends++;
    if (rst_n && watch_ctx >= 0 && int'(dut.c1_ctx_q) == watch_ctx) begin
      if (dut.e_link) watch_links++;
      if (dut.end_settle) watch_settled += int'(dut.grp_count);
      if (dut.c1_flush) begin
        watch_passes++;
        if (watch_links + watch_settled != watch_expect) begin
          $error("context %0d passed with %0d of its %0d fragments linked or settled", watch_ctx,
                 watch_links + watch_settled, watch_expect);
          errors++;
        end
      end
    end
  end

  // An end of 60 one-block fragments on one context, and a second message for the same
  // symbol opened at once. Its opens count the 60 still being linked, so the context's
  // limit of 64 refuses all but four of them.
  task automatic run_end_then_open();
    bit ok;
    int ctx = 77;
    int limit_before;
    int answers;
    frag_c first[$];
    frag_c second[$];
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    ctx_pool.push_back(ctx);
    for (int i = 0; i < 60; i++) first.push_back(make_frag(ctx, ctx_symbol[ctx], range(1, 64)));
    for (int i = 0; i < 8; i++) second.push_back(make_frag(ctx, ctx_symbol[ctx], range(1, 64)));
    send_group(first, now, 1, ok);
    limit_before = count_codes(RSP_DESC_LIMIT);
    answers = linking_answers;
    send_group(second, now, 1, ok);
    if (count_codes(RSP_DESC_LIMIT) - limit_before != 4 || linking_answers == answers) begin
      $error("%0d opens refused for the context limit, expected 4, %0d answered during the links",
             count_codes(RSP_DESC_LIMIT) - limit_before, linking_answers - answers);
      errors++;
    end
    drain_all();
  endtask

  // A disable a few cycles after an end of 60 one-block fragments on one context of the
  // stream. The pass of that context comes only after every fragment was linked, or the
  // end settled them as orphans, and the flush credit gives back exactly what the model
  // reserved.
  task automatic run_disable_after_end(int delay);
    bit ok;
    int s = 30;
    int ctx = s * 16 + 5;
    int due;
    frag_c frags[$];
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    ctx_pool.push_back(ctx);
    for (int i = 0; i < 60; i++) frags.push_back(make_frag(ctx, ctx_symbol[ctx], range(1, 64)));
    watch_ctx     = ctx;
    watch_links   = 0;
    watch_settled = 0;
    watch_expect  = 60;
    watch_passes  = 0;
    send_group(frags, now, 1, ok);
    repeat (delay) @(negedge clk);
    flush_stream_en[s] = 1'b0;
    do @(negedge clk); while (buf_flush_busy || flush_passes == 0);
    if (watch_passes != 1) begin
      $error("disable %0d cycles after the end: %0d passes of the context", delay, watch_passes);
      errors++;
    end
    if (m_state[ctx] != ST_FREE || fq_due.size() != 1) begin
      $error("disable %0d cycles after the end: context state %0d, %0d flush credits", delay,
             m_state[ctx], fq_due.size());
      errors++;
    end
    $display("disable %0d cycles after the end: %0d fragments linked and %0d settled", delay,
             watch_links, watch_settled);
    watch_ctx = -1;
    due = fq_due.size() ? fq_due[0] : 0;
    flush_stream_en[s] = 1'b1;
    repeat (4) @(negedge clk);
    // the flush credit is taken by an open at its due cycle
    ctx_pool.delete();
    ctx_pool.push_back(ctx + 16);
    send_message(1, 64, 64, due, 100, 0, 0, ok);
    expect_used(1, "after the flush credit");
    flush_passes = 0;
    flush_ops    = 0;
    drain_all();
  endtask

  // The buffer is filled exactly: after a fill, 300 one-block fragments over eight
  // contexts are committed and still being linked when a message of 40 short fragments on
  // one context takes every block left and aborts. Its reservation comes back at its end,
  // so the next message is admitted in full while the links still run, is answered within
  // the open latency, and finds every block it needs at once. No credit falls due during
  // the case.
  task automatic run_abort_exhaust();
    bit ok;
    int left;
    int waits;
    int answers;
    int saved = credit_lead;
    int sof;
    frag_c fill[$];
    frag_c first[$];
    frag_c last[$];
    frag_c next[$];
    apply_reset(2);
    wait_open();
    credit_lead = -100000;
    sof = now;
    pool(8, 1);
    for (int b = BLOCKS - 340, c = 0; b > 0; c++) begin
      int k = (b < 255) ? b : 255;
      fill.push_back(make_frag(120 + c / 60, ctx_symbol[120+c/60], 64 * k - range(0, 63)));
      b -= k;
    end
    send_group(fill, sof, 1, ok);
    for (int i = 0; i < 300; i++) begin
      first.push_back(make_frag(ctx_pool[i%8], ctx_symbol[ctx_pool[i%8]], range(1, 8)));
    end
    send_group(first, sof, 1, ok);

    left = BLOCKS - m_res_blocks;
    for (int i = 0; i < left; i++) begin
      last.push_back(make_frag(100, ctx_symbol[100], range(1, 8)));
      next.push_back(make_frag(200, ctx_symbol[200], range(1, 8)));
    end
    send_group(last, sof, 0, ok);
    if (dut.u_pend.marks_idle) begin
      $error("the abort came after the links were done");
      errors++;
    end
    if (left != 40 || m_res_blocks != BLOCKS - left) begin
      $error("model holds %0d blocks after the abort, expected %0d", m_res_blocks, BLOCKS - left);
      errors++;
    end

    waits   = block_waits;
    answers = linking_answers;
    linking_wait_max = 0;
    send_group(next, sof, 1, ok);
    credit_lead = saved;
    if (block_waits != waits) begin
      $error("the message after the abort waited %0d cycles for a block", block_waits - waits);
      errors++;
    end
    if (linking_answers == answers || linking_wait_max > OPEN_LATENCY + END_WAIT) begin
      $error("%0d opens answered during the links after the abort, within %0d cycles",
             linking_answers - answers, linking_wait_max);
      errors++;
    end
    if (m_res_blocks != BLOCKS) begin
      $error("model holds %0d blocks after the message, expected all %0d", m_res_blocks, BLOCKS);
      errors++;
    end
    ctx_pool.push_back(100);
    ctx_pool.push_back(200);
    for (int c = 0; c <= (BLOCKS - 340) / (255 * 60); c++) ctx_pool.push_back(120 + c);
    drain_all();
  endtask

  // A message holds 300 fragments of one context, each of a later symbol, and the context
  // is sealed, read and freed after each. The last fragment finds the context open again
  // at the end and is linked, every other one is an orphan. An 8-bit count of seals would
  // have come back to the value of the 45th fragment.
  task automatic run_many_seals();
    bit ok;
    int ctx = 333;
    int code;
    frag_c f;
    frag_c held[$];
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    ctx_pool.push_back(ctx);
    for (int n = 0; n < 300; n++) begin
      f = make_frag(ctx, ctx_symbol[ctx], range(1, 64));
      send_open(f, now, ok);
      wait_code(code, ok);
      if (code == RSP_OK) begin
        send_data(f, 0, ok);
        held.push_back(f);
      end
      read_context(ctx, ctx_symbol[ctx], 0, ok);
      ctx_symbol[ctx] += 16;
    end
    f = make_frag(ctx, ctx_symbol[ctx], range(1, 64));
    send_open(f, now, ok);
    wait_code(code, ok);
    if (code == RSP_OK) send_data(f, 0, ok);
    send_end(1, ok);
    commits++;
    if (held.size() != 300 || code != RSP_OK || m_list[ctx].size() != 1) begin
      $error("%0d fragments held before the last, last code %0d, %0d to be read", held.size(),
             code, m_list[ctx].size());
      errors++;
    end
    drain_all();
  endtask

  // Credits by time: fill the reservation, seal, and try again just before and at the due cycle.
  task automatic run_credit_edge();
    bit ok;
    int code;
    int due;
    frag_c f;
    pool(2, 5);
    base_sof = now;
    for (int m = 0; m < 200 && m_res_blocks + 8 <= BLOCKS; m++) begin
      send_message(1, 449, 512, base_sof, 100, 0, 0, ok);
    end
    // another symbol cannot get in
    send_message(1, 449, 512, base_sof, 100, 0, 0, ok);
    read_context(ctx_pool[0], ctx_symbol[ctx_pool[0]], 0, ok);
    due = release_clock + CREDIT_CYC;
    ctx_symbol[ctx_pool[0]] += 16;
    pool(1, 5);
    send_message(1, 449, 512, due - 1, 100, 0, 0, ok);
    send_message(1, 449, 512, due, 100, 0, 0, ok);
    send_message(1, 449, 512, due + 1, 100, 0, 0, ok);
    pool(2, 5);
    drain_all();
  endtask

  // Every open is judged as of the start, so no credit of the fill comes back during it.
  task automatic fill_context(int ctx, int bytes);
    bit ok;
    int code;
    int sof = int'(time_now_lo);
    frag_c f;
    while (m_res_blocks + (bytes + 63) / 64 <= BLOCKS && m_count[ctx] < 64) begin
      f = make_frag(ctx, ctx_symbol[ctx], bytes);
      send_open(f, sof, ok);
      wait_code(code, ok);
      if (code == RSP_OK) send_data(f, 0, ok);
      send_end(1, ok);
    end
  endtask

  // Overdue credits leave one every few cycles, and ends queue one credit each, so the
  // buffer gets time to return them all before local time moves on again.
  task automatic step_time(int unsigned cycles);
    @(negedge clk);
    time_skip += cycles;
    repeat ((END_CREDIT != 0) ? 400 : 8) @(negedge clk);
  endtask

  task automatic expect_used(int used, string when);
    if (int'(buf_used_blocks) != used || m_res_blocks != used) begin
      $error("%s: blocks in use %0d, model %0d, expected %0d", when, buf_used_blocks, m_res_blocks,
             used);
      errors++;
    end
  endtask

  // Credits with no traffic: a full buffer is read out and local time runs on past 2^31
  // cycles with no open, then a full-size open must still be admitted. Then the margin
  // edge: the status holds the blocks until the credit is 65,536 cycles overdue.
  task automatic run_idle_credit();
    bit ok;
    int code;
    int due;
    int held;
    int fill_bytes = (BLOCKS * 2 > 16320) ? 16320 : BLOCKS * 2;
    frag_c f;
    apply_reset(2);
    wait_open();
    pool(2, 13);

    // credits queued, nothing arrives for more than 2^31 cycles
    fill_context(ctx_pool[0], fill_bytes);
    read_context(ctx_pool[0], ctx_symbol[ctx_pool[0]], 0, ok);
    ctx_symbol[ctx_pool[0]] += 16;
    held = m_res_blocks;
    if (held == 0 || held + (fill_bytes + 63) / 64 <= BLOCKS) begin
      $error("buffer not filled before the idle period: %0d blocks held", held);
      errors++;
    end
    step_time(32'h4000_0000);
    expect_used(0, "idle after 2^30 cycles");
    step_time(32'h4000_0000);
    step_time(32'h4010_0000);
    f = make_frag(ctx_pool[1], ctx_symbol[ctx_pool[1]], fill_bytes);
    send_open(f, int'(time_now_lo), ok);
    wait_code(code, ok);
    if (code != RSP_OK) begin
      $error("open after 2^31 idle cycles: code %0d, expected %0d", code, RSP_OK);
      errors++;
    end
    if (code == RSP_OK) send_data(f, 0, ok);
    send_end(0, ok);
    step_time(32'h3FF0_0000);
    expect_used(0, "idle after a full turn of the low time word");
    drain_all();

    // margin edge
    f = make_frag(ctx_pool[0], ctx_symbol[ctx_pool[0]], fill_bytes);
    send_open(f, int'(time_now_lo), ok);
    wait_code(code, ok);
    if (code == RSP_OK) send_data(f, 0, ok);
    send_end(1, ok);
    read_context(ctx_pool[0], ctx_symbol[ctx_pool[0]], 0, ok);
    ctx_symbol[ctx_pool[0]] += 16;
    due  = release_clock + CREDIT_CYC;
    held = m_res_blocks;
    expect_used(held, "credit queued");
    @(negedge clk);
    time_skip += 32'(due + CREDIT_MARGIN - 40) - time_now_lo;
    repeat (30) @(negedge clk);
    expect_used(held, "credit 65,526 cycles overdue");
    repeat (30) @(negedge clk);
    expect_used(0, "credit 65,556 cycles overdue");
    if (held == 0) begin
      $error("no blocks held at the margin edge");
      errors++;
    end

    // back to local time equal to the cycle count
    apply_reset(2);
    time_skip = 0;
    wait_open();
    release_clock = now;
    drain_all();
  endtask

  // STALE CONTEXTS
  task automatic wait_time(int cycle);
    while (signed'(32'(time_now_lo - 32'(cycle))) < 0) @(negedge clk);
  endtask

  // One fragment with the given arrival and release cycle; its data follows if admitted.
  task automatic send_stale_frag(int ctx, int tag, int bytes, int sof, int release_cyc,
                                 output int code);
    bit ok;
    frag_c f = make_frag(ctx, tag, bytes);
    open_release_ahead = 32'(release_cyc - sof);
    send_open(f, sof, ok);
    wait_code(code, ok);
    if (code == RSP_OK) send_data(f, 0, ok);
    open_release_ahead = 32'h2000_0000;
  endtask

  task automatic expect_code(int code, int expected, string when);
    if (code != expected) begin
      $error("%s: code %0d, expected %0d", when, code, expected);
      errors++;
    end
  endtask

  // Reset, then a pool of the given contexts for the final reads.
  task automatic stale_start(int first, int second, int third);
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    ctx_pool.push_back(first);
    ctx_pool.push_back(second);
    ctx_pool.push_back(third);
  endtask

  // Opens a cycle before and at the due cycle of a dropped symbol's credit, on a spare
  // context. The second must find the blocks in use lower by the symbol's blocks.
  task automatic expect_drop_credit(int spare, int due, int blocks, string what);
    bit ok;
    int code;
    int used_before;
    wait_time(due);
    send_stale_frag(spare, 3, 64, due - 1, due + 30000, code);
    used_before = int'(buf_used_blocks);
    send_stale_frag(spare, 3, 64, due, due + 30000, code);
    if (int'(buf_used_blocks) != used_before + 1 - blocks) begin
      $error("credit of the %s symbol: %0d blocks in use, expected %0d", what, buf_used_blocks,
             used_before + 1 - blocks);
      errors++;
    end
    send_end(1, ok);
  endtask

  // An open for another symbol drops the context once it arrives at or after the held
  // symbol's release cycle, and an open at or after its own symbol's seal is refused.
  task automatic run_stale_open();
    bit ok;
    int code;
    int ctx = 5 * 16 + 2;
    int other = 5 * 16 + 3;
    int spare = 6 * 16 + 3;
    int start;
    int release_cyc;
    stale_start(ctx, other, spare);
    start = int'(time_now_lo);
    release_cyc = start + 1000;

    // symbol 2 held, 5 blocks
    send_stale_frag(ctx, 2, 300, start, release_cyc, code);
    expect_code(code, RSP_OK, "open before the seal");
    send_end(1, ok);

    // seal edge of the open's own symbol
    send_stale_frag(other, 3, 64, start, start + 512, code);
    expect_code(code, RSP_SEALED, "open at its seal cycle");
    send_stale_frag(other, 3, 64, start, start + 513, code);
    expect_code(code, RSP_OK, "open a cycle before its seal cycle");
    send_end(1, ok);
    read_context(other, 3, 0, ok);

    // another symbol, arriving a cycle before and then at the held symbol's release
    wait_time(release_cyc);
    send_stale_frag(ctx, 18, 64, release_cyc - 1, release_cyc + 20000, code);
    expect_code(code, RSP_BUSY, "open for another symbol before the release");
    send_stale_frag(ctx, 18, 128, release_cyc, release_cyc + 20000, code);
    expect_code(code, RSP_OK, "open for another symbol at the release");
    send_end(1, ok);

    // the dropped symbol's credit, due 8,192 cycles after its release
    expect_drop_credit(spare, release_cyc + CREDIT_CYC, 5, "dropped");

    // the context holds the new symbol alone
    read_context(ctx, 2, 0, ok);
    read_context(ctx, 18, 0, ok);
    read_context(spare, 3, 0, ok);
  endtask

  // The sweep drops a context of an enabled stream between 2,048 and 6,144 cycles after
  // the held symbol's release. A fragment of it still waiting for its end is an orphan.
  task automatic run_stale_sweep();
    bit ok;
    int code;
    int ctx = 9 * 16 + 4;
    int spare = 10 * 16 + 3;
    int start;
    int release_cyc;
    stale_start(ctx, spare, spare);
    start = int'(time_now_lo);
    release_cyc = start + 600;

    // symbol 4: one fragment ended, one waiting for its end, 4 + 2 blocks
    send_stale_frag(ctx, 4, 200, start, release_cyc, code);
    expect_code(code, RSP_OK, "first fragment");
    send_end(1, ok);
    send_stale_frag(ctx, 4, 100, start, release_cyc, code);
    expect_code(code, RSP_OK, "fragment left waiting");

    // not yet stale
    wait_time(release_cyc + 2000);
    send_stale_frag(ctx, 20, 64, release_cyc - 100, release_cyc + 30000, code);
    expect_code(code, RSP_BUSY, "open 2,000 cycles after the release");

    // dropped by the bound
    wait_time(release_cyc + 6144);
    model_drop(ctx);
    send_end(1, ok);
    send_stale_frag(ctx, 20, 64, release_cyc - 100, release_cyc + 30000, code);
    expect_code(code, RSP_OK, "open 6,144 cycles after the release");
    send_end(1, ok);

    // credit of the dropped symbol, both fragments
    expect_drop_credit(spare, release_cyc + CREDIT_CYC, 6, "swept");

    // a seal of the dropped symbol finds nothing
    read_context(ctx, 4, 0, ok);
    read_context(ctx, 20, 0, ok);
    read_context(spare, 3, 0, ok);
  endtask

  // Reset in mid-traffic, then an open presented in the first cycle after reset.
  task automatic run_reset_under_traffic(int when);
    fork
      begin
        fork
          writer_loop(1000, 6, 1, 700, 85, 10, 10, 1000, 20);
          reader_loop(1000, 10, 0, 60);
        join
      end
      begin
        repeat (when) @(negedge clk);
        apply_reset(range(1, 5));
      end
    join_any
    if ($test$plusargs("trace")) $display("%0d reset done, waiting for traffic to stop", now);
    wait fork;
    if ($test$plusargs("trace")) $display("%0d traffic stopped", now);
    idle_ports();
    sync_epochs();
    for (int c = 0; c < NUM_CTX; c++) ctx_symbol[c] = c;
    release_clock = now;
  endtask

  task automatic first_cycle_open();
    bit ok;
    frag_c f = make_frag(ctx_pool[0], ctx_symbol[ctx_pool[0]], 100);
    int code;
    // rst_n rose at the last negedge; the open is up from the first cycle.
    send_open(f, now, ok);
    wait_code(code, ok);
    if (code == RSP_OK) send_data(f, 0, ok);
    send_end(1, ok);
  endtask

  // Flush of a disabled stream under traffic. One context of the stream is sealed before
  // the disable and one after it while the release side still holds the stream, a message
  // is still arriving and ends bad, and opens after the disable are refused. The flush credit comes back
  // exactly at its due cycle, and busy falls only once the sealed contexts are freed.
  task automatic expect_busy(bit busy, string when);
    if (buf_flush_busy !== busy) begin
      $error("%s: flush busy %b, expected %b", when, buf_flush_busy, busy);
      errors++;
    end
  endtask

  task automatic run_flush();
    bit ok;
    int code;
    int s = 21;
    int other = 22;
    int due;
    frag_c late[$];
    int late_code[$];
    frag_c f;
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    for (int k = 0; k < 6; k++) ctx_pool.push_back(s * 16 + k);
    ctx_pool.push_back(other * 16);

    // stored data in six contexts of the stream and one of another
    for (int k = 0; k < 6; k++) begin
      f = make_frag(s * 16 + k, ctx_symbol[s*16+k], range(64, 900));
      send_open(f, now, ok);
      wait_code(code, ok);
      if (code == RSP_OK) send_data(f, 0, ok);
      send_end(1, ok);
    end
    for (int m = 0; m < 12; m++) send_message(range(1, 4), 64, 1200, now, 90, 0, 10, ok);
    seal_and_read(s * 16 + 0, ctx_symbol[s*16+0], 0, ok);

    // a message of the stream still arriving at the disable
    for (int i = 0; i < 3; i++) begin
      late.push_back(make_frag(s * 16 + 4 + i % 2, ctx_symbol[s*16+4+i%2], range(100, 900)));
      send_open(late[i], now, ok);
    end
    foreach (late[i]) begin
      wait_code(code, ok);
      late_code.push_back(code);
    end
    if (late_code[0] == RSP_OK) send_data(late[0], 0, ok);

    @(negedge clk);
    flush_rel_busy[s]  = 1'b1;
    flush_stream_en[s] = 1'b0;
    repeat (4) @(negedge clk);
    expect_busy(1, "after the disable");

    // the release side seals the symbol it keeps after the disable
    seal_and_read(s * 16 + 1, ctx_symbol[s*16+1], 0, ok);

    // the message still arriving ends bad, and its fragments wait for the flush credit
    for (int i = 1; i < 3; i++) begin
      if (late_code[i] == RSP_OK) send_data(late[i], 0, ok);
    end
    send_end(0, ok);

    // opens of the stream are refused, another stream goes on
    for (int m = 0; m < 3; m++) begin
      f = make_frag(s * 16 + 2 + m, ctx_symbol[s*16+2+m], 200);
      send_open(f, now, ok);
      wait_code(code, ok);
      if (code == RSP_OK) send_data(f, 0, ok);
      send_end(1, ok);
      if (code == RSP_SEALED) flush_refused++;
    end
    repeat (40) @(negedge clk);
    if (flush_ops != 0) begin
      $error("the stream was passed over while the release side held it");
      errors++;
    end
    flush_rel_busy[s] = 1'b0;
    repeat (200) @(negedge clk);
    if (flush_passes != 1) begin
      $error("%0d passes after the release side let the stream go, expected 1", flush_passes);
      errors++;
    end
    expect_busy(1, "with two contexts sealed and not freed");
    free_context(s * 16 + 0, ok);
    repeat (20) @(negedge clk);
    expect_busy(1, "with one context sealed and not freed");
    free_context(s * 16 + 1, ok);
    repeat (20) @(negedge clk);
    expect_busy(0, "after the last free");
    for (int k = 0; k < 16; k++) begin
      if (m_state[s*16+k] != ST_FREE) begin
        $error("context %0d of the flushed stream not free", s * 16 + k);
        errors++;
      end
    end
    flush_freed++;

    // the credit is taken by an open that arrived at its due cycle, not one before
    due = fq_due.size() ? fq_due[0] : 0;
    if (fq_due.size() != 1) begin
      $error("%0d flush credits queued, expected 1", fq_due.size());
      errors++;
    end
    ctx_pool.delete();
    ctx_pool.push_back(other * 16 + 1);
    send_message(1, 64, 64, due - 1, 100, 0, 0, ok);
    send_message(1, 64, 64, due, 100, 0, 0, ok);
    if (fq_due.size() != 0) begin
      $error("flush credit not returned at its due cycle");
      errors++;
    end

    // enabled again, the stream stores as new
    flush_stream_en[s] = 1'b1;
    repeat (4) @(negedge clk);
    for (int k = 0; k < 6; k++) ctx_pool.push_back(s * 16 + k);
    ctx_pool.push_back(other * 16);
    for (int m = 0; m < 6; m++) send_message(range(1, 3), 64, 600, now, 100, 0, 0, ok);
    drain_all();
  endtask

  // Open latency, from the cycle an open is taken to its answer.
  int open_taken[$];
  int open_wait_max;
  int linking_answers;  // answers given while ended fragments were still being linked
  int linking_wait_max;
  int linking_first_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_taken.delete();
    end else begin
      if (wr_open_valid && wr_open_ready) open_taken.push_back(now);
      if (wr_rsp_valid && open_taken.size() != 0) begin
        int taken = open_taken.pop_front();
        if (now - taken > open_wait_max) open_wait_max = now - taken;
        if (!dut.u_pend.marks_idle) begin
          if (linking_answers == 0) linking_first_wait = now - taken;
          else if (now - taken > linking_wait_max) linking_wait_max = now - taken;
          linking_answers++;
        end
      end
    end
  end

  // Three numerologies of one entry are disabled while another stream sends messages
  // back to back. The passes take only cycles in which no other request is taken, so no
  // open is answered later than two cycles beyond its latency with no flush at all.
  task automatic run_flush_entry();
    bit ok;
    int code;
    int entry = 9;
    int other = 40;
    int quiet_max;
    frag_c f;
    apply_reset(2);
    wait_open();
    for (int mu = 0; mu < 3; mu++) begin
      for (int k = 0; k < 4; k++) begin
        f = make_frag((entry * 4 + mu) * 16 + k, ctx_symbol[(entry*4+mu)*16+k], range(64, 600));
        send_open(f, now, ok);
        wait_code(code, ok);
        if (code == RSP_OK) send_data(f, 0, ok);
        send_end(1, ok);
      end
    end
    ctx_pool.delete();
    for (int k = 0; k < 8; k++) ctx_pool.push_back(other * 16 + k);
    open_wait_max = 0;
    for (int m = 0; m < 30; m++) send_message(range(1, 4), 32, 128, now, 100, 0, 0, ok);
    quiet_max = open_wait_max;

    open_wait_max = 0;
    fork
      begin
        @(negedge clk);
        for (int mu = 0; mu < 3; mu++) flush_stream_en[entry*4+mu] = 1'b0;
      end
      for (int m = 0; m < 60; m++) send_message(range(1, 4), 32, 128, now, 100, 0, 0, ok);
    join
    if (flush_passes != 3) begin
      $error("%0d passes while the writer ran, expected 3", flush_passes);
      errors++;
    end
    if (open_wait_max > quiet_max + 2) begin
      $error("an open was answered after %0d cycles during the passes, %0d without them",
             open_wait_max, quiet_max);
      errors++;
    end
    repeat (20) @(negedge clk);
    expect_busy(0, "after the passes of an entry");
    $display("open answered within %0d cycles without a flush, %0d with one", quiet_max,
             open_wait_max);
    for (int mu = 0; mu < 3; mu++) flush_stream_en[entry*4+mu] = 1'b1;
    drain_all();
  endtask

  // Two disables straddle a backward step of local time. The second credit is due with
  // the first, never before it, so the queue head alone decides.
  task automatic run_flush_order();
    bit ok;
    int code;
    int first_due;
    int raw_due;
    int held;
    int a = 44;
    int b = 48;
    frag_c f;
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    ctx_pool.push_back(52 * 16);
    for (int k = 0; k < 2; k++) begin
      f = make_frag((k ? b : a) * 16, ctx_symbol[(k?b : a)*16], 640);
      send_open(f, int'(time_now_lo), ok);
      wait_code(code, ok);
      if (code == RSP_OK) send_data(f, 0, ok);
      send_end(1, ok);
    end
    held = m_res_blocks;

    @(negedge clk);
    flush_stream_en[a] = 1'b0;
    repeat (2200) @(negedge clk);
    step_time(-32'd4915);
    repeat (1024) @(negedge clk);
    raw_due = int'(time_now_lo) + FLUSH_CREDIT_CYC;
    flush_stream_en[b] = 1'b0;
    repeat (400) @(negedge clk);
    expect_busy(0, "after two flushes");
    if (fq_due.size() != 2 || fq_due[1] != fq_due[0]) begin
      $error("flush credits due %p, expected two at the same cycle", fq_due);
      errors++;
    end
    first_due = fq_due.size() ? fq_due[0] : 0;
    if (signed'(32'(first_due - raw_due)) <= 0) begin
      $error("the step did not put the second write's own due time first");
      errors++;
    end
    expect_used(held, "both credits queued");

    // an open at the second write's own due time takes nothing, one at the first takes both
    send_message(1, 64, 64, raw_due, 0, 0, 0, ok);
    repeat (10) @(negedge clk);
    expect_used(held, "at the second write's own due time");
    send_message(1, 64, 64, first_due, 0, 0, 0, ok);
    repeat (10) @(negedge clk);
    expect_used(0, "at the shared due time");
    flush_stream_en[a] = 1'b1;
    flush_stream_en[b] = 1'b1;
    drain_all();
  endtask

  // VOIDED SEAL CREDITS
  task automatic send_void(int slot, int stream);
    rd_void_slot   = 11'(slot);
    rd_void_stream = 6'(stream);
    rd_void_valid  = 1;
    do @(posedge clk); while (!rd_void_ready);
    @(negedge clk);
    rd_void_valid = 0;
  endtask

  // Fragments stored, sealed, read and freed, as the release unit does with a symbol it
  // then holds. Gives the slot of the seal's credit and the fragments' blocks.
  task automatic store_and_read(int ctx, int bytes, int count, output int slot,
                                output int blocks);
    bit ok;
    frag_c f[$];
    for (int i = 0; i < count; i++) f.push_back(make_frag(ctx, ctx_symbol[ctx], bytes));
    send_group(f, now, 1, ok);
    seal_and_read(ctx, ctx_symbol[ctx], 0, ok);
    free_context(ctx, ok);
    ctx_symbol[ctx] += 16;
    if (last_credit < 32'h800) begin
      $error("context %0d: seal queued no credit", ctx);
      errors++;
    end
    slot   = last_credit & 32'h7ff;
    blocks = 0;
    foreach (f[i]) blocks += f[i].need;
  endtask

  task automatic expect_descs(int descs, string when);
    if (int'(dut.u_admit.res_descs_q) != descs || m_res_descs != descs) begin
      $error("%s: descriptors reserved %0d, model %0d, expected %0d", when,
             dut.u_admit.res_descs_q, m_res_descs, descs);
      errors++;
    end
  endtask

  task automatic expect_flush_credit(int blocks, int descs, string when);
    if (fq_due.size() != 1 || fq_blocks[0] != blocks || fq_descs[0] != descs) begin
      $error("%s: %0d flush credits, the first of %0d blocks and %0d descriptors, expected %0d and %0d",
             when, fq_due.size(), fq_due.size() ? fq_blocks[0] : 0,
             fq_due.size() ? fq_descs[0] : 0, blocks, descs);
      errors++;
    end
  endtask

  // Symbols of two streams of one entry are sealed and freed, then the entry is disabled
  // and the release side voids five of them: one whose credit came back already, one in
  // the head register, and three in the RAM, two of them of the first stream. The pass
  // finds no open context and its credit carries the voided counts but one descriptor of
  // each symbol, due at the write's due time. The voided credits later come back with
  // that descriptor only.
  task automatic run_void_credits();
    bit ok;
    int s = 40;
    int t = 41;
    int spare = 50 * 16;
    int slot[6];
    int blocks[6];
    int saved = credit_lead;
    int due;
    int far_due;
    int held;
    int held_descs;
    int taken_blocks;
    apply_reset(2);
    wait_open();
    voids_taken  = 0;
    voids_missed = 0;
    ctx_pool.delete();
    ctx_pool.push_back(spare);

    // a credit that comes back before the disable
    store_and_read(s * 16 + 8, 200, 1, slot[5], blocks[5]);
    due = release_clock + CREDIT_CYC;
    send_message(1, 64, 64, due, 100, 0, 0, ok);
    if (cq_due.size() != 0) begin
      $error("the first seal credit is still queued");
      errors++;
    end

    // credits due far ahead: slot[0] goes to the head register, the rest stay in the RAM
    credit_lead = -100000;
    for (int k = 0; k < 4; k++)
      store_and_read(s * 16 + k, range(64, 900), k + 1, slot[k], blocks[k]);
    store_and_read(t * 16, range(64, 900), 2, slot[4], blocks[4]);
    far_due = release_clock + CREDIT_CYC;
    credit_lead = saved;
    if (!dut.u_admit.credq_head_valid || dut.u_admit.u_credq.rd_ptr_q != 11'(slot[0] + 1)) begin
      $error("credit of slot %0d not in the head register", slot[0]);
      errors++;
    end
    held = m_res_blocks;
    held_descs = m_res_descs;
    expect_descs(1 + (1 + 2 + 3 + 4) + 2, "with the spare open and five seal credits queued");

    // the disable, and the notices while the release side holds both streams
    @(negedge clk);
    flush_rel_busy[s]  = 1'b1;
    flush_rel_busy[t]  = 1'b1;
    flush_stream_en[s] = 1'b0;
    flush_stream_en[t] = 1'b0;
    repeat (3) @(negedge clk);
    send_void(slot[2], s);
    send_void(slot[0], s);
    send_void(slot[5], s);
    send_void(slot[1], s);
    send_void(slot[4], t);
    repeat (8) @(negedge clk);
    expect_used(held, "after the voids");
    expect_descs(held_descs, "after the voids");
    if (voids_taken != 4 || voids_missed != 1) begin
      $error("%0d voids took their credit and %0d missed, expected 4 and 1", voids_taken,
             voids_missed);
      errors++;
    end
    repeat (20) @(negedge clk);
    if (flush_ops != 0) begin
      $error("the streams were passed over while the release side held them");
      errors++;
    end
    flush_rel_busy[s] = 1'b0;
    flush_rel_busy[t] = 1'b0;
    do @(negedge clk); while (buf_flush_busy || flush_passes < 2);
    repeat (4) @(negedge clk);
    taken_blocks = blocks[0] + blocks[1] + blocks[2] + blocks[4];
    expect_flush_credit(taken_blocks, 4, "after the passes");

    // the flush credit is taken at its due cycle, not a cycle before
    due = fq_due.size() ? fq_due[0] : 0;
    ctx_pool[0] = spare + 1;
    send_message(1, 64, 64, due - 1, 100, 0, 0, ok);
    expect_used(held + 1, "a cycle before the flush credit");
    send_message(1, 64, 64, due, 100, 0, 0, ok);
    expect_used(held + 2 - taken_blocks, "at the flush credit");
    expect_descs(held_descs + 2 - 4, "at the flush credit");

    // the voided credits come back with a descriptor each, with the one left alone
    send_message(1, 64, 64, far_due, 100, 0, 0, ok);
    expect_used(held + 3 - taken_blocks - blocks[3], "after the far credits");
    expect_descs(held_descs + 3 - 4 - 4 - 4, "after the far credits");
    flush_stream_en[s] = 1'b1;
    flush_stream_en[t] = 1'b1;
    repeat (4) @(negedge clk);
    flush_passes = 0;
    flush_ops    = 0;
    ctx_pool.push_back(spare + 1);
    drain_all();
  endtask

  // Four streams of four entries fill the void table, and a notice of a fifth waits until
  // the pass of the first frees its entry. Each write's credit carries its stream's counts.
  // The first symbol holds one descriptor, so its write's credit holds blocks only.
  task automatic run_void_full();
    bit ok;
    int st[5] = '{52, 56, 60, 44, 48};
    int spare = 2 * 16;
    int slot[5];
    int blocks[5];
    int saved = credit_lead;
    int far_due;
    int held;
    int voided = 0;
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    ctx_pool.push_back(spare);
    credit_lead = -100000;
    for (int i = 0; i < 5; i++) begin
      store_and_read(st[i] * 16, range(64, 900), i + 1, slot[i], blocks[i]);
      voided += blocks[i];
    end
    far_due = release_clock + CREDIT_CYC;
    credit_lead = saved;
    held = m_res_blocks;
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      flush_rel_busy[st[i]]  = 1'b1;
      flush_stream_en[st[i]] = 1'b0;
      repeat (4) @(negedge clk);
    end
    for (int i = 0; i < 4; i++) send_void(slot[i], st[i]);

    // the fifth notice waits for a free entry
    rd_void_slot   = 11'(slot[4]);
    rd_void_stream = 6'(st[4]);
    rd_void_valid  = 1;
    repeat (40) begin
      @(posedge clk);
      if (rd_void_ready) begin
        $error("a notice was taken with the void table full");
        errors++;
      end
      @(negedge clk);
    end
    flush_rel_busy[st[0]] = 1'b0;
    do @(posedge clk); while (!rd_void_ready);
    @(negedge clk);
    rd_void_valid = 0;
    repeat (8) @(negedge clk);
    if (flush_ops < 1) begin
      $error("the fifth notice was taken with no pass under way");
      errors++;
    end
    for (int i = 1; i < 5; i++) flush_rel_busy[st[i]] = 1'b0;
    do @(negedge clk); while (buf_flush_busy || flush_passes < 5);
    repeat (4) @(negedge clk);
    if (fq_due.size() != 5) begin
      $error("%0d flush credits after five writes, expected 5", fq_due.size());
      errors++;
    end
    for (int i = 0; i < 5 && i < fq_due.size(); i++) begin
      if (fq_blocks[i] != blocks[i] || fq_descs[i] != i) begin
        $error("flush credit %0d: %0d blocks and %0d descriptors, expected %0d and %0d", i,
               fq_blocks[i], fq_descs[i], blocks[i], i);
        errors++;
      end
    end
    send_message(1, 64, 64, fq_due.size() ? fq_due[fq_due.size()-1] : 0, 100, 0, 0, ok);
    expect_used(held + 1 - voided, "after the five flush credits");
    send_message(1, 64, 64, far_due, 100, 0, 0, ok);
    expect_used(held + 2 - voided, "after the voided seal credits");
    for (int i = 0; i < 5; i++) flush_stream_en[st[i]] = 1'b1;
    repeat (4) @(negedge clk);
    flush_passes = 0;
    flush_ops    = 0;
    drain_all();
  endtask

  // Cycles in which a push holds a void's RAM write back
  int void_push_meets = 0;

  if (END_CREDIT == 0) begin : g_void_watch
    always @(posedge clk) begin
      if (rst_n && dut.u_admit.u_credq.g_void.state_q == 3'd3 && dut.u_admit.credit_push_q)
        void_push_meets++;
    end
  end

  // Voids of credits in the RAM while seals of another stream push credits, at eight offsets,
  // so that a push takes the RAM write port from a void at least once.
  task automatic run_void_push();
    bit ok;
    int s = 45;
    int other = 50 * 16;
    int slot[8];
    int blocks[8];
    int saved = credit_lead;
    int far_due;
    int held;
    int voided = 0;
    int voided_descs = 0;
    int meets = void_push_meets;
    frag_c f[$];
    apply_reset(2);
    wait_open();
    ctx_pool.delete();
    credit_lead = -100000;
    for (int k = 0; k < 8; k++) begin
      store_and_read(s * 16 + k, range(64, 900), 1 + k % 3, slot[k], blocks[k]);
      voided += blocks[k];
      voided_descs += k % 3;
      ctx_pool.push_back(other + k);
    end
    for (int k = 0; k < 8; k++) f.push_back(make_frag(other + k, ctx_symbol[other+k], 64));
    send_group(f, now, 1, ok);
    held = m_res_blocks;
    @(negedge clk);
    flush_rel_busy[s]  = 1'b1;
    flush_stream_en[s] = 1'b0;
    repeat (3) @(negedge clk);
    for (int d = 0; d < 8; d++) begin
      fork
        begin
          repeat (d) @(negedge clk);
          send_void(slot[d], s);
        end
        seal_and_read(other + d, ctx_symbol[other+d], 0, ok);
      join
      free_context(other + d, ok);
      ctx_symbol[other+d] += 16;
    end
    far_due = release_clock + CREDIT_CYC;
    credit_lead = saved;
    flush_rel_busy[s] = 1'b0;
    do @(negedge clk); while (buf_flush_busy || flush_passes < 1);
    repeat (4) @(negedge clk);
    expect_flush_credit(voided, voided_descs, "after voids beside seals");
    expect_used(held, "with the flush credit queued");
    send_message(1, 64, 64, fq_due.size() ? fq_due[0] : 0, 100, 0, 0, ok);
    expect_used(held + 1 - voided, "after the flush credit");
    send_message(1, 64, 64, far_due, 100, 0, 0, ok);
    expect_used(2, "after every seal credit");
    if (void_push_meets == meets) begin
      $error("no push met a void's RAM write");
      errors++;
    end
    flush_stream_en[s] = 1'b1;
    repeat (4) @(negedge clk);
    flush_passes = 0;
    flush_ops    = 0;
    drain_all();
  endtask

  // A void near the cycle its credit is popped, as an overdue head. The void is taken at
  // each of 14 offsets around the pop. A credit popped up to the cycle the void acts on
  // it counts as returned, and either way everything is back once the flush credit is.
  task automatic run_void_race();
    bit ok;
    int s = 44;
    int spare = 51 * 16;
    int blocks;
    int due;
    int same_cycle = 0;
    race_hits   = 0;
    race_misses = 0;
    for (int d = 0; d < 14; d++) begin
      apply_reset(2);
      time_skip = 0;
      wait_open();
      release_clock = now;
      ctx_pool.delete();
      ctx_pool.push_back(spare);
      store_and_read(s * 16 + (d % 16), range(64, 900), 2, race_slot, blocks);
      race_stream = s;
      due = release_clock + CREDIT_CYC;
      @(negedge clk);
      flush_rel_busy[s]  = 1'b1;
      flush_stream_en[s] = 1'b0;
      repeat (3) @(negedge clk);
      // local time 8 cycles short of the margin past due, then the void after d cycles
      time_skip += 32'(due + CREDIT_MARGIN - 8) - time_now_lo;
      void_race = 1;
      repeat (d) @(negedge clk);
      fork
        send_void(race_slot, s);
        repeat (12) begin
          @(posedge clk);
          if (dut.u_admit.pop_seal && dut.u_admit.u_credq.void_head) same_cycle++;
        end
      join
      repeat (8) @(negedge clk);
      void_race = 0;
      flush_rel_busy[s] = 1'b0;
      do @(negedge clk); while (buf_flush_busy || flush_passes < 1);
      repeat (4) @(negedge clk);
      // an open takes the flush credit, which was due before the jump
      send_message(1, 64, 64, int'(time_now_lo), 100, 0, 0, ok);
      expect_used(1, $sformatf("void %0d cycles before the overdue pop", 8 - d));
      flush_stream_en[s] = 1'b1;
      flush_passes = 0;
      flush_ops    = 0;
      repeat (4) @(negedge clk);
    end
    apply_reset(2);
    time_skip = 0;
    wait_open();
    release_clock = now;
    $display("void at the overdue pop: %0d took the credit, %0d found it returned, %0d in the pop's cycle",
             race_hits, race_misses, same_cycle);
    if (race_hits == 0 || race_misses == 0 || same_cycle == 0) begin
      $error("the voids did not fall on both sides of the pop and on its cycle");
      errors++;
    end
  endtask

  // AGAIN WALKS
  task automatic again_walk(int ctx, int tag, output bit ok);
    walk_context(ctx, tag, 1, release_clock + AGAIN_AHEAD, 0, ok);
  endtask

  task automatic expect_empty_walk(string when);
    if (walk_beats.size() != 1 || walk_beats[0][81:80] != 2'b11) begin
      $error("%s: %0d beats, expected one empty beat", when, walk_beats.size());
      errors++;
    end
  endtask

  task automatic expect_beats(logic [81:0] beats[$], string when);
    bit same = (walk_beats.size() == beats.size());
    foreach (beats[i]) if (same && walk_beats[i] !== beats[i]) same = 0;
    if (!same) begin
      $error("%s: %0d beats differ from the %0d of the seal", when, walk_beats.size(),
             beats.size());
      errors++;
    end
  endtask

  task automatic expect_credits(int used, int credits, string when);
    if (int'(buf_used_blocks) != used || int'(dut.u_admit.credq_count) != credits) begin
      $error("%s: %0d blocks in use and %0d seal credits, expected %0d and %0d", when,
             buf_used_blocks, dut.u_admit.credq_count, used, credits);
      errors++;
    end
  endtask

  // Free lists, prefetched items included, once every return has landed
  task automatic expect_lists_full(string when);
    int blocks;
    int descs;
    repeat (8) @(negedge clk);
    blocks = int'(dut.u_store.blk_free_count) + int'(dut.u_store.blk_pf_count);
    descs  = int'(dut.u_store.desc_free_count) + int'(dut.u_store.desc_pf_count);
    if (blocks != BLOCKS || descs != NUM_DESC) begin
      $error("%s: %0d blocks and %0d descriptors free, expected %0d and %0d", when, blocks,
             descs, BLOCKS, NUM_DESC);
      errors++;
    end
  endtask

  // A context sealed with three fragments is walked again, with another tag, and again,
  // and then freed. Each again walk of it gives the seal's beats with no credit tag and
  // changes neither the totals nor the credits, and the context stays sealed. Contexts
  // sealed with no descriptor or freed give one empty beat. An open context is sealed by
  // the downlink buffer, with a credit of its own, and stays open in the capture buffer.
  // An again walk between two seals takes no credit slot, and in the capture buffer its
  // release cycle far ahead does not enter the seal order. Random traffic with again
  // walks between seals and frees follows.
  task automatic run_seal_again();
    bit ok;
    int code;
    int a = 6 * 16 + 2;
    int b = 7 * 16 + 4;
    int c = 8 * 16 + 9;
    int d = 9 * 16 + 1;
    int e = 9 * 16 + 2;
    int spare = 10 * 16;
    int used;
    int credits;
    int slot_d;
    int due_d;
    int due_e;
    int need_d;
    int need_e;
    logic [81:0] seal_beats[$];
    frag_c f[$];
    apply_reset(2);
    wait_open();
    ctx_pool.delete();

    // sealed with descriptors
    for (int i = 0; i < 3; i++) f.push_back(make_frag(a, ctx_symbol[a], range(65, 700)));
    send_group(f, now, 1, ok);
    seal_and_read(a, ctx_symbol[a], 0, ok);
    seal_beats = walk_beats;
    used = int'(buf_used_blocks);
    credits = int'(dut.u_admit.credq_count);
    if (seal_beats.size() != 3 || (END_CREDIT == 0 && (last_credit < 32'h800 || credits != 1))) begin
      $error("seal of three fragments: %0d beats, credit tag %h, %0d credits", seal_beats.size(),
             last_credit, credits);
      errors++;
    end
    again_walk(a, ctx_symbol[a], ok);
    expect_beats(seal_beats, "again walk of a sealed context");
    again_walk(a, ctx_symbol[a] + 16, ok);
    expect_empty_walk("again walk with another tag");
    again_walk(a, ctx_symbol[a], ok);
    expect_beats(seal_beats, "again walk after one with another tag");
    expect_credits(used, credits, "after the again walks");
    // A sealed context takes data until its seal cycle, so this open comes after it.
    f.delete();
    f.push_back(make_frag(a, ctx_symbol[a], 64));
    open_release_ahead = 32'd100;
    send_open(f[0], now, ok);
    open_release_ahead = 32'h2000_0000;
    wait_code(code, ok);
    if (code != RSP_SEALED) begin
      $error("open of a context walked again: code %0d, expected %0d", code, RSP_SEALED);
      errors++;
    end

    // the free after the again walks returns everything once
    free_context(a, ok);
    expect_lists_full("after the free of the context walked again");
    again_walk(a, ctx_symbol[a], ok);
    expect_empty_walk("again walk after the free");
    expect_lists_full("after an again walk of a freed context");
    ctx_symbol[a] += 16;

    // sealed with no descriptor
    f.delete();
    f.push_back(make_frag(b, ctx_symbol[b], 200));
    send_group(f, now, 0, ok);
    seal_and_read(b, ctx_symbol[b], 0, ok);
    expect_empty_walk("seal of a context with its fragment aborted");
    again_walk(b, ctx_symbol[b], ok);
    expect_empty_walk("again walk of a context sealed with no descriptor");
    free_context(b, ok);
    ctx_symbol[b] += 16;

    // open
    f.delete();
    for (int i = 0; i < 2; i++) f.push_back(make_frag(c, ctx_symbol[c], range(1, 300)));
    send_group(f, now, 1, ok);
    // with END_CREDIT the end's credit enters the queue after the end is taken
    repeat (8) @(negedge clk);
    used = int'(buf_used_blocks);
    credits = int'(dut.u_admit.credq_count);
    if (END_CREDIT == 0) begin
      // the downlink buffer seals it, and a later fragment joins that credit
      next_credit_time();
      again_walk(c, ctx_symbol[c], ok);
      if (walk_beats.size() != 2 || int'(dut.u_admit.credq_count) != credits + 1) begin
        $error("again walk of an open context: %0d beats and %0d credits, expected 2 and %0d",
               walk_beats.size(), dut.u_admit.credq_count, credits + 1);
        errors++;
      end
      f.delete();
      f.push_back(make_frag(c, ctx_symbol[c], range(1, 300)));
      send_group(f, now, 1, ok);
      again_walk(c, ctx_symbol[c], ok);
    end else begin
      again_walk(c, ctx_symbol[c], ok);
      expect_empty_walk("again walk of an open context");
      expect_credits(used, credits, "after the again walk of an open context");
      f.delete();
      f.push_back(make_frag(c, ctx_symbol[c], range(1, 300)));
      send_group(f, now, 1, ok);
      seal_and_read(c, ctx_symbol[c], 0, ok);
    end
    if (walk_beats.size() != 3) begin
      $error("walk after an again walk of the open context: %0d beats, expected 3",
             walk_beats.size());
      errors++;
    end
    free_context(c, ok);
    ctx_symbol[c] += 16;

    // between two seals
    f.delete();
    f.push_back(make_frag(d, ctx_symbol[d], range(65, 900)));
    f.push_back(make_frag(e, ctx_symbol[e], range(65, 900)));
    need_d = f[0].need;
    need_e = f[1].need;
    send_group(f, now, 1, ok);
    seal_and_read(d, ctx_symbol[d], 0, ok);
    slot_d = last_credit;
    due_d  = release_clock + CREDIT_CYC;
    again_walk(d, ctx_symbol[d], ok);
    seal_and_read(e, ctx_symbol[e], 0, ok);
    due_e = release_clock + CREDIT_CYC;
    if (END_CREDIT == 0 && last_credit != (32'h800 | ((slot_d + 1) & 32'h7ff))) begin
      $error("seal after an again walk: credit tag %h, expected the slot after %h", last_credit,
             slot_d);
      errors++;
    end
    free_context(d, ok);
    free_context(e, ok);
    ctx_symbol[d] += 16;
    ctx_symbol[e] += 16;
    if (END_CREDIT == 0) begin
      // each credit comes back at its own due cycle
      ctx_pool.push_back(spare);
      send_message(1, 64, 64, due_e - 1, 100, 0, 0, ok);
      expect_used(1 + need_e + ((due_d > due_e - 1) ? need_d : 0), "a cycle before the second credit");
      send_message(1, 64, 64, due_e, 100, 0, 0, ok);
      expect_used(2, "at the second credit");
      drain_all();
    end

    // random traffic
    again_pct = 30;
    pool(8, 37);
    run_random(100, 100);
    drain_all();
    again_pct = 0;
  endtask

  // A symbol sealed empty takes data again before its seal cycle, and its again walk
  // queues that data as a credit of its own. The stream is disabled and the context freed
  // before its release cycle, as the release unit does with a held symbol that a disable
  // drops. The pass voids that credit into the flush credit, all but one descriptor.
  // Then a context sealed with data takes data again and is freed with its stream
  // enabled, and the new data comes back 8,192 cycles after the held release cycle and
  // not 8,192 cycles after the free.
  task automatic run_held_credits();
    bit ok;
    int s = 41;
    int x = s * 16 + 5;
    int y = 42 * 16 + 7;
    int spare = 43 * 16;
    int r;
    int new_blocks;
    int seal_blocks;
    int held;
    int voids = own_voids;
    frag_c f[$];
    apply_reset(2);
    wait_open();
    ctx_pool.delete();

    // sealed empty, then data again and the again walk's credit
    r = now + 40000;
    f.push_back(make_frag(x, ctx_symbol[x], 200));
    open_release_ahead = 32'(r - now);
    send_group(f, now, 0, ok);
    walk_context(x, ctx_symbol[x], 0, r, 0, ok);
    expect_empty_walk("seal of a context with its fragment aborted");
    f.delete();
    for (int i = 0; i < 3; i++) f.push_back(make_frag(x, ctx_symbol[x], range(65, 900)));
    new_blocks = f[0].need + f[1].need + f[2].need;
    open_release_ahead = 32'(r - now);
    send_group(f, now, 1, ok);
    walk_context(x, ctx_symbol[x], 1, r, 0, ok);
    if (int'(dut.u_admit.credq_count) != 1) begin
      $error("again walk of a context sealed empty: %0d seal credits, expected 1",
             dut.u_admit.credq_count);
      errors++;
    end

    // disabled, and freed before the release cycle
    held = m_res_blocks;
    @(negedge clk);
    flush_rel_busy[s]  = 1'b1;
    flush_stream_en[s] = 1'b0;
    repeat (3) @(negedge clk);
    free_context(x, ok);
    ctx_symbol[x] += 16;
    flush_rel_busy[s] = 1'b0;
    do @(negedge clk); while (buf_flush_busy || flush_passes < 1);
    repeat (4) @(negedge clk);
    expect_flush_credit(new_blocks, 2, "after the pass voided the again walk's credit");
    if (!dut.u_admit.flq_head_valid || int'(dut.u_admit.flq_head[44:32]) != new_blocks ||
        int'(dut.u_admit.flq_head[56:45]) != 2 || own_voids != voids + 1) begin
      $error("flush credit of %0d blocks and %0d descriptors, expected %0d and 2",
             dut.u_admit.flq_head[44:32], dut.u_admit.flq_head[56:45], new_blocks);
      errors++;
    end
    open_release_ahead = 32'h2000_0000;
    ctx_pool.push_back(spare);
    send_message(1, 64, 64, fq_due[0], 100, 0, 0, ok);
    expect_used(held + 1 - new_blocks, "after the flush credit");
    flush_stream_en[s] = 1'b1;
    repeat (4) @(negedge clk);

    // sealed with data, data again, and freed with its stream enabled
    r = now + 40000;
    f.delete();
    f.push_back(make_frag(y, ctx_symbol[y], range(65, 900)));
    seal_blocks = f[0].need;
    open_release_ahead = 32'(r - now);
    send_group(f, now, 1, ok);
    walk_context(y, ctx_symbol[y], 0, r, 0, ok);
    f.delete();
    f.push_back(make_frag(y, ctx_symbol[y], range(65, 900)));
    new_blocks = f[0].need;
    open_release_ahead = 32'(r - now);
    send_group(f, now, 1, ok);
    free_context(y, ok);
    ctx_symbol[y] += 16;
    open_release_ahead = 32'h2000_0000;
    held = m_res_blocks;
    send_message(1, 64, 64, now + CREDIT_CYC + 100, 100, 0, 0, ok);
    expect_used(held + 1, "8,192 cycles after the free");
    send_message(1, 64, 64, r + CREDIT_CYC - 1, 100, 0, 0, ok);
    expect_used(held + 2, "a cycle before the held release cycle plus 8,192");
    send_message(1, 64, 64, r + CREDIT_CYC, 100, 0, 0, ok);
    expect_used(held + 3 - seal_blocks - new_blocks, "at the held release cycle plus 8,192");
    // later seals keep the due order
    release_clock = r;
    flush_passes = 0;
    flush_ops    = 0;
    drain_all();
  endtask

  // MAIN
  int seed;
  string test;

  initial begin
    // +seed=N gives the same run in every simulator, else the simulator's own seed is used
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() & 32'h7fff_ffff);
    if (!$value$plusargs("test=%s", test)) test = "all";
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h2545_F491;
    if (rng_state == 0) rng_state = 1;
    for (int c = 0; c < NUM_CTX; c++) ctx_symbol[c] = c;
    model_reset();
    now = 0;
    last_progress = 0;
    errors = 0;
    $display("test tb_buf started");
    $display("buffer bench: BLOCKS %0d seed %0d test %s", BLOCKS, seed, test);

    repeat (3) @(negedge clk);
    rst_n = 1;
    wait_open();

    if (test == "all" || test == "random") begin
      pool(8, 37);
      run_random(300, 300);
      drain_all();
    end
    if (test == "all" || test == "wait") begin
      run_block_wait();
    end
    if (test == "all" || test == "odd") begin
      run_odd_requests();
    end
    if (test == "all" || test == "limit") begin
      run_desc_limit();
    end
    if (test == "all" || test == "credit") begin
      run_credit_edge();
    end
    if (test == "all" || test == "pending") begin
      run_pending_limit();
    end
    if (test == "all" || test == "line_rate") begin
      run_line_rate();
    end
    if (test == "all" || test == "end_open") begin
      run_end_then_open();
    end
    if (END_CREDIT == 0 && (test == "all" || test == "disable_end")) begin
      flush_passes = 0;
      run_disable_after_end(2);
      run_disable_after_end(12);
      run_disable_after_end(40);
    end
    if (test == "all" || test == "abort_exhaust") begin
      run_abort_exhaust();
    end
    if (test == "all" || test == "many_seals") begin
      run_many_seals();
    end
    if ((test == "all" && BLOCKS >= 2048) || test == "pool") begin
      run_desc_pool();
    end
    if (test == "all" || test == "idle") begin
      run_idle_credit();
    end
    if (END_CREDIT == 0 && (test == "all" || test == "stale")) begin
      run_stale_open();
      run_stale_sweep();
    end
    // The capture buffer never flushes (its stream enables are tied high), so the flush
    // cases run only on the downlink configuration.
    if (END_CREDIT == 0 && (test == "all" || test == "flush")) begin
      run_flush();
    end
    if (END_CREDIT == 0 && (test == "all" || test == "flush_entry")) begin
      flush_passes = 0;
      run_flush_entry();
    end
    if (END_CREDIT == 0 && (test == "all" || test == "flush_order")) begin
      run_flush_order();
    end
    if (END_CREDIT == 0 && (test == "all" || test == "void")) begin
      flush_passes = 0;
      flush_ops    = 0;
      run_void_credits();
      run_void_full();
      run_void_push();
      run_void_race();
    end
    if (test == "all" || test == "reset") begin
      pool(8, 37);
      run_reset_under_traffic(range(500, 3000));
      first_cycle_open();
      pool(8, 37);
      run_random(60, 60);
      drain_all();
      // reset again with nothing in flight
      apply_reset(2);
      sync_epochs();
      first_cycle_open();
      drain_all();
    end
    if (test == "all" || test == "again") begin
      run_seal_again();
    end
    if (END_CREDIT == 0 && (test == "all" || test == "held")) begin
      flush_passes = 0;
      run_held_credits();
    end

    // final totals
    repeat (20) @(negedge clk);
    if (exp_code.size() != 0 || exp_walk.size() != 0) begin
      $error("%0d responses and %0d walks still expected", exp_code.size(), exp_walk.size());
      errors++;
    end
    $display("opens %0d codes ok %0d exhaust %0d desc_empty %0d limit %0d busy %0d sealed %0d",
             opens_done, code_seen[0], code_seen[1], code_seen[2], code_seen[3], code_seen[4],
             code_seen[5]);
    $display("commits %0d aborts %0d walks %0d blocks checked %0d peak %0d cycles %0d", commits,
             aborts, walks, blocks_checked, buf_peak_blocks, now);
    $display("again walks %0d", again_walks);
    $display("cycles of data waiting for a block %0d, fragments orphaned by a seal %0d",
             block_waits, orphans);
    $display("beats taken %0d, held with a block at hand %0d", beats_taken, beats_held);
    $display("flush passes %0d, opens refused by a flush %0d, flushes done %0d", flush_passes,
             flush_refused, flush_freed);
    $display("ends settled at once %0d, ends held in front of the commands %0d", settled_ends,
             held_ends);
    if (END_CREDIT == 0) $display("stale contexts dropped %0d", stale_drops);
    if (END_CREDIT == 0)
      $display("voids taken %0d, missed %0d, voided by a pass %0d", voids_taken, voids_missed,
               own_voids);
    if (opens_done == 0 || blocks_checked == 0) begin
      $error("bench checked nothing");
      errors++;
    end
    if (errors == 0) $display("test tb_buf passed");
    else $error("test tb_buf failed: %0d errors", errors);
    $finish;
  end

endmodule
