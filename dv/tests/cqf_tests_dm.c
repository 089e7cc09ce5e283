#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

#define DM_UL_DA 0x02DDEEFF0022ull
#define LAUNCH_GRID 1536u
#define LAUNCH_GAP 4096u
#define LAUNCH_SPACING (11u * LAUNCH_GRID)
#define LAUNCH_PHASE 700u    /* start + LAUNCH_GAP this far past a grid cycle, clear of either neighbour */
#define ANSWER_AFTER 4000u   /* from a launch cycle to the O-DU's Response, past the egress timestamp */
#define TWO_STEP_ANSWER 6000u
#define READ_AFTER 3000u     /* from a Response to the reads of its result */
#define RESPONSE_COMP 0x38000ll
#define REQUEST_COMP 0x14000ll

enum { DM_REQUEST, DM_REQUEST_FOLLOW_UP, DM_RESPONSE, DM_REMOTE, DM_REMOTE_FOLLOW_UP, DM_FOLLOW_UP };

static uint64_t last_launch; /* of the last one-step start, 0 until one after reset */

/* SET-UP */
static void dm_setup(uint64_t start) {
  uint64_t t0 = cqm_ptp_to_local(tod_seconds, tod_ns);
  uint64_t c = start;
  sc.pps_cycle = start + PPS_AFTER_SETUP;
  sc.t0 = t0;
  boundary = t0 + 40000;
  epoch = boundary - first_frame * CQM_CYCLES_PER_FRAME;
  frame_id = (int)(first_frame & 0xFF);
  sc.mac_free = t0 + 1000;
  cmd_write(c++, CQM_REG_MAC_DA_LO, (uint32_t)OWN_DA);
  cmd_write(c++, CQM_REG_MAC_DA_HI, (uint32_t)(OWN_DA >> 32));
  cmd_write(c++, CQM_REG_MAC_SA_LO, (uint32_t)OWN_DA);
  cmd_write(c++, CQM_REG_MAC_SA_HI, (uint32_t)(OWN_DA >> 32));
  cmd_write(c++, CQM_REG_UL_DA_LO, (uint32_t)DM_UL_DA);
  cmd_write(c++, CQM_REG_UL_DA_HI, (uint32_t)(DM_UL_DA >> 32));
  cmd_write(c++, CQM_REG_EPOCH_LO, (uint32_t)epoch);
  cmd_write(c++, CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32));
  cmd_pps(sc.pps_cycle, tod_seconds, tod_ns);
}

static void write_comp(uint64_t cycle, uint32_t low_address, int64_t value) {
  cmd_write(cycle, low_address, (uint32_t)value);
  cmd_write(cycle + 4, low_address + 4, (uint32_t)((uint64_t)value >> 32));
}

static void read_result(uint64_t local, int id) {
  for (int word = 0; word < 4; word++) cmd_read(tb_cycle_of(local) + word, CQM_REG_DM_RESULT + 16 * id + 4 * word);
}

static void read_dm_counters(uint64_t local) {
  static const int ids[] = {CQM_DELAY_DROP, CQM_LENGTH, CQM_DM_RX, CQM_DM_TX, CQM_DM_UNMATCHED, CQM_TX_LOST};
  for (unsigned i = 0; i < sizeof(ids) / sizeof(ids[0]); i++)
    cmd_read(tb_cycle_of(local) + i, CQM_REG_COUNTER + 4 * CQM_GLOBAL(ids[i]));
}

/* PTP time of a local cycle plus some nanoseconds */
static void ptp_plus(uint64_t local, int64_t nanoseconds, uint64_t *seconds, uint32_t *ns) {
  int64_t sum;
  cqm_local_to_ptp(local, seconds, ns);
  sum = (int64_t)*ns + nanoseconds;
  while (sum >= 1000000000ll) sum -= 1000000000ll, (*seconds)++;
  while (sum < 0) sum += 1000000000ll, (*seconds)--;
  *ns = (uint32_t)sum;
}

/* O-DU MESSAGES */
static void odu_delay(uint64_t arrival, int id, int action, uint64_t seconds, uint32_t ns, int64_t compensation,
                      int length) {
  odu_header_t h;
  odu_frame_t frame;
  odu_delay_t d;
  memset(&h, 0, sizeof(h));
  memset(&d, 0, sizeof(d));
  h.destination = OWN_DA;
  h.source = ODU_SA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.message_type = 5;
  d.measurement_id = (uint8_t)id;
  d.action = (uint8_t)action;
  d.seconds = seconds;
  d.nanoseconds = ns;
  d.compensation = compensation;
  d.length = length;
  odu_begin(&frame, &h);
  odu_add_delay(&frame, &d);
  odu_finish(&frame, &h);
  send_frame(arrival, &frame, 0, 0);
}

static void odu_request(uint64_t arrival, int id, int action) {
  uint64_t seconds;
  uint32_t ns;
  ptp_plus(arrival, -2500, &seconds, &ns);
  odu_delay(arrival, id, action, action == DM_REQUEST ? seconds : 0, action == DM_REQUEST ? ns : 0, 0, 0);
}

/* The O-DU's Response stamps t2 a chosen time after the local cycle given */
static void odu_response(uint64_t arrival, int id, uint64_t from, int64_t nanoseconds, int64_t compensation) {
  uint64_t seconds;
  uint32_t ns;
  ptp_plus(from, nanoseconds, &seconds, &ns);
  odu_delay(arrival, id, DM_RESPONSE, seconds, ns, compensation, 0);
}

/* Launch cycles keep 11 grid steps apart */
static uint64_t spaced(uint64_t launch) {
  if (last_launch && launch < last_launch + LAUNCH_SPACING) launch = last_launch + LAUNCH_SPACING;
  last_launch = launch;
  return launch;
}

/* A one-step DM_START placed so that its launch cycle is known, which it returns */
static uint64_t start_one_step(uint64_t not_before, int id) {
  uint64_t c = tb_cycle_of(not_before);
  uint64_t phase = (local_of(c + 1) + LAUNCH_GAP) % LAUNCH_GRID;
  c += (LAUNCH_GRID + LAUNCH_PHASE - phase) % LAUNCH_GRID;
  cmd_write(c, CQM_REG_DM_START, (uint32_t)id);
  return spaced(local_of(c + 1) + LAUNCH_GAP - LAUNCH_PHASE + LAUNCH_GRID);
}

static uint64_t start_two_step(uint64_t at, int id) {
  cmd_write(tb_cycle_of(at), CQM_REG_DM_START, (uint32_t)id | 1u << 8);
  return at + 1;
}

/* TEST DM1: RESPONDER */
static void test_dm_responder(void) {
  tod_ns = 999950000u; /* the second turns 50 us after the pulse */
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 1500;
  uint64_t second = (tod_seconds + 1) * CQM_CYCLES_PER_SECOND;

  cmd_write(tb_cycle_of(t), CQM_REG_DM_RX_DELAY, 700);
  write_comp(tb_cycle_of(t) + 10, CQM_REG_DM_RESP_COMP_LO, RESPONSE_COMP);

  /* Both kinds of Request, one with dummy bytes, a Follow_Up and nanoseconds carried into seconds */
  odu_delay(t + 2000, 1, DM_REQUEST, tod_seconds, 7, 0, 28);
  odu_request(t + 4000, 2, DM_REQUEST_FOLLOW_UP);
  odu_delay(t + 6000, 2, DM_FOLLOW_UP, tod_seconds, 123456, 0x18000, 0);
  odu_request(t + 6800, 255, DM_REQUEST);
  odu_request(second - 200, 3, DM_REQUEST);
  odu_request(second - 1, 4, DM_REQUEST_FOLLOW_UP);
  flush(1);

  /* A negative receive delay that borrows from the seconds, a negative compensation and a tagged egress */
  cmd_write(tb_cycle_of(second + 4000), CQM_REG_DM_RX_DELAY, (uint32_t)-20000);
  write_comp(tb_cycle_of(second + 4000) + 10, CQM_REG_DM_RESP_COMP_LO, -0x18000ll);
  cmd_write(tb_cycle_of(second + 4000) + 20, CQM_REG_UL_VLAN, 1u << 16 | 5u << 13 | 0x123);
  odu_request(second + 8000, 5, DM_REQUEST);
  odu_request(second + 18000, 6, DM_REQUEST_FOLLOW_UP);
  flush(1);

  read_dm_counters(second + 30000);
  finish(second + 32000);
}

/* TEST DM2: INITIATOR */
static void test_dm_initiator(void) {
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;
  static const int64_t delays[3] = {5000, 3000, 7000};
  static const int64_t comps[3] = {0x28000, -0x10000, 0};

  write_comp(tb_cycle_of(t), CQM_REG_DM_REQ_COMP_LO, REQUEST_COMP);
  t += 1000;

  /* Three one-step measurements of id 3; an O-DU Request before the second falls in the hold */
  for (int k = 0; k < 3; k++) {
    uint64_t launch = start_one_step(t, 3);
    if (k == 1) odu_request(launch - 1500, 40, DM_REQUEST);
    odu_response(launch + ANSWER_AFTER, 3, launch, delays[k], comps[k]);
    flush(0);
    read_result(launch + ANSWER_AFTER + READ_AFTER, 3);
    t = launch + ANSWER_AFTER + READ_AFTER + 100;
  }

  /* Two two-step measurements of id 200 */
  for (int k = 0; k < 2; k++) {
    uint64_t started = start_two_step(t, 200);
    odu_response(started + TWO_STEP_ANSWER, 200, started, 9000 - 4000 * k, comps[k]);
    flush(0);
    read_result(started + TWO_STEP_ANSWER + READ_AFTER, 200);
    t = started + TWO_STEP_ANSWER + READ_AFTER + 100;
  }

  /* Clear id 3, then measure it once more */
  cmd_write(tb_cycle_of(t), CQM_REG_DM_RESULT + 16 * 3 + 12, 1);
  read_result(t + 10, 3);
  uint64_t launch = start_one_step(t + 100, 3);
  odu_response(launch + ANSWER_AFTER, 3, launch, 4000, comps[0]);
  flush(0);
  read_result(launch + ANSWER_AFTER + READ_AFTER, 3);
  t = launch + ANSWER_AFTER + READ_AFTER + 100;

  /* A start replaces the measurement still waiting: the Response matches the second Request */
  launch = start_one_step(t, 9);
  uint64_t started = start_two_step(launch + 3000, 9);
  odu_response(started + TWO_STEP_ANSWER, 9, started, 6000, 0);
  flush(0);
  read_result(started + TWO_STEP_ANSWER + READ_AFTER, 9);
  t = started + TWO_STEP_ANSWER + READ_AFTER + 100;

  read_dm_counters(t + 2000);
  finish(t + 4000);
}

/* TEST DM3: REMOTE REQUESTS */
static void test_dm_remote(void) {
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;
  write_comp(tb_cycle_of(t), CQM_REG_DM_REQ_COMP_LO, -REQUEST_COMP);
  write_comp(tb_cycle_of(t) + 20, CQM_REG_DM_RESP_COMP_LO, RESPONSE_COMP);
  t += 1000;

  /* One step, then two step, each answered once its Request has left */
  odu_request(t, 17, DM_REMOTE);
  odu_response(t + 12000, 17, t, 6000, 0x8000);
  odu_request(t + 20000, 18, DM_REMOTE_FOLLOW_UP);
  odu_response(t + 32000, 18, t + 20000, 2500, -0x30000);

  /* An O-DU Request right behind a Remote Request is answered before the launch */
  odu_request(t + 40000, 19, DM_REMOTE);
  odu_request(t + 40500, 60, DM_REQUEST);
  odu_response(t + 52000, 19, t + 40000, 8000, 0);
  flush(1);

  read_result(t + 56000, 17);
  read_result(t + 56010, 18);
  read_result(t + 56020, 19);
  read_dm_counters(t + 58000);
  finish(t + 60000);
}

/* TEST DM4: MALFORMED MESSAGES AND UNMATCHED RESPONSES */
static void test_dm_errors(void) {
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;

  /* Dropped: short payload, action types above 5, nanoseconds of 10^9 */
  odu_delay(t, 1, DM_REQUEST, tod_seconds, 5, 0, 19);
  odu_delay(t + 1000, 2, 6, 0, 0, 0, 0);
  odu_delay(t + 2000, 3, 0xFF, 0, 0, 0, 0);
  odu_delay(t + 3000, 4, DM_REQUEST, tod_seconds, 1000000000u, 0, 0);
  odu_delay(t + 4000, 5, DM_RESPONSE, tod_seconds, 0xFFFFFFFFu, 0, 0);
  flush(1);

  /* Unmatched: no measurement, a Response that entered before its Request left, and one after the match */
  odu_response(t + 6000, 50, t, 1000, 0);
  uint64_t launch = start_one_step(t + 8000, 51);
  odu_response(launch - 1500, 51, launch, 1000, 0);
  odu_response(launch + ANSWER_AFTER, 51, launch, 2000, 0);
  odu_response(launch + ANSWER_AFTER + 2000, 51, launch, 3000, 0);
  flush(1);
  read_result(launch + ANSWER_AFTER + 2000 + READ_AFTER, 51);
  read_result(launch + ANSWER_AFTER + 2000 + READ_AFTER + 10, 50);
  read_dm_counters(launch + ANSWER_AFTER + 10000);
  finish(launch + ANSWER_AFTER + 12000);
}

/* TEST DM5: REGISTERS */
static void test_dm_registers(void) {
  static const uint32_t plain[] = {CQM_REG_DM_RX_DELAY, CQM_REG_DM_RESP_COMP_LO, CQM_REG_DM_RESP_COMP_HI,
                                   CQM_REG_DM_REQ_COMP_LO, CQM_REG_DM_REQ_COMP_HI};
  static const uint32_t patterns[] = {0xFFFFFFFFu, 0x5A5A5A5Au, 0xA5A5A5A5u, 0};
  static const uint32_t unmapped[] = {0x00B8, 0x00BC, 0x00D8, 0x00FC, 0x5000, 0x7FFC};
  uint64_t c = 2;

  /* Reset values */
  cmd_read(c++, CQM_REG_DM_START);
  for (unsigned i = 0; i < sizeof(plain) / sizeof(plain[0]); i++) cmd_read(c++, plain[i]);
  for (int id = 0; id < 256; id += 85)
    for (int word = 0; word < 4; word++) cmd_read(c++, CQM_REG_DM_RESULT + 16 * id + 4 * word);

  /* Every bit of the read-write registers */
  for (unsigned p = 0; p < sizeof(patterns) / sizeof(patterns[0]); p++) {
    for (unsigned i = 0; i < sizeof(plain) / sizeof(plain[0]); i++) {
      cmd_write(c++, plain[i], patterns[p] ^ (uint32_t)i);
      cmd_read(c++, plain[i]);
    }
  }

  /* PSLVERR: read-only result words, unmapped addresses, partial strobes; nothing changes */
  cmd_write(c++, CQM_REG_DM_RX_DELAY, 0x1234);
  for (int word = 0; word < 3; word++) cmd_write(c++, CQM_REG_DM_RESULT + 16 * 7 + 4 * word, 5);
  cmd_write(c++, CQM_REG_DM_RESULT + 16 * 7 + 12, 0);
  for (unsigned i = 0; i < sizeof(unmapped) / sizeof(unmapped[0]); i++) {
    cmd_read(c++, unmapped[i]);
    cmd_write(c++, unmapped[i], 1);
  }
  cmd_apb(c++, CQM_REG_DM_RX_DELAY, 1, 0xFFFF, 0x3, 0);
  cmd_apb(c++, CQM_REG_DM_START, 1, 0x5, 0x1, 0);
  cmd_read(c++, CQM_REG_DM_RX_DELAY);
  for (int word = 0; word < 4; word++) cmd_read(c++, CQM_REG_DM_RESULT + 16 * 7 + 4 * word);

  /* DM_START reads 0 and starts a measurement that shows at the egress */
  dm_setup(4 * c + 100);
  uint64_t launch = start_one_step(sc.t0 + 2000, 33);
  cmd_read(tb_cycle_of(launch - 1000), CQM_REG_DM_START);
  uint64_t started = start_two_step(launch + 3000, 34);
  cmd_read(tb_cycle_of(started + 10), CQM_REG_DM_START);
  read_result(started + 6000, 33);
  read_dm_counters(started + 8000);
  finish(started + 10000);
}

/* TEST DM6: MESSAGES WHILE OWD IS BUSY */
static void test_dm_busy(void) {
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;
  write_comp(tb_cycle_of(t), CQM_REG_DM_REQ_COMP_LO, REQUEST_COMP);

  /* Requests inside the hold: five answers are made, the sixth Request waits for room, and the three
     Requests and the Response behind it are dropped */
  uint64_t launch = start_one_step(t + 1000, 12);
  for (int k = 0; k < 9; k++) odu_request(launch - 1800 + 150 * k, 70 + k, k == 4 ? DM_REQUEST_FOLLOW_UP : DM_REQUEST);
  odu_response(launch - 400, 12, launch, 1000, 0);
  odu_response(launch + ANSWER_AFTER, 12, launch, 5000, 0x10000);
  flush(1);
  read_result(launch + ANSWER_AFTER + READ_AFTER, 12);

  /* Once the launch has gone, every message is taken again */
  t = launch + ANSWER_AFTER + READ_AFTER + 100;
  for (int k = 0; k < 4; k++) odu_request(t + 200 * k, 90 + k, DM_REQUEST);
  flush(1);
  read_dm_counters(t + 4000);
  finish(t + 6000);
}

/* TEST DM7: FIVE REQUESTS OF ONE ID OUT AT ONCE */
static void test_dm_generation(void) {
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;
  write_comp(tb_cycle_of(t), CQM_REG_DM_REQ_COMP_LO, REQUEST_COMP);

  /* Four two-step starts inside the hold replace a one-step one, so all five Requests leave together */
  uint64_t launch = start_one_step(t + 1000, 5);
  uint64_t started = 0;
  for (int k = 0; k < 4; k++) started = start_two_step(launch - 2000 + 100 * k, 5);
  odu_response(launch + TWO_STEP_ANSWER, 5, started, 7000, 0);
  flush(1);
  read_result(launch + TWO_STEP_ANSWER + READ_AFTER, 5);
  read_dm_counters(launch + TWO_STEP_ANSWER + READ_AFTER + 100);
  finish(launch + TWO_STEP_ANSWER + READ_AFTER + 2000);
}

/* TEST DM8: A LAUNCH CYCLE STEPPED OVER */
static void test_dm_late_launch(void) {
  uint64_t seconds;
  uint32_t ns;
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;
  write_comp(tb_cycle_of(t), CQM_REG_DM_REQ_COMP_LO, REQUEST_COMP);

  /* A ToD step of +8,000 cycles 1,000 cycles before the launch: the Request is dropped */
  uint64_t launch = start_one_step(t + 1000, 21);
  uint64_t pulse = tb_cycle_of(launch - 1000);
  uint64_t local = local_of(pulse + 1) + 8000;
  cqm_local_to_ptp(local, &seconds, &ns);
  cmd_pps(pulse, seconds, ns);
  sc.t0 = local;
  sc.pps_cycle = pulse;

  /* The id no longer waits, so its Response is unmatched */
  odu_response(local + 6000, 21, launch, 1000, 0);
  flush(1);

  /* A new measurement of the id goes through */
  launch = start_one_step(local + 9000, 21);
  odu_response(launch + ANSWER_AFTER, 21, launch, 3000, 0);
  flush(1);
  read_result(launch + ANSWER_AFTER + READ_AFTER, 21);
  read_dm_counters(launch + ANSWER_AFTER + READ_AFTER + 100);
  finish(launch + ANSWER_AFTER + READ_AFTER + 2000);
}

/* TEST DM9: DM_START WITH ITS QUEUE FULL */
static void test_dm_start_full(void) {
  uint64_t launch[5];
  dm_setup(SETUP_CYCLE);
  uint64_t t = sc.t0 + 2000;
  write_comp(tb_cycle_of(t), CQM_REG_DM_REQ_COMP_LO, REQUEST_COMP);

  /* The first one-step start is taken, four wait for the launches before theirs and the sixth fails */
  launch[0] = start_one_step(t + 1000, 100);
  for (int k = 1; k < 6; k++) {
    cmd_write(tb_cycle_of(launch[0] - 3000) + 20 * (uint64_t)k, CQM_REG_DM_START, 100u + (uint32_t)k);
    if (k < 5) launch[k] = spaced(0);
  }
  cmd_read(tb_cycle_of(launch[0] - 2800), CQM_REG_DM_START);

  /* With room again a start is taken once the three ahead of it are */
  start_two_step(launch[0] + 3000, 104);
  uint64_t sent = launch[3] + 1000;
  odu_response(sent + TWO_STEP_ANSWER, 104, sent, 4000, 0);
  flush(1);
  read_result(sent + TWO_STEP_ANSWER + READ_AFTER, 104);
  read_dm_counters(launch[4] + READ_AFTER);
  finish(launch[4] + READ_AFTER + 2000);
}

/* TEST LIST */
static const struct {
  const char *name;
  void (*run)(void);
} dm_tests[] = {
    {"dm_responder", test_dm_responder}, {"dm_initiator", test_dm_initiator}, {"dm_remote", test_dm_remote},
    {"dm_errors", test_dm_errors},       {"dm_registers", test_dm_registers}, {"dm_busy", test_dm_busy},
    {"dm_generation", test_dm_generation}, {"dm_late_launch", test_dm_late_launch},
    {"dm_start_full", test_dm_start_full},
};

int run_dm_scenario(const char *name) {
  for (unsigned i = 0; i < sizeof(dm_tests) / sizeof(dm_tests[0]); i++) {
    if (strcmp(name, dm_tests[i].name) == 0) {
      dm_tests[i].run();
      return 1;
    }
  }
  return 0;
}
