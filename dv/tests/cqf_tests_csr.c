#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define FIRST_FRAME 1000ull
#define EAXC_FIRST 0x0200
#define MAX_MESSAGES 2048
#define ACCESS_GAP 6 /* cycles between accesses placed in a row */
#define IRQ_WALK_CYCLES 140

/* TIMELINE */
static struct {
  uint64_t t0, epoch, boundary;
  uint32_t entry[CQM_ENTRIES]; /* EAXC_DL words written, 0 when unused */
} plan;

static uint64_t air_at(int frames, int mu, int subframe, int slot, int symbol) {
  return plan.boundary + (uint64_t)frames * CQM_CYCLES_PER_FRAME + (uint64_t)subframe * CQM_CYCLES_PER_SUBFRAME +
         symbol_offset(mu, slot * 14 + symbol);
}

/* Air time of symbol n counted from symbol 0 of the first frame, at 30 kHz */
static uint64_t air_30(int n) { return air_at(0, 1, (n / 28) % 10, (n / 14) % 2, n % 14); }

static uint64_t first_ns_above(uint64_t cycles) {
  uint64_t ns = cycles * 3125 / 1536;
  while (cqm_ns_to_cycles(ns) <= cycles) ns++;
  return ns;
}

/* The latest release of a 30 kHz stream in [low, high), or 0 */
static uint64_t release_30(uint64_t latency, uint64_t low, uint64_t high) {
  uint64_t found = 0;
  for (int n = 0; n < 560; n++) {
    uint64_t release = air_30(n) - latency;
    if (release >= low && release < high) found = release;
  }
  return found;
}

static uint32_t entry_word(int n, int mu_mask, int def_mu) {
  return (uint32_t)(EAXC_FIRST + n) | 1u << 16 | (uint32_t)mu_mask << 17 | (uint32_t)def_mu << 20 | 1u << 22;
}

/* Entries and streams are written before the 1PPS at pps_cycle, latency before enable */
static void start_timeline(uint64_t pps_cycle) {
  fixed_timeline(FIRST_FRAME, &plan.t0, &plan.boundary, &plan.epoch);
  sc.pps_cycle = pps_cycle;
  use_timeline(plan.t0, uncompressed_prefs);
  cmd_write(pps_cycle - 200, CQM_REG_MAC_DA_LO, (uint32_t)OWN_DA);
  cmd_write(pps_cycle - 190, CQM_REG_MAC_DA_HI, (uint32_t)(OWN_DA >> 32));
  cmd_write(pps_cycle - 180, CQM_REG_EPOCH_LO, (uint32_t)plan.epoch);
  cmd_write(pps_cycle - 170, CQM_REG_EPOCH_HI, (uint32_t)(plan.epoch >> 32));
  cmd_pps(pps_cycle, TOD_SECONDS, 0);
}

static void add_stream(uint64_t c, int entry, int mu, int prbs, uint32_t latency) {
  if (!plan.entry[entry]) {
    plan.entry[entry] = entry_word(entry, 1 << mu, mu);
    cmd_write(c, CQM_REG_EAXC_DL + 4 * entry, plan.entry[entry]);
  }
  cmd_write(c + 1, CQM_REG_LATENCY_DL + 4 * (entry << 2 | mu), latency);
  cmd_write(c + 2, CQM_REG_STREAM_DL + 4 * (entry << 2 | mu), (uint32_t)prbs | 1u << 31);
}

static const uint32_t default_windows[7] = {NS_T2A_MIN_UP,    NS_T2A_MAX_UP, NS_TCP_ADV_DL, NS_T2A_MIN_CP_UL,
                                            NS_T2A_MAX_CP_UL, NS_TA3_MIN,    NS_TA3_MAX};

static void commit_windows(uint64_t c, const uint32_t *ns) {
  for (int i = 0; i < 7; i++) cmd_write(c + ACCESS_GAP * i, CQM_REG_T2A_MIN_UP + 4 * i, ns[i]);
  cmd_write(c + ACCESS_GAP * 7, CQM_REG_WIN_CTRL, 1);
  cmd_read(c + ACCESS_GAP * 7 + 120, CQM_REG_WIN_CTRL);
}

/* MESSAGES */
static int control_direction = 1; /* dataDirection of the C-plane messages built */
static int du_port;               /* DU_port bits of the eAxC IDs built, from the top */

typedef struct {
  int id, start_prb, num_prb, beam;
} section_t;

static odu_header_t message_header(int message_type, int entry) {
  return ecpri_header(message_type, (uint16_t)((EAXC_FIRST + entry) | du_port << 14));
}

/* Type 1 sections over numSymbol symbols from start_symbol */
static void build_control(odu_frame_t *frame, int entry, int frames, int subframe, int slot, int start_symbol,
                          int num_symbol, const section_t *sections, int count) {
  odu_header_t h = message_header(2, entry);
  odu_cplane_t c;
  cplane_begin(&c, control_direction, FIRST_FRAME + (uint64_t)frames, subframe, slot, start_symbol, 1);
  c.comp_hdr = 0x91;
  for (int i = 0; i < count; i++)
    cplane_add(&c, sections[i].id, sections[i].start_prb, sections[i].num_prb, num_symbol, sections[i].beam);
  cplane_message(frame, &h, &c);
}

static void build_data(odu_frame_t *frame, int entry, int frames, int subframe, int slot, int symbol,
                       const section_t *sections, int count, uint8_t comp) {
  static uint8_t payload[ODU_MAX_SECTIONS][CQM_MAX_PRB * 48];
  odu_header_t h = message_header(0, entry);
  odu_uplane_t u;
  uplane_begin(&u, 1, FIRST_FRAME + (uint64_t)frames, subframe, slot, symbol);
  for (int i = 0; i < count; i++) {
    uplane_add(&u, sections[i].id, sections[i].start_prb, sections[i].num_prb, 1, comp, payload[i]);
    odu_fill_prbs(payload[i], sections[i].num_prb, comp, &sc.random);
  }
  uplane_message(frame, &h, &u);
}

/* SCHEDULE */
typedef struct {
  uint64_t arrival, sent, end;
  odu_frame_t *frame;
  int entry, bad, order;
  int sequence; /* SEQ_ID as given, or -1 to number in sending order */
} message_t;

static message_t messages[MAX_MESSAGES];
static int message_count;
static uint8_t next_sequence[3][CQM_ENTRIES];

static void queue_message(uint64_t arrival, const odu_frame_t *frame, int entry, int bad) {
  message_t *m = &messages[message_count];
  if (message_count == MAX_MESSAGES) {
    dpi_error("scenario: more than %d messages", MAX_MESSAGES);
    return;
  }
  m->arrival = arrival;
  m->frame = (odu_frame_t *)malloc(sizeof(odu_frame_t));
  *m->frame = *frame;
  m->entry = entry;
  m->bad = bad;
  m->sequence = -1;
  m->order = message_count++;
}

static int by_arrival(const void *x, const void *y) {
  const message_t *a = (const message_t *)x, *b = (const message_t *)y;
  if (a->arrival != b->arrival) return a->arrival < b->arrival ? -1 : 1;
  return a->order - b->order;
}

/* Sends the queue in arrival order. A frame that finds the MAC busy goes after it, and messages[] keeps
   where each one went until the next call. */
static void send_messages(void) {
  qsort(messages, (size_t)message_count, sizeof(message_t), by_arrival);
  for (int i = 0; i < message_count; i++) {
    message_t *m = &messages[i];
    const uint8_t *e = m->frame->bytes + m->frame->ecpri_offset;
    int plane = e[1] == 0 ? 1 : (e[8] >> 7) ? 0 : 2;
    frame_set_sequence(m->frame, m->sequence >= 0 ? (uint8_t)m->sequence : next_sequence[plane][m->entry]++);
    m->sent = cmd_frame(m->arrival, m->frame, m->bad, 0);
    m->end = m->sent + mac_duration(m->frame->length);
    if (m->end > last_arrival) last_arrival = m->end;
    free(m->frame);
    m->frame = NULL;
  }
}

static void clear_messages(void) { message_count = 0; }

/* Every message of an entry must end 1,024 cycles before a disabling write or start after it */
static void check_clear_of(int entry, uint64_t cycle) {
  uint64_t w = local_of(cycle);
  for (int i = 0; i < message_count; i++) {
    const message_t *m = &messages[i];
    if (m->entry != entry || m->end + CQM_FLUSH_MARGIN + 50 <= w || m->sent > w + 50) continue;
    dpi_error("scenario: message of entry %d at %llu to %llu is too close to the write at %llu", entry,
              (unsigned long long)m->sent, (unsigned long long)m->end, (unsigned long long)w);
  }
}

/* The first cycle from the given one at which no sent message is arriving or settling. A message reserves
   its blocks as it arrives, so BUF_STATUS is only exact between messages. */
static uint64_t quiet_cycle(uint64_t cycle) {
  for (int moved = 1; moved;) {
    uint64_t t = local_of(cycle);
    moved = 0;
    for (int i = 0; i < message_count; i++) {
      if (messages[i].sent > t + 20 || messages[i].end + 600 < t) continue;
      cycle = tb_cycle_of(messages[i].end + 601);
      moved = 1;
    }
  }
  return cycle;
}

/* INTERRUPTS */

/* One cause, already set by cycle c: the pin with its enable clear and set, and the clear by writing 1 */
static uint64_t irq_walk(uint64_t c, int bit) {
  uint32_t mask = 1u << bit;
  cmd_write(c, CQM_REG_IRQ_ENABLE, 0);
  cmd_apb(c + 10, CQM_REG_IRQ_STATUS, 0, 0, mask, APB_MODEL_NONZERO);
  cmd_irq(c + 20, 0);
  cmd_write(c + 30, CQM_REG_IRQ_ENABLE, mask);
  cmd_irq(c + 40, 1);
  cmd_write(c + 50, CQM_REG_IRQ_ENABLE, 0xFFu & ~mask);
  cmd_apb(c + 60, CQM_REG_IRQ_STATUS, 0, 0, mask, APB_BITS_SET);
  cmd_write(c + 70, CQM_REG_IRQ_ENABLE, mask);
  cmd_irq(c + 80, 1);
  cmd_write(c + 90, CQM_REG_IRQ_STATUS, mask);
  cmd_irq(c + 100, 0);
  cmd_apb(c + 110, CQM_REG_IRQ_STATUS, 0, 0, mask, APB_BITS_CLEAR);
  cmd_write(c + 120, CQM_REG_IRQ_ENABLE, 0);
  return c + IRQ_WALK_CYCLES;
}

/* TEST CSR1: EVERY REGISTER OF THE TABLE */

/* Read-write registers without side effects, and values that are legal in each */
static const uint32_t plain_registers[] = {
    CQM_REG_CTRL,         CQM_REG_IRQ_ENABLE,    CQM_REG_MAC_DA_LO,       CQM_REG_MAC_DA_HI,
    CQM_REG_ETHERTYPE,    CQM_REG_VLAN_CTRL,     CQM_REG_VLAN_VID,        CQM_REG_VLAN_VID + 4,
    CQM_REG_VLAN_VID + 8, CQM_REG_VLAN_VID + 12, CQM_REG_EPOCH_LO,        CQM_REG_EPOCH_HI,
    CQM_REG_T2A_MIN_UP,   CQM_REG_T2A_MAX_UP,    CQM_REG_TCP_ADV_DL,      CQM_REG_T2A_MIN_CP_UL,
    CQM_REG_T2A_MAX_CP_UL, CQM_REG_TA3_MIN,      CQM_REG_TA3_MAX,         CQM_REG_MAC_SA_LO,
    CQM_REG_MAC_SA_HI,    CQM_REG_UL_DA_LO,      CQM_REG_UL_DA_HI,        CQM_REG_UL_VLAN,
    CQM_REG_DM_RX_DELAY,  CQM_REG_DM_RESP_COMP_LO, CQM_REG_DM_RESP_COMP_HI, CQM_REG_DM_REQ_COMP_LO,
    CQM_REG_DM_REQ_COMP_HI};

static const uint32_t read_only[] = {CQM_REG_ID,           CQM_REG_STATUS,       CQM_REG_TIME_LO,
                                     CQM_REG_TIME_HI,      CQM_REG_TIME_STEP_LO, CQM_REG_TIME_STEP_HI,
                                     CQM_REG_BUF_STATUS,   CQM_REG_UL_BUF_STATUS, CQM_REG_DL_FLUSH,
                                     CQM_REG_COUNTER,      CQM_REG_COUNTER + 4 * 0x605, CQM_REG_COUNTER + 4 * 2047};

static const uint32_t unmapped[] = {0x000C, 0x0018, 0x001C, 0x0044, 0x0048, 0x004C, 0x0058, 0x005C, 0x009C,
                                    0x00B8, 0x00BC, 0x00D8, 0x00FC, 0x0180, 0x03FC, 0x0700, 0x07FC, 0x1000,
                                    0x1FFC, 0x5000, 0x7FFC, 0x8000, 0xFFFC};

#define COUNT_OF(array) (sizeof(array) / sizeof((array)[0]))

/* Reads every register of the table once */
static uint64_t read_all(uint64_t c) {
  for (unsigned i = 0; i < COUNT_OF(plain_registers); i++, c += ACCESS_GAP) cmd_read(c, plain_registers[i]);
  for (unsigned i = 0; i < COUNT_OF(read_only); i++, c += ACCESS_GAP) cmd_read(c, read_only[i]);
  static const uint32_t others[] = {CQM_REG_IRQ_STATUS, CQM_REG_EAXC_FIELDS, CQM_REG_WIN_CTRL, CQM_REG_UL_MTU,
                                    CQM_REG_DM_START};
  for (unsigned i = 0; i < COUNT_OF(others); i++, c += ACCESS_GAP) cmd_read(c, others[i]);
  for (uint32_t a = CQM_REG_EAXC_DL; a < CQM_REG_EAXC_UL + 0x40; a += 4, c += ACCESS_GAP) cmd_read(c, a);
  for (uint32_t a = CQM_REG_STREAM_DL; a < CQM_REG_STREAM_UL + 0x100; a += 4, c += ACCESS_GAP) cmd_read(c, a);
  for (int i = 0; i < 4; i++, c += 4 * ACCESS_GAP) cmd_read(c, CQM_REG_DM_RESULT + 16 * 255 + 4 * i);
  return c;
}

static void test_reg_map(void) {
  static const uint32_t patterns[4] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au};
  uint64_t c = 4;

  /* Reset values, and every counter */
  c = read_all(c);
  for (int i = 0; i < CQM_COUNTERS; i++, c += 24) cmd_read(c, CQM_REG_COUNTER + 4 * i);

  /* Write and read back, reserved bits reading 0 */
  for (unsigned i = 0; i < COUNT_OF(plain_registers); i++) {
    for (int p = 0; p < 4; p++, c += 2 * ACCESS_GAP) {
      cmd_write(c, plain_registers[i], patterns[p]);
      cmd_read(c + ACCESS_GAP, plain_registers[i]);
    }
  }
  cmd_write(c, CQM_REG_IRQ_STATUS, 0xFFFFFFFFu);
  cmd_read(c + ACCESS_GAP, CQM_REG_IRQ_STATUS);
  c += 2 * ACCESS_GAP;

  /* Indexed registers with legal values, including the reserved bits */
  static const uint32_t entries[] = {0xFF5FFFFFu, 0x00020000u, 0xA5A95A5Au, 0x00140001u};
  for (int n = 0; n < CQM_ENTRIES; n += 5) {
    for (unsigned i = 0; i < COUNT_OF(entries); i++, c += 4 * ACCESS_GAP) {
      uint32_t disabled = entries[i] & ~(1u << 16);
      cmd_write(c, CQM_REG_EAXC_DL + 4 * n, disabled);
      cmd_read(c + ACCESS_GAP, CQM_REG_EAXC_DL + 4 * n);
      cmd_write(c + 2 * ACCESS_GAP, CQM_REG_EAXC_UL + 4 * n, entries[i]);
      cmd_read(c + 3 * ACCESS_GAP, CQM_REG_EAXC_UL + 4 * n);
    }
  }
  static const uint32_t streams[] = {0x7FFFFE00u | 273u, 0x00000003u, 0x0000005Au, 0x8000FE11u, 0x00000111u};
  for (int s = 0; s < CQM_STREAMS; s += 9) {
    if ((s & 3) == 3) continue;
    for (unsigned i = 0; i < COUNT_OF(streams); i++, c += 6 * ACCESS_GAP) {
      /* Downlink streams stay disabled, so no write here starts a flush */
      if (!(streams[i] >> 31)) {
        cmd_write(c, CQM_REG_STREAM_DL + 4 * s, streams[i]);
        cmd_read(c + ACCESS_GAP, CQM_REG_STREAM_DL + 4 * s);
      }
      cmd_write(c + 2 * ACCESS_GAP, CQM_REG_STREAM_UL + 4 * s, streams[i]);
      cmd_read(c + 3 * ACCESS_GAP, CQM_REG_STREAM_UL + 4 * s);
      cmd_write(c + 4 * ACCESS_GAP, CQM_REG_LATENCY_DL + 4 * s, patterns[i % 4] ^ (uint32_t)s);
      cmd_read(c + 5 * ACCESS_GAP, CQM_REG_LATENCY_DL + 4 * s);
    }
  }
  static const uint32_t mtu[] = {255, 256, 9000, 1499, 1500, 9001, 9000, 0xFFFFC000u | 1500, 0x3FFF, 0};
  for (unsigned i = 0; i < COUNT_OF(mtu); i++, c += 2 * ACCESS_GAP) {
    cmd_write(c, CQM_REG_UL_MTU, mtu[i]);
    cmd_read(c + ACCESS_GAP, CQM_REG_UL_MTU);
  }
  static const uint32_t fields[] = {0xFFFF4462u, 0x4444, 0x0F01, 0x6442, 0x3454, 0x0000, 0xFFFFFFFFu, 0x8440};
  for (unsigned i = 0; i < COUNT_OF(fields); i++, c += 2 * ACCESS_GAP) {
    cmd_write(c, CQM_REG_EAXC_FIELDS, fields[i]);
    cmd_read(c + ACCESS_GAP, CQM_REG_EAXC_FIELDS);
  }

  /* Values out of range, at stream codes with mu 3, and entries whose DEF_MU is not in MU_MASK */
  static const struct {
    uint32_t address, data;
  } refused[] = {
      {CQM_REG_STREAM_DL + 4 * 8, 0},           {CQM_REG_STREAM_DL + 4 * 8, 274},
      {CQM_REG_STREAM_DL + 4 * 8, 0x800001FFu}, {CQM_REG_STREAM_UL + 4 * 9, 0x80000000u},
      {CQM_REG_STREAM_UL + 4 * 9, 274},         {CQM_REG_STREAM_DL + 4 * 3, 12},
      {CQM_REG_STREAM_DL + 4 * 63, 1},          {CQM_REG_LATENCY_DL + 4 * 7, 100},
      {CQM_REG_LATENCY_DL + 4 * 63, 0},         {CQM_REG_STREAM_UL + 4 * 11, 1},
      {CQM_REG_EAXC_DL + 4 * 2, 0x00000000u},   {CQM_REG_EAXC_DL + 4 * 2, 0x00310000u},
      {CQM_REG_EAXC_UL + 4 * 3, 0x001A0000u},   {CQM_REG_EAXC_UL + 4 * 3, 0x00350000u},
      {CQM_REG_EAXC_DL + 4 * 15, 0x00270000u},  {CQM_REG_EAXC_UL + 4 * 15, 0x00210000u},
  };
  cmd_write(c, CQM_REG_STREAM_DL + 4 * 8, 100);
  cmd_write(c + ACCESS_GAP, CQM_REG_STREAM_UL + 4 * 9, 100);
  cmd_write(c + 2 * ACCESS_GAP, CQM_REG_EAXC_DL + 4 * 2, 0x00140000u);
  cmd_write(c + 3 * ACCESS_GAP, CQM_REG_EAXC_UL + 4 * 3, 0x00280000u);
  c += 4 * ACCESS_GAP;
  for (unsigned i = 0; i < COUNT_OF(refused); i++, c += 2 * ACCESS_GAP) {
    cmd_write(c, refused[i].address, refused[i].data);
    cmd_read(c + ACCESS_GAP, refused[i].address);
  }

  /* Read-only and unmapped addresses, reads and writes */
  for (unsigned i = 0; i < COUNT_OF(read_only); i++, c += 2 * ACCESS_GAP) {
    cmd_write(c, read_only[i], 0xFFFFFFFFu);
    cmd_read(c + ACCESS_GAP, read_only[i]);
  }
  for (unsigned i = 0; i < COUNT_OF(unmapped); i++, c += 2 * ACCESS_GAP) {
    cmd_write(c, unmapped[i], 0xFFFFFFFFu);
    cmd_read(c + ACCESS_GAP, unmapped[i]);
  }

  /* Partial strobes on read-write, read-only and unmapped addresses */
  static const uint32_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0x8, 0xE};
  static const uint32_t targets[] = {CQM_REG_CTRL, CQM_REG_ETHERTYPE, CQM_REG_LATENCY_DL + 4 * 5,
                                     CQM_REG_EAXC_DL + 4 * 4, CQM_REG_IRQ_STATUS, CQM_REG_ID, 0x0044};
  cmd_write(c, CQM_REG_ETHERTYPE, 0x1234);
  c += ACCESS_GAP;
  for (unsigned t = 0; t < COUNT_OF(targets); t++) {
    for (unsigned i = 0; i < COUNT_OF(strobes); i++, c += 2 * ACCESS_GAP) {
      cmd_apb(c, targets[t], 1, 0x00020000u | 0x5A5A, strobes[i], APB_CHECK);
      cmd_read(c + ACCESS_GAP, targets[t]);
    }
  }

  /* Nothing above wrote where it should not */
  c = read_all(c);

  /* On a timeline: status, buffer, time */
  start_timeline(c + 500);
  c = sc.pps_cycle + 300;
  static const uint32_t timed[] = {CQM_REG_STATUS, CQM_REG_BUF_STATUS, CQM_REG_TIME_LO, CQM_REG_TIME_HI,
                                   CQM_REG_TIME_STEP_LO, CQM_REG_DL_FLUSH, CQM_REG_IRQ_STATUS};
  for (unsigned i = 0; i < COUNT_OF(timed); i++, c += ACCESS_GAP) cmd_read(c, timed[i]);
  cmd_read_counters(c + 100);
}

/* TEST CSR2: AN ACCESS IN THE FIRST CYCLES AFTER EACH RESET */
static void test_reset_access(void) {
  static const int domains[3] = {RESET_RADIO, RESET_MAC, RESET_RADIO | RESET_MAC};
  const int length = 12;
  uint64_t c;

  start_timeline(400);
  c = sc.pps_cycle + 1000;
  for (int d = 0; d < 3; d++) {
    for (int offset = 0; offset < 4; offset++) {
      uint64_t reset = c;
      cmd_write(c - 60, CQM_REG_VLAN_VID + 8, 0x123u + (uint32_t)offset);
      cmd_write(c - 50, CQM_REG_IRQ_ENABLE, 0x41);
      cmd_reset(reset, domains[d], length);

      /* The first access starts offset cycles after the release */
      uint64_t first = reset + length + (uint64_t)offset;
      switch ((d + offset) % 4) {
        case 0:
          cmd_read(first, CQM_REG_VLAN_VID + 8);
          break;
        case 1:
          cmd_write(first, CQM_REG_VLAN_VID + 8, 0xABC);
          break;
        case 2:
          cmd_read(first, CQM_REG_COUNTER + 4 * CQM_GLOBAL(CQM_ABORT));
          break;
        default:
          cmd_write(first, CQM_REG_ID, 0);
          break;
      }
      cmd_read(first, CQM_REG_VLAN_VID + 8);
      cmd_read(first, CQM_REG_ETHERTYPE);
      cmd_read(first, CQM_REG_IRQ_ENABLE);
      cmd_read(first, 0x0044);
      cmd_apb(first, CQM_REG_CTRL, 1, 3, 0x3, APB_CHECK);
      cmd_read(first, CQM_REG_ID);
      c = reset + 3000;
    }
  }

  /* A new alignment after the radio resets */
  start_timeline(c);
  cmd_read(c + 400, CQM_REG_STATUS);
  cmd_read(c + 410, CQM_REG_VLAN_VID + 8);
  cmd_read_counters(c + 2000);
}

/* TEST CSR3: EVERY INTERRUPT CAUSE OF ONE STREAM'S TRAFFIC AND TIME */

/* A 1PPS near the wanted cycle that steps local time by step. With discard set, one release of the
   stream falls between the pulse and the restart, and none near either edge. */
static uint64_t step_pulse(uint64_t wanted, int64_t step, uint64_t latency, int discard) {
  for (uint64_t pulse = wanted;; pulse += 300) {
    uint64_t before = local_of(pulse);
    uint64_t after = local_of(pulse + 1) + (uint64_t)step;
    uint64_t restart = after + CQM_FIRST_RELEASE_GAP;
    int passed = release_30(latency, after + 1000, restart - 1000) != 0;
    if (release_30(latency, before - 2000, before + 2000) || release_30(latency, after - 2000, after + 1000))
      continue;
    if (release_30(latency, restart - 1000, restart + CQM_DERIVE_CYCLES + 1000)) continue;
    if (passed == discard) return pulse;
  }
}

static void pulse_step(uint64_t pulse, int64_t step) {
  uint64_t seconds;
  uint32_t ns;
  uint64_t local = local_of(pulse + 1) + (uint64_t)step;
  cqm_local_to_ptp(local, &seconds, &ns);
  cmd_pps(pulse, seconds, ns);
  sc.t0 = local;
  sc.pps_cycle = pulse;
}

static void test_irq_causes(void) {
  const uint32_t latency = 2000;
  const section_t whole = {1, 0, 24, 7};
  odu_frame_t frame;
  start_timeline(300);
  add_stream(20, 0, 1, 24, latency);
  commit_windows(sc.pps_cycle + 400, default_windows);

  /* IRQ_WIN_SWITCH at the first boundary */
  uint64_t c = tb_cycle_of(plan.boundary) + 500;
  c = irq_walk(c, CQM_IRQ_WIN_SWITCH);

  /* IRQ_WIN_REFUSED from a set whose minimum is above its maximum, then the good set again */
  uint32_t bad[7];
  memcpy(bad, default_windows, sizeof(bad));
  bad[CQM_W_T2A_MIN_UP] = bad[CQM_W_T2A_MAX_UP] + 1;
  commit_windows(c, bad);
  c = irq_walk(c + 200, CQM_IRQ_WIN_REFUSED);
  for (int i = 0; i < 7; i++) cmd_write(c + ACCESS_GAP * i, CQM_REG_T2A_MIN_UP + 4 * i, default_windows[i]);
  c += 100;

  /* IRQ_ABORT from a U-plane frame with a bad FCS, between good ones */
  build_control(&frame, 0, 0, 2, 0, 0, 14, &whole, 1);
  queue_message(air_at(0, 1, 2, 0, 0) - 30000, &frame, 0, 0);
  for (int symbol = 0; symbol < 4; symbol++) {
    build_data(&frame, 0, 0, 2, 0, symbol, &whole, 1, 0x91);
    queue_message(air_at(0, 1, 2, 0, symbol) - 15000, &frame, 0, symbol == 2);
  }
  send_messages();
  c = irq_walk(tb_cycle_of(air_at(0, 1, 2, 0, 4)), CQM_IRQ_ABORT);

  /* IRQ_TIME_STEP and IRQ_REL_MISS from one step forward that passes over a release. IRQ_REL_MISS of a
     passed-over symbol may come up to the count bound after the timeline is valid again, so the walk
     starts after it. */
  uint64_t pulse = step_pulse(c + 20000, 491, latency, 1);
  pulse_step(pulse, 491);
  c = irq_walk(pulse + CQM_DERIVE_CYCLES + CQM_STEP_COUNT_DELAY + 1000, CQM_IRQ_TIME_STEP);
  c = irq_walk(c, CQM_IRQ_REL_MISS);
  cmd_read(c, CQM_REG_TIME_STEP_LO);
  cmd_read(c + ACCESS_GAP, CQM_REG_TIME_STEP_HI);

  /* A step back, which passes over nothing */
  pulse = step_pulse(c + 30000, -983, latency, 0);
  pulse_step(pulse, -983);
  c = irq_walk(pulse + CQM_DERIVE_CYCLES + CQM_STEP_COUNT_DELAY + 1000, CQM_IRQ_TIME_STEP);
  cmd_read(c, CQM_REG_TIME_STEP_LO);
  cmd_read(c + ACCESS_GAP, CQM_REG_TIME_STEP_HI);
  cmd_read_counters(c + 3000);
}

/* TEST CSR4: A CAUSE IN THE SAME CYCLE AS ITS CLEAR STAYS SET */
static void test_irq_same_cycle(void) {
  start_timeline(300);
  uint64_t pulse = sc.pps_cycle + 20000;
  cmd_write(pulse - 100, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_TIME_STEP);

  /* IRQ_TIME_STEP is set 3 cycles after the pulse. Clears with their access phase 2, 3 and 4 cycles after. */
  for (int offset = 2; offset <= 4; offset++) {
    pulse_step(pulse, 100 * offset);
    cmd_write(pulse + (uint64_t)offset - 1, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_TIME_STEP);
    cmd_apb(pulse + 40, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_TIME_STEP,
            offset < 4 ? APB_BITS_SET : APB_BITS_CLEAR);
    cmd_irq(pulse + 50, offset < 4);
    cmd_read(pulse + 60, CQM_REG_TIME_STEP_LO);
    cmd_write(pulse + 70, CQM_REG_IRQ_STATUS, 0xFF);
    cmd_irq(pulse + 90, 0);
    pulse += 20000;
  }
  cmd_read_counters(pulse);
}

/* TESTS CSR5 AND CSR6: THE CAUSES OF A FULL BUFFER AND A FULL INGRESS ON THE TRAFFIC OF EARLIER TESTS */

/* The cycle of the last command so far, from the watchdog that every command pushes out */
static uint64_t last_command(void) { return sc.watchdog - 200000; }

static void test_irq_exhaust(void) {
  run_scenario("exhaust");
  irq_walk(last_command() + 60000, CQM_IRQ_EXHAUST);
}

/* The model cannot say when the ingress cuts a frame, so the pin is checked by the test itself: the first
   cut is read with only IRQ_OVERFLOW enabled, and the bits are held to their cause after traffic. */
static void test_irq_overflow(void) {
  const uint32_t bits = 1u << CQM_IRQ_OVERFLOW | 1u << CQM_IRQ_ABORT;
  run_scenario("overflow_read");
  uint64_t c = last_command() + 60000;
  cmd_apb(c, CQM_REG_IRQ_STATUS, 0, 0, bits, APB_BITS_SET);
  cmd_write(c + 10, CQM_REG_IRQ_ENABLE, 0);
  cmd_irq(c + 20, 0);
  cmd_write(c + 30, CQM_REG_IRQ_STATUS, bits);
  cmd_apb(c + 40, CQM_REG_IRQ_STATUS, 0, 0, bits, APB_BITS_CLEAR);
  cmd_write(c + 50, CQM_REG_IRQ_ENABLE, bits);
  cmd_irq(c + 60, 0);
}

/* TEST CSR7: DISABLING A DOWNLINK STREAM UNDER FULL TRAFFIC, AND ENABLING IT AGAIN */
enum { FLUSH_STREAMS = 6, FLUSH_SLOTS = 4 };

#define CP_LEAD 54067   /* C-plane 110 us ahead of its slot */
#define UP_LEAD 17203   /* U-plane 35 us ahead of its symbol */
#define EARLY_LEAD 44237 /* 90 us, so data of flushed streams is held for several symbols */
#define FLUSH_FIRST_KEPT 300

static uint32_t flush_latency(int n) { return 2000 + 820 * (FLUSH_STREAMS - 1 - n); }

/* C-plane and U-plane of one stream for slot k of the first frame, three sections per message in an order
   that turns with the symbol */
static void flush_traffic(int n, int k, int early, int position) {
  const section_t carrier[3] = {{1, 0, 100, 10 * n + 1}, {2, 100, 100, 10 * n + 2}, {3, 200, 73, 10 * n + 3}};
  odu_frame_t frame;
  int subframe = k / 2, slot = k % 2;
  build_control(&frame, n, 0, subframe, slot, 0, 14, carrier, 3);
  queue_message(air_at(0, 1, subframe, slot, 0) - CP_LEAD + 300 * (uint64_t)n, &frame, n, 0);
  for (int symbol = 0; symbol < 14; symbol++) {
    section_t turned[3];
    for (int i = 0; i < 3; i++) turned[i] = carrier[(i + symbol + n) % 3];
    build_data(&frame, n, 0, subframe, slot, symbol, turned, 3, 0x91);
    uint64_t lead = early ? EARLY_LEAD : UP_LEAD;
    queue_message(air_at(0, 1, subframe, slot, symbol) - lead + 1300 * (uint64_t)position, &frame, n, 0);
  }
}

/* The first enable cycle at or after c whose first release, on the start rule, is clear of the edge */
static uint64_t clear_enable(uint64_t c, uint32_t latency) {
  for (;; c += 200) {
    uint64_t edge = local_of(c + 1) + CQM_FIRST_RELEASE_GAP;
    if (!release_30(latency, edge - 300, edge + 300)) return c;
  }
}

static void test_dl_flush(void) {
  const int flushed = 2;
  const int second = sc.seed % 2 == 0 ? 4 : -1; /* even seeds also disable entry 4 by its EAXC_DL word */
  const uint32_t relatency = 2000 + 820 * FLUSH_STREAMS;
  const uint32_t windows[7] = {20000, 100000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  odu_frame_t frame;

  start_timeline(400);
  for (int n = 0; n < FLUSH_STREAMS; n++) add_stream(20 + 4 * (uint64_t)n, n, 1, 273, flush_latency(n));
  commit_windows(sc.pps_cycle + 400, windows);
  cmd_write(sc.pps_cycle + 600, CQM_REG_IRQ_ENABLE, 1u << CQM_IRQ_FLUSH_DONE);

  /* Every stream, every symbol of four slots from the first switched one. Flushed streams send their data
     early. */
  for (int k = 1; k <= FLUSH_SLOTS; k++) {
    int late_position = 0, early_position = 0;
    for (int n = 0; n < FLUSH_STREAMS; n++) {
      int early = n == flushed || n == second;
      flush_traffic(n, k, early, early ? early_position++ : late_position++);
    }
  }

  /* The flushed stream keeps symbol 6 of slot 1, released just after the write, and loses symbol 7 on.
     An on-time C-plane message for it after the write counts CORRUPT. */
  uint64_t w = tb_cycle_of(air_at(0, 1, 0, 1, 6) - flush_latency(flushed) - FLUSH_FIRST_KEPT);
  const section_t late_section = {9, 0, 50, 90};
  build_control(&frame, flushed, 0, 0, 1, 8, 1, &late_section, 1);
  queue_message(local_of(w) + 5000, &frame, flushed, 0);
  send_messages();
  check_clear_of(flushed, w);

  /* Guarded writes while every stream runs */
  uint64_t c = w - 20000;
  cmd_write(c, CQM_REG_LATENCY_DL + 4 * 1, 1234);
  cmd_read(c + 10, CQM_REG_LATENCY_DL + 4 * 1);
  cmd_write(c + 20, CQM_REG_STREAM_DL + 4 * 1, 100u | 1u << 31);
  cmd_read(c + 30, CQM_REG_STREAM_DL + 4 * 1);
  cmd_write(c + 40, CQM_REG_STREAM_DL + 4 * 1, 273u | 1u << 31);
  cmd_write(c + 50, CQM_REG_EAXC_DL, plan.entry[0]);
  cmd_read(c + 60, CQM_REG_DL_FLUSH);
  cmd_read(quiet_cycle(w - 6000), CQM_REG_BUF_STATUS);

  /* The disabling write, then enables refused while BUSY is certain */
  cmd_write(w - 1, CQM_REG_STREAM_DL + 4 * (flushed << 2 | 1), 273);
  cmd_apb(w + 3, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
  cmd_write(w + 20, CQM_REG_STREAM_DL + 4 * (flushed << 2 | 1), 273u | 1u << 31);
  cmd_write(w + 40, CQM_REG_STREAM_DL + 4 * 1, 273u | 1u << 31);
  cmd_write(w + 60, CQM_REG_EAXC_DL, plan.entry[0]);
  cmd_write(w + 80, CQM_REG_EAXC_DL + 4 * 7, (uint32_t)(EAXC_FIRST + 7) | 1u << 17);
  cmd_read(w + 100, CQM_REG_STREAM_DL + 4 * (flushed << 2 | 1));
  cmd_irq(w + 120, 0);
  cmd_read(quiet_cycle(w + 8000), CQM_REG_BUF_STATUS);

  /* The latency of a disabled stream may be written while BUSY is set */
  cmd_write(w + 2000, CQM_REG_LATENCY_DL + 4 * (flushed << 2 | 1), relatency);
  cmd_read(w + 2010, CQM_REG_LATENCY_DL + 4 * (flushed << 2 | 1));

  /* A second flush while the first runs, by the entry's enable. Its stream's latency stays guarded. */
  uint64_t last_write = w;
  if (second >= 0) {
    uint64_t w2 = w + 3000;
    for (;; w2 += 50) {
      int clear = 1;
      uint64_t local = local_of(w2);
      for (int i = 0; i < message_count; i++)
        if (messages[i].entry == second && messages[i].end + CQM_FLUSH_MARGIN + 50 > local &&
            messages[i].sent <= local + 50)
          clear = 0;
      if (clear && release_30(flush_latency(second), local + 100, local + CQM_FLUSH_KEEP - 100)) break;
    }
    cmd_write(w2 - 1, CQM_REG_EAXC_DL + 4 * second, plan.entry[second] & ~(1u << 16));
    cmd_apb(w2 + 20, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
    cmd_write(w2 + 40, CQM_REG_LATENCY_DL + 4 * (second << 2 | 1), relatency);
    cmd_write(w2 + 60, CQM_REG_EAXC_DL + 4 * second, plan.entry[second]);
    check_clear_of(second, w2);
    last_write = w2;
  }

  /* Done within the bound: BUSY clear, IRQ_FLUSH_DONE set and its pin, mask and clear */
  uint64_t done = last_write + CQM_FLUSH_DONE_BOUND + 200;
  cmd_read(done, CQM_REG_DL_FLUSH);
  cmd_irq(done + 10, 1);
  c = irq_walk(done + 20, CQM_IRQ_FLUSH_DONE);
  cmd_read(quiet_cycle(last_write + CQM_FLUSH_CREDIT_DELAY + 3000), CQM_REG_BUF_STATUS);

  /* Enabled again with the new latency, clear of the start rule's edge */
  uint64_t enable = clear_enable(c + 200, relatency);
  cmd_write(enable, CQM_REG_STREAM_DL + 4 * (flushed << 2 | 1), 273u | 1u << 31);
  cmd_read(enable + 10, CQM_REG_STREAM_DL + 4 * (flushed << 2 | 1));
  if (second >= 0) {
    uint64_t again = clear_enable(enable + 100, flush_latency(second));
    cmd_write(again, CQM_REG_EAXC_DL + 4 * second, plan.entry[second]);
  }

  /* Every credit returned or timed out, and every counter */
  uint64_t end = air_at(0, 1, (FLUSH_SLOTS + 1) / 2, (FLUSH_SLOTS + 1) % 2, 0);
  finish(end + 10000);
  cmd_apb(tb_cycle_of(end + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT) + 60000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF,
          APB_BITS_CLEAR);
}

/* TEST CSR8: A SWITCH TO A LATER LATE EDGE WITH MESSAGES IN FLIGHT AT THE BOUNDARY */

/* Commits a set whose U-plane edges are given in cycles, each written as the smallest ns giving it */
static void commit_edges(uint64_t c, uint64_t min_up, uint64_t max_up, uint64_t tcp) {
  uint32_t ns[7];
  memcpy(ns, default_windows, sizeof(ns));
  ns[CQM_W_T2A_MIN_UP] = (uint32_t)first_ns_above(min_up - 1);
  ns[CQM_W_T2A_MAX_UP] = (uint32_t)first_ns_above(max_up - 1);
  ns[CQM_W_TCP_ADV_DL] = (uint32_t)first_ns_above(tcp - 1);
  commit_windows(c, ns);
}

static void test_win_switch_late(void) {
  const int carrier = 24;
  const int in_flight_cplane = sc.seed % 2 == 0; /* even seeds put a C-plane message across the boundary */
  const section_t whole = {3, 0, carrier, 30}, quarter[3] = {{3, 0, 4, 30}, {3, 4, 4, 30}, {3, 8, 4, 30}};
  const section_t halves[2] = {{8, 0, 12, 80}, {7, 12, 12, 70}};
  odu_frame_t frame;

  start_timeline(300);

  /* Frames of four and of all uncompressed PRBs, and a one-section C-plane message */
  build_data(&frame, 0, 1, 0, 0, 1, quarter, 1, 0x00);
  const uint64_t data_frame = mac_duration(frame.length);
  build_data(&frame, 0, 1, 0, 0, 1, &whole, 1, 0x00);
  const uint64_t whole_frame = mac_duration(frame.length);
  build_control(&frame, 0, 1, 0, 0, 2, 1, halves, 1);
  const uint64_t control_frame = mac_duration(frame.length);

  /* Set B puts the late edge of symbol 1 of the next frame on the second of three data frames sent from
     one cycle before the boundary, and set A 1,000 cycles earlier. Tcp_adv_dl puts the late C-plane edge
     of symbol 2 under B on the second of two C-plane frames sent the same way. */
  uint64_t next = plan.boundary + CQM_CYCLES_PER_FRAME;
  uint64_t late_b = air_at(1, 1, 0, 0, 1) - (next - 1 + data_frame);
  uint64_t late_a = late_b + 1000;
  uint64_t tcp = air_at(1, 1, 0, 0, 2) - late_b - (next - 1 + control_frame);
  uint64_t early_a = 100000, early_b = 98000;
  commit_edges(sc.pps_cycle + 400, late_a, early_a, tcp);

  /* Local time steps to just before the next boundary, where the stream starts and set B is committed.
     The stream is enabled only after the step, which would otherwise pass over a frame of symbols. */
  pulse_step(tb_cycle_of(plan.boundary) + 20000, (int64_t)(next - 200000 - local_of(tb_cycle_of(plan.boundary) + 20001)));
  uint64_t enable = clear_enable(tb_cycle_of(next - 200000) + 1000, 2000);
  add_stream(enable - 1, 0, 1, carrier, 2000);
  commit_edges(enable + 2000, late_b, early_b, tcp);
  cmd_read(tb_cycle_of(next) - 100, CQM_REG_STATUS);
  cmd_read(tb_cycle_of(next) + 300, CQM_REG_WIN_CTRL);

  /* Slot 0 of the next frame, sent under set A. An in-flight C-plane test leaves symbol 2 to it. */
  if (in_flight_cplane) {
    build_control(&frame, 0, 1, 0, 0, 0, 2, &whole, 1);
    queue_message(next - 70000, &frame, 0, 0);
    build_control(&frame, 0, 1, 0, 0, 3, 11, &whole, 1);
    queue_message(next - 60000, &frame, 0, 0);
  } else {
    build_control(&frame, 0, 1, 0, 0, 0, 14, &whole, 1);
    queue_message(next - 70000, &frame, 0, 0);
  }

  /* Symbol 0 on the late edge of A, the last message judged by A */
  build_data(&frame, 0, 1, 0, 0, 0, &whole, 1, 0x00);
  queue_message(air_at(1, 1, 0, 0, 0) - late_a, &frame, 0, 0);

  if (in_flight_cplane) {
    /* Late under A, whose edge it is judged by although it ends under B, then on the edge of B */
    build_control(&frame, 0, 1, 0, 0, 2, 1, &halves[1], 1);
    queue_message(next - 1, &frame, 0, 0);
    build_control(&frame, 0, 1, 0, 0, 2, 1, &halves[0], 1);
    queue_message(next - 1 + control_frame, &frame, 0, 0);
    build_data(&frame, 0, 1, 0, 0, 2, halves, 2, 0x00);
    queue_message(air_at(1, 1, 0, 0, 2) - late_b, &frame, 0, 0);
  } else {
    /* Late under A although it ends under B, on the edge of B, and one cycle past it */
    for (int i = 0; i < 3; i++) {
      build_data(&frame, 0, 1, 0, 0, 1, &quarter[i], 1, 0x00);
      queue_message(next - 1 + (uint64_t)i * data_frame, &frame, 0, 0);
    }
    build_data(&frame, 0, 1, 0, 0, 2, &whole, 1, 0x00);
    queue_message(air_at(1, 1, 0, 0, 2) - late_b, &frame, 0, 0);
  }

  /* The rest of the slot on the late edge of B, after that of A, so the rows must still be live */
  for (int symbol = 3; symbol < 14; symbol++) {
    build_data(&frame, 0, 1, 0, 0, symbol, &whole, 1, 0x00);
    queue_message(air_at(1, 1, 0, 0, symbol) - late_b + (symbol == 13), &frame, 0, 0);
  }
  build_data(&frame, 0, 1, 0, 0, 13, &whole, 1, 0x00);
  queue_message(air_at(1, 1, 0, 0, 13) - late_b - whole_frame - 10, &frame, 0, 0);

  /* Slot 1 under B: the early edges of B and of A */
  const section_t second = {4, 0, carrier, 40};
  build_control(&frame, 0, 1, 0, 1, 0, 14, &second, 1);
  queue_message(air_at(1, 1, 0, 1, 0) - 100000, &frame, 0, 0);
  build_data(&frame, 0, 1, 0, 1, 5, &second, 1, 0x00);
  queue_message(air_at(1, 1, 0, 1, 5) - early_b, &frame, 0, 0);
  build_data(&frame, 0, 1, 0, 1, 6, &second, 1, 0x00);
  queue_message(air_at(1, 1, 0, 1, 6) - early_a, &frame, 0, 0);
  build_data(&frame, 0, 1, 0, 1, 7, &second, 1, 0x00);
  queue_message(air_at(1, 1, 0, 1, 7) - early_b - 1, &frame, 0, 0);
  send_messages();
  for (int i = 0; i < message_count; i++)
    if (messages[i].sent != messages[i].arrival)
      dpi_error("scenario: message %d moved from %llu to %llu", i, (unsigned long long)messages[i].arrival,
                (unsigned long long)messages[i].sent);
  finish(air_at(1, 1, 0, 1, 13) + 10000);
}

/* TEST CSR9: SEQ_ID OF BOTH C-PLANES PER DU_PORT */
static void test_seq_planes(void) {
  static const int values[] = {10, 11, 12, 15, 13, 11, 200, 16, 17, 14, 18, 50, 51, 52, 20, 53, 21, 90, 91, 92};
  const section_t one = {1, 0, 12, 1};
  odu_frame_t frame;
  start_timeline(300);
  cmd_write(20, CQM_REG_EAXC_FIELDS, 0x4462);
  add_stream(30, 0, 1, 12, 2000);
  cmd_write(40, CQM_REG_EAXC_UL, entry_word(0, 2, 1));
  commit_windows(sc.pps_cycle + 400, default_windows);

  /* Messages for a slot two frames ahead are early and only their SEQ_ID counts. Each plane and DU_port
     has a state of its own, so the same values go to both planes and two ports. */
  uint64_t t = plan.boundary + 20000;
  for (int plane = 0; plane < 2; plane++) {
    control_direction = plane == 0;
    for (int port = 0; port < 2; port++) {
      du_port = port * 3;
      for (unsigned i = 0; i < COUNT_OF(values); i++) {
        if (port && i % 4 == 3) continue;
        build_control(&frame, 0, 2, 1, 0, 0, 1, &one, 1);
        queue_message(t, &frame, 0, 0);
        messages[message_count - 1].sequence = (values[i] + 7 * port) & 0xFF;
        t += 400;
      }
    }
  }
  control_direction = 1;
  du_port = 0;
  send_messages();
  finish(t + 1000);
}

/* TEST CSR10: GUARDED STREAM WRITES, AND ENABLES AGAINST THE WINDOW SETS */

/* Whether a release of a stream of numerology mu falls in [low, high) within the first three frames */
static int release_in(int mu, uint64_t latency, uint64_t low, uint64_t high) {
  for (int frames = 0; frames < 3; frames++)
    for (int subframe = 0; subframe < 10; subframe++)
      for (int n = 0; n < (14 << mu); n++) {
        uint64_t release = air_at(frames, mu, subframe, n / 14, n % 14) - latency;
        if (release >= low && release < high) return 1;
      }
  return 0;
}

/* The first enable cycle at or after c whose first release is clear of the start rule's edge for every
   stream given */
static uint64_t clear_enable_all(uint64_t c, const int *mu, const uint32_t *latency, int count) {
  for (;; c += 100) {
    uint64_t edge = local_of(c + 1) + CQM_FIRST_RELEASE_GAP;
    int clear = 1;
    for (int i = 0; i < count; i++)
      if (release_in(mu[i], latency[i], edge - 300, edge + 300)) clear = 0;
    if (clear) return c;
  }
}

/* The first write cycle at or after c whose stream keeps a symbol released 300 to 480 cycles after it, so
   BUSY is certain for the accesses that follow */
static uint64_t kept_release_after(uint64_t c, int mu, uint32_t latency) {
  for (;; c += 20) {
    uint64_t w = local_of(c + 1);
    if (release_in(mu, latency, w + 300, w + 480)) return c;
  }
}

static uint64_t refused(uint64_t c, uint32_t address, uint32_t data) {
  cmd_apb(c, address, 1, data, 0xF, APB_REFUSED);
  cmd_read(c + ACCESS_GAP, address);
  return c + 2 * ACCESS_GAP;
}

static uint64_t taken(uint64_t c, uint32_t address, uint32_t data) {
  cmd_apb(c, address, 1, data, 0xF, APB_TAKEN);
  cmd_read(c + ACCESS_GAP, address);
  return c + 2 * ACCESS_GAP;
}

static void test_flush_guards(void) {
  const uint32_t set_a[7] = {10000, 260000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  const uint32_t set_b[7] = {20000, 100000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  const uint32_t one = entry_word(1, 2, 1), one_low = entry_word(1, 3, 1), one_high = entry_word(1, 6, 1);
  const uint32_t one_all = entry_word(1, 7, 1);
  const uint32_t on = 1u << 31;
  const int mu_low[1] = {0}, mu_all[4] = {0, 1, 2, 1};
  const uint32_t latency_low[1] = {2300}, latency_all[4] = {2300, 2200, 1500, 2000};

  /* Entry 0 runs mu 1, entry 1 runs mu 1 with the enables of its mu 0 and mu 2 streams already set */
  start_timeline(400);
  add_stream(20, 0, 1, 24, 2000);
  cmd_write(40, CQM_REG_EAXC_DL + 4, one);
  cmd_write(42, CQM_REG_LATENCY_DL + 4 * 5, 2200);
  cmd_write(44, CQM_REG_STREAM_DL + 4 * 5, 12 | on);
  cmd_write(46, CQM_REG_LATENCY_DL + 4 * 6, 1500);
  cmd_write(48, CQM_REG_STREAM_DL + 4 * 6, 12 | on);
  cmd_write(50, CQM_REG_LATENCY_DL + 4 * 4, 3000);
  cmd_write(52, CQM_REG_STREAM_DL + 4 * 4, 12 | on);
  commit_windows(sc.pps_cycle + 400, set_a);

  /* Set A pending: its T2a_max_up is too long for mu 2, and its T2a_min_up too short for latency 3000 */
  uint64_t c = sc.pps_cycle + 700;
  c = refused(c, CQM_REG_EAXC_DL + 4, one_high);
  c = refused(c, CQM_REG_EAXC_DL + 4, one_low);
  c = refused(c, CQM_REG_LATENCY_DL + 4 * 4, 2300);
  c = taken(c, CQM_REG_STREAM_DL + 4 * 4, 12);
  c = taken(c, CQM_REG_LATENCY_DL + 4 * 4, 2300);
  c = taken(c, CQM_REG_STREAM_DL + 4 * 4, 12 | on);
  c = clear_enable_all(c, mu_low, latency_low, 1);
  c = taken(c, CQM_REG_EAXC_DL + 4, one_low);

  /* Set A active: mu 2 still refused, and the carrier and latency of a running stream */
  c = tb_cycle_of(plan.boundary) + 1000;
  c = refused(c, CQM_REG_EAXC_DL + 4, one_all);
  c = refused(c, CQM_REG_STREAM_DL + 4 * 1, 100 | on);
  c = refused(c, CQM_REG_STREAM_DL + 4 * 1, 100);
  c = refused(c, CQM_REG_LATENCY_DL + 4 * 1, 1234);

  /* Set B allows mu 2, but while it is pending the active set still refuses it */
  commit_windows(c, set_b);
  c = refused(c + 7 * ACCESS_GAP + 200, CQM_REG_EAXC_DL + 4, one_all);
  cmd_read(c, CQM_REG_WIN_CTRL);

  /* A flush by the MU_MASK bit of mu 0, and the writes BUSY refuses and those it does not */
  c = kept_release_after(c + 2000, 0, 2300);
  cmd_apb(c, CQM_REG_EAXC_DL + 4, 1, one, 0xF, APB_TAKEN);
  cmd_apb(c + 10, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
  c += 20;
  c = refused(c, CQM_REG_STREAM_DL + 4 * 4, 100 | on);
  c = refused(c, CQM_REG_STREAM_DL + 4 * 8, 50);
  c = taken(c, CQM_REG_STREAM_DL + 4 * 4, 12 | on);
  c = refused(c, CQM_REG_EAXC_DL + 4, one_low);
  c = taken(c, CQM_REG_EAXC_DL, plan.entry[0] | 0x91u << 24);
  c = taken(c, CQM_REG_STREAM_DL + 4 * 1, 24);
  c = refused(c, CQM_REG_STREAM_DL + 4 * 1, 24 | on);
  cmd_write(c, CQM_REG_EAXC_DL + 4, one & ~(1u << 16));
  uint64_t last_write = c;

  /* BUSY falls within the bound, and carriers may change again */
  c = last_write + CQM_FLUSH_DONE_BOUND + 200;
  cmd_read(c, CQM_REG_DL_FLUSH);
  cmd_read(c + 10, CQM_REG_IRQ_STATUS);
  c = taken(c + 20, CQM_REG_STREAM_DL + 4 * 1, 100);
  c = taken(c, CQM_REG_STREAM_DL + 4 * 1, 24);

  /* Local time steps to just before the next boundary, with no stream running, and set B takes effect */
  uint64_t next = plan.boundary + CQM_CYCLES_PER_FRAME;
  uint64_t pulse = c + 2000;
  pulse_step(pulse, (int64_t)(next - 30000 - local_of(pulse + 1)));
  c = tb_cycle_of(next) + 1000;
  cmd_read(c, CQM_REG_WIN_CTRL);

  /* Every stream of entry 1, mu 2 included, and entry 0 again */
  c = clear_enable_all(c + 20, mu_all, latency_all, 4);
  c = taken(c, CQM_REG_EAXC_DL + 4, one_all);
  cmd_apb(c, CQM_REG_STREAM_DL + 4 * 1, 1, 24 | on, 0xF, APB_TAKEN);
  cmd_read(c + 200, CQM_REG_STATUS);
  finish(local_of(c) + 90000);
}

/* TEST CSR11: TWO DISABLING WRITES AROUND A BACKWARD TOD STEP */
#define STEP_BACK 4000
#define STEP_AFTER_WRITE 1100
#define SECOND_AFTER_STEP 1600
#define HELD_LEAD 97000 /* held data is sent this far ahead of its symbol, inside the 200 us window */

static uint32_t step_latency(int n) { return n == 0 ? 2000 : n == 1 ? 2600 : 2900; }
static int step_prbs(int n) { return n == 1 ? 100 : 24; }

/* C-plane of an entry from symbol n (30 kHz) to the end of its slot, near its early edge */
static void step_control(int entry, int n) {
  const section_t whole = {1, 0, step_prbs(entry), 10 + entry};
  odu_frame_t frame;
  build_control(&frame, entry, 0, (n / 28) % 10, (n / 14) % 2, n % 14, 14 - n % 14, &whole, 1);
  queue_message(air_30(n) - 105000, &frame, entry, 0);
}

static void step_data(int entry, int n, uint64_t arrival, int bad) {
  const section_t whole = {1, 0, step_prbs(entry), 10 + entry};
  odu_frame_t frame;
  build_data(&frame, entry, 0, (n / 28) % 10, (n / 14) % 2, n % 14, &whole, 1, 0x00);
  queue_message(arrival, &frame, entry, bad);
}

/* The step leaves no release of the running streams near the pulse or before the restart, which comes
   296 cycles after the pulse's local time */
static int step_clear(uint64_t old_local) {
  for (int n = 1; n < 3; n++)
    if (release_30(step_latency(n), old_local - 1000, old_local + 1500)) return 0;
  return 1;
}

static void test_flush_step(void) {
  const uint32_t windows[7] = {20000, 200000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  int held[2][8], held_count[2] = {0, 0};

  start_timeline(400);
  for (int n = 0; n < 3; n++) add_stream(20 + 4 * (uint64_t)n, n, 1, step_prbs(n), step_latency(n));
  commit_windows(sc.pps_cycle + 400, windows);

  /* W1 keeps a symbol of entry 0 released 300 to 480 cycles after it, and the pulse after it is clear */
  uint64_t w1 = tb_cycle_of(plan.boundary + 300000);
  for (;; w1 += 20) {
    uint64_t x = local_of(w1 + 1);
    if (release_30(step_latency(0), x + 300, x + 480) && step_clear(local_of(w1 + STEP_AFTER_WRITE))) break;
  }
  uint64_t x = local_of(w1 + 1);
  uint64_t pulse = w1 + STEP_AFTER_WRITE;
  uint64_t old_local = local_of(pulse);

  /* Held data of entries 0 and 1 for the symbols each flush drops, sent before either write */
  for (int n = 0; n < 560; n++) {
    uint64_t air = air_30(n);
    if (air > x + HELD_LEAD - 3000) break;
    for (int entry = 0; entry < 2; entry++) {
      uint64_t dropped_from = entry == 0 ? x + CQM_FLUSH_KEEP + 200 : old_local + 200;
      if (air - step_latency(entry) < dropped_from || held_count[entry] == 8) continue;
      if (n % 14 == 0 || held_count[entry] == 0) step_control(entry, n);
      held[entry][held_count[entry]++] = n;
    }
  }
  for (int entry = 0; entry < 2; entry++)
    for (int i = 0; i + (entry == 1) < held_count[entry]; i++) {
      int n = held[entry][i];
      step_data(entry, n, air_30(n) - HELD_LEAD, 0);
    }

  /* Entry 2 judges a fragment after the due time that W2 alone would give, and after the shared one. Its
     C-plane goes before the step. */
  uint64_t judged[2] = {x + 15250, x + CQM_FLUSH_CREDIT_DELAY + 2000};
  int judged_symbol[2];
  for (int i = 0, n = 0; i < 2; i++, n++) {
    while (air_30(n) < judged[i] + 12000) n++;
    judged_symbol[i] = n;
    if (i == 0 || n / 14 != judged_symbol[0] / 14) step_control(2, n);
  }
  send_messages();
  check_clear_of(0, w1);
  cmd_read(quiet_cycle(w1 - 2000), CQM_REG_BUF_STATUS);

  /* W1 by STREAM_DL, the step back, and W2 by the entry's enable */
  cmd_write(w1, CQM_REG_STREAM_DL + 4 * 1, 24);
  cmd_apb(w1 + 20, CQM_REG_DL_FLUSH, 0, 0, 1, APB_MODEL_NONZERO);
  pulse_step(pulse, -STEP_BACK);
  sc.mac_free = 0;
  clear_messages();
  uint64_t w2 = pulse + SECOND_AFTER_STEP;
  uint64_t y = local_of(w2 + 1);

  /* A message of entry 1 that starts before W2 and ends bad after it, for a symbol without held data */
  int orphan = held[1][held_count[1] - 1];
  step_data(1, orphan, y - 300, 1);
  cmd_write(w2, CQM_REG_EAXC_DL + 4, plan.entry[1] & ~(1u << 16));

  for (int i = 0; i < 2; i++) step_data(2, judged_symbol[i], judged[i], 0);
  send_messages();
  for (int i = 0; i < message_count; i++)
    if (messages[i].sent != messages[i].arrival)
      dpi_error("scenario: message %d moved from %llu to %llu", i, (unsigned long long)messages[i].arrival,
                (unsigned long long)messages[i].sent);
  if (y >= x || y + CQM_FLUSH_CREDIT_DELAY + 100 > judged[0])
    dpi_error("scenario: W2 at %llu does not fall due before W1 at %llu", (unsigned long long)y,
              (unsigned long long)x);
  cmd_read(quiet_cycle(tb_cycle_of(judged[0] + 100)), CQM_REG_BUF_STATUS);
  cmd_read(quiet_cycle(tb_cycle_of(judged[1] + 100)), CQM_REG_BUF_STATUS);

  /* Held traffic, one abort, and every block back once the credits time out */
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, 1, CQM_ONTIME), (uint32_t)held_count[0], (uint32_t)held_count[0]);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, 5, CQM_ONTIME), (uint32_t)held_count[1] - 1, (uint32_t)held_count[1] - 1);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, 9, CQM_ONTIME), 2, 2);
  cmd_target(CQM_GLOBAL(CQM_ABORT), 1, 1);
  uint64_t end = judged[1] + 60000;
  finish(end);
  cmd_apb(tb_cycle_of(end + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT) + 2000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF,
          APB_BITS_CLEAR);
}

/* TEST CSR12: A FLUSH BY EAXC_DL ON A MIXED ENTRY WHILE ANOTHER STREAM SENDS BACK TO BACK */
#define ENTRY_HELD_LEAD 97000
#define BURST_SYMBOLS 6
#define BURST_START 15000 /* ahead of the burst's first symbol */

static uint32_t entry_latency(int mu) { return 3400 - 200 * (uint32_t)mu; }

static void build_control3(odu_frame_t *frame, int entry, int mu, int subframe, int slot, int start_symbol,
                           const section_t *section) {
  odu_header_t h = message_header(2, entry);
  odu_cplane_t c;
  memset(&c, 0, sizeof(c));
  c.direction = 1;
  c.frame = (uint8_t)FIRST_FRAME;
  c.subframe = (uint8_t)subframe;
  c.slot = (uint8_t)slot;
  c.start_symbol = (uint8_t)start_symbol;
  c.section_type = 3;
  c.comp_hdr = 0x91;
  c.frame_structure = (uint8_t)(0xC0 | mu);
  c.num_sections = 1;
  c.section[0].id = (uint16_t)section->id;
  c.section[0].start_prb = (uint16_t)section->start_prb;
  c.section[0].num_prb = (uint8_t)section->num_prb;
  c.section[0].re_mask = 0xFFF;
  c.section[0].num_symbol = (uint8_t)(14 - start_symbol);
  c.section[0].beam = (uint16_t)section->beam;
  odu_begin(frame, &h);
  odu_add_cplane(frame, &c);
  odu_finish(frame, &h);
}

/* No release of a flushed stream within 60 cycles of the kept limit of a write at w */
static int keep_edge_clear(uint64_t w, const int *mu, int count) {
  for (int i = 0; i < count; i++) {
    uint64_t edge = w + CQM_FLUSH_KEEP;
    if (release_in(mu[i], entry_latency(mu[i]), edge - 60, edge + 60)) return 0;
  }
  return 1;
}

/* Both halves of the 273-PRB carrier of entry 1 for the 30 kHz symbols first to first + count - 1, sent
   back to back from start */
static void burst(int first, int count, uint64_t start) {
  const section_t whole = {1, 0, 273, 50}, half[2] = {{1, 0, 137, 50}, {1, 137, 136, 50}};
  odu_frame_t frame;
  for (int n = first; n < first + count; n++) {
    if (n == first || n % 14 == 0) {
      build_control(&frame, 1, 0, (n / 28) % 10, (n / 14) % 2, n % 14, 14 - n % 14, &whole, 1);
      queue_message(air_30(n) - 105000, &frame, 1, 0);
    }
    for (int i = 0; i < 2; i++) {
      build_data(&frame, 1, 0, (n / 28) % 10, (n / 14) % 2, n % 14, &half[i], 1, 0x00);
      queue_message(start, &frame, 1, 0);
    }
  }
}

static void test_flush_mixed(void) {
  const uint32_t windows[7] = {20000, 200000, 25000, NS_T2A_MIN_CP_UL, NS_T2A_MAX_CP_UL, NS_TA3_MIN, NS_TA3_MAX};
  const int first_burst = 18, second_burst = first_burst + BURST_SYMBOLS;
  const int mu_high[1] = {2}, mu_low[2] = {0, 1};
  odu_frame_t frame;
  int held = 0;

  start_timeline(400);
  plan.entry[0] = entry_word(0, 7, 1);
  cmd_write(20, CQM_REG_EAXC_DL, plan.entry[0]);
  for (int mu = 0; mu < 3; mu++) {
    cmd_write(22 + 4 * (uint64_t)mu, CQM_REG_LATENCY_DL + 4 * mu, entry_latency(mu));
    cmd_write(24 + 4 * (uint64_t)mu, CQM_REG_STREAM_DL + 4 * mu, 24u | 1u << 31);
  }
  add_stream(40, 1, 1, 273, 2000);
  commit_windows(sc.pps_cycle + 400, windows);

  /* W1 clears the MU_MASK bit of mu 2 three frames into the first burst, W2 the entry's enable in the
     second */
  uint64_t start1 = air_30(first_burst) - BURST_START, start2 = air_30(second_burst) - BURST_START;
  uint64_t w1 = tb_cycle_of(start1 + 3000), w2 = tb_cycle_of(start2 + 3000);
  while (!keep_edge_clear(local_of(w1 + 1), mu_high, 1)) w1 += 20;
  while (!keep_edge_clear(local_of(w2 + 1), mu_low, 2)) w2 += 20;
  uint64_t x = local_of(w1 + 1);

  /* Held data of every numerology of entry 0, one section per numerology, sent before the first burst,
     after it, and up to the second */
  uint64_t burst_end = start1 + 14000, cutoff = start2 - 1000;
  for (int mu = 0; mu < 3; mu++) {
    const section_t own = {20 + mu, 0, 24, 20 + mu};
    for (int subframe = 0; subframe < 10; subframe++) {
      for (int n = 0, opened = 0; n < (14 << mu); n++) {
        uint64_t air = air_at(0, mu, subframe, n / 14, n % 14);
        uint64_t control = air - 105000, data = air - ENTRY_HELD_LEAD;
        if (control > start1 - 1500 && control < burst_end) control = burst_end;
        if (data > start1 - 1500 && data < burst_end) data = burst_end;
        if (air < x + 4000 || data > cutoff || ((!opened || n % 14 == 0) && control > cutoff)) continue;
        if (!opened || n % 14 == 0) {
          build_control3(&frame, 0, mu, subframe, n / 14, n % 14, &own);
          queue_message(control, &frame, 0, 0);
          opened = 1;
        }
        build_data(&frame, 0, 0, subframe, n / 14, n % 14, &own, 1, 0x91);
        queue_message(data, &frame, 0, 0);
        held++;
      }
    }
  }
  burst(first_burst, BURST_SYMBOLS, start1);
  burst(second_burst, BURST_SYMBOLS, start2);
  send_messages();
  check_clear_of(0, w1);
  check_clear_of(0, w2);
  cmd_read(quiet_cycle(tb_cycle_of(start1) - 3000), CQM_REG_BUF_STATUS);

  cmd_apb(w1, CQM_REG_EAXC_DL, 1, entry_word(0, 3, 1), 0xF, APB_TAKEN);
  cmd_read(quiet_cycle(w1 + 100), CQM_REG_BUF_STATUS);
  cmd_apb(w2, CQM_REG_EAXC_DL, 1, entry_word(0, 3, 1) & ~(1u << 16), 0xF, APB_TAKEN);
  cmd_read(quiet_cycle(w2 + 100), CQM_REG_BUF_STATUS);
  cmd_read(w2 + CQM_FLUSH_DONE_BOUND + 200, CQM_REG_DL_FLUSH);
  cmd_read(quiet_cycle(w2 + CQM_FLUSH_CREDIT_DELAY + 3000), CQM_REG_BUF_STATUS);

  /* Traffic of both entries, and no frame cut */
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, 5, CQM_ONTIME), 4 * BURST_SYMBOLS, 4 * BURST_SYMBOLS);
  for (int mu = 0; mu < 3; mu++) cmd_target(CQM_COUNTER(CQM_PLANE_DLU, mu, CQM_ONTIME), 1, (uint32_t)held);
  cmd_target(CQM_GLOBAL(CQM_OVERFLOW), 0, 0);
  finish(air_30(second_burst + BURST_SYMBOLS) + 20000);
  fprintf(stdout, "scenario: %d held messages of entry 0, W1 at %llu, W2 at %llu\n", held,
          (unsigned long long)x, (unsigned long long)local_of(w2 + 1));
}

/* TEST LIST */
static const test_case_t csr_tests[] = {
    {"reg_map", test_reg_map},
    {"reset_access", test_reset_access},
    {"irq_causes", test_irq_causes},
    {"irq_same_cycle", test_irq_same_cycle},
    {"irq_exhaust", test_irq_exhaust},
    {"irq_overflow", test_irq_overflow},
    {"dl_flush", test_dl_flush},
    {"win_switch_late", test_win_switch_late},
    {"seq_planes", test_seq_planes},
    {"flush_guards", test_flush_guards},
    {"flush_step", test_flush_step},
    {"flush_mixed", test_flush_mixed},
};

int run_scenario_csr(const char *name) {
  memset(&plan, 0, sizeof(plan));
  memset(next_sequence, 0, sizeof(next_sequence));
  clear_messages();
  control_direction = 1;
  du_port = 0;
  return run_named(csr_tests, COUNT_OF(csr_tests), name);
}
