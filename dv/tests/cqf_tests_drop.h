#ifndef CQF_TESTS_DROP_H
#define CQF_TESTS_DROP_H

#include <stdint.h>

#include "cqf_odu.h"

#define EAXC 0x0600
#define STREAM 2 /* entry 0 at 60 kHz */
#define MU 2
#define SUBFRAME_SYMBOLS 56
#define FRAME_SYMBOLS 560
#define PRBS 12      /* carrier unless a test widens it */
#define MAX_PRBS 273
#define SECTION 4
#define COMP 0x91
#define PULSE_CLEAR 1500 /* no release this close to a pulse or to the local time it lands on */
#define EDGE_CLEAR 400   /* nor this close to the middle of the first-release edge after it */
#define MESSAGE_MARGIN 1024 /* messages keep this far from a step and ahead of an epoch write */

enum { W_MIN_UP, W_MAX_UP, W_TCP_ADV };

typedef struct {
  uint64_t t0, epoch, boundary, pps_cycle;
  uint32_t window_ns[3];
  uint64_t window[3];
  uint32_t latency;
  int prbs;
  uint16_t eaxc;                    /* of the queued messages */
  int control, data;                /* messages queued that must be on time */
  uint64_t quiet_from, quiet_until; /* downlink messages keep out of this time */
  int walking;                      /* a step back has left the stream walking to its place */
  int across_step;                  /* the next step may fall inside a frame sent on purpose */
  int static_comp;                  /* U-plane without udCompHdr, decoded by the entry's STATIC_COMP of COMP */
} drop_plan_t;

extern drop_plan_t dr;

/* SYMBOLS */
uint64_t air_of(uint64_t n);
uint64_t release_of(uint64_t n);
uint64_t symbol_at(uint64_t t);
uint64_t released_from(uint64_t t);
int context_of(uint64_t n);
int row_of(uint64_t n);
int release_near(uint64_t t, uint64_t margin);
uint64_t landing_clear_of(uint64_t local, int (*near)(uint64_t t, uint64_t margin));
uint64_t clear_landing(uint64_t local);

/* SET-UP */
void plan(uint32_t latency, const uint32_t *ns);
void clear_first_release(void);
void enable_at(uint64_t cycle);
void start(int enabled);

/* FRAMES */
/* SEQ_IDs from 0 and no frame queued */
void reset_queue(void);
void queue_frame(uint64_t arrival, const odu_frame_t *frame);
void queue_control(uint64_t n, int count, int beam, uint64_t arrival);
void queue_data(uint64_t n, uint64_t arrival);
void queue_control_part(uint64_t n, int id, int start_prb, int num_prb, int beam, uint64_t arrival);
void queue_data_part(uint64_t n, int id, int start_prb, int num_prb, uint64_t arrival);
/* The frame queued last keeps its stamp, and the MAC presents its first beat from the given testbench cycle */
void present_last_from(uint64_t cycle);
/* The frame queued last ends with mac_rx_tuser set */
void end_last_bad(void);
void send_queued(void);
void read_blocks_after_frames(void);
/* End of the last frame sent, as local time when it was sent */
uint64_t frames_end(void);
uint64_t step_to(uint64_t pulse_local, uint64_t local);
void finish_reads(uint64_t last_release);

#endif
