#include "cfec_chain.h"

#include <stdlib.h>
#include <string.h>

#define DESKEW_DEPTH 128

static void stream_push(cfec_symbol_stream_t *stream, const cfec_soft_symbol_t *symbol,
                        long clock) {
  if (stream->length == stream->capacity) {
    stream->capacity = stream->capacity ? 2 * stream->capacity : 65536;
    stream->symbol = realloc(stream->symbol, sizeof(cfec_soft_symbol_t) * (size_t)stream->capacity);
    stream->clock = realloc(stream->clock, sizeof(long) * (size_t)stream->capacity);
  }
  stream->symbol[stream->length] = *symbol;
  stream->clock[stream->length] = clock;
  stream->length++;
}

static int produce_frame(cfec_chain_t *chain, int flush);

/* DATAPATH RESET */
/* Frames whose data had all arrived still leave the design after rst_n falls,
   so they are finished first. */
static void restart(cfec_chain_t *chain) {
  while (chain->synced && produce_frame(chain, 1)) {
  }
  cfec_tracker_reset(&chain->tracker, chain->n);
  for (int p = 0; p < CFEC_CORES; p++) {
    chain->stream[p].length = 0;
    cfec_aligner_reset(&chain->aligner[p]);
  }
  chain->valid_clock = 0;
  chain->synced = 0;
  chain->anchor = -1;
  chain->predicted_start = -1;
  chain->discontinuity_pending = 1;
  cfec_decoder_reset(chain->decoder);
  cfec_output_restart(&chain->output);
  chain->restarts++;
}

int cfec_chain_init(cfec_chain_t *chain, int n, const cfec_config_t *config) {
  cfec_decoder_config_t decoder_config = {n, 4, config->gate_enable};

  memset(chain, 0, sizeof(*chain));
  chain->n = n;
  chain->config = *config;
  cfec_geometry_init(&chain->geometry, n);
  if (cfec_interleave_map_init(&chain->map[0], n, 4)) return -1;
  if (cfec_interleave_map_init(&chain->map[1], n, 3)) return -1;
  chain->decoder = cfec_decoder_new(&decoder_config);
  if (!chain->decoder) return -1;
  if (cfec_output_init(&chain->output, n)) return -1;
  chain->auto_sync = 1;
  restart(chain);
  chain->restarts = 0;
  chain->in_reset = 1;
  return 0;
}

void cfec_chain_free(cfec_chain_t *chain) {
  for (int p = 0; p < CFEC_CORES; p++) {
    free(chain->stream[p].symbol);
    free(chain->stream[p].clock);
    cfec_aligner_free(&chain->aligner[p]);
  }
  cfec_interleave_map_free(&chain->map[0]);
  cfec_interleave_map_free(&chain->map[1]);
  cfec_decoder_free(chain->decoder);
  cfec_output_free(&chain->output);
  free(chain->reads);
  memset(chain, 0, sizeof(*chain));
}

/* LANE LOOKUP */
static const cfec_aligned_frame_t *find_frame(const cfec_aligner_t *aligner, int frame_count) {
  for (int k = aligner->frame_total - 1; k >= 0; k--) {
    if (aligner->frames[k].frame_count == frame_count) return &aligner->frames[k];
  }
  return NULL;
}

static int lane_enabled(const cfec_chain_t *chain, int p) {
  return (chain->config.core_enable >> p) & 1;
}

/* Physical lane that serves logical lane l in a frame, -1 when the lane is
   missing, duplicated or late */
static int serving_lane(const cfec_chain_t *chain, int logical, int frame_count, long read_time,
                        const cfec_aligned_frame_t **record) {
  int found = -1;
  for (int p = 0; p < CFEC_CORES; p++) {
    if (!lane_enabled(chain, p)) continue;
    const cfec_aligned_frame_t *frame = find_frame(&chain->aligner[p], frame_count);
    if (!frame || frame->core_id != logical) continue;
    if (found >= 0) return -1;
    found = p;
    *record = frame;
  }
  if (found < 0) return -1;
  if ((*record)->data_clock < 0 || (*record)->data_clock >= read_time) return -1;
  if (read_time - (*record)->data_clock >= DESKEW_DEPTH) return -1;
  return found;
}

/* SYNCHRONIZATION */
static long latest_write(const cfec_chain_t *chain, int frame_count) {
  long latest = -1;
  for (int p = 0; p < CFEC_CORES; p++) {
    if (!lane_enabled(chain, p)) continue;
    const cfec_aligned_frame_t *frame = find_frame(&chain->aligner[p], frame_count);
    if (!frame || frame->core_id < 0) continue;
    if (frame->data_clock < 0) return -1;
    if (frame->data_clock > latest) latest = frame->data_clock;
  }
  return latest;
}

/* The model's own start rule: every enabled lane locked with an accepted ID,
   and the read side starts at the newest frame of the latest lane. */
static int own_start(const cfec_chain_t *chain) {
  int start = -1;
  for (int p = 0; p < CFEC_CORES; p++) {
    if (!lane_enabled(chain, p)) continue;
    const cfec_aligner_t *aligner = &chain->aligner[p];
    if (aligner->state != CFEC_LOCK || aligner->accepted_id < 0 || aligner->frame_total == 0) {
      return -1;
    }
    const cfec_aligned_frame_t *newest = &aligner->frames[aligner->frame_total - 1];
    if (newest->core_id < 0 || newest->frame_count < 0) return -1;
    if (start < 0 || newest->frame_count < start) start = newest->frame_count;
  }
  return start;
}

static void try_sync(cfec_chain_t *chain) {
  int start;

  if (chain->predicted_start < 0) chain->predicted_start = own_start(chain);
  start = chain->anchor >= 0 ? chain->anchor : (chain->auto_sync ? chain->predicted_start : -1);
  if (start < 0) return;

  long latest = latest_write(chain, start);
  if (latest < 0) return;
  chain->synced = 1;
  chain->next_frame = start;
  chain->read_time = latest + chain->config.read_margin;
}

void cfec_chain_anchor(cfec_chain_t *chain, int frame_count) {
  chain->anchor = frame_count;
  if (!chain->synced) try_sync(chain);
}

/* READ SIDE AND INTERLEAVER */
static int produce_frame(cfec_chain_t *chain, int flush) {
  const cfec_geometry_t *geometry = &chain->geometry;
  int n = chain->n;
  int cores = cfec_config_cores(&chain->config);
  int modulation = chain->config.modulation;
  int data_clocks = cfec_data_clocks(cores);
  int stream_bits = data_clocks * geometry->trib_bits;
  int rows_per_write = geometry->rows_per_write;
  int frame_bits = CFEC_BLOCKS_PER_FRAME * n * n;
  const cfec_interleave_map_t *map = &chain->map[cores == 3];
  const cfec_aligned_frame_t *record[CFEC_CORES] = {0};
  cfec_read_frame_t read;
  uint8_t *trib_soft;
  uint8_t *trib_erased;
  uint8_t *row_soft;
  uint8_t *row_erased;
  uint8_t hard[16 * CFEC_MAX_N_FRONT];
  uint8_t reliable[16 * CFEC_MAX_N_FRONT];

  /* Wait until every lane that can be in time has written the whole frame */
  if (!flush && chain->valid_clock < chain->read_time + data_clocks + 2) return 0;

  memset(&read, 0, sizeof(read));
  read.frame_count = chain->next_frame;
  read.read_time = chain->read_time;
  read.discontinuity = chain->discontinuity_pending;
  for (int l = 0; l < CFEC_CORES; l++) {
    read.source[l] = l < cores ? serving_lane(chain, l, read.frame_count, read.read_time,
                                              &record[l])
                               : -1;
    if (l < cores && read.source[l] < 0) chain->substituted_lanes++;
  }
  if (flush) {
    uint8_t soft[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 64];
    int erased[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 64];
    for (int l = 0; l < cores; l++) {
      if (read.source[l] >= 0 &&
          cfec_frame_data_clock(geometry, modulation, &chain->stream[read.source[l]],
                                record[l]->start, data_clocks - 1, soft, erased) != 0) {
        return 0;
      }
    }
  }

  /* Tributary streams */
  trib_soft = calloc((size_t)(CFEC_TRIBS * stream_bits), 1);
  trib_erased = calloc((size_t)(CFEC_TRIBS * stream_bits), 1);
  row_soft = malloc((size_t)frame_bits);
  row_erased = malloc((size_t)frame_bits);
  for (int l = 0; l < cores; l++) {
    uint8_t soft[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 64];
    int erased[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 64];
    for (int d = 0; d < data_clocks; d++) {
      int have = read.source[l] >= 0 &&
                 cfec_frame_data_clock(geometry, modulation, &chain->stream[read.source[l]],
                                       record[l]->start, d, soft, erased) == 0;
      for (int b = 0; b < geometry->core_bits; b++) {
        int t = 2 * l + b / geometry->trib_bits;
        int k = t * stream_bits + d * geometry->trib_bits + b % geometry->trib_bits;
        trib_soft[k] = have ? soft[b] : 0;
        trib_erased[k] = have ? (uint8_t)erased[b] : 1;
      }
    }
  }

  /* Rows of the frame */
  for (int position = 0; position < frame_bits; position++) {
    int k = map->tributary[position] * stream_bits + map->index[position];
    row_soft[position] = trib_soft[k];
    row_erased[position] = trib_erased[k];
  }

  /* Row writes into the window */
  for (int first = 0; first < CFEC_BLOCKS_PER_FRAME * n; first += rows_per_write) {
    int write_index = first / rows_per_write;
    int count = rows_per_write * n;
    cfec_row_write_t write;
    cfec_drained_block_t block;

    cfec_soft_to_marks(row_soft + first * n, count, chain->config.reliability_threshold, hard,
                       reliable);
    memset(&write, 0, sizeof(write));
    write.write_index = write_index % 16;
    write.block_start = write_index % 16 == 0;
    write.frame_start = write_index == 0;
    write.discontinuity = write_index == 0 && read.discontinuity;
    write.user = (read.frame_count << 4) | ((cores == 3) << 3) | (write_index / 16);
    write.hard = hard;
    write.reliable = reliable;
    for (int i = 0; i < count; i++) write.erased |= row_erased[first * n + i];
    cfec_decoder_write(chain->decoder, &write);

    while (cfec_decoder_pop(chain->decoder, &block)) {
      cfec_output_block(&chain->output, &block, &chain->map[(block.user >> 3) & 1],
                        block.user >> 4);
    }
  }

  free(trib_soft);
  free(trib_erased);
  free(row_soft);
  free(row_erased);

  if (chain->read_total == chain->read_capacity) {
    chain->read_capacity = chain->read_capacity ? 2 * chain->read_capacity : 64;
    chain->reads = realloc(chain->reads, sizeof(cfec_read_frame_t) * (size_t)chain->read_capacity);
  }
  chain->reads[chain->read_total++] = read;
  chain->discontinuity_pending = 0;
  chain->next_frame = (chain->next_frame + 1) & 0xFFFF;
  chain->read_time += chain->geometry.overhead_clocks + data_clocks;
  return 1;
}

/* CLOCK */
void cfec_chain_apply(cfec_chain_t *chain, const cfec_config_t *config) {
  chain->pending_config = *config;
  chain->apply_pending = 1;
}

void cfec_chain_clock(cfec_chain_t *chain, int rst_n, const cfec_channel_clock_t *in) {
  cfec_soft_symbol_t soft[CFEC_CORES][CFEC_MAX_LANES / 2];

  if (!rst_n) {
    if (!chain->in_reset) restart(chain);
    chain->in_reset = 1;
    return;
  }
  chain->in_reset = 0;

  /* Apply waits for the read side's frame boundary */
  if (chain->apply_pending && (!chain->synced || chain->valid_clock >= chain->read_time)) {
    chain->config = chain->pending_config;
    chain->apply_pending = 0;
  }

  if (in->valid) {
    int symbols = cfec_symbols_per_clock(&chain->geometry, chain->config.modulation);
    cfec_tracker_clock(&chain->tracker, &chain->config, in->strobe, in->factor, in->in_i,
                       in->in_q, soft);
    for (int p = 0; p < CFEC_CORES; p++) {
      if (!lane_enabled(chain, p)) continue;
      for (int i = 0; i < symbols; i++) stream_push(&chain->stream[p], &soft[p][i], chain->valid_clock);
      cfec_aligner_advance(&chain->aligner[p], &chain->config, &chain->geometry, &chain->stream[p]);
    }
    chain->valid_clock++;
  }

  if (!chain->synced) try_sync(chain);
  while (chain->synced && produce_frame(chain, 0)) {
  }
}

int cfec_chain_frames(const cfec_chain_t *chain) { return chain->output.frame_total; }

const cfec_expected_frame_t *cfec_chain_frame(const cfec_chain_t *chain, int index) {
  if (index < 0 || index >= chain->output.frame_total) return NULL;
  return &chain->output.frames[index];
}
