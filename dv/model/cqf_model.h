#ifndef CQF_MODEL_H
#define CQF_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* TIME BASE */
#define CQM_CYCLES_PER_SECOND 491520000ull
#define CQM_CYCLES_PER_FRAME 4915200ull
#define CQM_CYCLES_PER_SUBFRAME 491520ull
#define CQM_SYMBOL_BASE 35072u
#define CQM_LONG_CP_EXTRA 256u
#define CQM_DERIVE_CYCLES 200u
#define CQM_FIRST_RELEASE_GAP 4096u
#define CQM_STEP_COUNT_DELAY 65536u /* a step's passed-over symbols are counted by then after the timeline is valid */
#define CQM_STEP_MISSED_MAX 65535u  /* REL_MISSED a step adds per stream at most */
#define CQM_TOD_LEAD 128u          /* cycles from the capture of a ToD word to its 1PPS */
#define CQM_LEAD 512u
#define CQM_CREDIT_DELAY 8192u
#define CQM_CREDIT_TIMEOUT 65536u
#define CQM_T_PROC 2560u
#define CQM_FLUSH_KEEP 514u          /* symbols released up to W + LEAD + 2 */
#define CQM_FLUSH_CREDIT_DELAY 16384u
#define CQM_FLUSH_DONE_BOUND 12288u
#define CQM_EPOCH_HOLD 12336u       /* cycles from an epoch write to the held streams' first enabled cycle */
#define CQM_EPOCH_ENTRY_GAP 3u      /* between the disables of consecutive eAxC entries at an epoch write */
#define CQM_SEAL_BOUND 12288u       /* seals of a step back of 2^29 cycles or more, after the timeline is valid */
#define CQM_SEAL_BOUND_WALK 20480u  /* the same when the step ends a walk */
#define CQM_DROP_BOUND 6144u        /* the credit of a symbol not released is queued by its release cycle plus this */
#define CQM_FLUSH_MARGIN 1024u       /* messages of a flushed stream ending this close to W may count either way */

/* SIZES */
#define CQM_ENTRIES 16
#define CQM_STREAMS 64
#define CQM_ROWS 4
#define CQM_ROW_ENTRIES 32
#define CQM_MAX_PRB 273
#define CQM_MIN_DL_PRB 3 /* smallest downlink carrier STREAM_DL takes */
#define CQM_BLOCKS 6144
#define CQM_DESCRIPTORS 2048
#define CQM_CONTEXT_DESCRIPTORS 64
#define CQM_COUNTERS 2048
#define CQM_UL_BLOCKS 5120
#define CQM_UL_MTU_RESET 1500
#define CQM_UL_MTU_MIN 1500
#define CQM_UL_MTU_MAX 9000
#define CQM_TX_IN_PROGRESS 4
#define CQM_EDF_MARGIN 4096
#define CQM_MIN_FRAME 60
#define CQM_MAX_EGRESS 9100

/* COUNTER INDEX */
#define CQM_PLANE_DLC 0
#define CQM_PLANE_DLU 1
#define CQM_PLANE_ULC 2
enum { CQM_ONTIME, CQM_EARLY, CQM_LATE, CQM_CORRUPT, CQM_DUPLICATE, CQM_MISSING, CQM_REORDER, CQM_EXTENSION };
enum {
  CQM_FILTER_DA,
  CQM_FILTER_VLAN,
  CQM_FILTER_ETYPE,
  CQM_ECPRI_HDR,
  CQM_ECPRI_TYPE,
  CQM_UNKNOWN_EAXC,
  CQM_ABORT,
  CQM_OVERFLOW,
  CQM_LENGTH,
  CQM_DELAY_DROP,
  CQM_RESERVED_10,
  CQM_DL_EXHAUST,
  CQM_DL_DESC,
  CQM_CTX_BUSY,
  CQM_CTX_SEALED,
  CQM_ROW_FULL,
  CQM_ROW_OVERLAP,
  CQM_ROW_STALE,
  CQM_UP_NOMATCH,
  CQM_UP_RANGE,
  CQM_REL_LATE,
  CQM_REL_MISSED,
  CQM_TIME_STEP,
  CQM_UP_DIR,
  CQM_UL_SECTION,
  CQM_UP_DUP_PRB,
  CQM_SEQ_SUBSEQ,
  CQM_UL_CAP_DROP,
  CQM_UL_CAP_ORDER,
  CQM_UL_EXHAUST,
  CQM_TX_LOST,
  CQM_TX_TS_UNKNOWN,
  CQM_DM_RX,
  CQM_DM_TX,
  CQM_DM_UNMATCHED,
  CQM_UL_CMD_DROP
};
#define CQM_UL_SENT CQM_DUPLICATE /* plane 2 kinds at streams with mu below 3 */
#define CQM_UL_LATE CQM_MISSING
#define CQM_COUNTER(plane, stream, kind) (((plane) << 9) | ((stream) << 3) | (kind))
#define CQM_GLOBAL(id) (0x600 + (id))

/* INTERRUPTS */
enum {
  CQM_IRQ_TIME_STEP,
  CQM_IRQ_EXHAUST,
  CQM_IRQ_OVERFLOW,
  CQM_IRQ_REL_MISS,
  CQM_IRQ_WIN_REFUSED,
  CQM_IRQ_WIN_SWITCH,
  CQM_IRQ_ABORT,
  CQM_IRQ_FLUSH_DONE,
  CQM_IRQ_UL_CMD_DROP
};
#define CQM_UL_CMD_QUEUE 16

/* REGISTERS */
#define CQM_REG_ID 0x0000
#define CQM_REG_CTRL 0x0004
#define CQM_REG_STATUS 0x0008
#define CQM_REG_IRQ_STATUS 0x0010
#define CQM_REG_IRQ_ENABLE 0x0014
#define CQM_REG_MAC_DA_LO 0x0020
#define CQM_REG_MAC_DA_HI 0x0024
#define CQM_REG_ETHERTYPE 0x0028
#define CQM_REG_VLAN_CTRL 0x002C
#define CQM_REG_VLAN_VID 0x0030
#define CQM_REG_EAXC_FIELDS 0x0040
#define CQM_REG_EPOCH_LO 0x0050
#define CQM_REG_EPOCH_HI 0x0054
#define CQM_REG_T2A_MIN_UP 0x0060
#define CQM_REG_T2A_MAX_UP 0x0064
#define CQM_REG_TCP_ADV_DL 0x0068
#define CQM_REG_T2A_MIN_CP_UL 0x006C
#define CQM_REG_T2A_MAX_CP_UL 0x0070
#define CQM_REG_TA3_MIN 0x0074
#define CQM_REG_TA3_MAX 0x0078
#define CQM_REG_WIN_CTRL 0x007C
#define CQM_REG_TIME_LO 0x0080
#define CQM_REG_TIME_HI 0x0084
#define CQM_REG_TIME_STEP_LO 0x0088
#define CQM_REG_TIME_STEP_HI 0x008C
#define CQM_REG_BUF_STATUS 0x0090
#define CQM_REG_UL_BUF_STATUS 0x0094
#define CQM_REG_DL_FLUSH 0x0098
#define CQM_REG_MAC_SA_LO 0x00A0
#define CQM_REG_MAC_SA_HI 0x00A4
#define CQM_REG_UL_DA_LO 0x00A8
#define CQM_REG_UL_DA_HI 0x00AC
#define CQM_REG_UL_VLAN 0x00B0
#define CQM_REG_UL_MTU 0x00B4
#define CQM_REG_DM_START 0x00C0
#define CQM_REG_DM_RX_DELAY 0x00C4
#define CQM_REG_DM_RESP_COMP_LO 0x00C8
#define CQM_REG_DM_RESP_COMP_HI 0x00CC
#define CQM_REG_DM_REQ_COMP_LO 0x00D0
#define CQM_REG_DM_REQ_COMP_HI 0x00D4
#define CQM_REG_EAXC_DL 0x0100
#define CQM_REG_EAXC_UL 0x0140
#define CQM_REG_STREAM_DL 0x0400
#define CQM_REG_LATENCY_DL 0x0500
#define CQM_REG_STREAM_UL 0x0600
#define CQM_REG_COUNTER 0x2000
#define CQM_REG_DM_RESULT 0x4000
#define CQM_ID_VALUE 0x43514601u

/* Result of an APB access as the model predicts it. A read whose value
   depends on timing the model does not fix is marked not exact. */
typedef struct {
  int slverr;
  int exact;
  uint32_t value;
} cqm_access_t;

/* A released symbol */
typedef struct {
  int stream;
  int mu;
  uint64_t air;
  uint64_t release; /* local time */
  int frame;
  int subframe;
  int slot;
  int symbol;
  int num_prb;
} cqm_symbol_t;

typedef struct {
  uint32_t re[4];
  int prb;
  int beam;
} cqm_beat_t;

void cqm_reset(void);
void cqm_align(uint64_t local_after);
void cqm_time_step(int64_t step, uint64_t local_after);
void cqm_step_discard(uint64_t old_local, uint64_t local_after);
int cqm_irq(uint64_t local);
uint64_t cqm_ns_to_cycles(uint64_t ns);
uint64_t cqm_ptp_to_local(uint64_t seconds, uint32_t nanoseconds);
void cqm_local_to_ptp(uint64_t local, uint64_t *seconds, uint32_t *nanoseconds);

cqm_access_t cqm_apb(uint32_t address, int write, uint32_t data, uint32_t strobe, uint64_t local,
                     int timeline_known);
void cqm_frame(const uint8_t *bytes, int length, uint64_t arrival, int good);

uint64_t cqm_air_time(int mu, uint64_t frame_count, int subframe, int symbol_in_subframe);
int cqm_next_symbol(uint64_t not_before, cqm_symbol_t *symbol);
void cqm_symbol_beat(const cqm_symbol_t *symbol, int beat, cqm_beat_t *out);
int cqm_symbol_beat_offered(const cqm_symbol_t *symbol, int beat, cqm_beat_t *out);
void cqm_symbol_done(const cqm_symbol_t *symbol, int late);
void cqm_symbol_missed(const cqm_symbol_t *symbol);
uint32_t cqm_symbol_length(int mu);
int cqm_cover_report(FILE *out);
void cqm_cover_observed(int index, uint32_t events, uint32_t irq_bits);
void cqm_buf_bounds(uint64_t t, uint32_t slack, uint32_t *low, uint32_t *high, uint32_t *peak,
                    int *peak_exact);
void cqm_buf_peak_range(uint32_t *least, uint32_t *most);
void cqm_set_valid_from(uint64_t local);
uint64_t cqm_epoch(void);
uint32_t cqm_counter(int index);
int cqm_internal_errors(void);
int cqm_enabled_streams(void);
int cqm_stream_prbs(int stream);

/* SHARED WITH THE UPLINK MODEL */
enum { CQM_W_T2A_MIN_UP, CQM_W_T2A_MAX_UP, CQM_W_TCP_ADV_DL, CQM_W_T2A_MIN_CP_UL, CQM_W_T2A_MAX_CP_UL, CQM_W_TA3_MIN, CQM_W_TA3_MAX };

typedef struct {
  int ok;
  uint64_t frame_count;
  uint64_t air;
  uint64_t slot_air;
  uint32_t abs_slot;
  uint32_t abs_symbol;
} cqm_resolved_t;

cqm_resolved_t cqm_resolve(uint64_t a, int mu, int frame, int subframe, int slot, int symbol);
uint64_t cqm_window(uint64_t a, int which);
int cqm_timeline_valid(uint64_t t);
void cqm_count(int index);
uint32_t cqm_ethertype(void);
uint32_t cqm_eaxc_ul(int entry);

/* UPLINK C-PLANE */
typedef struct {
  uint16_t id;
  int start_symbol, num_symbol, start_prb, num_prb;
  uint16_t re_mask, beam;
  uint32_t freq_offset;
} cqm_ul_section_t;

typedef struct {
  int type, frame, subframe, slot;
  uint8_t comp, frame_structure;
  uint16_t time_offset, cp_length;
  uint8_t filter_index;
} cqm_ul_message_t;

typedef struct {
  int stream, section_type, frame, subframe, slot, start_symbol, num_symbol;
  int section_id, start_prb, num_prb, re_mask, beam;
  int freq_offset, frame_structure, time_offset, cp_length;
} cqm_ulcmd_t;

void cqm_ul_reset(void);
int cqm_ul_apb(uint32_t address, int write, uint32_t data, uint64_t t, cqm_access_t *result);
int cqm_ul_enable_refused(uint32_t *reg, uint32_t value, uint64_t t);
int cqm_ul_stream_running(int stream);
void cqm_ul_forget_disabled(void); /* after a STREAM_UL or EAXC_UL write */
void cqm_ul_epoch_write(uint64_t t);
void cqm_raise_irq(int bit);
void cqm_ul_time_seen(uint64_t local);
extern int (*cqm_ul_cmd_held)(uint64_t local); /* the section command port is held at this time */
int cqm_ul_stream_enabled(int stream);
int cqm_ul_stream_prbs(int stream);
void cqm_ul_store(int stream, const cqm_resolved_t *where, const cqm_ul_message_t *message,
                  const cqm_ul_section_t *sections, int count, uint64_t a);
int cqm_ulcmd_next(cqm_ulcmd_t *command);
int cqm_ulcmd_pending(void);

/* CAPTURE */
typedef struct {
  int port; /* 0 FFT, 1 PRACH */
  int stream, frame, subframe, slot, symbol;
  int prbs;
  int16_t prb[CQM_MAX_PRB * 2];
  int16_t iq[CQM_MAX_PRB * 2][24];
  int tail_beats; /* beats after the last whole PRB, 0 to 2 */
} cqm_capture_t;

int cqm_ul_capture_start(const cqm_capture_t *capture, uint64_t first_taken);
void cqm_ul_capture_end(int job, uint64_t last_taken);
uint64_t cqm_ul_job_eligible(int job);
void cqm_ul_buf_bounds(uint64_t t, uint32_t slack, uint32_t *low, uint32_t *high, uint32_t *peak_low,
                       uint32_t *peak_high);
int cqm_ul_open_outcomes(char *why, size_t why_size);

/* EGRESS */
typedef struct {
  int stream, job, index, last;
  uint64_t air, eligible, deadline;
  uint8_t bytes[CQM_MAX_EGRESS];
  int length;
  char belief[4096];
} cqm_packet_t;

int cqm_ul_peek(int stream, cqm_packet_t *out);
int cqm_ul_take(const uint8_t *frame, int length, uint64_t presented, int cut, cqm_packet_t *out, char *why,
                size_t why_size);
int cqm_ul_edf_check(const cqm_packet_t *packet, uint64_t presented, char *why, size_t why_size);
void cqm_ul_sent(const cqm_packet_t *packet, uint64_t egress);
void cqm_ul_mac_reset(void);
int cqm_ul_skips_open(void);
int cqm_ul_jobs_left(char *why, size_t why_size);
int cqm_ul_carrier_prefs(char *out, size_t size);
int cqm_ul_cover_report(FILE *out);

/* DELAY MEASUREMENT */
void cqm_dm_reset(void);
int cqm_dm_apb(uint32_t address, int write, uint32_t data, uint64_t t, int timeline_known,
               cqm_access_t *result);
void cqm_dm_sof(uint64_t seconds, uint32_t nanoseconds);
void cqm_dm_message(const uint8_t *payload, int size, int frame_length, uint64_t a);
int cqm_dm_is_delay(const uint8_t *frame, int length);
void cqm_dm_frame_start(uint64_t presented);
int cqm_dm_take(const uint8_t *frame, int length, uint64_t presented, uint64_t now, int cut, cqm_packet_t *out,
                char *why, size_t why_size);
void cqm_dm_sent(const cqm_packet_t *packet, uint64_t seconds, uint32_t nanoseconds, uint64_t now);
void cqm_dm_lost(const cqm_packet_t *packet, uint64_t now);
void cqm_dm_time_step(uint64_t old_local, uint64_t local_after);
int cqm_dm_finish(uint64_t now);
int cqm_dm_cover_report(FILE *out);

#ifdef __cplusplus
}
#endif

#endif
