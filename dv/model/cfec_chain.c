#include "cfec_chain.h"

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define READ_MARGIN_MAX 48
#define LAG_SLACK 8
#define NO_LEAD_CLOCKS 511
#define NEWEST_STARTS 3

/* Decision clock of a frame after its boundary, without idle clocks */
#define DECISION_AFTER_BOUNDARY 4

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

/* SETTINGS */
int cfec_skew_limit(const cfec_config_t *config) {
  return config->modulation == CFEC_16QAM ? 64 : 32;
}

int cfec_read_margin(const cfec_config_t *config) {
  if (config->read_margin < 1) return 1;
  if (config->read_margin > READ_MARGIN_MAX) return READ_MARGIN_MAX;
  return config->read_margin;
}

static int frame_clocks(const cfec_chain_t *chain, int cores) {
  return chain->geometry.overhead_clocks + cfec_data_clocks(cores);
}

static int lane_enabled(const cfec_chain_t *chain, int p) {
  return (chain->config.core_enable >> p) & 1;
}

/* Combiner of a core, as the samples entering now were set up */
static int front_enabled(const cfec_chain_t *chain, int p) {
  return (chain->front_config.core_enable >> p) & 1;
}

/* INTERFACE RESET */
/* The words that entered up to presetn's first low clock keep the ID bound
   of the earlier set */
static int id_bound(const cfec_chain_t *chain) {
  if (chain->last_valid_entry <= chain->bound_until) return chain->bound_cores;
  return cfec_config_cores(&chain->config);
}

static void reset_read_side(cfec_chain_t *chain) {
  chain->bound_cores = cfec_config_cores(&chain->config);
  chain->bound_until = chain->reset_clock;
  cfec_config_reset(&chain->config);
  chain->apply_pending = 0;
  chain->reset_read_pending = 0;
}

/* The model decides a boundary CFEC_FRONT_DEPTH clocks before the design,
   so the reset set is taken at a boundary whose last valid word entered
   less than that before the first low clock. Without a boundary waiting it
   is taken once the first low clock has passed. */
static void take_interface_reset(cfec_chain_t *chain) {
  int boundary = chain->read_state == CFEC_READ_SYNCED && chain->valid_clock == chain->read_time;
  if (!chain->reset_read_pending) return;
  if (boundary ? chain->last_valid_entry + CFEC_FRONT_DEPTH > chain->reset_clock
               : chain->clock > chain->reset_clock) {
    reset_read_side(chain);
  }
}

/* A load due in the first low clock is dropped */
static int load_dropped(const cfec_chain_t *chain, long load_clock) {
  return chain->reset_read_pending && load_clock >= chain->reset_clock;
}

/* SYNCHRONIZED STATE */
static void add_edge(cfec_chain_t *chain, int cause, long clock) {
  if (chain->edge_total == CFEC_MAX_EDGES) {
    memmove(chain->edges, chain->edges + 1, sizeof(cfec_sync_edge_t) * (CFEC_MAX_EDGES - 1));
    chain->edge_total--;
  }
  chain->edges[chain->edge_total].cause = cause;
  chain->edges[chain->edge_total].clock = clock;
  chain->edge_total++;
}

static int entering(int cause) {
  return cause == CFEC_EDGE_ENTER_RESET || cause == CFEC_EDGE_ENTER_RESYNC;
}

int cfec_chain_synced_at(const cfec_chain_t *chain, long clock) {
  for (int k = chain->edge_total - 1; k >= 0; k--) {
    if (chain->edges[k].clock <= clock) return entering(chain->edges[k].cause);
  }
  return 0;
}

/* Clock of the design in which the read side takes the last valid clock of
   the frame, a boundary decided in this step */
static long boundary_clock(const cfec_chain_t *chain) {
  return chain->last_valid_step + 1 + CFEC_FRONT_DEPTH;
}

/* DATAPATH RESET */
static void produce_frame(cfec_chain_t *chain, const cfec_read_frame_t *read, int writes);

/* The design counts a block once it drains, which can be before the model
   would decode its frame whole. The row writes of the frame being read are
   therefore made up to the last data clock read before the reset, and the
   blocks that drain are counted but never sent. */
static void count_read_blocks(cfec_chain_t *chain) {
  const cfec_read_frame_t *read;
  long clocks;
  int writes;

  if (chain->read_produced >= chain->read_total) return;
  read = &chain->reads[chain->read_produced];
  clocks = chain->valid_clock - read->read_time;
  if (clocks <= 0) return;
  if (clocks > cfec_data_clocks(read->cores)) clocks = cfec_data_clocks(read->cores);
  writes = read->cores == 3 ? 3 * (int)(clocks / 4) : (int)clocks;
  chain->count_only = 1;
  produce_frame(chain, read, writes);
  chain->count_only = 0;
}

static void restart(cfec_chain_t *chain) {
  count_read_blocks(chain);
  /* Called after the step count has moved past the first low step */
  if (cfec_chain_synced_at(chain, chain->step)) {
    add_edge(chain, CFEC_EDGE_LEAVE_RESET, chain->step);
    if (chain->apply_pending && chain->apply_requested && chain->load_due == LONG_MAX) {
      chain->load_due = chain->step;
    }
  }
  chain->enter_cause = CFEC_EDGE_ENTER_RESET;
  chain->bound_until = LONG_MIN;
  cfec_tracker_reset(&chain->tracker, chain->n);
  for (int p = 0; p < CFEC_CORES; p++) {
    chain->stream[p].length = 0;
    cfec_aligner_reset(&chain->aligner[p]);
  }
  chain->clock = 0;
  chain->valid_clock = 0;
  chain->last_valid_entry = -1;
  chain->front_config = chain->config;
  chain->front_pending = 0;
  chain->read_state = CFEC_READ_SEARCH;
  chain->first_read_entry = -1;
  chain->epoch++;
  chain->search_from = 0;
  chain->discontinuity_pending = 1;
  chain->lost_run = 0;
  chain->resync_request = 0;
  chain->flush_after = -1;
  chain->read_total = chain->read_produced;
  memset(chain->lane_overflow, 0, sizeof(chain->lane_overflow));
  cfec_decoder_reset(chain->decoder);
  cfec_output_restart(&chain->output);
  chain->restart_frames = chain->output.frame_total;
  chain->restart_blocks = chain->output.history_total;
  chain->restarts++;
}

int cfec_chain_init(cfec_chain_t *chain, int n, const cfec_config_t *config) {
  cfec_decoder_config_t decoder_config = {n, CFEC_COMMIT_BUDGET, config->gate_enable};

  memset(chain, 0, sizeof(*chain));
  chain->n = n;
  chain->config = *config;
  cfec_geometry_init(&chain->geometry, n);
  if (cfec_interleave_map_init(&chain->map[0], n, 4)) return -1;
  if (cfec_interleave_map_init(&chain->map[1], n, 3)) return -1;
  chain->decoder = cfec_decoder_new(&decoder_config);
  if (!chain->decoder) return -1;
  if (cfec_output_init(&chain->output, n)) return -1;
  chain->resync_clock = -1;
  chain->reset_clock = -1;
  chain->last_valid_step = -1;
  chain->load_due = LONG_MAX;
  chain->load_clock = LONG_MAX;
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

/* LANE RECORDS */
/* The read side sees a lane's lock as it stood after the valid clocks before
   its decision, which for a lock lost on misses is later than the aligner's
   own state */
static int read_epoch(const cfec_aligner_t *aligner, long before) {
  int accepted_id;
  return cfec_aligner_epoch_before(aligner, before, &accepted_id);
}

/* Frame of a count written before a valid clock in the lock that the read
   side sees then, or -1 */
static int find_record(const cfec_aligner_t *aligner, int frame_count, long before) {
  int epoch = read_epoch(aligner, before);
  if (epoch < 0) return -1;
  for (int k = aligner->frame_total - 1; k >= 0; k--) {
    const cfec_aligned_frame_t *frame = &aligner->frames[k];
    if (frame->lock_epoch > epoch) continue;
    if (frame->lock_epoch < epoch) return -1;
    if (frame->frame_count == frame_count && frame->data_clock >= 0 &&
        frame->data_clock < before) {
      return k;
    }
  }
  return -1;
}

/* Valid clock in which the lane wrote data clock d of a frame, or LONG_MAX
   when it has not arrived */
static long data_clock_written(const cfec_chain_t *chain, const cfec_symbol_stream_t *stream,
                               int modulation, long start, int d) {
  long written = cfec_data_clock_written(&chain->geometry, modulation, stream, start, d);
  return written < 0 ? LONG_MAX : written;
}

static void mark_unlocked(cfec_aligner_t *aligner, int epoch, long clock) {
  for (int k = aligner->frame_total - 1; k >= 0; k--) {
    cfec_aligned_frame_t *frame = &aligner->frames[k];
    if (frame->lock_epoch != epoch || frame->unlocked != LONG_MAX) break;
    frame->unlocked = clock;
  }
}

/* Core ID that a lane holds in the boundary clock before a read time. An ID
   accepted from the marker of a frame is held from the valid clock in which
   the lane writes data clock 0 of that frame, not from the marker itself. */
static int held_id(const cfec_aligner_t *aligner, long now) {
  int epoch = read_epoch(aligner, now);
  if (epoch < 0) return -1;
  for (int k = aligner->frame_total - 1; k >= 0; k--) {
    const cfec_aligned_frame_t *frame = &aligner->frames[k];
    if (frame->lock_epoch > epoch) continue;
    if (frame->lock_epoch < epoch) return -1;
    if (frame->data_clock >= 0 && frame->data_clock < now) return frame->core_id;
  }
  return -1;
}

/* Logical lane mapping of the lanes that are locked at a decision. A
   duplicate or an ID outside the enabled cores maps nothing. */
static void map_lanes(cfec_chain_t *chain, long now, int mapped[CFEC_CORES]) {
  int cores = id_bound(chain);
  int users[CFEC_CORES] = {0};
  int alarm = 0;

  for (int l = 0; l < CFEC_CORES; l++) mapped[l] = -1;
  for (int p = 0; p < CFEC_CORES; p++) {
    int id = held_id(&chain->aligner[p], now);
    if (!lane_enabled(chain, p) || id < 0) continue;
    if (id >= cores) {
      alarm = 1;
      continue;
    }
    users[id]++;
    mapped[id] = p;
  }
  for (int l = 0; l < CFEC_CORES; l++) {
    if (users[l] > 1) {
      mapped[l] = -1;
      alarm = 1;
    }
  }
  chain->id_alarms += alarm;
}

/* APPLY */
/* The samples that entered before the load keep their settings, and the
   aligners keep their lock over them. The model's read side runs ahead of the
   design's by the front-end depth, so a load at a boundary reaches the words
   that enter CFEC_FRONT_DEPTH + 1 clocks after the last valid word of the
   frame, idle clocks included. */
static void switch_front(cfec_chain_t *chain) {
  const cfec_config_t *next = &chain->front_next;
  int changed = next->modulation != chain->front_config.modulation ||
                cfec_config_cores(next) != cfec_config_cores(&chain->front_config);

  chain->front_config = *next;
  chain->front_pending = 0;
  for (int p = 0; p < CFEC_CORES; p++) {
    cfec_aligner_t *aligner = &chain->aligner[p];

    /* A stopped core's aligner is held in reset, so it hunts when enabled again */
    if (!changed && front_enabled(chain, p)) continue;
    if (aligner->state == CFEC_LOCK) {
      mark_unlocked(aligner, aligner->lock_epoch, chain->valid_clock);
      chain->lock_losses += changed && lane_enabled(chain, p);
    }
    cfec_aligner_hunt(aligner, chain->stream[p].length);

    /* The first word under the new settings also ends a lock lost on misses
       whose data clock 0 has not arrived */
    if (aligner->left_clock == LONG_MAX) aligner->left_clock = chain->valid_clock;
  }
}

static void apply_config(cfec_chain_t *chain, int at_boundary) {
  chain->config = chain->pending_config;
  chain->apply_pending = 0;
  chain->applies++;
  if (chain->front_pending) switch_front(chain);
  chain->front_next = chain->pending_config;
  chain->front_pending = 1;
  chain->front_switch = at_boundary ? chain->last_valid_entry + CFEC_FRONT_DEPTH + 1 : chain->clock + 1;
}

/* The design loads CFEC_FRONT_DEPTH clocks after the last valid word of the
   frame entered */
static void load_at_boundary(cfec_chain_t *chain) {
  if (!chain->apply_pending) return;
  if (load_dropped(chain, chain->last_valid_entry + CFEC_FRONT_DEPTH)) {
    chain->apply_pending = 0;
    return;
  }
  if (chain->apply_requested) chain->load_clock = boundary_clock(chain);
  chain->load_due = LONG_MAX;
  chain->apply_requested = 0;
  apply_config(chain, 1);
}

void cfec_chain_apply(cfec_chain_t *chain, const cfec_config_t *config) {
  /* An apply written before an announced presetn would be pending at it */
  if (chain->apply_pending || chain->reset_clock >= chain->clock) return;
  chain->pending_config = *config;
  chain->apply_pending = 1;
}

void cfec_chain_interface_reset(cfec_chain_t *chain, long first_clock) {
  chain->reset_clock = first_clock;
  chain->reset_front_pending = 1;
  chain->reset_read_pending = 1;
}

/* The reset set reaches the words from the clock after the first low clock */
static void reset_front(cfec_chain_t *chain) {
  if (chain->front_pending && chain->front_switch <= chain->reset_clock) switch_front(chain);
  cfec_config_reset(&chain->front_next);
  chain->front_pending = 1;
  chain->front_switch = chain->reset_clock + 1;
  chain->reset_front_pending = 0;
}

/* The read side counts as synchronized from the read time of the first frame
   after the synchronization on, not from the decision that fixes it. The
   design takes that read CFEC_FRONT_DEPTH clocks after its word entered. */
int cfec_chain_synced(const cfec_chain_t *chain, long clock) {
  return chain->read_state == CFEC_READ_SYNCED && chain->first_read_entry >= 0 &&
         clock >= chain->first_read_entry + CFEC_FRONT_DEPTH;
}

/* The request is taken in the clock after the write */
void cfec_chain_resync(cfec_chain_t *chain) {
  if (cfec_chain_synced(chain, chain->clock - 1)) chain->resync_request = 1;
}

int cfec_chain_request(cfec_chain_t *chain, int resync, long clock, const cfec_config_t *config) {
  cfec_request_t *request;
  if (chain->request_total == CFEC_MAX_REQUESTS || clock < chain->step + CFEC_REQUEST_NOTICE) {
    return -1;
  }
  request = &chain->requests[chain->request_total++];
  request->resync = resync;
  request->clock = clock;
  if (config) request->config = *config;
  return 0;
}

/* First leaving edge after a clock, LONG_MAX while none is known */
static long leave_after(const cfec_chain_t *chain, long clock) {
  for (int k = 0; k < chain->edge_total; k++) {
    if (chain->edges[k].clock > clock && !entering(chain->edges[k].cause)) return chain->edges[k].clock;
  }
  return LONG_MAX;
}

/* Unsynchronized load in clock load_due. The read side of step t is that of
   the design in clock t + CFEC_FRONT_DEPTH, and the first word under the new
   set is that of step load_due. */
static void load_due_now(cfec_chain_t *chain, long step) {
  chain->load_clock = chain->load_due;
  chain->load_due = LONG_MAX;
  chain->apply_pending = 0;
  chain->apply_requested = 0;
  chain->applies++;
  chain->config = chain->pending_config;
  if (chain->front_pending) switch_front(chain);
  chain->front_next = chain->pending_config;
  chain->front_pending = 1;
  chain->front_switch = chain->clock + (chain->load_clock - step);
}

/* An apply loads in the first clock from the one that takes it that is a
   frame boundary or not synchronized. One whose access phase falls in the
   load clock of the one before changes nothing. */
static void take_apply(cfec_chain_t *chain, const cfec_request_t *request) {
  int load_clock_access = chain->load_clock != LONG_MAX && request->clock - 1 >= chain->apply_taken &&
                          request->clock - 1 <= chain->load_clock;
  if (chain->apply_pending || load_clock_access) return;
  chain->pending_config = request->config;
  chain->apply_pending = 1;
  chain->apply_requested = 1;
  chain->apply_taken = request->clock;
  chain->load_clock = LONG_MAX;
  chain->load_due = cfec_chain_synced_at(chain, request->clock) ? leave_after(chain, request->clock)
                                                                : request->clock;
}

/* Applies are taken CFEC_FRONT_DEPTH steps ahead, and the boundary of this
   step loads one taken up to its own clock */
static void take_applies(cfec_chain_t *chain) {
  int kept = 0;
  for (int k = 0; k < chain->request_total; k++) {
    const cfec_request_t *request = &chain->requests[k];
    if (request->resync || request->clock > chain->step + CFEC_FRONT_DEPTH) {
      chain->requests[kept++] = *request;
    } else {
      take_apply(chain, request);
    }
  }
  chain->request_total = kept;
}

/* CTRL.RESYNC taken in a synchronized clock joins the first decision at or
   after that clock. Called at a boundary once its entering edge is known. */
static void take_resyncs(cfec_chain_t *chain, long decision) {
  int kept = 0;
  for (int k = 0; k < chain->request_total; k++) {
    const cfec_request_t *request = &chain->requests[k];
    if (!request->resync || request->clock > decision) {
      chain->requests[kept++] = *request;
    } else if (cfec_chain_synced_at(chain, request->clock)) {
      chain->resync_request = 1;
    }
  }
  chain->request_total = kept;
}

/* READ SIDE */
static const cfec_read_frame_t *previous_read(const cfec_chain_t *chain) {
  return chain->read_total > 0 ? &chain->reads[chain->read_total - 1] : NULL;
}

/* Newest frame start written before a valid clock in the lock that the read
   side sees then, or -1 */
static int newest_start(const cfec_aligner_t *aligner, long before) {
  int epoch = read_epoch(aligner, before);
  if (epoch < 0) return -1;
  for (int k = aligner->frame_total - 1; k >= 0; k--) {
    const cfec_aligned_frame_t *frame = &aligner->frames[k];
    if (frame->lock_epoch > epoch) continue;
    if (frame->lock_epoch < epoch) return -1;
    if (frame->data_clock >= 0 && frame->data_clock < before) return k;
  }
  return -1;
}

/* Whether one of the lane's three newest frame starts in the lock that the
   read side sees before a valid clock is of the given frame count */
static int among_newest_starts(const cfec_aligner_t *aligner, int frame_count, long before) {
  int epoch = read_epoch(aligner, before);
  int seen = 0;
  if (epoch < 0) return 0;
  for (int k = aligner->frame_total - 1; k >= 0 && seen < NEWEST_STARTS; k--) {
    const cfec_aligned_frame_t *frame = &aligner->frames[k];
    if (frame->lock_epoch > epoch) continue;
    if (frame->lock_epoch < epoch) return 0;
    if (frame->frame_count < 0 || frame->data_clock < 0 || frame->data_clock >= before) continue;
    if (frame->frame_count == frame_count) return 1;
    seen++;
  }
  return 0;
}

/* Late-lane rule and skew overflow for frame R, decided at its read time. A
   lane takes part once the start of R-1 is among its three newest starts,
   with or without an accepted ID. Its lead comes from its newest start of
   R-1, R or R+1, and it is in time only on its start of R. Returns 1 when the
   read side must resynchronize. */
static int late_lane_rule(cfec_chain_t *chain, int frame, long now) {
  int limit = cfec_skew_limit(&chain->config);
  int margin = cfec_read_margin(&chain->config);
  int length = frame_clocks(chain, cfec_config_cores(&chain->config));
  long lowest = LONG_MAX;
  long highest = LONG_MIN;
  int late = 0;
  int lane_late[CFEC_CORES] = {0};
  int entered = 0;

  for (int p = 0; p < CFEC_CORES; p++) {
    const cfec_aligner_t *aligner = &chain->aligner[p];
    if (!lane_enabled(chain, p)) continue;
    if (!among_newest_starts(aligner, (frame - 1) & 0xFFFF, now)) continue;
    int k = newest_start(aligner, now);
    if (k < 0) continue;
    const cfec_aligned_frame_t *newest = &aligner->frames[k];
    int offset = ((newest->frame_count - frame + 0x8000) & 0xFFFF) - 0x8000;
    if (newest->frame_count < 0 || offset < -1 || offset > 1) continue;
    if (now - newest->data_clock >= NO_LEAD_CLOCKS) continue;
    long lead = now - newest->data_clock + (long)offset * length;
    if (lead < lowest) lowest = lead;
    if (lead > highest) highest = lead;

    int own = find_record(aligner, frame, now);
    long own_lead = own < 0 ? 0 : now - aligner->frames[own].data_clock;
    lane_late[p] = own_lead < 1 || own_lead > margin + limit;
    late += lane_late[p];
  }

  /* One event per decision in which some lane newly enters overflow */
  int overflow = late && highest - lowest > limit;
  for (int p = 0; p < CFEC_CORES; p++) {
    int now_over = overflow && lane_late[p];
    if (now_over && !chain->lane_overflow[p]) entered = 1;
    chain->lane_overflow[p] = now_over;
  }
  chain->skew_overflows += entered;
  return late && !overflow;
}

/* Sources of a frame read now, and the smallest lead of the served lanes */
static int decide_sources(cfec_chain_t *chain, cfec_read_frame_t *read, int record[CFEC_CORES],
                          long *lowest_lead) {
  int limit = cfec_skew_limit(&chain->config);
  int margin = cfec_read_margin(&chain->config);
  int mapped[CFEC_CORES];
  int served = 0;

  *lowest_lead = LONG_MAX;
  map_lanes(chain, read->read_time, mapped);
  for (int l = 0; l < CFEC_CORES; l++) {
    read->source[l] = -1;
    record[l] = -1;
    if (l >= read->cores || mapped[l] < 0) continue;
    int p = mapped[l];
    const cfec_aligner_t *aligner = &chain->aligner[p];
    int k = find_record(aligner, read->frame_count, read->read_time);
    if (k < 0) continue;
    const cfec_aligned_frame_t *frame = &aligner->frames[k];
    long lead = read->read_time - frame->data_clock;
    if (lead < 1 || lead > margin + limit) continue;
    read->source[l] = p;
    read->start[l] = frame->start;
    read->lane_modulation[l] = frame->modulation;
    record[l] = k;
    if (lead < *lowest_lead) *lowest_lead = lead;
    served++;
  }

  /* Usable lanes for the lost rule, whatever their IDs */
  read->usable = 0;
  for (int p = 0; p < CFEC_CORES; p++) {
    if (!lane_enabled(chain, p)) continue;
    int k = find_record(&chain->aligner[p], read->frame_count, read->read_time);
    if (k < 0) continue;
    long lead = read->read_time - chain->aligner[p].frames[k].data_clock;
    read->usable += lead >= 1 && lead <= margin + limit;
  }
  return served;
}

static void start_search(cfec_chain_t *chain, int cause) {
  if (chain->edge_total > 0 && entering(chain->edges[chain->edge_total - 1].cause)) {
    long leave = boundary_clock(chain) + DECISION_AFTER_BOUNDARY + 1;
    add_edge(chain, cause, leave);
    if (chain->apply_requested && chain->load_due == LONG_MAX &&
        chain->apply_taken > boundary_clock(chain)) {
      chain->load_due = leave;
    }
  }
  chain->enter_cause = CFEC_EDGE_ENTER_RESYNC;
  chain->resync_clock = chain->valid_clock;
  chain->flush_after = chain->read_total;
  chain->read_state = CFEC_READ_SEARCH;
  chain->first_read_entry = -1;
  chain->epoch++;

  /* The read side passed the boundary clock before deciding, and a start
     written there belongs to the search */
  chain->search_from = chain->valid_clock - 1;
  chain->discontinuity_pending = 1;
  chain->lost_run = 0;
  chain->resync_request = 0;
  chain->resyncs++;
}

static void push_read(cfec_chain_t *chain, const cfec_read_frame_t *read) {
  if (chain->read_total == chain->read_capacity) {
    chain->read_capacity = chain->read_capacity ? 2 * chain->read_capacity : 64;
    chain->reads = realloc(chain->reads, sizeof(cfec_read_frame_t) * (size_t)chain->read_capacity);
  }
  chain->reads[chain->read_total++] = *read;
}

/* Resynchronization trace, with each enabled lane as the decision sees it */
static void trace_resync(const cfec_chain_t *chain, int cause, long now) {
  static const char *const names[] = {"reset", "resync", "software", "late", "lost", "lag",
                                      "reset"};
  const cfec_read_frame_t *previous = previous_read(chain);

  printf("model: resynchronization %ld (%s) decided for frame %d at valid clock %ld, "
         "design decision clock %ld, lost run %d\n",
         chain->resyncs + 1, names[cause], chain->next_frame, now,
         boundary_clock(chain) + DECISION_AFTER_BOUNDARY, chain->lost_run);
  for (int p = 0; p < CFEC_CORES; p++) {
    const cfec_aligner_t *aligner = &chain->aligner[p];
    int id;
    int epoch = cfec_aligner_epoch_before(aligner, now, &id);
    int k = newest_start(aligner, now);
    id = held_id(aligner, now);
    int served = 0;
    if (!lane_enabled(chain, p)) continue;
    for (int l = 0; previous && l < CFEC_CORES; l++) served |= previous->source[l] == p;
    printf("model:   lane %d lock epoch %d, accepted ID %d, candidate ID %d run %d, newest start "
           "of frame %d written at %ld, served in frame %d: %d, usable lanes there %d\n",
           p, epoch, id, aligner->candidate_id, aligner->candidate_run,
           k < 0 ? -1 : aligner->frames[k].frame_count, k < 0 ? -1L : aligner->frames[k].data_clock,
           previous ? previous->frame_count : -1, served, previous ? previous->usable : -1);
  }
  fflush(stdout);
}

/* Frame boundary of the read side, before the samples of this clock */
static void frame_boundary(cfec_chain_t *chain) {
  long now = chain->valid_clock;
  const cfec_read_frame_t *previous = previous_read(chain);
  int resync;
  int cause = CFEC_EDGE_LEAVE_SOFTWARE;
  cfec_read_frame_t read;
  int record[CFEC_CORES];
  long lowest_lead;

  if (chain->first_read_entry < 0) {
    chain->first_read_entry = chain->clock;
    add_edge(chain, chain->enter_cause, boundary_clock(chain) + 1);
  }
  take_resyncs(chain, boundary_clock(chain) + DECISION_AFTER_BOUNDARY);
  resync = chain->resync_request;

  /* Rules over the frame just read */
  if (previous && previous->epoch == chain->epoch) {
    int served = 0;
    for (int l = 0; l < CFEC_CORES; l++) served += previous->source[l] >= 0;
    chain->lost_run = served ? 0 : chain->lost_run + 1;
    if (late_lane_rule(chain, chain->next_frame, now) && !resync) {
      resync = 1;
      cause = CFEC_EDGE_LEAVE_LATE;
    }
    if (chain->lost_run >= cfec_at_least_one(chain->config.lost_frames) && !resync) {
      resync = 1;
      cause = CFEC_EDGE_LEAVE_LOST;
    }
  }

  /* Next frame, read with the lanes as they are now */
  memset(&read, 0, sizeof(read));
  read.frame_count = chain->next_frame;
  read.read_time = now;
  read.cores = cfec_config_cores(&chain->config);
  read.modulation = chain->config.modulation;
  read.reliability_threshold = chain->config.reliability_threshold;
  read.discontinuity = chain->discontinuity_pending;
  read.epoch = chain->epoch;
  int served = decide_sources(chain, &read, record, &lowest_lead);

  /* Lag rule, only with every enabled lane in time and mapped */
  if (served == read.cores && lowest_lead > cfec_read_margin(&chain->config) + LAG_SLACK) {
    int enabled = 0;
    for (int p = 0; p < CFEC_CORES; p++) enabled += lane_enabled(chain, p);
    if (enabled == served && !resync) {
      resync = 1;
      cause = CFEC_EDGE_LEAVE_LAG;
    }
  }

  if (resync) {
    if (chain->trace_resyncs) trace_resync(chain, cause, now);
    chain->last_resync_cause = cause;
    chain->last_resync_decision = boundary_clock(chain) + DECISION_AFTER_BOUNDARY;
    start_search(chain, cause);
    load_at_boundary(chain);
    return;
  }

  for (int l = 0; l < CFEC_CORES; l++) {
    read.record[l] = record[l];
    if (read.source[l] < 0 && l < read.cores) chain->substituted_lanes++;
  }
  push_read(chain, &read);
  chain->discontinuity_pending = 0;
  chain->next_frame = (chain->next_frame + 1) & 0xFFFF;
  chain->read_time = now + frame_clocks(chain, read.cores);
  load_at_boundary(chain);
}

/* Frame starts written in one valid clock */
static void take_starts(cfec_chain_t *chain, long clock) {
  int limit = cfec_skew_limit(&chain->config);

  for (int p = 0; p < CFEC_CORES; p++) {
    const cfec_aligner_t *aligner = &chain->aligner[p];
    int epoch = read_epoch(aligner, clock + 1);
    if (!lane_enabled(chain, p) || epoch < 0) continue;
    for (int k = aligner->frame_total - 1; k >= 0; k--) {
      const cfec_aligned_frame_t *frame = &aligner->frames[k];
      if (frame->lock_epoch > epoch) continue;
      if (frame->lock_epoch < epoch) break;
      if (frame->data_clock >= 0 && frame->data_clock < clock) break;
      if (frame->data_clock != clock || frame->frame_count < 0) continue;
      if (chain->read_state == CFEC_READ_SEARCH) {
        chain->read_state = CFEC_READ_WAIT;
        chain->sync_frame = frame->frame_count;
        chain->sync_first = clock;
        chain->sync_latest = clock;
      } else if (chain->read_state == CFEC_READ_WAIT && frame->frame_count == chain->sync_frame &&
                 clock - chain->sync_first <= limit) {
        chain->sync_latest = clock;
      }
    }
  }
}

/* Frame starts written since the last call drive the synchronization */
static void synchronize(cfec_chain_t *chain) {
  long now = chain->valid_clock;
  int limit = cfec_skew_limit(&chain->config);

  for (long clock = chain->search_from; clock <= now; clock++) take_starts(chain, clock);
  chain->search_from = now + 1;

  if (chain->read_state == CFEC_READ_WAIT && now - chain->sync_first >= limit) {
    int cores = cfec_config_cores(&chain->config);
    chain->read_state = CFEC_READ_SYNCED;
    chain->next_frame = (chain->sync_frame + 1) & 0xFFFF;
    chain->read_time = chain->sync_latest + frame_clocks(chain, cores) +
                       cfec_read_margin(&chain->config);
  }
}

/* INTERLEAVER AND DECODER */
static void take_drained(cfec_chain_t *chain) {
  cfec_drained_block_t block;
  while (cfec_decoder_pop(chain->decoder, &block)) {
    const cfec_interleave_map_t *map = &chain->map[(block.user >> 3) & 1];
    if (chain->count_only) cfec_output_count(&chain->output, &block, map, block.user & 7);
    else cfec_output_block(&chain->output, &block, map, block.user >> 4);
  }
}

/* Row writes of a frame, all of them or the first writes */
static void produce_frame(cfec_chain_t *chain, const cfec_read_frame_t *read, int writes) {
  const cfec_geometry_t *geometry = &chain->geometry;
  int n = chain->n;
  int cores = read->cores;
  int data_clocks = cfec_data_clocks(cores);
  int stream_bits = data_clocks * geometry->trib_bits;
  int rows_per_write = geometry->rows_per_write;
  int frame_bits = CFEC_BLOCKS_PER_FRAME * n * n;
  const cfec_interleave_map_t *map = &chain->map[cores == 3];
  uint8_t *trib_soft = calloc((size_t)(CFEC_TRIBS * stream_bits), 1);
  uint8_t *trib_erased = calloc((size_t)(CFEC_TRIBS * stream_bits), 1);
  uint8_t *row_soft = malloc((size_t)frame_bits);
  uint8_t *row_erased = malloc((size_t)frame_bits);
  uint8_t hard[16 * CFEC_MAX_N_FRONT];
  uint8_t reliable[16 * CFEC_MAX_N_FRONT];

  /* Missed frame */
  int serving = 0;
  int missed = 0;
  for (int l = 0; l < cores; l++) {
    int p = read->source[l];
    if (p < 0) continue;
    int k = read->record[l];
    serving++;
    if (k >= 0 && k < chain->aligner[p].frame_total && !chain->aligner[p].frames[k].matched) missed++;
  }
  int frame_missed = serving > 0 && missed == serving;

  /* Tributary streams */
  for (int l = 0; l < cores; l++) {
    uint8_t soft[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 64];
    int erased[CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 64];
    int p = read->source[l];
    long unlocked = LONG_MAX;
    if (p >= 0) {
      int k = read->record[l];
      if (k >= 0 && k < chain->aligner[p].frame_total) unlocked = chain->aligner[p].frames[k].unlocked;
    }
    for (int d = 0; d < data_clocks; d++) {
      int have = 0;
      if (p >= 0) {
        const cfec_symbol_stream_t *stream = &chain->stream[p];
        long written = data_clock_written(chain, stream, read->lane_modulation[l], read->start[l], d);
        have = !frame_missed && written < unlocked &&
               cfec_frame_data_clock(geometry, read->lane_modulation[l], stream, read->start[l], d,
                                     soft, erased) == 0;
      }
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
    if (writes >= 0 && write_index >= writes) break;
    int count = rows_per_write * n;
    cfec_row_write_t write;

    cfec_soft_to_marks(row_soft + first * n, count, read->reliability_threshold, hard, reliable);
    memset(&write, 0, sizeof(write));
    write.write_index = write_index % 16;
    write.block_start = write_index % 16 == 0;
    write.frame_start = write_index == 0;
    write.discontinuity = write_index == 0 && read->discontinuity;
    write.frame_missed = write_index == 0 && frame_missed;
    write.user = (read->frame_count << 4) | ((cores == 3) << 3) | (write_index / 16);
    write.hard = hard;
    write.reliable = reliable;
    for (int i = 0; i < count; i++) write.erased |= row_erased[first * n + i];
    cfec_decoder_write(chain->decoder, &write);
    take_drained(chain);
  }

  free(trib_soft);
  free(trib_erased);
  free(row_soft);
  free(row_erased);
}

/* CLOCK */
void cfec_chain_clock(cfec_chain_t *chain, int rst_n, const cfec_channel_clock_t *in) {
  cfec_soft_symbol_t soft[CFEC_CORES][CFEC_MAX_LANES / 2];

  take_applies(chain);
  if (chain->apply_pending && chain->load_due < chain->step + CFEC_FRONT_DEPTH) {
    load_due_now(chain, chain->step);
  }
  chain->step++;
  if (!rst_n) {
    if (!chain->in_reset) restart(chain);

    /* presetn announced across rst_n is taken at once */
    if (chain->reset_read_pending) {
      reset_read_side(chain);
      chain->bound_until = LONG_MIN;
      chain->front_config = chain->config;
      chain->front_pending = 0;
      chain->reset_front_pending = 0;
    }
    chain->in_reset = 1;
    return;
  }
  chain->in_reset = 0;

  /* presetn */
  if (chain->reset_front_pending && chain->clock > chain->reset_clock) reset_front(chain);
  take_interface_reset(chain);

  if (chain->front_pending && chain->clock >= chain->front_switch) switch_front(chain);

  /* Apply in the next clock while the read side is not synchronized */
  if (chain->apply_pending && !chain->apply_requested && !cfec_chain_synced(chain, chain->clock - 1)) {
    if (load_dropped(chain, chain->clock)) chain->apply_pending = 0;
    else apply_config(chain, 0);
  }
  if (!in->valid) {
    chain->clock++;
    return;
  }

  if (chain->read_state == CFEC_READ_SYNCED && chain->valid_clock == chain->read_time) {
    frame_boundary(chain);
    take_interface_reset(chain);

    /* After 8 or more idle clocks the boundary's load is already due for the
       word of the read time */
    if (chain->front_pending && chain->clock >= chain->front_switch) switch_front(chain);
  }
  if (chain->apply_pending && chain->load_due <= chain->step - 1 + CFEC_FRONT_DEPTH) {
    load_due_now(chain, chain->step - 1);
  }

  /* Combiner, tracker and aligners */
  {
    int faults[CFEC_CORES];
    for (int c = 0; c < CFEC_CORES; c++) faults[c] = chain->tracker.core[c].fault_events;
    int symbols = cfec_symbols_per_clock(&chain->geometry, chain->front_config.modulation);
    cfec_tracker_clock(&chain->tracker, &chain->front_config, in->strobe, in->factor, in->in_i,
                       in->in_q, soft);
    for (int p = 0; p < CFEC_CORES; p++) {
      cfec_aligner_t *aligner = &chain->aligner[p];
      int was_locked = aligner->state == CFEC_LOCK;
      int epoch = aligner->lock_epoch;
      if (front_enabled(chain, p)) {
        for (int i = 0; i < symbols; i++) {
          stream_push(&chain->stream[p], &soft[p][i], chain->valid_clock);
        }
      }
      if (!front_enabled(chain, p)) continue;
      cfec_aligner_advance(aligner, &chain->front_config, &chain->geometry, &chain->stream[p]);
      /* A miss is judged with the word that holds data clock 0 of the missed
         frame, after the lane has written every data clock of its recorded
         frames, so the loss leaves their write stamps alone */
      if (was_locked && (aligner->state != CFEC_LOCK || aligner->lock_epoch != epoch)) {
        chain->lock_losses++;
      }
    }

    for (int c = 0; c < CFEC_CORES; c++) {
      if (chain->tracker.core[c].fault_events != faults[c]) chain->core_faults += lane_enabled(chain, c);
    }
  }

  if (chain->read_state != CFEC_READ_SYNCED) synchronize(chain);

  /* A frame goes to the interleaver once its last data clock has been read */
  while (chain->read_produced < chain->read_total) {
    const cfec_read_frame_t *read = &chain->reads[chain->read_produced];
    if (chain->valid_clock < read->read_time + cfec_data_clocks(read->cores) - 1) break;
    produce_frame(chain, read, -1);
    chain->read_produced++;
  }

  /* The window flushes once the last frame before the gap is filled */
  if (chain->flush_after >= 0 && chain->read_produced >= chain->flush_after) {
    cfec_decoder_flush(chain->decoder);
    take_drained(chain);
    chain->flush_after = -1;
  }
  chain->last_valid_entry = chain->clock;
  chain->last_valid_step = chain->step - 1;
  chain->clock++;
  chain->valid_clock++;
}

int cfec_chain_frames(const cfec_chain_t *chain) { return chain->output.frame_total; }

const cfec_expected_frame_t *cfec_chain_frame(const cfec_chain_t *chain, int index) {
  if (index < 0 || index >= chain->output.frame_total) return NULL;
  return &chain->output.frames[index];
}
