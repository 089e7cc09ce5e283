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
#define CQM_LEAD 512u
#define CQM_CREDIT_DELAY 8192u
#define CQM_CREDIT_TIMEOUT 65536u
#define CQM_T_PROC 2560u

/* SIZES */
#define CQM_ENTRIES 16
#define CQM_STREAMS 64
#define CQM_ROWS 4
#define CQM_ROW_ENTRIES 32
#define CQM_MAX_PRB 273
#define CQM_BLOCKS 6144
#define CQM_DESCRIPTORS 2048
#define CQM_CONTEXT_DESCRIPTORS 64
#define CQM_COUNTERS 2048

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
  CQM_SEQ_SUBSEQ
};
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
  CQM_IRQ_ABORT
};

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
#define CQM_REG_EAXC_DL 0x0100
#define CQM_REG_EAXC_UL 0x0140
#define CQM_REG_STREAM_DL 0x0400
#define CQM_REG_LATENCY_DL 0x0500
#define CQM_REG_COUNTER 0x2000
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
void cqm_set_valid_from(uint64_t local);
uint64_t cqm_epoch(void);
uint32_t cqm_counter(int index);
int cqm_internal_errors(void);
int cqm_enabled_streams(void);
int cqm_stream_prbs(int stream);

#ifdef __cplusplus
}
#endif

#endif
