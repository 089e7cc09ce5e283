#include <stdio.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIX_EAXC_BASE 0x0400
#define FIX_UL_DA 0x02DDEEFF0033ull
#define CAPTURE_DELAY 1000
#define CPLANE_LEAD 15000
#define LAUNCH_GRID 1536u
#define LAUNCH_GAP 4096u
#define LAUNCH_PHASE 700u
#define QUIET_RADIO 1308u /* 1,040 cycles of clk_mac */

typedef struct {
  int id, start_prb, num_prb, num_symbol, start_symbol;
} fix_section_t;

/* Frame count, subframe, slot and symbol of a local time at one numerology */
typedef struct {
  uint64_t frame_count;
  int subframe, slot, symbol;
  uint64_t air;
} fix_symbol_t;

static struct {
  int up_comp;
  uint32_t mtu;
  uint32_t ta3_min, ta3_max, t2a_max_cp_ul; /* ns, 0 for the common values */
} fix;

/* Common header of the next C-plane messages, type 1 unless a test sets it */
static struct {
  int type;
  uint8_t frame_structure, filter_index;
  uint16_t time_offset, cp_length;
  uint32_t freq_offset;
} message;

static uint32_t state;
static cqm_capture_t capture;

static uint16_t fix_eaxc(int entry) { return (uint16_t)(FIX_EAXC_BASE + 0x11 * entry); }
static int ns_ta3_min(void) { return (int)(fix.ta3_min ? fix.ta3_min : NS_TA3_MIN); }

/* TIME */
static uint64_t air_of(int mu, uint64_t frame_count, int subframe, int slot, int symbol) {
  return epoch + frame_count * CQM_CYCLES_PER_FRAME + (uint64_t)subframe * CQM_CYCLES_PER_SUBFRAME +
         symbol_offset(mu, slot * 14 + symbol);
}

/* The first symbol that starts at or after t */
static fix_symbol_t symbol_after(int mu, uint64_t t) {
  fix_symbol_t s;
  uint64_t since = t - epoch;
  s.frame_count = since / CQM_CYCLES_PER_FRAME;
  uint64_t in_frame = since % CQM_CYCLES_PER_FRAME;
  s.subframe = (int)(in_frame / CQM_CYCLES_PER_SUBFRAME);
  int n = 0;
  while (n < (14 << mu) && air_of(mu, s.frame_count, s.subframe, n / 14, n % 14) < t) n++;
  if (n == (14 << mu)) {
    n = 0;
    if (++s.subframe == 10) s.subframe = 0, s.frame_count++;
  }
  s.slot = n / 14;
  s.symbol = n % 14;
  s.air = air_of(mu, s.frame_count, s.subframe, s.slot, s.symbol);
  return s;
}

static fix_symbol_t symbol_plus(int mu, fix_symbol_t s, int symbols) {
  int n = s.slot * 14 + s.symbol + symbols;
  while (n >= (14 << mu)) {
    n -= 14 << mu;
    if (++s.subframe == 10) s.subframe = 0, s.frame_count++;
  }
  s.slot = n / 14;
  s.symbol = n % 14;
  s.air = air_of(mu, s.frame_count, s.subframe, s.slot, s.symbol);
  return s;
}

/* SET-UP */
/* Entries and streams only, for a test whose time base is set up elsewhere */
static uint64_t fix_streams(const ul_stream_t *streams, int count, uint64_t c) {
  if (fix.mtu) cmd_write(c++, CQM_REG_UL_MTU, fix.mtu);
  return write_ul_streams(c, streams, count, fix_eaxc, fix.up_comp);
}

static void fix_setup(const ul_stream_t *streams, int count) {
  const uint32_t windows[7] = {NS_T2A_MIN_UP,
                               NS_T2A_MAX_UP,
                               NS_TCP_ADV_DL,
                               NS_T2A_MIN_CP_UL,
                               fix.t2a_max_cp_ul ? fix.t2a_max_cp_ul : NS_T2A_MAX_CP_UL,
                               (uint32_t)ns_ta3_min(),
                               fix.ta3_max ? fix.ta3_max : NS_TA3_MAX};
  start_time(fix_streams(streams, count, begin_setup(SETUP_CYCLE, FIX_UL_DA)));
  write_window_set(sc.pps_cycle + 400, windows);
}

/* MESSAGES AND CAPTURES */
static void fix_cplane(int entry, const fix_symbol_t *at, uint8_t comp, const fix_section_t *sections, int count,
                       uint64_t arrival) {
  odu_header_t h = header_for(2, 2, entry, fix_eaxc(entry));
  odu_cplane_t c;
  odu_frame_t frame;
  cplane_begin(&c, 0, at->frame_count, at->subframe, at->slot, count ? sections[0].start_symbol : 0,
               message.type ? message.type : 1);
  c.frame_structure = message.frame_structure;
  c.time_offset = message.time_offset;
  c.cp_length = message.cp_length;
  c.filter_index = message.filter_index;
  c.comp_hdr = comp;
  for (int i = 0; i < count; i++) {
    odu_csection_t *s = cplane_add(&c, sections[i].id, sections[i].start_prb, sections[i].num_prb,
                                   sections[i].num_symbol, 100 + sections[i].id);
    s->sym_inc = (uint8_t)(i && sections[i].start_symbol != sections[i - 1].start_symbol);
    s->freq_offset = message.freq_offset + 1000u * (uint32_t)i;
  }
  cplane_message(&frame, &h, &c);
  send_frame(arrival, &frame, 0, 0);
}

/* One section over the whole slot and carrier */
static void slot_cplane(int entry, int num_prb, fix_symbol_t slot, uint64_t arrival) {
  const fix_section_t all = {1 + entry, 0, num_prb, 14, 0};
  slot.symbol = 0;
  fix_cplane(entry, &slot, 0x91, &all, 1, arrival);
}

static void fix_capture(int port, int stream, const fix_symbol_t *at, int first_prb, int count, uint64_t not_before) {
  cqm_capture_t run;
  memset(&capture, 0, sizeof(capture));
  capture.port = port;
  capture.stream = stream;
  capture.frame = (int)(at->frame_count & 0xFF);
  capture.subframe = at->subframe;
  capture.slot = at->slot;
  capture.symbol = at->symbol;
  capture_fill(&run, first_prb, count, &state);
  capture.prbs = count;
  memcpy(capture.prb, run.prb, sizeof(run.prb[0]) * (size_t)count);
  memcpy(capture.iq, run.iq, sizeof(run.iq[0]) * (size_t)count);
  cmd_capture(not_before, &capture, 0);
}

/* A DM_START write whose one-step launch cycle is the first grid cycle at or after the one given */
static uint64_t launch_at(uint64_t wanted, int id) {
  uint64_t launch = (wanted + LAUNCH_GRID - 1) / LAUNCH_GRID * LAUNCH_GRID;
  uint64_t start = launch - LAUNCH_GAP - LAUNCH_PHASE;
  cmd_write(tb_cycle_of(start) - 1, CQM_REG_DM_START, (uint32_t)id);
  return launch;
}

static void read_global(uint64_t cycle, int id) { cmd_read(cycle, CQM_REG_COUNTER + 4 * CQM_GLOBAL(id)); }

/* TEST: STEPS OF LOCAL TIME AROUND AN EGRESS DECISION
   The seed picks the step: 1 and 2 one cycle, 3 and 4 a hundred, 5 and 6 one microsecond, odd seeds
   backwards. Each symbol's four jobs become eligible together at E on an idle egress, and the first cycle
   of the new timeline moves on by one cycle a symbol, with a one-step launch announced 3,000 cycles later.
   Neither the pick nor the start into the crossing can be seen at the ports. A backward step of 1 us was
   found to hold the first packet when it lands from E + 10, so ul_step_egress covers E - 8 to E + 26. The
   first packet of 1,500 bytes is built after the pick and was seen at the MAC port 238 to 240 cycles after
   E, and 14 to 16 cycles after a backward step let it go, so it enters the crossing at about E + 224.
   ul_step_crossing covers E + 216 to E + 294 and allows no first beat before its eligible time on the
   timeline in force when it is presented. */
static void steps_around_decisions(int first_offset, int cases) {
  static const int64_t sizes[3] = {1, 100, 491};
  enum { STREAMS = 4 };
  const ul_stream_t streams[STREAMS] = {{0, 1, 273}, {1, 1, 273}, {2, 1, 200}, {3, 1, 273}};
  int which = (sc.seed - 1) % 6;
  int64_t step = sizes[which / 2] * (which & 1 ? 1 : -1);
  fix.up_comp = 1;
  fix.mtu = 1500;
  fix_setup(streams, STREAMS);
  uint64_t ta3_min = cqm_ns_to_cycles((uint64_t)ns_ta3_min());

  fix_symbol_t first = {first_frame, 1, 0, 0, 0};
  first.air = air_of(1, first.frame_count, 1, 0, 0);
  for (int n = 0; n < STREAMS; n++)
    slot_cplane(n, streams[n].num_prb, first, first.air - CPLANE_LEAD + 200 * (uint64_t)n);
  flush(1);

  for (int k = 0; k < cases; k++) {
    fix_symbol_t at = symbol_plus(1, first, k);

    /* The next slot's sections arrive before this symbol's step */
    fix_symbol_t next = symbol_plus(1, at, 1);
    if (next.symbol == 0) {
      for (int n = 0; n < STREAMS; n++)
        slot_cplane(n, streams[n].num_prb, next, next.air - CPLANE_LEAD + 200 * (uint64_t)n);
      flush(1);
    }
    for (int n = 0; n < STREAMS; n++)
      fix_capture(n & 1, n << 2 | 1, &at, 0, streams[n].num_prb, at.air + CAPTURE_DELAY);

    uint64_t eligible = at.air + ta3_min;
    launch_at(eligible + 3000, 20 + k);
    int64_t offset = (int64_t)first_offset + k;
    step_local_time(tb_cycle_of(eligible) + (uint64_t)offset - 1, step);
  }
  fix_symbol_t last = symbol_plus(1, first, cases);
  read_global(tb_cycle_of(last.air + 20000), CQM_TX_LOST);
  cmd_target(CQM_GLOBAL(CQM_TX_LOST), (uint32_t)cases, (uint32_t)cases);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  for (int n = 0; n < STREAMS; n++)
    cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | 1, CQM_UL_SENT), (uint32_t)cases, UINT32_MAX);
  finish(last.air + 30000);
}

static void test_ul_step_egress(void) { steps_around_decisions(-8, 35); }

static void test_ul_step_crossing(void) { steps_around_decisions(216, 79); }

/* TEST: SECTION COMMANDS HELD FOR 20,000 CYCLES AT A TIME UNDER FULL DOWNLINK LOAD
   Four uplink messages come in each gap between the downlink symbol bursts. In every other gap the port is
   held from 3,000 cycles before the burst ends until 17,000 after, and the messages carry five sections
   each, so that four of the twenty commands find the queue full. The other gaps carry one section a
   message. Every hold edge is at least 1,024 cycles after the last beat of the messages before it. */
static void test_ul_cmd_stall(void) {
  enum { UL_ENTRIES = 4, GAPS = 10, HOLD = 20000, HOLD_LEAD = 3000 };
  const ul_stream_t streams[UL_ENTRIES] = {{8, 1, 273}, {9, 1, 273}, {10, 1, 273}, {11, 1, 273}};
  uint64_t burst_end[GAPS];
  uint64_t end = dl_full_load_traffic(burst_end);
  fix.up_comp = 1;
  fix_streams(streams, UL_ENTRIES, write_addresses(sc.pps_cycle + 600, FIX_UL_DA));
  cmd_write(sc.pps_cycle + 640, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_UL_CMD_DROP);

  int id = 1, sections_stored = 0, holds = 0;
  for (int k = 0; k < GAPS; k++) {
    int held = k % 2 == 0;
    int count = held ? 5 : 1;
    if (held) ul_sc.ulcmd_hold_at[holds++] = burst_end[k] - HOLD_LEAD;
    for (int e = 0; e < UL_ENTRIES; e++) {
      uint64_t arrival = burst_end[k] + 200 + 150 * (uint64_t)e;
      fix_symbol_t at = symbol_after(1, arrival + 6000); /* inside the window whichever symbol it is */
      fix_section_t sections[5];
      for (int i = 0; i < count; i++) {
        int width = 273 / count;
        sections[i] = (fix_section_t){id, width * i, i == count - 1 ? 273 - width * i : width, 1, at.symbol};
        id = id % 4000 + 1;
      }
      fix_cplane(streams[e].entry, &at, 0x91, sections, count, arrival);
      sections_stored += count;
    }
  }
  flush(1);
  ul_sc.ulcmd_hold_length = HOLD;
  ul_sc.ulcmd_holds = holds;

  uint64_t after = burst_end[GAPS - 1] + HOLD;
  read_global(tb_cycle_of(after), CQM_OVERFLOW);
  read_global(tb_cycle_of(after) + 1, CQM_ABORT);
  read_global(tb_cycle_of(after) + 2, CQM_UL_CMD_DROP);
  cmd_read(tb_cycle_of(after) + 3, CQM_REG_IRQ_STATUS);
  cmd_target(CQM_GLOBAL(CQM_OVERFLOW), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ABORT), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_DL_EXHAUST), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), (uint32_t)sections_stored, (uint32_t)sections_stored);
  cmd_target(CQM_GLOBAL(CQM_UL_CMD_DROP), 4u * (uint32_t)holds, 4u * (uint32_t)holds);
  finish(after > end ? after : end);
}

/* TEST: A STREAM LEFT IDLE PAST THE WRAP OF ITS LAST CAPTURED SYMBOL
   Local time jumps 1.5 s with a ToD step, about 42,000 symbols at 30 kHz, and later the epoch moves back 150
   frames, which does the same to the frame count. The first stream captures before and after both, the
   second only after the step, so that each jump is the first that one of them sees. */
static void test_ul_idle_wrap(void) {
  const ul_stream_t streams[2] = {{0, 1, 48}, {1, 1, 48}};
  const uint64_t jump = 150 * CQM_CYCLES_PER_FRAME;
  fix.up_comp = 1;
  fix_setup(streams, 2);

  uint64_t t = boundary + CQM_CYCLES_PER_SUBFRAME;
  for (int round = 0; round < 3; round++) {
    int count = round ? 2 : 1;
    fix_symbol_t slot = symbol_after(1, t + 40000);
    slot = symbol_plus(1, slot, (14 - slot.symbol) % 14);
    for (int n = 0; n < count; n++) slot_cplane(n, 48, slot, slot.air - CPLANE_LEAD + 300 * (uint64_t)n);
    flush(1);
    for (int symbol = 1; symbol < 4; symbol++) {
      fix_symbol_t at = symbol_plus(1, slot, symbol);
      for (int n = 0; n < count; n++) fix_capture(n, n << 2 | 1, &at, 0, 48, at.air + CAPTURE_DELAY);
    }
    t = symbol_plus(1, slot, 14).air + 20000;
    if (round == 0) {
      t = step_local_time(tb_cycle_of(t), (int64_t)jump) + 5000;
    } else if (round == 1) {
      uint64_t c = tb_cycle_of(t);
      epoch -= jump;
      cmd_write(c, CQM_REG_EPOCH_LO, (uint32_t)epoch);
      cmd_write(c + 1, CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32));
      t += 5000;
    }
  }
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 1, CQM_UL_SENT), 9, UINT32_MAX);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 1 << 2 | 1, CQM_UL_SENT), 6, UINT32_MAX);
  finish(t + 20000);
}

/* TEST: A SECOND MAC RESET INSIDE THE QUIET TIME OF THE FIRST
   Each round's jobs become eligible while the MAC side is quiet after a reset on an idle egress, and a
   second reset comes 200, 600 or 1,000 cycles later. No frame may have been given to the MAC side by then. */
static void test_ul_quiet_reset(void) {
  enum { STREAMS = 2, ROUNDS = 3 };
  const ul_stream_t streams[STREAMS] = {{0, 1, 273}, {1, 1, 120}};
  const int length = 20;
  fix.up_comp = 1;
  fix.mtu = 2000;
  fix_setup(streams, STREAMS);
  uint64_t ta3_min = cqm_ns_to_cycles((uint64_t)ns_ta3_min());

  fix_symbol_t slot = {first_frame, 1, 0, 0, 0};
  slot.air = air_of(1, slot.frame_count, 1, 0, 0);
  for (int n = 0; n < STREAMS; n++)
    slot_cplane(n, streams[n].num_prb, slot, slot.air - CPLANE_LEAD + 200 * (uint64_t)n);
  flush(1);

  for (int round = 0; round < ROUNDS; round++) {
    fix_symbol_t at = symbol_plus(1, slot, 2 + 4 * round);
    for (int n = 0; n < STREAMS; n++)
      fix_capture(n, n << 2 | 1, &at, 0, streams[n].num_prb, at.air + CAPTURE_DELAY);
    uint64_t eligible = at.air + ta3_min;
    uint64_t first = tb_cycle_of(eligible) - 300;
    cmd_reset(first, RESET_MAC, length);
    cmd_reset(first + length + 200 + 400 * (uint64_t)round, RESET_MAC, length);
  }
  fix_symbol_t last = symbol_plus(1, slot, 4 * ROUNDS + 4);
  cmd_target(CQM_GLOBAL(CQM_TX_LOST), 0, 0);
  for (int n = 0; n < STREAMS; n++) cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | 1, CQM_UL_SENT), 1, UINT32_MAX);
  finish(last.air + 30000);
}

/* TEST: THE QUIET TIME AFTER A MAC RESET ENDING JUST AFTER A LAUNCH CYCLE
   The release of each reset moves by 4 cycles a round, so that the quiet time ends from 32 cycles before to
   96 cycles after the launch cycle. The Request must reach the MAC between L and L + 64, or be dropped. */
static void test_ul_quiet_launch(void) {
  enum { ROUNDS = 33 };
  const ul_stream_t streams[1] = {{0, 1, 100}};
  const int length = 20;
  fix.up_comp = 1;
  fix_setup(streams, 1);

  /* Uplink traffic through the resets, its message well ahead of them */
  const fix_section_t all = {5, 0, 100, 14, 0};
  fix_symbol_t slot = symbol_after(1, sc.t0 + 40000);
  slot = symbol_plus(1, slot, (14 - slot.symbol) % 14);
  fix_cplane(0, &slot, 0x91, &all, 1, slot.air - CPLANE_LEAD);
  flush(1);
  for (int symbol = 0; symbol < 14; symbol++) {
    fix_symbol_t at = symbol_plus(1, slot, symbol);
    fix_capture(0, 1, &at, 0, 100, at.air + CAPTURE_DELAY);
  }

  uint64_t t = slot.air - CPLANE_LEAD + 3000;
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t launch = launch_at(t + 6000, 60 + round % 100);
    int64_t quiet_end = (int64_t)round * 4 - 32;
    uint64_t release = tb_cycle_of(launch) + (uint64_t)quiet_end - QUIET_RADIO;
    cmd_reset(release - (uint64_t)length, RESET_MAC, length);
    t = launch + 20000;
  }
  finish(t + 10000);
}

/* TEST: FAULTY MAC TIMESTAMPS
   The MAC drops some timestamps, returns some with a wrong tag or the tag of the frame before, swaps the
   order of others, and in the gaps between symbols returns runs of tags of no frame: 300 counting down
   from the last tag returned, then 40 counting up. */
static void test_ul_ts_faults(void) {
  enum { STREAMS = 2 };
  const ul_stream_t streams[STREAMS] = {{0, 1, 106}, {1, 1, 51}};
  fix.up_comp = 1;
  fix.mtu = 1500;
  fix_setup(streams, STREAMS);
  ul_sc.ts_return_min = 300;
  ul_sc.ts_drop_every = 11;
  ul_sc.ts_corrupt_every = 13;
  ul_sc.ts_stale_every = 7;
  ul_sc.ts_swap_every = 5;
  ul_sc.mac_ready_percent = 80;

  fix_symbol_t slot = {first_frame, 1, 0, 0, 0};
  slot.air = air_of(1, slot.frame_count, 1, 0, 0);
  for (int s = 0; s < 2; s++) {
    fix_symbol_t at = symbol_plus(1, slot, 14 * s);
    for (int n = 0; n < STREAMS; n++)
      slot_cplane(n, streams[n].num_prb, at, at.air - CPLANE_LEAD + 200 * (uint64_t)n);
  }
  flush(1);

  /* Symbols 0 to 2, strays, symbols 6 to 8, strays, then symbols 14 to 17 */
  static const int symbols[] = {0, 1, 2, 6, 7, 8, 14, 15, 16, 17};
  for (unsigned i = 0; i < sizeof(symbols) / sizeof(symbols[0]); i++) {
    fix_symbol_t at = symbol_plus(1, slot, symbols[i]);
    for (int n = 0; n < STREAMS; n++)
      fix_capture(n, n << 2 | 1, &at, 0, streams[n].num_prb, at.air + CAPTURE_DELAY);
  }
  cmd_ts_strays(symbol_plus(1, slot, 4).air, 300, -1);
  cmd_ts_strays(symbol_plus(1, slot, 11).air, 40, 1);
  fix_symbol_t last = symbol_plus(1, slot, 18);
  read_global(tb_cycle_of(symbol_plus(1, slot, 6).air), CQM_TX_TS_UNKNOWN);
  read_global(tb_cycle_of(symbol_plus(1, slot, 6).air) + 1, CQM_TX_LOST);
  cmd_target(CQM_GLOBAL(CQM_TX_TS_UNKNOWN), 340, UINT32_MAX);
  cmd_target(CQM_GLOBAL(CQM_TX_LOST), 4, UINT32_MAX);
  finish(last.air + 40000);
}

/* TEST: UPLINK WINDOW LIMITS AT THEIR EDGES AND ONE PAST
   For each highest uplink numerology, each limit is committed at the largest value in ns that converts
   inside it and at one more. Enabling writes that would raise the numerology past a limit of the pending
   or active set are refused, through STREAM_UL and through the entry's MU_MASK bit. */
static uint32_t ns_at_most(uint64_t cycles) {
  uint64_t ns = cycles * 3125 / 1536 + 2;
  while (cqm_ns_to_cycles(ns) > cycles) ns--;
  return (uint32_t)ns;
}

static uint64_t commit_ul(uint64_t c, uint32_t t2a_max_cp_ul, uint32_t ta3_max) {
  cmd_write(c, CQM_REG_T2A_MAX_CP_UL, t2a_max_cp_ul);
  cmd_write(c + 1, CQM_REG_TA3_MAX, ta3_max);
  cmd_write(c + 2, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + 120, CQM_REG_WIN_CTRL);
  cmd_read(c + 130, CQM_REG_IRQ_STATUS);
  cmd_write(c + 131, CQM_REG_IRQ_STATUS, 0xFFFFFFFFu);
  return c + 250;
}

static uint64_t enable_ul(uint64_t c, uint32_t address, uint32_t value, int flags) {
  cmd_apb(c, address, 1, value, 0xF, flags);
  cmd_read(c + 10, address);
  return c + 250;
}

static void test_ul_window_limits(void) {
  const ul_stream_t streams[1] = {{0, 1, 48}};
  fix_setup(streams, 1);
  uint32_t ta3_ok = NS_TA3_MAX;
  uint32_t cp_ok = NS_T2A_MAX_CP_UL;
  uint32_t entry1 = fix_eaxc(1) | 1u << 16 | 1u << 17;

  /* Entry 1 takes numerology 0 only, and its streams of 1 and 2 wait for their MU_MASK bits. Entry 2 has
     every bit and waits for STREAM_UL. */
  uint64_t c = sc.pps_cycle + 600;
  cmd_write(c++, CQM_REG_EAXC_UL + 4, entry1);
  cmd_write(c++, CQM_REG_EAXC_UL + 8, fix_eaxc(2) | 1u << 16 | 7u << 17);
  cmd_write(c++, CQM_REG_STREAM_UL + 4 * (1 << 2 | 1), 24u | 1u << 31);
  cmd_write(c++, CQM_REG_STREAM_UL + 4 * (1 << 2 | 2), 24u | 1u << 31);
  c += 300;

  for (int mu = 1; mu >= 0; mu--) {
    uint32_t cp_edge = ns_at_most(983040u >> mu);
    uint32_t ta3_edge = ns_at_most(16u * (CQM_SYMBOL_BASE >> mu) - CQM_CREDIT_DELAY);
    c = commit_ul(c, cp_edge, ta3_ok);
    c = commit_ul(c, cp_edge + 1, ta3_ok);
    c = commit_ul(c, cp_ok, ta3_edge);
    c = commit_ul(c, cp_ok, ta3_edge + 1);

    /* With the edges pending, a stream of the next numerology up may not be enabled */
    c = commit_ul(c, cp_edge, ta3_edge);
    c = enable_ul(c, CQM_REG_STREAM_UL + 4 * (2 << 2 | (mu + 1)), 24u | 1u << 31, APB_REFUSED);
    c = enable_ul(c, CQM_REG_EAXC_UL + 4, entry1 | 1u << (17 + mu + 1), APB_REFUSED);
    if (mu == 1) {
      c = enable_ul(c, CQM_REG_STREAM_UL + 4 * (1 << 2), 24u | 1u << 31, APB_TAKEN);
      c = enable_ul(c, CQM_REG_STREAM_UL + 4 * 1, 48u, APB_TAKEN);
    }
  }

  /* A set inside the limits of numerology 2 takes effect at the first boundary. Then a stream of
     numerology 2 is enabled both ways and a set one past either limit is refused. */
  uint32_t cp_two = ns_at_most(983040u >> 2);
  uint32_t ta3_two = ns_at_most(16u * (CQM_SYMBOL_BASE >> 2) - CQM_CREDIT_DELAY);
  c = commit_ul(c, cp_two, ta3_two);
  if (c + 500 > tb_cycle_of(boundary)) fprintf(stdout, "ERROR scenario: window commits run past the boundary\n");
  c = tb_cycle_of(boundary) + 300;
  cmd_read(c, CQM_REG_WIN_CTRL);
  c = enable_ul(c + 10, CQM_REG_STREAM_UL + 4 * (2 << 2 | 2), 24u | 1u << 31, APB_TAKEN);
  c = enable_ul(c, CQM_REG_EAXC_UL + 4, entry1 | 1u << 19, APB_TAKEN);
  c = commit_ul(c, cp_two + 1, ta3_two);
  c = commit_ul(c, cp_two, ta3_two + 1);
  cmd_read_counters(c + 100);
}

/* TEST: PRACH OF EVERY FORMAT BESIDE PUSCH
   Each PRACH configuration has an eAxC ID and entry of its own, at the carrier's numerology. Formats 0 and
   1 (1.25 kHz) and 3 (5 kHz) have occasions longer than a slot, so their rows stay live for 1, 4 and 1 more
   slots. A1, B4 and C2 run at 30 kHz on one entry and at 15 kHz on another. The extractor delivers each
   occasion 2,000 cycles after it ends, in air order per stream. */
typedef struct {
  int entry, slot, start_symbol, num_symbol;
  uint8_t frame_structure, filter_index;
  uint16_t cp_length, time_offset;
} fix_prach_t;

/* Type 3 messages of two sections and the capture of each occasion after its end. Slots count at the
   numerology of the entry's stream from the first slot of subframe 1. */
static void send_occasions(const fix_prach_t *occasions, unsigned count, const ul_stream_t *streams, int stream_count) {
  int id = 200;
  for (unsigned i = 0; i < count; i++) {
    const fix_prach_t *o = &occasions[i];
    int mu = 1;
    for (int n = 0; n < stream_count; n++)
      if (streams[n].entry == o->entry) mu = streams[n].mu;
    fix_symbol_t slot = {first_frame, 1, 0, 0, 0};
    slot.air = air_of(mu, slot.frame_count, 1, 0, 0);
    slot = symbol_plus(mu, slot, 14 * o->slot);
    fix_symbol_t start = symbol_plus(mu, slot, o->start_symbol);
    static const uint32_t prach_samples[4] = {24576, 8192, 6144, 4096};
    int numerology = o->frame_structure & 0xF;
    uint32_t per_symbol = numerology >= 12 ? prach_samples[numerology - 12] : 2048u >> numerology;
    uint64_t ends = slot.air + 16u * (o->time_offset + o->cp_length + (uint32_t)o->num_symbol * per_symbol);

    message.type = 3;
    message.frame_structure = o->frame_structure;
    message.filter_index = o->filter_index;
    message.cp_length = o->cp_length;
    message.time_offset = o->time_offset;
    message.freq_offset = 0x1000u + 0x100u * i;
    const fix_section_t sections[2] = {{id, 0, 12, o->num_symbol, o->start_symbol},
                                       {id + 1, 12, 12, o->num_symbol, o->start_symbol}};
    fix_cplane(o->entry, &slot, 0x91, sections, 2, start.air - CPLANE_LEAD + 150);
    id += 2;
    memset(&message, 0, sizeof(message));

    fix_capture(1, o->entry << 2 | mu, &start, 0, 24, ends + 2000);
  }
}

static void test_ul_prach_formats(void) {
  enum { PUSCH = 2, SLOTS = 8 };
  const ul_stream_t streams[7] = {{0, 1, 106}, {1, 1, 106}, {2, 1, 24}, {3, 0, 24},
                                   {4, 1, 24},  {5, 1, 24},  {6, 1, 24}};
  static const fix_prach_t occasions[] = {
      {2, 0, 0, 1, 0xCC, 1, 3168, 0},   /* format 0 */
      {4, 1, 0, 2, 0xCC, 2, 21024, 0},  /* format 1 */
      {5, 2, 0, 4, 0xAE, 3, 3168, 0},   /* format 3 */
      {2, 2, 2, 2, 0x81, 4, 144, 0},    /* A1, 30 kHz */
      {2, 3, 0, 12, 0x81, 5, 468, 0},   /* B4 */
      {2, 5, 2, 4, 0x81, 6, 1024, 0},   /* C2 */
      {3, 0, 2, 2, 0x80, 7, 288, 0},    /* A1, 15 kHz */
      {3, 1, 0, 12, 0x80, 8, 936, 0},   /* B4 */
      {3, 2, 2, 4, 0x80, 9, 2048, 0},   /* C2 */
      {6, 4, 0, 1, 0xCC, 10, 3168, 2000}, /* format 0 with a time offset */
  };
  fix.up_comp = 1;
  fix_setup(streams, 7);

  /* PUSCH, a section over each slot and captures of its first four symbols */
  fix_symbol_t first = {first_frame, 1, 0, 0, 0};
  first.air = air_of(1, first.frame_count, 1, 0, 0);
  for (int slot = 0; slot < SLOTS; slot++) {
    fix_symbol_t at = symbol_plus(1, first, 14 * slot);
    for (int n = 0; n < PUSCH; n++) {
      slot_cplane(n, 106, at, at.air - CPLANE_LEAD + 300 * (uint64_t)n);
      for (int symbol = 0; symbol < 4; symbol++) {
        fix_symbol_t s = symbol_plus(1, at, symbol);
        fix_capture(0, n << 2 | 1, &s, 0, 106, s.air + CAPTURE_DELAY);
      }
    }
  }

  send_occasions(occasions, sizeof(occasions) / sizeof(occasions[0]), streams, 7);

  /* Messages of several entries share slot starts, so some queue behind others on the MAC */
  flush(0);
  for (int n = 0; n < 7; n++) cmd_target(CQM_COUNTER(CQM_PLANE_ULC, streams[n].entry << 2 | streams[n].mu, CQM_UL_SENT),
                                         1, UINT32_MAX);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  fix_symbol_t last = symbol_plus(1, first, 14 * SLOTS);
  finish(last.air + 40000);
}

/* TEST: A RUN OF TAGS OF NO FRAME RIGHT AFTER A FRAME'S OWN TIMESTAMP, THEN A RESPONSE
   Each round sends one small packet. As soon as its timestamp is back the MAC returns 253 tags of no frame,
   each one lower than the last, and an O-DU Request arriving a few hundred cycles after the packet makes a
   Response whose timestamp comes back within the packet's 1,024 MAC cycles. The Response must count DM_TX,
   and only the 253 tags count TX_TS_UNKNOWN. */
static void odu_request_at(uint64_t arrival, int id) {
  odu_frame_t frame;
  odu_delay_t d;
  uint64_t seconds;
  uint32_t ns;
  memset(&d, 0, sizeof(d));
  cqm_local_to_ptp(arrival - 2000, &seconds, &ns);
  d.measurement_id = (uint8_t)id;
  d.seconds = seconds;
  d.nanoseconds = ns;
  delay_message(&frame, &d);
  send_frame(arrival, &frame, 0, 0);
}

static void test_ul_ts_pull(void) {
  enum { ROUNDS = 6 };
  const ul_stream_t streams[1] = {{0, 1, 24}};
  fix.up_comp = 1;
  fix_setup(streams, 1);
  ul_sc.ts_return_min = 16;
  ul_sc.ts_return_max = 60;
  uint64_t ta3_min = cqm_ns_to_cycles((uint64_t)ns_ta3_min());

  fix_symbol_t slot = {first_frame, 1, 0, 0, 0};
  slot.air = air_of(1, slot.frame_count, 1, 0, 0);
  const fix_section_t small = {7, 0, 6, 14, 0};
  fix_cplane(0, &slot, 0x91, &small, 1, slot.air - CPLANE_LEAD);
  for (int round = 0; round < ROUNDS; round++) {
    fix_symbol_t at = symbol_plus(1, slot, 2 * round + 1);
    uint64_t eligible = at.air + ta3_min;
    fix_capture(0, 1, &at, 0, 6, at.air + CAPTURE_DELAY);
    cmd_ts_strays(eligible, 253, -1);
    odu_request_at(eligible + 350 + 100 * (uint64_t)round, 90 + round);
  }
  flush(1);
  fix_symbol_t last = symbol_plus(1, slot, 2 * ROUNDS + 2);
  cmd_target(CQM_GLOBAL(CQM_TX_TS_UNKNOWN), 253 * ROUNDS, 253 * ROUNDS);
  cmd_target(CQM_GLOBAL(CQM_TX_LOST), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_DM_TX), ROUNDS, ROUNDS);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 1, CQM_UL_SENT), ROUNDS, ROUNDS);
  finish(last.air + 20000);
}

/* TEST: FILTERINDEX OF TYPE 1 AND TYPE 3 MESSAGES IN THE U-PLANE HEADER
   Entry 0 takes type 1 sections and entry 1 type 3 sections of its own numerology, each message with a
   filterIndex of its own. In the second slot a later message for the same row brings another filterIndex,
   which the captures more than 1,024 cycles after it must carry. */
static void test_ul_filter_index(void) {
  enum { STREAMS = 2, SLOTS = 3 };
  const ul_stream_t streams[STREAMS] = {{0, 1, 106}, {1, 1, 106}};
  static const uint8_t first_index[SLOTS][STREAMS] = {{5, 9}, {15, 1}, {2, 12}};
  static const uint8_t second_index[STREAMS] = {3, 7};
  fix.up_comp = 1;
  fix_setup(streams, STREAMS);

  fix_symbol_t first = {first_frame, 1, 0, 0, 0};
  first.air = air_of(1, first.frame_count, 1, 0, 0);
  int id = 10;
  for (int slot = 0; slot < SLOTS; slot++) {
    fix_symbol_t at = symbol_plus(1, first, 14 * slot);
    for (int n = 0; n < STREAMS; n++) {
      message.type = n ? 3 : 1;
      message.frame_structure = n ? 0xC1 : 0;
      message.cp_length = n ? 352 : 0;
      message.filter_index = first_index[slot][n];
      const fix_section_t low = {id++, 0, 50, 14, 0};
      fix_cplane(n, &at, 0x91, &low, 1, at.air - CPLANE_LEAD + 300 * (uint64_t)n);
      if (slot == 1) {
        message.filter_index = second_index[n];
        const fix_section_t high = {id++, 50, 56, 14, 0};
        fix_cplane(n, &at, 0x91, &high, 1, at.air - CPLANE_LEAD + 3000 + 300 * (uint64_t)n);
      }
      memset(&message, 0, sizeof(message));
      for (int symbol = 0; symbol < 4; symbol++) {
        fix_symbol_t s = symbol_plus(1, at, symbol);
        fix_capture(n, n << 2 | 1, &s, 0, 106, s.air + CAPTURE_DELAY);
      }
    }
  }
  flush(1);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), 2 * SLOTS + 2, 2 * SLOTS + 2);
  for (int n = 0; n < STREAMS; n++)
    cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | 1, CQM_UL_SENT), 4 * SLOTS, UINT32_MAX);
  fix_symbol_t last = symbol_plus(1, first, 14 * SLOTS);
  finish(last.air + 30000);
}

/* TEST: SECTION COMMANDS QUEUED WHEN THEIR STREAM IS DISABLED
   The port is held for 30,000 cycles while two messages store 20 sections, so four commands find the queue full. Then
   stream {0, 1} is disabled through STREAM_UL and entry 1 through its enable bit, and a message for each
   arrives, which must store nothing. The 16 queued commands must still come out when the port is
   released. Both are enabled again and a later message's commands follow at once. */
static uint32_t entry_value(const ul_stream_t *stream) {
  return fix_eaxc(stream->entry) | 1u << 16 | (uint32_t)stream->mu << 20 | 1u << (17 + stream->mu) |
         (uint32_t)fix.up_comp << 22;
}

static void test_ul_cmd_disable(void) {
  enum { STREAMS = 2, HOLD = 30000, PER_MESSAGE = 10 };
  const ul_stream_t streams[STREAMS] = {{0, 1, 120}, {1, 1, 120}};
  fix.up_comp = 1;
  fix_setup(streams, STREAMS);

  fix_symbol_t first = {first_frame, 1, 0, 0, 0};
  first.air = air_of(1, first.frame_count, 1, 0, 0);
  uint64_t hold = first.air - CPLANE_LEAD - 1500;
  ul_sc.ulcmd_hold_at[0] = hold;
  ul_sc.ulcmd_hold_length = HOLD;
  ul_sc.ulcmd_holds = 1;
  cmd_write(tb_cycle_of(hold) - 200, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_UL_CMD_DROP);

  /* Twenty sections under the hold, of 12 PRBs and one symbol each */
  int id = 1;
  for (int n = 0; n < STREAMS; n++) {
    fix_section_t sections[PER_MESSAGE];
    for (int i = 0; i < PER_MESSAGE; i++) sections[i] = (fix_section_t){id++, 12 * i, 12, 1, i};
    fix_cplane(n, &first, 0x91, sections, PER_MESSAGE, first.air - CPLANE_LEAD + 400 * (uint64_t)n);
  }

  /* Disabled while their commands wait, then a message for each finds nothing to store in */
  uint64_t off = first.air - CPLANE_LEAD + 3000;
  cmd_write(tb_cycle_of(off), CQM_REG_STREAM_UL + 4 * (0 << 2 | 1), (uint32_t)streams[0].num_prb);
  cmd_write(tb_cycle_of(off) + 4, CQM_REG_EAXC_UL + 4 * 1, entry_value(&streams[1]) & ~(1u << 16));
  fix_symbol_t later = symbol_after(1, off + 1000 + CPLANE_LEAD);
  const fix_section_t one = {id++, 0, 24, 1, later.symbol};
  for (int n = 0; n < STREAMS; n++)
    fix_cplane(n, &later, 0x91, &one, 1, later.air - CPLANE_LEAD + 400 * (uint64_t)n);

  /* Enabled again after the port is released */
  uint64_t on = hold + HOLD + 3000;
  cmd_write(tb_cycle_of(on), CQM_REG_STREAM_UL + 4 * (0 << 2 | 1), (uint32_t)streams[0].num_prb | 1u << 31);
  cmd_write(tb_cycle_of(on) + 4, CQM_REG_EAXC_UL + 4 * 1, entry_value(&streams[1]));
  fix_symbol_t next = symbol_after(1, on + CPLANE_LEAD + 2000);
  const fix_section_t fresh = {id++, 24, 48, 2, next.symbol < 12 ? next.symbol : 0};
  if (next.symbol >= 12) next = symbol_plus(1, next, 14 - next.symbol);
  for (int n = 0; n < STREAMS; n++)
    fix_cplane(n, &next, 0x91, &fresh, 1, next.air - CPLANE_LEAD + 400 * (uint64_t)n);
  flush(1);

  cmd_read(tb_cycle_of(on) - 100, CQM_REG_IRQ_STATUS);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), 2 * PER_MESSAGE + 2, 2 * PER_MESSAGE + 2);
  cmd_target(CQM_GLOBAL(CQM_UL_CMD_DROP), 2 * PER_MESSAGE - CQM_UL_CMD_QUEUE, 2 * PER_MESSAGE - CQM_UL_CMD_QUEUE);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 0 << 2 | 1, CQM_CORRUPT), 1, 1);
  cmd_target(CQM_GLOBAL(CQM_UNKNOWN_EAXC), 1, 1);
  finish(next.air + 30000);
}

/* TEST: TYPE 3 SECTIONS WHOSE TIMING REACHES PAST THEIR SLOT
   One entry a numerology takes a type 3 message of its own numerology for slot n, whose timeOffset,
   cpLength and 14 symbols pass the slot by 2, 2 and 5 slots at 15, 30 and 60 kHz. Two of its symbols are
   captured a slot before the extended row ends, after an unextended one would have, and a type 3 and a
   type 1 message for slot n + 4 that arrive while the row is live are refused. The UL C-plane window is
   widened to 450 us for it. */
typedef struct {
  int mu;
  uint16_t time_offset, cp_length;
  int extension;
} fix_reach_t;

static void test_ul_type3_reach(void) {
  enum { STREAMS = 3 };
  const ul_stream_t streams[STREAMS] = {{0, 0, 24}, {1, 1, 24}, {2, 2, 24}};
  static const fix_reach_t reach[STREAMS] = {{0, 40000, 160, 2}, {1, 20000, 352, 2}, {2, 33000, 176, 5}};
  const uint64_t stale_lead[STREAMS] = {200000, 200000, 100000};
  fix.up_comp = 1;
  fix.t2a_max_cp_ul = 450000;
  fix_setup(streams, STREAMS);

  uint64_t end = 0;
  int id = 300;
  for (int n = 0; n < STREAMS; n++) {
    const fix_reach_t *r = &reach[n];
    int mu = r->mu;
    fix_symbol_t slot = {first_frame, 1, 0, 0, 0};
    slot.air = air_of(mu, slot.frame_count, 1, 0, 0);

    message.type = 3;
    message.frame_structure = (uint8_t)(0xC0 | mu);
    message.filter_index = (uint8_t)(4 + n);
    message.time_offset = r->time_offset;
    message.cp_length = r->cp_length;
    message.freq_offset = 0x2000u + 0x100u * (uint32_t)n;
    const fix_section_t section = {id++, 0, 24, 14, 0};
    fix_cplane(n, &slot, 0x91, &section, 1, slot.air - CPLANE_LEAD + 300 * (uint64_t)n);

    /* Slot n + 4 shares the row, which is live until slot n + 2 + extension starts */
    fix_symbol_t stale = symbol_plus(mu, slot, 14 * 4);
    const fix_section_t refused = {id++, 0, 12, 2, 0};
    fix_cplane(n, &stale, 0x91, &refused, 1, stale.air - stale_lead[n]);
    memset(&message, 0, sizeof(message));
    const fix_section_t refused_type1 = {id++, 12, 12, 2, 0};
    fix_cplane(n, &stale, 0x91, &refused_type1, 1, stale.air - stale_lead[n] + 5000);

    uint64_t deliver = symbol_plus(mu, slot, 14 * (1 + r->extension)).air + 2000;
    static const int symbols[2] = {0, 9};
    for (int i = 0; i < 2; i++) {
      fix_symbol_t at = symbol_plus(mu, slot, symbols[i]);
      fix_capture(1, n << 2 | mu, &at, 0, 24, deliver + 3000 * (uint64_t)i);
    }
    uint64_t row_end = symbol_plus(mu, slot, 14 * (2 + r->extension)).air;
    if (deliver + 8000 > row_end) fprintf(stdout, "ERROR scenario: capture of stream %d past its row\n", n);
    if (stale.air > end) end = stale.air;
  }
  flush(0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 2 * STREAMS, 2 * STREAMS);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), STREAMS, STREAMS);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  for (int n = 0; n < STREAMS; n++)
    cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | streams[n].mu, CQM_UL_SENT), 2, UINT32_MAX);
  finish(end + 40000);
}

/* TEST: PRACH AT 3.75 AND 7.5 KHZ AND A SHORT FORMAT AT 60 KHZ
   Each occasion passes its slot, so its row lives one slot longer. A type 1 message for slot 4 of the
   60 kHz stream is refused while row 0 is still live, and a second one taken once it has ended. */
static void test_ul_prach_reach(void) {
  const ul_stream_t streams[3] = {{0, 1, 24}, {1, 1, 24}, {2, 2, 24}};
  static const fix_prach_t occasions[] = {
      {0, 0, 0, 2, 0xCD, 1, 1000, 0},   /* 3.75 kHz */
      {1, 1, 0, 4, 0xAF, 2, 500, 0},    /* 7.5 kHz */
      {2, 0, 0, 12, 0x82, 3, 144, 2000}, /* 60 kHz */
      {2, 2, 2, 6, 0x82, 4, 144, 0},     /* 60 kHz inside its slot */
  };
  fix.up_comp = 1;
  fix.t2a_max_cp_ul = 500000; /* two slots at 60 kHz, the limit */
  fix_setup(streams, 3);
  send_occasions(occasions, sizeof(occasions) / sizeof(occasions[0]), streams, 3);

  fix_symbol_t base = {first_frame, 1, 0, 0, 0};
  base.air = air_of(2, base.frame_count, 1, 0, 0);
  fix_symbol_t slot4 = symbol_plus(2, base, 14 * 4);
  const fix_section_t early[1] = {{300, 0, 24, 2, 0}};
  const fix_section_t late[1] = {{301, 0, 24, 2, 0}};
  fix_cplane(2, &slot4, 0x91, early, 1, slot4.air - 200000);
  fix_cplane(2, &slot4, 0x91, late, 1, slot4.air - 100000);

  flush(0);
  for (int n = 0; n < 3; n++)
    cmd_target(CQM_COUNTER(CQM_PLANE_ULC, streams[n].entry << 2 | streams[n].mu, CQM_UL_SENT), 1, UINT32_MAX);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 1, 1);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  finish(slot4.air + 300000);
}

/* TEST: EACH OF THE THREE ENABLE BITS OF AN UPLINK STREAM
   Entry 0 has streams at 15 and 30 kHz, its default the first. In every other slot stream {0, 1} takes a
   type 3 message of numerology 1 and two capture packets, one on each port. Before the message one bit
   is cleared in turn: the STREAM_UL enable, the entry's enable, then its MU_MASK bit 1. It is set again
   after the captures. The first and last rounds clear nothing. */
static void test_ul_enable_bits(void) {
  enum { ROUNDS = 5, CLEAR_LEAD = 60000, RESTORE_AFTER = 60000 };
  const ul_stream_t streams[2] = {{0, 0, 24}, {0, 1, 24}};
  fix.up_comp = 1;
  fix_setup(streams, 2);
  const uint32_t entry = entry_value(&streams[0]) | 1u << 18;
  const uint32_t stream_address = CQM_REG_STREAM_UL + 4 * (0 << 2 | 1);
  const struct {
    uint32_t address, cleared, restored;
  } bits[ROUNDS] = {{0, 0, 0},
                    {stream_address, 24u, 24u | 1u << 31},
                    {CQM_REG_EAXC_UL, entry & ~(1u << 16), entry},
                    {CQM_REG_EAXC_UL, entry & ~(1u << 18), entry},
                    {0, 0, 0}};

  fix_symbol_t first = {first_frame, 1, 0, 0, 0};
  first.air = air_of(1, first.frame_count, 1, 0, 0);
  for (int round = 0; round < ROUNDS; round++) {
    fix_symbol_t slot = symbol_plus(1, first, 28 * round);
    if (bits[round].address) cmd_write(tb_cycle_of(slot.air - CLEAR_LEAD), bits[round].address, bits[round].cleared);

    message.type = 3;
    message.frame_structure = 0xC1;
    message.cp_length = 352;
    message.filter_index = (uint8_t)(1 + round);
    message.freq_offset = 0x3000u + 0x100u * (uint32_t)round;
    const fix_section_t section = {40 + round, 0, 24, 2, 0};
    fix_cplane(0, &slot, 0x91, &section, 1, slot.air - CPLANE_LEAD);
    memset(&message, 0, sizeof(message));

    for (int symbol = 0; symbol < 2; symbol++) {
      fix_symbol_t at = symbol_plus(1, slot, symbol);
      fix_capture(symbol, 0 << 2 | 1, &at, 0, 24, at.air + CAPTURE_DELAY);
    }
    if (bits[round].address)
      cmd_write(tb_cycle_of(slot.air + RESTORE_AFTER), bits[round].address, bits[round].restored);
  }
  flush(1);

  /* Cleared STREAM_UL: CORRUPT on the stream. Cleared entry: no eAxC match. Cleared MU_MASK bit: no such
     stream, so CORRUPT on the default one. */
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 6, 6);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), 2, 2);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 0 << 2 | 1, CQM_CORRUPT), 1, 1);
  cmd_target(CQM_GLOBAL(CQM_UNKNOWN_EAXC), 1, 1);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 0 << 2 | 0, CQM_CORRUPT), 1, 1);
  cmd_target(CQM_COUNTER(CQM_PLANE_ULC, 0 << 2 | 1, CQM_UL_SENT), 4, 4);
  fix_symbol_t last = symbol_plus(1, first, 28 * ROUNDS);
  finish(last.air);
}

/* TEST: A ROW OPENED FOR A NEW SLOT AFTER AN OCCASION EXTENDED ITS SLOT
   Two 30 kHz entries take a type 3 message for slot n whose occasion passes the slot by one, one of
   numerology 1 with a timeOffset and one of PRACH format 0, so both rows stay live until slot n + 3 starts.
   A type 1 message for slot n + 4 over the same PRBs and symbols is refused as stale just before that and
   stored just after, with no overlap, because the reopened row holds no entries. Its captures count from
   their air time, and a message for slot n + 8 that arrives after slot n + 6 starts is stored, because
   the reopened row has extension 0. The UL C-plane window is 900 us, under the limit of two slots. */
static void test_ul_row_reopen(void) {
  enum { STREAMS = 2, MARGIN = 20000 };
  const ul_stream_t streams[STREAMS] = {{0, 1, 24}, {1, 1, 24}};
  static const fix_prach_t occasions[STREAMS] = {
      {0, 0, 0, 14, 0xC1, 1, 352, 5000}, /* numerology 1, to 315,008 cycles */
      {1, 0, 0, 1, 0xCC, 2, 3168, 0},    /* format 0, to 443,904 cycles */
  };
  fix.up_comp = 1;
  fix.t2a_max_cp_ul = 900000;
  fix_setup(streams, STREAMS);
  ul_sc.inside_ta3 = 1;
  send_occasions(occasions, STREAMS, streams, STREAMS);

  fix_symbol_t first = {first_frame, 1, 0, 0, 0};
  first.air = air_of(1, first.frame_count, 1, 0, 0);
  uint64_t extended_end = symbol_plus(1, first, 14 * 3).air;
  uint64_t reopened_end = symbol_plus(1, first, 14 * 6).air;
  fix_symbol_t reused = symbol_plus(1, first, 14 * 4), next = symbol_plus(1, first, 14 * 8);
  for (int n = 0; n < STREAMS; n++) {
    uint64_t offset = 300 * (uint64_t)n;
    slot_cplane(n, 24, reused, extended_end - MARGIN + offset);
    slot_cplane(n, 24, reused, extended_end + MARGIN + offset);
    slot_cplane(n, 24, next, reopened_end + 5 * MARGIN + offset);
    for (int symbol = 0; symbol < 4; symbol++) {
      fix_symbol_t at = symbol_plus(1, reused, symbol);
      fix_capture(n, n << 2 | 1, &at, 0, 24, at.air + CAPTURE_DELAY);
    }
    for (int symbol = 0; symbol < 2; symbol++) {
      fix_symbol_t at = symbol_plus(1, next, symbol);
      fix_capture(n, n << 2 | 1, &at, 0, 24, at.air + CAPTURE_DELAY);
    }
  }

  /* Both occasions' messages share a slot start, so one queues behind the other on the MAC */
  flush(0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), STREAMS, STREAMS);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UL_SECTION), 4 * STREAMS, 4 * STREAMS);
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  for (int n = 0; n < STREAMS; n++) cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | 1, CQM_UL_SENT), 7, 7);
  finish(symbol_plus(1, next, 14).air + 30000);
}

/* TEST: CAPTURES THAT LAND AROUND THEIR OWN CREDIT'S DUE TIME
   The window set has Ta3 from 2,000 to 6,000 cycles, and d below is air + Ta3_max + 8,192, the due time of
   the credit of a symbol's job. Stream 2 takes the FFT packet of symbol j at d - 200 and the PRACH port
   packet of j + 1 at d + 200, so the credit of j is returned while its job is not built. Streams 6, 10 and
   14 then take one C-plane message each at the late edge of the UL C-plane window, and their FFT packets of
   symbol k queue back to back across d, ahead of PRACH port packets of k + 1 from d + 200. */
#define CREDIT_EDGE_STREAMS 4
#define CREDIT_EDGE_PRBS 60


/* One uncompressed section over the carrier for symbols at and at + 1 */
static void pair_cplane(int entry, const fix_symbol_t *at, uint64_t arrival) {
  const fix_section_t pair = {30 + entry, 0, CREDIT_EDGE_PRBS, 2, at->symbol};
  fix_cplane(entry, at, 0x00, &pair, 1, arrival);
}

static void test_ul_credit_edge(void) {
  ul_stream_t streams[CREDIT_EDGE_STREAMS];
  for (int n = 0; n < CREDIT_EDGE_STREAMS; n++) streams[n] = (ul_stream_t){n, 2, CREDIT_EDGE_PRBS};
  fix.up_comp = 1;
  fix.mtu = 9000;
  fix.ta3_min = ns_for_cycles(2000);
  fix.ta3_max = ns_for_cycles(6000);
  fix_setup(streams, CREDIT_EDGE_STREAMS);
  const uint64_t credit_after = 6000 + CQM_CREDIT_DELAY;
  const uint64_t late_edge = cqm_ns_to_cycles(NS_T2A_MIN_CP_UL);

  /* Stream 2: symbols j and j + 1 on either side of the credit of j */
  fix_symbol_t j = {first_frame, 1, 0, 3, 0};
  j.air = air_of(2, j.frame_count, j.subframe, j.slot, j.symbol);
  fix_symbol_t next = symbol_plus(2, j, 1);
  uint64_t d = j.air + credit_after;
  pair_cplane(0, &j, j.air - CPLANE_LEAD);
  fix_capture(0, 0 << 2 | 2, &j, 0, CREDIT_EDGE_PRBS, d - 200);
  fix_capture(1, 0 << 2 | 2, &next, 0, CREDIT_EDGE_PRBS, d + 200);

  /* The other streams: C-plane in the last cycles of its window, then captures behind each other across d */
  fix_symbol_t k = {first_frame, 3, 0, 5, 0};
  k.air = air_of(2, k.frame_count, k.subframe, k.slot, k.symbol);
  fix_symbol_t after = symbol_plus(2, k, 1);
  d = k.air + credit_after;
  for (int n = 1; n < CREDIT_EDGE_STREAMS; n++) {
    pair_cplane(n, &k, k.air - late_edge - 150 * (uint64_t)(CREDIT_EDGE_STREAMS - n) - 100);
    fix_capture(0, n << 2 | 2, &k, 0, CREDIT_EDGE_PRBS, d - 600 + 10 * (uint64_t)n);
    fix_capture(1, n << 2 | 2, &after, 0, CREDIT_EDGE_PRBS, d + 200 + 10 * (uint64_t)n);
  }
  flush(1);

  /* Every job is sent whole, one packet each, and every job of a symbol j or k is late */
  for (int n = 0; n < CREDIT_EDGE_STREAMS; n++) {
    cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | 2, CQM_UL_SENT), 2, 2);
    cmd_target(CQM_COUNTER(CQM_PLANE_ULC, n << 2 | 2, CQM_UL_LATE), 1, 2);
  }
  cmd_target(CQM_GLOBAL(CQM_UL_CAP_DROP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UL_EXHAUST), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_TX_LOST), 0, 0);

  /* The last credits, of the symbols after k, are back once they are 65,536 cycles past due */
  uint64_t last_due = after.air + credit_after;
  cmd_apb(tb_cycle_of(last_due + CQM_CREDIT_TIMEOUT + 2000), CQM_REG_UL_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
  finish(last_due + CQM_CREDIT_TIMEOUT + 4000);
}

/* TEST LIST */
static const test_case_t fix_tests[] = {
    {"ul_step_egress", test_ul_step_egress},   {"ul_cmd_stall", test_ul_cmd_stall},
    {"ul_idle_wrap", test_ul_idle_wrap},       {"ul_quiet_reset", test_ul_quiet_reset},
    {"ul_quiet_launch", test_ul_quiet_launch}, {"ul_ts_faults", test_ul_ts_faults},
    {"ul_window_limits", test_ul_window_limits}, {"ul_prach_formats", test_ul_prach_formats},
    {"ul_ts_pull", test_ul_ts_pull},         {"ul_step_crossing", test_ul_step_crossing},
    {"ul_filter_index", test_ul_filter_index}, {"ul_cmd_disable", test_ul_cmd_disable},
    {"ul_type3_reach", test_ul_type3_reach},
    {"ul_prach_reach", test_ul_prach_reach},
    {"ul_enable_bits", test_ul_enable_bits},
    {"ul_row_reopen", test_ul_row_reopen},
    {"ul_credit_edge", test_ul_credit_edge},
};

int run_scenario_ulfix(const char *name) {
  memset(&fix, 0, sizeof(fix));
  memset(&message, 0, sizeof(message));
  state = 0xF1A5u + (uint32_t)sc.seed * 2891336453u;
  return run_named(fix_tests, sizeof(fix_tests) / sizeof(fix_tests[0]), name);
}
