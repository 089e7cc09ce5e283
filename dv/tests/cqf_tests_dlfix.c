#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIRST_FRAME 1000ull
#define EAXC_BASE 0x0500
#define MAX_QUEUED 4096

enum { W_MIN_UP, W_MAX_UP, W_TCP_ADV, W_MIN_CP_UL, W_MAX_CP_UL, W_TA3_MIN, W_TA3_MAX };

/* PLAN */
static struct {
  uint32_t eaxc[CQM_ENTRIES];
  uint32_t eaxc_ul[CQM_ENTRIES];
  int prbs[CQM_STREAMS];
  int prbs_ul[CQM_STREAMS];
  uint32_t latency[CQM_STREAMS];
  uint64_t t0, epoch, boundary, pps_cycle;
  uint32_t window_ns[7];
  uint64_t window[7];
  uint32_t data_slot[CQM_STREAMS]; /* absolute slot plus one whose C-plane message is queued */
} fx;

static uint32_t rnd(void) { return odu_random(&sc.random); }
static int below(int n) { return n > 0 ? (int)(rnd() % (uint32_t)n) : 0; }
static int between(int low, int high) { return low + below(high - low + 1); }

static int on(int s) { return fx.prbs[s] != 0; }

static uint64_t air_of(uint64_t frame_count, int mu, int subframe, int n) {
  return fx.epoch + frame_count * CQM_CYCLES_PER_FRAME + (uint64_t)subframe * CQM_CYCLES_PER_SUBFRAME +
         symbol_offset(mu, n);
}

/* A symbol of one numerology, n counted within its subframe */
typedef struct {
  uint64_t frame_count;
  int subframe, n;
  uint64_t air;
} symbol_t;

static symbol_t symbol_from(int mu, uint64_t t) {
  symbol_t y;
  y.frame_count = (t - fx.epoch) / CQM_CYCLES_PER_FRAME;
  for (;; y.frame_count++)
    for (y.subframe = 0; y.subframe < 10; y.subframe++)
      for (y.n = 0; y.n < (14 << mu); y.n++) {
        y.air = air_of(y.frame_count, mu, y.subframe, y.n);
        if (y.air >= t) return y;
      }
}

static symbol_t symbol_after(int mu, symbol_t y) { return symbol_from(mu, y.air + 1); }

static uint32_t abs_slot(int mu, symbol_t y) {
  return (uint32_t)((((y.frame_count * 10 + (uint64_t)y.subframe) << mu) + (uint64_t)(y.n / 14)) & 0xFFFF);
}

/* First release of stream s at or after t, on the current timeline */
static uint64_t release_from(int s, uint64_t t) {
  return symbol_from(s & 3, t + fx.latency[s]).air - fx.latency[s];
}

static int release_between(int s, uint64_t low, uint64_t high) { return release_from(s, low) < high; }

static int any_release_between(uint64_t low, uint64_t high) {
  for (int s = 0; s < CQM_STREAMS; s++)
    if (on(s) && release_between(s, low, high)) return 1;
  return 0;
}

static uint64_t first_ns_above(uint64_t cycles) {
  uint64_t ns = cycles * 3125 / 1536;
  while (cqm_ns_to_cycles(ns) <= cycles) ns++;
  return ns;
}

static uint32_t entry_word(int n, int mu_mask, int def_mu, int up_comp, uint8_t static_comp) {
  return (uint32_t)(EAXC_BASE + n) | 1u << 16 | (uint32_t)mu_mask << 17 | (uint32_t)def_mu << 20 |
         (uint32_t)up_comp << 22 | (uint32_t)static_comp << 24;
}

static void plan_reset(void) {
  memset(&fx, 0, sizeof(fx));
  fixed_timeline(FIRST_FRAME, &fx.t0, &fx.boundary, &fx.epoch);
}

/* Latencies move up together until no first release falls where the model cannot tell it */
static void clear_first_releases(void) {
  uint64_t low = fx.t0 + CQM_FIRST_RELEASE_GAP, high = low + CQM_DERIVE_CYCLES;
  for (int tries = 0; tries < 400; tries++) {
    if (!any_release_between(low - 64, high + 64)) return;
    for (int s = 0; s < CQM_STREAMS; s++)
      if (on(s)) fx.latency[s] += 97;
  }
  dpi_error("scenario: no latency clear of the first release");
}

static void use_windows(const uint32_t *ns) {
  for (int i = 0; i < 7; i++) {
    fx.window_ns[i] = ns[i];
    fx.window[i] = cqm_ns_to_cycles(ns[i]);
  }
}

/* Registers, then the first 1PPS and the window set, which takes effect at the boundary */
static void start(uint64_t c, const char *prefs) {
  uint64_t first = c;
  use_timeline(fx.t0, prefs);
  c = write_addresses(c, 0);
  for (int n = 0; n < CQM_ENTRIES; n++) {
    if (fx.eaxc[n]) cmd_write(c++, CQM_REG_EAXC_DL + 4 * n, fx.eaxc[n]);
    if (fx.eaxc_ul[n]) cmd_write(c++, CQM_REG_EAXC_UL + 4 * n, fx.eaxc_ul[n]);
    for (int mu = 0; mu < 3; mu++) {
      int s = n << 2 | mu;
      if (fx.prbs_ul[s]) cmd_write(c++, CQM_REG_STREAM_UL + 4 * s, (uint32_t)fx.prbs_ul[s] | 1u << 31);
      if (!on(s)) continue;
      cmd_write(c++, CQM_REG_LATENCY_DL + 4 * s, fx.latency[s]);
      cmd_apb(c++, CQM_REG_STREAM_DL + 4 * s, 1, (uint32_t)fx.prbs[s] | 1u << 31, 0xF, APB_TAKEN);
    }
  }
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)fx.epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(fx.epoch >> 32));
  fx.pps_cycle = first + 4 * (c - first) + 100 + CQM_TOD_LEAD;
  sc.pps_cycle = fx.pps_cycle;
  cmd_pps(fx.pps_cycle, TOD_SECONDS, 0);

  c = fx.pps_cycle + 400;
  for (int i = 0; i < 7; i++) cmd_write(c + i, CQM_REG_T2A_MIN_UP + 4 * i, fx.window_ns[i]);
  cmd_write(c + 7, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + 130, CQM_REG_WIN_CTRL);
}

/* The default window set, with latencies moved clear of the first release */
static void start_default_windows(void) {
  use_windows((const uint32_t[7]){NS_T2A_MIN_UP, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                  NS_TA3_MIN, NS_TA3_MAX});
  clear_first_releases();
  start(10, uncompressed_prefs);
}

/* FRAMES */
typedef struct {
  int id, start_prb, num_prb, start_symbol, num_symbol, beam;
} csec_t;

typedef struct {
  int id, start_prb, num_prb;
  uint8_t comp;
} usec_t;

static uint16_t eaxc_of(int entry) { return (uint16_t)(EAXC_BASE + entry); }

static int quiet_control; /* section fields are left out of the dissector record */
static uint8_t control_comp; /* udCompHdr of the C-plane common header */

/* Sections carry their own start symbol, so symInc is set where it moves on by one */
static void build_control(odu_frame_t *frame, int entry, int direction, int type, int mu, symbol_t y,
                          const csec_t *sections, int count) {
  odu_header_t h = ecpri_header(2, eaxc_of(entry));
  odu_cplane_t c;
  cplane_begin(&c, direction, y.frame_count, y.subframe, y.n / 14, sections[0].start_symbol, type);
  c.frame_structure = (uint8_t)(0xC0 | mu);
  c.cp_length = 144;
  c.comp_hdr = control_comp;
  for (int i = 0; i < count; i++) {
    odu_csection_t *s = cplane_add(&c, sections[i].id, sections[i].start_prb, sections[i].num_prb,
                                   sections[i].num_symbol, sections[i].beam);
    s->sym_inc = (uint8_t)(i > 0 && sections[i].start_symbol == sections[i - 1].start_symbol + 1);
    if (i > 0 && sections[i].start_symbol != sections[i - 1].start_symbol + s->sym_inc)
      dpi_error("scenario: section %d of a C-plane message cannot start at symbol %d", i, sections[i].start_symbol);
  }
  odu_begin(frame, &h);
  frame->quiet = quiet_control;
  odu_add_cplane(frame, &c);
  odu_finish(frame, &h);
}

/* Each section carries its udCompHdr, unless the entry has UP_COMP clear */
static int comp_in_sections = 1;

static void build_data(odu_frame_t *frame, int entry, symbol_t y, const usec_t *sections, int count) {
  static uint8_t payload[ODU_MAX_SECTIONS][CQM_MAX_PRB * 48];
  odu_header_t h = ecpri_header(0, eaxc_of(entry));
  odu_uplane_t u;
  uplane_begin(&u, 1, y.frame_count, y.subframe, y.n / 14, y.n % 14);
  for (int i = 0; i < count; i++) {
    uplane_add(&u, sections[i].id, sections[i].start_prb, sections[i].num_prb, comp_in_sections, sections[i].comp,
               payload[i]);
    odu_fill_prbs(payload[i], sections[i].num_prb, sections[i].comp, &sc.random);
  }
  uplane_message(frame, &h, &u);
}

static const char *const section_keys[3] = {"oran_fh_cus.sectionId", "oran_fh_cus.startPrbu", "oran_fh_cus.numPrbu"};

/* SCHEDULE */
typedef struct {
  uint64_t arrival, sent, end;
  odu_frame_t *frame;
  int order, exact;
} queued_t;

static queued_t queued[MAX_QUEUED];
static int queued_count;
static uint8_t next_sequence[3][CQM_ENTRIES];
static uint64_t last_end;

static queued_t *queue_frame(uint64_t arrival, const odu_frame_t *frame) {
  queued_t *q = &queued[queued_count];
  if (queued_count == MAX_QUEUED) {
    dpi_error("scenario: more than %d frames", MAX_QUEUED);
    exit(1);
  }
  q->arrival = arrival;
  q->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *q->frame = *frame;
  q->order = queued_count++;
  q->exact = 0;
  return q;
}

static int by_arrival(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->arrival != b->arrival) return a->arrival < b->arrival ? -1 : 1;
  return a->order - b->order;
}

/* Sends in arrival order, numbering SEQ_ID per plane and entry in that order */
static void send_queued(void) {
  qsort(queued, (size_t)queued_count, sizeof(queued_t), by_arrival);
  for (int i = 0; i < queued_count; i++) {
    queued_t *q = &queued[i];
    const uint8_t *e = q->frame->bytes + q->frame->ecpri_offset;
    int plane = e[1] == 0 ? 1 : (e[8] >> 7) ? 0 : 2;
    int entry = ((e[4] << 8 | e[5]) - EAXC_BASE) & (CQM_ENTRIES - 1);
    frame_set_sequence(q->frame, next_sequence[plane][entry]++);
    q->sent = cmd_frame(q->arrival, q->frame, 0, 0);
    q->end = q->sent + mac_duration(q->frame->length);
    if (q->exact && q->sent != q->arrival)
      dpi_error("scenario: frame at %llu moved to %llu", (unsigned long long)q->arrival,
                (unsigned long long)q->sent);
    if (q->end > last_end) last_end = q->end;
    if (q->end > last_arrival) last_arrival = q->end;
    free(q->frame);
  }
  queued_count = 0;
}

/* The first local time from the given one at which no frame of the last send is arriving or settling */
static uint64_t quiet_after(uint64_t local) {
  return local > last_end + 1300 ? local : last_end + 1300;
}

static void read_counters_at(uint64_t local) { cmd_read_counters(tb_cycle_of(quiet_after(local))); }

/* TEST: CARRIERS OF THE SMALLEST SIZE RELEASED BACK TO BACK BEHIND A 273-PRB SYMBOL */
static void test_rel_short_symbols(void) {
  static const uint32_t windows[7] = {16000, 100000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN,
                                      NS_TA3_MAX};
  int order[CQM_STREAMS], count = 0;
  odu_frame_t frame;
  plan_reset();
  for (int n = 0; n < CQM_ENTRIES; n++) {
    fx.eaxc[n] = entry_word(n, 7, n % 3, 1, 0);
    for (int mu = 0; mu < 3; mu++) fx.prbs[n << 2 | mu] = CQM_MIN_DL_PRB;
  }
  fx.prbs[2] = CQM_MAX_PRB;

  /* The long stream releases first, then every short one exactly its beats after the one before */
  order[count++] = 2;
  for (int s = 0; s < CQM_STREAMS; s++)
    if (on(s) && s != 2) order[count++] = s;
  for (int i = count - 1; i > 1; i--) {
    int j = 1 + below(i), t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
  uint32_t latency = 4400;
  for (int i = 0; i < count; i++) {
    fx.latency[order[i]] = latency;
    latency -= 3 * (uint32_t)fx.prbs[order[i]];
  }
  use_windows(windows);
  clear_first_releases();

  /* NUM_PRB one below the limit is refused, before any stream is enabled */
  cmd_apb(2, CQM_REG_STREAM_DL + 4 * 62, 1, (uint32_t)(CQM_MIN_DL_PRB - 1), 0xF, APB_REFUSED);
  start(10, uncompressed_prefs);

  /* One subframe of releases on every stream, with C-plane per slot and U-plane for the first three 15 kHz
     symbols */
  uint64_t c_lead = (fx.window[W_MIN_UP] + fx.window[W_MAX_UP]) / 2 + fx.window[W_TCP_ADV];
  uint64_t u_lead = (fx.window[W_MIN_UP] + fx.window[W_MAX_UP]) / 2;
  uint64_t first_air = fx.boundary + CQM_CYCLES_PER_SUBFRAME, last_air = first_air;
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!on(s)) continue;
    int mu = s & 3, entry = s >> 2, sent = 0;
    for (symbol_t y = symbol_from(mu, first_air); y.air < first_air + CQM_CYCLES_PER_SUBFRAME;
         y = symbol_after(mu, y)) {
      if (y.n % 14 == 0) {
        csec_t whole = {1 + mu, 0, fx.prbs[s], 0, 14, 100 + s};
        build_control(&frame, entry, 1, 3, mu, y, &whole, 1);
        queue_frame(y.air - c_lead - (uint64_t)below(3000), &frame);
      }
      if (y.air > last_air) last_air = y.air;
      if (y.air >= first_air + 3 * CQM_SYMBOL_BASE) continue;
      usec_t data = {1 + mu, 0, fx.prbs[s], 0x91};
      build_data(&frame, entry, y, &data, 1);
      queue_frame(y.air - u_lead - (uint64_t)below(3000), &frame);
      sent++;
    }
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, s, CQM_ONTIME), (uint32_t)sent, (uint32_t)sent);
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  read_counters_at(last_air + 20000);
  fprintf(stdout, "scenario: %d streams, latencies %u down to %u\n", count, fx.latency[order[0]],
          fx.latency[order[count - 1]]);
}

/* TEST: THE SYMBOL AFTER A MISSED ONE, UNDER A BEAMFORMER STALL NEAR ITS WINDOW'S END */
static void test_rel_missed_stall(void) {
  static const int ends[] = {-3, 0, 1, 2, 4, 7, 10, 13};  /* stalled symbol's end past the window's end */
  static const int beats_left[] = {2, 5, 9, 13};           /* beats left when the second stall begins */
  const int second_stall = 16;
  const int prbs = CQM_MAX_PRB, beats = 3 * CQM_MAX_PRB;
  const uint32_t length = cqm_symbol_length(2);
  odu_frame_t frame;
  plan_reset();
  fx.eaxc[0] = entry_word(0, 4, 2, 1, 0);
  fx.prbs[2] = prbs;
  fx.latency[2] = 2000;
  use_windows((const uint32_t[7]){NS_T2A_MIN_UP, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                  NS_TA3_MIN, NS_TA3_MAX});
  clear_first_releases();
  start(10, uncompressed_prefs);

  symbol_t y = symbol_from(2, fx.boundary + 60000);
  int variants = 0;
  for (unsigned e = 0; e < sizeof(ends) / sizeof(ends[0]); e++) {
    for (unsigned b = 0; b < sizeof(beats_left) / sizeof(beats_left[0]); b++) {
      symbol_t k[3];

      /* k[2] must follow k[1] by exactly one symbol length, so its release is k[1]'s window end */
      for (;;) {
        k[0] = y;
        k[1] = symbol_after(2, k[0]);
        k[2] = symbol_after(2, k[1]);
        if (k[2].air - k[1].air == length) break;
        y = k[1];
      }
      uint64_t release0 = tb_cycle_of(k[0].air - fx.latency[2]);
      uint64_t window_end = tb_cycle_of(k[1].air - fx.latency[2]) + length;
      uint64_t resume = window_end + (uint64_t)(int64_t)ends[e] - (uint64_t)(beats - 3) - second_stall;
      uint64_t stall2 = resume + (uint64_t)(beats - 3 - beats_left[b]);
      cmd_bf_ready(release0 + 1, 0);
      cmd_bf_ready(resume, 100);
      cmd_bf_ready(stall2, 0);
      cmd_bf_ready(stall2 + second_stall, 100);

      /* Data for the three symbols, one C-plane message for each slot */
      for (int i = 0; i < 3; i++) {
        if (i == 0 || k[i].n / 14 != k[i - 1].n / 14) {
          csec_t whole = {7, 0, prbs, k[i].n % 14, 14 - k[i].n % 14, 300 + variants};
          build_control(&frame, 0, 1, 3, 2, k[i], &whole, 1);
          queue_frame(k[i].air - 30000, &frame);
        }
        usec_t data = {7, 0, prbs, 0x91};
        build_data(&frame, 0, k[i], &data, 1);
        queue_frame(k[i].air - 15000, &frame);
      }
      variants++;
      y = symbol_after(2, symbol_after(2, k[2]));
    }
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), (uint32_t)variants / 2, (uint32_t)variants * 2);
  read_counters_at(y.air + 40000);
  fprintf(stdout, "scenario: %d stall variants\n", variants);
}

/* TEST: FORWARD TOD STEPS OF 1 US, 1 MS AND 1 S, AND 1 US BACK, AT 15, 30 AND 60 KHZ */
static void test_rel_step_sizes(void) {
  static const int64_t steps_ns[4] = {1000, 1000000, 1000000000, -1000};
  odu_frame_t frame;
  plan_reset();
  for (int mu = 0; mu < 3; mu++) {
    fx.eaxc[mu] = entry_word(mu, 1 << mu, mu, 1, 0);
    fx.prbs[mu << 2 | mu] = 24 + 12 * mu;
    fx.latency[mu << 2 | mu] = 1500 + 300 * (uint32_t)mu;
  }
  use_windows((const uint32_t[7]){NS_T2A_MIN_UP, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                  NS_TA3_MIN, NS_TA3_MAX});
  clear_first_releases();
  start(10, uncompressed_prefs);
  cmd_write(fx.pps_cycle + 600, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_REL_MISS);

  uint64_t pulse = tb_cycle_of(fx.boundary + 80000);
  for (int k = 0; k < 4; k++) {
    uint64_t local, seconds, old_local, from;
    uint32_t ns;

    /* The pulse sees no release near it, and the restart has none near its first-release edge, but a
       symbol whose release cycle comes after the step is passed over */
    for (;; pulse += 500) {
      old_local = local_of(pulse);
      cqm_local_to_ptp(old_local + 1, &seconds, &ns);
      int64_t total = (int64_t)ns + steps_ns[k];
      seconds = (uint64_t)((int64_t)seconds + (total < 0 ? -1 : total / 1000000000));
      ns = (uint32_t)((total % 1000000000 + 1000000000) % 1000000000);
      local = cqm_ptp_to_local(seconds, ns);
      uint64_t restart = local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
      from = local + 300 > old_local + 1 ? local + 300 : old_local + 1;
      if (any_release_between(old_local - 1500, old_local + 1500)) continue;
      if (any_release_between(local - 1500, local + 100)) continue;
      if (any_release_between(restart - 300, restart + 300)) continue;
      if (!any_release_between(from, restart - 600)) continue;
      break;
    }
    cmd_write(pulse - 3000, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_REL_MISS | 1u << CQM_IRQ_TIME_STEP);
    cmd_irq(pulse - 2900, 0);
    cmd_pps(pulse, seconds, ns);
    sc.t0 = local;
    sc.pps_cycle = pulse;
    sc.mac_free = local + 2000;
    cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
    cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);

    /* Every symbol passed over, one of them with its release cycle after the step, is counted and raises
       IRQ_REL_MISS by 65,536 cycles after the timeline is valid again */
    uint64_t counted = local + CQM_DERIVE_CYCLES + CQM_STEP_COUNT_DELAY;
    cmd_apb(tb_cycle_of(counted) + 2, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_REL_MISS, APB_BITS_SET);
    cmd_irq(tb_cycle_of(counted) + 4, 1);
    cmd_read(tb_cycle_of(counted) + 1030, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_REL_MISSED));

    /* Data on the new timeline for three symbols of each stream */
    for (int s = 0; s < CQM_STREAMS; s++) {
      if (!on(s)) continue;
      int mu = s & 3;
      symbol_t y = symbol_from(mu, local + 60000);
      for (int i = 0; i < 3; i++, y = symbol_after(mu, y)) {
        if (i == 0 || y.n % 14 == 0) {
          csec_t whole = {2 + mu, 0, fx.prbs[s], y.n % 14, 14 - y.n % 14, 40 + 10 * k + mu};
          build_control(&frame, s >> 2, 1, 3, mu, y, &whole, 1);
          queue_frame(y.air - 30000, &frame);
        }
        usec_t data = {2 + mu, 0, fx.prbs[s], 0x91};
        build_data(&frame, s >> 2, y, &data, 1);
        queue_frame(y.air - 15000, &frame);
      }
    }
    send_queued();
    pulse = tb_cycle_of(local + 250000);
  }
  read_counters_at(local_of(pulse) + 20000);
}

/* C-plane for the rest of the slot at the first symbol given in it, then U-plane for the symbol */
static void queue_symbol_data(int s, symbol_t y, int beam) {
  odu_frame_t frame;
  int mu = s & 3;
  uint32_t slot = abs_slot(mu, y) + 1;
  if (fx.data_slot[s] != slot) {
    csec_t whole = {7, 0, fx.prbs[s], y.n % 14, 14 - y.n % 14, beam};
    build_control(&frame, s >> 2, 1, 3, mu, y, &whole, 1);
    queue_frame(y.air - 30000, &frame);
    fx.data_slot[s] = slot;
  }
  usec_t data = {7, 0, fx.prbs[s], 0x91};
  build_data(&frame, s >> 2, y, &data, 1);
  queue_frame(y.air - 15000, &frame);
}

/* TEST: A BEAMFORMER STALL ENDING FROM 16 CYCLES BEFORE TO 16 AFTER THE NEXT SYMBOL'S RELEASE CYCLE */
#define SWEEP_REACH 16
#define SWEEP_GAP 24 /* idle cycles after the stalled symbol, more than the reach so every stall has a length */

/* Seeds 1 to 12 take numerology, carrier and kind of stall from the seed. At 15 kHz a stall over a whole
   symbol is long, so seeds 7 and 10 end it up to the release cycle and seeds 13 and 14 after it. */
static void test_rel_stall_sweep(void) {
  int base = sc.seed == 13 ? 7 : sc.seed == 14 ? 10 : sc.seed;
  int mu = (base - 1) % 3, prbs = (base - 1) / 3 % 2 ? CQM_MIN_DL_PRB : CQM_MAX_PRB;
  int missed = base > 6, carrier = mu, next = 4 | mu, third = 8 | mu, points = 0;
  int first = missed && mu == 0 && sc.seed > 12 ? 1 : -SWEEP_REACH;
  int last = missed && mu == 0 && sc.seed <= 12 ? 0 : SWEEP_REACH;
  plan_reset();

  /* The stalled carrier, and unless symbols are to be missed two more streams right behind it */
  fx.eaxc[0] = entry_word(0, 1 << mu, mu, 1, 0);
  fx.prbs[carrier] = prbs;
  fx.latency[carrier] = 3000;
  if (!missed) {
    fx.eaxc[1] = entry_word(1, 1 << mu, mu, 1, 0);
    fx.eaxc[2] = entry_word(2, 1 << mu, mu, 1, 0);
    fx.prbs[next] = 24;
    fx.prbs[third] = CQM_MIN_DL_PRB;
    fx.latency[next] = fx.latency[carrier] - 3 * (uint32_t)prbs - SWEEP_GAP;
    fx.latency[third] = fx.latency[next] - 3 * 24 - 4;
  }
  use_windows((const uint32_t[7]){16000, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                  NS_TA3_MIN, NS_TA3_MAX});
  clear_first_releases();
  start(10, uncompressed_prefs);

  /* Symbols held past 7,680 cycles may let the ingress overflow, which the model then allows for */
  sc.overflow_possible = missed;
  const uint32_t length = cqm_symbol_length(mu);
  const int beats = 3 * prbs;
  symbol_t y = symbol_from(mu, fx.boundary + 60000);
  for (int offset = first; offset <= last; offset++) {
    for (int variant = 0; variant < (missed ? 1 : 2); variant++) {
      int left = missed ? 2 : 1 + 3 * variant; /* beats of the stalled symbol still to go */
      uint64_t release = tb_cycle_of(y.air - fx.latency[carrier]), resume;
      if (missed) {
        /* The stall covers the next symbol's window, whose end is the release of the one after */
        symbol_t k[3];
        for (;; y = k[1]) {
          k[0] = y;
          k[1] = symbol_after(mu, k[0]);
          k[2] = symbol_after(mu, k[1]);
          if (k[2].air - k[1].air == length) break;
        }
        release = tb_cycle_of(k[0].air - fx.latency[carrier]);
        resume = tb_cycle_of(k[2].air - fx.latency[carrier]) + (uint64_t)(int64_t)offset;
        for (int i = 0; i < 3; i++) queue_symbol_data(carrier, k[i], 100 + points % 100);
        y = k[2];
      } else {
        resume = tb_cycle_of(y.air - fx.latency[next]) + (uint64_t)(int64_t)offset;
        queue_symbol_data(carrier, y, 100 + points % 100);
        queue_symbol_data(next, y, 200 + points % 100);
        queue_symbol_data(third, y, 300 + points % 100);
      }
      cmd_bf_ready(release + (uint64_t)(beats - left), 0);
      cmd_bf_ready(resume, 100);
      y = symbol_after(mu, y);
      points++;
    }
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), missed, missed ? (uint32_t)points : 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), (uint32_t)points / 2, 2 * (uint32_t)points);
  read_counters_at(y.air + 40000);
  fprintf(stdout, "scenario: %d stalls at %d kHz behind %d PRBs, ending %d to %d cycles from the release%s\n", points,
          15 << mu, prbs, first, last, missed ? ", each over a whole symbol" : "");
}

/* TEST: REL_MISSED OF TOD STEPS OF ANY SIZE AND OF TWO STEPS 1,000 CYCLES APART */
#define STEP_CLEAR 1500
#define RESTART_CLEAR 300

/* Releases of stream s in [low, high) on the current grid, and the last of them */
static uint64_t releases_between(int s, uint64_t low, uint64_t high, uint64_t *last) {
  uint64_t count = 0;
  for (uint64_t r = release_from(s, low); r < high; r = release_from(s, r + 1)) {
    *last = r;
    count++;
  }
  return count;
}

/* Two 60 kHz streams, and one each at 30 and 15 kHz */
static void step_streams(void) {
  plan_reset();
  fx.eaxc[0] = entry_word(0, 7, 0, 1, 0);
  fx.eaxc[1] = entry_word(1, 4, 2, 1, 0);
  for (int s = 0; s < 3; s++) fx.prbs[s] = 24;
  fx.prbs[6] = 12;
  fx.latency[0] = 1400;
  fx.latency[1] = 1600;
  fx.latency[2] = 1800;
  fx.latency[6] = 2000;
  start_default_windows();
  cmd_write(fx.pps_cycle + 600, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_REL_MISS);
}

/* Steps of the given sizes, each pulse 1,000 cycles after the one before, placed where no release or
   restart edge falls near a pulse. Each stream's passed-over symbols are counted by the rule, and the
   count is read once it must be complete. */
static void step_and_count(const int64_t *steps, int count) {
  uint64_t pulse = tb_cycle_of(fx.boundary + 80000), local[2], old[2], expected = 0, complete = 0;
  uint64_t unreleased[CQM_STREAMS] = {0};
  for (;; pulse += 500) {
    int clear = 1;
    local[0] = local_of(pulse);
    for (int k = 0; k < count && clear; k++) {
      old[k] = k ? local[k - 1] + 999 : local[0];
      local[k] = old[k] + 1 + (uint64_t)steps[k];
      uint64_t restart = local[k] + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
      clear = !any_release_between(old[k] - STEP_CLEAR, old[k] + STEP_CLEAR) &&
              !any_release_between(local[k] - STEP_CLEAR, local[k] + 100) &&
              !any_release_between(restart - RESTART_CLEAR, restart + RESTART_CLEAR);
    }
    if (clear) break;
  }

  /* Each stream's first unreleased symbol moves past what a step passes over, whichever way it goes */
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!on(s)) continue;
    uint64_t last = 0, counted = 0;
    for (int k = 0; k < count; k++) {
      uint64_t from = release_from(s, old[k] + 1);
      uint64_t restart = release_from(s, local[k] + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP);
      if (unreleased[s] > from) from = unreleased[s];
      uint64_t passed = restart > from ? releases_between(s, from, restart, &last) : 0;
      counted += passed < CQM_STEP_MISSED_MAX ? passed : CQM_STEP_MISSED_MAX;
      if (passed && last > complete) complete = last;
      unreleased[s] = restart > from ? restart : from;
    }
    expected += counted;
    fprintf(stdout, "scenario: stream %d passes over %llu symbols\n", s, (unsigned long long)counted);
  }

  cmd_write(pulse - 3000, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_REL_MISS | 1u << CQM_IRQ_TIME_STEP);
  cmd_irq(pulse - 2900, 0);
  for (int k = 0; k < count; k++) {
    step_local_time(pulse + 1000 * (uint64_t)k, steps[k]);
    cmd_read(pulse + 1000 * (uint64_t)k + 300, CQM_REG_TIME_STEP_LO);
    cmd_read(pulse + 1000 * (uint64_t)k + 303, CQM_REG_TIME_STEP_HI);
  }
  uint64_t last_local = local[count - 1];
  uint64_t bound = last_local + CQM_DERIVE_CYCLES + CQM_STEP_COUNT_DELAY;
  if (complete < bound) complete = bound;
  cmd_apb(tb_cycle_of(complete) + 2, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_REL_MISS, APB_BITS_SET);
  cmd_irq(tb_cycle_of(complete) + 4, 1);
  cmd_read(tb_cycle_of(complete) + 1030, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_REL_MISSED));
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), (uint32_t)expected, (uint32_t)expected);

  /* Data for three symbols of each stream from its restart on the last timeline */
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (!on(s)) continue;
    uint64_t first = release_from(s, last_local + 60000);
    if (unreleased[s] > first) first = unreleased[s];
    symbol_t y = symbol_from(s & 3, first + fx.latency[s]);
    for (int i = 0; i < 3; i++, y = symbol_after(s & 3, y)) queue_symbol_data(s, y, 40 + s);
  }
  send_queued();
  read_counters_at(complete + 80000);
}

static void test_rel_step_far(void) {
  const int64_t steps[1] = {2 * (int64_t)CQM_CYCLES_PER_SECOND};
  step_streams();
  step_and_count(steps, 1);
}

/* Forward then forward, forward then back by less than the first and by more, and a small step followed
   by one of 1.5 s, which passes over more than 65,535 symbols at 60 kHz */
static void test_rel_step_twice(void) {
  static const int64_t pairs[4][2] = {{491520, 491520}, {491520, -245760}, {491, 737280000}, {491520, -737280}};
  step_streams();
  step_and_count(pairs[(sc.seed - 1) % 4], 2);
}

/* TEST: A U-PLANE MESSAGE HELD BY AN EARLIER C-PLANE TICKET, WITH A LATER C-PLANE MESSAGE BEHIND IT */
#define ORDER_PRBS 100
#define ORDER_COMP 0x81 /* STATIC_COMP of entry 0, so a 2-section U-plane message is 8 beats */
enum { HOLD_STORING, HOLD_UPLINK, HOLD_TYPE0, HOLD_BOTH, HOLD_NONE };

/* A C-plane message of 64 sections, which keeps its ticket open while the table works through it. Its
   fields are not noted for the dissector check, whose record has no room for them. */
static void queue_holder(int kind, int mu, symbol_t y, int variant, uint64_t arrival) {
  csec_t list[ODU_MAX_SECTIONS];
  odu_frame_t frame;
  int u = y.n % 14;
  if (kind == HOLD_NONE) return;
  if (kind == HOLD_BOTH) {
    queue_holder(HOLD_TYPE0, mu, y, variant, arrival);
    queue_holder(HOLD_UPLINK, mu, y, variant, arrival);
    return;
  }
  quiet_control = 1;
  if (kind == HOLD_UPLINK) {
    /* Sixteen stored uplink sections, each a command on a port that is mostly not ready */
    for (int i = 0; i < 16; i++) list[i] = (csec_t){100 + 16 * ((variant / 2) & 1) + i, 6 * i, 6, u, 1, 0};
    build_control(&frame, 0, 0, mu == 0 ? 1 : 3, mu, y, list, 16);
  } else if (kind == HOLD_TYPE0) {
    for (int i = 0; i < ODU_MAX_SECTIONS; i++) list[i] = (csec_t){300 + i, i, 1, u, 1, 0};
    build_control(&frame, 0, 1, 0, mu, y, list, ODU_MAX_SECTIONS);
  } else {
    /* Stored in entry 1 until its row is full, the rest counted ROW_FULL */
    for (int i = 0; i < ODU_MAX_SECTIONS; i++) list[i] = (csec_t){400 + i, i, 1, u, 1, 500 + i};
    build_control(&frame, 1, 1, 3, mu, y, list, ODU_MAX_SECTIONS);
  }
  quiet_control = 0;
  queue_frame(arrival, &frame);
}

/* U-plane sections at the entry's STATIC_COMP, one PRB each unless sizes says otherwise, not held to the
   dissector */
static void queue_short_data(symbol_t y, const int *ids, const int *prbs, const int *sizes, int count,
                             uint64_t arrival) {
  usec_t list[ODU_MAX_SECTIONS];
  odu_frame_t frame;
  for (int i = 0; i < count; i++) list[i] = (usec_t){ids[i], prbs[i], sizes ? sizes[i] : 1, ORDER_COMP};
  comp_in_sections = 0;
  build_data(&frame, 0, y, list, count);
  comp_in_sections = 1;
  drop_belief_fields(&frame, section_keys, 3);
  queue_frame(arrival, &frame);
}

static void test_cu_order(void) {
  static const uint32_t windows[7] = {NS_T2A_MIN_UP, 100000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, 100000, NS_TA3_MIN,
                                      NS_TA3_MAX};
  static const int kinds[4] = {HOLD_STORING, HOLD_UPLINK, HOLD_TYPE0, HOLD_NONE};
  odu_frame_t frame;
  plan_reset();
  ul_sc.ulcmd_ready_percent = 25;
  fx.eaxc[0] = entry_word(0, 5, 0, 0, ORDER_COMP);
  fx.eaxc[1] = entry_word(1, 4, 2, 1, 0);
  fx.eaxc_ul[0] = entry_word(0, 5, 0, 1, 0);
  fx.prbs[0] = ORDER_PRBS;
  fx.prbs[2] = ORDER_PRBS;
  fx.prbs[6] = ORDER_PRBS;
  fx.prbs_ul[0] = ORDER_PRBS;
  fx.prbs_ul[2] = ORDER_PRBS;
  fx.latency[0] = 1500;
  fx.latency[2] = 1900;
  fx.latency[6] = 2300;
  use_windows(windows);
  clear_first_releases();
  start(10, uncompressed_prefs);
  uint64_t lead = fx.window[W_MAX_UP] - 2000;

  /* Row 0 of stream 0 gets its first stored message after reset right behind a U-plane message that waits
     on two C-plane messages which store nothing in the downlink table. The U-plane message has one section,
     24 that cover no PRB and a last one, and its sections match only what that later message stores, so
     the model drops them. */
  symbol_t a = symbol_from(0, fx.boundary + 100000);
  while (abs_slot(0, a) % 4 != 0 || a.n != 6) a = symbol_after(0, a);
  queue_holder(HOLD_BOTH, 0, a, 0, a.air - lead);
  int first_ids[26], first_prbs[26], first_sizes_a[26];
  for (int i = 0; i < 26; i++) {
    first_ids[i] = i == 25 ? 202 : 201;
    first_prbs[i] = i == 0 ? 0 : i == 25 ? 40 : ORDER_PRBS;
    first_sizes_a[i] = i == 0 || i == 25 ? 1 : 0;
  }
  queue_short_data(a, first_ids, first_prbs, first_sizes_a, 26, a.air - lead);
  csec_t later_a[3] = {{202, 40, 20, 6, 2, 902}, {201, 0, 40, 6, 8, 901}, {203, 60, 20, 7, 7, 903}};
  build_control(&frame, 0, 1, 1, 0, a, later_a, 3);
  queue_frame(a.air - lead, &frame);
  send_queued();

  /* Stream 2: four variants per slot at symbols 2, 5, 8 and 11, each with its own sectionIds. The earlier
     message stores id 6 on the symbol before, id 1 on the U-plane symbol and id 2 on the next. The later one
     adds id 3, moves id 2 onto the U-plane symbol, stores id 5 on both symbols and repeats id 1, which the
     table refuses. The U-plane message binds with id 1, in one section of 1 to 24 PRBs, in 8 to 40 sections
     of one PRB each, or in one such section followed by 7 to 39 sections that cover no PRB, all of which the
     U-plane path takes more slowly than they arrive. Its last one or two sections of one PRB only the later
     message would match, and the later message writes that section first. */
  static const int first_sizes[12] = {1, 2, 3, 4, 5, 6, 7, 8, 10, 13, 16, 24};
  symbol_t y = symbol_from(2, a.air + 200000);
  while (y.n % 14 != 0) y = symbol_after(2, y);
  int variants = 0;
  for (; variants < 24; variants++) {
    int kind = kinds[variants % 4], target = variants % 5, base = 8 * variants;
    int u = 2 + 3 * (variants % 4);
    symbol_t at = y;
    while (at.n % 14 != u) at = symbol_after(2, at);
    symbol_t next = symbol_after(2, at);
    uint64_t t = at.air - lead;

    csec_t before[3] = {{base + 6, 0, ORDER_PRBS, u - 1, 1, 12 + base},
                        {base + 1, 0, 40, u, 1, 10 + base},
                        {base + 2, 40, 10, u + 1, 1, 11 + base}};
    build_control(&frame, 0, 1, 3, 2, at, before, 3);
    queue_frame(at.air - fx.window[W_MAX_UP] - fx.window[W_TCP_ADV] + 3000, &frame);

    /* The model recycles a symbol's store a million cycles after its release, so it must not see the
       frames of later slots long before this one is released: a read holds the command thread back */
    cmd_read(tb_cycle_of(t) - 2000, CQM_REG_ID);
    queue_holder(kind, 2, at, variants, t);

    /* Then 60 fragments in one context, which keep the buffer from answering the next open for a while */
    int chain_ids[60], chain_prbs[60];
    for (int i = 0; i < 60; i++) {
      chain_ids[i] = base + 6;
      chain_prbs[i] = i;
    }
    symbol_t previous = symbol_from(2, at.air - cqm_symbol_length(2) - CQM_LONG_CP_EXTRA);
    queue_short_data(previous, chain_ids, chain_prbs, NULL, 60, t);

    static const int target_ids[5] = {3, 2, 5, 1, 2}, target_prbs[5] = {50, 60, 70, 90, 40};
    int ids[48], prbs[48], sizes[48], count = 0;
    int mode = variants % 3, many = 8 + 8 * ((variants / 3) % 5);
    for (int i = 0; i < (mode == 0 ? 1 : many); i++, count++) {
      ids[count] = base + 1;
      prbs[count] = mode == 2 && i > 0 ? ORDER_PRBS : i;
      sizes[count] = mode == 0 ? first_sizes[variants % 12] : mode == 2 && i > 0 ? 0 : 1;
    }
    for (int i = 0; i < ((variants / 2) % 2 ? 2 : 1); i++, count++) {
      ids[count] = base + target_ids[(target + 2 * i) % 5];
      prbs[count] = target_prbs[(target + 2 * i) % 5];
      sizes[count] = 1;
    }
    queue_short_data(at, ids, prbs, sizes, count, t);

    csec_t later[5] = {{base + 3, 50, 10, u, 1, 20 + base},
                       {base + 2, 60, 10, u, 1, 21 + base},
                       {base + 5, 70, 10, u, 1, 22 + base},
                       {base + 1, 90, 10, u, 1, 23 + base},
                       {base + 5, 80, 10, u + 1, 1, 24 + base}};
    int lead_section = target == 4 ? 1 : target;
    csec_t first = later[lead_section];
    memmove(&later[1], &later[0], sizeof(csec_t) * (size_t)lead_section);
    later[0] = first;
    build_control(&frame, 0, 1, 3, 2, at, later, 5);
    queue_frame(t, &frame);

    /* The symbol after it is sent for the later sections, so the table holds what the model says */
    const int after_ids[2] = {base + 2, base + 5}, after_prbs[2] = {40, 80};
    queue_short_data(next, after_ids, after_prbs, NULL, 2, next.air - lead / 2);
    if (variants % 4 == 3) {
      y = symbol_from(2, y.air + 14 * cqm_symbol_length(2) + 1000);
      while (y.n % 14 != 0) y = symbol_after(2, y);
    }
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 2 + variants, 10000);
  read_counters_at(y.air + 40000);
  fprintf(stdout, "scenario: %d variants after the first store\n", variants);
}

/* TEST: MTU 9,000 FRAMES OF 1-PRB SECTIONS AT EVERY WIDTH, BACK TO BACK AT LINE RATE */
#define WIDTHS 10
#define MTU 9000

/* One symbol's PRBs in sections of a few PRBs each, frames filled to the MTU, the last one topped up with
   repeats. With UP_COMP set each section header carries udCompHdr and a reserved byte. */
typedef struct {
  int entry, up_comp, section_prbs;
  uint8_t comp;
  symbol_t y;
  int id;
} packed_t;

static int packed_section_bytes(const packed_t *p) {
  return (p->up_comp ? 6 : 4) + p->section_prbs * odu_prb_bytes(p->comp);
}

static int packed_per_frame(const packed_t *p) { return (MTU - 12) / packed_section_bytes(p); }

static int packed_frames(const packed_t *p) {
  int sections = (CQM_MAX_PRB + p->section_prbs - 1) / p->section_prbs;
  return (sections + packed_per_frame(p) - 1) / packed_per_frame(p);
}

static void build_packed(odu_frame_t *frame, const packed_t *p, int f) {
  static uint8_t payload[CQM_MAX_PRB * 48];
  int prb_bytes = odu_prb_bytes(p->comp), per_frame = packed_per_frame(p);
  int sections = (CQM_MAX_PRB + p->section_prbs - 1) / p->section_prbs;
  odu_header_t h = ecpri_header(0, eaxc_of(p->entry));
  odu_uplane_t u;
  memset(&u, 0, sizeof(u));
  u.direction = 1;
  u.frame = (uint8_t)p->y.frame_count;
  u.subframe = (uint8_t)p->y.subframe;
  u.slot = (uint8_t)(p->y.n / 14);
  u.symbol = (uint8_t)(p->y.n % 14);
  odu_begin(frame, &h);
  odu_add_uplane(frame, &u);
  for (int i = 0; i < per_frame; i++) {
    int prb = p->section_prbs * ((f * per_frame + i) % sections);
    if (prb > CQM_MAX_PRB - p->section_prbs) prb = CQM_MAX_PRB - p->section_prbs;
    uint8_t head[6] = {(uint8_t)(p->id >> 4), (uint8_t)((p->id & 0xF) << 4 | prb >> 8), (uint8_t)prb,
                       (uint8_t)p->section_prbs, p->comp, 0};
    odu_fill_prbs(payload, p->section_prbs, p->comp, &sc.random);
    odu_add_raw(frame, head, p->up_comp ? 6 : 4);
    odu_add_raw(frame, payload, p->section_prbs * prb_bytes);
  }
  odu_finish(frame, &h);
  drop_belief_fields(frame, section_keys, 3);
  if (frame->length - frame->ecpri_offset > MTU ||
      frame->length - frame->ecpri_offset + packed_section_bytes(p) <= MTU)
    dpi_error("scenario: packed frame of %d eCPRI bytes", frame->length - frame->ecpri_offset);
}

static int queue_packed(int entry, symbol_t y, uint8_t comp, uint64_t arrival) {
  packed_t p = {entry, 0, 1, comp, y, 1};
  odu_frame_t frame;
  int frames = packed_frames(&p);
  for (int f = 0; f < frames; f++) {
    build_packed(&frame, &p, f);
    queue_frame(arrival, &frame);
  }
  return frames;
}

static const uint8_t packed_comps[WIDTHS] = {0x81, 0x91, 0xA1, 0xB1, 0xC1, 0xD1, 0xE1, 0xF1, 0x01, 0x00};

/* One 30 kHz stream of 273 PRBs per entry, releases 835 cycles apart. Returns symbol 0 of the slot whose
   symbols 2 and 3 take the burst. */
static symbol_t packed_setup(const uint8_t *comps, int up_comp) {
  static const uint32_t windows[7] = {26000, 200000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN,
                                      NS_TA3_MAX};
  plan_reset();
  for (int n = 0; n < WIDTHS; n++) {
    fx.eaxc[n] = entry_word(n, 2, 1, up_comp, comps[n]);
    fx.prbs[n << 2 | 1] = CQM_MAX_PRB;
    fx.latency[n << 2 | 1] = 2000 + 835 * (uint32_t)(WIDTHS - 1 - n);
  }
  use_windows(windows);
  clear_first_releases();
  start(10, up_comp ? uncompressed_prefs
                    : "oran_fh_cus.oran.ud_comp_hdr_down:FALSE\n"
                      "oran_fh_cus.oran.ud_comp_down:Block Floating Point Compression\n"
                      "oran_fh_cus.oran.iq_bitwidth_down:9\noran_fh_cus.oran.ud_comp_hdr_up:FALSE\n"
                      "oran_fh_cus.oran.ud_comp_up:Block Floating Point Compression\n"
                      "oran_fh_cus.oran.iq_bitwidth_up:9\n");
  symbol_t y = symbol_from(1, fx.boundary + 200000);
  while (y.n % 14 != 0) y = symbol_after(1, y);
  return y;
}

/* The burst starts 3,000 cycles after the early edge of symbol 3, so every frame is on time */
static uint64_t packed_burst(symbol_t third) { return third.air - fx.window[W_MAX_UP] + 3000; }

static void packed_finish(symbol_t second, symbol_t third, uint64_t burst, int frames) {
  send_queued();
  if (last_end > second.air - fx.window[W_MIN_UP])
    dpi_error("scenario: burst ends at %llu, past the late edge", (unsigned long long)last_end);
  for (int n = 0; n < WIDTHS; n++)
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, n << 2 | 1, CQM_ONTIME), 2, 2 * (CQM_MAX_PRB + 1));
  cmd_target(CQM_GLOBAL(CQM_OVERFLOW), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ABORT), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_UP_DUP_PRB), 1, 100000);
  cmd_target(CQM_GLOBAL(CQM_DL_DESC), 1, 100000);
  read_counters_at(third.air + 60000);
  fprintf(stdout, "scenario: %d frames from %llu to %llu\n", frames, (unsigned long long)burst,
          (unsigned long long)last_end);
}

static void test_up_short_sections(void) {
  odu_frame_t frame;
  symbol_t y = packed_setup(packed_comps, 0);
  symbol_t second = symbol_after(1, symbol_after(1, y)), third = symbol_after(1, second);
  uint64_t burst = packed_burst(third);
  int frames = 0;
  for (int n = 0; n < WIDTHS; n++) {
    csec_t whole = {1, 0, CQM_MAX_PRB, 0, 14, 60 + n};
    build_control(&frame, n, 1, 3, 1, y, &whole, 1);
    queue_frame(y.air - fx.window[W_MAX_UP] - fx.window[W_TCP_ADV] + 2000, &frame);
  }
  for (int n = 0; n < WIDTHS; n++) {
    frames += queue_packed(n, second, packed_comps[n], burst);
    frames += queue_packed(n, third, packed_comps[n], burst);
  }
  packed_finish(second, third, burst, frames);
}

/* The burst of up_short_sections with frames taken in turn from every entry and both symbols. With
   control_ahead, each entry and symbol has its own C-plane message right ahead of its first frame, and the
   U-plane sections name the sectionId only that message stores. */
static void run_packed_mixed(const uint8_t *comps, int up_comp, int section_prbs, int control_ahead) {
  odu_frame_t frame;
  symbol_t y = packed_setup(comps, up_comp);
  symbol_t pair[2] = {symbol_after(1, symbol_after(1, y)), symbol_after(1, symbol_after(1, symbol_after(1, y)))};
  uint64_t burst = packed_burst(pair[1]);
  int frames = 0, rounds = 0;
  if (!control_ahead) {
    for (int n = 0; n < WIDTHS; n++) {
      csec_t whole = {1, 0, CQM_MAX_PRB, 0, 14, 60 + n};
      build_control(&frame, n, 1, 3, 1, y, &whole, 1);
      queue_frame(y.air - fx.window[W_MAX_UP] - fx.window[W_TCP_ADV] + 2000, &frame);
    }
  }
  for (int round = 0; round == 0 || round < rounds; round++) {
    for (int n = 0; n < WIDTHS; n++) {
      for (int k = 0; k < 2; k++) {
        packed_t p = {n, up_comp, section_prbs, comps[n], pair[k], control_ahead ? 2 + k : 1};
        if (packed_frames(&p) > rounds) rounds = packed_frames(&p);
        if (round >= packed_frames(&p)) continue;
        if (control_ahead && round == 0) {
          csec_t own = {2 + k, 0, CQM_MAX_PRB, pair[k].n % 14, 1, 70 + 2 * n + k};
          build_control(&frame, n, 1, 3, 1, pair[k], &own, 1);
          queue_frame(burst, &frame);
        }
        build_packed(&frame, &p, round);
        queue_frame(burst, &frame);
        frames++;
      }
    }
  }
  if (control_ahead) {
    for (int n = 0; n < WIDTHS; n++) cmd_target(CQM_COUNTER(CQM_PLANE_DLC, n << 2 | 1, CQM_ONTIME), 2, 2);
    cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 0, 0);
  }
  packed_finish(pair[0], pair[1], burst, frames);
}

/* TEST: AS UP_SHORT_SECTIONS WITH 6-BYTE SECTION HEADERS */
static void test_up_short_comp(void) { run_packed_mixed(packed_comps, 1, 1, 0); }

/* TEST: 2-PRB SECTIONS AT 8-BIT BFP, 4-BYTE HEADERS ON ODD SEEDS AND 6-BYTE ON EVEN ONES */
static void test_up_short_pairs(void) {
  uint8_t comps[WIDTHS];
  memset(comps, 0x81, sizeof(comps));
  run_packed_mixed(comps, sc.seed % 2 == 0, 2, 0);
}

/* TEST: EACH U-PLANE MESSAGE OF THE BURST WAITS ON THE C-PLANE MESSAGE RIGHT AHEAD OF IT */
static void test_up_short_cu_wait(void) { run_packed_mixed(packed_comps, sc.seed % 2 == 0, 1, 1); }

/* TEST: ONE WRITE FLUSHES ALL THREE NUMEROLOGIES OF AN ENTRY */
static void test_flush_all_mu(void) {
  static const uint32_t windows[7] = {20000, 200000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN,
                                      NS_TA3_MAX};
  odu_frame_t frame;
  plan_reset();
  fx.eaxc[0] = entry_word(0, 7, 1, 1, 0);
  for (int mu = 0; mu < 3; mu++) {
    fx.prbs[mu] = 24;
    fx.latency[mu] = 3400 - 200 * (uint32_t)mu;
  }
  use_windows(windows);
  clear_first_releases();
  start(10, uncompressed_prefs);
  cmd_write(fx.pps_cycle + 600, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_FLUSH_DONE);

  /* W keeps a symbol released 300 to 480 cycles after it, with no release near the kept limit */
  uint64_t w = tb_cycle_of(fx.boundary + 250000);
  for (;; w += 20) {
    uint64_t x = local_of(w + 1);
    if (any_release_between(x + 300, x + 480) && !any_release_between(x + CQM_FLUSH_KEEP - 60, x + CQM_FLUSH_KEEP + 60))
      break;
  }
  uint64_t x = local_of(w + 1);

  /* Held data of every numerology, kept or flushed, all ending 1,024 cycles before W */
  int held = 0;
  for (int mu = 0; mu < 3; mu++) {
    symbol_t y = symbol_from(mu, x - 30000);
    for (int opened = 0; y.air < x + 90000; y = symbol_after(mu, y)) {
      if (!opened || y.n % 14 == 0) {
        csec_t whole = {20 + mu, 0, 24, y.n % 14, 14 - y.n % 14, 20 + mu};
        build_control(&frame, 0, 1, 3, mu, y, &whole, 1);
        queue_frame(y.air - fx.window[W_MAX_UP] - fx.window[W_TCP_ADV] + 1500, &frame);
        opened = 1;
      }
      usec_t data = {20 + mu, 0, 24, 0x91};
      build_data(&frame, 0, y, &data, 1);
      queue_frame(y.air - fx.window[W_MAX_UP] + 1500, &frame);
      held++;
    }
  }
  send_queued();
  if (last_end + CQM_FLUSH_MARGIN + 50 > x) dpi_error("scenario: held data ends too close to the flush");
  cmd_read(tb_cycle_of(quiet_after(x - 1500)), CQM_REG_BUF_STATUS);

  /* The entry's enable, then BUSY while a kept symbol waits, the blocks back, and BUSY clear */
  cmd_apb(w, CQM_REG_EAXC_DL, 1, fx.eaxc[0] & ~(1u << 16), 0xF, APB_TAKEN);
  cmd_apb(w + 20, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
  cmd_read(w + 200, CQM_REG_BUF_STATUS);
  cmd_read(w + CQM_FLUSH_DONE_BOUND + 100, CQM_REG_DL_FLUSH);
  cmd_read(w + CQM_FLUSH_DONE_BOUND + 110, CQM_REG_IRQ_STATUS);
  cmd_irq(w + CQM_FLUSH_DONE_BOUND + 120, 1);
  cmd_read(tb_cycle_of(x + CQM_FLUSH_CREDIT_DELAY + 100), CQM_REG_BUF_STATUS);

  /* Enabled again with no release near its first-release edge; the old rows and PRB records are gone */
  uint64_t e = w + CQM_FLUSH_DONE_BOUND + 2000;
  for (uint64_t edge = local_of(e + 1) + CQM_FIRST_RELEASE_GAP; any_release_between(edge - 100, edge + 100); edge += 50)
    e += 50;
  cmd_apb(e, CQM_REG_EAXC_DL, 1, fx.eaxc[0], 0xF, APB_TAKEN);
  uint64_t z = local_of(e + 1);
  for (int mu = 0; mu < 3; mu++) {
    symbol_t y = symbol_from(mu, z + CQM_FIRST_RELEASE_GAP + 20000);
    for (int i = 0; i < 6; i++, y = symbol_after(mu, y)) {
      usec_t data = {20 + mu, 0, 24, 0xE1};
      if (i == 3) {
        csec_t whole = {30 + mu, 0, 24, y.n % 14, 14 - y.n % 14, 30 + mu};
        build_control(&frame, 0, 1, 3, mu, y, &whole, 1);
        uint64_t early = y.air - fx.window[W_MAX_UP] - fx.window[W_TCP_ADV] + 1500;
        queue_frame(early > z + 200 ? early : z + 200, &frame);
      }
      if (i >= 3) data.id = 30 + mu;
      build_data(&frame, 0, y, &data, 1);
      queue_frame(y.air - fx.window[W_MIN_UP] - 3000, &frame);
    }
  }
  send_queued();
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 1, 9);
  for (int mu = 0; mu < 3; mu++) cmd_target(CQM_COUNTER(CQM_PLANE_DLU, mu, CQM_ONTIME), 4, (uint32_t)held + 6);
  read_counters_at(z + 120000);
  fprintf(stdout, "scenario: %d held symbols, W at %llu, enabled again at %llu\n", held, (unsigned long long)x,
          (unsigned long long)z);
}

/* TEST: DL_FLUSH.BUSY READ RIGHT AFTER A TOD STEP, BACK AND FORWARD */

/* A write cycle from w on with a symbol of stream s released 300 to 480 cycles after it */
static uint64_t keeping_write(int s, uint64_t w) {
  while (!release_between(s, local_of(w + 1) + 300, local_of(w + 1) + 480)) w += 20;
  return w;
}

/* A pulse at or after the given cycle with no release near it or near the restart */
static uint64_t clear_pulse(uint64_t pulse, int64_t step) {
  for (;; pulse += 100) {
    uint64_t old_local = local_of(pulse), local = old_local + 1 + (uint64_t)step;
    uint64_t restart = local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
    if (!any_release_between(old_local - 1000, old_local + 1000) && !any_release_between(restart - 300, restart + 300))
      return pulse;
  }
}

static uint64_t step_at(uint64_t pulse, int64_t step) {
  uint64_t seconds, local = local_of(pulse) + 1 + (uint64_t)step;
  uint32_t ns;
  cqm_local_to_ptp(local, &seconds, &ns);
  cmd_pps(pulse, seconds, ns);
  sc.t0 = local;
  sc.pps_cycle = pulse;
  return local;
}

static void test_flush_busy_step(void) {
  const uint32_t enable = 24u | 1u << 31;
  plan_reset();
  fx.eaxc[0] = entry_word(0, 2, 1, 1, 0);
  fx.eaxc[1] = entry_word(1, 2, 1, 1, 0);
  fx.prbs[1] = 24;
  fx.prbs[5] = 24;
  fx.latency[1] = 2000;
  fx.latency[5] = 2600;
  use_windows((const uint32_t[7]){NS_T2A_MIN_UP, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                  NS_TA3_MIN, NS_TA3_MAX});
  clear_first_releases();
  start(10, uncompressed_prefs);
  cmd_write(fx.pps_cycle + 600, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_FLUSH_DONE);

  /* A flush, then a step back 400 cycles after BUSY must have fallen: BUSY and IRQ_FLUSH_DONE are known
     right after the step, and the stream can be enabled again */
  uint64_t w = keeping_write(5, tb_cycle_of(fx.boundary + 100000));
  cmd_apb(w, CQM_REG_STREAM_DL + 4 * 5, 1, 24, 0xF, APB_TAKEN);
  cmd_apb(w + 20, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
  uint64_t pulse = clear_pulse(w + CQM_FLUSH_DONE_BOUND + 400, -4000);
  if (pulse > w + CQM_FLUSH_DONE_BOUND + 3000) dpi_error("scenario: no clear pulse after the first flush");
  uint64_t local = step_at(pulse, -4000);
  cmd_apb(pulse + 3, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  cmd_apb(pulse + 8, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_SET);
  cmd_irq(pulse + 12, 1);
  cmd_write(pulse + 20, CQM_REG_IRQ_STATUS, 0xFF);
  uint64_t e = pulse + 300;
  for (uint64_t edge = local_of(e + 1) + CQM_FIRST_RELEASE_GAP; release_between(5, edge - 100, edge + 100); edge += 50)
    e += 50;
  cmd_apb(e, CQM_REG_STREAM_DL + 4 * 5, 1, enable, 0xF, APB_TAKEN);

  /* A flush and a step forward 1 ms after its kept symbol: BUSY is unknown right after the step, clear
     12,288 cycles after the write, and the stream can be enabled again */
  w = keeping_write(5, tb_cycle_of(local + 60000));
  cmd_apb(w, CQM_REG_STREAM_DL + 4 * 5, 1, 24, 0xF, APB_TAKEN);
  cmd_apb(w + 20, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
  pulse = clear_pulse(w + 2000, (int64_t)CQM_CYCLES_PER_SUBFRAME);
  local = step_at(pulse, (int64_t)CQM_CYCLES_PER_SUBFRAME);
  cmd_read(pulse + 3, CQM_REG_DL_FLUSH);
  cmd_apb(w + CQM_FLUSH_DONE_BOUND + 100, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  cmd_read(w + CQM_FLUSH_DONE_BOUND + 110, CQM_REG_IRQ_STATUS);
  e = w + CQM_FLUSH_DONE_BOUND + 300;
  for (uint64_t edge = local_of(e + 1) + CQM_FIRST_RELEASE_GAP; release_between(5, edge - 100, edge + 100); edge += 50)
    e += 50;
  cmd_apb(e, CQM_REG_STREAM_DL + 4 * 5, 1, enable, 0xF, APB_TAKEN);

  /* A flush with a step back 8,000 cycles soon after its kept symbol: BUSY right after the step is read, and
     it is clear once 12,288 cycles have passed since the write, however far local time went back */
  w = keeping_write(5, tb_cycle_of(local + 60000));
  cmd_apb(w, CQM_REG_STREAM_DL + 4 * 5, 1, 24, 0xF, APB_TAKEN);
  pulse = clear_pulse(w + 1100, -8000);
  local = step_at(pulse, -8000);
  cmd_read(pulse + 3, CQM_REG_DL_FLUSH);
  cmd_apb(w + CQM_FLUSH_DONE_BOUND + 100, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  cmd_read(w + CQM_FLUSH_DONE_BOUND + 110, CQM_REG_IRQ_STATUS);
  read_counters_at(local + 60000);
}

/* TEST: DISABLING WRITES 512 TO 515 CYCLES BEFORE A RELEASE, THE FIRST OF EACH STREAM SINCE RESET AT 513 */
#define SEAL_STREAMS 3

static const uint32_t seal_offsets[4] = {512, 513, 514, 515};

/* Data for the symbol released at W + offset and the one after, then the write at W */
static uint64_t disable_before_release(int s, uint64_t from, uint32_t offset, int beam) {
  symbol_t y = symbol_from(2, from + fx.latency[s]);
  uint64_t w = y.air - fx.latency[s] - offset;
  queue_symbol_data(s, y, beam);
  queue_symbol_data(s, symbol_after(2, y), beam);
  send_queued();
  if (last_end + CQM_FLUSH_MARGIN + 50 > w) dpi_error("scenario: data of stream %d ends too close to its flush", s);
  cmd_apb(tb_cycle_of(w) - 1, CQM_REG_STREAM_DL + 4 * (uint32_t)s, 1, (uint32_t)fx.prbs[s], 0xF, APB_TAKEN);
  fx.data_slot[s] = 0;
  fprintf(stdout, "scenario: stream %d disabled at %llu, release at %llu\n", s, (unsigned long long)w,
          (unsigned long long)(w + offset));
  return w;
}

static void test_flush_seal_edge(void) {
  uint64_t w = 0;
  plan_reset();
  for (int n = 0; n < SEAL_STREAMS; n++) {
    fx.eaxc[n] = entry_word(n, 4, 2, 1, 0);
    fx.prbs[n << 2 | 2] = 20;
    fx.latency[n << 2 | 2] = 1500 + 250 * (uint32_t)n;
  }
  start_default_windows();
  for (int n = 0; n < SEAL_STREAMS; n++)
    if (fx.latency[n << 2 | 2] + CQM_T_PROC > fx.window[W_MIN_UP])
      dpi_error("scenario: latency %u of stream %d too long for the window set", fx.latency[n << 2 | 2], n << 2 | 2);

  /* The first disable of every stream, at 513 */
  uint64_t from = fx.boundary + 60000;
  for (int n = 0; n < SEAL_STREAMS; n++) {
    w = disable_before_release(n << 2 | 2, from, 513, 40 + n);
    from = w + 30000;
  }

  /* Every stream enabled again once BUSY is clear, away from its first-release edge */
  uint64_t e = tb_cycle_of(w + CQM_FLUSH_DONE_BOUND + 2000);
  for (int n = 0; n < SEAL_STREAMS; n++) {
    int s = n << 2 | 2;
    for (uint64_t edge = local_of(e + 1) + CQM_FIRST_RELEASE_GAP; release_between(s, edge - 100, edge + 100);
         edge += 50)
      e += 50;
    cmd_apb(e, CQM_REG_STREAM_DL + 4 * (uint32_t)s, 1, (uint32_t)fx.prbs[s] | 1u << 31, 0xF, APB_TAKEN);
    e += 20;
  }

  /* A second disable of every stream, at an offset that the seed turns */
  from = local_of(e) + 40000;
  for (int n = 0; n < SEAL_STREAMS; n++) {
    w = disable_before_release(n << 2 | 2, from, seal_offsets[(n + sc.seed) % 4], 50 + n);
    from = w + 30000;
  }

  for (int n = 0; n < SEAL_STREAMS; n++) cmd_target(CQM_COUNTER(CQM_PLANE_DLU, n << 2 | 2, CQM_ONTIME), 4, 4);
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  cmd_read(tb_cycle_of(w) + CQM_FLUSH_DONE_BOUND + 100, CQM_REG_DL_FLUSH);
  read_counters_at(w + 40000);
}

/* TEST: ENABLING WRITES FROM 60 TO 75 CYCLES AFTER A WINDOW COMMIT, AND AFTER A SECOND COMMIT */
#define COMMIT_SWEEP 16

static void test_commit_enable(void) {
  static const uint32_t windows[7] = {NS_T2A_MIN_UP, NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL,
                                      NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  plan_reset();
  for (int n = 0; n < CQM_ENTRIES; n++) fx.eaxc[n] = entry_word(n, 3, 1, 1, 0);
  use_windows(windows);
  start(10, uncompressed_prefs);

  /* Every stream of 12 PRBs gets its own latency, so that releases never meet, and is enabled once */
  uint64_t c = tb_cycle_of(fx.boundary + 20000);
  for (int n = 0; n < CQM_ENTRIES; n++)
    for (int mu = 0; mu < 2; mu++) {
      int s = n << 2 | mu;
      fx.prbs[s] = 12;
      fx.latency[s] = 600 + 40 * (uint32_t)(2 * n + mu);
      cmd_write(c, CQM_REG_LATENCY_DL + 4 * s, fx.latency[s]);
      c += 4;
    }

  /* Entry n's 30 kHz stream is enabled 60 + n cycles after a commit. The 15 kHz streams of entries 0 to 3
     follow a second commit 30 cycles after the first, at 67 to 70 cycles after the second. */
  for (int j = 0; j < CQM_ENTRIES + 4; j++) {
    int twice = j >= CQM_ENTRIES;
    int s = twice ? (j - CQM_ENTRIES) << 2 : j << 2 | 1;
    uint64_t after = twice ? 67 + (uint64_t)(j - CQM_ENTRIES) : 60 + (uint64_t)j;
    for (c += 3000;; c += 50) {
      uint64_t enable = local_of(c + (twice ? 30 : 0) + after + 1);
      if (!release_between(s, enable + CQM_FIRST_RELEASE_GAP - 20, enable + CQM_FIRST_RELEASE_GAP + 20)) break;
    }
    cmd_write(c, CQM_REG_WIN_CTRL, 1);
    if (twice) cmd_write(c + 30, CQM_REG_WIN_CTRL, 1);
    cmd_write(c + (twice ? 30 : 0) + after, CQM_REG_STREAM_DL + 4 * s, 12u | 1u << 31);
    cmd_read(c + 200, CQM_REG_STREAM_DL + 4 * s);
    cmd_read(c + 210, CQM_REG_WIN_CTRL);
  }
  read_counters_at(local_of(c) + 80000);
}

/* TEST: A CANDIDATE SYMBOL EXACTLY 4,096 AND 4,097 CYCLES AFTER THE ACCESS PHASE OF ITS ENABLING WRITE */
#define EDGE_STREAMS 2

/* Seed 1 enables by STREAM_DL at 30 kHz. Seed 2 enables at 60 kHz by the entry enable of EAXC_DL[0] and by
   the MU_MASK bit of EAXC_DL[1], whose entry already has a 15 kHz stream that is never enabled. */
static void test_rel_start_edge(void) {
  static const uint32_t windows[7] = {16000, NS_T2A_MAX_UP, 300, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN,
                                      NS_TA3_MAX};
  static const int prbs[EDGE_STREAMS] = {24, 36};
  int mu = sc.seed % 2 ? 1 : 2, by_entry = sc.seed % 2 == 0;
  odu_frame_t frame;
  plan_reset();
  use_windows(windows);
  fx.eaxc[0] = entry_word(0, 1 << mu, mu, 1, 0);
  fx.eaxc[1] = entry_word(1, 1 << mu, mu, 1, 0);
  if (by_entry) {
    fx.eaxc[0] &= ~(1u << 16);
    fx.eaxc[1] = entry_word(1, 1, 0, 1, 0);
  }
  start(10, uncompressed_prefs);

  /* Latencies at the limit of T2a_min_up, so that C-plane data can still arrive on time after the enable */
  uint64_t c = fx.pps_cycle + 600;
  for (int k = 0; k < EDGE_STREAMS; k++) {
    int s = k << 2 | mu;
    fx.latency[s] = (uint32_t)(fx.window[W_MIN_UP] - CQM_T_PROC - 40 - 200 * (uint64_t)k);
    cmd_apb(c, CQM_REG_LATENCY_DL + 4 * s, 1, fx.latency[s], 0xF, APB_TAKEN);
    c += 4;
    if (by_entry) {
      cmd_apb(c, CQM_REG_STREAM_DL + 4 * s, 1, (uint32_t)prbs[k] | 1u << 31, 0xF, APB_TAKEN);
      c += 4;
    }
  }

  /* The first stream's candidate has its release cycle 4,096 cycles after the access phase, so the symbol
     after it is the first released. The second stream's is 4,097 cycles after and is released. */
  uint64_t last_air = 0;
  for (int k = 0; k < EDGE_STREAMS; k++) {
    int s = k << 2 | mu;
    symbol_t y = symbol_from(mu, fx.boundary + 60000 + 100000 * (uint64_t)k);
    while (y.n % 14 > 12) y = symbol_after(mu, y);
    symbol_t next = symbol_after(mu, y);
    uint64_t w = y.air - fx.latency[s] - CQM_FIRST_RELEASE_GAP - (uint64_t)k;
    uint64_t write = tb_cycle_of(w) - 1;
    fx.prbs[s] = prbs[k];

    if (!by_entry)
      cmd_apb(write, CQM_REG_STREAM_DL + 4 * s, 1, (uint32_t)prbs[k] | 1u << 31, 0xF, APB_TAKEN);
    else if (k == 0)
      cmd_apb(write, CQM_REG_EAXC_DL, 1, fx.eaxc[0] | 1u << 16, 0xF, APB_TAKEN);
    else
      cmd_apb(write, CQM_REG_EAXC_DL + 4, 1, entry_word(1, 1 | 1 << mu, 0, 1, 0), 0xF, APB_TAKEN);

    csec_t whole = {7, 0, prbs[k], y.n % 14, 14 - y.n % 14, 60 + k};
    build_control(&frame, k, 1, 3, mu, y, &whole, 1);
    queue_frame(w + 250, &frame);
    usec_t data = {7, 0, prbs[k], 0x91};
    build_data(&frame, k, y, &data, 1);
    queue_frame(w + 500, &frame);
    build_data(&frame, k, next, &data, 1);
    queue_frame(next.air - 15000, &frame);
    send_queued();

    cmd_target(CQM_COUNTER(CQM_PLANE_DLC, s, CQM_ONTIME), 1, 1);
    cmd_target(CQM_COUNTER(CQM_PLANE_DLU, s, CQM_ONTIME), 2, 2);
    last_air = next.air;
    fprintf(stdout, "scenario: stream %d enabled at local %llu, candidate release %llu (access phase + %llu)\n", s,
            (unsigned long long)w, (unsigned long long)(y.air - fx.latency[s]),
            (unsigned long long)(y.air - fx.latency[s] - w));
  }
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  read_counters_at(last_air + 40000);
}

/* TESTS: ARRIVALS ACROSS A TOD STEP AND ACROSS AN EPOCH WRITE, ONE CYCLE APART OVER THE SEEDS */
#define SWEEP_MESSAGES 7
#define SWEEP_STRIDE 18 /* cycles a 60-byte frame holds the MAC */
#define SWEEP_SPAN (SWEEP_MESSAGES * SWEEP_STRIDE / 2)
#define EPOCH_SHIFT 10000

static const uint32_t sweep_windows[7] = {NS_T2A_MIN_UP, 100000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                          NS_TA3_MIN, NS_TA3_MAX};

/* Entries of mu 2 with no stream enabled, so verdicts are counted and nothing is released */
static void sweep_setup(void) {
  plan_reset();
  for (int n = 0; n < SWEEP_MESSAGES; n++) fx.eaxc[n] = entry_word(n, 4, 2, 1, 0);
  use_windows(sweep_windows);
  start(10, uncompressed_prefs);
}

/* Message i of the sweep goes to entry i, U-plane and C-plane in turn, at the stamp a */
static void sweep_message(int i, uint64_t a, symbol_t y) {
  odu_frame_t frame;
  if (i % 2 == 0) {
    usec_t data = {5, 0, 1, 0x91};
    build_data(&frame, i, y, &data, 1);
  } else {
    csec_t one = {5, 0, 1, y.n % 14, 1, 5};
    build_control(&frame, i, 1, 3, 2, y, &one, 1);
  }
  queue_frame(a, &frame)->exact = 1;
}

static uint64_t sweep_offsets(int i) {
  return (uint64_t)(int64_t)((sc.seed - 1) % SWEEP_STRIDE - SWEEP_SPAN + SWEEP_STRIDE * i);
}

static uint64_t sweep_late_offset(int i) {
  return fx.window[W_MIN_UP] + (i % 2 ? fx.window[W_TCP_ADV] : 0);
}

static void test_step_sweep(void) {
  int64_t step = sc.seed % 2 ? (int64_t)CQM_CYCLES_PER_SUBFRAME : -(int64_t)CQM_CYCLES_PER_SUBFRAME;
  uint64_t seconds;
  uint32_t ns;
  sweep_setup();

  /* The step at 1PPS, with messages stamped on either side of it in the middle of their windows */
  uint64_t pulse = tb_cycle_of(fx.boundary + 200000);
  uint64_t old_local = local_of(pulse), local = old_local + 1 + (uint64_t)step;
  uint64_t middle = (fx.window[W_MIN_UP] + fx.window[W_MAX_UP]) / 2;
  cqm_local_to_ptp(local, &seconds, &ns);
  for (int side = 0; side < 2; side++) {
    for (int i = 0; i < SWEEP_MESSAGES; i++) {
      uint64_t cycle = pulse + sweep_offsets(i);
      if ((cycle > pulse) != side) continue;
      uint64_t a = local_of(cycle);
      sweep_message(i, a, symbol_from(2, a + middle + (i % 2 ? fx.window[W_TCP_ADV] : 0)));
    }
    send_queued();
    if (side == 0) {
      cmd_pps(pulse, seconds, ns);
      sc.t0 = local;
      sc.pps_cycle = pulse;
      sc.mac_free = 0;
    }
  }
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  read_counters_at(local + 120000);
  fprintf(stdout, "scenario: step of %lld cycles at cycle %llu, arrivals from %lld cycles\n", (long long)step,
          (unsigned long long)pulse, (long long)(int64_t)sweep_offsets(0));
}

static void test_epoch_sweep(void) {
  sweep_setup();

  /* EPOCH_HI moves the frame grid back, so every message is on time on the old epoch and late on the new */
  uint64_t write = tb_cycle_of(fx.boundary + 200000);
  uint64_t epoch = fx.epoch - EPOCH_SHIFT;
  uint64_t cut = local_of(write + 1) + 256;
  cmd_write(write - 20, CQM_REG_EPOCH_LO, (uint32_t)epoch);
  cmd_write(write, CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32));
  for (int i = 0; i < SWEEP_MESSAGES; i++) {
    uint64_t a = cut + sweep_offsets(i);
    symbol_t y = symbol_from(2, a + sweep_late_offset(i));
    if (y.air >= a + sweep_late_offset(i) + EPOCH_SHIFT) dpi_error("scenario: no symbol for message %d", i);
    sweep_message(i, a, y);
  }
  send_queued();
  fx.epoch = epoch;
  read_counters_at(cut + 120000);
  fprintf(stdout, "scenario: EPOCH_HI written at local %llu, arrivals from %lld cycles after it\n",
          (unsigned long long)(cut - 256), (long long)(256 + (int64_t)sweep_offsets(0)));
}

/* TESTS: DATA FOR SYMBOLS THAT AN ENABLED STREAM DOES NOT RELEASE, THEN FOR THE SYMBOL 16 AFTER */
#define UNREL_STREAM 2 /* entry 0 at 60 kHz */
#define UNREL_SECTION 4
#define UNREL_COMP 0x91
#define UNREL_EPOCH_LEAD 3500 /* from the end of an epoch write's hold to the release cycle of its unreleased symbol */

/* The grid moves back this far, which puts the epoch write between two releases of the previous grid, 4,300
   cycles after one */
#define UNREL_EPOCH_SHIFT 6000

static const int unrel_enable_leads[5] = {3500, 3900, 3000, 3250, 3750};

/* A symbol from t on that is not the last two of its slot, so the slot's rows end with a released symbol */
static symbol_t unrel_symbol(uint64_t t) {
  symbol_t y = symbol_from(UNREL_STREAM & 3, t);
  while (y.n % 14 > 11) y = symbol_after(UNREL_STREAM & 3, y);
  return y;
}

static uint64_t unrel_release(symbol_t y) { return y.air - fx.latency[UNREL_STREAM]; }

/* Type 1 C-plane of one section over the carrier for y alone, then a U-plane message at 9-bit BFP for its
   first PRBs */
static void queue_unrel_data(symbol_t y, uint64_t control_at, uint64_t data_at, int data_prbs, int beam) {
  odu_frame_t frame;
  csec_t one = {UNREL_SECTION, 0, fx.prbs[UNREL_STREAM], y.n % 14, 1, beam};
  usec_t data = {UNREL_SECTION, 0, data_prbs, UNREL_COMP};
  control_comp = UNREL_COMP;
  build_control(&frame, UNREL_STREAM >> 2, 1, 1, UNREL_STREAM & 3, y, &one, 1);
  control_comp = 0x00;
  queue_frame(control_at, &frame)->exact = 1;
  build_data(&frame, UNREL_STREAM >> 2, y, &data, 1);
  queue_frame(data_at, &frame)->exact = 1;
  send_queued();
  cmd_read(tb_cycle_of(quiet_after(data_at)), CQM_REG_BUF_STATUS);
}

/* BUF_STATUS once the credit of a symbol released or dropped at r can no longer be held */
static void read_after_timeout(uint64_t r) {
  cmd_read(tb_cycle_of(r + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300), CQM_REG_BUF_STATUS);
}

/* The symbol 16 after y, in the same context, with both messages at the early edges of their windows and
   CTX_BUSY read 3,200 cycles after the U-plane message. Returns its release cycle. */
static uint64_t queue_unrel_next(symbol_t y, int beam) {
  for (int i = 0; i < 16; i++) y = symbol_after(UNREL_STREAM & 3, y);
  uint64_t data_at = y.air - fx.window[W_MAX_UP];
  queue_unrel_data(y, data_at - fx.window[W_TCP_ADV], data_at, fx.prbs[UNREL_STREAM], beam);
  cmd_read(tb_cycle_of(data_at + 3200), CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_CTX_BUSY));
  return unrel_release(y);
}

/* The enabling write 3,000 to 3,900 cycles before the release cycle of j over the seeds, and an epoch write
   whose hold ends 3,500 cycles before that of a symbol k on the new grid, with k's messages after it. Neither
   j nor k is released, and their blocks must come back so that j + 16 and k + 16 are released with their
   data. */
static void test_dl_unrel_enable(void) {
  const int s = UNREL_STREAM;
  uint64_t lead = (uint64_t)unrel_enable_leads[(sc.seed - 1) % 5];
  plan_reset();
  fx.eaxc[s >> 2] = entry_word(s >> 2, 1 << (s & 3), s & 3, 1, 0);
  use_windows((const uint32_t[7]){7243, 50863, 611, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX});
  start(10, uncompressed_prefs);
  fx.prbs[s] = 12;
  fx.latency[s] = 1000;
  if (fx.window[W_MIN_UP] != fx.latency[s] + CQM_T_PROC)
    dpi_error("scenario: T2a_min_up of %llu cycles", (unsigned long long)fx.window[W_MIN_UP]);
  cmd_write(tb_cycle_of(fx.boundary + 1000), CQM_REG_LATENCY_DL + 4 * s, fx.latency[s]);

  /* Enable, then j's C-plane 20 cycles and U-plane 200 cycles after the access phase */
  symbol_t j = unrel_symbol(fx.boundary + 60000);
  uint64_t r = unrel_release(j), w = r - lead;
  cmd_apb(tb_cycle_of(w) - 1, CQM_REG_STREAM_DL + 4 * s, 1, (uint32_t)fx.prbs[s] | 1u << 31, 0xF, APB_TAKEN);
  queue_unrel_data(j, w + 20, w + 200, fx.prbs[s], 44);
  read_after_timeout(r);
  uint64_t r16 = queue_unrel_next(j, 45);
  read_after_timeout(r16);

  /* Epoch write clear of any release on the old grid */
  uint64_t old_epoch = fx.epoch, epoch = fx.epoch - UNREL_EPOCH_SHIFT, e, rk;
  symbol_t k;
  int tries = 0;
  for (uint64_t from = r16 + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 20000;; from += cqm_symbol_length(s & 3)) {
    if (++tries == 100) {
      dpi_error("scenario: no epoch write clear of the releases");
      break;
    }
    fx.epoch = epoch;
    k = unrel_symbol(from);
    rk = unrel_release(k);
    e = rk - UNREL_EPOCH_LEAD - CQM_EPOCH_HOLD;
    fx.epoch = old_epoch;
    if (!release_between(s, e - 1000, e + 1000)) break;
  }
  cmd_write(tb_cycle_of(e) - 21, CQM_REG_EPOCH_LO, (uint32_t)epoch);
  cmd_write(tb_cycle_of(e) - 1, CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32));
  fx.epoch = epoch;
  uint64_t resume = e + CQM_EPOCH_HOLD, restart = resume + CQM_FIRST_RELEASE_GAP;
  if (release_between(s, restart - 300, restart + CQM_DERIVE_CYCLES + 300))
    dpi_error("scenario: a release near the first-release edge after the epoch write");

  /* k's messages on the new epoch once the stream is enabled again, then k + 16 */
  queue_unrel_data(k, resume + 300, resume + 480, fx.prbs[s], 46);
  read_after_timeout(rk);
  uint64_t rk16 = queue_unrel_next(k, 47);
  read_counters_at(rk16 + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300);
  fprintf(stdout, "scenario: enable %llu cycles before the release of j, epoch write at local %llu\n",
          (unsigned long long)lead, (unsigned long long)e);
}

/* j is released with data in its first 12 PRBs, then at r + 1,000 a step takes local time back to 2,000
   cycles before the early edge of its C-plane window. Data for all 24 PRBs comes again on time, so its
   last 12 are stored as new. j is not released again, and that fragment must not hold the context from
   j + 16. */
static void test_dl_unrel_step(void) {
  const int s = UNREL_STREAM;
  plan_reset();
  fx.eaxc[s >> 2] = entry_word(s >> 2, 1 << (s & 3), s & 3, 1, 0);
  fx.prbs[s] = 24;
  fx.latency[s] = 1000;
  const uint32_t windows[7] = {(uint32_t)first_ns_above(4999), (uint32_t)first_ns_above(25999),
                               (uint32_t)first_ns_above(5999), NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN,
                               NS_TA3_MAX};
  use_windows(windows);
  clear_first_releases();
  start(10, uncompressed_prefs);
  uint64_t control_edge = fx.window[W_MAX_UP] + fx.window[W_TCP_ADV];

  /* j with half its data */
  symbol_t j = unrel_symbol(fx.boundary + 100000);
  uint64_t r = unrel_release(j);
  queue_unrel_data(j, j.air - control_edge + 500, j.air - fx.window[W_MAX_UP] + 500, fx.prbs[s] / 2, 50);

  /* Step back */
  uint64_t pulse = tb_cycle_of(r + 1000), local = j.air - control_edge - 2000;
  uint64_t restart = local + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP;
  if (release_between(s, restart - 300, restart + 300)) dpi_error("scenario: a release near the restart edge");
  int64_t step = (int64_t)(local - local_of(pulse + 1));
  step_local_time(pulse, step);
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);

  /* j's data again over the whole carrier, then j + 16 */
  queue_unrel_data(j, j.air - control_edge + 500, j.air - fx.window[W_MAX_UP] + 500, fx.prbs[s], 51);
  read_after_timeout(r);
  uint64_t r16 = queue_unrel_next(j, 52);
  read_counters_at(r16 + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300);
  fprintf(stdout, "scenario: latency %u, step of %lld cycles at local %llu\n", fx.latency[s], (long long)step,
          (unsigned long long)(r + 1000));
}

/* TEST: A STREAM DISABLED AROUND THE END OF A STORING C-PLANE MESSAGE THAT WAITS FOR U-PLANE LOOKUPS */
#define RETIRE_MU 2
#define RETIRE_PRBS 24
#define RETIRE_COMP 0x91
#define RETIRE_LATENCY 2000u
#define RETIRE_BURST 3    /* U-plane messages right ahead of the C-plane message */
#define RETIRE_EMPTY 64   /* sections in each, none of which covers a PRB */
#define RETIRE_COARSE 5
#define RETIRE_FINE 40
#define RETIRE_FINE_FROM 360
#define RETIRE_CASES (RETIRE_COARSE + RETIRE_FINE)
#define RETIRE_ID 5
#define RETIRE_LEAD 40000 /* C-plane arrival before the air time of its first symbol */

static void queue_retire_data(symbol_t y, uint64_t arrival) {
  usec_t whole = {RETIRE_ID, 0, RETIRE_PRBS, RETIRE_COMP};
  odu_frame_t frame;
  comp_in_sections = 0;
  build_data(&frame, 0, y, &whole, 1);
  comp_in_sections = 1;
  queue_frame(arrival, &frame);
}

/* Each case takes symbol 1, 2, 3 or 4 of its own slot as y. The burst for y comes first, each section starting
   past the carrier, so every one counts UP_RANGE whether the stream is enabled or not. The C-plane message
   right behind it stores RETIRE_ID over y to y + 9 and must wait for the burst's lookups. The disabling write
   falls at the case's offset from that message's last byte, where the message may count ONTIME or CORRUPT
   but stores nothing that outlives the flush. After the enable, y and y + 1 find no section and go out as
   zeros, and a new message for y + 2 to y + 5 stores the same sectionId and PRBs without an overlap.

   The burst's section headers are walked at 2 cycles each, which ends about 400 cycles after that last byte,
   so after a few coarse offsets the sweep goes 2 cycles at a time across that point, odd offsets on even
   seeds. */
static void test_cp_retire(void) {
  static const uint32_t windows[7] = {NS_T2A_MIN_UP, 100000, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL,
                                      NS_TA3_MIN, NS_TA3_MAX};
  static const int coarse[RETIRE_COARSE] = {-40, 0, 100, 200, 300};
  const int s = RETIRE_MU;
  odu_frame_t frame;
  plan_reset();
  fx.eaxc[0] = entry_word(0, 1 << RETIRE_MU, RETIRE_MU, 0, RETIRE_COMP);
  fx.prbs[s] = RETIRE_PRBS;
  fx.latency[s] = RETIRE_LATENCY;
  use_windows(windows);
  clear_first_releases();
  start(10, static_bfp_prefs);
  if (fx.latency[s] + CQM_T_PROC > fx.window[W_MIN_UP]) dpi_error("scenario: latency too long for the window set");
  cmd_either(CQM_COUNTER(CQM_PLANE_DLC, s, CQM_ONTIME), CQM_COUNTER(CQM_PLANE_DLC, s, CQM_CORRUPT));

  symbol_t y = symbol_from(RETIRE_MU, fx.boundary + 100000);
  symbol_t kept = y;
  uint64_t last_air = 0;
  for (int k = 0; k < RETIRE_CASES; k++) {
    int offset = k < RETIRE_COARSE ? coarse[k] : RETIRE_FINE_FROM + 2 * (k - RETIRE_COARSE) + (sc.seed % 2 == 0);
    while (y.n % 14 == 0 || y.n % 14 > 4) y = symbol_after(RETIRE_MU, y);
    symbol_t y1 = symbol_after(RETIRE_MU, y), y2 = symbol_after(RETIRE_MU, y1), y3 = symbol_after(RETIRE_MU, y2);
    int first = y.n % 14;
    uint64_t t = y.air - RETIRE_LEAD;

    /* The burst, then the storing message */
    for (int m = 0; m < RETIRE_BURST; m++) {
      usec_t empty[RETIRE_EMPTY];
      for (int i = 0; i < RETIRE_EMPTY; i++)
        empty[i] = (usec_t){RETIRE_ID, RETIRE_PRBS + 4 * m + i, 0, RETIRE_COMP};
      comp_in_sections = 0;
      build_data(&frame, 0, y, empty, RETIRE_EMPTY);
      comp_in_sections = 1;
      drop_belief_fields(&frame, section_keys, 3);
      queue_frame(t, &frame);
    }
    csec_t stored = {RETIRE_ID, 0, RETIRE_PRBS, first, 10, 600 + k};
    build_control(&frame, 0, 1, 1, RETIRE_MU, y, &stored, 1);
    queue_frame(t, &frame);
    send_queued();

    /* The disabling write, clear of any release so that only the C-plane message meets it */
    uint64_t w = (uint64_t)((int64_t)last_end + offset);
    if (release_between(s, w - 600, w + CQM_FLUSH_KEEP + 600)) dpi_error("scenario: a release near the write");
    cmd_apb(tb_cycle_of(w) - 1, CQM_REG_STREAM_DL + 4 * s, 1, RETIRE_PRBS, 0xF, APB_TAKEN);
    cmd_apb(tb_cycle_of(w) + 1, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_SET);
    cmd_read(tb_cycle_of(w + 3000), CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLC, s, CQM_ONTIME));
    cmd_read(tb_cycle_of(w + 3000) + 20, CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLC, s, CQM_CORRUPT));
    fprintf(stdout, "scenario: case %d, C-plane message ends at %llu, stream disabled at %llu (cycle %llu, %+d)\n",
            k, (unsigned long long)last_end, (unsigned long long)w, (unsigned long long)tb_cycle_of(w), offset);

    /* Enabled again once BUSY is clear, with its first release away from the start rule's edge */
    uint64_t e = w + CQM_FLUSH_DONE_BOUND + 200;
    while (release_between(s, e + 1 + CQM_FIRST_RELEASE_GAP - 300, e + 1 + CQM_FIRST_RELEASE_GAP + 300)) e += 97;
    cmd_apb(tb_cycle_of(e) - 21, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
    cmd_apb(tb_cycle_of(e) - 1, CQM_REG_STREAM_DL + 4 * s, 1, RETIRE_PRBS | 1u << 31, 0xF, APB_TAKEN);
    if (release_from(s, e + 1 + CQM_FIRST_RELEASE_GAP) > y.air - fx.latency[s])
      dpi_error("scenario: symbol y of case %d is not released after the enable", k);

    /* Data for the dropped message's symbols, then a new message for the same row and data it stores */
    queue_retire_data(y, e + 1300);
    queue_retire_data(y1, e + 1300);
    csec_t again = {RETIRE_ID, 0, RETIRE_PRBS, first + 2, 4, 800 + k};
    build_control(&frame, 0, 1, 1, RETIRE_MU, y2, &again, 1);
    queue_frame(y2.air - RETIRE_LEAD, &frame);
    queue_retire_data(y2, y2.air - 30000);
    queue_retire_data(y3, y3.air - 30000);
    send_queued();

    kept = y;
    last_air = y3.air;
    y = symbol_from(RETIRE_MU, y3.air + 50000);
  }

  /* The last case's first symbol must leave as zeros, whatever the model says */
  cmd_expect_symbol(s, kept.air, 0, 1);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, s, CQM_ONTIME), RETIRE_CASES * (RETIRE_BURST + 4),
             RETIRE_CASES * (RETIRE_BURST + 4));
  cmd_target(CQM_GLOBAL(CQM_UP_RANGE), RETIRE_CASES * RETIRE_BURST * RETIRE_EMPTY,
             RETIRE_CASES * RETIRE_BURST * RETIRE_EMPTY);
  cmd_target(CQM_GLOBAL(CQM_UP_NOMATCH), 2 * RETIRE_CASES, 2 * RETIRE_CASES);
  cmd_target(CQM_GLOBAL(CQM_ROW_OVERLAP), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_ROW_STALE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_OVERFLOW), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_LATE), 0, 0);
  cmd_target(CQM_GLOBAL(CQM_REL_MISSED), 0, 0);
  read_counters_at(last_air + 20000);
}

/* TEST LIST */
static const test_case_t dlfix_tests[] = {
    {"rel_short_symbols", test_rel_short_symbols},
    {"rel_missed_stall", test_rel_missed_stall},
    {"rel_step_sizes", test_rel_step_sizes},
    {"rel_stall_sweep", test_rel_stall_sweep},
    {"rel_step_far", test_rel_step_far},
    {"rel_step_twice", test_rel_step_twice},
    {"cu_order", test_cu_order},
    {"up_short_sections", test_up_short_sections},
    {"up_short_comp", test_up_short_comp},
    {"up_short_pairs", test_up_short_pairs},
    {"up_short_cu_wait", test_up_short_cu_wait},
    {"flush_all_mu", test_flush_all_mu},
    {"flush_busy_step", test_flush_busy_step},
    {"flush_seal_edge", test_flush_seal_edge},
    {"commit_enable", test_commit_enable},
    {"rel_start_edge", test_rel_start_edge},
    {"step_sweep", test_step_sweep},
    {"epoch_sweep", test_epoch_sweep},
    {"dl_unrel_enable", test_dl_unrel_enable},
    {"dl_unrel_step", test_dl_unrel_step},
    {"cp_retire", test_cp_retire},
};

int run_scenario_dlfix(const char *name) {
  memset(next_sequence, 0, sizeof(next_sequence));
  queued_count = 0;
  last_end = 0;
  return run_named(dlfix_tests, sizeof(dlfix_tests) / sizeof(dlfix_tests[0]), name);
}
