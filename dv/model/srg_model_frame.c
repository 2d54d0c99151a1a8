/* Outer loop of one frame */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

void srg_frame_decode_full(const srg_build_t *build, const srg_code_t *code,
                           const srg_isi_t *isi, int sigma, int outer_max, int inner,
                           const int8_t *y, uint32_t *bits, uint8_t *decisions,
                           srg_outcome_t *outcome)
{
    int n = srg_code_n(code);
    int k = srg_code_k(code);
    srg_dec_t *dec = srg_dec_new(code);
    int8_t *apriori = (int8_t *)calloc((size_t)n, 1);
    int8_t *eq_ext = (int8_t *)malloc((size_t)n);
    int8_t *lambda = (int8_t *)malloc((size_t)n);
    int8_t *dec_ext = (int8_t *)malloc((size_t)n);
    uint8_t *decided = (uint8_t *)malloc((size_t)n);
    int pass;
    int i;

    if (srg_code_check(build, code) != 0) {
        fprintf(stderr, "srg_model: frame with a code profile that fails check 0x%04x\n",
                (unsigned)srg_code_check(build, code));
        abort();
    }
    if (!dec || !apriori || !eq_ext || !lambda || !dec_ext || !decided) {
        fprintf(stderr, "srg_model: cannot set up the frame\n");
        abort();
    }

    memset(outcome, 0, sizeof *outcome);
    for (pass = 1; pass <= outer_max; pass++) {
        int stop_iter;
        int unsat;
        int stopped;

        /* Equalize with the a-priori LLRs held at the start of the pass */
        srg_eq_pass_bits(build, isi, sigma, n, y, pass == 1 ? NULL : apriori, eq_ext, NULL);

        /* Store the extrinsic LLRs as codes, deinterleave and decode */
        for (i = 0; i < n; i++)
            eq_ext[i] = (int8_t)srg_xc_store(SRG_XC_FROM_EQ, eq_ext[i]);
        for (i = 0; i < n; i++)
            lambda[i] = eq_ext[srg_ileave_pos(code, i)];
        stopped = srg_dec_pass(dec, lambda, pass == 1, inner, &stop_iter, dec_ext, decided,
                               &unsat);

        if (stopped) {
            outcome->converged = 1;
            outcome->outer = pass;
            outcome->inner = stop_iter;
            outcome->unsat = 0;
            break;
        }
        if (pass == outer_max) {
            outcome->converged = 0;
            outcome->outer = outer_max;
            outcome->inner = inner;
            outcome->unsat = unsat;
            break;
        }

        /* Store the decoder output as codes, interleaved into the next a-priori LLRs */
        for (i = 0; i < n; i++)
            apriori[srg_ileave_pos(code, i)] = (int8_t)srg_xc_store(SRG_XC_FROM_DEC, dec_ext[i]);
    }

    /* Pack the information bits */
    for (i = 0; i < k / 32; i++)
        bits[i] = 0;
    for (i = 0; i < k; i++)
        bits[i / 32] |= (uint32_t)decided[i] << (i % 32);
    if (decisions)
        memcpy(decisions, decided, (size_t)n);

    srg_dec_free(dec);
    free(apriori);
    free(eq_ext);
    free(lambda);
    free(dec_ext);
    free(decided);
}

void srg_frame_decode(const srg_build_t *build, const srg_code_t *code, const srg_isi_t *isi,
                      int sigma, int outer_max, int inner, const int8_t *y,
                      uint32_t *bits, srg_outcome_t *outcome)
{
    srg_frame_decode_full(build, code, isi, sigma, outer_max, inner, y, bits, NULL, outcome);
}
