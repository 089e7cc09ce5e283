#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define LANE_MU 1
#define LANE_SUBFRAME 28
#define LANE_FRAME 280
#define MAX_LANES 4
#define WIDE_PRBS 51 /* a 20 MHz carrier at 30 kHz */
#define LANE_SPREAD 40 /* between the lanes' messages of one plan */
#define NEAR_STEP 220  /* after the landing, the first message */
#define SMALL_STEP 492
#define CREDIT_SLACK_READ 500 /* past the timeout of a credit, a read that sees it taken */

/* Lane k is the 30 kHz stream of eAxC entry k + 1. Entry 0 belongs to the 60 kHz stream of the drop tests,
   which stays disabled here. */
static struct {
  int count, prbs;
  uint32_t latency[MAX_LANES];
  uint32_t control[MAX_LANES], data[MAX_LANES];
  uint64_t enabled; /* first cycle every lane is enabled */
} ln;

/* LANE SYMBOLS */
static int lane_code(int k) { return (k + 1) << 2 | LANE_MU; }
static uint16_t lane_eaxc(int k) { return (uint16_t)(EAXC + 0x11 * (k + 1)); }

static uint64_t lane_air(uint64_t n) {
  return dr.epoch + n / LANE_SUBFRAME * CQM_CYCLES_PER_SUBFRAME + symbol_offset(LANE_MU, (int)(n % LANE_SUBFRAME));
}

static uint64_t lane_release(int k, uint64_t n) { return lane_air(n) - ln.latency[k]; }

static uint64_t lane_symbol_at(uint64_t t) {
  uint64_t n = (t - dr.epoch) / CQM_CYCLES_PER_SUBFRAME * LANE_SUBFRAME;
  while (lane_air(n) < t) n++;
  return n;
}

static uint64_t lane_released_from(int k, uint64_t t) { return lane_symbol_at(t + ln.latency[k]); }

static int lane_release_near(uint64_t t, uint64_t margin) {
  for (int k = 0; k < ln.count; k++)
    if (lane_release(k, lane_released_from(k, t - margin)) <= t + margin) return 1;
  return 0;
}

/* The lanes' releases in (after, before) */
static uint32_t lane_releases_between(uint64_t after, uint64_t before) {
  uint32_t total = 0;
  for (int k = 0; k < ln.count; k++)
    for (uint64_t n = lane_released_from(k, after + 1); lane_release(k, n) < before; n++) total++;
  return total;
}

/* SET-UP */
static void lanes_plan(int count, int prbs, uint32_t latency, uint32_t gap, const uint32_t *ns) {
  plan(latency + gap * (uint32_t)(count - 1), ns);
  memset(&ln, 0, sizeof(ln));
  ln.count = count;
  ln.prbs = prbs;
  for (int k = 0; k < count; k++) ln.latency[k] = latency + gap * (uint32_t)k;
}

/* Entry, latency and stream enable of every lane from local time t, moved on until no lane's first release
   falls near its edge. Returns the first cycle in which every lane is enabled. */
static uint64_t lanes_enable(uint64_t t) {
  for (int tries = 0;; tries++, t += 97) {
    int clear = 1;
    for (int k = 0; k < ln.count; k++)
      clear &= !lane_release_near(t + 3 * (uint64_t)k + 3 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR);
    if (clear) break;
    if (tries == 100) dpi_error("scenario: no enable clear of the lanes' first releases");
  }
  uint64_t c = tb_cycle_of(t);
  for (int k = 0; k < ln.count; k++, c += 3) {
    cmd_apb(c, CQM_REG_EAXC_DL + 4 * (uint32_t)(k + 1), 1,
            lane_eaxc(k) | 1u << 16 | 1u << (17 + LANE_MU) | LANE_MU << 20 | 1u << 22, 0xF, APB_TAKEN);
    cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * (uint32_t)lane_code(k), ln.latency[k]);
    cmd_apb(c + 2, CQM_REG_STREAM_DL + 4 * (uint32_t)lane_code(k), 1, (uint32_t)ln.prbs | 1u << 31, 0xF, APB_TAKEN);
  }
  ln.enabled = t + 3 * (uint64_t)ln.count;
  return ln.enabled;
}

/* A step at the pulse to the given local time. Messages may come as close to it as the scenario puts them. */
static uint64_t lane_step(uint64_t pulse_local, uint64_t local) {
  uint64_t pulse = tb_cycle_of(pulse_local);
  step_local_time(pulse, (int64_t)(local - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  return local;
}

/* MESSAGES */
static void lane_on_time(int k, uint64_t n, uint64_t arrival, int control) {
  if (!inside_window(arrival, lane_air(n), dr.window, control))
    dpi_error("scenario: %s for stream %d symbol %llu at %llu is not on time", control ? "C-plane" : "U-plane",
              lane_code(k), (unsigned long long)n, (unsigned long long)arrival);
}

/* One section over the carrier from symbol n over count symbols */
static void lane_control(int k, uint64_t n, int count, int beam, uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, lane_eaxc(k));
  lane_on_time(k, n, arrival, 1);
  cplane_begin(&c, 1, n / LANE_FRAME, (int)(n / LANE_SUBFRAME % 10), (int)(n % LANE_SUBFRAME / 14), (int)(n % 14),
               1);
  c.comp_hdr = COMP;
  cplane_add(&c, SECTION, 0, ln.prbs, count, beam);
  cplane_message(&frame, &h, &c);
  queue_frame(arrival, &frame);
  ln.control[k]++;
}

/* C-plane for the rest of the slot of symbol n */
static void lane_control_slot(int k, uint64_t n, uint64_t arrival) {
  lane_control(k, n, 14 - (int)(n % 14), 60 + 8 * k + (int)(n / 14 % 8), arrival);
}

/* U-plane for the whole carrier of symbol n at 9-bit BFP */
static void lane_data(int k, uint64_t n, uint64_t arrival) {
  static uint8_t payload[MAX_PRBS * 28];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, lane_eaxc(k));
  lane_on_time(k, n, arrival, 0);
  uplane_begin(&u, 1, n / LANE_FRAME, (int)(n / LANE_SUBFRAME % 10), (int)(n % LANE_SUBFRAME / 14), (int)(n % 14));
  uplane_add(&u, SECTION, 0, ln.prbs, 1, COMP, payload);
  odu_fill_prbs(payload, ln.prbs, COMP, &sc.random);
  uplane_message(&frame, &h, &u);
  queue_frame(arrival, &frame);
  ln.data[k]++;
}

/* CHECKS */
/* Every message on time and none of the counts of a held row or context, read with the counters and
   BUF_STATUS once the credit of the last release is past its timeout */
static void lanes_finish(uint64_t last_release) {
  static const int zero[8] = {CQM_ROW_STALE, CQM_ROW_OVERLAP, CQM_UP_NOMATCH, CQM_UP_DUP_PRB,
                              CQM_CTX_BUSY,  CQM_CTX_SEALED,  CQM_REL_LATE,   CQM_DL_EXHAUST};
  for (int k = 0; k < ln.count; k++) {
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, lane_code(k), CQM_ONTIME), ln.control[k], ln.control[k]);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, lane_code(k), CQM_ONTIME), ln.data[k], ln.data[k]);
  }
  for (int i = 0; i < 8; i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + CREDIT_SLACK_READ;
  if (t < frames_end() + 1300) t = frames_end() + 1300;
  cmd_read_counters(tb_cycle_of(t));
}

/* TEST: ROWS OF SLOTS PASSED OVER BY A FORWARD STEP, THEN ON TIME FOR THE SLOTS FOUR LATER */
/* Four 30 kHz lanes of 12 PRBs hold C-plane for slots S to S + 2, and data for the symbols of S whose messages
   end before the pulse. On seed 1 the step lands 22,000 cycles or so past the release of symbol 13 of S + 1,
   where C-plane for S + 4 (from symbol 1) and S + 5 is on time, and it comes from 220 cycles after the landing.
   On seed 2 the step is 492 cycles and passes the seal of symbol 13 of S + 1 on every lane, with U-plane for
   slot S + 2 arriving just before the pulse and just after the landing, and C-plane for S + 4 and S + 5 from
   its first on-time cycle. Every symbol of S + 4 and S + 5 that has a section then gets its data. */
static void test_step_fwd_rows(void) {
  static const uint32_t windows[3] = {10000, 480000, 1010000};
  int small = sc.seed % 2 == 0;
  lanes_plan(MAX_LANES, PRBS, 1000, 60, windows);
  start(0);
  uint64_t early = dr.window[W_MAX_UP] + dr.window[W_TCP_ADV], late = dr.window[W_MIN_UP] + dr.window[W_TCP_ADV];
  uint64_t enable = lanes_enable(dr.boundary + 2000);

  /* Rows of S and S + 1, and data for S up to the pulse */
  uint64_t s = lane_symbol_at(enable + early + 3000);
  while (s % 14) s++;
  for (int k = 0; k < ln.count; k++)
    for (uint64_t i = 0; i < 3; i++)
      lane_control_slot(k, s + 14 * i, lane_air(s + 14 * i) - early + 2000 + LANE_SPREAD * (uint64_t)k);
  uint64_t pulse;
  if (small) {
    /* The seals of symbol 13 of S + 1 land between the pulse and the landing, lane 3's first */
    pulse = lane_release(MAX_LANES - 1, s + 27) - CQM_LEAD - 150;
    if (lane_release(0, s + 27) - CQM_LEAD >= pulse + 1 + SMALL_STEP)
      dpi_error("scenario: the step does not pass every lane's last seal of S + 1");
  } else {
    pulse = lane_air(s + 6) - 5000;
    while (lane_release_near(pulse, PULSE_CLEAR)) pulse += 97;
  }
  for (uint64_t n = s; n < s + 14 && lane_air(n) - 20000 + 2500 < pulse; n++)
    for (int k = 0; k < ln.count; k++) lane_data(k, n, lane_air(n) - 20000 + LANE_SPREAD * (uint64_t)k);

  /* On seed 2, data for the start of S + 2 right up to the pulse */
  uint64_t next = s + 28;
  if (small)
    for (int k = 0; k < ln.count; k++) lane_data(k, next + (uint64_t)k, pulse - 700 + 150 * (uint64_t)k);
  send_queued();
  if (!small) read_blocks_after_frames();

  uint64_t target = small ? pulse + 1 + SMALL_STEP : landing_clear_of(lane_air(s + 70) - early - 300, lane_release_near);
  uint64_t local = lane_step(pulse, target);
  for (int k = 0; k < ln.count; k++)
    if (lane_release(k, s + 27) - CQM_LEAD <= pulse || lane_release(k, s + 27) - CQM_LEAD > local)
      dpi_error("scenario: the step does not pass the seal of symbol 13 of S + 1 on stream %d", lane_code(k));

  /* Rows of S + 4 and S + 5 again, on time as soon as the landing allows */
  if (small)
    for (int k = 0; k < ln.count; k++) lane_data(k, next + 4 + (uint64_t)k, local + NEAR_STEP + 150 * (uint64_t)k);
  uint64_t first_control = local + NEAR_STEP + (small ? 700 : 0), covered[MAX_LANES][2];
  for (int k = 0; k < ln.count; k++) {
    for (uint64_t i = 0; i < 2; i++) {
      uint64_t n = s + 56 + 14 * i, a = first_control + LANE_SPREAD * (2 * (uint64_t)k + i);
      if (a + early < lane_air(n) + 2000) a = lane_air(n) - early + 2000 + LANE_SPREAD * (2 * (uint64_t)k + i);
      while (a + late + 400 > lane_air(n)) n++;
      lane_control_slot(k, n, a);
      covered[k][i] = n;
    }
  }
  for (uint64_t n = s + 56; n < s + 84; n++)
    for (int k = 0; k < ln.count; k++)
      if (n >= covered[k][(n - s) / 14 - 4])
        lane_data(k, n, lane_air(n) - 30000 + LANE_SPREAD * (uint64_t)k);
  send_queued();
  uint64_t edge = local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), lane_releases_between(pulse, edge), lane_releases_between(pulse, edge));
  lanes_finish(lane_release(0, s + 83));
  fprintf(stdout,
          "scenario: %d lanes, rows of slots %llu and %llu live, step of %lld cycles at local %llu, C-plane of "
          "slots %llu and %llu from %llu\n",
          ln.count, (unsigned long long)(s / 14), (unsigned long long)(s / 14 + 1), (long long)(local - pulse - 1),
          (unsigned long long)pulse, (unsigned long long)(s / 14 + 4), (unsigned long long)(s / 14 + 5),
          (unsigned long long)first_control);
}

/* TEST: DATA FOR A SYMBOL THAT IS NEVER RELEASED, WITH NO LATER DATA FOR ITS CONTEXT */
/* On seed 1 the stream is enabled 3,500 cycles before the release cycle of symbol j, so j + 1 is the first
   released, and j's data comes after the enable. On seed 2 j to j + 2 are released with PRBs 0 to 5, a step
   back of about five symbols brings them round again, and PRBs 6 to 11 of each then come on time. Nothing
   comes later for their contexts, so BUF_STATUS reads 0 once their credit has timed out, and j + 16 goes out
   as zeros. */
static void test_stale_no_reuse(void) {
  static const uint32_t windows[3] = {8000, 50863, 611};
  int back = sc.seed % 2 == 0;
  plan(1000, windows);
  start(back);
  uint64_t j = released_from(dr.boundary + 60000);
  while (j % 14 > 10) j++;
  uint64_t credit_from;

  if (!back) {
    uint64_t enable = release_of(j) - 3500;
    enable_at(tb_cycle_of(enable) - 1);
    queue_control(j, 1, 40, enable + 20);
    queue_data(j, enable + 200);
    send_queued();
    read_blocks_after_frames();
    if (release_of(j) >= enable + CQM_FIRST_RELEASE_GAP || release_of(j) - CQM_LEAD <= frames_end())
      dpi_error("scenario: j released, or its data after its seal");
    credit_from = j;
  } else {
    queue_control(j, 3, 42, air_of(j) - 20000);
    for (uint64_t i = 0; i < 3; i++) queue_data_part(j + i, SECTION, 0, 6, air_of(j + i) - 18000);
    send_queued();
    read_blocks_after_frames();

    /* Back to 24,000 cycles before j's air time, after j + 2 is released */
    uint64_t pulse = release_of(j + 2) + 3000;
    while (release_near(pulse, PULSE_CLEAR)) pulse += 97;
    uint64_t local = step_to(pulse, clear_landing(air_of(j) - 24000));
    if (air_of(j) - 18000 < local + MESSAGE_MARGIN + 200) dpi_error("scenario: j's data too close to the step");
    for (uint64_t i = 0; i < 3; i++) queue_data_part(j + i, SECTION, 6, 6, air_of(j + i) - 18000);
    send_queued();
    read_blocks_after_frames();

    credit_from = j + 2;
  }

  /* The data is dropped and its credit queued by the release cycle plus 6,144, behind the credits queued
     before it, so the credit is due at the latest with the one of credit_from. BUF_STATUS is read once that is
     past its timeout, and j + 16 is released after it. */
  uint64_t due = release_of(credit_from) + CQM_DROP_BOUND + CQM_LEAD + CQM_CREDIT_DELAY;
  uint64_t empty = due + CQM_CREDIT_TIMEOUT + CREDIT_SLACK_READ;
  cmd_read(tb_cycle_of(empty), CQM_REG_BUF_STATUS);
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  finish_reads(release_of(j + 16));
  fprintf(stdout,
          "scenario: symbol %llu (context %d) admitted and not released%s, credit due by %llu with symbol %llu's, "
          "BUF_STATUS read at %llu, symbol %llu released at %llu\n",
          (unsigned long long)j, context_of(j), back ? " again after a step back" : " before the first release",
          (unsigned long long)due, (unsigned long long)credit_from, (unsigned long long)empty,
          (unsigned long long)(j + 16), (unsigned long long)release_of(j + 16));
}

/* TEST: FULL CARRIERS ON FOUR LANES ACROSS A SMALL FORWARD STEP */
/* Four 30 kHz lanes of 51 PRBs at 9-bit BFP, latencies 200 cycles apart, carry C-plane for every slot and
   U-plane for every symbol over about four slots. The step is 492 cycles on seed 1 and 983 on seed 2. The
   pulse comes 2,250 cycles before the air time of symbol m, so the step passes the seals of m on the lanes of
   the longer latencies (all four on seed 2) and the restart passes over m on every lane. U-plane for m + 1
   runs up to 40 cycles before the pulse, and U-plane for m + 1 and m + 2 follows from the landing back to back. */
static void test_step_small_traffic(void) {
  static const uint32_t windows[3] = {10000, 100000, 25000};
  int64_t step = sc.seed % 2 ? SMALL_STEP : 2 * SMALL_STEP - 1;
  lanes_plan(MAX_LANES, WIDE_PRBS, 1000, 200, windows);
  start(0);
  uint64_t early = dr.window[W_MAX_UP] + dr.window[W_TCP_ADV];
  uint64_t enable = lanes_enable(dr.boundary + 2000);
  uint64_t frame = mac_duration(1500) + 4; /* a message of 51 PRBs on the wire, with room */

  /* Traffic from the first slot whose C-plane comes after the enable, its U-plane 1,000 cycles ahead of the
     late edge, four lanes back to back */
  uint64_t first = lane_symbol_at(enable + early + 3000);
  while (first % 14) first++;
  uint64_t m = first + 28 + 5, last = first + 4 * 14 - 1;
  uint64_t pulse = lane_air(m) - 2250, landing = pulse + 1 + (uint64_t)step;
  if (lane_release_near(pulse, EDGE_CLEAR) || lane_release(0, m - 1) + 3 * WIDE_PRBS + 500 > pulse)
    dpi_error("scenario: a release near the pulse");
  for (int side = 0; side < 2; side++) {
    for (uint64_t n = first; n <= last; n++) {
      for (int k = 0; k < ln.count; k++) {
        uint64_t a = lane_air(n) - dr.window[W_MIN_UP] - 1000 - frame * (uint64_t)(ln.count - k);
        uint64_t c = lane_air(n) - early + 1000 + LANE_SPREAD * (uint64_t)k;
        if (n == m + 1 && k < 2)
          a = pulse - 40 - frame * (uint64_t)(2 - k);
        else if (n == m + 1 || n == m + 2)
          a = landing + 20 + frame * ((n - m - 1) * (uint64_t)ln.count + (uint64_t)k - 2);
        if ((n % 14 == 0 || n == first) && (c > pulse) == side) lane_control_slot(k, n, c);
        if ((a > pulse) == side) lane_data(k, n, a);
      }
    }
    send_queued();
    if (!side) landing = lane_step(pulse, landing);
  }

  /* m passed over on every lane, and on seed 1 the seals of m on lanes 2 and 3 inside the step */
  uint64_t edge = landing + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
  for (int k = 0; k < ln.count; k++) {
    uint64_t seal = lane_release(k, m) - CQM_LEAD;
    int passed = seal > pulse && seal <= landing;
    if (lane_release(k, m) >= edge - EDGE_CLEAR || (k >= 2 && !passed) || lane_release(k, m + 1) < edge + EDGE_CLEAR)
      dpi_error("scenario: symbol %llu of stream %d not placed as planned", (unsigned long long)m, lane_code(k));
  }
  uint32_t missed = lane_releases_between(pulse, edge);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), missed, missed);
  lanes_finish(lane_release(0, last));
  fprintf(stdout,
          "scenario: %d lanes of %d PRBs, symbols %llu to %llu, step of %lld cycles at local %llu, symbol %llu passed "
          "over, %u symbols missed\n",
          ln.count, ln.prbs, (unsigned long long)first, (unsigned long long)last, (long long)step,
          (unsigned long long)pulse, (unsigned long long)m, missed);
}

/* TEST LIST */
static const test_case_t stale_tests[] = {
    {"step_fwd_rows", test_step_fwd_rows},
    {"stale_no_reuse", test_stale_no_reuse},
    {"step_small_traffic", test_step_small_traffic},
};

int run_scenario_stale(const char *name) {
  reset_queue();
  return run_named(stale_tests, sizeof(stale_tests) / sizeof(stale_tests[0]), name);
}
