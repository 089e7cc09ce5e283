#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIRST_FRAME 1000ull
#define EAXC_BASE 0x0700
#define MAX_STREAMS 4
#define MAX_QUEUED 256
#define PRBS 12
#define SECTION 4
#define COMP 0x91
#define LATENCY_STEP 100 /* between the streams, so that releases of one air time do not overlap */
#define PULSE_CLEAR 1500 /* no release this close to a pulse or to the local time it lands on */
#define EDGE_CLEAR 400   /* nor this close to the middle of the first-release edge after it */
#define QUIET 1300       /* from a frame's end to a read that sees its blocks */
#define MESSAGE_MARGIN 1024
#define SEAL_TIME 12288u /* seals a step passes over are taken this long after the timeline is valid again */
#define FAR_BACK (1ull << 29)

enum { W_MIN_UP, W_MAX_UP, W_TCP_ADV };

static struct {
  uint64_t t0, epoch, boundary, pps_cycle;
  int mu, count;
  int entry[MAX_STREAMS];
  uint32_t latency[MAX_STREAMS];
  uint32_t window_ns[3];
  uint64_t window[3];
  uint32_t control[MAX_STREAMS], data[MAX_STREAMS]; /* messages queued that must be on time */
  uint64_t quiet_from, quiet_until;                 /* downlink messages keep out of this time */
} ep;

/* SYMBOLS */
/* Symbols are numbered from frame 0 of the epoch in use, at the one numerology of the test's streams */
static uint64_t per_subframe(void) { return 14u << ep.mu; }

static uint64_t air_of(uint64_t n) {
  return ep.epoch + n / per_subframe() * CQM_CYCLES_PER_SUBFRAME + symbol_offset(ep.mu, (int)(n % per_subframe()));
}

static uint64_t release_of(int k, uint64_t n) { return air_of(n) - ep.latency[k]; }

static uint64_t symbol_at(uint64_t t) {
  uint64_t n = (t - ep.epoch) / CQM_CYCLES_PER_SUBFRAME * per_subframe();
  while (air_of(n) < t) n++;
  return n;
}

/* The first symbol of stream k whose release cycle is not before t */
static uint64_t released_from(int k, uint64_t t) { return symbol_at(t + ep.latency[k]); }

static uint64_t slot_start(uint64_t n) { return (n + 13) / 14 * 14; }
static int row_of(uint64_t n) { return (int)(n / 14 & 3); }
static int stream_of(int k) { return ep.entry[k] << 2 | ep.mu; }
static uint16_t eaxc_of(int k) { return (uint16_t)(EAXC_BASE + 0x11 * ep.entry[k]); }

/* Some stream releases a symbol within margin of t */
static int release_near(uint64_t t, uint64_t margin) {
  for (int k = 0; k < ep.count; k++)
    if (release_of(k, released_from(k, t - margin)) <= t + margin) return 1;
  return 0;
}

/* A local time to step to, moved on until no release falls near it or near the restart edge after it */
static uint64_t clear_landing(uint64_t local) {
  for (int tries = 0; tries < 400; tries++, local += 97) {
    uint64_t edge = local + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP;
    if (!release_near(local, PULSE_CLEAR) && !release_near(edge, EDGE_CLEAR)) return local;
  }
  dpi_error("scenario: no landing clear of the releases");
  return local;
}

/* PLAN */
static void plan(int mu, const int *entries, int count, uint32_t latency, const uint32_t *ns) {
  memset(&ep, 0, sizeof(ep));
  fixed_timeline(FIRST_FRAME, &ep.t0, &ep.boundary, &ep.epoch);
  ep.mu = mu;
  ep.count = count;
  for (int k = 0; k < count; k++) {
    ep.entry[k] = entries[k];
    ep.latency[k] = latency + LATENCY_STEP * (uint32_t)k;
  }
  for (int i = 0; i < 3; i++) ep.window_ns[i] = ns[i];
}

/* The latencies move up until the first release after the first 1PPS is clear of its edge, and T2a_min_up
   is then raised to the floor of the largest if it is below it */
static void clear_first_release(void) {
  int tries = 0;
  while (release_near(ep.t0 + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) {
    if (++tries == 40) dpi_error("scenario: no latency clear of the first release");
    for (int k = 0; k < ep.count; k++) ep.latency[k] += 37;
  }
  while (cqm_ns_to_cycles(ep.window_ns[W_MIN_UP]) < ep.latency[ep.count - 1] + CQM_T_PROC) ep.window_ns[W_MIN_UP]++;
  for (int i = 0; i < 3; i++) ep.window[i] = cqm_ns_to_cycles(ep.window_ns[i]);
}

/* Registers with every stream enabled, the first 1PPS and the window set, which takes effect at the
   boundary */
static void start(void) {
  static const uint32_t others[4] = {NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  uint64_t c = 10, first = c;
  clear_first_release();
  use_timeline(ep.t0, uncompressed_prefs);
  c = write_addresses(c, 0);
  for (int k = 0; k < ep.count; k++) {
    cmd_write(c++, CQM_REG_EAXC_DL + 4 * (uint32_t)ep.entry[k],
              eaxc_of(k) | 1u << 16 | 1u << (17 + ep.mu) | (uint32_t)ep.mu << 20 | 1u << 22);
    cmd_write(c++, CQM_REG_LATENCY_DL + 4 * (uint32_t)stream_of(k), ep.latency[k]);
    cmd_apb(c++, CQM_REG_STREAM_DL + 4 * (uint32_t)stream_of(k), 1, PRBS | 1u << 31, 0xF, APB_TAKEN);
  }
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)ep.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(ep.epoch >> 32));
  ep.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = ep.pps_cycle;
  cmd_pps(ep.pps_cycle, TOD_SECONDS, 0);

  c = ep.pps_cycle + 400;
  for (int i = 0; i < 7; i++)
    cmd_write(c + (uint64_t)i, CQM_REG_T2A_MIN_UP + 4 * (uint32_t)i, i < 3 ? ep.window_ns[i] : others[i - 3]);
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
static uint8_t next_sequence[MAX_STREAMS][2];
static uint64_t last_end;

static void queue_frame(int k, uint64_t arrival, const odu_frame_t *frame) {
  queued_t *q = &queued[queued_count];
  if (arrival + 200 > ep.quiet_from && arrival < ep.quiet_until)
    dpi_error("scenario: a message at %llu, inside %llu to %llu", (unsigned long long)arrival,
              (unsigned long long)ep.quiet_from, (unsigned long long)ep.quiet_until);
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

/* The scenario's own check that a message it counts as on time is inside its window */
static void check_window(uint64_t n, uint64_t arrival, uint64_t late, const char *plane) {
  uint64_t early = late == ep.window[W_MIN_UP] ? ep.window[W_MAX_UP] : ep.window[W_MAX_UP] + ep.window[W_TCP_ADV];
  if (arrival + early < air_of(n) || arrival + late > air_of(n))
    dpi_error("scenario: %s for symbol %llu at %llu is not on time", plane, (unsigned long long)n,
              (unsigned long long)arrival);
}

/* Type 1 C-plane of one section over the carrier of stream k, from symbol n over count symbols */
static void queue_control(int k, uint64_t n, int count, int beam, uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, eaxc_of(k));
  uint64_t per_frame = 10 * per_subframe();
  check_window(n, arrival, ep.window[W_MIN_UP] + ep.window[W_TCP_ADV], "C-plane");
  cplane_begin(&c, 1, n / per_frame, (int)(n / per_subframe() % 10), (int)(n % per_subframe() / 14), (int)(n % 14),
               1);
  c.comp_hdr = COMP;
  cplane_add(&c, SECTION, 0, PRBS, count, beam);
  cplane_message(&frame, &h, &c);
  queue_frame(k, arrival, &frame);
  ep.control[k]++;
}

/* U-plane for the whole carrier of symbol n at 9-bit BFP */
static void queue_data(int k, uint64_t n, uint64_t arrival) {
  static uint8_t payload[PRBS * 28];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, eaxc_of(k));
  uint64_t per_frame = 10 * per_subframe();
  check_window(n, arrival, ep.window[W_MIN_UP], "U-plane");
  uplane_begin(&u, 1, n / per_frame, (int)(n / per_subframe() % 10), (int)(n % per_subframe() / 14), (int)(n % 14));
  uplane_add(&u, SECTION, 0, PRBS, 1, COMP, payload);
  odu_fill_prbs(payload, PRBS, COMP, &sc.random);
  uplane_message(&frame, &h, &u);
  queue_frame(k, arrival, &frame);
  ep.data[k]++;
}

static int by_arrival(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->arrival != b->arrival) return a->arrival < b->arrival ? -1 : 1;
  return a->order - b->order;
}

/* Sends in arrival order on the timeline in force, numbering SEQ_ID per entry and plane in that order. A frame
   the MAC cannot start at its arrival is an error, because the scenarios place arrivals to the cycle. */
static void send_queued(void) {
  qsort(queued, (size_t)queued_count, sizeof(queued_t), by_arrival);
  for (int i = 0; i < queued_count; i++) {
    const uint8_t *e = queued[i].frame->bytes + queued[i].frame->ecpri_offset;
    frame_set_sequence(queued[i].frame, next_sequence[queued[i].k][e[1] == 0]++);
    uint64_t sent = cmd_frame(queued[i].arrival, queued[i].frame, 0, 0);
    if (sent != queued[i].arrival)
      dpi_error("scenario: frame for %llu sent at %llu", (unsigned long long)queued[i].arrival,
                (unsigned long long)sent);
    uint64_t end = sent + mac_duration(queued[i].frame->length);
    if (end > last_end) last_end = end;
    if (end > last_arrival) last_arrival = end;
    free(queued[i].frame);
  }
  queued_count = 0;
}

static void read_blocks(uint64_t local) {
  if (local < last_end + QUIET) dpi_error("scenario: BUF_STATUS read before the blocks show");
  cmd_read(tb_cycle_of(local), CQM_REG_BUF_STATUS);
}

/* A step at the pulse to the given local time, planned on from then on. No downlink message comes until the
   seals the step takes are done. */
static uint64_t step_to(uint64_t pulse_local, uint64_t local) {
  uint64_t pulse = tb_cycle_of(pulse_local);
  if (release_near(pulse_local, PULSE_CLEAR)) dpi_error("scenario: a release near the pulse");
  if (last_end + MESSAGE_MARGIN > pulse_local) dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  step_local_time(pulse, (int64_t)(local - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  last_end = local;
  ep.quiet_from = local;
  ep.quiet_until = local + CQM_DERIVE_CYCLES + SEAL_TIME + MESSAGE_MARGIN;
  return local;
}

/* EPOCH_LO, then EPOCH_HI with its access phase at local time w */
static void write_epoch_at(uint64_t w, uint64_t value) {
  cmd_write(tb_cycle_of(w) - 21, CQM_REG_EPOCH_LO, (uint32_t)value);
  cmd_write(tb_cycle_of(w) - 1, CQM_REG_EPOCH_HI, (uint32_t)(value >> 32));
}

/* Every message on time, none of the counts a held context or row would leave, and the counters and
   BUF_STATUS read once the credit of the last symbol released is past its timeout */
static void finish_reads(uint64_t last_release) {
  for (int k = 0; k < ep.count; k++) {
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, stream_of(k), CQM_ONTIME), ep.control[k], ep.control[k]);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, stream_of(k), CQM_ONTIME), ep.data[k], ep.data[k]);
  }
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_DUP_PRB), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_CTX_SEALED), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < last_end + QUIET) t = last_end + QUIET;
  cmd_read_counters(tb_cycle_of(t));
}

/* TEST: AN EPOCH WRITE WITH DATA HELD IN FOUR EAXC ENTRIES */
/* Entries 0, 5, 10 and 15 each have one 30 kHz stream, with latencies 100 cycles apart, and hold data for two
   or three symbols of the previous grid at the write W. Entry e is flushed as by a disabling write at W + 3e,
   so its own credit is due at W + 3e + 16,384, and the first cycle the streams are enabled again is
   W + 12,336. Seed 1 places the first symbol of stream 0 on the new grid at exactly W + 12,336 + 4,096, so it
   must be released, and judges one fragment at W + 16,386, after the credit of entry 0 is due and before
   that of entry 5. Seed 2 writes EPOCH_HI again 5,000 cycles after W, which moves the end of the hold to
   12,336 cycles after that write, and places stream 0's symbol one cycle before the new edge, so it must not
   be released. It also clears
   the enable of entry 15's stream after DL_FLUSH.BUSY has fallen, which starts no flush, sets no BUSY and
   raises no IRQ_FLUSH_DONE, and the stream stays disabled after the hold. */
static void test_drop_epoch_entries(void) {
  static const int entries[MAX_STREAMS] = {0, 5, 10, 15};
  static const uint32_t windows[3] = {4000, 100000, 1000};
  const int again = sc.seed % 2 == 0, last_entry = 15;
  plan(1, entries, MAX_STREAMS, 1000, windows);
  start();
  const uint64_t length = cqm_symbol_length(ep.mu), old_epoch = ep.epoch;
  int64_t shift = again ? -(int64_t)(9 * length + 1234) : (int64_t)(5 * length + 2345);
  const int64_t second_shift = (int64_t)(length + 777);
  const uint64_t second_gap = 5000;

  /* The last write Wl places stream 0's symbol n at Wl + 16,432 (seed 1) or Wl + 16,431 (seed 2). The shift
     moves on until no release of the previous grid falls near the first write W. */
  uint64_t w = 0, wl = 0, new_epoch = 0, final_epoch = 0, n = 0;
  for (int tries = 0;; tries++, shift += 97) {
    if (tries == 200) {
      dpi_error("scenario: no epoch write clear of the releases");
      break;
    }
    new_epoch = old_epoch + (uint64_t)shift;
    final_epoch = again ? new_epoch + (uint64_t)second_shift : new_epoch;
    ep.epoch = final_epoch;
    n = symbol_at(ep.boundary + 500000);
    wl = release_of(0, n) - CQM_EPOCH_HOLD - CQM_FIRST_RELEASE_GAP + (uint64_t)again;
    w = again ? wl - second_gap : wl;
    ep.epoch = old_epoch;
    if (!release_near(w + 500, 800)) break;
  }
  uint64_t resume = wl + CQM_EPOCH_HOLD;

  /* Previous grid: every symbol from W + 1,300 whose messages end 1,024 cycles and more before W, each with
     its own C-plane */
  uint64_t held_blocks_symbols = 0;
  for (int k = 0; k < ep.count; k++) {
    int held = 0;
    for (uint64_t m = released_from(k, w + 1300); air_of(m) + 1700 + 200 * (uint64_t)k < w + 48000; m++, held++) {
      queue_control(k, m, 1, 20 + k, air_of(m) - 49000 + 200 * (uint64_t)k);
      queue_data(k, m, air_of(m) - 48000 + 200 * (uint64_t)k);
    }
    if (held < 2) dpi_error("scenario: stream %d holds %d symbols at the write", stream_of(k), held);
    held_blocks_symbols += (uint64_t)held;
  }
  send_queued();
  read_blocks(w - 150);
  ep.quiet_from = w - 1700;
  ep.quiet_until = resume + 100;

  /* The write, DL_FLUSH.BUSY until the bound after entry 15's flush, and IRQ_FLUSH_DONE */
  const uint64_t last_bound = w + CQM_EPOCH_ENTRY_GAP * (uint64_t)last_entry + CQM_FLUSH_DONE_BOUND;
  write_epoch_at(w, new_epoch);
  cmd_read(tb_cycle_of(w) + 10, CQM_REG_DL_FLUSH);
  cmd_read(tb_cycle_of(last_bound) + 3, CQM_REG_DL_FLUSH);
  cmd_read(tb_cycle_of(last_bound) + 10, CQM_REG_IRQ_STATUS);
  if (again) {
    write_epoch_at(wl, final_epoch);
    cmd_write(tb_cycle_of(last_bound) + 20, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_FLUSH_DONE);
    cmd_apb(tb_cycle_of(last_bound + 100) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)stream_of(3), 1, PRBS, 0xF,
            APB_TAKEN);
    cmd_read(tb_cycle_of(last_bound + 110), CQM_REG_DL_FLUSH);
    cmd_read(tb_cycle_of(w + 16000), CQM_REG_IRQ_STATUS);
  }
  read_blocks(w + 16300);

  /* New grid: C-plane and data for the first two symbols of each running stream by the start rule, every
     frame ending 1,300 cycles before W + 16,300. Seed 1 judges the data of stream 1's second symbol at
     W + 16,386 and that of stream 2's at W + 18,386, and reads BUF_STATUS after each. */
  ep.epoch = final_epoch;
  int running = again ? 3 : 4;
  uint64_t first[MAX_STREAMS], last_release = 0;
  uint64_t judged[2] = {w + CQM_FLUSH_CREDIT_DELAY + 2, w + CQM_FLUSH_CREDIT_DELAY + 2002};
  for (int k = 0; k < running; k++) {
    first[k] = released_from(k, resume + CQM_FIRST_RELEASE_GAP);
    if (k == 0 && first[k] != n + (uint64_t)again) dpi_error("scenario: stream 0 does not start at symbol n");
    for (uint64_t i = 0; i < 2; i++) {
      uint64_t m = first[k] + i, control = resume + 120 + 400 * (uint64_t)k + 200 * i, data = control + 100;
      if (!again && i == 1 && (k == 1 || k == 2)) data = judged[k - 1];
      queue_control(k, m, 1, 40 + 4 * k + (int)i, control);
      queue_data(k, m, data);
      if (release_of(k, m) > last_release) last_release = release_of(k, m);
    }
  }
  send_queued();
  if (!again) {
    if (resume + 120 + 400 * 3 + 200 + 100 + 200 + QUIET > w + 16300) dpi_error("scenario: frames too late for the read");
    for (int i = 0; i < 2; i++) cmd_read(tb_cycle_of(judged[i] + QUIET + 100), CQM_REG_BUF_STATUS);
  } else {
    read_blocks(last_end + QUIET + 100);
  }
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  finish_reads(last_release);
  fprintf(stdout,
          "scenario: epoch write at local %llu%s, %llu symbols held over %d streams, enabled again at %llu, "
          "stream 0 from symbol %llu released at %llu, stream %d disabled in the hold: %s\n",
          (unsigned long long)w, again ? " and again 5,000 cycles later" : "",
          (unsigned long long)held_blocks_symbols, ep.count, (unsigned long long)resume,
          (unsigned long long)first[0], (unsigned long long)release_of(0, first[0]), stream_of(3),
          again ? "yes" : "no");
}

/* TEST: ROWS LIVE FOR FOUR SLOTS, THEN A STEP BACK OF JUST OVER 2^29 CYCLES */
/* One 60 kHz stream. T2a_max_up + Tcp_adv_dl is close to its limit of 42 symbols, so C-plane for slot S + 3
   comes while slot S is released, and the first unreleased symbol at the step is in slot S. The step drops
   the data held and ends the rows of S to S + 3. Slots T to T + 3 of the walk after it, one of each row
   index, take C-plane and data, which must be stored and matched, and are not released. Seed 1 steps back
   2^29 cycles and 12,345 more, seed 2 2^29 cycles and 3,000,017 more. */
static void test_drop_far_rows(void) {
  static const int entries[1] = {0};
  static const uint32_t windows[3] = {8000, 100000, 640000};
  uint64_t back = FAR_BACK + (sc.seed % 2 ? 12345 : 3000017);
  plan(2, entries, 1, 1000, windows);
  start();
  uint64_t early = ep.window[W_MAX_UP] + ep.window[W_TCP_ADV];

  /* A step of 2.5 s first, because a message stamped before the window set took effect is judged by the set
     before it */
  uint64_t early_pulse = ep.boundary + 60000;
  while (release_near(early_pulse, PULSE_CLEAR)) early_pulse += 300;
  uint64_t local = step_to(early_pulse, clear_landing(early_pulse + 1 + 5 * CQM_CYCLES_PER_SECOND / 2));

  /* C-plane for slots S to S + 3 at their early edges */
  uint64_t s = slot_start(symbol_at(ep.quiet_until + early + 40000));
  for (uint64_t k = 0; k < 4; k++) queue_control(0, s + 14 * k, 14, 90 + (int)k, air_of(s + 14 * k) - early + 100 + k);
  uint64_t pulse = air_of(s + 42) - early + 1700;
  while (release_near(pulse, PULSE_CLEAR)) pulse += 300;

  /* Data for the symbols held at the step */
  uint64_t floor = released_from(0, pulse + 1), held = 0;
  for (uint64_t m = floor; air_of(m) - 40000 + MESSAGE_MARGIN + 200 < pulse; m++, held++)
    queue_data(0, m, air_of(m) - 40000);
  send_queued();
  read_blocks(last_end + QUIET);
  if (floor / 14 != s / 14 || held == 0) dpi_error("scenario: the floor is not in slot S or holds no data");

  /* The step, then no message until its seals are taken */
  local = step_to(pulse, clear_landing(pulse + 1 - back));
  read_blocks(local + CQM_FLUSH_CREDIT_DELAY - 400);

  /* Slots T to T + 3 of the walk, with C-plane and every symbol's data */
  uint64_t t = slot_start(symbol_at(ep.quiet_until + early));
  for (uint64_t m = t; m < t + 4 * 14; m++) {
    if (m % 14 == 0) queue_control(0, m, 14, 94 + row_of(m), air_of(m) - early + 2000);
    queue_data(0, m, air_of(m) - 20000);
  }
  send_queued();
  read_blocks(last_end + QUIET);
  finish_reads(release_of(0, t + 4 * 14 - 1));
  fprintf(stdout,
          "scenario: rows of slots %llu to %llu live, floor symbol %llu with %llu held, step back of %llu cycles "
          "at %llu to %llu, walk slots from %llu\n",
          (unsigned long long)(s / 14), (unsigned long long)(s / 14 + 3), (unsigned long long)floor,
          (unsigned long long)held, (unsigned long long)(pulse + 1 - local), (unsigned long long)pulse,
          (unsigned long long)local, (unsigned long long)(t / 14));
}

/* UPLINK */
#define UL_DA 0x02DDEEFF0044ull
#define UL_EAXC 0x0500
#define UL_MU 1
#define UL_PRBS 48
#define CAPTURE_DELAY 1000
#define CPLANE_LEAD 430000 /* inside the 900 us UL C-plane window */

typedef struct {
  uint64_t frame_count;
  int subframe, slot;
  uint64_t air;
} ul_slot_t;

static uint32_t capture_state;

static uint16_t ul_eaxc(int entry) { return (uint16_t)(UL_EAXC + entry); }

/* Slot n counted from frame 0 of the epoch in use */
static ul_slot_t ul_slot(uint64_t n) {
  ul_slot_t s;
  uint64_t per_frame = 10u << UL_MU;
  s.frame_count = n / per_frame;
  s.subframe = (int)(n % per_frame >> UL_MU);
  s.slot = (int)(n & ((1u << UL_MU) - 1));
  s.air = epoch + s.frame_count * CQM_CYCLES_PER_FRAME + (uint64_t)s.subframe * CQM_CYCLES_PER_SUBFRAME +
          symbol_offset(UL_MU, s.slot * 14);
  return s;
}

static uint64_t ul_slot_at(uint64_t t) {
  uint64_t n = (t - epoch) / CQM_CYCLES_PER_SUBFRAME << UL_MU;
  while (ul_slot(n).air < t) n++;
  return n;
}

static uint64_t ul_symbol_air(ul_slot_t s, int symbol) {
  return s.air - symbol_offset(UL_MU, s.slot * 14) + symbol_offset(UL_MU, s.slot * 14 + symbol);
}

/* One type 1 section over all 14 symbols of the slot */
static void ul_cplane(ul_slot_t s, int id, int start_prb, int num_prb, uint64_t arrival) {
  odu_header_t h = header_for(2, 2, 0, ul_eaxc(0));
  odu_cplane_t c;
  odu_frame_t frame;
  cplane_begin(&c, 0, s.frame_count, s.subframe, s.slot, 0, 1);
  c.comp_hdr = 0x91;
  cplane_add(&c, id, start_prb, num_prb, 14, 200 + id);
  cplane_message(&frame, &h, &c);
  send_frame(arrival, &frame, 0, 0);
}

static void ul_capture(ul_slot_t s, int symbol) {
  static cqm_capture_t capture;
  cqm_capture_t run;
  memset(&capture, 0, sizeof(capture));
  capture.port = 0;
  capture.stream = UL_MU;
  capture.frame = (int)(s.frame_count & 0xFF);
  capture.subframe = s.subframe;
  capture.slot = s.slot;
  capture.symbol = symbol;
  capture_fill(&run, 0, UL_PRBS, &capture_state);
  capture.prbs = UL_PRBS;
  memcpy(capture.prb, run.prb, sizeof(run.prb[0]) * UL_PRBS);
  memcpy(capture.iq, run.iq, sizeof(run.iq[0]) * UL_PRBS);
  cmd_capture(ul_symbol_air(s, symbol) + CAPTURE_DELAY, &capture, 0);
}

/* TEST: UPLINK ROWS LIVE FOR FOUR SLOTS AT AN EPOCH WRITE */
/* One 30 kHz uplink stream with a UL C-plane window of 900 us, so that slots S to S + 3 have live rows at the
   write W, each with section 1 over PRBs 0 to 23. Seed 1 moves the grid one frame later, so the new grid's
   slots fall where the previous grid's did with slot numbers 20 lower, and seed 2 100,000 cycles later, so
   that the first new-grid slot has the number of a live row. Slots T to T + 3 of the new grid, one of each
   row index, take section 2 over PRBs 12 to 47, which must be stored as new rows, and their captures must
   carry only section 2. */
static void test_ul_epoch_rows(void) {
  const ul_stream_t streams[1] = {{0, UL_MU, UL_PRBS}};
  const uint32_t windows[7] = {NS_T2A_MIN_UP, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL,
                               900000,        NS_TA3_MIN,    NS_TA3_MAX};
  uint64_t shift = sc.seed % 2 ? CQM_CYCLES_PER_FRAME : 100000;
  capture_state = 0x5EED0000u + (uint32_t)sc.seed;
  start_time(write_ul_streams(begin_setup(SETUP_CYCLE, UL_DA), streams, 1, ul_eaxc, 1));
  write_window_set(sc.pps_cycle + 400, windows);
  ul_sc.inside_ta3 = 1;

  /* Slots S to S + 3 of the previous grid, and captures of the first two symbols of S and S + 1 */
  uint64_t s = ul_slot_at(boundary + CPLANE_LEAD + 50000);
  for (uint64_t i = 0; i < 4; i++) ul_cplane(ul_slot(s + i), 1, 0, 24, ul_slot(s + i).air - CPLANE_LEAD + 300 * i);
  for (uint64_t i = 0; i < 2; i++)
    for (int symbol = 0; symbol < 2; symbol++) ul_capture(ul_slot(s + i), symbol);
  flush(1);
  uint64_t w = ul_slot(s + 3).air - CPLANE_LEAD + 900 + MESSAGE_MARGIN + 1500;
  if (w >= ul_slot(s + 2).air) dpi_error("scenario: row S has ended at the write");

  /* The write, then slots T to T + 3 of the new grid */
  epoch += shift;
  write_epoch_at(w, epoch);
  uint64_t t = ul_slot_at(w + 2000 + 15000);
  for (uint64_t i = 0; i < 4; i++) {
    uint64_t arrival = ul_slot(t + i).air - CPLANE_LEAD + 300 * i;
    if (arrival < w + 2000 + 300 * i) arrival = w + 2000 + 300 * i;
    ul_cplane(ul_slot(t + i), 2, 12, 36, arrival);
  }
  for (uint64_t i = 0; i < 4; i++)
    for (int symbol = 0; symbol < 2; symbol++) ul_capture(ul_slot(t + i), symbol);
  flush(1);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), 8, 8);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, UL_MU, CQM_UL_SENT), 12, 12);
  finish(ul_symbol_air(ul_slot(t + 3), 2) + 60000);
  fprintf(stdout,
          "scenario: rows of slots %llu to %llu live at the epoch write at local %llu, grid moved %llu cycles "
          "later, new-grid slots %llu to %llu (rows %d to %d)\n",
          (unsigned long long)s, (unsigned long long)(s + 3), (unsigned long long)w, (unsigned long long)shift,
          (unsigned long long)t, (unsigned long long)(t + 3), (int)(t & 3), (int)((t + 3) & 3));
}

/* TEST LIST */
static const test_case_t epoch_tests[] = {
    {"drop_epoch_entries", test_drop_epoch_entries},
    {"drop_far_rows", test_drop_far_rows},
    {"ul_epoch_rows", test_ul_epoch_rows},
};

int run_scenario_epoch(const char *name) {
  memset(next_sequence, 0, sizeof(next_sequence));
  queued_count = 0;
  last_end = 0;
  return run_named(epoch_tests, sizeof(epoch_tests) / sizeof(epoch_tests[0]), name);
}
