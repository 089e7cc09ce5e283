#include "cqf_model.h"

#include "cqf_bfp.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define WINDOW_REGS 7
#define STORES 1024
#define ORPHANS 64
#define NO_TIME UINT64_MAX

typedef struct {
  uint32_t ns[WINDOW_REGS];
  uint64_t cycles[WINDOW_REGS];
} window_set_t;

typedef struct {
  uint16_t id;
  int start_symbol;
  int num_symbol;
  int start_prb;
  int num_prb;
  uint16_t re_mask;
  uint16_t beam;
} row_entry_t;

typedef struct {
  int live;
  uint64_t slot_air; /* air time of symbol 0 of the row's slot */
  uint64_t seal_at;
  int count;
  row_entry_t entry[CQM_ROW_ENTRIES];
} row_t;

typedef struct {
  int used;
  int stream;
  uint64_t air;
  uint64_t release;
  uint64_t due;   /* credit due time, never before that of a credit sealed ahead of it */
  uint64_t late_due; /* latest due time that the credit order allows, 0 for none */
  int freed;      /* read out or dropped before a step, so data that comes again opens a new store */
  int passed;     /* its seal passed over by a forward step, so it holds its context until its release cycle */
  int sealed_back; /* sealed with data before a backward step and not released before it */
  int kept_descriptor; /* one descriptor of its seal's credit, kept when a flush took the rest */
  uint64_t kept_due;
  int context;
  int blocks;
  int descriptors;
  uint8_t stored[CQM_MAX_PRB];
  uint16_t beam[CQM_MAX_PRB];
  uint32_t re[CQM_MAX_PRB][12];
  uint8_t offered[CQM_MAX_PRB]; /* refused data, for runs where the ingress may cut frames */
  uint16_t offered_beam[CQM_MAX_PRB];
  uint32_t offered_re[CQM_MAX_PRB][12];
} store_t;

/* Fragments of a message that ends bad, kept while it arrives */
typedef struct {
  int used;
  int stream;
  uint64_t start, end;
  int blocks;
  int flushed;    /* its stream was disabled while it arrived */
  uint64_t due;   /* flush credit it comes back with */
} orphan_t;

typedef struct {
  int seen;
  uint8_t expected;
  uint32_t history; /* bit i: value expected-1-i received */
  int span;         /* history bits at or above it stand for values below the first */
} seq_state_t;

static struct {
  uint32_t ctrl, irq_status, irq_enable;
  uint32_t da_lo, da_hi, ethertype, vlan_ctrl, vid[4], eaxc_fields;
  uint32_t epoch_lo, epoch_hi;
  uint64_t epoch;
  uint64_t previous_epoch, epoch_from; /* messages stamped before epoch_from take the previous epoch */
  int epoch_written;
  uint32_t shadow[WINDOW_REGS];
  window_set_t active, previous, pending;
  int pending_valid, refused;
  uint64_t pending_at, active_from;
  uint32_t eaxc_dl[CQM_ENTRIES], eaxc_ul[CQM_ENTRIES];
  uint32_t stream_dl[CQM_STREAMS], latency_dl[CQM_STREAMS];
  uint64_t enabled_at[CQM_STREAMS]; /* first enabled cycle, the one after the enabling write */
  int start_landed[CQM_STREAMS];     /* a step back landed before the first enabled cycle */
  uint64_t start_landing[CQM_STREAMS];
  uint64_t paused_at[CQM_STREAMS], resumed_at[CQM_STREAMS]; /* an epoch write's disable and enable, 0 for none */
  uint64_t resume_at; /* when the streams an epoch write disabled are enabled again, 0 for none */
  uint32_t counter[CQM_COUNTERS];
  int aligned;
  uint64_t valid_lo, valid_hi;
  uint64_t first_valid; /* the timeline's first valid cycle after reset */
  int first_valid_passed; /* a step came after it, so local time no longer tells */
  int step_missed_open;
  uint64_t step_counted_last;        /* latest release cycle among the symbols of the open count */
  int restart_pending[CQM_STREAMS]; /* running when a step came, so it restarts after it */
  uint64_t step_missed_until; /* REL_MISSED of a step's passed-over symbols may still come until then */
  int credit_floor_valid;
  uint64_t credit_floor; /* due time of the last credit sealed before the last step back */
  int64_t time_step;
  row_t row[CQM_STREAMS][CQM_ROWS];
  store_t store[STORES];
  seq_state_t seq[3][CQM_ENTRIES][4];
  uint64_t commit_at;
  int committed;
  uint32_t peak_blocks;
  uint32_t peak_most; /* peak with every credit at the latest its seal order allows */
  uint64_t last_judged; /* arrival of the last fragment judged for admission */
  int bad_frames;
  int internal_errors;
  uint32_t irq_due_mask; /* causes placed at an exact cycle, not yet visible */
  uint64_t irq_due_at[8];
  int flushed[CQM_STREAMS];            /* disabled by a flush and not enabled since */
  uint64_t done_air[CQM_STREAMS];      /* air time of the stream's last symbol released or missed, 0 for none */
  uint64_t flush_keep_air[CQM_STREAMS]; /* last air time it still releases */
  int flush_busy;
  uint64_t flush_last, flush_certain_until;
  int flush_due_valid;
  uint64_t flush_due; /* due time of the last flush credit */
  int switched;       /* a window set has taken effect */
  orphan_t orphan[ORPHANS];
} m;

/* COVER POINTS */
#define COVER_LIST(X)                                                                                 \
  X(SEQ_FIRST) X(SEQ_NEXT) X(SEQ_GAP) X(SEQ_DUPLICATE) X(SEQ_REORDER) X(SEQ_FAR_BEHIND)                 \
  X(SEQ_BELOW_FIRST) X(CSEC_RB) X(CSEC_NUM_SYMBOL) X(CSEC_PAST_13) X(CSEC_PRB_RANGE) X(CSEC_COMP)       \
  X(CSEC_TYPE0) X(CMSG_SHORT_HEADER) X(CMSG_NO_STREAM) X(CMSG_TYPE) X(CMSG_RESOLVE)                     \
  X(CMSG_SHORT_SECTION) X(CMSG_EXT_SHORT) X(CMSG_EXT_ZERO) X(CMSG_PRACH_DEFAULT)                        \
  X(UMSG_RESOLVE) X(UMSG_SHORT) X(UMSG_COMP) X(UMSG_BOUND_OTHER_MU) X(UMSG_EMPTY_SECTION)             \
  X(UMSG_DEFAULT_BIND) X(EDGE_EARLY_EXACT) X(EDGE_LATE_EXACT) X(EDGE_EARLY_MINUS_1) X(EDGE_LATE_PLUS_1) \
  X(INVALID_TIMELINE) X(PREVIOUS_SET) X(CREDIT_RETURNED) X(FRAGMENT_SPLIT) X(IRQ_TIME_STEP)             \
  X(IRQ_EXHAUST) X(IRQ_OVERFLOW) X(IRQ_REL_MISS) X(IRQ_WIN_REFUSED) X(IRQ_WIN_SWITCH) X(IRQ_ABORT)      \
  X(IRQ_FLUSH_DONE) X(FLUSH) X(FLUSH_SHARED) X(STEP_COUNT_LIMIT) X(STEP_COUNT_OPEN) X(PSLVERR_GUARD) X(PSLVERR_VALUE) X(PSLVERR_ADDRESS) X(PSLVERR_STROBE) X(LENGTH_DELAY)
#define COVER_ENUM(name) COVER_##name,
#define COVER_NAME(name) #name,
enum { COVER_LIST(COVER_ENUM) COVER_POINTS };
static const char *const cover_names[] = {COVER_LIST(COVER_NAME)};
static uint32_t cover_hits[COVER_POINTS];
static uint32_t counter_totals[CQM_COUNTERS]; /* counter events of earlier resets */

static int dry; /* parsing a message that ends bad: no counter, cover, store or interrupt changes */
static uint64_t dry_start, dry_end;

static void cover(int point) {
  if (!dry) cover_hits[point]++;
}

/* TIME */
uint64_t cqm_ns_to_cycles(uint64_t ns) { return ns * 1536u / 3125u; }

uint64_t cqm_ptp_to_local(uint64_t seconds, uint32_t nanoseconds) {
  return seconds * CQM_CYCLES_PER_SECOND + cqm_ns_to_cycles(nanoseconds);
}

void cqm_local_to_ptp(uint64_t local, uint64_t *seconds, uint32_t *nanoseconds) {
  uint64_t rest = local % CQM_CYCLES_PER_SECOND;
  *seconds = local / CQM_CYCLES_PER_SECOND;
  *nanoseconds = (uint32_t)((rest * 3125u + 1535u) / 1536u);
}

static uint32_t symbol_length(int mu) { return CQM_SYMBOL_BASE >> mu; }

static uint64_t symbol_start(int mu, int n) {
  int half = 7 << mu;
  return (uint64_t)n * symbol_length(mu) + CQM_LONG_CP_EXTRA * ((n >= 1) + (n >= half + 1));
}

static uint64_t air_on(uint64_t epoch, int mu, uint64_t frame_count, int subframe, int symbol_in_subframe) {
  return epoch + frame_count * CQM_CYCLES_PER_FRAME + (uint64_t)subframe * CQM_CYCLES_PER_SUBFRAME +
         symbol_start(mu, symbol_in_subframe);
}

uint64_t cqm_air_time(int mu, uint64_t frame_count, int subframe, int symbol_in_subframe) {
  return air_on(m.epoch, mu, frame_count, subframe, symbol_in_subframe);
}

/* An EPOCH_HI write at t applies to messages stamped at t + 256 or later, compared on the low words */
#define EPOCH_APPLY_DELAY 256u

static uint64_t epoch_at(uint64_t a) {
  int32_t before = (int32_t)((uint32_t)a - (uint32_t)m.epoch_from);
  if (m.epoch_written && before < 0 && before >= -(int32_t)CQM_CYCLES_PER_FRAME) return m.previous_epoch;
  return m.epoch;
}

static uint64_t frame_count_at(uint64_t t) { return (t - m.epoch) / CQM_CYCLES_PER_FRAME; }

uint64_t cqm_epoch(void) { return m.epoch; }

static int timeline_valid(uint64_t t) { return m.aligned && t >= m.valid_hi; }
int cqm_timeline_valid(uint64_t t) { return timeline_valid(t); }

void cqm_set_valid_from(uint64_t local) {
  m.valid_lo = local;
  m.valid_hi = local + CQM_DERIVE_CYCLES;
}

void cqm_align(uint64_t local_after) {
  m.aligned = 1;
  cqm_set_valid_from(local_after);
  m.first_valid = m.valid_hi;
}

static int trace = -1;

#define COMMIT_CHECK_CYCLES 100
#define COMMIT_ENABLE_GUARD 68 /* an enabling write this close after a commit is refused */

static int commit_in_check(uint64_t t) { return m.committed && t - m.commit_at <= COMMIT_CHECK_CYCLES; }

static void count(int index) {
  if (dry) return;
  if (trace) printf("model: counter 0x%03x\n", index);
  m.counter[index]++;
}

void cqm_count(int index) { count(index); }

static void raise_irq(int bit) {
  if (dry) return;
  m.irq_status |= 1u << bit;
  if (bit <= CQM_IRQ_FLUSH_DONE) cover(COVER_IRQ_TIME_STEP + bit);
}

void cqm_raise_irq(int bit) { raise_irq(bit); }

/* A cause placed at cycle t shows in IRQ_STATUS from t + 1, and a clear in cycle t leaves it set */
static void raise_irq_at(int bit, uint64_t t) {
  m.irq_due_mask |= 1u << bit;
  m.irq_due_at[bit] = t;
}

static void settle_irq(uint64_t t) {
  for (int bit = 0; bit < 8; bit++) {
    if (!((m.irq_due_mask >> bit) & 1) || (int64_t)(m.irq_due_at[bit] - t) >= 0) continue;
    m.irq_due_mask &= ~(1u << bit);
    raise_irq(bit);
  }
}

static void epoch_hold_step(uint64_t old_local, int64_t step);
static int stream_enabled(int s);

/* The step is reported 3 cycles after the pulse, whose cycle is one before local_after */
void cqm_time_step(int64_t step, uint64_t local_after) {
  uint64_t old_local = local_after - 1 - (uint64_t)step;
  if ((int64_t)(old_local - m.first_valid) >= 0) m.first_valid_passed = 1;

  /* The flush bounds count cycles, so they move with local time, and nothing is certain past the step */
  if (m.flush_busy) {
    if ((int64_t)(m.flush_certain_until - old_local) > 0) m.flush_certain_until = old_local;
    m.flush_certain_until += (uint64_t)step;
    m.flush_last += (uint64_t)step;
  }

  /* A stream enabled before a step back whose first enabled cycle lies ahead on the new timeline starts by the
     start rule from the landing, since it was enabled then. Its messages are still judged against the first
     enabled cycle as a local time, like every other verdict taken from the arrival time alone. */
  if (step < 0)
    for (int s = 0; s < CQM_STREAMS; s++)
      if (stream_enabled(s) && (int64_t)(m.enabled_at[s] - (old_local + 1)) <= 0 &&
          (int64_t)(m.enabled_at[s] - local_after) > 0 &&
          (!m.start_landed[s] || (int64_t)(m.start_landing[s] - local_after) > 0)) {
        m.start_landed[s] = 1;
        m.start_landing[s] = local_after;
      }

  epoch_hold_step(old_local, step);
  m.time_step = step;
  count(CQM_GLOBAL(CQM_TIME_STEP));
  raise_irq_at(CQM_IRQ_TIME_STEP, local_after + 2);
  cqm_set_valid_from(local_after);
  cqm_ul_time_seen(local_after);
}

/* FLUSH */
static void flush_advance(uint64_t t) {
  if (!m.flush_busy || (int64_t)(t - (m.flush_last + CQM_FLUSH_DONE_BOUND)) <= 0) return;
  m.flush_busy = 0;
  raise_irq(CQM_IRQ_FLUSH_DONE);
}

/* BUSY is certain from the write until the last symbol kept by a flush is released, and clear once
   the bound after the last disabling write has passed */
static int flush_busy_exact(uint64_t t, int *exact) {
  flush_advance(t);
  *exact = !m.flush_busy || (int64_t)(t - m.flush_certain_until) <= 0;
  return m.flush_busy;
}

/* WINDOW SETS */
static void advance(uint64_t t) {
  flush_advance(t);
  if (m.pending_valid && (int64_t)(t - m.pending_at) >= 0) {
    m.previous = m.active;
    m.active = m.pending;
    m.active_from = m.pending_at;
    m.pending_valid = 0;
    m.switched = 1;
    raise_irq(CQM_IRQ_WIN_SWITCH);
  }
}

static const window_set_t *window_at(uint64_t a) {
  return (int64_t)(a - m.active_from) >= 0 ? &m.active : &m.previous;
}

uint64_t cqm_window(uint64_t a, int which) {
  advance(a);
  return window_at(a)->cycles[which];
}

int cqm_irq(uint64_t t) {
  advance(t);
  settle_irq(t - 1);
  return (m.irq_status & m.irq_enable) != 0;
}

/* A stream runs while its STREAM_DL enable, its entry's enable and its MU_MASK bit are all set */
static int stream_enabled(int s) {
  uint32_t entry = m.eaxc_dl[s >> 2];
  return (m.stream_dl[s] >> 31) & 1 && (entry >> 16) & 1 && (entry >> (17 + (s & 3))) & 1 && (s & 3) != 3;
}

/* Enabled at t, counting the time an epoch write holds it disabled, from its first enabled cycle on */
static int stream_on(int s, uint64_t t) {
  int paused = m.resumed_at[s] && (int64_t)(t - m.paused_at[s]) > 0 && (int64_t)(t - m.resumed_at[s]) < 0;
  return stream_enabled(s) && !paused && (int64_t)(t - m.enabled_at[s]) >= 0;
}

static int stream_prbs(int s) { return m.stream_dl[s] & 0x1FF; }
int cqm_stream_prbs(int s) { return stream_prbs(s); }

/* Limits of a set in cycles that depend on the enabled downlink streams */
static int stream_limits_ok(const uint64_t *c) {
  int mu_max = 0;
  uint64_t latency_max = 0;
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!stream_enabled(s)) continue;
    if ((s & 3) > mu_max) mu_max = s & 3;
    if (m.latency_dl[s] > latency_max) latency_max = m.latency_dl[s];
  }
  uint64_t symbol = symbol_length(mu_max);
  return c[CQM_W_T2A_MIN_UP] >= latency_max + CQM_T_PROC && c[CQM_W_T2A_MAX_UP] <= 14 * symbol &&
         c[CQM_W_T2A_MAX_UP] + c[CQM_W_TCP_ADV_DL] <= 42 * symbol;
}

/* Uplink limits of a set in cycles, with mu_ul the highest numerology of an enabled uplink stream */
static int ul_mu_max(void) {
  int mu = 0;
  for (int s = 0; s < CQM_STREAMS; s++)
    if (cqm_ul_stream_running(s) && (s & 3) > mu) mu = s & 3;
  return mu;
}

static int ul_limits_ok(const uint64_t *c, int mu_ul) {
  return c[CQM_W_T2A_MAX_CP_UL] <= (983040u >> mu_ul) &&
         c[CQM_W_TA3_MAX] + CQM_CREDIT_DELAY <= 16u * (CQM_SYMBOL_BASE >> mu_ul);
}

static void commit(uint64_t t) {
  uint64_t c[WINDOW_REGS];
  int ok;
  for (int i = 0; i < WINDOW_REGS; i++) c[i] = cqm_ns_to_cycles(m.shadow[i]);
  const uint32_t *ns = m.shadow;
  ok = ns[CQM_W_T2A_MIN_UP] <= ns[CQM_W_T2A_MAX_UP] && ns[CQM_W_T2A_MIN_CP_UL] <= ns[CQM_W_T2A_MAX_CP_UL] &&
       ns[CQM_W_TA3_MIN] <= ns[CQM_W_TA3_MAX] && stream_limits_ok(c) && ul_limits_ok(c, ul_mu_max());

  /* A new commit drops the pending set, and its outcome shows within the check time */
  m.pending_valid = 0;
  m.commit_at = t;
  m.committed = 1;
  if (!ok) {
    m.refused = 1;
    raise_irq(CQM_IRQ_WIN_REFUSED);
    return;
  }
  m.refused = 0;
  for (int i = 0; i < WINDOW_REGS; i++) {
    m.pending.ns[i] = m.shadow[i];
    m.pending.cycles[i] = c[i];
  }
  m.pending_valid = 1;
  m.pending_at = m.epoch + (frame_count_at(t) + 1) * CQM_CYCLES_PER_FRAME;
}

/* RESET */
void cqm_reset(void) {
  for (int i = 0; i < CQM_COUNTERS; i++) counter_totals[i] += m.counter[i];
  memset(&m, 0, sizeof(m));
  trace = getenv("CQM_TRACE") != NULL;
  m.ethertype = 0xAEFE;
  m.vlan_ctrl = 1;
  m.eaxc_fields = 0x8440;
  cqm_ul_reset();
  cqm_dm_reset();
}

uint32_t cqm_ethertype(void) { return m.ethertype; }
uint32_t cqm_eaxc_ul(int entry) { return m.eaxc_ul[entry]; }

/* REGISTERS */
static int eaxc_value_ok(uint32_t value) {
  int mask = (value >> 17) & 7;
  int def = (value >> 20) & 3;
  return def != 3 && ((mask >> def) & 1);
}

static int eaxc_fields_ok(uint32_t value) {
  int du_port = value & 0xF;
  int sum = du_port + ((value >> 4) & 0xF) + ((value >> 8) & 0xF) + ((value >> 12) & 0xF);
  return sum == 16 && du_port <= 2;
}

static void flush_start(const int *stopped, uint64_t t);
static int epoch_holding(uint64_t t);
static void epoch_flush(uint64_t t);
static void epoch_resume(uint64_t t);

/* Streams stopped and started by a write to a STREAM_DL or EAXC_DL register, applied at t */
static void apply_enables(uint32_t *reg, uint32_t value, uint64_t t) {
  int was[CQM_STREAMS], stopped[CQM_STREAMS], any = 0;
  for (int s = 0; s < CQM_STREAMS; s++) was[s] = stream_enabled(s);
  *reg = value;
  for (int s = 0; s < CQM_STREAMS; s++) {
    int now = stream_enabled(s);
    stopped[s] = was[s] && !now;
    any |= stopped[s];
    if (!was[s] && now) {
      m.enabled_at[s] = t + 1;
      m.start_landed[s] = 0;
      m.restart_pending[s] = 0;
      m.flushed[s] = 0;

      /* An enable while an epoch write holds the streams disabled waits for them */
      if (m.resume_at && (int64_t)(t + 1 - m.resume_at) < 0) {
        m.paused_at[s] = t;
        m.resumed_at[s] = m.resume_at;
        m.enabled_at[s] = m.resume_at;
      }
    }
  }

  /* A stream whose enable is cleared while the streams are held stays disabled, and nothing is flushed
     again, because the hold's own flush took what it held */
  if (any && !epoch_holding(t)) flush_start(stopped, t);
}

/* Passed-over symbols are counted at the latest on their release cycles or 65,536 cycles after the
   timeline is valid again, so reads before then may or may not show them */
static int step_missed_open(uint64_t t, uint64_t read_bound) {
  return m.step_missed_open && (int64_t)(t - (m.step_missed_until + read_bound)) <= 0;
}

static int busy_for_write(uint64_t t, const char *what) {
  int exact, busy = flush_busy_exact(t, &exact);
  if (!exact) {
    m.internal_errors++;
    printf("ERROR model: scenario writes %s while DL_FLUSH.BUSY may or may not be set\n", what);
  }
  return busy;
}

/* A write that enables a stream is refused while BUSY is set, while a commit is checked, and when the
   streams enabled after it break a limit of the active set (once one took effect) or the pending set */
static int enable_refused(uint32_t *reg, uint32_t value, uint64_t t) {
  int enables = 0, limits = 1;
  uint32_t old = *reg;
  for (int s = 0; s < CQM_STREAMS; s++) {
    int before = stream_enabled(s);
    *reg = value;
    enables |= !before && stream_enabled(s);
    *reg = old;
  }
  if (!enables) return 0;
  if (busy_for_write(t, "an enable")) return 1;
  if (m.committed && (int64_t)(t - m.commit_at) <= COMMIT_ENABLE_GUARD) return 1;
  *reg = value;
  if (m.switched && !stream_limits_ok(m.active.cycles)) limits = 0;
  if (m.pending_valid && !stream_limits_ok(m.pending.cycles)) limits = 0;
  *reg = old;
  return !limits;
}

/* A write that enables an uplink stream is refused when its numerology breaks an uplink limit of the active
   set (once one took effect) or the pending set, and while a commit is checked */
int cqm_ul_enable_refused(uint32_t *reg, uint32_t value, uint64_t t) {
  int mu_new = -1;
  uint32_t old = *reg;
  for (int s = 0; s < CQM_STREAMS; s++) {
    int before = cqm_ul_stream_running(s);
    *reg = value;
    if (!before && cqm_ul_stream_running(s) && (s & 3) > mu_new) mu_new = s & 3;
    *reg = old;
  }
  if (mu_new < 0) return 0;
  if (commit_in_check(t)) {
    m.internal_errors++;
    printf("ERROR model: scenario writes an uplink enable while a commit is checked\n");
    return 1;
  }
  if (m.switched && !ul_limits_ok(m.active.cycles, mu_new)) return 1;
  if (m.pending_valid && !ul_limits_ok(m.pending.cycles, mu_new)) return 1;
  return 0;
}

cqm_access_t cqm_apb(uint32_t address, int write, uint32_t data, uint32_t strobe, uint64_t t,
                     int timeline_known) {
  cqm_access_t r = {0, 1, 0};
  uint32_t *target = NULL;
  uint32_t mask = 0xFFFFFFFFu;
  int exact;

  if (timeline_known) advance(t);
  if (write && strobe != 0xF) {
    cover(COVER_PSLVERR_STROBE);
    r.slverr = 1;
    return r;
  }
  if (cqm_dm_apb(address, write, data, t, timeline_known, &r)) return r;
  if (cqm_ul_apb(address, write, data, t, &r)) return r;

  /* Indexed registers */
  if (address >= CQM_REG_COUNTER && address < CQM_REG_COUNTER + 4 * CQM_COUNTERS) {
    if (write)
      r.slverr = 1;
    else
      r.value = m.counter[(address - CQM_REG_COUNTER) >> 2];
    if (address == CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_REL_MISSED) && step_missed_open(t, 1024)) r.exact = 0;
    return r;
  }
  if ((address >= CQM_REG_STREAM_DL && address < CQM_REG_STREAM_DL + 0x100) ||
      (address >= CQM_REG_LATENCY_DL && address < CQM_REG_LATENCY_DL + 0x100)) {
    int is_stream = address < CQM_REG_LATENCY_DL;
    int s = (address & 0xFF) >> 2;
    uint32_t *reg = is_stream ? &m.stream_dl[s] : &m.latency_dl[s];
    uint32_t field = is_stream ? 0x800001FFu : 0xFFFFFu;
    if (!write) {
      r.value = *reg;
      return r;
    }
    if ((s & 3) == 3 || (is_stream && ((data & 0x1FF) < CQM_MIN_DL_PRB || (data & 0x1FF) > CQM_MAX_PRB))) {
      cover(COVER_PSLVERR_VALUE);
      r.slverr = 1;
      return r;
    }

    /* Guarded writes: latency of an enabled stream, carrier of an enabled or flushing one, and enables */
    int enabled_bit = (m.stream_dl[s] >> 31) & 1;
    int carrier_change = is_stream && (data & 0x1FF) != (m.stream_dl[s] & 0x1FF);
    if ((!is_stream && enabled_bit) ||
        (carrier_change && (stream_enabled(s) || busy_for_write(t, "a carrier change"))) ||
        (is_stream && enable_refused(reg, data & field, t))) {
      cover(COVER_PSLVERR_GUARD);
      r.slverr = 1;
      return r;
    }
    if (is_stream)
      apply_enables(reg, data & field, t);
    else
      *reg = data & field;
    return r;
  }
  if (address >= CQM_REG_EAXC_DL && address < CQM_REG_EAXC_UL + 0x40) {
    int n = (address - CQM_REG_EAXC_DL) >> 2;
    uint32_t *reg = n < CQM_ENTRIES ? &m.eaxc_dl[n] : &m.eaxc_ul[n - CQM_ENTRIES];
    if (!write) {
      r.value = *reg;
      return r;
    }
    if (!eaxc_value_ok(data)) {
      cover(COVER_PSLVERR_VALUE);
      r.slverr = 1;
      return r;
    }
    if ((n < CQM_ENTRIES && enable_refused(reg, data & 0xFF7FFFFFu, t)) ||
        (n >= CQM_ENTRIES && cqm_ul_enable_refused(reg, data & 0xFF7FFFFFu, t))) {
      cover(COVER_PSLVERR_GUARD);
      r.slverr = 1;
      return r;
    }
    if (n < CQM_ENTRIES) {
      apply_enables(reg, data & 0xFF7FFFFFu, t);
    } else {
      *reg = data & 0xFF7FFFFFu;
      cqm_ul_forget_disabled();
    }
    return r;
  }
  if (address >= CQM_REG_VLAN_VID && address < CQM_REG_VLAN_VID + 16) {
    target = &m.vid[(address - CQM_REG_VLAN_VID) >> 2];
    mask = 0xFFF;
  } else if (address >= CQM_REG_T2A_MIN_UP && address <= CQM_REG_TA3_MAX) {
    target = &m.shadow[(address - CQM_REG_T2A_MIN_UP) >> 2];
  }

  switch (address) {
    case CQM_REG_ID:
      if (write) r.slverr = 1;
      r.value = CQM_ID_VALUE;
      return r;
    case CQM_REG_CTRL:
      target = &m.ctrl;
      mask = 0x3;
      break;
    case CQM_REG_STATUS:
      if (write) {
        r.slverr = 1;
        return r;
      }
      r.value = (timeline_known && timeline_valid(t)) | (m.pending_valid << 1);
      if (m.aligned && timeline_known && t >= m.valid_lo && t < m.valid_hi) r.exact = 0;
      if (commit_in_check(t)) r.exact = 0;
      return r;
    case CQM_REG_IRQ_STATUS:
      if (timeline_known) settle_irq(t);
      if (write) m.irq_status &= ~data;
      r.value = m.irq_status;
      if (!write && commit_in_check(t)) r.exact = 0;
      if (!write && timeline_known && flush_busy_exact(t, &exact) && !exact) r.exact = 0;
      if (!write && timeline_known && step_missed_open(t, 0)) r.exact = 0;
      return r;
    case CQM_REG_IRQ_ENABLE:
      target = &m.irq_enable;
      mask = 0x1FF;
      break;
    case CQM_REG_MAC_DA_LO:
      target = &m.da_lo;
      break;
    case CQM_REG_MAC_DA_HI:
      target = &m.da_hi;
      mask = 0xFFFF;
      break;
    case CQM_REG_ETHERTYPE:
      target = &m.ethertype;
      mask = 0xFFFF;
      break;
    case CQM_REG_VLAN_CTRL:
      target = &m.vlan_ctrl;
      mask = 0xF3;
      break;
    case CQM_REG_EAXC_FIELDS:
      if (write && !eaxc_fields_ok(data)) {
        cover(COVER_PSLVERR_VALUE);
        r.slverr = 1;
        return r;
      }
      target = &m.eaxc_fields;
      mask = 0xFFFF;
      break;
    case CQM_REG_EPOCH_LO:
      target = &m.epoch_lo;
      break;
    case CQM_REG_EPOCH_HI:
      target = &m.epoch_hi;
      if (write) {
        /* The flush keeps the symbols of the previous grid, so it comes first. Before the timeline is first
           valid nothing can be stored, and nothing is disabled. */
        int flushes = timeline_known && m.aligned && (m.first_valid_passed || (int64_t)(t - m.first_valid) >= 0);
        if (flushes) epoch_flush(t);
        m.previous_epoch = m.epoch;
        m.epoch = ((uint64_t)data << 32) | m.epoch_lo;
        m.epoch_from = t + EPOCH_APPLY_DELAY;
        m.epoch_written = timeline_known && m.aligned;
        if (m.aligned) cqm_set_valid_from(t);
        if (flushes) epoch_resume(t);
        cqm_ul_epoch_write(t);
      }
      break;
    case CQM_REG_WIN_CTRL:
      if (write) {
        if (data & 1) commit(t);
        return r;
      }
      r.value = (m.pending_valid << 1) | (m.refused << 2);
      if (commit_in_check(t)) r.exact = 0;
      return r;
    case CQM_REG_TIME_LO:
    case CQM_REG_TIME_HI:
    case CQM_REG_BUF_STATUS:
      if (write) r.slverr = 1;
      r.exact = 0;
      return r;
    case CQM_REG_DL_FLUSH:
      if (write) {
        r.slverr = 1;
        return r;
      }
      exact = 1;
      r.value = (uint32_t)(timeline_known ? flush_busy_exact(t, &exact) : m.flush_busy);
      r.exact = exact;
      return r;
    case CQM_REG_TIME_STEP_LO:
    case CQM_REG_TIME_STEP_HI:
      if (write) r.slverr = 1;
      r.value = (uint32_t)((uint64_t)m.time_step >> (address == CQM_REG_TIME_STEP_HI ? 32 : 0));
      return r;
    default:
      break;
  }
  if (!target) {
    cover(COVER_PSLVERR_ADDRESS);
    r.slverr = 1;
    return r;
  }
  if (write) *target = data & mask;
  r.value = *target;
  return r;
}

uint32_t cqm_counter(int index) { return m.counter[index]; }

int cqm_internal_errors(void) { return m.internal_errors; }

/* FRAME PARSING */
static unsigned be16(const uint8_t *p) { return (p[0] << 8) | p[1]; }
static unsigned be24(const uint8_t *p) { return (p[0] << 16) | (p[1] << 8) | p[2]; }

static int match_entry(const uint32_t *table, uint16_t eaxc) {
  int du_width = m.eaxc_fields & 0xF;
  uint16_t mask = (uint16_t)(0xFFFFu >> du_width);
  for (int n = 0; n < CQM_ENTRIES; n++) {
    if (((table[n] >> 16) & 1) && ((table[n] ^ eaxc) & mask) == 0) return n;
  }
  return -1;
}

static int du_port(uint16_t eaxc) {
  int du_width = m.eaxc_fields & 0xF;
  return du_width ? eaxc >> (16 - du_width) : 0;
}

/* SEQ_ID, returns 0 to drop as a duplicate */
static int seq_check(int plane, int entry, int port, uint8_t value) {
  seq_state_t *state = &m.seq[plane][entry][port];
  int code = (entry << 2) | 3;
  int d = (int8_t)(uint8_t)(value - state->expected);
  /* The values below the first one count as received */
  if (!state->seen) {
    cover(COVER_SEQ_FIRST);
    state->seen = 1;
    state->expected = value + 1;
    state->history = 0xFFFFFFFFu;
    state->span = 1;
    return 1;
  }
  if (d >= 0) {
    int shift = d + 1;
    cover(d ? COVER_SEQ_GAP : COVER_SEQ_NEXT);
    int missing = shift > 32 ? shift - 32 : 0;
    for (int bit = 31; bit > 31 - shift && bit >= 0; bit--)
      if (!((state->history >> bit) & 1)) missing++;
    m.counter[CQM_COUNTER(plane, code, CQM_MISSING)] += missing;
    state->history = shift >= 32 ? 0 : state->history << shift;
    state->history |= 1;
    state->span = state->span + shift > 32 ? 32 : state->span + shift;
    state->expected = value + 1;
    return 1;
  }
  if (d >= -32) {
    int bit = -d - 1;
    if ((state->history >> bit) & 1) {
      cover(bit >= state->span ? COVER_SEQ_BELOW_FIRST : COVER_SEQ_DUPLICATE);
      count(CQM_COUNTER(plane, code, CQM_DUPLICATE));
      return 0;
    }
    state->history |= 1u << bit;
    cover(COVER_SEQ_REORDER);
    count(CQM_COUNTER(plane, code, CQM_REORDER));
    return 1;
  }
  cover(COVER_SEQ_FAR_BEHIND);
  count(CQM_COUNTER(plane, code, CQM_REORDER));
  return 1;
}

/* RESOLUTION */
typedef cqm_resolved_t resolved_t;

/* On the frame grid of the epoch in force at a, whatever steps local time took since */
static resolved_t resolve(uint64_t a, int mu, int frame, int subframe, int slot, int symbol) {
  resolved_t r = {0, 0, 0, 0, 0, 0};
  uint64_t epoch = epoch_at(a);
  if (subframe > 9 || slot >= (1 << mu) || symbol > 13) return r;
  uint64_t reference = (a - epoch) / CQM_CYCLES_PER_FRAME;
  int d = (int8_t)(uint8_t)(frame - (int)(reference & 0xFF));
  r.ok = 1;
  r.frame_count = reference + (int64_t)d;
  r.air = air_on(epoch, mu, r.frame_count, subframe, slot * 14 + symbol);
  r.slot_air = air_on(epoch, mu, r.frame_count, subframe, slot * 14);
  r.abs_slot = (uint32_t)(((r.frame_count * 10 + subframe) << mu) + slot) & 0xFFFF;
  r.abs_symbol = (r.abs_slot * 14 + symbol) & 0xFFFF;
  return r;
}

cqm_resolved_t cqm_resolve(uint64_t a, int mu, int frame, int subframe, int slot, int symbol) {
  return resolve(a, mu, frame, subframe, slot, symbol);
}

/* early -1, on time 0, late 1 */
static int judge(uint64_t a, uint64_t air, uint64_t early_offset, uint64_t late_offset) {
  uint32_t early_edge = (uint32_t)(air - early_offset);
  uint32_t late_edge = (uint32_t)(air - late_offset);
  /* Only the timeline's first derivation after reset makes a message late */
  if (!m.aligned || (!m.first_valid_passed && (int64_t)(a - m.first_valid) < 0)) {
    cover(COVER_INVALID_TIMELINE);
    return 1;
  }
  int32_t from_early = (int32_t)((uint32_t)a - early_edge), from_late = (int32_t)((uint32_t)a - late_edge);
  if (from_early == 0) cover(COVER_EDGE_EARLY_EXACT);
  if (from_early == -1) cover(COVER_EDGE_EARLY_MINUS_1);
  if (from_late == 0) cover(COVER_EDGE_LATE_EXACT);
  if (from_late == 1) cover(COVER_EDGE_LATE_PLUS_1);
  if (from_early < 0) return -1;
  if (from_late > 0) return 1;
  return 0;
}

static int timing_kind(int verdict) { return verdict < 0 ? CQM_EARLY : verdict > 0 ? CQM_LATE : CQM_ONTIME; }

static int comp_supported(uint8_t comp) { return cqf_bfp_width(comp) >= 0; }

/* ROWS */
static uint64_t release_of(int stream, uint64_t air) { return air - m.latency_dl[stream]; }

/* The long cyclic prefix falls in the even slots of a 60 kHz subframe only, so the span is taken
   within the slot's own place in its subframe */
static uint64_t row_seal(int stream, int mu, uint64_t slot_air, uint32_t abs_slot) {
  int first = 14 * (int)(abs_slot & ((1u << mu) - 1u));
  return release_of(stream, slot_air + symbol_start(mu, first + 13) - symbol_start(mu, first)) - CQM_LEAD;
}

static int row_live(const row_t *row, uint64_t a) { return row->live && a < row->seal_at; }

static const row_entry_t *row_lookup(int stream, const resolved_t *where, uint16_t id, int symbol,
                                     uint64_t a) {
  const row_t *row = &m.row[stream][where->abs_slot & 3];
  if (!row_live(row, a) || row->slot_air != where->slot_air) return NULL;
  for (int i = 0; i < row->count; i++) {
    const row_entry_t *e = &row->entry[i];
    if (e->id == id && symbol >= e->start_symbol && symbol < e->start_symbol + e->num_symbol) return e;
  }
  return NULL;
}

/* C-PLANE */
typedef struct {
  uint16_t id;
  int rb, sym_inc, start_prb, num_prb, num_symbol, start_symbol;
  uint16_t re_mask, beam;
  uint32_t freq_offset;
  int rejected;
} csection_t;

static void cplane(const uint8_t *p, const uint8_t *end, int direction, int entry, uint64_t a) {
  const uint32_t *table = direction ? m.eaxc_dl : m.eaxc_ul;
  int plane = direction ? CQM_PLANE_DLC : CQM_PLANE_ULC;
  uint32_t config = table[entry];
  int def_mu = (config >> 20) & 3;
  int mu_mask = (config >> 17) & 7;
  int corrupt = 0;
  csection_t section[256];
  int sections = 0, extensions = 0, bad_sections = 0;

  if (end - p < 8) {
    corrupt = 1;
    cover(COVER_CMSG_SHORT_HEADER);
  }
  int frame = corrupt ? 0 : p[1];
  int subframe = corrupt ? 0 : p[2] >> 4;
  int slot = corrupt ? 0 : (be16(p + 2) >> 6) & 0x3F;
  int start_symbol = corrupt ? 0 : p[3] & 0x3F;
  int declared = corrupt ? 0 : p[4];
  int type = corrupt ? -1 : p[5];
  int mu = def_mu;
  uint8_t comp = 0;
  int header = 8;
  cqm_ul_message_t message = {type, frame, subframe, slot, 0, 0, 0, 0, (uint8_t)(corrupt ? 0 : p[0] & 0xF)};

  if (type == 0 || type == 3) {
    header = 12;
    if (end - p < header) {
      corrupt = 1;
    } else {
      int fs = p[8] & 0xF;
      if (fs < 3 && ((mu_mask >> fs) & 1)) {
        mu = fs;
      } else if (direction || type != 3 || fs < 12) {
        corrupt = 1;
        cover(COVER_CMSG_NO_STREAM);
      } else {
        cover(COVER_CMSG_PRACH_DEFAULT);
      }
      comp = type == 3 ? p[11] : 0;
      message.frame_structure = p[8];
      message.time_offset = (uint16_t)be16(p + 6);
      message.cp_length = (uint16_t)be16(p + 9);
    }
  } else if (type == 1) {
    comp = p[6];
  } else if (!corrupt) {
    corrupt = 1;
    cover(COVER_CMSG_TYPE);
  }
  int stream = (entry << 2) | mu;
  int carrier = direction ? stream_prbs(stream) : cqm_ul_stream_prbs(stream);
  message.comp = comp;

  resolved_t where = resolve(a, mu, frame, subframe, slot, start_symbol);
  if (!where.ok && !corrupt) {
    corrupt = 1;
    cover(COVER_CMSG_RESOLVE);
  }
  if (corrupt) {
    count(CQM_COUNTER(plane, stream, CQM_CORRUPT));
    return;
  }

  /* Early and late messages are not parsed further */
  const window_set_t *w = window_at(a);
  int verdict = direction ? judge(a, where.air, w->cycles[CQM_W_T2A_MAX_UP] + w->cycles[CQM_W_TCP_ADV_DL],
                                  w->cycles[CQM_W_T2A_MIN_UP] + w->cycles[CQM_W_TCP_ADV_DL])
                          : judge(a, where.air, w->cycles[CQM_W_T2A_MAX_CP_UL], w->cycles[CQM_W_T2A_MIN_CP_UL]);
  if (verdict != 0) {
    count(CQM_COUNTER(plane, stream, timing_kind(verdict)));
    return;
  }

  /* A stream that is not enabled takes no sections */
  if (direction ? !stream_on(stream, a) : !cqm_ul_stream_running(stream)) {
    count(CQM_COUNTER(plane, stream, CQM_CORRUPT));
    return;
  }

  /* Sections. Type 0 has no udCompHdr. */
  int comp_bad = type != 0 && !comp_supported(comp);
  const uint8_t *q = p + header;
  int section_bytes = type == 3 ? 12 : 8;
  int previous_start = start_symbol;
  for (int s = 0; !corrupt && s < declared; s++) {
    csection_t *c = &section[sections++];
    if (end - q < section_bytes) {
      corrupt = 1;
      cover(COVER_CMSG_SHORT_SECTION);
      break;
    }
    unsigned head = be24(q);
    c->id = head >> 12;
    c->rb = (head >> 11) & 1;
    c->sym_inc = (head >> 10) & 1;
    c->start_prb = head & 0x3FF;
    c->num_prb = q[3];
    c->re_mask = be16(q + 4) >> 4;
    c->num_symbol = q[5] & 0xF;
    int ef = q[6] >> 7;
    c->beam = be16(q + 6) & 0x7FFF;
    c->freq_offset = type == 3 ? be24(q + 8) : 0;
    c->start_symbol = s == 0 ? start_symbol : previous_start + c->sym_inc;
    previous_start = c->start_symbol;
    q += section_bytes;

    /* extLen is in 4-byte words, header included, and 16 bits wide for types 11, 19 and 20 */
    while (ef) {
      int ext_type = end - q >= 1 ? q[0] & 0x7F : 0;
      int wide = ext_type == 11 || ext_type == 19 || ext_type == 20;
      int length = end - q < (wide ? 3 : 2) ? -1 : wide ? (int)be16(q + 1) : q[1];
      if (length <= 0 || end - q < 4 * length) {
        corrupt = 1;
        cover(length == 0 ? COVER_CMSG_EXT_ZERO : COVER_CMSG_EXT_SHORT);
        break;
      }
      ef = q[0] >> 7;
      q += 4 * length;
      extensions++;
    }
    if (c->num_prb == 0) c->num_prb = carrier - c->start_prb;
    c->rejected = comp_bad || c->rb || c->num_symbol == 0 || c->start_symbol + c->num_symbol > 14 ||
                  c->num_prb <= 0 || c->start_prb + c->num_prb > carrier;
    bad_sections += c->rejected;
    if (comp_bad) cover(COVER_CSEC_COMP);
    if (c->rb) cover(COVER_CSEC_RB);
    if (c->num_symbol == 0) cover(COVER_CSEC_NUM_SYMBOL);
    if (c->start_symbol + c->num_symbol > 14) cover(COVER_CSEC_PAST_13);
    if (c->num_prb <= 0 || c->start_prb + c->num_prb > carrier) cover(COVER_CSEC_PRB_RANGE);
    if (c->rejected && type == 0) cover(COVER_CSEC_TYPE0);
  }
  if (corrupt) {
    count(CQM_COUNTER(plane, stream, CQM_CORRUPT));
    return;
  }

  /* A section failing its own checks is dropped alone, and its message counts as corrupt */
  count(CQM_COUNTER(plane, stream, bad_sections ? CQM_CORRUPT : CQM_ONTIME));
  m.counter[CQM_COUNTER(plane, stream, CQM_EXTENSION)] += extensions;
  if (type == 0) return;
  if (!direction) {
    cqm_ul_section_t stored[256];
    int kept = 0;
    for (int s = 0; s < sections; s++) {
      const csection_t *c = &section[s];
      if (c->rejected) continue;
      cqm_ul_section_t *u = &stored[kept++];
      u->id = c->id;
      u->start_symbol = c->start_symbol;
      u->num_symbol = c->num_symbol;
      u->start_prb = c->start_prb;
      u->num_prb = c->num_prb;
      u->re_mask = c->re_mask;
      u->beam = c->beam;
      u->freq_offset = c->freq_offset;
    }
    cqm_ul_store(stream, &where, &message, stored, kept, a);
    return;
  }

  /* Insert in the row of the slot */
  row_t *row = &m.row[stream][where.abs_slot & 3];
  for (int s = 0; s < sections; s++) {
    const csection_t *c = &section[s];
    if (c->rejected) continue;
    if (row_live(row, a) && row->slot_air != where.slot_air) {
      count(CQM_GLOBAL(CQM_ROW_STALE));
      continue;
    }
    if (!row_live(row, a)) {
      memset(row, 0, sizeof(*row));
      row->live = 1;
      row->slot_air = where.slot_air;
      row->seal_at = row_seal(stream, mu, where.slot_air, where.abs_slot);
    }
    if (row->count == CQM_ROW_ENTRIES) {
      count(CQM_GLOBAL(CQM_ROW_FULL));
      continue;
    }
    int overlap = 0;
    for (int i = 0; i < row->count; i++) {
      const row_entry_t *e = &row->entry[i];
      int symbols = c->start_symbol < e->start_symbol + e->num_symbol &&
                    e->start_symbol < c->start_symbol + c->num_symbol;
      int prbs = c->start_prb < e->start_prb + e->num_prb && e->start_prb < c->start_prb + c->num_prb;
      if (symbols && (e->id == c->id || prbs)) overlap = 1;
    }
    if (overlap) {
      count(CQM_GLOBAL(CQM_ROW_OVERLAP));
      continue;
    }
    row_entry_t *e = &row->entry[row->count++];
    e->id = c->id;
    e->start_symbol = c->start_symbol;
    e->num_symbol = c->num_symbol;
    e->start_prb = c->start_prb;
    e->num_prb = c->num_prb;
    e->re_mask = c->re_mask;
    e->beam = c->beam;
  }
}

/* BUFFER */
/* The store that holds the PRB record of a symbol, which outlives the release of its context */
static store_t *record_find(int stream, uint64_t air) {
  store_t *record = NULL;
  for (int i = 0; i < STORES; i++) {
    store_t *s = &m.store[i];
    if (!s->used || s->stream != stream || s->air != air) continue;
    if (!s->freed) return s;
    record = s;
  }
  return record;
}

/* An unused slot is taken before a stale one. The testbench hands the model a frame as soon as its command is
   taken, which can be long before its arrival, so a store that is stale at the frame's arrival may still be
   read by the beamformer check of a release that comes first. */
static store_t *store_find(int stream, uint64_t air, int create, uint64_t a) {
  store_t *unused = NULL, *stale = NULL;
  for (int i = 0; i < STORES; i++) {
    store_t *s = &m.store[i];
    if (s->used && !s->freed && s->stream == stream && s->air == air) return s;
    if (!unused && !s->used) unused = s;
    if (!stale && s->used && (int64_t)(a - (s->due + 1000000)) > 0 &&
        (!s->kept_descriptor || (int64_t)(a - s->kept_due) > 0))
      stale = s;
  }
  store_t *free_slot = unused ? unused : stale;
  if (!create || !free_slot) return NULL;
  const store_t *record = record_find(stream, air);
  if (record == free_slot) record = NULL;
  memset(free_slot, 0, sizeof(*free_slot));
  if (record) {
    memcpy(free_slot->stored, record->stored, sizeof(record->stored));
    memcpy(free_slot->beam, record->beam, sizeof(record->beam));
    memcpy(free_slot->re, record->re, sizeof(record->re));
  }
  free_slot->used = 1;
  free_slot->stream = stream;
  free_slot->air = air;
  free_slot->release = release_of(stream, air);
  free_slot->due = free_slot->release + CQM_CREDIT_DELAY;

  /* A symbol that is not released has its credit queued when its data is dropped, by its release cycle plus
     6,144, so it can wait behind every credit sealed by then. The bound is taken off when it is released. */
  free_slot->late_due = free_slot->release + CQM_DROP_BOUND + CQM_LEAD + CQM_CREDIT_DELAY;

  /* Credits come back in seal order, so one sealed after a step back waits for those sealed before it */
  if (m.credit_floor_valid && (int64_t)(m.credit_floor - free_slot->due) > 0) free_slot->due = m.credit_floor;
  return free_slot;
}

/* A fragment of a message that ends bad holds its blocks until the message ends, or until the flush
   credit if its stream is disabled while it arrives */
static void orphan_add(int stream, int blocks) {
  orphan_t *slot = NULL;
  for (int i = 0; i < ORPHANS && !slot; i++) {
    orphan_t *o = &m.orphan[i];
    if (!o->used || (!o->flushed && (int64_t)(dry_start - o->end) > 0) ||
        (o->flushed && (int64_t)(dry_start - (o->due + 2 * CQM_CREDIT_TIMEOUT)) > 0))
      slot = o;
  }
  if (!slot) {
    m.internal_errors++;
    printf("ERROR model: orphan table full\n");
    return;
  }
  memset(slot, 0, sizeof(*slot));
  slot->used = 1;
  slot->stream = stream;
  slot->start = dry_start;
  slot->end = dry_end;
  slot->blocks = blocks;
}

static int admit(int stream, uint64_t air, int context, int bytes, uint64_t a) {
  int blocks = (bytes + 63) / 64;
  int blocks_used = 0, descriptors_used = 0, blocks_most = 0;
  store_t *own = store_find(stream, air, 0, a);
  if (!dry) m.last_judged = a;
  for (int i = 0; i < STORES; i++) {
    store_t *s = &m.store[i];
    if (!s->used) continue;
    uint64_t latest = s->late_due && (int64_t)(s->late_due - s->due) > 0 ? s->late_due : s->due;
    if ((int64_t)(a - latest) < 0) blocks_most += s->blocks;
    if (s->kept_descriptor && (int64_t)(a - s->kept_due) < 0) descriptors_used++;
    if ((int64_t)(a - s->due) >= 0) {
      if (s->blocks && (int64_t)(a - s->due) < 100000) cover(COVER_CREDIT_RETURNED);
      continue;
    }
    blocks_used += s->blocks;
    descriptors_used += s->descriptors;
    if (s != own && (!s->freed || s->passed) && s->stream == stream && s->context == context && s->descriptors &&
        (int64_t)(a - s->release) < 0) {
      count(CQM_GLOBAL(CQM_CTX_BUSY));
      return 0;
    }
  }
  if ((int64_t)(a - (release_of(stream, air) - CQM_LEAD)) >= 0) {
    count(CQM_GLOBAL(CQM_CTX_SEALED));
    return 0;
  }
  if (own && own->descriptors >= CQM_CONTEXT_DESCRIPTORS) {
    count(CQM_GLOBAL(CQM_DL_DESC));
    return 0;
  }
  if (blocks_used + blocks > CQM_BLOCKS || descriptors_used + 1 > CQM_DESCRIPTORS) {
    count(CQM_GLOBAL(CQM_DL_EXHAUST));
    raise_irq(CQM_IRQ_EXHAUST);
    return 0;
  }
  if (dry) {
    orphan_add(stream, blocks);
    return 1;
  }
  own = store_find(stream, air, 1, a);
  if (!own) {
    m.internal_errors++;
    printf("ERROR model: store table full\n");
    return 0;
  }
  own->context = context;
  own->blocks += blocks;
  own->descriptors += 1;
  if ((uint32_t)(blocks_used + blocks) > m.peak_blocks) m.peak_blocks = (uint32_t)(blocks_used + blocks);
  if ((uint32_t)(blocks_most + blocks) > m.peak_most) m.peak_most = (uint32_t)(blocks_most + blocks);
  return 1;
}

static void unpack_prb(const uint8_t *data, uint8_t comp, uint32_t *re) {
  int16_t value[CQF_BFP_VALUES];
  cqf_bfp_decompress_prb(data, comp, value);
  for (int k = 0; k < 12; k++) re[k] = (uint32_t)(uint16_t)value[2 * k + 1] << 16 | (uint16_t)value[2 * k];
}

/* U-PLANE */
#define UP_SECTIONS 2400 /* 4-byte sections that cover no PRB fill a 9,000-byte payload with 2,250 */

static void uplane(const uint8_t *p, const uint8_t *end, int entry, uint64_t a) {
  uint32_t config = m.eaxc_dl[entry];
  int def_mu = (config >> 20) & 3;
  int mu_mask = (config >> 17) & 7;
  int up_comp = (config >> 22) & 1;
  uint8_t static_comp = config >> 24;
  int corrupt = end - p < 4;
  int frame = corrupt ? 0 : p[1];
  int subframe = corrupt ? 0 : p[2] >> 4;
  int slot = corrupt ? 0 : (be16(p + 2) >> 6) & 0x3F;
  int symbol = corrupt ? 0 : p[3] & 0x3F;
  int mu = def_mu;

  /* Bind */
  if (!corrupt && end - p >= 7) {
    uint16_t first_id = be24(p + 4) >> 12;
    for (int candidate = 0; candidate < 3; candidate++) {
      if (!((mu_mask >> candidate) & 1) || !stream_on((entry << 2) | candidate, a)) continue;
      resolved_t where = resolve(a, candidate, frame, subframe, slot, symbol);
      if (where.ok && row_lookup((entry << 2) | candidate, &where, first_id, symbol, a)) {
        mu = candidate;
        cover(mu == def_mu ? COVER_UMSG_DEFAULT_BIND : COVER_UMSG_BOUND_OTHER_MU);
        break;
      }
    }
  }
  int stream = (entry << 2) | mu;
  int carrier = stream_prbs(stream);
  resolved_t where = resolve(a, mu, frame, subframe, slot, symbol);
  if (!where.ok && !corrupt) {
    corrupt = 1;
    cover(COVER_UMSG_RESOLVE);
  }

  /* Parse sections */
  struct {
    uint16_t id;
    int start_prb, num_prb;
    uint8_t comp;
    const uint8_t *data;
  } section[UP_SECTIONS];
  int sections = 0;
  const uint8_t *q = p + 4;
  while (!corrupt && q < end) {
    if (end - q < 4 || sections == UP_SECTIONS) {
      corrupt = 1;
      cover(COVER_UMSG_SHORT);
      break;
    }
    unsigned head = be24(q);
    section[sections].id = head >> 12;
    section[sections].start_prb = head & 0x3FF;
    section[sections].num_prb = q[3] ? q[3] : carrier - (int)(head & 0x3FF);
    q += 4;
    uint8_t comp = static_comp;
    if (up_comp) {
      if (end - q < 2) {
        corrupt = 1;
        break;
      }
      comp = q[0];
      q += 2;
    }
    if (!comp_supported(comp)) {
      corrupt = 1;
      cover(COVER_UMSG_COMP);
      break;
    }

    /* numPrbu 0 from at or past the carrier's end covers no PRB */
    if (section[sections].num_prb < 0) section[sections].num_prb = 0;
    int bytes = section[sections].num_prb * (comp ? 3 * (comp >> 4 ? comp >> 4 : 16) + 1 : 48);
    if (end - q < bytes) {
      corrupt = 1;
      cover(COVER_UMSG_SHORT);
      break;
    }
    section[sections].comp = comp;
    section[sections].data = q;
    q += bytes;
    sections++;
  }
  if (corrupt) {
    count(CQM_COUNTER(CQM_PLANE_DLU, stream, CQM_CORRUPT));
    return;
  }

  const window_set_t *w = window_at(a);
  int verdict = judge(a, where.air, w->cycles[CQM_W_T2A_MAX_UP], w->cycles[CQM_W_T2A_MIN_UP]);
  count(CQM_COUNTER(CQM_PLANE_DLU, stream, timing_kind(verdict)));
  if (verdict != 0) return;

  /* Match and store */
  for (int s = 0; s < sections; s++) {
    const row_entry_t *e = row_lookup(stream, &where, section[s].id, symbol, a);
    int first = section[s].start_prb, last = first + section[s].num_prb;
    if (section[s].num_prb == 0) {
      cover(COVER_UMSG_EMPTY_SECTION);
      count(CQM_GLOBAL(CQM_UP_RANGE));
      continue;
    }
    if (!e) {
      count(CQM_GLOBAL(CQM_UP_NOMATCH));
      continue;
    }
    if (first < e->start_prb || last > e->start_prb + e->num_prb) {
      count(CQM_GLOBAL(CQM_UP_RANGE));
      continue;
    }
    int prb_bytes = cqf_bfp_prb_bytes(section[s].comp);
    store_t *existing = record_find(stream, where.air);
    int duplicate = 0;
    int prb = first;
    while (prb < last) {
      if (existing && existing->stored[prb]) {
        duplicate = 1;
        prb++;
        continue;
      }
      int run_end = prb;
      while (run_end < last && !(existing && existing->stored[run_end])) run_end++;
      if (prb != first || run_end != last) cover(COVER_FRAGMENT_SPLIT);
      if (dry) {
        admit(stream, where.air, where.abs_symbol & 15, (run_end - prb) * prb_bytes, a);
        prb = run_end;
        continue;
      }
      if (admit(stream, where.air, where.abs_symbol & 15, (run_end - prb) * prb_bytes, a)) {
        store_t *store = store_find(stream, where.air, 0, a);
        existing = store;
        for (int r = prb; r < run_end; r++) {
          store->stored[r] = 1;
          store->beam[r] = e->beam;
          unpack_prb(section[s].data + (r - first) * prb_bytes, section[s].comp, store->re[r]);
          for (int k = 0; k < 12; k++)
            if (!((e->re_mask >> (11 - k)) & 1)) store->re[r][k] = 0;
        }
      } else {
        store_t *shadow = store_find(stream, where.air, 1, a);
        for (int r = prb; shadow && r < run_end; r++) {
          shadow->offered[r] = 1;
          shadow->offered_beam[r] = e->beam;
          unpack_prb(section[s].data + (r - first) * prb_bytes, section[s].comp, shadow->offered_re[r]);
          for (int k = 0; k < 12; k++)
            if (!((e->re_mask >> (11 - k)) & 1)) shadow->offered_re[r][k] = 0;
        }
      }
      prb = run_end;
    }
    if (duplicate) count(CQM_GLOBAL(CQM_UP_DUP_PRB));
  }
}

/* INGRESS */
static void frame_checks(const uint8_t *bytes, int length, uint64_t a);

void cqm_frame(const uint8_t *bytes, int length, uint64_t a, int good) {
  /* Stamped just before a switch, so the design sees it after the switch */
  if (m.pending_valid && (int64_t)(a - m.pending_at) < 0 && (int64_t)(a + 2000 - m.pending_at) >= 0)
    cover(COVER_PREVIOUS_SET);
  advance(a);
  if (trace) printf("model: frame at %llu, %d bytes%s\n", (unsigned long long)a, length, good ? "" : ", bad");
  if (!good) {
    m.bad_frames++;
    count(CQM_GLOBAL(CQM_ABORT));
    raise_irq(CQM_IRQ_ABORT);
    dry = 1;
    dry_start = a;
    dry_end = a + ((uint64_t)(length + 7) / 8 * 491520u + 390624u) / 390625u;
  }
  frame_checks(bytes, length, a);
  dry = 0;
}

static void frame_checks(const uint8_t *bytes, int length, uint64_t a) {

  /* Ethernet */
  uint64_t da = ((uint64_t)be16(bytes) << 32) | ((uint64_t)be16(bytes + 2) << 16) | be16(bytes + 4);
  uint64_t own = ((uint64_t)(m.da_hi & 0xFFFF) << 32) | m.da_lo;
  if (!(da == own || (da == 0xFFFFFFFFFFFFull && (m.ctrl & 2)) || (m.ctrl & 1))) {
    count(CQM_GLOBAL(CQM_FILTER_DA));
    return;
  }
  int offset = 12;
  unsigned ethertype = be16(bytes + offset);
  int vlan_ok;
  if (ethertype == 0x8100) {
    unsigned vid = be16(bytes + 14) & 0xFFF;
    vlan_ok = 0;
    for (int n = 0; n < 4; n++)
      if (((m.vlan_ctrl >> (4 + n)) & 1) && m.vid[n] == vid) vlan_ok = 1;
    vlan_ok &= (m.vlan_ctrl >> 1) & 1;
    offset += 4;
    ethertype = be16(bytes + offset);
  } else {
    vlan_ok = m.vlan_ctrl & 1;
  }
  if (!vlan_ok) {
    count(CQM_GLOBAL(CQM_FILTER_VLAN));
    return;
  }
  if (ethertype != m.ethertype) {
    count(CQM_GLOBAL(CQM_FILTER_ETYPE));
    return;
  }
  offset += 2;

  /* eCPRI common header */
  const uint8_t *e = bytes + offset;
  int remaining = length - offset - 4;
  if ((e[0] >> 4) != 1 || (e[0] & 1)) {
    count(CQM_GLOBAL(CQM_ECPRI_HDR));
    return;
  }
  int type = e[1];
  if (type != 0 && type != 2 && type != 5) {
    count(CQM_GLOBAL(CQM_ECPRI_TYPE));
    return;
  }
  int size = be16(e + 2);
  if (type == 5) {
    if (dry) return;
    if (size > remaining) {
      cover(COVER_LENGTH_DELAY);
      count(CQM_GLOBAL(CQM_LENGTH));
    }
    else
      cqm_dm_message(e + 4, size, length, a);
    return;
  }
  if (!(e[7] >> 7) || (e[7] & 0x7F)) {
    count(CQM_GLOBAL(CQM_SEQ_SUBSEQ));
    return;
  }
  uint16_t eaxc = be16(e + 4);
  int direction = type == 0 ? 1 : e[8] >> 7;
  int entry = match_entry(direction ? m.eaxc_dl : m.eaxc_ul, eaxc);
  if (entry < 0) {
    count(CQM_GLOBAL(CQM_UNKNOWN_EAXC));
    return;
  }
  if (type == 0 && !(e[8] >> 7)) {
    count(CQM_GLOBAL(CQM_UP_DIR));
    return;
  }
  if (size > remaining) {
    count(CQM_GLOBAL(CQM_LENGTH));
    return;
  }
  int plane = type == 0 ? CQM_PLANE_DLU : direction ? CQM_PLANE_DLC : CQM_PLANE_ULC;
  if (dry && type != 0) return;
  if (!dry && !seq_check(plane, entry, du_port(eaxc), e[6])) return;

  if (type == 0)
    uplane(e + 8, e + 4 + size, entry, a);
  else
    cplane(e + 8, e + 4 + size, direction, entry, a);
}

/* RELEASE */
static uint64_t first_release(int s, uint64_t valid) {
  uint64_t enabled = m.start_landed[s] ? m.start_landing[s] : m.enabled_at[s];
  uint64_t from = enabled > valid ? enabled : valid;
  return from + CQM_FIRST_RELEASE_GAP;
}

static uint64_t stream_next(int s, uint64_t not_before, cqm_symbol_t *out) {
  int mu = s & 3;
  uint64_t latency = m.latency_dl[s];
  uint64_t target = not_before + latency; /* air not before */
  uint64_t frame_count = frame_count_at(target);
  for (;;) {
    uint64_t frame_start = m.epoch + frame_count * CQM_CYCLES_PER_FRAME;
    for (int subframe = 0; subframe < 10; subframe++) {
      for (int n = 0; n < (14 << mu); n++) {
        uint64_t air = frame_start + subframe * CQM_CYCLES_PER_SUBFRAME + symbol_start(mu, n);
        if ((int64_t)(air - target) < 0) continue;
        out->stream = s;
        out->mu = mu;
        out->air = air;
        out->release = air - latency;
        out->frame = (int)(frame_count & 0xFF);
        out->subframe = subframe;
        out->slot = n / 14;
        out->symbol = n % 14;
        out->num_prb = stream_prbs(s);
        return out->release;
      }
    }
    frame_count++;
  }
}

/* A flush keeps the symbols released up to W + 514. Its rows end, and its other contexts leave the
   lookup and come back as one credit, whose due time the release field carries. Fragments of messages
   still arriving that end bad may or may not have been admitted, and come back with the same credit. */
static void flush_start(const int *stopped, uint64_t t) {
  int count_stopped = 0;
  uint64_t due = t + CQM_FLUSH_CREDIT_DELAY;

  /* Credits fall due in write order, while the previous due time is less than the timeout behind */
  if (m.flush_due_valid && (int32_t)((uint32_t)t - (uint32_t)m.flush_due) < (int32_t)CQM_CREDIT_TIMEOUT &&
      (int32_t)((uint32_t)m.flush_due - (uint32_t)due) > 0)
    due = m.flush_due;
  m.flush_due = due;
  m.flush_due_valid = 1;
  if (!m.flush_busy || (int64_t)(t + 1 - m.flush_certain_until) > 0) m.flush_certain_until = t + 1;
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!stopped[s]) continue;
    count_stopped++;
    m.flushed[s] = 1;
    m.flush_keep_air[s] = t + CQM_FLUSH_KEEP + m.latency_dl[s];
    for (int r = 0; r < CQM_ROWS; r++) m.row[s][r].live = 0;
    if (m.aligned) {
      uint64_t from = first_release(s, m.valid_hi), last_kept = 0;
      cqm_symbol_t next;
      if ((int64_t)(t - 2 * CQM_SYMBOL_BASE - from) > 0) from = t - 2 * CQM_SYMBOL_BASE;
      for (stream_next(s, from, &next); (int64_t)(next.release - (t + CQM_FLUSH_KEEP)) <= 0;
           stream_next(s, next.release + 1, &next))
        last_kept = next.release;
      if (last_kept && (int64_t)(last_kept - m.flush_certain_until) > 0) m.flush_certain_until = last_kept;
    }
    for (int i = 0; i < STORES; i++) {
      store_t *store = &m.store[i];
      if (!store->used || store->freed || store->stream != s || (int64_t)(store->air - m.flush_keep_air[s]) <= 0)
        continue;
      /* A symbol sealed before a backward step keeps one descriptor in its seal's credit */
      if (store->sealed_back && store->descriptors) {
        store->kept_descriptor = 1;
        store->kept_due = store->due;
        store->descriptors--;
      }
      store->stream = -1;
      store->release = due - CQM_CREDIT_DELAY;
      store->due = due;
      store->late_due = 0;
    }
    for (int i = 0; i < ORPHANS; i++) {
      orphan_t *o = &m.orphan[i];
      if (!o->used || o->flushed || o->stream != s || (int64_t)(o->end - t) <= 0) continue;
      o->flushed = 1;
      o->due = due;
    }
  }
  cover(count_stopped > 1 || m.flush_busy ? COVER_FLUSH_SHARED : COVER_FLUSH);
  m.flush_busy = 1;
  m.flush_last = t;

}

/* EPOCH HOLD */
static int epoch_holding(uint64_t t) { return m.resume_at && (int64_t)(t - m.resume_at) < 0; }

/* An epoch write at t disables the enabled downlink streams of entry e as a disabling write at t + 3e does,
   without a register change, and each entry's flush makes its own credit. A write while the streams are held
   starts no flush. */
static void epoch_flush(uint64_t t) {
  int stopped[CQM_STREAMS], any = 0;
  if (epoch_holding(t)) return;
  m.resume_at = 0;
  for (int e = 0; e < CQM_ENTRIES; e++) {
    int entry_any = 0;
    for (int s = 0; s < CQM_STREAMS; s++) {
      stopped[s] = s >> 2 == e && stream_on(s, t + 1) && (s & 3) != 3;
      entry_any |= stopped[s];
    }
    if (!entry_any) continue;
    any = 1;
    uint64_t at = t + CQM_EPOCH_ENTRY_GAP * (uint64_t)e;
    flush_start(stopped, at);
    for (int s = 4 * e; s < 4 * e + 4; s++) {
      if (!stopped[s]) continue;
      m.paused_at[s] = at;
      m.resumed_at[s] = 1;
    }
  }
  if (any) m.resume_at = 1;
}

/* The held streams are enabled again together, the first enabled cycle 12,336 after the last epoch write, or
   once BUSY is clear if that is later, and start on the new grid by the start rule */
static void epoch_resume(uint64_t t) {
  uint64_t held_until = m.resume_at, resume = t + CQM_EPOCH_HOLD;
  if (!held_until) return;
  if (m.flush_busy && (int64_t)(m.flush_last + CQM_FLUSH_DONE_BOUND + 1 - resume) > 0)
    resume = m.flush_last + CQM_FLUSH_DONE_BOUND + 1;
  m.resume_at = resume;
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!m.resumed_at[s] || m.resumed_at[s] != held_until) continue;
    m.resumed_at[s] = resume;
    m.enabled_at[s] = resume;
    m.start_landed[s] = 0;
    m.restart_pending[s] = 0;
  }
}

/* The hold counts cycles, so a step moves its end in local time with it */
static void epoch_hold_step(uint64_t old_local, int64_t step) {
  if (!epoch_holding(old_local)) return;
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (m.resumed_at[s] != m.resume_at) continue;
    m.paused_at[s] += (uint64_t)step;
    m.resumed_at[s] += (uint64_t)step;
    m.enabled_at[s] += (uint64_t)step;
  }
  m.resume_at += (uint64_t)step;
}

/* Due time of the last credit sealed by local time t that is not yet returned. A symbol whose context held no
   data at its seal has no credit, so it holds back none sealed after the step. */
static void step_back_floor(uint64_t t) {
  for (int i = 0; i < STORES; i++) {
    const store_t *s = &m.store[i];
    if (!s->used || s->stream < 0 || !s->blocks || (int64_t)(s->release - CQM_LEAD - t) > 0) continue;

    /* Taken by a fragment judged at or after its due time, or by the timeout */
    int judged = m.last_judged && (int64_t)(m.last_judged - t) <= 0 && (int64_t)(m.last_judged - s->due) >= 0;
    int timed_out = (int64_t)(int32_t)((uint32_t)t - (uint32_t)s->due) >= (int64_t)CQM_CREDIT_TIMEOUT;
    if (judged || timed_out) continue;
    if (!m.credit_floor_valid || (int64_t)(s->due - m.credit_floor) > 0) m.credit_floor = s->due;
    m.credit_floor_valid = 1;
  }
}

/* A credit that a fragment or the timeout returned by local time t stays returned after a step back, although
   local time comes before its due time again. Its blocks and descriptors leave the store, which keeps its PRB
   record. A credit that may still wait behind an earlier one in seal order is left as it is. */
static void returned_before_step(uint64_t t) {
  for (int i = 0; i < STORES; i++) {
    store_t *s = &m.store[i];
    if (!s->used || (!s->blocks && !s->descriptors)) continue;
    uint64_t latest = s->late_due && (int64_t)(s->late_due - s->due) > 0 ? s->late_due : s->due;
    if ((int64_t)(latest - t) > 0) continue;
    int judged = m.last_judged && (int64_t)(m.last_judged - t) <= 0 && (int64_t)(m.last_judged - latest) >= 0;
    int timed_out = (int64_t)(int32_t)((uint32_t)t - (uint32_t)latest) >= (int64_t)CQM_CREDIT_TIMEOUT;
    if (!judged && !timed_out) continue;
    s->blocks = 0;
    s->descriptors = 0;
  }
}

#define BIG_STEP_BACK (1ull << 29)

/* After a step each running stream restarts by the first-release rule but never before its first
   unreleased symbol, and every symbol in between is discarded as a missed one, counted up to 65,535 per
   step and stream. Symbols up to the pulse's local time on the old timeline count as released. A stream
   still waiting for its restart after an earlier step is running too. The counts are complete by the
   latest release cycle among the symbols passed over, or 65,536 cycles after the timeline is valid again
   after the last step, whichever is later. */
void cqm_step_discard(uint64_t old_local, uint64_t local_after) {
  uint64_t valid = local_after + CQM_DERIVE_CYCLES, until = valid + CQM_STEP_COUNT_DELAY;
  int open = m.step_missed_open && (int64_t)(old_local - m.step_missed_until) <= 0, counted = open;

  /* Contexts released or dropped by the step are free, and after a step back the credits sealed from
     then on queue behind the last one sealed before it */
  for (int i = 0; i < STORES; i++) {
    store_t *store = &m.store[i];
    if (store->used && store->stream >= 0 && (int64_t)(store->release - old_local) <= 0) store->freed = 1;
  }
  if ((int64_t)(local_after - (old_local + 1)) < 0) {
    returned_before_step(old_local);
    step_back_floor(old_local);
    for (int i = 0; i < STORES; i++) {
      store_t *store = &m.store[i];
      if (store->used && store->stream >= 0 && !store->freed && store->descriptors &&
          (int64_t)(store->release - CQM_LEAD - old_local) <= 0)
        store->sealed_back = 1;
    }

    /* A row sealed before a step back stays ended, although local time comes to its seal cycle again */
    for (int s = 0; s < CQM_STREAMS; s++)
      for (int r = 0; r < CQM_ROWS; r++)
        if (m.row[s][r].live && (int64_t)(m.row[s][r].seal_at - old_local) <= 0) m.row[s][r].live = 0;
  }

  /* A step back of 2^29 cycles or more drops all the data held for symbols not yet released, a walk's among
     them, because their 16-bit absolute symbols would come round again in the walk. Their seals are taken in
     symbol order within 12,288 cycles after the timeline is valid again (20,480 when the step ends a walk),
     and each credit is due at the local time loaded plus 16,383, which is after the latest seal, so the seal
     order does not move it. Rows can be live only for the slots of these symbols and
     the three after each, and all of these stop being live, so no row of any stream is live after it. */
  if ((int64_t)(old_local + 1 - local_after) >= (int64_t)BIG_STEP_BACK) {
    for (int i = 0; i < STORES; i++) {
      store_t *store = &m.store[i];
      if (!store->used || store->stream < 0 || store->freed) continue;
      store->stream = -1;
      store->due = local_after - 1 + CQM_FLUSH_CREDIT_DELAY;
      store->release = store->due - CQM_CREDIT_DELAY;
      store->late_due = 0;
    }
    for (int s = 0; s < CQM_STREAMS; s++)
      for (int r = 0; r < CQM_ROWS; r++) m.row[s][r].live = 0;

    /* The dropped data comes back with these credits and not with those queued at its seals, so only the
       credits of symbols released before the step hold back those sealed after it */
    m.credit_floor_valid = 0;
    step_back_floor(old_local);
  }

  /* A forward step passes over the seals between the two local times, running stream or not. Those symbols
     are not released. Each keeps its context against other symbols until its release cycle, and its credit
     keeps the bound it was given. */
  if ((int64_t)(local_after - (old_local + 1)) > 0) {
    for (int i = 0; i < STORES; i++) {
      store_t *store = &m.store[i];
      uint64_t seal = store->release - CQM_LEAD;
      if (store->used && store->stream >= 0 && !store->freed && (int64_t)(seal - old_local) > 0 &&
          (int64_t)(seal - local_after) <= 0) {
        store->freed = 1;
        store->passed = 1;
      }
    }
  }

  /* A count still open at the step is not cancelled, and its bound runs from this step */
  if (open) {
    cover(COVER_STEP_COUNT_OPEN);
    if ((int64_t)(m.step_counted_last - until) > 0) until = m.step_counted_last;
  }
  for (int s = 0; s < CQM_STREAMS; s++) {
    cqm_symbol_t next, restart;
    uint32_t passed = 0;
    if (!stream_enabled(s) || (s & 3) == 3 || !m.aligned) continue;
    if (!m.restart_pending[s] && (int64_t)(first_release(s, m.valid_hi) - old_local) > 0) continue;
    uint64_t from = old_local + 1;
    if (m.done_air[s] && (int64_t)(m.done_air[s] + 1 - m.latency_dl[s] - from) > 0)
      from = m.done_air[s] + 1 - m.latency_dl[s];
    stream_next(s, from, &next);
    stream_next(s, first_release(s, valid), &restart);
    m.restart_pending[s] = 1;
    while ((int64_t)(next.release - restart.release) < 0) {
      if (!counted || (int64_t)(next.release - m.step_counted_last) > 0) m.step_counted_last = next.release;
      if ((int64_t)(next.release - until) > 0) until = next.release;
      counted = 1;
      if (passed < CQM_STEP_MISSED_MAX) count(CQM_GLOBAL(CQM_REL_MISSED));
      passed++;
      raise_irq(CQM_IRQ_REL_MISS);
      m.done_air[s] = next.air;
      stream_next(s, next.release + 1, &next);
    }
    if (passed > CQM_STEP_MISSED_MAX) cover(COVER_STEP_COUNT_LIMIT);
  }
  if (counted) {
    m.step_missed_open = 1;
    m.step_missed_until = until;
  }
}

/* Returns 1 and the next symbol, or 2 when the first release of a stream
   falls where the model cannot tell whether it is released. */
int cqm_next_symbol(uint64_t not_before, cqm_symbol_t *symbol) {
  int found = 0, ambiguous = 0;
  if (!m.aligned) return 0;
  for (int s = 0; s < CQM_STREAMS; s++) {
    cqm_symbol_t candidate;
    int kept = !stream_enabled(s) && m.flushed[s];
    if ((!stream_enabled(s) && !kept) || (s & 3) == 3) continue;
    uint64_t low = first_release(s, m.valid_lo), high = first_release(s, m.valid_hi);
    uint64_t from = not_before > high ? not_before : high;
    if (not_before < high) {
      cqm_symbol_t early;
      stream_next(s, not_before > low ? not_before : low, &early);
      if (early.release < high) ambiguous = 1;
    }
    /* A step back never brings a symbol round again */
    if (m.done_air[s] && (int64_t)(m.done_air[s] + 1 - m.latency_dl[s] - from) > 0)
      from = m.done_air[s] + 1 - m.latency_dl[s];
    stream_next(s, from, &candidate);
    if (kept && (int64_t)(candidate.air - m.flush_keep_air[s]) > 0) continue;
    if (!found || candidate.release < symbol->release) *symbol = candidate;
    found = 1;
  }
  return found ? (ambiguous ? 2 : 1) : 0;
}

void cqm_symbol_beat(const cqm_symbol_t *symbol, int beat, cqm_beat_t *out) {
  int prb = beat / 3, part = beat % 3;
  store_t *store = NULL;

  /* A symbol whose beats are still going out at a step back has its store freed by the step, and data that
     comes again for it opens a new one. The beats come from the freed store, which holds what the seal took. */
  for (int i = 0; i < STORES; i++) {
    store_t *s = &m.store[i];
    if (s->used && s->stream == symbol->stream && s->air == symbol->air && (!store || s->freed || !store->freed))
      store = s;
  }
  out->prb = prb;
  out->beam = 0;
  for (int k = 0; k < 4; k++) out->re[k] = 0;
  if (store && store->stored[prb]) {
    out->beam = store->beam[prb];
    for (int k = 0; k < 4; k++) out->re[k] = store->re[prb][4 * part + k];
  }
}

/* Blocks in use at t lie between the stores whose credit is not yet due at t and those whose credit neither
   a fragment judged at or after its due time in seal order nor the 65,536-cycle timeout has taken back,
   each with slack cycles allowed. The timeout compares the low words of local time as a signed difference. The peak is exact only while no
   frame ended bad, because an aborted message may hold blocks for a while. */
void cqm_buf_bounds(uint64_t t, uint32_t slack, uint32_t *low, uint32_t *high, uint32_t *peak,
                    int *peak_exact) {
  uint64_t judged_by = t - slack;
  if (m.last_judged && (int64_t)(m.last_judged - judged_by) < 0) judged_by = m.last_judged;
  *low = *high = 0;
  for (int i = 0; i < STORES; i++) {
    const store_t *s = &m.store[i];
    if (!s->used) continue;
    uint64_t due = s->due;
    if ((int64_t)(t - due) < 0) *low += (uint32_t)s->blocks;
    if (s->late_due && (int64_t)(s->late_due - due) > 0) due = s->late_due;
    int32_t overdue = (int32_t)((uint32_t)t - (uint32_t)due);
    if ((int64_t)(judged_by - due) < 0 && (int64_t)overdue < (int64_t)CQM_CREDIT_TIMEOUT + slack)
      *high += (uint32_t)s->blocks;
  }
  for (int i = 0; i < ORPHANS; i++) {
    const orphan_t *o = &m.orphan[i];
    int32_t overdue = (int32_t)((uint32_t)t - (uint32_t)o->due);
    if (o->used && o->flushed && (int64_t)(judged_by - o->due) < 0 &&
        (int64_t)overdue < (int64_t)CQM_CREDIT_TIMEOUT + slack)
      *high += (uint32_t)o->blocks;
  }
  *peak = m.peak_blocks;
  *peak_exact = m.bad_frames == 0;
}

/* The peak as the credit order allows it. It is exact but for symbols that are not released: their credits
   are queued up to 6,144 cycles after their release cycles, so symbols sealed meanwhile can be ahead of them,
   and they fall due from their own due times up to the latest that order allows. */
void cqm_buf_peak_range(uint32_t *least, uint32_t *most) {
  *least = m.peak_blocks;
  *most = m.peak_most > m.peak_blocks ? m.peak_most : m.peak_blocks;
}

/* The beat as it would be had a refused fragment been stored, or 0 if none was offered */
int cqm_symbol_beat_offered(const cqm_symbol_t *symbol, int beat, cqm_beat_t *out) {
  int prb = beat / 3, part = beat % 3;
  for (int i = 0; i < STORES; i++) {
    const store_t *store = &m.store[i];
    if (!store->used || store->stream != symbol->stream || store->air != symbol->air || !store->offered[prb])
      continue;
    out->prb = prb;
    out->beam = store->offered_beam[prb];
    for (int k = 0; k < 4; k++) out->re[k] = store->offered_re[prb][4 * part + k];
    return 1;
  }
  return 0;
}

/* A symbol that the release unit seals has its credit queued at the seal, so its due time is exact */
static void sealed_by_release(const cqm_symbol_t *symbol) {
  for (int i = 0; i < STORES; i++) {
    store_t *s = &m.store[i];
    if (s->used && !s->freed && s->stream == symbol->stream && s->air == symbol->air) s->late_due = 0;
  }
}

void cqm_symbol_done(const cqm_symbol_t *symbol, int late) {
  sealed_by_release(symbol);
  m.done_air[symbol->stream] = symbol->air;
  if (late) count(CQM_GLOBAL(CQM_REL_LATE));
}

void cqm_symbol_missed(const cqm_symbol_t *symbol) {
  sealed_by_release(symbol);
  m.done_air[symbol->stream] = symbol->air;
  count(CQM_GLOBAL(CQM_REL_MISSED));
  raise_irq(CQM_IRQ_REL_MISS);
}

uint32_t cqm_symbol_length(int mu) { return symbol_length(mu); }

/* Counter events seen at the design's registers that the model cannot predict */
void cqm_cover_observed(int index, uint32_t events, uint32_t irq_bits) {
  counter_totals[index] += events;
  for (int bit = CQM_IRQ_TIME_STEP; bit <= CQM_IRQ_ABORT; bit++)
    if ((irq_bits >> bit) & 1) cover(COVER_IRQ_TIME_STEP + bit);
}

/* Writes one line per cover point with its hits, and returns how many were never hit. Counter
   kinds are covered per plane over all streams, global counters one by one. Left out: EXTENSION
   of the U-plane, which has no extensions, CTX_BUSY and CTX_SEALED, which the window limits rule
   out, and ROW_STALE, which the limit on T2a_max_up + Tcp_adv_dl rules out. */
int cqm_cover_report(FILE *out) {
  static const char *const kinds[8] = {"ONTIME",    "EARLY",   "LATE",    "CORRUPT",
                                       "DUPLICATE", "MISSING", "REORDER", "EXTENSION"};
  static const char *const planes[3] = {"DLC", "DLU", "ULC"};
  static const char *const globals[35] = {
      "FILTER_DA",  "FILTER_VLAN", "FILTER_ETYPE", "ECPRI_HDR",  "ECPRI_TYPE", "UNKNOWN_EAXC", "ABORT",
      "OVERFLOW",   "LENGTH",      "DELAY_DROP",   NULL,         "DL_EXHAUST", "DL_DESC",      "CTX_BUSY",
      "CTX_SEALED", "ROW_FULL",    "ROW_OVERLAP",  "ROW_STALE",  "UP_NOMATCH", "UP_RANGE",     "REL_LATE",
      "REL_MISSED", "TIME_STEP",   "UP_DIR",       "UL_SECTION", "UP_DUP_PRB", "SEQ_SUBSEQ",
      "UL_CAP_DROP", "UL_CAP_ORDER", "UL_EXHAUST", "TX_LOST", "TX_TS_UNKNOWN", "DM_RX", "DM_TX",
      "DM_UNMATCHED"};
  int missed = 0;
  for (int plane = 0; plane < 3; plane++) {
    for (int kind = 0; kind < 8; kind++) {
      uint64_t hits = 0;
      if (plane == CQM_PLANE_DLU && kind == CQM_EXTENSION) continue;
      for (int stream = 0; stream < CQM_STREAMS; stream++) {
        int index = CQM_COUNTER(plane, stream, kind);
        hits += counter_totals[index] + m.counter[index];
      }
      fprintf(out, "cover %s_%s %llu\n", planes[plane], kinds[kind], (unsigned long long)hits);
      missed += hits == 0;
    }
  }
  for (int id = 0; id < 35; id++) {
    if (!globals[id] || id == CQM_CTX_BUSY || id == CQM_CTX_SEALED || id == CQM_ROW_STALE || id == CQM_UL_EXHAUST)
      continue;
    uint64_t hits = (uint64_t)counter_totals[CQM_GLOBAL(id)] + m.counter[CQM_GLOBAL(id)];
    fprintf(out, "cover COUNT_%s %llu\n", globals[id], (unsigned long long)hits);
    missed += hits == 0;
  }
  for (int point = 0; point < COVER_POINTS; point++) {
    fprintf(out, "cover %s %u\n", cover_names[point], cover_hits[point]);
    missed += cover_hits[point] == 0;
  }
  return missed + cqm_ul_cover_report(out) + cqm_dm_cover_report(out);
}

int cqm_enabled_streams(void) {
  int n = 0;
  for (int s = 0; s < CQM_STREAMS; s++) n += stream_enabled(s) && (s & 3) != 3;
  return n;
}
