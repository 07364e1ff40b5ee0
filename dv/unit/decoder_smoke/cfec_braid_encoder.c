/* Braid encoder for the decoder smoke test, written from the code definition alone. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif
void cfec_smoke_init(int side, int seed);
void cfec_smoke_encode(int index);
int cfec_smoke_bit(int index, int row, int column);
int cfec_smoke_random(int range);
#ifdef __cplusplus
}
#endif

#define MAX_N 128
#define HISTORY 16

static int block_side;
static int field_degree;
static int generator_degree;
static uint8_t generator[2 * 8 + 1]; /* binary coefficients, index is the power */
static uint8_t blocks[HISTORY][MAX_N][MAX_N];
static uint64_t random_state;

static uint32_t next_random(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return (uint32_t)(random_state >> 11);
}

/* Minimal polynomial of alpha^k over GF(2), by multiplying out its conjugates */
static int minimal_polynomial(int k, const int *exp_table, const int *log_table, uint8_t *out)
{
    int order = (1 << field_degree) - 1;
    int poly[9] = {1};
    int degree = 0;
    int exponent = k % order;

    do {
        int root = exp_table[exponent];
        int next[9] = {0};
        for (int i = 0; i <= degree; i++) {
            next[i + 1] ^= poly[i];
            if (poly[i] != 0) {
                next[i] ^= exp_table[(log_table[poly[i]] + log_table[root]) % order];
            }
        }
        degree++;
        memcpy(poly, next, sizeof(poly));
        exponent = (exponent * 2) % order;
    } while (exponent != k % order);

    for (int i = 0; i <= degree; i++) {
        if (poly[i] > 1) {
            fprintf(stderr, "minimal polynomial is not binary\n");
            exit(1);
        }
        out[i] = (uint8_t)poly[i];
    }
    return degree;
}

void cfec_smoke_init(int side, int seed)
{
    int primitive;
    int exp_table[512];
    int log_table[256];
    uint8_t first[9] = {0};
    uint8_t third[9] = {0};
    int first_degree;
    int third_degree;

    block_side = side;
    field_degree = 0;
    while ((1 << field_degree) < 2 * side) {
        field_degree++;
    }
    switch (field_degree) {
    case 8: primitive = 0x11D; break;
    case 6: primitive = 0x43; break;
    case 4: primitive = 0x13; break;
    default: fprintf(stderr, "unsupported block side %d\n", side); exit(1);
    }

    int value = 1;
    for (int i = 0; i < (1 << field_degree) - 1; i++) {
        exp_table[i] = value;
        log_table[value] = i;
        value <<= 1;
        if (value & (1 << field_degree)) {
            value ^= primitive;
        }
    }

    first_degree = minimal_polynomial(1, exp_table, log_table, first);
    third_degree = minimal_polynomial(3, exp_table, log_table, third);
    generator_degree = first_degree + third_degree;
    memset(generator, 0, sizeof(generator));
    for (int i = 0; i <= first_degree; i++) {
        for (int j = 0; j <= third_degree; j++) {
            generator[i + j] ^= first[i] & third[j];
        }
    }

    memset(blocks, 0, sizeof(blocks));
    random_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)seed;
    next_random();
}

/* Encodes block index from the one before it; block 0 follows an all-zero block */
void cfec_smoke_encode(int index)
{
    int length = 2 * block_side;
    int payload = block_side - generator_degree - 1;
    uint8_t (*current)[MAX_N] = blocks[index % HISTORY];
    uint8_t (*previous)[MAX_N] = blocks[(index + HISTORY - 1) % HISTORY];
    static uint8_t zero_block[MAX_N][MAX_N];

    if (index == 0) {
        previous = zero_block;
    }

    for (int row = 0; row < block_side; row++) {
        uint8_t word[2 * MAX_N];
        uint8_t remainder[2 * MAX_N]; /* index is the power of x */
        int parity = 0;

        for (int position = 0; position < block_side; position++) {
            word[position] = previous[position][row];
        }
        for (int position = block_side; position < block_side + payload; position++) {
            word[position] = next_random() & 1;
        }

        /* Information times x^(2m), reduced modulo g(x) */
        memset(remainder, 0, sizeof(remainder));
        for (int position = 0; position < block_side + payload; position++) {
            remainder[length - 2 - position] = word[position];
        }
        for (int power = length - 2; power >= generator_degree; power--) {
            if (remainder[power]) {
                for (int i = 0; i <= generator_degree; i++) {
                    remainder[power - generator_degree + i] ^= generator[i];
                }
            }
        }
        for (int position = block_side + payload; position < length - 1; position++) {
            word[position] = remainder[length - 2 - position];
        }
        for (int position = 0; position < length - 1; position++) {
            parity ^= word[position];
        }
        word[length - 1] = (uint8_t)parity;

        for (int column = 0; column < block_side; column++) {
            current[row][column] = word[block_side + column];
        }
    }
}

int cfec_smoke_bit(int index, int row, int column)
{
    return blocks[index % HISTORY][row][column];
}

int cfec_smoke_random(int range)
{
    return (int)(next_random() % (uint32_t)range);
}
