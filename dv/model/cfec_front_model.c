#include "cfec_front_model.h"

#include <limits.h>
#include <stdlib.h>
#include <string.h>

/* GEOMETRY */
void cfec_geometry_init(cfec_geometry_t *geometry, int n) {
  int m = 0;
  while ((1 << m) < 2 * n) m++;
  geometry->n = n;
  geometry->lanes = n * n / 128;
  geometry->core_bits = n * n / 64;
  geometry->trib_bits = n * n / 128;
  geometry->payload_bits = n - 2 * m - 1;
  geometry->rows_per_write = n / 16;
  geometry->overhead_clocks = 256 / geometry->core_bits;
}

int cfec_bits_per_symbol(int modulation) { return modulation == CFEC_16QAM ? 8 : 4; }

int cfec_symbols_per_clock(const cfec_geometry_t *geometry, int modulation) {
  return modulation == CFEC_16QAM ? geometry->lanes / 4 : geometry->lanes / 2;
}

int cfec_overhead_symbols(int modulation) { return 256 / cfec_bits_per_symbol(modulation); }

int cfec_data_clocks(int cores) { return cores == 3 ? 128 : 96; }

int cfec_frame_symbols(const cfec_geometry_t *geometry, int modulation, int cores) {
  return (256 + cfec_data_clocks(cores) * geometry->core_bits) / cfec_bits_per_symbol(modulation);
}

void cfec_clock_word_position(const cfec_geometry_t *geometry, int modulation, int word_bit,
                              int *symbol, int *component, int *bit) {
  int polarization = word_bit / geometry->trib_bits;
  int j = word_bit % geometry->trib_bits;

  if (modulation == CFEC_16QAM) {
    *symbol = j / 4;
    *component = 2 * polarization + (j % 4) / 2;
    *bit = j % 2;
  } else {
    *symbol = j / 2;
    *component = 2 * polarization + j % 2;
    *bit = 0;
  }
}

/* INTERLEAVER MAP */
int cfec_interleave_map_init(cfec_interleave_map_t *map, int n, int cores) {
  int tributaries = 2 * cores;
  int rows_per_write = n / 16;
  int segment_bits = n / 8;
  int frame_rows = CFEC_BLOCKS_PER_FRAME * n;
  int pointer[CFEC_TRIBS] = {0};
  int listed_row[CFEC_MAX_N_FRONT];
  int listed_segment[CFEC_MAX_N_FRONT];

  map->n = n;
  map->cores = cores;
  map->tributary = malloc(sizeof(int) * (size_t)(frame_rows * n));
  map->index = malloc(sizeof(int) * (size_t)(frame_rows * n));
  if (!map->tributary || !map->index) return -1;

  for (int first = 0; first < frame_rows; first += rows_per_write) {
    for (int t = 0; t < tributaries; t++) {
      int g = 0;

      for (int row = first; row < first + rows_per_write; row++) {
        for (int s = 0; s < 8; s++) {
          if ((row + s) % tributaries == t) {
            listed_row[g] = row;
            listed_segment[g] = s;
            g++;
          }
        }
      }

      for (int i = 0; i < g * segment_bits; i++) {
        int column = listed_segment[i % g] * segment_bits + i / g;
        int position = listed_row[i % g] * n + column;
        map->tributary[position] = t;
        map->index[position] = pointer[t] + i;
      }
      pointer[t] += g * segment_bits;
    }
  }
  return 0;
}

void cfec_interleave_map_free(cfec_interleave_map_t *map) {
  free(map->tributary);
  free(map->index);
  map->tributary = NULL;
  map->index = NULL;
}

/* LANE MARKER */
static uint64_t marker_check_field(uint64_t marker) {
  uint64_t folded = (marker ^ (marker >> 16) ^ (marker >> 32)) & 0xFFFF;
  return (~folded) & 0xFFFF;
}

uint64_t cfec_marker_encode(int core_id, int modulation, int three_core, int frame_count) {
  uint64_t marker = (uint64_t)(core_id & 0xF) | ((uint64_t)(modulation & 1) << 4) |
                    ((uint64_t)(three_core & 1) << 5) | ((uint64_t)(frame_count & 0xFFFF) << 8);
  return marker | (marker_check_field(marker) << 48);
}

int cfec_marker_check(uint64_t marker) { return (marker >> 48) == marker_check_field(marker); }

int cfec_marker_id_check(uint64_t marker) {
  return (marker & 0xF) < CFEC_CORES && ((marker >> 48) & 0xF) == (marker_check_field(marker) & 0xF);
}

/* CONFIGURATION */
void cfec_config_reset(cfec_config_t *config) {
  config->modulation = CFEC_QPSK;
  config->core_enable = 0xF;
  config->gate_enable = 1;
  config->aw_tolerance = 6;
  config->lock_count = 3;
  config->unlock_count = 4;
  config->id_persist = 3;
  config->read_margin = 4;
  config->lost_frames = 4;
  config->reliability_threshold = 3;
  config->ewma_shift = 3;
  config->ber_edge = 8;
  config->fault_level = 2048;
  config->fault_enter = 4;
  config->fault_exit = 8;
}

int cfec_at_least_one(int count) { return count < 1 ? 1 : count; }

int cfec_config_cores(const cfec_config_t *config) {
  int cores = 0;
  for (int c = 0; c < CFEC_CORES; c++) cores += (config->core_enable >> c) & 1;
  return cores;
}

/* QUANTIZER */
static int sign_threshold(int u) { return u <= 64 ? u : (u >> 1) + 32; }

void cfec_thresholds(int modulation, int variance, int *u, int *v) {
  if (modulation == CFEC_16QAM) {
    u[0] = variance >> 4;
    u[1] = variance >> 3;
    u[2] = variance >> 2;
  } else {
    u[0] = variance >> 5;
    u[1] = variance >> 4;
    u[2] = variance >> 3;
  }
  for (int k = 0; k < 3; k++) v[k] = sign_threshold(u[k]);
}

static int count_reached(int amplitude, const int *threshold) {
  return (amplitude >= threshold[0]) + (amplitude >= threshold[1]) + (amplitude >= threshold[2]);
}

int cfec_soft_bit_b0(int modulation, int sample, const int *u, const int *v) {
  int amplitude = sample < 0 ? -sample : sample;
  int hard = sample < 0;
  int magnitude = count_reached(amplitude, modulation == CFEC_16QAM ? v : u);
  return (hard << 2) | magnitude;
}

int cfec_soft_bit_b1(int sample, const int *u) {
  int amplitude = sample < 0 ? -sample : sample;
  int distance = amplitude >= 64 ? amplitude - 64 : 64 - amplitude;
  int hard = amplitude >= 64;
  return (hard << 2) | count_reached(distance, u);
}

int cfec_silent_word(const cfec_geometry_t *geometry, int modulation, const int8_t *in_i,
                     const int8_t *in_q) {
  int half = geometry->lanes / 2;
  int symbols = cfec_symbols_per_clock(geometry, modulation);

  for (int p = 0; p < 2; p++) {
    for (int i = 0; i < symbols; i++) {
      int lane = p * half + i;
      if (abs(in_i[lane]) >= CFEC_SILENT_EDGE || abs(in_q[lane]) >= CFEC_SILENT_EDGE) return 0;
    }
  }
  return 1;
}

/* TRACKER */
#define EWMA_RESET 65536

void cfec_tracker_reset(cfec_tracker_t *tracker, int n) {
  memset(tracker, 0, sizeof(*tracker));
  cfec_geometry_init(&tracker->geometry, n);
  tracker->group = -1;
  for (int t = 0; t < CFEC_TRIBS; t++) {
    tracker->trib[t].ewma = EWMA_RESET;
    tracker->trib[t].ewma_history[0] = EWMA_RESET;
    tracker->trib[t].ewma_history[1] = EWMA_RESET;
    tracker->trib[t].factor = 64;
    tracker->trib[t].effective_variance = (int)((EWMA_RESET * 64) >> 14);
  }
}

static int reciprocal(int factor) { return (16384 + factor / 2) / factor; }

static void close_group(cfec_tracker_t *tracker, const cfec_config_t *config) {
  int bad[CFEC_CORES] = {0};

  for (int t = 0; t < CFEC_TRIBS; t++) {
    cfec_tracker_trib_t *trib = &tracker->trib[t];
    int64_t mean = trib->sum >> 6;
    int64_t weighted = (mean * reciprocal(trib->factor)) >> 8;
    if (weighted > 0xFFFF) weighted = 0xFFFF;
    int64_t step = (weighted << 8) - trib->ewma;
    trib->ewma = (int32_t)(trib->ewma + (step >> config->ewma_shift));
    trib->ewma_history[1] = trib->ewma_history[0];
    trib->ewma_history[0] = trib->ewma;
    if (mean > config->fault_level) bad[t / 2] = 1;
    trib->sum = 0;
  }

  for (int c = 0; c < CFEC_CORES; c++) {
    cfec_tracker_core_t *core = &tracker->core[c];
    if (!core->faulted) {
      core->bad_run = bad[c] ? core->bad_run + 1 : 0;
      if (core->bad_run >= cfec_at_least_one(config->fault_enter)) {
        core->faulted = 1;
        core->good_run = 0;
        tracker->fault_events++;
        core->fault_events++;
      }
    } else {
      core->good_run = bad[c] ? 0 : core->good_run + 1;
      if (core->good_run >= cfec_at_least_one(config->fault_exit)) {
        core->faulted = 0;
        core->bad_run = 0;
      }
    }
    core->untaken_fault |= core->latest_fault;
    core->latest_fault = core->faulted;
  }
  tracker->last_length = tracker->group_clocks;
  tracker->group_clocks = 0;
  tracker->in_group = 0;
}

/* New quantizer set at the strobe of group g: the factor of group g-1 with E
   after group g-2, and every fault decided up to group g-2 that no change took.
   A group g-1 shorter than 8 valid clocks leaves the set as it is, and its
   older faults wait for the next change. Right after rst_n the history holds
   the reset values. */
static void open_group(cfec_tracker_t *tracker, const int *factor) {
  int change;

  tracker->group++;
  tracker->group_clocks = 0;
  tracker->in_group = 1;
  change = tracker->group >= 1 && tracker->last_length >= 8;
  for (int t = 0; t < CFEC_TRIBS; t++) {
    cfec_tracker_trib_t *trib = &tracker->trib[t];
    if (change) {
      int64_t variance = (trib->ewma_history[1] * trib->factor) >> 14;
      if (variance > 0xFFFF) variance = 0xFFFF;
      if (variance < 0) variance = 0;
      trib->effective_variance = (int)variance;
    }
    trib->factor = factor[t] < 16 ? 16 : factor[t];
  }
  if (!change) return;
  for (int c = 0; c < CFEC_CORES; c++) {
    tracker->core[c].erase = tracker->core[c].untaken_fault;
    tracker->core[c].untaken_fault = 0;
  }
}

static int decision_level(int modulation, int sample) {
  if (modulation != CFEC_16QAM) return sample >= 0 ? 64 : -64;
  if (sample < -64) return -96;
  if (sample < 0) return -32;
  if (sample < 64) return 32;
  return 96;
}

static void track_sample(cfec_tracker_t *tracker, const cfec_config_t *config, int t, int sample) {
  int error = sample - decision_level(config->modulation, sample);
  int amplitude = sample < 0 ? -sample : sample;
  tracker->trib[t].sum += (uint32_t)(error * error);
  if (amplitude < config->ber_edge) tracker->ber_margin[t]++;
}

void cfec_tracker_clock(cfec_tracker_t *tracker, const cfec_config_t *config, int strobe,
                        const int *factor, const int8_t in_i[CFEC_CORES][CFEC_MAX_LANES],
                        const int8_t in_q[CFEC_CORES][CFEC_MAX_LANES],
                        cfec_soft_symbol_t out[CFEC_CORES][CFEC_MAX_LANES / 2]) {
  const cfec_geometry_t *geometry = &tracker->geometry;
  int half = geometry->lanes / 2;
  int symbols = cfec_symbols_per_clock(geometry, config->modulation);

  /* Group boundaries */
  if (strobe) {
    if (tracker->in_group) close_group(tracker, config);
    open_group(tracker, factor);
  }

  /* Thresholds follow the modulation of the clock */
  for (int t = 0; t < CFEC_TRIBS; t++) {
    cfec_tracker_trib_t *trib = &tracker->trib[t];
    cfec_thresholds(config->modulation, trib->effective_variance, trib->thresholds,
                    trib->sign_thresholds);
  }

  /* Soft bits */
  for (int c = 0; c < CFEC_CORES; c++) {
    int erase = tracker->core[c].erase ||
                cfec_silent_word(geometry, config->modulation, in_i[c], in_q[c]);

    for (int i = 0; i < symbols; i++) {
      int sample[4] = {in_i[c][i], in_q[c][i], in_i[c][half + i], in_q[c][half + i]};
      cfec_soft_symbol_t *symbol = &out[c][i];

      memset(symbol, 0, sizeof(*symbol));
      symbol->erased = (uint8_t)erase;
      if (erase) continue;
      for (int component = 0; component < 4; component++) {
        const cfec_tracker_trib_t *trib = &tracker->trib[2 * c + component / 2];
        symbol->soft[component][0] = (uint8_t)cfec_soft_bit_b0(
            config->modulation, sample[component], trib->thresholds, trib->sign_thresholds);
        if (config->modulation == CFEC_16QAM) {
          symbol->soft[component][1] = (uint8_t)cfec_soft_bit_b1(sample[component],
                                                                 trib->thresholds);
        }
      }
    }
  }

  /* Decision-error sums on the fixed subset, every core */
  if (tracker->in_group) {
    int lanes[2] = {0, geometry->lanes / 8};
    for (int c = 0; c < CFEC_CORES; c++) {
      for (int k = 0; k < 2; k++) {
        track_sample(tracker, config, 2 * c, in_i[c][lanes[k]]);
        track_sample(tracker, config, 2 * c, in_q[c][lanes[k]]);
        track_sample(tracker, config, 2 * c + 1, in_i[c][half + lanes[k]]);
        track_sample(tracker, config, 2 * c + 1, in_q[c][half + lanes[k]]);
      }
    }
    tracker->ber_samples += 4;
    tracker->group_clocks++;
    if (tracker->group_clocks == 16) close_group(tracker, config);
  }
}

/* FRAME ALIGNER */
void cfec_aligner_reset(cfec_aligner_t *aligner) {
  cfec_aligned_frame_t *frames = aligner->frames;
  int capacity = aligner->frame_capacity;
  memset(aligner, 0, sizeof(*aligner));
  aligner->frames = frames;
  aligner->frame_capacity = capacity;
  aligner->state = CFEC_HUNT;
  aligner->candidate_id = -1;
  aligner->accepted_id = -1;
}

void cfec_aligner_hunt(cfec_aligner_t *aligner, long position) {
  if (aligner->state == CFEC_LOCK) {
    aligner->lock_lost_events++;
    aligner->left_epoch = aligner->lock_epoch;
    aligner->left_id = aligner->accepted_id;
    aligner->left_symbol = LONG_MAX;
    aligner->left_clock = LONG_MAX;
  }
  aligner->state = CFEC_HUNT;
  aligner->position = position;
  aligner->count = 0;
  aligner->misses = 0;
  aligner->candidate_id = -1;
  aligner->candidate_run = 0;
  aligner->accepted_id = -1;
  aligner->have_count = 0;
}

int cfec_aligner_epoch_before(const cfec_aligner_t *aligner, long before, int *accepted_id) {
  if (aligner->left_epoch && aligner->left_clock >= before) {
    *accepted_id = aligner->left_id;
    return aligner->left_epoch;
  }
  *accepted_id = aligner->accepted_id;
  return aligner->state == CFEC_LOCK ? aligner->lock_epoch : -1;
}

/* End of a lock lost on misses, once the word of its missed data clock 0 is in */
static void resolve_left_clock(cfec_aligner_t *aligner, const cfec_symbol_stream_t *stream) {
  if (aligner->left_clock != LONG_MAX || aligner->left_symbol >= stream->length) return;
  aligner->left_clock = stream->clock[aligner->left_symbol];
}

void cfec_aligner_free(cfec_aligner_t *aligner) {
  free(aligner->frames);
  aligner->frames = NULL;
  aligner->frame_capacity = 0;
}

static int sign_of(const cfec_soft_symbol_t *symbol, int component) {
  return CFEC_SOFT_HARD(symbol->soft[component][0]);
}

static uint64_t overhead_word(const cfec_symbol_stream_t *stream, long start) {
  uint64_t word = 0;
  for (int i = 0; i < 16; i++) {
    for (int j = 0; j < 4; j++) {
      word |= (uint64_t)sign_of(&stream->symbol[start + i], j) << (4 * i + j);
    }
  }
  return word;
}

static int alignment_match(const cfec_config_t *config, const cfec_symbol_stream_t *stream,
                           long start) {
  uint64_t difference = overhead_word(stream, start) ^ CFEC_ALIGN_WORD;
  return __builtin_popcountll(difference) <= config->aw_tolerance;
}

/* Write clock of a data clock, the valid clock after its first symbol's word */
long cfec_data_clock_written(const cfec_geometry_t *geometry, int modulation,
                             const cfec_symbol_stream_t *stream, long frame_start, int data_clock) {
  long first = frame_start + cfec_overhead_symbols(modulation) +
               (long)data_clock * cfec_symbols_per_clock(geometry, modulation);
  return first < stream->length ? stream->clock[first] + 1 : -1;
}

static void record_frame(cfec_aligner_t *aligner, const cfec_config_t *config,
                         const cfec_geometry_t *geometry, const cfec_symbol_stream_t *stream,
                         long start, int matched) {
  int modulation = config->modulation;
  uint64_t marker = overhead_word(stream, start + 16);
  cfec_aligned_frame_t *frame;

  /* Frame count */
  if (cfec_marker_check(marker)) {
    aligner->frame_count = (int)((marker >> 8) & 0xFFFF);
    aligner->have_count = 1;
  } else {
    aligner->frame_count = aligner->have_count ? (aligner->frame_count + 1) & 0xFFFF : -1;
  }

  /* Core ID, from markers whose ID columns check. Others leave the run alone. */
  if (matched && cfec_marker_id_check(marker)) {
    int id = (int)(marker & 0xF);
    if (id == aligner->candidate_id) {
      aligner->candidate_run++;
    } else {
      aligner->candidate_id = id;
      aligner->candidate_run = 1;
    }
    if (aligner->candidate_run >= cfec_at_least_one(config->id_persist)) aligner->accepted_id = id;
  }

  if (aligner->frame_total == aligner->frame_capacity) {
    aligner->frame_capacity = aligner->frame_capacity ? 2 * aligner->frame_capacity : 64;
    aligner->frames = realloc(aligner->frames,
                              sizeof(cfec_aligned_frame_t) * (size_t)aligner->frame_capacity);
  }
  frame = &aligner->frames[aligner->frame_total++];
  frame->start = start;
  frame->unlocked = LONG_MAX;
  frame->modulation = modulation;
  frame->frame_count = aligner->frame_count;
  frame->core_id = aligner->accepted_id;
  frame->lock_epoch = aligner->lock_epoch;
  frame->matched = matched;
  frame->data_clock = cfec_data_clock_written(geometry, modulation, stream, start, 0);
}

void cfec_aligner_advance(cfec_aligner_t *aligner, const cfec_config_t *config,
                          const cfec_geometry_t *geometry, const cfec_symbol_stream_t *stream) {
  long frame_length = cfec_frame_symbols(geometry, config->modulation, cfec_config_cores(config));

  resolve_left_clock(aligner, stream);

  /* Complete data-clock stamps of recent frames */
  for (int k = aligner->frame_total - 1; k >= 0 && aligner->frames[k].data_clock < 0; k--) {
    aligner->frames[k].data_clock =
        cfec_data_clock_written(geometry, config->modulation, stream, aligner->frames[k].start, 0);
  }

  while (1) {
    long at = aligner->state == CFEC_HUNT ? aligner->position : aligner->expected;
    if (at + 32 > stream->length) break;

    int match = alignment_match(config, stream, at);

    if (aligner->state == CFEC_HUNT) {
      if (match) {
        aligner->count = 1;
        aligner->expected = at + frame_length;
        aligner->state = CFEC_CHECK;
        if (aligner->count >= cfec_at_least_one(config->lock_count)) {
          aligner->state = CFEC_LOCK;
          aligner->misses = 0;
          aligner->lock_epoch++;
          record_frame(aligner, config, geometry, stream, at, 1);
        }
      } else {
        aligner->position = at + 1;
      }
    } else if (aligner->state == CFEC_CHECK) {
      if (match) {
        aligner->count++;
        if (aligner->count >= cfec_at_least_one(config->lock_count)) {
          aligner->state = CFEC_LOCK;
          aligner->misses = 0;
          aligner->lock_epoch++;
          record_frame(aligner, config, geometry, stream, at, 1);
        }
        aligner->expected = at + frame_length;
      } else {
        aligner->state = CFEC_HUNT;
        aligner->position = at + 1;
      }
    } else {
      aligner->misses = match ? 0 : aligner->misses + 1;
      if (aligner->misses >= cfec_at_least_one(config->unlock_count)) {
        /* The search goes on from here, but the lock ends only with the word
           that holds data clock 0 of the missed frame */
        cfec_aligner_hunt(aligner, at + 1);
        aligner->left_symbol = at + cfec_overhead_symbols(config->modulation);
        resolve_left_clock(aligner, stream);
      } else {
        record_frame(aligner, config, geometry, stream, at, match);
        aligner->expected = at + frame_length;
      }
    }
  }
}

int cfec_frame_data_clock(const cfec_geometry_t *geometry, int modulation,
                          const cfec_symbol_stream_t *stream, long frame_start, int data_clock,
                          uint8_t *soft, int *erased) {
  int per_clock = cfec_symbols_per_clock(geometry, modulation);
  long first = frame_start + cfec_overhead_symbols(modulation) + (long)data_clock * per_clock;

  if (first + per_clock > stream->length) return -1;
  for (int b = 0; b < geometry->core_bits; b++) {
    int symbol, component, bit;
    cfec_clock_word_position(geometry, modulation, b, &symbol, &component, &bit);
    const cfec_soft_symbol_t *source = &stream->symbol[first + symbol];
    soft[b] = source->soft[component][bit];
    erased[b] = source->erased;
  }
  return 0;
}
