#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"
#include "cqf_tests_drop.h"

#define QUIET 1300 /* from a frame's end to a read that sees its blocks */
#define CONTROL_LEAD 40000
#define DATA_LEAD 30000
#define EPOCH_WRITES 72
#define EPOCH_SPACING (CQM_EPOCH_HOLD + 100)

static uint64_t slot_start_at(uint64_t t) {
  uint64_t n = symbol_at(t);
  while (n % 14) n++;
  return n;
}

/* SET-UP */
static void plan_edge(void) {
  static const uint32_t windows[3] = {8000, 100000, 611};
  plan(1000, windows);
}

static void write_enable(uint64_t cycle, int enabled) {
  cmd_apb(cycle, CQM_REG_STREAM_DL + 4 * STREAM, 1, PRBS | (uint32_t)enabled << 31, 0xF, APB_TAKEN);
}

/* FRAMES */
static void queue_control_early(uint64_t n, int count, int beam) {
  queue_control(n, count, beam, air_of(n) - CONTROL_LEAD);
}

static void queue_data_early(uint64_t n) { queue_data(n, air_of(n) - DATA_LEAD); }

/* One slot from symbol t with C-plane and every symbol's data */
static void queue_slot(uint64_t t, int beam) {
  queue_control_early(t, 14, beam);
  for (uint64_t n = t; n < t + 14; n++) queue_data_early(n);
  send_queued();
  read_blocks_after_frames();
}

/* Every message on time, none of the drops or late releases, and the counters and BUF_STATUS read once the
   credit of the last symbol released is past its timeout */
static void finish_edge_reads(uint64_t last_release) {
  static const int zero[] = {CQM_CTX_BUSY, CQM_CTX_SEALED, CQM_DL_DESC, CQM_DL_EXHAUST, CQM_UP_NOMATCH,
                             CQM_UP_DUP_PRB, CQM_ROW_STALE, CQM_REL_LATE, CQM_REL_MISSED};
  cmd_target(CQM_COUNTER(CQM_PLANE_DLC, STREAM, CQM_ONTIME), (uint32_t)dr.control, (uint32_t)dr.control);
  cmd_target(CQM_COUNTER(CQM_PLANE_DLU, STREAM, CQM_ONTIME), (uint32_t)dr.data, (uint32_t)dr.data);
  for (unsigned i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) cmd_target(CQM_GLOBAL(zero[i]), 0, 0);
  uint64_t t = last_release + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  if (t < frames_end() + QUIET) t = frames_end() + QUIET;
  cmd_read_counters(tb_cycle_of(t));
  cmd_apb(tb_cycle_of(t) + 4000, CQM_REG_BUF_STATUS, 0, 0, 0x1FFF, APB_BITS_CLEAR);
}

/* TEST: A STREAM DISABLED DURING THE REPLAY WALK OF A BACKWARD STEP */
/* Q to Q + 2 are released with data, P to P + 2 hold data, and the step back comes 300 cycles before P's
   release cycle, after its seal. Seed 1 steps back about 200,000 cycles and seed 2 about 60,000, both far past
   the 4,096 cycles that pass symbols over, so the stream walks back to P. It is disabled 20,000 cycles after
   the landing. Nothing of it may be released from then on, BUSY must be clear 12,288 cycles after the write,
   and the flush credit of P to P + 2 is due 16,384 after it and times out 65,536 later. The stream is enabled
   again after P's new release cycle, and a slot with data follows. */
static void test_rel_disable_after_back(void) {
  uint64_t back = sc.seed % 2 ? 200000 : 60000;
  plan_edge();
  start(1);

  /* P and the landing of the step back between P's seal and its release cycle */
  uint64_t p = released_from(dr.boundary + 160000 + back);
  while (p % 14 != 4) p++;
  uint64_t old_local = release_of(p) - 300, landing = old_local + 1 - back;
  for (int tries = 0; release_near(landing, PULSE_CLEAR); tries++, landing -= 97)
    if (tries == 400) dpi_error("scenario: no landing clear of the releases");

  /* Q to Q + 2, whose credits the data of P takes back. They fall due before the landing, because the model
     counts a credit returned before a step back as in use again until local time reaches its due time. */
  uint64_t q = released_from(landing - CQM_CREDIT_DELAY - 3000) - 3;
  while (q % 14 > 11) q--;
  if (air_of(q) - CONTROL_LEAD < dr.boundary + 10000) dpi_error("scenario: Q before the window set");
  queue_control_early(q, 3, 200);
  queue_control_early(p, 3, 201);
  for (uint64_t i = 0; i < 3; i++) {
    queue_data_early(q + i);
    queue_data_early(p + i);
  }
  send_queued();
  read_blocks_after_frames();

  /* The step back */
  if (frames_end() + MESSAGE_MARGIN > old_local) dpi_error("scenario: a frame within 1,024 cycles of the pulse");
  uint64_t pulse = tb_cycle_of(old_local);
  step_local_time(pulse, (int64_t)(landing - local_of(pulse + 1)));
  cmd_read(pulse + 300, CQM_REG_TIME_STEP_LO);
  cmd_read(pulse + 303, CQM_REG_TIME_STEP_HI);
  dr.quiet_from = landing;
  dr.quiet_until = landing + MESSAGE_MARGIN;
  if (release_of(p) < landing + CQM_DERIVE_CYCLES + CQM_FIRST_RELEASE_GAP + 20000)
    dpi_error("scenario: P is inside the step's window");
  cmd_read(tb_cycle_of(landing + 5000), CQM_REG_BUF_STATUS);

  /* The disable during the walk */
  uint64_t write = landing + 20000;
  write_enable(tb_cycle_of(write) - 1, 0);
  cmd_read(tb_cycle_of(write + CQM_FLUSH_CREDIT_DELAY) - 1500, CQM_REG_BUF_STATUS);
  uint64_t timed_out = write + CQM_FLUSH_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 300;
  cmd_read(tb_cycle_of(timed_out), CQM_REG_BUF_STATUS);

  /* BUSY clear and IRQ_FLUSH_DONE raised by the bound */
  uint64_t done = tb_cycle_of(write + CQM_FLUSH_DONE_BOUND) + 200;
  cmd_apb(done, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  cmd_apb(done + 4, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_SET);

  /* Enabled again after P's release cycle, where the start rule and the rule that a step back brings no
     released symbol round again agree, and clear of the start rule's edge */
  uint64_t enable = write + CQM_FLUSH_DONE_BOUND + 400;
  if (enable < release_of(p) + 2000) enable = release_of(p) + 2000;
  while (release_near(enable + 1 + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) enable += 97;
  write_enable(tb_cycle_of(enable) - 1, 1);
  cmd_read(tb_cycle_of(enable) + 10, CQM_REG_STREAM_DL + 4 * STREAM);

  /* A slot whose first fragment comes after the first release and the timeout read */
  uint64_t after = timed_out + 300;
  if (enable + CQM_FIRST_RELEASE_GAP > after) after = enable + CQM_FIRST_RELEASE_GAP;
  uint64_t t = slot_start_at(after + 2000 + CONTROL_LEAD);
  queue_slot(t, 210);
  finish_edge_reads(release_of(t + 13));
  fprintf(stdout,
          "scenario: Q %llu, P %llu released at %llu, step back of %llu cycles at %llu, disabled at %llu, "
          "enabled at %llu, slot from %llu\n",
          (unsigned long long)q, (unsigned long long)p, (unsigned long long)release_of(p),
          (unsigned long long)(old_local + 1 - landing), (unsigned long long)old_local, (unsigned long long)write,
          (unsigned long long)enable, (unsigned long long)t);
}

/* TEST: MANY EPOCH WRITES IN A ROW WITHOUT TRAFFIC, THEN A SLOT OF TRAFFIC */
/* Each write comes 100 cycles after the streams are enabled again after the one before, with BUSY clear, so
   every one flushes the stream and makes a flush credit without blocks. The stream never reaches its first
   release between writes. Each credit times out 81,920 cycles after its write, so at most seven are unreturned
   at once. Seed 1 writes the same epoch every time, seed 2 moves it a symbol and 1,000 cycles later and back. */
static void test_epoch_repeat_credits(void) {
  plan_edge();
  start(1);
  uint64_t base = dr.epoch, moved = base + cqm_symbol_length(MU) + 1000;

  uint64_t write = dr.boundary + 60000;
  while (release_near(write, PULSE_CLEAR)) write += 97;
  uint64_t first_write = write;
  for (int i = 0; i < EPOCH_WRITES; i++) {
    if (i == EPOCH_WRITES - 1)
      for (;; write += 97) {
        dr.epoch = sc.seed % 2 || i % 2 == 0 ? base : moved;
        if (!release_near(write + CQM_EPOCH_HOLD + CQM_FIRST_RELEASE_GAP, EDGE_CLEAR)) break;
      }
    dr.epoch = sc.seed % 2 || i % 2 == 0 ? base : moved;
    cmd_read(tb_cycle_of(write) - 40, CQM_REG_DL_FLUSH);
    cmd_write(tb_cycle_of(write) - 21, CQM_REG_EPOCH_LO, (uint32_t)dr.epoch);
    cmd_write(tb_cycle_of(write) - 1, CQM_REG_EPOCH_HI, (uint32_t)(dr.epoch >> 32));
    if (i % 16 == 15) cmd_read(tb_cycle_of(write) + 6000, CQM_REG_BUF_STATUS);

    /* IRQ_FLUSH_DONE shows that the write flushed */
    uint64_t done = tb_cycle_of(write + CQM_FLUSH_DONE_BOUND) + 20;
    cmd_apb(done, CQM_REG_IRQ_STATUS, 0, 0, 1u << CQM_IRQ_FLUSH_DONE, APB_BITS_SET);
    cmd_write(done + 10, CQM_REG_IRQ_STATUS, 1u << CQM_IRQ_FLUSH_DONE);
    if (i < EPOCH_WRITES - 1) write += EPOCH_SPACING;
  }
  uint64_t resume = write + CQM_EPOCH_HOLD;
  cmd_apb(tb_cycle_of(resume) + 100, CQM_REG_DL_FLUSH, 0, 0, 1, APB_BITS_CLEAR);
  dr.quiet_from = 0;
  dr.quiet_until = resume + 500;

  /* A slot once the stream runs again */
  uint64_t t = slot_start_at(resume + CQM_FIRST_RELEASE_GAP + 2000 + CONTROL_LEAD);
  queue_slot(t, 220);
  finish_edge_reads(release_of(t + 13));
  fprintf(stdout, "scenario: %d epoch writes from %llu to %llu, enabled again at %llu, slot %llu\n", EPOCH_WRITES,
          (unsigned long long)first_write, (unsigned long long)write, (unsigned long long)resume,
          (unsigned long long)(t / 14));
}

/* TEST LIST */
static const test_case_t edge_tests[] = {
    {"rel_disable_after_back", test_rel_disable_after_back},
    {"epoch_repeat_credits", test_epoch_repeat_credits},
};

int run_scenario_edge(const char *name) {
  reset_queue();
  return run_named(edge_tests, sizeof(edge_tests) / sizeof(edge_tests[0]), name);
}
