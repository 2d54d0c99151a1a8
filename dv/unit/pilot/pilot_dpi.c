/* Pilot unit testbench helpers */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PILOT_PREFIX   8
#define PILOT_PERIOD   16
#define PILOT_EXTRA    4
#define PILOT_LEN_MAX  (PILOT_PREFIX + 8 * PILOT_PERIOD)
#define PILOT_TAPS_MAX (3 + 1 + PILOT_EXTRA)

static struct {
    uint32_t rng;
    int isi_mem;
    int periods_log2;
    uint32_t seq;
    int count;
    int yi[PILOT_LEN_MAX];
    int yq[PILOT_LEN_MAX];
    int hi[PILOT_TAPS_MAX];
    int hq[PILOT_TAPS_MAX];
    int limits;
} state;

static uint32_t next_random(void)
{
    uint32_t x = state.rng;

    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    state.rng = x;
    return x;
}

void pilot_dpi_seed(int seed)
{
    state.rng = 0x7f4a7c15u ^ (uint32_t)seed;
    if (state.rng == 0)
        state.rng = 1;
    (void)next_random();
}

int pilot_dpi_random(int lo, int hi)
{
    return lo + (int)(next_random() % (uint32_t)(hi - lo + 1));
}

/* Symbol components of index u: b_I in bit 0, b_Q in bit 1, bit 0 maps to +1 */
static int symbol_i(int u)
{
    return (u & 1) ? -1 : 1;
}

static int symbol_q(int u)
{
    return (u & 2) ? -1 : 1;
}

static int seq_symbol(uint32_t seq, int m)
{
    return (int)((seq >> (2 * (m & 15))) & 3u);
}

/* Periodic autocorrelation of the 16 symbols: 1 when zero at every nonzero shift */
int pilot_dpi_perfect(int seq)
{
    int shift;

    for (shift = 1; shift < PILOT_PERIOD; shift++) {
        int re = 0;
        int im = 0;
        int m;

        for (m = 0; m < PILOT_PERIOD; m++) {
            int a = seq_symbol((uint32_t)seq, m);
            int b = seq_symbol((uint32_t)seq, m + shift);

            /* a times the conjugate of b */
            re += symbol_i(a) * symbol_i(b) + symbol_q(a) * symbol_q(b);
            im += symbol_q(a) * symbol_i(b) - symbol_i(a) * symbol_q(b);
        }
        if (re != 0 || im != 0)
            return 0;
    }
    return 1;
}

/* Pilot symbol index of preamble sample i, i may lie below zero */
int pilot_dpi_symbol(int seq, int i)
{
    return seq_symbol((uint32_t)seq, ((i + PILOT_PREFIX) % PILOT_PERIOD + PILOT_PERIOD) % PILOT_PERIOD);
}

/* Start a preamble for the second reading of the estimate */
void pilot_dpi_begin(int isi_mem, int periods_code, int seq)
{
    state.isi_mem = isi_mem;
    state.periods_log2 = periods_code & 3;
    state.seq = (uint32_t)seq;
    state.count = 0;
}

void pilot_dpi_sample(int iq)
{
    if (state.count >= PILOT_LEN_MAX) {
        fprintf(stderr, "pilot_dpi: more than %d pilot samples\n", PILOT_LEN_MAX);
        return;
    }
    state.yi[state.count] = (int8_t)(uint8_t)(iq & 0xff);
    state.yq[state.count] = (int8_t)(uint8_t)((iq >> 8) & 0xff);
    state.count++;
}

/* Limit cases of the estimate's components, one bit each */
enum {
    LIMIT_LOW = 1,
    LIMIT_HIGH = 2,
    EXACT_LOW = 4,
    EXACT_HIGH = 8
};

/* Round a correlation sum, halves up, and limit it to 8 bits */
static int round_tap(long sum, int periods_log2, int *limits)
{
    long periods = 1L << periods_log2;
    long biased = sum + 8 * periods;
    long divisor = 16L << periods_log2;
    long quotient = biased / divisor;

    if (biased % divisor != 0 && biased < 0)
        quotient--;
    if (quotient > 127) {
        *limits |= LIMIT_HIGH;
        return 127;
    }
    if (quotient < -128) {
        *limits |= LIMIT_LOW;
        return -128;
    }
    if (quotient == 127)
        *limits |= EXACT_HIGH;
    if (quotient == -128)
        *limits |= EXACT_LOW;
    return (int)quotient;
}

/* Estimate of the preamble given so far; 0 unless it holds every pilot sample */
int pilot_dpi_estimate(void)
{
    int length = PILOT_PREFIX + (PILOT_PERIOD << state.periods_log2);
    int taps = state.isi_mem + 1 + PILOT_EXTRA;
    int k;

    if (state.count != length)
        return 0;
    state.limits = 0;
    for (k = 0; k < taps; k++) {
        long ci = 0;
        long cq = 0;
        int i;

        for (i = PILOT_PREFIX; i < length; i++) {
            int u = pilot_dpi_symbol((int)state.seq, i - k);

            ci += (long)state.yi[i] * symbol_i(u) + (long)state.yq[i] * symbol_q(u);
            cq += (long)state.yq[i] * symbol_i(u) - (long)state.yi[i] * symbol_q(u);
        }
        state.hi[k] = round_tap(ci, state.periods_log2, &state.limits);
        state.hq[k] = round_tap(cq, state.periods_log2, &state.limits);
    }
    return 1;
}

/* Tap k of the last estimate, I in [7:0] and Q in [15:8] */
int pilot_dpi_tap(int k)
{
    if (k < 0 || k >= state.isi_mem + 1 + PILOT_EXTRA)
        return 0;
    return (int)((uint32_t)(uint8_t)state.hi[k] | ((uint32_t)(uint8_t)state.hq[k] << 8));
}

/* Bit 0 a component limited at -128, 1 at 127, 2 a component of exactly -128, 3 of 127 */
int pilot_dpi_limits(void)
{
    return state.limits;
}

#ifdef __cplusplus
}
#endif
