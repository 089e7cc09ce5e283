module tb_rel;

  // CONSTANTS OF THE SPECIFICATION
  localparam longint unsigned SUBFRAME = 491520;
  localparam int LEAD = 512;
  localparam int START_GAP = 4096;
  localparam int T_PROC = 2560;
  localparam longint STEP_LONG = 64'd737280000;  // 1.5 s
  localparam int SYM_MU0 = 35072;
  localparam int LONG_CP = 256;
  localparam int REL_LATE_ID = 11'h600 + 20;
  localparam int REL_MISSED_ID = 11'h600 + 21;
  localparam int BLOCKS = 8192;

  // TEST SETTINGS
  string           test_name;
  int              seed;
  longint unsigned run_cycles;
  int              ready_pct;
  int              stall_every;  // symbols between long beamformer stalls, 0 for none
  int              stall_len;
  bit              uncompressed_only;
  int              short_nprb;  // carrier of short_limit, the smallest one accepted
  int              sweep_mu;  // stall_sweep numerology, carrier and beats left at the stall's end
  int              sweep_nprb;
  int              sweep_left;
  int              sweep_span;  // symbols from the held one to the one whose release the stall ends at
  int              sweep_arg[4];  // the four above as given on the command line
  longint unsigned epoch;
  longint unsigned start_time;

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [  63:0] cfg_stream_dl_en;
  logic [ 575:0] cfg_stream_dl_nprb;
  logic [1279:0] cfg_latency_dl;
  logic [  63:0] time_now;
  logic          time_valid;
  logic [   2:0] time_sym_stb;
  logic [  47:0] time_sym_abs;
  logic [  47:0] time_sym_aslot;
  logic [  95:0] time_sym_air;
  logic [  17:0] time_sym_pos;
  logic [  11:0] time_sym_subframe;
  logic [  11:0] time_sym_slot;
  logic [  11:0] time_sym_symbol;
  logic [  23:0] time_sym_frame;
  logic          time_step_stb;
  logic [  63:0] time_step_size;
  logic          rd_seal_valid;
  logic          rd_seal_ready;
  logic          rd_seal_again;
  logic [   9:0] rd_seal_ctx;
  logic [  15:0] rd_seal_tag;
  logic [  31:0] rd_seal_release;
  logic          rd_desc_valid;
  logic          rd_desc_ready;
  logic [  79:0] rd_desc_data;
  logic          rd_desc_last;
  logic          rd_desc_empty;
  logic          rd_blk_req_valid;
  logic          rd_blk_req_ready;
  logic [  12:0] rd_blk_req_addr;
  logic          rd_blk_valid;
  logic          rd_blk_ready;
  logic [ 511:0] rd_blk_data;
  logic [  12:0] rd_blk_next;
  logic          rd_free_valid;
  logic          rd_free_ready;
  logic [   9:0] rd_free_ctx;
  logic          rel_retire_valid;
  logic [   5:0] rel_retire_stream;
  logic [  15:0] rel_retire_slot;
  logic          bf_tvalid;
  logic          bf_tready;
  logic [ 127:0] bf_tdata;
  logic          bf_first;
  logic          bf_tlast;
  logic [   5:0] bf_stream;
  logic [   1:0] bf_mu;
  logic [   7:0] bf_frame;
  logic [   3:0] bf_subframe;
  logic [   3:0] bf_slot;
  logic [   3:0] bf_symbol;
  logic [   8:0] bf_prb;
  logic [  14:0] bf_beam;
  logic          rel_ev_valid;
  logic          rel_ev_ready;
  logic [  10:0] rel_ev_id;
  logic [   7:0] rel_ev_inc;
  logic          rel_irq_missed;
  logic [  11:0] rd_desc_credit;
  logic          rd_void_valid;
  logic          rd_void_ready;
  logic [  10:0] rd_void_slot;
  logic [   5:0] rd_void_stream;
  logic [  63:0] rel_stream_busy;

  cqf_rel dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_stream_dl_en  (cfg_stream_dl_en),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .cfg_latency_dl    (cfg_latency_dl),
      .time_next         (time_now + 64'd1),
      .time_valid        (time_valid),
      .time_sym_stb      (time_sym_stb),
      .time_sym_abs      (time_sym_abs),
      .time_sym_aslot    (time_sym_aslot),
      .time_sym_air      (time_sym_air),
      .time_sym_pos      (time_sym_pos),
      .time_sym_subframe (time_sym_subframe),
      .time_sym_slot     (time_sym_slot),
      .time_sym_symbol   (time_sym_symbol),
      .time_sym_frame    (time_sym_frame),
      .time_step_stb     (time_step_stb),
      .time_step_size    (time_step_size),
      .rd_seal_valid     (rd_seal_valid),
      .rd_seal_ready     (rd_seal_ready),
      .rd_seal_again     (rd_seal_again),
      .rd_seal_ctx       (rd_seal_ctx),
      .rd_seal_tag       (rd_seal_tag),
      .rd_seal_release   (rd_seal_release),
      .rd_desc_valid     (rd_desc_valid),
      .rd_desc_ready     (rd_desc_ready),
      .rd_desc_data      (rd_desc_data),
      .rd_desc_last      (rd_desc_last),
      .rd_desc_empty     (rd_desc_empty),
      .rd_desc_credit    (rd_desc_credit),
      .rd_blk_req_valid  (rd_blk_req_valid),
      .rd_blk_req_ready  (rd_blk_req_ready),
      .rd_blk_req_addr   (rd_blk_req_addr),
      .rd_blk_valid      (rd_blk_valid),
      .rd_blk_ready      (rd_blk_ready),
      .rd_blk_data       (rd_blk_data),
      .rd_blk_next       (rd_blk_next),
      .rd_free_valid     (rd_free_valid),
      .rd_free_ready     (rd_free_ready),
      .rd_free_ctx       (rd_free_ctx),
      .rd_void_valid     (rd_void_valid),
      .rd_void_ready     (rd_void_ready),
      .rd_void_slot      (rd_void_slot),
      .rd_void_stream    (rd_void_stream),
      .rel_retire_valid  (rel_retire_valid),
      .rel_retire_stream (rel_retire_stream),
      .rel_retire_slot   (rel_retire_slot),
      .bf_tvalid         (bf_tvalid),
      .bf_tready         (bf_tready),
      .bf_tdata          (bf_tdata),
      .bf_first          (bf_first),
      .bf_tlast          (bf_tlast),
      .bf_stream         (bf_stream),
      .bf_mu             (bf_mu),
      .bf_frame          (bf_frame),
      .bf_subframe       (bf_subframe),
      .bf_slot           (bf_slot),
      .bf_symbol         (bf_symbol),
      .bf_prb            (bf_prb),
      .bf_beam           (bf_beam),
      .rel_ev_valid      (rel_ev_valid),
      .rel_ev_ready      (rel_ev_ready),
      .rel_ev_id         (rel_ev_id),
      .rel_ev_inc        (rel_ev_inc),
      .rel_irq_missed    (rel_irq_missed),
      .rel_stream_busy   (rel_stream_busy)
  );

  // ERRORS
  int errors = 0;
  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // RANDOM NUMBERS
  // Xorshift generators, one for the buffer model and one for the beamformer model, so a
  // seed gives the same run whatever order a simulator runs the two blocks in.
  int unsigned rng_buf = 1;
  int unsigned rng_bf = 1;
  int unsigned rng_void = 1;  // void ready, apart so the other draws keep their order
  function automatic int unsigned xorshift(inout int unsigned st);
    st ^= st << 13;
    st ^= st >> 17;
    st ^= st << 5;
    return st;
  endfunction

  function automatic int unsigned rand32();
    return xorshift(rng_buf);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'(xorshift(rng_buf) % (hi - lo + 1));
  endfunction

  function automatic int bf_range(int lo, int hi);
    return lo + int'(xorshift(rng_bf) % (hi - lo + 1));
  endfunction

  function automatic int void_range(int lo, int hi);
    return lo + int'(xorshift(rng_void) % (hi - lo + 1));
  endfunction

  // TIME BASE MODEL
  function automatic int sym_len(int mu, int n);
    int half = 7 << mu;
    return (SYM_MU0 >> mu) + (((n == 0) || (n == half)) ? LONG_CP : 0);
  endfunction

  function automatic longint unsigned sym_offset(int mu, int n);
    int half = 7 << mu;
    longint unsigned len = SYM_MU0 >> mu;
    return n * len + LONG_CP * ((n >= 1) + (n >= half + 1));
  endfunction

  // symbol of numerology mu on air at local time t: subframe count and index in it
  function automatic void sym_at(longint unsigned t, int mu, output longint unsigned sfc,
                                 output int n);
    longint unsigned rel = t - epoch;
    longint unsigned off;
    int half = 7 << mu;
    longint unsigned len = SYM_MU0 >> mu;
    sfc = rel / SUBFRAME;
    off = rel % SUBFRAME;
    if (off < len + LONG_CP) n = 0;
    else if (off < half * len + LONG_CP) n = int'((off - LONG_CP) / len);
    else if (off < (half + 1) * len + 2 * LONG_CP) n = half;
    else n = int'((off - 2 * LONG_CP) / len);
  endfunction

  function automatic longint unsigned abs_slot_of(longint unsigned sfc, int mu, int n);
    return (sfc << mu) + n / 14;
  endfunction

  always_comb begin
    for (int mu = 0; mu < 3; mu++) begin
      longint unsigned sfc;
      int n;
      longint unsigned start;
      longint unsigned aslot;
      sym_at(time_now, mu, sfc, n);
      start                      = epoch + sfc * SUBFRAME + sym_offset(mu, n);
      aslot                      = abs_slot_of(sfc, mu, n);
      time_sym_stb[mu]           = (start == time_now);
      time_sym_abs[mu*16+:16]    = 16'(aslot * 14 + n % 14);
      time_sym_aslot[mu*16+:16]  = 16'(aslot);
      time_sym_air[mu*32+:32]    = start[31:0];
      time_sym_pos[mu*6+:6]      = 6'(n);
      time_sym_subframe[mu*4+:4] = 4'(sfc % 10);
      time_sym_slot[mu*4+:4]     = 4'(n / 14);
      time_sym_symbol[mu*4+:4]   = 4'(n % 14);
      time_sym_frame[mu*8+:8]    = 8'((sfc / 10) % 256);
    end
  end

  // EXPECTED SYMBOLS
  typedef struct {
    int              stream;
    int              mu;
    longint unsigned sfc;
    int              n;
    longint unsigned air;
    longint unsigned rel_cycle;
    int              window;  // latest start after the release, the nominal length
    bit [15:0]       abs_sym;
    bit [15:0]       abs_slot;
    int              nprb;
    int              seals;
    int              frees;
    bit              resolved;
    bit              passed;     // passed over after a time step
    bit              quiet;      // not released, so sealed and freed only
    int              seals_lo;   // seals expected at the end
    int              seals_hi;
    bit              free_open;  // sealed and not yet freed at the last backward step
    longint unsigned freed_at;   // local time of the last free
    bit              tracked;    // may hold data when a step or epoch write passes its seal
    longint unsigned deadline;   // local time by which a tracked symbol is sealed, 0 for none
    bit              late_seen;
    bit              dropped;    // data dropped at a far backward step, sealed and freed only
    bit [31:0]       drop_field;  // release field its seal carries
    bit              drop_need;   // a drop whose seal is required
    bit              any_field;   // a drop that may carry its own release cycle instead
    int              seals_prev;  // seals at the last step
    bit              gone;        // its seal passed by a forward step, so never sealed for it
    longint unsigned seal_at;     // local time of its last seal
    bit              credit_queued;  // its last seal queued a credit
    int              credit_slot;
    bit              void_need;   // dropped at a disable with its credit queued, so one notice is due
    int              notices;
    bit              held_release;  // released after a backward step with the data sealed before it
    int              agains;      // walks of its sealed context again
    longint unsigned shown_at;    // local time of its first beat
  } sym_t;

  function automatic void clear_credit(ref sym_t e);
    e.seal_at = 0;
    e.credit_queued = 0;
    e.credit_slot = 0;
    e.void_need = 0;
    e.notices = 0;
    e.held_release = 0;
  endfunction

  sym_t                   syms        [ $];
  int                     sym_keys    [int] [$];  // a tag can recur after 2^16 symbols or a new grid
  bit              [31:0] exp_re      [int] [];
  bit              [14:0] exp_beam    [int] [];

  // per stream: enabled, next expected symbol
  bit                     st_on       [64];
  int                     st_lat      [64];
  int                     st_nprb     [64];
  longint unsigned        st_sfc      [64];
  int                     st_n        [64];
  longint unsigned        st_moment   [64];  // enable, or the valid edge it waited for
  longint unsigned        st_first    [64];  // first release cycle after the start
  longint unsigned        st_upto     [64];  // symbols released up to here count as released
  bit                     st_stepped  [64];  // running, and restarted by a step since
  bit                     st_walk     [64];  // walking up to the place after a backward step
  longint unsigned        st_place    [64];  // release cycle of the place, its first unreleased symbol
  bit                     stepped_back = 0;

  // Symbols that can hold data when a step or an epoch write passes over their seals: the 16
  // from a stream's first unreleased symbol and the last symbol of each of the three slots
  // after its slot. Keyed by stream and release cycle, with the local time by which each
  // must be sealed (0 when its seal is not passed over). The tests from held_forward on set
  // strict_seals and require those whose seals a forward step has not passed. The older
  // tests only list them.
  localparam int HELD_SYMBOLS = 16;
  localparam int ROW_SLOTS = 3;
  localparam longint unsigned SEAL_BOUND = 12288;
  localparam longint unsigned SEAL_BOUND_WALK = 20480;  // the step ends a walk
  bit                     strict_seals = 0;
  longint unsigned        req_due     [longint];
  longint unsigned        track_last  [64];  // release cycle of the last symbol of the set
  longint unsigned        st_restart  [64];  // first release after the last forward step
  longint unsigned        track_order [64];  // release cycle of the last tracked seal
  int                     track_q     [$];
  longint unsigned        port_first  [64];  // release cycle of the first symbol sent after an event
  bit                     port_wait   [64];
  bit                     seal_rels   [bit [31:0]];  // release cycles of the seals so far

  // A forward step passes over the seals that fall from its step cycle to its valid edge.
  // Such a symbol gets no job from the restart and must never be sealed for it. A job
  // emitted before the step is less than JOB_AHEAD cycles ahead of its seal, so a seal in
  // the first JOB_AHEAD cycles may still come from it.
  localparam longint unsigned JOB_AHEAD = 96;
  longint unsigned        gone_from = 0;
  longint unsigned        gone_to = 0;
  int                     seals_gone = 0;  // symbols whose seals a forward step passed
  int                     rows_gone = 0;  // symbols 13 among them

  // retires that must come by a bound
  typedef struct {
    int              stream;
    bit [15:0]       slot;
    longint unsigned due;
    bit              seen;
  } retire_exp_t;
  retire_exp_t            retire_q    [$];

  // symbols released in this window are passed over after the last time step
  longint unsigned        pass_lo = 0;
  longint unsigned        pass_hi = 0;
  longint unsigned        pass_new = 0;  // local time right after the last step

  // step_sealed: cycle by which each symbol passed over must be counted missed
  localparam longint unsigned COUNT_DELAY = 201 + 65536;
  longint unsigned        count_bound = 0;  // disable_count: every symbol counted by here
  int                     disabled_count = 0;  // symbols of the disabled stream passed over
  longint unsigned        miss_due[$];

  function automatic longint unsigned count_due(longint unsigned rel_cycle);
    return (rel_cycle > pass_new + COUNT_DELAY) ? rel_cycle : pass_new + COUNT_DELAY;
  endfunction

  function automatic int key_of(int stream, bit [15:0] abs_sym);
    return stream * 65536 + abs_sym;
  endfunction

  function automatic void add_key(int stream, bit [15:0] abs_sym, int si);
    sym_keys[key_of(stream, abs_sym)].push_back(si);
  endfunction

  // The listed symbol a seal stands for. A seal is never presented before release - LEAD
  // unless a step passed its symbol over, which rules out a symbol 2^16 symbols away. Among the rest, one whose release cycle the seal carries
  // and one not yet sealed as often as it may be come first.
  function automatic int find_sym(int stream, bit [15:0] tag, bit [31:0] seal_release);
    int k = key_of(stream, tag);
    int best = -1;
    int best_score = 0;
    if (!sym_keys.exists(k)) return -1;
    foreach (sym_keys[k][j]) begin
      automatic int si = sym_keys[k][j];
      automatic int score = 0;
      if (time_now + LEAD < syms[si].rel_cycle && !syms[si].passed) continue;
      if (syms[si].rel_cycle[31:0] == seal_release) score += 2;
      if (syms[si].seals < syms[si].seals_hi) score += 1;
      if (best < 0 || score > best_score
          || (score == best_score && syms[si].rel_cycle > syms[best].rel_cycle)) begin
        best = si;
        best_score = score;
      end
    end
    // keeps the check of an early seal where nothing else can explain it
    if (best < 0 && !stepped_back) best = sym_keys[k][sym_keys[k].size()-1];
    return best;
  endfunction

  function automatic int find_by_rel(int stream, longint unsigned rel_cycle);
    for (int k = syms.size() - 1; k >= 0; k--)
      if (syms[k].stream == stream && syms[k].rel_cycle == rel_cycle && !syms[k].dropped)
        return k;
    return -1;
  endfunction

  function automatic longint req_key(int stream, longint unsigned rel_cycle);
    return (longint'(stream) << 40) | longint'(rel_cycle[39:0]);
  endfunction

  // positions on the grid of the current epoch
  function automatic void pos_next(int mu, inout longint unsigned sfc, inout int n);
    n++;
    if (n == (14 << mu)) begin
      n = 0;
      sfc++;
    end
  endfunction

  function automatic longint unsigned pos_release(int s, longint unsigned sfc, int n);
    return epoch + sfc * SUBFRAME + sym_offset(s % 4, n) - st_lat[s];
  endfunction

  // first symbol of the stream whose release cycle is after t
  function automatic void first_after(int s, longint unsigned t, output longint unsigned sfc,
                                      output int n);
    sym_at(t + st_lat[s], s % 4, sfc, n);
    if (pos_release(s, sfc, n) <= t) pos_next(s % 4, sfc, n);
  endfunction

  // Lists a symbol that is not released, which may be sealed once.
  function automatic int add_quiet(int s, longint unsigned sfc, int n);
    sym_t e;
    int mu = s % 4;
    e.stream = s;
    e.mu = mu;
    e.sfc = sfc;
    e.n = n;
    e.air = epoch + sfc * SUBFRAME + sym_offset(mu, n);
    e.rel_cycle = e.air - st_lat[s];
    e.window = SYM_MU0 >> mu;
    e.abs_slot = 16'(abs_slot_of(sfc, mu, n));
    e.abs_sym = 16'(abs_slot_of(sfc, mu, n) * 14 + n % 14);
    e.nprb = st_nprb[s];
    e.seals = 0;
    e.frees = 0;
    e.resolved = 1;
    e.passed = 0;
    e.quiet = 1;
    e.seals_lo = 0;
    e.seals_hi = 1;
    e.tracked = 0;
    e.deadline = 0;
    e.late_seen = 0;
    e.dropped = 0;
    e.drop_need = 0;
    e.any_field = 0;
    e.seals_prev = 0;
    e.gone = 0;
    clear_credit(e);
    add_key(s, e.abs_sym, syms.size());
    syms.push_back(e);
    return syms.size() - 1;
  endfunction

  function automatic void mark_gone(int si);
    longint unsigned seal_at = syms[si].rel_cycle - LEAD;
    if (syms[si].dropped || syms[si].gone || seal_at <= gone_from || seal_at >= gone_to) return;
    syms[si].seals_lo = syms[si].seals;
    syms[si].seals_hi = syms[si].seals + ((seal_at <= gone_from + JOB_AHEAD) ? 1 : 0);
    if (seal_at <= gone_from + JOB_AHEAD) return;
    syms[si].gone = 1;
    seals_gone++;
    if (syms[si].n % 14 == 13) rows_gone++;
  endfunction

  // A listed symbol of the set must be sealed, by its bound if it has one, unless the
  // step passed its seal.
  function automatic void apply_req(int si);
    longint k = req_key(syms[si].stream, syms[si].rel_cycle);
    mark_gone(si);
    if (!strict_seals || !req_due.exists(k) || syms[si].tracked || syms[si].gone) return;
    syms[si].tracked  = 1;
    syms[si].deadline = req_due[k];
    if (syms[si].seals_lo < 1) syms[si].seals_lo = 1;
    if (syms[si].seals_hi < 1) syms[si].seals_hi = 1;
    if (syms[si].deadline != 0) begin
      track_q.push_back(si);
      if (syms[si].n % 14 == 13) expect_retire(si);
    end
  endfunction

  function automatic void expect_retire(int si);
    retire_exp_t r;
    r.stream = syms[si].stream;
    r.slot = syms[si].abs_slot;
    r.due = syms[si].deadline + 1;
    r.seen = 0;
    retire_q.push_back(r);
  endfunction

  // Lists the set of a stream from its first unreleased symbol, the one after local time t.
  // Seals that come before the timeline is valid again at valid_at are passed over and
  // are due by valid_at + bound.
  function automatic void track_set(int s, longint unsigned t, longint unsigned valid_at,
                                    longint unsigned bound);
    longint unsigned sfc;
    int n;
    int mu = s % 4;
    longint unsigned slot0;
    longint unsigned rel_cycle;
    first_after(s, valid_at + START_GAP - 1, sfc, n);
    st_restart[s] = pos_release(s, sfc, n);
    first_after(s, t, sfc, n);
    if (pos_release(s, sfc, n) > st_restart[s]) st_restart[s] = pos_release(s, sfc, n);
    slot0 = abs_slot_of(sfc, mu, n);
    for (int j = 0; abs_slot_of(sfc, mu, n) <= slot0 + ROW_SLOTS; j++) begin
      if (j < HELD_SYMBOLS || n % 14 == 13) begin
        automatic int si;
        rel_cycle = pos_release(s, sfc, n);
        req_due[req_key(s, rel_cycle)] = (rel_cycle - LEAD < valid_at) ? valid_at + bound : 0;
        track_last[s] = rel_cycle;
        si = find_by_rel(s, rel_cycle);
        if (si >= 0) apply_req(si);
      end
      pos_next(mu, sfc, n);
    end
  endfunction

  // During the replay walk after a backward step, the 16 symbols from the walk's next one,
  // the first released after local time t, and the last symbol of each of the three slots
  // after its slot can hold data too, up to the place. Their seals came before the step, so
  // they are listed as not released. The seals the step passes over are not taken again.
  function automatic void track_walk(int s, longint unsigned t, longint unsigned valid_at,
                                     longint unsigned bound);
    longint unsigned sfc;
    int n;
    int mu = s % 4;
    longint unsigned slot0;
    first_after(s, t, sfc, n);
    slot0 = abs_slot_of(sfc, mu, n);
    for (int j = 0;
         abs_slot_of(sfc, mu, n) <= slot0 + ROW_SLOTS && pos_release(s, sfc, n) < st_place[s];
         j++) begin
      if (j < HELD_SYMBOLS || n % 14 == 13) begin
        automatic longint unsigned rel_cycle = pos_release(s, sfc, n);
        automatic int si = find_by_rel(s, rel_cycle);
        if (si < 0) si = add_quiet(s, sfc, n);
        req_due[req_key(s, rel_cycle)] = (rel_cycle - LEAD < valid_at) ? valid_at + bound : 0;
        // a seal taken at once is not on its cycle, also where it is not required
        syms[si].deadline = req_due[req_key(s, rel_cycle)];
        apply_req(si);
      end
      pos_next(mu, sfc, n);
    end
  endfunction

  // FAR BACKWARD STEP
  // A backward step of DROP_STEP cycles or more drops all the data a stream can hold: the 16
  // symbols from its first unreleased symbol and, during a walk, the 16 from the walk's next
  // symbol. They are sealed at once, in symbol order, by the bound after the valid edge. The
  // credit is due at the local time loaded at the step plus DROP_CREDIT - 1, so the seal
  // carries the release cycle whose credit falls due then. The rows of their slots and of
  // the three slots after each end, so symbol 13 of each of those slots is sealed in the same
  // order and retired. Those beyond the dropped symbols hold no data, and their release
  // field is not given, so their own release cycle is taken as well.
  // A symbol sealed since the last step, or held across an earlier one with its context
  // still sealed, is dropped too: its context must be freed by the bound, and a seal with
  // the drop's field may follow.
  localparam longint DROP_STEP = 64'd1 << 29;
  localparam longint unsigned DROP_CREDIT = 16384;
  localparam longint unsigned CREDIT_LAG = 8192;  // a credit is due this long after its release
  localparam int DROP_HELD = 1;
  localparam int DROP_ROW = 2;
  int drop_q[64][$];  // listed drops of each stream not yet sealed, in symbol order
  int drops_listed = 0;  // dropped symbols, sealed before the step or not
  int drop_rows = 0;  // symbols 13 beyond them sealed to end their rows
  bit drop_order_seen[64];  // reported once per stream and step

  typedef struct {
    int              si;
    int              need;  // frees needed by the bound
    longint unsigned due;
    bit              seen;
  } free_exp_t;
  free_exp_t free_q[$];

  function automatic void drop_set(int s, longint unsigned t, bit walking,
                                   longint unsigned walk_t, longint unsigned loaded,
                                   longint unsigned valid_at, longint unsigned bound);
    longint unsigned sfc;
    int n;
    int mu = s % 4;
    int kind[longint unsigned];  // by release cycle
    longint unsigned at_sfc[longint unsigned];
    int at_n[longint unsigned];
    longint unsigned held[$];
    drop_order_seen[s] = 0;

    // dropped symbols of both regions
    for (int region = 0; region < (walking ? 2 : 1); region++) begin
      first_after(s, (region == 0) ? t : walk_t, sfc, n);
      for (int j = 0; j < HELD_SYMBOLS; j++) begin
        automatic longint unsigned rel_cycle = pos_release(s, sfc, n);
        kind[rel_cycle]   = DROP_HELD;
        at_sfc[rel_cycle] = sfc;
        at_n[rel_cycle]   = n;
        pos_next(mu, sfc, n);
      end
    end

    // symbol 13 of their slots and of the three slots after each
    foreach (kind[r]) held.push_back(r);
    foreach (held[h]) begin
      automatic longint unsigned slot = abs_slot_of(at_sfc[held[h]], mu, at_n[held[h]]);
      for (longint unsigned k = slot; k <= slot + ROW_SLOTS; k++) begin
        automatic longint unsigned row_sfc = k >> mu;
        automatic int row_n = int'(k % (64'd1 << mu)) * 14 + 13;
        automatic longint unsigned rel_cycle = pos_release(s, row_sfc, row_n);
        if (!kind.exists(rel_cycle)) begin
          kind[rel_cycle]   = DROP_ROW;
          at_sfc[rel_cycle] = row_sfc;
          at_n[rel_cycle]   = row_n;
        end
      end
    end

    foreach (kind[r]) begin
      automatic int listed = find_by_rel(s, r);
      automatic bit sealed = listed >= 0 && (syms[listed].seals > syms[listed].seals_prev
                                             || syms[listed].frees < syms[listed].seals);
      automatic int si = add_quiet(s, at_sfc[r], at_n[r]);
      void'(sym_keys[key_of(s, syms[si].abs_sym)].pop_back());
      if (sym_keys[key_of(s, syms[si].abs_sym)].size() == 0)
        sym_keys.delete(key_of(s, syms[si].abs_sym));
      syms[si].dropped    = 1;
      syms[si].drop_need  = !sealed;
      syms[si].any_field  = (kind[r] == DROP_ROW);
      syms[si].seals_lo   = sealed ? 0 : 1;
      syms[si].deadline   = valid_at + bound;
      syms[si].drop_field = 32'(loaded + DROP_CREDIT - 1 - CREDIT_LAG);
      drop_q[s].push_back(si);
      if (!sealed) begin
        track_q.push_back(si);
        if (at_n[r] % 14 == 13) expect_retire(si);
      end
      if (sealed && syms[listed].frees < syms[listed].seals) begin
        free_exp_t f;
        f.si   = listed;
        f.need = syms[listed].seals;
        f.due  = valid_at + bound;
        f.seen = 0;
        free_q.push_back(f);
      end
      if (kind[r] == DROP_HELD) drops_listed++;
      else if (!sealed) drop_rows++;
    end
  endfunction

  // Past its bound, only a seal with the drop's release field is taken for a drop, so the
  // seal of the symbol's own release is still matched to its listed symbol.
  function automatic int drop_find(int s, bit [15:0] tag, bit [31:0] seal_release);
    foreach (drop_q[s][j]) begin
      automatic int si = drop_q[s][j];
      if (syms[si].abs_sym == tag
          && (time_now - seal_wait <= syms[si].deadline || seal_release == syms[si].drop_field))
        return si;
    end
    return -1;
  endfunction

  // The enable is driven in mid cycle, so the DUT first sees it with this cycle's time.
  // A stream enabled before the timeline is valid starts from the valid edge instead.
  task automatic enable_stream(int stream, int latency, int nprb, longint unsigned at = 0,
                               longint unsigned valid_edge = 0, bit immediate = 0);
    longint unsigned sfc;
    int n;
    longint unsigned moment;
    int mu = stream % 4;
    if (!immediate) @(negedge clk);
    while (at != 0 && time_now < at) @(negedge clk);
    moment = (valid_edge != 0) ? valid_edge : time_now;
    cfg_latency_dl[stream*20+:20] = 20'(latency);
    cfg_stream_dl_nprb[stream*9+:9] = 9'(nprb);
    cfg_stream_dl_en[stream] = 1'b1;
    st_lat[stream] = latency;
    st_nprb[stream] = nprb;
    // Listed from the first symbol sealed after the start. Those before the first
    // release, the first at least the start gap after it, are not released.
    sym_at(moment, mu, sfc, n);
    while (epoch + sfc * SUBFRAME + sym_offset(mu, n) - latency < moment + LEAD) begin
      n++;
      if (n == (14 << mu)) begin
        n = 0;
        sfc++;
      end
    end
    st_sfc[stream] = sfc;
    st_n[stream]   = n;
    while (epoch + sfc * SUBFRAME + sym_offset(
        mu, n
    ) - latency < moment + START_GAP) begin
      n++;
      if (n == (14 << mu)) begin
        n = 0;
        sfc++;
      end
    end
    st_first[stream]  = epoch + sfc * SUBFRAME + sym_offset(mu, n) - latency;
    st_moment[stream] = moment;
    st_on[stream]     = 1'b1;
  endtask

  // A symbol due to be sealed again after a backward step whose context was freed only
  // at or after that seal.
  function automatic bit held_skip(int k);
    return syms[k].free_open && syms[k].seals == syms[k].seals_lo - 1
        && syms[k].freed_at >= syms[k].rel_cycle - LEAD;
  endfunction

  int listed_at_back = 0;  // symbols listed before the last backward step

  // Symbols are listed once their release is 2,000 cycles ahead, so the list is in release order.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 64; s++) begin
        if (st_on[s]) begin
          automatic int mu = s % 4;
          automatic longint unsigned air = epoch + st_sfc[s] * SUBFRAME + sym_offset(mu, st_n[s]);
          if (air - st_lat[s] <= time_now + 2000) list_next(s);
        end
      end
    end
  end

  function automatic longint unsigned next_release(int s);
    return epoch + st_sfc[s] * SUBFRAME + sym_offset(s % 4, st_n[s]) - st_lat[s];
  endfunction

  function automatic void list_next(int s);
    sym_t e;
    int mu = s % 4;
    longint unsigned air = epoch + st_sfc[s] * SUBFRAME + sym_offset(mu, st_n[s]);
    longint unsigned aslot = abs_slot_of(st_sfc[s], mu, st_n[s]);
    e.stream = s;
    e.mu = mu;
    e.sfc = st_sfc[s];
    e.n = st_n[s];
    e.air = air;
    e.rel_cycle = air - st_lat[s];
    e.window = SYM_MU0 >> mu;
    e.abs_slot = 16'(aslot);
    e.abs_sym = 16'(aslot * 14 + st_n[s] % 14);
    e.nprb = st_nprb[s];
    e.seals = 0;
    e.frees = 0;
    e.resolved = 0;
    e.passed = (e.rel_cycle > pass_lo) && (e.rel_cycle < pass_hi);
    // Data can reach a symbol not released from T_PROC before its release on, so one
    // released that long after the start must be sealed.
    e.quiet = (e.rel_cycle < st_first[s]);
    e.resolved = e.quiet;
    e.seals_hi = 1;
    e.seals_lo = (e.quiet && e.rel_cycle < st_moment[s] + T_PROC) ? 0 : 1;
    if (e.quiet) e.passed = 0;
    if (e.passed) step_count[s]++;
    if (e.passed && test_name == "step_sealed") miss_due.push_back(count_due(e.rel_cycle));
    // after a forward step the list catches up with symbols that are all passed over
    // Symbols listed before a backward step can be due after those listed since.
    begin
      automatic int last = syms.size() - 1;
      if (last >= 0 && last >= listed_at_back && syms[last].rel_cycle >= e.rel_cycle && !e.passed && !e.quiet
          && !syms[last].quiet)
        fail("test setup: releases overlap");
    end
    e.tracked = 0;
    e.deadline = 0;
    e.late_seen = 0;
    e.dropped = 0;
    e.drop_need = 0;
    e.any_field = 0;
    e.seals_prev = 0;
    e.gone = 0;
    clear_credit(e);
    add_key(s, e.abs_sym, syms.size());
    syms.push_back(e);
    apply_req(syms.size() - 1);
    st_n[s]++;
    if (st_n[s] == (14 << mu)) begin
      st_n[s] = 0;
      st_sfc[s]++;
    end
  endfunction

  // After a backward step a symbol before the stream's first listed one, or one in the
  // subframes a forward step passed over in bulk, comes again and can be sealed when it can
  // hold data. It must be a symbol of the stream whose seal is now, and it is listed as not
  // released.
  longint unsigned bulk_lo[64][$];  // release cycles of the symbols passed over in bulk
  longint unsigned bulk_hi[64][$];
  function automatic void list_replayed(int s, bit [15:0] tag);
    sym_t e;
    longint unsigned sfc;
    int n;
    int mu = s % 4;
    longint unsigned air = time_now - seal_wait + LEAD + st_lat[s];
    if (!st_on[s]) return;
    sym_at(air, mu, sfc, n);
    if (epoch + sfc * SUBFRAME + sym_offset(mu, n) != air) return;
    e.stream = s;
    e.mu = mu;
    e.sfc = sfc;
    e.n = n;
    e.air = air;
    e.rel_cycle = air - st_lat[s];
    e.window = SYM_MU0 >> mu;
    e.abs_slot = 16'(abs_slot_of(sfc, mu, n));
    e.abs_sym = 16'(abs_slot_of(sfc, mu, n) * 14 + n % 14);
    if (e.abs_sym != tag) return;
    if (e.rel_cycle >= st_moment[s] + LEAD) begin
      automatic bit skipped = 0;
      foreach (bulk_lo[s][j])
        if (e.rel_cycle >= bulk_lo[s][j] && e.rel_cycle < bulk_hi[s][j]) skipped = 1;
      if (!skipped) return;
    end
    e.nprb = st_nprb[s];
    e.seals = 0;
    e.frees = 0;
    e.resolved = 1;
    e.passed = 0;
    e.quiet = 1;
    e.seals_lo = 0;
    e.seals_hi = 1;
    e.tracked = 0;
    e.deadline = 0;
    e.late_seen = 0;
    e.dropped = 0;
    e.drop_need = 0;
    e.any_field = 0;
    e.seals_prev = 0;
    e.gone = 0;
    clear_credit(e);
    add_key(s, e.abs_sym, syms.size());
    syms.push_back(e);
  endfunction

  // BUFFER READER MODEL
  bit [511:0] blk_mem           [BLOCKS];
  bit [ 12:0] blk_link          [BLOCKS];
  bit         blk_used          [BLOCKS];
  int         blk_ptr = 0;
  int         ctx_sym           [  1024];
  bit         ctx_sealed        [  1024];
  bit [ 15:0] ctx_tag           [  1024];  // tag of the context's last seal
  bit [ 79:0] ctx_descs         [  1024]                         [$];  // its descriptors, as sent
  int         agains = 0;
  int         ctx_blocks        [  1024]                         [$];
  bit [ 93:0] desc_q            [     $];  // {credit tag, empty, last, data}
  int         credit_next = 0;  // seal credit queue slot of the next seal with data
  int         credit_sym        [  2048];
  bit         empty_stream      [    64];  // contexts of the stream hold no data
  bit         full_stream       [    64];  // contexts of the stream are never left empty
  int         blocks_in_use = 0;

  function automatic int alloc_block();
    for (int k = 0; k < BLOCKS; k++) begin
      int b = (blk_ptr + k) % BLOCKS;
      if (!blk_used[b]) begin
        blk_used[b] = 1'b1;
        blk_ptr = (b + 1) % BLOCKS;
        blocks_in_use++;
        return b;
      end
    end
    $fatal(1, "buffer model out of blocks");
    return 0;
  endfunction

  function automatic bit [7:0] pick_comp();
    bit [7:0] list[10] = '{8'h00, 8'h81, 8'h91, 8'hA1, 8'hB1, 8'hC1, 8'hD1, 8'hE1, 8'hF1, 8'h01};
    if (uncompressed_only) return 8'h00;
    return list[rand_range(0, 9)];
  endfunction

  // Builds one fragment's bytes and the values the beamformer must see for it.
  task automatic make_fragment(int si, int start, int num, bit [7:0] comp, bit [11:0] remask,
                               bit [14:0] beam, ref byte unsigned bytes[$]);
    bit bfp = (comp[3:0] == 4'd1);
    int w = bfp ? ((comp[7:4] == 0) ? 16 : int'(comp[7:4])) : 16;
    for (int p = start; p < start + num; p++) begin
      bit bits[$];
      bit [3:0] e;
      bits.delete();
      e = bfp ? 4'(rand_range(0, 15)) : 4'd0;
      exp_beam[si][p] = beam;
      if (bfp) bytes.push_back({4'(rand32()), e});
      for (int re = 0; re < 12; re++) begin
        bit [15:0] iq[2];
        for (int c = 0; c < 2; c++) begin
          bit [15:0] mant = 16'(rand32()) & 16'((1 << w) - 1);
          bit [31:0] wide = 32'(signed'(mant << (16 - w))) >>> (16 - w);
          if (w == 16) wide = 32'(mant);
          iq[c] = 16'(wide << e);
          for (int b = w - 1; b >= 0; b--) bits.push_back(mant[b]);
        end
        exp_re[si][p*12+re] = remask[11-re] ? {iq[1], iq[0]} : 32'd0;
      end
      for (int k = 0; k < bits.size(); k += 8) begin
        byte unsigned v = 0;
        for (int b = 0; b < 8; b++) v = (v << 1) | bits[k+b];
        bytes.push_back(v);
      end
    end
  endtask

  // Lays out a sealed symbol: fragments at random PRB ranges, in random arrival order.
  task automatic fill_context(int si, int ctx);
    int nprb = syms[si].nprb;
    int p = 0;
    bit [79:0] descs[$];
    exp_re[si]   = new[nprb * 12];
    exp_beam[si] = new[nprb];
    for (int k = 0; k < nprb * 12; k++) exp_re[si][k] = 32'd0;
    for (int k = 0; k < nprb; k++) exp_beam[si][k] = 15'd0;
    if ((rand_range(0, 9) != 0 || full_stream[syms[si].stream]) && !empty_stream[syms[si].stream])
    begin
      while (p < nprb && descs.size() < 64) begin
        if (rand_range(0, 3) == 0) begin
          p += rand_range(1, 12);
        end else begin
          int num = rand_range(1, (nprb - p < 40) ? nprb - p : 40);
          bit [7:0] comp = pick_comp();
          bit [11:0] remask = (rand_range(0, 1) == 0) ? 12'hFFF : 12'(rand32());
          bit [14:0] beam = 15'(rand32());
          byte unsigned bytes[$];
          int first, prev;
          make_fragment(si, p, num, comp, remask, beam, bytes);
          first = alloc_block();
          prev  = first;
          ctx_blocks[ctx].push_back(first);
          for (int k = 0; k < bytes.size(); k++) begin
            if (k > 0 && k % 64 == 0) begin
              int b = alloc_block();
              blk_link[prev] = 13'(b);
              ctx_blocks[ctx].push_back(b);
              prev = b;
            end
            blk_mem[prev][511-8*(k%64)-:8] = bytes[k];
          end
          blk_link[prev] = 13'(rand32());
          descs.push_back({14'(bytes.size()), 13'(first), beam, remask, comp, 9'(num), 9'(p)});
          p += num;
        end
      end
    end
    for (int k = descs.size() - 1; k > 0; k--) begin
      automatic int j = rand_range(0, k);
      automatic bit [79:0] t = descs[k];
      descs[k] = descs[j];
      descs[j] = t;
    end
    ctx_descs[ctx] = descs;
    // Only a seal that finds data queues a credit, each in a slot of its own.
    syms[si].credit_queued = (descs.size() != 0);
    if (descs.size() == 0) begin
      desc_q.push_back({1'b0, 11'(credit_next), 1'b1, 1'b1, 80'(rand32())});
    end else begin
      syms[si].credit_slot = credit_next;
      credit_sym[credit_next] = si;
      foreach (descs[k]) desc_q.push_back({1'b1, 11'(credit_next), 1'b0, k == descs.size() - 1, descs[k]});
      credit_next = (credit_next + 1) % 2048;
    end
  endtask

  // VOID NOTICES
  int              void_left [64];  // notices of the stream's last disable not yet taken
  longint unsigned void_from [64];  // W + 3 of that disable
  bit              void_watch[64];
  longint unsigned void_hold_until = 0;  // void ready held low up to here
  bit              void_hold = 0;
  bit [16:0]       void_data;
  int              voids_expected = 0;
  int              voids_unqueued = 0;  // held symbols dropped whose seals queued no credit

  // A symbol sealed for its release before W whose release cycle is after W + 514 is
  // dropped at the disable, which only a backward step since its seal can cause.
  function automatic void void_expect(int s, longint unsigned write_at);
    void_left[s]  = 0;
    void_from[s]  = write_at + 3;
    void_watch[s] = 1;
    foreach (syms[k]) begin
      if (syms[k].stream == s && syms[k].seals != 0 && !syms[k].resolved && !syms[k].passed
          && !syms[k].quiet && !syms[k].dropped && syms[k].rel_cycle > write_at + LEAD + 2
          && syms[k].seal_at + LEAD + 64 >= syms[k].rel_cycle) begin
        if (syms[k].credit_queued) begin
          syms[k].void_need = 1;
          void_left[s]++;
          voids_expected++;
        end else begin
          voids_unqueued++;
        end
      end
    end
  endfunction

  function automatic void take_void(int slot, int stream);
    int si = credit_sym[slot];
    if (si < 0 || si >= syms.size() || !syms[si].credit_queued || syms[si].credit_slot != slot) begin
      fail($sformatf("void notice of slot %0d, which no seal with data queued", slot));
      return;
    end
    if (syms[si].stream != stream)
      fail($sformatf("void notice of slot %0d names stream %0d, its seal was of stream %0d", slot,
                     stream, syms[si].stream));
    if (!syms[si].void_need)
      fail($sformatf("void notice of stream %0d symbol %0d (release %0d), which no disable dropped",
                     syms[si].stream, syms[si].abs_sym, syms[si].rel_cycle));
    else if (syms[si].notices != 0)
      fail($sformatf("second void notice of stream %0d symbol %0d", syms[si].stream,
                     syms[si].abs_sym));
    syms[si].notices++;
    if (void_left[syms[si].stream] > 0) void_left[syms[si].stream]--;
  endfunction

  // reader handshakes
  typedef struct {
    longint unsigned due;
    int              addr;
  } ret_t;
  ret_t rets[$];
  longint unsigned last_due = 0;
  longint unsigned bench_cycle = 0;  // read latency counts clock cycles, not local time
  always @(posedge clk) bench_cycle <= bench_cycle + 1;
  bit retire_due = 0;
  int retire_stream;
  longint unsigned seal_lag_max = 0;
  longint unsigned seal_slack_min = 0;  // least margin of a bounded seal to its bound
  longint unsigned seal_wait = 0;
  bit [15:0] retire_slot;
  int retires_below = 0;  // 60 kHz retires with absolute slot bit 15 clear and set
  int retires_above = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_seal_ready    <= 1'b0;
      rd_desc_valid    <= 1'b0;
      rd_blk_req_ready <= 1'b0;
      rd_blk_valid     <= 1'b0;
      rd_free_ready    <= 1'b0;
      rd_void_ready    <= 1'b0;
      void_hold        = 0;
    end else begin
      // retire follows the seal of symbol 13 in the next cycle
      if (retire_due) begin
        if (!rel_retire_valid || rel_retire_stream != retire_stream || rel_retire_slot != retire_slot)
          fail($sformatf(
               "retire missing or wrong for stream %0d slot %0d", retire_stream, retire_slot));
        if (retire_stream % 4 == 2) begin
          if (retire_slot[15]) retires_above++;
          else retires_below++;
        end
        retire_due = 0;
      end else if (rel_retire_valid) begin
        fail("retire without a sealed symbol 13");
      end
      if (rel_retire_valid)
        foreach (retire_q[j])
          if (retire_q[j].stream == rel_retire_stream && retire_q[j].slot == rel_retire_slot)
            retire_q[j].seen = 1;

      // bounds of the tracked seals and their retires
      foreach (track_q[j]) begin
        automatic int si = track_q[j];
        if (syms[si].deadline != 0 && syms[si].seals == 0 && !syms[si].late_seen
            && time_now > syms[si].deadline) begin
          syms[si].late_seen = 1;
          fail($sformatf(
               "stream %0d symbol %0d (release %0d) not sealed by %0d",
               syms[si].stream,
               syms[si].abs_sym,
               syms[si].rel_cycle,
               syms[si].deadline
               ));
        end
      end
      foreach (free_q[j]) begin
        automatic int si = free_q[j].si;
        if (!free_q[j].seen && syms[si].frees < free_q[j].need && time_now > free_q[j].due) begin
          free_q[j].seen = 1;
          fail($sformatf(
               "stream %0d symbol %0d (release %0d), sealed before the far step, not freed by %0d",
               syms[si].stream,
               syms[si].abs_sym,
               syms[si].rel_cycle,
               free_q[j].due
               ));
        end
      end
      foreach (retire_q[j]) begin
        if (!retire_q[j].seen && time_now > retire_q[j].due) begin
          retire_q[j].seen = 1;
          fail($sformatf(
               "no retire of stream %0d slot %0d by %0d",
               retire_q[j].stream,
               retire_q[j].slot,
               retire_q[j].due
               ));
        end
      end

      // A seal-again walks the descriptors of a context sealed with this tag once more,
      // with no credit, and changes nothing. Any other context answers one empty beat.
      if (rd_seal_valid && rd_seal_ready && rd_seal_again) begin
        automatic int ctx = rd_seal_ctx;
        automatic int si = ctx_sym[ctx];
        if (!ctx_sealed[ctx] || ctx_tag[ctx] != rd_seal_tag) begin
          fail($sformatf("seal-again of context %0d tag %0d, which is not sealed with it", ctx,
                         rd_seal_tag));
          desc_q.push_back({12'd0, 1'b1, 1'b1, 80'(rand32())});
        end else begin
          if (si < 0 || !syms[si].held_release)
            fail($sformatf("seal-again of context %0d, whose symbol is not held for its release",
                           ctx));
          else if (rd_seal_release != syms[si].rel_cycle[31:0])
            fail($sformatf("seal-again of stream %0d symbol %0d with release %0d, expected %0d",
                           syms[si].stream, syms[si].abs_sym, rd_seal_release,
                           syms[si].rel_cycle[31:0]));
          if (si >= 0) syms[si].agains++;
          agains++;
          if (ctx_descs[ctx].size() == 0) desc_q.push_back({12'd0, 1'b1, 1'b1, 80'(rand32())});
          foreach (ctx_descs[ctx][k])
            desc_q.push_back({12'd0, 1'b0, k == ctx_descs[ctx].size() - 1, ctx_descs[ctx][k]});
        end
      end

      // seal
      if (rd_seal_valid && rd_seal_ready && !rd_seal_again) begin
        automatic int ctx = rd_seal_ctx;
        automatic int si = drop_find(rd_seal_ctx[9:4], rd_seal_tag, rd_seal_release);
        automatic bit drop = (si >= 0);
        if (!drop) si = find_sym(rd_seal_ctx[9:4], rd_seal_tag, rd_seal_release);
        if (si < 0 && stepped_back) begin
          list_replayed(rd_seal_ctx[9:4], rd_seal_tag);
          si = find_sym(rd_seal_ctx[9:4], rd_seal_tag, rd_seal_release);
        end
        if (si < 0) begin
          fail($sformatf("seal of an unexpected symbol: ctx %0d tag %0d", ctx, rd_seal_tag));
          // answered as an empty context, so the unit does not wait for it
          if (!ctx_sealed[ctx]) begin
            ctx_sealed[ctx] = 1'b1;
            ctx_sym[ctx] = -1;
            ctx_tag[ctx] = rd_seal_tag;
            ctx_descs[ctx].delete();
            desc_q.push_back({12'd0, 1'b1, 1'b1, 80'(rand32())});
          end
        end else begin
          if (rd_seal_tag[3:0] != rd_seal_ctx[3:0]) fail("seal context does not match its tag");
          // A drop seal comes by its bound, in symbol order, with the release of its credit.
          if (drop) begin
            automatic int at = 0;
            automatic bit order_bad = 0;
            if (rd_seal_release != syms[si].drop_field
                && !(syms[si].any_field && rd_seal_release == syms[si].rel_cycle[31:0]))
              fail($sformatf(
                   "stream %0d symbol %0d dropped with release %0d, expected %0d",
                   syms[si].stream,
                   rd_seal_tag,
                   rd_seal_release,
                   syms[si].drop_field
                   ));
            if (time_now - seal_wait <= syms[si].deadline
                && syms[si].deadline - (time_now - seal_wait) < seal_slack_min)
              seal_slack_min = syms[si].deadline - (time_now - seal_wait);
            if (time_now - seal_wait > syms[si].deadline)
              fail($sformatf(
                   "stream %0d symbol %0d dropped %0d cycles after its bound",
                   syms[si].stream,
                   rd_seal_tag,
                   time_now - seal_wait - syms[si].deadline
                   ));
            // the optional ones before it are left behind
            while (drop_q[syms[si].stream][at] != si) begin
              if (syms[drop_q[syms[si].stream][at]].drop_need) begin
                if (!order_bad && !drop_order_seen[syms[si].stream])
                  fail($sformatf(
                       "stream %0d symbol %0d dropped before symbol %0d",
                       syms[si].stream,
                       rd_seal_tag,
                       syms[drop_q[syms[si].stream][at]].abs_sym
                       ));
                order_bad = 1;
                drop_order_seen[syms[si].stream] = 1;
                at++;
              end else begin
                drop_q[syms[si].stream].delete(at);
              end
            end
            drop_q[syms[si].stream].delete(at);
          end
          // A tracked seal carries its own release cycle, or the later one of a seal before
          // it, and comes by its bound in symbol order.
          if (syms[si].tracked && strict_seals) begin
            if (rd_seal_release != syms[si].rel_cycle[31:0]
                && !(seal_rels.exists(rd_seal_release)
                     && $signed(rd_seal_release - syms[si].rel_cycle[31:0]) > 0))
              fail($sformatf(
                   "stream %0d symbol %0d sealed with release %0d, expected %0d",
                   syms[si].stream,
                   rd_seal_tag,
                   rd_seal_release,
                   syms[si].rel_cycle[31:0]
                   ));
            if (syms[si].deadline != 0 && time_now - seal_wait <= syms[si].deadline
                && syms[si].deadline - (time_now - seal_wait) < seal_slack_min)
              seal_slack_min = syms[si].deadline - (time_now - seal_wait);
            if (syms[si].deadline != 0 && time_now - seal_wait > syms[si].deadline)
              fail($sformatf(
                   "stream %0d symbol %0d sealed %0d cycles after its bound",
                   syms[si].stream,
                   rd_seal_tag,
                   time_now - seal_wait - syms[si].deadline
                   ));
            if (syms[si].rel_cycle < track_order[syms[si].stream])
              fail($sformatf(
                   "stream %0d symbol %0d sealed out of symbol order", syms[si].stream, rd_seal_tag));
            track_order[syms[si].stream] = syms[si].rel_cycle;
          end
          // A symbol passed over by a step may carry the later release of the seal before it,
          // and so may one not released or sealed again after a backward step, or sealed
          // after a symbol held across one.
          if (!drop && ((syms[si].passed || syms[si].quiet || syms[si].seals != 0
                         || (stepped_back && seal_rels.exists(rd_seal_release)))
                        ? $signed(rd_seal_release - syms[si].rel_cycle[31:0]) < 0
                        : rd_seal_release != syms[si].rel_cycle[31:0]))
            fail("seal release cycle wrong");
          // A job popped before a backward step may be sealed after it, and is passed over.
          if (time_now < syms[si].rel_cycle - LEAD && !syms[si].passed && !drop)
            fail("seal earlier than release - LEAD");
          // The seal is presented LEAD cycles ahead unless a stall has put the unit behind,
          // or its cycle fell while a forward step left the timeline invalid.
          // In short_run the late symbols wait for a match bank, so their seals lag too,
          // as do those behind the stalls of stall_sweep and stall_span. The queue pops a
          // job every 8 cycles, so the jobs of park_order due a cycle apart lag by 7.
          if (!drop && time_now - seal_wait - (syms[si].rel_cycle - LEAD) > seal_lag_max)
            seal_lag_max = time_now - seal_wait - (syms[si].rel_cycle - LEAD);
          if (stall_len == 0 && test_name != "short_run" && test_name.substr(0, 10) != "short_limit"
              && test_name != "step_queued" && test_name.substr(0, 4) != "stall"
              && test_name != "park_order"
              && !syms[si].passed && syms[si].deadline == 0
              && !(syms[si].rel_cycle - LEAD > pass_lo && syms[si].rel_cycle - LEAD <= pass_new + 200)
              && time_now - seal_wait != syms[si].rel_cycle - LEAD)
            fail($sformatf(
                 "seal of stream %0d symbol %0d presented %0d cycles after release - LEAD",
                 syms[si].stream,
                 rd_seal_tag,
                 time_now - seal_wait - (syms[si].rel_cycle - LEAD)
                 ));
          if (syms[si].seals >= syms[si].seals_hi)
            fail($sformatf(
                 "stream %0d symbol %0d (release %0d) sealed %0d times, at most %0d expected",
                 syms[si].stream,
                 rd_seal_tag,
                 syms[si].rel_cycle,
                 syms[si].seals + 1,
                 syms[si].seals_hi
                 ));
          if (ctx_sealed[ctx]) fail("context sealed while still sealed");
          syms[si].seals++;
          ctx_sealed[ctx] = 1'b1;
          ctx_sym[ctx] = si;
          ctx_tag[ctx] = rd_seal_tag;
          if (syms[si].held_release) begin
            // The walk's seal of a symbol still held for its release keeps what the port
            // will send and the credit that a disable may void.
            automatic bit [31:0] keep_re[] = exp_re[si];
            automatic bit [14:0] keep_beam[] = exp_beam[si];
            automatic bit keep_queued = syms[si].credit_queued;
            automatic int keep_slot = syms[si].credit_slot;
            fill_context(si, ctx);
            exp_re[si] = keep_re;
            exp_beam[si] = keep_beam;
            syms[si].credit_queued = keep_queued;
            syms[si].credit_slot = keep_slot;
          end else begin
            syms[si].seal_at = time_now;
            fill_context(si, ctx);
          end
          if (syms[si].n % 14 == 13) begin
            retire_due = 1;
            retire_stream = syms[si].stream;
            retire_slot = syms[si].abs_slot;
          end
        end
      end
      if (rd_seal_valid && rd_seal_ready && !rd_seal_again) seal_rels[rd_seal_release] = 1'b1;
      if (rd_seal_valid && rd_seal_ready) seal_wait = 0;
      else if (rd_seal_valid) seal_wait++;
      rd_seal_ready <= (rand_range(0, 3) != 0);

      // descriptors
      if (rd_desc_valid && rd_desc_ready) begin
        void'(desc_q.pop_front());
      end
      if (!rd_desc_valid || rd_desc_ready) begin
        if (desc_q.size() > 0 && rand_range(0, 4) != 0) begin
          rd_desc_valid <= 1'b1;
          {rd_desc_credit, rd_desc_empty, rd_desc_last, rd_desc_data} <= desc_q[0];
        end else begin
          rd_desc_valid <= 1'b0;
          {rd_desc_credit, rd_desc_empty, rd_desc_last, rd_desc_data} <= 94'(rand32());
        end
      end

      // block reads return in order after 1 to 3 cycles
      if (rd_blk_req_valid && rd_blk_req_ready) begin
        ret_t r;
        r.due = bench_cycle + rand_range(1, 3);
        if (r.due <= last_due) r.due = last_due + 1;
        last_due = r.due;
        r.addr   = rd_blk_req_addr;
        if (!blk_used[r.addr]) fail($sformatf("read of a free block %0d", r.addr));
        rets.push_back(r);
      end
      rd_blk_req_ready <= (rand_range(0, 4) != 0);
      if (rd_blk_valid && rd_blk_ready) begin
        void'(rets.pop_front());
      end
      // The word just taken has left the queue, so the next one is at its head.
      if (!rd_blk_valid || rd_blk_ready) begin
        if (rets.size() > 0 && rets[0].due <= bench_cycle + 1) begin
          rd_blk_valid <= 1'b1;
          rd_blk_data  <= blk_mem[rets[0].addr];
          rd_blk_next  <= blk_link[rets[0].addr];
        end else begin
          rd_blk_valid <= 1'b0;
        end
      end

      // free
      if (rd_free_valid && rd_free_ready) begin
        automatic int ctx = rd_free_ctx;
        if (!ctx_sealed[ctx]) begin
          fail($sformatf("free of context %0d that is not sealed", ctx));
        end else begin
          if (ctx_sym[ctx] >= 0) begin
            syms[ctx_sym[ctx]].frees++;
            syms[ctx_sym[ctx]].freed_at = time_now;
          end
          ctx_sealed[ctx] = 1'b0;
          for (int k = 0; k < ctx_blocks[ctx].size(); k++) begin
            blk_used[ctx_blocks[ctx][k]] = 1'b0;
            blocks_in_use--;
          end
          ctx_blocks[ctx].delete();
        end
      end
      rd_free_ready <= (rand_range(0, 2) != 0);

      // void notices, and the stream kept busy from W + 3 until its last one is taken
      if (void_hold && (!rd_void_valid || {rd_void_slot, rd_void_stream} != void_data))
        fail("void notice changed before it was taken");
      void_hold = rd_void_valid && !rd_void_ready;
      void_data = {rd_void_slot, rd_void_stream};
      for (int s = 0; s < 64; s++) begin
        if (void_watch[s] && time_now >= void_from[s] && !rel_stream_busy[s]) begin
          fail($sformatf("stream %0d not busy at %0d, %0d cycles after its disable, with %0d void notices to come",
                         s, time_now, time_now - void_from[s] + 3, void_left[s]));
          void_watch[s] = 0;
        end
      end
      if (rd_void_valid && rd_void_ready) take_void(rd_void_slot, rd_void_stream);
      for (int s = 0; s < 64; s++)
        if (void_watch[s] && time_now >= void_from[s] && void_left[s] == 0) void_watch[s] = 0;
      rd_void_ready <= (time_now + 1 < void_hold_until) ? 1'b0 : (void_range(1, 100) <= 50);
    end
  end

  // BEAMFORMER MODEL AND SCOREBOARD
  int                      released = 0;
  int                      exp_late = 0;
  int                      exp_missed = 0;
  int                      exp_passed = 0;
  int                      sb_idx = 0;  // first symbol not yet resolved
  int                      cur = -1;  // symbol on the port
  int                      beat = 0;
  bit                      presented = 0;
  bit                      in_symbol = 0;
  longint unsigned         prev_end = 0;
  int                      stall_left = 0;
  int                      since_stall = 0;
  logic            [127:0] hold_data;
  logic                    hold_pending = 0;
  int                      ev_late = 0;
  int                      ev_missed = 0;
  int                      irq_missed = 0;
  int                      queued_passed = 0;  // sealed before a step passed them over
  int                      step_count[64];  // symbols the last step passed over, per stream
  int                      step_limited = 0;  // steps that passed over more than the limit
  localparam int STEP_MISS_MAX = 65535;  // a step counts at most this many per stream

  // A step counts each stream's symbols it passed over up to the limit, so the rest are
  // taken off the expected totals when the next step comes or the test ends.
  function automatic void close_step_counts();
    for (int s = 0; s < 64; s++) begin
      if (step_count[s] > STEP_MISS_MAX) begin
        exp_missed -= step_count[s] - STEP_MISS_MAX;
        exp_passed -= step_count[s] - STEP_MISS_MAX;
        step_limited++;
      end
      step_count[s] = 0;
    end
  endfunction
  int                      sweep_missed = 0;  // symbols the sweep's stalls must make missed
  bit                      miss_reported = 0;
  localparam int MISS_SLACK = 8;  // cycles through the unit's event queue

  // stall_sweep and stall_span drive bf_tready from a script: low from a symbol's first
  // beat, high until a set number of its beats is left, then low until the stall ends.
  localparam int SCRIPT_OFF = 0;
  localparam int SCRIPT_HOLD = 1;
  localparam int SCRIPT_DRAIN = 2;
  localparam int SCRIPT_STALL = 3;
  int                      script = SCRIPT_OFF;
  longint unsigned         script_drain_at;
  longint unsigned         script_end_at;
  int                      script_left;

  // A symbol never seen on the port must have been unable to start within its window.
  function automatic void resolve_missed(int si);
    longint unsigned earliest = (prev_end + 1 > syms[si].rel_cycle) ? prev_end + 1 : syms[si].rel_cycle;
    if (syms[si].passed) exp_passed++;
    else if (earliest - syms[si].rel_cycle <= syms[si].window)
      fail($sformatf(
           "stream %0d symbol %0d missing from the port (release %0d)",
           syms[si].stream,
           syms[si].abs_sym,
           syms[si].rel_cycle
           ));
    exp_missed++;
    syms[si].resolved = 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bf_tready    <= 1'b0;
      rel_ev_ready <= 1'b0;
    end else begin
      // handshake stability
      if (hold_pending && (!bf_tvalid || bf_tdata !== hold_data))
        fail("bf beat changed before it was taken");
      hold_pending = bf_tvalid && !bf_tready;
      hold_data = bf_tdata;
      if (in_symbol && bf_tready && !bf_tvalid)
        fail("idle cycle inside a symbol while bf_tready is high");

      if (bf_tvalid && !presented) begin
        // the first presentation of a symbol
        automatic int found = -1;
        if (!bf_first) fail("symbol does not begin with bf_first");
        for (int k = sb_idx; k < syms.size(); k++) begin
          if (!syms[k].resolved && syms[k].stream == bf_stream && syms[k].n % 14 == bf_symbol
              && syms[k].n / 14 == bf_slot && syms[k].sfc % 10 == bf_subframe
              && (syms[k].sfc / 10) % 256 == bf_frame) begin
            found = k;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("unexpected symbol on the port, stream %0d", bf_stream));
          $fatal(1, "scoreboard lost");
        end
        // A symbol held for a later release cycle after a backward step is listed ahead of
        // the symbols due first, and they may pass it.
        for (int k = sb_idx; k < found; k++)
          if (!syms[k].resolved && syms[k].rel_cycle <= syms[found].rel_cycle) resolve_missed(k);
        begin
          automatic
          longint unsigned
          expect_at = (prev_end + 1 > syms[found].rel_cycle) ? prev_end + 1 : syms[found].rel_cycle;
          if (time_now != expect_at)
            fail($sformatf(
                 "stream %0d symbol %0d presented at %0d, expected %0d (release %0d)",
                 bf_stream,
                 syms[found].abs_sym,
                 time_now,
                 expect_at,
                 syms[found].rel_cycle
                 ));
          if (expect_at - syms[found].rel_cycle > syms[found].window)
            fail("symbol presented that could not start within its window");
          if (syms[found].passed) fail("symbol presented that a time step passed over");
          if (port_wait[bf_stream]) begin
            port_wait[bf_stream]  = 0;
            port_first[bf_stream] = syms[found].rel_cycle;
          end
          if (time_now > syms[found].rel_cycle) exp_late++;
        end
        cur = found;
        syms[found].shown_at = time_now;
        beat = 0;
        presented = 1;
        syms[found].resolved = 1;
        while (sb_idx < syms.size() && syms[sb_idx].resolved) sb_idx++;
      end

      if (bf_tvalid && bf_tready) begin
        automatic int p = beat / 3;
        automatic int b = beat % 3;
        if (bf_stream != syms[cur].stream || bf_mu != syms[cur].mu) fail("beat stream or mu wrong");
        if (bf_prb != p) fail($sformatf("beat PRB %0d, expected %0d", bf_prb, p));
        if (bf_first != (beat == 0)) fail("bf_first wrong");
        if (bf_tlast != (beat == 3 * syms[cur].nprb - 1)) fail("bf_tlast wrong");
        if (bf_beam != exp_beam[cur][p])
          fail($sformatf("PRB %0d beamId %0h, expected %0h", p, bf_beam, exp_beam[cur][p]));
        for (int re = 0; re < 4; re++) begin
          if (bf_tdata[32*re+:32] != exp_re[cur][p*12+b*4+re])
            fail($sformatf(
                 "stream %0d symbol %0d PRB %0d RE %0d: %08h, expected %08h",
                 bf_stream,
                 syms[cur].abs_sym,
                 p,
                 b * 4 + re,
                 bf_tdata[32*re+:32],
                 exp_re[cur][p*12+b*4+re]
                 ));
        end
        beat++;
        in_symbol = 1;
        if (bf_tlast) begin
          in_symbol = 0;
          presented = 0;
          prev_end  = time_now;
          released++;
          exp_re.delete(cur);
          exp_beam.delete(cur);
          since_stall++;
        end
      end

      // at least the release of each expected symbol must have been seen or its window passed
      while (sb_idx < syms.size() && syms[sb_idx].resolved) sb_idx++;
      while (sb_idx < syms.size() && !presented && !syms[sb_idx].resolved
             && time_now >= syms[sb_idx].rel_cycle + syms[sb_idx].window + 64
             && time_now >= prev_end + 1 + syms[sb_idx].window + 64) begin
        resolve_missed(sb_idx);
        while (sb_idx < syms.size() && syms[sb_idx].resolved) sb_idx++;
      end

      // backpressure
      if (stall_every != 0 && since_stall >= stall_every && in_symbol) begin
        stall_left  = stall_len;
        since_stall = 0;
      end
      if (script == SCRIPT_HOLD && time_now + 1 >= script_drain_at) script = SCRIPT_DRAIN;
      if (script == SCRIPT_DRAIN && in_symbol && 3 * syms[cur].nprb - beat <= script_left)
        script = SCRIPT_STALL;
      if (script == SCRIPT_STALL && time_now + 1 >= script_end_at) script = SCRIPT_OFF;
      if (script == SCRIPT_HOLD || script == SCRIPT_STALL) begin
        bf_tready <= 1'b0;
      end else if (script == SCRIPT_DRAIN) begin
        bf_tready <= 1'b1;
      end else if (stall_left > 0) begin
        stall_left--;
        bf_tready <= 1'b0;
      end else begin
        bf_tready <= (bf_range(1, 100) <= ready_pct);
      end

      // counters
      if (rel_ev_valid && rel_ev_ready) begin
        if (rel_ev_id == REL_LATE_ID) ev_late += rel_ev_inc;
        else if (rel_ev_id == REL_MISSED_ID) ev_missed += rel_ev_inc;
        else fail($sformatf("unknown counter event %0h", rel_ev_id));
        if (rel_ev_inc == 0) fail("counter event of zero");
      end
      if (rel_irq_missed) irq_missed++;
      rel_ev_ready <= (bf_range(0, 3) != 0);
    end
  end

  // MISSED COUNT BOUND
  always @(posedge clk) begin
    if (rst_n && count_bound != 0 && time_now > count_bound) begin
      automatic int seen = ev_missed;
      if (rel_ev_valid && rel_ev_id == REL_MISSED_ID) seen += rel_ev_inc;
      if (seen < exp_missed)
        fail($sformatf(
             "REL_MISSED %0d at %0d, but the step's count of %0d was due", seen, time_now, exp_missed
             ));
      count_bound = 0;
    end
    if (rst_n && miss_due.size() > 0) begin
      automatic int due = 0;
      automatic int seen = ev_missed;
      if (rel_ev_valid && rel_ev_id == REL_MISSED_ID) seen += rel_ev_inc;
      foreach (miss_due[k]) if (miss_due[k] + MISS_SLACK < time_now) due++;
      if (seen < due && !miss_reported) begin
        miss_reported = 1;
        fail($sformatf(
             "REL_MISSED %0d at %0d, but %0d symbols passed over by a step were due",
             seen,
             time_now,
             due
             ));
      end
    end
  end

  // TIME
  always @(posedge clk) begin
    if (rst_n) time_now <= time_now + 1;
  end

  // STIMULUS
  localparam string TESTS[52] = '{
      "single",
      "mixed",
      "b2b",
      "bfp",
      "start",
      "step",
      "step_far",
      "late",
      "late_edge",
      "aslot",
      "short_run",
      "short_limit",
      "short_limit_late",
      "step_sizes",
      "step_queued",
      "step_sealed",
      "step_limit",
      "step_back_far",
      "step_twice",
      "stall_sweep",
      "stall_span",
      "start_unreleased",
      "step_back_replay",
      "step_back_queued",
      "step_back_held",
      "step_early_forward",
      "step_early_back",
      "held_forward",
      "held_forward_far",
      "rows_forward",
      "epoch_drop",
      "epoch_drop_back",
      "walk_step",
      "walk_step_past",
      "far_back_drop",
      "far_back_edge",
      "far_back_keep",
      "far_back_sealed",
      "far_back_walk",
      "walk_forward_partial",
      "disable_count",
      "void_head",
      "void_second",
      "void_busy",
      "void_empty",
      "void_due",
      "void_waiting",
      "park_three",
      "park_void",
      "park_order",
      "park_drop",
      "park_drop_loaded"
  };

  task automatic setup_test();
    ready_pct = 100;
    stall_every = 0;
    stall_len = 0;
    uncompressed_only = 0;
    run_cycles = 200000;
    watchdog_extra = 0;
    strict_seals = 0;
    case (test_name)
      "single": begin
        uncompressed_only = 1;
        run_cycles = 420000;
      end
      "mixed": begin
        ready_pct  = 97;
        run_cycles = 320000;
      end
      "b2b": begin
        run_cycles = 200000;
      end
      "bfp": begin
        ready_pct  = 85;
        run_cycles = 200000;
      end
      "start": begin
        run_cycles = 200000;
      end
      "start_unreleased": begin
        run_cycles = 200000;
      end
      "step_back_replay", "step_back_queued": begin
        run_cycles = 250000;
      end
      "step_back_held": begin
        run_cycles = 150000;
      end
      "step_early_forward", "step_early_back": begin
        run_cycles = 100000;
      end
      "held_forward": begin
        strict_seals = 1;
        run_cycles   = SUBFRAME + 64'd4000 + 64'd100000;
      end
      "held_forward_far", "rows_forward": begin
        strict_seals = 1;
        run_cycles   = 64'd1000 * SUBFRAME + 64'd4000 + 64'd150000;
      end
      "epoch_drop", "epoch_drop_back": begin
        run_cycles = 200000;
      end
      "walk_step", "walk_step_past", "far_back_drop", "far_back_edge", "far_back_keep",
      "far_back_sealed", "far_back_walk": begin
        // local time goes back by the step and runs the walk again on the clock
        strict_seals   = 1;
        run_cycles     = 200000;
        watchdog_extra = WALK_CYCLES + 200000;
      end
      "walk_forward_partial": begin
        strict_seals   = 1;
        run_cycles     = 250000;
        watchdog_extra = 100000;
      end
      "disable_count": begin
        run_cycles = 64'd491520000 + 64'd150000;
      end
      "void_head", "void_second", "void_busy", "void_empty", "void_due": begin
        run_cycles     = 200000;
        watchdog_extra = 100000;
      end
      "void_waiting": begin
        run_cycles     = 200000;
        watchdog_extra = (64'd1 << 20) + 100000;
      end
      "park_three", "park_void", "park_order": begin
        run_cycles     = 200000;
        watchdog_extra = 100000;
      end
      "park_drop", "park_drop_loaded": begin
        run_cycles     = 200000;
        watchdog_extra = DROP_STEP + 100000;
      end
      "step": begin
        run_cycles = 200000;
      end
      "step_far": begin
        run_cycles = 600000;
      end
      "step_queued": begin
        // slow enough that a symbol of stream 2 is still on the port at each step
        ready_pct  = 35;
        run_cycles = 64'd491520 + 64'd300000;
      end
      "step_sealed": begin
        run_cycles = 300000;
      end
      "step_sizes": begin
        // local time passes 1 s and 1 ms of steps, and runs 150,000 cycles more
        run_cycles = 64'd491520000 + 64'd491520 + 64'd150000;
      end
      "step_limit": begin
        run_cycles = STEP_LONG + 64'd150000;
      end
      "step_back_far": begin
        // back 1.5 s and forward to 20,000 cycles short of where local time was
        run_cycles = 64'd200000 - 64'd20000;
      end
      "step_twice": begin
        run_cycles = 64'd3 * STEP_LONG + 64'd491520 - 64'd20600 + 64'd250000;
      end
      "aslot": begin
        run_cycles = 260000;
      end
      "short_run": begin
        // the long symbol leaves about 90 cycles late, so the whole run behind it is late
        ready_pct  = 90;
        run_cycles = 200000;
      end
      "short_limit": begin
        run_cycles = 200000;
      end
      "short_limit_late": begin
        ready_pct  = 90;
        run_cycles = 200000;
      end
      "late": begin
        ready_pct   = 90;
        stall_every = 4;
        stall_len   = 20000;
        run_cycles  = 300000;
      end
      "stall_sweep", "stall_span": begin
        // 33 variants of sweep_span + 1 symbols each. stall_span holds a 3-PRB symbol
        // past the windows of the next three, so dropped symbols sit behind the held
        // one in its own lane.
        sweep_mu   = sweep_arg[0];
        sweep_nprb = (test_name == "stall_span") ? 3 : sweep_arg[1];
        sweep_left = sweep_arg[2];
        sweep_span = (test_name == "stall_span") ? 4 : sweep_arg[3];
        run_cycles = 64'd33 * 64'(sweep_span + 1) * 64'((SYM_MU0 >> sweep_mu) + LONG_CP) + 64'd40000;
      end
      "late_edge": begin
        // stalls that end near the window end of a symbol already queued behind
        ready_pct   = 90;
        stall_every = 5;
        stall_len   = 9000;
        run_cycles  = 300000;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // The first release by the start rule from a start at local time moment, with the
  // symbols before it not released. Those from T_PROC after the start on must be sealed.
  function automatic void restart_first(int s, longint unsigned moment);
    longint unsigned sfc;
    int n;
    first_after(s, moment + START_GAP - 1, sfc, n);
    st_first[s]  = pos_release(s, sfc, n);
    st_moment[s] = moment;
  endfunction

  // Waits for the given number of stream 2 symbols, then loads local time with a step
  // of delta cycles and holds the timeline invalid for 200 cycles, as a re-derivation does.
  // Nothing released may be released again, and the symbols after the step keep their
  // release cycles.
  // Symbols released after the step and before the start gap from the valid edge are
  // passed over. Those queued before the step are missed as well when the step is
  // longer than a symbol.
  task automatic step_time(int symbols, longint signed delta);
    int seen = 0;
    while (seen < symbols) begin
      @(posedge clk);
      if (bf_tvalid && bf_tready && bf_tlast && bf_stream == 6'd2) seen++;
    end
    repeat (1000) @(negedge clk);
    do_step(delta);
  endtask

  // Steps 100 cycles after a symbol of stream 2 reaches the port, while the symbols
  // of the streams released just after it are queued behind it.
  // Steps again, the given number of cycles after the last step's pulse.
  task automatic step_after(int cycles, longint signed delta);
    repeat (cycles - 201) @(negedge clk);
    do_step(delta);
  endtask

  task automatic step_behind(longint signed delta);
    do @(posedge clk); while (!(bf_tvalid && bf_first && bf_stream == 6'd2));
    repeat (100) @(negedge clk);
    do_step(delta);
  endtask

  // STEP REQUESTS
  // Every step is applied by one process (at the end of the module), because a task with
  // timing is expanded at each call, and the model update below would be built once per call.
  longint signed step_delta;
  bit step_busy;

  task automatic do_step(longint signed delta);
    step_delta = delta;
    step_busy = 1'b1;
    wait (!step_busy);
  endtask

  task automatic apply_step(longint signed delta);
    longint unsigned step_at = time_now;
    longint unsigned valid_at = step_at + 64'(delta) + 201;
    bit running[64];
    bit walking[64];
    $display("%0t: step of %0d cycles at local time %0d", $time, delta, step_at);
    close_step_counts();
    for (int s = 0; s < 64; s++) running[s] = st_on[s] && (st_first[s] <= step_at || st_stepped[s]);
    pass_lo  = step_at;
    pass_hi  = step_at + 64'(delta) + 201 + START_GAP;
    pass_new = step_at + 64'(delta);
    // Due cycles still open move with local time, so they keep their distance in clock cycles.
    foreach (miss_due[k]) miss_due[k] = miss_due[k] + 64'(delta);
    foreach (track_q[j])
      if (syms[track_q[j]].seals == 0)
        syms[track_q[j]].deadline += 64'(delta);
    foreach (retire_q[j]) if (!retire_q[j].seen) retire_q[j].due += 64'(delta);
    foreach (free_q[j]) if (!free_q[j].seen) free_q[j].due += 64'(delta);
    // A symbol sealed before the step whose seal comes again after the timeline is valid
    // is sealed again, and must be when data can reach it after the step.
    if (delta < 0) stepped_back = 1;
    foreach (syms[k]) begin
      if (syms[k].dropped) begin
        continue;
      end else if (syms[k].seals != 0) begin
        syms[k].seals_hi = syms[k].seals;
        syms[k].seals_lo = syms[k].seals;
        syms[k].free_open = (syms[k].frees < syms[k].seals);
        if (syms[k].rel_cycle >= pass_new + 200 + LEAD) syms[k].seals_hi++;
        if (syms[k].rel_cycle >= pass_new + T_PROC) syms[k].seals_lo++;
      end else if (delta < 0 && syms[k].rel_cycle - LEAD <= step_at
                   && syms[k].rel_cycle >= pass_new + 200 + LEAD) begin
        // Its job left before the step and can still be sealed late, so its seal
        // cycle coming again may seal it once more.
        syms[k].seals_hi++;
      end
    end
    foreach (syms[k]) begin
      if (!syms[k].resolved && syms[k].rel_cycle > pass_lo && syms[k].rel_cycle < pass_hi) begin
        if (test_name == "step_sealed" && !syms[k].passed)
          miss_due.push_back(count_due(syms[k].rel_cycle));
        if (!syms[k].passed) step_count[syms[k].stream]++;
        syms[k].passed = 1;
        if (syms[k].seals != 0) queued_passed++;
      end
    end
    // A release sealed before a backward step that the window does not pass over waits in
    // the unit for its cycle on the new timeline. One of a step back of 2^29 cycles or
    // more is dropped, and the walk releases it again with the data sealed then.
    if (delta < 0 && delta > -(64'sd1 << 29))
      foreach (syms[k])
        if (syms[k].seals != 0 && !syms[k].resolved && !syms[k].passed && !syms[k].dropped
            && !syms[k].quiet && syms[k].rel_cycle - LEAD <= step_at)
          syms[k].held_release = 1;
    gone_from = (delta > 0) ? step_at : 0;
    gone_to   = (delta > 0) ? valid_at : 0;
    foreach (syms[k]) mark_gone(k);
    // The first unreleased symbol is found as for a forward step, or from local time at the
    // step for a stream that is not running.
    // A stream walks while its place is still ahead of the walk's next symbol.
    for (int s = 0; s < 64; s++) begin
      automatic longint unsigned sfc;
      automatic int n;
      walking[s] = 0;
      if (st_on[s] && st_walk[s]) begin
        first_after(s, step_at, sfc, n);
        walking[s] = pos_release(s, sfc, n) < st_place[s];
      end
    end
    if (delta <= -DROP_STEP) begin
      // The data held for a release across an earlier step is dropped, and the symbol is
      // released with the data sealed after this one.
      foreach (syms[k]) if (syms[k].held_release && !syms[k].resolved) syms[k].held_release = 0;
      for (int s = 0; s < 64; s++) begin
        if (st_on[s]) begin
          automatic longint unsigned upto = step_at;
          if (running[s]) begin
            if (st_upto[s] > upto) upto = st_upto[s];
            if (st_restart[s] > upto + 1) upto = st_restart[s] - 1;
          end
          drop_set(s, upto, walking[s], step_at, pass_new, valid_at,
                   walking[s] ? SEAL_BOUND_WALK : SEAL_BOUND);
        end
      end
    end
    // A forward step passes over the seals of the set of each stream. A stream not yet
    // running starts again by the start rule from the valid edge. A step that lands where
    // the stream no longer waits for its place ends the walk.
    for (int s = 0; s < 64; s++) begin
      if (st_on[s] && delta > 0) begin
        automatic longint unsigned bound =
            (walking[s] && st_place[s] < valid_at + START_GAP) ? SEAL_BOUND_WALK : SEAL_BOUND;
        track_order[s] = 0;
        if (strict_seals && !running[s]) begin
          restart_first(s, valid_at);
          track_set(s, step_at, valid_at, bound);
        end else begin
          // the symbols an earlier step passed over do not count as unreleased
          automatic longint unsigned upto = (st_upto[s] > step_at) ? st_upto[s] : step_at;
          if (st_restart[s] > upto + 1) upto = st_restart[s] - 1;
          if (walking[s]) track_walk(s, step_at, valid_at, bound);
          track_set(s, upto, valid_at, bound);
        end
      end
      if (running[s] && st_upto[s] < step_at) st_upto[s] = step_at;
      st_stepped[s] = running[s];
      // a backward step that leaves the place ahead starts a walk up to it
      if (running[s]) begin
        automatic longint unsigned sfc;
        automatic int n;
        first_after(s, st_upto[s], sfc, n);
        st_place[s] = pos_release(s, sfc, n);
        st_walk[s]  = pos_release(s, sfc, n) > valid_at + START_GAP;
      end
    end
    // Whole subframes far from both ends are passed over in bulk, so the list need
    // not walk a long step one symbol per cycle. The 20 symbols after the list's end
    // and the set up to the last symbol of its fourth slot, which may hold data, and the
    // last subframe before the restart are listed.
    for (int s = 0; s < 64; s++) begin
      if (st_on[s]) begin
        automatic int mu = s % 4;
        if (delta > longint'(2 * SUBFRAME))
          for (int k = 0; next_release(s) < pass_hi && (k < 20 || next_release(s) <= track_last[s]);
               k++)
            list_next(s);
        bulk_lo[s].push_back(next_release(s));
        while (epoch + (st_sfc[s] + 2) * SUBFRAME + sym_offset(mu, st_n[s]) - st_lat[s] + 20000
               < pass_hi) begin
          st_sfc[s]++;
          if (running[s] || !strict_seals) begin
            exp_missed += 14 << mu;
            exp_passed += 14 << mu;
            step_count[s] += 14 << mu;
          end
        end
        bulk_hi[s].push_back(next_release(s));
      end
    end
    foreach (syms[k]) syms[k].seals_prev = syms[k].seals;
    foreach (port_wait[s]) port_wait[s] = st_on[s];
    // The end of the last symbol keeps its distance in clock cycles.
    if (delta < 0) begin
      prev_end = (prev_end > 64'(-delta)) ? prev_end + 64'(delta) : 64'd0;
      listed_at_back = syms.size();
    end
    time_valid = 1'b0;
    time_now = time_now + 64'(delta);
    time_step_size = 64'(delta);
    time_step_stb = 1'b1;
    @(negedge clk);
    time_step_stb = 1'b0;
    repeat (200) @(negedge clk);
    time_valid = 1'b1;
  endtask

  // A stream disabled at W releases the symbols released by W + LEAD + 2 in full, and no
  // later one is released or counted. The symbols an earlier step passed over are still
  // counted. The flush frees the contexts of the rest, so their seals may come or not.
  function automatic void disable_marks(int s, longint unsigned write_at);
    foreach (syms[k]) begin
      if (syms[k].stream == s && syms[k].rel_cycle > write_at + LEAD + 2 && !syms[k].dropped)
      begin
        if (syms[k].seals_lo > syms[k].seals) syms[k].seals_lo = syms[k].seals;
        if (!syms[k].passed) begin
          syms[k].resolved = 1;
          syms[k].quiet    = 1;
        end
      end
    end
  endfunction

  // A write at W that clears the enable of the stream.
  task automatic disable_stream(int s);
    longint unsigned write_at;
    @(negedge clk);
    write_at = time_now;
    $display("%0t: stream %0d disabled at local time %0d", $time, s, write_at);
    st_on[s] = 1'b0;
    void_expect(s, write_at);
    disable_marks(s, write_at);
    @(negedge clk);
    cfg_stream_dl_en[s] = 1'b0;
  endtask

  // Steps back by 34,000 cycles 300 cycles before a sealed release of the stream, which
  // then waits in the unit for its cycle on the new timeline, and disables the stream
  // 2,000 cycles after the timeline is valid again, or at exactly 514 cycles before that
  // release. Void ready is held low for the given cycles from the write.
  int held_si = -1;
  task automatic disable_held(int stream, int hold, bit due);
    step_sealed_symbol(stream, 300, -34000);
    held_si = sealed_at_step;
    if (due) while (time_now + LEAD + 3 < syms[held_si].rel_cycle) @(negedge clk);
    else repeat (2000) @(negedge clk);
    void_hold_until = time_now + 1 + 64'(hold);
    disable_stream(stream);
  endtask

  // Steps 100 cycles after the seal of a symbol of stream 2 once four of its symbols have
  // been sent. The streams with longer latencies have their symbols of that air time
  // sealed and not yet released, so each of them holds one across the step.
  int park_si[$];  // symbols held across the step
  longint unsigned park_write = 0;  // local time of the disable or the second step
  task automatic park_step(longint signed delta);
    int seen = 0;
    int si = -1;
    while (seen < 4) begin
      @(posedge clk);
      if (bf_tvalid && bf_tready && bf_tlast && bf_stream == 6'd2) seen++;
    end
    while (si < 0) begin
      @(negedge clk);
      si = next_sym_after(2, time_now + LEAD + 200);
    end
    while (time_now < syms[si].rel_cycle - LEAD + 100) @(negedge clk);
    do_step(delta);
    park_si.delete();
    foreach (syms[k]) if (syms[k].held_release && !syms[k].resolved) park_si.push_back(k);
  endtask

  // Holds the port from the first beat of a long symbol of the held stream, so its walk
  // keeps its bank. The loader alternates banks, so after the next symbol of the stream to
  // disable the job of the one after waits at the loader's input for that bank. Steps back
  // 2^20 cycles 20 cycles after that job's seal cycle, while the symbol before it is still
  // held as the second entry, which the held symbol's 360 beats would soon make miss its
  // window. The third symbol of the held stream is held, so that job's symbol has no long
  // cyclic prefix. The stream is disabled 2,000 cycles after the valid edge
  // and the port is freed 1,000 cycles after the write. The waiting job must be dropped
  // without a seal and without keeping the stream busy.
  int wait_si = -1;
  int wait_walk_si = -1;
  bit wait_idle_seen = 0;  // the stream fell idle while the port was still held
  function automatic int next_sym_after(int s, longint unsigned after);
    int best = -1;
    foreach (syms[k])
      if (syms[k].stream == s && syms[k].rel_cycle > after
          && (best < 0 || syms[k].rel_cycle < syms[best].rel_cycle))
        best = k;
    return best;
  endfunction
  task automatic disable_waiting(int held, int stream);
    int seen = 0;
    longint unsigned held_at;
    longint unsigned write_at;
    while (seen < 3) begin
      @(posedge clk);
      if (bf_tvalid && bf_tready && bf_tlast && bf_stream == 6'(held)) seen++;
    end
    do @(posedge clk); while (!(bf_tvalid && bf_first && bf_stream == 6'(held)));
    stall_left = 1 << 30;
    held_at = time_now;
    do begin
      @(negedge clk);
      wait_walk_si = next_sym_after(stream, held_at);
      if (wait_walk_si >= 0) wait_si = next_sym_after(stream, syms[wait_walk_si].rel_cycle);
    end while (wait_si < 0);
    while (time_now + LEAD < syms[wait_si].rel_cycle + 20) @(negedge clk);
    if (syms[wait_walk_si].seals == 0 || syms[wait_si].seals != 0)
      fail($sformatf("test setup: releases %0d and %0d of stream %0d sealed %0d and %0d times, expected a sealed one and a waiting job",
                     syms[wait_walk_si].rel_cycle, syms[wait_si].rel_cycle, stream,
                     syms[wait_walk_si].seals, syms[wait_si].seals));
    do_step(-(64'sd1 << 20));
    repeat (2000) @(negedge clk);
    write_at = time_now;
    disable_stream(stream);
    if (syms[wait_si].seals != 0) fail("test setup: the waiting job was sealed before the disable");
    while (time_now < write_at + 1000) begin
      @(negedge clk);
      if (time_now >= write_at + 3 && void_left[stream] == 0 && !rel_stream_busy[stream])
        wait_idle_seen = 1;
    end
    stall_left = 0;
  endtask

  // Writes the epoch delta cycles later with the access phase at local time W. The streams
  // of entry e are disabled as by a disabling write at W + 3e, the timeline is invalid for
  // 200 cycles while the counters are derived, and every stream is enabled again 12,336
  // clock cycles after W, from where it starts on the new grid by the start rule.
  localparam longint unsigned EPOCH_ENABLE = 12336;
  localparam int ENTRIES = 16;
  task automatic do_epoch(longint signed delta);
    longint unsigned write_at = time_now;
    longint unsigned write_cycle = bench_cycle;
    bit was_on[64];
    $display("%0t: epoch moved by %0d cycles at local time %0d", $time, delta, write_at);
    for (int s = 0; s < 64; s++) begin
      was_on[s] = st_on[s];
      st_on[s]  = 1'b0;
      if (was_on[s]) disable_marks(s, write_at + 64'(3 * (s / 4)));
    end
    for (int e = 0; e < ENTRIES; e++) begin
      repeat ((e == 0) ? 1 : 3) @(negedge clk);
      if (e == 0) begin
        epoch = epoch + 64'(delta);
        time_valid = 1'b0;
      end
      for (int mu = 0; mu < 4; mu++) if (was_on[e*4+mu]) cfg_stream_dl_en[e*4+mu] = 1'b0;
    end
    repeat (200 - 3 * (ENTRIES - 1)) @(negedge clk);
    time_valid = 1'b1;
    while (bench_cycle < write_cycle + EPOCH_ENABLE) @(negedge clk);
    for (int s = 0; s < 64; s++) begin
      if (was_on[s]) begin
        enable_stream(s, st_lat[s], st_nprb[s], 0, 0, 1);
        st_stepped[s] = 1'b0;
        st_walk[s]    = 1'b0;
        port_wait[s]  = 1'b1;
      end
    end
  endtask

  // Steps while a sealed symbol of the stream waits lead cycles before its release, or with
  // gone set, one whose seal the last step passed, so it must not have been sealed.
  task automatic step_ahead(int stream, int lead, longint signed delta, bit gone = 0);
    int queued = -1;
    while (queued < 0) begin
      @(negedge clk);
      foreach (syms[k]) begin
        if (!syms[k].resolved && syms[k].stream == stream
            && syms[k].rel_cycle == time_now + 64'(lead))
          queued = k;
      end
    end
    if (gone && !syms[queued].gone)
      fail("test setup: the last step did not pass the symbol's seal");
    if (gone && syms[queued].seals != 0) fail("symbol sealed after a step passed its seal");
    if (!gone && syms[queued].seals == 0) fail("test setup: the symbol is not sealed at the step");
    do_step(delta);
    if (!syms[queued].passed) fail("test setup: the symbol is not passed over");
  endtask

  // A symbol of the stream is held from its first beat. The beats of the stall's
  // second part end so that sweep_left beats are left when the stall ends, at
  // offset cycles from the release cycle of the symbol two after the held one. The
  // symbol between them is missed when its window has passed by then, and the one
  // after it must start as soon as the held one ends.
  task automatic sweep_variant(int stream, int offset);
    int mu = stream % 4;
    int held = -1;
    int n;
    int last_len;
    longint unsigned next_release;
    while (held < 0) begin
      @(negedge clk);
      if (presented && syms[cur].stream == stream) held = cur;
    end
    script = SCRIPT_HOLD;
    n = syms[held].n;
    next_release = syms[held].rel_cycle;
    for (int k = 0; k < sweep_span; k++) next_release += 64'(sym_len(mu, (n + k) % (14 << mu)));
    script_end_at = next_release + 64'(offset);
    script_left = sweep_left;
    script_drain_at = script_end_at - 64'd16 - 64'(3 * sweep_nprb - sweep_left);
    // The last symbol between them can start at held's end plus one, the next release
    // plus offset plus sweep_left, and must start no later than its release plus the
    // nominal length. Its own length ends at the next release. Those before it are
    // missed.
    last_len = sym_len(mu, (n + sweep_span - 1) % (14 << mu));
    sweep_missed += sweep_span - 2;
    if (sweep_left + offset + last_len - (SYM_MU0 >> mu) > 0) sweep_missed++;
    while (time_now < next_release + 64'd3000) @(posedge clk);
    if (script != SCRIPT_OFF) fail("test setup: the sweep stall did not run");
  endtask

  // Steps while the job of a symbol of the stream waits lead cycles before its seal,
  // once four symbols of the stream have been sent.
  task automatic step_queued_job(int stream, int lead, longint signed delta);
    int queued = -1;
    int seen = 0;
    while (seen < 4) begin
      @(posedge clk);
      if (bf_tvalid && bf_tready && bf_tlast && bf_stream == 6'(stream)) seen++;
    end
    while (queued < 0) begin
      @(negedge clk);
      foreach (syms[k]) begin
        if (!syms[k].resolved && syms[k].stream == stream && syms[k].seals == 0
            && syms[k].rel_cycle == time_now + 64'(LEAD + lead))
          queued = k;
      end
    end
    do_step(delta);
    if (syms[queued].seals != 0) fail("test setup: the queued symbol was sealed before the step");
  endtask

  // Holds the port from the first beat of a symbol of stream 2 after the second one,
  // and steps the given cycles after its release.
  task automatic step_held(int hold, int after, longint signed delta);
    int seen = 0;
    longint unsigned release_at;
    while (seen < 2) begin
      @(posedge clk);
      if (bf_tvalid && bf_first && bf_stream == 6'd2) seen++;
    end
    stall_left = hold;
    release_at = time_now;
    while (time_now < release_at + 64'(after)) @(negedge clk);
    do_step(delta);
  endtask

  // Steps 2,000 cycles after the stream's enable, before its first release. The stream
  // starts again from the valid edge, and the symbols before its new first release are
  // not released and not counted, but sealed once when data can reach them since the enable.
  task automatic step_before_start(int stream, longint signed delta);
    longint unsigned sfc;
    int n;
    longint unsigned moment;
    int mu = stream % 4;
    while (time_now < st_moment[stream] + 2000) @(negedge clk);
    moment = time_now + 64'(delta) + 201;
    sym_at(moment, mu, sfc, n);
    while (epoch + sfc * SUBFRAME + sym_offset(mu, n) - st_lat[stream] < moment + START_GAP) begin
      n++;
      if (n == (14 << mu)) begin
        n = 0;
        sfc++;
      end
    end
    st_first[stream] = epoch + sfc * SUBFRAME + sym_offset(mu, n) - st_lat[stream];
    do_step(delta);
    foreach (syms[k]) begin
      if (syms[k].stream == stream && syms[k].rel_cycle < st_first[stream] && !syms[k].dropped)
      begin
        if (syms[k].passed) step_count[stream]--;
        syms[k].passed = 0;
        syms[k].quiet = 1;
        syms[k].resolved = 1;
        if (syms[k].seals == 0) begin
          syms[k].seals_lo = (syms[k].rel_cycle >= st_moment[stream] + T_PROC) ? 1 : 0;
          syms[k].seals_hi = 1;
        end
      end
    end
  endtask

  // Steps 2,000 cycles after the stream's enable, while its first release is still ahead
  // and no symbol after the enable has been sealed.
  task automatic step_held_start(int stream, longint signed delta);
    while (time_now < st_moment[stream] + 2000) @(negedge clk);
    do_step(delta);
  endtask

  // Steps once four symbols of the stream have been sent, lead cycles before the release of
  // a symbol that is already sealed.
  int sealed_at_step = -1;
  task automatic step_sealed_symbol(int stream, int lead, longint signed delta);
    int seen = 0;
    while (seen < 4) begin
      @(posedge clk);
      if (bf_tvalid && bf_tready && bf_tlast && bf_stream == 6'(stream)) seen++;
    end
    while (sealed_at_step < 0) begin
      @(negedge clk);
      foreach (syms[k])
        if (!syms[k].resolved && syms[k].stream == stream
            && syms[k].rel_cycle == time_now + 64'(lead))
          sealed_at_step = k;
    end
    if (syms[sealed_at_step].seals == 0) fail("test setup: the symbol is not sealed at the step");
    do_step(delta);
  endtask

  // Steps back 34,000 cycles, then forward by a few thousand cycles 100 cycles before the
  // seal of a symbol of the walk, so its seal is passed over and the next one's is not.
  int partial_passed = -1;
  int partial_ahead = -1;
  task automatic walk_forward_small(longint signed forward);
    longint unsigned sfc;
    int n;
    longint unsigned passed_rel;
    step_time(4, -34000);
    first_after(6'd2, time_now + 3000 + LEAD, sfc, n);
    passed_rel = pos_release(6'd2, sfc, n);
    if (!st_walk[2] || passed_rel + 2 * 64'(SYM_MU0 >> 2) + START_GAP > st_place[2])
      fail("test setup: the forward step does not fall early in the walk");
    while (time_now < passed_rel - LEAD - 100) @(negedge clk);
    do_step(forward);
    partial_passed = find_by_rel(6'd2, passed_rel);
    pos_next(2, sfc, n);
    partial_ahead = find_by_rel(6'd2, pos_release(6'd2, sfc, n));
  endtask

  // Steps forward by a second and disables the stream 2,000 cycles after the step, while
  // its restart is still ahead. Every symbol the step passed over must still be counted
  // by the bound of a step's count.
  task automatic disable_after_step(int stream, longint signed delta);
    step_time(4, delta);
    count_bound = pass_new + COUNT_DELAY + MISS_SLACK;
    repeat (2000 - 201 - 1) @(negedge clk);
    disabled_count = step_count[stream];
    disable_stream(stream);
    $display("%0t: REL_MISSED %0d of %0d at the disable", $time, ev_missed, exp_missed);
  endtask

  // After four symbols of stream 2, the epoch is written 50 cycles before the next seal of
  // stream 2, while its job waits in its slot, and 2,000 cycles after stream 9 is enabled
  // with its first symbol 3,500 cycles after the enable.
  task automatic epoch_under_traffic(longint signed delta);
    int seen = 0;
    longint unsigned write_at;
    longint unsigned enable_at;
    longint unsigned first_rel;
    longint unsigned sfc;
    int n;
    while (seen < 4) begin
      @(posedge clk);
      if (bf_tvalid && bf_tready && bf_tlast && bf_stream == 6'd2) seen++;
    end
    first_after(6'd2, syms[cur].rel_cycle, sfc, n);
    write_at  = pos_release(6'd2, sfc, n) - LEAD - 50;
    enable_at = write_at - 2000;
    first_rel = enable_at + 3500;
    sym_at(first_rel + 1500, 1, sfc, n);
    if (epoch + sfc * SUBFRAME + sym_offset(1, n) < first_rel + 1500) pos_next(1, sfc, n);
    enable_stream(6'd9, int'(epoch + sfc * SUBFRAME + sym_offset(1, n) - first_rel), 24, enable_at);
    while (time_now < write_at) @(negedge clk);
    do_epoch(delta);
  endtask

  // Every symbol of the replay walk from T_PROC after its start on must be sealed once,
  // also past the one whose 16-bit absolute number is the place's.
  function automatic void check_replays(int s, longint unsigned lo, longint unsigned hi,
                                        bit [15:0] place, bit alias_needed);
    longint unsigned sfc;
    int n;
    int checked = 0;
    int after_alias = 0;
    first_after(s, lo - 1, sfc, n);
    while (pos_release(s, sfc, n) <= hi) begin
      automatic int si = find_by_rel(s, pos_release(s, sfc, n));
      if (si < 0 || syms[si].seals != 1)
        fail($sformatf(
             "stream %0d symbol at release %0d not sealed once in the replay walk",
             s,
             pos_release(s, sfc, n)
             ));
      if (after_alias > 0 || 16'(abs_slot_of(sfc, s % 4, n) * 14 + n % 14) == place) after_alias++;
      checked++;
      pos_next(s % 4, sfc, n);
    end
    $display("%0t: %0d symbols of the replay walk checked, %0d from the place's number on", $time,
             checked, after_alias);
    if (alias_needed && after_alias < 2)
      fail("test setup: the replay walk did not pass the place's number");
  endfunction

  // Steps stream 2 back by the given cycles, lets the replay walk run, then steps forward to
  // land the given cycles from the place's release cycle (its first unreleased symbol).
  // After WALK_BACK the walk runs past the symbol whose 16-bit absolute number is the place's.
  localparam longint WALK_BACK = 64'd1171 * SUBFRAME;  // 65,576 symbols at 60 kHz
  localparam int WALK_CYCLES = 400000;  // 45 symbols, past the 40th
  longint unsigned walk_place;
  localparam int BACK_PLAIN = 0;  // 1,000 cycles after a symbol of the stream ends
  localparam int BACK_SEALED = 1;  // 300 cycles before the release of a sealed symbol
  localparam int BACK_WALKING = 2;  // 1,000 cycles after a release of a walk 200,000 cycles back
  localparam longint FIRST_BACK = 200000;  // about 23 symbols at 60 kHz
  task automatic walk_then_step(longint signed land, longint signed back = WALK_BACK,
                                int how = BACK_PLAIN);
    longint unsigned sfc;
    int n;
    longint unsigned back_valid;
    if (how == BACK_PLAIN) begin
      step_time(4, -back);
    end else if (how == BACK_SEALED) begin
      step_sealed_symbol(6'd2, 300, -back);
    end else begin
      step_time(4, -FIRST_BACK);
      first_after(6'd2, time_now + 10000, sfc, n);
      while (time_now < pos_release(6'd2, sfc, n) + 1000) @(negedge clk);
      if (!st_walk[2] || pos_release(6'd2, sfc, n) + 20 * 64'(SYM_MU0 >> 2) > st_place[2])
        fail("test setup: the far step does not come early in the walk");
      do_step(-back);
    end
    back_valid = time_now;
    first_after(6'd2, st_upto[2], sfc, n);
    walk_place = pos_release(6'd2, sfc, n);
    repeat (WALK_CYCLES) @(negedge clk);
    check_replays(6'd2, back_valid + T_PROC, time_now - 600,
                  16'(abs_slot_of(sfc, 2, n) * 14 + n % 14), back == WALK_BACK);
    do_step(longint'(walk_place) + land - longint'(time_now));
  endtask

  // Enables a stream the given cycles before the release of its symbol about ahead cycles on.
  task automatic enable_before(int stream, int latency, int nprb, int ahead, int early);
    longint unsigned sfc;
    int n;
    longint unsigned air;
    sym_at(time_now + 64'(ahead), stream % 4, sfc, n);
    air = epoch + sfc * SUBFRAME + sym_offset(stream % 4, n);
    enable_stream(stream, latency, nprb, air - 64'(latency) - 64'(early));
  endtask

  task automatic enable_streams();
    case (test_name)
      "single": enable_stream(6'd2, 2000, 273);  // entry 0, 60 kHz
      "b2b": begin
        // the second release starts exactly as the first symbol's last beat leaves
        enable_stream(6'd1, 2000, 273);
        enable_stream(6'd5, 2000 - 819, 273);
        enable_stream(6'd9, 2000 - 2 * 819, 200);
      end
      "bfp": begin
        enable_stream(6'd2, 1500, 100);
        enable_stream(6'd21, 2500, 273);
      end
      "start": begin
        // releases exactly on and one cycle short of the start gap
        longint unsigned sfc;
        int n;
        longint unsigned first_air;
        sym_at(time_now + 20000, 2, sfc, n);
        first_air = epoch + sfc * SUBFRAME + sym_offset(2, n);
        enable_stream(6'd6, 1700, 50, first_air - 1700 - START_GAP + 1);
        enable_stream(6'd2, 1500, 50, first_air - 1500 - START_GAP);
        enable_stream(6'd9, 2500, 100);
        // a latency of more than a subframe, so the start search jumps whole subframes
        enable_stream(6'd17, 600123, 10);
      end
      "start_unreleased": begin
        // Enables 3,000 to 3,900 cycles before a release, so the first symbol that can
        // hold data after the enable is not released and must still be sealed.
        enable_before(6'd2, 1000, 12, 20000, 3500);
        enable_before(6'd9, 2000, 24, 60000, 3000);
        enable_before(6'd12, 3300, 40, 100000, 3900);
      end
      "step_back_replay": begin
        // Back by 34,000 cycles 1,000 cycles after a release, so the symbols released
        // just before the step come again with their data windows open.
        enable_stream(6'd2, 1000, 24);
        enable_stream(6'd9, 2600, 50);
        step_time(4, -34000);
      end
      "step_back_queued": begin
        // Back by 34,000 cycles 20 cycles before a seal of stream 2, while its job waits
        // in the queue, so the symbols before it must still be sealed again.
        enable_stream(6'd2, 1000, 24);
        enable_stream(6'd9, 2600, 50);
        step_queued_job(6'd2, 20, -34000);
      end
      "step_back_held": begin
        // Back by 5,000 cycles 1,000 cycles after a release of stream 2 whose first beat
        // the beamformer holds for 6,000 cycles, so its seal comes again while its context
        // is still sealed and read.
        enable_stream(6'd2, 1000, 200);
        step_held(6000, 1000, -5000);
      end
      "step_early_forward": begin
        // the first release 4,100 cycles after the enable, no longer released after the step
        enable_before(6'd2, 1000, 24, 20000, 4100);
        step_before_start(6'd2, 492);
      end
      "step_early_back": begin
        // a symbol released 3,000 cycles after the enable, before the start gap ends
        enable_before(6'd2, 1000, 24, 20000, 3000);
        step_before_start(6'd2, -492);
      end
      "held_forward": begin
        // first symbol 3,500 cycles after the enable, stepped over by a subframe and 4,000
        // cycles before its seal, so the seals of the set all fall before the valid edge
        enable_before(6'd2, 1000, 24, 20000, 3500);
        step_held_start(6'd2, longint'(SUBFRAME) + 4000);
      end
      "held_forward_far": begin
        enable_before(6'd2, 1000, 24, 20000, 3500);
        step_held_start(6'd2, 64'd1000 * SUBFRAME + 4000);
      end
      "rows_forward": begin
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd9, 2600, 50);
        enable_stream(6'd12, 3300, 40);
        step_time(4, 64'd1000 * SUBFRAME);
      end
      "epoch_drop": begin
        enable_stream(6'd2, 2000, 40);
        epoch_under_traffic(3000);
      end
      "epoch_drop_back": begin
        enable_stream(6'd2, 2000, 40);
        epoch_under_traffic(-2000);
      end
      "walk_step": begin
        // lands 4 symbols and 1,000 cycles before the place
        enable_stream(6'd2, 2000, 40);
        walk_then_step(-(4 * (SYM_MU0 >> 2) + 1000));
      end
      "walk_step_past": begin
        // lands 3 symbols and 1,000 cycles after the place
        enable_stream(6'd2, 2000, 40);
        walk_then_step(3 * (SYM_MU0 >> 2) + 1000);
      end
      "far_back_drop": begin
        // The walk cannot reach a place 2^29 cycles ahead in simulation, so a forward step
        // lands 4 symbols and 1,000 cycles before it, as in walk_step.
        enable_stream(6'd2, 2000, 40);
        walk_then_step(-(4 * (SYM_MU0 >> 2) + 1000), DROP_STEP + 1);
      end
      "far_back_edge": begin
        enable_stream(6'd2, 2000, 40);
        walk_then_step(-(4 * (SYM_MU0 >> 2) + 1000), DROP_STEP);
      end
      "far_back_keep": begin
        enable_stream(6'd2, 2000, 40);
        walk_then_step(-(4 * (SYM_MU0 >> 2) + 1000), DROP_STEP - 1);
      end
      "far_back_sealed": begin
        enable_stream(6'd2, 2000, 40);
        walk_then_step(-(4 * (SYM_MU0 >> 2) + 1000), DROP_STEP + 1, BACK_SEALED);
      end
      "far_back_walk": begin
        enable_stream(6'd2, 2000, 40);
        walk_then_step(-(4 * (SYM_MU0 >> 2) + 1000), DROP_STEP + 1, BACK_WALKING);
      end
      "walk_forward_partial": begin
        enable_stream(6'd2, 2000, 40);
        walk_forward_small(3000);
      end
      "disable_count": begin
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd9, 2600, 50);
        disable_after_step(2, 491520000);
      end
      "void_head": begin
        full_stream[2] = 1;
        enable_stream(6'd2, 2000, 60);
        disable_held(2, 0, 0);
      end
      "void_busy": begin
        full_stream[2] = 1;
        enable_stream(6'd2, 2000, 60);
        disable_held(2, 3000, 0);
      end
      "void_second", "void_empty", "void_due": begin
        // stream 6 releases 100 cycles ahead of stream 2 in every 60 kHz symbol
        if (test_name == "void_empty") empty_stream[2] = 1;
        else full_stream[2] = 1;
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd6, 2100, 20);
        disable_held(2, 0, test_name == "void_due");
      end
      "park_three": begin
        // entries 0 to 2 at 60 kHz hold a symbol each, and entry 8 starts after the step
        enable_stream(6'd2, 1000, 6);
        enable_stream(6'd6, 1030, 6);
        enable_stream(6'd10, 1060, 6);
        park_step(-54000);
        enable_stream(6'd34, 2100, 12);
      end
      "park_void": begin
        full_stream[2] = 1;
        enable_stream(6'd2, 1000, 6);
        enable_stream(6'd6, 1030, 6);
        park_step(-54000);
        enable_stream(6'd34, 2100, 12);
        repeat (2000) @(negedge clk);
        park_write = time_now + 1;
        disable_stream(2);
      end
      "park_order": begin
        // stream 34 releases one cycle after stream 2 and stream 38 one before stream 6
        enable_stream(6'd2, 1000, 6);
        enable_stream(6'd6, 1100, 6);
        park_step(-54000);
        enable_stream(6'd34, 999, 6);
        enable_stream(6'd38, 1101, 6);
      end
      "park_drop", "park_drop_loaded": begin
        // back to 4 symbols and 1,000 cycles before the held symbol of stream 2 at the end
        automatic longint unsigned sfc;
        automatic int n;
        enable_stream(6'd2, 1000, 6);
        enable_stream(6'd6, 1030, 6);
        park_step(-54000);
        if (test_name == "park_drop") begin
          repeat (2000) @(negedge clk);
        end else begin
          // both held symbols are loaded again and on their way to the port
          automatic longint unsigned held_rel = 0;
          foreach (park_si[j]) if (syms[park_si[j]].stream == 2) held_rel = syms[park_si[j]].rel_cycle;
          if (held_rel == 0) fail("test setup: stream 2 holds no symbol across the step");
          while (time_now + 300 < held_rel) @(negedge clk);
        end
        park_write = time_now;
        first_after(6'd2, st_upto[2], sfc, n);
        walk_place = pos_release(6'd2, sfc, n);
        do_step(-(DROP_STEP + 1000));
        enable_stream(6'd34, 2100, 12);
        repeat (60000) @(negedge clk);
        do_step(longint'(walk_place) - 4 * longint'(SYM_MU0 >> 2) - 1000 - longint'(time_now));
      end
      "void_waiting": begin
        // stream 4 releases 4,000 cycles ahead of a 60 kHz symbol of stream 2
        full_stream[2] = 1;
        full_stream[4] = 1;
        enable_stream(6'd2, 2000, 20);
        enable_stream(6'd4, 6000, 120);
        disable_waiting(4, 2);
      end
      "step": begin
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd9, 2600, 50);
        // steps 1,000 cycles after a release, far from any symbol being queued
        step_time(4, -6000);
        step_time(4, 491);
        step_time(4, -491);
      end
      "step_far": begin
        // forward steps past several symbols, with data in the contexts passed over
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd9, 2600, 50);
        step_time(4, 20000);
        step_time(4, 300000);
      end
      "step_queued": begin
        // steps back and forward past the symbols queued behind a slow one
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd6, 2000 - 180, 60);
        enable_stream(6'd10, 2000 - 360, 40);
        step_behind(-491);
        step_behind(491);
        step_behind(-3000);
        step_behind(491520);
      end
      "step_sealed": begin
        // back and forward over sealed symbols, some passed over before their release cycles
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd6, 2000 - 180, 40);
        enable_stream(6'd9, 2600, 50);
        step_ahead(2, 300, -1000);
        step_ahead(6, 120, 150);
        step_ahead(2, 450, -3500);
        step_ahead(9, 200, 491);
        step_ahead(6, 60, 20000, 1);
      end
      "step_sizes": begin
        // forward steps of 1 us, 1 ms and 1 s, one stream at each numerology
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd9, 2600, 50);
        enable_stream(6'd12, 3300, 40);
        step_time(4, 491);
        step_time(4, 491520);
        step_time(4, 491520000);
      end
      "step_limit": begin
        // 1.5 s forward, past 84,000 symbols at 60 kHz, 42,000 at 30 kHz and 21,000 at 15 kHz
        enable_stream(6'd2, 2000, 40);
        enable_stream(6'd6, 2300, 30);
        enable_stream(6'd9, 2600, 50);
        enable_stream(6'd12, 3300, 40);
        step_time(4, STEP_LONG);
      end
      "step_back_far": begin
        // Back past 84,000 symbols at 60 kHz, so every stream waits for its first
        // unreleased symbol, then forward to 20,000 cycles before it: nothing is
        // passed over, and that symbol is released on its cycle.
        enable_stream(6'd2, 2000, 40);
        enable_stream(6'd6, 2300, 30);
        enable_stream(6'd9, 2600, 50);
        step_time(4, -STEP_LONG);
        step_after(30000, STEP_LONG - 20000);
      end
      "step_twice": begin
        // pairs of steps 1,000 cycles apart: forward twice past the limit, forward
        // then back 600 cycles, and forward then back 1.5 s and forward again
        enable_stream(6'd2, 2000, 40);
        enable_stream(6'd9, 2600, 50);
        enable_stream(6'd12, 3300, 40);
        step_time(4, STEP_LONG);
        step_after(1000, STEP_LONG);
        step_time(4, STEP_LONG);
        step_after(1000, -600);
        step_time(4, 491520);
        step_after(1000, -STEP_LONG);
        step_after(30000, STEP_LONG - 20000);
      end
      "aslot": begin
        // one 60 kHz stream runs across slot 32,768, the other starts after it
        enable_stream(6'd2, 2000, 40);
        enable_stream(6'd5, 2500, 30);
        enable_stream(6'd6, 1500, 20, start_time + 110000);
      end
      "short_run": begin
        // 17 1-PRB symbols released 3 cycles apart right behind a 273-PRB symbol: 15 at
        // 60 kHz, then 2 at 30 kHz, whose symbols start with every other 60 kHz symbol
        enable_stream(6'd2, 2000, 273);
        for (int e = 1; e < 16; e++) enable_stream(e * 4 + 2, 2000 - 819 - 3 * (e - 1), 1);
        for (int e = 0; e < 2; e++) enable_stream(e * 4 + 1, 2000 - 819 - 45 - 3 * e, 1);
      end
      "short_limit", "short_limit_late": begin
        // Every other stream at the smallest carrier, each released as the one before it
        // ends, behind a 273-PRB symbol: 15 at 60 kHz, then 16 at 30 kHz and 16 at 15 kHz
        // at the 15 kHz symbol starts, where every numerology starts a symbol.
        int k = 0;
        enable_stream(6'd2, 3000, 273);
        for (int mu = 2; mu >= 0; mu--) begin
          for (int e = 0; e < 16; e++) begin
            if (e * 4 + mu != 2) begin
              enable_stream(e * 4 + mu, 3000 - 819 - 3 * short_nprb * k, short_nprb);
              k++;
            end
          end
        end
      end
      "stall_sweep", "stall_span": begin
        enable_stream(sweep_mu, 2000, sweep_nprb);
        for (int e = -16; e <= 16; e++) sweep_variant(sweep_mu, e);
      end
      "late", "late_edge": begin
        enable_stream(6'd2, 2000, 60);
        enable_stream(6'd6, 2000 - 180, 60);
        enable_stream(6'd10, 2000 - 360, 40);
      end
      default:  ;
    endcase
  endtask

  // RESET CHECKS
  // From the first clock edge in reset, so a random start state has been cleared.
  logic reset_held = 1'b0;
  always @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held && (bf_tvalid || rd_seal_valid || rd_desc_ready || rd_blk_req_valid || rd_blk_ready
                   || rd_free_valid || rel_retire_valid || rel_ev_valid || rel_irq_missed))
      fail("a port is active while the unit is in reset");
  end

  // WATCHDOG
  longint unsigned test_cycles = 0;
  longint unsigned watchdog_extra = 0;  // clock cycles spent again after a backward step
  always @(posedge clk) begin
    test_cycles++;
    if (test_cycles > run_cycles + 100000 + watchdog_extra)
      $fatal(1, "watchdog: %s ran past its cycle limit", test_name);
  end

  // Clears the models and the scoreboard while the unit is held in reset.
  task automatic clear_bench();
    agains = 0;
    listed_at_back = 0;
    syms.delete();
    sym_keys.delete();
    exp_re.delete();
    exp_beam.delete();
    desc_q.delete();
    rets.delete();
    for (int k = 0; k < 64; k++) begin
      st_on[k]       = 1'b0;
      st_upto[k]     = 0;
      st_stepped[k]  = 0;
      st_walk[k]     = 0;
      st_place[k]    = 0;
      st_restart[k]  = 0;
      track_last[k]  = 0;
      track_order[k] = 0;
      port_first[k]  = 0;
      port_wait[k]   = 0;
    end
    req_due.delete();
    track_q.delete();
    foreach (drop_q[s]) drop_q[s].delete();
    drops_listed = 0;
    drop_rows = 0;
    free_q.delete();
    foreach (bulk_lo[s]) bulk_lo[s].delete();
    foreach (bulk_hi[s]) bulk_hi[s].delete();
    count_bound = 0;
    disabled_count = 0;
    sealed_at_step = -1;
    partial_passed = -1;
    partial_ahead = -1;
    retire_q.delete();
    seal_rels.delete();
    gone_from = 0;
    gone_to = 0;
    seals_gone = 0;
    rows_gone = 0;
    credit_next = 0;
    foreach (credit_sym[k]) credit_sym[k] = -1;
    for (int k = 0; k < 64; k++) begin
      empty_stream[k] = 0;
      full_stream[k]  = 0;
      void_left[k]    = 0;
      void_from[k]    = 0;
      void_watch[k]   = 0;
    end
    void_hold_until = 0;
    void_hold       = 0;
    voids_expected  = 0;
    voids_unqueued  = 0;
    held_si         = -1;
    wait_si         = -1;
    wait_walk_si    = -1;
    wait_idle_seen  = 0;
    for (int k = 0; k < 1024; k++) begin
      ctx_sealed[k] = 1'b0;
      ctx_blocks[k].delete();
    end
    for (int k = 0; k < BLOCKS; k++) blk_used[k] = 1'b0;
    blk_ptr       = 0;
    blocks_in_use = 0;
    last_due      = bench_cycle;
    retire_due    = 0;
    retires_below = 0;
    retires_above = 0;
    seal_lag_max  = 0;
    seal_slack_min = 64'd1 << 40;
    seal_wait     = 0;
    released      = 0;
    exp_late      = 0;
    exp_missed    = 0;
    exp_passed    = 0;
    step_limited  = 0;
    foreach (step_count[s]) step_count[s] = 0;
    pass_lo       = 0;
    pass_hi       = 0;
    pass_new      = 0;
    stepped_back  = 0;
    miss_reported = 0;
    miss_due.delete();
    sb_idx        = 0;
    cur           = -1;
    beat          = 0;
    presented     = 0;
    in_symbol     = 0;
    prev_end      = 0;
    stall_left    = 0;
    since_stall   = 0;
    hold_pending  = 0;
    ev_late       = 0;
    ev_missed     = 0;
    irq_missed    = 0;
    queued_passed = 0;
    sweep_missed  = 0;
    script        = SCRIPT_OFF;
    test_cycles   = 0;
  endtask

  // The symbols held across the step of the park tests. Those that are released are walked
  // again and start on their own release cycles, and the symbols of stream 34 due before
  // them start on theirs. A disabled one is freed without being sent. At a step back of
  // 2^29 cycles or more each is freed without being walked again, and is released on its
  // own cycle with the data sealed after the return.
  function automatic void check_parks();
    longint unsigned first_held = 0;
    int due_first = 0;
    if (park_si.size() < 2)
      fail($sformatf("test setup: %0d symbols held across the step, expected 2 or more",
                     park_si.size()));
    foreach (park_si[j])
      if (first_held == 0 || syms[park_si[j]].rel_cycle < first_held)
        first_held = syms[park_si[j]].rel_cycle;
    foreach (syms[k]) begin
      if (syms[k].stream == 34 && syms[k].rel_cycle < first_held && !syms[k].quiet
          && !syms[k].passed) begin
        due_first++;
        if (syms[k].shown_at != syms[k].rel_cycle)
          fail($sformatf("stream 34 symbol %0d (release %0d), due before the held symbols, started at %0d",
                         syms[k].abs_sym, syms[k].rel_cycle, syms[k].shown_at));
      end
    end
    if (due_first < 3)
      fail($sformatf("test setup: %0d symbols of stream 34 due before the held ones", due_first));
    foreach (park_si[j]) begin
      automatic int k = park_si[j];
      automatic bit dropped = (test_name.substr(0, 8) == "park_drop");
      automatic bit gone = (test_name == "park_void" && syms[k].stream == 2);
      if (gone || dropped) begin
        if (syms[k].agains != ((test_name == "park_drop_loaded") ? 1 : 0))
          fail($sformatf("stream %0d symbol %0d (release %0d), whose held data was dropped, walked again %0d times",
                         syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle, syms[k].agains));
        if (gone && syms[k].shown_at != 0)
          fail($sformatf("stream %0d symbol %0d (release %0d), whose held data was dropped, was sent",
                         syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle));
        if (dropped && syms[k].shown_at != syms[k].rel_cycle)
          fail($sformatf("stream %0d symbol %0d (release %0d), held at the drop, started at %0d after the return",
                         syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle, syms[k].shown_at));
        if (syms[k].frees < syms[k].seals)
          fail($sformatf("stream %0d symbol %0d (release %0d), whose held data was dropped, was not freed",
                         syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle));
        if (test_name == "park_void" && (!syms[k].void_need || syms[k].freed_at > park_write + 1000))
          fail($sformatf("stream 2 symbol %0d, held at the disable at %0d, not voided and freed by then plus 1,000 (freed at %0d)",
                         syms[k].abs_sym, park_write, syms[k].freed_at));
      end else begin
        automatic bit behind = (test_name == "park_order") && (syms[k].stream == 6);
        if (syms[k].agains != 1)
          fail($sformatf("stream %0d symbol %0d (release %0d) walked again %0d times, expected once",
                         syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle, syms[k].agains));
        if (behind ? (syms[k].shown_at <= syms[k].rel_cycle) : (syms[k].shown_at != syms[k].rel_cycle))
          fail($sformatf("stream %0d symbol %0d (release %0d) started at %0d",
                         syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle, syms[k].shown_at));
        if (test_name == "park_order") begin
          // the job due at the same time with a later release goes behind it, and the one
          // with an earlier release ahead of it
          automatic int other = find_by_rel(syms[k].stream == 2 ? 34 : 38,
                                            syms[k].stream == 2 ? syms[k].rel_cycle + 1 : syms[k].rel_cycle - 1);
          if (other < 0)
            fail("test setup: no release one cycle beside a held one");
          else if ((syms[k].stream == 2) ? (syms[other].shown_at <= syms[k].shown_at)
                                         : (syms[other].shown_at != syms[other].rel_cycle))
            fail($sformatf("stream %0d symbol %0d (release %0d) started at %0d beside the held release %0d started at %0d",
                           syms[other].stream, syms[other].abs_sym, syms[other].rel_cycle,
                           syms[other].shown_at, syms[k].rel_cycle, syms[k].shown_at));
        end
      end
    end
    if (test_name == "park_three" && (exp_late != 0 || exp_missed != 0))
      fail($sformatf("%0d late and %0d missed releases, expected none", exp_late, exp_missed));
  endfunction

  // One test. The reset before it lands in the middle of the previous test's traffic.
  task automatic run_one(string name);
    int errors_before = errors;
    test_cycles = 0;
    test_name   = name;
    setup_test();
    @(negedge clk);
    rst_n = 1'b0;
    time_valid = 1'b0;
    cfg_stream_dl_en = '0;
    cfg_stream_dl_nprb = '0;
    cfg_latency_dl = '0;
    repeat (3) @(negedge clk);
    clear_bench();
    time_now = start_time;
    // late_edge keeps the frame phase in which its stalls end at a queued symbol's window end
    if (test_name == "late_edge") epoch = 64'h0000_0000_F000_0000 - 64'd7 * SUBFRAME;
    // the 60 kHz absolute slot passes 32,768 (subframe 8,192) 100,000 cycles in
    else if (test_name == "aslot") epoch = start_time - (64'd8192 * SUBFRAME - 64'd100000);
    else epoch = start_time - (64'd256 * 64'd4915200 - 64'd100000);
    if (test_name == "mixed") begin
      // timeline valid and the first stream enabled in the first cycle out of reset
      rst_n = 1'b1;
      time_valid = 1'b1;
      enable_stream(6'd6, 3000, 50, 0, 0, 1);
      repeat (300) @(posedge clk);
      enable_stream(6'd9, 2500, 100);  // entry 2, 30 kHz
      repeat (700) @(posedge clk);
      enable_stream(6'd12, 1800, 106);  // entry 3, 15 kHz
    end else begin
      rst_n = 1'b1;
      repeat (20) @(posedge clk);
      if (test_name == "start") begin
        // enabled before the timeline is valid, so the valid edge is the start moment
        @(negedge clk);
        cfg_latency_dl[13*20+:20] = 20'd3000;
        cfg_stream_dl_nprb[13*9+:9] = 9'd20;
        cfg_stream_dl_en[13] = 1'b1;
        repeat (10) @(negedge clk);
        time_valid = 1'b1;
        enable_stream(6'd13, 3000, 20, 0, time_now);
      end else begin
        @(negedge clk);
        time_valid = 1'b1;
      end
      repeat (100) @(posedge clk);
      enable_streams();
    end
    while (time_now < start_time + run_cycles) @(posedge clk);

    // stop the stalls, let the port catch up, then check every symbol whose window has passed
    stall_every = 0;
    ready_pct   = 100;
    repeat (40000) @(posedge clk);
    foreach (syms[k]) begin
      if (syms[k].rel_cycle + syms[k].window + 1000 < time_now || syms[k].deadline != 0) begin
        if (!syms[k].resolved)
          fail($sformatf("symbol %0d of stream %0d never resolved", syms[k].abs_sym, syms[k].stream
               ));
        // A symbol passed over by a step is sealed only if it may hold data. One whose
        // context is still sealed by its release before a backward step when its seal
        // comes again is not sealed again, because that release may still be reading it.
        if ((syms[k].seals < syms[k].seals_lo || syms[k].seals > syms[k].seals_hi)
            && !(syms[k].passed && syms[k].seals == 0 && !syms[k].tracked) && !held_skip(k))
          fail($sformatf(
               "symbol %0d of stream %0d sealed %0d times",
               syms[k].abs_sym,
               syms[k].stream,
               syms[k].seals
               ));
        if (syms[k].frees != syms[k].seals)
          fail($sformatf(
               "symbol %0d of stream %0d freed %0d times",
               syms[k].abs_sym,
               syms[k].stream,
               syms[k].frees
               ));
      end
    end
    close_step_counts();
    if (ev_late != exp_late)
      fail($sformatf("REL_LATE counted %0d, expected %0d", ev_late, exp_late));
    if (ev_missed != exp_missed)
      fail($sformatf("REL_MISSED counted %0d, expected %0d", ev_missed, exp_missed));
    // After a step, the symbols passed over in one leap raise a single pulse.
    if (pass_hi == 0 ? irq_missed != exp_missed
                     : (irq_missed > exp_missed || (exp_missed != 0 && irq_missed == 0)))
      fail($sformatf("rel_irq_missed pulsed %0d times, expected %0d", irq_missed, exp_missed));
    if (test_name.substr(0, 4) == "stall" && exp_missed != sweep_missed)
      fail($sformatf("%0d symbols missed, the sweep's stalls allow %0d", exp_missed, sweep_missed));
    if (stall_len == 0 && test_name.substr(0, 4) != "stall" && exp_missed != exp_passed)
      fail("symbols missed without backpressure stalls");
    if (test_name == "step_far" && exp_passed == 0) fail("no symbol passed over");
    if (test_name == "step_sealed" && exp_passed == 0) fail("no symbol passed over");
    if (test_name == "step_limit" && step_limited != 2)
      fail($sformatf("%0d steps reached the limit of one stream, expected 2", step_limited));
    if (test_name == "step_twice" && step_limited != 3)
      fail($sformatf("%0d steps reached the limit of one stream, expected 3", step_limited));
    begin
      automatic int unreleased = 0;
      automatic int resealed = 0;
      automatic int held = 0;
      foreach (syms[k]) begin
        if (held_skip(k)) held++;
        if (syms[k].quiet && syms[k].seals_lo != 0 && syms[k].seals == 1 && !syms[k].dropped)
          unreleased++;
        if (!syms[k].quiet && syms[k].seals == 2) resealed++;
      end
      if ((test_name == "step_early_forward" || test_name == "step_early_back") && unreleased < 1)
        fail($sformatf("%0d unreleased symbols that can hold data were sealed, expected 1",
                       unreleased));
      if (test_name == "start_unreleased" && unreleased < 3)
        fail($sformatf("%0d unreleased symbols that can hold data were sealed, expected 3",
                       unreleased));
      if (test_name == "step_back_held" && held < 1)
        fail("no symbol came again while its context was still sealed");
      if ((test_name == "step_back_replay" || test_name == "step_back_queued"
           || test_name == "walk_step" || test_name.substr(0, 7) == "far_back") && resealed < 2)
        fail($sformatf("%0d symbols resealed after the backward step, expected 2 or more",
                       resealed));
    end
    if (strict_seals && test_name != "walk_step" && track_q.size() == 0 && seals_gone == 0)
      fail("test setup: no seal of a symbol that can hold data was passed over");
    if ((test_name == "far_back_drop" || test_name == "far_back_edge"
         || test_name == "far_back_sealed") && drops_listed != HELD_SYMBOLS)
      fail($sformatf("test setup: %0d symbols dropped, expected %0d", drops_listed, HELD_SYMBOLS));
    if (test_name == "far_back_walk" && drops_listed != 2 * HELD_SYMBOLS)
      fail($sformatf(
           "test setup: %0d symbols dropped, expected %0d", drops_listed, 2 * HELD_SYMBOLS));
    if (test_name == "far_back_sealed" && (free_q.size() == 0 || free_q[0].si != sealed_at_step))
      fail("test setup: the symbol sealed at the far step was not among the dropped ones");
    if (test_name == "walk_forward_partial"
        && (partial_passed < 0 || partial_ahead < 0 || !syms[partial_passed].gone
            || !syms[partial_ahead].tracked || syms[partial_ahead].deadline != 0))
      fail("test setup: the forward step did not pass over one walk seal and keep the next");
    if (test_name == "disable_count" && (disabled_count == 0 || count_bound != 0))
      fail("test setup: no count of the disabled stream was bounded");
    foreach (syms[k])
      if (syms[k].void_need && syms[k].notices != 1)
        fail($sformatf("stream %0d symbol %0d (release %0d) dropped at a disable gave %0d void notices",
                       syms[k].stream, syms[k].abs_sym, syms[k].rel_cycle, syms[k].notices));
    if ((test_name == "void_head" || test_name == "void_second" || test_name == "void_busy")
        && (voids_expected != 1 || !syms[held_si].void_need))
      fail($sformatf("test setup: %0d void notices due, expected 1 for the held symbol",
                     voids_expected));
    if (test_name == "void_second" || test_name == "void_empty") begin
      automatic bit ahead = 0;
      foreach (syms[k])
        if (syms[k].stream == 6 && syms[k].held_release && syms[k].rel_cycle < syms[held_si].rel_cycle)
          ahead = 1;
      if (!ahead) fail("test setup: no release of stream 6 held ahead of the dropped one");
    end
    if (test_name == "void_empty" && (voids_expected != 0 || voids_unqueued != 1))
      fail("test setup: the held symbol dropped at the disable did not come without a credit");
    if (test_name == "void_due"
        && (voids_expected != 0 || syms[held_si].quiet || syms[held_si].rel_cycle != void_from[2] + LEAD - 1))
      fail("test setup: the held symbol is not due at W + 514");
    if (test_name == "void_waiting") begin
      if (syms[wait_si].seals != 0)
        fail($sformatf("stream 2 symbol %0d (release %0d), whose job waited at the loader at the disable, was sealed",
                       syms[wait_si].abs_sym, syms[wait_si].rel_cycle));
      if (!wait_idle_seen)
        fail("stream 2 stayed busy after its void notices while only its dropped job waited");
      if (voids_expected != 1 || !syms[wait_walk_si].void_need)
        fail($sformatf("test setup: %0d void notices due, expected 1 for the walking symbol",
                       voids_expected));
    end
    if (test_name.substr(0, 3) == "park") check_parks();
    if (test_name == "rows_forward" && rows_gone < 6)
      fail($sformatf("test setup: %0d slot ends passed over, expected 6 or more", rows_gone));
    for (int s = 0; s < 64; s++) begin
      automatic longint unsigned expect_first = 0;
      if (test_name.substr(0, 3) == "held" || test_name.substr(0, 4) == "epoch") expect_first = st_first[s];
      if (test_name == "rows_forward" || test_name.substr(0, 3) == "walk"
          || test_name.substr(0, 7) == "far_back")
        expect_first = st_restart[s];
      if ((test_name == "walk_step" || test_name.substr(0, 7) == "far_back") && s == 2
          && walk_place != st_restart[s])
        fail("test setup: the walk did not land before the place");
      if (st_on[s] && expect_first != 0 && (port_wait[s] || port_first[s] != expect_first))
        fail($sformatf(
             "stream %0d: first symbol sent after the event released at %0d, expected %0d",
             s,
             port_wait[s] ? 0 : port_first[s],
             expect_first
             ));
    end
    if (test_name == "step_queued" && queued_passed < 4)
      fail($sformatf("only %0d queued symbols passed over", queued_passed));
    if (test_name == "aslot" && (retires_below == 0 || retires_above == 0))
      fail($sformatf(
           "60 kHz retires did not cross slot 32768 (%0d below, %0d above)",
           retires_below,
           retires_above
           ));
    if (stall_len != 0 && (exp_late == 0 || exp_missed == 0))
      fail("stalls made no late or missed release");
    if (test_name == "short_run" && exp_late < 15) fail("the run of short symbols was not late");
    if (test_name == "short_limit_late" && exp_late < 47)
      fail("the run of short symbols was not late");
    if (test_name == "short_limit" && exp_late != 0) fail("a symbol of the on-time run was late");
    if (free_q.size() != 0) begin
      automatic int again = 0;
      foreach (syms[k]) if (syms[k].dropped && !syms[k].drop_need && syms[k].seals != 0) again++;
      $display("%0t: %0d dropped symbols sealed before the step, %0d seals taken again for the drop",
               $time, free_q.size(), again);
    end
    $display(
        "RESULT test=%s seed=%0d symbols=%0d released=%0d late=%0d missed=%0d passed=%0d dropped=%0d row_ends=%0d sealed_dropped=%0d seals_gone=%0d seal_lag_max=%0d bound_slack=%0d agains=%0d errors=%0d",
        test_name, seed, syms.size(), released, exp_late, exp_missed, exp_passed, drops_listed, drop_rows,
        free_q.size(), seals_gone, seal_lag_max, (seal_slack_min == 64'd1 << 40) ? -1 : longint'(seal_slack_min),
        agains, errors - errors_before);
  endtask

  initial begin
    string only;
    $display("test tb_rel started");
    // the simulator seed picks the bench seed unless +seed= gives it
    if (!$value$plusargs("short_nprb=%d", short_nprb)) short_nprb = 3;
    if (!$value$plusargs("sweep_mu=%d", sweep_arg[0])) sweep_arg[0] = 2;
    if (!$value$plusargs("sweep_nprb=%d", sweep_arg[1])) sweep_arg[1] = 273;
    if (!$value$plusargs("sweep_left=%d", sweep_arg[2])) sweep_arg[2] = 2;
    if (!$value$plusargs("sweep_span=%d", sweep_arg[3])) sweep_arg[3] = 2;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom % 100000) + 1;
    rng_buf = 32'h9E37_79B9 ^ seed;
    rng_bf  = 32'h7F4A_7C15 ^ (seed * 3);
    if (rng_buf == 0) rng_buf = 1;
    if (rng_bf == 0) rng_bf = 1;
    // Every test but late_edge and aslot starts 100,000 cycles before frameId 255 turns to 0, and
    // local time crosses 2^32 65,536 cycles in.
    start_time    = 64'h0000_0000_FFFF_0000;
    epoch         = start_time - (64'd256 * 64'd4915200 - 64'd100000);
    time_now      = start_time;
    time_valid    = 1'b0;
    time_step_stb = 1'b0;
    time_step_size = 64'd0;
    run_cycles    = 200000;
    clear_bench();
    repeat (5) @(posedge clk);
    if ($value$plusargs("test=%s", only)) begin
      run_one(only);
    end else begin
      foreach (TESTS[k]) run_one(TESTS[k]);
    end
    if (errors != 0) $fatal(1, "test tb_rel failed with %0d errors", errors);
    $display("test tb_rel passed");
    $finish;
  end

  // STEP SERVER
  // Declared after the main process, so that process keeps its random seed.
  initial begin
    step_busy = 1'b0;
    forever begin
      wait (step_busy);
      apply_step(step_delta);
      step_busy = 1'b0;
    end
  end
endmodule
