#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define EAXC_ID 0x0011
#define DUPLEX_UL_EAXC 0x0200
#define DUPLEX_UL_DA 0x02DDEEFF0033ull
#define MAX_QUEUE 2048

typedef struct {
  int mu;
  int num_prb;
  uint32_t latency;
  int up_comp;
  uint8_t static_comp;
  int bf_ready_percent;
} setup_t;

static setup_t cfg;
static int uplane_direction = 1;
static int cplane_type = 1;
static int frame_structure;
static int qam_scale; /* 0 for random bytes, else 16-QAM of this amplitude */
uint64_t epoch, boundary;
uint8_t sequence[3][CQM_ENTRIES];
int frame_id;
uint64_t tod_seconds;
uint32_t tod_ns;
uint64_t first_frame; /* frame count at the first window switch */

/* SCHEDULE */
typedef struct {
  uint64_t arrival;
  odu_frame_t *frame;
  int bad, cut_beats;
} queued_t;

static queued_t queue[MAX_QUEUE];
static int queued;
uint64_t last_arrival;

void send_frame(uint64_t arrival, const odu_frame_t *frame, int bad, int cut_beats) {
  queued_t *q = &queue[queued++];
  q->arrival = arrival;
  q->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *q->frame = *frame;
  q->bad = bad;
  q->cut_beats = cut_beats;
}

static int by_arrival(const void *x, const void *y) {
  const queued_t *a = (const queued_t *)x, *b = (const queued_t *)y;
  if (a->arrival != b->arrival) return a->arrival < b->arrival ? -1 : 1;
  return a < b ? -1 : 1;
}

/* Frames at exact arrivals must not queue behind others */
/* An O-DU numbers its messages in the order it sends them */
static int renumber;
static uint8_t wire_sequence[3][256];

static void number_in_order(odu_frame_t *frame) {
  uint8_t *e = frame->bytes + frame->ecpri_offset;
  const char *key = "\"oran_fh_cus.sequence_id\": [";
  char *at = strstr(frame->belief, key);
  if ((e[1] != 0 && e[1] != 2) || !at) return;
  int plane = e[1] == 0 ? 1 : (e[8] >> 7) ? 0 : 2;
  uint8_t value = wire_sequence[plane][((e[4] << 8 | e[5]) - EAXC_ID) & 0xFF]++;
  char *end = strchr(at + strlen(key), ']');
  char rest[sizeof(frame->belief)];
  e[6] = value;
  snprintf(rest, sizeof(rest), "%s", end);
  snprintf(at + strlen(key), sizeof(frame->belief) - (size_t)(at + strlen(key) - frame->belief), "%u%s",
           value, rest);
  frame->belief_length = (int)strlen(frame->belief);
}

void flush(int exact) {
  qsort(queue, queued, sizeof(queued_t), by_arrival);
  for (int i = 0; i < queued; i++) {
    if (renumber) number_in_order(queue[i].frame);
    uint64_t arrival = cmd_frame(queue[i].arrival, queue[i].frame, queue[i].bad, queue[i].cut_beats);
    if (exact && arrival != queue[i].arrival)
      fprintf(stdout, "ERROR scenario: frame %d moved from %llu to %llu\n", i,
              (unsigned long long)queue[i].arrival, (unsigned long long)arrival);
    if (arrival > last_arrival) last_arrival = arrival;
    free(queue[i].frame);
  }
  queued = 0;
}

/* TIME */
static uint64_t ns_cycles(uint64_t ns) { return cqm_ns_to_cycles(ns); }

uint64_t symbol_offset(int mu, int n) {
  return (uint64_t)n * (CQM_SYMBOL_BASE >> mu) + CQM_LONG_CP_EXTRA * ((n >= 1) + (n >= (7 << mu) + 1));
}

/* Air time of a symbol counted from the first switched frame */
static uint64_t air_in(int frames, int mu, int subframe, int slot, int symbol) {
  return boundary + frames * CQM_CYCLES_PER_FRAME + subframe * CQM_CYCLES_PER_SUBFRAME +
         symbol_offset(mu, slot * 14 + symbol);
}

static uint64_t air(int mu, int subframe, int slot, int symbol) {
  return air_in(0, mu, subframe, slot, symbol);
}

/* Whether a release of stream (mu, latency) falls in [low, high) */
static int release_between(int mu, uint64_t latency, uint64_t low, uint64_t high) {
  uint64_t from = (low + latency - epoch) / CQM_CYCLES_PER_FRAME;
  for (uint64_t frame = from; frame <= from + 1; frame++) {
    for (int subframe = 0; subframe < 10; subframe++) {
      for (int n = 0; n < (14 << mu); n++) {
        uint64_t release = epoch + frame * CQM_CYCLES_PER_FRAME + subframe * CQM_CYCLES_PER_SUBFRAME +
                           symbol_offset(mu, n) - latency;
        if (release >= low && release < high) return 1;
      }
    }
  }
  return 0;
}

/* The latest release of stream (mu, latency) in [low, high), or 0 if none */
static uint64_t last_release(int mu, uint64_t latency, uint64_t low, uint64_t high) {
  uint64_t last = 0;
  uint64_t from = (low + latency - epoch) / CQM_CYCLES_PER_FRAME;
  for (uint64_t frame = from; frame <= from + 1; frame++) {
    for (int subframe = 0; subframe < 10; subframe++) {
      for (int n = 0; n < (14 << mu); n++) {
        uint64_t release = epoch + frame * CQM_CYCLES_PER_FRAME + subframe * CQM_CYCLES_PER_SUBFRAME +
                           symbol_offset(mu, n) - latency;
        if (release >= low && release < high && release > last) last = release;
      }
    }
  }
  return last;
}

/* The window register value in ns that converts to exactly this many cycles */
uint32_t ns_for_cycles(uint64_t cycles) {
  uint32_t ns = (uint32_t)(cycles * 3125 / 1536);
  while (cqm_ns_to_cycles(ns) < cycles) ns++;
  if (cqm_ns_to_cycles(ns) != cycles) dpi_error("scenario: no ns value gives %llu cycles", (unsigned long long)cycles);
  return ns;
}

/* Arrival inside the DL U-plane or C-plane window of air, at least 50 cycles after the early edge and 400
   before the late edge, with the window in cycles as T2a_min_up, T2a_max_up, Tcp_adv_dl */
int inside_window(uint64_t arrival, uint64_t air, const uint64_t *window, int control) {
  uint64_t advance = control ? window[2] : 0;
  return arrival + window[1] + advance >= air + 50 && arrival + window[0] + advance + 400 <= air;
}

static uint64_t first_ns_above(uint64_t cycles) {
  uint64_t ns = cycles * 3125 / 1536;
  while (cqm_ns_to_cycles(ns) <= cycles) ns++;
  return ns;
}

static uint64_t up_late_edge_of(uint64_t t, uint32_t ns) { return t - ns_cycles(ns); }

static uint64_t up_early_edge(uint64_t t) { return t - ns_cycles(NS_T2A_MAX_UP); }
static uint64_t up_late_edge(uint64_t t) { return t - ns_cycles(NS_T2A_MIN_UP); }

/* FRAMES */
typedef struct {
  int id, start_prb, num_prb, num_symbol, beam, re_mask, sym_inc, extensions;
} csec_t;

typedef struct {
  int id, start_prb, num_prb;
  uint8_t comp;
} usec_t;

odu_header_t ecpri_header(int message_type, uint16_t eaxc) {
  odu_header_t h;
  memset(&h, 0, sizeof(h));
  h.destination = OWN_DA;
  h.source = ODU_SA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.message_type = (uint8_t)message_type;
  h.eaxc = eaxc;
  h.e_bit = 1;
  return h;
}

odu_header_t header_for(int message_type, int plane, int entry, uint16_t eaxc) {
  odu_header_t h = ecpri_header(message_type, eaxc);
  h.seq_id = sequence[plane][entry]++;
  return h;
}

static odu_header_t header(int message_type, int plane) {
  return header_for(message_type, plane, 0, EAXC_ID);
}

static void cplane_sections(odu_frame_t *frame, const odu_header_t *h, int direction, int subframe, int slot,
                            int start_symbol, const csec_t *sections, int count) {
  odu_cplane_t c;
  cplane_begin(&c, direction, (uint64_t)frame_id, subframe, slot, start_symbol, cplane_type);
  c.frame_structure = (uint8_t)frame_structure;
  c.cp_length = 144;
  c.comp_hdr = cfg.up_comp ? 0x00 : cfg.static_comp;
  for (int i = 0; i < count; i++) {
    odu_csection_t *section = cplane_add(&c, sections[i].id, sections[i].start_prb, sections[i].num_prb,
                                         sections[i].num_symbol, sections[i].beam);
    if (sections[i].re_mask) section->re_mask = (uint16_t)sections[i].re_mask;
    section->sym_inc = (uint8_t)sections[i].sym_inc;
    section->num_ext = sections[i].extensions;
    for (int e = 0; e < section->num_ext; e++) section->ext_words[e] = (uint8_t)(1 + e);
  }
  cplane_message(frame, h, &c);
}

static void cplane_frame(odu_frame_t *frame, const odu_header_t *h, int subframe, int slot, int start_symbol,
                         int id, int start_prb, int num_prb, int num_symbol, int beam) {
  csec_t section = {id, start_prb, num_prb, num_symbol, beam, 0xFFF, 0, 0};
  cplane_sections(frame, h, 1, subframe, slot, start_symbol, &section, 1);
}

static void uplane_sections(odu_frame_t *frame, const odu_header_t *h, int subframe, int slot, int symbol,
                            const usec_t *sections, int count) {
  static uint8_t data[ODU_MAX_SECTIONS][CQM_MAX_PRB * 48];
  odu_uplane_t u;
  uplane_begin(&u, uplane_direction, (uint64_t)frame_id, subframe, slot, symbol);
  for (int i = 0; i < count; i++) {
    uint8_t comp = cfg.up_comp ? sections[i].comp : cfg.static_comp;
    uplane_add(&u, sections[i].id, sections[i].start_prb, sections[i].num_prb, cfg.up_comp, comp, data[i]);
    if (qam_scale)
      odu_fill_qam16(data[i], sections[i].num_prb, comp, qam_scale, &sc.random);
    else
      odu_fill_prbs(data[i], sections[i].num_prb, comp, &sc.random);
  }
  uplane_message(frame, h, &u);
}

static void uplane_frame(odu_frame_t *frame, const odu_header_t *h, int subframe, int slot, int symbol,
                         int id, int start_prb, int num_prb) {
  usec_t section = {id, start_prb, num_prb, 0x00};
  uplane_sections(frame, h, subframe, slot, symbol, &section, 1);
}

/* COMMON SET-UP */
static void commit_default_windows(uint64_t c);

static uint32_t entry_value(uint16_t eaxc, int mu_mask, int def_mu) {
  return eaxc | 1u << 16 | (uint32_t)mu_mask << 17 | (uint32_t)def_mu << 20 | (uint32_t)cfg.up_comp << 22 |
         (uint32_t)cfg.static_comp << 24;
}

static uint32_t eaxc_value(void) { return entry_value(EAXC_ID, 1 << cfg.mu, cfg.mu); }

static int stream_code(void) { return cfg.mu; }

int run_named(const test_case_t *cases, unsigned count, const char *name) {
  for (unsigned i = 0; i < count; i++) {
    if (strcmp(name, cases[i].name) == 0) {
      cases[i].run();
      return 1;
    }
  }
  return 0;
}

/* SHARED SET-UP */
void set_timeline(void) {
  uint64_t t0 = cqm_ptp_to_local(tod_seconds, tod_ns);

  sc.t0 = t0;
  boundary = t0 + 40000;
  epoch = boundary - first_frame * CQM_CYCLES_PER_FRAME;
  frame_id = (int)(first_frame & 0xFF);
  sc.mac_free = t0 + 1000;
}

uint64_t write_addresses(uint64_t c, uint64_t egress_da) {
  cmd_write(c++, CQM_REG_MAC_DA_LO, (uint32_t)OWN_DA);
  cmd_write(c++, CQM_REG_MAC_DA_HI, (uint32_t)(OWN_DA >> 32));
  if (!egress_da) return c;
  cmd_write(c++, CQM_REG_MAC_SA_LO, (uint32_t)OWN_DA);
  cmd_write(c++, CQM_REG_MAC_SA_HI, (uint32_t)(OWN_DA >> 32));
  cmd_write(c++, CQM_REG_UL_DA_LO, (uint32_t)egress_da);
  cmd_write(c++, CQM_REG_UL_DA_HI, (uint32_t)(egress_da >> 32));
  return c;
}

uint64_t write_epoch(uint64_t c) {
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32));
  return c;
}

uint64_t begin_setup(uint64_t start, uint64_t egress_da) {
  memset(sequence, 0, sizeof(sequence));
  sc.pps_cycle = start + PPS_AFTER_SETUP;
  set_timeline();
  return write_addresses(start, egress_da);
}

void start_time(uint64_t c) {
  write_epoch(c);
  cmd_pps(sc.pps_cycle, tod_seconds, tod_ns);
}

uint64_t write_window_set(uint64_t c, const uint32_t *ns) {
  for (int i = 0; i < 7; i++) cmd_write(c++, CQM_REG_T2A_MIN_UP + 4 * (uint32_t)i, ns[i]);
  cmd_write(c++, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + 110, CQM_REG_WIN_CTRL);
  return c;
}

uint64_t write_ul_streams(uint64_t c, const ul_stream_t *streams, int count, uint16_t (*eaxc)(int), int up_comp) {
  uint32_t entry_value[CQM_ENTRIES] = {0};
  for (int i = 0; i < count; i++) {
    uint32_t *value = &entry_value[streams[i].entry];
    if (!*value)
      *value = eaxc(streams[i].entry) | 1u << 16 | (uint32_t)streams[i].mu << 20 | (uint32_t)up_comp << 22;
    *value |= 1u << (17 + streams[i].mu);
  }
  for (int n = 0; n < CQM_ENTRIES; n++)
    if (entry_value[n]) cmd_write(c++, CQM_REG_EAXC_UL + 4 * n, entry_value[n]);
  for (int i = 0; i < count; i++) {
    int stream = streams[i].entry << 2 | streams[i].mu;
    cmd_write(c++, CQM_REG_STREAM_UL + 4 * stream, (uint32_t)streams[i].num_prb | 1u << 31);
  }
  return c;
}

void fixed_timeline(uint64_t first, uint64_t *t0, uint64_t *frame_boundary, uint64_t *frame_epoch) {
  *t0 = cqm_ptp_to_local(TOD_SECONDS, 0);
  *frame_boundary = *t0 + 40000;
  *frame_epoch = *frame_boundary - first * CQM_CYCLES_PER_FRAME;
}

void use_timeline(uint64_t t0, const char *prefs) {
  sc.t0 = t0;
  sc.mac_free = t0 + 1000;
  snprintf(sc.dissector_prefs, sizeof(sc.dissector_prefs), "%s", prefs);
}

void cplane_begin(odu_cplane_t *c, int direction, uint64_t frame, int subframe, int slot, int start_symbol, int type) {
  memset(c, 0, sizeof(*c));
  c->direction = (uint8_t)direction;
  c->frame = (uint8_t)frame;
  c->subframe = (uint8_t)subframe;
  c->slot = (uint8_t)slot;
  c->start_symbol = (uint8_t)start_symbol;
  c->section_type = (uint8_t)type;
}

odu_csection_t *cplane_add(odu_cplane_t *c, int id, int start_prb, int num_prb, int num_symbol, int beam) {
  odu_csection_t *section = &c->section[c->num_sections++];
  section->id = (uint16_t)id;
  section->start_prb = (uint16_t)start_prb;
  section->num_prb = (uint8_t)(num_prb >= 256 ? 0 : num_prb);
  section->re_mask = 0xFFF;
  section->num_symbol = (uint8_t)num_symbol;
  section->beam = (uint16_t)beam;
  return section;
}

void uplane_begin(odu_uplane_t *u, int direction, uint64_t frame, int subframe, int slot, int symbol) {
  memset(u, 0, sizeof(*u));
  u->direction = (uint8_t)direction;
  u->frame = (uint8_t)frame;
  u->subframe = (uint8_t)subframe;
  u->slot = (uint8_t)slot;
  u->symbol = (uint8_t)symbol;
}

odu_usection_t *uplane_add(odu_uplane_t *u, int id, int start_prb, int num_prb, int with_comp_hdr, uint8_t comp,
                           uint8_t *payload) {
  odu_usection_t *section = &u->section[u->num_sections++];
  section->id = (uint16_t)id;
  section->start_prb = (uint16_t)start_prb;
  section->num_prb = (uint8_t)(num_prb >= 256 ? 0 : num_prb);
  section->prb_count = (uint16_t)num_prb;
  section->with_comp_hdr = with_comp_hdr;
  section->comp_hdr = comp;
  section->payload = payload;
  return section;
}

void cplane_message(odu_frame_t *frame, const odu_header_t *h, const odu_cplane_t *c) {
  odu_begin(frame, h);
  odu_add_cplane(frame, c);
  odu_finish(frame, h);
}

void uplane_message(odu_frame_t *frame, const odu_header_t *h, const odu_uplane_t *u) {
  odu_begin(frame, h);
  odu_add_uplane(frame, u);
  odu_finish(frame, h);
}

void drop_belief_fields(odu_frame_t *frame, const char *const *keys, int count) {
  for (int k = 0; k < count; k++) {
    char field[80];
    snprintf(field, sizeof(field), ", \"%s\": [", keys[k]);
    char *at = strstr(frame->belief, field);
    if (!at) continue;
    char *end = strchr(at + strlen(field), ']');
    memmove(at, end + 1, strlen(end + 1) + 1);
  }
  frame->belief_length = (int)strlen(frame->belief);
}

uint64_t step_local_time(uint64_t pulse, int64_t cycles) {
  uint64_t seconds;
  uint32_t ns;
  uint64_t local = local_of(pulse + 1) + (uint64_t)cycles;
  flush(1);
  cqm_local_to_ptp(local, &seconds, &ns);
  cmd_pps(pulse, seconds, ns);
  sc.t0 = local;
  sc.pps_cycle = pulse;
  sc.mac_free = local;
  return local;
}

void delay_message(odu_frame_t *frame, const odu_delay_t *d) {
  odu_header_t h;
  memset(&h, 0, sizeof(h));
  h.destination = OWN_DA;
  h.source = ODU_SA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.message_type = 5;
  odu_begin(frame, &h);
  odu_add_delay(frame, d);
  odu_finish(frame, &h);
}

const char *const static_bfp_prefs =
    "oran_fh_cus.oran.ud_comp_hdr_down:FALSE\noran_fh_cus.oran.ud_comp_down:Block Floating Point Compression\n"
    "oran_fh_cus.oran.iq_bitwidth_down:9\noran_fh_cus.oran.ud_comp_hdr_up:FALSE\n"
    "oran_fh_cus.oran.ud_comp_up:Block Floating Point Compression\noran_fh_cus.oran.iq_bitwidth_up:9\n";

const char *const uncompressed_prefs =
    "oran_fh_cus.oran.ud_comp_hdr_down:TRUE\noran_fh_cus.oran.ud_comp_down:No Compression\n"
    "oran_fh_cus.oran.iq_bitwidth_down:16\noran_fh_cus.oran.ud_comp_hdr_up:TRUE\n"
    "oran_fh_cus.oran.ud_comp_up:No Compression\noran_fh_cus.oran.iq_bitwidth_up:16\n";

static uint16_t duplex_eaxc(int entry) { return (uint16_t)(DUPLEX_UL_EAXC + 0x11 * entry); }

/* The downlink stream of the set-up, and with uplink_count above 0 those uplink streams and the egress addresses */
static void setup_streams(const setup_t *given, int commit_windows, uint64_t start, const ul_stream_t *uplink,
                          int uplink_count) {
  uint64_t c;

  cfg = *given;
  c = begin_setup(start, uplink_count ? DUPLEX_UL_DA : 0);
  memset(wire_sequence, 0, sizeof(wire_sequence));
  sc.dissector_prefs[0] = 0;
  sc.bf_ready_percent = cfg.bf_ready_percent;
  for (int up = 0; up < 2; up++) {
    const char *way = up ? "up" : "down";
    size_t used = strlen(sc.dissector_prefs);
    snprintf(sc.dissector_prefs + used, sizeof(sc.dissector_prefs) - used,
             "oran_fh_cus.oran.ud_comp_hdr_%s:%s\noran_fh_cus.oran.ud_comp_%s:%s\n"
             "oran_fh_cus.oran.iq_bitwidth_%s:%d\n",
             way, cfg.up_comp ? "TRUE" : "FALSE", way,
             cfg.static_comp ? "Block Floating Point Compression" : "No Compression", way,
             cfg.static_comp ? (cfg.static_comp >> 4 ? cfg.static_comp >> 4 : 16) : 16);
  }

  cmd_write(c++, CQM_REG_EAXC_DL, eaxc_value());
  cmd_write(c++, CQM_REG_LATENCY_DL + 4 * stream_code(), cfg.latency);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * stream_code(), (uint32_t)cfg.num_prb | 1u << 31);
  if (uplink_count) c = write_ul_streams(c, uplink, uplink_count, duplex_eaxc, cfg.up_comp);
  start_time(c);

  if (commit_windows) commit_default_windows(sc.pps_cycle + 400);
}

static void setup(const setup_t *given, int commit_windows, uint64_t start) {
  setup_streams(given, commit_windows, start, NULL, 0);
}

static uint32_t window_min_up, window_max_up; /* ns, 0 for the defaults */

static void commit_default_windows(uint64_t c) {
  const uint32_t ns[7] = {window_min_up ? window_min_up : NS_T2A_MIN_UP,
                          window_max_up ? window_max_up : NS_T2A_MAX_UP,
                          NS_TCP_ADV_DL,
                          NS_T2A_MIN_CP_UL,
                          NS_T2A_MAX_CP_UL,
                          NS_TA3_MIN,
                          NS_TA3_MAX};
  write_window_set(c, ns);
  cmd_read(tb_cycle_of(boundary) + 200, CQM_REG_WIN_CTRL);
}

/* Counters are read once every event is older than the read window */
void finish(uint64_t after) {
  uint64_t end = last_arrival + 30000 > after ? last_arrival + 30000 : after;
  cmd_read_counters(tb_cycle_of(end));
}

/* TEST 1: ONE STREAM END TO END */
static void test_end_to_end(void) {
  setup_t s = {1, 273, 2000, 1, 0x00, 90};
  odu_frame_t frame;
  const int split = 180;
  uint64_t last_air = 0;
  setup(&s, 1, SETUP_CYCLE);

  for (int slot = 0; slot < 3; slot++) {
    int subframe = slot / 2, sl = slot % 2;
    int start = slot == 0 ? 3 : 0;
    odu_header_t h = header(2, 0);
    cplane_frame(&frame, &h, subframe, sl, start, 1, 0, 273, 14 - start, 100 + slot);
    send_frame(air(1, subframe, sl, start) - 30000, &frame, 0, 0);
    for (int symbol = start; symbol < 14; symbol++) {
      uint64_t t = air(1, subframe, sl, symbol);
      odu_header_t low = header(0, 1);
      uplane_frame(&frame, &low, subframe, sl, symbol, 1, 0, split);
      send_frame(t - 20000, &frame, 0, 0);
      odu_header_t high = header(0, 1);
      uplane_frame(&frame, &high, subframe, sl, symbol, 1, split, 273 - split);
      send_frame(t - 17000, &frame, 0, 0);
      last_air = t;
    }
  }
  flush(1);
  finish(last_air + 20000);
}

/* TEST 2: DL U-PLANE WINDOW EDGES */
static void test_up_window(void) {
  setup_t s = {1, 24, 2000, 0, 0x91, 80};
  odu_frame_t frame;
  const int64_t offset[6] = {-1, 0, 1, -1, 0, 1};
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 5, 0, 24, 11, 7);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  for (int symbol = 3; symbol < 14; symbol++) {
    uint64_t t = air(1, 0, 0, symbol);
    uint64_t arrival = t - 15000;
    int i = symbol - 3;
    if (i < 3)
      arrival = up_early_edge(t) + offset[i];
    else if (i < 6)
      arrival = up_late_edge(t) + offset[i];
    odu_header_t h = header(0, 1);
    uplane_frame(&frame, &h, 0, 0, symbol, 5, 0, 24);
    send_frame(arrival, &frame, 0, 0);
  }
  flush(1);
  finish(air(1, 0, 1, 0));
}

/* TEST 7: FILTER DROPS */
static void test_filters(void) {
  renumber = 0;
  setup_t s = {1, 12, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  const uint8_t delay[20] = {1, 6}; /* action type 6, dropped */
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 1, 0, 12, 11, 9);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);

  /* Every kind of drop, all ahead of symbol 3 with one SEQ_ID */
  uint64_t t = air(1, 0, 0, 3) - 22000;
  uint8_t seq = sequence[1][0];
  for (int kind = 0; kind < 14; kind++) {
    odu_header_t h = header(0, 1);
    h.seq_id = seq;
    switch (kind) {
      case 0:
        h.destination = OWN_DA ^ 1;
        break;
      case 1:
        h.destination = 0xFFFFFFFFFFFFull;
        break;
      case 2:
        h.tagged = 1, h.tci = 100;
        break;
      case 3:
        h.ethertype = 0x0800;
        break;
      case 4:
        h.revision = 2;
        break;
      case 5:
        h.concatenation = 1;
        break;
      case 6:
        h.message_type = 3;
        break;
      case 7:
        h.e_bit = 0;
        break;
      case 8:
        h.subseq = 1;
        break;
      case 9:
        h.eaxc = EAXC_ID + 0x100;
        break;
      case 12:
        h.size_adjust = 200;
        break;
      default:
        break;
    }
    if (kind == 10) {
      h.message_type = 5;
      odu_begin(&frame, &h);
      odu_add_raw(&frame, delay, sizeof(delay));
      odu_finish(&frame, &h);
    } else {
      uplane_direction = kind != 11;
      uplane_frame(&frame, &h, 0, 0, 3, 1, 0, 12);
      uplane_direction = 1;
    }
    send_frame(t + 300 * kind, &frame, 0, 0);
  }
  sequence[1][0] = (uint8_t)(seq + 1);
  flush(0);

  /* Broadcast, VLAN and promiscuous settings */
  uint64_t w = air(1, 0, 0, 4) - 26000;
  cmd_write(tb_cycle_of(w), CQM_REG_CTRL, 2);
  odu_header_t b = header(0, 1);
  b.destination = 0xFFFFFFFFFFFFull;
  uplane_frame(&frame, &b, 0, 0, 4, 1, 0, 12);
  send_frame(w + 3000, &frame, 0, 0);
  flush(0);

  w = air(1, 0, 0, 5) - 26000;
  cmd_write(tb_cycle_of(w), CQM_REG_VLAN_VID + 4, 100);
  cmd_write(tb_cycle_of(w) + 1, CQM_REG_VLAN_CTRL, 0x23);
  odu_header_t v = header(0, 1);
  v.tagged = 1, v.tci = 0xE000 | 100;
  uplane_frame(&frame, &v, 0, 0, 5, 1, 0, 12);
  send_frame(w + 3000, &frame, 0, 0);
  odu_header_t v2 = header(0, 1);
  v2.tagged = 1, v2.tci = 101;
  uplane_frame(&frame, &v2, 0, 0, 6, 1, 0, 12);
  send_frame(w + 3400, &frame, 0, 0);
  flush(0);

  w = air(1, 0, 0, 6) - 26000;
  cmd_write(tb_cycle_of(w), CQM_REG_VLAN_CTRL, 0x22);
  odu_header_t u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 6, 1, 0, 12);
  send_frame(w + 3000, &frame, 0, 0);
  odu_header_t p = header(0, 1);
  p.tagged = 1, p.tci = 100;
  p.destination = 0x0A0B0C0D0E0Full;
  uplane_frame(&frame, &p, 0, 0, 7, 1, 0, 12);
  send_frame(w + 3400, &frame, 0, 0);
  flush(0);
  w = air(1, 0, 0, 7) - 24000;
  cmd_write(tb_cycle_of(w), CQM_REG_CTRL, 3);
  odu_header_t q = header(0, 1);
  q.tagged = 1, q.tci = 100;
  q.destination = 0x0A0B0C0D0E0Full;
  uplane_frame(&frame, &q, 0, 0, 7, 1, 0, 12);
  send_frame(w + 3000, &frame, 0, 0);
  flush(0);

  /* Corrupt U-plane: a slotId outside the numerology, a payload ending inside a section */
  cmd_write(tb_cycle_of(air(1, 0, 0, 8) - 26000), CQM_REG_CTRL, 0);
  cmd_write(tb_cycle_of(air(1, 0, 0, 8) - 25990), CQM_REG_VLAN_CTRL, 1);
  odu_header_t bad_slot = header(0, 1);
  uplane_frame(&frame, &bad_slot, 0, 2, 8, 1, 0, 12);
  send_frame(air(1, 0, 0, 8) - 20000, &frame, 0, 0);
  odu_header_t short_size = header(0, 1);
  short_size.size_adjust = -10;
  uplane_frame(&frame, &short_size, 0, 0, 8, 1, 0, 12);
  send_frame(air(1, 0, 0, 8) - 19000, &frame, 0, 0);
  flush(0);
  finish(air(1, 0, 1, 0));
}

/* TEST 8: BAD FCS AND ABORT */
static void test_abort(void) {
  renumber = 0;
  setup_t s = {1, 24, 2000, 1, 0x00, 80};
  odu_frame_t frame;
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 2, 0, 24, 11, 3);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);

  uint8_t seq = sequence[1][0];
  odu_header_t h = header(0, 1);
  uplane_frame(&frame, &h, 0, 0, 3, 2, 0, 24);
  send_frame(air(1, 0, 0, 3) - 20000, &frame, 1, 0);

  h = header(0, 1);
  uplane_frame(&frame, &h, 0, 0, 4, 2, 0, 24);
  send_frame(air(1, 0, 0, 4) - 20000, &frame, 0, 6);
  h.seq_id = (uint8_t)(seq + 1);
  uplane_frame(&frame, &h, 0, 0, 4, 2, 0, 24);
  send_frame(air(1, 0, 0, 4) - 16000, &frame, 0, 0);

  h = header(0, 1);
  uplane_frame(&frame, &h, 0, 0, 5, 2, 0, 24);
  send_frame(air(1, 0, 0, 5) - 20000, &frame, 0, 0);

  h = header(0, 1);
  uplane_frame(&frame, &h, 0, 0, 6, 2, 0, 24);
  send_frame(air(1, 0, 0, 6) - 20000, &frame, 1, 0);
  send_frame(air(1, 0, 0, 6) - 16000, &frame, 0, 0);

  /* Aborted C-plane, its U-plane finds no section */
  odu_header_t c1 = header(2, 0);
  cplane_frame(&frame, &c1, 0, 1, 2, 4, 0, 24, 12, 5);
  send_frame(air(1, 0, 1, 2) - 30000, &frame, 0, 3);
  h = header(0, 1);
  uplane_frame(&frame, &h, 0, 1, 2, 4, 0, 24);
  send_frame(air(1, 0, 1, 2) - 20000, &frame, 0, 0);
  cplane_frame(&frame, &c1, 0, 1, 3, 4, 0, 24, 11, 5);
  send_frame(air(1, 0, 1, 3) - 30000, &frame, 0, 0);
  h = header(0, 1);
  uplane_frame(&frame, &h, 0, 1, 3, 4, 0, 24);
  send_frame(air(1, 0, 1, 3) - 20000, &frame, 0, 0);
  flush(0);

  /* Interrupt pin follows IRQ_STATUS and IRQ_ENABLE */
  uint64_t w = tb_cycle_of(air(1, 0, 1, 4));
  cmd_write(w, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_ABORT);
  cmd_irq(w + 50, 1);
  cmd_read(w + 60, CQM_REG_IRQ_STATUS);
  cmd_write(w + 70, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_ABORT);
  cmd_irq(w + 120, 0);
  finish(air(1, 0, 1, 6));
}

/* TEST 3: DL C-PLANE WINDOW EDGES */
static void test_cp_window(void) {
  setup_t s = {1, 24, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  const int64_t offset[6] = {-1, 0, 1, -1, 0, 1};
  uint64_t dl_early = ns_cycles(NS_T2A_MAX_UP) + ns_cycles(NS_TCP_ADV_DL);
  uint64_t dl_late = ns_cycles(NS_T2A_MIN_UP) + ns_cycles(NS_TCP_ADV_DL);
  setup(&s, 1, SETUP_CYCLE);

  /* One DL C-plane a symbol at each edge, then U-plane for every symbol */
  for (int i = 0; i < 6; i++) {
    int symbol = 3 + i;
    uint64_t t = air(1, 0, 0, symbol);
    uint64_t arrival = (i < 3 ? t - dl_early : t - dl_late) + offset[i];
    odu_header_t c = header(2, 0);
    cplane_frame(&frame, &c, 0, 0, symbol, 10 + i, 0, 24, 1, 20 + i);
    send_frame(arrival, &frame, 0, 0);
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, symbol, 10 + i, 0, 24);
    send_frame(t - 10000, &frame, 0, 0);
  }

  /* DL type 0, on time */
  csec_t idle = {20, 0, 24, 2, 0, 0xFFF, 0, 0};
  cplane_type = 0;
  frame_structure = 0xC1;
  odu_header_t t0 = header(2, 0);
  cplane_sections(&frame, &t0, 1, 0, 1, 10, &idle, 1);
  send_frame(air(1, 0, 1, 10) - 25000, &frame, 0, 0);
  cplane_type = 1;
  flush(1);
  finish(air(1, 0, 1, 13));
}

/* TEST 4: FRAMEID 255 TO 0 WITH A SECOND ROLLOVER INSIDE THE WINDOW */
static void test_frame_wrap(void) {
  setup_t s = {1, 24, 2000, 0, 0x91, 80};
  odu_frame_t frame;
  uint64_t rollover = (TOD_SECONDS + 1) * CQM_CYCLES_PER_SECOND;
  uint64_t frame0 = rollover + 20000;
  uint64_t t0 = frame0 - CQM_CYCLES_PER_FRAME - 40000;
  cqm_local_to_ptp(t0, &tod_seconds, &tod_ns);
  first_frame = 255;
  setup(&s, 1, SETUP_CYCLE);

  /* Last symbols of frame 255 */
  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 9, 1, 10, 1, 0, 24, 4, 40);
  send_frame(air(1, 9, 1, 10) - 30000, &frame, 0, 0);
  for (int symbol = 10; symbol < 14; symbol++) {
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 9, 1, symbol, 1, 0, 24);
    send_frame(air(1, 9, 1, symbol) - 12000, &frame, 0, 0);
  }

  /* Frame 0, sent while the reference frame is still 255 */
  frame_id = 0;
  c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 0, 2, 0, 24, 14, 41);
  send_frame(frame0 - 30000, &frame, 0, 0);
  const struct {
    int symbol;
    int64_t from_air;
  } plan[] = {{0, -24577}, {0, -22000}, {0, -4914}, {1, -24576}, {2, -4915}, {3, -15000}};
  for (unsigned i = 0; i < sizeof(plan) / sizeof(plan[0]); i++) {
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, plan[i].symbol, 2, 0, 24);
    send_frame(air_in(1, 1, 0, 0, plan[i].symbol) + plan[i].from_air, &frame, 0, 0);
  }
  flush(1);
  finish(air_in(1, 1, 0, 0, 6));
}

/* TEST 5: TOD STEPS AT 1PPS */
static void test_tod_step(void) {
  setup_t s = {1, 24, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  uint64_t seconds;
  uint32_t ns;
  setup(&s, 1, SETUP_CYCLE);

  /* A pulse that agrees with counting is not a step */
  uint64_t pulse = sc.pps_cycle + 100000;
  cqm_local_to_ptp(local_of(pulse + 1), &seconds, &ns);
  cmd_pps(pulse, seconds, ns);
  cmd_read(pulse + 100, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 101, CQM_REG_IRQ_STATUS);

  /* Steps of about +1 us and -2 us, placed clear of any release */
  const int64_t steps[2] = {491, -983};
  for (int k = 0; k < 2; k++) {
    uint64_t local;
    pulse += 60000;
    for (;;) {
      local = local_of(pulse + 1) + (uint64_t)steps[k];
      if (!release_between(1, s.latency, local + CQM_FIRST_RELEASE_GAP - 300,
                           local + CQM_FIRST_RELEASE_GAP + CQM_DERIVE_CYCLES + 300) &&
          !release_between(1, s.latency, local_of(pulse) - 1500, local_of(pulse) + 1500))
        break;
      pulse += 500;
    }
    cqm_local_to_ptp(local, &seconds, &ns);
    cmd_pps(pulse, seconds, ns);
    sc.t0 = local;
    sc.pps_cycle = pulse;
    cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
    cmd_read(pulse + 301, CQM_REG_TIME_STEP_HI);
    cmd_read(pulse + 302, CQM_REG_IRQ_STATUS);
    cmd_write(pulse + 303, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_TIME_STEP);
  }

  /* Traffic on the stepped timeline */
  uint64_t after = local_of(pulse) + 60000;
  int subframe = (int)((after - boundary) / CQM_CYCLES_PER_SUBFRAME) + 1;
  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, subframe, 0, 0, 3, 0, 24, 14, 50);
  send_frame(air(1, subframe, 0, 0) - 30000, &frame, 0, 0);
  for (int symbol = 1; symbol < 6; symbol++) {
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, subframe, 0, symbol, 3, 0, 24);
    send_frame(air(1, subframe, 0, symbol) - 15000, &frame, 0, 0);
  }
  flush(1);
  finish(air(1, subframe, 0, 8));
}

/* TEST 6: SEQ_ID PER DU_PORT */
static void test_seq_id(void) {
  renumber = 0;
  setup_t s = {1, 48, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  const struct {
    int port;
    uint8_t seq;
  } order[] = {{0, 0}, {1, 100}, {0, 1},  {0, 2},   {1, 101}, {0, 5},  {0, 3},   {1, 101}, {0, 3},
               {0, 4}, {1, 99},  {0, 40}, {1, 102}, {0, 0},   {0, 41}, {1, 140}, {0, 39},  {1, 250}};
  setup(&s, 1, SETUP_CYCLE);
  cmd_write(SETUP_CYCLE + 20, CQM_REG_EAXC_FIELDS, 0x4462);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 1, 0, 48, 11, 8);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  send_frame(air(1, 0, 0, 3) - 29000, &frame, 0, 0); /* duplicate C-plane */

  uint64_t t = air(1, 0, 0, 4) - ns_cycles(NS_T2A_MAX_UP) + 10;
  for (unsigned i = 0; i < sizeof(order) / sizeof(order[0]); i++) {
    odu_header_t u = header_for(0, 1, 0, (uint16_t)(EAXC_ID | order[i].port << 14));
    u.seq_id = order[i].seq;
    uplane_frame(&frame, &u, 0, 0, 3 + (i & 1), 1, (int)(i / 2), 1);
    send_frame(t + 40 * i, &frame, 0, 0);
  }
  flush(1);
  finish(air(1, 0, 1, 0));
}

/* TEST 9: EACH DOMAIN'S RESET ALONE UNDER TRAFFIC */
static void test_resets(void) {
  renumber = 0;
  setup_t s = {1, 24, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  const int length = 20;
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 1, 0, 24, 11, 6);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  for (int symbol = 3; symbol < 6; symbol++) {
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, symbol, 1, 0, 24);
    send_frame(air(1, 0, 0, symbol) - 15000, &frame, 0, 0);
  }
  flush(1);

  /* MAC reset inside a U-plane frame, then the same frame in the first cycle after */
  uint64_t start = air(1, 0, 0, 8) - 20000;
  odu_header_t u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 8, 1, 0, 24);
  cmd_frame(start, &frame, 0, 0);
  cmd_lost();
  uint64_t reset = tb_cycle_of(start) + 60;
  cmd_reset(reset, RESET_MAC, length);
  sc.mac_free = local_of(reset);
  cmd_frame(local_of(reset + length), &frame, 0, 0);
  uint64_t check = reset + 3000;
  cmd_read(check, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_ABORT));
  cmd_read(check, CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLU, 1, CQM_ONTIME));
  cmd_read(check, CQM_REG_IRQ_STATUS);

  /* Radio reset inside a U-plane frame; APB and a frame in the first cycle after */
  start = air(1, 0, 0, 10) - 20000;
  u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 10, 1, 0, 24);
  cmd_frame(start, &frame, 0, 0);
  cmd_lost();
  reset = tb_cycle_of(start) + 60;
  cmd_reset(reset, RESET_RADIO, length);
  cmd_read(reset + length, CQM_REG_ID);
  cmd_read(reset + length, CQM_REG_ETHERTYPE);
  cmd_read(reset + length, CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLU, 1, CQM_ONTIME));
  cmd_write(reset + length, CQM_REG_VLAN_VID + 12, 77);
  cmd_read(reset + length, CQM_REG_VLAN_VID + 12);
  sc.mac_free = local_of(reset);
  cmd_frame(local_of(reset + length), &frame, 0, 0);

  /* A new alignment and traffic on it */
  tod_seconds = TOD_SECONDS + 2;
  setup(&s, 1, reset + 1000);
  c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 2, 0, 24, 11, 7);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  for (int symbol = 3; symbol < 6; symbol++) {
    u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, symbol, 2, 0, 24);
    send_frame(air(1, 0, 0, symbol) - 15000, &frame, 0, 0);
  }
  flush(1);
  finish(air(1, 0, 0, 8));
}

/* TEST 10: SEVERAL SECTIONS PER PACKET, A 273-PRB SECTION SPLIT BY MTU 1500 */
static void test_sections(void) {
  setup_t s = {1, 273, 2000, 1, 0x00, 90};
  odu_frame_t frame;
  setup(&s, 1, SETUP_CYCLE);

  /* Three sections with extensions and a sparse reMask */
  csec_t sections[3] = {{1, 0, 100, 11, 11, 0xFFF, 0, 2},
                        {2, 100, 100, 11, 12, 0xAAA, 0, 0},
                        {3, 200, 73, 11, 13, 0xFFF, 0, 1}};
  odu_header_t c = header(2, 0);
  cplane_sections(&frame, &c, 1, 0, 0, 3, sections, 3);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  for (int symbol = 3; symbol < 6; symbol++) {
    usec_t mixed[3] = {{3, 200 + symbol, 30, 0x91}, {1, symbol, 20, 0x00}, {2, 100 + 2 * symbol, 20, 0xC1}};
    odu_header_t u = header(0, 1);
    uplane_sections(&frame, &u, 0, 0, symbol, mixed, 3);
    send_frame(air(1, 0, 0, symbol) - 15000, &frame, 0, 0);
  }

  /* Whole-carrier section, fragments in shuffled order */
  odu_header_t whole = header(2, 0);
  cplane_frame(&frame, &whole, 0, 1, 0, 7, 0, 273, 14, 70);
  send_frame(air(1, 0, 1, 0) - 30000, &frame, 0, 0);
  const uint8_t comps[3] = {0x00, 0x91, 0x01};
  for (int symbol = 0; symbol < 3; symbol++) {
    int per_packet = (1500 - 18) / odu_prb_bytes(comps[symbol]);
    int fragments = (273 + per_packet - 1) / per_packet;
    for (int k = 0; k < fragments; k++) {
      int piece = (k * 7 + symbol) % fragments;
      int first = piece * per_packet;
      int count = first + per_packet > 273 ? 273 - first : per_packet;
      usec_t fragment = {7, first, count, comps[symbol]};
      odu_header_t u = header(0, 1);
      uplane_sections(&frame, &u, 0, 1, symbol, &fragment, 1);
      send_frame(air(1, 0, 1, symbol) - 20000 + 300 * k, &frame, 0, 0);
    }
  }
  flush(0);
  finish(air(1, 0, 1, 6));
}

/* TEST 11: U-PLANE BEFORE ITS C-PLANE */
static void test_up_before_cp(void) {
  setup_t s = {1, 24, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 5, 1, 0, 12);
  send_frame(air(1, 0, 0, 5) - 24000, &frame, 0, 0);
  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 5, 1, 0, 12, 9, 15);
  send_frame(air(1, 0, 0, 5) - 18000, &frame, 0, 0);
  u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 5, 1, 0, 12);
  send_frame(air(1, 0, 0, 5) - 10000, &frame, 0, 0);
  u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 6, 1, 0, 12);
  send_frame(air(1, 0, 0, 6) - 20000, &frame, 0, 0);

  /* Second section of symbol 8 comes after its U-plane */
  u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 8, 2, 12, 12);
  send_frame(air(1, 0, 0, 8) - 24000, &frame, 0, 0);
  c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 8, 2, 12, 12, 1, 16);
  send_frame(air(1, 0, 0, 8) - 18000, &frame, 0, 0);
  u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 8, 1, 0, 12);
  send_frame(air(1, 0, 0, 8) - 12000, &frame, 0, 0);

  /* Outside the section's PRBs */
  u = header(0, 1);
  uplane_frame(&frame, &u, 0, 0, 9, 1, 0, 14);
  send_frame(air(1, 0, 0, 9) - 12000, &frame, 0, 0);
  flush(1);
  finish(air(1, 0, 1, 0));
}

/* TEST 12: OVERLAPPING AND DUPLICATED FRAGMENTS */
static void test_overlap(void) {
  setup_t s = {1, 24, 2000, 1, 0x00, 80};
  odu_frame_t frame;
  const struct {
    int symbol, first, count;
  } plan[] = {{3, 0, 10}, {3, 5, 10}, {4, 5, 10}, {4, 0, 10}, {5, 0, 10}, {5, 0, 10},
              {6, 0, 4},  {6, 8, 4},  {6, 0, 12}, {7, 20, 4}, {7, 0, 24}};
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 1, 0, 24, 11, 4);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  for (unsigned i = 0; i < sizeof(plan) / sizeof(plan[0]); i++) {
    usec_t section = {1, plan[i].first, plan[i].count, (uint8_t)(i & 1 ? 0x91 : 0x00)};
    odu_header_t u = header(0, 1);
    int order = 0;
    for (unsigned j = 0; j < i; j++) order += plan[j].symbol == plan[i].symbol;
    uplane_sections(&frame, &u, 0, 0, plan[i].symbol, &section, 1);
    send_frame(air(1, 0, 0, plan[i].symbol) - 22000 + 1500 * order, &frame, 0, 0);
  }
  flush(1);
  finish(air(1, 0, 1, 0));
}

/* TEST 13: BACK-TO-BACK MINIMUM C-PLANE FRAMES, THEN EVERY SECTION */
static void test_cp_burst(void) {
  setup_t s = {1, 64, 2000, 0, 0x00, 90};
  odu_frame_t frame;
  usec_t all[32];
  setup(&s, 1, SETUP_CYCLE);

  for (int i = 0; i < 33; i++) {
    odu_header_t c = header(2, 0);
    cplane_frame(&frame, &c, 0, 1, 0, i, (2 * i) % 64, 2, 14, 100 + i);
    send_frame(air(1, 0, 1, 0) - 36000, &frame, 0, 0);
  }
  for (int i = 0; i < 32; i++) all[i] = (usec_t){31 - i, 2 * (31 - i), 2, 0};
  for (int symbol = 0; symbol < 14; symbol++) {
    odu_header_t u = header(0, 1);
    uplane_sections(&frame, &u, 0, 1, symbol, all, 32);
    send_frame(air(1, 0, 1, symbol) - 15000, &frame, 0, 0);
  }
  flush(0);
  finish(air(1, 1, 0, 0));
}

/* TEST 14: LATE, ABORTED AND CORRUPT C-PLANE FOLLOWED AT ONCE BY U-PLANE */
static void test_cp_late_abort(void) {
  setup_t s = {1, 24, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  uint64_t late = ns_cycles(NS_T2A_MIN_UP) + ns_cycles(NS_TCP_ADV_DL);
  setup(&s, 1, SETUP_CYCLE);

  for (int i = 0; i < 4; i++) {
    int symbol = 3 + i;
    uint64_t t = air(1, 0, 0, symbol);
    odu_header_t c = header(2, 0);
    csec_t section = {i, 0, 24, i == 3 ? 0 : 1, 30 + i, 0xFFF, 0, 0};
    cplane_sections(&frame, &c, 1, 0, 0, symbol, &section, 1);
    send_frame(i == 0 ? t - late + 1 : t - late - 100, &frame, 0, i == 1 ? 4 : 0);
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, symbol, i, 0, 24);
    send_frame(i == 0 ? t - late + 1 : t - late - 100, &frame, 0, 0);
  }
  flush(0);
  finish(air(1, 0, 1, 0));
}

/* TEST 15: 9,000-BYTE FRAMES ENDING ON THE LATE EDGE */
static void test_jumbo_late(void) {
  setup_t s = {1, 273, 0, 0, 0x00, 90};
  odu_frame_t low, high;
  s.latency = (uint32_t)(ns_cycles(NS_T2A_MIN_UP) - CQM_T_PROC);
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&low, &c, 0, 0, 3, 1, 0, 273, 11, 90);
  send_frame(air(1, 0, 0, 3) - 30000, &low, 0, 0);
  for (int symbol = 3; symbol < 9; symbol++) {
    uint64_t edge = up_late_edge(air(1, 0, 0, symbol));
    odu_header_t a = header(0, 1);
    uplane_frame(&low, &a, 0, 0, symbol, 1, 0, 187);
    odu_header_t b = header(0, 1);
    uplane_frame(&high, &b, 0, 0, symbol, 1, 187, 86);
    if (symbol & 1) {
      send_frame(edge - mac_duration(low.length), &low, 0, 0);
      send_frame(edge, &high, 0, 0);
    } else {
      send_frame(edge - mac_duration(high.length), &high, 0, 0);
      send_frame(edge, &low, 0, 0);
    }
  }
  flush(1);
  finish(air(1, 0, 1, 0));
}

/* TEST 16: STREAMS RELEASED BACK TO BACK, MIXED NUMEROLOGY */
static void test_streams(void) {
  setup_t s = {1, 100, 2000, 0, 0x91, 100};
  odu_frame_t frame;
  const struct {
    int mu, prbs;
    uint32_t latency;
  } stream[4] = {{1, 100, 2000}, {1, 100, 1700}, {1, 100, 1400}, {0, 50, 1100}};
  setup(&s, 0, SETUP_CYCLE);
  for (int n = 1; n < 4; n++) {
    uint64_t c = SETUP_CYCLE + 10 + 4 * n;
    int code = n << 2 | stream[n].mu;
    cmd_write(c, CQM_REG_EAXC_DL + 4 * n,
              entry_value((uint16_t)(EAXC_ID + n), 1 << stream[n].mu, stream[n].mu));
    cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * code, stream[n].latency);
    cmd_write(c + 2, CQM_REG_STREAM_DL + 4 * code, (uint32_t)stream[n].prbs | 1u << 31);
  }
  commit_default_windows(sc.pps_cycle + 400);

  for (int n = 0; n < 4; n++) {
    int mu = stream[n].mu;
    uint16_t eaxc = (uint16_t)(EAXC_ID + n);
    odu_header_t c = header_for(2, 0, n, eaxc);
    csec_t section = {n + 1, 0, stream[n].prbs, 14 - 3, 200 + n, 0xFFF, 0, 0};
    cplane_sections(&frame, &c, 1, 0, 0, 3, &section, 1);
    send_frame(air(mu, 0, 0, 3) - 30000, &frame, 0, 0);
    for (int symbol = 3; symbol < 7; symbol++) {
      odu_header_t u = header_for(0, 1, n, eaxc);
      uplane_frame(&frame, &u, 0, 0, symbol, n + 1, 0, stream[n].prbs);
      send_frame(air(mu, 0, 0, symbol) - 15000, &frame, 0, 0);
    }
  }
  flush(0);
  finish(air(0, 0, 0, 8));
}

/* Sends one symbol's sections packed into frames of at most mtu bytes of Ethernet payload */
static void send_symbol(int subframe, int slot, int symbol, const usec_t *sections, int count, int mtu,
                        uint64_t arrival) {
  usec_t packet[ODU_MAX_SECTIONS];
  odu_frame_t frame;
  int used = 0, room = mtu - 12;
  for (int i = 0; i < count; i++) {
    int first = sections[i].start_prb, left = sections[i].num_prb;
    int prb_bytes = odu_prb_bytes(cfg.up_comp ? sections[i].comp : cfg.static_comp);
    while (left > 0) {
      int fit = (room - 4 - 2 * cfg.up_comp) / prb_bytes;
      if (fit <= 0) {
        odu_header_t h = header(0, 1);
        uplane_sections(&frame, &h, subframe, slot, symbol, packet, used);
        send_frame(arrival, &frame, 0, 0);
        used = 0;
        room = mtu - 12;
        continue;
      }
      int take = fit < left ? fit : left;
      packet[used] = sections[i];
      packet[used].start_prb = first;
      packet[used].num_prb = take;
      used++;
      room -= 4 + 2 * cfg.up_comp + take * prb_bytes;
      first += take;
      left -= take;
    }
  }
  if (used) {
    odu_header_t h = header(0, 1);
    uplane_sections(&frame, &h, subframe, slot, symbol, packet, used);
    send_frame(arrival, &frame, 0, 0);
  }
}

/* WORKLOAD: 273-PRB 30 KHZ CARRIER, 16-QAM IN 9-BIT BFP, MTU 1500 AND 9000 */
static void test_carrier_273(void) {
  setup_t s = {1, 273, 2000, 1, 0x00, 90};
  odu_frame_t frame;
  const usec_t ranges[3] = {{1, 0, 100, 0x91}, {2, 100, 100, 0x91}, {3, 200, 73, 0x91}};
  qam_scale = 2000;
  setup(&s, 1, SETUP_CYCLE);

  for (int k = 0; k < 2; k++) {
    int subframe = k, slot = 1 - k;
    csec_t sections[3];
    for (int i = 0; i < 3; i++)
      sections[i] = (csec_t){ranges[i].id, ranges[i].start_prb, ranges[i].num_prb, 14, 300 + i, 0xFFF, 0, 0};
    odu_header_t c = header(2, 0);
    cplane_sections(&frame, &c, 1, subframe, slot, 0, sections, 3);
    send_frame(air(1, subframe, slot, 0) - 30000, &frame, 0, 0);
    for (int symbol = 0; symbol < 14; symbol++)
      send_symbol(subframe, slot, symbol, ranges, 3, k ? 9000 : 1500, air(1, subframe, slot, symbol) - 20000);
  }
  flush(0);
  finish(air(1, 1, 0, 13) + 5000);
}

/* WORKLOAD: 150-PRB GRID OF 50 PRBS AT 15, 30 AND 60 KHZ ON ONE EAXC */
static void test_mixed_150(void) {
  setup_t s = {1, 50, 1850, 0, 0x91, 90};
  odu_frame_t frame;
  const uint32_t latency[3] = {1700, 1850, 2000};
  const int first_symbol[3] = {3, 3, 6};
  qam_scale = 1500;
  setup(&s, 0, SETUP_CYCLE);
  cmd_write(SETUP_CYCLE + 10, CQM_REG_EAXC_DL, entry_value(EAXC_ID, 7, 1));
  /* setup has enabled stream mu 1 already, with its latency */
  for (int mu = 0; mu < 3; mu++) {
    if (mu != s.mu) cmd_write(SETUP_CYCLE + 11 + 2 * mu, CQM_REG_LATENCY_DL + 4 * mu, latency[mu]);
    cmd_write(SETUP_CYCLE + 12 + 2 * mu, CQM_REG_STREAM_DL + 4 * mu, 50u | 1u << 31);
  }
  commit_default_windows(sc.pps_cycle + 400);

  for (int mu = 0; mu < 3; mu++) {
    csec_t section = {10 + mu, 0, 50, 14 - first_symbol[mu], 400 + mu, 0xFFF, 0, 0};
    cplane_type = mu == 1 ? 1 : 3;
    frame_structure = 0xC0 | mu;
    odu_header_t c = header(2, 0);
    cplane_sections(&frame, &c, 1, 0, 0, first_symbol[mu], &section, 1);
    send_frame(air(mu, 0, 0, first_symbol[mu]) - 30000, &frame, 0, 0);
    for (int symbol = first_symbol[mu]; symbol < 14; symbol++) {
      odu_header_t u = header(0, 1);
      uplane_frame(&frame, &u, 0, 0, symbol, 10 + mu, 0, 50);
      send_frame(air(mu, 0, 0, symbol) - 15000, &frame, 0, 0);
    }
  }
  flush(0);
  finish(air(0, 0, 0, 13) + 5000);
}

/* LOAD: 8 STREAMS OF 273 PRBS IN 9-BIT BFP, BACK TO BACK UP TO THE LATE EDGE */
/* The downlink full load without its flush, with the cycle each symbol's burst ends */
uint64_t dl_full_load_traffic(uint64_t *burst_end) {
  setup_t s = {1, 273, 0, 0, 0x91, 100};
  enum { STREAMS = 8, BEATS = 3 * 273 };
  odu_frame_t frame[STREAMS];
  uint32_t latency[STREAMS];
  for (int n = 0; n < STREAMS; n++) latency[n] = 2000 + BEATS * (STREAMS - 1 - n);
  window_min_up = (uint32_t)first_ns_above(latency[0] + CQM_T_PROC - 1);
  window_max_up = 100000;
  s.latency = latency[0];
  qam_scale = 1800;
  setup(&s, 0, SETUP_CYCLE);
  for (int n = 1; n < STREAMS; n++) {
    uint64_t c = SETUP_CYCLE + 10 + 3 * n;
    cmd_write(c, CQM_REG_EAXC_DL + 4 * n, entry_value((uint16_t)(EAXC_ID + n), 2, 1));
    cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * (n << 2 | 1), latency[n]);
    cmd_write(c + 2, CQM_REG_STREAM_DL + 4 * (n << 2 | 1), 273u | 1u << 31);
  }
  commit_default_windows(sc.pps_cycle + 400);

  for (int n = 0; n < STREAMS; n++) {
    odu_header_t c = header_for(2, 0, n, (uint16_t)(EAXC_ID + n));
    cplane_frame(&frame[0], &c, 0, 0, 4, 1, 0, 273, 10, 500 + n);
    send_frame(air(1, 0, 0, 4) - ns_cycles(window_max_up) - ns_cycles(NS_TCP_ADV_DL) + 100 + 200 * n, &frame[0], 0,
         0);
  }
  for (int symbol = 4; symbol < 14; symbol++) {
    uint64_t arrival = up_late_edge_of(air(1, 0, 0, symbol), window_min_up);
    for (int n = 0; n < STREAMS; n++) {
      odu_header_t u = header_for(0, 1, n, (uint16_t)(EAXC_ID + n));
      uplane_frame(&frame[n], &u, 0, 0, symbol, 1, 0, 273);
    }
    if (burst_end) burst_end[symbol - 4] = arrival + mac_duration(frame[STREAMS - 1].length);
    for (int n = STREAMS - 1; n >= 0; n--) {
      send_frame(arrival, &frame[n], 0, 0);
      if (n) arrival -= mac_duration(frame[n - 1].length);
    }
  }
  return air(1, 0, 1, 0) + 5000;
}

static void test_full_load(void) {
  uint64_t end = dl_full_load_traffic(NULL);
  flush(1);
  finish(end);
}

/* BUFFER EXHAUSTION: 6 UNCOMPRESSED 273-PRB STREAMS ARRIVING EARLY IN A WIDE WINDOW */
static void test_exhaust(void) {
  setup_t s = {1, 273, 0, 0, 0x00, 100};
  enum { STREAMS = 6, BEATS = 3 * 273 };
  odu_frame_t frame;
  uint32_t latency[STREAMS];
  for (int n = 0; n < STREAMS; n++) latency[n] = 2000 + BEATS * (STREAMS - 1 - n);
  window_min_up = 20000;
  window_max_up = 400000;
  s.latency = latency[0];
  setup(&s, 0, SETUP_CYCLE);
  for (int n = 1; n < STREAMS; n++) {
    uint64_t c = SETUP_CYCLE + 10 + 3 * n;
    cmd_write(c, CQM_REG_EAXC_DL + 4 * n, entry_value((uint16_t)(EAXC_ID + n), 2, 1));
    cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * (n << 2 | 1), latency[n]);
    cmd_write(c + 2, CQM_REG_STREAM_DL + 4 * (n << 2 | 1), 273u | 1u << 31);
  }
  commit_default_windows(sc.pps_cycle + 400);
  cmd_write(sc.pps_cycle + 500, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_EXHAUST);

  for (int slot = 1; slot < 3; slot++) {
    int subframe = slot / 2, sl = slot % 2;
    for (int n = 0; n < STREAMS; n++) {
      odu_header_t c = header_for(2, 0, n, (uint16_t)(EAXC_ID + n));
      cplane_frame(&frame, &c, subframe, sl, 0, 1, 0, 273, 14, 600 + n);
      send_frame(air(1, subframe, sl, 0) - 200000, &frame, 0, 0);
    }
    for (int symbol = 0; symbol < 14; symbol++) {
      for (int n = 0; n < STREAMS; n++) {
        for (int half = 0; half < 2; half++) {
          odu_header_t u = header_for(0, 1, n, (uint16_t)(EAXC_ID + n));
          uplane_frame(&frame, &u, subframe, sl, symbol, 1, half ? 180 : 0, half ? 93 : 180);
          send_frame(air(1, subframe, sl, symbol) - 190000, &frame, 0, 0);
        }
      }
    }
  }
  flush(0);
  cmd_irq(tb_cycle_of(air(1, 1, 0, 13)), 1);
  finish(air(1, 1, 0, 13) + 5000);
}

/* SECTION TABLE: OVERLAPS, SAME SECTIONID, SYMBOL INCREMENTS, A CORRUPT SECTION */
static void test_rows(void) {
  setup_t s = {1, 48, 2000, 0, 0x00, 80};
  odu_frame_t frame;
  setup(&s, 1, SETUP_CYCLE);

  /* Rejected sections against the message's own and an earlier message */
  csec_t first[3] = {
      {1, 0, 12, 7, 1, 0xFFF, 0, 0}, {2, 12, 12, 7, 2, 0xFFF, 0, 0}, {1, 30, 6, 2, 3, 0xFFF, 0, 0}};
  odu_header_t c = header(2, 0);
  cplane_sections(&frame, &c, 1, 0, 1, 0, first, 3);
  send_frame(air(1, 0, 1, 0) - 30000, &frame, 0, 0);
  csec_t second[3] = {
      {3, 6, 12, 3, 4, 0xFFF, 0, 0}, {1, 40, 4, 1, 5, 0xFFF, 0, 0}, {4, 40, 8, 8, 6, 0xFFF, 0, 0}};
  c = header(2, 0);
  cplane_sections(&frame, &c, 1, 0, 1, 6, second, 3);
  send_frame(air(1, 0, 1, 6) - 30000, &frame, 0, 0);

  /* Sections start one symbol apart */
  csec_t stepped[3] = {
      {5, 24, 4, 1, 8, 0xFFF, 0, 0}, {6, 24, 4, 1, 9, 0xFFF, 1, 0}, {7, 24, 4, 1, 10, 0xF0F, 1, 0}};
  c = header(2, 0);
  cplane_sections(&frame, &c, 1, 0, 1, 8, stepped, 3);
  send_frame(air(1, 0, 1, 8) - 30000, &frame, 0, 0);

  /* A section past symbol 13 */
  csec_t corrupt[2] = {{8, 28, 4, 2, 11, 0xFFF, 0, 0}, {9, 32, 4, 4, 12, 0xFFF, 0, 0}};
  c = header(2, 0);
  cplane_sections(&frame, &c, 1, 0, 1, 11, corrupt, 2);
  send_frame(air(1, 0, 1, 11) - 30000, &frame, 0, 0);

  for (int symbol = 0; symbol < 14; symbol++) {
    usec_t all[9] = {{1, 0, 12, 0}, {2, 12, 12, 0}, {3, 6, 12, 0}, {4, 40, 8, 0}, {5, 24, 4, 0},
                     {6, 24, 4, 0}, {7, 24, 4, 0},  {8, 28, 4, 0}, {9, 32, 4, 0}};
    odu_header_t u = header(0, 1);
    uplane_sections(&frame, &u, 0, 1, symbol, all, 9);
    send_frame(air(1, 0, 1, symbol) - 15000, &frame, 0, 0);
  }
  flush(0);
  finish(air(1, 1, 0, 0));
}

/* TEST 17: REGISTERS */

static void test_registers(void) {
  setup_t s = {1, 12, 2000, 0, 0x00, 100};
  uint64_t c = 2;
  static const uint32_t simple[] = {
      CQM_REG_ID,        CQM_REG_CTRL,      CQM_REG_STATUS,    CQM_REG_IRQ_STATUS,   CQM_REG_IRQ_ENABLE,
      CQM_REG_MAC_DA_LO, CQM_REG_MAC_DA_HI, CQM_REG_ETHERTYPE, CQM_REG_VLAN_CTRL,    CQM_REG_EAXC_FIELDS,
      CQM_REG_EPOCH_LO,  CQM_REG_EPOCH_HI,  CQM_REG_WIN_CTRL,  CQM_REG_TIME_STEP_LO, CQM_REG_TIME_STEP_HI};

  /* Reset values */
  for (unsigned i = 0; i < sizeof(simple) / sizeof(simple[0]); i++) cmd_read(c++, simple[i]);
  for (uint32_t a = CQM_REG_VLAN_VID; a <= CQM_REG_TA3_MAX; a += 4)
    if (a < 0x40 || a >= CQM_REG_T2A_MIN_UP) cmd_read(c++, a);
  for (uint32_t a = CQM_REG_EAXC_DL; a < CQM_REG_EAXC_UL + 0x40; a += 4) cmd_read(c++, a);
  for (uint32_t a = CQM_REG_STREAM_DL; a < CQM_REG_LATENCY_DL + 0x100; a += 4) cmd_read(c++, a);

  /* Field masks */
  static const uint32_t masked[] = {CQM_REG_CTRL,         CQM_REG_IRQ_ENABLE,    CQM_REG_MAC_DA_LO,
                                    CQM_REG_MAC_DA_HI,    CQM_REG_ETHERTYPE,     CQM_REG_VLAN_CTRL,
                                    CQM_REG_VLAN_VID + 8, CQM_REG_T2A_MAX_CP_UL, CQM_REG_LATENCY_DL + 4 * 6};
  for (unsigned i = 0; i < sizeof(masked) / sizeof(masked[0]); i++) {
    cmd_write(c++, masked[i], 0xFFFFFFFFu);
    cmd_read(c++, masked[i]);
    cmd_write(c++, masked[i], 0x5A5A5A5Au);
    cmd_read(c++, masked[i]);
  }
  cmd_write(c++, CQM_REG_EAXC_FIELDS, 0xFFFF4440u);
  cmd_read(c++, CQM_REG_EAXC_FIELDS);
  cmd_write(c++, CQM_REG_T2A_MAX_CP_UL, NS_T2A_MAX_CP_UL); /* back inside the uplink limit for the commits below */

  /* EAXC_FIELDS widths must add up to 16 with at most 2 DU_port bits */
  static const uint32_t fields[] = {0x4462, 0x4461, 0x4453, 0x3364, 0x0F01, 0x4444, 0xFFFF5542u, 0x0000};
  for (unsigned i = 0; i < sizeof(fields) / sizeof(fields[0]); i++) {
    cmd_write(c++, CQM_REG_EAXC_FIELDS, fields[i]);
    cmd_read(c++, CQM_REG_EAXC_FIELDS);
  }
  cmd_write(c++, CQM_REG_EAXC_UL + 4 * 9, 0xAB8F1234u); /* reserved bit 23 set */
  cmd_read(c++, CQM_REG_EAXC_UL + 4 * 9);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * 9, 0x7FFFFE00u | CQM_MAX_PRB);
  cmd_read(c++, CQM_REG_STREAM_DL + 4 * 9);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * 9, CQM_MIN_DL_PRB);
  cmd_read(c++, CQM_REG_STREAM_DL + 4 * 9);

  /* PSLVERR, and nothing changes */
  cmd_write(c++, CQM_REG_ID, 0);
  cmd_write(c++, CQM_REG_STATUS, 3);
  cmd_write(c++, 0x000C, 1);
  cmd_read(c++, 0x000C);
  cmd_read(c++, 0x0044);
  cmd_write(c++, 0x0700, 1);
  cmd_read(c++, 0x0700);
  cmd_read(c++, 0x5000);
  cmd_write(c++, CQM_REG_COUNTER, 0);
  cmd_write(c++, CQM_REG_TIME_LO, 0);
  cmd_write(c++, CQM_REG_TIME_STEP_HI, 0);
  cmd_write(c++, CQM_REG_BUF_STATUS, 0);
  cmd_apb(c++, CQM_REG_CTRL, 1, 0, 0x3, 0);
  cmd_apb(c++, CQM_REG_CTRL, 1, 0, 0x0, 0);
  cmd_read(c++, CQM_REG_CTRL);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * 3, 12u | 1u << 31);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * 4, 0);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * 4, 274);
  cmd_read(c++, CQM_REG_STREAM_DL + 4 * 4);
  cmd_write(c++, CQM_REG_LATENCY_DL + 4 * 7, 5);
  cmd_read(c++, CQM_REG_LATENCY_DL + 4 * 7);
  cmd_write(c++, CQM_REG_EAXC_DL + 4, 0x00370011u);     /* DEF_MU 3 */
  cmd_write(c++, CQM_REG_EAXC_DL + 4, 0x00250011u);     /* DEF_MU 2, mask 0b010 */
  cmd_write(c++, CQM_REG_EAXC_UL + 4 * 2, 0x00270011u); /* DEF_MU 2, mask 0b011 */
  cmd_read(c++, CQM_REG_EAXC_DL + 4);
  cmd_read(c++, CQM_REG_EAXC_UL + 4 * 2);
  cmd_write(c++, CQM_REG_STREAM_DL + 4 * 9, 0);
  cmd_write(c++, CQM_REG_LATENCY_DL + 4 * 6, 0);
  cmd_write(c++, CQM_REG_CTRL, 0);
  cmd_write(c++, CQM_REG_IRQ_ENABLE, 0);
  cmd_write(c++, CQM_REG_MAC_DA_LO, 0);
  cmd_write(c++, CQM_REG_MAC_DA_HI, 0);
  cmd_write(c++, CQM_REG_ETHERTYPE, 0xAEFE);
  cmd_write(c++, CQM_REG_VLAN_CTRL, 1);

  /* Stream and time, then window commits */
  setup(&s, 0, 4 * c + 100);
  uint64_t latency_floor = s.latency + CQM_T_PROC;
  uint64_t max_up = 14ull * (CQM_SYMBOL_BASE >> 1);
  c = sc.pps_cycle + 300;
  cmd_read(c++, CQM_REG_STATUS);
  cmd_read(c++, CQM_REG_TIME_STEP_LO);

  struct {
    uint32_t min_up, max_up, tcp;
  } sets[] = {
      {NS_T2A_MAX_UP + 3, NS_T2A_MAX_UP, NS_TCP_ADV_DL},                   /* min above max */
      {(uint32_t)first_ns_above(latency_floor - 1) - 1, NS_T2A_MAX_UP, 0}, /* below the floor */
      {(uint32_t)first_ns_above(latency_floor - 1), (uint32_t)first_ns_above(max_up), 0},
      {NS_T2A_MIN_UP, (uint32_t)first_ns_above(max_up) - 1, 0},
      {NS_T2A_MIN_UP, (uint32_t)first_ns_above(max_up) - 1, 0},
      {(uint32_t)first_ns_above(latency_floor - 1), (uint32_t)first_ns_above(max_up) - 1, 0},
  };

  /* Tcp_adv_dl just past and just inside the sum limit, whether the sum is taken in ns or in cycles */
  uint64_t sum_limit = 42ull * (CQM_SYMBOL_BASE >> 1);
  uint32_t max_ns = sets[3].max_up, tcp = 0;
  while (cqm_ns_to_cycles(max_ns) + cqm_ns_to_cycles(tcp) <= sum_limit ||
         cqm_ns_to_cycles((uint64_t)max_ns + tcp) <= sum_limit)
    tcp++;
  sets[3].tcp = tcp;
  while (cqm_ns_to_cycles(max_ns) + cqm_ns_to_cycles(tcp) > sum_limit ||
         cqm_ns_to_cycles((uint64_t)max_ns + tcp) > sum_limit)
    tcp--;
  sets[4].tcp = tcp;
  for (unsigned i = 0; i < sizeof(sets) / sizeof(sets[0]); i++) {
    cmd_write(c++, CQM_REG_T2A_MIN_UP, sets[i].min_up);
    cmd_write(c++, CQM_REG_T2A_MAX_UP, sets[i].max_up);
    cmd_write(c++, CQM_REG_TCP_ADV_DL, sets[i].tcp);
    cmd_write(c++, CQM_REG_WIN_CTRL, 1);
    cmd_read(c + 110, CQM_REG_WIN_CTRL);
    cmd_read(c + 111, CQM_REG_IRQ_STATUS);
    cmd_write(c + 112, CQM_REG_IRQ_STATUS, 0x7F);
    c += 120;
  }
  cmd_read(c++, CQM_REG_STATUS);
  for (uint32_t a = CQM_REG_T2A_MIN_UP; a <= CQM_REG_TA3_MAX; a += 4) cmd_read(c++, a);

  /* Switch at the boundary raises the interrupt */
  cmd_write(c++, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_WIN_SWITCH);
  cmd_irq(c + 20, 0);
  uint64_t after = tb_cycle_of(boundary) + 100;
  cmd_irq(after, 1);
  cmd_read(after + 1, CQM_REG_WIN_CTRL);
  cmd_read(after + 2, CQM_REG_STATUS);
  cmd_read(after + 3, CQM_REG_IRQ_STATUS);
  cmd_write(after + 4, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_WIN_SWITCH);
  cmd_irq(after + 60, 0);
  cmd_read(after + 61, CQM_REG_IRQ_STATUS);
  cmd_read_counters(after + 100);
}

/* CLOCK CONVERSIONS FOR RESETS */
#define MAC_TO_RADIO(mac_cycles) (((uint64_t)(mac_cycles) * 2560 + 2033) / 2034)

static void write_config(uint64_t c) {
  cmd_write(c, CQM_REG_MAC_DA_LO, (uint32_t)OWN_DA);
  cmd_write(c, CQM_REG_MAC_DA_HI, (uint32_t)(OWN_DA >> 32));
  cmd_write(c, CQM_REG_EAXC_DL, eaxc_value());
  cmd_write(c, CQM_REG_LATENCY_DL + 4 * stream_code(), cfg.latency);
  cmd_write(c, CQM_REG_STREAM_DL + 4 * stream_code(), (uint32_t)cfg.num_prb | 1u << 31);
}

static void read_ingress_counters(uint64_t c) {
  cmd_read(c, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_ABORT));
  cmd_read(c, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_FILTER_DA));
  cmd_read(c, CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLU, stream_code(), CQM_ONTIME));
  cmd_read(c, CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLU, stream_code(), CQM_LATE));
  cmd_read(c, CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLU, 3, CQM_DUPLICATE));
  cmd_read(c, CQM_REG_IRQ_STATUS);
}

/* TEST 18: EACH RESET ALONE AT EIGHT MAC PHASES OF A FRAME IN FLIGHT */
static void test_reset_edges(void) {
  renumber = 0;
  setup_t s = {1, 24, 2000, 0, 0x00, 100};
  odu_frame_t frame;
  const int length = 20;
  const int phases = 8;
  const int lead = 40; /* MAC cycles into the frame, so its first beats have reached the core */
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 2, 1, 0, 24, 12, 21);
  send_frame(air(1, 0, 0, 2) - 30000, &frame, 0, 0);
  odu_header_t first = header(0, 1);
  uplane_frame(&frame, &first, 0, 0, 2, 1, 0, 24);
  send_frame(air(1, 0, 0, 2) - 15000, &frame, 0, 0);
  flush(1);

  /* MAC reset, then the same message again from the first cycle after it */
  for (int phase = 0; phase < phases; phase++) {
    int symbol = 3 + phase;
    uint64_t start = air(1, 0, 0, symbol) - 20000;
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, symbol, 1, 0, 24);
    cmd_frame(start, &frame, 0, 0);
    cmd_lost();
    uint64_t reset = tb_cycle_of(start) + MAC_TO_RADIO(lead + phase);
    cmd_reset(reset, RESET_MAC, length);
    sc.mac_free = local_of(reset);
    cmd_frame(local_of(reset + length), &frame, 0, 0);
    cmd_read(reset + length, CQM_REG_ID);
    read_ingress_counters(reset + 3000);
  }

  /* Radio reset, then registers and a message from the first cycle after */
  uint64_t start = air(1, 0, 0, 3 + phases) - 20000;
  for (int phase = 0; phase < phases; phase++) {
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, 13, 1, 0, 24);
    cmd_frame(start, &frame, 0, 0);
    cmd_lost();
    uint64_t reset = tb_cycle_of(start) + MAC_TO_RADIO(lead + phase);
    cmd_reset(reset, RESET_RADIO, length);
    cmd_read(reset + length, CQM_REG_ID);
    cmd_read(reset + length, CQM_REG_ETHERTYPE);
    write_config(reset + length);
    cmd_read(reset + length, CQM_REG_EAXC_DL);
    sc.mac_free = local_of(reset);
    memset(sequence, 0, sizeof(sequence));
    odu_header_t after = header(0, 1);
    uplane_frame(&frame, &after, 0, 0, 13, 1, 0, 24);
    cmd_frame(local_of(reset + length), &frame, 0, 0);
    read_ingress_counters(reset + 3000);
    start = local_of(reset + 4000);
  }

  /* A new alignment, and every message judged normally */
  tod_seconds = TOD_SECONDS + 2;
  setup(&s, 1, tb_cycle_of(start) + 1000);
  c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 3, 2, 0, 24, 11, 22);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  for (int symbol = 3; symbol < 7; symbol++) {
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, 0, 0, symbol, 2, 0, 24);
    send_frame(air(1, 0, 0, symbol) - 15000, &frame, 0, 0);
  }
  flush(1);
  finish(air(1, 0, 0, 8));
}

/* TEST 26: EACH RESET ALONE BETWEEN THE EDGES OF THE OTHER CLOCK, INGRESS AT LINE RATE AND EGRESS IN FLIGHT */
#define DUPLEX_PIECES 3
#define DUPLEX_PIECE_PRBS 16
#define DUPLEX_MAC_POINTS 4
#define DUPLEX_RADIO_POINTS 2

static uint32_t duplex_state;

/* Downlink and uplink C-plane over slot 1, then captures of its first symbols */
static void duplex_slot(int captured) {
  static cqm_capture_t capture;
  odu_frame_t frame;
  odu_cplane_t c;

  odu_header_t h = header(2, 0);
  cplane_frame(&frame, &h, 0, 1, 0, 1, 0, cfg.num_prb, 14, 30);
  cmd_frame(air(1, 0, 1, 0) - 30000, &frame, 0, 0);

  h = header_for(2, 2, 0, duplex_eaxc(0));
  cplane_begin(&c, 0, (uint64_t)frame_id, 0, 1, 0, 1);
  cplane_add(&c, 1, 0, 273, 14, 31);
  cplane_message(&frame, &h, &c);
  cmd_frame(air(1, 0, 1, 0) - 15000, &frame, 0, 0);

  for (int symbol = 0; symbol < captured; symbol++) {
    memset(&capture, 0, sizeof(capture));
    capture.stream = 1;
    capture.frame = frame_id & 0xFF;
    capture.slot = 1;
    capture.symbol = symbol;
    capture_fill(&capture, 0, 273, &duplex_state);
    cmd_capture(air(1, 0, 1, symbol) + 1000, &capture, 0);
  }
}

/* Piece k of a symbol's section, one frame each, so that a symbol arrives as a back-to-back burst */
static void duplex_piece(odu_frame_t *frame, int symbol, int k) {
  usec_t piece = {1, k * DUPLEX_PIECE_PRBS, DUPLEX_PIECE_PRBS, 0x00};
  odu_header_t u = header(0, 1);
  uplane_sections(frame, &u, 0, 1, symbol, &piece, 1);
}

/* A symbol's burst with the reset inside its second frame, then the rest of the burst and APB accesses
   from the first cycle after. Returns the reset cycle. */
static uint64_t duplex_reset(int symbol, int domains, int offset) {
  const int length = 20;
  const int lead = 40; /* MAC cycles into the second frame */
  odu_frame_t frames[DUPLEX_PIECES];

  for (int k = 0; k < DUPLEX_PIECES; k++) duplex_piece(&frames[k], symbol, k);
  uint64_t start = air(1, 0, 1, symbol) - 20000;
  cmd_frame(start, &frames[0], 0, 0);
  uint64_t cut = cmd_frame(start, &frames[1], 0, 0);
  cmd_lost();
  uint64_t reset = tb_cycle_of(cut) + MAC_TO_RADIO(lead);
  cmd_reset_at(reset, domains, length, offset);
  sc.mac_free = local_of(reset);

  uint64_t after = reset + length;
  cmd_read(after, CQM_REG_ID);
  if (domains & RESET_RADIO) {
    cmd_read(after, CQM_REG_ETHERTYPE);
    write_config(after);
    cmd_read(after, CQM_REG_EAXC_DL);
    memset(sequence, 0, sizeof(sequence));
    for (int k = 1; k < DUPLEX_PIECES; k++) duplex_piece(&frames[k], symbol, k);
  } else {
    cmd_read(after, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_TX_LOST));
  }
  for (int k = 1; k < DUPLEX_PIECES; k++) cmd_frame(local_of(after), &frames[k], 0, 0);
  read_ingress_counters(reset + 3000);
  if (domains & RESET_MAC) cmd_read(reset + 12000, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_TX_LOST));
  return reset;
}

static void test_reset_between_edges(void) {
  renumber = 0;
  setup_t s = {1, DUPLEX_PIECES * DUPLEX_PIECE_PRBS, 2000, 1, 0x00, 100};
  const ul_stream_t uplink[1] = {{0, 1, 273}};
  const int phase = (sc.seed - 1) & 3;
  duplex_state = 0x5EEDu + (uint32_t)sc.seed * 2654435761u;
  ul_sc.mac_ready_percent = 10; /* each egress packet holds the MAC for about 2,400 cycles */
  ul_sc.ts_return_min = 900;

  /* MAC resets across a clk_radio cycle, the last a few ps before its edge; then a radio reset */
  setup_streams(&s, 1, SETUP_CYCLE, uplink, 1);
  duplex_slot(8);
  for (int p = 0; p < DUPLEX_MAC_POINTS; p++) {
    int offset = p < DUPLEX_MAC_POINTS - 1 ? 100 + 600 * p + 150 * phase : 2033 - phase;
    duplex_reset(2 + 2 * p, RESET_MAC, offset);
  }

  /* Radio resets across a clk_mac cycle, each on an alignment of its own */
  uint64_t reset = duplex_reset(10, RESET_RADIO, 200 + 500 * phase);
  tod_seconds = TOD_SECONDS + 2;
  setup_streams(&s, 1, reset + 4000, uplink, 1);
  duplex_slot(3);
  reset = duplex_reset(4, RESET_RADIO, phase & 1 ? 2558 - phase : 1281 + phase);

  /* A new alignment, and every message judged normally */
  tod_seconds = TOD_SECONDS + 4;
  setup_streams(&s, 1, reset + 4000, uplink, 1);
  duplex_slot(2);
  for (int symbol = 2; symbol < 4; symbol++) {
    odu_frame_t frame;
    for (int k = 0; k < DUPLEX_PIECES; k++) {
      duplex_piece(&frame, symbol, k);
      cmd_frame(air(1, 0, 1, symbol) - 15000, &frame, 0, 0);
    }
  }
  finish(air(1, 0, 1, 0) + 90000);
}

/* Commits a window set at cycle c. Edges are given in cycles and written as the smallest ns giving them. */
static void commit_cycles(uint64_t c, uint64_t min_up, uint64_t max_up) {
  cmd_write(c++, CQM_REG_T2A_MIN_UP, (uint32_t)first_ns_above(min_up - 1));
  cmd_write(c++, CQM_REG_T2A_MAX_UP, (uint32_t)first_ns_above(max_up - 1));
  cmd_write(c++, CQM_REG_TCP_ADV_DL, NS_TCP_ADV_DL);
  cmd_write(c++, CQM_REG_T2A_MIN_CP_UL, NS_T2A_MIN_CP_UL);
  cmd_write(c++, CQM_REG_T2A_MAX_CP_UL, NS_T2A_MAX_CP_UL);
  cmd_write(c++, CQM_REG_TA3_MIN, NS_TA3_MIN);
  cmd_write(c++, CQM_REG_TA3_MAX, NS_TA3_MAX);
  cmd_write(c++, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + 110, CQM_REG_WIN_CTRL);
}

static void uplane_at(uint64_t arrival, int frames, int subframe, int slot, int symbol, int id, int first,
                      int count) {
  odu_frame_t frame;
  int saved = frame_id;
  frame_id = (int)((first_frame + (uint64_t)frames) & 0xFF);
  odu_header_t u = header(0, 1);
  uplane_frame(&frame, &u, subframe, slot, symbol, id, first, count);
  frame_id = saved;
  cmd_frame(arrival, &frame, 0, 0);
}

/* TEST 19: WINDOW SWITCH AT A FRAME BOUNDARY WITH MESSAGES ON BOTH SIDES */
static void test_win_switch(void) {
  renumber = 0;
  setup_t s = {1, 24, 2000, 0, 0x00, 100};
  odu_frame_t frame;
  const uint64_t prb_frame = mac_duration(30 + 4 * 48); /* one frame of 4 uncompressed PRBs */
  const int at_boundary = sc.seed % 2 == 0;             /* even seeds stamp a message on the boundary */
  setup(&s, 0, SETUP_CYCLE);

  /* Set A: late edge of symbol 1 of the next frame one cycle before its boundary */
  uint64_t next = boundary + CQM_CYCLES_PER_FRAME;
  uint64_t last_before = at_boundary ? next - prb_frame : next - 1;
  uint64_t first_after = last_before + prb_frame;
  uint64_t late_a = air_in(1, 1, 0, 0, 1) - last_before;
  uint64_t early_b = air_in(1, 1, 0, 0, 13) - first_after;
  uint64_t late_b = late_a + 1000, early_a = early_b - 1000;
  commit_cycles(sc.pps_cycle + 400, late_a, early_a);
  cmd_read(tb_cycle_of(boundary) + 200, CQM_REG_WIN_CTRL);

  /* The first switch, from the zero set: a message just before is early, just after on time */
  uplane_at(boundary - 1, 0, 0, 0, 2, 9, 0, 4);
  uplane_at(boundary - 1 + prb_frame, 0, 0, 0, 2, 9, 4, 4);

  /* Set B from the next boundary on */
  commit_cycles(tb_cycle_of(boundary) + 1000, late_b, early_b);
  cmd_read(tb_cycle_of(next) - 100, CQM_REG_STATUS);
  cmd_read(tb_cycle_of(next) + 300, CQM_REG_WIN_CTRL);
  cmd_read(tb_cycle_of(next) + 301, CQM_REG_IRQ_STATUS);

  /* C-plane for every symbol of slot 0 of the next frame, sent under set A */
  frame_id = (int)((first_frame + 1) & 0xFF);
  odu_header_t c = header(2, 0);
  cplane_frame(&frame, &c, 0, 0, 1, 3, 0, 24, 13, 33);
  frame_id = (int)(first_frame & 0xFF);
  cmd_frame(next - 40000, &frame, 0, 0);

  /* Before the boundary: on time under A only near the late edge */
  uplane_at(last_before - 2 * prb_frame, 1, 0, 0, 1, 3, 8, 4);
  uplane_at(last_before - prb_frame, 1, 0, 0, 1, 3, 4, 4);
  uplane_at(last_before, 1, 0, 0, 1, 3, 0, 4);

  /* From the boundary: on time under B only near the early edge */
  uplane_at(first_after, 1, 0, 0, 13, 3, 0, 4);
  uplane_at(first_after + prb_frame, 1, 0, 0, 13, 3, 4, 4);
  uplane_at(first_after + 2 * prb_frame, 1, 0, 0, 1, 3, 12, 4);
  uplane_at(first_after + 3 * prb_frame, 1, 0, 0, 13, 3, 8, 4);

  /* Well inside both sets */
  uplane_at(air_in(1, 1, 0, 0, 3) - 15000, 1, 0, 0, 3, 3, 0, 24);
  finish(air_in(1, 1, 0, 1, 0));
}

/* Picks a 1PPS cycle near the wanted one, clear of releases at the pulse and at the first release after
   it. With discard set, a release must also fall between them, so that the restart passes over it. */
static uint64_t step_pulse(uint64_t wanted, int64_t step, const setup_t *s, int discard) {
  uint64_t pulse = wanted;
  for (;;) {
    uint64_t local = local_of(pulse + 1) + (uint64_t)step;
    int between = release_between(s->mu, s->latency, local_of(pulse) + 1500,
                                  local + CQM_FIRST_RELEASE_GAP - 500);
    if (discard && !between) {
      pulse -= 250;
      continue;
    }
    if (!release_between(s->mu, s->latency, local + CQM_FIRST_RELEASE_GAP - 300,
                         local + CQM_FIRST_RELEASE_GAP + CQM_DERIVE_CYCLES + 300) &&
        !release_between(s->mu, s->latency, local_of(pulse) - 1500, local_of(pulse) + 1500) &&
        !release_between(s->mu, 20000, local_of(pulse) - 1500, local_of(pulse) + 1500) &&
        !release_between(s->mu, 30000, local_of(pulse) - 1500, local_of(pulse) + 1500))
      return pulse;
    pulse -= 250;
  }
}

/* Queues the messages of one slot whose arrival falls in [low, high) */
static void slot_traffic(int slot_index, uint64_t low, uint64_t high) {
  odu_frame_t frame;
  int subframe = slot_index / 2, slot = slot_index % 2;
  uint64_t arrival = air(1, subframe, slot, 0) - 30000;
  if (arrival >= low && arrival < high) {
    odu_header_t c = header(2, 0);
    cplane_frame(&frame, &c, subframe, slot, 0, slot_index, 0, 24, 14, 60 + slot_index);
    send_frame(arrival, &frame, 0, 0);
  }
  for (int symbol = 0; symbol < 14; symbol++) {
    arrival = air(1, subframe, slot, symbol) - 20000;
    if (arrival < low || arrival >= high) continue;
    odu_header_t u = header(0, 1);
    uplane_frame(&frame, &u, subframe, slot, symbol, slot_index, 0, 24);
    send_frame(arrival, &frame, 0, 0);
  }
}

/* TEST 20: 1 US TOD STEPS FORWARD AND BACK UNDER TRAFFIC */
static void test_tod_step_traffic(void) {
  setup_t s = {1, 24, 2000, 0, 0x00, 100};
  const int64_t steps[2] = {491, -491};
  const int quiet_slot[2] = {3, 6};
  const int last_slot = 8;
  uint64_t seconds, low = 0;
  uint32_t ns;
  setup(&s, 1, SETUP_CYCLE);

  /* Each pulse falls late in a slot without traffic, between the next slot's first messages and the rest */
  for (int k = 0; k <= 2; k++) {
    uint64_t pulse = 0, high = UINT64_MAX;
    if (k < 2) {
      int after = quiet_slot[k] + 1;
      uint64_t wanted = tb_cycle_of(air(1, after / 2, after % 2, 0) - 10000);
      pulse = step_pulse(wanted, steps[k], &s, sc.seed % 2 == 0);
      high = local_of(pulse);
    }
    for (int slot_index = 2; slot_index <= last_slot; slot_index++)
      if (slot_index != quiet_slot[0] && slot_index != quiet_slot[1]) slot_traffic(slot_index, low, high);
    flush(0);
    if (k == 2) break;

    uint64_t local = local_of(pulse + 1) + (uint64_t)steps[k];
    uint64_t unreleased = local_of(pulse) + 1;
    cqm_local_to_ptp(local, &seconds, &ns);
    cmd_pps(pulse, seconds, ns);
    sc.t0 = local;
    sc.pps_cycle = pulse;
    low = local;
    cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
    cmd_read(pulse + 301, CQM_REG_TIME_STEP_HI);
    cmd_read(pulse + 400, CQM_REG_TIME_LO);
    cmd_read(pulse + 401, CQM_REG_TIME_HI);

    /* A symbol passed over may be counted as late as its release cycle, so wait for the restart point */
    uint64_t settled = pulse + 1 + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + 50;
    cmd_read(settled, CQM_REG_IRQ_STATUS);
    cmd_write(settled + 1, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_TIME_STEP);
    cmd_read(settled + COUNTER_SETTLE, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_REL_MISSED));

    /* The last symbol passed over is counted by its release cycle, so the count is complete 1,024 later */
    uint64_t passed = last_release(s.mu, s.latency, unreleased, local + CQM_FIRST_RELEASE_GAP);
    if (passed) {
      uint64_t counted_by = tb_cycle_of(passed) > pulse ? tb_cycle_of(passed) : pulse + 1;
      cmd_read(counted_by + 1024, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_REL_MISSED));
    }
  }
  finish(air(1, last_slot / 2, last_slot % 2, 13) + 5000);
}

/* TEST 21: BUFFER OCCUPANCY AND LOCAL TIME ACROSS A LOW-WORD WRAP */
static void test_buf_time(void) {
  renumber = 0;
  setup_t s = {1, 48, 2000, 1, 0x00, 100};
  odu_frame_t frame;
  uint64_t wrap = ((TOD_SECONDS * CQM_CYCLES_PER_SECOND >> 32) + 1) << 32;
  uint64_t t0 = wrap - 300000;
  cqm_local_to_ptp(t0, &tod_seconds, &tod_ns);
  setup(&s, 1, SETUP_CYCLE);

  /* Local time around a wrap of the low word, where TIME_HI must hold the word captured with TIME_LO */
  uint64_t w = tb_cycle_of(wrap);
  cmd_read(w - 6, CQM_REG_TIME_LO);
  cmd_read(w + 20, CQM_REG_TIME_HI);
  cmd_read(w + 40, CQM_REG_TIME_HI);
  cmd_read(w + 60, CQM_REG_TIME_LO);
  cmd_read(w + 80, CQM_REG_TIME_HI);
  cmd_read(w + 100, CQM_REG_BUF_STATUS);

  /* Fragments of 18, 18, 5 and 3 blocks for symbols 3 and 4 */
  csec_t section = {1, 0, 48, 11, 44, 0xFFF, 0, 0};
  odu_header_t c = header(2, 0);
  cplane_sections(&frame, &c, 1, 0, 0, 3, &section, 1);
  send_frame(air(1, 0, 0, 3) - 30000, &frame, 0, 0);
  const usec_t pieces[4] = {{1, 0, 24, 0x00}, {1, 24, 24, 0x00}, {1, 0, 10, 0x91}, {1, 10, 3, 0xF1}};
  for (int i = 0; i < 4; i++) {
    int symbol = i < 2 ? 3 : 4;
    odu_header_t u = header(0, 1);
    uplane_sections(&frame, &u, 0, 0, symbol, &pieces[i], 1);
    send_frame(air(1, 0, 0, symbol) - 20000 + 400 * (i & 1), &frame, 0, 0);
  }
  flush(1);

  /* Quiet reads: both admitted, credits due with no fragment judged, then each taken back by time */
  const uint64_t back = CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 200;
  uint64_t release3 = air(1, 0, 0, 3) - s.latency, release4 = air(1, 0, 0, 4) - s.latency;
  cmd_read(tb_cycle_of(release3 - 1000), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release3 + 3000), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release3 + CQM_CREDIT_DELAY + 200), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release4 + CQM_CREDIT_DELAY + 200), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release3 + back), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release4 + back), CQM_REG_BUF_STATUS);

  /* A larger second wave in slot 1 raises the peak */
  c = header(2, 0);
  section.num_symbol = 2;
  cplane_sections(&frame, &c, 1, 0, 1, 8, &section, 1);
  send_frame(air(1, 0, 1, 8) - 30000, &frame, 0, 0);
  for (int symbol = 8; symbol < 10; symbol++) {
    usec_t whole = {1, 0, 48, 0x00};
    odu_header_t u = header(0, 1);
    uplane_sections(&frame, &u, 0, 1, symbol, &whole, 1);
    send_frame(air(1, 0, 1, symbol) - 20000, &frame, 0, 0);
  }
  flush(1);
  uint64_t release8 = air(1, 0, 1, 8) - s.latency, release9 = air(1, 0, 1, 9) - s.latency;
  cmd_read(tb_cycle_of(air(1, 0, 1, 8) + 1500), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release9 + CQM_CREDIT_DELAY + 200), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release8 + back), CQM_REG_BUF_STATUS);
  cmd_read(tb_cycle_of(release9 + back), CQM_REG_BUF_STATUS);
  finish(release9 + back + 1000);
}

/* TEST 22: BEAMFORMER HELD OFF FAR PAST 7,680 CYCLES WHILE THE BUFFER IS FILLED AT LINE RATE */
static void test_overflow(void) {
  setup_t s = {1, 273, 0, 0, 0x00, 100};
  enum { STREAMS = 6, BEATS = 3 * 273 };
  odu_frame_t frame;
  uint32_t latency[STREAMS];
  for (int n = 0; n < STREAMS; n++) latency[n] = 2000 + BEATS * (STREAMS - 1 - n);
  window_min_up = 20000;
  window_max_up = 400000;
  s.latency = latency[0];
  sc.overflow_possible = 1;
  setup(&s, 0, SETUP_CYCLE);
  for (int n = 1; n < STREAMS; n++) {
    uint64_t c = SETUP_CYCLE + 10 + 3 * n;
    cmd_write(c, CQM_REG_EAXC_DL + 4 * n, entry_value((uint16_t)(EAXC_ID + n), 2, 1));
    cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * (n << 2 | 1), latency[n]);
    cmd_write(c + 2, CQM_REG_STREAM_DL + 4 * (n << 2 | 1), 273u | 1u << 31);
  }
  commit_default_windows(sc.pps_cycle + 400);
  cmd_write(sc.pps_cycle + 500, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_OVERFLOW);

  /* Slot 1 is stored, and slot 2 arrives while slot 1 is released into a stalled beamformer */
  for (int slot = 1; slot < 3; slot++) {
    int subframe = slot / 2, sl = slot % 2;
    for (int n = 0; n < STREAMS; n++) {
      odu_header_t c = header_for(2, 0, n, (uint16_t)(EAXC_ID + n));
      cplane_frame(&frame, &c, subframe, sl, 0, 1, 0, 273, 14, 700 + n);
      send_frame(air(1, subframe, sl, 0) - 208000, &frame, 0, 0);
    }
    for (int symbol = 0; symbol < 14; symbol++) {
      for (int n = 0; n < STREAMS; n++) {
        for (int half = 0; half < 2; half++) {
          odu_header_t u = header_for(0, 1, n, (uint16_t)(EAXC_ID + n));
          uplane_frame(&frame, &u, subframe, sl, symbol, 1, half ? 180 : 0, half ? 93 : 180);
          send_frame(air(1, subframe, sl, symbol) - 190000, &frame, 0, 0);
        }
      }
    }
  }
  flush(0);
  uint64_t stall = tb_cycle_of(air(1, 0, 1, 3) - latency[0] - 10);
  cmd_bf_ready(stall, 0);
  cmd_bf_ready(stall + 60000, 100);
  finish(air(1, 1, 0, 13) + 5000);
}

/* Deliberately malformed frames are not held to the dissector's reading */
static void unverified(odu_frame_t *frame) {
  snprintf(frame->belief, sizeof(frame->belief), "{}");
  frame->belief_length = 2;
}

typedef struct {
  int id, start_prb, num_prb, num_symbol, rb, ext_words;
} bad_csec_t;

static void cplane_raw(odu_frame_t *frame, odu_header_t *h, int direction, int type, uint8_t comp,
                       int start_symbol, const bad_csec_t *sections, int count) {
  odu_cplane_t c;
  memset(&c, 0, sizeof(c));
  c.direction = (uint8_t)direction;
  c.frame = (uint8_t)frame_id;
  c.start_symbol = (uint8_t)start_symbol;
  c.section_type = (uint8_t)type;
  c.frame_structure = 0xC1;
  c.cp_length = 144;
  c.comp_hdr = comp;
  c.num_sections = count;
  for (int i = 0; i < count; i++) {
    odu_csection_t *section = &c.section[i];
    section->id = (uint16_t)sections[i].id;
    section->start_prb = (uint16_t)sections[i].start_prb;
    section->num_prb = (uint8_t)sections[i].num_prb;
    section->re_mask = 0xFFF;
    section->num_symbol = (uint8_t)sections[i].num_symbol;
    section->beam = (uint16_t)(80 + sections[i].id);
    section->rb = (uint8_t)sections[i].rb;
    section->num_ext = sections[i].ext_words >= 0;
    section->ext_words[0] = (uint8_t)(sections[i].ext_words < 0 ? 0 : sections[i].ext_words);
  }
  odu_begin(frame, h);
  odu_add_cplane(frame, &c);
  odu_finish(frame, h);
}

/* TEST 23: SECTION ERRORS, WHOLE-MESSAGE ERRORS AND THE ORDER OF THE LENGTH CHECK */
static void test_csections(void) {
  renumber = 0;
  setup_t s = {1, 48, 2000, 0, 0x00, 100};
  odu_frame_t frame;
  const int none = -1;
  setup(&s, 1, SETUP_CYCLE);
  const uint32_t extension = CQM_REG_COUNTER + 4 * CQM_COUNTER(CQM_PLANE_DLC, stream_code(), CQM_EXTENSION);
  cmd_write(SETUP_CYCLE + 20, CQM_REG_EAXC_UL, eaxc_value());

  /* On time with three faulty sections among five: the good ones are stored */
  const bad_csec_t mixed[5] = {{1, 0, 6, 11, 0, none},
                               {2, 12, 2, 11, 1, none},
                               {3, 14, 2, 0, 0, none},
                               {4, 40, 16, 11, 0, none},
                               {5, 6, 6, 11, 0, 2}};
  odu_header_t h = header(2, 0);
  cplane_raw(&frame, &h, 1, 1, 0x00, 3, mixed, 5);
  send_frame(air(1, 0, 0, 3) - 36000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 3) - 32000), extension);

  /* Unsupported udCompHdr: every section is faulty, the extension still counts */
  const bad_csec_t comp[1] = {{6, 16, 6, 11, 0, 1}};
  h = header(2, 0);
  cplane_raw(&frame, &h, 1, 1, 0x71, 3, comp, 1);
  send_frame(air(1, 0, 0, 3) - 31000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 3) - 27000), extension);

  /* Early and late messages holding a faulty section */
  const bad_csec_t early_late[2] = {{7, 24, 2, 0, 0, none}, {8, 26, 2, 4, 0, 1}};
  h = header(2, 0);
  cplane_raw(&frame, &h, 1, 1, 0x00, 4, early_late, 2);
  send_frame(air(1, 0, 0, 4) - 40000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 4) - 36000), extension);
  h = header(2, 0);
  cplane_raw(&frame, &h, 1, 1, 0x00, 4, early_late, 2);
  send_frame(air(1, 0, 0, 4) - 15000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 4) - 11000), extension);

  /* Type 0 with a faulty section */
  const bad_csec_t idle[2] = {{9, 30, 2, 2, 1, none}, {10, 32, 2, 2, 0, none}};
  h = header(2, 0);
  cplane_raw(&frame, &h, 1, 0, 0x00, 5, idle, 2);
  send_frame(air(1, 0, 0, 5) - 30000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 5) - 26000), extension);

  /* Corrupt as a whole: extLen 0, and a payload ending inside an extension */
  const bad_csec_t zero_ext[2] = {{14, 34, 2, 6, 0, none}, {15, 36, 2, 6, 0, 0}};
  h = header(2, 0);
  cplane_raw(&frame, &h, 1, 1, 0x00, 7, zero_ext, 2);
  unverified(&frame);
  send_frame(air(1, 0, 0, 7) - 30000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 7) - 29500), extension);
  const bad_csec_t long_ext[1] = {{16, 38, 2, 6, 0, 3}};
  h = header(2, 0);
  h.size_adjust = -6;
  cplane_raw(&frame, &h, 1, 1, 0x00, 7, long_ext, 1);
  unverified(&frame);
  send_frame(air(1, 0, 0, 7) - 25000, &frame, 0, 0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 7) - 21000), extension);

  /* U-plane for every section above */
  for (int symbol = 3; symbol < 9; symbol++) {
    usec_t all[6] = {{1, 0, 6, 0}, {2, 12, 2, 0}, {5, 6, 6, 0}, {6, 16, 6, 0}, {8, 26, 2, 0}, {15, 36, 2, 0}};
    odu_header_t u = header(0, 1);
    uplane_sections(&frame, &u, 0, 0, symbol, all, 6);
    send_frame(air(1, 0, 0, symbol) - 15000, &frame, 0, 0);
  }
  flush(0);
  cmd_read(tb_cycle_of(air(1, 0, 0, 9)), extension);

  /* Length errors after each earlier check, before the duplicate check */
  uint64_t t = air(1, 0, 1, 3) - 20000;
  const uint8_t delay[20] = {1, 0};
  odu_header_t d = header(5, 1);
  d.message_type = 5;
  d.size_adjust = 100;
  sequence[1][0]--;
  odu_begin(&frame, &d);
  odu_add_raw(&frame, delay, sizeof(delay));
  odu_finish(&frame, &d);
  send_frame(t, &frame, 0, 0);
  odu_header_t unknown = header(0, 1);
  sequence[1][0]--;
  unknown.eaxc = EAXC_ID + 0x100;
  unknown.size_adjust = 100;
  uplane_frame(&frame, &unknown, 0, 1, 3, 1, 0, 4);
  send_frame(t + 400, &frame, 0, 0);
  odu_header_t up_dir = header(0, 1);
  sequence[1][0]--;
  up_dir.size_adjust = 100;
  uplane_direction = 0;
  uplane_frame(&frame, &up_dir, 0, 1, 3, 1, 0, 4);
  uplane_direction = 1;
  send_frame(t + 800, &frame, 0, 0);
  odu_header_t repeat = header(0, 1);
  repeat.seq_id = (uint8_t)(repeat.seq_id - 2);
  sequence[1][0]--;
  repeat.size_adjust = 100;
  uplane_frame(&frame, &repeat, 0, 1, 3, 1, 0, 4);
  send_frame(t + 1200, &frame, 0, 0);
  odu_header_t cut_cplane = header(2, 0);
  cut_cplane.size_adjust = 100;
  const bad_csec_t lost[1] = {{17, 40, 8, 4, 0, none}};
  cplane_raw(&frame, &cut_cplane, 1, 1, 0x00, 3, lost, 1);
  send_frame(air(1, 0, 1, 3) - 30000, &frame, 0, 0);
  usec_t after = {17, 40, 8, 0};
  odu_header_t u = header(0, 1);
  uplane_sections(&frame, &u, 0, 1, 3, &after, 1);
  send_frame(t + 1600, &frame, 0, 0);
  flush(0);
  finish(air(1, 0, 1, 6));
}

/* A C-plane message that resolves to no symbol but still goes through the SEQ_ID check */
static void unresolved_cplane(odu_frame_t *frame, int plane, int direction, uint8_t seq) {
  odu_header_t h = header(2, plane);
  csec_t section = {30, 0, 4, 1, 0, 0xFFF, 0, 0};
  sequence[plane][0]--;
  h.seq_id = seq;
  cplane_sections(frame, &h, direction, 12, 0, 2, &section, 1);
  unverified(frame);
}

/* TEST 24: WHOLE-MESSAGE C-PLANE ERRORS, U-PLANE udCompHdr, C-PLANE SEQ_ID AND DESCRIPTOR LIMIT */
static void test_cmsg_errors(void) {
  renumber = 0;
  setup_t s = {1, 140, 2000, 1, 0x00, 100};
  odu_frame_t frame;
  setup(&s, 1, SETUP_CYCLE);
  cmd_write(SETUP_CYCLE + 20, CQM_REG_EAXC_UL, eaxc_value());
  uint64_t t = air(1, 0, 0, 6) - 30000;

  /* Unsupported section type */
  const bad_csec_t one[1] = {{20, 0, 4, 2, 0, -1}};
  odu_header_t h = header(2, 0);
  cplane_raw(&frame, &h, 1, 5, 0x00, 6, one, 1);
  unverified(&frame);
  send_frame(t, &frame, 0, 0);

  /* Payload shorter than the common header, and ending inside the second section */
  h = header(2, 0);
  cplane_raw(&frame, &h, 1, 1, 0x00, 6, one, 1);
  int size = frame.bytes[frame.ecpri_offset + 2] << 8 | frame.bytes[frame.ecpri_offset + 3];
  h.size_adjust = 10 - size;
  cplane_raw(&frame, &h, 1, 1, 0x00, 6, one, 1);
  unverified(&frame);
  send_frame(t + 400, &frame, 0, 0);
  const bad_csec_t two[2] = {{21, 0, 4, 2, 0, -1}, {22, 4, 4, 2, 0, -1}};
  h = header(2, 0);
  h.size_adjust = -4;
  cplane_raw(&frame, &h, 1, 1, 0x00, 6, two, 2);
  unverified(&frame);
  send_frame(t + 800, &frame, 0, 0);

  /* Type 3 whose numerology has no stream */
  csec_t section = {23, 8, 4, 2, 9, 0xFFF, 0, 0};
  cplane_type = 3;
  frame_structure = 0xC2;
  h = header(2, 0);
  cplane_sections(&frame, &h, 1, 0, 0, 6, &section, 1);
  cplane_type = 1;
  frame_structure = 0;
  send_frame(t + 1200, &frame, 0, 0);

  /* U-plane with a 7-bit udCompHdr */
  csec_t valid = {24, 0, 140, 8, 10, 0xFFF, 0, 0};
  h = header(2, 0);
  cplane_sections(&frame, &h, 1, 0, 0, 6, &valid, 1);
  send_frame(t + 1600, &frame, 0, 0);
  usec_t seven = {24, 0, 4, 0x71};
  odu_header_t u = header(0, 1);
  uplane_sections(&frame, &u, 0, 0, 6, &seven, 1);
  unverified(&frame);
  send_frame(air(1, 0, 0, 6) - 15000, &frame, 0, 0);

  /* numPrbu 0 from the carrier's end covers no PRB */
  usec_t empty[2] = {{24, 140, 0, 0x00}, {24, 20, 2, 0x00}};
  u = header(0, 1);
  uplane_sections(&frame, &u, 0, 0, 8, empty, 2);
  unverified(&frame);
  send_frame(air(1, 0, 0, 8) - 15000, &frame, 0, 0);

  /* 65 fragments of one symbol in three messages: the last finds the context full */
  usec_t sparse[32];
  for (int half = 0; half < 2; half++) {
    for (int k = 0; k < 32; k++) sparse[k] = (usec_t){24, 64 * half + 2 * k, 1, 0x00};
    u = header(0, 1);
    uplane_sections(&frame, &u, 0, 0, 7, sparse, 32);
    send_frame(air(1, 0, 0, 7) - 18000 + 2000 * half, &frame, 0, 0);
  }
  usec_t last = {24, 128, 1, 0x00};
  u = header(0, 1);
  uplane_sections(&frame, &u, 0, 0, 7, &last, 1);
  send_frame(air(1, 0, 0, 7) - 14000, &frame, 0, 0);
  flush(0);

  /* SEQ_ID of both C-planes: in order, a gap, reordered, repeated, then far ahead */
  const uint8_t order[6] = {10, 11, 13, 12, 12, 60};
  uint64_t w = air(1, 0, 1, 0) - 60000;
  for (int plane = 0; plane < 3; plane += 2) {
    for (int i = 0; i < 6; i++) {
      unresolved_cplane(&frame, plane, plane == 0, order[i]);
      send_frame(w, &frame, 0, 0);
      w += 400;
    }
  }
  flush(0);
  finish(air(1, 0, 1, 0));
}

/* TEST 25: ONE U-PLANE MESSAGE OF 64 SECTIONS */
static void test_many_sections(void) {
  setup_t s = {1, 128, 2000, 0, 0x00, 100};
  odu_frame_t frame;
  usec_t sparse[ODU_MAX_SECTIONS];
  setup(&s, 1, SETUP_CYCLE);

  odu_header_t h = header(2, 0);
  cplane_frame(&frame, &h, 0, 0, 4, 3, 0, 128, 2, 12);
  send_frame(air(1, 0, 0, 4) - 30000, &frame, 0, 0);
  for (int k = 0; k < ODU_MAX_SECTIONS; k++) sparse[k] = (usec_t){3, 2 * k, 1, 0x00};
  h = header(0, 1);
  uplane_sections(&frame, &h, 0, 0, 4, sparse, ODU_MAX_SECTIONS);
  send_frame(air(1, 0, 0, 4) - 16000, &frame, 0, 0);
  usec_t whole = {3, 0, 128, 0x00};
  h = header(0, 1);
  uplane_sections(&frame, &h, 0, 0, 5, &whole, 1);
  send_frame(air(1, 0, 0, 5) - 16000, &frame, 0, 0);
  flush(1);
  finish(air(1, 0, 0, 7));
}

/* TEST LIST */
static const test_case_t tests[] = {
    {"end_to_end", test_end_to_end},
    {"up_window", test_up_window},
    {"cp_window", test_cp_window},
    {"frame_wrap", test_frame_wrap},
    {"tod_step", test_tod_step},
    {"seq_id", test_seq_id},
    {"filters", test_filters},
    {"abort", test_abort},
    {"resets", test_resets},
    {"sections", test_sections},
    {"up_before_cp", test_up_before_cp},
    {"overlap", test_overlap},
    {"cp_burst", test_cp_burst},
    {"cp_late_abort", test_cp_late_abort},
    {"jumbo_late", test_jumbo_late},
    {"streams", test_streams},
    {"full_load", test_full_load},
    {"exhaust", test_exhaust},
    {"rows", test_rows},
    {"carrier_273", test_carrier_273},
    {"mixed_150", test_mixed_150},
    {"registers", test_registers},
    {"reset_edges", test_reset_edges},
    {"reset_between_edges", test_reset_between_edges},
    {"win_switch", test_win_switch},
    {"tod_step_traffic", test_tod_step_traffic},
    {"buf_time", test_buf_time},
    {"overflow", test_overflow},
    {"csections", test_csections},
    {"cmsg_errors", test_cmsg_errors},
    {"many_sections", test_many_sections},
};

int run_scenario_dl(const char *name);

int run_scenario(const char *name) {
  queued = 0;
  last_arrival = 0;
  tod_seconds = TOD_SECONDS;
  tod_ns = 0;
  first_frame = 1000;
  cplane_type = 1;
  frame_structure = 0;
  qam_scale = 0;
  window_min_up = 0;
  window_max_up = 0;
  renumber = 1;
  memset(wire_sequence, 0, sizeof(wire_sequence));
  if (run_named(tests, sizeof(tests) / sizeof(tests[0]), name)) return 1;
  return run_ul_scenario(name) || run_scenario_dl(name) || run_dm_scenario(name) || run_scenario_cov(name) ||
         run_scenario_load(name) || run_scenario_csr(name) || run_scenario_ulx(name) ||
           run_scenario_ulfix(name) || run_scenario_dlfix(name) ||
         run_scenario_rate(name) || run_scenario_drop(name) || run_scenario_epoch(name) ||
         run_scenario_step48(name) || run_scenario_edge(name) ||
         run_scenario_leak(name) || run_scenario_fwd(name) || run_scenario_stale(name) ||
         run_scenario_held(name) || run_scenario_stamp(name) || run_scenario_blocks(name) ||
         run_scenario_port(name);
}
