#ifndef CFEC_OUTPUT_MODEL_H
#define CFEC_OUTPUT_MODEL_H

#include <stdint.h>

#include "cfec_decoder_model.h"
#include "cfec_front_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct cfec_counters {
  uint64_t corrected_ones[CFEC_CORES];
  uint64_t corrected_zeros[CFEC_CORES];
  uint64_t blocks_decoded;
  uint64_t blocks_uncorrectable;
} cfec_counters_t;

/* One frame as the stream must carry it */
typedef struct cfec_expected_frame {
  int frame_count;          /* transmitter frame, -1 unknown */
  int beats;
  int beat_bytes;           /* N^2/128 */
  uint8_t *data;            /* beats * beat_bytes, bit q of a beat at byte q/8, bit q%8 */
  uint8_t *flagged;         /* per beat */
  int last_keep_bytes;      /* kept bytes of the last beat */
  int block_flagged[CFEC_BLOCKS_PER_FRAME];
  int block_reasons[CFEC_BLOCKS_PER_FRAME];
} cfec_expected_frame_t;

typedef struct cfec_output_model {
  cfec_geometry_t geometry;
  int frame_bits;
  int beat_bits;
  int beats_per_frame;

  /* Frame being assembled */
  int open;
  int blocks_in_frame;
  int open_frame_count;
  uint8_t *frame_bits_buffer;
  int block_flagged[CFEC_BLOCKS_PER_FRAME];
  int block_reasons[CFEC_BLOCKS_PER_FRAME];

  /* Finished frames */
  cfec_expected_frame_t *frames;
  int frame_total;
  int frame_capacity;
  long dropped_blocks;

  /* Counters after every drained block, index k holds the totals after k+1
     blocks */
  cfec_counters_t totals;
  cfec_counters_t *history;
  long history_total;
  long history_capacity;
} cfec_output_model_t;

int cfec_output_init(cfec_output_model_t *output, int n);
void cfec_output_free(cfec_output_model_t *output);

/* Datapath reset: the open frame is abandoned, finished frames and counters stay */
void cfec_output_restart(cfec_output_model_t *output);

/* One drained block, with the interleaver map of its frame's core count */
/* Counts a drained block without passing it to the stream */
void cfec_output_count(cfec_output_model_t *output, const cfec_drained_block_t *block,
                       const cfec_interleave_map_t *map, int position);
void cfec_output_block(cfec_output_model_t *output, const cfec_drained_block_t *block,
                       const cfec_interleave_map_t *map, int frame_count);

/* Payload of a frame packed into beats the way the stream carries it */
void cfec_output_pack(const cfec_output_model_t *output, const uint8_t *payload, int beat,
                      uint8_t *data);

#ifdef __cplusplus
}
#endif

#endif
