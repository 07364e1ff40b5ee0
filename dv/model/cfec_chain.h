#ifndef CFEC_CHAIN_H
#define CFEC_CHAIN_H

#include <stdint.h>

#include "cfec_channel.h"
#include "cfec_decoder_model.h"
#include "cfec_front_model.h"
#include "cfec_output_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { CFEC_READ_SEARCH = 0, CFEC_READ_WAIT = 1, CFEC_READ_SYNCED = 2 };

/* Deskew read side, one entry per frame read */
typedef struct cfec_read_frame {
  int frame_count;
  int cores;
  int modulation;
  int reliability_threshold;
  int discontinuity;
  int epoch;                 /* synchronization the frame belongs to */
  long read_time;
  int source[CFEC_CORES];    /* physical lane serving each logical lane, -1 substituted */
  int record[CFEC_CORES];    /* aligner frame record of the served lane */
  long start[CFEC_CORES];    /* symbol of the served frame in its lane's stream */
  int lane_modulation[CFEC_CORES];
  int usable;                /* enabled lanes locked and in time, IDs aside, for the trace */
} cfec_read_frame_t;

/* Clocks from the sample ports to the deskew read side (Configuration and
   apply). A load at a read-side boundary comes this many clocks after the
   last valid word of the frame entered, and governs the words from the clock
   after the load. */
#define CFEC_FRONT_DEPTH 8

typedef struct cfec_sync_edge {
  int cause;
  long clock;                   /* first clock of the design in the new state */
} cfec_sync_edge_t;

/* Apply or CTRL.RESYNC taken by the design in a known clock */
typedef struct cfec_request {
  int resync;
  long clock;
  cfec_config_t config;
} cfec_request_t;

#define CFEC_MAX_EDGES 512
#define CFEC_MAX_REQUESTS 16

typedef struct cfec_chain {
  int n;
  cfec_geometry_t geometry;
  cfec_config_t config;         /* active set */
  cfec_config_t pending_config;
  int apply_pending;
  long reset_clock;             /* first clock with presetn low, -1 none announced */
  int reset_front_pending;
  int reset_read_pending;
  int bound_cores;              /* ID bound of the words that entered up to bound_until */
  long bound_until;
  cfec_config_t front_config;   /* settings of the samples entering now */
  cfec_config_t front_next;
  int front_pending;
  long front_switch;            /* clock from which front_next governs the samples */
  cfec_interleave_map_t map[2];

  /* Front end since rst_n */
  int in_reset;
  long clock;                   /* clocks since rst_n, valid or not */
  long valid_clock;
  long last_valid_entry;        /* clock in which the last valid word entered, -1 none */
  cfec_tracker_t tracker;
  cfec_symbol_stream_t stream[CFEC_CORES];
  cfec_aligner_t aligner[CFEC_CORES];

  /* Deskew read side, timed in valid clocks */
  int read_state;
  int epoch;
  long search_from;             /* first valid clock the search has not looked at */
  int sync_frame;               /* frame F of a synchronization */
  long sync_first;              /* valid clock of the first start of F */
  long sync_latest;             /* latest start of F within the skew limit */
  long read_time;               /* read time of next_frame */
  long first_read_entry;        /* clock that took the first read of the sync, -1 before it */
  int next_frame;
  int discontinuity_pending;
  int lost_run;
  int resync_request;
  long resync_clock;            /* valid clock of the last resynchronization decision, -1 none */
  int enter_cause;              /* edge cause of the next first read */
  int flush_after;              /* reads to produce before the window flushes, -1 none */
  cfec_read_frame_t *reads;     /* every frame read since the model started */
  int read_total;
  int read_capacity;
  int read_produced;            /* reads whose rows went to the decoder */

  /* Events */
  long substituted_lanes;
  long skew_overflows;          /* frame decisions in which a lane newly entered overflow */
  int lane_overflow[CFEC_CORES];
  long resyncs;
  int last_resync_cause;        /* CFEC_EDGE_LEAVE_* of the last resynchronization */
  long last_resync_decision;    /* its decision clock in the design */
  int trace_resyncs;            /* print every resynchronization with its lane states */
  long id_alarms;
  long applies;
  long lock_losses;             /* enabled lanes that left lock */
  long core_faults;             /* enabled cores that became faulted */

  /* Clocks of the design. The word of step k enters the sample ports in
     clock k + 1. */
  long step;
  long last_valid_step;
  cfec_sync_edge_t edges[CFEC_MAX_EDGES];
  int edge_total;
  cfec_request_t requests[CFEC_MAX_REQUESTS];
  int request_total;
  int apply_requested;          /* the pending apply was placed in a clock */
  long apply_taken;             /* clock that took it */
  long load_due;                /* its load when not at a boundary, LONG_MAX none */
  long load_clock;              /* clock of the design of the last load, LONG_MAX pending */

  /* Window decoder and output */
  cfec_decoder_model_t *decoder;
  cfec_output_model_t output;
  long restarts;
  int restart_frames;           /* stream frames finished before the last rst_n */
  int count_only;                /* drained blocks are counted and not sent */
  long restart_blocks;          /* blocks counted before the last rst_n */
} cfec_chain_t;

int cfec_chain_init(cfec_chain_t *chain, int n, const cfec_config_t *config);
void cfec_chain_free(cfec_chain_t *chain);

/* One clock as the top samples it */
void cfec_chain_clock(cfec_chain_t *chain, int rst_n, const cfec_channel_clock_t *in);

/* Shadow set moved to the active set at the next read-side frame boundary */
void cfec_chain_apply(cfec_chain_t *chain, const cfec_config_t *config);

/* presetn low from first_clock. The reset set governs the words from the
   next clock, and a load due in first_clock is dropped. The call must come
   before the step for clock first_clock - CFEC_FRONT_DEPTH + 2, the first
   that can decide a boundary which the design decides after first_clock. */
void cfec_chain_interface_reset(cfec_chain_t *chain, long first_clock);

/* CTRL.RESYNC */
void cfec_chain_resync(cfec_chain_t *chain);

/* Read side synchronized as the design sees it in a clock */
int cfec_chain_synced(const cfec_chain_t *chain, long clock);

/* Apply or CTRL.RESYNC taken by the design in a given clock, announced at
   least CFEC_REQUEST_NOTICE steps ahead. resync is 0 for an apply of config. */
#define CFEC_REQUEST_NOTICE 16
int cfec_chain_request(cfec_chain_t *chain, int resync, long clock, const cfec_config_t *config);

/* Synchronized state in a clock of the design, from the edges known so far */
int cfec_chain_synced_at(const cfec_chain_t *chain, long clock);

/* Skew limit in valid clocks and the clamped read margin of a configuration */
int cfec_skew_limit(const cfec_config_t *config);
int cfec_read_margin(const cfec_config_t *config);

/* Frames of the stream finished so far */
int cfec_chain_frames(const cfec_chain_t *chain);
const cfec_expected_frame_t *cfec_chain_frame(const cfec_chain_t *chain, int index);

#ifdef __cplusplus
}
#endif

#endif
