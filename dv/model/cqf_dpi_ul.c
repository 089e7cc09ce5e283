#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"

#define MAX_CAPTURES 1024
#define PORTS 2
#define TS_RETURN_MAX 1000 /* radio cycles after the last beat, inside the 1,024 MAC cycles allowed */
#define TS_RETURN_LIMIT 1250 /* the most a scenario may ask for, 996 MAC cycles with the 4 of the crossing */
#define OUTSTANDING 256
#define UL_READY_CMD 0
#define UL_READY_MAC 1
#define QUIET_CYCLES 1308     /* 1,040 MAC cycles after a crossing reopens, in radio cycles */
#define TS_HOLD_CYCLES 24     /* 16 MAC cycles before a MAC reset, in radio cycles */
#define MAX_RESETS 16
#define STRAY_RUNS 8
#define STEP_CROSSING_MIN 8   /* cycles from a start toward the MAC to its first beat there, at least */
#define STEP_CROSSING_MAX 64  /* and at most, while mac_tx_tready stays high */
#define READY_SLACK 4         /* a MAC cycle and the sampling of tready, in radio cycles */
#define STEP_HOLD_START 120   /* cycles before a step from which no frame starts toward the MAC */
#define EDGE_SLACK 2          /* a first beat is seen on the MAC edge after the radio cycle it is presented in */
#define FIRST_BEATS 16
#define LOST_READS 16

ul_scenario_t ul_sc;

/* A capture packet and the progress of its port */
typedef struct {
  cqm_capture_t data;
  uint64_t not_before; /* local time */
  int gap_percent;
  int job;
} capture_t;

static capture_t *captures;
static int capture_count;

static struct {
  int queue[MAX_CAPTURES];
  int count, next;
  int beat;        /* next beat of the packet at the head */
  int presenting;  /* a beat is on the port */
} port[PORTS];

/* Egress frame being received */
static struct {
  uint8_t bytes[CQM_MAX_EGRESS + 16];
  int length;
  long long presented, accepted;
  int tag;
  int active;
  int held; /* mac_tx_tready was low between the earliest start of the frame and its first beat */
} rx;

/* First beats of recent frames, for the hold before a step */
static struct {
  long long presented[FIRST_BEATS];
  int held[FIRST_BEATS];
  int count;
} firsts;

static struct {
  int tag;
  uint64_t local;
  long long due;
  int drop, corrupt;
  int stale;  /* of a frame sent before a radio reset, matched to nothing */
  int repeat; /* returned with the tag of the frame before */
  int overtaken; /* returned after the timestamp of the frame behind it */
  uint64_t frame;
  cqm_packet_t *packet;
} pending[OUTSTANDING];
static int pending_head, pending_tail;

static struct {
  int expected_tag;
  long long last_due;
  uint64_t frames, sent, lost, unknown, cut, late, stale;
  int previous_returned; /* the frame before got its own timestamp */
  int last_tag;          /* of the last timestamp returned for its own frame */
  struct {
    uint64_t not_before;
    int left, step, next_tag;
  } strays[STRAY_RUNS];
  int stray_runs, stray_run;
  uint32_t random;
  long long released; /* last cycle a reset ended */
  long long ready_low; /* last cycle mac_tx_tready was driven low */
  long long mac_resets[MAX_RESETS];
  int mac_reset_count;
  FILE *pcap;
  char pcap_path[600];
} tx;

/* TX_LOST reads made before a later packet shows how many frames a MAC reset took from the crossing */
static struct {
  long long cycle[LOST_READS];
  uint32_t observed[LOST_READS];
  uint32_t counted[LOST_READS]; /* the model's count at the read */
  int resets[LOST_READS];       /* MAC resets before the read */
  int count;
  int resets_seen;
} lost_reads;

static uint32_t next_random(void) { return odu_random(&tx.random); }

/* A TX_LOST read while a MAC reset's frames in the crossing are unknown lies between the model's count
   and that count plus the packets the reset may have taken. It is settled exactly once a later packet
   shows the SEQ_ID gap, because every frame the reset took from the crossing had a tag. Returns 1 if the
   read is judged here. */
int ul_lost_read(long long cycle, uint32_t observed, uint32_t counted) {
  uint32_t open = (uint32_t)cqm_ul_skips_open();
  if (!open) return 0;
  if (observed < counted || observed > counted + open)
    dpi_error("read TX_LOST %u at cycle %lld, expected %u to %u after a MAC reset", observed, cycle, counted,
              counted + open);
  if (lost_reads.count == LOST_READS) {
    dpi_error("scenario: more than %d TX_LOST reads after a MAC reset", LOST_READS);
    return 1;
  }
  lost_reads.cycle[lost_reads.count] = cycle;
  lost_reads.observed[lost_reads.count] = observed;
  lost_reads.counted[lost_reads.count] = counted;
  lost_reads.resets[lost_reads.count] = lost_reads.resets_seen;
  lost_reads.count++;
  return 1;
}

/* A read made before a later MAC reset only bounds the count, because that reset's frames came after it */
static void settle_lost_reads(uint32_t passed) {
  for (int i = 0; i < lost_reads.count; i++) {
    uint32_t exact = lost_reads.counted[i] + passed;
    int bound_only = lost_reads.resets[i] < lost_reads.resets_seen;
    if (bound_only ? lost_reads.observed[i] > exact : lost_reads.observed[i] != exact)
      dpi_error("read TX_LOST %u at cycle %lld, expected %s%u once the next packet showed %u passed over",
                lost_reads.observed[i], lost_reads.cycle[i], bound_only ? "at most " : "", exact, passed);
  }
  lost_reads.count = 0;
}

static void unsettled_lost_reads(const char *why) {
  for (int i = 0; i < lost_reads.count; i++)
    dpi_error("scenario: TX_LOST read at cycle %lld after a MAC reset never settled, %s", lost_reads.cycle[i],
              why);
  lost_reads.count = 0;
}

static int ulcmd_held_at(uint64_t local);

/* SCENARIO SIDE */
int cmd_capture(uint64_t not_before, const cqm_capture_t *capture, int gap_percent) {
  int p = capture->port;
  if (!captures) captures = (capture_t *)calloc(MAX_CAPTURES, sizeof(capture_t));
  if (capture_count == MAX_CAPTURES || port[p].count == MAX_CAPTURES) {
    fprintf(stdout, "ERROR model: capture list full\n");
    exit(1);
  }
  capture_t *c = &captures[capture_count];
  c->data = *capture;
  c->not_before = not_before;
  c->gap_percent = gap_percent;
  c->job = -1;

  /* Each port serves its packets in time order */
  int at = port[p].count++;
  while (at > 0 && (int64_t)(captures[port[p].queue[at - 1]].not_before - not_before) > 0) {
    port[p].queue[at] = port[p].queue[at - 1];
    at--;
  }
  port[p].queue[at] = capture_count;
  if (tb_cycle_of(not_before) + 400000 > sc.watchdog) sc.watchdog = tb_cycle_of(not_before) + 400000;
  return capture_count++;
}

/* PRBs first_prb to first_prb + count - 1 of random IQ */
void capture_fill(cqm_capture_t *capture, int first_prb, int count, uint32_t *state) {
  capture->prbs = count;
  for (int i = 0; i < count; i++) {
    capture->prb[i] = (int16_t)(first_prb + i);
    for (int v = 0; v < 24; v++) capture->iq[i][v] = (int16_t)odu_random(state);
  }
}

void ul_start(const char *pcap_path) {
  free(captures);
  captures = NULL;
  capture_count = 0;
  memset(port, 0, sizeof(port));
  memset(&rx, 0, sizeof(rx));
  memset(pending, 0, sizeof(pending));
  pending_head = pending_tail = 0;
  memset(&tx, 0, sizeof(tx));
  memset(&ul_sc, 0, sizeof(ul_sc));
  ul_sc.ulcmd_ready_percent = 100;
  ul_sc.mac_ready_percent = 100;
  cqm_ul_cmd_held = ulcmd_held_at;
  tx.random = 0x5EED0u + (uint32_t)sc.seed * 2246822519u;
  tx.released = -1000000;
  tx.ready_low = -1000000;
  memset(&firsts, 0, sizeof(firsts));
  if (pcap_path && pcap_path[0]) {
    char path[700];
    snprintf(tx.pcap_path, sizeof(tx.pcap_path), "%s.tx.pcap", pcap_path);
    tx.pcap = odu_pcap_open(tx.pcap_path);
    snprintf(path, sizeof(path), "%s.json", tx.pcap_path);
    FILE *belief = fopen(path, "w");
    if (belief) fclose(belief);
  }
}

/* A reset of the MAC side drops the timestamps the MAC still owes, and each of their frames is lost */
static void drop_pending(uint64_t now) {
  while (pending_head != pending_tail) {
    int slot = pending_head % OUTSTANDING;
    if (!pending[slot].drop && !pending[slot].stale && !pending[slot].overtaken) {
      cqm_count(CQM_GLOBAL(CQM_TX_LOST));
      if (pending[slot].packet->stream < 0) cqm_dm_lost(pending[slot].packet, now);
    }
    free(pending[slot].packet);
    pending_head++;
  }
}

/* A reset of the radio side alone leaves the MAC returning the timestamps it owes, which the egress must
   drop. The counters they would have made were cleared with the rest. */
static void orphan_pending(void) {
  for (int i = pending_head; i != pending_tail; i++) {
    int slot = i % OUTSTANDING;
    free(pending[slot].packet);
    pending[slot].packet = NULL;
    pending[slot].stale = 1;
  }
}

void ul_reset_planned(uint64_t cycle, int domains) {
  if ((domains & RESET_MAC) && tx.mac_reset_count < MAX_RESETS)
    tx.mac_resets[tx.mac_reset_count++] = (long long)cycle;
}

void ul_reset_done(long long cycle, int domains) {
  tx.released = cycle;
  tx.expected_tag = 0;
  tx.previous_returned = 0;
  if (!(domains & RESET_RADIO)) return;
  unsettled_lost_reads("because a radio reset came first");
  orphan_pending();
  for (int p = 0; p < PORTS; p++) {
    if (port[p].next < port[p].count && port[p].beat > 0) captures[port[p].queue[port[p].next]].job = -1;
  }
}

/* DPI: READY PERCENTAGES */
int cqf_ul_ready(int which) { return which == UL_READY_CMD ? ul_sc.ulcmd_ready_percent : ul_sc.mac_ready_percent; }

/* Section command holds, as the scenario asks for them */
static int ulcmd_held_at(uint64_t local) {
  for (int i = 0; i < ul_sc.ulcmd_holds && i < UL_HOLDS; i++) {
    int64_t into = (int64_t)(local - ul_sc.ulcmd_hold_at[i]);
    if (into >= 0 && into < ul_sc.ulcmd_hold_length) return 1;
  }
  return 0;
}

int cqf_ulcmd_held(long long cycle) {
  uint64_t local;
  if (!ul_sc.ulcmd_holds || !dpi_local(cycle, &local)) return 0;
  return ulcmd_held_at(local);
}

/* Timestamps of no frame, one a MAC cycle, counting down (or up) from the tag of the last one returned.
   They wait until no frame is outstanding and no uplink job is left to send. */
void cmd_ts_strays(uint64_t not_before, int count, int step) {
  if (tx.stray_runs == STRAY_RUNS) {
    fprintf(stdout, "ERROR model: stray timestamp runs full\n");
    exit(1);
  }
  tx.strays[tx.stray_runs].not_before = not_before;
  tx.strays[tx.stray_runs].left = count;
  tx.strays[tx.stray_runs].step = step;
  tx.strays[tx.stray_runs].next_tag = -1;
  tx.stray_runs++;
  if (tb_cycle_of(not_before) + 400000 > sc.watchdog) sc.watchdog = tb_cycle_of(not_before) + 400000;
}

/* DPI: FFT AND PRACH SOURCES */
static int beats_of(const cqm_capture_t *c) { return 3 * c->prbs + c->tail_beats; }

void cqf_cap_step(int p, long long cycle, int taken, int *valid, svBitVecVal *data, int *last, int *stream,
                  int *frame, int *subframe, int *slot, int *symbol, int *prb) {
  uint64_t local;
  int aligned = dpi_local(cycle, &local);
  *valid = 0;
  *last = 0;
  if (port[p].next >= port[p].count) return;
  capture_t *c = &captures[port[p].queue[port[p].next]];
  const cqm_capture_t *d = &c->data;

  /* The beat on the port in this cycle was taken */
  if (taken) {
    if (!port[p].presenting) dpi_error("port %d: beat taken that was not offered at cycle %lld", p, cycle);
    if (port[p].beat == 0) c->job = cqm_ul_capture_start(d, local);
    port[p].beat++;
    port[p].presenting = 0;
    if (port[p].beat == beats_of(d)) {
      cqm_ul_capture_end(c->job, local);
      if (ul_sc.inside_ta3 && c->job >= 0 && (int64_t)(local - cqm_ul_job_eligible(c->job)) > 0)
        dpi_error("scenario: stream %d symbol %d landed at %llu, after its eligible time", d->stream, d->symbol,
                  (unsigned long long)local);
      port[p].next++;
      port[p].beat = 0;
      if (port[p].next >= port[p].count) return;
      c = &captures[port[p].queue[port[p].next]];
      d = &c->data;
    }
  }

  /* A beat stays on the port until taken; between beats a gap may be left */
  if (!port[p].presenting) {
    if (!aligned || (int64_t)(local + 1 - c->not_before) < 0) return;
    if (c->gap_percent && (int)(next_random() % 100) < c->gap_percent) return;
    port[p].presenting = 1;
  }
  int beat = port[p].beat, index = beat / 3, part = beat % 3;
  if (index >= d->prbs) index = d->prbs - 1;
  for (int k = 0; k < 4; k++) {
    int re = 4 * part + k;
    uint16_t i = beat < 3 * d->prbs ? (uint16_t)d->iq[index][2 * re] : 0x1111;
    uint16_t q = beat < 3 * d->prbs ? (uint16_t)d->iq[index][2 * re + 1] : 0x2222;
    data[k] = (uint32_t)q << 16 | i;
  }
  *valid = 1;
  *last = beat == beats_of(d) - 1;
  *stream = d->stream;
  *frame = d->frame;
  *subframe = d->subframe;
  *slot = d->slot;
  *symbol = d->symbol;
  *prb = beat < 3 * d->prbs ? d->prb[index] : d->prb[d->prbs - 1] + 1;
}

/* DPI: SECTION COMMANDS */
int cqf_ulcmd(long long cycle, int stream, int type, int frame, int subframe, int slot, int start_symbol,
              int num_symbol, int section_id, int start_prb, int num_prb, int re_mask, int beam, int freq_offset,
              int frame_structure, int time_offset, int cp_length) {
  cqm_ulcmd_t e;
  if (!cqm_ulcmd_next(&e)) {
    dpi_error("ulcmd at cycle %lld (stream %d section %d) that the model does not expect", cycle, stream,
              section_id);
    return 1;
  }
  int same = stream == e.stream && type == e.section_type && frame == e.frame && subframe == e.subframe &&
             slot == e.slot && start_symbol == e.start_symbol && num_symbol == e.num_symbol &&
             section_id == e.section_id && start_prb == e.start_prb && num_prb == e.num_prb &&
             re_mask == e.re_mask && beam == e.beam && freq_offset == e.freq_offset &&
             frame_structure == e.frame_structure && time_offset == e.time_offset && cp_length == e.cp_length;
  if (same) return 0;
  dpi_error("ulcmd at cycle %lld: stream %d type %d %d/%d/%d symbols %d+%d section %d prb %d+%d mask 0x%03x beam %d "
            "foff %d fs 0x%02x toff %d cp %d; expected stream %d type %d %d/%d/%d symbols %d+%d section %d "
            "prb %d+%d mask 0x%03x beam %d foff %d fs 0x%02x toff %d cp %d",
            cycle, stream, type, frame, subframe, slot, start_symbol, num_symbol, section_id, start_prb, num_prb,
            re_mask, beam, freq_offset, frame_structure, time_offset, cp_length, e.stream, e.section_type,
            e.frame, e.subframe, e.slot, e.start_symbol, e.num_symbol, e.section_id, e.start_prb, e.num_prb,
            e.re_mask, e.beam, e.freq_offset, e.frame_structure, e.time_offset, e.cp_length);
  return 1;
}

/* DPI: MAC TX */
int cqf_mac_tx_ready(long long cycle) {
  uint64_t local;
  int ready;
  if (dpi_local(cycle, &local) && ul_sc.mac_hold_until &&
      (int64_t)(local - ul_sc.mac_hold_from) >= 0 && (int64_t)(local - ul_sc.mac_hold_until) < 0)
    ready = 0;
  else
    ready = (int)(next_random() % 100) < ul_sc.mac_ready_percent;
  if (!ready) tx.ready_low = cycle;
  return ready;
}

/* No frame starts toward the MAC from STEP_HOLD_START cycles before a step, so a first beat presented
   in the last STEP_HOLD_START - STEP_CROSSING_MAX cycles before it, or in the first STEP_CROSSING_MIN
   after it, breaks the hold unless the MAC held the frame back */
static int inside_step_hold(long long presented, long long since) {
  long long from = since - (STEP_HOLD_START - STEP_CROSSING_MAX) + EDGE_SLACK;
  long long to = since + STEP_CROSSING_MIN - 1 - EDGE_SLACK;
  return presented >= from && presented <= to;
}

void ul_step_seen(long long since) {
  for (int i = 0; i < FIRST_BEATS && i < firsts.count; i++)
    if (!firsts.held[i] && inside_step_hold(firsts.presented[i], since))
      dpi_error("egress first beat presented at %lld, %lld cycles before a step of local time", firsts.presented[i],
                since - firsts.presented[i]);
}

static void write_frame(const cqm_packet_t *packet, const uint8_t *bytes, int length, uint64_t local) {
  odu_frame_t frame;
  char path[700];
  uint64_t seconds;
  uint32_t nanoseconds;
  if (!tx.pcap) return;
  memset(&frame, 0, sizeof(frame));
  memcpy(frame.bytes, bytes, (size_t)length);
  frame.length = length;
  cqm_local_to_ptp(local, &seconds, &nanoseconds);
  odu_pcap_write(tx.pcap, &frame, seconds * 1000000000ull + nanoseconds);
  snprintf(path, sizeof(path), "%s.json", tx.pcap_path);
  FILE *belief = fopen(path, "a");
  if (belief) {
    fprintf(belief, "%s\n", packet->belief);
    fclose(belief);
  }
}

static void frame_done(long long cycle, int user, int cut) {
  uint64_t presented, accepted, now;
  char why[512];
  cqm_packet_t *packet = (cqm_packet_t *)malloc(sizeof(cqm_packet_t));
  packet->length = 0;
  dpi_local_then(rx.presented, &presented);
  dpi_local_then(rx.accepted, &accepted);
  dpi_local(cycle, &now);
  cqm_dm_frame_start(presented);
  rx.active = 0;
  tx.frames++;
  int previous_returned = tx.previous_returned;
  tx.previous_returned = 0;

  /* A frame the radio reset cut goes to the MAC with tuser, which drops it */
  if (user) {
    free(packet);
    return;
  }
  if (rx.tag != (tx.expected_tag & 0xFF))
    dpi_error("egress tag %d at cycle %lld, expected %d", rx.tag, rx.accepted, tx.expected_tag & 0xFF);
  tx.expected_tag = rx.tag + 1;

  int delay = cqm_dm_is_delay(rx.bytes, rx.length);
  int skips_open = cqm_ul_skips_open();
  uint32_t lost_before = cqm_counter(CQM_GLOBAL(CQM_TX_LOST));
  int result = delay ? cqm_dm_take(rx.bytes, rx.length, presented, now, cut, packet, why, sizeof(why))
                     : cqm_ul_take(rx.bytes, rx.length, presented, cut, packet, why, sizeof(why));
  if (skips_open && !cqm_ul_skips_open()) settle_lost_reads(cqm_counter(CQM_GLOBAL(CQM_TX_LOST)) - lost_before);
  if (result > 0) dpi_error("egress frame at cycle %lld: %s", rx.accepted, why);
  if (result < 0 || (result > 0 && packet->length == 0)) {
    free(packet);
    return;
  }
  if (!delay && cqm_ul_edf_check(packet, presented, why, sizeof(why)))
    dpi_error("egress frame at cycle %lld out of deadline order: %s", rx.presented, why);
  /* Only a frame that the MAC held back may still be in the crossing when a backward step of D cycles
     comes, and it can then be up to D - 8 cycles early on the new timeline */
  long long step_at;
  int64_t step_size, allowed = 0;
  if (rx.held && dpi_last_step(rx.presented, &step_at, &step_size) && step_size < -STEP_CROSSING_MIN &&
      rx.presented - step_at < STEP_CROSSING_MAX)
    allowed = -step_size - STEP_CROSSING_MIN;
  if (!delay && (int64_t)(presented - packet->eligible) < -allowed)
    dpi_error("egress frame of stream %d presented at %llu, %lld cycles before its eligible time %llu",
              packet->stream, (unsigned long long)presented, (long long)(packet->eligible - presented),
              (unsigned long long)packet->eligible);
  if (cut) {
    tx.cut++;
    cqm_count(CQM_GLOBAL(CQM_TX_LOST));
    if (delay) cqm_dm_lost(packet, now);
    free(packet);
    return;
  }
  write_frame(packet, rx.bytes, rx.length, accepted);

  /* Timestamp, returned in order */
  int n = (int)(tx.frames);
  int slot = pending_tail % OUTSTANDING;
  int most = ul_sc.ts_return_max ? ul_sc.ts_return_max : TS_RETURN_MAX;
  long long due = cycle + 4 + ul_sc.ts_return_min + (long long)(next_random() % (uint32_t)(most - ul_sc.ts_return_min));
  if (most > TS_RETURN_LIMIT) dpi_error("scenario: timestamps returned past the MAC's bound");
  if (due <= tx.last_due) due = tx.last_due + 1;
  tx.last_due = due;
  pending[slot].tag = rx.tag;
  pending[slot].local = accepted;
  pending[slot].due = due;
  pending[slot].drop = ul_sc.ts_drop_every && n % ul_sc.ts_drop_every == 0;
  pending[slot].corrupt = !pending[slot].drop && ul_sc.ts_corrupt_every && n % ul_sc.ts_corrupt_every == 0;

  /* A repeated tag is only a tag of no frame once the frame before has its own timestamp back */
  pending[slot].repeat = !pending[slot].drop && !pending[slot].corrupt && previous_returned &&
                         ul_sc.ts_stale_every && n % ul_sc.ts_stale_every == 0;
  pending[slot].corrupt |= pending[slot].repeat;
  tx.previous_returned = !pending[slot].drop && !pending[slot].corrupt;
  pending[slot].packet = packet;
  pending[slot].overtaken = 0;
  pending[slot].frame = tx.frames;
  pending_tail++;

  /* The frame before comes back behind this one, so this one passes over it and its own tag is then of
     no frame */
  int before = (pending_tail - 2) % OUTSTANDING;
  if (ul_sc.ts_swap_every && n % ul_sc.ts_swap_every == 0 && pending_tail - pending_head >= 2 && !delay &&
      pending[slot].packet->stream >= 0 && pending[before].frame + 1 == tx.frames && !pending[before].drop &&
      !pending[before].corrupt && !pending[before].stale && !pending[before].overtaken &&
      pending[before].packet->stream >= 0 && !pending[slot].drop && !pending[slot].corrupt) {
    long long due_before = pending[before].due, due_here = pending[slot].due;
    int tag_before = pending[before].tag;
    uint64_t local_before = pending[before].local;
    cqm_packet_t *packet_before = pending[before].packet;
    pending[before].tag = pending[slot].tag;
    pending[before].local = pending[slot].local;
    pending[before].packet = pending[slot].packet;
    pending[before].due = due_before;
    pending[slot].tag = tag_before;
    pending[slot].local = local_before;
    pending[slot].packet = packet_before;
    pending[slot].due = due_here;
    pending[slot].overtaken = 1;
    tx.lost++;
    tx.unknown++;
    cqm_count(CQM_GLOBAL(CQM_TX_LOST));
    cqm_count(CQM_GLOBAL(CQM_TX_TS_UNKNOWN));
  }
  if (pending[slot].drop || pending[slot].corrupt) {
    tx.lost++;
    cqm_count(CQM_GLOBAL(CQM_TX_LOST));
    if (delay) cqm_dm_lost(packet, now);
  }
  if (pending[slot].corrupt) {
    tx.unknown++;
    cqm_count(CQM_GLOBAL(CQM_TX_TS_UNKNOWN));
  }
}

/* Beats as the MAC accepts them. Cycles are those of clk_radio. */
int cqf_mac_tx_beat(long long presented, long long accepted, long long data, int keep, int last, int user,
                    int tag, int first) {
  if (first) {
    if (rx.active) dpi_error("egress first beat inside a frame at cycle %lld", accepted);
    if (presented - tx.released < QUIET_CYCLES)
      dpi_error("egress frame started at cycle %lld, %lld cycles after a reset ended", presented,
                presented - tx.released);
    rx.active = 1;
    rx.length = 0;
    rx.presented = presented;
    rx.accepted = accepted;
    rx.tag = tag;
    rx.held = tx.ready_low >= presented - STEP_CROSSING_MAX - READY_SLACK;
    long long step_at;
    int64_t step_size;
    if (!rx.held && dpi_last_step(presented, &step_at, &step_size) && inside_step_hold(presented, step_at))
      dpi_error("egress first beat presented at %lld, %lld cycles after a step of local time", presented,
                presented - step_at);
    firsts.presented[firsts.count % FIRST_BEATS] = presented;
    firsts.held[firsts.count % FIRST_BEATS] = rx.held;
    firsts.count++;
  } else if (!rx.active) {
    dpi_error("egress beat outside a frame at cycle %lld", accepted);
    return 1;
  }
  if (!last && keep != 0xFF) dpi_error("egress tkeep 0x%02x before the last beat at cycle %lld", keep, accepted);
  for (int i = 0; i < 8; i++) {
    if (!((keep >> (7 - i)) & 1)) {
      if (keep & ((1 << (7 - i)) - 1)) dpi_error("egress tkeep 0x%02x not leading ones", keep);
      break;
    }
    if (rx.length < (int)sizeof(rx.bytes)) rx.bytes[rx.length++] = (uint8_t)((uint64_t)data >> (56 - 8 * i));
  }
  if (user && !last) dpi_error("egress tuser without tlast at cycle %lld", accepted);
  if (last) frame_done(accepted, user, 0);
  return 0;
}

/* A reset of the MAC side cut the frame being received */
void cqf_mac_tx_cut(long long cycle) {
  if (rx.active) frame_done(cycle, 0, 1);
}

void cqf_mac_reset(long long cycle) {
  uint64_t now;
  dpi_local(cycle, &now);
  drop_pending(now);
  cqm_ul_mac_reset();
  lost_reads.resets_seen++;
}

/* No timestamp comes back just before a reset of the MAC side, which may drop it in the crossing */
static int mac_reset_near(long long cycle) {
  for (int i = 0; i < tx.mac_reset_count; i++)
    if (tx.mac_resets[i] >= cycle && tx.mac_resets[i] - cycle <= TS_HOLD_CYCLES) return 1;
  return 0;
}

static int stray_due(long long cycle) {
  uint64_t local;
  char why[512];
  while (tx.stray_run < tx.stray_runs && !tx.strays[tx.stray_run].left) tx.stray_run++;
  if (tx.stray_run == tx.stray_runs || !dpi_local(cycle, &local) ||
      (int64_t)(local - tx.strays[tx.stray_run].not_before) < 0)
    return 0;
  if (pending_head != pending_tail || rx.active || cycle - tx.released < QUIET_CYCLES || mac_reset_near(cycle))
    return 0;
  return cqm_ul_jobs_left(why, sizeof(why)) == 0;
}

void cqf_txts_poll(long long cycle, int *valid, int *tag, long long *seconds, int *nanoseconds) {
  *valid = 0;
  if (stray_due(cycle)) {
    uint64_t local, s;
    uint32_t ns;
    dpi_local(cycle, &local);
    if (tx.strays[tx.stray_run].next_tag < 0) tx.strays[tx.stray_run].next_tag = tx.last_tag;
    tx.strays[tx.stray_run].next_tag = (tx.strays[tx.stray_run].next_tag + tx.strays[tx.stray_run].step) & 0xFF;
    tx.strays[tx.stray_run].left--;
    cqm_local_to_ptp(local, &s, &ns);
    *valid = 1;
    *tag = tx.strays[tx.stray_run].next_tag;
    *seconds = (long long)s;
    *nanoseconds = (int)ns;
    tx.unknown++;
    cqm_count(CQM_GLOBAL(CQM_TX_TS_UNKNOWN));
    return;
  }
  while (pending_head != pending_tail) {
    int slot = pending_head % OUTSTANDING;
    uint64_t s;
    uint32_t ns;
    if (pending[slot].due > cycle || mac_reset_near(cycle)) return;
    pending_head++;
    if (pending[slot].drop) {
      free(pending[slot].packet);
      continue;
    }
    cqm_local_to_ptp(pending[slot].local, &s, &ns);
    *valid = 1;
    if (pending[slot].repeat)
      *tag = (pending[slot].tag - 1) & 0xFF;
    else
      *tag = pending[slot].corrupt ? (pending[slot].tag ^ 0x80) : pending[slot].tag;
    *seconds = (long long)s;
    *nanoseconds = (int)ns;
    tx.stale += pending[slot].stale;
    if (!pending[slot].corrupt && !pending[slot].stale && !pending[slot].overtaken) tx.last_tag = pending[slot].tag;
    if (pending[slot].overtaken) {
      free(pending[slot].packet);
      return;
    }
    if (!pending[slot].corrupt && !pending[slot].stale && pending[slot].packet->stream < 0) {
      uint64_t now;
      dpi_local(cycle, &now);
      cqm_dm_sent(pending[slot].packet, s, ns, now);
    } else if (!pending[slot].corrupt && !pending[slot].stale) {
      tx.sent++;
      if ((int64_t)(pending[slot].local - pending[slot].packet->deadline) > 0) {
        tx.late++;
        if (ul_sc.inside_ta3)
          dpi_error("stream %d packet %d left at %llu, after its deadline %llu", pending[slot].packet->stream,
                    pending[slot].packet->index, (unsigned long long)pending[slot].local,
                    (unsigned long long)pending[slot].packet->deadline);
      }
      cqm_ul_sent(pending[slot].packet, pending[slot].local);
    }
    free(pending[slot].packet);
    return;
  }
}

/* END OF TEST */
void ul_finish(long long cycle) {
  char why[512];
  int left = cqm_ul_jobs_left(why, sizeof(why));
  if (left) dpi_error("%d uplink jobs not sent by cycle %lld, first %s", left, cycle, why);
  if (left)
    unsettled_lost_reads("because uplink jobs were left");
  else
    settle_lost_reads(0);
  if (cqm_ulcmd_pending()) dpi_error("%d section commands never came", cqm_ulcmd_pending());
  if (cqm_ul_open_outcomes(why, sizeof(why)))
    dpi_error("scenario: %d captures meet a capture buffer outcome the specification leaves open, first %s",
              cqm_ul_open_outcomes(why, sizeof(why)), why);
  for (int p = 0; p < PORTS; p++)
    if (port[p].next < port[p].count)
      dpi_error("port %d: %d of %d capture packets taken", p, port[p].next, port[p].count);
  if (pending_head != pending_tail) dpi_error("%d egress timestamps still due", pending_tail - pending_head);
  for (int i = 0; i < tx.stray_runs; i++)
    if (tx.strays[i].left) dpi_error("scenario: %d stray timestamps never returned", tx.strays[i].left);
  if (tx.pcap) {
    char path[700], carrier[128];
    fclose(tx.pcap);
    tx.pcap = NULL;
    snprintf(path, sizeof(path), "%s.prefs", tx.pcap_path);
    FILE *prefs = fopen(path, "w");
    if (prefs) {
      int width = ul_sc.static_comp >> 4 ? ul_sc.static_comp >> 4 : 16;
      cqm_ul_carrier_prefs(carrier, sizeof(carrier));
      fprintf(prefs,
              "oran_fh_cus.oran.ud_comp_hdr_up:%s\noran_fh_cus.oran.ud_comp_up:%s\n"
              "oran_fh_cus.oran.iq_bitwidth_up:%d\n%s",
              (cqm_eaxc_ul(0) >> 22) & 1 ? "TRUE" : "FALSE",
              ul_sc.static_comp ? "Block Floating Point Compression" : "No Compression", width, carrier);
      fclose(prefs);
    }
  }
  fprintf(stdout,
          "model: %llu egress frames, %llu timestamps matched, %llu late, %llu lost, %llu unknown tags, %llu cut, "
          "%llu returned after a radio reset\n",
          (unsigned long long)tx.frames, (unsigned long long)tx.sent, (unsigned long long)tx.late,
          (unsigned long long)tx.lost, (unsigned long long)tx.unknown, (unsigned long long)tx.cut,
          (unsigned long long)tx.stale);
}
