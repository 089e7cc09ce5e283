#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define PRB_BYTES 28        /* a PRB at 9-bit BFP */
#define SPLIT_PRBS 13       /* PRBs per section of a message over the wide carrier */
#define EXTENSION_WORDS 255 /* the longest extension of an 8-bit extLen */
#define FORWARD_STEP 40000

/* BUILDERS */
/* U-plane for the whole carrier of symbol n, one section per SPLIT_PRBS PRBs, so that its fragments reach the
   buffer over the whole frame */
static void queue_data_split(uint64_t n, uint64_t arrival) {
  static uint8_t payload[MAX_PRBS * PRB_BYTES];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, EAXC);
  uplane_begin(&u, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14));
  odu_fill_prbs(payload, dr.prbs, COMP, &sc.random);
  for (int first = 0; first < dr.prbs; first += SPLIT_PRBS) {
    int count = dr.prbs - first < SPLIT_PRBS ? dr.prbs - first : SPLIT_PRBS;
    uplane_add(&u, SECTION, first, count, 1, COMP, payload + first * PRB_BYTES);
  }
  uplane_message(&frame, &h, &u);
  queue_frame(arrival, &frame);
  dr.data++;
}

/* C-plane for symbol n alone in two sections of half the carrier, each with four extensions of the longest
   length, so that the message ends about 1,300 cycles after it arrives */
static void queue_control_long(uint64_t n, int id, int beam, uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = ecpri_header(2, EAXC);
  int half = dr.prbs / 2;
  cplane_begin(&c, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14), 1);
  c.comp_hdr = COMP;
  for (int k = 0; k < 2; k++) {
    odu_csection_t *section = cplane_add(&c, id + k, k * half, k ? dr.prbs - half : half, 1, beam + k);
    section->num_ext = ODU_MAX_EXT;
    for (int e = 0; e < ODU_MAX_EXT; e++) section->ext_words[e] = EXTENSION_WORDS;
  }
  cplane_message(&frame, &h, &c);
  queue_frame(arrival, &frame);
  dr.control++;
}

/* U-plane for symbol n whose sections each cover no PRB (numPrbu 0 from the carrier's end). It is short on the
   wire but costs the matching stage 3 cycles a section. The dissector reads numPrbu 0 as the rest of the
   carrier, so the section fields are not held to it. */
static void queue_empty_sections(uint64_t n, uint64_t arrival) {
  static const char *const keys[3] = {"oran_fh_cus.sectionId", "oran_fh_cus.startPrbu", "oran_fh_cus.numPrbu"};
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = ecpri_header(0, EAXC);
  uplane_begin(&u, 1, n / FRAME_SYMBOLS, (int)(n / SUBFRAME_SYMBOLS % 10), (int)(n % SUBFRAME_SYMBOLS / 14),
               (int)(n % 14));
  for (int k = 0; k < ODU_MAX_SECTIONS; k++) uplane_add(&u, SECTION, dr.prbs, 0, 1, COMP, NULL);
  uplane_message(&frame, &h, &u);
  drop_belief_fields(&frame, keys, 3);
  queue_frame(arrival, &frame);
}

/* CHECKS */
/* BUF_STATUS shows no block in use and the counters that a held context or a row live again would raise read
   zero, checked on the design directly */
static void expect_idle(uint64_t local) {
  static const int zero[3] = {CQM_CTX_BUSY, CQM_ROW_STALE, CQM_ROW_OVERLAP};
  uint64_t cycle = tb_cycle_of(local);
  cmd_apb(cycle, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
  for (int i = 0; i < 3; i++)
    cmd_apb(cycle + 1 + (uint64_t)i, CQM_REG_COUNTER + 4 * CQM_GLOBAL(zero[i]), 0, 0, 0xFFFFFFFFu, APB_BITS_CLEAR);
}

/* The local time by which the credit of symbol n has been taken back without a later fragment */
static uint64_t credit_back(uint64_t n) { return release_of(n) + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 400; }

/* TEST: A MESSAGE STAMPED BEFORE A FORWARD STEP THAT PASSES OVER ITS SYMBOL'S SEAL */
/* The message arrives near its late edge and 150 cycles before a step of 40,000 cycles, which passes over the
   seal of its symbol N, and is still arriving when the restart seals and frees N's context and row. On seed 1
   it is U-plane over 273 PRBs in 21 sections, so that most of its fragments reach the buffer after the free.
   On seed 2 it is C-plane for symbol 13 of N's slot, made long by its extensions, which ends about 1,150
   cycles after the pulse. Two PRBs of symbol N + 16 then come, and on seed 2 two of the first symbol of the slot
   four after N's, which shares N's row, as well. */
static void test_leak_step_flight(void) {
  static const uint32_t windows[3] = {8000, 50863, 611};
  int control = sc.seed % 2 == 0;
  plan(1000, windows);
  dr.prbs = MAX_PRBS;
  start(1);
  uint64_t late = control ? dr.window[W_MIN_UP] + dr.window[W_TCP_ADV] : dr.window[W_MIN_UP];

  /* N, and the row of its slot live before the step */
  uint64_t n = released_from(dr.boundary + 60000);
  while (control ? n % 14 != 13 : n % 14 > 11) n++;
  queue_control(n - control, 1, 200, air_of(n - control) - 20000);
  uint64_t arrival = air_of(n) - late - 200;
  if (control)
    queue_control_long(n, SECTION + 1, 202, arrival);
  else
    queue_data_split(n, arrival);
  send_queued();

  /* The step, with N's seal 2,048 cycles or more ahead of the pulse */
  uint64_t pulse = arrival + 150;
  if (release_of(n) - CQM_LEAD < pulse + 2048) dpi_error("scenario: N's seal too close to the pulse");
  dr.across_step = 1;
  uint64_t local = step_to(pulse, clear_landing(pulse + 1 + FORWARD_STEP));
  if (release_of(n) - CQM_LEAD > local) dpi_error("scenario: the step does not pass over N's seal");

  /* N + 16 on N's context, and on seed 2 the first symbol of the slot four after N's */
  uint64_t m = n + 16, last = m;
  queue_control(m, 1, 210, air_of(m) - 22000);
  queue_data_part(m, SECTION, 0, 2, air_of(m) - 20000);
  if (control) {
    uint64_t s = n - 13 + 4 * 14;
    if (row_of(s) != row_of(n)) dpi_error("scenario: slot S does not share N's row");
    queue_control(s, 1, 220, air_of(s) - 22000);
    queue_data_part(s, SECTION, 0, 2, air_of(s) - 20000);
    last = s;
  }
  if (air_of(m) - 22000 < dr.quiet_until) dpi_error("scenario: N + 16 inside the seals of the step");
  send_queued();
  read_blocks_after_frames();
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  finish_reads(release_of(last));
  expect_idle(credit_back(last));
  fprintf(stdout,
          "scenario: %s for symbol %llu (context %d, row %d) at local %llu, step of %lld cycles at %llu, symbol "
          "%llu with data after it%s\n",
          control ? "C-plane" : "U-plane", (unsigned long long)n, context_of(n), row_of(n),
          (unsigned long long)arrival, (long long)(local - pulse - 1), (unsigned long long)pulse,
          (unsigned long long)m, control ? " and the slot four after N's" : "");
}

/* TEST: MESSAGES JUDGED BY A WIDE PREVIOUS SET AND PARSED AFTER THEIR STREAM IS ENABLED */
/* The first set is taken with no downlink stream enabled, so its U-plane early edge of 400,000 cycles is
   within the limits, and a second set with the usual edges takes effect at frame boundary F. The stream is
   enabled 8 cycles after F. C-plane for symbol N, 20 symbols after the first the stream releases, and U-plane
   for PRB 0 of N arrive before F behind a U-plane message of 64 sections that cover no PRB, whose matching
   holds the C-plane insert and the U-plane lookup until after the enable. The stream was disabled when they
   arrived, so they store nothing. N - 16 then comes with its data, on N's context, and N comes again on time
   with the whole carrier. Seed 2 sends the three messages 20 cycles later. */
static void test_leak_enable_early(void) {
  static const uint32_t wide[3] = {8000, 813803, 611};
  static const uint32_t usual[7] = {8000, 50863, 611, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  plan(1000, wide);
  start(0);

  /* The usual set, committed once the wide one is in force, then a step to 150,000 cycles before F */
  uint64_t f = dr.boundary + CQM_CYCLES_PER_FRAME;
  write_window_set(tb_cycle_of(dr.boundary + 2000), usual);
  uint64_t local = step_to(dr.boundary + 20000, f - 150000);
  if (local + CQM_DERIVE_CYCLES + CQM_SEAL_BOUND > f - 5000) dpi_error("scenario: F too close to the step");

  /* N beyond the 16 symbols from the first one released, with its row within the three slots after it */
  uint64_t enable = f + 8, first = released_from(enable + 1 + CQM_FIRST_RELEASE_GAP);
  uint64_t n = first + 20;
  if (n / 14 > first / 14 + 3) dpi_error("scenario: N's slot too far ahead");
  uint64_t backlog = f - (sc.seed % 2 ? 150 : 130);
  queue_empty_sections(n, backlog);
  queue_control(n, 1, 230, backlog + 75);
  queue_data_part(n, SECTION, 0, 1, backlog + 94);
  dr.control--;
  dr.data--;
  send_queued();
  if (air_of(n) - backlog > cqm_ns_to_cycles(wide[W_MAX_UP]) - 1000)
    dpi_error("scenario: N's messages early under the wide set");
  enable_at(tb_cycle_of(enable) - 1);

  /* N - 16 with its data on N's context, then N again on time */
  uint64_t k16 = n - 16;
  queue_control(k16, 1, 232, air_of(k16) - 22000);
  queue_data(k16, air_of(k16) - 20000);
  queue_control(n, 1, 234, air_of(n) - 22000);
  queue_data(n, air_of(n) - 20000);
  if (air_of(k16) - 22000 < enable + 200) dpi_error("scenario: N - 16 before the enable");
  send_queued();
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_ONTIME), (uint32_t)dr.control, (uint32_t)dr.control);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_CORRUPT), 1, 1);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_EARLY), 0, 0);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, STREAM, CQM_EARLY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_DUP_PRB), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_CTX_SEALED), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_OVERFLOW), 0, 0);
  cmd_read_counters(tb_cycle_of(credit_back(n)));
  expect_idle(credit_back(n) + 100);
  fprintf(stdout,
          "scenario: F at local %llu, enable at %llu, first release symbol %llu, N %llu (context %d), messages "
          "for N from %llu\n",
          (unsigned long long)f, (unsigned long long)enable, (unsigned long long)first, (unsigned long long)n,
          context_of(n), (unsigned long long)backlog);
}

/* TEST: MESSAGES AT AIR TIME BEFORE THE FIRST WINDOW SET TAKES EFFECT */
/* Until the first set takes effect at the boundary both sets are zero, so a message is on time only at air
   time. On seed 1, C-plane for symbols V and V + 1 comes at V's air time and U-plane for V + 1 at its own,
   after V + 1's seal, so its fragment is refused as CTX_SEALED. V + 17, on the same context, then comes on time
   under the set. On seed 2, C-plane for symbol 13 of the last slot before the boundary comes at its air time,
   after the release that ends the slot's row, and the first symbol of the slot four later, which shares the
   row, then comes on time with its data. */
static void test_leak_no_window(void) {
  static const uint32_t windows[3] = {8000, 50863, 611};
  int control = sc.seed % 2 == 0;
  plan(1000, windows);
  start(1);
  if (release_near(dr.t0 + CQM_DERIVE_CYCLES / 2 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR))
    dpi_error("scenario: a release near the first-release edge");

  /* V and V + 1 in one slot on seed 1, V at the end of the slot before the boundary on seed 2 */
  uint64_t v = released_from(dr.t0 + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + 2000);
  while (control ? v % 14 != 13 : v % 14 > 12) v++;
  if (air_of(v + 1 - control) + 2000 > dr.boundary) dpi_error("scenario: V + 1 after the boundary");
  uint64_t m = v + 16 + !control, last = m;
  if (control) {
    uint64_t s = v - 13 + 4 * 14;
    queue_control(v, 1, 240, air_of(v));
    queue_control(s, 1, 244, air_of(s) - 22000);
    queue_data_part(s, SECTION, 0, 2, air_of(s) - 20000);
    last = s;
  } else {
    queue_control(v, 2, 240, air_of(v));
    queue_data(v + 1, air_of(v + 1));
  }

  /* The symbol 16 after the one that came at air time */
  queue_control(m, 1, 242, air_of(m) - 22000);
  queue_data_part(m, SECTION, 0, 2, air_of(m) - 20000);
  send_queued();
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_ONTIME), (uint32_t)dr.control, (uint32_t)dr.control);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, STREAM, CQM_ONTIME), (uint32_t)dr.data, (uint32_t)dr.data);
  cmd_target(CQM_GLOBAL(CQM_CTX_SEALED), !control, !control);
  cmd_target(CQM_GLOBAL(CQM_CTX_BUSY), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_DUP_PRB), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_read_counters(tb_cycle_of(credit_back(last)));
  expect_idle(credit_back(last) + 100);
  fprintf(stdout, "scenario: %s for symbol %llu (context %d, row %d) at its air time %llu, released at %llu, symbol "
          "%llu with data after it\n",
          control ? "C-plane" : "U-plane", (unsigned long long)(v + !control), context_of(v + !control),
          row_of(v), (unsigned long long)air_of(v + !control), (unsigned long long)release_of(v + !control),
          (unsigned long long)m);
}

/* TEST LIST */
static const test_case_t leak_tests[] = {
    {"leak_step_flight", test_leak_step_flight},
    {"leak_enable_early", test_leak_enable_early},
    {"leak_no_window", test_leak_no_window},
};

int run_scenario_leak(const char *name) {
  reset_queue();
  return run_named(leak_tests, sizeof(leak_tests) / sizeof(leak_tests[0]), name);
}
