/* Threshold sweep of the window decoder model over QPSK and AWGN. */
#include <math.h>
#include <pthread.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfec_decoder_model.h"

#define TARGET_BER 1e-5
#define QPSK_AMPLITUDE 64.0
#define RELIABLE_LLR 16.0
#define SKIPPED_BLOCKS 8
#define MAX_POINTS 64
#define MAX_CONFIGS 14
#define BATCHES 20 /* jackknife groups of consecutive blocks */

/* RANDOM NUMBERS */
typedef struct random_state {
  uint64_t s[4];
} random_state_t;

static uint64_t rotate(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t next_random(random_state_t *state) {
  uint64_t *s = state->s;
  uint64_t result = rotate(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotate(s[3], 45);
  return result;
}

static void seed_random(random_state_t *state, uint64_t seed) {
  for (int i = 0; i < 4; i++) {
    seed += 0x9E3779B97F4A7C15ull;
    uint64_t z = seed;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    state->s[i] = z ^ (z >> 31);
  }
}

static double uniform(random_state_t *state) {
  return ((next_random(state) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

/* Marsaglia polar method, one spare kept */
static double gaussian(random_state_t *state, int *has_spare, double *spare) {
  if (*has_spare) {
    *has_spare = 0;
    return *spare;
  }
  double u, v, s;
  do {
    u = 2.0 * uniform(state) - 1.0;
    v = 2.0 * uniform(state) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  double factor = sqrt(-2.0 * log(s) / s);
  *spare = v * factor;
  *has_spare = 1;
  return u * factor;
}

/* SETTINGS */
typedef struct sweep_config {
  const char *name;
  int double_precision;
  int commit_budget;
  int rel_threshold;    /* quantized mode, 0 disables the marks */
  double reliable_llr;  /* double mode, 0 disables the marks */
} sweep_config_t;

typedef struct sweep_point {
  int config;
  double esn0_db;
  long blocks;
  uint64_t seed;
  /* results */
  long raw_errors;
  long coded_bits;
  long errors;
  long payload_bits;
  long wrong_blocks;
  long bursts; /* runs of consecutive wrong blocks */
  long batch_errors[BATCHES];
  long batch_bits[BATCHES];
  long flagged;
  long drained;
  long unflagged_wrong;
  cfec_activity_t activity;
} sweep_point_t;

static int block_side = 128;
static sweep_config_t configs[MAX_CONFIGS];
static int config_count;
static sweep_point_t *tasks;
static int task_count;
static int task_next;
static pthread_mutex_t task_lock = PTHREAD_MUTEX_INITIALIZER;

/* ONE POINT */
static void run_point(sweep_point_t *point) {
  const sweep_config_t *config = &configs[point->config];
  cfec_decoder_config_t decoder_config = {block_side, config->commit_budget, 1};
  cfec_decoder_model_t *model = cfec_decoder_new(&decoder_config);
  const cfec_code_t *code = cfec_decoder_code(model);
  int n = block_side;
  int rows = n / CFEC_WRITES_PER_BLOCK;
  size_t block_bits = (size_t)n * n;
  int history = 16;

  uint8_t *sent = calloc(block_bits * history, 1);
  uint8_t *payload = malloc((size_t)n * code->payload_bits);
  uint8_t *sent_payload = malloc((size_t)n * code->payload_bits);
  uint8_t *drained_payload = malloc((size_t)n * code->payload_bits);
  uint8_t *hard = malloc((size_t)rows * n);
  uint8_t *reliable = malloc((size_t)rows * n);

  random_state_t random;
  seed_random(&random, point->seed);
  int has_spare = 0;
  double spare = 0.0;

  /* Es = 2 A^2 and sigma^2 = N0 / 2 per real dimension */
  double esn0 = pow(10.0, point->esn0_db / 10.0);
  double variance = QPSK_AMPLITUDE * QPSK_AMPLITUDE / esn0;
  double sigma = sqrt(variance);
  long effective = lround(variance);
  if (effective > 65535) effective = 65535;
  int u1 = (int)(effective >> 5);
  int u2 = (int)(effective >> 4);
  int u3 = (int)(effective >> 3);

  long last_wrong = -2;

  /* Run a few blocks past the count so the last counted ones drain */
  for (long b = 0; b < point->blocks + 8; b++) {
    uint8_t *block = sent + (b % history) * block_bits;
    uint8_t *previous = b ? sent + ((b - 1) % history) * block_bits : NULL;
    for (int i = 0; i < n * code->payload_bits; i++) payload[i] = next_random(&random) & 1;
    cfec_encode_block(code, previous, payload, block);

    for (int w = 0; w < CFEC_WRITES_PER_BLOCK; w++) {
      for (int i = 0; i < rows * n; i++) {
        int bit = block[w * rows * n + i];
        double y = QPSK_AMPLITUDE * (bit ? -1.0 : 1.0) + sigma * gaussian(&random, &has_spare,
                                                                           &spare);
        if (config->double_precision) {
          hard[i] = y < 0.0;
          reliable[i] = config->reliable_llr > 0.0 &&
                        fabs(128.0 * y / variance) >= config->reliable_llr;
        } else {
          long sample = lround(y);
          if (sample > 127) sample = 127;
          if (sample < -128) sample = -128;
          int amplitude = (int)labs(sample);
          int magnitude = (amplitude >= u1) + (amplitude >= u2) + (amplitude >= u3);
          hard[i] = sample < 0;
          reliable[i] = config->rel_threshold != 0 && magnitude >= config->rel_threshold;
        }
        if (b >= SKIPPED_BLOCKS && b < point->blocks) {
          point->raw_errors += hard[i] != bit;
          point->coded_bits++;
        }
      }
      cfec_row_write_t write = {.write_index = w,
                                .block_start = w == 0,
                                .frame_start = w == 0 && b % 6 == 0,
                                .hard = hard,
                                .reliable = reliable};
      cfec_decoder_write(model, &write);

      cfec_drained_block_t drained;
      while (cfec_decoder_pop(model, &drained)) {
        if (drained.number < SKIPPED_BLOCKS || drained.number >= point->blocks) continue;
        cfec_block_payload(code, sent + (drained.number % history) * block_bits, sent_payload);
        cfec_block_payload(code, drained.bits, drained_payload);
        long wrong = 0;
        for (int i = 0; i < n * code->payload_bits; i++) {
          wrong += sent_payload[i] != drained_payload[i];
        }
        int batch = (int)((drained.number - SKIPPED_BLOCKS) * BATCHES /
                          (point->blocks - SKIPPED_BLOCKS));
        point->errors += wrong;
        point->payload_bits += n * code->payload_bits;
        point->batch_errors[batch] += wrong;
        point->batch_bits[batch] += n * code->payload_bits;
        if (wrong) {
          point->wrong_blocks++;
          point->bursts += drained.number != last_wrong + 1;
          last_wrong = drained.number;
        }
        point->drained++;
        point->flagged += drained.flagged;
        point->unflagged_wrong += !drained.flagged && wrong;
      }
    }
    if (b == SKIPPED_BLOCKS - 1) cfec_decoder_clear_activity(model);
  }
  point->activity = *cfec_decoder_activity(model);

  free(sent);
  free(payload);
  free(sent_payload);
  free(drained_payload);
  free(hard);
  free(reliable);
  cfec_decoder_free(model);
}

static void *worker(void *unused) {
  (void)unused;
  for (;;) {
    pthread_mutex_lock(&task_lock);
    int index = task_next++;
    pthread_mutex_unlock(&task_lock);
    if (index >= task_count) return NULL;
    run_point(&tasks[index]);
  }
}

static void run_tasks(sweep_point_t *list, int count, int threads) {
  pthread_t thread[16];
  tasks = list;
  task_count = count;
  task_next = 0;
  for (int i = 0; i < threads; i++) pthread_create(&thread[i], NULL, worker, NULL);
  for (int i = 0; i < threads; i++) pthread_join(thread[i], NULL);
}

/* THRESHOLD */
static double point_ber(const sweep_point_t *point) {
  return point->payload_bits ? (double)point->errors / point->payload_bits : 1.0;
}

/* Counts of a point with one batch left out, or all of them when excluded is -1 */
static void point_counts(const sweep_point_t *point, int excluded, double *errors,
                         double *bits) {
  *errors = point->errors;
  *bits = point->payload_bits;
  if (excluded >= 0) {
    *errors -= point->batch_errors[excluded];
    *bits -= point->batch_bits[excluded];
  }
}

/* Es/N0 at which the BER first falls to the target, interpolated in log BER.
   A point without errors stands in at half an error, and is reported so. */
static double find_threshold(const sweep_point_t *points, int count, int excluded,
                             int *zero_bound) {
  *zero_bound = 0;
  for (int i = 1; i < count; i++) {
    double above_errors, above_bits, below_errors, below_bits;
    point_counts(&points[i - 1], excluded, &above_errors, &above_bits);
    point_counts(&points[i], excluded, &below_errors, &below_bits);
    double above = above_bits > 0 ? above_errors / above_bits : 1.0;
    double below = below_bits > 0 ? below_errors / below_bits : 1.0;
    if (above >= TARGET_BER && below < TARGET_BER) {
      if (below_errors == 0) {
        below = 0.5 / below_bits;
        *zero_bound = 1;
      }
      double fraction = (log10(above) - log10(TARGET_BER)) / (log10(above) - log10(below));
      return points[i - 1].esn0_db + fraction * (points[i].esn0_db - points[i - 1].esn0_db);
    }
  }
  return NAN;
}

/* Jackknife over the batches of a threshold, or of a threshold minus another.
   Batch k holds the same block numbers at every point, and a configuration
   sees the same noise as any other at the same Es/N0, so a difference keeps
   its pairing when a batch is left out. */
static double jackknife_error(const sweep_point_t *points, int count,
                              const sweep_point_t *reference, int reference_count) {
  double value[BATCHES];
  double sum = 0.0;
  int zero_bound;
  for (int k = 0; k < BATCHES; k++) {
    value[k] = find_threshold(points, count, k, &zero_bound);
    if (reference) value[k] -= find_threshold(reference, reference_count, k, &zero_bound);
    if (isnan(value[k])) return NAN;
    sum += value[k];
  }
  double mean = sum / BATCHES;
  double squares = 0.0;
  for (int k = 0; k < BATCHES; k++) squares += (value[k] - mean) * (value[k] - mean);
  return sqrt((BATCHES - 1.0) / BATCHES * squares);
}

/* Points on multiples of the step, seeded by their Es/N0 */
static int fill_grid(sweep_point_t *list, int config, double start, double stop, double step,
                     long blocks, uint64_t seed, uint64_t config_stride) {
  int count = 0;
  for (double esn0 = start; esn0 <= stop + 1e-9 && count < MAX_POINTS; esn0 += step) {
    sweep_point_t *point = &list[count];
    memset(point, 0, sizeof(*point));
    point->config = config;
    point->esn0_db = round(esn0 / step) * step;
    point->blocks = blocks;
    point->seed = seed + (uint64_t)config * config_stride + (uint64_t)lround(esn0 / step) * 7919u;
    count++;
  }
  return count;
}

/* RESULTS */
static const int budgets[4] = {2, 4, 8, 16};

/* Indexes of P = 2, 4, 8, 16 and unlimited, in that order */
static void report_budget(FILE *report, const char *label, const int *index,
                          const double *threshold, sweep_point_t fine[][MAX_POINTS],
                          const int *fine_count) {
  int unlimited = index[4];
  int chosen = 0;
  fprintf(report, "  %s, unlimited %.3f dB\n", label, threshold[unlimited]);
  for (int i = 0; i < 4; i++) {
    int c = index[i];
    if (!fine_count[c]) continue;
    double difference = threshold[c] - threshold[unlimited];
    double error = jackknife_error(fine[c], fine_count[c], fine[unlimited], fine_count[unlimited]);
    fprintf(report, "    P=%-2d %+.4f dB, standard error %.4f dB, 95%% interval %+.4f to %+.4f dB",
            budgets[i], difference, error, difference - 1.96 * error, difference + 1.96 * error);
    if (error > 0.0) fprintf(report, ", limit at %+.1f standard errors", (0.05 - difference) / error);
    fprintf(report, "\n");
    if (!chosen && difference <= 0.05) chosen = budgets[i];
  }
  if (chosen) {
    fprintf(report, "    smallest P run within 0.05 dB: %d\n", chosen);
  } else {
    fprintf(report, "    no P run is within 0.05 dB\n");
  }
}

static void usage(const char *program) {
  fprintf(stderr,
          "usage: %s [-n N] [-t threads] [-c coarse_blocks] [-f fine_blocks] [-s seed_set]\n"
          "       [-g start,stop] [-k configuration,...] [-o report]\n",
          program);
}

int main(int argc, char **argv) {
  int threads = 4;
  long coarse_blocks = 600;
  long fine_blocks = 3000;
  double coarse_start = 5.5;
  double coarse_stop = 12.0;
  double coarse_step = 0.25;
  double fine_step = 0.05;
  double grid_start = 0.0;
  double grid_stop = 0.0;
  uint64_t seed_set = 0;
  const char *selection = NULL;
  const char *report_name = "build/sweep/sweep_report.txt";

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-n") && i + 1 < argc) {
      block_side = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-t") && i + 1 < argc) {
      threads = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-c") && i + 1 < argc) {
      coarse_blocks = atol(argv[++i]);
    } else if (!strcmp(argv[i], "-f") && i + 1 < argc) {
      fine_blocks = atol(argv[++i]);
    } else if (!strcmp(argv[i], "-s") && i + 1 < argc) {
      seed_set = strtoull(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "-g") && i + 1 < argc) {
      if (sscanf(argv[++i], "%lf,%lf", &grid_start, &grid_stop) != 2 ||
          grid_stop < grid_start) {
        usage(argv[0]);
        return 2;
      }
    } else if (!strcmp(argv[i], "-k") && i + 1 < argc) {
      selection = argv[++i];
    } else if (!strcmp(argv[i], "-o") && i + 1 < argc) {
      report_name = argv[++i];
    } else {
      usage(argv[0]);
      return 2;
    }
  }
  if (threads < 1 || threads > 16) threads = 4;
  if (fine_blocks < SKIPPED_BLOCKS + BATCHES || coarse_blocks <= SKIPPED_BLOCKS) {
    fprintf(stderr, "need more than %d coarse and at least %d fine blocks a point\n",
            SKIPPED_BLOCKS, SKIPPED_BLOCKS + BATCHES);
    return 2;
  }
  uint64_t seed_offset = seed_set << 32;
  int fixed_grid = grid_stop > 0.0;

  /* Configurations */
  /* Target 2 at the RTL's budget and the choice of P, then the same schedule
     without marks and with marks at other LLRs */
  configs[config_count++] = (sweep_config_t){"quantized P=8", 0, CFEC_COMMIT_BUDGET, 3, 0.0};
  configs[config_count++] = (sweep_config_t){"double P=8", 1, CFEC_COMMIT_BUDGET, 0, RELIABLE_LLR};
  configs[config_count++] = (sweep_config_t){"quantized P=2", 0, 2, 3, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized P=4", 0, 4, 3, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized unlimited", 0, 0, 3, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized P=2 no marks", 0, 2, 0, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized P=4 no marks", 0, 4, 0, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized P=8 no marks", 0, 8, 0, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized unlimited no marks", 0, 0, 0, 0.0};
  configs[config_count++] =
      (sweep_config_t){"double P=8 marks at LLR 12", 1, CFEC_COMMIT_BUDGET, 0, 12.0};
  configs[config_count++] =
      (sweep_config_t){"double P=8 marks at LLR 24", 1, CFEC_COMMIT_BUDGET, 0, 24.0};
  configs[config_count++] = (sweep_config_t){"quantized P=16", 0, 16, 3, 0.0};
  configs[config_count++] = (sweep_config_t){"quantized P=16 no marks", 0, 16, 0, 0.0};

  /* Selected configurations */
  int selected[MAX_CONFIGS];
  for (int c = 0; c < config_count; c++) selected[c] = selection == NULL;
  for (const char *cursor = selection; cursor && *cursor;) {
    char *end;
    long c = strtol(cursor, &end, 10);
    if (end == cursor || c < 0 || c >= config_count) {
      usage(argv[0]);
      return 2;
    }
    selected[c] = 1;
    cursor = *end == ',' ? end + 1 : end;
  }

  FILE *report = fopen(report_name, "w");
  if (!report) {
    fprintf(stderr, "cannot write %s\n", report_name);
    return 1;
  }

  /* Coarse grid brackets each threshold */
  static sweep_point_t coarse[MAX_CONFIGS][MAX_POINTS];
  static sweep_point_t fine[MAX_CONFIGS][MAX_POINTS];
  int coarse_count[MAX_CONFIGS] = {0};
  int fine_count[MAX_CONFIGS] = {0};
  static sweep_point_t all[MAX_CONFIGS * MAX_POINTS];
  int total = 0;

  for (int c = 0; c < config_count; c++) {
    if (!selected[c] || fixed_grid) continue;
    coarse_count[c] = fill_grid(coarse[c], c, coarse_start, coarse_stop, coarse_step,
                                coarse_blocks, 1000 + seed_offset, 1000003u);
    memcpy(all + total, coarse[c], sizeof(sweep_point_t) * coarse_count[c]);
    total += coarse_count[c];
  }
  run_tasks(all, total, threads);
  total = 0;
  for (int c = 0; c < config_count; c++) {
    memcpy(coarse[c], all + total, sizeof(sweep_point_t) * coarse_count[c]);
    total += coarse_count[c];
  }

  /* Fine grid around the coarse bracket. Every configuration gets the same
     seed at the same Es/N0, so differences between them are paired. */
  total = 0;
  for (int c = 0; c < config_count; c++) {
    if (!selected[c]) continue;
    double start = grid_start;
    double stop = grid_stop;
    if (!fixed_grid) {
      int zero_bound;
      double rough = find_threshold(coarse[c], coarse_count[c], -1, &zero_bound);
      if (isnan(rough)) rough = coarse_stop - coarse_step;
      start = floor((rough - 0.3) / fine_step) * fine_step;
      stop = start + 0.6;
    }
    fine_count[c] = fill_grid(fine[c], c, start, stop, fine_step, fine_blocks, 2000 + seed_offset, 0);
    memcpy(all + total, fine[c], sizeof(sweep_point_t) * fine_count[c]);
    total += fine_count[c];
  }
  run_tasks(all, total, threads);
  total = 0;
  for (int c = 0; c < config_count; c++) {
    memcpy(fine[c], all + total, sizeof(sweep_point_t) * fine_count[c]);
    total += fine_count[c];
  }

  /* Activity 1 dB above the quantized threshold */
  double threshold[MAX_CONFIGS];
  int zero_bound[MAX_CONFIGS];
  for (int c = 0; c < config_count; c++) {
    threshold[c] = find_threshold(fine[c], fine_count[c], -1, &zero_bound[c]);
  }
  sweep_point_t activity_point;
  memset(&activity_point, 0, sizeof(activity_point));
  activity_point.config = 0;
  activity_point.esn0_db = threshold[0] + 1.0;
  activity_point.blocks = fine_blocks / 2 < 1500 ? fine_blocks / 2 : 1500;
  activity_point.seed = 3000 + seed_offset;
  if (!isnan(threshold[0])) run_tasks(&activity_point, 1, 1);

  /* REPORT */
  fprintf(report, "Window decoder threshold sweep\n\n");
  fprintf(report, "N %d, QPSK over AWGN, A = 64, LLR = 128 y / sigma^2, GATE_EN 1\n", block_side);
  fprintf(report, "schedule: DECODE_DEPTH %d, RETIRE_SLOT %d, gating on the registered zero flags\n",
          CFEC_DECODE_DEPTH, CFEC_RETIRE_SLOT);
  fprintf(report, "quantized: 8-bit samples, thresholds from round(sigma^2), REL_THR 3\n");
  fprintf(report, "double: unquantized samples, reliable when |LLR| >= %.0f\n", RELIABLE_LLR);
  fprintf(report, "target output BER %.0e over payload bits, first %d blocks skipped\n", TARGET_BER,
          SKIPPED_BLOCKS);
  if (fixed_grid) {
    fprintf(report, "no coarse grid\n");
    fprintf(report, "fine grid %.2f to %.2f dB step %.2f, %ld blocks a point\n", grid_start,
            grid_stop, fine_step, fine_blocks);
  } else {
    fprintf(report, "coarse grid %.2f to %.2f dB step %.2f, %ld blocks a point\n", coarse_start,
            coarse_stop, coarse_step, coarse_blocks);
    fprintf(report, "fine grid 0.6 dB step %.2f around each threshold, %ld blocks a point\n",
            fine_step, fine_blocks);
  }
  fprintf(report, "seed set %llu, fine points seeded by Es/N0 alone\n",
          (unsigned long long)seed_set);
  fprintf(report, "standard errors by jackknife over %d batches of consecutive blocks\n\n",
          BATCHES);

  for (int c = 0; c < config_count; c++) {
    if (!selected[c]) continue;
    fprintf(report, "[%d] %s\n", c, configs[c].name);
    fprintf(report, "  Es/N0 dB   raw BER    out BER   bit errors  wrong blocks  bursts  flagged"
                    "  unflagged wrong\n");
    for (int i = 0; i < coarse_count[c] + fine_count[c]; i++) {
      if (i == coarse_count[c]) fprintf(report, "  fine grid\n");
      sweep_point_t *point = i < coarse_count[c] ? &coarse[c][i] : &fine[c][i - coarse_count[c]];
      fprintf(report, "  %7.2f  %9.3e  %9.3e  %10ld  %12ld  %6ld  %7ld  %ld\n", point->esn0_db,
              (double)point->raw_errors / point->coded_bits, point_ber(point), point->errors,
              point->wrong_blocks, point->bursts, point->flagged, point->unflagged_wrong);
    }
    fprintf(report, "  threshold %.4f dB, standard error %.4f dB%s\n\n", threshold[c],
            jackknife_error(fine[c], fine_count[c], NULL, 0),
            zero_bound[c] ? " (lower point had no errors, taken as half an error)" : "");
  }

  fprintf(report, "Results\n");
  if (selected[0] && selected[1]) {
    double loss = threshold[0] - threshold[1];
    double error = jackknife_error(fine[0], fine_count[0], fine[1], fine_count[1]);
    fprintf(report,
            "  target 2 loss, quantized minus double at P=8: %.4f dB, standard error %.4f dB"
            " (limit 0.25)\n",
            loss, error);
  }
  int with_marks[5] = {2, 3, 0, 11, 4};
  int without_marks[5] = {5, 6, 7, 12, 8};
  if (selected[4]) {
    report_budget(report, "with marks (REL_THR 3)", with_marks, threshold, fine, fine_count);
  }
  if (selected[8]) {
    report_budget(report, "without marks", without_marks, threshold, fine, fine_count);
  }
  if (selected[9] && selected[10]) {
    fprintf(report, "  double P=8 with marks at LLR 12: %.3f dB, at LLR 24: %.3f dB\n",
            threshold[9], threshold[10]);
  }
  if (!isnan(threshold[0])) {
    cfec_activity_t *activity = &activity_point.activity;
    double engine_slots = (double)activity->intervals * CFEC_ISSUE_SLOTS * CFEC_BANKS *
                          (block_side / CFEC_TILES);
    double positions = (double)activity->intervals * block_side * block_side;
    fprintf(report, "  at %.2f dB (threshold + 1 dB, P=8 quantized, %ld blocks):\n",
            activity_point.esn0_db, activity_point.blocks);
    fprintf(report, "    engine-slots with a nonzero decode: %.4f\n",
            activity->nonzero / engine_slots);
    fprintf(report, "    flip writes per bit position: %.5f\n", activity->flip_writes / positions);
    fprintf(report, "    out BER %.3e, flagged blocks %ld\n", point_ber(&activity_point),
            activity_point.flagged);
  }
  fclose(report);

  FILE *echo = fopen(report_name, "r");
  int ch;
  while (echo && (ch = fgetc(echo)) != EOF) putchar(ch);
  if (echo) fclose(echo);
  return selected[0] && selected[1] && (isnan(threshold[0]) || isnan(threshold[1])) ? 1 : 0;
}
