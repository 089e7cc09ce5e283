#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIRST_FRAME 1000ull
#define EAXC_BASE 0x0900
#define ENTRIES 16
#define NUMEROLOGIES 3
#define STREAMS (ENTRIES * NUMEROLOGIES)
#define DEF_MU 1
#define MAX_QUEUED 2048
#define PRBS 3
#define SECTION 4 /* sectionId of numerology 0, one more per numerology */
#define COMP 0x91
#define LATENCY_BASE 1000
#define LATENCY_STEP 12 /* between the streams, a little over the 9 beats of a symbol */
#define SPREAD 40       /* between the streams' messages for one air time */
#define PULSE_CLEAR 1500
#define EDGE_CLEAR 400
#define EDGE_AHEAD 500 /* from the restart edge to the first release after it */
#define QUIET 1300
#define MESSAGE_MARGIN 1024
#define FRAME_ROOM 200 /* a frame's time on the wire, at most */

/* Leads of the messages ahead of air time, before and after the step */
#define DATA_LEAD_BEFORE 110000
#define CONTROL_LEAD_BEFORE 140000
#define DATA_LEAD_AFTER 20000
#define CONTROL_LEAD_AFTER 60000
#define SPAN_AFTER 45000 /* air times of the traffic after the step */

enum { W_MIN_UP, W_MAX_UP, W_TCP_ADV };

static struct {
  uint64_t t0, epoch, boundary, pps_cycle;
  uint32_t latency[STREAMS];
  uint32_t window_ns[3];
  uint64_t window[3];
  uint32_t control[STREAMS], data[STREAMS]; /* messages queued that must be on time */
  uint64_t quiet_from, quiet_until;
} st;

/* SYMBOLS */
/* Stream k is numerology k % 3 of entry k / 3. Its symbols are numbered from frame 0 of the epoch. */
static int mu_of(int k) { return k % NUMEROLOGIES; }
static int entry_of(int k) { return k / NUMEROLOGIES; }
static int code_of(int k) { return entry_of(k) << 2 | mu_of(k); }
static uint16_t eaxc_of(int e) { return (uint16_t)(EAXC_BASE + 0x11 * e); }
static uint64_t per_subframe(int k) { return 14u << mu_of(k); }

static uint64_t air_of(int k, uint64_t n) {
  return st.epoch + n / per_subframe(k) * CQM_CYCLES_PER_SUBFRAME + symbol_offset(mu_of(k), (int)(n % per_subframe(k)));
}

static uint64_t release_of(int k, uint64_t n) { return air_of(k, n) - st.latency[k]; }

static uint64_t symbol_at(int k, uint64_t t) {
  uint64_t n = (t - st.epoch) / CQM_CYCLES_PER_SUBFRAME * per_subframe(k);
  while (air_of(k, n) < t) n++;
  return n;
}

/* The first symbol of stream k whose release cycle is not before t */
static uint64_t released_from(int k, uint64_t t) { return symbol_at(k, t + st.latency[k]); }

static int release_near(uint64_t t, uint64_t margin) {
  for (int k = 0; k < STREAMS; k++)
    if (release_of(k, released_from(k, t - margin)) <= t + margin) return 1;
  return 0;
}

/* A landing at or after local whose restart edge lies EDGE_AHEAD cycles before the releases of a 15 kHz air
   time, so that every stream's first symbol after the step is released in the 564 cycles after that */
static uint64_t landing_before_all(uint64_t local) {
  const uint64_t latest = st.latency[STREAMS - 1]; /* the earliest release of an air time */
  uint64_t n = symbol_at(0, local + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP + EDGE_AHEAD + latest);
  for (int tries = 0; tries < 40; tries++, n++) {
    uint64_t landing = air_of(0, n) - latest - EDGE_AHEAD - CQM_FIRST_RELEASE_GAP - CQM_DERIVE_CYCLES / 2;
    uint64_t edge = landing + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP;
    if (!release_near(landing, PULSE_CLEAR) && !release_near(edge, EDGE_CLEAR)) return landing;
  }
  dpi_error("scenario: no landing clear of the releases");
  return local;
}

/* SET-UP */
static void plan(const uint32_t *ns) {
  memset(&st, 0, sizeof(st));
  fixed_timeline(FIRST_FRAME, &st.t0, &st.boundary, &st.epoch);
  for (int k = 0; k < STREAMS; k++) st.latency[k] = LATENCY_BASE + LATENCY_STEP * (uint32_t)k;
  for (int i = 0; i < 3; i++) st.window_ns[i] = ns[i];
}

/* The latencies move up together until no first release falls near its edge after the first 1PPS, and
   T2a_min_up then rises to the floor of the largest */
static void clear_first_release(void) {
  int tries = 0;
  while (release_near(st.t0 + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) {
    if (++tries == 100) dpi_error("scenario: no latency clear of the first release");
    for (int k = 0; k < STREAMS; k++) st.latency[k] += 37;
  }
  while (cqm_ns_to_cycles(st.window_ns[W_MIN_UP]) < st.latency[STREAMS - 1] + CQM_T_PROC) st.window_ns[W_MIN_UP]++;
  for (int i = 0; i < 3; i++) st.window[i] = cqm_ns_to_cycles(st.window_ns[i]);
}

/* Every entry with all three numerologies, latencies written before the enables, then the first 1PPS and the
   window set, which takes effect at the boundary */
static void start(void) {
  static const uint32_t others[4] = {NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  uint64_t c = 10, first = c;
  clear_first_release();
  use_timeline(st.t0, uncompressed_prefs);
  c = write_addresses(c, 0);
  for (int e = 0; e < ENTRIES; e++) {
    cmd_apb(c++, CQM_REG_EAXC_DL + 4 * (uint32_t)e, 1, eaxc_of(e) | 1u << 16 | 7u << 17 | DEF_MU << 20 | 1u << 22,
            0xF, APB_TAKEN);
    for (int k = NUMEROLOGIES * e; k < NUMEROLOGIES * (e + 1); k++)
      cmd_write(c++, CQM_REG_LATENCY_DL + 4 * (uint32_t)code_of(k), st.latency[k]);
    for (int k = NUMEROLOGIES * e; k < NUMEROLOGIES * (e + 1); k++)
      cmd_apb(c++, CQM_REG_STREAM_DL + 4 * (uint32_t)code_of(k), 1, PRBS | 1u << 31, 0xF, APB_TAKEN);
  }
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)st.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(st.epoch >> 32));
  st.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = st.pps_cycle;
  cmd_pps(st.pps_cycle, TOD_SECONDS, 0);

  c = st.pps_cycle + 400;
  for (int i = 0; i < 7; i++)
    cmd_write(c + (uint64_t)i, CQM_REG_T2A_MIN_UP + 4 * (uint32_t)i, i < 3 ? st.window_ns[i] : others[i - 3]);
  cmd_write(c + 7, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + 130, CQM_REG_WIN_CTRL);
}

/* FRAMES */
typedef struct {
  uint64_t arrival;
  odu_frame_t *frame;
  int k, order;
} queued_t;

static queued_t queued[MAX_QUEUED];
static int queued_count;
static uint8_t next_sequence[ENTRIES][2];
static uint64_t last_end;

static void queue_frame(int k, uint64_t arrival, const odu_frame_t *frame) {
  queued_t *q = &queued[queued_count];
  if (arrival + FRAME_ROOM > st.quiet_from && arrival < st.quiet_until)
    dpi_error("scenario: a message at %llu, inside %llu to %llu", (unsigned long long)arrival,
              (unsigned long long)st.quiet_from, (unsigned long long)st.quiet_until);
  if (queued_count == MAX_QUEUED) {
    dpi_error("scenario: more than %d frames queued", MAX_QUEUED);
    exit(1);
  }
  q->arrival = arrival;
  q->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *q->frame = *frame;
  q->k = k;
  q->order = queued_count++;
}

/* The scenario's own check that a message it counts as on time is inside its window, with room for the MAC */
static void check_window(int k, uint64_t n, uint64_t arrival, int control) {
  uint64_t early = st.window[W_MAX_UP] + (control ? st.window[W_TCP_ADV] : 0);
  uint64_t late = st.window[W_MIN_UP] + (control ? st.window[W_TCP_ADV] : 0);
  if (arrival + early < air_of(k, n) || arrival + 1000 + late > air_of(k, n))
    dpi_error("scenario: %s for stream %d symbol %llu at %llu is not on time", control ? "C-plane" : "U-plane",
              code_of(k), (unsigned long long)n, (unsigned long long)arrival);
}

/* One section over the carrier from symbol n over count symbols, type 1 at the default numerology and type 3
   at the others */
static void queue_control(int k, uint64_t n, int count, uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, eaxc_of(entry_of(k)));
  int mu = mu_of(k);
  check_window(k, n, arrival, 1);
  cplane_begin(&c, 1, n / (10 * per_subframe(k)), (int)(n / per_subframe(k) % 10), (int)(n % per_subframe(k) / 14),
               (int)(n % 14), mu == DEF_MU ? 1 : 3);
  if (mu != DEF_MU) {
    c.frame_structure = (uint8_t)(0xC0 | mu);
    c.cp_length = 144;
  }
  c.comp_hdr = COMP;
  cplane_add(&c, SECTION + mu, 0, PRBS, count, 200 + code_of(k) * 8 + (int)(n / 14 % 8));
  cplane_message(&frame, &h, &c);
  queue_frame(k, arrival, &frame);
  st.control[k]++;
}

/* U-plane for the carrier of symbol n at 9-bit BFP */
static void queue_data(int k, uint64_t n, uint64_t arrival) {
  static uint8_t payload[PRBS * 28];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, eaxc_of(entry_of(k)));
  check_window(k, n, arrival, 0);
  uplane_begin(&u, 1, n / (10 * per_subframe(k)), (int)(n / per_subframe(k) % 10), (int)(n % per_subframe(k) / 14),
               (int)(n % 14));
  uplane_add(&u, SECTION + mu_of(k), 0, PRBS, 1, COMP, payload);
  odu_fill_prbs(payload, PRBS, COMP, &sc.random);
  uplane_message(&frame, &h, &u);
  queue_frame(k, arrival, &frame);
  st.data[k]++;
}

/* C- and U-plane for the symbols from -> to of stream k, one C-plane message per slot */
static void queue_symbols(int k, uint64_t from, uint64_t to, uint64_t control_lead, uint64_t data_lead) {
  uint64_t offset = SPREAD * (uint64_t)k;
  for (uint64_t n = from; n <= to; n++) {
    if (n == from || n % 14 == 0) {
      uint64_t last = n - n % 14 + 13 < to ? n - n % 14 + 13 : to;
      queue_control(k, n, (int)(last - n + 1), air_of(k, n) - control_lead - offset);
    }
    queue_data(k, n, air_of(k, n) - data_lead - offset - 20);
  }
}

static int by_arrival(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->arrival != b->arrival) return a->arrival < b->arrival ? -1 : 1;
  return a->order - b->order;
}

/* Sends in arrival order, numbering SEQ_ID per entry and plane in that order */
static void send_queued(void) {
  qsort(queued, (size_t)queued_count, sizeof(queued_t), by_arrival);
  for (int i = 0; i < queued_count; i++) {
    const uint8_t *e = queued[i].frame->bytes + queued[i].frame->ecpri_offset;
    frame_set_sequence(queued[i].frame, next_sequence[entry_of(queued[i].k)][e[1] == 0]++);
    uint64_t sent = cmd_frame(queued[i].arrival, queued[i].frame, 0, 0);
    if (sent > queued[i].arrival + 500)
      dpi_error("scenario: frame for %llu sent at %llu", (unsigned long long)queued[i].arrival,
                (unsigned long long)sent);
    uint64_t end = sent + mac_duration(queued[i].frame->length);
    if (end > last_end) last_end = end;
    if (end > last_arrival) last_arrival = end;
    free(queued[i].frame);
  }
  queued_count = 0;
}

/* A step at the pulse to the given local time. No downlink message comes until the seals it passes over are
   taken. */
static uint64_t step_to(uint64_t pulse_local, uint64_t local) {
  uint64_t pulse = tb_cycle_of(pulse_local);
  if (release_near(pulse_local, PULSE_CLEAR)) dpi_error("scenario: a release near the pulse");
  if (last_end + MESSAGE_MARGIN > pulse_local) dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  step_local_time(pulse, (int64_t)(local - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  last_end = local;
  st.quiet_from = local;
  st.quiet_until = local + CQM_DERIVE_CYCLES + CQM_SEAL_BOUND + MESSAGE_MARGIN;
  return local;
}

/* TEST: 48 STREAMS UNDER TRAFFIC, THEN A FORWARD STEP OF A SUBFRAME OR MORE */
/* Every entry has streams at 15, 30 and 60 kHz of 3 PRBs, with latencies 12 cycles apart, so that the
   releases of one air time run nearly back to back. Before the step each stream holds data for the symbols
   up to 110,000 cycles ahead and releases the earlier ones with data. Seed 1 steps a subframe and 37,000
   cycles or a little more, seed 2 a second and 123,457 or a little more, to where the restart edge lies 500
   cycles before a 15 kHz air time, so that all 48 restart symbols are released within about 5,200 cycles of
   the timeline being valid again, while the seals the step passes over are being taken. The symbols passed
   over are counted from the Release rule, and every stream then releases new data after the seals. */
static void test_rel_step_48(void) {
  static const uint32_t windows[3] = {10000, 240000, 100000};
  uint64_t step = sc.seed % 2 ? CQM_CYCLES_PER_SUBFRAME + 37000 : CQM_CYCLES_PER_SECOND + 123457;
  uint64_t first[STREAMS], held[STREAMS], missed_total = 0;
  plan(windows);
  start();
  memset(next_sequence, 0, sizeof(next_sequence));

  /* The pulse clear of every release */
  uint64_t pulse = st.boundary + 185000;
  while (release_near(pulse, PULSE_CLEAR)) pulse += 97;

  /* Data from the first symbol whose C-plane comes after the boundary up to the last whose U-plane ends
     1,500 cycles before the pulse */
  for (int k = 0; k < STREAMS; k++) {
    uint64_t offset = SPREAD * (uint64_t)k;
    uint64_t n0 = symbol_at(k, st.boundary + 2000 + CONTROL_LEAD_BEFORE + offset);
    uint64_t n1 = n0;
    while (air_of(k, n1 + 1) - DATA_LEAD_BEFORE - offset - 20 + FRAME_ROOM + 1500 <= pulse) n1++;
    queue_symbols(k, n0, n1, CONTROL_LEAD_BEFORE, DATA_LEAD_BEFORE);
    first[k] = released_from(k, pulse + 1);
    held[k] = n1 >= first[k] ? n1 - first[k] + 1 : 0;
    if (release_of(k, n0) > pulse || held[k] == 0)
      dpi_error("scenario: stream %d releases no data or holds none", code_of(k));
  }
  send_queued();
  if (last_end + QUIET > pulse - 100) dpi_error("scenario: no room for the read before the pulse");
  cmd_read(tb_cycle_of(pulse - 100), CQM_REG_BUF_STATUS);

  /* The step, and the symbols it passes over: from the first not released by the pulse up to the first
     whose release cycle is 4,096 cycles or more after the timeline is valid again */
  uint64_t local = step_to(pulse, landing_before_all(pulse + 1 + step));
  uint64_t edge = local + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP;
  for (int k = 0; k < STREAMS; k++) {
    uint64_t restart = released_from(k, edge);
    uint64_t passed = restart - first[k];
    missed_total += passed < CQM_STEP_MISSED_MAX ? passed : CQM_STEP_MISSED_MAX;
  }

  /* New slots once the seals are taken, every symbol with data */
  uint64_t last_release = 0;
  for (int k = 0; k < STREAMS; k++) {
    uint64_t offset = SPREAD * (uint64_t)k;
    uint64_t from_air = st.quiet_until + CONTROL_LEAD_AFTER + offset + 100;
    uint64_t n0 = symbol_at(k, from_air), n1 = n0;
    while (air_of(k, n1 + 1) < from_air + SPAN_AFTER) n1++;
    queue_symbols(k, n0, n1, CONTROL_LEAD_AFTER, DATA_LEAD_AFTER);
    if (release_of(k, n1) > last_release) last_release = release_of(k, n1);
  }
  send_queued();

  /* Every message on time, no late release, no refusal, the passed-over count, and the counters and
     BUF_STATUS once every credit is past its timeout, with no block left in use */
  for (int k = 0; k < STREAMS; k++) {
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, code_of(k), CQM_ONTIME), st.control[k], st.control[k]);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, code_of(k), CQM_ONTIME), st.data[k], st.data[k]);
  }
  static const int zero[8] = {CQM_REL_LATE, CQM_CTX_BUSY, CQM_DL_EXHAUST, CQM_CTX_SEALED,
                              CQM_ROW_STALE, CQM_ROW_OVERLAP, CQM_UP_NOMATCH, CQM_UP_DUP_PRB};
  for (int i = 0; i < 8; i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), (uint32_t)missed_total, (uint32_t)missed_total);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < last_end + QUIET) t = last_end + QUIET;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 1, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);

  uint64_t held_total = 0;
  for (int k = 0; k < STREAMS; k++) held_total += held[k];
  fprintf(stdout,
          "scenario: %d streams, pulse at local %llu, step of %lld cycles, %llu symbols held at the step, %llu "
          "passed over, data after the step up to air %llu\n",
          STREAMS, (unsigned long long)pulse, (long long)(local - pulse - 1), (unsigned long long)held_total,
          (unsigned long long)missed_total, (unsigned long long)(last_release + st.latency[STREAMS - 1]));
}

static const test_case_t step48_tests[] = {
    {"rel_step_48", test_rel_step_48},
};

int run_scenario_step48(const char *name) {
  queued_count = 0;
  last_end = 0;
  return run_named(step48_tests, sizeof(step48_tests) / sizeof(step48_tests[0]), name);
}
