#include "cqf_dpi.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_COMMANDS 65536
#define MAX_FRAMES 4096
#define DEFAULT_REPORTS 20
#define CLK_RADIO_PS 2034
#define CLK_MAC_PS 2560
#define COUNTER_READ_LIMIT 16
#define TIME_READ_SLACK 3
#define RESET_HOLD_CYCLES 2 /* registers stay in reset after rst_radio_n is released */
#define RESET_WAIT_LIMIT 3
#define RESET_AT_SLACK 2 /* an offset reset reaches the MAC side up to this many cycles after its own */
#define READ_WAITS 1 /* a register read forms its data in its first access cycle */
#define WRITE_WAITS 1 /* a register write is judged in its first access cycle */
#define CREDIT_SLACK 64

scenario_t sc;

static command_t *commands;
static int command_count, command_next;
static sent_frame_t *frames;
static int frame_count;
static FILE *pcap;
static char belief_path[512];
static char cover_path[512];
static int errors, reports, max_reports = DEFAULT_REPORTS;

/* Beamformer checker state */
static struct {
  int active;
  cqm_symbol_t symbol;
  int beat;
  int seen_any;
  uint64_t next_from; /* local time from which the next symbol is sought */
  uint64_t last_accept;
  uint64_t symbols;
  uint64_t last_air[CQM_STREAMS]; /* air time of each stream's last symbol, plus one */
} bf;

static long long radio_released = -1000; /* first cycle after the last radio reset */

/* One symbol whose beam and content a test states on its own */
static struct {
  int set, stream, beam, zeros;
  uint64_t air;
  uint64_t beats, nonzero, wrong_beam;
} stated;

/* Model counts the scenario must reach, so that a load or corner test cannot pass on traffic it lost */
#define MAX_TARGETS 128
static struct {
  int index;
  uint32_t least, most;
} targets[MAX_TARGETS];
static int target_count;
static int cut_reads_left;

/* Counter pairs where the specification lets one event count under either, read as a sum */
#define MAX_PAIRS 8
static struct {
  int index[2];
  int seen[2];
  uint32_t observed[2], expected[2];
} pairs[MAX_PAIRS];
static int pair_count;

/* TIME_LO capture for the following TIME_HI read */
static struct {
  int valid;
  uint64_t value;
} time_capture;

/* Counters and beats left open while the ingress may overflow */
static struct {
  uint32_t observed[CQM_COUNTERS];
  uint8_t seen[CQM_COUNTERS];
  uint32_t irq_status;
  int irq_seen;
  uint64_t zero_beats;
  uint64_t refused_beats;
} loose;

/* Timeline as the testbench drives it */
#define TIMELINE_HISTORY 64
static struct {
  int aligned;
  int64_t base; /* local minus testbench cycle */
  long long since[TIMELINE_HISTORY]; /* first cycle of each recent base, oldest first */
  int64_t earlier[TIMELINE_HISTORY];
  int changes;
} timeline;

/* Pulses handed over and not yet done, oldest first */
#define PULSES_AHEAD 4
static struct {
  uint64_t seconds[PULSES_AHEAD];
  uint32_t nanoseconds[PULSES_AHEAD];
  int head, tail;
} pulses;

__attribute__((format(printf, 1, 2))) static void report(const char *format, ...) {
  va_list args;
  errors++;
  if (reports++ >= max_reports) return;
  va_start(args, format);
  fprintf(stdout, "ERROR model: ");
  vfprintf(stdout, format, args);
  fprintf(stdout, "\n");
  va_end(args);
}

void dpi_error(const char *format, ...) {
  va_list args;
  errors++;
  if (reports++ >= max_reports) return;
  va_start(args, format);
  fprintf(stdout, "ERROR model: ");
  vfprintf(stdout, format, args);
  fprintf(stdout, "\n");
  va_end(args);
}

/* Local time of a testbench cycle, 0 before the first alignment */
int dpi_local(long long cycle, uint64_t *local) {
  *local = (uint64_t)((int64_t)cycle + timeline.base);
  return timeline.aligned;
}

/* Local time of a past cycle on the timeline in force in that cycle */
int dpi_local_then(long long cycle, uint64_t *local) {
  int64_t base = timeline.base;
  int kept = timeline.changes < TIMELINE_HISTORY ? timeline.changes : TIMELINE_HISTORY;
  for (int i = 0; i < kept; i++) {
    int at = (timeline.changes - 1 - i) % TIMELINE_HISTORY;
    if (cycle >= timeline.since[at]) break;
    base = timeline.earlier[at];
  }
  *local = (uint64_t)((int64_t)cycle + base);
  return timeline.aligned;
}

/* The last step of local time at or before a cycle: its first cycle on the new timeline and its size */
int dpi_last_step(long long cycle, long long *at, int64_t *size) {
  int kept = timeline.changes < TIMELINE_HISTORY ? timeline.changes : TIMELINE_HISTORY;
  int64_t later = timeline.base;
  for (int i = 0; i < kept; i++) {
    int index = (timeline.changes - 1 - i) % TIMELINE_HISTORY;
    if (cycle >= timeline.since[index]) {
      *at = timeline.since[index];
      *size = later - timeline.earlier[index];
      return 1;
    }
    later = timeline.earlier[index];
  }
  return 0;
}

/* SCENARIO HELPERS */
uint64_t tb_cycle_of(uint64_t local) { return local - sc.t0 + sc.pps_cycle + 1; }
uint64_t local_of(uint64_t cycle) { return cycle + sc.t0 - sc.pps_cycle - 1; }

static command_t *add(int kind, uint64_t cycle) {
  command_t *c = &commands[command_count];
  if (command_count == MAX_COMMANDS - 1) {
    fprintf(stdout, "ERROR model: command list full\n");
    exit(1);
  }
  memset(c, 0, sizeof(*c));
  c->kind = kind;
  c->cycle = cycle;
  c->sequence = command_count++;
  if (cycle + 200000 > sc.watchdog) sc.watchdog = cycle + 200000;
  return c;
}

void cmd_wait(uint64_t cycle) { add(CMD_WAIT, cycle); }

void cmd_apb(uint64_t cycle, uint32_t address, int write, uint32_t data, uint32_t strobe, int flags) {
  command_t *c = add(CMD_APB, cycle);
  c->address = address;
  c->write = write;
  c->data = data;
  c->strobe = strobe;
  c->flags = flags;
}

void cmd_write(uint64_t cycle, uint32_t address, uint32_t data) { cmd_apb(cycle, address, 1, data, 0xF, 0); }
void cmd_read(uint64_t cycle, uint32_t address) { cmd_apb(cycle, address, 0, 0, 0, APB_CHECK); }

void cmd_pps(uint64_t cycle, uint64_t seconds, uint32_t nanoseconds) {
  command_t *c = add(CMD_PPS, cycle);
  c->seconds = seconds;
  c->nanoseconds = nanoseconds;
}

void cmd_irq(uint64_t cycle, int level) { add(CMD_IRQ, cycle)->data = level; }

void cmd_bf_ready(uint64_t cycle, int percent) { add(CMD_BF, cycle)->data = (uint32_t)percent; }

/* Reads OVERFLOW, then ABORT, 1,024 cycles after the first frame the ingress cuts within the given cycles.
   The reads share the APB with the command thread, so the scenario keeps its own accesses clear of them,
   and only IRQ_OVERFLOW may be enabled. */
void cmd_cut_reads(uint64_t cycle, uint64_t within) {
  command_t *c = add(CMD_CUT, cycle);
  c->address = CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_OVERFLOW);
  c->data = CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_ABORT);
  c->strobe = (uint32_t)within;
}

void cmd_reset(uint64_t cycle, int domains, int length) {
  command_t *c = add(CMD_RESET, cycle);
  c->address = (uint32_t)domains;
  c->data = (uint32_t)length;
  ul_reset_planned(cycle, domains);
}

void cmd_reset_at(uint64_t cycle, int domains, int length, int offset) {
  command_t *c = add(CMD_RESET_AT, cycle);
  c->address = (uint32_t)domains;
  c->data = (uint32_t)length;
  c->strobe = (uint32_t)offset;
  ul_reset_planned(cycle + RESET_AT_SLACK, domains);
}

/* The last frame sent is cut by a reset, so it never ends good */
void cmd_lost(void) { frames[frame_count - 1].lost = 1; }

/* Radio cycles a frame holds the MAC, with preamble, FCS and gap */
uint64_t mac_duration(int length) {
  uint64_t beats = (length + 7) / 8 + 4;
  return (beats * CLK_MAC_PS + CLK_RADIO_PS - 1) / CLK_RADIO_PS + 2;
}

static void add_frame(uint64_t arrival, uint64_t cycle, const odu_frame_t *frame, int bad, int cut_beats) {
  sent_frame_t *f = &frames[frame_count];
  if (frame_count == MAX_FRAMES) {
    fprintf(stdout, "ERROR model: frame list full\n");
    exit(1);
  }
  f->frame = *frame;
  f->arrival = arrival;
  f->bad = bad;
  f->cut_beats = cut_beats;
  cqm_local_to_ptp(arrival, &f->seconds, &f->nanoseconds);
  if (sc.stamp_late)
    f->nanoseconds = (uint32_t)(((arrival % CQM_CYCLES_PER_SECOND + 1) * 3125u - 1) / 1536u);
  f->cycle = cycle;
  add(CMD_FRAME, f->cycle)->frame = frame_count++;
  odu_pcap_write(pcap, frame, f->seconds * 1000000000ull + f->nanoseconds);
  if (pcap) {
    FILE *belief = fopen(belief_path, "a");
    if (belief) {
      fprintf(belief, "%s\n", frame->belief);
      fclose(belief);
    }
  }
}

uint64_t cmd_frame(uint64_t arrival, const odu_frame_t *frame, int bad, int cut_beats) {
  if (arrival < sc.mac_free) arrival = sc.mac_free;
  add_frame(arrival, tb_cycle_of(arrival), frame, bad, cut_beats);
  sc.mac_free = arrival + mac_duration(frame->length);
  return arrival;
}

uint64_t cmd_frame_from(uint64_t arrival, uint64_t cycle, const odu_frame_t *frame) {
  uint64_t presented = local_of(cycle);
  if (presented < sc.mac_free)
    dpi_error("scenario: frame stamped %llu presented at local %llu, MAC free from %llu",
              (unsigned long long)arrival, (unsigned long long)presented, (unsigned long long)sc.mac_free);
  add_frame(arrival, cycle, frame, 0, 0);
  sc.mac_free = presented + mac_duration(frame->length);
  return presented;
}

void cmd_read_counters(uint64_t cycle) {
  for (int i = 0; i < CQM_COUNTERS; i++) cmd_read(cycle, CQM_REG_COUNTER + 4 * i);
  cmd_read(cycle, CQM_REG_IRQ_STATUS);
  cmd_read(cycle, CQM_REG_BUF_STATUS);
  cmd_read(cycle, CQM_REG_TIME_LO);
  cmd_read(cycle, CQM_REG_TIME_HI);
}

void cmd_expect_symbol(int stream, uint64_t air, int beam, int zeros) {
  stated.set = 1;
  stated.stream = stream;
  stated.air = air;
  stated.beam = beam;
  stated.zeros = zeros;
}

void cmd_target(int index, uint32_t least, uint32_t most) {
  if (target_count == MAX_TARGETS) {
    fprintf(stdout, "ERROR model: target list full\n");
    exit(1);
  }
  targets[target_count].index = index;
  targets[target_count].least = least;
  targets[target_count].most = most;
  target_count++;
}

void cmd_either(int first, int second) {
  if (pair_count == MAX_PAIRS) {
    fprintf(stdout, "ERROR model: pair list full\n");
    exit(1);
  }
  pairs[pair_count].index[0] = first;
  pairs[pair_count].index[1] = second;
  pairs[pair_count].seen[0] = pairs[pair_count].seen[1] = 0;
  pair_count++;
}

/* A read of a paired counter is held until its partner is read, and then the two are checked by their sum */
static int pair_read(int index, uint32_t observed, uint32_t expected, long long cycle) {
  for (int p = 0; p < pair_count; p++) {
    for (int k = 0; k < 2; k++) {
      if (pairs[p].index[k] != index) continue;
      pairs[p].seen[k] = 1;
      pairs[p].observed[k] = observed;
      pairs[p].expected[k] = expected;
      if (!pairs[p].seen[0] || !pairs[p].seen[1]) return 1;
      pairs[p].seen[0] = pairs[p].seen[1] = 0;
      uint64_t sum = (uint64_t)pairs[p].observed[0] + pairs[p].observed[1];
      if (sum != (uint64_t)pairs[p].expected[0] + pairs[p].expected[1])
        report("counters 0x%03x and 0x%03x read %u and %u at cycle %lld, expected a sum of %u", pairs[p].index[0],
               pairs[p].index[1], pairs[p].observed[0], pairs[p].observed[1], cycle,
               pairs[p].expected[0] + pairs[p].expected[1]);
      else
        fprintf(stdout, "pair: counters 0x%03x and 0x%03x read %u and %u at cycle %lld, model %u and %u\n",
                pairs[p].index[0], pairs[p].index[1], pairs[p].observed[0], pairs[p].observed[1], cycle,
                pairs[p].expected[0], pairs[p].expected[1]);
      return 1;
    }
  }
  return 0;
}

/* A 1PPS is handed to the testbench ahead of its ToD word, which goes out CQM_TOD_LEAD cycles before it */
#define PPS_HANDOVER 16

static uint64_t dispatch_cycle(const command_t *c) {
  if (c->kind != CMD_PPS) return c->cycle;
  return c->cycle > CQM_TOD_LEAD + PPS_HANDOVER ? c->cycle - CQM_TOD_LEAD - PPS_HANDOVER : 0;
}

static int by_cycle(const void *x, const void *y) {
  const command_t *a = (const command_t *)x, *b = (const command_t *)y;
  if (dispatch_cycle(a) != dispatch_cycle(b)) return dispatch_cycle(a) < dispatch_cycle(b) ? -1 : 1;
  return a->sequence - b->sequence;
}

/* DPI: SET-UP */
int cqf_start(const char *test, int seed, const char *pcap_path) {
  commands = (command_t *)calloc(MAX_COMMANDS, sizeof(command_t));
  frames = (sent_frame_t *)calloc(MAX_FRAMES, sizeof(sent_frame_t));
  memset(&sc, 0, sizeof(sc));
  memset(&bf, 0, sizeof(bf));
  memset(&timeline, 0, sizeof(timeline));
  memset(&pulses, 0, sizeof(pulses));
  memset(&time_capture, 0, sizeof(time_capture));
  memset(&loose, 0, sizeof(loose));
  memset(&stated, 0, sizeof(stated));
  radio_released = -1000;
  cut_reads_left = 0;
  target_count = 0;
  pair_count = 0;
  sc.seed = seed;
  sc.random = 0x12345u + (uint32_t)seed * 2654435761u;
  sc.bf_ready_percent = 100;
  if (getenv("CQM_REPORTS")) max_reports = atoi(getenv("CQM_REPORTS"));
  pcap = pcap_path && pcap_path[0] ? odu_pcap_open(pcap_path) : NULL;
  cover_path[0] = 0;
  if (pcap_path && pcap_path[0]) snprintf(cover_path, sizeof(cover_path), "%s.cover", pcap_path);
  if (pcap) {
    FILE *belief;
    snprintf(belief_path, sizeof(belief_path), "%s.json", pcap_path);
    belief = fopen(belief_path, "w");
    if (belief) fclose(belief);
  }
  cqm_reset();
  ul_start(pcap_path);
  if (!run_scenario(test)) {
    fprintf(stdout, "ERROR model: no test named %s\n", test);
    return 1;
  }
  add(CMD_END, sc.watchdog - 100000);
  qsort(commands, command_count, sizeof(command_t), by_cycle);
  if (pcap) {
    FILE *prefs;
    char path[600];
    fclose(pcap);
    snprintf(path, sizeof(path), "%s.prefs", pcap_path);
    prefs = fopen(path, "w");
    if (prefs) {
      fprintf(prefs, "%s", sc.dissector_prefs);
      fclose(prefs);
    }
  }
  fprintf(stdout, "model: test %s, %d commands, %d frames, watchdog %llu\n", test, command_count, frame_count,
          (unsigned long long)sc.watchdog);
  return 0;
}

long long cqf_watchdog(void) { return (long long)sc.watchdog; }
int cqf_bf_ready_percent(void) { return sc.bf_ready_percent; }

/* DPI: COMMANDS */
long long cqf_next_cycle(void) {
  return (long long)commands[command_next < command_count ? command_next : command_count - 1].cycle;
}

void cqf_next(int *kind, long long *cycle, int *address, int *write, int *data, int *strobe) {
  command_t *c = &commands[command_next < command_count ? command_next++ : command_count - 1];
  *kind = c->kind;
  *cycle = (long long)c->cycle;
  *address = (int)c->address;
  *write = c->write;
  *data = (int)(c->kind == CMD_FRAME ? (uint32_t)c->frame : c->data);
  if (c->kind == CMD_RESET || c->kind == CMD_RESET_AT || c->kind == CMD_CUT) *address = (int)c->address;
  if (c->kind == CMD_CUT) *data = (int)c->data;
  *strobe = (int)c->strobe;
  if (c->kind == CMD_FRAME) {
    const sent_frame_t *f = &frames[c->frame];
    cqm_dm_sof(f->seconds, f->nanoseconds);
    cqm_frame(f->frame.bytes, f->frame.length, f->arrival, !f->bad && !f->cut_beats && !f->lost);
  }
}

int cqf_tod_lead(void) { return (int)CQM_TOD_LEAD; }

void cqf_tod(long long *seconds, int *nanoseconds) {
  command_t *c = &commands[command_next - 1];
  if (pulses.tail - pulses.head == PULSES_AHEAD) report("more than %d 1PPS pulses handed over at once", PULSES_AHEAD);
  pulses.seconds[pulses.tail % PULSES_AHEAD] = c->seconds;
  pulses.nanoseconds[pulses.tail % PULSES_AHEAD] = c->nanoseconds;
  pulses.tail++;
  *seconds = (long long)c->seconds;
  *nanoseconds = (int)c->nanoseconds;
}

/* The pulse was high in the given cycle */
void cqf_pps_done(long long cycle) {
  uint64_t seconds = pulses.seconds[pulses.head % PULSES_AHEAD];
  uint32_t nanoseconds = pulses.nanoseconds[pulses.head % PULSES_AHEAD];
  pulses.head++;
  uint64_t local_after = cqm_ptp_to_local(seconds, nanoseconds);
  int64_t base = (int64_t)(local_after - (uint64_t)cycle - 1);
  if (!timeline.aligned) {
    cqm_align(local_after);
  } else if (base != timeline.base) {
    cqm_dm_time_step((uint64_t)((int64_t)cycle + timeline.base), local_after);
    cqm_step_discard((uint64_t)((int64_t)cycle + timeline.base), local_after);
    cqm_ul_time_seen((uint64_t)((int64_t)cycle + timeline.base));
    cqm_time_step(base - timeline.base, local_after);
    ul_step_seen(cycle + 1);
  }
  if (!timeline.aligned || base != timeline.base) bf.next_from = local_after;
  if (timeline.aligned && base != timeline.base) {
    timeline.since[timeline.changes % TIMELINE_HISTORY] = cycle + 1;
    timeline.earlier[timeline.changes % TIMELINE_HISTORY] = timeline.base;
    timeline.changes++;
  }
  timeline.aligned = 1;
  timeline.base = base;
}

/* DPI: RESET */
void cqf_reset_done(long long cycle, int domains) {
  ul_reset_done(cycle, domains);
  if (!(domains & RESET_RADIO)) return;
  radio_released = cycle;
  cqm_reset();
  time_capture.valid = 0;
  timeline.aligned = 0;
  bf.active = 0;
  bf.seen_any = 0;
  memset(bf.last_air, 0, sizeof(bf.last_air));
}

/* DPI: FRAMES */
int cqf_frame_beats(int handle, long long *seconds, int *nanoseconds) {
  const sent_frame_t *f = &frames[handle];

  /* The MAC stamps frames on the timeline of ToD, so a stamp planned on an earlier one is a scenario fault */
  if (timeline.aligned) {
    int64_t off = (int64_t)(f->arrival - ((uint64_t)f->cycle + (uint64_t)timeline.base));
    if (off > (int64_t)CQM_CYCLES_PER_FRAME || off < -(int64_t)CQM_CYCLES_PER_FRAME)
      report("scenario: frame %d stamped %lld cycles from local time", handle, (long long)off);
  }
  *seconds = (long long)f->seconds;
  *nanoseconds = (int)f->nanoseconds;
  return f->cut_beats ? f->cut_beats : (f->frame.length + 7) / 8;
}

void cqf_frame_beat(int handle, int beat, long long *data, int *keep, int *last, int *user) {
  const sent_frame_t *f = &frames[handle];
  int beats = f->cut_beats ? f->cut_beats : (f->frame.length + 7) / 8;
  uint64_t word = 0;
  int valid = 0;
  for (int i = 0; i < 8; i++) {
    int at = beat * 8 + i;
    word <<= 8;
    if (at < f->frame.length) {
      word |= f->frame.bytes[at];
      valid |= 0x80 >> i;
    }
  }
  *data = (long long)word;
  *keep = valid;
  *last = beat == beats - 1;
  *user = *last && (f->bad || f->cut_beats);
}

/* Counters that a frame cut by the ingress FIFO changes */
static int loose_counter(uint32_t address) {
  int index;
  if (!sc.overflow_possible || address < CQM_REG_COUNTER) return 0;
  index = (int)((address - CQM_REG_COUNTER) >> 2);
  if ((index >> 9) == CQM_PLANE_DLU) return 1;
  switch (index - CQM_GLOBAL(0)) {
    case CQM_ABORT:
    case CQM_OVERFLOW:
    case CQM_DL_EXHAUST:
    case CQM_DL_DESC:
    case CQM_CTX_BUSY:
    case CQM_CTX_SEALED:
    case CQM_UP_NOMATCH:
    case CQM_UP_DUP_PRB:
      return 1;
    default:
      return 0;
  }
}

/* Reads that the specification bounds rather than fixes */
static void check_bounded(uint32_t address, uint32_t rdata, uint64_t t, long long cycle) {
  if (address == CQM_REG_TIME_LO) {
    uint32_t behind = (uint32_t)t - rdata;
    if (behind > TIME_READ_SLACK) {
      report("TIME_LO 0x%08x at cycle %lld, local time low word 0x%08x", rdata, cycle, (uint32_t)t);
      time_capture.valid = 0;
      return;
    }
    time_capture.valid = 1;
    time_capture.value = t - behind;
  } else if (address == CQM_REG_TIME_HI) {
    if (time_capture.valid && rdata != (uint32_t)(time_capture.value >> 32))
      report("TIME_HI 0x%08x at cycle %lld, captured 0x%08x", rdata, cycle,
             (uint32_t)(time_capture.value >> 32));
  } else if (address == CQM_REG_BUF_STATUS) {
    uint32_t low, high, peak, least, most;
    int peak_exact;
    uint32_t in_use = rdata & 0x1FFF, peak_read = (rdata >> 16) & 0x1FFF;
    cqm_buf_bounds(t, CREDIT_SLACK, &low, &high, &peak, &peak_exact);
    cqm_buf_peak_range(&least, &most);
    fprintf(stdout, "model: BUF_STATUS at cycle %lld: %u blocks in use (%u to %u), peak %u (%u to %u)\n", cycle,
            in_use, low, high, peak_read, least, most);
    if (in_use < low || in_use > high)
      report("BUF_STATUS blocks in use %u at cycle %lld, expected %u to %u", in_use, cycle, low, high);
    /* Fragments that may be admitted or refused leave the peak open between the blocks in use and the pool */
    if (sc.peak_open) {
      if (peak_read < in_use || peak_read > CQM_BLOCKS)
        report("BUF_STATUS peak %u at cycle %lld, expected %u to %u", peak_read, cycle, in_use, CQM_BLOCKS);
    } else if (peak_read < least || (peak_exact && peak_read > most))
      report("BUF_STATUS peak %u at cycle %lld, expected %u to %u", peak_read, cycle, least,
             peak_exact ? most : CQM_BLOCKS);
    if ((rdata & 0xE000E000u) != 0) report("BUF_STATUS reserved bits 0x%08x", rdata);
  } else if (address == CQM_REG_UL_BUF_STATUS) {
    uint32_t low, high, peak_low, peak_high;
    uint32_t in_use = rdata & 0x1FFF, peak = (rdata >> 16) & 0x1FFF;
    cqm_ul_buf_bounds(t, CREDIT_SLACK, &low, &high, &peak_low, &peak_high);
    fprintf(stdout, "model: UL_BUF_STATUS at cycle %lld: %u blocks in use (%u to %u), peak %u (%u to %u)\n", cycle,
            in_use, low, high, peak, peak_low, peak_high);
    if ((rdata & 0xE000E000u) != 0 || in_use > peak || peak > CQM_UL_BLOCKS)
      report("UL_BUF_STATUS 0x%08x at cycle %lld", rdata, cycle);
    if (in_use < low || in_use > high)
      report("UL_BUF_STATUS blocks in use %u at cycle %lld, expected %u to %u", in_use, cycle, low, high);
    if (peak < peak_low || peak > peak_high)
      report("UL_BUF_STATUS peak %u at cycle %lld, expected %u to %u", peak, cycle, peak_low, peak_high);
  }
}

/* The first cut must be counted by reads 1,024 cycles after it, whatever followed it */
void cqf_cut_seen(long long cycle, int seen) {
  if (!seen) {
    report("no frame cut by the ingress FIFO by cycle %lld", cycle);
    return;
  }
  fprintf(stdout, "model: first ingress cut seen by irq at cycle %lld, read at %lld\n", cycle - 1, cycle + 1023);
  cut_reads_left = 2;
}

static int cut_read(uint32_t address, uint32_t rdata, long long cycle) {
  int abort = address == CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_ABORT);
  uint32_t least = abort ? cqm_counter(CQM_GLOBAL(CQM_ABORT)) + 1 : 1;
  cut_reads_left--;
  fprintf(stdout, "model: %s %u at cycle %lld, at least %u\n", abort ? "ABORT" : "OVERFLOW", rdata, cycle, least);
  if (rdata < least)
    report("%s read 1,024 cycles after the first cut is %u, expected at least %u", abort ? "ABORT" : "OVERFLOW",
           rdata, least);
  return 0;
}

/* DPI: APB */
int cqf_apb_done(long long cycle, int address, int write, int data, int rdata, int slverr, int waits) {
  command_t *c = &commands[command_next - 1];
  int before = errors;
  int counter =
      !write && (uint32_t)address >= CQM_REG_COUNTER && (uint32_t)address < CQM_REG_COUNTER + 4 * CQM_COUNTERS;
  int result_window = (uint32_t)address >= CQM_REG_DM_RESULT && (uint32_t)address < CQM_REG_DM_RESULT + 16 * 256;
  int after_reset = cycle - 1 < radio_released + RESET_HOLD_CYCLES;
  /* A register write takes effect in the cycle it completes, the cycle after its judgement */
  long long effect = write && !result_window ? cycle + waits : cycle;
  uint64_t t = timeline.aligned ? (uint64_t)((int64_t)effect + timeline.base) : 0;
  cqm_access_t expect = cqm_apb((uint32_t)address, write, (uint32_t)data, c->strobe, t, timeline.aligned);
  if (getenv("CQM_APB_TRACE"))
    fprintf(stdout, "apb %s 0x%04x at %lld: 0x%08x, model 0x%08x%s\n", write ? "write" : "read",
            (unsigned)address, cycle, (uint32_t)(write ? data : rdata), expect.value,
            slverr ? ", pslverr" : "");
  if (slverr != expect.slverr)
    report("%s 0x%04x: pslverr %d", write ? "write" : "read", (unsigned)address, slverr);

  /* Writes and reads that the scenario itself expects something of */
  if (write && c->flags == APB_REFUSED && !expect.slverr)
    report("scenario expects write 0x%04x at cycle %lld refused, model takes it", (unsigned)address, cycle);
  if (write && c->flags == APB_TAKEN && expect.slverr)
    report("scenario expects write 0x%04x at cycle %lld taken, model refuses it", (unsigned)address, cycle);
  if (!write && c->flags == APB_MODEL_NONZERO && (!expect.exact || !(expect.value & c->strobe)))
    report("scenario expects the model to predict read 0x%04x with a bit of 0x%08x set, model 0x%08x%s",
           (unsigned)address, c->strobe, expect.value, expect.exact ? "" : " (not exact)");
  if (!write && c->flags == APB_BITS_SET && ((uint32_t)rdata & c->strobe) != c->strobe)
    report("read 0x%04x at cycle %lld: 0x%08x, expected bits 0x%08x set", (unsigned)address, cycle,
           (uint32_t)rdata, c->strobe);
  if (!write && c->flags == APB_BITS_CLEAR && ((uint32_t)rdata & c->strobe) != 0)
    report("read 0x%04x at cycle %lld: 0x%08x, expected bits 0x%08x clear", (unsigned)address, cycle,
           (uint32_t)rdata, c->strobe);
  if (!write && cut_reads_left && (address == CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_OVERFLOW) ||
                                   address == CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_ABORT)))
    return cut_read((uint32_t)address, (uint32_t)rdata, cycle) + errors - before;
  if (!write && loose_counter((uint32_t)address)) {
    int index = (int)(((uint32_t)address - CQM_REG_COUNTER) >> 2);
    loose.observed[index] = (uint32_t)rdata;
    loose.seen[index] = 1;
    return errors - before;
  }
  if (!write && (uint32_t)address == CQM_REG_IRQ_STATUS && sc.overflow_possible) {
    uint32_t open_bits = 1u << CQM_IRQ_OVERFLOW | 1u << CQM_IRQ_ABORT;
    loose.irq_status |= (uint32_t)rdata; /* a bit once seen set was raised, whatever clears follow */
    loose.irq_seen = 1;
    if (((uint32_t)rdata ^ expect.value) & ~open_bits)
      report("read IRQ_STATUS expected 0x%08x outside the overflow bits, got 0x%08x", expect.value,
             (uint32_t)rdata);
    return errors - before;
  }
  if (!write && !expect.slverr && timeline.aligned &&
      (c->flags != APB_IGNORE_DATA || (uint32_t)address == CQM_REG_UL_BUF_STATUS))
    check_bounded((uint32_t)address, (uint32_t)rdata, t, cycle);
  int exact_read = !write && !expect.slverr && expect.exact && c->flags != APB_IGNORE_DATA;
  int paired = exact_read && counter &&
               pair_read((int)(((uint32_t)address - CQM_REG_COUNTER) >> 2), (uint32_t)rdata, expect.value, cycle);
  int settled_later = exact_read && !paired && (uint32_t)address == CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_TX_LOST) &&
                      ul_lost_read(cycle, (uint32_t)rdata, expect.value);
  if (exact_read && !settled_later && !paired && (uint32_t)rdata != expect.value) {
    report("read 0x%04x expected 0x%08x, got 0x%08x (cycle %lld)", (unsigned)address, expect.value,
           (uint32_t)rdata, cycle);
  }
  int own_waits = write ? WRITE_WAITS : READ_WAITS;
  if (counter || result_window ? waits > COUNTER_READ_LIMIT
      : after_reset            ? waits > RESET_WAIT_LIMIT + own_waits
                               : waits != own_waits)
    report("access 0x%04x: %d wait cycles", (unsigned)address, waits);
  return errors - before;
}

/* DPI: INTERRUPT PIN */
int cqf_irq_seen(long long cycle, int level) {
  const command_t *c = &commands[command_next - 1];
  int expect = cqm_irq((uint64_t)(cycle + timeline.base));
  int before = errors;
  if (c->kind == CMD_IRQ && (int)c->data != expect)
    report("scenario expects irq %d at cycle %lld, model %d", (int)c->data, cycle, expect);
  if (level != expect) report("irq %d at cycle %lld, expected %d", level, cycle, expect);
  return errors - before;
}

/* DPI: BEAMFORMER */
static int release_cycle_ok(uint64_t presented, uint64_t release_cycle) {
  if (presented == release_cycle) return 1;
  return presented > release_cycle && bf.seen_any && presented == bf.last_accept + 1;
}

int cqf_bf_beat(long long presented, long long accepted, const svBitVecVal *data, int first, int last,
                int stream, int mu, int frame, int subframe, int slot, int symbol, int prb, int beam) {
  int before = errors;
  cqm_beat_t expect;

  if (!timeline.aligned) {
    report("bf beat at cycle %lld before alignment", presented);
    return 1;
  }
  if (first) {
    if (bf.active) report("bf first beat inside a symbol at %lld (beat %d)", presented, bf.beat);
    int found = cqm_next_symbol(bf.next_from, &bf.symbol);

    /* Symbols that could not start within a symbol length were skipped */
    while (found && bf.seen_any) {
      uint64_t release_cycle = (uint64_t)((int64_t)bf.symbol.release - timeline.base);
      uint64_t earliest = bf.last_accept + 1 > release_cycle ? bf.last_accept + 1 : release_cycle;
      if (earliest <= release_cycle + cqm_symbol_length(bf.symbol.mu)) break;
      cqm_symbol_missed(&bf.symbol);
      found = cqm_next_symbol(bf.symbol.release + 1, &bf.symbol);
    }
    if (found == 0) {
      report("bf unexpected symbol at cycle %lld", presented);
      return errors - before;
    }
    if (found == 2) report("scenario places a first release where it is ambiguous, cycle %lld", presented);
    uint64_t release_cycle = (uint64_t)((int64_t)bf.symbol.release - timeline.base);
    if (!release_cycle_ok((uint64_t)presented, release_cycle)) {
      report("stream %d frame %d sf %d slot %d symbol %d: first beat at %lld, release cycle %lld, "
             "last beat before at %lld",
             bf.symbol.stream, bf.symbol.frame, bf.symbol.subframe, bf.symbol.slot, bf.symbol.symbol,
             presented, (long long)release_cycle, bf.seen_any ? (long long)bf.last_accept : -1ll);
    }
    if (bf.last_air[bf.symbol.stream] && bf.symbol.air < bf.last_air[bf.symbol.stream])
      report("stream %d frame %d sf %d slot %d symbol %d released again or out of order at %lld",
             bf.symbol.stream, bf.symbol.frame, bf.symbol.subframe, bf.symbol.slot, bf.symbol.symbol,
             presented);
    bf.last_air[bf.symbol.stream] = bf.symbol.air + 1;
    cqm_symbol_done(&bf.symbol, (uint64_t)presented != release_cycle);
    bf.active = 1;
    bf.beat = 0;
    bf.seen_any = 1;
    bf.next_from = bf.symbol.release + 1;
  } else if (!bf.active) {
    report("bf beat outside a symbol at %lld", presented);
    return errors - before;
  } else if ((uint64_t)presented != bf.last_accept + 1) {
    report("bf idle cycle inside a symbol, beat presented at %lld after %lld", presented,
           (long long)bf.last_accept);
  }

  /* Sideband and data */
  const cqm_symbol_t *s = &bf.symbol;
  cqm_symbol_beat(s, bf.beat, &expect);
  if (stream != s->stream || mu != s->mu || frame != s->frame || subframe != s->subframe || slot != s->slot ||
      symbol != s->symbol)
    report("bf sideband stream %d mu %d frame %d sf %d slot %d symbol %d, expected %d %d %d %d %d %d", stream,
           mu, frame, subframe, slot, symbol, s->stream, s->mu, s->frame, s->subframe, s->slot, s->symbol);
  /* A cut frame leaves zeros where data was due, or room for data the model saw refused */
  if (sc.overflow_possible) {
    cqm_beat_t offered;
    int zeros = beam == 0 && !data[0] && !data[1] && !data[2] && !data[3];
    if (zeros && (expect.beam || expect.re[0] || expect.re[1] || expect.re[2] || expect.re[3])) {
      loose.zero_beats++;
      expect.beam = 0;
      for (int k = 0; k < 4; k++) expect.re[k] = 0;
    } else if (cqm_symbol_beat_offered(s, bf.beat, &offered) && beam == offered.beam &&
               (uint32_t)data[0] == offered.re[0] && (uint32_t)data[1] == offered.re[1] &&
               (uint32_t)data[2] == offered.re[2] && (uint32_t)data[3] == offered.re[3]) {
      loose.refused_beats++;
      expect = offered;
    }
  }
  if (prb != expect.prb || beam != expect.beam)
    report("bf prb %d beam %d, expected %d %d", prb, beam, expect.prb, expect.beam);
  if (stated.set && s->stream == stated.stream && s->air == stated.air) {
    stated.beats++;
    stated.nonzero += data[0] || data[1] || data[2] || data[3];
    stated.wrong_beam += beam != stated.beam;
  }
  for (int k = 0; k < 4; k++) {
    if ((uint32_t)data[k] != expect.re[k]) {
      report("bf data stream %d frame %d sf %d slot %d symbol %d prb %d RE %d: expected 0x%08x, got 0x%08x",
             s->stream, s->frame, s->subframe, s->slot, s->symbol, expect.prb, 4 * (bf.beat % 3) + k,
             expect.re[k], (uint32_t)data[k]);
      break;
    }
  }
  int final = bf.beat == 3 * s->num_prb - 1;
  if (last != final) report("bf tlast %d at beat %d", last, bf.beat);
  if (final && sc.bf_bound) {
    long long release_cycle = (long long)((int64_t)s->release - timeline.base);
    if (accepted - release_cycle > (long long)sc.bf_bound)
      report("scenario: stream %d symbol %d last beat %lld cycles after its release cycle, beyond %u", s->stream,
             s->symbol, accepted - release_cycle, sc.bf_bound);
  }
  if (first != (bf.beat == 0)) report("bf first %d at beat %d", first, bf.beat);

  bf.last_accept = (uint64_t)accepted;
  bf.beat++;
  if (final) {
    bf.active = 0;
    bf.symbols++;
  }
  return errors - before;
}

/* Every frame the ingress cut left a U-plane verdict for an abort, and nothing else changed */
static void check_overflow(void) {
  const int abort_index = CQM_GLOBAL(CQM_ABORT), overflow_index = CQM_GLOBAL(CQM_OVERFLOW);
  int64_t verdicts_model = 0, verdicts_seen = 0;
  uint32_t overflow, cut;
  if (!loose.seen[abort_index] || !loose.seen[overflow_index] || !loose.irq_seen) {
    report("overflow check: counters or IRQ_STATUS never read");
    return;
  }
  overflow = loose.observed[overflow_index];
  cut = loose.observed[abort_index] - cqm_counter(abort_index);
  fprintf(stdout,
          "model: %u frames cut by the ingress FIFO, %llu beats released as zeros, %llu with refused data\n",
          overflow, (unsigned long long)loose.zero_beats, (unsigned long long)loose.refused_beats);
  if (cut != overflow) report("ABORT rose by %u over the model, OVERFLOW is %u", cut, overflow);
  cqm_cover_observed(overflow_index, overflow, loose.irq_status & (1u << CQM_IRQ_OVERFLOW));
  cqm_cover_observed(abort_index, cut, 0);
  if (((loose.irq_status >> CQM_IRQ_OVERFLOW) & 1) != (overflow != 0))
    report("IRQ_OVERFLOW %u with OVERFLOW %u", (loose.irq_status >> CQM_IRQ_OVERFLOW) & 1, overflow);
  if (((loose.irq_status >> CQM_IRQ_ABORT) & 1) != (loose.observed[abort_index] != 0))
    report("IRQ_ABORT %u with ABORT %u", (loose.irq_status >> CQM_IRQ_ABORT) & 1,
           loose.observed[abort_index]);
  for (int stream = 0; stream < CQM_STREAMS; stream++) {
    for (int kind = CQM_ONTIME; kind <= CQM_CORRUPT; kind++) {
      int index = CQM_COUNTER(CQM_PLANE_DLU, stream, kind);
      verdicts_model += cqm_counter(index);
      verdicts_seen += loose.observed[index];
    }
  }
  if (verdicts_model - verdicts_seen != (int64_t)overflow)
    report("U-plane verdicts %lld, model %lld, with %u frames cut", (long long)verdicts_seen,
           (long long)verdicts_model, overflow);
  if ((loose.zero_beats || loose.refused_beats) && !overflow)
    report("%llu beats released as zeros and %llu with refused data, with no frame cut",
           (unsigned long long)loose.zero_beats, (unsigned long long)loose.refused_beats);
}

/* Cover points go to a file beside the pcap, and the ones this test never hit are listed */
static void write_cover(void) {
  char line[128], never[4096];
  size_t used = 0;
  int total = 0, missed;
  FILE *out = cover_path[0] ? fopen(cover_path, "w+") : tmpfile();
  if (!out) return;
  missed = cqm_cover_report(out);
  never[0] = 0;
  rewind(out);
  while (fgets(line, sizeof(line), out)) {
    char name[96];
    unsigned long long hits;
    if (sscanf(line, "cover %95s %llu", name, &hits) != 2) continue;
    total++;
    if (hits == 0 && used + strlen(name) + 2 < sizeof(never))
      used += (size_t)snprintf(never + used, sizeof(never) - used, " %s", name);
  }
  fclose(out);
  fprintf(stdout, "model: %d of %d cover points hit; never hit:%s\n", total - missed, total, never);
}

/* DPI: END */
int cqf_finish(long long cycle) {
  cqm_symbol_t next;
  if (timeline.aligned && cqm_next_symbol(bf.next_from, &next)) {
    uint64_t release_cycle = (uint64_t)((int64_t)next.release - timeline.base);
    uint64_t allowance = (uint64_t)next.num_prb * 3 * 4 + 64;
    if (!bf.active && release_cycle + allowance < (uint64_t)cycle) {
      report("stream %d frame %d sf %d slot %d symbol %d never released (release cycle %lld, end %lld)",
             next.stream, next.frame, next.subframe, next.slot, next.symbol, (long long)release_cycle, cycle);
    }
  }
  if (stated.set && !stated.beats)
    report("stream %d symbol at air time %llu never released", stated.stream, (unsigned long long)stated.air);
  if (stated.set && stated.beats && (stated.wrong_beam || (stated.nonzero != 0) == stated.zeros))
    report("stream %d symbol at air time %llu: %llu of %llu beats with beam other than %d, %llu with data, the "
           "test expects %s",
           stated.stream, (unsigned long long)stated.air, (unsigned long long)stated.wrong_beam,
           (unsigned long long)stated.beats, stated.beam, (unsigned long long)stated.nonzero,
           stated.zeros ? "zeros" : "data");
  if (cqm_internal_errors()) report("model ran out of room %d times", cqm_internal_errors());
  if (sc.overflow_possible) check_overflow();
  ul_finish(cycle);
  if (cqm_dm_finish(timeline.aligned ? (uint64_t)(cycle + timeline.base) : 0))
    report("delay measurement differs from the model");
  if (command_next < command_count) report("run ended after %d of %d commands", command_next, command_count);
  for (int i = 0; i < CQM_COUNTERS; i++)
    if (cqm_counter(i)) fprintf(stdout, "model: counter 0x%03x = %u\n", i, cqm_counter(i));
  for (int i = 0; i < target_count; i++) {
    uint32_t value = cqm_counter(targets[i].index);
    if (value < targets[i].least || value > targets[i].most)
      report("target: counter 0x%03x is %u, the test needs %u to %u", targets[i].index, value, targets[i].least,
             targets[i].most);
  }
  for (int p = 0; p < pair_count; p++)
    if (pairs[p].seen[0] != pairs[p].seen[1])
      report("counter 0x%03x read without its pair 0x%03x", pairs[p].index[pairs[p].seen[1]],
             pairs[p].index[pairs[p].seen[0]]);
  write_cover();
  fprintf(stdout, "model: %llu symbols checked, %d frames, %d errors\n", (unsigned long long)bf.symbols,
          frame_count, errors);
  return errors;
}
