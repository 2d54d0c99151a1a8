/* Pilot preamble and tap estimation */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

#define TAP_MIN  (-128)
#define TAP_MAX  127

static int32_t shift_floor(int32_t x, int bits)
{
    if (x >= 0)
        return x >> bits;
    return -((-x + ((int32_t)1 << bits) - 1) >> bits);
}

static int8_t limit_tap(int32_t x, int *limited)
{
    if (x < TAP_MIN) {
        *limited = 1;
        return (int8_t)TAP_MIN;
    }
    if (x > TAP_MAX) {
        *limited = 1;
        return (int8_t)TAP_MAX;
    }
    return (int8_t)x;
}

static uint32_t tap_half(int8_t tap_i, int8_t tap_q)
{
    return (uint32_t)(uint8_t)tap_i | ((uint32_t)(uint8_t)tap_q << 8);
}

int srg_pilot_len(uint32_t est_ctrl)
{
    if (SRG_EST_MODE(est_ctrl) == SRG_EST_OFF)
        return 0;
    return SRG_PILOT_PREFIX + (SRG_PILOT_PERIOD << SRG_EST_PERIODS(est_ctrl));
}

int srg_pilot_symbol(uint32_t seq, int i)
{
    int m = (i + SRG_PILOT_PREFIX) % SRG_PILOT_PERIOD;

    return (int)((seq >> (2 * m)) & 3u);
}

void srg_estimate(const srg_build_t *build, uint32_t est_ctrl, uint32_t seq, const int8_t *y,
                  srg_est_t *est)
{
    int m = SRG_EST_PERIODS(est_ctrl);
    int len = SRG_PILOT_PREFIX + (SRG_PILOT_PERIOD << m);
    int k;
    int i;

    memset(est, 0, sizeof *est);
    est->taps = build->isi_mem + 5;
    for (k = 0; k < est->taps; k++) {
        int32_t ci = 0;
        int32_t cq = 0;

        /* Correlate with the conjugated pilot k symbols back */
        for (i = SRG_PILOT_PREFIX; i < len; i++) {
            int u = srg_pilot_symbol(seq, i - k);
            int xi = 1 - 2 * (u & 1);
            int xq = 1 - 2 * ((u >> 1) & 1);
            int yi = y[2 * i];
            int yq = y[2 * i + 1];

            ci += yi * xi + yq * xq;
            cq += yq * xi - yi * xq;
        }
        est->ci[k] = ci;
        est->cq[k] = cq;

        /* Round halves up and limit to 8 bits */
        est->hi[k] = limit_tap(shift_floor(ci + 8 * (1 << m), 4 + m), &est->sat);
        est->hq[k] = limit_tap(shift_floor(cq + 8 * (1 << m), 4 + m), &est->sat);
    }
}

void srg_est_words(const srg_build_t *build, const srg_est_t *est, int tag,
                   uint32_t words[SRG_EST_WORDS])
{
    int mem = build->isi_mem;
    int k;

    memset(words, 0, SRG_EST_WORDS * sizeof words[0]);

    /* Taps 0 to L in the tap registers, tap 3 reading zero at the reduced size */
    for (k = 0; k <= mem; k++)
        words[SRG_EST_WORD_TAPS_LO + k / 2] |= tap_half(est->hi[k], est->hq[k]) << (16 * (k & 1));

    /* Taps L+1 to L+4 in the extra registers */
    for (k = 0; k < 4; k++)
        words[SRG_EST_WORD_EXTRA_LO + k / 2] |=
            tap_half(est->hi[mem + 1 + k], est->hq[mem + 1 + k]) << (16 * (k & 1));

    words[SRG_EST_WORD_INFO] = ((uint32_t)tag & 0xffffu) | ((uint32_t)(est->sat & 1) << SRG_EST_INFO_SAT);
}

void srg_est_apply(const srg_build_t *build, const srg_est_t *est, int mode, srg_isi_t *isi)
{
    int mem = build->isi_mem;
    int k;

    if (mode == SRG_EST_MAIN || mode == SRG_EST_ALL) {
        for (k = 0; k <= mem; k++) {
            isi->hi[k] = est->hi[k];
            isi->hq[k] = est->hq[k];
        }
    }
    if (mode == SRG_EST_ALL) {
        for (k = 0; k < 4; k++) {
            isi->xi[k] = est->hi[mem + 1 + k];
            isi->xq[k] = est->hq[mem + 1 + k];
        }
    }
}

int srg_frame_decode_pilot(const srg_build_t *build, const srg_code_t *code,
                           const srg_isi_t *isi, uint32_t est_ctrl, uint32_t seq, int sigma,
                           int outer_max, int inner, const int8_t *y, uint32_t *bits,
                           uint8_t *decisions, srg_outcome_t *outcome, srg_est_t *est)
{
    int len = srg_pilot_len(est_ctrl);
    srg_isi_t used = *isi;
    srg_est_t local;

    if (est)
        memset(est, 0, sizeof *est);
    if (len == 0) {
        srg_frame_decode_full(build, code, isi, sigma, outer_max, inner, y, bits, decisions,
                              outcome);
        return 0;
    }

    /* Estimate, then decode the data samples with the taps of the mode */
    srg_estimate(build, est_ctrl, seq, y, &local);
    srg_est_apply(build, &local, SRG_EST_MODE(est_ctrl), &used);
    srg_frame_decode_full(build, code, &used, sigma, outer_max, inner, y + 2 * len, bits,
                          decisions, outcome);
    if (est)
        *est = local;
    return 1;
}
