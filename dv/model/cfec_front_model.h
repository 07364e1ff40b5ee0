#ifndef CFEC_FRONT_MODEL_H
#define CFEC_FRONT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CFEC_CORES 4
#define CFEC_TRIBS 8
#define CFEC_BLOCKS_PER_FRAME 6
#define CFEC_MAX_LANES (CFEC_MAX_N_FRONT * CFEC_MAX_N_FRONT / 128)
#define CFEC_MAX_N_FRONT 128
#define CFEC_ALIGN_WORD 0xB5C63E0F4A93D271ull
#define CFEC_SILENT_EDGE 8

enum { CFEC_QPSK = 0, CFEC_16QAM = 1 };

/* Soft bit packing {hard, magnitude[1:0]} */
#define CFEC_SOFT_HARD(soft) (((soft) >> 2) & 1)
#define CFEC_SOFT_MAG(soft) ((soft) & 3)

/* GEOMETRY */
typedef struct cfec_geometry {
  int n;
  int lanes;             /* complex samples per core per clock */
  int core_bits;         /* N^2/64 */
  int trib_bits;         /* N^2/128 */
  int payload_bits;      /* N-2m-1 */
  int rows_per_write;    /* N/16 */
  int overhead_clocks;   /* 256 / core_bits */
} cfec_geometry_t;

void cfec_geometry_init(cfec_geometry_t *geometry, int n);

/* Per modulation: bits per DP symbol, DP symbols per clock, overhead symbols */
int cfec_bits_per_symbol(int modulation);
int cfec_symbols_per_clock(const cfec_geometry_t *geometry, int modulation);
int cfec_overhead_symbols(int modulation);
int cfec_data_clocks(int cores);
int cfec_frame_symbols(const cfec_geometry_t *geometry, int modulation, int cores);

/* A DP symbol holds four components (XI, XQ, YI, YQ), each with bits b0 and b1.
   Bit 2*component+k of the packed byte is bk of that component. */
void cfec_clock_word_position(const cfec_geometry_t *geometry, int modulation, int word_bit,
                              int *symbol, int *component, int *bit);

/* Interleaver map of one frame. For row r' and column c of the frame (index
   r'*N+c), the logical tributary and the bit index in that tributary's frame
   stream. */
typedef struct cfec_interleave_map {
  int n;
  int cores;
  int *tributary;
  int *index;
} cfec_interleave_map_t;

int cfec_interleave_map_init(cfec_interleave_map_t *map, int n, int cores);
void cfec_interleave_map_free(cfec_interleave_map_t *map);

/* Lane marker */
uint64_t cfec_marker_encode(int core_id, int modulation, int three_core, int frame_count);
int cfec_marker_check(uint64_t marker);

/* ID below 4 and check bits 51:48 right for bits 3:0 */
int cfec_marker_id_check(uint64_t marker);

/* CONFIGURATION */
typedef struct cfec_config {
  int modulation;
  int core_enable;  /* 4 bits, physical cores */
  int gate_enable;
  int aw_tolerance;
  int lock_count;
  int unlock_count;
  int id_persist;
  int read_margin;
  int lost_frames;
  int reliability_threshold;
  int ewma_shift;
  int ber_edge;
  int fault_level;
  int fault_enter;
  int fault_exit;
} cfec_config_t;

void cfec_config_reset(cfec_config_t *config);
int cfec_config_cores(const cfec_config_t *config);

/* A count field of zero acts as one */
int cfec_at_least_one(int count);

/* COMBINER AND TRACKER */
typedef struct cfec_tracker_trib {
  int64_t ewma;          /* E, 8 fraction bits */
  int64_t ewma_history[2]; /* E after groups g-1 and g-2 */
  uint32_t sum;
  int factor;            /* F of the current group, clamped */
  int effective_variance; /* of the quantizer set in force */
  int thresholds[3];     /* u1..u3 */
  int sign_thresholds[3]; /* v1..v3 */
} cfec_tracker_trib_t;

typedef struct cfec_tracker_core {
  int faulted;           /* decided state */
  int bad_run;
  int good_run;
  int latest_fault;      /* state after the last group that ended */
  int untaken_fault;     /* any fault after an older group that no set change took */
  int erase;             /* erasure of the quantizer set in force */
  int fault_events;      /* times the core became faulted */
} cfec_tracker_core_t;

typedef struct cfec_tracker {
  cfec_geometry_t geometry;
  int group;             /* current group, -1 before the first strobe */
  int in_group;          /* valid clocks count only inside a group */
  int group_clocks;
  int last_length;       /* valid clocks of the last group that ended */
  cfec_tracker_trib_t trib[CFEC_TRIBS];
  cfec_tracker_core_t core[CFEC_CORES];
  uint64_t ber_margin[CFEC_TRIBS];
  uint64_t ber_samples;
  int fault_events;
} cfec_tracker_t;

void cfec_tracker_reset(cfec_tracker_t *tracker, int n);

/* Quantizer thresholds from an effective variance */
void cfec_thresholds(int modulation, int variance, int *u, int *v);

/* A clock word of one core is silent when every value of its symbol lanes is
   below CFEC_SILENT_EDGE */
int cfec_silent_word(const cfec_geometry_t *geometry, int modulation, const int8_t *in_i,
                     const int8_t *in_q);

/* Soft bits of one sample value against a tributary's thresholds */
int cfec_soft_bit_b0(int modulation, int sample, const int *u, const int *v);
int cfec_soft_bit_b1(int sample, const int *u);

/* One valid input clock. in_i and in_q are [core][lane]. soft is
   [core][symbol] packed soft symbols (3 bits per component bit, see
   cfec_soft_symbol), erased is [core]. */
typedef struct cfec_soft_symbol {
  uint8_t soft[4][2];    /* [component][bit] */
  uint8_t erased;
} cfec_soft_symbol_t;

void cfec_tracker_clock(cfec_tracker_t *tracker, const cfec_config_t *config, int strobe,
                        const int *factor, const int8_t in_i[CFEC_CORES][CFEC_MAX_LANES],
                        const int8_t in_q[CFEC_CORES][CFEC_MAX_LANES],
                        cfec_soft_symbol_t out[CFEC_CORES][CFEC_MAX_LANES / 2]);

/* FRAME ALIGNER */
enum { CFEC_HUNT = 0, CFEC_CHECK = 1, CFEC_LOCK = 2 };

typedef struct cfec_aligned_frame {
  long start;            /* symbol index of the frame start in the core stream */
  long data_clock;       /* valid clock in which data clock 0 is written */
  long unlocked;         /* valid clock in which the lane left lock, LONG_MAX while locked */
  int modulation;        /* active when the frame was found */
  int frame_count;
  int core_id;           /* accepted ID after this frame's marker, -1 none */
  int lock_epoch;        /* increments at every lock */
  int matched;           /* its alignment word matched, else its data clocks carry the missed mark */
} cfec_aligned_frame_t;

typedef struct cfec_aligner {
  int state;
  int count;
  int misses;
  long expected;
  long position;         /* next symbol offset to test */
  int lock_epoch;
  int frame_count;
  int have_count;
  int candidate_id;
  int candidate_run;
  int accepted_id;
  int lock_lost_events;
  int left_epoch;        /* lock that ended last, 0 none */
  int left_id;           /* its accepted ID */
  long left_symbol;      /* first data symbol of the missed frame */
  long left_clock;       /* valid clock in which that lock ended, LONG_MAX until known */
  cfec_aligned_frame_t *frames;
  int frame_total;
  int frame_capacity;
} cfec_aligner_t;

/* Soft symbol stream of one physical core since rst_n */
typedef struct cfec_symbol_stream {
  cfec_soft_symbol_t *symbol;
  long *clock;           /* input clock of each symbol */
  long length;
  long capacity;
} cfec_symbol_stream_t;

/* Valid clock in which a lane writes data clock d of a frame, -1 before its
   first symbol has arrived */
long cfec_data_clock_written(const cfec_geometry_t *geometry, int modulation,
                             const cfec_symbol_stream_t *stream, long frame_start, int data_clock);

void cfec_aligner_reset(cfec_aligner_t *aligner);

/* Back to hunt at once, as on a change of modulation or core count */
void cfec_aligner_hunt(cfec_aligner_t *aligner, long position);

/* Lock epoch and accepted ID that a decision sees when it takes the valid
   clocks before a given one. The epoch is -1 when the lane is unlocked then. */
int cfec_aligner_epoch_before(const cfec_aligner_t *aligner, long before, int *accepted_id);
void cfec_aligner_free(cfec_aligner_t *aligner);

/* Test every frame offset whose 32 overhead symbols are in the stream */
void cfec_aligner_advance(cfec_aligner_t *aligner, const cfec_config_t *config,
                          const cfec_geometry_t *geometry, const cfec_symbol_stream_t *stream);

/* Soft bits of data clock d of an aligned frame, core_bits soft bits in clock
   word order, or -1 when not yet received */
int cfec_frame_data_clock(const cfec_geometry_t *geometry, int modulation,
                          const cfec_symbol_stream_t *stream, long frame_start, int data_clock,
                          uint8_t *soft, int *erased);

#ifdef __cplusplus
}
#endif

#endif
