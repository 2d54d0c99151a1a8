/* Layered min-sum decoder */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

#define POST_MAX     127
#define MIN_MAX      31
#define LLR_MAX      31
#define LAYER_EDGES  32

struct srg_dec {
    int z;
    int n;
    int scale;
    int layers;
    int nent;
    int layer_first[SRG_MODEL_LAYERS + 1];
    int col[SRG_MODEL_NENT_MAX];
    int shift[SRG_MODEL_NENT_MAX];

    /* Compressed message of each check, index layer * Z + t */
    uint8_t *min1;
    uint8_t *min2;
    uint8_t *idx;
    uint8_t *prod;

    /* Sign of the last variable message of each edge, index entry * Z + t */
    uint8_t *qsign;

    int *post;
};

static int sat8(int x)
{
    return x < -POST_MAX ? -POST_MAX : (x > POST_MAX ? POST_MAX : x);
}

static int clamp_llr(int x)
{
    return x < -LLR_MAX ? -LLR_MAX : (x > LLR_MAX ? LLR_MAX : x);
}

static int bit_of(const srg_dec_t *dec, int entry, int t)
{
    return dec->col[entry] * dec->z + (t + dec->shift[entry]) % dec->z;
}

/* Stored message of one edge */
static int old_message(const srg_dec_t *dec, int layer, int edge, int entry, int t)
{
    int check = layer * dec->z + t;
    int mag = edge == dec->idx[check] ? dec->min2[check] : dec->min1[check];

    return (dec->prod[check] ^ dec->qsign[entry * dec->z + t]) ? -mag : mag;
}

srg_dec_t *srg_dec_new(const srg_code_t *code)
{
    srg_build_t full = {3, SRG_MODEL_NMAX};
    srg_dec_t *dec;
    size_t checks;
    size_t edges;
    int e;

    if (srg_code_check(&full, code) != 0) {
        fprintf(stderr, "srg_model: code profile fails check 0x%04x\n",
                (unsigned)srg_code_check(&full, code));
        return NULL;
    }
    dec = (srg_dec_t *)calloc(1, sizeof *dec);
    if (!dec)
        return NULL;
    dec->z = code->zdiv * 32;
    dec->n = srg_code_n(code);
    dec->scale = code->scale;
    dec->nent = code->nent;

    /* Split the entry list into layers */
    dec->layer_first[0] = 0;
    for (e = 0; e < code->nent; e++) {
        dec->col[e] = srg_ent_col(code->ent[e]);
        dec->shift[e] = srg_ent_shift(code->ent[e]);
        if (srg_ent_last(code->ent[e]))
            dec->layer_first[++dec->layers] = e + 1;
    }

    checks = (size_t)dec->layers * (size_t)dec->z;
    edges = (size_t)dec->nent * (size_t)dec->z;
    dec->min1 = (uint8_t *)malloc(checks);
    dec->min2 = (uint8_t *)malloc(checks);
    dec->idx = (uint8_t *)malloc(checks);
    dec->prod = (uint8_t *)malloc(checks);
    dec->qsign = (uint8_t *)malloc(edges);
    dec->post = (int *)malloc(sizeof(int) * (size_t)dec->n);
    if (!dec->min1 || !dec->min2 || !dec->idx || !dec->prod || !dec->qsign || !dec->post) {
        srg_dec_free(dec);
        return NULL;
    }

    /* Fill the messages with nonzero values, as a reused context would hold, so that a
       missed fresh-context rule changes the results */
    memset(dec->min1, 17, checks);
    memset(dec->min2, 23, checks);
    memset(dec->idx, 1, checks);
    memset(dec->prod, 1, checks);
    memset(dec->qsign, 0, edges);
    return dec;
}

void srg_dec_free(srg_dec_t *dec)
{
    if (!dec)
        return;
    free(dec->min1);
    free(dec->min2);
    free(dec->idx);
    free(dec->prod);
    free(dec->qsign);
    free(dec->post);
    free(dec);
}

/* Update check t of one layer */
static void update_check(srg_dec_t *dec, int layer, int t, int fresh)
{
    int first = dec->layer_first[layer];
    int degree = dec->layer_first[layer + 1] - first;
    int check = layer * dec->z + t;
    int q[LAYER_EDGES];
    int min1 = MIN_MAX;
    int min2 = MIN_MAX;
    int idx = 0;
    int prod = 0;
    int m1;
    int m2;
    int e;

    /* Form the variable messages */
    for (e = 0; e < degree; e++) {
        int r_old = fresh ? 0 : old_message(dec, layer, e, first + e, t);

        q[e] = sat8(dec->post[bit_of(dec, first + e, t)] - r_old);
    }

    /* Find the two smallest magnitudes */
    for (e = 0; e < degree; e++) {
        int mag = q[e] < 0 ? -q[e] : q[e];

        if (mag > MIN_MAX)
            mag = MIN_MAX;
        if (mag < min1) {
            min2 = min1;
            min1 = mag;
            idx = e;
        } else if (mag < min2) {
            min2 = mag;
        }
        prod ^= q[e] < 0;
    }

    /* Store the scaled message */
    m1 = (min1 * dec->scale) >> 4;
    m2 = (min2 * dec->scale) >> 4;
    dec->min1[check] = (uint8_t)m1;
    dec->min2[check] = (uint8_t)m2;
    dec->idx[check] = (uint8_t)idx;
    dec->prod[check] = (uint8_t)prod;
    for (e = 0; e < degree; e++)
        dec->qsign[(first + e) * dec->z + t] = (uint8_t)(q[e] < 0);

    /* Add the new message to the posteriors */
    for (e = 0; e < degree; e++) {
        int mag = e == idx ? m2 : m1;
        int r_new = (prod ^ (q[e] < 0)) ? -mag : mag;

        dec->post[bit_of(dec, first + e, t)] = sat8(q[e] + r_new);
    }
}

/* Count the checks that the decisions leave unsatisfied */
static int count_unsat(const srg_dec_t *dec, const uint8_t *decisions)
{
    int unsat = 0;
    int layer;
    int t;
    int e;

    for (layer = 0; layer < dec->layers; layer++) {
        for (t = 0; t < dec->z; t++) {
            int parity = 0;

            for (e = dec->layer_first[layer]; e < dec->layer_first[layer + 1]; e++)
                parity ^= decisions[bit_of(dec, e, t)];
            unsat += parity;
        }
    }
    return unsat;
}

int srg_dec_pass(srg_dec_t *dec, const int8_t *lambda, int first_pass, int iters,
                 int *stop_iter, int8_t *ext, uint8_t *decisions, int *unsat)
{
    int layer;
    int iter;
    int t;
    int e;
    int v;

    /* Load the channel LLRs */
    for (v = 0; v < dec->n; v++)
        dec->post[v] = lambda[v];

    /* Rebuild the posteriors from the stored messages */
    if (!first_pass) {
        for (layer = 0; layer < dec->layers; layer++) {
            for (e = dec->layer_first[layer]; e < dec->layer_first[layer + 1]; e++) {
                for (t = 0; t < dec->z; t++) {
                    int bit = bit_of(dec, e, t);
                    int edge = e - dec->layer_first[layer];

                    dec->post[bit] = sat8(dec->post[bit] + old_message(dec, layer, edge, e, t));
                }
            }
        }
    }

    *stop_iter = 0;
    for (iter = 1; iter <= iters; iter++) {
        int fresh = first_pass && iter == 1;

        for (layer = 0; layer < dec->layers; layer++) {
            for (t = 0; t < dec->z; t++)
                update_check(dec, layer, t, fresh);
        }

        /* Decide and check the syndrome */
        for (v = 0; v < dec->n; v++)
            decisions[v] = (uint8_t)(dec->post[v] < 0);
        *unsat = count_unsat(dec, decisions);
        if (*unsat == 0) {
            *stop_iter = iter;
            return 1;
        }
    }

    /* Write the extrinsic LLRs */
    for (v = 0; ext && v < dec->n; v++)
        ext[v] = (int8_t)clamp_llr(dec->post[v] - lambda[v]);
    return 0;
}
