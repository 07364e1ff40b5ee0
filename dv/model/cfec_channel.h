#ifndef CFEC_CHANNEL_H
#define CFEC_CHANNEL_H

#include <stdint.h>

#include "cfec_code.h"
#include "cfec_front_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* RANDOM NUMBERS */
typedef struct cfec_random {
  uint64_t state[4];
} cfec_random_t;

void cfec_random_seed(cfec_random_t *random, const char *name, const char *stream);
uint64_t cfec_random_next(cfec_random_t *random);
double cfec_random_uniform(cfec_random_t *random);
double cfec_random_gaussian(cfec_random_t *random);

/* CASE */
/* Edges of the synchronized state and their causes */
enum {
  CFEC_EDGE_ENTER_RESET = 0,
  CFEC_EDGE_ENTER_RESYNC = 1,
  CFEC_EDGE_LEAVE_SOFTWARE = 2,
  CFEC_EDGE_LEAVE_LATE = 3,
  CFEC_EDGE_LEAVE_LOST = 4,
  CFEC_EDGE_LEAVE_LAG = 5,
  CFEC_EDGE_LEAVE_RESET = 6
};

#define CFEC_MAX_FLIPS 16
#define CFEC_MAX_SPOILS 8

/* One coded bit flipped after encoding, at full amplitude */
typedef struct cfec_bit_flip {
  int frame;                   /* transmitter frame */
  int block;
  int row;
  int column;
} cfec_bit_flip_t;

/* One more spoiled alignment word on each of its cores */
typedef struct cfec_spoil {
  int frame;                   /* transmitter frame */
  int bits;                    /* bits flipped, spread over the word */
  int cores;                   /* logical cores, one bit each, 0 for spoil_cores */
} cfec_spoil_t;

typedef struct cfec_case {
  char name[64];
  char seed[64];
  int n;
  int modulation;
  int cores;
  double es_n0_db;             /* noise off when noiseless */
  int noiseless;
  double core_correlation;     /* between every two cores */
  int skew[CFEC_CORES];        /* DP symbols of delay on each physical port */
  int port_core[CFEC_CORES];   /* logical core carried by each port */
  int switch_port_core[CFEC_CORES];  /* the same in switched frames, -1 unchanged */
  int enhancement;             /* mean factor, 64 is 1.0 */
  int enhancement_swing;       /* uniform spread per group */
  int short_group_period;      /* every this many groups one is cut short, 0 never */
  int short_group_length;      /* valid clocks of a short group */
  int short_group;             /* one group cut short, counted from rst_n, -1 none */
  int valid_gap_percent;
  long clocks;                 /* length of the run */

  /* Impairments, disabled with -1 */
  int dead_port;
  long dead_clock;
  long dead_clocks;            /* length of the outage, 0 for a core that stays dead */
  int dead_group;              /* or the outage is this one group, counted from rst_n */
  int dead_ports;              /* more dead ports, one bit each */
  long dead_period;            /* the outage repeats this many clocks later, 0 never */
  int dead_noise;              /* a dead port sends random samples, not zeros */
  int dead_value;              /* sample a dead port holds in every lane */
  double dead_sigma;           /* Gaussian noise on the held sample */
  int payload_fill;            /* CFEC_PAYLOAD_* */
  int slip_port;
  long slip_clock;
  int slip_symbols;            /* positive drops symbols, negative repeats */
  int switch_frame;            /* transmitter frame that takes the new mode */
  int switch_modulation;
  int switch_cores;
  int return_frame;            /* transmitter frame that goes back to the first mode */
  int spoil_cores;             /* logical cores whose alignment words are spoiled, one bit each */
  int spoil_first;             /* first and last transmitter frame spoiled */
  int spoil_last;
  int spoil_bits;              /* bits flipped in those words, spread over the word, -1 the first 16 */
  int spoil_total;             /* single words, one spoil_frame line each */
  cfec_spoil_t spoil[CFEC_MAX_SPOILS];
  int count_core;              /* logical core whose markers add count_offset to the frame count */
  int count_first;             /* first and last transmitter frame offset */
  int count_last;
  int count_offset;
  int stall_frame;             /* transmitter frame and block with a 3 by 3 error grid */
  int stall_block;
  int flip_total;              /* chosen bit flips, one flip_bit line each */
  cfec_bit_flip_t flip[CFEC_MAX_FLIPS];

  /* Testbench controls */
  int backpressure_percent;
  long datapath_reset_clock;
  long interface_reset_clock;
  int datapath_reset_anchor;   /* CFEC_ANCHOR_*, the event timed from the clock above */
  int interface_reset_anchor;
  long datapath_reset_offset;  /* first low clock minus the event */
  long interface_reset_offset;
  int mix_resets;              /* a mix also draws one rst_n and one presetn */
  int late_applies;            /* an apply goes out before the first frame read from its frame on */
  int expect_truncation;
  int apply_frame;             /* CFG_MODE write and apply before the read side takes this frame */
  int apply_mode;
  int apply_idle_clocks;       /* idle clocks between the first apply's load boundary and the read time */
  int return_apply_frame;      /* the case's own CFG_MODE again before this frame */
  int resync_frame;            /* CTRL.RESYNC before the read side takes this frame */
  int edge_cause;              /* edge of the synchronized state to sweep (CFEC_EDGE_*), -1 none */
  int edge_resync;             /* the request placed at the edge is CTRL.RESYNC, else an apply */
  int edge_offset_first;       /* clocks from the edge, one edge each */
  int edge_offset_last;
  int edge_apply_quant;        /* CFG_QUANT of the apply's shadow change */
  long tready_low_clock;
  long tready_low_clocks;
  int target3;                 /* measure and check the activity target */
  int expect_flagged;
  int expect_resyncs;
  int expect_resyncs_max;      /* -1 for no bound */
  int expect_skew_overflows;   /* SKEW_OVERFLOWS and SKEW_OVERFLOW interrupts, -1 unchecked */
  int expect_after_gap;        /* first frame at the sink after the resync gap, -1 unchecked */
  cfec_config_t config;
} cfec_case_t;

/* Transmitted payload bits */
enum {
  CFEC_PAYLOAD_RANDOM,
  CFEC_PAYLOAD_ZEROS,
  CFEC_PAYLOAD_ONES
};

/* Events a reset is timed from. A case's reset clock is then the clock from
   which the event is taken. */
enum {
  CFEC_ANCHOR_CLOCK,           /* the clock itself */
  CFEC_ANCHOR_FRAME,           /* the last valid word of a frame at the read side */
  CFEC_ANCHOR_APPLY,           /* the load of an apply */
  CFEC_ANCHOR_RESYNC           /* a resynchronization decision */
};

void cfec_case_defaults(cfec_case_t *spec);
int cfec_case_load(cfec_case_t *spec, const char *path);
uint64_t cfec_case_spoil_mask(const cfec_case_t *spec, int core, int frame);

/* CHANNEL */
typedef struct cfec_tx_frame {
  int modulation;
  int cores;
  long start;                  /* first symbol in every core stream */
  uint8_t *payload;            /* six blocks of N rows by payload_bits */
} cfec_tx_frame_t;

typedef struct cfec_tx_stream {
  uint8_t *symbol;             /* packed b0/b1 of the four components */
  uint8_t *modulation;
  uint8_t *weak;               /* components sent at low amplitude, one bit each */
  int32_t *emitted;            /* clock of first emission, -1 before */
  long length;
  long capacity;
} cfec_tx_stream_t;

typedef struct cfec_channel_clock {
  int valid;
  int strobe;
  int factor[CFEC_TRIBS];
  int8_t in_i[CFEC_CORES][CFEC_MAX_LANES];
  int8_t in_q[CFEC_CORES][CFEC_MAX_LANES];
} cfec_channel_clock_t;

typedef struct cfec_channel {
  cfec_case_t spec;
  cfec_code_t code;
  cfec_geometry_t geometry;
  cfec_interleave_map_t map[2];  /* four and three cores */
  cfec_random_t payload_random;
  cfec_random_t noise_random;
  cfec_random_t line_random;
  cfec_random_t dead_random;
  uint8_t *previous_block;
  int have_previous;

  cfec_tx_frame_t *frames;
  int frame_total;
  int frame_capacity;
  cfec_tx_stream_t stream[CFEC_CORES];   /* per logical core */

  long clock;
  long pointer[CFEC_CORES];              /* per port, next symbol */
  int group_position;                    /* valid clocks into the strobe group */
  int group_length;
  long group_count;
  long group_index;                      /* current group since the last restart */
  int factor[CFEC_TRIBS];
  double noise_sigma;
  double cholesky[CFEC_CORES][CFEC_CORES];
} cfec_channel_t;

int cfec_channel_init(cfec_channel_t *channel, const cfec_case_t *spec);
void cfec_channel_free(cfec_channel_t *channel);

/* Next clock of the top's sample inputs */
void cfec_channel_next(cfec_channel_t *channel, cfec_channel_clock_t *out);

/* Start a new strobe group at the next valid clock, used after rst_n */
void cfec_channel_restart_groups(cfec_channel_t *channel);

/* Transmitted payload of frame f, or NULL when it was never generated */
const uint8_t *cfec_channel_payload(const cfec_channel_t *channel, int frame);
int cfec_channel_frame_total(const cfec_channel_t *channel);

/* Clock in which the last symbol of a block left the latest port, or -1 when
   some of it has not been sent */
long cfec_channel_block_sent(const cfec_channel_t *channel, int frame, int block);

#ifdef __cplusplus
}
#endif

#endif
