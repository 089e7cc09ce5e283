#include <stdio.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define ENTRIES 16
#define EAXC_BASE 0x0A00
#define LATENCY_BASE 1000
#define LATENCY_STEP 40
#define FIRST_ID 3 /* sectionId of symbol p, SECTION for p + 16 */
#define AIR_AHEAD 40000
#define SHORT_STEP 492 /* about 1 us */
#define NEAR_CLEAR 12  /* no release or seal this close to a short step's pulse or landing */
#define QUIET 1300

static const uint64_t window_cycles[3] = {4200, 120000, 300};

/* SYMBOLS */
static uint32_t latency_of(int e) { return LATENCY_BASE + LATENCY_STEP * (uint32_t)e; }
static uint64_t release_at(int e, uint64_t n) { return air_of(n) - latency_of(e); }
static uint16_t eaxc_of(int e) { return (uint16_t)(EAXC_BASE + e); }
static int code_of(int e) { return e << 2 | MU; }

/* The first symbol of entry e whose release cycle is after t */
static uint64_t unreleased_after(int e, uint64_t t) {
  uint64_t n = symbol_at(t + latency_of(e));
  while (release_at(e, n) <= t) n++;
  return n;
}

/* Distance from t to the nearest release cycle or seal of any entry */
static uint64_t clearance(uint64_t t) {
  uint64_t least = UINT64_MAX;
  for (int e = 0; e < ENTRIES; e++) {
    uint64_t n = unreleased_after(e, t - 2 * CQM_LEAD - 1);
    for (int k = 0; k < 2; k++, n++) {
      uint64_t marks[2] = {release_at(e, n), release_at(e, n) - CQM_LEAD};
      for (int i = 0; i < 2; i++) {
        uint64_t d = marks[i] > t ? marks[i] - t : t - marks[i];
        if (d < least) least = d;
      }
    }
  }
  return least;
}

/* SET-UP */
/* The grid moves on until no first release lies near its edge after the first 1PPS */
static void clear_first_edge(void) {
  uint64_t edge = dr.t0 + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP;
  for (int tries = 0; clearance(edge) < EDGE_CLEAR; tries++) {
    if (tries == 100) dpi_error("scenario: no grid clear of the first release");
    dr.epoch += 97;
    dr.boundary += 97;
  }
}

/* Sixteen entries of one 60 kHz stream each, with their latencies 40 cycles apart */
static void start_entries(void) {
  uint32_t ns[7] = {0, 0, 0, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  uint64_t c = 10, first = c;
  for (int i = 0; i < 3; i++) {
    ns[i] = ns_for_cycles(window_cycles[i]);
    dr.window[i] = cqm_ns_to_cycles(ns[i]);
  }
  clear_first_edge();
  use_timeline(dr.t0, static_bfp_prefs);
  memset(sequence, 0, sizeof(sequence));
  c = write_addresses(c, 0);
  for (int e = 0; e < ENTRIES; e++) {
    cmd_write(c++, CQM_REG_EAXC_DL + 4 * (uint32_t)e,
              eaxc_of(e) | 1u << 16 | 1u << (17 + MU) | (uint32_t)MU << 20 | (uint32_t)COMP << 24);
    cmd_write(c++, CQM_REG_LATENCY_DL + 4 * (uint32_t)code_of(e), latency_of(e));
    cmd_apb(c++, CQM_REG_STREAM_DL + 4 * (uint32_t)code_of(e), 1, PRBS | 1u << 31, 0xF, APB_TAKEN);
  }
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)dr.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(dr.epoch >> 32));
  dr.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = dr.pps_cycle;
  cmd_pps(dr.pps_cycle, TOD_SECONDS, 0);
  write_window_set(dr.pps_cycle + 400, ns);
}

/* MESSAGES */
/* C-plane of one section over the carrier for symbol n, then its U-plane at 9-bit BFP without udCompHdr, both
   checked to be on time with room for the MAC. Returns the end of the U-plane frame. */
static uint64_t send_pair(int e, uint64_t n, int id, uint64_t control_at, uint64_t data_at) {
  static uint8_t payload[PRBS * 28];
  odu_frame_t frame;
  odu_cplane_t c;
  odu_uplane_t u;
  int frame_number = (int)(n / FRAME_SYMBOLS), subframe = (int)(n / SUBFRAME_SYMBOLS % 10);
  int slot = (int)(n % SUBFRAME_SYMBOLS / 14), symbol = (int)(n % 14);

  odu_header_t h = header_for(2, 0, e, eaxc_of(e));
  cplane_begin(&c, 1, (uint64_t)frame_number, subframe, slot, symbol, 1);
  c.comp_hdr = COMP;
  cplane_add(&c, id, 0, PRBS, 1, 100 * id + e);
  cplane_message(&frame, &h, &c);
  uint64_t control = cmd_frame(control_at, &frame, 0, 0);

  h = header_for(0, 1, e, eaxc_of(e));
  uplane_begin(&u, 1, (uint64_t)frame_number, subframe, slot, symbol);
  odu_fill_prbs(payload, PRBS, COMP, &sc.random);
  uplane_add(&u, id, 0, PRBS, 0, COMP, payload);
  uplane_message(&frame, &h, &u);
  uint64_t data = cmd_frame(data_at, &frame, 0, 0);

  uint64_t air = air_of(n);
  uint64_t early = dr.window[W_MAX_UP], late = dr.window[W_MIN_UP] + 1000;
  if (control + early + dr.window[W_TCP_ADV] < air || control + late + dr.window[W_TCP_ADV] > air ||
      data + early < air || data + late > air)
    dpi_error("scenario: messages of entry %d for symbol %llu not on time", e, (unsigned long long)n);
  if (data > last_arrival) last_arrival = data;
  return data + mac_duration(frame.length);
}

/* TEST: ON-TIME DATA ON THE CONTEXTS OF SYMBOLS THAT A FORWARD STEP PASSED OVER */
/* Sixteen entries hold data for symbol p, 40,000 cycles before its air time, when a step passes over p's
   release on every stream. Seed 1 steps about 60,000 cycles, to 119,800 cycles before the air time of p + 16,
   and p + 16 comes 300 cycles after the step. Seed 2 steps 492 cycles from just before p's releases, which
   passes over the release or the seal of p on most streams, and p + 16 comes at the early edge of its window.
   Every message of p + 16 shares a context with p and must be admitted, and every block of p returned. */
static void test_step_fwd_busy(void) {
  static const uint32_t unused[3] = {0, 0, 0};
  int short_step = sc.seed % 2 == 0;
  uint64_t end = 0, last_release = 0;
  plan(LATENCY_BASE, unused);
  start_entries();

  /* Symbol p and its messages */
  uint64_t p = symbol_at(dr.boundary + 5000 + AIR_AHEAD), start = air_of(p) - AIR_AHEAD;
  for (int e = 0; e < ENTRIES; e++) end = send_pair(e, p, FIRST_ID, start + 100, start + 300);
  cmd_read(tb_cycle_of(end + QUIET), CQM_REG_BUF_STATUS);

  /* The pulse, and the local time it lands on */
  uint64_t pulse = 0, local;
  if (short_step) {
    /* Before the releases of p on at least 12 streams, and landing past the seal of p on every stream */
    uint64_t best = 0;
    for (uint64_t t = release_at(0, p) - CQM_LEAD - 1 - SHORT_STEP; t < release_at(11, p); t++) {
      uint64_t near = clearance(t);
      if (clearance(t + 1 + SHORT_STEP) < near) near = clearance(t + 1 + SHORT_STEP);
      if (near > best) {
        best = near;
        pulse = t;
      }
    }
    if (best < NEAR_CLEAR) dpi_error("scenario: no short step clear of the releases");
    local = pulse + 1 + SHORT_STEP;
  } else {
    pulse = end + QUIET + MESSAGE_MARGIN;
    while (clearance(pulse) < PULSE_CLEAR) pulse += 97;
    local = air_of(p + 16) - dr.window[W_MAX_UP] + 200;
    while (clearance(local) < PULSE_CLEAR ||
           clearance(local + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP) < EDGE_CLEAR)
      local += 97;
  }
  uint64_t edge = local + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP;
  if (clearance(edge) < EDGE_CLEAR) dpi_error("scenario: a release near the restart edge");

  /* Symbols passed over, from the first not released at the pulse up to the restart */
  uint32_t missed = 0, passed_p = 0;
  for (int e = 0; e < ENTRIES; e++) {
    uint64_t first = unreleased_after(e, pulse), restart = unreleased_after(e, edge - 1);
    missed += (uint32_t)(restart - first);
    passed_p += first <= p;
  }
  if (passed_p < ENTRIES * 3 / 4 || release_at(0, p) > local + (short_step ? CQM_LEAD : 0))
    dpi_error("scenario: the step passes over p on %u streams", passed_p);
  step_local_time(tb_cycle_of(pulse), (int64_t)(local - pulse - 1));
  cmd_read(tb_cycle_of(pulse) + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(tb_cycle_of(pulse) + 303, CQM_REG_TIME_STEP_HI);

  /* Symbol p + 16 back to back on every entry */
  uint64_t from = local + 300;
  if (from + dr.window[W_MAX_UP] < air_of(p + 16) + 100) from = air_of(p + 16) - dr.window[W_MAX_UP] + 100;
  for (int e = 0; e < ENTRIES; e++) {
    end = send_pair(e, p + 16, SECTION, from, from);
    if (release_at(e, p + 16) > last_release) last_release = release_at(e, p + 16);
  }
  cmd_read(tb_cycle_of(end + QUIET), CQM_REG_BUF_STATUS);

  for (int e = 0; e < ENTRIES; e++) {
    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, code_of(e), CQM_ONTIME), 2, 2);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, code_of(e), CQM_ONTIME), 2, 2);
  }
  static const int zero[8] = {CQM_CTX_BUSY, CQM_REL_LATE,   CQM_DL_EXHAUST, CQM_CTX_SEALED,
                              CQM_ROW_STALE, CQM_UP_NOMATCH, CQM_UP_DUP_PRB, CQM_ROW_OVERLAP};
  for (int i = 0; i < 8; i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), missed, missed);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 1, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
  fprintf(stdout,
          "scenario: symbol %llu held on %d entries, pulse at local %llu, step of %lld cycles, p passed over on %u "
          "streams, %u symbols passed over, p + 16 from %llu\n",
          (unsigned long long)p, ENTRIES, (unsigned long long)pulse, (long long)(local - pulse - 1), passed_p,
          missed, (unsigned long long)from);
}

/* TEST LIST */
static const test_case_t fwd_tests[] = {
    {"step_fwd_busy", test_step_fwd_busy},
};

int run_scenario_fwd(const char *name) { return run_named(fwd_tests, sizeof(fwd_tests) / sizeof(fwd_tests[0]), name); }
