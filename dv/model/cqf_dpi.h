#ifndef CQF_DPI_H
#define CQF_DPI_H

#include <stdint.h>

#include "cqf_model.h"
#include "cqf_odu.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { CMD_END, CMD_WAIT, CMD_APB, CMD_FRAME, CMD_PPS, CMD_RESET, CMD_IRQ, CMD_BF, CMD_CUT, CMD_RESET_AT };
enum { RESET_RADIO = 1, RESET_MAC = 2 };

/* Reads compare with the model unless told otherwise */
#define APB_CHECK 0
#define APB_IGNORE_DATA 1
#define APB_MODEL_NONZERO 2 /* also the model's exact value has a bit of the read's strobe set */
#define APB_BITS_SET 3      /* also the design returns every bit of the strobe set */
#define APB_BITS_CLEAR 4    /* also the design returns every bit of the strobe clear */
#define APB_REFUSED 5       /* a write that the model must refuse with pslverr */
#define APB_TAKEN 6         /* a write that the model must take */

typedef struct {
  int kind;
  uint64_t cycle;
  int sequence;
  uint32_t address, data, strobe;
  int write, flags;
  int frame;
  uint64_t seconds;
  uint32_t nanoseconds;
} command_t;

typedef struct {
  odu_frame_t frame;
  uint64_t arrival; /* local time */
  uint64_t cycle;   /* testbench cycle it is due */
  uint64_t seconds;
  uint32_t nanoseconds;
  int bad;
  int cut_beats;
  int lost; /* cut by a reset */
} sent_frame_t;

/* Scenario side */
typedef struct {
  int seed;
  uint32_t random;
  uint64_t pps_cycle;
  uint64_t t0;       /* local time in the cycle after the pulse */
  uint64_t mac_free; /* local time at which the MAC is idle again */
  int bf_ready_percent;
  uint64_t watchdog;
  int overflow_possible; /* ingress may cut frames, see cqf_finish */
  int stamp_late;        /* stamp frames with the last nanosecond of their arrival cycle */
  int peak_open;         /* fragments whose admission is left open set the BUF_STATUS peak */
  uint32_t bf_bound;     /* cycles from a release cycle to its last beat, 0 for no bound */
  char dissector_prefs[512]; /* key:value lines for the U-plane dissector */
} scenario_t;

extern scenario_t sc;

uint64_t tb_cycle_of(uint64_t local);
uint64_t local_of(uint64_t cycle);
void cmd_wait(uint64_t cycle);
void cmd_write(uint64_t cycle, uint32_t address, uint32_t data);
void cmd_apb(uint64_t cycle, uint32_t address, int write, uint32_t data, uint32_t strobe, int flags);
void cmd_read(uint64_t cycle, uint32_t address);
void cmd_pps(uint64_t cycle, uint64_t seconds, uint32_t nanoseconds);
void cmd_irq(uint64_t cycle, int level);
void cmd_bf_ready(uint64_t cycle, int percent);
void cmd_cut_reads(uint64_t cycle, uint64_t within);
uint64_t cmd_frame(uint64_t arrival, const odu_frame_t *frame, int bad, int cut_beats);
/* A frame stamped at arrival whose first beat the MAC presents from the given testbench cycle on, as a MAC whose
   latency spans a step of local time does. Returns the local time of that cycle. */
uint64_t cmd_frame_from(uint64_t arrival, uint64_t cycle, const odu_frame_t *frame);
void cmd_reset(uint64_t cycle, int domains, int length);
/* The same reset asserted offset ps after the first rising edge of the other domain's clock in that cycle */
void cmd_reset_at(uint64_t cycle, int domains, int length, int offset);
void cmd_lost(void);
uint64_t mac_duration(int length);
void cmd_read_counters(uint64_t cycle);
void cmd_target(int index, uint32_t least, uint32_t most);
/* Two counters that one event may count under either, checked by their sum whenever both have been read */
void cmd_either(int first, int second);
/* A symbol that must be released with this beamId on every beat, as zeros or with data */
void cmd_expect_symbol(int stream, uint64_t air, int beam, int zeros);

int run_scenario(const char *name);

/* Testbench side shared with the uplink models */
void dpi_error(const char *format, ...) __attribute__((format(printf, 1, 2)));
int dpi_local(long long cycle, uint64_t *local);
int dpi_local_then(long long cycle, uint64_t *local);
int dpi_last_step(long long cycle, long long *at, int64_t *size);

/* UPLINK SCENARIO */
#define UL_HOLDS 16
typedef struct {
  int ulcmd_ready_percent;
  int mac_ready_percent;
  uint64_t mac_hold_from, mac_hold_until; /* local time, MAC tready held low */
  int ts_drop_every;                      /* every Nth timestamp is not returned */
  int ts_corrupt_every;                   /* every Nth comes back with a tag of no frame */
  int ts_return_min;                      /* radio cycles before a timestamp comes back, at least */
  int ts_return_max;                      /* and below this, 0 for the default */
  int ts_stale_every;                     /* every Nth repeats the tag of the frame before */
  uint8_t static_comp;                    /* udCompHdr the dissector assumes without UP_COMP */
  int inside_ta3;                         /* every packet must leave inside Ta3 */
  uint64_t ulcmd_hold_at[UL_HOLDS];      /* local times from which ulcmd_tready is held low */
  int ulcmd_hold_length;                  /* cycles of each hold */
  int ulcmd_holds;
  int ts_swap_every;                      /* every Nth comes back after the timestamp of the frame behind it */
} ul_scenario_t;

extern ul_scenario_t ul_sc;

int cmd_capture(uint64_t not_before, const cqm_capture_t *capture, int gap_percent);
void capture_fill(cqm_capture_t *capture, int first_prb, int count, uint32_t *state);
void ul_start(const char *pcap_path);
void ul_reset_planned(uint64_t cycle, int domains);
void ul_reset_done(long long cycle, int domains);
void ul_step_seen(long long since);
void ul_finish(long long cycle);
int ul_lost_read(long long cycle, uint32_t observed, uint32_t counted);
void cmd_ts_strays(uint64_t not_before, int count, int step);

/* DPI */
int cqf_start(const char *test, int seed, const char *pcap_path);
long long cqf_watchdog(void);
int cqf_bf_ready_percent(void);
long long cqf_next_cycle(void);
void cqf_next(int *kind, long long *cycle, int *address, int *write, int *data, int *strobe);
int cqf_tod_lead(void);
void cqf_tod(long long *seconds, int *nanoseconds);
void cqf_pps_done(long long cycle);
int cqf_frame_beats(int handle, long long *seconds, int *nanoseconds);
void cqf_frame_beat(int handle, int beat, long long *data, int *keep, int *last, int *user);
int cqf_apb_done(long long cycle, int address, int write, int data, int rdata, int slverr, int waits);
int cqf_irq_seen(long long cycle, int level);
int cqf_bf_beat(long long presented, long long accepted, const svBitVecVal *data, int first, int last,
                int stream, int mu, int frame, int subframe, int slot, int symbol, int prb, int beam);
void cqf_reset_done(long long cycle, int domains);
int cqf_ul_ready(int which);
int cqf_ulcmd_held(long long cycle);
void cqf_cap_step(int port, long long cycle, int taken, int *valid, svBitVecVal *data, int *last, int *stream,
                  int *frame, int *subframe, int *slot, int *symbol, int *prb);
int cqf_ulcmd(long long cycle, int stream, int type, int frame, int subframe, int slot, int start_symbol,
              int num_symbol, int section_id, int start_prb, int num_prb, int re_mask, int beam, int freq_offset,
              int frame_structure, int time_offset, int cp_length);
int cqf_mac_tx_ready(long long cycle);
int cqf_mac_tx_beat(long long presented, long long accepted, long long data, int keep, int last, int user,
                    int tag, int first);
void cqf_mac_tx_cut(long long cycle);
void cqf_txts_poll(long long cycle, int *valid, int *tag, long long *seconds, int *nanoseconds);
void cqf_mac_reset(long long cycle);
int cqf_finish(long long cycle);
void cqf_cut_seen(long long cycle, int seen);

#ifdef __cplusplus
}
#endif

#endif
