/* Component code of Cuamba-FEC. */
#include "cfec_code.h"

#include <string.h>

/* FIELD */
static unsigned primitive_poly(int m) {
  switch (m) {
    case 8:
      return 0x11D;
    case 6:
      return 0x43;
    case 4:
      return 0x13;
    default:
      return 0;
  }
}

unsigned cfec_gf_mul(const cfec_code_t *code, unsigned left, unsigned right) {
  if (left == 0 || right == 0) return 0;
  return code->antilog[code->log[left] + code->log[right]];
}

unsigned cfec_gf_inv(const cfec_code_t *code, unsigned value) {
  if (value == 0) return 0;
  return code->antilog[(code->order - code->log[value]) % code->order];
}

unsigned cfec_gf_pow(const cfec_code_t *code, unsigned value, int exponent) {
  if (value == 0) return exponent == 0 ? 1 : 0;
  long e = ((long)code->log[value] * exponent) % code->order;
  if (e < 0) e += code->order;
  return code->antilog[e];
}

unsigned cfec_position_locator(const cfec_code_t *code, int position) {
  return code->antilog[(code->length - 2 - position) % code->order];
}

/* SYNDROME PACKING */
uint32_t cfec_pack_syndrome(const cfec_code_t *code, unsigned s1, unsigned s3, unsigned parity) {
  return (uint32_t)s1 | ((uint32_t)s3 << code->m) | ((uint32_t)(parity & 1) << (2 * code->m));
}

unsigned cfec_syndrome_s1(const cfec_code_t *code, uint32_t syndrome) {
  return syndrome & code->order;
}

unsigned cfec_syndrome_s3(const cfec_code_t *code, uint32_t syndrome) {
  return (syndrome >> code->m) & code->order;
}

unsigned cfec_syndrome_parity(const cfec_code_t *code, uint32_t syndrome) {
  return (syndrome >> (2 * code->m)) & 1;
}

/* GENERATOR */
/* Minimal polynomial of alpha^k over GF(2), coefficients by power. */
static int minimal_poly(const cfec_code_t *code, int k, uint8_t *coeff) {
  unsigned product[CFEC_MAX_FIELD];
  int degree = 0;
  int exponent = k % code->order;

  memset(product, 0, sizeof(product));
  product[0] = 1;
  do {
    unsigned root = code->antilog[exponent];
    for (int i = degree + 1; i > 0; i--) {
      product[i] = product[i - 1] ^ cfec_gf_mul(code, product[i], root);
    }
    product[0] = cfec_gf_mul(code, product[0], root);
    degree++;
    exponent = (exponent * 2) % code->order;
  } while (exponent != k % code->order);

  for (int i = 0; i <= degree; i++) coeff[i] = (uint8_t)product[i];
  return degree;
}

unsigned long cfec_code_size(void) {
  return sizeof(cfec_code_t);
}

int cfec_code_init(cfec_code_t *code, int n) {
  int m;

  memset(code, 0, sizeof(*code));
  switch (n) {
    case 128:
      m = 8;
      break;
    case 32:
      m = 6;
      break;
    case 8:
      m = 4;
      break;
    default:
      return -1;
  }
  code->n = n;
  code->m = m;
  code->length = 2 * n;
  code->parity_bits = 2 * m + 1;
  code->info_bits = 2 * n - 2 * m - 1;
  code->payload_bits = n - 2 * m - 1;
  code->order = (1 << m) - 1;
  code->poly = primitive_poly(m);

  /* Log tables */
  unsigned value = 1;
  code->log[0] = -1;
  for (int i = 0; i < code->order; i++) {
    code->antilog[i] = (uint16_t)value;
    code->antilog[i + code->order] = (uint16_t)value;
    code->log[value] = (int16_t)i;
    value <<= 1;
    if (value & (1u << m)) value ^= code->poly;
  }

  /* Position map */
  for (int i = 0; i < CFEC_MAX_FIELD; i++) code->locator_position[i] = -1;
  for (int p = 0; p < code->length - 1; p++) {
    unsigned locator = cfec_position_locator(code, p);
    code->locator_position[locator] = (int16_t)p;
    code->position_syndrome[p] =
        cfec_pack_syndrome(code, locator, cfec_gf_pow(code, locator, 3), 1);
  }
  code->position_syndrome[code->length - 1] = cfec_pack_syndrome(code, 0, 0, 1);

  /* g(x) = m1(x) m3(x) */
  uint8_t m1[CFEC_MAX_FIELD];
  uint8_t m3[CFEC_MAX_FIELD];
  int d1 = minimal_poly(code, 1, m1);
  int d3 = minimal_poly(code, 3, m3);
  if (d1 + d3 != 2 * m) return -1;
  for (int i = 0; i <= d1; i++) {
    for (int j = 0; j <= d3; j++) code->generator[i + j] ^= (uint8_t)(m1[i] & m3[j]);
  }
  return 0;
}

/* ENCODER */
void cfec_encode_row(const cfec_code_t *code, const uint8_t *info, uint8_t *codeword) {
  int degree = 2 * code->m;
  uint8_t remainder[2 * 8];
  uint8_t overall = 0;

  /* Long division, highest power first; remainder[i] is the coefficient of x^i */
  memset(remainder, 0, sizeof(remainder));
  for (int i = 0; i < code->info_bits; i++) {
    uint8_t feedback = (uint8_t)((info[i] & 1) ^ remainder[degree - 1]);
    for (int j = degree - 1; j > 0; j--) {
      remainder[j] = (uint8_t)(remainder[j - 1] ^ (feedback & code->generator[j]));
    }
    remainder[0] = (uint8_t)(feedback & code->generator[0]);
    codeword[i] = info[i] & 1;
    overall ^= codeword[i];
  }

  for (int j = 0; j < degree; j++) {
    codeword[code->info_bits + j] = remainder[degree - 1 - j];
    overall ^= remainder[degree - 1 - j];
  }
  codeword[code->length - 1] = overall;
}

uint32_t cfec_syndrome(const cfec_code_t *code, const uint8_t *word) {
  uint32_t syndrome = 0;
  for (int p = 0; p < code->length; p++) {
    if (word[p] & 1) syndrome ^= code->position_syndrome[p];
  }
  return syndrome;
}

/* DECISION */
cfec_decision_t cfec_decide(const cfec_code_t *code, uint32_t syndrome) {
  cfec_decision_t result = {CFEC_DECIDE_REJECT, 0, {-1, -1}};
  unsigned s1 = cfec_syndrome_s1(code, syndrome);
  unsigned s3 = cfec_syndrome_s3(code, syndrome);
  unsigned parity = cfec_syndrome_parity(code, syndrome);
  int last = code->length - 1;

  if (s1 == 0) {
    if (s3 != 0) return result;
    if (parity == 0) {
      result.outcome = CFEC_DECIDE_ZERO;
      return result;
    }
    result.outcome = CFEC_DECIDE_FLIP;
    result.count = 1;
    result.position[0] = last;
    return result;
  }

  unsigned s1_cubed = cfec_gf_pow(code, s1, 3);
  if (s3 == s1_cubed) {
    result.outcome = CFEC_DECIDE_FLIP;
    result.position[0] = code->locator_position[s1];
    result.count = 1;
    if (parity == 0) {
      result.position[1] = last;
      result.count = 2;
    }
    return result;
  }

  if (parity == 1) return result;

  /* x^2 + S1 x + c, c = (S3 + S1^3) / S1; the roots are found by search */
  unsigned constant = cfec_gf_mul(code, s3 ^ s1_cubed, cfec_gf_inv(code, s1));
  int found = 0;
  unsigned roots[2] = {0, 0};
  for (unsigned x = 1; x <= (unsigned)code->order && found < 2; x++) {
    unsigned value = cfec_gf_mul(code, x, x) ^ cfec_gf_mul(code, s1, x) ^ constant;
    if (value == 0) roots[found++] = x;
  }
  if (found != 2 || roots[0] == roots[1]) return result;

  int first = code->locator_position[roots[0]];
  int second = code->locator_position[roots[1]];
  result.outcome = CFEC_DECIDE_FLIP;
  result.count = 2;
  result.position[0] = first < second ? first : second;
  result.position[1] = first < second ? second : first;
  return result;
}

/* STAIRCASE BLOCKS */
void cfec_encode_block(const cfec_code_t *code, const uint8_t *previous, const uint8_t *payload,
                       uint8_t *block) {
  int n = code->n;
  uint8_t info[CFEC_MAX_LEN];
  uint8_t codeword[CFEC_MAX_LEN];

  for (int r = 0; r < n; r++) {
    for (int p = 0; p < n; p++) info[p] = previous ? previous[p * n + r] : 0;
    memcpy(info + n, payload + r * code->payload_bits, (size_t)code->payload_bits);
    cfec_encode_row(code, info, codeword);
    memcpy(block + r * n, codeword + n, (size_t)n);
  }
}

void cfec_block_payload(const cfec_code_t *code, const uint8_t *block, uint8_t *payload) {
  for (int r = 0; r < code->n; r++) {
    memcpy(payload + r * code->payload_bits, block + r * code->n, (size_t)code->payload_bits);
  }
}
