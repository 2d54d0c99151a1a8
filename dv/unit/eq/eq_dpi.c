/* Equalizer unit testbench shim to the reference model */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/srg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define EQ_DPI_SYMBOLS  (SRG_MODEL_NMAX / 2)

enum {
    SAMPLES_RANDOM = 0,
    SAMPLES_RAILS = 1,
    SAMPLES_CLEAN = 2
};

enum {
    EXTRA_NONE = 0,
    EXTRA_RANDOM = 1,
    EXTRA_RAILS = 2
};

static struct {
    uint32_t rng;
    int isi_mem;
    int nmax;
    int nsym;
    int nbits;
    int sigma;
    srg_isi_t isi;
    int8_t y[2 * EQ_DPI_SYMBOLS];
    int8_t prior[2 * EQ_DPI_SYMBOLS];
    uint8_t prior_code[2 * EQ_DPI_SYMBOLS];
    int8_t ext[2 * EQ_DPI_SYMBOLS];
    uint8_t symbol[EQ_DPI_SYMBOLS + 4];
} frame;

static uint32_t next_random(void)
{
    uint32_t x = frame.rng;

    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    frame.rng = x;
    return x;
}

static int random_range(int lo, int hi)
{
    return lo + (int)(next_random() % (uint32_t)(hi - lo + 1));
}

static int clamp8(int x)
{
    return x < -128 ? -128 : (x > 127 ? 127 : x);
}

/* Give a-priori LLR j the code of value, and the model the value of that code */
static void set_prior(int j, int value)
{
    int code = srg_xc_code(SRG_XC_FROM_DEC, value);

    frame.prior_code[j] = (uint8_t)code;
    frame.prior[j] = (int8_t)srg_xc_expand(SRG_XC_FROM_DEC, code);
}

int eq_dpi_random(int lo, int hi)
{
    return random_range(lo, hi);
}

void eq_dpi_seed(int seed)
{
    frame.rng = 0x9e3779b9u ^ (uint32_t)seed;
    if (frame.rng == 0)
        frame.rng = 1;
    (void)next_random();
}

/* Make one frame: taps, extra taps, samples and a-priori LLRs */
void eq_dpi_frame(int isi_mem, int nmax, int nsym, int sigma, int samples, int with_prior,
                  int extra)
{
    int taps = isi_mem + 1;
    int k;
    int n;

    if (nsym > EQ_DPI_SYMBOLS) {
        fprintf(stderr, "eq_dpi: %d symbols is above %d\n", nsym, EQ_DPI_SYMBOLS);
        abort();
    }
    memset(&frame.isi, 0, sizeof frame.isi);
    frame.isi_mem = isi_mem;
    frame.nmax = nmax;
    frame.nsym = nsym;
    frame.sigma = sigma;

    /* Draw the taps, a clean frame gets a decaying profile */
    for (k = 0; k < taps; k++) {
        if (samples == SAMPLES_CLEAN) {
            int span = 48 >> k;

            frame.isi.hi[k] = (int8_t)(k == 0 ? random_range(56, 72) : random_range(-span, span));
            frame.isi.hq[k] = (int8_t)(k == 0 ? random_range(-8, 8) : random_range(-span / 2, span / 2));
        } else {
            frame.isi.hi[k] = (int8_t)random_range(-128, 127);
            frame.isi.hq[k] = (int8_t)random_range(-128, 127);
        }
    }

    for (n = 0; n < nsym + taps; n++)
        frame.symbol[n] = (uint8_t)random_range(0, 3);

    for (n = 0; n < nsym; n++) {
        if (samples == SAMPLES_RAILS) {
            frame.y[2 * n] = (int8_t)(random_range(0, 1) ? 127 : -128);
            frame.y[2 * n + 1] = (int8_t)(random_range(0, 1) ? 127 : -128);
        } else if (samples == SAMPLES_CLEAN) {
            int si = 0;
            int sq = 0;

            /* Symbol n of the frame is symbol[n + taps - 1], earlier ones precede the frame */
            for (k = 0; k < taps; k++) {
                int u = frame.symbol[n + taps - 1 - k];
                int xi = 1 - 2 * (u & 1);
                int xq = 1 - 2 * ((u >> 1) & 1);

                si += frame.isi.hi[k] * xi - frame.isi.hq[k] * xq;
                sq += frame.isi.hi[k] * xq + frame.isi.hq[k] * xi;
            }
            frame.y[2 * n] = (int8_t)clamp8(si / 2);
            frame.y[2 * n + 1] = (int8_t)clamp8(sq / 2);
        } else {
            frame.y[2 * n] = (int8_t)random_range(-128, 127);
            frame.y[2 * n + 1] = (int8_t)random_range(-128, 127);
        }
        set_prior(2 * n, with_prior ? random_range(-31, 31) : 0);
        set_prior(2 * n + 1, with_prior ? random_range(-31, 31) : 0);
    }

    /* Draw the extra taps, and give half the LLRs small magnitudes on the soft value slope */
    if (extra == EXTRA_NONE)
        return;
    for (k = 0; k < 4; k++) {
        if (extra == EXTRA_RAILS) {
            frame.isi.xi[k] = (int8_t)(random_range(0, 1) ? 127 : -128);
            frame.isi.xq[k] = (int8_t)(random_range(0, 1) ? 127 : -128);
        } else {
            frame.isi.xi[k] = (int8_t)random_range(-48, 48);
            frame.isi.xq[k] = (int8_t)random_range(-48, 48);
        }
    }
    if (with_prior) {
        for (n = 0; n < 2 * nsym; n++) {
            if (random_range(0, 1))
                set_prior(n, random_range(-9, 9));
        }
    }
}

/* Make an 8PSK frame of nbits coded bits: taps, extra taps, ceil(nbits / 3) samples and
   nbits a-priori LLRs. The pads past nbits are left to the model. */
void eq_dpi_frame8(int isi_mem, int nmax, int nbits, int sigma, int with_prior, int extra)
{
    int nsym = (nbits + 2) / 3;
    int k;
    int n;

    if (nbits > nmax || nbits > SRG_MODEL_NMAX) {
        fprintf(stderr, "eq_dpi: %d coded bits is above %d\n", nbits, nmax);
        abort();
    }
    memset(&frame.isi, 0, sizeof frame.isi);
    frame.isi.modulation = SRG_MOD_8PSK;
    frame.isi_mem = isi_mem;
    frame.nmax = nmax;
    frame.nsym = nsym;
    frame.nbits = nbits;
    frame.sigma = sigma;

    /* Draw the taps and the samples */
    for (k = 0; k <= isi_mem; k++) {
        frame.isi.hi[k] = (int8_t)random_range(-128, 127);
        frame.isi.hq[k] = (int8_t)random_range(-128, 127);
    }
    for (n = 0; n < nsym; n++) {
        frame.y[2 * n] = (int8_t)random_range(-128, 127);
        frame.y[2 * n + 1] = (int8_t)random_range(-128, 127);
    }
    for (n = 0; n < nbits; n++)
        set_prior(n, with_prior ? random_range(-31, 31) : 0);

    /* Draw the extra taps, and give half the LLRs small magnitudes */
    if (extra == EXTRA_NONE)
        return;
    for (k = 0; k < 4; k++) {
        frame.isi.xi[k] = (int8_t)random_range(-48, 48);
        frame.isi.xq[k] = (int8_t)random_range(-48, 48);
    }
    if (with_prior) {
        for (n = 0; n < nbits; n++) {
            if (random_range(0, 1))
                set_prior(n, random_range(-9, 9));
        }
    }
}

/* Taps 0 and 1, or 2 and 3, as in the ISI_TAPS registers */
int eq_dpi_taps_word(int high)
{
    uint32_t word = 0;
    int k;

    for (k = 0; k < 2; k++) {
        int tap = 2 * high + k;

        word |= (uint32_t)(uint8_t)frame.isi.hi[tap] << (16 * k);
        word |= (uint32_t)(uint8_t)frame.isi.hq[tap] << (16 * k + 8);
    }
    return (int)word;
}

/* Extra taps 0 and 1, or 2 and 3, as in the ISI_EXTRA registers */
int eq_dpi_extra_word(int high)
{
    uint32_t word = 0;
    int k;

    for (k = 0; k < 2; k++) {
        int tap = 2 * high + k;

        word |= (uint32_t)(uint8_t)frame.isi.xi[tap] << (16 * k);
        word |= (uint32_t)(uint8_t)frame.isi.xq[tap] << (16 * k + 8);
    }
    return (int)word;
}

/* Sample n, I in [7:0] and Q in [15:8] */
int eq_dpi_sample(int n)
{
    return (int)((uint32_t)(uint8_t)frame.y[2 * n] | ((uint32_t)(uint8_t)frame.y[2 * n + 1] << 8));
}

/* Code of a-priori LLR j, as the decoder writes it */
int eq_dpi_prior(int j)
{
    return frame.prior_code[j];
}

/* Any code, negative zero included, for words outside the frame */
int eq_dpi_random_code(void)
{
    return random_range(0, 2 * SRG_XCODE_LEVELS - 1);
}

/* Transmitted symbol of frame symbol n (n may be negative down to -isi_mem) */
int eq_dpi_symbol(int n)
{
    return frame.symbol[n + frame.isi_mem];
}

void eq_dpi_run(int with_prior)
{
    srg_build_t build;

    build.isi_mem = frame.isi_mem;
    build.nmax = frame.nmax;
    srg_eq_pass(&build, &frame.isi, frame.sigma, frame.nsym, frame.y,
                with_prior ? frame.prior : NULL, frame.ext);
}

/* 8PSK pass of the model over the frame of eq_dpi_frame8 */
void eq_dpi_run8(int with_prior)
{
    srg_build_t build;

    build.isi_mem = frame.isi_mem;
    build.nmax = frame.nmax;
    srg_eq_pass_bits(&build, &frame.isi, frame.sigma, frame.nbits, frame.y,
                     with_prior ? frame.prior : NULL, frame.ext, NULL);
}

int eq_dpi_ext(int j)
{
    return frame.ext[j];
}

/* Code the equalizer must write for extrinsic LLR j */
int eq_dpi_ext_code(int j)
{
    return srg_xc_code(SRG_XC_FROM_EQ, frame.ext[j]);
}

#ifdef __cplusplus
}
#endif
