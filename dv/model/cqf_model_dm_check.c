#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_model.h"
#include "cqf_odu.h"

#define OWN 0x020000AABBCCull
#define PEER 0x02DDEEFF0022ull

static int failures;
static FILE *pcap, *beliefs;

static void expect_int(const char *what, long long got, long long want) {
  if (got == want) return;
  failures++;
  printf("FAIL %s: %lld, expected %lld\n", what, got, want);
}

static void write_reg(uint32_t address, uint32_t data, uint64_t t) {
  cqm_access_t r = cqm_apb(address, 1, data, 0xF, t, 1);
  expect_int("write accepted", r.slverr, 0);
}

static uint32_t read_reg(uint32_t address, uint64_t t) { return cqm_apb(address, 0, 0, 0, t, 1).value; }

static void put(uint8_t *out, int *at, uint64_t value, int bytes) {
  for (int i = bytes - 1; i >= 0; i--) out[(*at)++] = (uint8_t)(value >> (8 * i));
}

/* A padded delay frame as the specification lays it out */
static uint32_t tag; /* 802.1Q tag of the frames built, 0 for none */

static int delay_frame(uint8_t *b, uint64_t destination, uint64_t source, int id, int action, uint64_t seconds,
                       uint32_t ns, uint64_t compensation) {
  int at = 0;
  memset(b, 0, 64);
  put(b, &at, destination, 6);
  put(b, &at, source, 6);
  if (tag) put(b, &at, 0x81000000u | tag, 4);
  put(b, &at, 0xAEFE, 2);
  put(b, &at, 0x10050014, 4);
  put(b, &at, (uint64_t)id, 1);
  put(b, &at, (uint64_t)action, 1);
  put(b, &at, seconds, 6);
  put(b, &at, ns, 4);
  put(b, &at, compensation, 8);
  return 60;
}

/* A frame the model takes goes to the pcap with the fields the model expects tshark to decode */
static int take(const uint8_t *b, uint64_t presented, cqm_packet_t *packet) {
  char why[512];
  odu_frame_t frame;
  int length = 60;
  int result = cqm_dm_take(b, length, presented, presented + 10, 0, packet, why, sizeof(why));
  if (result) {
    printf("  model: %s\n", why);
    return result;
  }
  memset(&frame, 0, sizeof(frame));
  memcpy(frame.bytes, b, (size_t)length);
  frame.length = length;
  odu_pcap_write(pcap, &frame, presented);
  fprintf(beliefs, "%s\n", packet->belief);
  return result;
}

int main(int argc, char **argv) {
  static uint8_t frame[64];
  static cqm_packet_t packet;
  const char *path = argc > 1 ? argv[1] : "cqf_model_dm_check.pcap";
  char name[600];
  pcap = odu_pcap_open(path);
  snprintf(name, sizeof(name), "%s.json", path);
  beliefs = fopen(name, "w");
  snprintf(name, sizeof(name), "%s.prefs", path);
  fclose(fopen(name, "w"));
  if (!pcap || !beliefs) return 1;
  cqm_reset();
  write_reg(CQM_REG_MAC_DA_LO, (uint32_t)OWN, 10);
  write_reg(CQM_REG_MAC_DA_HI, (uint32_t)(OWN >> 32), 11);
  write_reg(CQM_REG_MAC_SA_LO, (uint32_t)OWN, 12);
  write_reg(CQM_REG_MAC_SA_HI, (uint32_t)(OWN >> 32), 13);
  write_reg(CQM_REG_UL_DA_LO, (uint32_t)PEER, 14);
  write_reg(CQM_REG_UL_DA_HI, (uint32_t)(PEER >> 32), 15);
  write_reg(CQM_REG_DM_RX_DELAY, 700, 16);
  write_reg(CQM_REG_DM_RESP_COMP_LO, 0x38000, 17);
  write_reg(CQM_REG_DM_REQ_COMP_LO, 0x14000, 18);

  /* Responder: 1000.999999800 + 700 ns carries into second 1001 */
  delay_frame(frame, OWN, PEER, 4, 0, 0, 0, 0);
  cqm_dm_sof(1000, 999999800u);
  cqm_frame(frame, 60, 1000, 1);
  expect_int("DM_RX", cqm_counter(CQM_GLOBAL(CQM_DM_RX)), 1);
  delay_frame(frame, PEER, OWN, 4, 2, 1001, 500, 0x38000);
  expect_int("Response with carry", take(frame, 2000, &packet), 0);
  write_reg(CQM_REG_DM_RX_DELAY, (uint32_t)-1000, 2100);
  write_reg(CQM_REG_DM_RESP_COMP_LO, (uint32_t)-0x18000, 2101);
  write_reg(CQM_REG_DM_RESP_COMP_HI, 0xFFFFFFFFu, 2102);
  write_reg(CQM_REG_UL_VLAN, 1u << 16 | 5u << 13 | 0x123, 2103);
  delay_frame(frame, OWN, PEER, 5, 1, 0, 0, 0);
  cqm_dm_sof(1001, 300);
  cqm_frame(frame, 60, 2200, 1);
  tag = 0xA123;
  delay_frame(frame, PEER, OWN, 5, 2, 1000, 999999300u, (uint64_t)-0x18000);
  expect_int("tagged Response with borrow", take(frame, 2300, &packet), 0);
  printf("a Response sent twice, which the model must refuse:\n");
  expect_int("Response sent twice", take(frame, 2400, &packet), 1);
  tag = 0;
  write_reg(CQM_REG_UL_VLAN, 0, 2401);

  /* Malformed: action 6, nanoseconds 10^9 */
  delay_frame(frame, OWN, PEER, 6, 6, 0, 0, 0);
  cqm_frame(frame, 60, 2500, 1);
  delay_frame(frame, OWN, PEER, 6, 0, 0, 1000000000u, 0);
  cqm_frame(frame, 60, 2600, 1);
  expect_int("DELAY_DROP", cqm_counter(CQM_GLOBAL(CQM_DELAY_DROP)), 2);

  /* One step: a start at 10,000 launches at 15,360 (10 x 1,536), so t1 is 31,250 ns */
  write_reg(CQM_REG_DM_START, 9, 10000);
  delay_frame(frame, PEER, OWN, 9, 0, 0, 31250, 0x14000);
  printf("a launch 65 cycles late, which the model must flag:\n");
  expect_int("one-step Request late", take(frame, 15360 + 65, &packet), 0);
  expect_int("late launch flagged", cqm_dm_finish(0) > 0, 1);
  cqm_reset();
  write_reg(CQM_REG_MAC_SA_LO, (uint32_t)OWN, 10);
  write_reg(CQM_REG_MAC_SA_HI, (uint32_t)(OWN >> 32), 11);
  write_reg(CQM_REG_UL_DA_LO, (uint32_t)PEER, 12);
  write_reg(CQM_REG_UL_DA_HI, (uint32_t)(PEER >> 32), 13);
  write_reg(CQM_REG_MAC_DA_LO, (uint32_t)OWN, 14);
  write_reg(CQM_REG_MAC_DA_HI, (uint32_t)(OWN >> 32), 15);
  write_reg(CQM_REG_DM_REQ_COMP_LO, 0x14000, 16);
  int errors = cqm_dm_finish(0);
  write_reg(CQM_REG_DM_START, 9, 10000);
  delay_frame(frame, PEER, OWN, 9, 0, 0, 31250, 0x14000);
  expect_int("one-step Request", take(frame, 15372, &packet), 0);
  expect_int("no model error", cqm_dm_finish(0) - errors, 0);

  /* Delay: t2 - t1 = 10,000 ns less 0.5 ns and 1.25 ns of compensation, floored */
  cqm_dm_sent(&packet, 0, 31260, 18000);
  delay_frame(frame, OWN, PEER, 9, 2, 0, 41260, 0x8000);
  cqm_dm_sof(0, 46250);
  cqm_frame(frame, 60, 23000, 1);
  expect_int("DM_RESULT last", (int32_t)read_reg(CQM_REG_DM_RESULT + 16 * 9, 30000), 9998);
  expect_int("DM_RESULT count", read_reg(CQM_REG_DM_RESULT + 16 * 9 + 12, 30001), 1);
  cqm_frame(frame, 60, 31000, 1);
  expect_int("DM_UNMATCHED", cqm_counter(CQM_GLOBAL(CQM_DM_UNMATCHED)), 0);
  expect_int("DM_UNMATCHED after", (read_reg(CQM_REG_ID, 33000), cqm_counter(CQM_GLOBAL(CQM_DM_UNMATCHED))), 1);
  expect_int("DM_TX", cqm_counter(CQM_GLOBAL(CQM_DM_TX)), 1);

  /* Two step: the Follow_Up carries the egress timestamp and DM_REQ_COMP */
  write_reg(CQM_REG_DM_START, 0x100 | 77, 40000);
  delay_frame(frame, PEER, OWN, 77, 1, 0, 0, 0);
  expect_int("two-step Request", take(frame, 40100, &packet), 0);
  cqm_dm_sent(&packet, 0, 81600, 41000);
  delay_frame(frame, PEER, OWN, 77, 5, 0, 81600, 0x14000);
  expect_int("Follow_Up", take(frame, 41100, &packet), 0);
  expect_int("PSLVERR on a result word", cqm_apb(CQM_REG_DM_RESULT + 4, 1, 0, 0xF, 42000, 1).slverr, 1);

  /* Spacing: starts at 50,000 and 51,000 launch at 55,296 (36 x 1,536) and 11 steps later at 72,192 */
  write_reg(CQM_REG_DM_START, 20, 50000);
  write_reg(CQM_REG_DM_START, 21, 51000);
  delay_frame(frame, PEER, OWN, 20, 0, 0, 112500, 0x14000);
  expect_int("first spaced Request", take(frame, 55300, &packet), 0);
  cqm_dm_sent(&packet, 0, 112500, 56000);

  /* A Response before the timestamp is kept and judged when it comes */
  delay_frame(frame, PEER, OWN, 21, 0, 0, 146875, 0x14000);
  expect_int("second spaced Request", take(frame, 72200, &packet), 0);
  delay_frame(frame, OWN, PEER, 21, 2, 0, 150875, 0);
  cqm_dm_sof(0, 147500);
  cqm_frame(frame, 60, 72300, 1);
  expect_int("kept, no count yet", read_reg(CQM_REG_DM_RESULT + 16 * 21 + 12, 73400), 0);
  cqm_dm_sent(&packet, 0, 146875, 73500);
  expect_int("kept Response judged", (int32_t)read_reg(CQM_REG_DM_RESULT + 16 * 21, 80000), 3998);

  /* A Response that entered before its Request left counts DM_UNMATCHED */
  delay_frame(frame, OWN, PEER, 20, 2, 0, 150000, 0);
  cqm_dm_sof(0, 100000);
  cqm_frame(frame, 60, 80100, 1);
  read_reg(CQM_REG_ID, 81200);
  expect_int("Response before t1", cqm_counter(CQM_GLOBAL(CQM_DM_UNMATCHED)), 2);
  expect_int("all sent", cqm_dm_finish(90000) - errors, 0);

  /* A Response stamped before t1 counts DM_UNMATCHED and the id goes on waiting */
  write_reg(CQM_REG_DM_START, 22, 100000);
  delay_frame(frame, PEER, OWN, 22, 0, 0, 212500, 0x14000);
  expect_int("Request at 104,448", take(frame, 104460, &packet), 0);
  cqm_dm_sent(&packet, 0, 212510, 105000);
  delay_frame(frame, OWN, PEER, 22, 2, 0, 212000, 0);
  cqm_dm_sof(0, 220000);
  cqm_frame(frame, 60, 105500, 1);
  read_reg(CQM_REG_ID, 106700);
  expect_int("t2 before t1", cqm_counter(CQM_GLOBAL(CQM_DM_UNMATCHED)), 3);
  delay_frame(frame, OWN, PEER, 22, 2, 0, 222510, 0);
  cqm_dm_sof(0, 221000);
  cqm_frame(frame, 60, 106800, 1);
  expect_int("still waiting after t2 before t1", (int32_t)read_reg(CQM_REG_DM_RESULT + 16 * 22, 108000), 9998);

  /* A second Response before the timestamp replaces the kept one */
  write_reg(CQM_REG_DM_START, 23, 110000);
  delay_frame(frame, PEER, OWN, 23, 0, 0, 246875, 0x14000);
  expect_int("Request spaced to 121,344", take(frame, 121350, &packet), 0);
  delay_frame(frame, OWN, PEER, 23, 2, 0, 250000, 0);
  cqm_dm_sof(0, 247500);
  cqm_frame(frame, 60, 121500, 1);
  delay_frame(frame, OWN, PEER, 23, 2, 0, 251000, 0);
  cqm_dm_sof(0, 248500);
  cqm_frame(frame, 60, 122000, 1);
  cqm_dm_sent(&packet, 0, 246880, 122500);
  expect_int("replaced Response", cqm_counter(CQM_GLOBAL(CQM_DM_UNMATCHED)), 4);
  expect_int("replacing Response judged", (int32_t)read_reg(CQM_REG_DM_RESULT + 16 * 23, 124000), 4118);

  /* A forward step drops the launch at 138,240, and the start behind it is taken after the step more
     than 1,792 cycles after s, so its launch is the first grid cycle 2,304 after the take */
  write_reg(CQM_REG_DM_START, 24, 130000);
  write_reg(CQM_REG_DM_START, 25, 130100);
  cqm_dm_time_step(133000, 138001);
  expect_int("TX_LOST on a forward step", cqm_counter(CQM_GLOBAL(CQM_TX_LOST)), 1);
  delay_frame(frame, PEER, OWN, 25, 0, 0, 287500, 0x14000);
  expect_int("Request taken late, at 141,312", take(frame, 141320, &packet), 0);
  delay_frame(frame, OWN, PEER, 24, 2, 0, 290000, 0);
  cqm_dm_sof(0, 290000);
  cqm_frame(frame, 60, 142000, 1);
  read_reg(CQM_REG_ID, 143200);
  expect_int("id no longer waits after the step", cqm_counter(CQM_GLOBAL(CQM_DM_UNMATCHED)), 5);

  /* A backward step drops the launch at 158,208, and the start behind it, whose s is now after its take,
     is scheduled from the take */
  write_reg(CQM_REG_DM_START, 26, 150000);
  write_reg(CQM_REG_DM_START, 27, 150100);
  cqm_dm_time_step(152000, 140001);
  expect_int("TX_LOST on a backward step", cqm_counter(CQM_GLOBAL(CQM_TX_LOST)), 2);
  delay_frame(frame, PEER, OWN, 27, 0, 0, 293750, 0x14000);
  expect_int("Request from the take, at 144,384", take(frame, 144390, &packet), 0);
  expect_int("all sent after the steps", cqm_dm_finish(150000) - errors, 0);

  fclose(pcap);
  fclose(beliefs);
  printf("%s: %d failures\n", "cqf_model_dm_check", failures);
  return failures != 0;
}
