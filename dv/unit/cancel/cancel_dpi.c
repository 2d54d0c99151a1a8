/* Cancellation unit testbench shim to the reference model */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/srg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CANCEL_DPI_PAIRS    4
#define CANCEL_DPI_SYMBOLS  (4 + CANCEL_DPI_PAIRS + 1)

static struct {
    uint32_t rng;
    int isi_mem;
    srg_isi_t isi;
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

void cancel_dpi_seed(int seed)
{
    state.rng = 0x2545f491u ^ (uint32_t)seed;
    if (state.rng == 0)
        state.rng = 1;
    (void)next_random();
}

int cancel_dpi_random(int lo, int hi)
{
    return lo + (int)(next_random() % (uint32_t)(hi - lo + 1));
}

/* Count the soft values that differ from round(16 tanh(A / 4)) with its sign */
int cancel_dpi_table_errors(void)
{
    int errors = 0;
    int llr;

    for (llr = -31; llr <= 31; llr++) {
        int magnitude = llr < 0 ? -llr : llr;
        int table = (int)floor(16.0 * tanh(magnitude / 4.0) + 0.5);
        int expected = llr < 0 ? -table : table;
        int model = srg_soft_value(llr);

        if (model != expected) {
            fprintf(stderr, "cancel_dpi: soft value of %d is %d in the model, %d by the formula\n",
                    llr, model, expected);
            errors++;
        }
    }
    return errors;
}

int cancel_dpi_soft(int llr)
{
    return srg_soft_value(llr);
}

/* Code the decoder writes for an LLR, and the LLR the equalizer reads from a code */
int cancel_dpi_code(int llr)
{
    return srg_xc_code(SRG_XC_FROM_DEC, llr);
}

int cancel_dpi_expand(int code)
{
    return srg_xc_expand(SRG_XC_FROM_DEC, code);
}

/* Extra taps of the pass, tap j I in bits [16j+7:16j] and Q in [16j+15:16j+8] */
void cancel_dpi_taps(int isi_mem, long long extra)
{
    uint64_t word = (uint64_t)extra;
    int j;

    memset(&state.isi, 0, sizeof state.isi);
    state.isi_mem = isi_mem;
    for (j = 0; j < CANCEL_DPI_PAIRS; j++) {
        state.isi.xi[j] = (int8_t)(uint8_t)(word >> (16 * j));
        state.isi.xq[j] = (int8_t)(uint8_t)(word >> (16 * j + 8));
    }
}

/* A-priori LLR of code field index of a context */
static int llr_field(uint64_t context, int index)
{
    int code_w = SRG_XCODE_IDX_W + 1;
    int code = (int)((context >> (code_w * index)) & ((1u << code_w) - 1));

    return srg_xc_expand(SRG_XC_FROM_DEC, code);
}

/* Cancelled sample of one step by the model, I in [7:0] and Q in [15:8]
 *
 * The step is symbol n = L + 4 of a short frame whose symbols 0 to 3 carry
 * the context, pair j (symbol n-L-1-j) on symbol 3 - j. */
int cancel_dpi_sample(int sample, long long context)
{
    srg_build_t build;
    int8_t y[2 * CANCEL_DPI_SYMBOLS];
    int8_t apriori[2 * CANCEL_DPI_SYMBOLS];
    int8_t y_out[2 * CANCEL_DPI_SYMBOLS];
    int nsym = state.isi_mem + CANCEL_DPI_PAIRS + 1;
    int n = nsym - 1;
    int j;

    memset(y, 0, sizeof y);
    memset(apriori, 0, sizeof apriori);
    for (j = 0; j < CANCEL_DPI_PAIRS; j++) {
        apriori[2 * (3 - j)] = (int8_t)llr_field((uint64_t)context, 2 * j);
        apriori[2 * (3 - j) + 1] = (int8_t)llr_field((uint64_t)context, 2 * j + 1);
    }
    y[2 * n] = (int8_t)(uint8_t)sample;
    y[2 * n + 1] = (int8_t)(uint8_t)(sample >> 8);

    build.isi_mem = state.isi_mem;
    build.nmax = SRG_MODEL_NMAX;
    srg_cancel(&build, &state.isi, nsym, y, apriori, y_out);
    return (int)((uint32_t)(uint8_t)y_out[2 * n] | ((uint32_t)(uint8_t)y_out[2 * n + 1] << 8));
}

/* Unclamped cancelled sample by the formula of the specification
 *
 * Bit 0 is set when y'I lies outside -128 to 127 before the limit, bit 1 for
 * y'Q. Bits 16 and up hold the low 16 bits of the limited sample, which the
 * testbench compares with the model. */
int cancel_dpi_formula(int sample, long long context)
{
    int interference[2] = {0, 0};
    int result = 0;
    int component;
    int j;

    for (j = 0; j < CANCEL_DPI_PAIRS; j++) {
        int soft_i = srg_soft_value(llr_field((uint64_t)context, 2 * j));
        int soft_q = srg_soft_value(llr_field((uint64_t)context, 2 * j + 1));

        interference[0] += state.isi.xi[j] * soft_i - state.isi.xq[j] * soft_q;
        interference[1] += state.isi.xi[j] * soft_q + state.isi.xq[j] * soft_i;
    }
    for (component = 0; component < 2; component++) {
        int y = (int8_t)(uint8_t)(sample >> (8 * component));
        int shifted = (int)floor((interference[component] + 16) / 32.0);
        int out = y - shifted;

        if (out < -128 || out > 127)
            result |= 1 << component;
        out = out < -128 ? -128 : (out > 127 ? 127 : out);
        result |= (int)((uint32_t)(uint8_t)out << (16 + 8 * component));
    }
    return result;
}

#ifdef __cplusplus
}
#endif
