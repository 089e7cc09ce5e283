#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define FIRST_FRAME 1000ull
#define MAX_QUEUED 256
#define QUIET 1300 /* from a frame's end to a read that sees its blocks */

drop_plan_t dr;

/* SYMBOLS */
/* Symbols of the stream are numbered from frame 0 of the epoch in use, 56 to a subframe */
uint64_t air_of(uint64_t n) {
  return dr.epoch + n / SUBFRAME_SYMBOLS * CQM_CYCLES_PER_SUBFRAME + symbol_offset(MU, (int)(n % SUBFRAME_SYMBOLS));
}

uint64_t release_of(uint64_t n) { return air_of(n) - dr.latency; }

uint64_t symbol_at(uint64_t t) {
  uint64_t n = (t - dr.epoch) / CQM_CYCLES_PER_SUBFRAME * SUBFRAME_SYMBOLS;
  while (air_of(n) < t) n++;
  return n;
}

/* The first symbol whose release cycle is not before t */
uint64_t released_from(uint64_t t) { return symbol_at(t + dr.latency); }

int context_of(uint64_t n) { return (int)(n & 15); }
int row_of(uint64_t n) { return (int)(n / 14 & 3); }

int release_near(uint64_t t, uint64_t margin) { return release_of(released_from(t - margin)) <= t + margin; }

/* A local time to step to, moved on until no release that near() knows falls near it or near the restart edge
   after it */
uint64_t landing_clear_of(uint64_t local, int (*near)(uint64_t t, uint64_t margin)) {
  for (int tries = 0; tries < 400; tries++, local += 97) {
    uint64_t edge = local + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP;
    if (!near(local, PULSE_CLEAR) && !near(edge, EDGE_CLEAR)) return local;
  }
  dpi_error("scenario: no landing clear of the releases");
  return local;
}

uint64_t clear_landing(uint64_t local) { return landing_clear_of(local, release_near); }

/* PLAN */
void plan(uint32_t latency, const uint32_t *ns) {
  memset(&dr, 0, sizeof(dr));
  fixed_timeline(FIRST_FRAME, &dr.t0, &dr.boundary, &dr.epoch);
  dr.latency = latency;
  dr.prbs = PRBS;
  dr.eaxc = EAXC;
  for (int i = 0; i < 3; i++) {
    dr.window_ns[i] = ns[i];
    dr.window[i] = cqm_ns_to_cycles(ns[i]);
  }
}

/* The latency moves up until the first release after the first 1PPS is clear of its edge */
void clear_first_release(void) {
  for (int tries = 0; tries < 40; tries++, dr.latency += 37)
    if (!release_near(dr.t0 + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) return;
  dpi_error("scenario: no latency clear of the first release");
}

void enable_at(uint64_t cycle) {
  cmd_apb(cycle, CQM_REG_STREAM_DL + 4 * STREAM, 1, (uint32_t)dr.prbs | 1u << 31, 0xF, APB_TAKEN);
}

/* Registers, the first 1PPS and the window set, which takes effect at the boundary. The stream is enabled
   here if enabled is set. */
void start(int enabled) {
  static const uint32_t others[4] = {NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  uint64_t c = 10, first = c;
  if (enabled) clear_first_release();
  if (dr.window[W_MIN_UP] < dr.latency + CQM_T_PROC) dpi_error("scenario: T2a_min_up below the latency's floor");
  uint32_t comp = dr.static_comp ? (uint32_t)COMP << 24 : 1u << 22;
  use_timeline(dr.t0, dr.static_comp ? static_bfp_prefs : uncompressed_prefs);
  c = write_addresses(c, 0);
  cmd_write(c++, CQM_REG_EAXC_DL, EAXC | 1u << 16 | 1u << (17 + MU) | MU << 20 | comp);
  cmd_write(c++, CQM_REG_LATENCY_DL + 4 * STREAM, dr.latency);
  if (enabled) enable_at(c++);
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)dr.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(dr.epoch >> 32));
  dr.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = dr.pps_cycle;
  cmd_pps(dr.pps_cycle, TOD_SECONDS, 0);

  c = dr.pps_cycle + 400;
  for (int i = 0; i < 7; i++) cmd_write(c + i, CQM_REG_T2A_MIN_UP + 4 * i, i < 3 ? dr.window_ns[i] : others[i - 3]);
  cmd_write(c + 7, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + 130, CQM_REG_WIN_CTRL);
}

/* FRAMES */
typedef struct {
  uint64_t arrival;
  odu_frame_t *frame;
  int order;
  uint64_t presented; /* testbench cycle of the first beat, 0 for the arrival's */
  int bad;
} queued_t;

static queued_t queued[MAX_QUEUED];
static int queued_count;
static struct {
  uint16_t eaxc;
  uint8_t next[2];
} sequence_of[CQM_ENTRIES];
static int sequence_count;
static uint64_t last_end;

/* SEQ_ID counters of an eAxC, per plane */
static uint8_t *next_sequence(const uint8_t *ecpri) {
  uint16_t eaxc = (uint16_t)(ecpri[4] << 8 | ecpri[5]);
  int i = 0;
  while (i < sequence_count && sequence_of[i].eaxc != eaxc) i++;
  if (i == CQM_ENTRIES) {
    dpi_error("scenario: more than %d eAxC IDs", CQM_ENTRIES);
    exit(1);
  }
  if (i == sequence_count) {
    memset(&sequence_of[i], 0, sizeof(sequence_of[i]));
    sequence_of[i].eaxc = eaxc;
    sequence_count++;
  }
  return sequence_of[i].next;
}

void queue_frame(uint64_t arrival, const odu_frame_t *frame) {
  queued_t *q = &queued[queued_count];
  if (arrival + 200 > dr.quiet_from && arrival < dr.quiet_until)
    dpi_error("scenario: a message at %llu, inside %llu to %llu", (unsigned long long)arrival,
              (unsigned long long)dr.quiet_from, (unsigned long long)dr.quiet_until);
  if (queued_count == MAX_QUEUED) {
    dpi_error("scenario: more than %d frames queued", MAX_QUEUED);
    exit(1);
  }
  q->arrival = arrival;
  q->presented = 0;
  q->bad = 0;
  q->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *q->frame = *frame;
  q->order = queued_count++;
}

/* Type 1 C-plane of one section over the carrier, from symbol n over count symbols */
void queue_control(uint64_t n, int count, int beam, uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, dr.eaxc);
  cplane_begin(&c, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14), 1);
  c.comp_hdr = COMP;
  cplane_add(&c, SECTION, 0, dr.prbs, count, beam);
  cplane_message(&frame, &h, &c);
  queue_frame(arrival, &frame);
  dr.control++;
}

/* U-plane for the whole carrier of symbol n at 9-bit BFP */
void queue_data(uint64_t n, uint64_t arrival) {
  static uint8_t payload[MAX_PRBS * 28];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, dr.eaxc);
  uplane_begin(&u, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14));
  uplane_add(&u, SECTION, 0, dr.prbs, !dr.static_comp, COMP, payload);
  odu_fill_prbs(payload, dr.prbs, COMP, &sc.random);
  uplane_message(&frame, &h, &u);
  queue_frame(arrival, &frame);
  dr.data++;
}

/* One section of num_prb PRBs for symbol n alone */
void queue_control_part(uint64_t n, int id, int start_prb, int num_prb, int beam, uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, dr.eaxc);
  cplane_begin(&c, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14), 1);
  c.comp_hdr = COMP;
  cplane_add(&c, id, start_prb, num_prb, 1, beam);
  cplane_message(&frame, &h, &c);
  queue_frame(arrival, &frame);
  dr.control++;
}

/* U-plane for num_prb PRBs of symbol n from start_prb at 9-bit BFP */
void queue_data_part(uint64_t n, int id, int start_prb, int num_prb, uint64_t arrival) {
  static uint8_t payload[MAX_PRBS * 28];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, dr.eaxc);
  uplane_begin(&u, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14));
  uplane_add(&u, id, start_prb, num_prb, !dr.static_comp, COMP, payload);
  odu_fill_prbs(payload, num_prb, COMP, &sc.random);
  uplane_message(&frame, &h, &u);
  queue_frame(arrival, &frame);
  dr.data++;
}

static int by_arrival(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->arrival != b->arrival) return a->arrival < b->arrival ? -1 : 1;
  return a->order - b->order;
}

void present_last_from(uint64_t cycle) { queued[queued_count - 1].presented = cycle; }

void end_last_bad(void) { queued[queued_count - 1].bad = 1; }

/* Sends in arrival order on the timeline in force, numbering SEQ_ID per eAxC and plane in that order */
void send_queued(void) {
  qsort(queued, (size_t)queued_count, sizeof(queued_t), by_arrival);
  for (int i = 0; i < queued_count; i++) {
    const queued_t *q = &queued[i];
    const uint8_t *e = q->frame->bytes + q->frame->ecpri_offset;
    frame_set_sequence(q->frame, next_sequence(e)[e[1] == 0]++);
    uint64_t sent =
        q->presented ? cmd_frame_from(q->arrival, q->presented, q->frame) : cmd_frame(q->arrival, q->frame, q->bad, 0);
    uint64_t end = sent + mac_duration(q->frame->length);
    if (end > last_end) last_end = end;
    if (end > last_arrival) last_arrival = end;
    free(q->frame);
  }
  queued_count = 0;
}

/* BUF_STATUS once the blocks of the frames sent so far are reserved */
void read_blocks_after_frames(void) { cmd_read(tb_cycle_of(last_end + QUIET), CQM_REG_BUF_STATUS); }

uint64_t frames_end(void) { return last_end; }

/* A step at the pulse to the given local time, planned on from then on */
uint64_t step_to(uint64_t pulse_local, uint64_t local) {
  uint64_t pulse = tb_cycle_of(pulse_local);
  if (release_near(pulse_local, PULSE_CLEAR)) dpi_error("scenario: a release near the pulse");
  if (last_end + MESSAGE_MARGIN > pulse_local && !dr.across_step)
    dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  dr.across_step = 0;
  int64_t size = (int64_t)(local - local_of(pulse + 1));
  step_local_time(pulse, size);
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  last_end = local;

  /* After a forward step, or a step back that drops the held data, a message can meet a symbol passed over
     until its seal is taken. A step is taken to end a walk when it comes while the stream may still be
     walking to the place of a step back, before the release cycle of its first symbol not released at that
     step. The scenarios do not track that cycle, so every step after a step back of more than a subframe,
     with only steps back between, keeps the wider bound. */
  uint64_t seals = dr.walking ? CQM_SEAL_BOUND_WALK : CQM_SEAL_BOUND;
  dr.quiet_from = local;
  dr.quiet_until = local + MESSAGE_MARGIN;
  if (size > 491 || -size >= (int64_t)(1ull << 29)) dr.quiet_until = local + CQM_DERIVE_CYCLES + seals;
  dr.walking = size < -(int64_t)CQM_CYCLES_PER_SUBFRAME || (dr.walking && size < 0);
  return local;
}

/* Every message on time, none of the counts a held context or row would leave, and the counters and
   BUF_STATUS read once the credit of the last symbol released is past its timeout */
void finish_reads(uint64_t last_release) {
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_ONTIME), (uint32_t)dr.control, (uint32_t)dr.control);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, STREAM, CQM_ONTIME), (uint32_t)dr.data, (uint32_t)dr.data);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_DUP_PRB), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_CTX_SEALED), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < last_end + QUIET) t = last_end + QUIET;
  cmd_read_counters(tb_cycle_of(t));
}

/* TEST: DATA HELD BEFORE A STREAM'S FIRST RELEASE, THEN A FORWARD STEP OF A SUBFRAME OR MORE */
/* Seed 1 steps a subframe and 37,000 cycles, seed 2 a second and 123,457 cycles. Symbols j to j + 2 hold data
   when the step comes, and the four slots after the restart reuse their contexts and row. */
static void test_drop_held_forward(void) {
  static const uint32_t windows[3] = {7243, 50863, 611};
  uint64_t step = sc.seed % 2 ? CQM_CYCLES_PER_SUBFRAME + 37000 : CQM_CYCLES_PER_SECOND + 123457;
  plan(1000, windows);
  start(0);

  /* Enable 3,500 cycles before j's release cycle, so j + 1 would be the first released */
  uint64_t j = released_from(dr.boundary + 60000);
  while (j % 14 > 10) j++;
  uint64_t enable = release_of(j) - 3500;
  enable_at(tb_cycle_of(enable) - 1);
  queue_control(j, 3, 70, enable + 20);
  for (int i = 0; i < 3; i++) queue_data(j + (uint64_t)i, enable + 200 + 100 * (uint64_t)i);
  send_queued();
  read_blocks_after_frames();

  /* The step before the first release */
  uint64_t pulse = enable + 1950;
  if (pulse + CQM_LEAD >= release_of(j + 1) || enable + CQM_FIRST_RELEASE_GAP <= pulse)
    dpi_error("scenario: the stream runs before the step");
  uint64_t local = step_to(pulse, clear_landing(pulse + 1 + step));

  /* Four slots from the first after the restart, every symbol with data */
  uint64_t first = released_from(local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + 28000);
  while (first % 14) first++;
  for (uint64_t n = first; n < first + 4 * 14; n++) {
    if (n % 14 == 0) queue_control(n, 14, 80 + row_of(n), air_of(n) - 15000);
    queue_data(n, air_of(n) - 12000);
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  finish_reads(release_of(first + 4 * 14 - 1));
  fprintf(stdout,
          "scenario: enable at local %llu, symbols %llu to %llu held (contexts %d to %d, row %d), step of %lld "
          "cycles at %llu, data from symbol %llu\n",
          (unsigned long long)enable, (unsigned long long)j, (unsigned long long)(j + 2), context_of(j),
          context_of(j + 2), row_of(j), (long long)(local - pulse - 1), (unsigned long long)pulse,
          (unsigned long long)first);
}

/* TEST: ROWS LIVE FOR THE THREE SLOTS AFTER THE FLOOR'S SLOT, THEN A FORWARD STEP OF A SECOND OR MORE */
/* T2a_max_up + Tcp_adv_dl is close to its limit of 42 symbols, so C-plane for slot S + 3 can come while slot
   S is released. Seed 1 steps a second and 54,321 cycles, seed 2 two seconds and 76,543. */
static void test_drop_rows_forward(void) {
  static const uint32_t windows[3] = {8000, 100000, 640000};
  uint64_t step = sc.seed % 2 ? CQM_CYCLES_PER_SECOND + 54321 : 2 * CQM_CYCLES_PER_SECOND + 76543;
  plan(1000, windows);
  start(1);
  uint64_t early = dr.window[W_MAX_UP] + dr.window[W_TCP_ADV];

  /* C-plane for slots S to S + 3 at their early edges */
  uint64_t s = symbol_at(dr.boundary + early + 40000);
  while (s % 14) s++;
  for (uint64_t k = 0; k < 4; k++) queue_control(s + 14 * k, 14, 90 + (int)k, air_of(s + 14 * k) - early + 100 + k);
  uint64_t pulse = air_of(s + 42) - early + 1700;
  while (release_near(pulse, PULSE_CLEAR)) pulse += 300;

  /* Data for the symbols held at the step */
  uint64_t floor = released_from(pulse + 1), held = 0;
  for (uint64_t n = floor; air_of(n) - 40000 + MESSAGE_MARGIN + 200 < pulse; n++, held++)
    queue_data(n, air_of(n) - 40000);
  send_queued();
  read_blocks_after_frames();
  if (floor / 14 != s / 14 || held == 0) dpi_error("scenario: the floor is not in slot S or holds no data");

  uint64_t local = step_to(pulse, clear_landing(pulse + 1 + step));

  /* Slots T to T + 3, one of each row index, with C-plane and every symbol's data */
  uint64_t t = symbol_at(dr.quiet_until + early);
  while (t % 14) t++;
  for (uint64_t n = t; n < t + 4 * 14; n++) {
    if (n % 14 == 0) queue_control(n, 14, 94 + row_of(n), air_of(n) - early + 2000);
    queue_data(n, air_of(n) - 20000);
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  finish_reads(release_of(t + 4 * 14 - 1));
  fprintf(stdout,
          "scenario: rows of slots %llu to %llu live, floor symbol %llu with %llu held, step of %lld cycles at "
          "%llu, slots from %llu after it\n",
          (unsigned long long)(s / 14), (unsigned long long)(s / 14 + 3), (unsigned long long)floor,
          (unsigned long long)held, (long long)(local - pulse - 1), (unsigned long long)pulse,
          (unsigned long long)(t / 14));
}

/* TEST: ROWS AND CONTEXTS HELD AT AN EPOCH WRITE, THEN TRAFFIC ON THE NEW GRID */
/* Seed 1 moves the grid 3 symbols and 3,000 cycles later, seed 2 17 symbols and 4,321 cycles earlier. The write
   flushes the stream, whose first enabled cycle after it is 12,336 cycles later. */
static void test_drop_epoch(void) {
  static const uint32_t windows[3] = {8000, 100000, 640000};
  const uint64_t length = cqm_symbol_length(MU);
  int64_t shift = sc.seed % 2 ? (int64_t)(3 * length + 3000) : -(int64_t)(17 * length + 4321);
  plan(1000, windows);
  start(1);
  uint64_t early = dr.window[W_MAX_UP] + dr.window[W_TCP_ADV];
  uint64_t old_epoch = dr.epoch, new_epoch = old_epoch + (uint64_t)shift;

  /* The write 3,000 cycles after slot S + 3's C-plane window opens, with no release of either grid near it
     and none of the new grid near its first-release edge after the enable */
  uint64_t s = symbol_at(dr.boundary + early + 40000), write, resume;
  while (s % 14) s++;
  for (write = air_of(s + 42) - early + 3000;; write += 97) {
    resume = write + CQM_EPOCH_HOLD;
    dr.epoch = new_epoch;
    int clear = !release_near(write, PULSE_CLEAR) && !release_near(resume + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR);
    dr.epoch = old_epoch;
    if (clear && !release_near(write, PULSE_CLEAR)) break;
  }

  /* Rows of slots S to S + 3, and data up to 1,024 cycles before the write */
  for (uint64_t k = 0; k < 4; k++) queue_control(s + 14 * k, 14, 100 + (int)k, air_of(s + 14 * k) - early + 100 + k);
  uint64_t held = 0;
  for (uint64_t n = s; air_of(n) - 45000 + MESSAGE_MARGIN + 600 < write; n++) {
    queue_data(n, air_of(n) - 45000);
    held += release_of(n) > write;
  }
  send_queued();
  cmd_read(tb_cycle_of(write) - 250, CQM_REG_BUF_STATUS);
  if (held < 3) dpi_error("scenario: %llu symbols held at the write", (unsigned long long)held);

  cmd_write(tb_cycle_of(write) - 21, CQM_REG_EPOCH_LO, (uint32_t)new_epoch);
  cmd_write(tb_cycle_of(write) - 1, CQM_REG_EPOCH_HI, (uint32_t)(new_epoch >> 32));
  cmd_read(tb_cycle_of(write) + 2, CQM_REG_DL_FLUSH);
  dr.epoch = new_epoch;
  dr.quiet_from = resume - CQM_FIRST_RELEASE_GAP;
  dr.quiet_until = resume;

  /* C-plane on time while the stream is held disabled counts CORRUPT */
  uint64_t late = dr.window[W_MIN_UP] + dr.window[W_TCP_ADV];
  uint64_t disabled = symbol_at(write + 4000 + late);
  queue_control(disabled, 14 - (int)(disabled % 14), 99, write + 2000);
  dr.control--;
  if (air_of(disabled) - early > write + 2000) dpi_error("scenario: C-plane while disabled is early");

  /* Four slots of the new grid once the stream is enabled again */
  uint64_t t = symbol_at(resume + 500 + early);
  while (t % 14) t++;
  for (uint64_t n = t; n < t + 4 * 14; n++) {
    if (n % 14 == 0) queue_control(n, 14, 104 + row_of(n), air_of(n) - early + 2000);
    queue_data(n, air_of(n) - 20000);
  }
  send_queued();
  cmd_read(tb_cycle_of(resume) + 100, CQM_REG_IRQ_STATUS);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_CORRUPT), 1, 1);
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  finish_reads(release_of(t + 4 * 14 - 1));
  fprintf(stdout,
          "scenario: epoch moved by %lld cycles at local %llu, rows of slots %llu to %llu and %llu symbols held, "
          "enabled again at %llu, new-grid slots from %llu\n",
          (long long)shift, (unsigned long long)write, (unsigned long long)(s / 14), (unsigned long long)(s / 14 + 3),
          (unsigned long long)held, (unsigned long long)resume, (unsigned long long)(t / 14));
}

/* TEST: A SECOND STEP DURING THE REPLAY WALK OF A BACKWARD STEP */
/* P and P + 1 hold data at a step back. Seed 1 steps back 65,536 symbols and a few more, so that symbol A, with
   the same 16-bit number as P, is reached before the second step, and seed 2 steps back two seconds. Both are
   steps of 2^29 cycles or more, which drop the data of P and P + 1. Seed 3 steps back half a second, and P and
   P + 1 keep their data. Symbols x to x + 3 of the walk hold data when a forward step lands eight symbols
   before P. */
static void test_drop_walk_step(void) {
  static const uint32_t windows[3] = {8000, 100000, 611};
  plan(1000, windows);
  start(1);

  /* A step of 2.5 s first, because a message stamped before the window set took effect is judged by the
     set before it */
  uint64_t early_pulse = dr.boundary + 60000;
  while (release_near(early_pulse, PULSE_CLEAR)) early_pulse += 300;
  uint64_t local = step_to(early_pulse, clear_landing(early_pulse + 1 + 5 * CQM_CYCLES_PER_SECOND / 2));

  /* P and P + 1, symbols 4 and 5 of their slot, with C-plane for these two alone because the rows of a step
     back that drops the data may or may not stay live */
  int variant = (sc.seed - 1) % 3;
  uint64_t p = released_from(local + 200000);
  while (p % 14 != 4) p++;
  uint64_t pulse = release_of(p) - 5000;
  queue_control(p, 2, 120, air_of(p) - 40000);
  queue_data(p, air_of(p) - 30000);
  queue_data(p + 1, air_of(p + 1) - 30000);
  send_queued();
  read_blocks_after_frames();

  /* Back past A = P - 65,536, two seconds or half a second */
  uint64_t a = p - 65536;
  local = clear_landing(variant == 0   ? release_of(a) - 33000
                        : variant == 1 ? pulse + 1 - 2 * CQM_CYCLES_PER_SECOND
                                       : pulse + 1 - CQM_CYCLES_PER_SECOND / 2);
  uint64_t back = pulse + 1 - local;
  local = step_to(pulse, local);

  /* x: four symbols of one slot whose row is not P's and whose contexts are not those of P and P + 1 */
  uint64_t x = symbol_at(local + 61000);
  for (;; x++) {
    int fits = x % 14 <= 10 && row_of(x) != row_of(p);
    for (uint64_t i = 0; i < 4; i++)
      fits &= context_of(x + i) != context_of(p) && context_of(x + i) != context_of(p + 1);
    if (fits) break;
  }
  queue_control(x, 4, 121, air_of(x) - 47000);
  for (uint64_t i = 0; i < 4; i++) queue_data(x + i, air_of(x + i) - 45000);
  send_queued();
  uint64_t second = release_of(x) - 6000;
  cmd_read(tb_cycle_of(second) - 1000, CQM_REG_BUF_STATUS);
  if (variant == 0 && (release_of(a) <= local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP || release_of(a) >= second))
    dpi_error("scenario: A is not reached between the steps");

  /* Forward to eight symbols before P, so that the messages of P - 4 on come after the seals it passes over */
  local = step_to(second, clear_landing(release_of(p - 8) - 2000));

  /* P - 4 to P - 1 again, then P + 2 to P + 17 */
  queue_control(p - 4, 4, 122, air_of(p - 4) - 10000);
  for (uint64_t n = p - 4; n < p; n++) queue_data(n, air_of(n) - 8000);
  queue_control(p + 2, 8, 123, air_of(p + 2) - 40000);
  queue_control(p + 10, 14, 124, air_of(p + 10) - 40000);
  for (uint64_t n = p + 2; n < p + 18; n++) queue_data(n, air_of(n) - 30000);
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), CQM_STEP_MISSED_MAX, CQM_STEP_MISSED_MAX);
  finish_reads(release_of(p + 17));
  fprintf(stdout,
          "scenario: P %llu (context %d, row %d), A %llu, step back of %llu cycles at local %llu%s, x %llu (contexts "
          "%d to %d, row %d), second step at %llu to %llu\n",
          (unsigned long long)p, context_of(p), row_of(p), (unsigned long long)a, (unsigned long long)back,
          (unsigned long long)pulse, back >= 1ull << 29 ? " (drops the data of P and P + 1)" : "", (unsigned long long)x, context_of(x), context_of(x + 3), row_of(x),
          (unsigned long long)second, (unsigned long long)local);
}

/* TEST: DATA FOR AN EARLIER SYMBOL OF A HELD CONTEXT AFTER A BACKWARD STEP */
/* y holds data at a step back of about 20 symbols on seed 1 and 52 on seed 2. Data for y - 16 (seed 1) or
   y - 48 (seed 2) comes again and is refused, data for the symbol after it is taken, and y is released with
   its data. */
static void test_drop_ctx_busy(void) {
  static const uint32_t windows[3] = {8000, 50863, 611};
  const uint64_t length = cqm_symbol_length(MU);
  uint64_t back = sc.seed % 2 ? 16 : 48;
  plan(1000, windows);
  start(1);

  /* y and y + 1 in one slot, and y - back and the symbol after it in an earlier one */
  uint64_t y = released_from(dr.boundary + 200000 + back * length);
  while (y % 14 < back % 14 || y % 14 > 11) y++;
  uint64_t x = y - back;
  queue_control(y, 2, 130, air_of(y) - 20000);
  queue_data(y, air_of(y) - 18000);
  send_queued();
  uint64_t pulse = release_of(y) - 4000;
  uint64_t local = step_to(pulse, clear_landing(pulse + 1 - (back + 4) * length - 1234));
  if (release_of(x) < local + 20000 + CQM_FIRST_RELEASE_GAP) dpi_error("scenario: y - %llu too close to the step",
                                                                       (unsigned long long)back);

  /* x is refused, x + 1 is taken, then y + 1 after x + 1 is dropped */
  queue_control(x, 2, 131, air_of(x) - 20000);
  queue_data(x, air_of(x) - 18000);
  queue_data(x + 1, air_of(x + 1) - 18000);
  send_queued();
  read_blocks_after_frames();
  queue_data(y + 1, air_of(y + 1) - 18000);
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 1, 1);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  finish_reads(release_of(y + 1));
  fprintf(stdout, "scenario: y %llu (context %d) held, step back to local %llu, y - %llu comes again\n",
          (unsigned long long)y, context_of(y), (unsigned long long)local, (unsigned long long)back);
}

/* TEST: MESSAGES IN FLIGHT ACROSS AN EPOCH WRITE */
/* C- and U-plane messages for twelve symbols of the previous grid arrive from 3,000 cycles before the write to
   3,000 after it, about one every 36 cycles, in symbol order on seed 1 and in reverse on seed 2. How those
   ending within 1,024 cycles before the write are counted is open, so their counters and the BUF_STATUS peak
   are not checked. Seed 1 moves the grid 3 symbols and 3,000 cycles later, which brings the symbols they name
   back after the enable, with C-plane alone, and seed 2 moves it 17 symbols and 4,321 cycles earlier. */
#define FLIGHT_SYMBOLS 12
#define FLIGHT_MESSAGES (FLIGHT_SYMBOLS * (2 + PRBS))

static void test_drop_epoch_flight(void) {
  static const uint32_t windows[3] = {8000, 240000, 611};
  const uint64_t length = cqm_symbol_length(MU);
  int64_t shift = sc.seed % 2 ? (int64_t)(3 * length + 3000) : -(int64_t)(17 * length + 4321);
  plan(1000, windows);
  start(1);
  sc.peak_open = 1;
  uint64_t early = dr.window[W_MAX_UP] + dr.window[W_TCP_ADV], late = dr.window[W_MIN_UP] + dr.window[W_TCP_ADV];
  uint64_t old_epoch = dr.epoch, new_epoch = old_epoch + (uint64_t)shift;

  /* The write clear of the releases of the previous grid, and the new grid clear of its first-release edge */
  uint64_t write, resume;
  for (write = dr.boundary + 150000;; write += 97) {
    resume = write + CQM_EPOCH_HOLD;
    dr.epoch = new_epoch;
    int clear = !release_near(resume + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR);
    dr.epoch = old_epoch;
    if (clear && !release_near(write, PULSE_CLEAR)) break;
  }
  dr.quiet_from = resume - CQM_FIRST_RELEASE_GAP;
  dr.quiet_until = resume;

  /* Two C-plane sections of 6 PRBs per symbol, then U-plane for each PRB on its own */
  uint64_t first = symbol_at(write + 8000);
  for (int i = 0; i < FLIGHT_MESSAGES; i++) {
    int k = i / (2 + PRBS), part = i % (2 + PRBS);
    uint64_t n = first + (uint64_t)(sc.seed % 2 ? k : FLIGHT_SYMBOLS - 1 - k);
    uint64_t a = write - 3000 + (uint64_t)i * 6000 / FLIGHT_MESSAGES + (uint64_t)(i * 7 % 11);
    int id = 1 + 2 * (int)(n - first);
    uint64_t lead = air_of(n) - a;
    if (part < 2) {
      if (lead < late + 100 || lead > early - 100) dpi_error("scenario: C-plane in flight off time");
      queue_control_part(n, id + part, 6 * part, 6, 140 + id + part, a);
    } else {
      if (lead < dr.window[W_MIN_UP] + 100 || lead > dr.window[W_MAX_UP] - 100)
        dpi_error("scenario: U-plane in flight off time");
      queue_data_part(n, id + (part - 2) / 6, part - 2, 1, a);
    }
  }
  if (release_of(first) < write + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP)
    dpi_error("scenario: a symbol in flight released near the write");

  cmd_write(tb_cycle_of(write) - 21, CQM_REG_EPOCH_LO, (uint32_t)new_epoch);
  cmd_write(tb_cycle_of(write) - 1, CQM_REG_EPOCH_HI, (uint32_t)(new_epoch >> 32));
  cmd_apb(tb_cycle_of(write) + 2, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_SET);
  cmd_apb(tb_cycle_of(write) + CQM_FLUSH_DONE_BOUND + 20, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  dr.epoch = new_epoch;

  /* Nothing of the flight is left once the flush credit has timed out with no fragment judged after it */
  uint64_t empty = write + CQM_FLUSH_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  cmd_apb(tb_cycle_of(empty), CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);

  /* On seed 1 the symbols named in flight are released on the new grid, with C-plane for the same sections */
  uint64_t after = resume + 300;
  if (shift > 0) {
    for (uint64_t k = 0; k < FLIGHT_SYMBOLS; k++) {
      uint64_t n = first + k, a = air_of(n) - early + 500;
      if (release_of(n) < resume + CQM_FIRST_RELEASE_GAP + EDGE_CLEAR) dpi_error("scenario: a symbol in flight not released");
      if (a < after) a = after;
      if (air_of(n) - a < late + 100) dpi_error("scenario: C-plane again off time");
      for (int part = 0; part < 2; part++)
        queue_control_part(n, 1 + 2 * (int)k + part, 6 * part, 6, 170 + 2 * (int)k + part, a + 40 * (uint64_t)part);
      after = a + 100;
    }
  }

  /* Four slots of the new grid with every symbol's data, the first U-plane after the empty read */
  uint64_t t = symbol_at(empty + 600 + 20000);
  if (shift > 0 && t < first + FLIGHT_SYMBOLS) t = first + FLIGHT_SYMBOLS;
  while (t % 14) t++;
  for (uint64_t n = t; n < t + 4 * 14; n++) {
    if (n % 14 == 0) {
      uint64_t a = air_of(n) - early + 2000;
      queue_control(n, 14, 180 + row_of(n), a < after ? after : a);
    }
    queue_data(n, air_of(n) - 20000);
  }
  send_queued();
  cmd_read(tb_cycle_of(air_of(t) - 20000 + QUIET), CQM_REG_BUF_STATUS);

  /* None of the counts a flight left behind would cause */
  static const int zero[6] = {CQM_CTX_BUSY, CQM_ROW_STALE, CQM_ROW_OVERLAP, CQM_UP_DUP_PRB, CQM_REL_MISSED,
                              CQM_REL_LATE};
  uint64_t end = tb_cycle_of(release_of(t + 4 * 14 - 1) + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300);
  for (int i = 0; i < 6; i++) {
    cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
    cmd_apb(end + (uint64_t)i, CQM_REG_COUNTER + 4 * CQM_GLOBAL(zero[i]), 0, 0, 0xFFFFFFFFu, APB_BITS_CLEAR);
  }
  cmd_apb(end + 6, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
  fprintf(stdout,
          "scenario: epoch moved by %lld cycles at local %llu, %d messages in flight for symbols %llu to %llu, "
          "enabled again at %llu, new-grid slots from %llu\n",
          (long long)shift, (unsigned long long)write, FLIGHT_MESSAGES, (unsigned long long)first,
          (unsigned long long)(first + FLIGHT_SYMBOLS - 1), (unsigned long long)resume, (unsigned long long)(t / 14));
}

/* TEST: A STEP BACK OF ABOUT 2^29 CYCLES WITH DATA HELD AT THE PLACE */
/* P to P + 2 hold data in PRBs 0 to 5 at the step. Seeds 1 and 2 step back just over 2^29 cycles, which drops
   that data with a credit due at the local time loaded plus 16,383 and ends the rows of P's slot and the three
   after it. Seed 3 steps back just under 2^29 cycles, and the data stays. U-plane for two symbols of the walk
   comes 1,600 cycles before and 12 after that due time, with BUF_STATUS read after each. A forward step then lands eight symbols before P, PRBs 6 to 11 of P to
   P + 2 come, and P + 3 to P + 15 come whole. On seeds 1 and 2 the C-plane of P's slot comes again as well. */
static void test_drop_far_back(void) {
  static const uint32_t windows[3] = {8000, 100000, 611};
  int keeps = sc.seed == 3;
  uint64_t back = keeps ? (1ull << 29) - 4321 : sc.seed == 1 ? (1ull << 29) + 41234 : (1ull << 29) + 98765;
  plan(1000, windows);
  start(1);

  /* A step of 2.5 s first, as in drop_walk_step */
  uint64_t early_pulse = dr.boundary + 60000;
  while (release_near(early_pulse, PULSE_CLEAR)) early_pulse += 300;
  uint64_t local = step_to(early_pulse, clear_landing(early_pulse + 1 + 5 * CQM_CYCLES_PER_SECOND / 2));

  /* P to P + 2, symbols 4 to 6 of their slot */
  uint64_t p = released_from(local + 200000);
  while (p % 14 != 4) p++;
  uint64_t pulse = release_of(p) - 5000;
  queue_control(p, 3, 150, air_of(p) - 40000);
  for (uint64_t i = 0; i < 3; i++) queue_data_part(p + i, SECTION, 0, 6, air_of(p + i) - 30000);
  send_queued();
  read_blocks_after_frames();

  /* The step back, moved by a slot until walk symbols w1 and w2 near the due time, clear of the contexts of P to
     P + 2, lie in slots whose row index is not P's, because the row of P's slot stays live on seed 3 */
  const uint64_t slot = 14 * cqm_symbol_length(MU);
  uint64_t landing = 0, due = 0, w[2] = {0, 0};
  for (int tries = 0;; tries++, back = keeps ? back - slot : back + slot) {
    landing = clear_landing(pulse + 1 - back);
    due = landing + CQM_FLUSH_CREDIT_DELAY - 1;
    uint64_t n = symbol_at(due + 5000);
    for (int i = 0; i < 2; i++, n++) {
      while ((uint64_t)(context_of(n) - context_of(p) + 16) % 16 < 3) n++;
      w[i] = n;
    }
    if (row_of(w[0]) != row_of(p) && row_of(w[1]) != row_of(p)) break;
    if (tries == 8) dpi_error("scenario: no walk symbols clear of P's row");
  }
  local = step_to(pulse, landing);
  back = pulse + 1 - local;
  if ((back >= 1ull << 29) == keeps) dpi_error("scenario: a step back of %llu cycles", (unsigned long long)back);
  static const int64_t offset[2] = {-1600, 12};
  for (int i = 0; i < 2; i++) {
    uint64_t a = due + (uint64_t)offset[i];
    if (air_of(w[i]) - a > dr.window[W_MAX_UP] - 100 || air_of(w[i]) - a < dr.window[W_MIN_UP] + 400)
      dpi_error("scenario: walk data off time");
    queue_control(w[i], 1, 152 + i, a - 200);
    queue_data(w[i], a);
    send_queued();
    read_blocks_after_frames();
  }

  /* Forward to eight symbols before P once the walk symbols' credits are back and their rows have ended */
  uint64_t second = release_of(w[1]) + CQM_CREDIT_DELAY + 2000;
  if (second < release_of(w[1] - w[1] % 14 + 13) + 2000) second = release_of(w[1] - w[1] % 14 + 13) + 2000;
  while (release_near(second, PULSE_CLEAR)) second += 300;
  cmd_read(tb_cycle_of(second - 200), CQM_REG_BUF_STATUS);
  local = step_to(second, clear_landing(release_of(p - 8) - 2000));

  /* The rest of P to P + 2, then P + 3 to P + 15 */
  if (!keeps) queue_control(p, 3, 154, air_of(p) - 40000);
  queue_control(p + 3, 7, 155, air_of(p + 3) - 40000);
  queue_control(p + 10, 14, 156, air_of(p + 10) - 40000);
  for (uint64_t i = 0; i < 3; i++) queue_data_part(p + i, SECTION, 6, 6, air_of(p + i) - 30000);
  for (uint64_t m = p + 3; m < p + 16; m++) queue_data(m, air_of(m) - 30000);
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), CQM_STEP_MISSED_MAX, CQM_STEP_MISSED_MAX);
  finish_reads(release_of(p + 15));
  fprintf(stdout,
          "scenario: P %llu (context %d, row %d), step back of %llu cycles at local %llu%s, credit due %llu, walk "
          "symbols %llu and %llu, forward step at %llu to %llu\n",
          (unsigned long long)p, context_of(p), row_of(p), (unsigned long long)back, (unsigned long long)pulse,
          keeps ? "" : " (drops the data of P to P + 2)", (unsigned long long)due, (unsigned long long)w[0],
          (unsigned long long)w[1], (unsigned long long)second, (unsigned long long)local);
}

/* TEST LIST */
static const test_case_t drop_tests[] = {
    {"drop_held_forward", test_drop_held_forward},
    {"drop_rows_forward", test_drop_rows_forward},
    {"drop_epoch", test_drop_epoch},
    {"drop_walk_step", test_drop_walk_step},
    {"drop_ctx_busy", test_drop_ctx_busy},
    {"drop_epoch_flight", test_drop_epoch_flight},
    {"drop_far_back", test_drop_far_back},
};

void reset_queue(void) {
  sequence_count = 0;
  queued_count = 0;
  last_end = 0;
}

int run_scenario_drop(const char *name) {
  reset_queue();
  return run_named(drop_tests, sizeof(drop_tests) / sizeof(drop_tests[0]), name);
}
