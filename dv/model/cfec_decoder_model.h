/* Transaction-level model of the Cuamba-FEC window decoder. */
#ifndef CFEC_DECODER_MODEL_H
#define CFEC_DECODER_MODEL_H

#include <stdint.h>

#include "cfec_code.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CFEC_SLOTS 8
#define CFEC_BANKS 5
#define CFEC_TILES 8
#define CFEC_ISSUE_SLOTS 16
#define CFEC_DECODE_DEPTH 11
#define CFEC_RETIRE_SLOT 13
#define CFEC_ZERO_FLAG_LAG 3 /* a zero flag at slot s shows the store after slot s-3 */
#define CFEC_EARLY_STALE 8   /* rule 1 covers slots t to t+8, rule 3 the rest */
#define CFEC_WRITES_PER_BLOCK 16

/* COMMIT_BUDGET of the RTL, chosen by the threshold sweep */
#define CFEC_COMMIT_BUDGET 8

typedef struct cfec_decoder_config {
  int n;              /* block side, 128 or 32 */
  int commit_budget;  /* flips per part, bank and slot; 0 is unlimited */
  int gate_enable;    /* GATE_EN */
} cfec_decoder_config_t;

/* One row write of N/16 rows. hard and reliable hold N/16 rows of N bits,
   row-major, one bit per byte. */
typedef struct cfec_row_write {
  int write_index;
  int block_start;
  int frame_start;
  int erased;
  int discontinuity;
  int frame_missed;  /* first write of a frame that every serving lane missed */
  int user;  /* carried to the drained block, taken from the block-start write */
  const uint8_t *hard;
  const uint8_t *reliable;
} cfec_row_write_t;

/* Reasons behind the flag of a drained block */
enum {
  CFEC_FLAG_ROW_PAIR = 1 << 0,     /* own row pair retired nonzero */
  CFEC_FLAG_COLUMN_PAIR = 1 << 1,  /* column pair retired nonzero */
  CFEC_FLAG_W0_FLIP = 1 << 2,      /* bank 0 column-part flip while W0 */
  CFEC_FLAG_ERASED = 1 << 3,       /* a fill write carried the erasure mark */
  CFEC_FLAG_START = 1 << 4,        /* the block carries a start mark */
  CFEC_FLAG_NEXT_START = 1 << 5,   /* its successor carries a start mark */
  CFEC_FLAG_BEFORE_MISSED = 1 << 6 /* below the filling slot at a missed frame's first write */
};

/* Blocks and the empty slots of a flush are numbered together since reset,
   so block number j is in window slot j mod 8. */
typedef struct cfec_drained_block {
  long number;      /* slot sequence number since reset */
  int flagged;
  int reasons;      /* CFEC_FLAG_* */
  int frame_start;
  int user;
  uint8_t *bits;    /* N*N, hard XOR flip */
  uint8_t *flips;   /* N*N, flip state */
} cfec_drained_block_t;

typedef struct cfec_activity {
  long intervals;
  long reads;           /* lane reads issued */
  long nonzero;         /* reads of a nonzero syndrome (engine-cycles active) */
  long candidates;      /* decodes past the table and the reliability rule */
  long reliable_rejects;
  long stale_drops;     /* rules 1 and 3 */
  long late_stale_drops; /* rule 3 alone */
  long budget_drops;
  long same_slot_drops;
  long commits;
  long flip_writes;     /* bit positions toggled */
  long gated_iterations; /* bank iterations skipped by gating */
  long early_ends;
  long early_end_slots; /* issue slots not used because of early end */
  long retire_nonzero;
  long late_retire_nonzero; /* nonzero at retirement, zero at the end of the interval before */
  long forced_shifts;
} cfec_activity_t;

typedef struct cfec_decoder_model cfec_decoder_model_t;

cfec_decoder_model_t *cfec_decoder_new(const cfec_decoder_config_t *config);
void cfec_decoder_free(cfec_decoder_model_t *model);
void cfec_decoder_reset(cfec_decoder_model_t *model);
const cfec_code_t *cfec_decoder_code(const cfec_decoder_model_t *model);

/* Take one row write. A write that completes a block shifts the window and
   runs the next interval, which drains at most one block. Returns the number
   of blocks waiting in the drain queue. */
int cfec_decoder_write(cfec_decoder_model_t *model, const cfec_row_write_t *write);

/* Forced shifts of a flush, each running an interval with an empty,
   start-marked slot as W5, until no held block is left. Call it between
   blocks, after the completing write of the last block before the gap. */
void cfec_decoder_flush(cfec_decoder_model_t *model);

/* Oldest drained block, or 0 when none waits. The block's buffers stay valid
   until the next call of cfec_decoder_pop or cfec_decoder_reset. */
int cfec_decoder_pop(cfec_decoder_model_t *model, cfec_drained_block_t *block);
int cfec_decoder_pending(const cfec_decoder_model_t *model);

const cfec_activity_t *cfec_decoder_activity(const cfec_decoder_model_t *model);
void cfec_decoder_clear_activity(cfec_decoder_model_t *model);

/* Soft bits {hard, magnitude[1:0]} to hard bits and reliability marks */
void cfec_soft_to_marks(const uint8_t *soft, int count, int rel_threshold, uint8_t *hard,
                        uint8_t *reliable);

#ifdef __cplusplus
}
#endif

#endif
