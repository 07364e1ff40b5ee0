/* Component code of Cuamba-FEC: field, extended BCH encoder and decision. */
#ifndef CFEC_CODE_H
#define CFEC_CODE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CFEC_MAX_N 128
#define CFEC_MAX_LEN (2 * CFEC_MAX_N)
#define CFEC_MAX_FIELD 256

/* Bits are held one per byte (0 or 1). A block is N*N bytes, B[row*N+column]. */
typedef struct cfec_code {
  int n;             /* block side N */
  int m;             /* field degree, 2N = 2^m */
  int length;        /* codeword length 2N */
  int parity_bits;   /* 2m+1 */
  int info_bits;     /* 2N-2m-1 */
  int payload_bits;  /* N-2m-1 per block row */
  int order;         /* 2^m - 1 */
  unsigned poly;     /* primitive polynomial with its x^m term */
  uint16_t antilog[2 * CFEC_MAX_FIELD];
  int16_t log[CFEC_MAX_FIELD];         /* log[0] = -1 */
  int16_t locator_position[CFEC_MAX_FIELD]; /* position of a nonzero locator */
  uint32_t position_syndrome[CFEC_MAX_LEN];  /* {P, S3, S1} of a one at p */
  uint8_t generator[2 * 8 + 1];        /* g(x) coefficients, index = power */
} cfec_code_t;

/* Outcome of one decode of the decision table */
enum {
  CFEC_DECIDE_ZERO = 0,    /* zero syndrome */
  CFEC_DECIDE_FLIP = 1,    /* flip count is 1 or 2, positions given */
  CFEC_DECIDE_REJECT = 2
};

typedef struct cfec_decision {
  int outcome;
  int count;         /* number of positions to flip, 0 to 2 */
  int position[2];   /* increasing order */
} cfec_decision_t;

/* Bytes to allocate for a cfec_code_t, for callers that cannot see it */
unsigned long cfec_code_size(void);

/* Set up the code for block side n (128, 32 or 8). Returns 0, or -1 for an
   unsupported size. */
int cfec_code_init(cfec_code_t *code, int n);

/* Field arithmetic on polynomial-basis elements */
unsigned cfec_gf_mul(const cfec_code_t *code, unsigned left, unsigned right);
unsigned cfec_gf_inv(const cfec_code_t *code, unsigned value);
unsigned cfec_gf_pow(const cfec_code_t *code, unsigned value, int exponent);

/* Locator alpha^(2N-2-p) of position p < 2N-1 */
unsigned cfec_position_locator(const cfec_code_t *code, int position);

/* Syndrome packing: bits m-1:0 S1, 2m-1:m S3, 2m P */
uint32_t cfec_pack_syndrome(const cfec_code_t *code, unsigned s1, unsigned s3, unsigned parity);
unsigned cfec_syndrome_s1(const cfec_code_t *code, uint32_t syndrome);
unsigned cfec_syndrome_s3(const cfec_code_t *code, uint32_t syndrome);
unsigned cfec_syndrome_parity(const cfec_code_t *code, uint32_t syndrome);

/* Systematic encoder: info_bits bits in, 2N-bit codeword out */
void cfec_encode_row(const cfec_code_t *code, const uint8_t *info, uint8_t *codeword);

/* Syndrome {P, S3, S1} of a 2N-bit word */
uint32_t cfec_syndrome(const cfec_code_t *code, const uint8_t *word);

/* Decision table of a t=2 bounded-distance decode */
cfec_decision_t cfec_decide(const cfec_code_t *code, uint32_t syndrome);

/* Staircase block encoder. previous is B(i-1) (N*N bits, or NULL for the
   all-zero B(-1)), payload is N rows of payload_bits bits, block is B(i). */
void cfec_encode_block(const cfec_code_t *code, const uint8_t *previous, const uint8_t *payload,
                       uint8_t *block);

/* Payload of a block back out, N rows of payload_bits bits */
void cfec_block_payload(const cfec_code_t *code, const uint8_t *block, uint8_t *payload);

#ifdef __cplusplus
}
#endif

#endif
