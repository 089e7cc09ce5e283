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

/* One stream of 273 PRBs, windows in effect from the first frame boundary */
static void configure(int up_comp, uint32_t mtu) {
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
  wr(CQM_REG_EAXC_UL, EAXC | 1u << 16 | 2u << 17 | 1u << 20 | (uint32_t)up_comp << 22);
  wr(CQM_REG_STREAM_UL + 4 * STREAM, 273u | 1u << 31);
  wr(CQM_REG_T2A_MIN_UP, 10000);
  wr(CQM_REG_T2A_MAX_UP, 50000);
  wr(CQM_REG_T2A_MIN_CP_UL, 10000);
  wr(CQM_REG_T2A_MAX_CP_UL, 50000);
  wr(CQM_REG_TA3_MIN, 20000);
  wr(CQM_REG_TA3_MAX, 40000);
  wr(CQM_REG_WIN_CTRL, 1);
  seq_id = 0;
  egress_seq_id = 0;
}

static uint64_t air_of(int symbol) { return cqm_air_time(1, 1, 1, symbol); }

static void cplane(int symbol, uint8_t comp, int id, int start_prb, int num_prb) {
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
  cqm_frame(frame.bytes, frame.length, air_of(symbol) - 15000, 1);
}

static void capture(int symbol, int first, int count, int skip_from, int skip_count) {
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

  /* UL_MTU range */
  EXPECT("UL_MTU 255", wr(CQM_REG_UL_MTU, 255), 1);
  EXPECT("UL_MTU 9001", wr(CQM_REG_UL_MTU, 9001), 1);
  EXPECT("UL_MTU kept", cqm_apb(CQM_REG_UL_MTU, 0, 0, 0, START, 1).value, 1500);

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
