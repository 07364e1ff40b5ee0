/* Stimulus and checks of the decoder core testbench, against the window model. */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfec_decoder_model.h"
#include "svdpi.h"

#define HISTORY 64
#define MAX_ERRORS_SHOWN 20
#define MAX_PLANNED 1024
#define LATE_ERROR_RATE 0.0105
#define LATE_SEEDS 2000
#define NO_CLOCK (-1L)
#define MAX_INTERVALS 1024
#define MAX_FLIP_CLOCKS 16384
#define FLIP_LAGS 4
#define FRAME_BLOCKS 6
#define MAX_BELOW_MISSED 64
#define REASONS 7

/* STIMULUS CASES */
enum {
  CASE_NOISELESS,
  CASE_ERRORS,
  CASE_MARKS,
  CASE_GAPS,
  CASE_REVIEW,
  CASE_STALL,
  CASE_RESET,
  CASE_NO_GATE,
  CASE_LONG,
  CASE_ERASURE,
  CASE_IDLE,
  CASE_LATE,
  CASE_FLUSH
};

static const char *case_names[] = {"noiseless", "errors", "marks", "gaps",
                                   "review", "stall", "reset", "nogate", "long",
                                   "erasure", "idle", "late", "flush"};

/* Per-block error plan */
enum { PATTERN_NONE, PATTERN_SINGLE, PATTERN_THREE_ROW, PATTERN_FOUR_W1, PATTERN_STALL3,
       PATTERN_STALL4, PATTERN_DIAGONAL };

typedef struct block_plan {
  double error_rate;
  double reliable_error;  /* share of random errors that are marked reliable */
  int pattern;
  int erased_write;       /* write with the erasure mark, or -1 */
  int discontinuity;
  int skip_before;        /* transmitted blocks lost before this one */
  int flush_gap;          /* clocks of a flush gap before this block, or 0 */
  int frame_missed;       /* missed mark on the first write */
  int erase_all;          /* every write erased, soft bits zero */
} block_plan_t;

/* Kinds of missed frame */
enum { MISSED_NONE, MISSED_CLEAN, MISSED_ERASED };

/* A block that the missed-frame rule must flag, by model number and epoch */
typedef struct below_missed {
  long number;
  long epoch;
  int drained;  /* the model drained it */
  int lost;     /* a reset cut off its drain */
  int checked;
} below_missed_t;

typedef struct testbench {
  int n;
  int rows;
  int write_bits;
  int test_case;
  int blocks;
  int rel_threshold;
  int gate_enable;
  uint64_t random;
  cfec_decoder_model_t *model;
  const cfec_code_t *code;

  /* Transmitter, which never restarts */
  uint8_t *sent;  /* HISTORY blocks by transmitted number */
  long transmitted;
  uint8_t *payload;

  /* Receiver stream */
  long block_index;   /* blocks started by the stimulus */
  int write_index;
  long epoch_base;    /* transmitted number of receiver block 0 */
  long receiver_block;
  long receiver_tx[HISTORY];  /* transmitted number of each receiver block */
  uint8_t *soft;      /* current block soft bits, N*N */
  uint8_t *previous_soft;
  long w0_block;      /* block expected to leave W0 flagged by the W0 rule, or -1 */
  int w0_seen;
  block_plan_t plan;

  /* Pending write, applied to the model when driven */
  int pending;
  cfec_row_write_t write;
  uint8_t *hard;
  uint8_t *reliable;

  /* Checks */
  cfec_drained_block_t expected;
  int have_expected;
  int next_group;
  long rtl_blocks;
  long rtl_flagged;
  long compared_blocks;
  long unflagged_checked;
  long errors;
  long resets;
  long latency;
  long protocol_errors;
  long nonzero_before_interval;  /* model count at the start of the last interval */
  long late_events;      /* model retirements made nonzero by a late commit */
  long late_successor;   /* model number of the block that such a retirement flags, or -1 */
  int late_seen;
  long reason_count[REASONS];  /* flagged blocks by model flag reason */
  long epoch_completed;  /* blocks completed since the last reset */
  long drains_due;       /* drains of earlier epochs */
  uint8_t erased_planned[MAX_PLANNED];  /* by model number, before any reset */
  long erased_blocks;
  long erased_checked;

  /* Missed frames */
  long filled_number[HISTORY];  /* model number of each block filled, by number */
  long filled_epoch[HISTORY];
  below_missed_t below_missed[MAX_BELOW_MISSED];
  int below_missed_count;
  long missed_frames;
  long below_missed_checked;
  long below_missed_alone;  /* the missed-frame rule is the only reason */

  /* Slot sequence of the model, with the empty slots of each flush */
  long filling_number;
  long next_number;
  long completed_number;
  long shift_clock[HISTORY];  /* clock of the shift that starts each number's interval */
  uint8_t forced[HISTORY];    /* that shift is a forced one, at the latest by that clock */
  long flush_last;            /* last block before the latest flush */
  long flushes;
  long flagged_before_gap;
  long drain_checks;

  /* Flip writes per interval, to place a count mismatch */
  long interval_flips[MAX_INTERVALS];  /* model, by interval number, first epoch only */
  long interval_shift[MAX_INTERVALS];
  int flip_clock[MAX_FLIP_CLOCKS];
  int flip_count[MAX_FLIP_CLOCKS];
  int flip_clocks;
} testbench_t;

static testbench_t tb;
static int searching; /* dry runs of the late case search */

__attribute__((format(printf, 1, 2))) static void fail(const char *format, ...) {
  va_list arguments;
  tb.errors++;
  if (tb.errors > MAX_ERRORS_SHOWN) return;
  printf("ERROR: ");
  va_start(arguments, format);
  vprintf(format, arguments);
  va_end(arguments);
  printf("\n");
}

/* RANDOM NUMBERS */
static uint64_t next_random(void) {
  tb.random ^= tb.random << 13;
  tb.random ^= tb.random >> 7;
  tb.random ^= tb.random << 17;
  return tb.random;
}

static double uniform(void) { return (next_random() >> 11) * (1.0 / 9007199254740992.0); }

static int below(int limit) { return (int)(next_random() % (uint64_t)limit); }

/* PLAN */
static double rate_scale(void) { return tb.n == 128 ? 1.0 : 4.0; }

/* An erased missed frame is what the deskew sends. A clean one carries no
   errors, and the frame before it is then flagged for the missed mark alone. */
static int missed_frame(long first_block) {
  switch (tb.test_case) {
    case CASE_MARKS:
      if (first_block == 12) return MISSED_CLEAN;
      if (first_block == 42 || first_block == 48) return MISSED_ERASED;
      break;
    case CASE_FLUSH:
      if (first_block == 18 || first_block == 30 || first_block == 42) return MISSED_ERASED;
      break;
    case CASE_RESET:
      if (first_block == 18) return MISSED_CLEAN;
      if (first_block == 54 || first_block == 66) return MISSED_ERASED;
      break;
    default:
      break;
  }
  return MISSED_NONE;
}

static block_plan_t plan_block(long k) {
  block_plan_t plan = {0.0, 0.0, PATTERN_NONE, -1, 0, 0, 0, 0, 0};
  static const double rates[5] = {0.0, 0.001, 0.004, 0.007, 0.02};

  switch (tb.test_case) {
    case CASE_NOISELESS:
      break;
    case CASE_ERRORS:
    case CASE_GAPS:
    case CASE_RESET:
    case CASE_NO_GATE:
    case CASE_IDLE:
      plan.error_rate = rates[(k / 6) % 5] * rate_scale();
      break;
    case CASE_LATE:
      plan.error_rate = LATE_ERROR_RATE * rate_scale();
      break;
    case CASE_FLUSH:
      /* Resynchronizations after whole frames, each gap past seven intervals */
      plan.error_rate = rates[1 + (k / 6) % 3] * rate_scale();
      if (k == 24 || k == 42) {
        plan.flush_gap = (k == 24 ? 113 : 150) + below(40);
        plan.discontinuity = 1;
        plan.skip_before = 2;
      }
      break;
    case CASE_MARKS:
      plan.error_rate = rates[1 + (k / 6) % 3] * rate_scale();
      plan.reliable_error = 0.03;
      if (k == 23) plan.erased_write = 5;
      if (k == 31) plan.discontinuity = 1;
      if (k == 31) plan.skip_before = 3;
      break;
    case CASE_REVIEW:
      switch (k) {
        case 10:
          plan.pattern = PATTERN_SINGLE;
          break;
        case 18:
          plan.pattern = PATTERN_THREE_ROW;
          break;
        case 26:
          plan.pattern = PATTERN_FOUR_W1;
          break;
        case 34:
          plan.pattern = PATTERN_DIAGONAL;
          break;
        default:
          if (k >= 42 && k < 50) plan.error_rate = 0.012 * rate_scale();
          break;
      }
      break;
    case CASE_LONG:
      plan.error_rate = uniform() * 0.01 * rate_scale();
      plan.reliable_error = 0.002;
      break;
    case CASE_ERASURE:
      /* Clean blocks with one marked write, mostly not the first */
      switch (k) {
        case 9:
          plan.erased_write = 7;
          break;
        case 17:
          plan.erased_write = 1;
          break;
        case 25:
          plan.erased_write = CFEC_WRITES_PER_BLOCK - 1;
          break;
        case 26:
          plan.erased_write = 4;
          break;
        case 33:
          plan.erased_write = 0;
          break;
        case 41:
          plan.erased_write = 12;
          break;
        case 50:
          plan.erased_write = 9;
          break;
        default:
          break;
      }
      break;
    case CASE_STALL:
      if (k == 10 || k == 30) plan.pattern = PATTERN_STALL3;
      if (k == 20) plan.pattern = PATTERN_STALL4;
      if (k > 30 && k < 36) plan.error_rate = 0.003 * rate_scale();
      break;
    default:
      break;
  }

  /* Missed frame and the clean frame before it */
  long frame_first = k - k % FRAME_BLOCKS;
  int missed = missed_frame(frame_first);
  plan.frame_missed = k == frame_first && missed != MISSED_NONE;
  plan.erase_all = missed == MISSED_ERASED;
  if (missed == MISSED_CLEAN || missed_frame(frame_first + FRAME_BLOCKS) != MISSED_NONE) {
    plan.error_rate = 0.0;
    plan.erased_write = -1;
  }
  return plan;
}

/* Gap before a write, in clocks */
static int plan_gap(void) {
  if (tb.test_case == CASE_GAPS) {
    int choice = below(100);
    if (choice < 60) return below(3);
    if (choice < 95) return below(40);
    return 100 + below(400);
  }
  if (tb.test_case == CASE_IDLE) {
    /* Around the shift, inside the interval's slots and past them */
    if (tb.write_index == 0) return 1 + below(24);
    if (tb.write_index == 1 || tb.write_index == CFEC_WRITES_PER_BLOCK - 1) return below(4);
    return 0;
  }
  if (tb.test_case == CASE_MARKS || tb.test_case == CASE_LONG || tb.test_case == CASE_ERASURE ||
      tb.test_case == CASE_FLUSH) {
    return below(4) == 0 ? below(3) : 0;
  }
  return 0;
}

/* Reset before a write: clocks low, or 0 */
static int plan_reset(void) {
  if (tb.test_case != CASE_RESET) return 0;
  if (tb.block_index == 20 && tb.write_index == 7) return 1;
  if (tb.block_index == 41 && tb.write_index == 0) return 5;
  if (tb.block_index == 54 && tb.write_index == 0) return 2;
  if (tb.block_index == 60 && tb.write_index == 12) return 3;
  return 0;
}

/* TRANSMITTER */
static uint8_t *sent_block(long number) { return tb.sent + (number % HISTORY) * tb.n * tb.n; }

static void transmit_block(void) {
  long number = tb.transmitted++;
  const cfec_code_t *code = tb.code;
  for (int i = 0; i < tb.n * code->payload_bits; i++) tb.payload[i] = next_random() & 1;
  cfec_encode_block(code, number ? sent_block(number - 1) : NULL, tb.payload,
                    sent_block(number));
}

/* SOFT BITS OF ONE BLOCK */
static void set_soft(int row, int column, int error, int reliable) {
  int index = row * tb.n + column;
  int magnitude;
  if (reliable) {
    magnitude = tb.rel_threshold ? tb.rel_threshold + below(4 - tb.rel_threshold) : 3;
  } else {
    magnitude = tb.rel_threshold ? below(tb.rel_threshold) : below(4);
  }
  int hard = sent_block(tb.transmitted - 1)[index] ^ error;
  tb.soft[index] = (uint8_t)((hard << 2) | magnitude);
}

static void flip_soft(int row, int column, int reliable) { set_soft(row, column, 1, reliable); }

/* Replay of a four-error row on the all-zero stream in a separate model, with
   the real reliability marks of the row's block and its predecessor. True when
   the predecessor leaves flagged only for a bank 0 flip while W0. */
static int completes_through_w0(int row, const int *columns) {
  int n = tb.n;
  size_t bits = (size_t)n * n;
  cfec_decoder_config_t config = {n, CFEC_COMMIT_BUDGET, tb.gate_enable};
  cfec_decoder_model_t *replay = cfec_decoder_new(&config);
  uint8_t *hard = calloc(bits, 1);
  uint8_t *reliable = calloc(bits, 1);
  uint8_t *marks = malloc(bits);
  int reached = 0;

  for (int block = 0; block < 12; block++) {
    memset(hard, 0, bits);
    memset(reliable, 0, bits);
    if (block == 1 || block == 2) {
      const uint8_t *soft = block == 1 ? tb.previous_soft : tb.soft;
      uint8_t *unused = malloc(bits);
      cfec_soft_to_marks(soft, (int)bits, tb.rel_threshold, unused, marks);
      memcpy(reliable, marks, bits);
      free(unused);
    }
    if (block == 2) {
      for (int i = 0; i < 4; i++) {
        hard[row * n + columns[i]] = 1;
        reliable[row * n + columns[i]] = tb.rel_threshold != 0;
      }
    }
    for (int w = 0; w < CFEC_WRITES_PER_BLOCK; w++) {
      cfec_row_write_t write = {.write_index = w,
                                .block_start = w == 0,
                                .user = block,
                                .hard = hard + w * tb.write_bits,
                                .reliable = reliable + w * tb.write_bits};
      cfec_decoder_write(replay, &write);
    }
    cfec_drained_block_t drained;
    while (cfec_decoder_pop(replay, &drained)) {
      if (drained.number == 1) reached = drained.reasons == CFEC_FLAG_W0_FLIP;
    }
  }
  free(hard);
  free(reliable);
  free(marks);
  cfec_decoder_free(replay);
  return reached;
}

/* Four reliable row errors whose syndrome decodes to two unreliable bits of
   the predecessor's column, placed where the decoder completes the row
   through W0 */
static void four_errors_in_row(int row) {
  const cfec_code_t *code = tb.code;
  int n = tb.n;
  int fallback[4] = {-1, -1, -1, -1};
  for (int attempt = 0; attempt < 20000; attempt++) {
    int columns[4];
    uint32_t syndrome = 0;
    int distinct = 1;
    for (int i = 0; i < 4; i++) {
      columns[i] = below(n);
      for (int j = 0; j < i; j++) distinct &= columns[j] != columns[i];
      syndrome ^= code->position_syndrome[n + columns[i]];
    }
    if (!distinct) continue;
    cfec_decision_t decision = cfec_decide(code, syndrome);
    if (decision.outcome != CFEC_DECIDE_FLIP || decision.count != 2) continue;
    if (decision.position[1] >= n) continue;
    if (fallback[0] < 0) memcpy(fallback, columns, sizeof(fallback));
    if (!completes_through_w0(row, columns)) continue;
    for (int i = 0; i < 4; i++) flip_soft(row, columns[i], 1);
    tb.w0_block = tb.block_index - 1;
    printf("four-error row placed at block %ld row %d after %d attempts\n", tb.block_index,
           row, attempt + 1);
    return;
  }
  fail("no four-error row placement completes through W0 at N=%d", n);
  if (fallback[0] >= 0) {
    for (int i = 0; i < 4; i++) flip_soft(row, fallback[i], 1);
  }
}

static void build_block(void) {
  int n = tb.n;
  block_plan_t *plan = &tb.plan;
  uint8_t *block = sent_block(tb.transmitted - 1);

  for (int row = 0; row < n; row++) {
    for (int column = 0; column < n; column++) {
      int error = plan->error_rate > 0.0 && uniform() < plan->error_rate;
      int reliable = error ? uniform() < plan->reliable_error : below(2);
      set_soft(row, column, error, reliable);
    }
  }
  if (plan->erase_all) memset(tb.soft, 0, (size_t)n * n);
  (void)block;

  int scale = n / 32;
  switch (plan->pattern) {
    case PATTERN_SINGLE:
      flip_soft(5, 40 * n / 128, 0);
      break;
    case PATTERN_THREE_ROW:
      flip_soft(3, 2 * scale, 0);
      flip_soft(3, 13 * scale, 0);
      flip_soft(3, 27 * scale, 0);
      break;
    case PATTERN_FOUR_W1:
      four_errors_in_row(7 * scale);
      break;
    case PATTERN_STALL3:
    case PATTERN_STALL4: {
      int size = plan->pattern == PATTERN_STALL3 ? 3 : 4;
      for (int i = 0; i < size; i++) {
        for (int j = 0; j < size; j++) flip_soft(4 * scale + 5 * i, 2 * scale + 7 * j, 0);
      }
      break;
    }
    case PATTERN_DIAGONAL:
      /* one error in the diagonal tile of every issue clock */
      for (int tile = 0; tile < CFEC_TILES; tile++) {
        int lanes = n / CFEC_TILES;
        flip_soft(tile * lanes + tile % lanes, tile * lanes + (tile + 1) % lanes, 0);
      }
      break;
    default:
      break;
  }
}

/* SETUP */
static int setup(int n, int seed, int test_case) {
  memset(&tb, 0, sizeof(tb));
  tb.test_case = test_case;
  tb.n = n;
  tb.rows = n / CFEC_WRITES_PER_BLOCK;
  tb.write_bits = tb.rows * n;
  tb.random = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed * 0x2545F4914F6CDD1Dull);
  if (!tb.random) tb.random = 1;
  for (int i = 0; i < 8; i++) next_random();

  tb.rel_threshold = 3;
  tb.gate_enable = tb.test_case != CASE_NO_GATE;
  if (tb.test_case == CASE_MARKS) tb.rel_threshold = 1 + below(3);
  tb.blocks = tb.test_case == CASE_RESET ? 80 : 60;
  if (n == 128) tb.blocks = tb.blocks / 2 + 8;
  if (tb.test_case == CASE_LONG) tb.blocks = n == 128 ? 120 : 400;

  cfec_decoder_config_t config = {n, CFEC_COMMIT_BUDGET, tb.gate_enable};
  tb.model = cfec_decoder_new(&config);
  if (!tb.model) {
    printf("ERROR: no decoder model for N=%d\n", n);
    return -1;
  }
  tb.code = cfec_decoder_code(tb.model);
  tb.sent = calloc((size_t)HISTORY * n * n, 1);
  tb.payload = malloc((size_t)n * tb.code->payload_bits);
  tb.soft = malloc((size_t)n * n);
  tb.previous_soft = calloc((size_t)n * n, 1);
  tb.w0_block = -1;
  tb.late_successor = -1;
  tb.flush_last = -1;
  tb.hard = malloc((size_t)tb.write_bits);
  tb.reliable = malloc((size_t)tb.write_bits);
  tb.latency = -1;
  tb.completed_number = -1;
  for (int i = 0; i < HISTORY; i++) {
    tb.shift_clock[i] = NO_CLOCK;
    tb.filled_number[i] = -1;
  }
  return 0;
}

static void release(void) {
  cfec_decoder_free(tb.model);
  free(tb.sent);
  free(tb.payload);
  free(tb.soft);
  free(tb.previous_soft);
  free(tb.hard);
  free(tb.reliable);
}

/* STREAM */
static below_missed_t *find_below_missed(long number) {
  for (int i = 0; i < tb.below_missed_count; i++) {
    below_missed_t *entry = &tb.below_missed[i];
    if (entry->number == number && entry->epoch == tb.resets) return entry;
  }
  return NULL;
}

static void mark_drained(long last) {
  for (int i = 0; i < tb.below_missed_count; i++) {
    below_missed_t *entry = &tb.below_missed[i];
    if (entry->epoch == tb.resets && entry->number <= last) entry->drained = 1;
  }
}

/* The six slots below the filling slot hold blocks of this epoch only where
   no flush left empty slots and no reset cleared them */
static void expect_below_missed(void) {
  tb.missed_frames++;
  for (int below = 1; below <= FRAME_BLOCKS; below++) {
    long number = tb.filling_number - below;
    int index = (int)(number % HISTORY);
    if (number < 0 || tb.filled_number[index] != number || tb.filled_epoch[index] != tb.resets) {
      continue;
    }
    if (tb.below_missed_count == MAX_BELOW_MISSED) {
      fail("more than %d blocks planned below missed frames", MAX_BELOW_MISSED);
      return;
    }
    below_missed_t *entry = &tb.below_missed[tb.below_missed_count++];
    memset(entry, 0, sizeof(*entry));
    entry->number = number;
    entry->epoch = tb.resets;
  }
}

static void start_flush(void) {
  const cfec_activity_t *activity = cfec_decoder_activity(tb.model);
  long before = activity->forced_shifts;
  cfec_decoder_flush(tb.model);
  long shifts = activity->forced_shifts - before;
  if (shifts > 0) mark_drained(tb.filling_number);

  /* The intervals of the forced shifts */
  tb.flush_last = tb.filling_number;
  for (long i = 0; i < shifts; i++) {
    long number = tb.next_number + 1 + i;
    tb.forced[number % HISTORY] = 1;
    tb.shift_clock[number % HISTORY] = NO_CLOCK;
  }
  tb.next_number += shifts;
  tb.drains_due += tb.epoch_completed;
  tb.epoch_completed = 0;
  tb.flushes++;
}

/* The next write into tb.write and tb.soft, with the clocks before it */
static void generate_write(int *gap, int *reset_clocks, int *flush) {
  *gap = plan_gap();
  *reset_clocks = plan_reset();
  *flush = 0;

  /* A reset restarts the receiver mid-block; the stream resumes at a block start */
  if (*reset_clocks && tb.write_index != 0) {
    tb.block_index++;
    tb.write_index = 0;
  }
  if (tb.write_index == 0) {
    memcpy(tb.previous_soft, tb.soft, (size_t)tb.n * tb.n);
    tb.plan = plan_block(tb.block_index);
    if (tb.plan.flush_gap > 0 && tb.block_index > 0) {
      *gap = tb.plan.flush_gap;
      *flush = 1;
      start_flush();
    }
    for (int i = 0; i < tb.plan.skip_before; i++) transmit_block();
    transmit_block();
    build_block();
    tb.filling_number = tb.next_number++;
    if ((tb.plan.erased_write >= 0 || tb.plan.erase_all) && tb.resets == 0 &&
        tb.filling_number < MAX_PLANNED) {
      tb.erased_planned[tb.filling_number] = 1;
      tb.erased_blocks++;
    }
  }

  int first_row = tb.write_index * tb.rows;
  cfec_soft_to_marks(tb.soft + first_row * tb.n, tb.write_bits, tb.rel_threshold, tb.hard,
                     tb.reliable);

  tb.write.write_index = tb.write_index;
  tb.write.block_start = tb.write_index == 0;
  tb.write.frame_start = tb.write_index == 0 && tb.block_index % 6 == 0;
  tb.write.erased = tb.write_index == tb.plan.erased_write || tb.plan.erase_all;
  tb.write.discontinuity = tb.write_index == 0 && tb.plan.discontinuity;
  tb.write.frame_missed = tb.write_index == 0 && tb.plan.frame_missed;
  tb.write.user = (int)(tb.transmitted - 1);
  tb.write.hard = tb.hard;
  tb.write.reliable = tb.reliable;
  tb.pending = 1;

  if (++tb.write_index == CFEC_WRITES_PER_BLOCK) {
    tb.write_index = 0;
    tb.block_index++;
  }
}

static void apply_write(void) {
  const cfec_activity_t *activity = cfec_decoder_activity(tb.model);
  if (!tb.pending) return;
  if (tb.write.write_index == CFEC_WRITES_PER_BLOCK - 1) {
    tb.nonzero_before_interval = activity->nonzero;
  }
  long late_before = activity->late_retire_nonzero;
  long flips_before = activity->flip_writes;
  if (tb.write.block_start) {
    tb.filled_number[tb.filling_number % HISTORY] = tb.filling_number;
    tb.filled_epoch[tb.filling_number % HISTORY] = tb.resets;
    if (tb.write.frame_missed) expect_below_missed();
  }
  cfec_decoder_write(tb.model, &tb.write);
  if (tb.write.write_index == CFEC_WRITES_PER_BLOCK - 1 && tb.resets == 0 &&
      tb.filling_number + 1 < MAX_INTERVALS) {
    tb.interval_flips[tb.filling_number + 1] = activity->flip_writes - flips_before;
  }
  tb.pending = 0;
  if (tb.write.write_index == CFEC_WRITES_PER_BLOCK - 1) {
    tb.epoch_completed++;
    tb.completed_number = tb.filling_number;
    mark_drained(tb.completed_number - FRAME_BLOCKS);
    /* The interval just run retires pair (j-6, j-5), j the block just completed */
    if (activity->late_retire_nonzero != late_before && tb.resets == 0) {
      tb.late_events++;
      tb.late_successor = tb.completed_number - 5;
      if (tb.test_case == CASE_LATE && tb.late_events == 1 && !searching) {
        printf("pair (%ld, %ld) made nonzero by a late crossing commit\n",
               tb.late_successor - 1, tb.late_successor);
      }
    }
  }
}

/* A stream whose model run shows a retirement made nonzero by a late
   crossing commit, early enough that both blocks of the pair leave */
static int find_late_seed(int n, int seed) {
  searching = 1;
  for (int attempt = 0; attempt < LATE_SEEDS; attempt++) {
    int candidate = seed + attempt * 7919;
    if (setup(n, candidate, CASE_LATE) < 0) return -1;
    while (tb.block_index < tb.blocks - 3 && !tb.late_events) {
      int gap;
      int reset_clocks;
      int flush;
      generate_write(&gap, &reset_clocks, &flush);
      apply_write();
    }
    int found = tb.late_events != 0;
    release();
    if (found) {
      searching = 0;
      return candidate;
    }
  }
  searching = 0;
  return -1;
}

/* DPI: SETUP */
int tb_start(int n, int seed, const char *name, int *rel_threshold, int *gate_enable) {
  int test_case = -1;
  for (int i = 0; i < (int)(sizeof(case_names) / sizeof(case_names[0])); i++) {
    if (!strcmp(name, case_names[i])) test_case = i;
  }
  if (test_case < 0) {
    printf("ERROR: unknown case %s\n", name);
    return -1;
  }

  int stream_seed = seed;
  if (test_case == CASE_LATE) {
    stream_seed = find_late_seed(n, seed);
    if (stream_seed < 0) {
      printf("ERROR: no stream in %d seeds retires a pair made nonzero by a late commit\n",
             LATE_SEEDS);
      return -1;
    }
  }
  if (setup(n, stream_seed, test_case) < 0) return -1;

  *rel_threshold = tb.rel_threshold;
  *gate_enable = tb.gate_enable;
  printf("decoder test: case %s, N=%d, seed %d, %d blocks, REL_THR %d, GATE_EN %d\n", name, n,
         stream_seed, tb.blocks, tb.rel_threshold, tb.gate_enable);
  return tb.blocks;
}

/* DPI: NEXT WRITE */
static void put_bits(svBitVecVal *vector, int index, int value) {
  if (value) {
    vector[index / 32] |= 1u << (index % 32);
  } else {
    vector[index / 32] &= ~(1u << (index % 32));
  }
}

static int get_bit(const svBitVecVal *vector, int index) {
  return (vector[index / 32] >> (index % 32)) & 1;
}

/* The decoder only carries the core count of a block to its descriptor, so
   the stimulus alternates it every two blocks to show a mixed-up descriptor */
static int three_core_of(int user) { return (user >> 1) & 1; }

int tb_next_write(int *gap, int *reset_clocks, int *flush, svBitVecVal *soft, int *write_index,
                  int *block_start, int *frame_start, int *erased, int *discontinuity,
                  int *frame_missed, int *three_core) {
  if (tb.block_index >= tb.blocks) return 0;

  generate_write(gap, reset_clocks, flush);

  int first_row = tb.write.write_index * tb.rows;
  for (int i = 0; i < tb.write_bits; i++) {
    uint8_t value = tb.soft[first_row * tb.n + i];
    for (int b = 0; b < 3; b++) put_bits(soft, 3 * i + b, (value >> b) & 1);
  }
  *write_index = tb.write.write_index;
  *block_start = tb.write.block_start;
  *frame_start = tb.write.frame_start;
  *erased = tb.write.erased;
  *discontinuity = tb.write.discontinuity;
  *frame_missed = tb.write.frame_missed;
  *three_core = three_core_of(tb.write.user);
  return 1;
}

/* The write is driven in this clock */
void tb_write_applied(void) { apply_write(); }

/* The completing write of the latest completed block is sampled in this clock */
void tb_flip_writes(int clock, int count) {
  if (tb.resets || tb.flip_clocks == MAX_FLIP_CLOCKS) return;
  tb.flip_clock[tb.flip_clocks] = clock;
  tb.flip_count[tb.flip_clocks++] = count;
}

void tb_completed(int clock) {
  long next = tb.completed_number + 1;
  if (tb.resets == 0 && next < MAX_INTERVALS) tb.interval_shift[next] = clock + 1;
  tb.shift_clock[next % HISTORY] = clock + 1;
  tb.forced[next % HISTORY] = 0;
}

void tb_reset(void) {
  if (tb.block_index == 0 && tb.write_index == 0) return;
  /* Blocks whose drain the reset cut off are lost, at most the two in flight */
  int lost = cfec_decoder_pending(tb.model) + tb.have_expected;
  if (lost > 2) fail("%d drained blocks of the model had not left the design at reset", lost);

  /* Blocks below a missed frame whose drain the reset cut off */
  below_missed_t *cut = tb.have_expected ? find_below_missed(tb.expected.number) : NULL;
  if (cut) cut->lost = 1;
  cfec_drained_block_t waiting;
  while (cfec_decoder_pop(tb.model, &waiting)) {
    cut = find_below_missed(waiting.number);
    if (cut) cut->lost = 1;
  }

  if (tb.epoch_completed > 6) tb.drains_due += tb.epoch_completed - 6 - lost;
  if (tb.have_expected) tb.compared_blocks--;
  tb.epoch_completed = 0;
  cfec_decoder_reset(tb.model);
  tb.have_expected = 0;
  tb.next_group = 0;
  tb.resets++;
  /* The write waiting to be driven starts block 0 of the new epoch */
  tb.filling_number = 0;
  tb.next_number = tb.pending && tb.write.block_start ? 1 : 0;
  tb.completed_number = -1;
  for (int i = 0; i < HISTORY; i++) tb.shift_clock[i] = NO_CLOCK;
}

/* DPI: CHECKS */
void tb_block(int flagged, int frame_start, int three_core) {
  if (tb.have_expected && tb.next_group != 0) {
    fail("block %ld descriptor after %d of its row groups", tb.expected.number, tb.next_group);
  }
  tb.rtl_blocks++;
  tb.rtl_flagged += flagged != 0;
  if (!cfec_decoder_pop(tb.model, &tb.expected)) {
    tb.have_expected = 0;
    fail("descriptor with no block expected (flagged %d, frame start %d), %ld blocks filled",
         flagged, frame_start, tb.epoch_completed);
    return;
  }
  tb.have_expected = 1;
  tb.next_group = 0;
  tb.compared_blocks++;
  for (int i = 0; i < REASONS; i++) tb.reason_count[i] += (tb.expected.reasons >> i) & 1;
  /* The single error and the three-error row must be corrected */
  if (tb.test_case == CASE_REVIEW && tb.expected.flagged &&
      ((tb.expected.number >= 9 && tb.expected.number <= 11) ||
       (tb.expected.number >= 17 && tb.expected.number <= 19))) {
    fail("block %ld of a correctable review pattern is flagged (reasons 0x%x)",
         tb.expected.number, tb.expected.reasons);
  }
  if (tb.expected.number == tb.flush_last && tb.flushes > 0) {
    tb.flagged_before_gap += flagged != 0;
    if (!flagged) fail("block %ld before a flush gap is not flagged", tb.expected.number);
    if (!(tb.expected.reasons & CFEC_FLAG_NEXT_START)) {
      fail("block %ld before a flush gap has no successor start mark in the model",
           tb.expected.number);
    }
  }
  if (tb.late_successor >= 0 && (tb.expected.number == tb.late_successor ||
                                 tb.expected.number == tb.late_successor - 1)) {
    int reason = tb.expected.number == tb.late_successor ? CFEC_FLAG_ROW_PAIR
                                                         : CFEC_FLAG_COLUMN_PAIR;
    if (!flagged || !(tb.expected.reasons & reason)) {
      fail("block %ld of a pair made nonzero by a late commit: flagged %d, model reasons 0x%x",
           tb.expected.number, flagged, tb.expected.reasons);
    }
    if (tb.expected.number == tb.late_successor) tb.late_seen = 1;
  }
  if (tb.expected.number == tb.w0_block && tb.resets == 0) {
    tb.w0_seen = tb.expected.reasons == CFEC_FLAG_W0_FLIP;
  }
  /* An erasure mark on any write flags the block */
  if (tb.resets == 0 && tb.expected.number < MAX_PLANNED &&
      tb.erased_planned[tb.expected.number]) {
    tb.erased_checked++;
    if (!flagged) fail("block %ld carried an erased write and is not flagged", tb.expected.number);
    if (!(tb.expected.reasons & CFEC_FLAG_ERASED)) {
      fail("block %ld carried an erased write and the model has no erasure reason",
           tb.expected.number);
    }
  }
  /* A block below the first write of a missed frame is flagged */
  below_missed_t *below = find_below_missed(tb.expected.number);
  if (below) {
    below->checked = 1;
    tb.below_missed_checked++;
    tb.below_missed_alone += tb.expected.reasons == CFEC_FLAG_BEFORE_MISSED;
    printf("block %ld below a missed frame: flagged %d, model reasons 0x%x\n",
           tb.expected.number, flagged, tb.expected.reasons);
    if (!flagged) fail("block %ld below a missed frame is not flagged", tb.expected.number);
    if (!(tb.expected.reasons & CFEC_FLAG_BEFORE_MISSED)) {
      fail("block %ld below a missed frame has no missed-frame reason in the model",
           tb.expected.number);
    }
  } else if (tb.expected.reasons & CFEC_FLAG_BEFORE_MISSED) {
    fail("block %ld has the missed-frame reason in the model and is below no planned missed "
         "frame", tb.expected.number);
  }
  if (flagged != tb.expected.flagged) {
    fail("block %ld flagged %d, expected %d", tb.expected.number, flagged,
         tb.expected.flagged);
    printf("       flag reasons of the model: 0x%x\n", tb.expected.reasons);
  }
  if (frame_start != tb.expected.frame_start) {
    fail("block %ld frame start %d, expected %d", tb.expected.number, frame_start,
         tb.expected.frame_start);
  }
  if (three_core != three_core_of(tb.expected.user)) {
    fail("block %ld three-core flag %d, expected %d", tb.expected.number, three_core,
         three_core_of(tb.expected.user));
  }
}

/* Clocks from the shift that starts a block's drain interval to its last row
   are the same for every block. A forced shift may come early but never
   late, so those intervals give a bound. */
static void check_drain_time(long number, int clock) {
  long interval = number + 7;
  long shift = tb.shift_clock[interval % HISTORY];
  if (tb.forced[interval % HISTORY]) {
    long first = tb.shift_clock[(tb.flush_last + 1) % HISTORY];
    if (tb.latency < 0 || first == NO_CLOCK) {
      fail("block %ld left through a flush with no steady drain time to compare", number);
      return;
    }
    long bound = first + CFEC_ISSUE_SLOTS * (interval - tb.flush_last - 1) + tb.latency;
    tb.drain_checks++;
    if (clock > bound) {
      fail("block %ld left at clock %d through a flush, later than clock %ld of the steady "
           "cadence", number, clock, bound);
    }
    return;
  }
  if (shift == NO_CLOCK) {
    fail("block %ld left before the shift of its drain interval was seen", number);
    return;
  }
  if (tb.latency < 0) {
    tb.latency = clock - shift;
    printf("drain latency %ld clocks from the shift\n", tb.latency);
  } else if (clock - shift != tb.latency) {
    fail("block %ld drain latency %ld clocks, earlier %ld", number, clock - shift, tb.latency);
  }
}

void tb_drain(int clock, int row_group, const svBitVecVal *bits, const svBitVecVal *flips) {
  int n = tb.n;
  if (!tb.have_expected) {
    fail("drain row group %d with no block expected, %ld blocks filled", row_group,
         tb.epoch_completed);
    return;
  }
  if (row_group != tb.next_group) {
    fail("block %ld row group %d, expected %d", tb.expected.number, row_group, tb.next_group);
  }

  long bit_errors = 0;
  long flip_errors = 0;
  long payload_errors = 0;
  const uint8_t *sent = sent_block(tb.expected.user);
  for (int i = 0; i < tb.write_bits; i++) {
    int index = row_group * tb.write_bits + i;
    int bit = get_bit(bits, i);
    bit_errors += bit != tb.expected.bits[index];
    flip_errors += get_bit(flips, i) != tb.expected.flips[index];
    if (!tb.expected.flagged && bit != sent[index]) payload_errors++;
  }
  if (bit_errors || flip_errors) {
    fail("block %ld row group %d: %ld bits differ from the model", tb.expected.number,
         row_group, bit_errors);
    if (flip_errors) printf("       %ld flip marks differ\n", flip_errors);
  }
  if (payload_errors) {
    fail("unflagged block %ld row group %d: %ld bits differ from the transmitted block",
         tb.expected.number, row_group, payload_errors);
  }

  tb.next_group = row_group + 1;
  if (tb.next_group == CFEC_WRITES_PER_BLOCK) {
    check_drain_time(tb.expected.number, clock);
    if (!tb.expected.flagged) tb.unflagged_checked++;
    tb.have_expected = 0;
    tb.next_group = 0;
  }
  (void)n;
}

/* Shown only a few times, so that data errors still show */
void tb_protocol_error(int block_valid, int drain_valid, int row_group) {
  if (++tb.protocol_errors <= 3) {
    printf("ERROR: block valid %d in a clock with drain valid %d and row group %d\n", block_valid,
           drain_valid, row_group);
  }
}

/* Intervals whose flip writes differ, at the design's output lag that
   matches the most intervals */
static void show_flip_intervals(void) {
  long last = tb.completed_number + 1;
  if (last >= MAX_INTERVALS) last = MAX_INTERVALS - 1;
  int best_lag = 0;
  long best_matches = -1;
  for (int lag = 0; lag < FLIP_LAGS; lag++) {
    long matches = 0;
    for (long m = 1; m <= last; m++) {
      long design = 0;
      long first = tb.interval_shift[m] + lag;
      for (int i = 0; i < tb.flip_clocks; i++) {
        if (tb.flip_clock[i] >= first && tb.flip_clock[i] < first + CFEC_ISSUE_SLOTS) {
          design += tb.flip_count[i];
        }
      }
      matches += design == tb.interval_flips[m];
    }
    if (matches > best_matches) {
      best_matches = matches;
      best_lag = lag;
    }
  }
  int shown = 0;
  for (long m = 1; m <= last && shown < 8; m++) {
    long design = 0;
    long first = tb.interval_shift[m] + best_lag;
    for (int i = 0; i < tb.flip_clocks; i++) {
      if (tb.flip_clock[i] >= first && tb.flip_clock[i] < first + CFEC_ISSUE_SLOTS) {
        design += tb.flip_count[i];
      }
    }
    if (design != tb.interval_flips[m]) {
      printf("       interval %ld (shift at clock %ld): %ld flip writes by the design, %ld by the "
             "model\n", m, tb.interval_shift[m], design, tb.interval_flips[m]);
      shown++;
    }
  }
  printf("       flip writes compared per interval at an output lag of %d clocks\n", best_lag);
}

int tb_finish(int drain_starts, int64_t engine_decodes, int64_t flip_writes) {
  const cfec_activity_t *activity = cfec_decoder_activity(tb.model);
  int waiting = cfec_decoder_pending(tb.model);
  if (waiting) fail("%d drained blocks of the model never left the design", waiting);
  if (tb.have_expected) {
    fail("block %ld stopped after %d row groups", tb.expected.number, tb.next_group);
  }
  if (tb.resets == 0 && drain_starts != tb.rtl_blocks) {
    fail("%d drain starts for %ld blocks", drain_starts, tb.rtl_blocks);
  }
  if (tb.w0_block >= 0 && !tb.w0_seen) {
    fail("block %ld did not leave W0 flagged by the W0 rule alone", tb.w0_block);
  }
  /* Activity counts of the design against the model, for target 3. The design
     may count a decode at a later pipeline stage, and the pipeline stops with
     the last interval, so only that interval's reads may be missing. */
  if (tb.resets == 0 &&
      (engine_decodes > activity->nonzero || engine_decodes < tb.nonzero_before_interval)) {
    fail("%lld nonzero decodes counted by the design, %ld by the model (%ld before the last "
         "interval)",
         (long long)engine_decodes, activity->nonzero, tb.nonzero_before_interval);
  }
  if (tb.resets == 0 && flip_writes != activity->flip_writes) {
    fail("%lld flip writes counted by the design, %ld by the model", (long long)flip_writes,
         activity->flip_writes);
    if (tb.flushes == 0) show_flip_intervals();
  }
  if (tb.test_case == CASE_NOISELESS && tb.rtl_flagged > 1) {
    fail("%ld flagged blocks in a noiseless run, only block 0 may be", tb.rtl_flagged);
  }
  if (tb.test_case == CASE_LATE && !tb.late_seen) {
    fail("the pair made nonzero by a late commit did not leave (%ld events in the model)",
         tb.late_events);
  }
  if (tb.test_case == CASE_FLUSH) {
    if (tb.flushes != 2 || tb.flagged_before_gap != tb.flushes) {
      fail("%ld flushes, %ld blocks before a gap left flagged", tb.flushes,
           tb.flagged_before_gap);
    }
    if (tb.drain_checks != 6 * tb.flushes) {
      fail("%ld blocks left through forced shifts, expected %ld", tb.drain_checks,
           6 * tb.flushes);
    }
  }
  if (tb.test_case == CASE_ERASURE) {
    if (tb.erased_checked != tb.erased_blocks) {
      fail("%ld of %ld blocks with an erased write left the design", tb.erased_checked,
           tb.erased_blocks);
    }
    if (tb.rtl_flagged != 1 + tb.erased_checked) {
      fail("%ld flagged blocks, expected block 0 and the %ld erased ones", tb.rtl_flagged,
           tb.erased_checked);
    }
  }
  if (tb.missed_frames > 0) {
    for (int i = 0; i < tb.below_missed_count; i++) {
      const below_missed_t *entry = &tb.below_missed[i];
      if (entry->drained && !entry->lost && !entry->checked) {
        fail("block %ld below a missed frame was drained by the model and never left",
             entry->number);
      }
    }
    if (tb.below_missed_alone == 0) {
      fail("no block left flagged by the missed-frame rule alone (%ld below missed frames)",
           tb.below_missed_checked);
    }
  }
  long due = tb.drains_due + (tb.epoch_completed > 6 ? tb.epoch_completed - 6 : 0);
  if (tb.compared_blocks != due) {
    fail("%ld blocks left the design, %ld expected", tb.compared_blocks, due);
  }

  if (tb.protocol_errors) {
    fail("%ld clocks where block valid and the first row group disagree", tb.protocol_errors);
  }
  printf("blocks compared %ld, flagged %ld, unflagged checked against the payload %ld\n",
         tb.compared_blocks, tb.rtl_flagged, tb.unflagged_checked);
  printf("flag reasons: row pair %ld, column pair %ld, W0 flip %ld, erased %ld, start %ld, "
         "next start %ld, before missed %ld\n",
         tb.reason_count[0], tb.reason_count[1], tb.reason_count[2], tb.reason_count[3],
         tb.reason_count[4], tb.reason_count[5], tb.reason_count[6]);
  if (tb.missed_frames > 0) {
    printf("missed frames %ld, blocks below them %d, left %ld, flagged by that rule alone %ld\n",
           tb.missed_frames, tb.below_missed_count, tb.below_missed_checked,
           tb.below_missed_alone);
  }
  printf("model: nonzero decodes %ld, commits %ld, flips %ld, stale %ld (late %ld), budget %ld, "
         "same-slot %ld, retired nonzero %ld (late %ld), forced shifts %ld\n",
         activity->nonzero, activity->commits, activity->flip_writes, activity->stale_drops,
         activity->late_stale_drops, activity->budget_drops, activity->same_slot_drops,
         activity->retire_nonzero, activity->late_retire_nonzero, activity->forced_shifts);
  printf("%s: %ld errors\n", tb.errors ? "FAIL" : "PASS", tb.errors);
  return (int)tb.errors;
}
