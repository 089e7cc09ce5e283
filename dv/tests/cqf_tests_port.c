#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIRST_FRAME 1000ull
#define MU 1
#define SUBFRAME_SYMBOLS 28
#define FRAME_SYMBOLS 280
#define EAXC_BASE 0x0900
#define CLUSTER 6
#define MAX_QUEUED 256
#define EDGE_CLEAR 400
#define SYMBOL_REGULAR (CQM_SYMBOL_BASE >> MU)
#define TIGHT_LATENCY 18000u
#define MAX_FRAME 9018
#define WIDE_PRBS 190
#define WIDE_PLAIN 180 /* uncompressed PRBs of a full frame, the rest in 11-bit BFP */
#define COMP_11 0xB1
#define LEAD_ROOM 80000 /* from the first release to the first symbol with data */

enum { W_MIN_UP, W_MAX_UP, W_TCP_ADV };

/* Stream 0 of entry 0 has the largest latency, so with 3-PRB carriers the other five release 9 to 45 cycles
   before each of its release cycles */
typedef struct {
  int entry, prbs;
  uint32_t latency;
  uint32_t control, data, late;
  uint64_t enabled_at, last_end;
} stream_t;

typedef struct {
  uint64_t earliest;
  odu_frame_t *frame;
  int k, exact;
  uint64_t n;
} queued_t;

static struct {
  uint64_t t0, epoch, boundary, pps_cycle;
  uint64_t window[3];
  stream_t stream[CLUSTER];
  uint64_t wire_free, last_end;
  uint8_t sequence[CQM_ENTRIES][2];
  queued_t queued[MAX_QUEUED];
  int queued_count;
} pt;

/* SYMBOLS */
static int code_of(int k) { return pt.stream[k].entry << 2 | MU; }
static uint16_t eaxc_of(int k) { return (uint16_t)(EAXC_BASE + 0x11 * pt.stream[k].entry); }
static int beam_of(int k, uint64_t n) { return 200 + 16 * k + (int)(n % 14); }

static uint64_t air_of(uint64_t n) {
  return pt.epoch + n / SUBFRAME_SYMBOLS * CQM_CYCLES_PER_SUBFRAME + symbol_offset(MU, (int)(n % SUBFRAME_SYMBOLS));
}

static uint64_t release_of(int k, uint64_t n) { return air_of(n) - pt.stream[k].latency; }

static uint64_t symbol_at(uint64_t t) {
  uint64_t n = (t - pt.epoch) / CQM_CYCLES_PER_SUBFRAME * SUBFRAME_SYMBOLS;
  while (air_of(n) < t) n++;
  return n;
}

/* A symbol from t on whose predecessor has the regular length, so that the cluster packs in front of it */
static uint64_t packed_symbol(uint64_t t, int room) {
  uint64_t n = symbol_at(t);
  while (n % 14 < 2 || n % 14 > 13 - (uint64_t)room) n++;
  return n;
}

static int release_near(int k, uint64_t t, uint64_t margin) {
  uint64_t n = symbol_at(t - margin + pt.stream[k].latency);
  return release_of(k, n) <= t + margin;
}

static int by_value(const void *x, const void *y) {
  uint64_t a = *(const uint64_t *)x, b = *(const uint64_t *)y;
  return a < b ? -1 : a > b;
}

/* Releases of every stream for symbols first to last, each clear of the beats of the one before */
static void check_cluster(uint64_t first, uint64_t last) {
  uint64_t release[CLUSTER * 16];
  int count = 0;
  if (last - first > 12) dpi_error("scenario: too many symbols to check");
  for (uint64_t n = first - 1; n <= last + 1; n++)
    for (int k = 0; k < CLUSTER; k++) release[count++] = release_of(k, n) << 8 | (uint64_t)k;
  qsort(release, (size_t)count, sizeof(release[0]), by_value);
  for (int i = 1; i < count; i++) {
    int k = (int)(release[i - 1] & 0xFF);
    if ((release[i] >> 8) < (release[i - 1] >> 8) + 3 * (uint64_t)pt.stream[k].prbs)
      dpi_error("scenario: a release of stream %d overlaps one of stream %d", code_of((int)(release[i] & 0xFF)),
                code_of(k));
  }
}

/* Each stream after k in the cluster releases 9 cycles after the one before it, ending just before r */
static int packed_before(int k, uint64_t r) {
  for (int j = k + 1; j < CLUSTER; j++) {
    uint64_t due = r - 9 * (uint64_t)(j - k), n = symbol_at(due + pt.stream[j].latency);
    if (release_of(j, n) != due) return 0;
  }
  return 1;
}

/* SET-UP */
static void setup(int wide) {
  static const uint32_t others[4] = {NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  memset(&pt, 0, sizeof(pt));
  fixed_timeline(FIRST_FRAME, &pt.t0, &pt.boundary, &pt.epoch);
  for (int k = 0; k < CLUSTER; k++) {
    pt.stream[k].entry = k;
    pt.stream[k].prbs = k == 0 && wide ? WIDE_PRBS : 3;
    pt.stream[k].latency = k == 0 ? TIGHT_LATENCY : TIGHT_LATENCY - SYMBOL_REGULAR + 9 * (uint32_t)k;
  }

  /* T2a_min_up exactly at the largest latency plus T_proc */
  pt.window[W_MIN_UP] = TIGHT_LATENCY + CQM_T_PROC;
  pt.window[W_MAX_UP] = 30000;
  pt.window[W_TCP_ADV] = 3000;
  sc.bf_ready_percent = 100;
  use_timeline(pt.t0, uncompressed_prefs);

  uint64_t c = 10, first = c;
  c = write_addresses(c, 0);
  for (int k = 0; k < CLUSTER; k++) {
    cmd_write(c++, CQM_REG_EAXC_DL + 4 * (uint32_t)pt.stream[k].entry,
              eaxc_of(k) | 1u << 16 | 1u << (17 + MU) | MU << 20 | 1u << 22);
    cmd_write(c++, CQM_REG_LATENCY_DL + 4 * (uint32_t)code_of(k), pt.stream[k].latency);
  }
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)pt.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(pt.epoch >> 32));
  pt.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = pt.pps_cycle;
  cmd_pps(pt.pps_cycle, TOD_SECONDS, 0);

  uint32_t ns[7];
  for (int i = 0; i < 7; i++) ns[i] = i < 3 ? ns_for_cycles(pt.window[i]) : others[i - 3];
  write_window_set(pt.pps_cycle + 400, ns);
}

static void enable_stream(int k, uint64_t t) {
  pt.stream[k].enabled_at = t;
  cmd_apb(tb_cycle_of(t) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)code_of(k), 1,
          (uint32_t)pt.stream[k].prbs | 1u << 31, 0xF, APB_TAKEN);
}

static void disable_stream(int k, uint64_t t) {
  cmd_apb(tb_cycle_of(t) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)code_of(k), 1, (uint32_t)pt.stream[k].prbs, 0xF,
          APB_TAKEN);
}

/* Streams from to to, 6 cycles apart from t or later, each first release clear of its edge */
static uint64_t enable_clear(int from, int to, uint64_t t) {
  for (int tries = 0;; tries++, t += 97) {
    int clear = 1;
    for (int k = from; k < to; k++)
      clear &= !release_near(k, t + 6 * (uint64_t)(k - from) + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR);
    if (clear) break;
    if (tries == 100) dpi_error("scenario: no enable clear of the first releases");
  }
  for (int k = from; k < to; k++) enable_stream(k, t + 6 * (uint64_t)(k - from));
  return t;
}

/* FRAMES */
static void queue_frame(int k, uint64_t n, uint64_t earliest, int exact, const odu_frame_t *frame) {
  if (pt.queued_count == MAX_QUEUED) {
    dpi_error("scenario: more than %d frames queued", MAX_QUEUED);
    exit(1);
  }
  queued_t *q = &pt.queued[pt.queued_count++];
  q->earliest = earliest;
  q->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *q->frame = *frame;
  q->k = k;
  q->n = n;
  q->exact = exact;
}

/* Type 1 C-plane over the carrier, one section of id 1, and for a wide carrier a second one of id 2 over its
   BFP part */
static void queue_control(int k, uint64_t n, int count) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, eaxc_of(k));
  int prbs = pt.stream[k].prbs, wide = prbs == WIDE_PRBS;
  cplane_begin(&c, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14), 1);
  cplane_add(&c, 1, 0, wide ? WIDE_PLAIN : prbs, count, beam_of(k, n));
  if (wide) cplane_add(&c, 2, WIDE_PLAIN, WIDE_PRBS - WIDE_PLAIN, count, beam_of(k, n));
  cplane_message(&frame, &h, &c);
  queue_frame(k, n, air_of(n) - pt.window[W_MAX_UP] - pt.window[W_TCP_ADV] + 300 + 40 * (uint64_t)k, 0, &frame);
  pt.stream[k].control++;
}

/* U-plane for the whole carrier of symbol n. A wide carrier makes a frame of exactly MAX_FRAME bytes. */
static void queue_data(int k, uint64_t n, uint64_t arrival, int exact) {
  static uint8_t plain[CQM_MAX_PRB * 48], packed[CQM_MAX_PRB * 48];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, eaxc_of(k));
  int prbs = pt.stream[k].prbs, wide = prbs == WIDE_PRBS;
  uplane_begin(&u, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14));
  odu_fill_prbs(plain, wide ? WIDE_PLAIN : prbs, 0x00, &sc.random);
  uplane_add(&u, 1, 0, wide ? WIDE_PLAIN : prbs, 1, 0x00, plain);
  if (wide) {
    odu_fill_prbs(packed, WIDE_PRBS - WIDE_PLAIN, COMP_11, &sc.random);
    uplane_add(&u, 2, WIDE_PLAIN, WIDE_PRBS - WIDE_PLAIN, 1, COMP_11, packed);
  }
  uplane_message(&frame, &h, &u);
  if (wide && frame.length != MAX_FRAME) dpi_error("scenario: U-plane frame of %d bytes", frame.length);
  queue_frame(k, n, arrival, exact, &frame);
}

static int by_earliest(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->earliest != b->earliest) return a->earliest < b->earliest ? -1 : 1;
  return a->k - b->k;
}

/* Frames leave in order of their earliest times, each as soon as the wire is free. A frame placed on an edge
   must leave on its cycle. */
static void send_queued(void) {
  qsort(pt.queued, (size_t)pt.queued_count, sizeof(queued_t), by_earliest);
  for (int i = 0; i < pt.queued_count; i++) {
    queued_t *q = &pt.queued[i];
    uint64_t arrival = q->earliest > pt.wire_free ? q->earliest : pt.wire_free;
    const uint8_t *e = q->frame->bytes + q->frame->ecpri_offset;
    if (q->exact && arrival != q->earliest)
      dpi_error("scenario: edge frame of stream %d symbol %llu pushed to %llu", code_of(q->k),
                (unsigned long long)q->n, (unsigned long long)arrival);
    frame_set_sequence(q->frame, pt.sequence[pt.stream[q->k].entry][e[1] == 0]++);
    uint64_t sent = cmd_frame(arrival, q->frame, 0, 0);
    if (sent != arrival)
      dpi_error("scenario: frame for %llu sent at %llu", (unsigned long long)arrival, (unsigned long long)sent);
    uint64_t length = mac_duration(q->frame->length);
    pt.wire_free = arrival + length + 4;
    if (arrival + length > pt.last_end) pt.last_end = arrival + length;
    if (arrival + length > pt.stream[q->k].last_end) pt.stream[q->k].last_end = arrival + length;
    if (arrival < pt.stream[q->k].enabled_at + CQM_FLUSH_MARGIN)
      dpi_error("scenario: frame of stream %d at %llu too close to its enable", code_of(q->k),
                (unsigned long long)arrival);
    if (arrival + length > last_arrival) last_arrival = arrival + length;
    free(q->frame);
  }
  pt.queued_count = 0;
}

/* CHECKS */
static void finish_reads(uint64_t last_release) {
  static const int zero[] = {CQM_REL_LATE,   CQM_REL_MISSED, CQM_CTX_BUSY,   CQM_CTX_SEALED,  CQM_DL_DESC,
                             CQM_DL_EXHAUST, CQM_UP_NOMATCH, CQM_UP_DUP_PRB, CQM_ROW_STALE,   CQM_ROW_OVERLAP,
                             CQM_OVERFLOW,   CQM_ABORT,      CQM_UP_RANGE,   CQM_ROW_FULL};
  for (int k = 0; k < CLUSTER; k++) {
    stream_t *s = &pt.stream[k];
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, code_of(k), CQM_ONTIME), s->control, s->control);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, code_of(k), CQM_ONTIME), s->data - s->late, s->data - s->late);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, code_of(k), CQM_LATE), s->late, s->late);
  }
  for (unsigned i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < pt.last_end + 1500) t = pt.last_end + 1500;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 4000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
}

/* Every stream takes C-plane for symbols first to last and U-plane for each of them early in its window. The
   target k takes no U-plane from its own symbol skip on. */
static void queue_cluster(uint64_t first, uint64_t last, int target, uint64_t skip) {
  for (int k = 0; k < CLUSTER; k++) {
    queue_control(k, first, (int)(last - first + 1));
    for (uint64_t n = first; n <= last; n++) {
      if (k == target && n >= skip) continue;
      queue_data(k, n, air_of(n) - pt.window[W_MAX_UP] + 600 + 40 * (uint64_t)k, 0);
      pt.stream[k].data++;
    }
  }
}

/* TEST: THE DISABLE EDGE OF A RELEASE HELD BEHIND FIVE OTHERS */
/* Six 30 kHz streams of 3 PRBs release 9 cycles apart. The target is the last of the six (entry 0) on seed 1
   and the fourth (entry 2) on seed 2, whose order of rounds is reversed. In one round the target is disabled
   with the access phase W 514 cycles before the release cycle of its symbol y, which must leave in full with
   data, and in the other 515 cycles before, where y must not be released. DL_FLUSH.BUSY must read set at
   W + 2 and clear at W + 12,289, with IRQ_FLUSH_DONE raised. */
static void test_port_seal_busy(void) {
  static const uint32_t offsets[2] = {CQM_FLUSH_KEEP, CQM_FLUSH_KEEP + 1};
  const int target = sc.seed % 2 ? 0 : 2;
  setup(0);
  uint64_t enable = enable_clear(0, CLUSTER, pt.boundary + 5000);
  uint64_t from = enable + CQM_FIRST_RELEASE_GAP + LEAD_ROOM;
  uint64_t last = 0;

  for (int round = 0; round < 2; round++) {
    uint32_t offset = offsets[(round + sc.seed + 1) % 2];
    uint64_t y = packed_symbol(from, 1), first = y - 2;
    check_cluster(first, y + 1);
    if (!packed_before(target, release_of(target, y)))
      dpi_error("scenario: the target is not packed behind the others");
    queue_cluster(first, y + 1, target, y + 1);
    send_queued();

    uint64_t w = release_of(target, y) - offset;
    if (pt.stream[target].last_end + CQM_FLUSH_MARGIN + 50 > w)
      dpi_error("scenario: data ends too close to the disable");
    disable_stream(target, w);
    if (offset == CQM_FLUSH_KEEP) cmd_expect_symbol(code_of(target), air_of(y), beam_of(target, first), 0);

    /* BUSY and its interrupt */
    cmd_apb(tb_cycle_of(w) + 1, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_SET);
    cmd_apb(tb_cycle_of(w) + 3, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_CLEAR);
    uint64_t bound = tb_cycle_of(w + CQM_FLUSH_DONE_BOUND + 1) - 1;
    cmd_apb(bound, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
    cmd_apb(bound + 2, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_SET);
    cmd_write(bound + 4, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_FLUSH_DONE);
    fprintf(stdout, "scenario: stream %d disabled at %llu, %u cycles before the release of symbol %llu at %llu\n",
            code_of(target), (unsigned long long)w, offset, (unsigned long long)y,
            (unsigned long long)release_of(target, y));

    /* Enabled again once BUSY is clear */
    uint64_t again = w + CQM_FLUSH_DONE_BOUND + 300;
    while (release_near(target, again + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) again += 97;
    enable_stream(target, again);
    from = again + CQM_FIRST_RELEASE_GAP + LEAD_ROOM;
    last = y + 1;
  }
  finish_reads(release_of(0, last + 2));
}

/* TEST: A FULL-SIZE FRAME ON THE LATE EDGE OF T2A AND ONE CYCLE AFTER IT */
/* T2a_min_up is exactly stream 0's latency plus T_proc. Stream 0 has 190 PRBs, and its U-plane for symbols y,
   y + 1 and y + 2 comes as frames of 9,018 bytes, the first and third with SOF on the late edge and the second
   one cycle after it on seed 1, the other way round on seed 2, which also stamps each frame with the last
   nanosecond of its cycle. A frame on the edge is on time, and its symbol must leave in full with data on its
   release cycle. A frame one cycle later is late, and its symbol leaves as zeros. The five 3-PRB streams release
   in the 45 cycles before each of stream 0's release cycles. */
static void test_port_tproc_edge(void) {
  const int edge_first = sc.seed % 2;
  setup(1);
  sc.stamp_late = !edge_first;
  uint64_t enable = enable_clear(0, CLUSTER, pt.boundary + 5000);
  uint64_t y = packed_symbol(enable + CQM_FIRST_RELEASE_GAP + LEAD_ROOM, 3), first = y - 1, last = y + 2;
  check_cluster(first, last);
  if (pt.window[W_MIN_UP] != pt.stream[0].latency + CQM_T_PROC) dpi_error("scenario: window not at its floor");
  for (uint64_t n = y; n <= last; n++)
    if (!packed_before(0, release_of(0, n))) dpi_error("scenario: stream 0 is not packed behind the others");

  /* Others early in their windows, stream 0 early for y - 1 and on the edge for the rest */
  queue_cluster(first, last, 0, y);
  for (uint64_t n = y; n <= last; n++) {
    int late = ((n - y) % 2 == 0) != edge_first;
    uint64_t edge = air_of(n) - pt.window[W_MIN_UP];
    queue_data(0, n, edge + (uint64_t)late, 1);
    pt.stream[0].data++;
    pt.stream[0].late += (uint32_t)late;
    fprintf(stdout, "scenario: symbol %llu SOF at %llu, late edge %llu, release cycle %llu\n", (unsigned long long)n,
            (unsigned long long)(edge + (uint64_t)late), (unsigned long long)edge,
            (unsigned long long)release_of(0, n));
  }
  send_queued();
  uint64_t stated = edge_first ? y : y + 1;
  cmd_expect_symbol(code_of(0), air_of(stated), beam_of(0, first), 0);
  finish_reads(release_of(0, last + 2));
}

/* TEST LIST */
static const test_case_t port_tests[] = {
    {"port_seal_busy", test_port_seal_busy},
    {"port_tproc_edge", test_port_tproc_edge},
};

int run_scenario_port(const char *name) {
  return run_named(port_tests, sizeof(port_tests) / sizeof(port_tests[0]), name);
}
