#include <stdio.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define LATENCY 1000
#define SECTION_ID 5
#define BEAM 321
#define AIR_AFTER_ENABLE 24000 /* air time of symbol j after W */
#define FIRST_AIR_AFTER 16000  /* j is the first symbol at least this far after W */
#define STEP_AT 30             /* first cycle of the new local time, counted from W */
#define BEAT_WITHOUT_STEP 60
#define DATA_AHEAD 6000

static const uint64_t window_cycles[3] = {4000, 25000, 6000};

typedef struct {
  int64_t step;  /* cycles, 0 for none */
  int64_t stamp; /* C-plane SOF timestamp, counted from W */
  int enabled;   /* the stamp is not before the stream's first enabled cycle */
} stamp_case_t;

/* TEST CASE */
/* The enabling write of STREAM_DL[{0,2}] has its access phase at W. C-plane for symbol j, stamped near W, is
   presented to the MAC port from the second cycle of the new local time of a step that takes effect at W + 30,
   or from W + 60 without a step, and the U-plane for j comes on time later. A stamp before W + 1 counts CORRUPT and stores
   nothing, so the U-plane counts UP_NOMATCH and j goes out as zeros with beamId 0. */
static void run_case(const stamp_case_t *k) {
  uint32_t ns[3];
  for (int i = 0; i < 3; i++) ns[i] = ns_for_cycles(window_cycles[i]);
  plan(LATENCY, ns);
  dr.static_comp = 1;
  start(0);
  cmd_write(tb_cycle_of(dr.boundary + 1000), CQM_REG_STREAM_DL + 4 * STREAM, PRBS);

  /* j and W, with no longer cyclic prefix among the three symbols before j */
  uint64_t j = symbol_at(dr.boundary + 60000);
  while (j % 28 < 4) j++;
  uint64_t w = air_of(j) - AIR_AFTER_ENABLE;
  if (air_of(j - 1) >= w + FIRST_AIR_AFTER) dpi_error("scenario: j is not the first symbol after W + 16,000");
  if (release_near(w + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) dpi_error("scenario: a release near the first edge");
  enable_at(tb_cycle_of(w) - 1);

  /* C-plane held at the MAC across the step */
  uint64_t pulse = tb_cycle_of(w + STEP_AT - 1);
  queue_control_part(j, SECTION_ID, 0, PRBS, BEAM, w + (uint64_t)k->stamp);
  present_last_from(k->step ? pulse + 2 : tb_cycle_of(w + BEAT_WITHOUT_STEP));
  uint64_t local = w + STEP_AT;
  if (k->step) {
    local = step_to(w + STEP_AT - 1, clear_landing(w + STEP_AT + (uint64_t)k->step));
    if (release_of(j) < local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + EDGE_CLEAR)
      dpi_error("scenario: j before the first release after the step");

    /* The stream held no data and no row before the step, so no seal it passes over can meet a later message */
    dr.quiet_until = local + MESSAGE_MARGIN;
  }

  /* U-plane for j */
  queue_data_part(j, SECTION_ID, 0, PRBS, air_of(j) - DATA_AHEAD);
  send_queued();

  /* Verdicts, and j as the stamp decides */
  uint32_t enabled = (uint32_t)k->enabled;
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_ONTIME), enabled, enabled);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_CORRUPT), !enabled, !enabled);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, STREAM, CQM_ONTIME), 1, 1);
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), !enabled, !enabled);
  static const int zero[7] = {CQM_ROW_STALE, CQM_ROW_OVERLAP, CQM_UP_RANGE, CQM_UP_DUP_PRB,
                              CQM_CTX_BUSY,  CQM_CTX_SEALED,  CQM_REL_LATE};
  for (int i = 0; i < 7; i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  cmd_expect_symbol(STREAM, air_of(j), enabled ? BEAM : 0, !enabled);
  cmd_read_counters(tb_cycle_of(release_of(j) + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300));
  fprintf(stdout,
          "scenario: enable at W = %llu, C-plane for symbol %llu stamped %lld cycles from W, step of %lld cycles "
          "at W + %d, U-plane at %llu, j expected %s\n",
          (unsigned long long)w, (unsigned long long)j, (long long)k->stamp,
          (long long)(local - w - STEP_AT), STEP_AT, (unsigned long long)(air_of(j) - DATA_AHEAD),
          enabled ? "with data" : "as zeros");
}

/* TESTS */
/* Forward steps of 600 and 12,000 cycles, C-plane stamped at W - 5 */
static void test_cp_enable_step(void) {
  stamp_case_t k = {sc.seed % 2 ? 600 : 12000, -5, 0};
  run_case(&k);
}

/* Backward steps of 1,000 and 6,000 cycles, C-plane stamped at W - 5 */
static void test_cp_enable_step_back(void) {
  stamp_case_t k = {sc.seed % 2 ? -1000 : -6000, -5, 0};
  run_case(&k);
}

/* No step, C-plane stamped at W - 5, and on seed 2 at W, the last cycle before the stream counts as enabled */
static void test_cp_enable_no_step(void) {
  stamp_case_t k = {0, sc.seed % 2 ? -5 : 0, 0};
  run_case(&k);
}

/* Forward steps as above, C-plane stamped at W + 5, and on seed 2 at W + 1, the first enabled cycle */
static void test_cp_enable_after_step(void) {
  stamp_case_t k = {sc.seed % 2 ? 600 : 12000, sc.seed % 2 ? 5 : 1, 1};
  run_case(&k);
}

/* TEST LIST */
static const test_case_t stamp_tests[] = {
    {"cp_enable_step", test_cp_enable_step},
    {"cp_enable_step_back", test_cp_enable_step_back},
    {"cp_enable_no_step", test_cp_enable_no_step},
    {"cp_enable_after_step", test_cp_enable_after_step},
};

int run_scenario_stamp(const char *name) {
  reset_queue();
  return run_named(stamp_tests, sizeof(stamp_tests) / sizeof(stamp_tests[0]), name);
}
