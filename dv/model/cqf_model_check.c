#include <stdio.h>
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

#define EAXC 0x0011
#define DA 0x020000AABBCCull

static uint32_t rd(uint32_t address) { return cqm_apb(address, 0, 0, 0, 0, 0).value; }
static int wr(uint32_t address, uint32_t data, uint64_t t) {
  return cqm_apb(address, 1, data, 0xF, t, 1).slverr;
}

static void configure(uint64_t epoch) {
  cqm_reset();
  wr(CQM_REG_MAC_DA_LO, (uint32_t)DA, 0);
  wr(CQM_REG_MAC_DA_HI, (uint32_t)(DA >> 32), 0);
  wr(CQM_REG_EAXC_DL, EAXC | 1u << 16 | 2u << 17 | 1u << 20, 0);
  wr(CQM_REG_LATENCY_DL + 4, 2000, 0);
  wr(CQM_REG_STREAM_DL + 4, 24 | 1u << 31, 0);
  wr(CQM_REG_EPOCH_LO, (uint32_t)epoch, 0);
  wr(CQM_REG_EPOCH_HI, (uint32_t)(epoch >> 32), 0);
  cqm_align(0);
  wr(CQM_REG_T2A_MIN_UP, 10000, 1000);
  wr(CQM_REG_T2A_MAX_UP, 50000, 1000);
  wr(CQM_REG_TCP_ADV_DL, 25000, 1000);
  wr(CQM_REG_WIN_CTRL, 1, 1000);
}

static void uplane(odu_frame_t *frame, uint8_t seq, int frame_id, int subframe, int slot, int symbol,
                   int id) {
  static uint8_t data[24 * 48];
  odu_header_t h;
  odu_uplane_t u;
  memset(&h, 0, sizeof(h));
  memset(&u, 0, sizeof(u));
  h.destination = DA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.eaxc = EAXC;
  h.seq_id = seq;
  h.e_bit = 1;
  u.direction = 1;
  u.frame = (uint8_t)frame_id;
  u.subframe = (uint8_t)subframe;
  u.slot = (uint8_t)slot;
  u.symbol = (uint8_t)symbol;
  u.num_sections = 1;
  u.section[0].id = (uint16_t)id;
  u.section[0].num_prb = 24;
  u.section[0].prb_count = 24;
  u.section[0].payload = data;
  for (int i = 0; i < (int)sizeof(data); i++) data[i] = (uint8_t)i;
  odu_begin(frame, &h);
  odu_add_uplane(frame, &u);
  odu_finish(frame, &h);
}

/* Type 1, 24 PRBs uncompressed from startSymbolId over the given symbols */
static void control(odu_frame_t *frame, uint8_t seq, int frame_id, int subframe, int slot, int start_symbol,
                    int num_symbol, int id, int beam) {
  odu_header_t h;
  odu_cplane_t c;
  memset(&h, 0, sizeof(h));
  memset(&c, 0, sizeof(c));
  h.destination = DA;
  h.ethertype = 0xAEFE;
  h.revision = 1;
  h.message_type = 2;
  h.eaxc = EAXC;
  h.seq_id = seq;
  h.e_bit = 1;
  c.direction = 1;
  c.frame = (uint8_t)frame_id;
  c.subframe = (uint8_t)subframe;
  c.slot = (uint8_t)slot;
  c.start_symbol = (uint8_t)start_symbol;
  c.section_type = 1;
  c.num_sections = 1;
  c.section[0].id = (uint16_t)id;
  c.section[0].num_prb = 24;
  c.section[0].re_mask = 0xFFF;
  c.section[0].num_symbol = (uint8_t)num_symbol;
  c.section[0].beam = (uint16_t)beam;
  odu_begin(frame, &h);
  odu_add_cplane(frame, &c);
  odu_finish(frame, &h);
}

/* Stream 1 as configure() sets it up, with its enable written at t */
static void configure_enable_at(uint64_t epoch, uint64_t t) {
  configure(epoch);
  wr(CQM_REG_STREAM_DL + 4, 24, 0);
  wr(CQM_REG_STREAM_DL + 4, 24 | 1u << 31, t);
}

/* Blocks in use at t as the model bounds them */
static void blocks(uint64_t t, uint32_t *low, uint32_t *high) {
  uint32_t peak;
  int exact;
  cqm_buf_bounds(t, 0, low, high, &peak, &exact);
}

/* The symbols a running stream releases up to local time t */
static void release_until(uint64_t from, uint64_t t) {
  cqm_symbol_t symbol;
  for (uint64_t next = from; cqm_next_symbol(next, &symbol) && symbol.release <= t; next = symbol.release + 1)
    cqm_symbol_done(&symbol, 0);
}

static void step(uint64_t old_local, int64_t size) {
  uint64_t local_after = old_local + 1 + (uint64_t)size;
  cqm_step_discard(old_local, local_after);
  cqm_time_step(size, local_after);
}

/* Rows and contexts of the previous grid after an epoch write, a forward step before a stream's first
   release, and CTX_BUSY after a backward step */
static void drops(void) {
  const int blocks_per_symbol = (24 * 48 + 63) / 64;
  const uint64_t epoch = 100000000;
  const int dlc = CQM_COUNTER(CQM_PLANE_DLC, 1, 0), dlu = CQM_COUNTER(CQM_PLANE_DLU, 1, 0);
  odu_frame_t frame;
  cqm_symbol_t symbol;
  cqm_beat_t beat;
  uint32_t low, high;

  /* Symbol h of frame 10 held, then an epoch write that moves the grid back so that h + 112, in the same
     context and row index, falls 15,008 cycles after h */
  configure(epoch);
  uint64_t air = cqm_air_time(1, 10, 0, 3), write = air - 22392;
  uint64_t shift = cqm_air_time(1, 10, 4, 3) - air - 15008;
  control(&frame, 0, 10, 0, 0, 3, 11, 5, 60);
  cqm_frame(frame.bytes, frame.length, air - 30000, 1);
  uplane(&frame, 0, 10, 0, 0, 3, 5);
  cqm_frame(frame.bytes, frame.length, air - 24000, 1);
  blocks(write - 10, &low, &high);
  EXPECT("epoch: held before the write", low, blocks_per_symbol);
  wr(CQM_REG_EPOCH_LO, (uint32_t)(epoch - shift), write - 20);
  wr(CQM_REG_EPOCH_HI, (uint32_t)((epoch - shift) >> 32), write);
  EXPECT("epoch: new grid", cqm_air_time(1, 10, 4, 3), air + 15008);
  EXPECT("epoch: flushing", cqm_apb(CQM_REG_DL_FLUSH, 0, 0, 0, write + 2, 1).value, 1);
  blocks(write + 300, &low, &high);
  EXPECT("epoch: flushed, credit not yet due", low, blocks_per_symbol);
  blocks(write + CQM_FLUSH_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 100, &low, &high);
  EXPECT("epoch: flush credit back", high, 0);

  /* C-plane while the stream is held disabled counts CORRUPT, and again once it is enabled is stored */
  control(&frame, 1, 10, 4, 0, 3, 11, 5, 61);
  cqm_frame(frame.bytes, frame.length, write + 1000, 1);
  EXPECT("epoch: C-plane while disabled", cqm_counter(dlc + CQM_CORRUPT), 1);
  EXPECT("epoch: flush done", cqm_apb(CQM_REG_IRQ_STATUS, 0, 0, 0, write + 12300, 1).value >> CQM_IRQ_FLUSH_DONE & 1, 1);
  control(&frame, 2, 10, 4, 0, 3, 11, 5, 61);
  cqm_frame(frame.bytes, frame.length, write + 12400, 1);
  uplane(&frame, 1, 10, 4, 0, 3, 5);
  cqm_frame(frame.bytes, frame.length, write + 17400, 1);
  EXPECT("epoch: C-plane on time", cqm_counter(dlc + CQM_ONTIME), 2);
  EXPECT("epoch: U-plane on time", cqm_counter(dlu + CQM_ONTIME), 2);
  EXPECT("epoch: previous row not stale", cqm_counter(CQM_GLOBAL(CQM_ROW_STALE)), 0);
  EXPECT("epoch: previous row no overlap", cqm_counter(CQM_GLOBAL(CQM_ROW_OVERLAP)), 0);
  EXPECT("epoch: previous context not busy", cqm_counter(CQM_GLOBAL(CQM_CTX_BUSY)), 0);
  EXPECT("epoch: first release", cqm_next_symbol(write + 1, &symbol), 1);
  EXPECT("epoch: start rule from the enable", symbol.release >= write + CQM_EPOCH_HOLD + CQM_FIRST_RELEASE_GAP &&
                                               symbol.release < write + CQM_EPOCH_HOLD + CQM_FIRST_RELEASE_GAP + 17792,
         1);
  EXPECT("epoch: next symbol", cqm_next_symbol(air + 15008 - 2001, &symbol), 1);
  EXPECT("epoch: h + 112 released", symbol.release, air + 13008);
  cqm_symbol_beat(&symbol, 0, &beat);
  EXPECT("epoch: h + 112 beam", beat.beam, 61);
  cqm_symbol_done(&symbol, 0);
  blocks(air + 13008 + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 100, &low, &high);
  EXPECT("epoch: blocks back, low", low, 0);
  EXPECT("epoch: blocks back, high", high, 0);

  /* Data for symbol 4 of frame 10 after the enable, then a step of a subframe and 20,000 cycles before the
     first release. Symbol 12 of subframe 2 has its context and row index. */
  configure(0);
  air = cqm_air_time(1, 10, 0, 4);
  uint64_t enable = air - 2000 - 3500 - 17536 - 256;
  configure_enable_at(0, enable - 1);
  control(&frame, 0, 10, 0, 0, 4, 10, 6, 62);
  cqm_frame(frame.bytes, frame.length, enable + 20, 1);
  uplane(&frame, 0, 10, 0, 0, 4, 6);
  cqm_frame(frame.bytes, frame.length, enable + 200, 1);
  EXPECT("forward: held", cqm_counter(dlu + CQM_ONTIME), 1);
  uint64_t old_local = enable + 1500, local = old_local + 1 + CQM_CYCLES_PER_SUBFRAME + 20000;
  step(old_local, (int64_t)(local - old_local - 1));
  EXPECT("forward: not running, none missed", cqm_counter(CQM_GLOBAL(CQM_REL_MISSED)), 0);
  uint64_t held_release = air - 2000;
  blocks(held_release + CQM_CREDIT_DELAY + 100, &low, &high);
  EXPECT("forward: own credit due", low, 0);
  EXPECT("forward: credit may be behind seals up to the drop bound", high, blocks_per_symbol);
  blocks(held_release + CQM_DROP_BOUND + CQM_LEAD + CQM_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 100, &low, &high);
  EXPECT("forward: blocks back", high, 0);
  blocks(local + 1000, &low, &high);
  EXPECT("forward: blocks back after the step", high, 0);
  air = cqm_air_time(1, 10, 2, 12);
  control(&frame, 1, 10, 2, 0, 12, 2, 6, 63);
  cqm_frame(frame.bytes, frame.length, air - 30000, 1);
  uplane(&frame, 1, 10, 2, 0, 12, 6);
  cqm_frame(frame.bytes, frame.length, air - 20000, 1);
  EXPECT("forward: C-plane on time", cqm_counter(dlc + CQM_ONTIME), 2);
  EXPECT("forward: row not stale", cqm_counter(CQM_GLOBAL(CQM_ROW_STALE)), 0);
  EXPECT("forward: context not busy", cqm_counter(CQM_GLOBAL(CQM_CTX_BUSY)), 0);
  EXPECT("forward: next symbol", cqm_next_symbol(air - 2001, &symbol), 1);
  cqm_symbol_beat(&symbol, 0, &beat);
  EXPECT("forward: released with data", beat.beam, 63);

  /* Symbol y held, a step back of 400,000 cycles, then data for y - 16 and y - 15, which were released
     before the step */
  configure(0);
  air = cqm_air_time(1, 10, 0, 5);
  control(&frame, 0, 10, 0, 0, 5, 9, 7, 64);
  cqm_frame(frame.bytes, frame.length, air - 30000, 1);
  uplane(&frame, 0, 10, 0, 0, 5, 7);
  cqm_frame(frame.bytes, frame.length, air - 20000, 1);
  old_local = air - 2000 - 3000;
  release_until(old_local - 40000, old_local);
  step(old_local, -400000);
  uint64_t earlier = cqm_air_time(1, 9, 9, 17);
  control(&frame, 1, 9, 9, 1, 2, 12, 7, 65);
  cqm_frame(frame.bytes, frame.length, earlier - 30000 - 17536, 1);
  uplane(&frame, 1, 9, 9, 1, 3, 7);
  cqm_frame(frame.bytes, frame.length, earlier - 20000, 1);
  EXPECT("back: y - 16 refused", cqm_counter(CQM_GLOBAL(CQM_CTX_BUSY)), 1);
  uplane(&frame, 2, 9, 9, 1, 4, 7);
  cqm_frame(frame.bytes, frame.length, earlier + 17536 - 20000, 1);
  EXPECT("back: y - 15 taken", cqm_counter(CQM_GLOBAL(CQM_CTX_BUSY)), 1);
  EXPECT("back: U-plane on time", cqm_counter(dlu + CQM_ONTIME), 3);

  /* y - 1 comes again before the due time of the last symbol sealed ahead of the step, which had no data, so
     the credit of y - 15 is due at its own time */
  uint32_t least, most;
  control(&frame, 2, 10, 0, 0, 4, 1, 7, 66);
  cqm_frame(frame.bytes, frame.length, air - 17792 - 30000, 1);
  uplane(&frame, 3, 10, 0, 0, 4, 7);
  cqm_frame(frame.bytes, frame.length, air - 17792 - 20000, 1);
  cqm_buf_peak_range(&least, &most);
  EXPECT("back: peak, least", least, 2 * blocks_per_symbol);
  EXPECT("back: peak, most", most, 2 * blocks_per_symbol);
  EXPECT("back: next symbol", cqm_next_symbol(earlier - 20000, &symbol), 1);
  EXPECT("back: y is the first unreleased", symbol.air, air);
  cqm_symbol_beat(&symbol, 0, &beat);
  EXPECT("back: y released with data", beat.beam, 64);

  /* The same with data for y - 1, released before the step with its credit not yet taken, so the credits of
     y - 15 and of y - 2, which comes again, wait for it */
  configure(0);
  air = cqm_air_time(1, 10, 0, 5);
  control(&frame, 0, 10, 0, 0, 4, 1, 7, 64);
  cqm_frame(frame.bytes, frame.length, air - 17792 - 30000, 1);
  control(&frame, 1, 10, 0, 0, 5, 9, 7, 64);
  cqm_frame(frame.bytes, frame.length, air - 30000, 1);
  uplane(&frame, 0, 10, 0, 0, 4, 7);
  cqm_frame(frame.bytes, frame.length, air - 17792 - 20000, 1);
  uplane(&frame, 1, 10, 0, 0, 5, 7);
  cqm_frame(frame.bytes, frame.length, air - 20000, 1);
  old_local = air - 2000 - 3000;
  release_until(old_local - 60000, old_local);
  blocks(old_local, &low, &high);
  EXPECT("back after data: y - 1 due", low, blocks_per_symbol);
  EXPECT("back after data: y - 1 not taken", high, 2 * blocks_per_symbol);
  step(old_local, -400000);
  control(&frame, 2, 9, 9, 1, 2, 12, 7, 65);
  cqm_frame(frame.bytes, frame.length, earlier - 30000 - 17536, 1);
  uplane(&frame, 2, 9, 9, 1, 4, 7);
  cqm_frame(frame.bytes, frame.length, earlier + 17536 - 20000, 1);
  control(&frame, 3, 10, 0, 0, 3, 1, 7, 66);
  cqm_frame(frame.bytes, frame.length, air - 2 * 17792 - 30000, 1);
  uplane(&frame, 3, 10, 0, 0, 3, 7);
  cqm_frame(frame.bytes, frame.length, air - 2 * 17792 - 20000, 1);
  EXPECT("back after data: U-plane on time", cqm_counter(dlu + CQM_ONTIME), 4);
  cqm_buf_peak_range(&least, &most);
  EXPECT("back after data: peak, least", least, 4 * blocks_per_symbol);
  EXPECT("back after data: peak, most", most, 4 * blocks_per_symbol);
  uint64_t before = cqm_air_time(1, 10, 0, 4) - 2000 + CQM_CREDIT_DELAY;
  blocks(before - 1, &low, &high);
  EXPECT("back after data: y - 15 and y - 2 held back", low, 4 * blocks_per_symbol);
  blocks(before, &low, &high);
  EXPECT("back after data: due with y - 1", low, blocks_per_symbol);

  /* Slot A's row sealed, then a step back of 1,500,000 cycles. C-plane for slot A - 4, which has A's row index
     and arrives before A's seal cycle comes round again, finds no live row. */
  configure(0);
  air = cqm_air_time(1, 10, 0, 13);
  control(&frame, 0, 10, 0, 0, 12, 2, 9, 69);
  cqm_frame(frame.bytes, frame.length, cqm_air_time(1, 10, 0, 12) - 30000, 1);
  old_local = air + 10000;
  release_until(old_local - 60000, old_local);
  step(old_local, -1500000);
  earlier = cqm_air_time(1, 9, 8, 2);
  control(&frame, 1, 9, 8, 0, 2, 2, 9, 70);
  cqm_frame(frame.bytes, frame.length, earlier - 30000, 1);
  EXPECT("back rows: C-plane on time", cqm_counter(dlc + CQM_ONTIME), 2);
  EXPECT("back rows: sealed row not live again", cqm_counter(CQM_GLOBAL(CQM_ROW_STALE)), 0);

  /* A step back of 2^29 cycles and 1,000 drops what y holds, with a credit due 16,384 cycles after the pulse */
  configure(0);
  air = cqm_air_time(1, 200, 0, 5);
  control(&frame, 0, 200, 0, 0, 5, 9, 7, 67);
  cqm_frame(frame.bytes, frame.length, air - 30000, 1);
  uplane(&frame, 0, 200, 0, 0, 5, 7);
  cqm_frame(frame.bytes, frame.length, air - 20000, 1);
  old_local = air - 2000 - 3000;
  release_until(old_local - 40000, old_local);
  step(old_local, -(int64_t)((1u << 29) + 1000));
  local = old_local + 1 - (1u << 29) - 1000;
  blocks(local + 100, &low, &high);
  EXPECT("far back: dropped, credit not yet due", low, blocks_per_symbol);
  blocks(local + CQM_FLUSH_CREDIT_DELAY + CQM_CREDIT_TIMEOUT + 100, &low, &high);
  EXPECT("far back: credit back", high, 0);
  EXPECT("far back: next symbol", cqm_next_symbol(local, &symbol), 1);
  EXPECT("far back: y is the first unreleased", symbol.air, air);
  cqm_symbol_beat(&symbol, 0, &beat);
  EXPECT("far back: y released without its data", beat.beam, 0);

  /* y's row stops being live, so C-plane for a slot of the walk with its row index is stored */
  uint64_t walk = cqm_air_time(1, 91, 0, 3);
  control(&frame, 1, 91, 0, 0, 3, 2, 8, 68);
  cqm_frame(frame.bytes, frame.length, walk - 30000, 1);
  EXPECT("far back: walk's C-plane on time", cqm_counter(dlc + CQM_ONTIME), 2);
  EXPECT("far back: row not stale", cqm_counter(CQM_GLOBAL(CQM_ROW_STALE)), 0);
}

/* The hold of an epoch write: one flush per entry, the end moved by a second write, and an enable cleared
   during it */
static void hold(void) {
  const int first = 1, second = 4 * 3 + 1;
  const uint64_t write = 60000000;
  cqm_symbol_t symbol;
  configure(0);
  wr(CQM_REG_EAXC_DL + 4 * 3, 0x0033 | 1u << 16 | 2u << 17 | 1u << 20, 0);
  wr(CQM_REG_LATENCY_DL + 4 * second, 2100, 0);
  wr(CQM_REG_STREAM_DL + 4 * second, 24 | 1u << 31, 0);
  wr(CQM_REG_EPOCH_LO, 1000, write - 20);
  wr(CQM_REG_EPOCH_HI, 0, write);
  const uint64_t bound = write + 3 * 3 + CQM_FLUSH_DONE_BOUND, again = bound + 8;
  EXPECT("hold: busy", cqm_apb(CQM_REG_DL_FLUSH, 0, 0, 0, write + 100, 1).value, 1);
  EXPECT("hold: busy until the last entry's bound", cqm_apb(CQM_REG_DL_FLUSH, 0, 0, 0, bound + 1, 1).value, 0);
  EXPECT("hold: flush done", cqm_apb(CQM_REG_IRQ_STATUS, 0, 0, 0, bound + 3, 1).value >> CQM_IRQ_FLUSH_DONE & 1, 1);
  cqm_apb(CQM_REG_IRQ_STATUS, 1, 1u << CQM_IRQ_FLUSH_DONE, 0xF, bound + 4, 1);

  /* A second write and a cleared enable start no flush */
  wr(CQM_REG_EPOCH_HI, 0, again);
  wr(CQM_REG_STREAM_DL + 4 * second, 24, again + 2);
  EXPECT("hold: no busy", cqm_apb(CQM_REG_DL_FLUSH, 0, 0, 0, again + 4, 1).value, 0);
  EXPECT("hold: no second flush done", cqm_apb(CQM_REG_IRQ_STATUS, 0, 0, 0, write + 30000, 1).value >> CQM_IRQ_FLUSH_DONE & 1, 0);
  EXPECT("hold: first release", cqm_next_symbol(write + 1000, &symbol), 1);
  EXPECT("hold: stream kept", symbol.stream, first);
  EXPECT("hold: start rule from the second write", symbol.release >= again + CQM_EPOCH_HOLD + CQM_FIRST_RELEASE_GAP &&
                                                    symbol.release < again + CQM_EPOCH_HOLD + CQM_FIRST_RELEASE_GAP + 17792,
         1);
  EXPECT("hold: cleared stream not released", cqm_next_symbol(symbol.release + 1, &symbol) == 1 && symbol.stream == second, 0);
}

/* A stream enabled shortly before a step back is not running at the step, and starts by the start rule once
   the timeline is valid again */
static void start_after_step(void) {
  const uint64_t enable = 10000000, old_local = enable + 2000;
  const int64_t back = -54000;
  cqm_symbol_t symbol;
  configure_enable_at(0, enable);
  step(old_local, back);
  EXPECT("enabled before a step back: nothing passed over", cqm_counter(CQM_GLOBAL(CQM_REL_MISSED)), 0);
  EXPECT("enabled before a step back: a first release", cqm_next_symbol(old_local + 1 + (uint64_t)back, &symbol), 1);
  EXPECT("enabled before a step back: start rule from the valid timeline", symbol.release,
         cqm_air_time(1, 2, 0, 8) - 2000);
}

int main(void) {
  odu_frame_t frame;
  uint64_t seconds;
  uint32_t ns;

  /* Conversions */
  EXPECT("1000 ns", cqm_ns_to_cycles(1000), 491);
  EXPECT("10 us", cqm_ns_to_cycles(10000), 4915);
  EXPECT("50 us", cqm_ns_to_cycles(50000), 24576);
  EXPECT("1 s", cqm_ns_to_cycles(1000000000), 491520000);
  for (uint64_t t = 491520000000ull; t < 491520000000ull + 5000; t += 7) {
    cqm_local_to_ptp(t, &seconds, &ns);
    EXPECT("round trip", cqm_ptp_to_local(seconds, ns), t);
  }
  cqm_local_to_ptp(491519999, &seconds, &ns);
  EXPECT("last cycle of a second", seconds * 1000000000ull + ns, 999999998);

  /* Symbol starts with epoch 0 */
  cqm_reset();
  EXPECT("mu1 n1", cqm_air_time(1, 0, 0, 1), 17792);
  EXPECT("mu1 n14", cqm_air_time(1, 0, 0, 14), 245760);
  EXPECT("mu1 n15", cqm_air_time(1, 0, 0, 15), 263552);
  EXPECT("mu1 n27", cqm_air_time(1, 0, 0, 27), 473984);
  EXPECT("mu0 n7", cqm_air_time(0, 0, 0, 7), 245760);
  EXPECT("mu0 n8", cqm_air_time(0, 0, 0, 8), 281088);
  EXPECT("mu2 n28", cqm_air_time(2, 0, 0, 28), 245760);
  EXPECT("frame 3 sf 2", cqm_air_time(1, 3, 2, 0), 3 * 4915200 + 2 * 491520);

  /* Registers after reset */
  EXPECT("ID", rd(CQM_REG_ID), 0x43514601);
  EXPECT("ETHERTYPE", rd(CQM_REG_ETHERTYPE), 0xAEFE);
  EXPECT("VLAN_CTRL", rd(CQM_REG_VLAN_CTRL), 1);
  EXPECT("EAXC_FIELDS", rd(CQM_REG_EAXC_FIELDS), 0x8440);
  EXPECT("write ID", wr(CQM_REG_ID, 0, 0), 1);
  EXPECT("NUM_PRB 274", wr(CQM_REG_STREAM_DL, 274 | 1u << 31, 0), 1);
  EXPECT("NUM_PRB 273", wr(CQM_REG_STREAM_DL, 273, 0), 0);
  EXPECT("stream mu 3", wr(CQM_REG_STREAM_DL + 12, 5, 0), 1);
  EXPECT("DEF_MU outside MU_MASK", wr(CQM_REG_EAXC_DL, 1u << 16 | 1u << 17 | 1u << 20, 0), 1);
  EXPECT("strobe", cqm_apb(CQM_REG_CTRL, 1, 1, 0x7, 0, 0).slverr, 1);
  EXPECT("unmapped read", cqm_apb(0x000C, 0, 0, 0, 0, 0).slverr, 1);

  /* Window commit limits: latency 2000 needs T2a_min_up of 4560 cycles */
  configure(0);
  EXPECT("pending", rd(CQM_REG_WIN_CTRL), 2);
  wr(CQM_REG_T2A_MIN_UP, 9277, 2000); /* 4559 cycles */
  wr(CQM_REG_WIN_CTRL, 1, 2000);
  EXPECT("refused below floor, pending set dropped", rd(CQM_REG_WIN_CTRL), 4);
  wr(CQM_REG_T2A_MIN_UP, 9278, 2000); /* 4560 cycles */
  wr(CQM_REG_WIN_CTRL, 1, 2000);
  EXPECT("accepted at floor", rd(CQM_REG_WIN_CTRL), 2);
  wr(CQM_REG_T2A_MIN_UP, 10000, 2000);
  wr(CQM_REG_WIN_CTRL, 1, 2000);

  /* U-plane window edges: frame 1, subframe 0, slot 0, symbol 3; no C-plane, so zeros */
  uint64_t air = cqm_air_time(1, 1, 0, 3);
  EXPECT("air", air, 4915200 + 3 * 17536 + 256);
  int dlu = CQM_COUNTER(CQM_PLANE_DLU, 1, 0);
  uint8_t seq = 0;
  uplane(&frame, seq++, 1, 0, 0, 3, 1);
  cqm_frame(frame.bytes, frame.length, air - 24577, 1);
  EXPECT("early edge - 1", cqm_counter(dlu + CQM_EARLY), 1);
  uplane(&frame, seq++, 1, 0, 0, 3, 1);
  cqm_frame(frame.bytes, frame.length, air - 24576, 1);
  EXPECT("early edge", cqm_counter(dlu + CQM_ONTIME), 1);
  uplane(&frame, seq++, 1, 0, 0, 3, 1);
  cqm_frame(frame.bytes, frame.length, air - 4915, 1);
  EXPECT("late edge", cqm_counter(dlu + CQM_ONTIME), 2);
  uplane(&frame, seq++, 1, 0, 0, 3, 1);
  cqm_frame(frame.bytes, frame.length, air - 4914, 1);
  EXPECT("late edge + 1", cqm_counter(dlu + CQM_LATE), 1);
  EXPECT("no section", cqm_counter(CQM_GLOBAL(CQM_UP_NOMATCH)), 2);
  uplane(&frame, seq, 1, 0, 0, 3, 1);
  frame.bytes[14] = 0x20; /* revision 2 */
  cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  EXPECT("revision", cqm_counter(CQM_GLOBAL(CQM_ECPRI_HDR)), 1);
  cqm_frame(frame.bytes, frame.length, air - 10000, 0);
  EXPECT("abort", cqm_counter(CQM_GLOBAL(CQM_ABORT)), 1);

  /* Frame wrap: reference frame 255, message frameId 0 is one frame later */
  configure(0);
  air = cqm_air_time(1, 256, 0, 0);
  uplane(&frame, 0, 0, 0, 0, 0, 1);
  cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  EXPECT("wrap on time", cqm_counter(dlu + CQM_ONTIME), 1);
  uplane(&frame, 1, 255, 9, 1, 13, 1);
  cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  EXPECT("frame 255 symbol already past is late", cqm_counter(dlu + CQM_LATE), 1);

  /* SEQ_ID: 10 11 12 15 13 13 11 16, then far ahead and far behind */
  configure(0);
  int code = CQM_COUNTER(CQM_PLANE_DLU, 3, 0);
  uint8_t order[] = {10, 11, 12, 15, 13, 13, 11, 16};
  air = cqm_air_time(1, 300, 0, 0);
  for (unsigned i = 0; i < sizeof(order); i++) {
    uplane(&frame, order[i], 300 & 0xFF, 0, 0, 0, 1);
    cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  }
  EXPECT("reorder", cqm_counter(code + CQM_REORDER), 1);
  EXPECT("duplicate", cqm_counter(code + CQM_DUPLICATE), 2);
  EXPECT("missing not yet", cqm_counter(code + CQM_MISSING), 0);
  uplane(&frame, 16 + 32, 300 & 0xFF, 0, 0, 0, 1);
  cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  EXPECT("missing after 32", cqm_counter(code + CQM_MISSING), 1);
  uplane(&frame, 0, 300 & 0xFF, 0, 0, 0, 1);
  cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  EXPECT("far behind", cqm_counter(code + CQM_REORDER), 2);

  /* SEQ_ID: the 32 values below the first count as received */
  configure(0);
  uint8_t start[] = {100, 95, 68, 69, 101, 140};
  for (unsigned i = 0; i < sizeof(start); i++) {
    uplane(&frame, start[i], 300 & 0xFF, 0, 0, 0, 1);
    cqm_frame(frame.bytes, frame.length, air - 10000, 1);
  }
  EXPECT("below first is a duplicate", cqm_counter(code + CQM_DUPLICATE), 2);
  EXPECT("below first is not reordered", cqm_counter(code + CQM_REORDER), 1);
  EXPECT("skipped values are missing", cqm_counter(code + CQM_MISSING), 7);

  /* EAXC_FIELDS widths */
  EXPECT("fields 2+6+4+4", wr(CQM_REG_EAXC_FIELDS, 0x4462, 0), 0);
  EXPECT("fields sum 15", wr(CQM_REG_EAXC_FIELDS, 0x4461, 0), 1);
  EXPECT("fields DU_port 3", wr(CQM_REG_EAXC_FIELDS, 0x4453, 0), 1);
  EXPECT("fields unchanged", rd(CQM_REG_EAXC_FIELDS), 0x4462);

  /* Release content: C-plane then one 9-bit BFP PRB, RE 8 to 11 masked */
  configure(0);
  wr(CQM_REG_EAXC_DL, EAXC | 1u << 16 | 2u << 17 | 1u << 20 | 0x91u << 24, 0);
  {
    odu_header_t h;
    odu_cplane_t c;
    odu_uplane_t u;
    uint8_t prb[28] = {0x02, 0x80, 0x3F, 0xC0};
    memset(&h, 0, sizeof(h));
    memset(&c, 0, sizeof(c));
    memset(&u, 0, sizeof(u));
    cqm_symbol_t symbol;
    cqm_beat_t beat;
    h.destination = DA;
    h.ethertype = 0xAEFE;
    h.revision = 1;
    h.message_type = 2;
    h.eaxc = EAXC;
    h.e_bit = 1;
    c.direction = 1;
    c.frame = 1;
    c.start_symbol = 3;
    c.section_type = 1;
    c.comp_hdr = 0x91;
    c.num_sections = 1;
    c.section[0].id = 9;
    c.section[0].num_prb = 24;
    c.section[0].re_mask = 0xFF0;
    c.section[0].num_symbol = 2;
    c.section[0].beam = 77;
    odu_begin(&frame, &h);
    odu_add_cplane(&frame, &c);
    odu_finish(&frame, &h);
    air = cqm_air_time(1, 1, 0, 3);
    cqm_frame(frame.bytes, frame.length, air - 30000, 1);
    EXPECT("C-plane on time", cqm_counter(CQM_COUNTER(CQM_PLANE_DLC, 1, CQM_ONTIME)), 1);

    h.message_type = 0;
    u.direction = 1;
    u.frame = 1;
    u.symbol = 4;
    u.num_sections = 1;
    u.section[0].id = 9;
    u.section[0].start_prb = 5;
    u.section[0].num_prb = 1;
    u.section[0].prb_count = 1;
    u.section[0].comp_hdr = 0x91;
    u.section[0].payload = prb;
    odu_begin(&frame, &h);
    odu_add_uplane(&frame, &u);
    odu_finish(&frame, &h);
    air = cqm_air_time(1, 1, 0, 4);
    cqm_frame(frame.bytes, frame.length, air - 20000, 1);
    EXPECT("U-plane on time", cqm_counter(dlu + CQM_ONTIME), 1);

    EXPECT("next symbol", cqm_next_symbol(air - 2000, &symbol), 1);
    EXPECT("release", symbol.release, air - 2000);
    EXPECT("symbol id", symbol.symbol, 4);
    cqm_symbol_beat(&symbol, 15, &beat);
    EXPECT("PRB 5 beam", beat.beam, 77);
    EXPECT("RE 0", beat.re[0], 0x03FCFC00);
    EXPECT("RE 1", beat.re[1], 0x00000000);
    cqm_symbol_beat(&symbol, 17, &beat);
    EXPECT("RE 8 masked", beat.re[0], 0);
    cqm_symbol_beat(&symbol, 12, &beat);
    EXPECT("PRB 4 beam", beat.beam, 0);
  }

  drops();
  hold();
  start_after_step();

  printf("%s: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures != 0;
}
