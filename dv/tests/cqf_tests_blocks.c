#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIRST_FRAME 1000ull
#define MU 2
#define SUBFRAME_SYMBOLS 56
#define FRAME_SYMBOLS 560
#define EAXC_BASE 0x0700
#define SECTION 6
#define COMP 0x91
#define MAX_STREAMS 8
#define MAX_QUEUED 1024
#define PULSE_CLEAR 1500
#define EDGE_CLEAR 400
#define MESSAGE_MARGIN 1024
#define QUIET 1500 /* from a frame's end to a read that sees its blocks */
#define HOLDERS 3
#define NEW_ENTRY 8
#define ENABLE_GAP 6

enum { W_MIN_UP, W_MAX_UP, W_TCP_ADV };

/* Every stream is the 60 kHz stream of its own eAxC entry */
typedef struct {
  int entry, prbs;
  uint32_t latency;
  uint32_t control, data; /* messages queued that must be on time */
} stream_t;

typedef struct {
  uint64_t earliest;
  odu_frame_t *frame;
  int k, order, control;
  uint64_t n;
} queued_t;

static struct {
  uint64_t t0, epoch, boundary, pps_cycle;
  uint64_t window[3];
  int count;
  stream_t stream[MAX_STREAMS];
  int load_percent;  /* share of the wire the O-DU fills while it has frames waiting */
  uint64_t wire_free; /* local time from which the next frame may start */
  uint64_t last_end;
  uint8_t sequence[CQM_ENTRIES][2];
  queued_t queued[MAX_QUEUED];
  int queued_count;
} hb;

static uint32_t draw(uint32_t n) { return odu_random(&sc.random) % n; }

/* SYMBOLS */
static int code_of(int k) { return hb.stream[k].entry << 2 | MU; }
static uint16_t eaxc_of(int k) { return (uint16_t)(EAXC_BASE + 0x11 * hb.stream[k].entry); }

static uint64_t air_of(uint64_t n) {
  return hb.epoch + n / SUBFRAME_SYMBOLS * CQM_CYCLES_PER_SUBFRAME + symbol_offset(MU, (int)(n % SUBFRAME_SYMBOLS));
}

static uint64_t release_of(int k, uint64_t n) { return air_of(n) - hb.stream[k].latency; }

static uint64_t symbol_at(uint64_t t) {
  uint64_t n = (t - hb.epoch) / CQM_CYCLES_PER_SUBFRAME * SUBFRAME_SYMBOLS;
  while (air_of(n) < t) n++;
  return n;
}

/* The first symbol of stream k whose release cycle is not before t */
static uint64_t released_from(int k, uint64_t t) { return symbol_at(t + hb.stream[k].latency); }

static int release_near(int k, uint64_t t, uint64_t margin) {
  return release_of(k, released_from(k, t - margin)) <= t + margin;
}

static int any_release_near(int from, int to, uint64_t t, uint64_t margin) {
  for (int k = from; k < to; k++)
    if (release_near(k, t, margin)) return 1;
  return 0;
}

/* SET-UP */
/* Entries and latencies are written before the first 1PPS, the window set takes effect at the boundary and
   no stream is enabled yet */
static void setup(const stream_t *streams, int count, const uint32_t *cycles, int ready_percent) {
  static const uint32_t others[4] = {NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  memset(&hb, 0, sizeof(hb));
  fixed_timeline(FIRST_FRAME, &hb.t0, &hb.boundary, &hb.epoch);
  hb.count = count;
  hb.load_percent = 100;
  for (int k = 0; k < count; k++) hb.stream[k] = streams[k];
  for (int i = 0; i < 3; i++) hb.window[i] = cycles[i];
  sc.bf_ready_percent = ready_percent;
  use_timeline(hb.t0, static_bfp_prefs);

  uint64_t c = 10, first = c;
  c = write_addresses(c, 0);
  for (int k = 0; k < count; k++) {
    cmd_write(c++, CQM_REG_EAXC_DL + 4 * (uint32_t)streams[k].entry,
              eaxc_of(k) | 1u << 16 | 1u << (17 + MU) | MU << 20 | (uint32_t)COMP << 24);
    cmd_write(c++, CQM_REG_LATENCY_DL + 4 * (uint32_t)code_of(k), streams[k].latency);
  }
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)hb.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(hb.epoch >> 32));
  hb.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = hb.pps_cycle;
  cmd_pps(hb.pps_cycle, TOD_SECONDS, 0);

  uint32_t ns[7];
  for (int i = 0; i < 7; i++) ns[i] = i < 3 ? ns_for_cycles(cycles[i]) : others[i - 3];
  write_window_set(hb.pps_cycle + 400, ns);
}

/* A write at access phase t that enables stream k */
static void enable_stream(int k, uint64_t t) {
  cmd_apb(tb_cycle_of(t) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)code_of(k), 1,
          (uint32_t)hb.stream[k].prbs | 1u << 31, 0xF, APB_TAKEN);
}

static void disable_stream(int k, uint64_t t) {
  cmd_apb(tb_cycle_of(t) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)code_of(k), 1, (uint32_t)hb.stream[k].prbs, 0xF,
          APB_TAKEN);
}

/* Streams from to to, enabled 6 cycles apart from t or later, each first release clear of its edge. Returns
   the access phase of the first write. */
static uint64_t enable_clear(int from, int to, uint64_t t) {
  for (int tries = 0;; tries++, t += 97) {
    int clear = 1;
    for (int k = from; k < to; k++)
      clear &= !release_near(k, t + ENABLE_GAP * (uint64_t)(k - from) + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR);
    if (clear) break;
    if (tries == 100) dpi_error("scenario: no enable clear of the first releases");
  }
  for (int k = from; k < to; k++) enable_stream(k, t + ENABLE_GAP * (uint64_t)(k - from));
  return t;
}

/* FRAMES */
static void check_on_time(int k, uint64_t n, uint64_t arrival, int control) {
  if (!inside_window(arrival, air_of(n), hb.window, control))
    dpi_error("scenario: %s for stream %d symbol %llu at %llu is not on time", control ? "C-plane" : "U-plane",
              code_of(k), (unsigned long long)n, (unsigned long long)arrival);
}

static void queue_frame(int k, uint64_t n, int control, uint64_t earliest, const odu_frame_t *frame) {
  queued_t *q = &hb.queued[hb.queued_count];
  if (hb.queued_count == MAX_QUEUED) {
    dpi_error("scenario: more than %d frames queued", MAX_QUEUED);
    exit(1);
  }
  q->earliest = earliest;
  q->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *q->frame = *frame;
  q->k = k;
  q->n = n;
  q->control = control;
  q->order = hb.queued_count++;
  if (control)
    hb.stream[k].control++;
  else
    hb.stream[k].data++;
}

/* Type 1 C-plane of one section over the carrier, from symbol n over count symbols */
static void queue_control(int k, uint64_t n, int count, uint64_t earliest) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, eaxc_of(k));
  cplane_begin(&c, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14), 1);
  c.comp_hdr = COMP;
  cplane_add(&c, SECTION, 0, hb.stream[k].prbs, count, 100 + 8 * hb.stream[k].entry + (int)(n / 14 % 8));
  cplane_message(&frame, &h, &c);
  queue_frame(k, n, 1, earliest, &frame);
}

/* U-plane for the carrier of symbol n, 9-bit BFP by the entry's STATIC_COMP */
static void queue_data(int k, uint64_t n, uint64_t earliest) {
  static uint8_t payload[CQM_MAX_PRB * 28];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, eaxc_of(k));
  uplane_begin(&u, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14));
  uplane_add(&u, SECTION, 0, hb.stream[k].prbs, 0, COMP, payload);
  odu_fill_prbs(payload, hb.stream[k].prbs, COMP, &sc.random);
  uplane_message(&frame, &h, &u);
  queue_frame(k, n, 0, earliest, &frame);
}

/* C-plane for each slot from symbol first to last, and U-plane for each symbol, every message no earlier
   than from and than its early edge plus a margin */
static void queue_symbols(int k, uint64_t first, uint64_t last, uint64_t from, uint64_t data_lead) {
  uint64_t control_early = hb.window[W_MAX_UP] + hb.window[W_TCP_ADV] - 300;
  for (uint64_t n = first; n <= last; n++) {
    if (n == first || n % 14 == 0) {
      uint64_t end = n - n % 14 + 13 < last ? n - n % 14 + 13 : last;
      uint64_t at = air_of(n) - control_early;
      queue_control(k, n, (int)(end - n + 1), at > from ? at : from);
    }
    uint64_t at = air_of(n) - data_lead;
    queue_data(k, n, at > from + 200 ? at : from + 200);
  }
}

static int by_earliest(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->earliest != b->earliest) return a->earliest < b->earliest ? -1 : 1;
  if (a->n != b->n) return a->n < b->n ? -1 : 1;
  if (a->control != b->control) return b->control - a->control;
  return a->order - b->order;
}

/* Frames go out in order of their earliest times, then by symbol with C-plane first, each as soon as the
   wire allows at the load share, and are numbered per entry and plane in that order */
static void send_queued(void) {
  qsort(hb.queued, (size_t)hb.queued_count, sizeof(queued_t), by_earliest);
  for (int i = 0; i < hb.queued_count; i++) {
    queued_t *q = &hb.queued[i];
    uint64_t arrival = q->earliest > hb.wire_free ? q->earliest : hb.wire_free;
    uint64_t length = mac_duration(q->frame->length);
    const uint8_t *e = q->frame->bytes + q->frame->ecpri_offset;
    check_on_time(q->k, q->n, arrival, q->control);
    frame_set_sequence(q->frame, hb.sequence[hb.stream[q->k].entry][e[1] == 0]++);
    uint64_t sent = cmd_frame(arrival, q->frame, 0, 0);
    if (sent != arrival)
      dpi_error("scenario: frame for %llu sent at %llu", (unsigned long long)arrival, (unsigned long long)sent);
    hb.wire_free = arrival + (length * 100 + (uint64_t)hb.load_percent - 1) / (uint64_t)hb.load_percent;
    if (arrival + length > hb.last_end) hb.last_end = arrival + length;
    if (arrival + length > last_arrival) last_arrival = arrival + length;
    free(q->frame);
  }
  hb.queued_count = 0;
}

/* STEP */
typedef struct {
  uint64_t pulse, landing;
} step_plan_t;

/* A held symbol whose landing comes well after the holders run and after the window set took effect, which
   judges every message stamped from then on */
static uint64_t first_held(uint64_t running, uint64_t back) {
  uint64_t j = symbol_at(running + CQM_FIRST_RELEASE_GAP + back + 40000);
  while (j % 14 > 11) j++;
  return j;
}

/* Midway from the last of the holders' seals of j to the first of their release cycles */
static uint64_t pulse_for(uint64_t j) {
  uint64_t last_seal = 0, first_release = ~0ull;
  for (int k = 0; k < HOLDERS; k++) {
    if (release_of(k, j) - CQM_LEAD > last_seal) last_seal = release_of(k, j) - CQM_LEAD;
    if (release_of(k, j) < first_release) first_release = release_of(k, j);
  }
  uint64_t pulse = (last_seal + first_release) / 2;
  if (pulse < last_seal + 100 || pulse + 100 > first_release) dpi_error("scenario: no room for the pulse");
  return pulse;
}

/* The holders take C- and U-plane for j to j + held - 1 before the step back. The landing lies about back
   cycles before the pulse, clear of the releases of the streams enabled at the step and of the restart edge
   after it. */
static step_plan_t hold_and_step(uint64_t j, int held, uint64_t back, int enabled) {
  step_plan_t s;
  for (int k = 0; k < HOLDERS; k++) {
    uint64_t offset = 40 * (uint64_t)k;
    queue_control(k, j, held, air_of(j) - 25000 + offset);
    for (uint64_t i = 0; i < (uint64_t)held; i++) queue_data(k, j + i, air_of(j + i) - 20000 + offset);
  }
  send_queued();
  cmd_read(tb_cycle_of(hb.last_end + QUIET), CQM_REG_BUF_STATUS);

  s.pulse = pulse_for(j);
  if (hb.last_end + MESSAGE_MARGIN > s.pulse) dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  s.landing = s.pulse + 1 - back;
  if (s.landing < hb.boundary + 10000) dpi_error("scenario: the landing comes before the window set");
  for (int tries = 0; any_release_near(0, enabled, s.landing, PULSE_CLEAR) ||
                      any_release_near(0, enabled, s.landing + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP,
                                       EDGE_CLEAR);
       tries++, s.landing -= 97)
    if (tries == 400) dpi_error("scenario: no landing clear of the releases");

  uint64_t pulse = tb_cycle_of(s.pulse);
  step_local_time(pulse, (int64_t)(s.landing - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  hb.wire_free = s.landing + MESSAGE_MARGIN;
  return s;
}

/* CHECKS */
/* Every message on time, no late or missed release and none of the refusals, read with the counters and
   BUF_STATUS once the credit of the last release with data is past its timeout */
static void finish_reads(uint64_t last_release) {
  static const int zero[] = {CQM_REL_LATE,   CQM_REL_MISSED, CQM_CTX_BUSY,   CQM_CTX_SEALED,  CQM_DL_DESC,
                             CQM_DL_EXHAUST, CQM_UP_NOMATCH, CQM_UP_DUP_PRB, CQM_ROW_STALE,   CQM_ROW_OVERLAP,
                             CQM_OVERFLOW,   CQM_ABORT};
  for (int k = 0; k < hb.count; k++) {
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, code_of(k), CQM_ONTIME), hb.stream[k].control, hb.stream[k].control);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, code_of(k), CQM_ONTIME), hb.stream[k].data, hb.stream[k].data);
  }
  for (unsigned i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < hb.last_end + QUIET) t = hb.last_end + QUIET;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 4000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
}

/* TEST: A STREAM ENABLED AROUND A STEP BACK THAT FINDS HELD SYMBOLS */
/* Entries 0 to 2 carry running streams of 6 PRBs with latencies 1,000, 1,030 and 1,060 cycles, and hold data
   for symbol j. A step back of about 54,000 cycles (seed 1) or 63,000 (seed 2) comes between their seals of
   j and their release cycles, so j waits for its release cycle on the new timeline. Stream {8,2}, of 12 PRBs
   and latency 2,100, is enabled right after the step on seed 1 and 2,000 cycles before it on seed 2, where
   it is not running at the step and starts by the start rule once the timeline is valid again. It takes C-
   and U-plane for every symbol from its first on-time C-plane to four symbols past j. Each of its symbols
   must leave on its release cycle, j of the others too, with REL_LATE and REL_MISSED at 0. */
static void test_held_blocks_start(void) {
  static const uint32_t windows[3] = {5100, 26100, 6000};
  const stream_t streams[HOLDERS + 1] = {
      {0, 6, 1000, 0, 0}, {1, 6, 1030, 0, 0}, {2, 6, 1060, 0, 0}, {NEW_ENTRY, 12, 2100, 0, 0}};
  const int late = HOLDERS, before = sc.seed % 2 == 0;
  uint64_t back = before ? 63000 : 54000;
  setup(streams, HOLDERS + 1, windows, 100);
  uint64_t running = enable_clear(0, HOLDERS, hb.boundary + 5000);

  uint64_t j = first_held(running, back);

  /* Seed 2 enables the late stream 2,000 cycles before the pulse, which is placed as on seed 1 */
  uint64_t enable = 0;
  if (before) {
    enable = pulse_for(j) - 2000;
    enable_stream(late, enable);
  }
  step_plan_t s = hold_and_step(j, 1, back, before ? HOLDERS + 1 : HOLDERS);
  if (before && enable + 1 + CQM_FIRST_RELEASE_GAP <= s.pulse) dpi_error("scenario: the late stream runs at the step");

  /* Seed 1 enables it right after the step, once the timeline is valid */
  uint64_t from = s.landing + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
  if (!before) {
    enable = s.landing + CQM_DERIVE_CYCLES + 100;
    while (release_near(late, enable + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) enable += 97;
    enable_stream(late, enable);
    from = enable + 1 + CQM_FIRST_RELEASE_GAP;
  }
  uint64_t first = released_from(late, from);
  if (release_of(late, first) >= release_of(HOLDERS - 1, j))
    dpi_error("scenario: the late stream's first release is not before j's");

  /* Data from the first symbol whose C-plane can come on time after the enable. On seed 2 the local time of the
     enable comes again about 61,000 cycles after the landing, and a C-plane message stamped before it is taken as
     for a disabled stream, so the data starts after it. */
  uint64_t post = before || hb.wire_free > enable + 400 ? hb.wire_free : enable + 400;
  if (before && post < enable + MESSAGE_MARGIN) post = enable + MESSAGE_MARGIN;
  uint64_t data_from = first;
  while (air_of(data_from) < post + hb.window[W_MIN_UP] + hb.window[W_TCP_ADV] + 1000) data_from++;
  queue_symbols(late, data_from, j + 4, post, 15000);
  send_queued();

  uint64_t missed_before = 0;
  for (uint64_t n = first; release_of(late, n) < release_of(HOLDERS - 1, j); n++) missed_before++;
  finish_reads(release_of(late, j + 4));
  fprintf(stdout,
          "scenario: j %llu held on streams 2, 6 and 10, step back of %llu cycles at %llu, stream %d enabled at "
          "%llu, first released %llu (release cycle %llu), %llu of its symbols before j, data from %llu\n",
          (unsigned long long)j, (unsigned long long)(s.pulse + 1 - s.landing), (unsigned long long)s.pulse,
          code_of(late), (unsigned long long)enable, (unsigned long long)first,
          (unsigned long long)release_of(late, first), (unsigned long long)missed_before,
          (unsigned long long)data_from);
}

/* TEST: FOUR WIDE STREAMS STARTED BEHIND HELD SYMBOLS UNDER LOAD */
/* Entries 0 to 2 carry running streams of 6 PRBs, with latencies 100 cycles apart, that hold data for j and
   j + 1 at a step back of about 54,000 cycles (seed 1) or 47,000 (seed 2) placed as in held_blocks_start.
   No credit comes back during the walk, because every credit queued in it waits behind that of j, which was
   queued at its seal before the step. The step is kept below about 60,000 cycles for that reason, or the
   buffer runs out.
   Entries 8 to 11 carry streams of 200 PRBs, with latencies 1,450 cycles apart, enabled right after the
   step. They take on-time C- and U-plane for 20 symbols each, sent at 85 % of line rate for as long as
   frames wait, which covers the walk. The beamformer takes a beat in half the cycles. The holders are
   disabled by writes up to 1,500 cycles apart, from a point drawn 10,000 to back - 18,000 cycles after the
   landing, so j is never released and their blocks come back with the flush credit. */
static void test_held_blocks_load(void) {
  static const uint32_t windows[3] = {10000, 110000, 6000};
  const int wide = 4, wide_symbols = 20;
  stream_t streams[HOLDERS + 4];
  uint64_t back = sc.seed % 2 ? 54000 : 47000;
  for (int k = 0; k < HOLDERS; k++) streams[k] = (stream_t){k, 6, 1000 + 100 * (uint32_t)k, 0, 0};
  for (int k = 0; k < wide; k++) streams[HOLDERS + k] = (stream_t){NEW_ENTRY + k, 200, 2700 + 1450 * (uint32_t)k, 0, 0};
  setup(streams, HOLDERS + wide, windows, 50);
  uint64_t running = enable_clear(0, HOLDERS, hb.boundary + 5000);

  uint64_t j = first_held(running, back);
  step_plan_t s = hold_and_step(j, 2, back, HOLDERS);

  /* The wide streams right after the step */
  uint64_t enable = enable_clear(HOLDERS, HOLDERS + wide, s.landing + CQM_DERIVE_CYCLES + 100);
  uint64_t post = hb.wire_free > enable + 400 ? hb.wire_free : enable + 400, last_release = 0;
  hb.load_percent = 85;
  for (int k = HOLDERS; k < HOLDERS + wide; k++) {
    uint64_t first = released_from(k, enable + ENABLE_GAP * (uint64_t)(k - HOLDERS) + 1 + CQM_FIRST_RELEASE_GAP);
    while (air_of(first) < post + hb.window[W_MIN_UP] + hb.window[W_TCP_ADV] + 1000) first++;
    queue_symbols(k, first, first + (uint64_t)wide_symbols - 1, post, hb.window[W_MAX_UP] - 300);
    if (release_of(k, first + (uint64_t)wide_symbols - 1) > last_release)
      last_release = release_of(k, first + (uint64_t)wide_symbols - 1);
  }
  send_queued();

  /* The holders disabled during the walk, once the wide streams have released a symbol or more */
  uint64_t write = s.landing + 10000 + draw((uint32_t)(back - 28000)), first_write = write;
  for (int k = 0; k < HOLDERS; k++) {
    if (k) write += 8 + draw(1493);
    disable_stream(k, write);
  }
  if (write + CQM_FLUSH_KEEP + PULSE_CLEAR > release_of(HOLDERS - 1, j)) dpi_error("scenario: j kept by a write");
  cmd_apb(tb_cycle_of(first_write) + 2, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_SET);
  uint64_t done = tb_cycle_of(write + CQM_FLUSH_DONE_BOUND) + 200;
  cmd_apb(done, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  cmd_apb(done + 4, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_SET);

  /* Blocks in use while the walk goes on, and once the flush credit is due and its timeout past */
  for (uint64_t t = s.landing + 10000; t < release_of(0, j) + 20000; t += 9973)
    cmd_read(tb_cycle_of(t), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(write + CQM_FLUSH_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300), CQM_REG_BUF_STATUS);

  finish_reads(last_release);
  fprintf(stdout,
          "scenario: j %llu held on streams 2, 6 and 10, step back of %llu cycles at %llu, wide streams enabled "
          "from %llu, holders disabled from %llu to %llu, frames until %llu\n",
          (unsigned long long)j, (unsigned long long)(s.pulse + 1 - s.landing), (unsigned long long)s.pulse,
          (unsigned long long)enable, (unsigned long long)first_write, (unsigned long long)write,
          (unsigned long long)hb.last_end);
}

/* TEST LIST */
static const test_case_t blocks_tests[] = {
    {"held_blocks_start", test_held_blocks_start},
    {"held_blocks_load", test_held_blocks_load},
};

int run_scenario_blocks(const char *name) {
  return run_named(blocks_tests, sizeof(blocks_tests) / sizeof(blocks_tests[0]), name);
}
