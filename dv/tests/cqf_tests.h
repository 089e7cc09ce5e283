#ifndef CQF_TESTS_H
#define CQF_TESTS_H

#include <stdint.h>

#include "cqf_odu.h"

#define TOD_SECONDS 1000ull
#define SETUP_CYCLE 20
#define PPS_AFTER_SETUP 300
#define OWN_DA 0x020000AABBCCull
#define ODU_SA 0x020011223344ull
#define COUNTER_SETTLE 1100 /* a counter read includes every event at least 1,024 cycles old */

/* WINDOW SET IN NS */
#define NS_T2A_MIN_UP 10000
#define NS_T2A_MAX_UP 50000
#define NS_TCP_ADV_DL 25000
#define NS_T2A_MIN_CP_UL 10000
#define NS_T2A_MAX_CP_UL 50000
#define NS_TA3_MIN 20000
#define NS_TA3_MAX 40000

/* Shared by the downlink and uplink tests */
extern uint64_t epoch, boundary, tod_seconds, first_frame, last_arrival;
extern uint32_t tod_ns;
extern uint8_t sequence[3][16];
extern int frame_id;

void send_frame(uint64_t arrival, const odu_frame_t *frame, int bad, int cut_beats);
void flush(int exact);
void finish(uint64_t after);
uint64_t symbol_offset(int mu, int n);
uint64_t dl_full_load_traffic(uint64_t *burst_end);
uint64_t ul_full_load_traffic(void);
int run_ul_scenario(const char *name);
int run_dm_scenario(const char *name);
int run_scenario_cov(const char *name);
int run_scenario_load(const char *name);
void frame_set_sequence(odu_frame_t *frame, uint8_t value);
/* Ethernet and eCPRI header of an IQ or control message, with SEQ_ID 0 or the next of its plane and entry */
odu_header_t ecpri_header(int message_type, uint16_t eaxc);
odu_header_t header_for(int message_type, int plane, int entry, uint16_t eaxc);
int run_scenario_csr(const char *name);
int run_scenario_ulx(const char *name);
int run_scenario_ulfix(const char *name);
int run_scenario_dlfix(const char *name);
int run_scenario_rate(const char *name);
int run_scenario_drop(const char *name);
int run_scenario_epoch(const char *name);
int run_scenario_step48(const char *name);
int run_scenario_edge(const char *name);
int run_scenario_leak(const char *name);
int run_scenario_fwd(const char *name);
int run_scenario_stale(const char *name);
int run_scenario_held(const char *name);
int run_scenario_stamp(const char *name);
int run_scenario_blocks(const char *name);
int run_scenario_port(const char *name);
/* Local time at the first 1PPS, frame boundary and epoch of a test */
void set_timeline(void);
/* Own MAC address, and with a nonzero egress_da the egress source and destination; these return the next cycle */
uint64_t write_addresses(uint64_t c, uint64_t egress_da);
uint64_t write_epoch(uint64_t c);

typedef struct {
  const char *name;
  void (*run)(void);
} test_case_t;

/* Runs the case of that name, and returns 0 when there is none */
int run_named(const test_case_t *cases, unsigned count, const char *name);

/* SET-UP STEPS */
typedef struct {
  int entry, mu, num_prb;
} ul_stream_t;

/* Sequence numbers cleared, timeline set and addresses written from start, with the 1PPS PPS_AFTER_SETUP later */
uint64_t begin_setup(uint64_t start, uint64_t egress_da);
/* The epoch from cycle c, then the first 1PPS */
void start_time(uint64_t c);
/* The seven window registers from T2A_MIN_UP, then WIN_CTRL and its read-back */
uint64_t write_window_set(uint64_t c, const uint32_t *ns);
/* UL entries, each with the numerology of its first stream as default, then the UL streams */
uint64_t write_ul_streams(uint64_t c, const ul_stream_t *streams, int count, uint16_t (*eaxc)(int), int up_comp);
/* For tests that keep their own timeline: the first 1PPS at TOD_SECONDS, the frame boundary and the epoch */
void fixed_timeline(uint64_t first, uint64_t *t0, uint64_t *frame_boundary, uint64_t *frame_epoch);
void use_timeline(uint64_t t0, const char *prefs);
extern const char *const uncompressed_prefs; /* udCompHdr in every section, both ways */
extern const char *const static_bfp_prefs;   /* no udCompHdr, 9-bit BFP, both ways */

/* MESSAGE BUILDING */
void cplane_begin(odu_cplane_t *c, int direction, uint64_t frame, int subframe, int slot, int start_symbol, int type);
/* A section with reMask all ones, where numPrbc 0 stands for 256 PRBs or more */
odu_csection_t *cplane_add(odu_cplane_t *c, int id, int start_prb, int num_prb, int num_symbol, int beam);
void uplane_begin(odu_uplane_t *u, int direction, uint64_t frame, int subframe, int slot, int symbol);
odu_usection_t *uplane_add(odu_uplane_t *u, int id, int start_prb, int num_prb, int with_comp_hdr, uint8_t comp,
                           uint8_t *payload);
void cplane_message(odu_frame_t *frame, const odu_header_t *h, const odu_cplane_t *c);
void uplane_message(odu_frame_t *frame, const odu_header_t *h, const odu_uplane_t *u);
/* Drops fields from a frame's belief that tshark cannot be held to */
void drop_belief_fields(odu_frame_t *frame, const char *const *keys, int count);
/* A ToD pulse that moves local time by the given cycles, after which the scenario plans on the new timeline */
uint64_t step_local_time(uint64_t pulse, int64_t cycles);
uint32_t ns_for_cycles(uint64_t cycles);
/* A message the scenario counts as on time, with room for the MAC; window in cycles, T2a_min_up first */
int inside_window(uint64_t arrival, uint64_t air, const uint64_t *window, int control);
/* A delay message from the O-DU, to our own address */
void delay_message(odu_frame_t *frame, const odu_delay_t *d);

#endif
