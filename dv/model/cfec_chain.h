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

/* Deskew read side, one entry per frame read */
typedef struct cfec_read_frame {
  int frame_count;
  int source[CFEC_CORES];   /* physical lane serving each logical lane, -1 erased */
  int discontinuity;
  long read_time;
} cfec_read_frame_t;

typedef struct cfec_chain {
  int n;
  cfec_geometry_t geometry;
  cfec_config_t config;         /* active set */
  cfec_config_t pending_config;
  int apply_pending;
  cfec_interleave_map_t map[2];

  /* Front end since rst_n */
  int in_reset;
  long valid_clock;
  cfec_tracker_t tracker;
  cfec_symbol_stream_t stream[CFEC_CORES];
  cfec_aligner_t aligner[CFEC_CORES];

  /* Deskew read side */
  int auto_sync;                /* take the start frame from the model's own rule */
  int synced;
  int anchor;                   /* start frame given from outside, -1 none */
  int predicted_start;          /* start frame by the model's own rule, -1 not yet */
  int next_frame;
  long read_time;
  int discontinuity_pending;
  cfec_read_frame_t *reads;
  int read_total;
  int read_capacity;
  long substituted_lanes;
  long skew_overflows;

  /* Window decoder and output */
  cfec_decoder_model_t *decoder;
  cfec_output_model_t output;
  long restarts;
} cfec_chain_t;

int cfec_chain_init(cfec_chain_t *chain, int n, const cfec_config_t *config);
void cfec_chain_free(cfec_chain_t *chain);

/* One clock as the top samples it */
void cfec_chain_clock(cfec_chain_t *chain, int rst_n, const cfec_channel_clock_t *in);

/* Start the read side at a given frame count after rst_n */
void cfec_chain_anchor(cfec_chain_t *chain, int frame_count);

/* Shadow set moved to the active set at the next read-side frame boundary */
void cfec_chain_apply(cfec_chain_t *chain, const cfec_config_t *config);

/* Frames of the stream finished so far */
int cfec_chain_frames(const cfec_chain_t *chain);
const cfec_expected_frame_t *cfec_chain_frame(const cfec_chain_t *chain, int index);

#ifdef __cplusplus
}
#endif

#endif
