/* Transaction-level model of the Cuamba-FEC window decoder. */
#include "cfec_decoder_model.h"

#include <stdlib.h>
#include <string.h>

#define DRAIN_QUEUE 16
#define PENDING_RING 16
#define FLAG_RING 16
#define FRAME_BLOCKS 6
#define LANDED_SLOTS 64
#define MAX_LANES (CFEC_MAX_N / CFEC_TILES)
#define NEVER (-1000000L)

typedef struct decode {
  int bank;
  int lane;
  int entry;
  long newer;  /* block number of the newer block of the pair */
  long read_slot;
  uint32_t syndrome;
  cfec_decision_t decision;
  int row_flips;
  int column_flips;
} decode_t;

typedef struct window_slot {
  long number;  /* block held, or -1 */
  int empty;    /* passed over by a forced shift */
  int writes;
  int start_mark;
  int frame_start;
  int user;
  int reasons;
  uint8_t *hard;
  uint8_t *reliable;
  uint8_t *flip;
} window_slot_t;

typedef struct drain_entry {
  cfec_drained_block_t block;
  uint8_t *bits;
  uint8_t *flips;
} drain_entry_t;

struct cfec_decoder_model {
  cfec_decoder_config_t config;
  cfec_code_t code;
  int n;
  int lanes;

  window_slot_t slot[CFEC_SLOTS];
  uint32_t *store[CFEC_SLOTS];  /* store j mod 8 holds pair (j-1, j) */
  uint64_t *landed[CFEC_SLOTS]; /* bit i: an update landed in slot landed_slot - i */
  long *landed_slot[CFEC_SLOTS];
  uint8_t zero_flag[FLAG_RING][CFEC_SLOTS]; /* store all zero after the slot */

  long filling;   /* block being filled, -1 before the first block start */
  long interval;  /* the interval in which block `interval` fills */

  decode_t pending[PENDING_RING][CFEC_BANKS * MAX_LANES];
  int pending_count[PENDING_RING];

  drain_entry_t queue[DRAIN_QUEUE];
  int queue_head;
  int queue_count;

  cfec_activity_t activity;
  long applying_flips;  /* flips of the last commit, written in the next issue slot */
};

/* HELPERS */
static window_slot_t *slot_of(cfec_decoder_model_t *model, long number) {
  if (number < 0) return NULL;
  window_slot_t *slot = &model->slot[number % CFEC_SLOTS];
  return slot->number == number ? slot : NULL;
}

static int store_index(long number) {
  return (int)(((number % CFEC_SLOTS) + CFEC_SLOTS) % CFEC_SLOTS);
}

static int store_is_zero(const cfec_decoder_model_t *model, int index) {
  const uint32_t *store = model->store[index];
  for (int r = 0; r < model->n; r++) {
    if (store[r]) return 0;
  }
  return 1;
}

/* Zero flag of the store of pair (newer-1, newer) as seen at a slot */
static int zero_flag(const cfec_decoder_model_t *model, long newer, long slot) {
  long shown = slot - CFEC_ZERO_FLAG_LAG;
  return model->zero_flag[((shown % FLAG_RING) + FLAG_RING) % FLAG_RING][store_index(newer)];
}

static void record_zero_flags(cfec_decoder_model_t *model, long slot) {
  for (int i = 0; i < CFEC_SLOTS; i++) {
    model->zero_flag[slot % FLAG_RING][i] = (uint8_t)store_is_zero(model, i);
  }
}

static void note_update(cfec_decoder_model_t *model, int index, int entry, long slot) {
  long age = slot - model->landed_slot[index][entry];
  uint64_t mask = model->landed[index][entry];
  if (age >= LANDED_SLOTS) {
    mask = 0;
  } else if (age > 0) {
    mask <<= age;
  }
  model->landed[index][entry] = mask | 1;
  model->landed_slot[index][entry] = slot;
}

static int landed_between(const cfec_decoder_model_t *model, long newer, int entry, long first,
                          long last) {
  int index = store_index(newer);
  long newest = model->landed_slot[index][entry];
  uint64_t mask = model->landed[index][entry];
  for (long slot = first; slot <= last; slot++) {
    long age = newest - slot;
    if (age >= 0 && age < LANDED_SLOTS && ((mask >> age) & 1)) return 1;
  }
  return 0;
}

static void store_update(cfec_decoder_model_t *model, long number, int entry, uint32_t value,
                         long slot) {
  int index = store_index(number);
  model->store[index][entry] ^= value;
  note_update(model, index, entry, slot);
}

/* A bank decodes pair (j-1, j) only when both blocks are held and j carries
   no start mark. Empty slots hold no block. */
static int pair_decodable(cfec_decoder_model_t *model, long newer) {
  window_slot_t *older_slot = slot_of(model, newer - 1);
  window_slot_t *newer_slot = slot_of(model, newer);
  return older_slot && newer_slot && !older_slot->empty && !newer_slot->empty &&
         !newer_slot->start_mark;
}

/* SETUP */
cfec_decoder_model_t *cfec_decoder_new(const cfec_decoder_config_t *config) {
  cfec_decoder_model_t *model = calloc(1, sizeof(*model));
  if (!model) return NULL;
  model->config = *config;
  if (cfec_code_init(&model->code, config->n) != 0 || config->n < 16) {
    free(model);
    return NULL;
  }
  model->n = config->n;
  model->lanes = config->n / CFEC_TILES;

  size_t bits = (size_t)model->n * model->n;
  for (int i = 0; i < CFEC_SLOTS; i++) {
    model->slot[i].hard = malloc(bits);
    model->slot[i].reliable = malloc(bits);
    model->slot[i].flip = malloc(bits);
    model->store[i] = malloc(sizeof(uint32_t) * model->n);
    model->landed[i] = malloc(sizeof(uint64_t) * model->n);
    model->landed_slot[i] = malloc(sizeof(long) * model->n);
  }
  for (int i = 0; i < DRAIN_QUEUE; i++) {
    model->queue[i].bits = malloc(bits);
    model->queue[i].flips = malloc(bits);
  }
  cfec_decoder_reset(model);
  return model;
}

void cfec_decoder_free(cfec_decoder_model_t *model) {
  if (!model) return;
  for (int i = 0; i < CFEC_SLOTS; i++) {
    free(model->slot[i].hard);
    free(model->slot[i].reliable);
    free(model->slot[i].flip);
    free(model->store[i]);
    free(model->landed[i]);
    free(model->landed_slot[i]);
  }
  for (int i = 0; i < DRAIN_QUEUE; i++) {
    free(model->queue[i].bits);
    free(model->queue[i].flips);
  }
  free(model);
}

void cfec_decoder_reset(cfec_decoder_model_t *model) {
  size_t bits = (size_t)model->n * model->n;
  for (int i = 0; i < CFEC_SLOTS; i++) {
    window_slot_t *slot = &model->slot[i];
    slot->number = -1;
    slot->empty = 0;
    slot->writes = 0;
    slot->start_mark = 0;
    slot->frame_start = 0;
    slot->user = 0;
    slot->reasons = 0;
    memset(slot->hard, 0, bits);
    memset(slot->reliable, 0, bits);
    memset(slot->flip, 0, bits);
    memset(model->store[i], 0, sizeof(uint32_t) * model->n);
    memset(model->landed[i], 0, sizeof(uint64_t) * model->n);
    for (int r = 0; r < model->n; r++) model->landed_slot[i][r] = NEVER;
  }
  memset(model->zero_flag, 1, sizeof(model->zero_flag));
  memset(model->pending_count, 0, sizeof(model->pending_count));
  model->filling = -1;
  model->interval = 0;
  model->queue_head = 0;
  model->queue_count = 0;
  model->applying_flips = 0;
}

const cfec_code_t *cfec_decoder_code(const cfec_decoder_model_t *model) {
  return &model->code;
}

const cfec_activity_t *cfec_decoder_activity(const cfec_decoder_model_t *model) {
  return &model->activity;
}

void cfec_decoder_clear_activity(cfec_decoder_model_t *model) {
  memset(&model->activity, 0, sizeof(model->activity));
}

void cfec_soft_to_marks(const uint8_t *soft, int count, int rel_threshold, uint8_t *hard,
                        uint8_t *reliable) {
  for (int i = 0; i < count; i++) {
    int magnitude = soft[i] & 3;
    hard[i] = (soft[i] >> 2) & 1;
    reliable[i] = (uint8_t)(rel_threshold != 0 && magnitude >= rel_threshold);
  }
}

/* READ */
static void issue_reads(cfec_decoder_model_t *model, long global_slot, int slot_in_interval,
                        const int *bank_gated) {
  int tile = slot_in_interval % CFEC_TILES;
  int n = model->n;
  long interval = model->interval;
  int ring = (int)((global_slot + CFEC_DECODE_DEPTH) % PENDING_RING);

  for (int bank = 0; bank < CFEC_BANKS; bank++) {
    long newer = interval - 5 + bank;
    if (!pair_decodable(model, newer) || bank_gated[bank]) continue;

    window_slot_t *older_slot = slot_of(model, newer - 1);
    window_slot_t *newer_slot = slot_of(model, newer);
    const uint32_t *store = model->store[store_index(newer)];

    for (int lane = 0; lane < model->lanes; lane++) {
      int entry = tile * model->lanes + lane;
      uint32_t syndrome = store[entry];
      model->activity.reads++;
      if (syndrome == 0) continue;
      model->activity.nonzero++;

      cfec_decision_t decision = cfec_decide(&model->code, syndrome);
      if (decision.outcome != CFEC_DECIDE_FLIP) continue;

      /* Reliability rule */
      int reliable = 0;
      int row_flips = 0;
      int column_flips = 0;
      for (int i = 0; i < decision.count; i++) {
        int position = decision.position[i];
        if (position < n) {
          reliable |= older_slot->reliable[position * n + entry];
          column_flips++;
        } else {
          reliable |= newer_slot->reliable[entry * n + position - n];
          row_flips++;
        }
      }
      if (reliable) {
        model->activity.reliable_rejects++;
        continue;
      }

      model->activity.candidates++;
      decode_t *decode = &model->pending[ring][model->pending_count[ring]++];
      decode->bank = bank;
      decode->lane = lane;
      decode->entry = entry;
      decode->newer = newer;
      decode->read_slot = global_slot;
      decode->syndrome = syndrome;
      decode->decision = decision;
      decode->row_flips = row_flips;
      decode->column_flips = column_flips;
    }
  }
}

/* COMMIT */
static void commit_decodes(cfec_decoder_model_t *model, long global_slot) {
  int ring = (int)(global_slot % PENDING_RING);
  int count = model->pending_count[ring];
  decode_t *decodes = model->pending[ring];
  int n = model->n;
  int budget = model->config.commit_budget;
  uint8_t left[CFEC_BANKS * MAX_LANES];
  uint8_t kept[CFEC_BANKS * MAX_LANES];

  model->pending_count[ring] = 0;
  if (count == 0) return;

  /* Rules 1 to 3, in bank and lane order as issued */
  int row_used[CFEC_BANKS] = {0};
  int column_used[CFEC_BANKS] = {0};
  for (int i = 0; i < count; i++) {
    decode_t *decode = &decodes[i];
    long read = decode->read_slot;
    left[i] = 0;
    if (landed_between(model, decode->newer, decode->entry, read, read + CFEC_EARLY_STALE)) {
      model->activity.stale_drops++;
      continue;
    }
    if (budget > 0 && (row_used[decode->bank] + decode->row_flips > budget ||
                       column_used[decode->bank] + decode->column_flips > budget)) {
      model->activity.budget_drops++;
      continue;
    }
    row_used[decode->bank] += decode->row_flips;
    column_used[decode->bank] += decode->column_flips;

    /* The late drop keeps the budget taken above */
    if (landed_between(model, decode->newer, decode->entry, read + CFEC_EARLY_STALE + 1,
                       read + CFEC_DECODE_DEPTH - 1)) {
      model->activity.stale_drops++;
      model->activity.late_stale_drops++;
      continue;
    }
    left[i] = 1;
  }

  /* Rule 4 against the bank below, as left by rules 1 to 3 */
  for (int i = 0; i < count; i++) {
    decode_t *upper = &decodes[i];
    kept[i] = left[i];
    if (!left[i] || upper->bank == 0) continue;
    for (int j = 0; j < count && kept[i]; j++) {
      decode_t *lower = &decodes[j];
      if (!left[j] || lower->bank != upper->bank - 1) continue;
      for (int f = 0; f < lower->decision.count; f++) {
        if (lower->decision.position[f] == n + upper->entry) kept[i] = 0;
      }
      for (int f = 0; f < upper->decision.count; f++) {
        if (upper->decision.position[f] == lower->entry) kept[i] = 0;
      }
    }
    if (!kept[i]) model->activity.same_slot_drops++;
  }

  /* Rule 5 */
  for (int i = 0; i < count; i++) {
    if (!kept[i]) continue;
    decode_t *decode = &decodes[i];
    window_slot_t *older_slot = slot_of(model, decode->newer - 1);
    window_slot_t *newer_slot = slot_of(model, decode->newer);
    int entry = decode->entry;

    model->activity.commits++;
    store_update(model, decode->newer, entry, decode->syndrome, global_slot);
    for (int f = 0; f < decode->decision.count; f++) {
      int position = decode->decision.position[f];
      model->applying_flips++;
      if (position >= n) {
        int column = position - n;
        newer_slot->flip[entry * n + column] ^= 1;
        store_update(model, decode->newer + 1, column, model->code.position_syndrome[entry],
                     global_slot);
      } else {
        older_slot->flip[position * n + entry] ^= 1;
        if (decode->bank == 0) {
          older_slot->reasons |= CFEC_FLAG_W0_FLIP;
        } else {
          store_update(model, decode->newer - 1, position,
                       model->code.position_syndrome[n + entry], global_slot);
        }
      }
    }
  }
}

/* RETIREMENT AND DRAIN */
static void retire(cfec_decoder_model_t *model, long global_slot) {
  long newer = model->interval - 6;
  long interval_start = model->interval * CFEC_ISSUE_SLOTS;

  if (pair_decodable(model, newer) && !zero_flag(model, newer, global_slot)) {
    model->activity.retire_nonzero++;
    if (zero_flag(model, newer, interval_start - 1 + CFEC_ZERO_FLAG_LAG)) {
      model->activity.late_retire_nonzero++;
    }
    slot_of(model, newer)->reasons |= CFEC_FLAG_ROW_PAIR;
    slot_of(model, newer - 1)->reasons |= CFEC_FLAG_COLUMN_PAIR;
  }
  memset(model->store[store_index(newer)], 0, sizeof(uint32_t) * model->n);
}

static void drain(cfec_decoder_model_t *model) {
  long number = model->interval - 7;
  window_slot_t *slot = slot_of(model, number);
  if (!slot || slot->empty) return;

  window_slot_t *next = slot_of(model, number + 1);
  int reasons = slot->reasons;
  if (slot->start_mark) reasons |= CFEC_FLAG_START;
  if (next && next->start_mark) reasons |= CFEC_FLAG_NEXT_START;

  if (model->queue_count == DRAIN_QUEUE) {
    model->queue_head = (model->queue_head + 1) % DRAIN_QUEUE;
    model->queue_count--;
  }
  drain_entry_t *entry = &model->queue[(model->queue_head + model->queue_count) % DRAIN_QUEUE];
  model->queue_count++;

  size_t bits = (size_t)model->n * model->n;
  for (size_t i = 0; i < bits; i++) {
    entry->bits[i] = slot->hard[i] ^ slot->flip[i];
    entry->flips[i] = slot->flip[i];
  }
  entry->block.number = number;
  entry->block.reasons = reasons;
  entry->block.flagged = reasons != 0;
  entry->block.frame_start = slot->frame_start;
  entry->block.user = slot->user;
  entry->block.bits = entry->bits;
  entry->block.flips = entry->flips;
}

/* INTERVAL */
static void run_interval(cfec_decoder_model_t *model) {
  long interval = model->interval;
  int gate = model->config.gate_enable;
  int bank_gated[CFEC_BANKS] = {0};
  int ended = 0;

  model->activity.intervals++;
  for (int s = 0; s < CFEC_ISSUE_SLOTS; s++) {
    long global_slot = interval * CFEC_ISSUE_SLOTS + s;

    /* A commit is written into the window in the next issue slot, where the
       design counts its flips */
    model->activity.flip_writes += model->applying_flips;
    model->applying_flips = 0;

    /* Gating on the registered zero flags. The flag of bank 4's store does
       not show its fill at slot 0. */
    if (gate && s % CFEC_TILES == 0) {
      for (int bank = 0; bank < CFEC_BANKS; bank++) {
        long newer = interval - 5 + bank;
        bank_gated[bank] = !(bank == CFEC_BANKS - 1 && s == 0) &&
                           zero_flag(model, newer, global_slot);
        if (bank_gated[bank] && pair_decodable(model, newer)) model->activity.gated_iterations++;
      }
    }

    /* Early end */
    if (gate && !ended && s >= CFEC_RETIRE_SLOT) {
      int all_zero = 1;
      for (int bank = 0; bank < CFEC_BANKS && all_zero; bank++) {
        all_zero = zero_flag(model, interval - 5 + bank, global_slot);
      }
      if (all_zero) {
        ended = 1;
        model->activity.early_ends++;
        model->activity.early_end_slots += CFEC_ISSUE_SLOTS - s;
      }
    }

    if (!ended) issue_reads(model, global_slot, s, bank_gated);
    commit_decodes(model, global_slot);

    /* Late commits have landed by the end of slot 10 */
    if (s == CFEC_RETIRE_SLOT) {
      retire(model, global_slot);
      drain(model);
    }
    record_zero_flags(model, global_slot);
  }
}

/* FLUSH */
static int holds_blocks(const cfec_decoder_model_t *model) {
  for (int i = 0; i < CFEC_SLOTS; i++) {
    const window_slot_t *slot = &model->slot[i];
    if (slot->number >= 0 && !slot->empty && slot->number >= model->interval - 6) return 1;
  }
  return 0;
}

/* The design makes a forced shift every 16 clocks of the gap, so its count
   depends on timing, while the model makes only as many as empty the
   window. The count changes no decision and no drained block, because a pair
   that holds an empty slot is never decoded. The old blocks' decodes, gating
   and checks therefore see only the old pairs' stores, which no later block
   updates, and early end, the only rule that looks at other stores, changes
   no decision. The interval, read and early-end counts can differ. */
void cfec_decoder_flush(cfec_decoder_model_t *model) {
  if (model->filling != model->interval - 1) return;

  while (holds_blocks(model)) {
    long number = model->interval;
    window_slot_t *slot = &model->slot[number % CFEC_SLOTS];
    slot->number = number;
    slot->empty = 1;
    slot->writes = 0;
    slot->start_mark = 1;
    slot->frame_start = 0;
    slot->user = 0;
    slot->reasons = 0;

    model->filling = number;
    model->interval = number + 1;
    model->activity.forced_shifts++;
    run_interval(model);
  }
}

/* FILL */
int cfec_decoder_write(cfec_decoder_model_t *model, const cfec_row_write_t *write) {
  int n = model->n;
  int rows = n / CFEC_WRITES_PER_BLOCK;

  if (write->block_start) {
    long number = model->filling + 1;
    window_slot_t *slot = &model->slot[number % CFEC_SLOTS];
    model->filling = number;
    slot->number = number;
    slot->empty = 0;
    slot->writes = 0;
    slot->start_mark = number == 0 || write->discontinuity;
    slot->frame_start = write->frame_start;
    slot->user = write->user;
    slot->reasons = 0;
  }
  window_slot_t *slot = slot_of(model, model->filling);
  if (!slot) return model->queue_count;

  if (write->erased) slot->reasons |= CFEC_FLAG_ERASED;
  if (write->block_start && write->frame_missed) {
    for (int below = 1; below <= FRAME_BLOCKS; below++) {
      window_slot_t *lower = slot_of(model, model->filling - below);
      if (lower) lower->reasons |= CFEC_FLAG_BEFORE_MISSED;
    }
  }
  for (int i = 0; i < rows; i++) {
    int row = write->write_index * rows + i;
    uint32_t row_syndrome = 0;
    for (int column = 0; column < n; column++) {
      int index = row * n + column;
      uint8_t hard = write->hard[i * n + column] & 1;
      slot->hard[index] = hard;
      slot->reliable[index] = write->reliable[i * n + column] & 1;
      slot->flip[index] = 0;
      if (hard) {
        row_syndrome ^= model->code.position_syndrome[n + column];
        model->store[store_index(model->filling + 1)][column] ^=
            model->code.position_syndrome[row];
      }
    }
    model->store[store_index(model->filling)][row] ^= row_syndrome;
  }

  slot->writes++;
  if (write->write_index == CFEC_WRITES_PER_BLOCK - 1) {
    model->interval = model->filling + 1;
    run_interval(model);
  }
  return model->queue_count;
}

int cfec_decoder_pop(cfec_decoder_model_t *model, cfec_drained_block_t *block) {
  if (model->queue_count == 0) return 0;
  *block = model->queue[model->queue_head].block;
  model->queue_head = (model->queue_head + 1) % DRAIN_QUEUE;
  model->queue_count--;
  return 1;
}

int cfec_decoder_pending(const cfec_decoder_model_t *model) {
  return model->queue_count;
}
