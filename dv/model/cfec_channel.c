#include "cfec_channel.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* RANDOM NUMBERS */
static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void cfec_random_seed(cfec_random_t *random, const char *name, const char *stream) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (const char *c = name; *c; c++) hash = (hash ^ (uint8_t)*c) * 0x100000001B3ull;
  hash = (hash ^ '/') * 0x100000001B3ull;
  for (const char *c = stream; *c; c++) hash = (hash ^ (uint8_t)*c) * 0x100000001B3ull;
  for (int k = 0; k < 4; k++) random->state[k] = splitmix(&hash);
}

static uint64_t rotate(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t cfec_random_next(cfec_random_t *random) {
  uint64_t *s = random->state;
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

double cfec_random_uniform(cfec_random_t *random) {
  return (double)(cfec_random_next(random) >> 11) * (1.0 / 9007199254740992.0);
}

double cfec_random_gaussian(cfec_random_t *random) {
  double u1 = cfec_random_uniform(random);
  double u2 = cfec_random_uniform(random);
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* CASE FILES */
void cfec_case_defaults(cfec_case_t *spec) {
  memset(spec, 0, sizeof(*spec));
  strcpy(spec->name, "default");
  strcpy(spec->seed, "default");
  spec->n = 32;
  spec->modulation = CFEC_QPSK;
  spec->cores = 4;
  spec->noiseless = 1;
  spec->es_n0_db = 20.0;
  for (int p = 0; p < CFEC_CORES; p++) spec->port_core[p] = p;
  for (int p = 0; p < CFEC_CORES; p++) spec->switch_port_core[p] = -1;
  spec->enhancement = 64;
  spec->clocks = 4000;
  spec->dead_port = -1;
  spec->dead_group = -1;
  spec->short_group = -1;
  spec->slip_port = -1;
  spec->switch_frame = -1;
  spec->return_frame = -1;
  spec->spoil_last = -1;
  spec->spoil_bits = -1;
  spec->count_core = -1;
  spec->stall_frame = -1;
  spec->apply_frame = -1;
  spec->return_apply_frame = -1;
  spec->resync_frame = -1;
  spec->edge_cause = -1;
  spec->edge_offset_first = -4;
  spec->edge_offset_last = 4;
  spec->edge_apply_quant = 0x0832;
  spec->expect_resyncs_max = -1;
  spec->expect_skew_overflows = -1;
  spec->expect_after_gap = -1;
  spec->tready_low_clock = -1;
  spec->datapath_reset_clock = -1;
  spec->interface_reset_clock = -1;
  cfec_config_reset(&spec->config);
}

/* RANDOM SCENARIO */
static int draw(cfec_random_t *random, int low, int high) {
  return low + (int)(cfec_random_next(random) % (uint64_t)(high - low + 1));
}

/* CORE_EN for a core count. With three cores the port that carries logical
   core 3 is the one turned off, because that core sends no frames. */
static int mix_core_enable(const int port_core[CFEC_CORES], int cores) {
  int enable = 0xF;
  for (int p = 0; p < CFEC_CORES; p++) {
    if (cores == 3 && port_core[p] == 3) enable &= ~(1 << p);
  }
  return enable;
}

/* Draws a scenario within the specification's limits from one number: the
   modulation and core count at the start and after one change that the
   software applies, a permuted fan-out, skews up to the limit, noise, valid
   gaps, factor swings, backpressure and sometimes a stall pattern. The
   change goes back before the end of the run. */
static void draw_mix(cfec_case_t *spec, int mix) {
  cfec_random_t random;
  char stream[32];
  int change;

  snprintf(stream, sizeof(stream), "mix%d", mix);
  cfec_random_seed(&random, spec->seed, stream);

  /* Fan-out and skew */
  for (int p = 0; p < CFEC_CORES; p++) spec->port_core[p] = p;
  for (int p = CFEC_CORES - 1; p > 0; p--) {
    int q = draw(&random, 0, p);
    int keep = spec->port_core[p];
    spec->port_core[p] = spec->port_core[q];
    spec->port_core[q] = keep;
  }
  for (int p = 0; p < CFEC_CORES; p++) spec->skew[p] = draw(&random, 0, 128);

  /* Start and change */
  spec->modulation = draw(&random, 0, 1) ? CFEC_16QAM : CFEC_QPSK;
  spec->cores = draw(&random, 0, 1) ? 3 : 4;
  change = draw(&random, 1, 3);
  spec->switch_modulation = change & 1 ? !spec->modulation : spec->modulation;
  spec->switch_cores = change & 2 ? 7 - spec->cores : spec->cores;
  spec->switch_frame = draw(&random, 12, 16);
  spec->return_frame = spec->switch_frame + 16;
  spec->apply_frame = spec->switch_frame;
  spec->return_apply_frame = spec->return_frame;
  spec->config.core_enable = mix_core_enable(spec->port_core, spec->cores);
  spec->apply_mode = spec->switch_modulation |
                     (mix_core_enable(spec->port_core, spec->switch_cores) << 4) | 0x100;

  /* Line */
  spec->noiseless = 0;
  spec->es_n0_db = spec->modulation == CFEC_16QAM || spec->switch_modulation == CFEC_16QAM
                       ? 17.0 + draw(&random, 0, 20) / 10.0
                       : 10.5 + draw(&random, 0, 20) / 10.0;
  spec->core_correlation = draw(&random, 0, 5) / 10.0;
  spec->enhancement_swing = draw(&random, 0, 24);
  spec->valid_gap_percent = draw(&random, 0, 15);
  spec->backpressure_percent = draw(&random, 0, 30);
  if (draw(&random, 0, 1)) {
    spec->stall_frame = draw(&random, 6, 10);
    spec->stall_block = draw(&random, 0, CFEC_BLOCKS_PER_FRAME - 1);
  }
  spec->expect_flagged = 1;
  spec->expect_resyncs = 2;
  spec->clocks = 8000;

  printf("mix %d: %s, %d cores, port_core %d %d %d %d, skew %d %d %d %d, frames %d to %d in %s "
         "with %d cores, CORE_EN %X then %X, %.1f dB, correlation %.1f, swing %d, gaps %d%%, "
         "backpressure %d%%, stall frame %d block %d\n",
         mix, spec->modulation ? "16QAM" : "QPSK", spec->cores, spec->port_core[0],
         spec->port_core[1], spec->port_core[2], spec->port_core[3], spec->skew[0], spec->skew[1],
         spec->skew[2], spec->skew[3], spec->switch_frame, spec->return_frame - 1,
         spec->switch_modulation ? "16QAM" : "QPSK", spec->switch_cores, spec->config.core_enable,
         (spec->apply_mode >> 4) & 0xF, spec->es_n0_db, spec->core_correlation,
         spec->enhancement_swing, spec->valid_gap_percent, spec->backpressure_percent,
         spec->stall_frame, spec->stall_block);
}

/* Clocks from the start of the run to the first symbol of transmitter frame
   f at a port without skew, with the valid gaps spread evenly */
static long mix_frame_clock(const cfec_case_t *spec, int f) {
  double clocks = 0.0;
  int overhead = 256 / (spec->n * spec->n / 64);
  for (int g = 0; g < f; g++) {
    int switched = g >= spec->switch_frame && g < spec->return_frame;
    int cores = switched ? spec->switch_cores : spec->cores;
    clocks += overhead + (cores == 3 ? 128 : 96);
  }
  return (long)(clocks * 100.0 / (100 - spec->valid_gap_percent));
}

/* Reset situations of a mix */
enum {
  MIX_RESET_MID_FRAME,
  MIX_RESET_AT_APPLY,
  MIX_RESET_AT_DECISION,
  MIX_RESET_IN_FLUSH,
  MIX_RESET_TREADY_LOW,
  MIX_RESET_SITUATIONS
};

static const char *const mix_reset_names[MIX_RESET_SITUATIONS] = {
    "mid-frame", "at the apply's load", "at the resynchronization decision", "in the flush",
    "with tready low"};

/* Places one reset near the apply that loads before transmitter frame
   apply_frame. The clocks are estimates, so the testbench times every
   situation but tready low from the event itself. */
static void place_mix_reset(cfec_case_t *spec, cfec_random_t *random, int datapath, int situation,
                            int apply_frame) {
  long *clock = datapath ? &spec->datapath_reset_clock : &spec->interface_reset_clock;
  int *anchor = datapath ? &spec->datapath_reset_anchor : &spec->interface_reset_anchor;
  long *offset = datapath ? &spec->datapath_reset_offset : &spec->interface_reset_offset;
  long before_apply = mix_frame_clock(spec, apply_frame - 4);

  switch (situation) {
    case MIX_RESET_MID_FRAME:
      *anchor = CFEC_ANCHOR_FRAME;
      *clock = mix_frame_clock(spec, apply_frame + draw(random, -4, 6));
      *offset = -draw(random, 10, 90);
      break;
    case MIX_RESET_AT_APPLY:
      *anchor = CFEC_ANCHOR_APPLY;
      *clock = before_apply;
      *offset = draw(random, -24, 24);
      break;
    case MIX_RESET_AT_DECISION:
      *anchor = CFEC_ANCHOR_RESYNC;
      *clock = before_apply;
      *offset = datapath ? draw(random, -8, 8) : draw(random, -3, 8);
      break;
    case MIX_RESET_IN_FLUSH:
      *anchor = CFEC_ANCHOR_RESYNC;
      *clock = before_apply;
      *offset = draw(random, 16, 96);
      break;
    default:
      *anchor = CFEC_ANCHOR_CLOCK;
      *clock = mix_frame_clock(spec, apply_frame + draw(random, -4, 6)) + draw(random, 0, 111);
      spec->tready_low_clock = *clock - draw(random, 8, 64);
      spec->tready_low_clocks = *clock - spec->tready_low_clock + draw(random, 16, 160);
      break;
  }
}

/* Draws one rst_n and one presetn from a stream of their own, so a mix keeps
   every other draw. The first reset falls near the first apply and the second
   near the apply back, about 16 frames apart. Only the first can be timed from
   a resynchronization, because the first reset can take away the one that
   the apply back would cause. */
static void draw_mix_resets(cfec_case_t *spec, int mix) {
  cfec_random_t random;
  char stream[32];
  int datapath_first;
  int first;
  int second;

  snprintf(stream, sizeof(stream), "mix%d/resets", mix);
  cfec_random_seed(&random, spec->seed, stream);
  datapath_first = draw(&random, 0, 1);
  first = draw(&random, 0, MIX_RESET_SITUATIONS - 1);
  do {
    static const int later[3] = {MIX_RESET_MID_FRAME, MIX_RESET_AT_APPLY, MIX_RESET_TREADY_LOW};
    second = later[draw(&random, 0, 2)];
  } while (second == first);
  place_mix_reset(spec, &random, datapath_first, first, spec->apply_frame);
  place_mix_reset(spec, &random, !datapath_first, second, spec->return_apply_frame);

  /* A reset can move the read of the apply frames and take the resyncs away */
  spec->late_applies = 1;
  spec->expect_resyncs = 0;
  spec->clocks = mix_frame_clock(spec, spec->return_frame + (spec->n == 128 ? 8 : 24));

  for (int k = 0; k < 2; k++) {
    int datapath = k == 0 ? datapath_first : !datapath_first;
    int situation = k == 0 ? first : second;
    printf("mix %d resets: %s %s, from clock %ld, offset %ld\n", mix, datapath ? "rst_n" : "presetn",
           mix_reset_names[situation], datapath ? spec->datapath_reset_clock : spec->interface_reset_clock,
           datapath ? spec->datapath_reset_offset : spec->interface_reset_offset);
  }
  if (spec->tready_low_clock >= 0) {
    printf("mix %d resets: tready low from clock %ld for %ld clocks\n", mix, spec->tready_low_clock,
           spec->tready_low_clocks);
  }
  printf("mix %d resets: run of %ld clocks\n", mix, spec->clocks);
}

static int parse_ints(const char *text, int *values, int count) {
  int parsed = 0;
  char *end;
  while (parsed < count) {
    long value = strtol(text, &end, 0);
    if (end == text) break;
    values[parsed++] = (int)value;
    text = end;
  }
  return parsed;
}

/* edge reset, resync, software, late or lost */
static int parse_edge(cfec_case_t *spec, const char *text) {
  static const char *const names[] = {"reset", "resync", "software", "late", "lost"};
  static const int causes[] = {CFEC_EDGE_ENTER_RESET, CFEC_EDGE_ENTER_RESYNC,
                               CFEC_EDGE_LEAVE_SOFTWARE, CFEC_EDGE_LEAVE_LATE,
                               CFEC_EDGE_LEAVE_LOST};
  for (int k = 0; k < 5; k++) {
    if (!strncmp(text, names[k], strlen(names[k]))) {
      spec->edge_cause = causes[k];
      return 0;
    }
  }
  return 1;
}

/* edge_offsets FIRST LAST */
static int parse_offsets(cfec_case_t *spec, const char *text) {
  int values[2];
  if (parse_ints(text, values, 2) != 2 || values[0] > values[1]) return 1;
  spec->edge_offset_first = values[0];
  spec->edge_offset_last = values[1];
  return 0;
}

/* flip_bit FRAME BLOCK ROW COLUMN, for a row and column of the case's size
   given before it */
static int parse_flip(cfec_case_t *spec, const char *text) {
  int values[4];
  cfec_bit_flip_t *flip;

  if (parse_ints(text, values, 4) != 4 || spec->flip_total == CFEC_MAX_FLIPS) return 1;
  if (values[0] < 0 || values[1] < 0 || values[1] >= CFEC_BLOCKS_PER_FRAME || values[2] < 0 ||
      values[2] >= spec->n || values[3] < 0 || values[3] >= spec->n) {
    return 1;
  }
  flip = &spec->flip[spec->flip_total++];
  flip->frame = values[0];
  flip->block = values[1];
  flip->row = values[2];
  flip->column = values[3];
  return 0;
}

/* payload random, zeros or ones */
static int parse_payload(cfec_case_t *spec, const char *text) {
  static const char *const names[] = {"random", "zeros", "ones"};
  for (int k = 0; k < 3; k++) {
    if (!strncmp(text, names[k], strlen(names[k]))) {
      spec->payload_fill = k;
      return 0;
    }
  }
  return 1;
}

/* spoil_bits K, for K from 1 to 64 */
static int parse_spoil_bits(cfec_case_t *spec, const char *text) {
  int bits;
  if (parse_ints(text, &bits, 1) != 1 || bits < 1 || bits > 64) return 1;
  spec->spoil_bits = bits;
  return 0;
}

/* spoil_core K, the same as spoil_cores with bit K alone */
static int parse_spoil_core(cfec_case_t *spec, int core) {
  if (core < 0 || core >= CFEC_CORES) return 1;
  spec->spoil_cores = 1 << core;
  return 0;
}

/* spoil_frame FRAME BITS [CORES], one more word on the cores of spoil_cores
   or on those of the CORES mask */
static int parse_spoil_frame(cfec_case_t *spec, const char *text) {
  int values[3] = {0, 0, 0};
  int count = parse_ints(text, values, 3);
  if (count < 2 || spec->spoil_total == CFEC_MAX_SPOILS) return 1;
  if (values[0] < 0 || values[1] < 1 || values[1] > 64) return 1;
  if (count == 3 && (values[2] < 1 || values[2] > 0xF)) return 1;
  spec->spoil[spec->spoil_total].frame = values[0];
  spec->spoil[spec->spoil_total].bits = values[1];
  spec->spoil[spec->spoil_total].cores = values[2];
  spec->spoil_total++;
  return 0;
}

static int parse_anchor(const char *text, int *anchor) {
  static const char *const names[] = {"clock", "frame", "apply", "resync"};
  for (int k = 0; k < 4; k++) {
    if (!strncmp(text, names[k], strlen(names[k]))) {
      *anchor = k;
      return 0;
    }
  }
  return 1;
}

int cfec_case_load(cfec_case_t *spec, const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  int errors = 0;
  int mix = -1;

  if (!file) {
    fprintf(stderr, "cfec_case: cannot open %s\n", path);
    return -1;
  }
  cfec_case_defaults(spec);
  while (fgets(line, sizeof(line), file)) {
    char key[64];
    char value[192];
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    if (sscanf(line, "%63s %191[^\n]", key, value) < 2) continue;
    int number = (int)strtol(value, NULL, 0);
    cfec_config_t *config = &spec->config;

    if (!strcmp(key, "name")) snprintf(spec->name, sizeof(spec->name), "%.63s", value);
    else if (!strcmp(key, "seed")) snprintf(spec->seed, sizeof(spec->seed), "%.63s", value);
    else if (!strcmp(key, "n")) spec->n = number;
    else if (!strcmp(key, "modulation")) spec->modulation = strstr(value, "16") ? CFEC_16QAM : CFEC_QPSK;
    else if (!strcmp(key, "cores")) spec->cores = number;
    else if (!strcmp(key, "es_n0_db")) { spec->es_n0_db = atof(value); spec->noiseless = 0; }
    else if (!strcmp(key, "core_correlation")) spec->core_correlation = atof(value);
    else if (!strcmp(key, "skew")) errors += parse_ints(value, spec->skew, 4) != 4;
    else if (!strcmp(key, "port_core")) errors += parse_ints(value, spec->port_core, 4) != 4;
    else if (!strcmp(key, "switch_port_core")) errors += parse_ints(value, spec->switch_port_core, 4) != 4;
    else if (!strcmp(key, "enhancement")) spec->enhancement = number;
    else if (!strcmp(key, "enhancement_swing")) spec->enhancement_swing = number;
    else if (!strcmp(key, "short_group_period")) spec->short_group_period = number;
    else if (!strcmp(key, "short_group_length")) spec->short_group_length = number;
    else if (!strcmp(key, "short_group")) spec->short_group = number;
    else if (!strcmp(key, "valid_gap_percent")) spec->valid_gap_percent = number;
    else if (!strcmp(key, "clocks")) spec->clocks = number;
    else if (!strcmp(key, "dead_port")) spec->dead_port = number;
    else if (!strcmp(key, "dead_clock")) spec->dead_clock = number;
    else if (!strcmp(key, "dead_clocks")) spec->dead_clocks = number;
    else if (!strcmp(key, "dead_group")) spec->dead_group = number;
    else if (!strcmp(key, "dead_ports")) spec->dead_ports = number;
    else if (!strcmp(key, "dead_period")) spec->dead_period = number;
    else if (!strcmp(key, "dead_noise")) spec->dead_noise = number;
    else if (!strcmp(key, "dead_value")) spec->dead_value = number;
    else if (!strcmp(key, "dead_sigma")) spec->dead_sigma = atof(value);
    else if (!strcmp(key, "payload")) errors += parse_payload(spec, value);
    else if (!strcmp(key, "slip_port")) spec->slip_port = number;
    else if (!strcmp(key, "slip_clock")) spec->slip_clock = number;
    else if (!strcmp(key, "slip_symbols")) spec->slip_symbols = number;
    else if (!strcmp(key, "switch_frame")) spec->switch_frame = number;
    else if (!strcmp(key, "switch_modulation")) spec->switch_modulation = strstr(value, "16") ? CFEC_16QAM : CFEC_QPSK;
    else if (!strcmp(key, "switch_cores")) spec->switch_cores = number;
    else if (!strcmp(key, "return_frame")) spec->return_frame = number;
    else if (!strcmp(key, "backpressure_percent")) spec->backpressure_percent = number;
    else if (!strcmp(key, "datapath_reset_clock")) spec->datapath_reset_clock = number;
    else if (!strcmp(key, "interface_reset_clock")) spec->interface_reset_clock = number;
    else if (!strcmp(key, "expect_truncation")) spec->expect_truncation = number;
    else if (!strcmp(key, "spoil_core")) errors += parse_spoil_core(spec, number);
    else if (!strcmp(key, "spoil_cores")) spec->spoil_cores = number & 0xF;
    else if (!strcmp(key, "stall_frame")) spec->stall_frame = number;
    else if (!strcmp(key, "stall_block")) spec->stall_block = number;
    else if (!strcmp(key, "flip_bit")) errors += parse_flip(spec, value);
    else if (!strcmp(key, "spoil_first")) spec->spoil_first = number;
    else if (!strcmp(key, "spoil_last")) spec->spoil_last = number;

    else if (!strcmp(key, "spoil_bits")) errors += parse_spoil_bits(spec, value);
    else if (!strcmp(key, "spoil_frame")) errors += parse_spoil_frame(spec, value);

    else if (!strcmp(key, "count_core")) spec->count_core = number;
    else if (!strcmp(key, "count_first")) spec->count_first = number;
    else if (!strcmp(key, "count_last")) spec->count_last = number;
    else if (!strcmp(key, "count_offset")) spec->count_offset = number;
    else if (!strcmp(key, "apply_frame")) spec->apply_frame = number;
    else if (!strcmp(key, "apply_mode")) spec->apply_mode = number;
    else if (!strcmp(key, "apply_idle_clocks")) spec->apply_idle_clocks = number;
    else if (!strcmp(key, "return_apply_frame")) spec->return_apply_frame = number;
    else if (!strcmp(key, "resync_frame")) spec->resync_frame = number;
    else if (!strcmp(key, "edge")) errors += parse_edge(spec, value);
    else if (!strcmp(key, "edge_request")) spec->edge_resync = !strcmp(value, "resync");
    else if (!strcmp(key, "edge_offsets")) errors += parse_offsets(spec, value);
    else if (!strcmp(key, "edge_apply_quant")) spec->edge_apply_quant = number;
    else if (!strcmp(key, "tready_low_clock")) spec->tready_low_clock = number;
    else if (!strcmp(key, "tready_low_clocks")) spec->tready_low_clocks = number;
    else if (!strcmp(key, "target3")) spec->target3 = number;
    else if (!strcmp(key, "expect_flagged")) spec->expect_flagged = number;
    else if (!strcmp(key, "expect_resyncs")) spec->expect_resyncs = number;
    else if (!strcmp(key, "expect_resyncs_max")) spec->expect_resyncs_max = number;
    else if (!strcmp(key, "expect_skew_overflows")) spec->expect_skew_overflows = number;
    else if (!strcmp(key, "expect_after_gap")) spec->expect_after_gap = number;
    else if (!strcmp(key, "mix")) mix = number;
    else if (!strcmp(key, "mix_resets")) spec->mix_resets = number;
    else if (!strcmp(key, "late_applies")) spec->late_applies = number;
    else if (!strcmp(key, "datapath_reset_anchor")) errors += parse_anchor(value, &spec->datapath_reset_anchor);
    else if (!strcmp(key, "interface_reset_anchor")) errors += parse_anchor(value, &spec->interface_reset_anchor);
    else if (!strcmp(key, "datapath_reset_offset")) spec->datapath_reset_offset = number;
    else if (!strcmp(key, "interface_reset_offset")) spec->interface_reset_offset = number;
    else if (!strcmp(key, "core_en")) config->core_enable = number;
    else if (!strcmp(key, "gate_en")) config->gate_enable = number;
    else if (!strcmp(key, "aw_tol")) config->aw_tolerance = number;
    else if (!strcmp(key, "lock_cnt")) config->lock_count = number;
    else if (!strcmp(key, "unlock_cnt")) config->unlock_count = number;
    else if (!strcmp(key, "id_persist")) config->id_persist = number;
    else if (!strcmp(key, "read_margin")) config->read_margin = number;
    else if (!strcmp(key, "lost_frames")) config->lost_frames = number;
    else if (!strcmp(key, "rel_thr")) config->reliability_threshold = number;
    else if (!strcmp(key, "ewma_shift")) config->ewma_shift = number;
    else if (!strcmp(key, "ber_edge")) config->ber_edge = number;
    else if (!strcmp(key, "fault_level")) config->fault_level = number;
    else if (!strcmp(key, "fault_enter")) config->fault_enter = number;
    else if (!strcmp(key, "fault_exit")) config->fault_exit = number;
    else {
      fprintf(stderr, "cfec_case: %s: unknown key %s\n", path, key);
      errors++;
    }
  }
  fclose(file);
  if (mix >= 0) draw_mix(spec, mix);
  if (mix >= 0 && spec->mix_resets) draw_mix_resets(spec, mix);
  spec->config.modulation = spec->modulation;
  return errors ? -1 : 0;
}

/* SPOILED ALIGNMENT WORDS */
/* K bits at an even spacing over the 64, so that every part of the word
   takes a share. Without spoil_bits a word differs in its first 16 bits. */
static uint64_t spread_bits(int bits) {
  uint64_t mask = 0;
  for (int k = 0; k < bits; k++) mask |= 1ull << (k * 64 / bits);
  return mask;
}

/* A spoil_frame line holds every spoiled word of its frame */
uint64_t cfec_case_spoil_mask(const cfec_case_t *spec, int core, int frame) {
  if (core < 0 || core >= CFEC_CORES) return 0;
  for (int k = spec->spoil_total - 1; k >= 0; k--) {
    if (spec->spoil[k].frame != frame) continue;
    int cores = spec->spoil[k].cores ? spec->spoil[k].cores : spec->spoil_cores;
    return (cores >> core) & 1 ? spread_bits(spec->spoil[k].bits) : 0;
  }
  if (!((spec->spoil_cores >> core) & 1)) return 0;
  if (frame < spec->spoil_first || frame > spec->spoil_last) return 0;
  return spec->spoil_bits < 0 ? 0xFFFFull : spread_bits(spec->spoil_bits);
}

/* TRANSMIT FRAMES */
static void stream_reserve(cfec_tx_stream_t *stream, long length) {
  if (length <= stream->capacity) return;
  while (stream->capacity < length) stream->capacity = stream->capacity ? 2 * stream->capacity : 65536;
  stream->symbol = realloc(stream->symbol, (size_t)stream->capacity);
  stream->modulation = realloc(stream->modulation, (size_t)stream->capacity);
  stream->weak = realloc(stream->weak, (size_t)stream->capacity);
  stream->emitted = realloc(stream->emitted, sizeof(int32_t) * (size_t)stream->capacity);
}

static void put_overhead_word(uint8_t *symbols, uint64_t word) {
  for (int i = 0; i < 16; i++) {
    for (int j = 0; j < 4; j++) symbols[i] |= (uint8_t)(((word >> (4 * i + j)) & 1) << (2 * j));
  }
}

static void flip_chosen_bits(const cfec_case_t *spec, int frame, int n, uint8_t *rows) {
  for (int k = 0; k < spec->flip_total; k++) {
    const cfec_bit_flip_t *flip = &spec->flip[k];
    if (flip->frame == frame) rows[(flip->block * n + flip->row) * n + flip->column] ^= 1;
  }
}

static void generate_frame(cfec_channel_t *channel) {
  const cfec_geometry_t *geometry = &channel->geometry;
  const cfec_case_t *spec = &channel->spec;
  int n = geometry->n;
  int f = channel->frame_total;
  int switched = spec->switch_frame >= 0 && f >= spec->switch_frame &&
                 !(spec->return_frame >= 0 && f >= spec->return_frame);
  int modulation = switched ? spec->switch_modulation : spec->modulation;
  int cores = switched ? spec->switch_cores : spec->cores;
  int data_clocks = cfec_data_clocks(cores);
  int frame_bits = CFEC_BLOCKS_PER_FRAME * n * geometry->payload_bits;
  int overhead = cfec_overhead_symbols(modulation);
  int per_clock = cfec_symbols_per_clock(geometry, modulation);
  long frame_symbols = cfec_frame_symbols(geometry, modulation, cores);
  const cfec_interleave_map_t *map = &channel->map[cores == 3];
  uint8_t *rows = malloc((size_t)(CFEC_BLOCKS_PER_FRAME * n * n));
  uint8_t *trib_stream = malloc((size_t)(CFEC_TRIBS * data_clocks * geometry->trib_bits));
  uint8_t *row_weak = calloc((size_t)(CFEC_BLOCKS_PER_FRAME * n * n), 1);
  uint8_t *trib_weak = malloc((size_t)(CFEC_TRIBS * data_clocks * geometry->trib_bits));
  cfec_tx_frame_t *frame;

  if (channel->frame_total == channel->frame_capacity) {
    channel->frame_capacity = channel->frame_capacity ? 2 * channel->frame_capacity : 64;
    channel->frames = realloc(channel->frames,
                              sizeof(cfec_tx_frame_t) * (size_t)channel->frame_capacity);
  }
  frame = &channel->frames[channel->frame_total++];
  frame->modulation = modulation;
  frame->cores = cores;
  frame->start = channel->stream[0].length;
  frame->payload = malloc((size_t)frame_bits);

  /* Payload and staircase encoding */
  if (spec->payload_fill == CFEC_PAYLOAD_RANDOM) {
    for (int q = 0; q < frame_bits; q++) {
      frame->payload[q] = (uint8_t)(cfec_random_next(&channel->payload_random) >> 63);
    }
  } else {
    memset(frame->payload, spec->payload_fill == CFEC_PAYLOAD_ONES, (size_t)frame_bits);
  }
  for (int b = 0; b < CFEC_BLOCKS_PER_FRAME; b++) {
    uint8_t *block = rows + b * n * n;
    cfec_encode_block(&channel->code, channel->have_previous ? channel->previous_block : NULL,
                      frame->payload + b * n * geometry->payload_bits, block);
    memcpy(channel->previous_block, block, (size_t)(n * n));
    channel->have_previous = 1;
  }

  /* Stall pattern: every row and column through the grid holds three errors,
     sent weak so that no reliability mark protects them */
  if (f == spec->stall_frame) {
    static const int grid_rows[3] = {3, 11, 19};
    static const int grid_columns[3] = {2, 9, 14};
    for (int i = 0; i < 3; i++) {
      for (int j = 0; j < 3; j++) {
        int position = (spec->stall_block * n + grid_rows[i]) * n + grid_columns[j];
        rows[position] ^= 1;
        row_weak[position] = 1;
      }
    }
  }

  flip_chosen_bits(spec, f, n, rows);

  /* Interleaver inverse into tributary streams */
  int stream_bits = data_clocks * geometry->trib_bits;
  for (int position = 0; position < CFEC_BLOCKS_PER_FRAME * n * n; position++) {
    int k = map->tributary[position] * stream_bits + map->index[position];
    trib_stream[k] = rows[position];
    trib_weak[k] = row_weak[position];
  }

  /* Framing and mapping per logical core */
  for (int core = 0; core < CFEC_CORES; core++) {
    cfec_tx_stream_t *stream = &channel->stream[core];
    long base = stream->length;
    uint8_t *symbols;

    stream_reserve(stream, base + frame_symbols);
    symbols = stream->symbol + base;
    memset(symbols, 0, (size_t)frame_symbols);
    memset(stream->weak + base, 0, (size_t)frame_symbols);
    memset(stream->modulation + base, modulation, (size_t)frame_symbols);
    for (long s = 0; s < frame_symbols; s++) stream->emitted[base + s] = -1;
    stream->length = base + frame_symbols;

    if (core >= cores) {
      for (long s = 0; s < frame_symbols; s++) {
        symbols[s] = (uint8_t)(cfec_random_next(&channel->line_random) & 0xFF);
        if (modulation == CFEC_QPSK) symbols[s] &= 0x55;
      }
      continue;
    }

    put_overhead_word(symbols, CFEC_ALIGN_WORD ^ cfec_case_spoil_mask(spec, core, f));

    /* An offset count keeps its check field right */
    int count = f;
    if (core == spec->count_core && f >= spec->count_first && f <= spec->count_last) {
      count += spec->count_offset;
    }
    put_overhead_word(symbols + 16, cfec_marker_encode(core, modulation, cores == 3, count));

    for (int d = 0; d < data_clocks; d++) {
      uint8_t *clock_symbols = symbols + overhead + d * per_clock;
      for (int b = 0; b < geometry->core_bits; b++) {
        int polarization = b / geometry->trib_bits;
        int j = b % geometry->trib_bits;
        int symbol, component, bit;
        int k = (2 * core + polarization) * stream_bits + d * geometry->trib_bits + j;
        cfec_clock_word_position(geometry, modulation, b, &symbol, &component, &bit);
        clock_symbols[symbol] |= (uint8_t)(trib_stream[k] << (2 * component + bit));
        stream->weak[base + overhead + d * per_clock + symbol] |= (uint8_t)(trib_weak[k] << component);
      }
    }
  }

  free(rows);
  free(trib_stream);
  free(row_weak);
  free(trib_weak);
}

/* SETUP */
int cfec_channel_init(cfec_channel_t *channel, const cfec_case_t *spec) {
  double correlation = spec->core_correlation;
  double matrix[CFEC_CORES][CFEC_CORES];

  memset(channel, 0, sizeof(*channel));
  channel->spec = *spec;
  if (cfec_code_init(&channel->code, spec->n)) return -1;
  cfec_geometry_init(&channel->geometry, spec->n);
  if (cfec_interleave_map_init(&channel->map[0], spec->n, 4)) return -1;
  if (cfec_interleave_map_init(&channel->map[1], spec->n, 3)) return -1;
  cfec_random_seed(&channel->payload_random, spec->seed, "payload");
  cfec_random_seed(&channel->noise_random, spec->seed, "noise");
  cfec_random_seed(&channel->line_random, spec->seed, "line");
  cfec_random_seed(&channel->dead_random, spec->seed, "dead");
  channel->previous_block = calloc((size_t)(spec->n * spec->n), 1);

  for (int p = 0; p < CFEC_CORES; p++) channel->pointer[p] = -spec->skew[p];
  for (int t = 0; t < CFEC_TRIBS; t++) channel->factor[t] = spec->enhancement;
  channel->group_index = -1;

  /* Core correlation, Cholesky factor */
  for (int i = 0; i < CFEC_CORES; i++) {
    for (int j = 0; j < CFEC_CORES; j++) matrix[i][j] = i == j ? 1.0 : correlation;
  }
  for (int i = 0; i < CFEC_CORES; i++) {
    for (int j = 0; j <= i; j++) {
      double sum = matrix[i][j];
      for (int k = 0; k < j; k++) sum -= channel->cholesky[i][k] * channel->cholesky[j][k];
      channel->cholesky[i][j] = i == j ? sqrt(sum > 0 ? sum : 0) : sum / channel->cholesky[j][j];
    }
  }
  return 0;
}

void cfec_channel_free(cfec_channel_t *channel) {
  for (int f = 0; f < channel->frame_total; f++) free(channel->frames[f].payload);
  free(channel->frames);
  for (int c = 0; c < CFEC_CORES; c++) {
    free(channel->stream[c].symbol);
    free(channel->stream[c].modulation);
    free(channel->stream[c].weak);
    free(channel->stream[c].emitted);
  }
  cfec_interleave_map_free(&channel->map[0]);
  cfec_interleave_map_free(&channel->map[1]);
  free(channel->previous_block);
  memset(channel, 0, sizeof(*channel));
}

void cfec_channel_restart_groups(cfec_channel_t *channel) {
  channel->group_position = 0;
  channel->group_index = -1;
}

const uint8_t *cfec_channel_payload(const cfec_channel_t *channel, int frame) {
  if (frame < 0 || frame >= channel->frame_total) return NULL;
  return channel->frames[frame].payload;
}

int cfec_channel_frame_total(const cfec_channel_t *channel) { return channel->frame_total; }

long cfec_channel_block_sent(const cfec_channel_t *channel, int frame, int block) {
  const cfec_geometry_t *geometry = &channel->geometry;
  const cfec_tx_frame_t *tx;
  int n = geometry->n;
  int last_clock = 0;
  long latest = -1;

  if (frame < 0 || frame >= channel->frame_total) return -1;
  tx = &channel->frames[frame];

  /* Last data clock that feeds the block */
  const cfec_interleave_map_t *map = &channel->map[tx->cores == 3];
  for (int position = block * n * n; position < (block + 1) * n * n; position++) {
    int clock = map->index[position] / geometry->trib_bits;
    if (clock > last_clock) last_clock = clock;
  }

  long symbol = tx->start + cfec_overhead_symbols(tx->modulation) +
                (long)(last_clock + 1) * cfec_symbols_per_clock(geometry, tx->modulation) - 1;
  for (int core = 0; core < tx->cores; core++) {
    const cfec_tx_stream_t *stream = &channel->stream[core];
    if (symbol >= stream->length || stream->emitted[symbol] < 0) return -1;
    if (stream->emitted[symbol] > latest) latest = stream->emitted[symbol];
  }
  return latest;
}

/* LINE */
/* Logical core that a port carries at a symbol. The fan-out may be rewired
   for the switched frames, from the first symbol of the switch frame. */
static int port_stream(const cfec_channel_t *channel, int p, long index) {
  const cfec_case_t *spec = &channel->spec;
  int first = spec->switch_frame;
  int last = spec->return_frame;

  if (spec->switch_port_core[p] < 0 || first < 0 || index < 0) return spec->port_core[p];
  if (first >= channel->frame_total || index < channel->frames[first].start) return spec->port_core[p];
  if (last >= 0 && last < channel->frame_total && index >= channel->frames[last].start) {
    return spec->port_core[p];
  }
  return spec->switch_port_core[p];
}

static int level(int modulation, int bits) {
  static const int qam[4] = {32, 96, -32, -96};  /* index b0*2+b1 */
  if (modulation == CFEC_16QAM) return qam[((bits & 1) << 1) | ((bits >> 1) & 1)];
  return (bits & 1) ? -64 : 64;
}

static int8_t quantize(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > 127) rounded = 127;
  if (rounded < -128) rounded = -128;
  return (int8_t)rounded;
}

static double noise_sigma(const cfec_case_t *spec, int modulation) {
  double symbol_energy = modulation == CFEC_16QAM ? 10240.0 : 8192.0;
  return sqrt(symbol_energy / (2.0 * pow(10.0, spec->es_n0_db / 10.0)));
}

static int dead_now(const cfec_channel_t *channel, long clock) {
  const cfec_case_t *spec = &channel->spec;
  long since = clock - spec->dead_clock;
  if (spec->dead_group >= 0) return channel->group_index == spec->dead_group;
  if (since >= 0 && spec->dead_period > 0) since %= spec->dead_period;
  return since >= 0 && (spec->dead_clocks == 0 || since < spec->dead_clocks);
}

void cfec_channel_next(cfec_channel_t *channel, cfec_channel_clock_t *out) {
  const cfec_case_t *spec = &channel->spec;
  const cfec_geometry_t *geometry = &channel->geometry;
  int lanes = geometry->lanes;
  int half = lanes / 2;
  int clean_i[CFEC_CORES][CFEC_MAX_LANES];
  int clean_q[CFEC_CORES][CFEC_MAX_LANES];
  int used[CFEC_CORES][CFEC_MAX_LANES];
  int modulation_of[CFEC_CORES];
  long clock = channel->clock++;

  memset(out, 0, sizeof(*out));
  out->valid = (int)(cfec_random_next(&channel->line_random) % 100) >= spec->valid_gap_percent;

  /* Idle clocks carry junk that must be ignored */
  if (!out->valid) {
    for (int c = 0; c < CFEC_CORES; c++) {
      for (int l = 0; l < lanes; l++) {
        out->in_i[c][l] = (int8_t)cfec_random_next(&channel->line_random);
        out->in_q[c][l] = (int8_t)cfec_random_next(&channel->line_random);
      }
    }
    for (int t = 0; t < CFEC_TRIBS; t++) out->factor[t] = channel->factor[t];
    return;
  }

  /* Enhancement factors per group */
  if (channel->group_position == 0) {
    long period = spec->short_group_period;
    int cut;
    channel->group_index++;
    cut = (period > 0 && channel->group_count % period == period - 1) ||
          channel->group_index == spec->short_group;
    channel->group_length = cut && spec->short_group_length > 0 ? spec->short_group_length : 16;
    channel->group_count++;
    out->strobe = 1;
    for (int t = 0; t < CFEC_TRIBS; t++) {
      int factor = spec->enhancement;
      if (spec->enhancement_swing > 0) {
        factor += (int)(cfec_random_next(&channel->line_random) %
                        (uint64_t)(2 * spec->enhancement_swing + 1)) -
                  spec->enhancement_swing;
      }
      if (factor < 16) factor = 16;
      if (factor > 255) factor = 255;
      channel->factor[t] = factor;
    }
  }
  channel->group_position = (channel->group_position + 1) % channel->group_length;
  for (int t = 0; t < CFEC_TRIBS; t++) out->factor[t] = channel->factor[t];

  /* Clean samples per port */
  for (int p = 0; p < CFEC_CORES; p++) {
    cfec_tx_stream_t *stream = &channel->stream[spec->port_core[p]];
    int modulation;
    int per_clock;

    if (p == spec->slip_port && clock == spec->slip_clock) channel->pointer[p] += spec->slip_symbols;
    /* Generate the first frame even at a lag of CFEC_MAX_LANES symbols or more, because the
       leading random symbols take their modulation from it */
    while (stream->length == 0 || stream->length < channel->pointer[p] + CFEC_MAX_LANES) {
      generate_frame(channel);
    }

    modulation = channel->pointer[p] >= 0 ? stream->modulation[channel->pointer[p]]
                                          : stream->modulation[0];
    per_clock = cfec_symbols_per_clock(geometry, modulation);
    modulation_of[p] = modulation;

    for (int l = 0; l < lanes; l++) {
      clean_i[p][l] = (int8_t)cfec_random_next(&channel->line_random);
      clean_q[p][l] = (int8_t)cfec_random_next(&channel->line_random);
      used[p][l] = 0;
    }
    for (int i = 0; i < per_clock; i++) {
      long index = channel->pointer[p] + i;
      stream = &channel->stream[port_stream(channel, p, index)];
      int bits = index >= 0 ? stream->symbol[index]
                            : (int)(cfec_random_next(&channel->line_random) & 0x55);
      int weak = index >= 0 ? stream->weak[index] : 0;
      int components[4];
      for (int j = 0; j < 4; j++) {
        components[j] = level(modulation, (bits >> (2 * j)) & 3);
        if ((weak >> j) & 1) components[j] /= 8;
      }
      clean_i[p][i] = components[0];
      clean_q[p][i] = components[1];
      clean_i[p][half + i] = components[2];
      clean_q[p][half + i] = components[3];
      used[p][i] = used[p][half + i] = 1;
      if (index >= 0 && stream->emitted[index] < 0) stream->emitted[index] = (int32_t)clock;
    }
    channel->pointer[p] += per_clock;
  }

  /* Correlated noise and the dead port */
  for (int l = 0; l < lanes; l++) {
    for (int component = 0; component < 2; component++) {
      double z[CFEC_CORES];
      for (int c = 0; c < CFEC_CORES; c++) {
        z[c] = spec->noiseless ? 0.0 : cfec_random_gaussian(&channel->noise_random);
      }
      for (int p = 0; p < CFEC_CORES; p++) {
        int clean = component ? clean_q[p][l] : clean_i[p][l];
        double noise = 0.0;
        if (used[p][l] && !spec->noiseless) {
          int t = 2 * p + (l >= half);
          double scale = noise_sigma(spec, modulation_of[p]) * sqrt(channel->factor[t] / 64.0);
          for (int k = 0; k <= p; k++) noise += channel->cholesky[p][k] * z[k];
          noise *= scale;
        }
        int8_t sample = quantize(clean + noise);
        int dead = p == spec->dead_port || ((spec->dead_ports >> p) & 1);
        if (dead && dead_now(channel, clock)) {
          if (spec->dead_noise) {
            sample = (int8_t)(cfec_random_next(&channel->dead_random) >> 56);
          } else if (spec->dead_sigma > 0.0) {
            sample = quantize(spec->dead_value +
                              spec->dead_sigma * cfec_random_gaussian(&channel->dead_random));
          } else {
            sample = quantize(spec->dead_value);
          }
        }
        if (component) out->in_q[p][l] = sample;
        else out->in_i[p][l] = sample;
      }
    }
  }
}
