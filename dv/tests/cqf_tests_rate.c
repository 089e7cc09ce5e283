#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define EAXC_FIRST 0x0011 /* entry n carries 0x0011 + n, as the shared SEQ_ID numbering expects */

enum { MIN_UP, MAX_UP, CP_ADV };

/* PLAN */
static struct {
  uint32_t entry[CQM_ENTRIES]; /* EAXC_DL words, 0 for none */
  int prbs[CQM_STREAMS];
  uint32_t latency[CQM_STREAMS];
  uint64_t window[7]; /* cycles */
} plan;

typedef struct {
  int id, start_prb, num_prb;
} piece_t;

static uint32_t draw(void) { return odu_random(&sc.random); }

static void use_stream(int entry, int mu, int prbs, uint32_t latency, int up_comp, uint8_t static_comp) {
  plan.entry[entry] = (uint32_t)(EAXC_FIRST + entry) | 1u << 16 | 1u << (17 + mu) | (uint32_t)mu << 20 |
                      (uint32_t)up_comp << 22 | (uint32_t)static_comp << 24;
  plan.prbs[entry << 2 | mu] = prbs;
  plan.latency[entry << 2 | mu] = latency;
}

/* TIME */
typedef struct {
  uint64_t frames; /* frame count */
  int subframe, n; /* n counted within the subframe */
  uint64_t air;
} symbol_t;

/* Symbols of one numerology counted from the epoch */
static symbol_t symbol_at(int mu, uint64_t index) {
  uint64_t per_subframe = 14u << mu, subframes = index / per_subframe;
  symbol_t y;
  y.frames = subframes / 10;
  y.subframe = (int)(subframes % 10);
  y.n = (int)(index % per_subframe);
  y.air = epoch + subframes * CQM_CYCLES_PER_SUBFRAME + symbol_offset(mu, y.n);
  return y;
}

/* The first symbol whose air time is at or after t */
static uint64_t index_from(int mu, uint64_t t) {
  uint64_t index = (t - epoch) / CQM_CYCLES_PER_SUBFRAME * (14u << mu);
  while (symbol_at(mu, index).air < t) index++;
  return index;
}

static uint64_t release_of(int s, uint64_t index) { return symbol_at(s & 3, index).air - plan.latency[s]; }

/* Every latency moves up together until no first release falls where the derivation leaves it open */
static void clear_first_release(void) {
  uint64_t low = sc.t0 + CQM_FIRST_RELEASE_GAP - 32, high = low + CQM_DERIVE_CYCLES + 64;
  for (int tries = 0, s = 0; s < CQM_STREAMS; s++) {
    if (!plan.prbs[s]) continue;
    uint64_t first = release_of(s, index_from(s & 3, low + plan.latency[s]));
    if (first >= high) continue;
    for (int t = 0; t < CQM_STREAMS; t++) plan.latency[t] += (uint32_t)(first - low + 1);
    if (++tries == 16) dpi_error("scenario: no latency clear of the first release");
    s = -1;
  }
}

/* SET-UP */
static void rate_setup(const uint32_t *window_ns, const char *prefs) {
  uint64_t c = begin_setup(SETUP_CYCLE, 0);
  for (int i = 0; i < 7; i++) plan.window[i] = cqm_ns_to_cycles(window_ns[i]);
  clear_first_release();
  for (int n = 0; n < CQM_ENTRIES; n++)
    if (plan.entry[n]) cmd_write(c++, CQM_REG_EAXC_DL + 4 * n, plan.entry[n]);
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!plan.prbs[s]) continue;
    cmd_write(c++, CQM_REG_LATENCY_DL + 4 * s, plan.latency[s]);
    cmd_apb(c++, CQM_REG_STREAM_DL + 4 * s, 1, (uint32_t)plan.prbs[s] | 1u << 31, 0xF, APB_TAKEN);
  }

  /* Each access holds the command thread for about four cycles, and the ToD word leads the pulse */
  if (SETUP_CYCLE + 4 * (c + 2 - SETUP_CYCLE) + CQM_TOD_LEAD + 20 > sc.pps_cycle)
    dpi_error("scenario: set-up writes reach the first 1PPS");
  start_time(c);
  write_window_set(sc.pps_cycle + 400, window_ns);
  cmd_read(tb_cycle_of(boundary) + 200, CQM_REG_WIN_CTRL);
  snprintf(sc.dissector_prefs, sizeof(sc.dissector_prefs), "%s", prefs);
}

/* FRAMES */
static void queue_control(int entry, symbol_t y, const piece_t *pieces, int count, int num_symbol,
                          uint64_t arrival) {
  odu_frame_t frame;
  odu_cplane_t c;
  odu_header_t h = header_for(2, 0, entry, (uint16_t)(EAXC_FIRST + entry));
  cplane_begin(&c, 1, y.frames, y.subframe, y.n / 14, y.n % 14, 1);
  c.comp_hdr = 0x91;
  for (int i = 0; i < count; i++)
    cplane_add(&c, pieces[i].id, pieces[i].start_prb, pieces[i].num_prb, num_symbol, 1 + (int)(draw() % 32767));
  cplane_message(&frame, &h, &c);
  send_frame(arrival, &frame, 0, 0);
}

/* Sections carry udCompHdr when the entry's UP_COMP is set, and the payload is random in that format */
static void queue_data(int entry, symbol_t y, const piece_t *pieces, int count, uint8_t comp, uint64_t arrival) {
  static uint8_t payload[ODU_MAX_SECTIONS][CQM_MAX_PRB * 48];
  odu_frame_t frame;
  odu_uplane_t u;
  odu_header_t h = header_for(0, 1, entry, (uint16_t)(EAXC_FIRST + entry));
  int with_header = (int)(plan.entry[entry] >> 22 & 1);
  uplane_begin(&u, 1, y.frames, y.subframe, y.n / 14, y.n % 14);
  for (int i = 0; i < count; i++) {
    odu_fill_prbs(payload[i], pieces[i].num_prb, comp, &sc.random);
    uplane_add(&u, pieces[i].id, pieces[i].start_prb, pieces[i].num_prb, with_header, comp, payload[i]);
  }
  uplane_message(&frame, &h, &u);
  send_frame(arrival, &frame, 0, 0);
}

/* One section over the whole carrier of stream s, its C-plane message first */
static void queue_whole_symbol(int s, symbol_t y, uint64_t control_at, uint64_t data_at) {
  piece_t whole = {1, 0, plan.prbs[s]};
  queue_control(s >> 2, y, &whole, 1, 1, control_at);
  queue_data(s >> 2, y, &whole, 1, 0x91, data_at);
}

static void expect_ontime(int plane, int s, uint32_t count) {
  cmd_target(CQM_COUNTER(plane, s, CQM_ONTIME), count, count);
}

static void expect_none(int id) { cmd_target(CQM_GLOBAL(id), 0, 0); }

/* TEST: SINGLE-SECTION U-PLANE FRAMES BACK TO BACK AT LINE RATE */
#define SINGLE_ENTRIES 8
#define SINGLE_SECTIONS 48 /* per stream and symbol, clear of the context's 64 descriptors */
#define SINGLE_BURSTS 2

static void test_up_single_frames(void) {
  static const uint32_t windows[7] = {25000, 125000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                      NS_TA3_MIN, NS_TA3_MAX};
  int narrow = sc.seed % 2; /* 1-PRB sections at 8-bit BFP (60-byte frames), else 3 PRBs at 9 bits */
  int width = narrow ? 8 : 9, prbs = narrow ? 1 : 3;
  uint8_t comp = (uint8_t)(width << 4 | 1);
  char prefs[256];
  memset(&plan, 0, sizeof(plan));
  for (int n = 0; n < SINGLE_ENTRIES; n++)
    use_stream(n, 1, CQM_MAX_PRB, 2000 + 3 * CQM_MAX_PRB * (uint32_t)(SINGLE_ENTRIES - 1 - n), 0, comp);
  snprintf(prefs, sizeof(prefs),
           "oran_fh_cus.oran.ud_comp_hdr_down:FALSE\n"
           "oran_fh_cus.oran.ud_comp_down:Block Floating Point Compression\n"
           "oran_fh_cus.oran.iq_bitwidth_down:%d\n",
           width);
  rate_setup(windows, prefs);

  /* Two symbols of one slot per burst, the burst opening on the second symbol's early edge */
  uint64_t index = index_from(1, boundary + plan.window[MAX_UP] + plan.window[CP_ADV] + 20000);
  int frames = 0;
  for (int burst = 0; burst < SINGLE_BURSTS; burst++, index += 28) {
    while (symbol_at(1, index).n % 14 > 12) index++;
    symbol_t y[2] = {symbol_at(1, index), symbol_at(1, index + 1)};
    piece_t whole = {1, 0, CQM_MAX_PRB};
    for (int n = 0; n < SINGLE_ENTRIES; n++)
      queue_control(n, y[0], &whole, 1, 2, y[0].air - plan.window[MAX_UP] - plan.window[CP_ADV] + 1000);

    /* The first burst takes the entries in turn, the second each entry's sections in a row */
    int offset[SINGLE_ENTRIES][2];
    for (int n = 0; n < SINGLE_ENTRIES; n++)
      for (int k = 0; k < 2; k++) offset[n][k] = (int)(draw() % 5);
    uint64_t start = y[1].air - plan.window[MAX_UP] + 500;
    for (int i = 0; i < SINGLE_ENTRIES * 2 * SINGLE_SECTIONS; i++) {
      int section = burst ? i % SINGLE_SECTIONS : i / (2 * SINGLE_ENTRIES);
      int n = burst ? i / (2 * SINGLE_SECTIONS) : i % SINGLE_ENTRIES;
      int k = burst ? i / SINGLE_SECTIONS % 2 : i / SINGLE_ENTRIES % 2;
      piece_t piece = {1, 5 * section + offset[n][k], prbs};
      queue_data(n, y[k], &piece, 1, comp, start);
      frames++;
    }
    flush(0);
    if (last_arrival > y[0].air - plan.window[MIN_UP])
      dpi_error("scenario: burst %d ends at %llu, past the late edge", burst, (unsigned long long)last_arrival);
    fprintf(stdout, "scenario: burst %d from %llu to %llu\n", burst, (unsigned long long)start,
            (unsigned long long)last_arrival);
  }

  for (int n = 0; n < SINGLE_ENTRIES; n++)
    expect_ontime(CQM_PLANE_DLU, n << 2 | 1, SINGLE_BURSTS * 2 * SINGLE_SECTIONS);
  expect_none(CQM_OVERFLOW);
  expect_none(CQM_ABORT);
  expect_none(CQM_DL_DESC);
  expect_none(CQM_UP_NOMATCH);
  finish(symbol_at(1, index).air + 20000);
  fprintf(stdout, "scenario: %d frames of %d-PRB sections at %d-bit BFP\n", frames, prbs, width);
}

/* TEST: C-PLANE MESSAGES OF ONE FULL ROW EACH, BACK TO BACK, THEN THEIR U-PLANE */
#define ROW_ENTRIES 8
#define ROW_ROUNDS 2

static void test_cp_full_rows(void) {
  static const uint32_t windows[7] = {25000, 100000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                      NS_TA3_MIN, NS_TA3_MAX};
  piece_t row[ROW_ENTRIES][CQM_ROW_ENTRIES];
  memset(&plan, 0, sizeof(plan));
  for (int n = 0; n < ROW_ENTRIES; n++)
    use_stream(n, 1, CQM_MAX_PRB, 2000 + 3 * CQM_MAX_PRB * (uint32_t)(ROW_ENTRIES - 1 - n), 1, 0);
  rate_setup(windows, uncompressed_prefs);

  uint64_t index = index_from(1, boundary + plan.window[MAX_UP] + plan.window[CP_ADV] + 20000);
  for (int round = 0; round < ROW_ROUNDS; round++, index += 28) {
    while (symbol_at(1, index).n % 14 != 0) index++;
    symbol_t y = symbol_at(1, index);
    uint64_t start = symbol_at(1, index + 1).air - plan.window[MAX_UP] + 200;

    /* 32 sections of 2 to 8 PRBs side by side over 2 to 14 symbols from y on, listed in PRB order in the
       first round and in reverse in the second, with sectionIds scattered */
    for (int n = 0; n < ROW_ENTRIES; n++) {
      int prb = (int)(draw() % 17);
      for (int i = 0; i < CQM_ROW_ENTRIES; i++) {
        piece_t *p = &row[n][round ? CQM_ROW_ENTRIES - 1 - i : i];
        p->id = 1 + (7 * i + n) % CQM_ROW_ENTRIES + 32 * round;
        p->start_prb = prb;
        p->num_prb = 2 + (int)(draw() % 7);
        prb += p->num_prb;
      }
      queue_control(n, y, row[n], CQM_ROW_ENTRIES, 2 + (int)(draw() % 13), start);
    }
    for (int k = 0; k < 2; k++)
      for (int n = 0; n < ROW_ENTRIES; n++)
        queue_data(n, symbol_at(1, index + (uint64_t)k), row[n], CQM_ROW_ENTRIES, 0x91, start);
    flush(0);
    if (last_arrival > y.air - plan.window[MIN_UP])
      dpi_error("scenario: round %d ends at %llu, past the late edge", round, (unsigned long long)last_arrival);
    fprintf(stdout, "scenario: round %d from %llu to %llu\n", round, (unsigned long long)start,
            (unsigned long long)last_arrival);
  }

  for (int n = 0; n < ROW_ENTRIES; n++) {
    expect_ontime(CQM_PLANE_DLC, n << 2 | 1, ROW_ROUNDS);
    expect_ontime(CQM_PLANE_DLU, n << 2 | 1, 2 * ROW_ROUNDS);
  }
  expect_none(CQM_OVERFLOW);
  expect_none(CQM_ABORT);
  expect_none(CQM_ROW_FULL);
  expect_none(CQM_ROW_OVERLAP);
  expect_none(CQM_UP_NOMATCH);
  expect_none(CQM_UP_RANGE);
  finish(symbol_at(1, index).air + 20000);
}

/* The 15 kHz symbol of the first stall. Each seed moves it on by one, so the long symbols of a subframe meet
   other variants. */
static uint64_t first_stall(void) {
  return index_from(0, boundary + plan.window[MAX_UP] + plan.window[CP_ADV] + 20000) + (uint64_t)(sc.seed - 1);
}

/* TEST: A 60 KHZ SYMBOL MISSED BEHIND A STALL, WITH A 30 KHZ SYMBOL RELEASED BEFORE THE NEXT ONE */
#define BETWEEN_LEAD 100 /* X is released this long before A */
#define BETWEEN_REACH 4  /* the port frees from this many cycles before the end of A's window to as many after */

static void test_rel_missed_between(void) {
  static const uint32_t windows[7] = {30000, 120000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                      NS_TA3_MIN, NS_TA3_MAX};
  static const int beats_left[2] = {3, 8};
  const int a = 2, s = 1 << 2 | 1, x = 2 << 2, x_beats = 3 * 24;
  const uint32_t length = cqm_symbol_length(2);

  /* S and A' share an air time with X, S ends as A' starts, and X ends BETWEEN_LEAD - 72 before A */
  memset(&plan, 0, sizeof(plan));
  use_stream(0, 2, CQM_MAX_PRB, 2000, 1, 0);
  use_stream(1, 1, CQM_MIN_DL_PRB, 2000 + 3 * CQM_MIN_DL_PRB, 1, 0);
  use_stream(2, 0, x_beats / 3, 2000 + BETWEEN_LEAD + length, 1, 0);
  rate_setup(windows, uncompressed_prefs);

  uint64_t j = first_stall();
  int variants = 0;
  for (int late = -BETWEEN_REACH; late <= BETWEEN_REACH; late++) {
    for (int b = 0; b < 2; b++, j += 2, variants++) {
      uint64_t r = release_of(a, 4 * j - 1);
      if (release_of(x, j) != r - BETWEEN_LEAD || release_of(s, 2 * j) != r + length - 3 * CQM_MIN_DL_PRB ||
          release_of(a, 4 * j) != r + length)
        dpi_error("scenario: releases of variant %d are not where the test needs them", variants);

      /* X stalls with beats_left[b] beats to go and frees the port late cycles after A's window ends */
      uint64_t cycle = tb_cycle_of(r);
      cmd_bf_ready(cycle - BETWEEN_LEAD + (uint64_t)(x_beats - beats_left[b]), 0);
      cmd_bf_ready(cycle + length + (uint64_t)(int64_t)late - (uint64_t)beats_left[b], 100);

      /* Data for X, A, S and A', all of it in before the stall */
      symbol_t shared = symbol_at(2, 4 * j);
      uint64_t data_at = shared.air - plan.window[MAX_UP] + 1000;
      queue_whole_symbol(x, symbol_at(0, j), data_at - 3000, data_at);
      queue_whole_symbol(a, symbol_at(2, 4 * j - 1), data_at - 3000, data_at);
      queue_whole_symbol(s, symbol_at(1, 2 * j), data_at - 3000, data_at);
      queue_whole_symbol(a, shared, data_at - 3000, data_at);
    }
  }
  flush(0);
  expect_ontime(CQM_PLANE_DLU, a, 2 * (uint32_t)variants);
  expect_ontime(CQM_PLANE_DLU, s, (uint32_t)variants);
  expect_ontime(CQM_PLANE_DLU, x, (uint32_t)variants);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 1, (uint32_t)variants);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 2 * (uint32_t)variants, 3 * (uint32_t)variants);
  finish(symbol_at(0, j).air + 40000);
  fprintf(stdout, "scenario: %d stalls, the port freed from %d to %d cycles past the end of A's window\n", variants,
          -BETWEEN_REACH, BETWEEN_REACH);
}

/* TEST: A 20 US STALL ON A 15 KHZ SYMBOL WITH 30 AND 60 KHZ SYMBOLS RELEASED RIGHT AFTER IT */
#define MIXED_P_LEAD 1062 /* P is released this long before Q, so a 20 us stall ends near Q's window end */
#define MIXED_M_LEAD 150  /* and M this long before Q, after P has ended */

static void test_rel_stall_mixed(void) {
  static const uint32_t windows[7] = {20000, 120000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                      NS_TA3_MIN, NS_TA3_MAX};
  static const int beats_left[2] = {1, 6};
  const int q = 2, p = 1 << 2, m = 2 << 2 | 1, p_beats = 3 * CQM_MAX_PRB, m_beats = 3 * 24;
  const uint32_t length = cqm_symbol_length(2);

  /* The port frees this far from the end of Q's window: around the last cycle at which Q can still follow M,
     around the window's end, and later */
  const int ends[] = {-m_beats - 2, -m_beats - 1, -m_beats, -m_beats + 1, -m_beats + 2, -1, 0, 1, 300};
  const int count = (int)(sizeof(ends) / sizeof(ends[0]));

  memset(&plan, 0, sizeof(plan));
  use_stream(0, 2, CQM_MAX_PRB, 2000, 1, 0);
  use_stream(1, 0, CQM_MAX_PRB, 2000 + MIXED_P_LEAD, 1, 0);
  use_stream(2, 1, m_beats / 3, 2000 + MIXED_M_LEAD, 1, 0);
  rate_setup(windows, uncompressed_prefs);

  uint64_t j = first_stall();
  int variants = 0;
  for (int e = 0; e < count; e++) {
    for (int b = 0; b < 2; b++, j += 2, variants++) {
      uint64_t r = release_of(q, 4 * j);
      if (release_of(p, j) != r - MIXED_P_LEAD || release_of(m, 2 * j) != r - MIXED_M_LEAD)
        dpi_error("scenario: releases of variant %d are not where the test needs them", variants);

      /* P stalls with beats_left[b] beats to go, for about 20 us */
      uint64_t cycle = tb_cycle_of(r);
      cmd_bf_ready(cycle - MIXED_P_LEAD + (uint64_t)(p_beats - beats_left[b]), 0);
      cmd_bf_ready(cycle + length + (uint64_t)(int64_t)ends[e] - (uint64_t)beats_left[b], 100);

      /* Data for P, then M and Q of its air time, Q after it and the next M, all of it in before the stall */
      symbol_t last = symbol_at(1, 2 * j + 1);
      uint64_t data_at = last.air - plan.window[MAX_UP] + 1000;
      queue_whole_symbol(p, symbol_at(0, j), data_at - 3000, data_at);
      queue_whole_symbol(m, symbol_at(1, 2 * j), data_at - 3000, data_at);
      queue_whole_symbol(q, symbol_at(2, 4 * j), data_at - 3000, data_at);
      queue_whole_symbol(q, symbol_at(2, 4 * j + 1), data_at - 3000, data_at);
      queue_whole_symbol(m, last, data_at - 3000, data_at);
    }
  }
  flush(0);
  expect_ontime(CQM_PLANE_DLU, p, (uint32_t)variants);
  expect_ontime(CQM_PLANE_DLU, m, 2 * (uint32_t)variants);
  expect_ontime(CQM_PLANE_DLU, q, 2 * (uint32_t)variants);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 1, 2 * (uint32_t)variants);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), (uint32_t)variants, 4 * (uint32_t)variants);
  finish(symbol_at(0, j).air + 40000);
  fprintf(stdout, "scenario: %d stalls of P, the port freed from %d to %d cycles past the end of Q's window\n",
          variants, ends[0], ends[count - 1]);
}

/* TEST LIST */
static const test_case_t rate_tests[] = {
    {"up_single_frames", test_up_single_frames},
    {"cp_full_rows", test_cp_full_rows},
    {"rel_missed_between", test_rel_missed_between},
    {"rel_stall_mixed", test_rel_stall_mixed},
};

int run_scenario_rate(const char *name) {
  return run_named(rate_tests, sizeof(rate_tests) / sizeof(rate_tests[0]), name);
}
