#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "cqf_bfp.h"
#include "cqf_model.h"

#define JOBS 512
#define JOB_FRAGMENTS 64
#define COMMANDS 4096
#define ETH_HEADER 14
#define PACKET_HEADER 12 /* eCPRI common header, ecpriPcid, ecpriSeqid and the application header */
#define MAX_SECTIONS 64
#define LOST_AT_MAC_RESET 8 /* tagged frames a reset of the MAC side can take with it unseen */
#define CONTEXTS 16
#define CREDITS 4096
#define BLOCK_BYTES 64
#define RECENT 16
#define STATUS_SETTLE 1024 /* cycles after a packet's end by which UL_BUF_STATUS is taken to show it */
#define RETIRED 4           /* rows that later slots took over, kept per row for captures still due */

typedef struct {
  uint16_t id;
  int start_symbol, num_symbol, start_prb, num_prb;
  uint16_t re_mask, beam;
  uint8_t comp;
} ul_entry_t;

typedef struct {
  int live;
  uint64_t slot_air;
  uint64_t end; /* start of the slot 2 + extension after */
  int extension;
  int type3; /* holds a type 3 section, so its jobs count from the end of the occasion */
  uint8_t filter_index;
  int count;
  ul_entry_t entry[CQM_ROW_ENTRIES];
} ul_row_t;

typedef struct {
  uint16_t id;
  int start_prb, num_prb;
  uint8_t comp;
  int prb_bytes;
  int offset; /* into the job's data */
} fragment_t;

typedef struct {
  int used, stream, order;
  int landed;
  uint8_t filter_index;
  uint64_t shift; /* from the air time to D of a row that holds a type 3 section, in cycles */
  uint64_t air, started, landed_at, eligible, deadline, head_since;
  int frame, subframe, slot, symbol;
  int fragments;
  fragment_t fragment[JOB_FRAGMENTS];
  int bytes;
  uint8_t data[CQM_MAX_PRB * CQF_BFP_MAX_BYTES];
  int packets, sent;
} job_t;

/* Blocks and descriptors of one capture packet, returned from the head of the queue */
typedef struct {
  uint64_t due;
  int blocks, descriptors;
} credit_t;

typedef struct {
  int used;
  uint64_t air;
  int fragments;
  int queued; /* its credit is queued and due is known */
  uint64_t due;
} context_t;

typedef struct {
  int used, open, admitted, returned, peak_before;
  uint64_t started, ended;
} recent_t;

/* One section header of a planned packet */
typedef struct {
  int packet, fragment, start_prb, num_prb, wire_num_prb;
} piece_t;

/* COVER POINTS */
#define UL_COVER_LIST(X)                                                                                \
  X(UL_WHOLE_CARRIER) X(UL_SPLIT_255) X(UL_SPLIT_MTU) X(UL_TWO_FRAGMENTS) X(UL_PRACH_COMMAND)          \
  X(UL_CAPTURE_TAIL) X(UL_CAPTURE_NO_SECTION) X(UL_VLAN_TAG) X(UL_PADDED) X(UL_SENT_LATE)          \
  X(UL_REFUSED_BLOCKS) X(UL_REFUSED_DESC) X(UL_REFUSED_ALL) X(UL_CREDIT_TIMEOUT) X(UL_CMD_DROPPED)          \
  X(UL_ROW_EXTENDED) X(UL_FILTER_INDEX)
#define UL_COVER_ENUM(name) COVER_##name,
#define UL_COVER_NAME(name) #name,
enum { UL_COVER_LIST(UL_COVER_ENUM) UL_COVER_POINTS };
static const char *const ul_cover_names[] = {UL_COVER_LIST(UL_COVER_NAME)};
static uint32_t ul_cover_hits[UL_COVER_POINTS];

static void cover(int point) { ul_cover_hits[point]++; }

int cqm_ul_cover_report(FILE *out) {
  int missed = 0;
  for (int point = 0; point < UL_COVER_POINTS; point++) {
    fprintf(out, "cover %s %u\n", ul_cover_names[point], ul_cover_hits[point]);
    missed += ul_cover_hits[point] == 0;
  }
  return missed;
}

static struct {
  uint32_t mac_sa_lo, mac_sa_hi, ul_da_lo, ul_da_hi, ul_vlan, ul_mtu;
  uint32_t stream_ul[CQM_STREAMS];
  ul_row_t row[CQM_STREAMS][CQM_ROWS];
  ul_row_t retired[CQM_STREAMS][CQM_ROWS][RETIRED];
  int retired_next[CQM_STREAMS][CQM_ROWS];
  cqm_ulcmd_t command[COMMANDS];
  int command_head, command_tail;
  uint64_t command_leaves[COMMANDS]; /* when each kept command is taken, as the port holds predict */
  uint64_t last_leave;
  uint64_t epoch_write; /* access phase of the last EPOCH_HI write, 0 for none */
  int last_valid[CQM_STREAMS];
  uint64_t last_air[CQM_STREAMS];
  job_t job[JOBS];
  int orders;
  uint8_t seq[CQM_ENTRIES];
  int skips; /* packets a reset of the MAC side may have taken unseen */

  /* Capture buffer */
  credit_t credit[CREDITS];
  int credit_head, credit_tail;
  int blocks, descriptors, peak;
  context_t context[CQM_STREAMS][CONTEXTS];
  struct {
    int open, stream, blocks, descriptors;
    uint32_t abs_symbol;
    uint64_t air, shift;
  } packet; /* the capture packet being taken, or the last one */
  recent_t recent[RECENT]; /* packets whose admission UL_BUF_STATUS may not show yet */
  int recent_next;
  int open_outcomes;
  char open_why[256];
} ul;

static unsigned be16(const uint8_t *p) { return (p[0] << 8) | p[1]; }

void cqm_ul_reset(void) {
  memset(&ul, 0, sizeof(ul));
  ul.ul_mtu = CQM_UL_MTU_RESET;
}

/* REGISTERS */
int cqm_ul_stream_enabled(int stream) { return (stream & 3) != 3 && (ul.stream_ul[stream] >> 31) & 1; }
int cqm_ul_stream_prbs(int stream) { return ul.stream_ul[stream] & 0x1FF; }

int (*cqm_ul_cmd_held)(uint64_t local);

/* A disabled stream has no live row and no last captured symbol */
void cqm_ul_forget_disabled(void) {
  for (int s = 0; s < CQM_STREAMS; s++) {
    if (cqm_ul_stream_running(s)) continue;
    ul.last_valid[s] = 0;
    for (int r = 0; r < CQM_ROWS; r++) {
      ul.row[s][r].live = 0;
      for (int k = 0; k < RETIRED; k++) ul.retired[s][r][k].live = 0;
    }
  }
}

/* Rows hold slots of the previous grid, so an epoch write at t ends every row at t + 1, and no row is live
   from then until t + 1,024 */
#define EPOCH_ROWS_DEAD 1024u

static int epoch_rows_dead(uint64_t t) {
  return ul.epoch_write && (int64_t)(t - (ul.epoch_write + 1)) >= 0 &&
         (int64_t)(t - (ul.epoch_write + EPOCH_ROWS_DEAD)) < 0;
}

void cqm_ul_epoch_write(uint64_t t) {
  ul.epoch_write = t;
  for (int s = 0; s < CQM_STREAMS; s++) {
    for (int r = 0; r < CQM_ROWS; r++) {
      ul_row_t *row = &ul.row[s][r];
      if (row->live && (int64_t)(row->end - (t + 1)) > 0) row->end = t + 1;
      for (int k = 0; k < RETIRED; k++) {
        row = &ul.retired[s][r][k];
        if (row->live && (int64_t)(row->end - (t + 1)) > 0) row->end = t + 1;
      }
    }
  }
}

/* Enabled by STREAM_UL, the entry's enable and its MU_MASK bit, as for downlink */
int cqm_ul_stream_running(int stream) {
  uint32_t entry = cqm_eaxc_ul(stream >> 2);
  return cqm_ul_stream_enabled(stream) && (entry >> 16) & 1 && (entry >> (17 + (stream & 3))) & 1;
}

/* A stream forgets its last captured symbol once local time is 2^28 cycles or more from that symbol's air
   time. Between steps the distance is largest at either end, so each end is shown here. */
void cqm_ul_time_seen(uint64_t local) {
  for (int s = 0; s < CQM_STREAMS; s++) {
    int32_t distance = (int32_t)(uint32_t)(local - ul.last_air[s]);
    if (ul.last_valid[s] && (distance >= (1 << 28) || distance <= -(1 << 28))) ul.last_valid[s] = 0;
  }
}

int cqm_ul_apb(uint32_t address, int write, uint32_t data, uint64_t t, cqm_access_t *result) {
  uint32_t *target = NULL;
  uint32_t mask = 0xFFFFFFFFu;

  if (address >= CQM_REG_STREAM_UL && address < CQM_REG_STREAM_UL + 0x100) {
    int s = (address & 0xFF) >> 2;
    uint32_t prbs = data & 0x1FF;
    if (!write) {
      result->value = ul.stream_ul[s];
      return 1;
    }
    if ((s & 3) == 3 || prbs == 0 || prbs > CQM_MAX_PRB ||
        cqm_ul_enable_refused(&ul.stream_ul[s], data & 0x800001FFu, t)) {
      result->slverr = 1;
      return 1;
    }
    ul.stream_ul[s] = data & 0x800001FFu;
    cqm_ul_forget_disabled();
    return 1;
  }

  switch (address) {
    case CQM_REG_UL_BUF_STATUS:
      result->slverr = write;
      result->exact = 0;
      return 1;
    case CQM_REG_MAC_SA_LO:
      target = &ul.mac_sa_lo;
      break;
    case CQM_REG_MAC_SA_HI:
      target = &ul.mac_sa_hi;
      mask = 0xFFFF;
      break;
    case CQM_REG_UL_DA_LO:
      target = &ul.ul_da_lo;
      break;
    case CQM_REG_UL_DA_HI:
      target = &ul.ul_da_hi;
      mask = 0xFFFF;
      break;
    case CQM_REG_UL_VLAN:
      target = &ul.ul_vlan;
      mask = 0x1EFFF;
      break;
    case CQM_REG_UL_MTU:
      target = &ul.ul_mtu;
      mask = 0x3FFF;
      if (write && (data < CQM_UL_MTU_MIN || data > CQM_UL_MTU_MAX)) {
        result->slverr = 1;
        result->value = ul.ul_mtu;
        return 1;
      }
      break;
    default:
      return 0;
  }
  if (write) *target = data & mask;
  result->value = *target;
  return 1;
}

/* UPLINK ROWS */
static uint64_t slot_start_after(const cqm_resolved_t *where, int mu, int slots) {
  uint64_t frame_count = where->frame_count;
  uint32_t within = (where->abs_slot - (uint32_t)((frame_count * 10) << mu)) & 0xFFFF; /* slot of the frame */
  uint32_t next = within + (uint32_t)slots;
  uint32_t per_frame = 10u << mu;
  frame_count += next / per_frame;
  next %= per_frame;
  return cqm_air_time(mu, frame_count, (int)(next >> mu), (int)(next & ((1u << mu) - 1)) * 14);
}

/* Whole slots that a type 3 section's occasion passes, in samples of 1/30.72 MHz from its slot's start */
static int occasion_extension(const cqm_ul_message_t *message, const cqm_ul_section_t *section, int mu) {
  static const uint32_t prach_samples[4] = {24576, 8192, 6144, 4096};
  int numerology = message->frame_structure & 0xF;
  uint32_t per_symbol = numerology >= 12 ? prach_samples[numerology - 12] : 2048u >> numerology;
  uint32_t samples = message->time_offset + message->cp_length + (uint32_t)section->num_symbol * per_symbol;
  uint32_t slot = 30720u >> mu;
  uint32_t extension = samples ? (samples - 1) / slot : 0;
  return message->type == 3 ? (int)(extension > 31 ? 31 : extension) : 0;
}

void cqm_ul_store(int stream, const cqm_resolved_t *where, const cqm_ul_message_t *message,
                  const cqm_ul_section_t *sections, int count, uint64_t a) {
  int mu = stream & 3;
  int stored = 0, extension = 0, dead = epoch_rows_dead(a);
  ul_row_t *row = &ul.row[stream][where->abs_slot & 3];
  for (int s = 0; s < count; s++) {
    const cqm_ul_section_t *c = &sections[s];
    int live = row->live && (int64_t)(a - row->end) < 0;
    if (live && row->slot_air != where->slot_air) {
      cqm_count(CQM_GLOBAL(CQM_ROW_STALE));
      continue;
    }
    if (!live) {
      int *next = &ul.retired_next[stream][where->abs_slot & 3];
      ul.retired[stream][where->abs_slot & 3][(*next)++ % RETIRED] = *row;
      memset(row, 0, sizeof(*row));
      row->live = 1;
      row->slot_air = where->slot_air;
      row->end = slot_start_after(where, mu, 2);
      row->extension = 0;
    }
    if (row->count == CQM_ROW_ENTRIES) {
      cqm_count(CQM_GLOBAL(CQM_ROW_FULL));
      continue;
    }
    int overlap = 0;
    for (int i = 0; i < row->count; i++) {
      const ul_entry_t *e = &row->entry[i];
      int symbols =
          c->start_symbol < e->start_symbol + e->num_symbol && e->start_symbol < c->start_symbol + c->num_symbol;
      int prbs = c->start_prb < e->start_prb + e->num_prb && e->start_prb < c->start_prb + c->num_prb;
      if (symbols && (e->id == c->id || prbs)) overlap = 1;
    }
    if (overlap) {
      cqm_count(CQM_GLOBAL(CQM_ROW_OVERLAP));
      continue;
    }
    ul_entry_t *e = &row->entry[row->count++];
    e->id = c->id;
    e->start_symbol = c->start_symbol;
    e->num_symbol = c->num_symbol;
    e->start_prb = c->start_prb;
    e->num_prb = c->num_prb;
    e->re_mask = c->re_mask;
    e->beam = c->beam;
    e->comp = message->comp;
    cqm_count(CQM_GLOBAL(CQM_UL_SECTION));
    stored = 1;
    if (occasion_extension(message, c, mu) > extension) extension = occasion_extension(message, c, mu);

    /* Section command, dropped on a full queue while the port is held. The model sees a message before
       the testbench takes the commands ahead of it, so the queue is judged on when each kept command
       leaves: at once outside a hold, one a cycle, and at the end of a hold inside one. */
    int waiting = 0;
    for (int i = ul.command_tail - 1; i >= 0 && i >= ul.command_tail - COMMANDS; i--) {
      if ((int64_t)(ul.command_leaves[i % COMMANDS] - a) <= 0) break;
      waiting++;
    }
    if (waiting >= CQM_UL_CMD_QUEUE && cqm_ul_cmd_held && cqm_ul_cmd_held(a)) {
      cqm_count(CQM_GLOBAL(CQM_UL_CMD_DROP));
      cover(COVER_UL_CMD_DROPPED);
      cqm_raise_irq(CQM_IRQ_UL_CMD_DROP);
      continue;
    }
    uint64_t leave = (int64_t)(ul.last_leave + 1 - a) > 0 ? ul.last_leave + 1 : a;
    while (cqm_ul_cmd_held && cqm_ul_cmd_held(leave)) leave++;
    ul.last_leave = leave;
    ul.command_leaves[ul.command_tail % COMMANDS] = leave;
    cqm_ulcmd_t *command = &ul.command[ul.command_tail++ % COMMANDS];
    int prach = message->type == 3;
    command->stream = stream;
    command->section_type = message->type;
    command->frame = message->frame;
    command->subframe = message->subframe;
    command->slot = message->slot;
    command->start_symbol = c->start_symbol;
    command->num_symbol = c->num_symbol;
    command->section_id = c->id;
    command->start_prb = c->start_prb;
    command->num_prb = c->num_prb;
    command->re_mask = c->re_mask;
    command->beam = c->beam;
    command->freq_offset = prach ? (int)c->freq_offset : 0;
    command->frame_structure = prach ? message->frame_structure : 0;
    command->time_offset = prach ? message->time_offset : 0;
    command->cp_length = prach ? message->cp_length : 0;
    if (prach && (message->frame_structure & 0xF) >= 12) cover(COVER_UL_PRACH_COMMAND);
  }

  /* The message's filterIndex and any longer occasion take effect with its sections */
  if (stored) {
    row->filter_index = message->filter_index;
    if (message->type == 3) row->type3 = 1;
    if (extension > row->extension) {
      cover(COVER_UL_ROW_EXTENDED);
      row->extension = extension;
      row->end = slot_start_after(where, mu, 2 + extension);
    }
  }

  /* Just after an epoch write the sections count and queue their commands, but the row is not live */
  if (dead) row->live = 0;
}

int cqm_ulcmd_pending(void) { return ul.command_tail - ul.command_head; }

int cqm_ulcmd_next(cqm_ulcmd_t *command) {
  if (ul.command_head == ul.command_tail) return 0;
  *command = ul.command[ul.command_head++ % COMMANDS];
  return 1;
}

/* CAPTURE BUFFER */
static int credit_pop(void) {
  const credit_t *credit = &ul.credit[ul.credit_head++ % CREDITS];
  ul.blocks -= credit->blocks;
  ul.descriptors -= credit->descriptors;
  return credit->blocks;
}

/* Every credit due at or before a leaves from the head. One that waited 65,536 cycles past its due time
   has left by then too, and is therefore also due at a. */
static int credit_return(uint64_t a) {
  int blocks = 0;
  while (ul.credit_head != ul.credit_tail && (int64_t)(a - ul.credit[ul.credit_head % CREDITS].due) >= 0)
    blocks += credit_pop();
  return blocks;
}

__attribute__((format(printf, 1, 2))) static void open_outcome(const char *format, ...) {
  va_list args;
  if (!ul.open_outcomes++) {
    va_start(args, format);
    vsnprintf(ul.open_why, sizeof(ul.open_why), format, args);
    va_end(args);
  }
}

/* Returns the counter of the first check that refuses the fragment, or -1 if it is admitted */
static int admit(context_t *context, uint64_t air, int blocks, uint64_t a) {
  if (context->used && context->air != air) {
    if (context->queued && (int64_t)(a - context->due) >= 0)
      memset(context, 0, sizeof(*context));
    else {
      open_outcome("capture of air %llu at %llu meets the context of air %llu before its credit is due",
                   (unsigned long long)air, (unsigned long long)a, (unsigned long long)context->air);
      return CQM_CTX_BUSY;
    }
  }
  if (context->used && context->queued) {
    open_outcome("capture of air %llu at %llu finds its own context already queued", (unsigned long long)air,
                 (unsigned long long)a);
    return CQM_CTX_SEALED;
  }
  if (context->fragments == CQM_CONTEXT_DESCRIPTORS) return CQM_DL_DESC;
  if (ul.blocks + blocks > CQM_UL_BLOCKS || ul.descriptors == CQM_DESCRIPTORS) return CQM_DL_EXHAUST;
  context->used = 1;
  context->air = air;
  context->fragments++;
  ul.blocks += blocks;
  ul.descriptors++;
  ul.packet.blocks += blocks;
  ul.packet.descriptors++;
  ul.recent[(ul.recent_next + RECENT - 1) % RECENT].admitted += blocks;
  if (ul.blocks > ul.peak) ul.peak = ul.blocks;
  return -1;
}

/* Blocks reserved at t and the peak, as bounds. The specification does not say when an admission or a
   return at a judge shows in UL_BUF_STATUS, so a packet still arriving, or one that ended less than
   STATUS_SETTLE cycles before t, counts either way. A head credit leaves by the timeout 65,536 cycles
   after it is due or after the credit before it left, whichever is later. */
void cqm_ul_buf_bounds(uint64_t t, uint32_t slack, uint32_t *low, uint32_t *high, uint32_t *peak_low,
                       uint32_t *peak_high) {
  int admitted = 0, returned = 0, peak_before = ul.peak;
  for (int i = 0; i < RECENT; i++) {
    const recent_t *packet = &ul.recent[i];
    if (!packet->used || (!packet->open && (int64_t)(t - packet->ended) >= STATUS_SETTLE)) continue;
    admitted += packet->admitted;
    returned += packet->returned;
    if (packet->peak_before < peak_before) peak_before = packet->peak_before;
  }
  int certain = ul.blocks + returned, possible = ul.blocks;
  uint64_t left = 0;
  int first = 1;
  for (int i = ul.credit_head; i != ul.credit_tail; i++) {
    const credit_t *credit = &ul.credit[i % CREDITS];
    uint64_t leaves = credit->due + CQM_CREDIT_TIMEOUT;
    if (!first && (int64_t)(left - leaves) > 0) leaves = left;
    first = 0;
    left = leaves;
    if ((int64_t)(t - leaves) < 0) break;
    possible -= credit->blocks;
    if ((int64_t)(t - slack - leaves) >= 0) {
      certain -= credit->blocks;
      cover(COVER_UL_CREDIT_TIMEOUT);
    }
  }
  *low = (uint32_t)(possible - admitted);
  *high = (uint32_t)certain;
  *peak_low = (uint32_t)peak_before;
  *peak_high = (uint32_t)ul.peak;
}

/* Captures whose outcome the specification leaves open, with the first of them */
int cqm_ul_open_outcomes(char *why, size_t why_size) {
  snprintf(why, why_size, "%s", ul.open_why);
  return ul.open_outcomes;
}

/* CAPTURE */
static job_t *job_new(void) {
  for (int i = 0; i < JOBS; i++)
    if (!ul.job[i].used) {
      memset(&ul.job[i], 0, sizeof(job_t));
      ul.job[i].used = 1;
      return &ul.job[i];
    }
  return NULL;
}

/* Returns the job the packet makes, -1 if it makes none */
int cqm_ul_capture_start(const cqm_capture_t *capture, uint64_t t) {
  int stream = capture->stream, mu = stream & 3;
  cqm_resolved_t where = cqm_resolve(t, mu, capture->frame, capture->subframe, capture->slot, capture->symbol);

  /* Discarded whole */
  cqm_ul_time_seen(t);
  if (!cqm_ul_stream_running(stream) || !where.ok || !cqm_timeline_valid(t) ||
      (ul.last_valid[stream] && (int32_t)(uint32_t)(where.air - ul.last_air[stream]) <= 0)) {
    cqm_count(CQM_GLOBAL(CQM_UL_CAP_DROP));
    return -1;
  }
  ul.last_valid[stream] = 1;
  ul.last_air[stream] = where.air;

  /* Sections of the symbol. A frame reaches the model when the testbench takes its command, which can be
     well ahead of a capture, so later slots may already have taken over the row. */
  const ul_row_t *row = &ul.row[stream][where.abs_slot & 3];
  for (int k = 0; k < RETIRED && row->slot_air != where.slot_air; k++)
    row = &ul.retired[stream][where.abs_slot & 3][k];
  int live = row->live && (int64_t)(t - row->end) < 0 && row->slot_air == where.slot_air && !epoch_rows_dead(t);
  int carrier = cqm_ul_stream_prbs(stream);
  static job_t scratch;
  static fragment_t candidate[CQM_MAX_PRB];
  static uint8_t staged[CQM_MAX_PRB * CQF_BFP_MAX_BYTES];
  job_t *job = &scratch;
  int candidates = 0, staged_bytes = 0;
  memset(job, 0, sizeof(*job));
  int previous = -1, disorder = capture->tail_beats != 0;
  fragment_t *open = NULL;
  int open_section = -1;
  for (int i = 0; i < capture->prbs; i++) {
    int prb = capture->prb[i];
    if (prb <= previous || prb >= carrier) {
      disorder = 1;
      continue;
    }
    previous = prb;
    int section = -1;
    for (int k = 0; live && k < row->count; k++) {
      const ul_entry_t *e = &row->entry[k];
      if (capture->symbol >= e->start_symbol && capture->symbol < e->start_symbol + e->num_symbol &&
          prb >= e->start_prb && prb < e->start_prb + e->num_prb)
        section = k;
    }
    if (section < 0) {
      open = NULL;
      continue;
    }
    const ul_entry_t *e = &row->entry[section];
    if (!open || open_section != section || open->start_prb + open->num_prb != prb) {
      open = &candidate[candidates++];
      open->id = e->id;
      open->start_prb = prb;
      open->num_prb = 0;
      open->comp = e->comp;
      open->prb_bytes = cqf_bfp_prb_bytes(e->comp);
      open->offset = staged_bytes;
      open_section = section;
    }
    uint8_t packed[CQF_BFP_MAX_BYTES];
    int bytes = cqf_bfp_compress_prb(capture->iq[i], e->comp, e->re_mask, packed);
    memcpy(staged + staged_bytes, packed, (size_t)bytes);
    staged_bytes += bytes;
    open->num_prb++;
  }
  if (disorder) cqm_count(CQM_GLOBAL(CQM_UL_CAP_ORDER));
  if (capture->tail_beats) cover(COVER_UL_CAPTURE_TAIL);
  if (candidates == 0) {
    cover(COVER_UL_CAPTURE_NO_SECTION);
    return -1;
  }
  if (candidates > 1) cover(COVER_UL_TWO_FRAGMENTS);

  /* Admission, fragment by fragment as of the first beat */
  int returned = credit_return(t);
  ul.recent[ul.recent_next % RECENT] = (recent_t){1, 1, 0, returned, ul.peak, t, 0};
  ul.recent_next++;
  ul.packet.open = 1;
  ul.packet.stream = stream;
  ul.packet.abs_symbol = where.abs_symbol;
  ul.packet.air = where.air;
  ul.packet.shift = live && row->type3 ? (uint64_t)(row->extension + 1) * (CQM_CYCLES_PER_SUBFRAME >> mu) : 0;
  ul.packet.blocks = ul.packet.descriptors = 0;
  context_t *context = &ul.context[stream][where.abs_symbol % CONTEXTS];
  for (int f = 0; f < candidates; f++) {
    const fragment_t *fragment = &candidate[f];
    int bytes = fragment->num_prb * fragment->prb_bytes;
    int refused = admit(context, where.air, (bytes + BLOCK_BYTES - 1) / BLOCK_BYTES, t);
    if (refused >= 0) {
      cqm_count(CQM_GLOBAL(CQM_UL_EXHAUST));
      cover(refused == CQM_DL_DESC ? COVER_UL_REFUSED_DESC : COVER_UL_REFUSED_BLOCKS);
      continue;
    }
    fragment_t *admitted = &job->fragment[job->fragments++];
    *admitted = *fragment;
    admitted->offset = job->bytes;
    memcpy(job->data + job->bytes, staged + fragment->offset, (size_t)bytes);
    job->bytes += bytes;
  }
  if (job->fragments == 0) {
    cover(COVER_UL_REFUSED_ALL);
    return -1;
  }

  job_t *kept = job_new();
  if (!kept) {
    printf("ERROR model: job table full\n");
    return -1;
  }
  *kept = *job;
  kept->used = 1;
  kept->stream = stream;
  kept->order = ul.orders++;
  kept->air = where.air;
  kept->shift = ul.packet.shift;
  kept->filter_index = live ? row->filter_index : 0;
  if (kept->filter_index) cover(COVER_UL_FILTER_INDEX);
  kept->started = t;
  kept->frame = capture->frame;
  kept->subframe = capture->subframe;
  kept->slot = capture->slot;
  kept->symbol = capture->symbol;
  return (int)(kept - ul.job);
}

/* The packet's credit is queued even when every fragment was refused, for the order of the queue */
void cqm_ul_capture_end(int index, uint64_t t) {
  job_t *job;
  if (ul.packet.open) {
    context_t *context = &ul.context[ul.packet.stream][ul.packet.abs_symbol % CONTEXTS];
    uint64_t due = ul.packet.air + ul.packet.shift + cqm_window(t, CQM_W_TA3_MAX) + CQM_CREDIT_DELAY;
    ul.packet.open = 0;
    ul.recent[(ul.recent_next + RECENT - 1) % RECENT].open = 0;
    ul.recent[(ul.recent_next + RECENT - 1) % RECENT].ended = t;
    if (ul.credit_tail - ul.credit_head == CREDITS) {
      open_outcome("credit queue of the model full");
    } else {
      ul.credit[ul.credit_tail++ % CREDITS] = (credit_t){due, ul.packet.blocks, ul.packet.descriptors};
    }
    if (context->used && context->air == ul.packet.air) {
      context->queued = 1;
      context->due = due;
    }
  }
  if (index < 0) return;
  job = &ul.job[index];
  job->landed = 1;
  job->landed_at = t;
  job->eligible = job->air + job->shift + cqm_window(t, CQM_W_TA3_MIN);
  job->deadline = job->air + job->shift + cqm_window(t, CQM_W_TA3_MAX);
}

uint64_t cqm_ul_job_eligible(int index) { return ul.job[index].eligible; }

/* PACKET BUILD */
static int up_comp(int stream) { return (cqm_eaxc_ul(stream >> 2) >> 22) & 1; }

static int plan(const job_t *job, piece_t *pieces) {
  int header = 4 + 2 * up_comp(job->stream);
  int mtu = (int)ul.ul_mtu, carrier = cqm_ul_stream_prbs(job->stream);
  int packet = 0, size = PACKET_HEADER, count = 0;
  for (int f = 0; f < job->fragments; f++) {
    const fragment_t *fragment = &job->fragment[f];
    int next = fragment->start_prb, left = fragment->num_prb;
    int whole = fragment->start_prb == 0 && fragment->num_prb == carrier && size == PACKET_HEADER &&
                PACKET_HEADER + header + carrier * fragment->prb_bytes <= mtu;
    if (whole) {
      cover(COVER_UL_WHOLE_CARRIER);
      pieces[count++] = (piece_t){packet, f, 0, carrier, 0};
      size += header + carrier * fragment->prb_bytes;
      continue;
    }
    while (left > 0) {
      int room = (mtu - size - header) / fragment->prb_bytes;
      int n = left < 255 ? left : 255;
      if (size + header > mtu) room = 0;
      if (n == 255 && left > 255 && room > 255) cover(COVER_UL_SPLIT_255);
      if (room < n) n = room;
      if (n > 0 && n < left && n == room) cover(COVER_UL_SPLIT_MTU);
      if (n <= 0) {
        packet++;
        size = PACKET_HEADER;
        continue;
      }
      if (count == MAX_SECTIONS * 8) return count;
      pieces[count++] = (piece_t){packet, f, next, n, n};
      size += header + n * fragment->prb_bytes;
      next += n;
      left -= n;
    }
  }
  return count;
}

static int packets_of(const job_t *job) {
  piece_t pieces[MAX_SECTIONS * 8];
  int count = plan(job, pieces);
  return count ? pieces[count - 1].packet + 1 : 0;
}

static void put(uint8_t *out, int *at, uint64_t value, int bytes) {
  for (int i = bytes - 1; i >= 0; i--) out[(*at)++] = (uint8_t)(value >> (8 * i));
}

__attribute__((format(printf, 2, 3))) static void note(cqm_packet_t *p, const char *format, ...) {
  size_t used = strlen(p->belief);
  va_list args;
  va_start(args, format);
  vsnprintf(p->belief + used, sizeof(p->belief) - used, format, args);
  va_end(args);
}

static void note_list(cqm_packet_t *p, const char *field, const int *values, int count) {
  note(p, ", \"%s\": [", field);
  for (int i = 0; i < count; i++) note(p, i ? ", %d" : "%d", values[i]);
  note(p, "]");
}

/* Bytes of packet k of a job, with the SEQ_ID given */
static void build(const job_t *job, int k, uint8_t seq_id, cqm_packet_t *out) {
  piece_t pieces[MAX_SECTIONS * 8];
  int count = plan(job, pieces), at = 0;
  int entry = job->stream >> 2, compressed_header = up_comp(job->stream);
  uint16_t eaxc = (uint16_t)cqm_eaxc_ul(entry);
  uint8_t *b = out->bytes;
  int ids[MAX_SECTIONS * 8], starts[MAX_SECTIONS * 8], nums[MAX_SECTIONS * 8], widths[MAX_SECTIONS * 8];
  int methods[MAX_SECTIONS * 8], sections = 0;

  memset(out, 0, sizeof(*out));
  put(b, &at, ((uint64_t)(ul.ul_da_hi & 0xFFFF) << 32) | ul.ul_da_lo, 6);
  put(b, &at, ((uint64_t)(ul.mac_sa_hi & 0xFFFF) << 32) | ul.mac_sa_lo, 6);
  if ((ul.ul_vlan >> 16) & 1) {
    put(b, &at, 0x8100, 2);
    put(b, &at, ((ul.ul_vlan >> 13) & 7) << 13 | (ul.ul_vlan & 0xFFF), 2);
  }
  put(b, &at, cqm_ethertype(), 2);
  int ecpri = at;
  put(b, &at, 0x1000, 2);
  put(b, &at, 0, 2); /* size, below */
  put(b, &at, eaxc, 2);
  put(b, &at, seq_id, 1);
  put(b, &at, 0x80, 1);
  put(b, &at, 0x10 | job->filter_index, 1);
  put(b, &at, (uint64_t)job->frame, 1);
  put(b, &at, (uint64_t)((job->subframe << 12) | ((job->slot & 0x3F) << 6) | (job->symbol & 0x3F)), 2);

  for (int i = 0; i < count; i++) {
    const piece_t *piece = &pieces[i];
    const fragment_t *fragment = &job->fragment[piece->fragment];
    if (piece->packet != k) continue;
    put(b, &at, ((uint64_t)fragment->id << 12) | (uint64_t)(piece->start_prb & 0x3FF), 3);
    put(b, &at, (uint64_t)piece->wire_num_prb, 1);
    if (compressed_header) {
      put(b, &at, fragment->comp, 1);
      put(b, &at, 0, 1);
    }
    int offset = fragment->offset + (piece->start_prb - fragment->start_prb) * fragment->prb_bytes;
    memcpy(b + at, job->data + offset, (size_t)(piece->num_prb * fragment->prb_bytes));
    at += piece->num_prb * fragment->prb_bytes;
    ids[sections] = fragment->id;
    starts[sections] = piece->start_prb;
    nums[sections] = piece->wire_num_prb;
    widths[sections] = fragment->comp >> 4;
    methods[sections] = fragment->comp & 0xF;
    sections++;
  }
  int size = at - ecpri - 4;
  b[ecpri + 2] = (uint8_t)(size >> 8);
  b[ecpri + 3] = (uint8_t)size;
  if (at < CQM_MIN_FRAME) cover(COVER_UL_PADDED);
  if ((ul.ul_vlan >> 16) & 1) cover(COVER_UL_VLAN_TAG);
  while (at < CQM_MIN_FRAME) b[at++] = 0;
  out->length = at;
  out->stream = job->stream;
  out->job = (int)(job - ul.job);
  out->index = k;
  out->last = k == job->packets - 1;
  out->air = job->air;
  out->eligible = job->eligible;
  out->deadline = job->deadline;

  /* Fields as tshark decodes them, with its default eAxC split */
  note(out, "{\"eth.dst\": \"%02x:%02x:%02x:%02x:%02x:%02x\"", b[0], b[1], b[2], b[3], b[4], b[5]);
  int ecpri_fields[1] = {0};
  note_list(out, "ecpri.type", ecpri_fields, 1);
  int value[1] = {size};
  note_list(out, "ecpri.size", value, 1);
  int du[1] = {eaxc >> 14}, band[1] = {(eaxc >> 8) & 0x3F}, cc[1] = {(eaxc >> 4) & 0xF}, ru[1] = {eaxc & 0xF};
  note_list(out, "oran_fh_cus.du_port_id", du, 1);
  note_list(out, "oran_fh_cus.bandsector_id", band, 1);
  note_list(out, "oran_fh_cus.cc_id", cc, 1);
  note_list(out, "oran_fh_cus.ru_port_id", ru, 1);
  int seq[1] = {seq_id}, direction[1] = {0}, frame[1] = {job->frame}, subframe[1] = {job->subframe};
  int slot[1] = {job->slot}, symbol[1] = {job->symbol};
  note_list(out, "oran_fh_cus.sequence_id", seq, 1);
  note_list(out, "oran_fh_cus.data_direction", direction, 1);
  int filter[1] = {job->filter_index};
  if (job->filter_index) note_list(out, "oran_fh_cus.filterIndex", filter, 1);
  note_list(out, "oran_fh_cus.frameId", frame, 1);
  note_list(out, "oran_fh_cus.subframe_id", subframe, 1);
  note_list(out, "oran_fh_cus.slotId", slot, 1);
  note_list(out, "oran_fh_cus.symbolId", symbol, 1);
  note_list(out, "oran_fh_cus.sectionId", ids, sections);
  note_list(out, "oran_fh_cus.startPrbu", starts, sections);
  note_list(out, "oran_fh_cus.numPrbu", nums, sections);
  if (compressed_header) {
    note_list(out, "oran_fh_cus.udCompHdrWidth", widths, sections);
    note_list(out, "oran_fh_cus.udCompHdrMeth", methods, sections);
  }
  note(out, "}");
}

/* EGRESS */
static job_t *head_of(int stream) {
  job_t *head = NULL;
  for (int i = 0; i < JOBS; i++) {
    job_t *job = &ul.job[i];
    if (job->used && job->stream == stream && (!head || job->order < head->order)) head = job;
  }
  return head;
}

static int header_offset(const uint8_t *frame) { return ETH_HEADER + (be16(frame + 12) == 0x8100 ? 4 : 0); }

/* The packet a stream's head job sends next, with the SEQ_ID due */
int cqm_ul_peek(int stream, cqm_packet_t *out) {
  job_t *job = head_of(stream);
  if (!job || !job->landed) return 0;
  if (!job->packets) job->packets = packets_of(job);
  build(job, job->sent, ul.seq[stream >> 2], out);
  return 1;
}

/* The job after the given one on its stream, in capture order */
static job_t *next_of(const job_t *job) {
  job_t *next = NULL;
  for (int i = 0; i < JOBS; i++) {
    job_t *other = &ul.job[i];
    if (other->used && other->stream == job->stream && other->order > job->order &&
        (!next || other->order < next->order))
      next = other;
  }
  return next;
}

/* Retires every packet of a stream ahead of packet k of the given job, each lost to a reset */
static void pass_over(job_t *job, int k) {
  job_t *head = head_of(job->stream);
  while (head && head != job) {
    job_t *next = next_of(head);
    for (; head->sent < head->packets; head->sent++) cqm_count(CQM_GLOBAL(CQM_TX_LOST));
    head->used = 0;
    head = next;
  }
  for (; job->sent < k; job->sent++) cqm_count(CQM_GLOBAL(CQM_TX_LOST));
}

/* Matches an emitted frame to the next packet of its stream and checks it. After a reset of the MAC side
   the packets that it took unseen are passed over, counted lost, and their SEQ_IDs skipped. Returns 0 if
   it matches, 1 with a reason otherwise, and -1 if too little of a cut frame came to tell its stream. */
int cqm_ul_take(const uint8_t *frame, int length, uint64_t presented, int cut, cqm_packet_t *out, char *why,
                size_t why_size) {
  int e = header_offset(frame);
  why[0] = 0;
  if (length < e + 12) {
    if (!cut) snprintf(why, why_size, "frame of %d bytes has no U-plane header", length);
    return cut ? -1 : 1;
  }
  uint16_t eaxc = (uint16_t)be16(frame + e + 4);
  int entry = -1;
  for (int n = 0; n < CQM_ENTRIES && entry < 0; n++)
    if (((cqm_eaxc_ul(n) >> 16) & 1) && (cqm_eaxc_ul(n) & 0xFFFF) == eaxc) entry = n;
  if (entry < 0) {
    snprintf(why, why_size, "ecpriPcid 0x%04x is no enabled uplink entry", eaxc);
    return 1;
  }
  int fields = (int)((frame[e + 9] << 16) | be16(frame + e + 10));
  uint8_t seq_id = ul.seq[entry];

  /* The packet each stream of the entry sends next, or one a few packets further on after a reset */
  job_t *chosen = NULL;
  int chosen_k = 0, skipped = 0, exact = 0;
  cqm_packet_t candidate;
  for (int mu = 0; mu < 3 && !exact; mu++) {
    job_t *job = head_of((entry << 2) | mu);
    int k = job ? job->sent : 0;
    for (int skip = 0; job && skip <= ul.skips && !exact; skip++, k++) {
      if (!job->landed) break;
      if (!job->packets) job->packets = packets_of(job);
      if (k >= job->packets) {
        job = next_of(job);
        k = 0;
        if (!job || !job->landed) break;
        if (!job->packets) job->packets = packets_of(job);
      }
      build(job, k, (uint8_t)(seq_id + skip), &candidate);
      int job_fields = (job->frame << 16) | (job->subframe << 12) | ((job->slot & 0x3F) << 6) | job->symbol;
      if (job_fields != fields) continue;
      int same = candidate.length == length || (cut && length < candidate.length);
      for (int i = 0; same && i < length && i < candidate.length; i++)
        if (i != e + 6 && frame[i] != candidate.bytes[i]) same = 0;
      if (!chosen || same) {
        chosen = job;
        chosen_k = k;
        skipped = skip;
        *out = candidate;
        exact = same;
      }
    }
  }
  if (!chosen) {
    snprintf(why, why_size, "entry %d frame %d sf %d slot %d symbol %d matches no packet due", entry,
             frame[e + 9], frame[e + 10] >> 4, (be16(frame + e + 10) >> 6) & 0x3F, frame[e + 11] & 0x3F);
    return 1;
  }
  if (exact && skipped) pass_over(chosen, chosen_k);

  /* Content and SEQ_ID. A packet lost to a reset keeps the SEQ_ID it was given. */
  uint8_t due = (uint8_t)(seq_id + skipped);
  if (!exact) {
    int first = 0;
    while (first < length && first < out->length && (first == e + 6 || frame[first] == out->bytes[first])) first++;
    snprintf(why, why_size,
             "stream %d frame %d sf %d slot %d symbol %d packet %d: %d bytes, expected %d, first difference at "
             "byte %d (0x%02x, expected 0x%02x)",
             chosen->stream, chosen->frame, chosen->subframe, chosen->slot, chosen->symbol, out->index, length,
             out->length, first, first < length ? frame[first] : 0, first < out->length ? out->bytes[first] : 0);
  } else if (frame[e + 6] != due) {
    snprintf(why, why_size, "entry %d SEQ_ID %d, expected %d", entry, frame[e + 6], due);
  }
  ul.seq[entry] = (uint8_t)(frame[e + 6] + 1);
  if (exact) ul.skips = 0;
  chosen->sent++;
  if (chosen->sent >= chosen->packets) {
    job_t *next;
    chosen->used = 0;
    next = head_of(chosen->stream);
    if (next) next->head_since = presented;
  }
  return why[0] != 0;
}

/* The job of the packet whose first beat was presented must not pass over one with an earlier deadline
   that has been eligible, landed and at the head of its stream for the margin, unless four other jobs
   are partly sent. */
int cqm_ul_edf_check(const cqm_packet_t *packet, uint64_t presented, char *why, size_t why_size) {
  int partly = 0;
  why[0] = 0;
  for (int i = 0; i < JOBS; i++) {
    const job_t *job = &ul.job[i];
    if (job->used && i != packet->job && job->sent > 0 && job->sent < job->packets) partly++;
  }
  if (partly >= CQM_TX_IN_PROGRESS) return 0;
  for (int stream = 0; stream < CQM_STREAMS; stream++) {
    const job_t *head = head_of(stream);
    if (!head || (int)(head - ul.job) == packet->job || !head->landed) continue;
    uint64_t since = head->eligible;
    if ((int64_t)(head->landed_at - since) > 0) since = head->landed_at;
    if ((int64_t)(head->head_since - since) > 0) since = head->head_since;
    if ((int64_t)(presented - since) < CQM_EDF_MARGIN) continue;
    if ((int32_t)((uint32_t)head->deadline - (uint32_t)packet->deadline) < 0) {
      snprintf(why, why_size,
               "stream %d packet %d (deadline %llu) passed over stream %d symbol %d (deadline %llu, waiting "
               "since %llu)",
               packet->stream, packet->index, (unsigned long long)packet->deadline, stream, head->symbol,
               (unsigned long long)head->deadline, (unsigned long long)since);
      return 1;
    }
  }
  return 0;
}

void cqm_ul_sent(const cqm_packet_t *packet, uint64_t egress) {
  cqm_count(CQM_COUNTER(CQM_PLANE_ULC, packet->stream, CQM_UL_SENT));
  if ((int64_t)(egress - packet->deadline) > 0) {
    cover(COVER_UL_SENT_LATE);
    cqm_count(CQM_COUNTER(CQM_PLANE_ULC, packet->stream, CQM_UL_LATE));
  }
}

/* Frames handed to the crossing and a frame cut too short to tell are lost unseen, so the next frame
   matched may skip their packets */
void cqm_ul_mac_reset(void) { ul.skips += LOST_AT_MAC_RESET; }

/* Packets that MAC resets may have taken unseen, until a later packet of the entry shows how many */
int cqm_ul_skips_open(void) { return ul.skips; }

/* Reports the first job still holding packets */
int cqm_ul_jobs_left(char *why, size_t why_size) {
  int left = 0;
  why[0] = 0;
  for (int i = 0; i < JOBS; i++) {
    const job_t *job = &ul.job[i];
    if (!job->used) continue;
    if (!left)
      snprintf(why, why_size, "stream %d frame %d sf %d slot %d symbol %d: %d of %d packets sent", job->stream,
               job->frame, job->subframe, job->slot, job->symbol, job->sent,
               job->packets ? job->packets : packets_of(job));
    left++;
  }
  return left;
}

/* The tshark settings the egress frames need */
int cqm_ul_carrier_prefs(char *out, size_t size) {
  int carrier = 0;
  for (int s = 0; s < CQM_STREAMS; s++)
    if (cqm_ul_stream_enabled(s) && cqm_ul_stream_prbs(s) > carrier) carrier = cqm_ul_stream_prbs(s);
  return snprintf(out, size, "oran_fh_cus.oran.rbs_in_uplane_section:%d\n", carrier ? carrier : 273);
}
