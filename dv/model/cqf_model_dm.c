#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "cqf_model.h"

#define DM_IDS 256
#define DM_PAYLOAD 20
#define DM_EXPECTED 1024
#define DM_RECEIVED 1024
#define DM_STARTS 16
#define NS_PER_SECOND 1000000000ll
#define SECONDS_MASK 0xFFFFFFFFFFFFull
#define LAUNCH_GRID 1536u
#define LAUNCH_GAP 4096u
#define LAUNCH_SPACING (11u * LAUNCH_GRID) /* from one one-step launch cycle to the next, at least */
#define LAUNCH_SLACK 64u
#define LATE_TAKE_LEAD 2304u /* from the take of a start to its launch cycle, at least */
#define LAUNCH_HOLD 2048u /* before the launch, the egress starts no other frame */
#define CROSSING_LAG 64u  /* from entering the egress crossing to the first beat at the MAC, at most */
#define SETTLE 1024u             /* events closer than this may reach the design in either order */
#define PRESENT_SETTLE 200u      /* from entering the crossing to the model seeing the frame */
#define ANSWER_BOUND 2048u       /* an answer leaves within this of its cause, one uplink frame and owd's work */
#define START_QUEUE 4
#define START_TAKE 128u /* a start is taken within this once it may be, behind the job in progress */
#define START_HISTORY 64
#define HOLDS 16
#define HELD_ANSWERS 5   /* four in the egress and one built */
#define HOLD_EDGE 300u   /* a message this close to a hold edge may fall either side */
#define PLACE_LAG 128u   /* from a message's end to the cycle it takes the waiting place, at most */
#define FRAMES_OUT 8
#define ROOM_WAIT 1300u  /* for the oldest of eight delay frames out to come back */
#define STEP_CLEAR 300u  /* a launch or a take this close to a step may fall either side */

enum { ACT_REQUEST, ACT_REQUEST_FOLLOW_UP, ACT_RESPONSE, ACT_REMOTE, ACT_REMOTE_FOLLOW_UP, ACT_FOLLOW_UP };

typedef struct {
  uint64_t seconds;
  uint32_t nanoseconds;
} ptp_t;

typedef struct {
  int seen, dropped, action, id, generation;
  uint8_t bytes[CQM_MIN_FRAME + 8];
  int length;
  int stamp_at;       /* first byte of the timeStamp */
  int one_step;       /* timeStamp is t1 of its launch cycle */
  uint64_t launch[2]; /* first and last launch cycle allowed */
  uint64_t earliest;
  int answer;         /* leaves as soon as the egress is free */
  uint64_t cause;     /* latest cycle the event that makes the answer can come */
  uint64_t taken;     /* of the start that made a Request */
  int stepped;        /* a one-step Request dropped by a step of local time */
  int out;            /* counted among the delay frames out */
  uint64_t room;      /* made with eight frames out, so it may wait for the oldest to come back */
  char belief[512];
} expected_t;

typedef struct {
  int action, id;
  ptp_t stamp;
  int64_t compensation;
  ptp_t ingress;
  uint64_t arrival, end;
} received_t;

typedef struct {
  int waiting, generation;
  int stamped;
  ptp_t t1;
  int kept; /* a Response came before the stamp */
  received_t early;
} measurement_t;

typedef struct {
  uint64_t launch;
  int made;    /* answers made inside the hold */
  int stalled; /* a Request waits for room for its answer */
} hold_t;

typedef struct {
  int id, two_step, remote;
  uint64_t start;   /* s, as local time read then */
  uint64_t arrived; /* joined the queue */
  uint64_t taken[2]; /* earliest and latest cycle it is taken */
  uint64_t launch;
} pending_start_t;

typedef struct {
  int32_t last, minimum, maximum;
  uint32_t count;
} result_t;

static struct {
  uint32_t rx_delay, resp_comp[2], req_comp[2];
  uint32_t mac_sa_lo, mac_sa_hi, ul_da_lo, ul_da_hi, ul_vlan;
  ptp_t sof;
  expected_t expected[DM_EXPECTED];
  int expected_count;
  received_t received[DM_RECEIVED];
  int received_head, received_tail;
  measurement_t measurement[DM_IDS];
  result_t result[DM_IDS];
  uint64_t response_end[DM_IDS];
  uint64_t response_place[DM_IDS]; /* end of the last Response, from which it holds the waiting place */
  int response_seen[DM_IDS];
  uint64_t starts[DM_STARTS];
  int start_count;
  uint64_t last_launch; /* of the previous one-step start */
  int launched;
  pending_start_t pending[START_HISTORY];
  int start_head, start_tail;
  hold_t holds[HOLDS];
  int hold_count;
  int frames_out;
  int errors;
} dm;

/* COVER POINTS */
#define DM_COVER_LIST(X)                                                                            \
  X(DM_RESPONSE_CARRY) X(DM_RESPONSE_BORROW) X(DM_RESPONSE_VLAN) X(DM_FOLLOW_UP_IN) X(DM_START_ONE) \
  X(DM_START_TWO) X(DM_REMOTE_ONE) X(DM_REMOTE_TWO) X(DM_FOLLOW_UP_OUT) X(DM_MATCHED) X(DM_NEW_MIN) \
  X(DM_NEW_MAX) X(DM_RESTART) X(DM_CLEAR) X(DM_UNMATCHED_IDLE) X(DM_UNMATCHED_AFTER)                \
  X(DM_DROP_SHORT) X(DM_DROP_ACTION) X(DM_DROP_NS) X(DM_LAUNCH_HELD) X(DM_LAUNCH_DROPPED)           \
  X(DM_START_FULL) X(DM_LAUNCH_SPACED) X(DM_ANSWER_IN_WAIT) X(DM_EARLY_KEPT) X(DM_EARLY_LOST)       \
  X(DM_REMOTE_FULL) X(DM_SECOND_KEPT) X(DM_BEFORE_T1) X(DM_DROP_BUSY) X(DM_T2_BEFORE_T1)   \
  X(DM_STEP_DROPPED) X(DM_STEP_HOLD) X(DM_LATE_TAKE) X(DM_START_AFTER_STEP) X(DM_RESPONSE_FIRST)         \
  X(DM_START_FIRST) X(DM_ROOM_WAIT)
#define DM_COVER_ENUM(name) COVER_##name,
#define DM_COVER_NAME(name) #name,
enum { DM_COVER_LIST(DM_COVER_ENUM) DM_COVER_POINTS };
static const char *const dm_cover_names[] = {DM_COVER_LIST(DM_COVER_NAME)};
static uint32_t dm_cover_hits[DM_COVER_POINTS];

static void cover(int point) { dm_cover_hits[point]++; }

int cqm_dm_cover_report(FILE *out) {
  int missed = 0;
  for (int point = 0; point < DM_COVER_POINTS; point++) {
    fprintf(out, "cover %s %u\n", dm_cover_names[point], dm_cover_hits[point]);
    missed += dm_cover_hits[point] == 0;
  }
  return missed;
}

__attribute__((format(printf, 1, 2))) static void dm_error(const char *format, ...) {
  va_list args;
  if (dm.errors++ >= 20) return;
  va_start(args, format);
  fprintf(stdout, "ERROR model: delay measurement: ");
  vfprintf(stdout, format, args);
  fprintf(stdout, "\n");
  va_end(args);
}

void cqm_dm_reset(void) {
  int errors = dm.errors;
  memset(&dm, 0, sizeof(dm));
  dm.errors = errors;
}

/* PTP ARITHMETIC */
static uint64_t get(const uint8_t *p, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; i++) value = value << 8 | p[i];
  return value;
}

static void put(uint8_t *out, int *at, uint64_t value, int bytes) {
  for (int i = bytes - 1; i >= 0; i--) out[(*at)++] = (uint8_t)(value >> (8 * i));
}

/* Seconds wrap at 48 bits, nanoseconds stay below 10^9 */
static ptp_t ptp_add(ptp_t t, int64_t nanoseconds) {
  int64_t sum = (int64_t)t.nanoseconds + nanoseconds;
  int64_t carry = sum / NS_PER_SECOND;
  sum %= NS_PER_SECOND;
  if (sum < 0) {
    sum += NS_PER_SECOND;
    carry--;
  }
  t.seconds = (t.seconds + (uint64_t)carry) & SECONDS_MASK;
  t.nanoseconds = (uint32_t)sum;
  return t;
}

static int64_t ptp_difference(ptp_t later, ptp_t earlier) {
  int64_t seconds = (int64_t)(((later.seconds - earlier.seconds) & SECONDS_MASK) << 16) >> 16;
  return seconds * NS_PER_SECOND + (int64_t)later.nanoseconds - (int64_t)earlier.nanoseconds;
}

static ptp_t ptp_of(uint64_t local) {
  ptp_t t;
  cqm_local_to_ptp(local, &t.seconds, &t.nanoseconds);
  t.seconds &= SECONDS_MASK;
  return t;
}

static uint64_t comp_of(const uint32_t *pair) { return (uint64_t)pair[1] << 32 | pair[0]; }

static void frame_back(expected_t *entry) {
  if (!entry->out) return;
  entry->out = 0;
  dm.frames_out--;
}

static uint64_t launch_after(uint64_t t) { return (t + LAUNCH_GRID - 1) / LAUNCH_GRID * LAUNCH_GRID; }

/* Radio cycles from a frame's first beat to its last at the MAC */
static uint64_t frame_cycles(int length) {
  uint64_t beats = (uint64_t)(length + 7) / 8;
  return (beats * 2560 + 2033) / 2034;
}

/* EXPECTED EGRESS FRAMES */
__attribute__((format(printf, 2, 3))) static void note(expected_t *entry, const char *format, ...) {
  size_t used = strlen(entry->belief);
  va_list args;
  va_start(args, format);
  vsnprintf(entry->belief + used, sizeof(entry->belief) - used, format, args);
  va_end(args);
}

static void note_belief(expected_t *entry, ptp_t stamp, uint64_t compensation) {
  const uint8_t *b = entry->bytes;
  entry->belief[0] = 0;
  note(entry, "{\"eth.dst\": \"%02x:%02x:%02x:%02x:%02x:%02x\"", b[0], b[1], b[2], b[3], b[4], b[5]);
  if ((dm.ul_vlan >> 16) & 1) note(entry, ", \"vlan.id\": [%u]", dm.ul_vlan & 0xFFF);
  note(entry, ", \"ecpri.type\": [5], \"ecpri.size\": [%d]", DM_PAYLOAD);
  note(entry, ", \"ecpri.measurementid\": [%d], \"ecpri.actiontype\": [%d]", entry->id, entry->action);
  note(entry, ", \"ecpri.sec\": [%llu], \"ecpri.nanosec\": [%u]", (unsigned long long)stamp.seconds, stamp.nanoseconds);
  note(entry, ", \"ecpri.compval\": [%llu]}", (unsigned long long)compensation);
}

static void fill(expected_t *entry, ptp_t stamp, uint64_t compensation) {
  int at = entry->stamp_at;
  put(entry->bytes, &at, stamp.seconds, 6);
  put(entry->bytes, &at, stamp.nanoseconds, 4);
  put(entry->bytes, &at, compensation, 8);
  note_belief(entry, stamp, compensation);
}

static expected_t *expect(int action, int id, ptp_t stamp, uint64_t compensation, uint64_t earliest) {
  expected_t *entry;
  int at = 0;
  if (dm.expected_count == DM_EXPECTED) {
    dm_error("expected frame list full");
    dm.expected_count = 0;
  }
  entry = &dm.expected[dm.expected_count++];
  memset(entry, 0, sizeof(*entry));
  if (dm.frames_out >= FRAMES_OUT) {
    cover(COVER_DM_ROOM_WAIT);
    entry->room = ROOM_WAIT;
  }
  entry->out = 1;
  dm.frames_out++;
  entry->action = action;
  entry->id = id;
  entry->earliest = earliest;
  put(entry->bytes, &at, ((uint64_t)(dm.ul_da_hi & 0xFFFF) << 32) | dm.ul_da_lo, 6);
  put(entry->bytes, &at, ((uint64_t)(dm.mac_sa_hi & 0xFFFF) << 32) | dm.mac_sa_lo, 6);
  if ((dm.ul_vlan >> 16) & 1) {
    put(entry->bytes, &at, 0x8100, 2);
    put(entry->bytes, &at, ((dm.ul_vlan >> 13) & 7) << 13 | (dm.ul_vlan & 0xFFF), 2);
  }
  put(entry->bytes, &at, cqm_ethertype(), 2);
  put(entry->bytes, &at, 0x1005, 2);
  put(entry->bytes, &at, DM_PAYLOAD, 2);
  put(entry->bytes, &at, (uint64_t)id, 1);
  put(entry->bytes, &at, (uint64_t)action, 1);
  entry->stamp_at = at;
  at += 18;
  while (at < CQM_MIN_FRAME) entry->bytes[at++] = 0;
  entry->length = at;
  fill(entry, stamp, compensation);
  return entry;
}

/* INITIATOR */

/* Starts wait in one queue and are taken in order, a one-step start only once
   the Request before it has started toward the MAC */
static int starts_waiting(uint64_t t, int late) {
  int waiting = 0, first = dm.start_tail > START_HISTORY ? dm.start_tail - START_HISTORY : 0;
  for (int i = first; i < dm.start_tail; i++) {
    const pending_start_t *p = &dm.pending[i % START_HISTORY];
    waiting += (int64_t)(t - p->arrived) >= 0 && (int64_t)(t - p->taken[late]) < 0;
  }
  return waiting;
}

static int start_queue_full(uint64_t t) {
  int early = starts_waiting(t, 0), late = starts_waiting(t, 1);
  if ((early >= START_QUEUE) != (late >= START_QUEUE))
    dm_error("scenario: a start at %llu may or may not find the queue full", (unsigned long long)t);
  return late >= START_QUEUE;
}

static uint64_t later_of(uint64_t x, uint64_t y) { return (int64_t)(x - y) > 0 ? x : y; }

/* L is the first grid cycle at least 4,096 after s' and 2,304 after the take T, and 11 grid steps
   after the launch before since the last step */
static uint64_t launch_of(const pending_start_t *p, uint64_t taken) {
  uint64_t s = (int64_t)(p->start - taken) > 0 ? taken : p->start;
  uint64_t launch = launch_after(s + LAUNCH_GAP);
  uint64_t from_take = launch_after(taken + LATE_TAKE_LEAD);
  if ((int64_t)(from_take - launch) > 0) launch = from_take;
  if (dm.launched && (int64_t)(dm.last_launch + LAUNCH_SPACING - launch) > 0) launch = dm.last_launch + LAUNCH_SPACING;
  return launch;
}

/* The take window follows the start ahead; a one-step start also waits for the launch before */
static void plan_start(pending_start_t *p, const pending_start_t *before) {
  p->taken[0] = p->taken[1] = p->arrived;
  if (before) {
    p->taken[0] = later_of(p->taken[0], before->taken[0]);
    p->taken[1] = later_of(p->taken[1], before->taken[1]);
  }
  if (!p->two_step) {
    if (dm.launched) {
      p->taken[0] = later_of(p->taken[0], dm.last_launch + LAUNCH_SLACK + 1);
      p->taken[1] = later_of(p->taken[1], dm.last_launch + LAUNCH_SLACK + 1);
    }
    p->launch = launch_of(p, p->taken[0]);
    if (p->launch != launch_of(p, p->taken[1] + START_TAKE))
      dm_error("scenario: the launch cycle of a start at %llu depends on when it is taken",
               (unsigned long long)p->start);
    else if (dm.launched && p->launch == dm.last_launch + LAUNCH_SPACING)
      cover(COVER_DM_LAUNCH_SPACED);
    else if ((int64_t)(p->taken[0] - p->start) > (int64_t)(LAUNCH_GAP - LATE_TAKE_LEAD))
      cover(COVER_DM_LATE_TAKE);
    else if (!p->remote && (int64_t)(p->start - p->taken[0]) <= 0 &&
             p->launch != launch_after(p->start + LAUNCH_GAP + 1))
      dm_error("scenario: a start at %llu leaves its launch cycle open", (unsigned long long)p->start);
    dm.last_launch = p->launch;
    dm.launched = 1;
    memset(&dm.holds[dm.hold_count % HOLDS], 0, sizeof(hold_t));
    dm.holds[dm.hold_count++ % HOLDS].launch = p->launch;
  }
  p->taken[1] += START_TAKE;
}

/* The start joins the queue at arrived */
static void queue_start(int id, int two_step, int remote, uint64_t s, uint64_t arrived) {
  pending_start_t *p = &dm.pending[dm.start_tail % START_HISTORY];
  if (dm.start_tail - dm.start_head == START_HISTORY) {
    dm_error("start list full");
    return;
  }
  memset(p, 0, sizeof(*p));
  p->id = id;
  p->two_step = two_step;
  p->remote = remote;
  p->start = s;
  p->arrived = arrived;
  if (dm.response_seen[id]) {
    int64_t after = (int64_t)(arrived - dm.response_place[id]);
    if (after >= 0 && after <= (int64_t)PLACE_LAG)
      dm_error("scenario: a start of id %d at %llu meets a Response of the id at %llu", id,
               (unsigned long long)arrived, (unsigned long long)dm.response_place[id]);
    else if (after > (int64_t)PLACE_LAG && after < (int64_t)SETTLE)
      cover(COVER_DM_RESPONSE_FIRST);
  }
  plan_start(p, dm.start_tail ? &dm.pending[(dm.start_tail - 1) % START_HISTORY] : NULL);
  dm.start_tail++;
}

static void unmatch_kept(measurement_t *measurement) {
  if (!measurement->kept) return;
  measurement->kept = 0;
  cqm_count(CQM_GLOBAL(CQM_DM_UNMATCHED));
}

/* Inside a hold answers pile up: five are made, the next Request waits for
   room in the one message place and later messages are dropped */
static hold_t *hold_at(uint64_t t) {
  for (int i = 0; i < HOLDS && i < dm.hold_count; i++) {
    hold_t *h = &dm.holds[(dm.hold_count - 1 - i) % HOLDS];
    if ((int64_t)(t - (h->launch - LAUNCH_HOLD)) >= 0 && (int64_t)(t - (h->launch + LAUNCH_SLACK)) < 0) return h;
  }
  return NULL;
}

static int held_message(uint64_t end, int answered) {
  hold_t *h = hold_at(end - HOLD_EDGE);
  hold_t *g = hold_at(end + HOLD_EDGE);
  if (h != g && ((h && h->made >= HELD_ANSWERS - 1) || (g && g->made >= HELD_ANSWERS - 1)))
    dm_error("scenario: delay message at %llu near the edge of a full hold", (unsigned long long)end);
  h = hold_at(end);
  if (!h) return 0;
  if (h->stalled) {
    cover(COVER_DM_DROP_BUSY);
    return 1;
  }
  if (answered && h->made < HELD_ANSWERS)
    h->made++;
  else if (answered)
    h->stalled = 1;
  return 0;
}

/* A start or an egress timestamp that makes an answer in a hold, in an order with messages the model does not keep */
static void held_answer(uint64_t t) {
  hold_t *h = hold_at(t);
  if (h && ++h->made >= HELD_ANSWERS)
    dm_error("scenario: answer made at %llu fills a hold", (unsigned long long)t);
}

/* A start replaces the measurement of its id when it is taken */
static void start(const pending_start_t *p) {
  measurement_t *measurement = &dm.measurement[p->id];
  ptp_t zero = {0, 0};
  if (measurement->waiting) cover(COVER_DM_RESTART);
  unmatch_kept(measurement);
  measurement->waiting = 1;
  measurement->generation++;
  measurement->stamped = 0;
  cover(p->remote ? (p->two_step ? COVER_DM_REMOTE_TWO : COVER_DM_REMOTE_ONE)
                  : (p->two_step ? COVER_DM_START_TWO : COVER_DM_START_ONE));
  if (p->two_step) {
    held_answer(p->taken[0]);
    expected_t *entry = expect(ACT_REQUEST_FOLLOW_UP, p->id, zero, 0, p->taken[0]);
    entry->generation = measurement->generation;
    entry->answer = 1;
    entry->cause = p->taken[1];
    entry->taken = p->taken[0];
    return;
  }
  expected_t *entry = expect(ACT_REQUEST, p->id, zero, comp_of(dm.req_comp), p->launch);
  entry->generation = measurement->generation;
  entry->one_step = 1;
  entry->launch[0] = entry->launch[1] = p->launch;
  entry->taken = p->taken[0];
}

/* Something of an id that meets the take of a later start of that id may come before or after it */
static void near_take(int id, uint64_t after, uint64_t t, const char *what) {
  for (int i = dm.start_tail > START_HISTORY ? dm.start_tail - START_HISTORY : 0; i < dm.start_tail; i++) {
    const pending_start_t *p = &dm.pending[i % START_HISTORY];
    if (p->id == id && (int64_t)(p->taken[0] - after) > 0 && (int64_t)(t - p->taken[0] + SETTLE / 4) >= 0 &&
        (int64_t)(t - p->taken[1] - SETTLE / 4) <= 0)
      dm_error("scenario: %s of id %d at %llu meets the take of a start", what, id, (unsigned long long)t);
  }
}

/* A Response goes ahead of a start of its id that joined the queue after the Response took the waiting
   place, and behind one that joined before and may be taken by then */
static void response_order(const received_t *message) {
  for (int i = dm.start_tail > START_HISTORY ? dm.start_tail - START_HISTORY : 0; i < dm.start_tail; i++) {
    const pending_start_t *p = &dm.pending[i % START_HISTORY];
    if ((int64_t)(message->end - p->taken[1]) > (int64_t)(SETTLE / 4) ||
        (int64_t)(p->arrived - message->end) > (int64_t)SETTLE)
      continue;
    int joined_before = (int64_t)(message->end - p->arrived) >= 3;
    int joined_after = (int64_t)(p->arrived - message->end) > (int64_t)PLACE_LAG;
    int eligible_after = (int64_t)(p->taken[0] - message->end) > (int64_t)(PLACE_LAG + START_TAKE);
    if (p->id != message->id) continue;
    if (joined_after || (joined_before && eligible_after)) {
      cover(COVER_DM_RESPONSE_FIRST);
    } else if (joined_before && (int64_t)(p->taken[0] - message->end) <= 0) {
      cover(COVER_DM_START_FIRST);
    } else {
      dm_error("scenario: a Response of id %d at %llu meets a start of the id that joined at %llu",
               message->id, (unsigned long long)message->end, (unsigned long long)p->arrived);
    }
  }
}

static void record(int id, received_t *message, measurement_t *measurement, uint64_t at) {
  result_t *result = &dm.result[id];

  /* floor(((t2 - t1) * 2^16 - tCV2 - DM_REQ_COMP) / 2^16) */
  __int128 scaled = (__int128)ptp_difference(message->stamp, measurement->t1) * 65536 - message->compensation -
                    (int64_t)comp_of(dm.req_comp);
  __int128 delay = scaled >> 16;
  if (delay > INT32_MAX || delay < INT32_MIN) dm_error("scenario: delay of id %d beyond 32 bits", id);
  int32_t value = (int32_t)delay;
  cover(COVER_DM_MATCHED);
  if (result->count && value < result->minimum) cover(COVER_DM_NEW_MIN);
  if (result->count && value > result->maximum) cover(COVER_DM_NEW_MAX);
  result->minimum = result->count == 0 || value < result->minimum ? value : result->minimum;
  result->maximum = result->count == 0 || value > result->maximum ? value : result->maximum;
  result->last = value;
  result->count++;
  measurement->waiting = 0;
  dm.response_end[id] = at;
  dm.response_seen[id] = 1;
}

/* Only a Response that entered after its Request left, and was stamped after it, counts */
static void judge(received_t *message, measurement_t *measurement, uint64_t at) {
  int entered_before = ptp_difference(message->ingress, measurement->t1) <= 0;
  int stamped_before = ptp_difference(message->stamp, measurement->t1) <= 0;
  if (entered_before || stamped_before) {
    cover(entered_before ? COVER_DM_BEFORE_T1 : COVER_DM_T2_BEFORE_T1);
    cqm_count(CQM_GLOBAL(CQM_DM_UNMATCHED));
    return;
  }
  record(message->id, message, measurement, at);
}

/* A Response before its Request's egress timestamp is kept until the timestamp comes, and a later
   one replaces it */
static void response(received_t *message) {
  measurement_t *measurement = &dm.measurement[message->id];
  dm.response_end[message->id] = message->end;
  dm.response_place[message->id] = message->end;
  dm.response_seen[message->id] = 1;
  if (!measurement->waiting) {
    cover(measurement->generation ? COVER_DM_UNMATCHED_AFTER : COVER_DM_UNMATCHED_IDLE);
    cqm_count(CQM_GLOBAL(CQM_DM_UNMATCHED));
    return;
  }
  if (!measurement->stamped) {
    if (measurement->kept) {
      cover(COVER_DM_SECOND_KEPT);
      cqm_count(CQM_GLOBAL(CQM_DM_UNMATCHED));
    }
    measurement->kept = 1;
    measurement->early = *message;
    return;
  }
  judge(message, measurement, message->end);
}

/* A launch frame not in the crossing LAUNCH_SLACK cycles after its launch is
   dropped in tx, counted lost, and its id stops waiting */
static void drop_late_launches(uint64_t t) {
  for (int i = 0; i < dm.expected_count; i++) {
    expected_t *entry = &dm.expected[i];
    measurement_t *measurement = &dm.measurement[entry->id];
    if (entry->seen || !entry->one_step ||
        (int64_t)(t - entry->launch[1] - LAUNCH_SLACK - PRESENT_SETTLE) <= 0)
      continue;
    entry->seen = 1;
    entry->dropped = 1;
    frame_back(entry);
    cover(COVER_DM_LAUNCH_DROPPED);
    cqm_count(CQM_GLOBAL(CQM_TX_LOST));
    if (measurement->waiting && measurement->generation == entry->generation) {
      measurement->waiting = 0;
      unmatch_kept(measurement);
    }
  }
}

/* Received messages and starts take effect in time order, interleaved with egress timestamps */
static void advance(uint64_t t) {
  for (;;) {
    received_t *message = dm.received_head != dm.received_tail ? &dm.received[dm.received_head % DM_RECEIVED] : NULL;
    pending_start_t *p = dm.start_head != dm.start_tail ? &dm.pending[dm.start_head % START_HISTORY] : NULL;
    if (message && (int64_t)(message->end - t) > 0) message = NULL;
    if (p && (int64_t)(p->taken[0] - t) > 0) p = NULL;
    if (message && p && (int64_t)(p->taken[0] - message->end) <= 0) message = NULL;
    if (!message && !p) break;
    if (p) {
      drop_late_launches(p->taken[0]);
      dm.start_head++;
      start(p);
      continue;
    }
    drop_late_launches(message->end);
    dm.received_head++;
    if (message->action == ACT_RESPONSE) {
      response_order(message);
      response(message);
    } else if (start_queue_full(message->end)) {
      cover(COVER_DM_REMOTE_FULL);
      cqm_count(CQM_GLOBAL(CQM_DELAY_DROP));
    } else {
      cqm_count(CQM_GLOBAL(CQM_DM_RX));
      queue_start(message->id, message->action == ACT_REMOTE_FOLLOW_UP, 1, message->arrival, message->end);
    }
  }
  drop_late_launches(t);
}

/* STEPS OF LOCAL TIME */

/* A step drops every one-step Request that has not started, ends its hold and forgets the spacing.
   Starts still queued are scheduled again on the new timeline, and times kept as cycles move with it. */
void cqm_dm_time_step(uint64_t old_local, uint64_t local_after) {
  uint64_t delta = local_after - (old_local + 1);
  advance(old_local);
  const hold_t *hold = hold_at(old_local);
  uint64_t hold_from = hold ? hold->launch - LAUNCH_HOLD : 0;

  for (int i = 0; i < dm.expected_count; i++) {
    expected_t *entry = &dm.expected[i];
    measurement_t *measurement = &dm.measurement[entry->id];
    if (entry->seen) continue;
    if (entry->one_step) {
      if ((int64_t)(entry->launch[1] + LAUNCH_SLACK + PRESENT_SETTLE - old_local) >= 0 &&
          (int64_t)(entry->launch[0] - LAUNCH_SLACK - STEP_CLEAR - old_local) <= 0)
        dm_error("scenario: step at %llu meets the launch at %llu", (unsigned long long)old_local,
                 (unsigned long long)entry->launch[0]);
      if ((int64_t)(entry->launch[0] - old_local) <= 0) continue;
      entry->seen = 1;
      entry->dropped = 1;
      entry->stepped = 1;
      frame_back(entry);
      cover(hold ? COVER_DM_STEP_HOLD : COVER_DM_STEP_DROPPED);
      cqm_count(CQM_GLOBAL(CQM_TX_LOST));
      if (measurement->waiting && measurement->generation == entry->generation) {
        measurement->waiting = 0;
        unmatch_kept(measurement);
      }
      continue;
    }
    /* An answer held at the step may leave once the hold has ended with it */
    if (entry->answer && hold && (int64_t)(entry->cause - hold_from) >= 0)
      entry->cause = local_after;
    else
      entry->cause += delta;
    entry->earliest += delta;
    entry->taken += delta;
  }

  for (int i = 0; i < DM_STARTS; i++) dm.starts[i] += delta;
  for (int id = 0; id < DM_IDS; id++) {
    dm.response_end[id] += delta;
    dm.response_place[id] += delta;
  }
  memset(dm.holds, 0, sizeof(dm.holds));
  dm.hold_count = 0;
  dm.launched = 0;

  for (int i = dm.start_tail > START_HISTORY ? dm.start_tail - START_HISTORY : 0; i < dm.start_head; i++) {
    pending_start_t *p = &dm.pending[i % START_HISTORY];
    p->arrived += delta;
    p->taken[0] += delta;
    p->taken[1] += delta;
  }
  for (int i = dm.start_head; i < dm.start_tail; i++) {
    pending_start_t *p = &dm.pending[i % START_HISTORY];
    if ((int64_t)(p->taken[1] + STEP_CLEAR - old_local) >= 0 && (int64_t)(p->taken[0] - STEP_CLEAR - old_local) <= 0)
      dm_error("scenario: step at %llu meets the take of a start", (unsigned long long)old_local);
    p->arrived = later_of(p->arrived + delta, local_after);
    plan_start(p, i > dm.start_head ? &dm.pending[(i - 1) % START_HISTORY] : NULL);
    cover(COVER_DM_START_AFTER_STEP);
  }
}

/* INGRESS */
void cqm_dm_sof(uint64_t seconds, uint32_t nanoseconds) {
  dm.sof.seconds = seconds & SECONDS_MASK;
  dm.sof.nanoseconds = nanoseconds;
}

void cqm_dm_message(const uint8_t *payload, int size, int frame_length, uint64_t a) {
  uint64_t end = a + frame_cycles(frame_length);
  int malformed = size < DM_PAYLOAD || payload[1] > ACT_FOLLOW_UP || get(payload + 8, 4) >= (uint64_t)NS_PER_SECOND;
  if (malformed) {
    cover(size < DM_PAYLOAD ? COVER_DM_DROP_SHORT : payload[1] > ACT_FOLLOW_UP ? COVER_DM_DROP_ACTION
                                                                               : COVER_DM_DROP_NS);
    cqm_count(CQM_GLOBAL(CQM_DELAY_DROP));
    return;
  }
  int id = payload[0], action = payload[1];
  int remote = action == ACT_REMOTE || action == ACT_REMOTE_FOLLOW_UP;
  if (held_message(end, action == ACT_REQUEST || action == ACT_REQUEST_FOLLOW_UP)) {
    cqm_count(CQM_GLOBAL(CQM_DELAY_DROP));
    return;
  }
  if (!remote) cqm_count(CQM_GLOBAL(CQM_DM_RX));
  switch (action) {
    case ACT_REQUEST:
    case ACT_REQUEST_FOLLOW_UP: {
      ptp_t t2 = ptp_add(dm.sof, (int32_t)dm.rx_delay);
      if (t2.seconds != dm.sof.seconds)
        cover((int32_t)dm.rx_delay < 0 ? COVER_DM_RESPONSE_BORROW : COVER_DM_RESPONSE_CARRY);
      if ((dm.ul_vlan >> 16) & 1) cover(COVER_DM_RESPONSE_VLAN);
      expected_t *entry = expect(ACT_RESPONSE, id, t2, comp_of(dm.resp_comp), end);
      entry->answer = 1;
      entry->cause = end;
      return;
    }
    case ACT_FOLLOW_UP:
      cover(COVER_DM_FOLLOW_UP_IN);
      return;
    default:
      break;
  }
  if (dm.received_tail - dm.received_head == DM_RECEIVED) {
    dm_error("received message list full");
    return;
  }
  received_t *message = &dm.received[dm.received_tail++ % DM_RECEIVED];
  message->action = action;
  message->id = id;
  message->stamp.seconds = get(payload + 2, 6);
  message->stamp.nanoseconds = (uint32_t)get(payload + 8, 4);
  message->compensation = (int64_t)get(payload + 12, 8);
  message->ingress = dm.sof;
  message->arrival = a;
  message->end = end;
}

/* REGISTERS */
int cqm_dm_apb(uint32_t address, int write, uint32_t data, uint64_t t, int timeline_known,
               cqm_access_t *result) {
  uint32_t *target = NULL;
  if (timeline_known) advance(t);

  /* The frame header fields belong to the uplink model, which also answers for them */
  if (write) {
    if (address == CQM_REG_MAC_SA_LO) dm.mac_sa_lo = data;
    if (address == CQM_REG_MAC_SA_HI) dm.mac_sa_hi = data & 0xFFFF;
    if (address == CQM_REG_UL_DA_LO) dm.ul_da_lo = data;
    if (address == CQM_REG_UL_DA_HI) dm.ul_da_hi = data & 0xFFFF;
    if (address == CQM_REG_UL_VLAN) dm.ul_vlan = data & 0x1EFFF;
  }

  if (address >= CQM_REG_DM_RESULT && address < CQM_REG_DM_RESULT + 16 * DM_IDS) {
    int id = (int)(address - CQM_REG_DM_RESULT) >> 4, word = (int)(address >> 2) & 3;
    result_t *stored = &dm.result[id];
    if (write) {
      if (word != 3) {
        result->slverr = 1;
        return 1;
      }
      if (stored->count) cover(COVER_DM_CLEAR);
      memset(stored, 0, sizeof(*stored));
      return 1;
    }
    if (timeline_known && dm.response_seen[id] && t - dm.response_end[id] < SETTLE)
      dm_error("scenario: DM_RESULT[%d] read %llu cycles after a Response", id,
               (unsigned long long)(t - dm.response_end[id]));
    result->value = word == 0 ? (uint32_t)stored->last : word == 1 ? (uint32_t)stored->minimum
                                                  : word == 2 ? (uint32_t)stored->maximum : stored->count;
    return 1;
  }

  switch (address) {
    case CQM_REG_DM_START:
      if (write && start_queue_full(t)) {
        cover(COVER_DM_START_FULL);
        result->slverr = 1;
        return 1;
      }
      if (write) queue_start((int)(data & 0xFF), (data >> 8) & 1, 0, t, t);
      result->value = 0;
      return 1;
    case CQM_REG_DM_RX_DELAY:
      target = &dm.rx_delay;
      break;
    case CQM_REG_DM_RESP_COMP_LO:
    case CQM_REG_DM_RESP_COMP_HI:
      target = &dm.resp_comp[address == CQM_REG_DM_RESP_COMP_HI];
      break;
    case CQM_REG_DM_REQ_COMP_LO:
    case CQM_REG_DM_REQ_COMP_HI:
      target = &dm.req_comp[address == CQM_REG_DM_REQ_COMP_HI];
      break;
    default:
      return 0;
  }
  if (write) *target = data;
  result->value = *target;
  return 1;
}

/* EGRESS */
static int header_offset(const uint8_t *frame) { return 14 + (get(frame + 12, 2) == 0x8100 ? 4 : 0); }

int cqm_dm_is_delay(const uint8_t *frame, int length) {
  int e;
  if (length < 18) return 0;
  e = header_offset(frame);
  return length >= e + 2 && get(frame + e - 2, 2) == cqm_ethertype() && frame[e + 1] == 5;
}

void cqm_dm_frame_start(uint64_t presented) { dm.starts[dm.start_count++ % DM_STARTS] = presented; }

static int same_bytes(const expected_t *entry, const uint8_t *frame, int length, int cut, int *first) {
  int n = cut && length < entry->length ? length : entry->length;
  if (!cut && length != entry->length) {
    *first = length < entry->length ? length : entry->length;
    return 0;
  }
  for (int i = 0; i < n; i++) {
    if (entry->one_step && i >= entry->stamp_at && i < entry->stamp_at + 10) continue;
    if (frame[i] != entry->bytes[i]) {
      *first = i;
      return 0;
    }
  }
  return 1;
}

/* The one-step Request's t1 must name its launch cycle, and its first beat must follow it closely
   with the egress held before it */
static void check_launch(expected_t *entry, const uint8_t *frame, uint64_t presented) {
  ptp_t t1 = {get(frame + entry->stamp_at, 6), (uint32_t)get(frame + entry->stamp_at + 6, 4)};
  uint64_t launch = cqm_ptp_to_local(t1.seconds, t1.nanoseconds);
  ptp_t back = ptp_of(launch);
  if (back.seconds != t1.seconds || back.nanoseconds != t1.nanoseconds || launch % LAUNCH_GRID != 0) {
    dm_error("one-step Request of id %d carries t1 %llu.%09u, not a launch cycle", entry->id,
             (unsigned long long)t1.seconds, t1.nanoseconds);
    return;
  }
  if (launch < entry->launch[0] || launch > entry->launch[1])
    dm_error("one-step Request of id %d launched at %llu, expected %llu to %llu", entry->id,
             (unsigned long long)launch, (unsigned long long)entry->launch[0], (unsigned long long)entry->launch[1]);
  if ((int64_t)(presented - launch) < 0 || presented - launch > LAUNCH_SLACK)
    dm_error("one-step Request of id %d presented at %llu, launch cycle %llu", entry->id,
             (unsigned long long)presented, (unsigned long long)launch);
  for (int i = 0; i < dm.expected_count; i++) {
    const expected_t *other = &dm.expected[i];
    if (other != entry && (int64_t)(other->earliest - (launch - LAUNCH_HOLD)) >= 0 &&
        (int64_t)(other->earliest - launch) < 0)
      cover(COVER_DM_LAUNCH_HELD);
  }
  int known = dm.start_count < DM_STARTS ? dm.start_count : DM_STARTS;
  for (int i = 0; i < known; i++) {
    uint64_t other = dm.starts[i];
    if (other != presented && (int64_t)(other - (launch - LAUNCH_HOLD + CROSSING_LAG)) >= 0 &&
        (int64_t)(other - presented) < 0)
      dm_error("frame started at %llu, inside the hold before the one-step Request launched at %llu",
               (unsigned long long)other, (unsigned long long)launch);
  }
  fill(entry, t1, get(entry->bytes + entry->stamp_at + 10, 8));
}

/* An answer waits for nothing but a frame in flight, owd's own work and the holds before launches */
static uint64_t answer_latest(const expected_t *answer) {
  uint64_t latest = answer->cause + ANSWER_BOUND + answer->room;
  int moved = 1;
  while (moved) {
    moved = 0;
    for (int i = 0; i < dm.expected_count; i++) {
      const expected_t *entry = &dm.expected[i];
      uint64_t hold = entry->launch[0] - LAUNCH_HOLD, end = entry->launch[1] + LAUNCH_SLACK + ANSWER_BOUND;
      if (!entry->one_step || entry->stepped || (int64_t)(hold - latest) > 0 || (int64_t)(end - latest) <= 0 ||
          (int64_t)(entry->launch[1] + LAUNCH_SLACK - answer->cause) < 0)
        continue;
      latest = end;
      moved = 1;
    }
  }
  return latest;
}

int cqm_dm_take(const uint8_t *frame, int length, uint64_t presented, uint64_t now, int cut, cqm_packet_t *out,
                char *why, size_t why_size) {
  int e = header_offset(frame), closest = -1, closest_byte = -1;
  why[0] = 0;
  advance(now);
  memset(out, 0, sizeof(*out));
  if (length < e + 6) {
    if (!cut) snprintf(why, why_size, "delay frame of %d bytes", length);
    return cut ? -1 : 1;
  }
  int id = frame[e + 4], action = frame[e + 5];
  for (int i = 0; i < dm.expected_count; i++) {
    expected_t *entry = &dm.expected[i];
    int first = 0;
    if (entry->seen || entry->id != id || entry->action != action) continue;
    if (!same_bytes(entry, frame, length, cut, &first)) {
      if (first > closest_byte) closest = i, closest_byte = first;
      continue;
    }
    entry->seen = 1;
    if ((int64_t)(presented - entry->earliest) < 0)
      snprintf(why, why_size, "delay frame action %d id %d presented at %llu, before %llu", action, id,
               (unsigned long long)presented, (unsigned long long)entry->earliest);
    if (entry->one_step && !cut) check_launch(entry, frame, presented);
    if (entry->answer && (int64_t)(presented - answer_latest(entry)) > 0)
      snprintf(why, why_size, "delay frame action %d id %d presented at %llu, %llu cycles after its cause at %llu",
               action, id, (unsigned long long)presented, (unsigned long long)(presented - entry->cause),
               (unsigned long long)entry->cause);
    if (entry->answer) {
      for (int k = 0; k < dm.expected_count; k++) {
        const expected_t *launch = &dm.expected[k];
        if (launch->one_step && !launch->seen && (int64_t)(entry->earliest - launch->earliest) < 0 &&
            (int64_t)(presented - (launch->launch[0] - LAUNCH_HOLD)) < 0)
          cover(COVER_DM_ANSWER_IN_WAIT);
      }
    }
    if (action == ACT_FOLLOW_UP) cover(COVER_DM_FOLLOW_UP_OUT);
    out->stream = -1;
    out->job = -1;
    out->index = i;
    out->length = length;
    snprintf(out->belief, sizeof(out->belief), "%s", entry->belief);
    return why[0] != 0;
  }
  for (int i = 0; i < dm.expected_count && closest < 0; i++) {
    const expected_t *entry = &dm.expected[i];
    if (!entry->dropped || entry->id != id || entry->action != action || length < entry->stamp_at + 10) continue;
    const uint8_t *stamp = frame + entry->stamp_at;
    uint64_t stamped = cqm_ptp_to_local(get(stamp, 6), (uint32_t)get(stamp + 6, 4));
    snprintf(why, why_size,
             "one-step Request of id %d presented at %llu, %lld cycles after launch cycle %llu, t1 of cycle %llu", id,
             (unsigned long long)presented, (long long)(presented - entry->launch[0]),
             (unsigned long long)entry->launch[0], (unsigned long long)stamped);
    return 1;
  }
  if (closest >= 0)
    snprintf(why, why_size,
             "delay frame action %d id %d of %d bytes differs from the model at byte %d (0x%02x, expected 0x%02x)",
             action, id, length, closest_byte, closest_byte < length ? frame[closest_byte] : 0,
             closest_byte < dm.expected[closest].length ? dm.expected[closest].bytes[closest_byte] : 0);
  else
    snprintf(why, why_size, "delay frame action %d id %d that the model does not expect", action, id);
  return 1;
}

/* The egress timestamp of a delay frame came back at local time now */
void cqm_dm_sent(const cqm_packet_t *packet, uint64_t seconds, uint32_t nanoseconds, uint64_t now) {
  expected_t *entry = &dm.expected[packet->index];
  measurement_t *measurement = &dm.measurement[entry->id];
  advance(now);
  frame_back(entry);
  cqm_count(CQM_GLOBAL(CQM_DM_TX));
  if (entry->action != ACT_REQUEST && entry->action != ACT_REQUEST_FOLLOW_UP) return;
  near_take(entry->id, entry->taken, now, "an egress timestamp");
  if (!measurement->waiting || entry->generation != measurement->generation) return;
  measurement->stamped = 1;
  measurement->t1.seconds = seconds & SECONDS_MASK;
  measurement->t1.nanoseconds = nanoseconds;
  if (entry->action == ACT_REQUEST_FOLLOW_UP) {
    held_answer(now);
    expected_t *follow_up = expect(ACT_FOLLOW_UP, entry->id, measurement->t1, comp_of(dm.req_comp), now);
    follow_up->answer = 1;
    follow_up->cause = now;
  }
  if (measurement->kept) {
    measurement->kept = 0;
    cover(COVER_DM_EARLY_KEPT);
    judge(&measurement->early, measurement, now);
  }
}

/* A Request counted TX_LOST ends the wait of its id */
void cqm_dm_lost(const cqm_packet_t *packet, uint64_t now) {
  expected_t *entry = &dm.expected[packet->index];
  measurement_t *measurement = &dm.measurement[entry->id];
  advance(now);
  frame_back(entry);
  if ((entry->action == ACT_REQUEST || entry->action == ACT_REQUEST_FOLLOW_UP) &&
      entry->generation == measurement->generation && !measurement->stamped && measurement->waiting) {
    measurement->waiting = 0;
    if (measurement->kept) cover(COVER_DM_EARLY_LOST);
    unmatch_kept(measurement);
  }
}

/* Every frame the model expects must have left */
int cqm_dm_finish(uint64_t now) {
  int missing = 0;
  advance(now);
  for (int i = 0; i < dm.expected_count; i++) {
    const expected_t *entry = &dm.expected[i];
    if (entry->seen) continue;
    if (missing++ < 8) dm_error("delay frame action %d id %d never sent", entry->action, entry->id);
  }
  return dm.errors;
}
