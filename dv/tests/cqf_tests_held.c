#include <stdio.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define LANES 2
#define SECOND_EAXC (EAXC + 0x11)
#define STAGGER 200      /* lane 1's latency above lane 0's, so its release cycles come first */
#define WIDE_STAGGER 240 /* past the 210 beats of a 70-PRB symbol of lane 1, and below PULSE_BEFORE - 100 */
#define PULSE_BEFORE 356 /* lane 0's release cycle after the pulse, midway from its seal to lane 1's release cycle */
#define HELD 3           /* symbols from P that hold data at the step */
#define CONTROL_LEAD 40000
#define DATA_LEAD 30000
#define AGAIN_LEAD 45000
#define LANE_SPREAD 300 /* lane 1's messages after lane 0's */
#define QUIET 1500      /* from a frame's arrival to a read that sees its blocks */
#define WALK_WRITE 20000
#define EPOCH_BEFORE_P 4500
#define FRESH 3 /* new-grid fragments after an epoch write */
#define WIDE_PRBS 70
#define HELD_FRAGMENTS 40
#define FRAGMENT_GAP 40 /* between one-PRB messages, past the wire time of each */
#define STALL_END 6500    /* beamformer ready again after Q's release cycle, inside the 7,680-cycle bound */
#define PULSE_AFTER_Q 2000

enum { LATER, EARLIER }; /* lane 0 releases a symbol after lane 1 */

/* Lane 0 is the 60 kHz stream of entry 0 and lane 1 that of entry 1 */
typedef struct {
  int stream;
  uint16_t eaxc;
  uint32_t latency;
  int control, data;
} lane_t;

static lane_t lanes[LANES];
static int lane_in_use;
static int held_split; /* the part lane holds one-PRB fragments */
static int other_empty; /* the other lane has C-plane alone for P */
static int flush_probes; /* fragments of the running lane judged around the flush credit's due time */
static uint64_t walk_base; /* local time the held symbols are placed from, the window set's boundary if 0 */

/* The drop helpers queue and plan for the lane in use */
static void use_lane(int k) {
  lanes[lane_in_use].control = dr.control;
  lanes[lane_in_use].data = dr.data;
  dr.eaxc = lanes[k].eaxc;
  dr.latency = lanes[k].latency;
  dr.control = lanes[k].control;
  dr.data = lanes[k].data;
  lane_in_use = k;
}

static uint64_t lane_release(int k, uint64_t n) { return air_of(n) - lanes[k].latency; }

static int near_either_lane(uint64_t t, uint64_t margin) {
  int own = lane_in_use, near = 0;
  for (int k = 0; k < LANES; k++) {
    use_lane(k);
    near |= release_near(t, margin);
  }
  use_lane(own);
  return near;
}

static void write_lane_enable(int k, uint64_t access, int enabled) {
  cmd_apb(tb_cycle_of(access) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)lanes[k].stream, 1,
          (uint32_t)dr.prbs | (uint32_t)enabled << 31, 0xF, APB_TAKEN);
}

/* SET-UP */
/* Lane 0 as in the drop tests, lane 1 enabled once the window set is active, clear of its first-release edge */
static void start_lanes(int prbs) {
  static const uint32_t windows[3] = {13000, 100000, 611};
  plan(1000, windows);
  dr.prbs = prbs;
  start(1);
  lane_in_use = 0;
  lanes[0] = (lane_t){STREAM, EAXC, dr.latency, 0, 0};
  uint32_t stagger = 3 * prbs > STAGGER ? WIDE_STAGGER : STAGGER;
  if (stagger < 3 * (uint32_t)prbs) dpi_error("scenario: lane 1's symbol overlaps lane 0's release cycle");
  lanes[1] = (lane_t){4 + MU, SECOND_EAXC, dr.latency + stagger, 0, 0};
  if (dr.window[W_MIN_UP] < lanes[1].latency + CQM_T_PROC) dpi_error("scenario: T2a_min_up below lane 1's floor");

  uint64_t c = dr.pps_cycle + 200;
  cmd_apb(c, CQM_REG_EAXC_DL + 4, 1, SECOND_EAXC | 1u << 16 | 1u << (17 + MU) | MU << 20 | 1u << 22, 0xF, APB_TAKEN);
  cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * (uint32_t)lanes[1].stream, lanes[1].latency);
  uint64_t enable = dr.boundary + 5000;
  use_lane(1);
  while (release_near(enable + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) enable += 97;
  write_lane_enable(1, enable, 1);
  use_lane(0);
}

static void queue_both(uint64_t n, int count, int beam) {
  for (int k = 0; k < LANES; k++) {
    use_lane(k);
    queue_control(n, count, beam + k, air_of(n) - CONTROL_LEAD + LANE_SPREAD * (uint64_t)k);
    for (uint64_t i = 0; i < (uint64_t)count; i++)
      queue_data(n + i, air_of(n + i) - DATA_LEAD + LANE_SPREAD * (uint64_t)k);
  }
  use_lane(0);
}

/* HELD SYMBOLS AT A STEP BACK */
typedef struct {
  uint64_t p, q, landing, pulse;
} walk_t;

/* Q to Q + 2 of both lanes are released with data before the step, and P to P + 2 hold data in the PRBs from
   0 below held_prbs on lane k_part (one fragment each, or one per PRB with held_split set), all PRBs on the
   other. The pulse comes after the seal of P on both lanes and before its release cycle on both, and the
   landing leaves a walk of about back cycles back to P. */
static walk_t hold_and_step(uint64_t back, int k_part, int held_prbs) {
  walk_t w;
  w.p = released_from((walk_base ? walk_base : dr.boundary) + 160000 + back);
  while (w.p % 14 != 4) w.p++;
  uint64_t old_local = lane_release(0, w.p) - PULSE_BEFORE;
  if (lane_release(1, w.p) <= old_local + 100 || lane_release(0, w.p) - CQM_LEAD + 100 >= old_local)
    dpi_error("scenario: the pulse is not between the seals and releases of P");
  w.landing = old_local + 1 - back;
  for (int tries = 0; near_either_lane(w.landing, PULSE_CLEAR); tries++, w.landing -= 97)
    if (tries == 400) dpi_error("scenario: no landing clear of the releases");

  /* Q's credits fall due before the landing */
  uint64_t q = released_from(w.landing - CQM_CREDIT_DELAY - 3000) - 3;
  while (q % 14 > 11) q--;
  if (air_of(q) - CONTROL_LEAD < dr.boundary + 10000) dpi_error("scenario: Q before the window set");
  queue_both(q, HELD, 230);
  w.q = q;
  for (int k = 0; k < LANES; k++) {
    use_lane(k);
    uint64_t spread = LANE_SPREAD * (uint64_t)k;
    int prbs = k == k_part ? held_prbs : other_empty ? 0 : dr.prbs;
    queue_control(w.p, HELD, 232 + k, air_of(w.p) - CONTROL_LEAD + spread);
    for (uint64_t i = 0; i < HELD && prbs; i++) {
      uint64_t a = air_of(w.p + i) - DATA_LEAD + spread;
      if (k != k_part || !held_split) queue_data_part(w.p + i, SECTION, 0, prbs, a);
      else
        for (int prb = 0; prb < prbs; prb++)
          queue_data_part(w.p + i, SECTION, prb, 1, a + FRAGMENT_GAP * (uint64_t)prb);
    }
  }
  use_lane(0);
  send_queued();
  read_blocks_after_frames();

  /* The step back */
  if (frames_end() + MESSAGE_MARGIN > old_local) dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  w.pulse = old_local;
  uint64_t pulse = tb_cycle_of(old_local);
  step_local_time(pulse, (int64_t)(w.landing - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  dr.quiet_from = w.landing;
  dr.quiet_until = w.landing + MESSAGE_MARGIN;
  if (lane_release(1, w.p) < w.landing + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + WALK_WRITE)
    dpi_error("scenario: P is inside the step's window");
  cmd_read(tb_cycle_of(w.landing + 5000), CQM_REG_BUF_STATUS);
  return w;
}

/* Every message on time, none of the refusals or late releases, and the counters and BUF_STATUS read once
   the credit of the last symbol released is past its timeout */
static void finish_lanes(uint64_t last_release, uint32_t duplicates, uint32_t refused) {
  static const int zero[] = {CQM_CTX_BUSY, CQM_CTX_SEALED, CQM_DL_EXHAUST, CQM_UP_NOMATCH,
                             CQM_ROW_STALE, CQM_ROW_OVERLAP, CQM_REL_LATE, CQM_REL_MISSED};
  use_lane(0);
  for (int k = 0; k < LANES; k++) {
    uint32_t control = (uint32_t)lanes[k].control, data = (uint32_t)lanes[k].data;
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, lanes[k].stream, CQM_ONTIME), control, control);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, lanes[k].stream, CQM_ONTIME), data, data);
  }
  for (unsigned i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_DUP_PRB), duplicates, duplicates);
  cmd_target(CQM_GLOBAL(CQM_DL_DESC), refused, refused);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < frames_end() + QUIET) t = frames_end() + QUIET;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 4000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
}

/* BUSY set at the write and clear by its bound, with IRQ_FLUSH_DONE raised */
static void check_flush(uint64_t write, uint64_t last_flush) {
  cmd_apb(tb_cycle_of(write) + 2, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_SET);
  uint64_t done = tb_cycle_of(last_flush + CQM_FLUSH_DONE_BOUND) + 200;
  cmd_apb(done, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  cmd_apb(done + 4, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_SET);
}

/* One slot of both lanes whose first message comes after t */
static uint64_t closing_slot(uint64_t t) {
  uint64_t n = symbol_at(t + 2000 + CONTROL_LEAD);
  while (n % 14) n++;
  queue_both(n, 14, 240);
  send_queued();
  read_blocks_after_frames();
  return lane_release(0, n + 13);
}

/* Fragments of the running lane judged 1,600 cycles before and 12 after the due time of the flush credit of
   the write at W, each with a BUF_STATUS read before the next due time, which is the disabled lane's own
   due time for P. The symbols are in the walk, after Q + 2, clear of P's slot row and of the contexts of P
   to P + 2. */
static void probe_flush_due(int lane, const walk_t *w, uint64_t write, uint64_t own_due) {
  static const int64_t offset[2] = {-1600, 12};
  uint64_t due = write + CQM_FLUSH_CREDIT_DELAY, n = 0;
  if (due + 12 + QUIET + 300 > own_due) dpi_error("scenario: P's own due time within the probes");
  use_lane(lane);
  for (int i = 0; i < 2; i++) {
    uint64_t a = due + (uint64_t)offset[i];
    if (!n) n = symbol_at(a + dr.window[W_MIN_UP] + 1000);
    while ((uint64_t)(context_of(n) - context_of(w->p) + 16) % 16 < HELD || row_of(n) == row_of(w->p)) n++;
    if (n < w->q + HELD || n >= w->p || air_of(n) - a > dr.window[W_MAX_UP] - 400)
      dpi_error("scenario: no walk symbol for a probe");
    queue_control(n, 1, 244 + i, a - 400);
    queue_data(n, a);
    send_queued();
    cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);
    n++;
  }
  use_lane(0);
}

/* TEST BODY: ONE LANE DISABLED DURING THE WALK */
/* Seed 1 steps back about 200,000 cycles and seed 2 about 60,000. The disabled lane's P to P + 2 must never
   be released, and its blocks come back with the flush credit of the write at W, due W + 16,384 and timed out
   65,536 cycles later. The other lane releases P on its release cycle with its data. Its P + 4 takes C-plane
   and data once the flush credit is due, so the BUF_STATUS read after that fragment is exact. The disabled
   lane is enabled again after its P's release cycle, and a slot of both lanes follows. With again_from at 0
   or above, U-plane for PRBs again_from to 11 of the disabled lane's P comes on time on the new timeline
   before the write, and the PRBs not held before the step are stored. */
static void walk_disable(int disabled, int held_prbs, int again_from, uint64_t second_back) {
  uint64_t back = sc.seed % 2 ? 200000 : 60000;
  int other = 1 - disabled;
  uint32_t duplicates = 0;
  start_lanes(PRBS);
  walk_t w = hold_and_step(back, disabled, held_prbs);
  other_empty = 0;

  /* Data for the held symbol again */
  uint64_t write = w.landing + WALK_WRITE;
  if (again_from >= 0) {
    use_lane(disabled);
    uint64_t a = air_of(w.p) - AGAIN_LEAD;
    if (a < w.landing + 3 * MESSAGE_MARGIN) a = w.landing + 3 * MESSAGE_MARGIN;
    if (air_of(w.p) - a < dr.window[W_MIN_UP] + 400) dpi_error("scenario: P's data again is not on time");
    queue_data_part(w.p, SECTION, again_from, PRBS - again_from, a);
    send_queued();
    cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);
    if (write < a + 3 * MESSAGE_MARGIN) write = a + 3 * MESSAGE_MARGIN;
    duplicates = again_from < held_prbs;
    use_lane(0);
  }

  /* A second step back from the same place, which parks P again */
  if (second_back) {
    if (frames_end() + MESSAGE_MARGIN > w.pulse)
      dpi_error("scenario: a frame within 1,024 cycles of the second pulse");
    uint64_t landing = w.pulse + 1 - second_back;
    for (int tries = 0; near_either_lane(landing, PULSE_CLEAR); tries++, landing -= 97)
      if (tries == 400) dpi_error("scenario: no landing clear of the releases");
    uint64_t pulse = tb_cycle_of(w.pulse);
    step_local_time(pulse, (int64_t)(landing - local_of(pulse + 1)));
    cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
    cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
    dr.quiet_from = landing;
    dr.quiet_until = landing + MESSAGE_MARGIN;
    if (lane_release(1, w.p) < landing + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + WALK_WRITE)
      dpi_error("scenario: P is inside the second step's window");
    cmd_read(tb_cycle_of(landing + 5000), CQM_REG_BUF_STATUS);
    w.landing = landing;
    write = landing + WALK_WRITE;
  }

  /* The disable during the walk */
  while (near_either_lane(write, PULSE_CLEAR)) write += 97;
  if (lane_release(disabled, w.p) < write + CQM_FLUSH_KEEP + PULSE_CLEAR) dpi_error("scenario: P kept by the write");
  write_lane_enable(disabled, write, 0);
  check_flush(write, write);
  cmd_read(tb_cycle_of(write + CQM_FLUSH_CREDIT_DELAY) - 1500, CQM_REG_BUF_STATUS);
  if (flush_probes) probe_flush_due(other, &w, write, lane_release(disabled, w.p) + CQM_CREDIT_DELAY);
  uint64_t timed_out = write + CQM_FLUSH_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  cmd_read(tb_cycle_of(timed_out), CQM_REG_BUF_STATUS);

  /* P + 4 of the running lane, judged after the flush credit is due */
  use_lane(other);
  uint64_t r = w.p + 4, a = write + CQM_FLUSH_CREDIT_DELAY + (flush_probes ? 4500 : 1500);
  if (a < air_of(r) - AGAIN_LEAD) a = air_of(r) - AGAIN_LEAD;
  queue_control(r, 1, 236, a - 400);
  queue_data(r, a);
  send_queued();
  cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);

  /* Enabled again after P's release cycle, clear of the start rule's edge */
  use_lane(disabled);
  uint64_t enable = write + CQM_FLUSH_DONE_BOUND + 400;
  if (enable < lane_release(disabled, w.p) + 2000) enable = lane_release(disabled, w.p) + 2000;
  while (release_near(enable + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) enable += 97;
  write_lane_enable(disabled, enable, 1);
  cmd_read(tb_cycle_of(enable) + 10, CQM_REG_STREAM_DL + 4 * (uint32_t)lanes[disabled].stream);
  use_lane(0);

  uint64_t after = timed_out > a ? timed_out : a;
  if (after < enable + CQM_FIRST_RELEASE_GAP) after = enable + CQM_FIRST_RELEASE_GAP;
  uint64_t last = closing_slot(after + 300);
  finish_lanes(last, duplicates, 0);
  fprintf(stdout,
          "scenario: P %llu held on streams %d and %d (release cycles %llu and %llu), step back of %llu cycles at "
          "%llu, stream %d disabled at %llu and enabled at %llu, P + 4 of stream %d at %llu\n",
          (unsigned long long)w.p, lanes[0].stream, lanes[1].stream, (unsigned long long)lane_release(0, w.p),
          (unsigned long long)lane_release(1, w.p), (unsigned long long)(w.pulse + 1 - w.landing),
          (unsigned long long)w.pulse, lanes[disabled].stream, (unsigned long long)write,
          (unsigned long long)enable, lanes[other].stream, (unsigned long long)a);
}

/* TEST: THE LANE WITH THE LATER RELEASE CYCLE DISABLED DURING THE WALK */
static void test_held_two_streams_later(void) { walk_disable(LATER, PRBS, -1, 0); }

/* TEST: THE LANE WITH THE EARLIER RELEASE CYCLE DISABLED DURING THE WALK */
static void test_held_two_streams_earlier(void) { walk_disable(EARLIER, PRBS, -1, 0); }

/* TEST: A HELD SYMBOL WITHOUT DATA DISABLED DURING THE WALK */
/* The disabled lane has C-plane for P to P + 2 but no U-plane, so the flush credit has no blocks. Seed 1
   disables lane 0 and seed 2 lane 1. */
static void test_held_no_data(void) { walk_disable(sc.seed % 2 ? LATER : EARLIER, 0, -1, 0); }

/* TEST: DATA FOR THE HELD SYMBOL AGAIN ON THE NEW TIMELINE, THEN DISABLED */
/* Lane 0 holds PRBs 0 to 5 of P to P + 2. Seed 1 sends PRBs 6 to 11 of P again after the step, seed 2 the
   whole carrier, which counts UP_DUP_PRB once and stores PRBs 6 to 11 alone. */
static void test_held_data_again(void) { walk_disable(LATER, PRBS / 2, sc.seed % 2 ? PRBS / 2 : 0, 0); }

/* TEST BODY: DATA FOR THE HELD SYMBOL AGAIN, STREAM KEPT ENABLED */
/* Lane 0 holds PRBs 0 below held_prbs of P to P + 2 at the step back, as one fragment or, with split, as
   one-PRB fragments. PRBs again_from to the carrier's end of its P come again on time on the new timeline,
   before P's seal there, as one message or as one-PRB messages. Both lanes stay enabled, so P is released on
   its new release cycle with what was held and what was admitted after the step. BUF_STATUS is read before
   and after the timeout of the credit of lane 0's P + 2, and a slot of both lanes follows. */
static void walk_again(int prbs, int held_prbs, int again_from, int split, int bad, uint32_t duplicates,
                       uint32_t refused) {
  uint64_t back = sc.seed % 2 ? 200000 : 60000;
  start_lanes(prbs);
  held_split = split;
  walk_t w = hold_and_step(back, LATER, held_prbs);
  held_split = 0;

  /* Data for the held symbol again */
  use_lane(LATER);
  uint64_t a = air_of(w.p) - AGAIN_LEAD;
  if (a < w.landing + 3 * MESSAGE_MARGIN) a = w.landing + 3 * MESSAGE_MARGIN;
  uint64_t last_arrival = a;
  if (!split) queue_data_part(w.p, SECTION, again_from, prbs - again_from, a);
  else
    for (int prb = again_from; prb < prbs; prb++) {
      last_arrival = a + FRAGMENT_GAP * (uint64_t)(prb - again_from);
      queue_data_part(w.p, SECTION, prb, 1, last_arrival);
    }
  if (air_of(w.p) - last_arrival < dr.window[W_MIN_UP] + 400) dpi_error("scenario: P's data again is not on time");

  /* An aborted frame counts ABORT alone */
  if (bad) {
    end_last_bad();
    dr.data--;
  }
  send_queued();
  cmd_read(tb_cycle_of(frames_end() + QUIET), CQM_REG_BUF_STATUS);
  use_lane(0);

  /* Lane 0's held credits due and timed out */
  uint64_t due = lane_release(LATER, w.p + HELD - 1) + CQM_CREDIT_DELAY;
  cmd_read(tb_cycle_of(due) - 1500, CQM_REG_BUF_STATUS);
  uint64_t timed_out = due + CQM_CREDIT_TIMEOUT + 300;
  cmd_read(tb_cycle_of(timed_out), CQM_REG_BUF_STATUS);
  cmd_target(CQM_GLOBAL(CQM_ABORT), (uint32_t)bad, (uint32_t)bad);

  uint64_t last = closing_slot(timed_out + 300);
  finish_lanes(last, duplicates, refused);
  fprintf(stdout,
          "scenario: P %llu held on streams %d and %d (release cycles %llu and %llu), step back of %llu cycles at "
          "%llu, PRBs %d to %d of P on stream %d again from %llu to %llu%s\n",
          (unsigned long long)w.p, lanes[0].stream, lanes[1].stream, (unsigned long long)lane_release(0, w.p),
          (unsigned long long)lane_release(1, w.p), (unsigned long long)(w.pulse + 1 - w.landing),
          (unsigned long long)w.pulse, again_from, prbs - 1, lanes[LATER].stream, (unsigned long long)a,
          (unsigned long long)last_arrival, bad ? " in an aborted frame" : "");
}

/* TEST: DATA FOR THE HELD SYMBOL AGAIN, THEN RELEASED */
/* Lane 0 holds PRBs 0 to 5 of P to P + 2. Seed 1 sends PRBs 6 to 11 of P again after the step, seed 2 the
   whole carrier, which counts UP_DUP_PRB once and stores PRBs 6 to 11 alone. P is released with all 12. */
static void test_held_again_released(void) {
  int whole = !(sc.seed % 2);
  walk_again(PRBS, PRBS / 2, whole ? 0 : PRBS / 2, 0, 0, (uint32_t)whole, 0);
}

/* TEST: HELD AND NEW FRAGMENTS PAST THE DESCRIPTOR LIMIT */
/* On a 70-PRB carrier lane 0 holds PRBs 0 to 39 of P to P + 2 as 40 one-PRB fragments each. PRBs 40 to 69
   of P come again as one-PRB messages, so the 25th to 30th of them find 64 descriptors in P's context and
   count DL_DESC. */
static void test_held_again_desc_limit(void) {
  walk_again(WIDE_PRBS, HELD_FRAGMENTS, HELD_FRAGMENTS, 1, 0, 0, WIDE_PRBS - 64);
}

/* TEST: DATA FOR THE HELD SYMBOL AGAIN IN AN ABORTED FRAME */
/* As held_again_released seed 1, with the message for PRBs 6 to 11 ending with mac_rx_tuser set, so nothing
   of it is stored and P is released with PRBs 0 to 5 alone. */
static void test_held_again_abort(void) { walk_again(PRBS, PRBS / 2, PRBS / 2, 0, 1, 0, 0); }

/* TEST: DATA FOR THE HELD SYMBOL AGAIN, THEN A FORWARD STEP PAST ITS CREDIT */
/* Lane 0 holds PRBs 0 to 5 of P to P + 2 at the step back and PRBs 6 to 11 of P come again on the new
   timeline. A forward step before P's seal there lands past the due time of P's credit plus the timeout
   (seed 1), or 3,000 cycles past that due time (seed 2), where a fragment of lane 1 is judged before the
   timeout. P's seal is passed over, and BUF_STATUS is read after the landing, after that fragment and after
   the timeout of every credit of P. A slot of both lanes follows. */
static void test_held_again_forward(void) {
  uint64_t back = sc.seed % 2 ? 200000 : 60000;
  start_lanes(PRBS);
  walk_t w = hold_and_step(back, LATER, PRBS / 2);

  /* Data for the held symbol again */
  use_lane(LATER);
  uint64_t a = air_of(w.p) - AGAIN_LEAD;
  if (a < w.landing + 3 * MESSAGE_MARGIN) a = w.landing + 3 * MESSAGE_MARGIN;
  if (air_of(w.p) - a < dr.window[W_MIN_UP] + 400) dpi_error("scenario: P's data again is not on time");
  queue_data_part(w.p, SECTION, PRBS / 2, PRBS / 2, a);
  send_queued();
  cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);
  use_lane(0);

  /* The forward step, before either lane's seal of P */
  uint64_t pulse = a + QUIET + 2000;
  for (int tries = 0; near_either_lane(pulse, PULSE_CLEAR); tries++, pulse += 97)
    if (tries == 400) dpi_error("scenario: no forward pulse clear of the releases");
  if (pulse + PULSE_CLEAR > lane_release(1, w.p) - CQM_LEAD) dpi_error("scenario: the forward pulse after P's seal");
  uint64_t due = lane_release(LATER, w.p) + CQM_CREDIT_DELAY;
  uint64_t target = sc.seed % 2 ? due + CQM_CREDIT_TIMEOUT + 2000 : due + 3000;
  uint64_t landing = landing_clear_of(target, near_either_lane);

  /* The helpers' last frame end is still on the old timeline. The message for P ends within QUIET of a, so
     the pulse is more than 1,024 cycles after it. */
  dr.across_step = 1;
  step_to(pulse, landing);
  cmd_read(tb_cycle_of(landing + 300), CQM_REG_BUF_STATUS);

  /* A fragment of lane 1 judged after the step's quiet time */
  use_lane(1);
  uint64_t judged = dr.quiet_until + 600;
  uint64_t n = released_from(judged + dr.window[W_MIN_UP] + 2000 - lanes[1].latency);
  if (air_of(n) - judged > dr.window[W_MAX_UP] - 400) dpi_error("scenario: the fragment after the step is early");
  queue_control(n, 1, 238, judged - 400);
  queue_data(n, judged);
  send_queued();
  cmd_read(tb_cycle_of(judged + QUIET), CQM_REG_BUF_STATUS);
  use_lane(0);

  /* Every credit of P timed out */
  uint64_t timed_out = lane_release(LATER, w.p + HELD - 1) + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (timed_out < judged + QUIET) timed_out = judged + QUIET;
  cmd_read(tb_cycle_of(timed_out), CQM_REG_BUF_STATUS);

  /* The closing slot and the counts a forward step leaves alone */
  uint64_t last = closing_slot(timed_out + 300);
  static const int zero[] = {CQM_CTX_BUSY,    CQM_CTX_SEALED,  CQM_DL_EXHAUST, CQM_UP_NOMATCH,
                             CQM_ROW_STALE,   CQM_ROW_OVERLAP, CQM_REL_LATE,   CQM_UP_DUP_PRB,
                             CQM_DL_DESC};
  use_lane(0);
  for (int k = 0; k < LANES; k++) {
    uint32_t control = (uint32_t)lanes[k].control, data = (uint32_t)lanes[k].data;
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, lanes[k].stream, CQM_ONTIME), control, control);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, lanes[k].stream, CQM_ONTIME), data, data);
  }
  for (unsigned i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  uint64_t t = last + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < frames_end() + QUIET) t = frames_end() + QUIET;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 4000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
  fprintf(stdout,
          "scenario: P %llu held on streams %d and %d, step back of %llu cycles at %llu, PRBs 6 to 11 of P on "
          "stream %d again at %llu, forward step at %llu to %llu (P's credit due %llu), fragment judged at %llu\n",
          (unsigned long long)w.p, lanes[0].stream, lanes[1].stream, (unsigned long long)(w.pulse + 1 - w.landing),
          (unsigned long long)w.pulse, lanes[LATER].stream, (unsigned long long)a, (unsigned long long)pulse,
          (unsigned long long)landing, (unsigned long long)due, (unsigned long long)judged);
}

/* TEST: DATA AGAIN FOR THE HELD SYMBOL, THEN A STEP BACK OF 2^29 CYCLES OR MORE */
/* Lane 0 holds PRBs 0 to 5 of P to P + 2 at a first step back of 200,000 (seed 1) or 60,000 cycles (seed 2),
   and PRBs 6 to 11 of P come again on the new timeline. A second step back of 2^29 + 41,234 (seed 1) or
   2^29 + 98,765 cycles (seed 2) from the same local time, after P's seal there and with both lanes enabled,
   drops what both lanes hold with a credit due at the local time loaded plus 16,383. Fragments of lane 1 in
   the walk are judged 1,600 cycles before and 12 after that due time, with a BUF_STATUS read after each, so
   P's new blocks must stay reserved until the due time and come back with the rest. Lane 1 holds the whole
   carrier of P to P + 2. A forward step of 2.5 s comes first. */
static void test_held_again_far_back(void) {
  static const int64_t offset[2] = {-1600, 12};
  uint64_t back = sc.seed % 2 ? 200000 : 60000;
  uint64_t far = (1ull << 29) + (sc.seed % 2 ? 41234 : 98765);
  start_lanes(PRBS);

  /* A step of 2.5 s first, so that the far step back lands after the window set took effect */
  uint64_t early = dr.boundary + 60000;
  while (near_either_lane(early, PULSE_CLEAR)) early += 300;
  uint64_t early_landing = landing_clear_of(early + 1 + 5 * CQM_CYCLES_PER_SECOND / 2, near_either_lane);
  step_local_time(tb_cycle_of(early), (int64_t)(early_landing - local_of(tb_cycle_of(early) + 1)));
  dr.quiet_from = early_landing;
  dr.quiet_until = early_landing + CQM_DERIVE_CYCLES + CQM_SEAL_BOUND;
  walk_base = early_landing;
  walk_t w = hold_and_step(back, LATER, PRBS / 2);
  walk_base = 0;

  /* Data for the held symbol again */
  use_lane(LATER);
  uint64_t a = air_of(w.p) - AGAIN_LEAD;
  if (a < w.landing + 3 * MESSAGE_MARGIN) a = w.landing + 3 * MESSAGE_MARGIN;
  if (air_of(w.p) - a < dr.window[W_MIN_UP] + 400) dpi_error("scenario: P's data again is not on time");
  queue_data_part(w.p, SECTION, PRBS / 2, PRBS / 2, a);
  send_queued();
  cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);
  use_lane(0);

  /* The far step back from the first pulse's local time */
  if (frames_end() + MESSAGE_MARGIN > w.pulse) dpi_error("scenario: a frame within 1,024 cycles of the second pulse");
  uint64_t landing = w.pulse + 1 - far;
  for (int tries = 0; near_either_lane(landing, PULSE_CLEAR); tries++, landing -= 97)
    if (tries == 400) dpi_error("scenario: no landing clear of the releases");
  uint64_t pulse = tb_cycle_of(w.pulse);
  step_local_time(pulse, (int64_t)(landing - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  dr.quiet_from = landing;
  dr.quiet_until = landing + MESSAGE_MARGIN;
  cmd_read(tb_cycle_of(landing + 5000), CQM_REG_BUF_STATUS);

  /* Walk symbols of lane 1 around the due time, clear of P's slot row and of the contexts of P to P + 2 */
  uint64_t due = landing + CQM_FLUSH_CREDIT_DELAY - 1, n = 0, walk[2];
  use_lane(1);
  for (int i = 0; i < 2; i++, n++) {
    uint64_t judged = due + (uint64_t)offset[i];
    if (!n) n = symbol_at(judged + dr.window[W_MIN_UP] + 1000);
    while ((uint64_t)(context_of(n) - context_of(w.p) + 16) % 16 < HELD || row_of(n) == row_of(w.p)) n++;
    if (air_of(n) - judged > dr.window[W_MAX_UP] - 400) dpi_error("scenario: walk data off time");
    queue_control(n, 1, 248 + i, judged - 400);
    queue_data(n, judged);
    send_queued();
    cmd_read(tb_cycle_of(judged + QUIET), CQM_REG_BUF_STATUS);
    walk[i] = n;
  }
  use_lane(0);

  /* Every credit back by its timeout. No symbol is released after the step, since both lanes wait for P, and
     REL_MISSED holds the first step's count alone. */
  uint64_t end = lane_release(1, walk[1]) + CQM_DROP_BOUND + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  static const int zero[] = {CQM_CTX_BUSY,    CQM_CTX_SEALED, CQM_DL_EXHAUST, CQM_UP_NOMATCH, CQM_ROW_STALE,
                             CQM_ROW_OVERLAP, CQM_REL_LATE,   CQM_UP_DUP_PRB, CQM_DL_DESC};
  for (int k = 0; k < LANES; k++) {
    uint32_t control = (uint32_t)lanes[k].control, data = (uint32_t)lanes[k].data;
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, lanes[k].stream, CQM_ONTIME), control, control);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, lanes[k].stream, CQM_ONTIME), data, data);
  }
  for (unsigned i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  cmd_read_counters(tb_cycle_of(end));
  cmd_apb(tb_cycle_of(end) + 4000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
  fprintf(stdout,
          "scenario: P %llu held on streams %d and %d, step back of %llu cycles at %llu, PRBs 6 to 11 of P on "
          "stream %d again at %llu, step back of %llu cycles to %llu, credit due %llu, walk symbols %llu and %llu\n",
          (unsigned long long)w.p, lanes[0].stream, lanes[1].stream, (unsigned long long)(w.pulse + 1 - w.landing),
          (unsigned long long)w.pulse, lanes[LATER].stream, (unsigned long long)a,
          (unsigned long long)(w.pulse + 1 - landing), (unsigned long long)landing, (unsigned long long)due,
          (unsigned long long)walk[0], (unsigned long long)walk[1]);
}

/* TEST: A SYMBOL SEALED EMPTY, DATA AGAIN, A SECOND STEP BACK, THEN DISABLED */
/* Both lanes have C-plane alone for P to P + 2 at the first step back, and the whole carrier of P on lane 0
   comes again on the new timeline. A second step back from the same local time, between lane 0's seal and
   release cycle of P, parks P again, and lane 0 is disabled during the second walk. No credit of lane 1 is
   queued ahead, so P's blocks come back with the flush credit at lane 1's P + 4, long before P's own due
   time. Seed 1 steps back 200,000 and then 107,001 cycles, seed 2 60,000 and then 37,001. */
static void test_held_again_second_step(void) {
  other_empty = 1;
  walk_disable(LATER, 0, 0, sc.seed % 2 ? 107001 : 37001);
}

/* TEST: A SYMBOL SEALED EMPTY, DATA AGAIN, A SECOND STEP BACK, THEN DISABLED, PROBED AT BOTH DUE TIMES */
/* As held_again_second_step, with PRBs 6 to 11 of P again and a second step back of 150,001 (seed 1) or
   100,001 cycles (seed 2), so that P's own due time, its release cycle plus 8,192, comes long after the
   flush credit's. Fragments of lane 1 are judged 1,600 cycles before and 12 cycles after the flush credit's
   due time, and the BUF_STATUS read after each must show P's blocks reserved, then returned. These walk
   symbols are not released, and their credits wait behind the credit of P's seal, which keeps one
   descriptor, so their blocks stay reserved at the reads after P + 4 and after the flush credit's timeout. */
static void test_held_again_second_flush(void) {
  other_empty = 1;
  flush_probes = 1;
  walk_disable(LATER, 0, PRBS / 2, sc.seed % 2 ? 150001 : 100001);
  flush_probes = 0;
}

/* Fragments of lane 1 judged 3,200 cycles before and 12 after the due time of Q's new credit, each with a
   BUF_STATUS read. The first comes more than 8,192 cycles after the beamformer takes Q's last beat, so the
   read after it tells the release cycle plus 8,192 from 8,192 cycles after the free. */
static void probe_late_free(uint64_t q, uint64_t due, uint64_t last_beat) {
  static const int64_t offset[2] = {-3200, 12};
  uint64_t n = q + 1;
  if (tb_cycle_of(due + (uint64_t)offset[0]) < last_beat + CQM_CREDIT_DELAY + 500)
    dpi_error("scenario: the first probe within 8,192 cycles of Q's free");
  use_lane(1);
  for (int i = 0; i < 2; i++, n++) {
    uint64_t a = due + (uint64_t)offset[i];
    while (air_of(n) < a + dr.window[W_MIN_UP] + 1000) n++;
    if (air_of(n) - a > dr.window[W_MAX_UP] - 400) dpi_error("scenario: a probe off time");
    queue_control(n, 1, 246 + i, a - 400);
    queue_data(n, a);
    send_queued();
    cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);
  }
  use_lane(0);
}

/* TEST BODY: DATA AGAIN FOR A SYMBOL RELEASED JUST BEFORE A STEP BACK */
/* Lane 0 has C-plane for Q to Q + 2, data for PRBs 0 to 5 of Q and the whole carrier of Q + 1 and Q + 2. The
   beamformer stops taking beats one cycle after Q's release cycle and takes them again 6,500 cycles after it,
   and a step back of 23,000 (seed 1) or 41,000 (seed 2) cycles comes 2,000 cycles after that release cycle.
   Data for Q comes again on the new timeline while its last beats are still held (seed 1 PRBs 6 to 11, seed 2
   the whole carrier, which counts UP_DUP_PRB once), and PRBs 6 to 11 are stored for a symbol that is not
   released again. BUF_STATUS is read after it, before its credit is due and after the timeout. */
static void late_free(int probes) {
  uint64_t back = sc.seed % 2 ? 23000 : 41000;
  start_lanes(PRBS);
  uint64_t q = released_from(dr.boundary + 160000);
  while (q % 14 > 11) q++;
  queue_control(q, HELD, 230, air_of(q) - CONTROL_LEAD);
  queue_data_part(q, SECTION, 0, PRBS / 2, air_of(q) - DATA_LEAD);
  for (uint64_t i = 1; i < HELD; i++) queue_data(q + i, air_of(q + i) - DATA_LEAD);
  send_queued();
  read_blocks_after_frames();

  /* Q's last beats held */
  uint64_t release = lane_release(0, q), stall_end = tb_cycle_of(release) + STALL_END;
  cmd_bf_ready(tb_cycle_of(release) + 1, 0);
  cmd_bf_ready(stall_end, 100);

  /* The step back while they are held */
  uint64_t old_local = release + PULSE_AFTER_Q;
  if (near_either_lane(old_local, PULSE_CLEAR)) dpi_error("scenario: a release near the pulse");
  if (frames_end() + MESSAGE_MARGIN > old_local) dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  uint64_t landing = old_local + 1 - back;
  for (int tries = 0; near_either_lane(landing, PULSE_CLEAR); tries++, landing -= 97)
    if (tries == 400) dpi_error("scenario: no landing clear of the releases");
  uint64_t pulse = tb_cycle_of(old_local);
  step_local_time(pulse, (int64_t)(landing - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  dr.quiet_from = landing;
  dr.quiet_until = landing + MESSAGE_MARGIN;

  /* Q again, ahead of the beamformer */
  uint64_t a = landing + 3 * MESSAGE_MARGIN;
  if (air_of(q) - a < dr.window[W_MIN_UP] + 400 || air_of(q) - a > dr.window[W_MAX_UP] - 400)
    dpi_error("scenario: Q's data again is not on time");
  if (pulse + (a - landing) + 600 > stall_end)
    dpi_error("scenario: Q's data again after the stall");
  int whole = !(sc.seed % 2);
  queue_data_part(q, SECTION, whole ? 0 : PRBS / 2, whole ? PRBS : PRBS / 2, a);
  send_queued();
  cmd_read(tb_cycle_of(a + QUIET), CQM_REG_BUF_STATUS);

  /* Q's new credit due and timed out */
  uint64_t due = release + CQM_CREDIT_DELAY;
  if (probes) probe_late_free(q, due, stall_end);
  cmd_read(tb_cycle_of(due) - 1500, CQM_REG_BUF_STATUS);
  uint64_t timed_out = lane_release(0, q + HELD - 1) + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  cmd_read(tb_cycle_of(timed_out), CQM_REG_BUF_STATUS);

  uint64_t last = closing_slot(timed_out + 300);
  finish_lanes(last, (uint32_t)whole, 0);
  fprintf(stdout, "scenario: Q %llu released at %llu, step back of %llu cycles at %llu, Q again at %llu\n",
          (unsigned long long)q, (unsigned long long)release, (unsigned long long)(old_local + 1 - landing),
          (unsigned long long)old_local, (unsigned long long)a);
}

/* TEST: DATA AGAIN FOR A SYMBOL RELEASED JUST BEFORE A STEP BACK */
static void test_held_again_late_free(void) { late_free(0); }

/* TEST: DATA AGAIN FOR A SYMBOL WHOSE FREE THE BEAMFORMER HOLDS BACK, PROBED BEFORE ITS DUE TIME */
/* As held_again_late_free, with fragments of lane 1 judged 3,200 cycles before and 12 after the due time of
   Q's new credit. The read after the first must still show Q's new blocks, which come back at Q's release
   cycle plus 8,192 and not 8,192 cycles after the beamformer took Q's last beat. */
static void test_held_again_late_due(void) { late_free(1); }

/* TEST: AN EPOCH WRITE DURING THE WALK */
/* Both lanes hold P to P + 2 at a step back of one frame and 40,000 cycles (seed 1) or 345,678 (seed 2), so
   the write at W, 4,500 cycles before lane 0's release cycle of P, comes more than a frame after the step and
   leaves the verdicts after it defined. Entry 0's flush credit is due at W + 16,384 and entry 1's at
   W + 16,387. Seed 1 writes the same epoch, seed 2 moves the grid a symbol and 1,000 cycles later. P is not
   released, because the streams start again after it by the start rule. On the new grid fragments are judged
   300 cycles after the due time P's credit had before the step, when nothing may come back yet, at
   W + 16,385, after entry 0's due time and before entry 1's, and at W + 18,385, with BUF_STATUS read after
   each. A slot of both lanes follows. */
static void test_held_epoch_walk(void) {
  uint64_t back = CQM_CYCLES_PER_FRAME + (sc.seed % 2 ? 40000 : 345678);
  uint64_t shift = sc.seed % 2 ? 0 : cqm_symbol_length(MU) + 1000;
  start_lanes(PRBS);
  walk_t w = hold_and_step(back, 0, PRBS);

  /* The write clear of the releases of the old grid and the first releases of the new one */
  uint64_t old_epoch = dr.epoch, new_epoch = old_epoch + shift, write = lane_release(0, w.p) - EPOCH_BEFORE_P;
  for (int tries = 0;; tries++, write -= 97) {
    if (tries == 100) dpi_error("scenario: no epoch write clear of the releases");
    dr.epoch = new_epoch;
    int clear = !near_either_lane(write + CQM_EPOCH_HOLD + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR);
    dr.epoch = old_epoch;
    if (clear && !near_either_lane(write, PULSE_CLEAR)) break;
  }
  uint64_t resume = write + CQM_EPOCH_HOLD;
  if (write < w.landing + CQM_CYCLES_PER_FRAME + 2000) dpi_error("scenario: the write within a frame of the step");
  if (lane_release(1, w.p) < write + MESSAGE_MARGIN + 1000 ||
      lane_release(0, w.p) + EDGE_CLEAR > resume + CQM_FIRST_RELEASE_GAP)
    dpi_error("scenario: P too close to the write or the start edge");
  cmd_read(tb_cycle_of(write - 1200), CQM_REG_BUF_STATUS);
  dr.quiet_from = write - MESSAGE_MARGIN - 200;
  dr.quiet_until = resume;

  /* The write, with the stream registers unchanged */
  cmd_write(tb_cycle_of(write) - 21, CQM_REG_EPOCH_LO, (uint32_t)new_epoch);
  cmd_write(tb_cycle_of(write) - 1, CQM_REG_EPOCH_HI, (uint32_t)(new_epoch >> 32));
  check_flush(write, write + CQM_EPOCH_ENTRY_GAP);
  for (int k = 0; k < LANES; k++) cmd_read(tb_cycle_of(write) + 100, CQM_REG_STREAM_DL + 4 * (uint32_t)lanes[k].stream);
  cmd_read(tb_cycle_of(write + CQM_FLUSH_CREDIT_DELAY) - 1500, CQM_REG_BUF_STATUS);
  uint64_t old_due = lane_release(0, w.p) + CQM_CREDIT_DELAY;
  dr.epoch = new_epoch;

  /* New-grid fragments judged after the due times that P's credits had before the step and before both flush
     credits are due, then between the two due times, then after both */
  static const int lane_of[FRESH] = {0, 0, 1};
  uint64_t judged[FRESH] = {old_due + 300, write + CQM_FLUSH_CREDIT_DELAY + 1,
                            write + CQM_FLUSH_CREDIT_DELAY + 2001};
  if (judged[0] < resume + 600 || judged[0] + QUIET + 200 > write + CQM_FLUSH_CREDIT_DELAY)
    dpi_error("scenario: no room for a fragment between P's old due time and the flush credits");
  uint64_t last = 0, next[LANES];
  for (int k = 0; k < LANES; k++) {
    use_lane(k);
    next[k] = released_from(resume + CQM_FIRST_RELEASE_GAP) + 1;
  }
  for (int i = 0; i < FRESH; i++) {
    int k = lane_of[i];
    uint64_t n = next[k]++, a = judged[i];
    use_lane(k);
    queue_control(n, 1, 250 + i, resume + 200 + 100 * (uint64_t)i);
    if (air_of(n) - a < dr.window[W_MIN_UP] + 400 || air_of(n) - a > dr.window[W_MAX_UP] - 400)
      dpi_error("scenario: new-grid data off time");
    queue_data(n, a);
    if (lane_release(k, n) > last) last = lane_release(k, n);
  }
  send_queued();
  for (int i = 0; i < FRESH; i++) cmd_read(tb_cycle_of(judged[i] + QUIET), CQM_REG_BUF_STATUS);
  use_lane(0);
  cmd_read(tb_cycle_of(write + CQM_FLUSH_CREDIT_DELAY + CQM_EPOCH_ENTRY_GAP + CQM_CREDIT_TIMEOUT + 300),
           CQM_REG_BUF_STATUS);

  last = closing_slot(judged[FRESH - 1] + 300);
  finish_lanes(last, 0, 0);
  fprintf(stdout,
          "scenario: P %llu held on streams %d and %d, step back of %llu cycles at %llu, epoch moved by %llu at "
          "%llu, enabled again at %llu\n",
          (unsigned long long)w.p, lanes[0].stream, lanes[1].stream, (unsigned long long)(w.pulse + 1 - w.landing),
          (unsigned long long)w.pulse, (unsigned long long)shift, (unsigned long long)write,
          (unsigned long long)resume);
}

/* TEST LIST */
static const test_case_t held_tests[] = {
    {"held_two_streams_later", test_held_two_streams_later},
    {"held_two_streams_earlier", test_held_two_streams_earlier},
    {"held_epoch_walk", test_held_epoch_walk},
    {"held_no_data", test_held_no_data},
    {"held_data_again", test_held_data_again},
    {"held_again_released", test_held_again_released},
    {"held_again_desc_limit", test_held_again_desc_limit},
    {"held_again_abort", test_held_again_abort},
    {"held_again_forward", test_held_again_forward},
    {"held_again_second_step", test_held_again_second_step},
    {"held_again_second_flush", test_held_again_second_flush},
    {"held_again_far_back", test_held_again_far_back},
    {"held_again_late_free", test_held_again_late_free},
    {"held_again_late_due", test_held_again_late_due},
};

int run_scenario_held(const char *name) {
  reset_queue();
  return run_named(held_tests, sizeof(held_tests) / sizeof(held_tests[0]), name);
}
