#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfec_chain.h"
#include "cfec_channel.h"

static int usage(void) {
  fprintf(stderr,
          "usage: cfec_model run CASE [CLOCKS]\n"
          "       cfec_model trace CASE [CLOCKS]\n"
          "       cfec_model combiner OUT [COUNT]\n");
  return 2;
}

/* Frames of the stream against the transmitted payload */
static int check_payload(const cfec_chain_t *chain, const cfec_channel_t *channel, int *flagged) {
  const cfec_output_model_t *output = &chain->output;
  int block_bits = chain->n * chain->geometry.payload_bits;
  int errors = 0;

  *flagged = 0;
  for (int k = 0; k < cfec_chain_frames(chain); k++) {
    const cfec_expected_frame_t *frame = cfec_chain_frame(chain, k);
    const uint8_t *payload = cfec_channel_payload(channel, frame->frame_count);
    if (!payload) {
      printf("frame %d: unknown frame count %d\n", k, frame->frame_count);
      errors++;
      continue;
    }
    for (int b = 0; b < CFEC_BLOCKS_PER_FRAME; b++) {
      if (frame->block_flagged[b]) {
        (*flagged)++;
        continue;
      }
      for (int q = b * block_bits; q < (b + 1) * block_bits; q++) {
        int beat = q / output->beat_bits;
        int bit = q % output->beat_bits;
        int value = (frame->data[beat * frame->beat_bytes + bit / 8] >> (bit % 8)) & 1;
        if (value != payload[q]) {
          printf("frame %d (count %d) block %d: unflagged block differs from the payload\n", k,
                 frame->frame_count, b);
          errors++;
          break;
        }
      }
    }
  }
  return errors;
}

/* CFG_MODE and CTRL.APPLY in the middle of the frame before the one named,
   as the top-level testbench writes them */
static void apply_when_due(cfec_chain_t *chain, const cfec_case_t *spec, int *done) {
  int frames[2] = {spec->apply_frame, spec->return_apply_frame};
  int modes[2] = {spec->apply_mode,
                  spec->config.modulation | (spec->config.core_enable << 4) |
                      (spec->config.gate_enable << 8)};
  int step = done[0] ? 1 : 0;
  int first_clocks = chain->geometry.overhead_clocks + cfec_data_clocks(spec->cores);
  cfec_config_t config = spec->config;

  if (step > 1 || done[step] || frames[step] < 0) return;
  if (chain->read_state != CFEC_READ_SYNCED || chain->next_frame != frames[step]) return;
  if (chain->read_time - chain->valid_clock > first_clocks / 2) return;
  config.modulation = modes[step] & 1;
  config.core_enable = (modes[step] >> 4) & 0xF;
  config.gate_enable = (modes[step] >> 8) & 1;
  cfec_chain_apply(chain, &config);
  done[step] = 1;
}

static int run_case(const char *path, long clocks, int trace) {
  cfec_case_t spec;
  cfec_channel_t channel;
  cfec_chain_t chain;
  cfec_channel_clock_t in;
  int flagged;
  int applied[2] = {0, 0};
  int errors = 0;

  if (cfec_case_load(&spec, path)) return 1;
  if (clocks <= 0) clocks = spec.clocks;
  if (cfec_channel_init(&channel, &spec)) return 1;
  if (cfec_chain_init(&chain, spec.n, &spec.config)) return 1;
  chain.trace_resyncs = trace;

  for (long clock = 0; clock < clocks; clock++) {
    int rst_n = clock >= 4;
    if (clock == spec.datapath_reset_clock) rst_n = 0;
    cfec_channel_next(&channel, &in);
    if (!rst_n) cfec_channel_restart_groups(&channel);
    cfec_chain_clock(&chain, rst_n, &in);
    apply_when_due(&chain, &spec, applied);
  }
  if ((spec.apply_frame >= 0 && !applied[0]) || (spec.return_apply_frame >= 0 && !applied[1])) {
    printf("case %s: an apply of the case never went out\n", spec.name);
    errors = 1;
  }

  errors += check_payload(&chain, &channel, &flagged);
  printf("case %s: %d frames out, first frame %d, %ld substituted lanes, %ld resyncs, "
         "%ld skew overflows, %d flagged blocks, %d errors\n",
         spec.name, cfec_chain_frames(&chain),
         cfec_chain_frames(&chain) ? cfec_chain_frame(&chain, 0)->frame_count : -1,
         chain.substituted_lanes, chain.resyncs, chain.skew_overflows, flagged, errors);
  if (trace) {
    for (int k = 0; k < chain.read_total; k++) {
      const cfec_read_frame_t *read = &chain.reads[k];
      printf("  read %d: frame %d at %ld, lanes %d %d %d %d, %d usable%s\n", k, read->frame_count,
             read->read_time, read->source[0], read->source[1], read->source[2], read->source[3],
             read->usable, read->discontinuity ? ", discontinuity" : "");
    }
  }
  for (int p = 0; p < CFEC_CORES; p++) {
    const cfec_aligner_t *aligner = &chain.aligner[p];
    printf("  lane %d: state %d, id %d, %d frames, %d locks\n", p, aligner->state,
           aligner->accepted_id, aligner->frame_total, aligner->lock_epoch);
  }
  {
    int reasons[8] = {0};
    for (int k = 0; k < cfec_chain_frames(&chain); k++) {
      const cfec_expected_frame_t *frame = cfec_chain_frame(&chain, k);
      for (int b = 0; b < CFEC_BLOCKS_PER_FRAME; b++) {
        for (int r = 0; r < 6; r++) reasons[r] += (frame->block_reasons[b] >> r) & 1;
      }
    }
    printf("  flag reasons: row pair %d, column pair %d, W0 flip %d, erased %d, start %d, "
           "next start %d\n",
           reasons[0], reasons[1], reasons[2], reasons[3], reasons[4], reasons[5]);
  }
  {
    const cfec_activity_t *activity = cfec_decoder_activity(chain.decoder);
    printf("  decoder: %ld reads, %ld nonzero, %ld commits, %ld flip writes\n", activity->reads,
           activity->nonzero, activity->commits, activity->flip_writes);
  }
  cfec_chain_free(&chain);
  cfec_channel_free(&channel);
  return errors != 0;
}

/* Soft bits of random samples and variances, one line each:
   modulation variance sample soft_b0 soft_b1 */
static int dump_combiner(const char *path, long count) {
  FILE *file = fopen(path, "w");
  cfec_random_t random;

  if (!file) return 1;
  cfec_random_seed(&random, "combiner_sweep", "samples");
  for (long k = 0; k < count; k++) {
    int modulation = (int)(cfec_random_next(&random) & 1);
    int variance = (int)(cfec_random_next(&random) % 4096) + 16;
    int sample = (int)(cfec_random_next(&random) % 256) - 128;
    int u[3], v[3];
    if (k % 8 == 0) variance = (int)(cfec_random_next(&random) % 65536);
    cfec_thresholds(modulation, variance, u, v);
    int b0 = cfec_soft_bit_b0(modulation, sample, u, v);
    int b1 = modulation == CFEC_16QAM ? cfec_soft_bit_b1(sample, u) : 0;
    fprintf(file, "%d %d %d %d %d\n", modulation, variance, sample, b0, b1);
  }
  fclose(file);
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 3) return usage();
  if (!strcmp(argv[1], "run")) return run_case(argv[2], argc > 3 ? atol(argv[3]) : 0, 0);
  if (!strcmp(argv[1], "trace")) return run_case(argv[2], argc > 3 ? atol(argv[3]) : 0, 1);
  if (!strcmp(argv[1], "combiner")) return dump_combiner(argv[2], argc > 3 ? atol(argv[3]) : 200000);
  return usage();
}
