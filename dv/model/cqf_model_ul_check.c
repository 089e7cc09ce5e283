#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_model.h"
#include "cqf_odu.h"

static int failures;

#define EXPECT(what, got, want)                                                         \
  do {                                                                                  \
    unsigned long long g_ = (unsigned long long)(got), w_ = (unsigned long long)(want); \
    if (g_ != w_) {                                                                     \
      failures++;                                                                       \
      printf("FAIL %s: got %llu (0x%llx), want %llu (0x%llx)\n", what, g_, g_, w_, w_); \
    }                                                                                   \
  } while (0)

#define EAXC 0x0211
#define DA 0x020000AABBCCull
#define START 1000000000ull /* local time of the alignment */
#define STREAM 1            /* entry 0, 30 kHz */

static FILE *pcap, *belief;
static uint64_t epoch;
static uint8_t seq_id, egress_seq_id;

static int wr(uint32_t address, uint32_t data) { return cqm_apb(address, 1, data, 0xF, START, 1).slverr; }

/* Entries 0 to entries - 1 with one stream of 273 PRBs each, windows in effect from the first frame
   boundary. Streams are enabled before the commit, because an uplink enable is refused while a commit is
   checked. */
static void configure_entries(int up_comp, uint32_t mtu, int entries, uint32_t ta3_max) {
  cqm_reset();
  cqm_align(START);
  epoch = START - 1000;
  wr(CQM_REG_EPOCH_LO, (uint32_t)epoch);
  wr(CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32));
  wr(CQM_REG_MAC_DA_LO, (uint32_t)DA);
  wr(CQM_REG_MAC_DA_HI, (uint32_t)(DA >> 32));
  wr(CQM_REG_MAC_SA_LO, 0x33445566);
  wr(CQM_REG_MAC_SA_HI, 0x0211);
  wr(CQM_REG_UL_DA_LO, 0x778899AA);
  wr(CQM_REG_UL_DA_HI, 0x02BB);
  EXPECT("UL_MTU write", wr(CQM_REG_UL_MTU, mtu), 0);
  for (int n = 0; n < entries; n++) {
    wr(CQM_REG_EAXC_UL + 4 * (uint32_t)n, (uint32_t)(EAXC + n) | 1u << 16 | 2u << 17 | 1u << 20 | (uint32_t)up_comp << 22);
    wr(CQM_REG_STREAM_UL + 4 * (uint32_t)(n << 2 | 1), 273u | 1u << 31);
  }
  wr(CQM_REG_T2A_MIN_UP, 10000);
  wr(CQM_REG_T2A_MAX_UP, 50000);
  wr(CQM_REG_T2A_MIN_CP_UL, 10000);
  wr(CQM_REG_T2A_MAX_CP_UL, 50000);
  wr(CQM_REG_TA3_MIN, 20000);
  wr(CQM_REG_TA3_MAX, ta3_max);
  wr(CQM_REG_WIN_CTRL, 1);
  seq_id = 0;
  egress_seq_id = 0;
}

static void configure(int up_comp, uint32_t mtu) { configure_entries(up_comp, mtu, 1, 40000); }

static uint64_t air_of(int symbol) { return cqm_air_time(1, 1, 1, symbol); }

static void cplane_lead(int symbol, uint8_t comp, int id, int start_prb, int num_prb, uint64_t lead) {
  odu_header_t h = {0};
  odu_cplane_t c;
  odu_frame_t frame;
  h.destination = DA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.message_type = 2;
  h.eaxc = EAXC;
  h.e_bit = 1;
  h.seq_id = seq_id++;
  memset(&c, 0, sizeof(c));
  c.frame = 1;
  c.subframe = 1;
  c.start_symbol = (uint8_t)symbol;
  c.section_type = 1;
  c.comp_hdr = comp;
  c.num_sections = 1;
  c.section[0].id = (uint16_t)id;
  c.section[0].start_prb = (uint16_t)start_prb;
  c.section[0].num_prb = (uint8_t)(num_prb > 255 ? 0 : num_prb);
  c.section[0].re_mask = 0xFFF;
  c.section[0].num_symbol = 1;
  odu_begin(&frame, &h);
  odu_add_cplane(&frame, &c);
  odu_finish(&frame, &h);
  cqm_frame(frame.bytes, frame.length, air_of(symbol) - lead, 1);
}

static void cplane(int symbol, uint8_t comp, int id, int start_prb, int num_prb) {
  cplane_lead(symbol, comp, id, start_prb, num_prb, 15000);
}

static int capture_job(int symbol, int first, int count, int skip_from, int skip_count) {
  static cqm_capture_t c;
  uint32_t state = 99u + (uint32_t)symbol;
  memset(&c, 0, sizeof(c));
  c.stream = STREAM;
  c.frame = 1;
  c.subframe = 1;
  c.symbol = symbol;
  for (int prb = first; prb < first + count; prb++) {
    if (prb >= skip_from && prb < skip_from + skip_count) continue;
    c.prb[c.prbs] = (int16_t)prb;
    for (int v = 0; v < 24; v++) c.iq[c.prbs][v] = (int16_t)odu_random(&state);
    c.prbs++;
  }
  int job = cqm_ul_capture_start(&c, air_of(symbol) + 1000);
  cqm_ul_capture_end(job, air_of(symbol) + 2000);
  return job;
}

static void capture(int symbol, int first, int count, int skip_from, int skip_count) {
  capture_job(symbol, first, count, skip_from, skip_count);
}

/* Takes every packet of the stream's head job, checks the section sizes and writes them to the pcap */
static void drain(const char *what, int packets, const int *sections, const int *nums) {
  static cqm_packet_t packet, taken;
  char why[512], label[128];
  int k = 0, section = 0;
  while (cqm_ul_peek(STREAM, &packet)) {
    uint8_t *b = packet.bytes;
    int at = 26;
    int up_comp = (cqm_apb(CQM_REG_EAXC_UL, 0, 0, 0, START, 1).value >> 22) & 1;
    int count = 0;
    int size = (b[16] << 8) | b[17];
    while (at < 14 + 4 + size) {
      int num = b[at + 3], prb_bytes = b[at + 4] == 0x00 && up_comp ? 48 : 0;
      if (!prb_bytes) prb_bytes = (up_comp ? b[at + 4] >> 4 : 9) * 3 + 1;
      int carried = num ? num : 273 - (((b[at + 1] & 3) << 8) | b[at + 2]);
      snprintf(label, sizeof(label), "%s packet %d section %d numPrbu", what, k, count);
      if (section < 64) EXPECT(label, num, nums[section]);
      section++;
      at += 4 + 2 * up_comp + carried * prb_bytes;
      count++;
    }
    snprintf(label, sizeof(label), "%s packet %d sections", what, k);
    EXPECT(label, count, sections[k]);
    snprintf(label, sizeof(label), "%s packet %d ends at the payload", what, k);
    EXPECT(label, at, 14 + 4 + size);
    snprintf(label, sizeof(label), "%s packet %d length", what, k);
    EXPECT(label, packet.length, at < 60 ? 60 : at);
    EXPECT("SEQ_ID", b[20], egress_seq_id);
    egress_seq_id++;
    int result = cqm_ul_take(packet.bytes, packet.length, packet.eligible, 0, &taken, why, sizeof(why));
    if (result) printf("FAIL %s: %s\n", what, why);
    failures += result != 0;
    odu_frame_t frame;
    frame.length = packet.length;
    memcpy(frame.bytes, packet.bytes, (size_t)packet.length);
    odu_pcap_write(pcap, &frame, 0);
    fprintf(belief, "%s\n", packet.belief);
    k++;
  }
  snprintf(label, sizeof(label), "%s packets", what);
  EXPECT(label, k, packets);
}

/* CAPTURE BUFFER */
#define BUFFER_STREAMS 5
#define FILL_STREAMS 4
#define WIDE_TA3_MAX 400000 /* ns, so no credit of slot 0 is due before symbol 11 */

static uint8_t entry_seq_id[BUFFER_STREAMS];

static void configure_buffer(void) {
  configure_entries(1, 9000, BUFFER_STREAMS, WIDE_TA3_MAX);
  for (int n = 0; n < BUFFER_STREAMS; n++) entry_seq_id[n] = 0;
}

static void cplane_entry(int entry, int symbol) {
  odu_header_t h = {0};
  odu_cplane_t c;
  odu_frame_t frame;
  h.destination = DA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.message_type = 2;
  h.eaxc = (uint16_t)(EAXC + entry);
  h.e_bit = 1;
  h.seq_id = entry_seq_id[entry]++;
  memset(&c, 0, sizeof(c));
  c.frame = 1;
  c.subframe = 1;
  c.start_symbol = (uint8_t)symbol;
  c.section_type = 1;
  c.comp_hdr = 0x00;
  c.num_sections = 1;
  c.section[0].id = (uint16_t)(10 + symbol);
  c.section[0].num_prb = 0;
  c.section[0].re_mask = 0xFFF;
  c.section[0].num_symbol = 1;
  odu_begin(&frame, &h);
  odu_add_cplane(&frame, &c);
  odu_finish(&frame, &h);
  cqm_frame(frame.bytes, frame.length, air_of(symbol) - 15000 + 100 * (uint64_t)entry, 1);
}

/* Runs of PRBs given as first and count pairs, taken at air + 1,000 plus the given offset */
static int capture_runs(int entry, int symbol, uint64_t offset, const int *runs, int count) {
  static cqm_capture_t c;
  uint32_t state = 7u + (uint32_t)symbol;
  memset(&c, 0, sizeof(c));
  c.stream = entry << 2 | 1;
  c.frame = 1;
  c.subframe = 1;
  c.symbol = symbol;
  for (int r = 0; r < count; r++)
    for (int prb = runs[2 * r]; prb < runs[2 * r] + runs[2 * r + 1]; prb++) {
      c.prb[c.prbs] = (int16_t)prb;
      for (int v = 0; v < 24; v++) c.iq[c.prbs][v] = (int16_t)odu_random(&state);
      c.prbs++;
    }
  uint64_t a = air_of(symbol) + 1000 + offset;
  int job = cqm_ul_capture_start(&c, a);
  cqm_ul_capture_end(job, a + 900);
  return job;
}

static void expect_blocks(const char *what, uint64_t t, uint32_t in_use, uint32_t peak) {
  uint32_t low, high, peak_low, peak_high;
  char label[128];
  cqm_ul_buf_bounds(t, 64, &low, &high, &peak_low, &peak_high);
  snprintf(label, sizeof(label), "%s blocks in use, low", what);
  EXPECT(label, low, in_use);
  snprintf(label, sizeof(label), "%s blocks in use, high", what);
  EXPECT(label, high, in_use);
  snprintf(label, sizeof(label), "%s peak", what);
  EXPECT(label, peak_low, peak);
  EXPECT(label, peak_high, peak);
}

static uint32_t exhaust(void) { return cqm_counter(CQM_GLOBAL(CQM_UL_EXHAUST)); }

static void check_capture_buffer(void) {
  static cqm_packet_t packet;
  const int whole[2] = {0, 273};
  const int blocks = (273 * 48 + 63) / 64; /* 205 per uncompressed symbol */
  char why[256];

  /* 24 whole symbols fit in 5,120 blocks, the 25th is refused whole */
  configure_buffer();
  for (int symbol = 0; symbol < 14; symbol++)
    for (int n = 0; n < FILL_STREAMS; n++) cplane_entry(n, symbol);
  cplane_entry(FILL_STREAMS, 6);
  for (int symbol = 0; symbol < 6; symbol++)
    for (int n = 0; n < FILL_STREAMS; n++) capture_runs(n, symbol, 1000 * (uint64_t)n, whole, 1);
  expect_blocks("24 symbols", air_of(6), 24 * blocks, 24 * blocks);
  EXPECT("24 symbols UL_EXHAUST", exhaust(), 0);
  EXPECT("refused symbol makes no job", capture_runs(0, 6, 0, whole, 1), -1);
  EXPECT("refused symbol UL_EXHAUST", exhaust(), 1);

  /* Of two fragments, the small one fits and the large one is refused. The packet holds PRBs 0 to 2 alone. */
  const int two[4] = {0, 3, 10, 263};
  int job = capture_runs(FILL_STREAMS, 6, 1000, two, 2);
  EXPECT("partly refused symbol makes a job", job >= 0, 1);
  EXPECT("partly refused UL_EXHAUST", exhaust(), 2);
  expect_blocks("partly refused", air_of(6) + 4000, 24 * blocks + 3, 24 * blocks + 3);
  EXPECT("partly refused packet", cqm_ul_peek(FILL_STREAMS << 2 | 1, &packet), 1);
  EXPECT("partly refused packet length", packet.length, 26 + 6 + 3 * 48);
  EXPECT("partly refused startPrbu", ((packet.bytes[27] & 3) << 8) | packet.bytes[28], 0);
  EXPECT("partly refused numPrbu", packet.bytes[29], 3);

  /* Slot 0's credits are due from air + 204,800 cycles, so at symbol 12 those of symbol 0 leave */
  capture_runs(2, 12, 0, two, 1);
  expect_blocks("symbol 0 returned", air_of(12) + 5000, 20 * blocks + 6, 24 * blocks + 3);

  /* With no capture, every credit has left 65,536 cycles after the last is due */
  uint64_t quiet = air_of(12) + cqm_ns_to_cycles(WIDE_TA3_MAX) + 8192 + 65536 + 64;
  expect_blocks("timed out", quiet, 0, 24 * blocks + 3);
  EXPECT("open outcomes", cqm_ul_open_outcomes(why, sizeof(why)), 0);

  /* 66 one-PRB runs of one symbol: the 65th and 66th fragments are refused by the context's 64 */
  configure_buffer();
  cplane_entry(0, 3);
  int sparse[132];
  for (int k = 0; k < 66; k++) {
    sparse[2 * k] = 2 * k;
    sparse[2 * k + 1] = 1;
  }
  job = capture_runs(0, 3, 0, sparse, 66);
  EXPECT("65 fragments make a job", job >= 0, 1);
  EXPECT("65th fragment UL_EXHAUST", exhaust(), 2);
  expect_blocks("65th fragment", air_of(3) + 5000, 64, 64);
}

int main(int argc, char **argv) {
  const char *path = argc > 1 ? argv[1] : "cqf_model_ul_check.pcap";
  char name[600];
  pcap = odu_pcap_open(path);
  snprintf(name, sizeof(name), "%s.json", path);
  belief = fopen(name, "w");
  if (!pcap || !belief) return 1;

  /* 273 PRBs at 11 bits, UP_COMP and MTU 9,000: 255 and 9 PRBs fill 9,000 bytes exactly, then 9 */
  configure(1, 9000);
  cplane(2, 0xB1, 1, 0, 273);
  capture(2, 0, 273, 0, 0);
  drain("11-bit MTU 9000", 2, (const int[]){2, 1}, (const int[]){255, 9, 9});

  /* The whole carrier at 9 bits fits in one packet and goes as numPrbu 0 */
  cplane(3, 0x91, 2, 0, 273);
  capture(3, 0, 273, 0, 0);
  drain("9-bit whole carrier", 1, (const int[]){1}, (const int[]){0});

  /* PRB 5 to the carrier's end (numPrbc 0) fits one packet in two section headers */
  cplane(4, 0x91, 3, 5, 268);
  capture(4, 0, 273, 0, 0);
  drain("9-bit from PRB 5", 1, (const int[]){2}, (const int[]){255, 13});

  /* Two runs of one section, uncompressed, are two fragments in one packet */
  cplane(5, 0x00, 4, 0, 20);
  capture(5, 0, 20, 8, 4);
  drain("two fragments", 1, (const int[]){2}, (const int[]){8, 8});

  /* At MTU 1,500: 43 PRBs of 11 bits per packet */
  configure(1, 1500);
  cplane(2, 0xB1, 1, 0, 273);
  capture(2, 0, 273, 0, 0);
  drain("11-bit MTU 1500", 7, (const int[]){1, 1, 1, 1, 1, 1, 1}, (const int[]){43, 43, 43, 43, 43, 43, 15});

  /* One PRB at 9 bits without UP_COMP is padded to 60 bytes */
  configure(0, 1500);
  cplane(6, 0x91, 5, 100, 1);
  capture(6, 100, 1, 0, 0);
  drain("padded", 1, (const int[]){1}, (const int[]){1});

  /* Clearing the entry's enable ends its rows, so the same PRBs are stored again once it is back */
  configure(0, 1500);
  cplane(7, 0x91, 6, 0, 12);
  uint32_t entry = cqm_apb(CQM_REG_EAXC_UL, 0, 0, 0, START, 1).value;
  uint64_t toggle = air_of(7) - 14000;
  EXPECT("EAXC_UL disable", cqm_apb(CQM_REG_EAXC_UL, 1, entry & ~(1u << 16), 0xF, toggle, 1).slverr, 0);
  EXPECT("EAXC_UL enable", cqm_apb(CQM_REG_EAXC_UL, 1, entry, 0xF, toggle + 100, 1).slverr, 0);
  cplane_lead(7, 0x91, 7, 0, 12, 13000);
  EXPECT("overlap after re-enable", cqm_counter(CQM_GLOBAL(CQM_ROW_OVERLAP)), 0);
  EXPECT("sections after re-enable", cqm_counter(CQM_GLOBAL(CQM_UL_SECTION)), 2);

  /* UL_MTU range */
  EXPECT("UL_MTU 255", wr(CQM_REG_UL_MTU, 255), 1);
  EXPECT("UL_MTU 9001", wr(CQM_REG_UL_MTU, 9001), 1);
  EXPECT("UL_MTU 9000", wr(CQM_REG_UL_MTU, 9000), 0);
  EXPECT("UL_MTU 1499", wr(CQM_REG_UL_MTU, 1499), 1);
  EXPECT("UL_MTU kept", cqm_apb(CQM_REG_UL_MTU, 0, 0, 0, START, 1).value, 9000);
  EXPECT("UL_MTU 1500", wr(CQM_REG_UL_MTU, 1500), 0);
  EXPECT("UL_MTU taken", cqm_apb(CQM_REG_UL_MTU, 0, 0, 0, START, 1).value, 1500);

  /* C-plane stored in the 1,024 cycles after an epoch write counts and queues its command, but leaves its
     row not live, so the capture finds no section. The same slot's C-plane after that time makes it live. */
  configure(0, 1500);
  uint64_t write = air_of(9) - 6300;
  cqm_apb(CQM_REG_EPOCH_LO, 1, (uint32_t)epoch, 0xF, write - 20, 1);
  cqm_apb(CQM_REG_EPOCH_HI, 1, (uint32_t)(epoch >> 32), 0xF, write, 1);
  cplane_lead(9, 0x91, 8, 0, 12, 6000);
  cplane_lead(10, 0x91, 9, 0, 12, air_of(10) - (write + 1500));
  EXPECT("epoch: sections counted", cqm_counter(CQM_GLOBAL(CQM_UL_SECTION)), 2);
  EXPECT("epoch: commands queued", cqm_ulcmd_pending(), 2);
  EXPECT("epoch: row stored just after the write not live", capture_job(9, 0, 12, 0, 0), -1);
  EXPECT("epoch: row stored later live", capture_job(10, 0, 12, 0, 0) >= 0, 1);
  check_capture_buffer();

  fclose(pcap);
  fclose(belief);
  snprintf(name, sizeof(name), "%s.prefs", path);
  FILE *prefs = fopen(name, "w");
  if (!prefs) return 1;
  fprintf(prefs, "oran_fh_cus.oran.ud_comp_hdr_up:TRUE\noran_fh_cus.oran.rbs_in_uplane_section:273\n");
  fclose(prefs);
  printf("%s: %d failures\n", argv[0], failures);
  return failures != 0;
}
