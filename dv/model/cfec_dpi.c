#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfec_chain.h"
#include "cfec_channel.h"
#include "svdpi.h"

static cfec_case_t dpi_case;
static cfec_channel_t dpi_channel;
static cfec_chain_t dpi_chain;
static int dpi_open;
static int dpi_hold;

/* Every input the model was given, in order, so that a copy can be replayed
   and run ahead to forecast the read side's edges */
enum { INPUT_CLOCK, INPUT_APPLY, INPUT_RESYNC, INPUT_INTERFACE_RESET, INPUT_REQUEST };

typedef struct dpi_input {
  int kind;
  int value;                 /* rst_n with hold, resync of a request */
  long clock;
  cfec_config_t config;
} dpi_input_t;

static dpi_input_t *dpi_log;
static long dpi_log_total;
static long dpi_log_capacity;

static void log_input(int kind, int value, long clock, const cfec_config_t *config) {
  dpi_input_t *input;
  if (dpi_log_total == dpi_log_capacity) {
    dpi_log_capacity = dpi_log_capacity ? 2 * dpi_log_capacity : 4096;
    dpi_log = realloc(dpi_log, sizeof(dpi_input_t) * (size_t)dpi_log_capacity);
  }
  input = &dpi_log[dpi_log_total++];
  memset(input, 0, sizeof(*input));
  input->kind = kind;
  input->value = value;
  input->clock = clock;
  if (config) input->config = *config;
}

static void put_bits(svBitVecVal *vector, int first, int width, unsigned value) {
  for (int k = 0; k < width; k++) {
    int bit = first + k;
    svBitVecVal mask = (svBitVecVal)1 << (bit % 32);
    if ((value >> k) & 1) vector[bit / 32] |= mask;
    else vector[bit / 32] &= ~mask;
  }
}

static int get_bit(const svBitVecVal *vector, int bit) { return (vector[bit / 32] >> (bit % 32)) & 1; }

/* SETUP */
int cfec_dpi_open(const char *path, int n) {
  if (cfec_case_load(&dpi_case, path)) return -1;
  if (dpi_case.n != n) {
    fprintf(stderr, "cfec_dpi: case %s is for N=%d, the build is N=%d\n", path, dpi_case.n, n);
    return -1;
  }
  if (cfec_channel_init(&dpi_channel, &dpi_case)) return -1;
  if (cfec_chain_init(&dpi_chain, n, &dpi_case.config)) return -1;
  dpi_open = 1;
  return 0;
}

/* Integer settings of the case, -1 for an unknown key */
long long cfec_dpi_case(const char *key) {
  const cfec_config_t *config = &dpi_case.config;
  if (!strcmp(key, "clocks")) return dpi_case.clocks;
  if (!strcmp(key, "backpressure_percent")) return dpi_case.backpressure_percent;
  if (!strcmp(key, "datapath_reset_clock")) return dpi_case.datapath_reset_clock;
  if (!strcmp(key, "interface_reset_clock")) return dpi_case.interface_reset_clock;
  if (!strcmp(key, "datapath_reset_anchor")) return dpi_case.datapath_reset_anchor;
  if (!strcmp(key, "interface_reset_anchor")) return dpi_case.interface_reset_anchor;
  if (!strcmp(key, "datapath_reset_offset")) return dpi_case.datapath_reset_offset;
  if (!strcmp(key, "interface_reset_offset")) return dpi_case.interface_reset_offset;
  if (!strcmp(key, "late_applies")) return dpi_case.late_applies;
  if (!strcmp(key, "expect_truncation")) return dpi_case.expect_truncation;
  if (!strcmp(key, "noiseless")) return dpi_case.noiseless;
  if (!strcmp(key, "apply_frame")) return dpi_case.apply_frame;
  if (!strcmp(key, "apply_mode")) return dpi_case.apply_mode;
  if (!strcmp(key, "apply_idle_clocks")) return dpi_case.apply_idle_clocks;
  if (!strcmp(key, "return_apply_frame")) return dpi_case.return_apply_frame;
  if (!strcmp(key, "resync_frame")) return dpi_case.resync_frame;
  if (!strcmp(key, "edge_cause")) return dpi_case.edge_cause;
  if (!strcmp(key, "edge_resync")) return dpi_case.edge_resync;
  if (!strcmp(key, "edge_offset_first")) return dpi_case.edge_offset_first;
  if (!strcmp(key, "edge_offset_last")) return dpi_case.edge_offset_last;
  if (!strcmp(key, "edge_apply_quant")) return dpi_case.edge_apply_quant;
  if (!strcmp(key, "tready_low_clock")) return dpi_case.tready_low_clock;
  if (!strcmp(key, "tready_low_clocks")) return dpi_case.tready_low_clocks;
  if (!strcmp(key, "target3")) return dpi_case.target3;
  if (!strcmp(key, "expect_flagged")) return dpi_case.expect_flagged;
  if (!strcmp(key, "expect_resyncs")) return dpi_case.expect_resyncs;
  if (!strcmp(key, "expect_resyncs_max")) return dpi_case.expect_resyncs_max;
  if (!strcmp(key, "expect_skew_overflows")) return dpi_case.expect_skew_overflows;
  if (!strcmp(key, "expect_after_gap")) return dpi_case.expect_after_gap;
  if (!strcmp(key, "cfg_mode")) {
    return config->modulation | (config->core_enable << 4) | (config->gate_enable << 8);
  }
  if (!strcmp(key, "cfg_align")) {
    return config->aw_tolerance | (config->lock_count << 8) | (config->unlock_count << 12) |
           (config->id_persist << 16);
  }
  if (!strcmp(key, "cfg_deskew")) return config->read_margin | (config->lost_frames << 8);
  if (!strcmp(key, "cfg_quant")) {
    return config->reliability_threshold | (config->ewma_shift << 4) | (config->ber_edge << 8);
  }
  if (!strcmp(key, "cfg_fault")) {
    return config->fault_level | (config->fault_enter << 16) | ((long long)config->fault_exit << 24);
  }
  return -1;
}

/* CLOCK */
void cfec_dpi_clock(int rst_n, svBit *valid, svBit *strobe, svBitVecVal *in_i, svBitVecVal *in_q,
                    svBitVecVal *factor) {
  cfec_channel_clock_t in;
  int lanes = dpi_chain.geometry.lanes;

  log_input(INPUT_CLOCK, rst_n | (dpi_hold << 1), 0, NULL);
  if (dpi_hold) memset(&in, 0, sizeof(in));
  else cfec_channel_next(&dpi_channel, &in);

  /* Idle clocks of a case pass on the line, so the send times of later
     symbols stay on the testbench's clock */
  if (dpi_hold == 2) dpi_channel.clock++;
  if (!rst_n) cfec_channel_restart_groups(&dpi_channel);
  cfec_chain_clock(&dpi_chain, rst_n, &in);

  *valid = (svBit)in.valid;
  *strobe = (svBit)in.strobe;
  for (int c = 0; c < CFEC_CORES; c++) {
    for (int l = 0; l < lanes; l++) {
      put_bits(in_i, (c * lanes + l) * 8, 8, (uint8_t)in.in_i[c][l]);
      put_bits(in_q, (c * lanes + l) * 8, 8, (uint8_t)in.in_q[c][l]);
    }
  }
  for (int t = 0; t < CFEC_TRIBS; t++) put_bits(factor, 8 * t, 8, (unsigned)in.factor[t]);
}

/* Run the channel and the model on without the design, to finish frames
   whose last blocks drain only after later input */
void cfec_dpi_run_on(int clocks) {
  cfec_channel_clock_t in;
  for (int k = 0; k < clocks; k++) {
    cfec_channel_next(&dpi_channel, &in);
    cfec_chain_clock(&dpi_chain, 1, &in);
  }
}

static void unpack_config(cfec_config_t *config, int mode, int align, int deskew, int quant,
                          int fault) {
  config->modulation = mode & 1;
  config->core_enable = (mode >> 4) & 0xF;
  config->gate_enable = (mode >> 8) & 1;
  config->aw_tolerance = align & 0x3F;
  config->lock_count = (align >> 8) & 0xF;
  config->unlock_count = (align >> 12) & 0xF;
  config->id_persist = (align >> 16) & 0xF;
  config->read_margin = deskew & 0xFF;
  config->lost_frames = (deskew >> 8) & 0xFF;
  config->reliability_threshold = quant & 3;
  config->ewma_shift = (quant >> 4) & 7;
  config->ber_edge = (quant >> 8) & 0xFF;
  config->fault_level = fault & 0xFFFF;
  config->fault_enter = (fault >> 16) & 0xFF;
  config->fault_exit = (fault >> 24) & 0xFF;
}

void cfec_dpi_apply(int mode, int align, int deskew, int quant, int fault) {
  cfec_config_t config;
  unpack_config(&config, mode, align, deskew, quant, fault);
  log_input(INPUT_APPLY, 0, 0, &config);
  cfec_chain_apply(&dpi_chain, &config);
}

/* START FRAME */
/* Transmitted frame whose first beat is nearest to a seen first beat, or -1
   when none is within a quarter of the beat */
int cfec_dpi_identify(const svBitVecVal *data) {
  const cfec_output_model_t *output = &dpi_chain.output;
  int beat_bits = output->beat_bits;
  uint8_t packed[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 128];
  int best = -1;
  int best_distance = beat_bits / 4;

  for (int f = 0; f < cfec_channel_frame_total(&dpi_channel); f++) {
    int distance = 0;
    cfec_output_pack(output, cfec_channel_payload(&dpi_channel, f), 0, packed);
    for (int i = 0; i < beat_bits && distance < best_distance; i++) {
      distance += get_bit(data, i) != ((packed[i / 8] >> (i % 8)) & 1);
    }
    if (distance < best_distance) {
      best = f;
      best_distance = distance;
    }
  }
  return best;
}

/* Input held idle, as at the end of a run before the counters are read (1)
   or for idle clocks of the case (2) */
void cfec_dpi_hold(int on) { dpi_hold = on; }

void cfec_dpi_trace_resyncs(int on) { dpi_chain.trace_resyncs = on; }

void cfec_dpi_resync(void) {
  log_input(INPUT_RESYNC, 0, 0, NULL);
  cfec_chain_resync(&dpi_chain);
}

/* Called before a model step. The design first samples presetn low with the
   word of the step lead clocks later. */
void cfec_dpi_interface_reset(int lead) {
  log_input(INPUT_INTERFACE_RESET, 0, dpi_chain.clock + lead, NULL);
  cfec_chain_interface_reset(&dpi_chain, dpi_chain.clock + lead);
}

/* EDGES OF THE SYNCHRONIZED STATE */
/* Clocks are those of the testbench's clock count, in which the design takes
   the word of the model step with the same number one clock later */
long long cfec_dpi_step(void) { return dpi_chain.step; }

/* An apply or CTRL.RESYNC that the design takes in a given clock, 0 when the
   model was told in time */
int cfec_dpi_request_apply(long long clock, int mode, int align, int deskew, int quant,
                           int fault) {
  cfec_config_t config;
  unpack_config(&config, mode, align, deskew, quant, fault);
  log_input(INPUT_REQUEST, 0, (long)clock, &config);
  return cfec_chain_request(&dpi_chain, 0, (long)clock, &config);
}

int cfec_dpi_request_resync(long long clock) {
  log_input(INPUT_REQUEST, 1, (long)clock, NULL);
  return cfec_chain_request(&dpi_chain, 1, (long)clock, NULL);
}

int cfec_dpi_synced_at(long long clock) { return cfec_chain_synced_at(&dpi_chain, (long)clock); }

/* STATUS.APPLY_PENDING in a clock for an apply placed in a clock, from the
   clock that takes it up to its load. The load is known CFEC_FRONT_DEPTH
   clocks ahead of the model's step. */
int cfec_dpi_apply_pending_at(long long clock) {
  const cfec_chain_t *chain = &dpi_chain;
  if (chain->apply_pending && chain->apply_requested) return clock >= chain->apply_taken;
  return chain->load_clock != LONG_MAX && clock >= chain->apply_taken && clock <= chain->load_clock;
}

/* CFG_QUANT of the active set */
int cfec_dpi_active_quant(void) {
  const cfec_config_t *config = &dpi_chain.config;
  return config->reliability_threshold | (config->ewma_shift << 4) | (config->ber_edge << 8);
}

int cfec_dpi_edge_total(void) { return dpi_chain.edge_total; }

/* Clock and cause of edge k, -1 past the last */
long long cfec_dpi_edge(int k, int *cause) {
  if (k < 0 || k >= dpi_chain.edge_total) return -1;
  *cause = dpi_chain.edges[k].cause;
  return dpi_chain.edges[k].clock;
}

/* First edge of a cause after a clock, from a copy of the model given the
   same inputs and then the case's traffic for a number of clocks with no
   further request. Returns -1 when there is none in that time. */
long long cfec_dpi_forecast(int cause, long long after, int clocks) {
  cfec_channel_t channel;
  cfec_chain_t *chain = malloc(sizeof(cfec_chain_t));
  cfec_channel_clock_t in;
  long long found = -1;
  int hold = 0;

  if (!chain || cfec_channel_init(&channel, &dpi_case)) return -1;
  if (cfec_chain_init(chain, dpi_chain.n, &dpi_case.config)) return -1;
  for (long k = 0; k < dpi_log_total; k++) {
    const dpi_input_t *input = &dpi_log[k];
    switch (input->kind) {
      case INPUT_CLOCK:
        hold = input->value >> 1;
        if (hold) memset(&in, 0, sizeof(in));
        else cfec_channel_next(&channel, &in);
        if (!(input->value & 1)) cfec_channel_restart_groups(&channel);
        cfec_chain_clock(chain, input->value & 1, &in);
        break;
      case INPUT_APPLY: cfec_chain_apply(chain, &input->config); break;
      case INPUT_RESYNC: cfec_chain_resync(chain); break;
      case INPUT_INTERFACE_RESET: cfec_chain_interface_reset(chain, input->clock); break;
      default: cfec_chain_request(chain, input->value, input->clock, &input->config); break;
    }
  }
  for (int k = 0; k < clocks && found < 0; k++) {
    if (hold) memset(&in, 0, sizeof(in));
    else cfec_channel_next(&channel, &in);
    cfec_chain_clock(chain, 1, &in);
    for (int e = 0; e < chain->edge_total; e++) {
      if (chain->edges[e].cause == cause && chain->edges[e].clock > after) {
        found = chain->edges[e].clock;
        break;
      }
    }
  }
  cfec_chain_free(chain);
  cfec_channel_free(&channel);
  free(chain);
  return found;
}

/* 1 when the last step was that of the announced first low clock */
int cfec_dpi_interface_reset_due(void) { return dpi_chain.reset_clock == dpi_chain.clock - 1; }

/* READ SIDE */
/* Stream frames finished before the last rst_n */
int cfec_dpi_restart_frames(void) { return dpi_chain.restart_frames; }

/* Valid clocks since rst_n, and the next frame boundary of the read side
   (-1 while it synchronizes) */
long long cfec_dpi_valid_clock(void) { return dpi_chain.valid_clock; }

int cfec_dpi_next_frame(void) {
  return dpi_chain.read_state == CFEC_READ_SYNCED ? dpi_chain.next_frame : -1;
}

/* STATUS as the model sees it now: [1] synced, [7:4] locked, [11:8] fault of
   enabled cores, [23:16] accepted IDs. mask gets the bits that are defined. */
int cfec_dpi_status(int *mask) {
  int status = 0;
  int defined = 0x0FF2;
  int enable = dpi_chain.config.core_enable;
  status |= cfec_chain_synced_at(&dpi_chain, dpi_chain.step) << 1;
  for (int p = 0; p < CFEC_CORES; p++) {
    const cfec_aligner_t *aligner = &dpi_chain.aligner[p];
    if (aligner->state == CFEC_LOCK) status |= 1 << (4 + p);
    if (dpi_chain.tracker.core[p].faulted && ((enable >> p) & 1)) status |= 1 << (8 + p);
    if (aligner->state == CFEC_LOCK && aligner->accepted_id >= 0) {
      status |= (aligner->accepted_id & 3) << (16 + 2 * p);
      defined |= 3 << (16 + 2 * p);
    }
  }
  *mask = defined;
  return status;
}

/* STATUS.APPLY_PENDING as the model sees it now */
int cfec_dpi_apply_pending(void) { return dpi_chain.apply_pending; }

/* IRQ_RAW sources that the model expects pending since the start */
int cfec_dpi_irq(void) {
  int raw = 0;
  raw |= (dpi_chain.output.totals.blocks_uncorrectable > 0) << 0;
  raw |= (dpi_chain.skew_overflows > 0) << 1;
  raw |= (dpi_chain.lock_losses > 0) << 3;
  raw |= (dpi_chain.core_faults > 0) << 4;
  raw |= (dpi_chain.id_alarms > 0) << 5;
  raw |= (dpi_chain.resyncs > 0) << 6;
  raw |= (dpi_chain.applies > 0) << 7;
  return raw;
}

/* Frame count of the last frame read after a synchronization, -1 none */
int cfec_dpi_last_discontinuity(void) {
  for (int k = dpi_chain.read_total - 1; k >= 0; k--) {
    if (dpi_chain.reads[k].discontinuity) return dpi_chain.reads[k].frame_count;
  }
  return -1;
}

long long cfec_dpi_next_boundary(void) {
  return dpi_chain.read_state == CFEC_READ_SYNCED ? dpi_chain.read_time : -1;
}

/* Read-side events: 0 resyncs, 1 skew overflows, 2 substituted lanes, 3 frames read, 4 edge cause
   and 5 decision clock of the last resync */
long long cfec_dpi_event(int which) {
  switch (which) {
    case 0: return dpi_chain.resyncs;
    case 4: return dpi_chain.last_resync_cause;
    case 5: return dpi_chain.last_resync_decision;
    case 1: return dpi_chain.skew_overflows;
    case 2: return dpi_chain.substituted_lanes;
    case 3: return dpi_chain.read_total;
    default: return -1;
  }
}

/* EXPECTED STREAM */
int cfec_dpi_frames(void) { return cfec_chain_frames(&dpi_chain); }

/* One beat of stream frame index. Returns 0 when that frame is not finished. */
int cfec_dpi_expected(int index, int beat, svBitVecVal *data, int *keep_bytes, int *last,
                      int *flagged, int *frame_count, int *beats) {
  const cfec_expected_frame_t *frame = cfec_chain_frame(&dpi_chain, index);
  if (!frame || beat >= frame->beats) return 0;
  for (int i = 0; i < frame->beat_bytes; i++) {
    put_bits(data, 8 * i, 8, frame->data[beat * frame->beat_bytes + i]);
  }
  *last = beat == frame->beats - 1;
  *keep_bytes = *last ? frame->last_keep_bytes : frame->beat_bytes;
  *flagged = frame->flagged[beat];
  *frame_count = frame->frame_count;
  *beats = frame->beats;
  return 1;
}

/* Flag reasons (CFEC_FLAG_*) of one block of stream frame index, -1 when that
   frame is not finished */
int cfec_dpi_block_reasons(int index, int block) {
  const cfec_expected_frame_t *frame = cfec_chain_frame(&dpi_chain, index);
  if (!frame || block < 0 || block >= CFEC_BLOCKS_PER_FRAME) return -1;
  return frame->block_reasons[block];
}

/* Transmitted payload of a beat */
int cfec_dpi_payload(int frame_count, int beat, svBitVecVal *data) {
  const uint8_t *payload = cfec_channel_payload(&dpi_channel, frame_count);
  uint8_t packed[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 128];
  if (!payload) return 0;
  cfec_output_pack(&dpi_chain.output, payload, beat, packed);
  for (int i = 0; i < dpi_chain.output.beat_bits / 8; i++) put_bits(data, 8 * i, 8, packed[i]);
  return 1;
}

/* Channel clock in which a block's last symbol left the latest port */
long long cfec_dpi_block_sent(int frame_count, int block) {
  return cfec_channel_block_sent(&dpi_channel, frame_count, block);
}

/* COUNTERS */
/* A block still in the window when rst_n falls is never counted. The model
   counts its blocks a little ahead of the design, so the design's
   BLOCKS_DECODED after the reset splits the model's blocks of that time:
   those up to it were counted, and the rest up to the model's own count at
   the reset never are.
   The model has made the row writes of 8 clocks more than the design has
   read, and the design counts a block some clocks after it drains, so at
   most four blocks lie between. */
enum { UNCOUNTED_LIMIT = 4 };

static long long dpi_counted_at_reset = -1;
static long long dpi_reset_mark;

/* 0 when blocks is a count the design can have at the last rst_n, -1 when it
   lies outside the model's blocks of that time, -2 when the model has already
   drained a block after the reset, so the split is no longer known */
int cfec_dpi_counted_at_reset(long long blocks) {
  long long mark = dpi_chain.restart_blocks;
  if (dpi_chain.restarts == 0 || blocks > mark || blocks < mark - UNCOUNTED_LIMIT) return -1;
  if (dpi_chain.output.history_total > mark) return -2;
  dpi_counted_at_reset = blocks;
  dpi_reset_mark = mark;
  return 0;
}

int cfec_dpi_reset_split(void) { return dpi_counted_at_reset >= 0; }

long long cfec_dpi_reset_mark(void) { return dpi_chain.restarts ? dpi_chain.restart_blocks : -1; }

static long long history_value(long long index, int which) {
  const cfec_counters_t *totals;
  static const cfec_counters_t zero;
  totals = index == 0 ? &zero : &dpi_chain.output.history[index - 1];
  if (which < 4) return (long long)totals->corrected_ones[which];
  if (which < 8) return (long long)totals->corrected_zeros[which - 4];
  return (long long)totals->blocks_uncorrectable;
}

/* Model counter after a number of counted blocks: 0-3 CORR_ONES, 4-7
   CORR_ZEROS, 8 BLOCKS_UNCORRECTABLE. -1 when the model has not drained that
   many blocks. */
long long cfec_dpi_counter(long long blocks, int which) {
  long long index = blocks;
  long long skipped = 0;

  if (dpi_counted_at_reset >= 0 && blocks > dpi_counted_at_reset) {
    index = dpi_reset_mark + blocks - dpi_counted_at_reset;
    skipped = history_value(dpi_reset_mark, which) - history_value(dpi_counted_at_reset, which);
  }
  if (index > dpi_chain.output.history_total) return -1;
  return history_value(index, which) - skipped;
}

long long cfec_dpi_blocks_drained(void) { return dpi_chain.output.history_total; }

/* Activity of the window decoder for the power target */
long long cfec_dpi_activity(int which) {
  const cfec_activity_t *activity = cfec_decoder_activity(dpi_chain.decoder);
  switch (which) {
    case 0: return activity->reads;
    case 1: return activity->nonzero;
    case 2: return activity->flip_writes;
    case 3: return activity->intervals;
    default: return -1;
  }
}

/* Decoder drops and commits since the start: 0 stale drops (rules 1 and 3),
   1 late stale drops (rule 3), 2 same-slot drops, 3 commits */
long long cfec_dpi_decoder_event(int which) {
  const cfec_activity_t *activity = cfec_decoder_activity(dpi_chain.decoder);
  switch (which) {
    case 0: return activity->stale_drops;
    case 1: return activity->late_stale_drops;
    case 2: return activity->same_slot_drops;
    case 3: return activity->commits;
    default: return -1;
  }
}

/* Transmitter frame of the case's bit flip k, -1 past the last */
int cfec_dpi_flip_frame(int k) {
  return k >= 0 && k < dpi_case.flip_total ? dpi_case.flip[k].frame : -1;
}

/* Bits flipped in the alignment word of a logical core in a transmitter frame */
int cfec_dpi_spoiled_bits(int frame, int core) {
  return __builtin_popcountll(cfec_case_spoil_mask(&dpi_case, core, frame));
}

void cfec_dpi_close(void) {
  if (!dpi_open) return;
  free(dpi_log);
  dpi_log = NULL;
  dpi_log_total = 0;
  dpi_log_capacity = 0;
  cfec_chain_free(&dpi_chain);
  cfec_channel_free(&dpi_channel);
  dpi_open = 0;
}
