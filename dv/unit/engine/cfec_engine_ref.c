#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

int engine_ref_init(int side);
void engine_ref_decide(int syndrome, int *decoded, int *accept, int *flips, int *first, int *second);
int engine_ref_syndrome(int count, int first, int second, int third);

#ifdef __cplusplus
}
#endif

/* Field of 2N elements and the extended t=2 BCH code of the Interface
   specification, Component code. Arithmetic is done bitwise here, without
   log tables. */
static int degree;
static int field_size;
static int codeword_length;
static int syndrome_width;
static int polynomial;

/* Every pattern of up to two positions, indexed by its syndrome */
static signed char *pattern_weight;
static short *pattern_first;
static short *pattern_second;

/* Decision of every syndrome value */
static unsigned char *outcome_decoded;
static unsigned char *outcome_accept;
static unsigned char *outcome_flips;
static short *outcome_first;
static short *outcome_second;

static int inconsistencies;

/* Product table, and the locator of every position */
static unsigned char *products;
static int *position_locator;
static int *locator_to_position;

static int field_multiply(int left, int right)
{
    int product = 0;
    for (int bit = 0; bit < degree; bit++) {
        if ((right >> bit) & 1)
            product ^= left << bit;
    }
    for (int bit = 2 * degree - 2; bit >= degree; bit--) {
        if ((product >> bit) & 1)
            product ^= polynomial << (bit - degree);
    }
    return product;
}

static int product(int left, int right)
{
    return products[left * field_size + right];
}

static int field_power(int base, int exponent)
{
    int result = 1;
    for (int step = 0; step < exponent; step++)
        result = product(result, base);
    return result;
}

static void build_arithmetic(void)
{
    products = (unsigned char *)malloc(field_size * field_size);
    for (int left = 0; left < field_size; left++)
        for (int right = 0; right < field_size; right++)
            products[left * field_size + right] = field_multiply(left, right);

    position_locator = (int *)malloc(sizeof(int) * codeword_length);
    locator_to_position = (int *)malloc(sizeof(int) * field_size);
    for (int value = 0; value < field_size; value++)
        locator_to_position[value] = -1;
    for (int position = 0; position < codeword_length - 1; position++) {
        position_locator[position] = field_power(2, codeword_length - 2 - position);
        locator_to_position[position_locator[position]] = position;
    }
}

/* Syndrome {P, S3, S1} of a single one at a position */
static int position_syndrome(int position)
{
    if (position == codeword_length - 1)
        return 1 << (2 * degree);
    int locator = position_locator[position];
    int cube = field_power(locator, 3);
    return (1 << (2 * degree)) | (cube << degree) | locator;
}

static int locator_position(int locator)
{
    return locator_to_position[locator];
}

static void note_inconsistency(int syndrome, const char *what)
{
    if (inconsistencies < 10)
        fprintf(stderr, "engine reference: syndrome 0x%x: %s\n", syndrome, what);
    inconsistencies++;
}

static void enumerate_patterns(void)
{
    int *contribution = (int *)malloc(sizeof(int) * codeword_length);
    for (int position = 0; position < codeword_length; position++)
        contribution[position] = position_syndrome(position);

    for (int syndrome = 0; syndrome < (1 << syndrome_width); syndrome++)
        pattern_weight[syndrome] = -1;

    pattern_weight[0] = 0;
    for (int first = 0; first < codeword_length; first++) {
        int single = contribution[first];
        if (pattern_weight[single] >= 0)
            note_inconsistency(single, "two patterns share a syndrome");
        pattern_weight[single] = 1;
        pattern_first[single] = first;
        for (int second = first + 1; second < codeword_length; second++) {
            int pair = contribution[first] ^ contribution[second];
            if (pattern_weight[pair] >= 0)
                note_inconsistency(pair, "two patterns share a syndrome");
            pattern_weight[pair] = 2;
            pattern_first[pair] = first;
            pattern_second[pair] = second;
        }
    }
    free(contribution);
}

/* Decision table of the Interface specification, Decoding decision. Roots of
   the quadratic are found by trying every field element. */
static void decide(int syndrome)
{
    int mask = field_size - 1;
    int s1 = syndrome & mask;
    int s3 = (syndrome >> degree) & mask;
    int parity = (syndrome >> (2 * degree)) & 1;
    int cube = field_power(s1, 3);
    int flips = 0;
    int first = 0;
    int second = 0;
    int accept = 0;

    if (s1 == 0 && s3 == 0) {
        if (parity) {
            accept = 1;
            flips = 1;
            first = codeword_length - 1;
        }
    } else if (s1 == 0) {
        accept = 0;
    } else if (s3 == cube) {
        accept = 1;
        first = locator_position(s1);
        if (parity) {
            flips = 1;
        } else {
            flips = 2;
            second = codeword_length - 1;
        }
    } else if (!parity) {
        /* x^2 + S1 x + (S3 + S1^3)/S1 = 0, multiplied through by S1 */
        int roots[2];
        int count = 0;
        for (int x = 1; x < field_size; x++) {
            int value = product(s1, product(x, x)) ^ product(product(s1, s1), x) ^ s3 ^ cube;
            if (value == 0) {
                if (count < 2)
                    roots[count] = x;
                count++;
            }
        }
        if (count == 2) {
            accept = 1;
            flips = 2;
            first = locator_position(roots[0]);
            second = locator_position(roots[1]);
        }
    }

    if (flips == 2 && first > second) {
        int swap = first;
        first = second;
        second = swap;
    }

    outcome_decoded[syndrome] = syndrome != 0;
    outcome_accept[syndrome] = accept;
    outcome_flips[syndrome] = flips;
    outcome_first[syndrome] = first;
    outcome_second[syndrome] = second;

    /* The table must flip exactly the unique pattern of weight one or two */
    int weight = pattern_weight[syndrome];
    if (syndrome == 0)
        return;
    if (!accept && weight > 0)
        note_inconsistency(syndrome, "rejected, but a pattern of weight two or less has it");
    if (accept && (weight != flips || pattern_first[syndrome] != first
                   || (flips == 2 && pattern_second[syndrome] != second)))
        note_inconsistency(syndrome, "accepted flips differ from the enumerated pattern");
}

int engine_ref_init(int side)
{
    codeword_length = 2 * side;
    degree = 0;
    while ((1 << degree) < codeword_length)
        degree++;
    field_size = 1 << degree;
    syndrome_width = 2 * degree + 1;
    switch (degree) {
    case 8:
        polynomial = 0x11d;
        break;
    case 6:
        polynomial = 0x43;
        break;
    case 4:
        polynomial = 0x13;
        break;
    default:
        fprintf(stderr, "engine reference: no field for N = %d\n", side);
        return -1;
    }

    int values = 1 << syndrome_width;
    pattern_weight = (signed char *)malloc(values);
    pattern_first = (short *)malloc(sizeof(short) * values);
    pattern_second = (short *)malloc(sizeof(short) * values);
    outcome_decoded = (unsigned char *)malloc(values);
    outcome_accept = (unsigned char *)malloc(values);
    outcome_flips = (unsigned char *)malloc(values);
    outcome_first = (short *)malloc(sizeof(short) * values);
    outcome_second = (short *)malloc(sizeof(short) * values);
    inconsistencies = 0;

    build_arithmetic();
    for (int position = 0; position < codeword_length - 1; position++) {
        if (locator_to_position[position_locator[position]] != position)
            note_inconsistency(0, "two positions share a locator");
    }
    enumerate_patterns();
    for (int syndrome = 0; syndrome < values; syndrome++)
        decide(syndrome);
    return inconsistencies;
}

/* Outcome of one syndrome, flips in increasing position order */
void engine_ref_decide(int syndrome, int *decoded, int *accept, int *flips, int *first, int *second)
{
    syndrome &= (1 << syndrome_width) - 1;
    *decoded = outcome_decoded[syndrome];
    *accept = outcome_accept[syndrome];
    *flips = outcome_flips[syndrome];
    *first = outcome_first[syndrome];
    *second = outcome_second[syndrome];
}

/* Syndrome of a set of positions, each given once */
int engine_ref_syndrome(int count, int first, int second, int third)
{
    int positions[3] = {first, second, third};
    int syndrome = 0;
    for (int index = 0; index < count && index < 3; index++)
        syndrome ^= position_syndrome(positions[index]);
    return syndrome;
}
