#include "cfec_output_model.h"

#include <stdlib.h>
#include <string.h>

int cfec_output_init(cfec_output_model_t *output, int n) {
  memset(output, 0, sizeof(*output));
  cfec_geometry_init(&output->geometry, n);
  output->frame_bits = CFEC_BLOCKS_PER_FRAME * n * output->geometry.payload_bits;
  output->beat_bits = n * n / 16;
  output->beats_per_frame = (output->frame_bits + output->beat_bits - 1) / output->beat_bits;
  output->frame_bits_buffer = calloc((size_t)output->frame_bits, 1);
  output->open_frame_count = -1;
  return output->frame_bits_buffer ? 0 : -1;
}

void cfec_output_free(cfec_output_model_t *output) {
  for (int f = 0; f < output->frame_total; f++) {
    free(output->frames[f].data);
    free(output->frames[f].flagged);
  }
  free(output->frames);
  free(output->history);
  free(output->frame_bits_buffer);
  memset(output, 0, sizeof(*output));
}

void cfec_output_restart(cfec_output_model_t *output) {
  output->open = 0;
  output->blocks_in_frame = 0;
}

void cfec_output_pack(const cfec_output_model_t *output, const uint8_t *payload, int beat,
                      uint8_t *data) {
  int beat_bytes = output->beat_bits / 8;
  memset(data, 0, (size_t)beat_bytes);
  for (int i = 0; i < output->beat_bits; i++) {
    int q = beat * output->beat_bits + i;
    if (q < output->frame_bits && payload[q]) data[i / 8] |= (uint8_t)(1 << (i % 8));
  }
}

/* BEATS OF A FINISHED FRAME */
static void finish_frame(cfec_output_model_t *output) {
  int n = output->geometry.n;
  int block_bits = n * output->geometry.payload_bits;
  int beat_bytes = output->beat_bits / 8;
  cfec_expected_frame_t *frame;

  if (output->frame_total == output->frame_capacity) {
    output->frame_capacity = output->frame_capacity ? 2 * output->frame_capacity : 64;
    output->frames = realloc(output->frames,
                             sizeof(cfec_expected_frame_t) * (size_t)output->frame_capacity);
  }
  frame = &output->frames[output->frame_total++];
  frame->frame_count = output->open_frame_count;
  frame->beats = output->beats_per_frame;
  frame->beat_bytes = beat_bytes;
  frame->data = calloc((size_t)(frame->beats * beat_bytes), 1);
  frame->flagged = calloc((size_t)frame->beats, 1);
  frame->last_keep_bytes =
      (output->frame_bits - (frame->beats - 1) * output->beat_bits + 7) / 8;
  memcpy(frame->block_flagged, output->block_flagged, sizeof(frame->block_flagged));
  memcpy(frame->block_reasons, output->block_reasons, sizeof(frame->block_reasons));

  for (int beat = 0; beat < frame->beats; beat++) {
    int first = beat * output->beat_bits;
    int last = first + output->beat_bits - 1;
    if (last >= output->frame_bits) last = output->frame_bits - 1;
    cfec_output_pack(output, output->frame_bits_buffer, beat, frame->data + beat * beat_bytes);
    for (int b = first / block_bits; b <= last / block_bits; b++) {
      if (output->block_flagged[b]) frame->flagged[beat] = 1;
    }
  }
  output->open = 0;
  output->blocks_in_frame = 0;
}

/* DRAIN */
static void count_block(cfec_output_model_t *output, const cfec_drained_block_t *block,
                        const cfec_interleave_map_t *map, int position) {
  int n = output->geometry.n;
  cfec_counters_t *totals = &output->totals;

  for (int r = 0; r < n; r++) {
    for (int c = 0; c < n; c++) {
      int k = r * n + c;
      if (!block->flips[k]) continue;
      int core = map->tributary[(position * n + r) * n + c] / 2;
      if (block->bits[k]) totals->corrected_ones[core]++;
      else totals->corrected_zeros[core]++;
    }
  }
  totals->blocks_decoded++;
  totals->blocks_uncorrectable += block->flagged != 0;

  if (output->history_total == output->history_capacity) {
    output->history_capacity = output->history_capacity ? 2 * output->history_capacity : 256;
    output->history = realloc(output->history,
                              sizeof(cfec_counters_t) * (size_t)output->history_capacity);
  }
  output->history[output->history_total++] = *totals;
}

void cfec_output_count(cfec_output_model_t *output, const cfec_drained_block_t *block,
                       const cfec_interleave_map_t *map, int position) {
  count_block(output, block, map, position);
}

void cfec_output_block(cfec_output_model_t *output, const cfec_drained_block_t *block,
                       const cfec_interleave_map_t *map, int frame_count) {
  int n = output->geometry.n;
  int payload = output->geometry.payload_bits;

  if (block->frame_start) {
    output->open = 1;
    output->blocks_in_frame = 0;
    output->open_frame_count = frame_count;
  }
  count_block(output, block, map, output->open ? output->blocks_in_frame : 0);
  if (!output->open) {
    output->dropped_blocks++;
    return;
  }

  /* Payload columns of every row */
  int base = output->blocks_in_frame * n * payload;
  for (int r = 0; r < n; r++) {
    memcpy(output->frame_bits_buffer + base + r * payload, block->bits + r * n, (size_t)payload);
  }
  output->block_flagged[output->blocks_in_frame] = block->flagged != 0;
  output->block_reasons[output->blocks_in_frame] = block->reasons;
  output->blocks_in_frame++;
  if (output->blocks_in_frame == CFEC_BLOCKS_PER_FRAME) finish_frame(output);
}
