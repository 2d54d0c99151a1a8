/* Decoder unit testbench: codes, channel LLRs and the reference decoder */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

/* Verilator builds this file as C++, so keep the exported names plain */
#ifdef __cplusplus
extern "C" {
#endif

#define CTXS 2
#define LAYER_EDGES 32

typedef struct {
    srg_code_t code;
    srg_dec_t *dec;
    int n;
    int k;
    int8_t lambda[SRG_MODEL_NMAX];
    uint8_t tx_code[SRG_MODEL_NMAX];
    int8_t ext[SRG_MODEL_NMAX];
    uint8_t ext_code[SRG_MODEL_NMAX];
    uint8_t decisions[SRG_MODEL_NMAX];
    int stopped;
    int stop_iter;
    int unsat;
} dec_ctx_t;

static dec_ctx_t ctxs[CTXS];
static uint64_t rng_state = 1;

static uint32_t rng_next(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 11);
}

static int rng_below(int limit)
{
    return (int)(rng_next() % (uint32_t)limit);
}

static double rng_gauss(void)
{
    double u1 = (rng_next() + 1.0) / 4294967297.0;
    double u2 = (rng_next() + 1.0) / 4294967297.0;

    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

void dec_dpi_seed(int seed)
{
    rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)(uint32_t)seed;
    if (rng_state == 0)
        rng_state = 1;
    for (int i = 0; i < 8; i++)
        rng_next();
}

int dec_dpi_random(int limit)
{
    return rng_below(limit);
}

static void ctx_setup(dec_ctx_t *c)
{
    c->n = srg_code_n(&c->code);
    c->k = srg_code_k(&c->code);
}

/* Load a code profile file into a context; returns the header word or -1 */
int dec_dpi_code_file(int ctx, const char *path)
{
    dec_ctx_t *c = &ctxs[ctx];

    memset(&c->code, 0, sizeof c->code);
    if (srg_code_load_file(path, &c->code) != 0) {
        fprintf(stderr, "dec_dpi: cannot load %s\n", path);
        return -1;
    }
    ctx_setup(c);
    return (int)srg_code_hdr_word(&c->code);
}

/* Make a random legal code; returns the header word.
   Every column is placed in a random layer first, then layers are topped up
   with further distinct columns up to the degree limit. */
int dec_dpi_code_random(int ctx, int zdiv, int nb, int mb, int extra, int nmax)
{
    dec_ctx_t *c = &ctxs[ctx];
    srg_build_t build = {nmax == 16384 ? 3 : 2, nmax};
    int layer_cols[SRG_MODEL_LAYERS][64];
    int degree[SRG_MODEL_LAYERS];
    int z = zdiv * 32;
    int nent = 0;

    memset(&c->code, 0, sizeof c->code);
    memset(degree, 0, sizeof degree);
    c->code.zdiv = zdiv;
    c->code.nb = nb;
    c->code.mb = mb;
    c->code.scale = 1 + rng_below(16);
    c->code.ilv = (nb % 4 == 0) ? rng_below(3) : (nb % 2 == 0) ? rng_below(2) : 0;

    for (int col = 0; col < nb; col++) {
        int layer = col < mb ? col : rng_below(mb);

        while (degree[layer] >= LAYER_EDGES)
            layer = (layer + 1) % mb;
        layer_cols[layer][degree[layer]++] = col;
    }
    for (int layer = 0; layer < mb; layer++) {
        for (int add = 0; add < extra; add++) {
            int col = rng_below(nb);
            int dup = 0;

            for (int e = 0; e < degree[layer]; e++)
                dup |= layer_cols[layer][e] == col;
            if (!dup && degree[layer] < LAYER_EDGES)
                layer_cols[layer][degree[layer]++] = col;
        }
    }
    for (int layer = 0; layer < mb; layer++) {
        /* Shuffle the layer so the column order is not sorted */
        for (int e = degree[layer] - 1; e > 0; e--) {
            int other = rng_below(e + 1);
            int tmp = layer_cols[layer][e];

            layer_cols[layer][e] = layer_cols[layer][other];
            layer_cols[layer][other] = tmp;
        }
        for (int e = 0; e < degree[layer]; e++) {
            int last = e == degree[layer] - 1;
            int shift = rng_below(z);

            if (nent < SRG_MODEL_NENT_MAX)
                c->code.ent[nent++] = (uint16_t)(layer_cols[layer][e] | (shift << 6) | (last << 14));
        }
    }
    c->code.nent = nent;
    if (srg_code_check(&build, &c->code) != 0) {
        fprintf(stderr, "dec_dpi: random code fails check 0x%x\n", srg_code_check(&build, &c->code));
        return -1;
    }
    ctx_setup(c);
    return (int)srg_code_hdr_word(&c->code);
}

int dec_dpi_code_ent(int ctx, int index)
{
    return ctxs[ctx].code.ent[index];
}

int dec_dpi_n(int ctx)
{
    return ctxs[ctx].n;
}

int dec_dpi_k(int ctx)
{
    return ctxs[ctx].k;
}

/* Start a frame: fresh reference decoder state */
int dec_dpi_frame_new(int ctx)
{
    dec_ctx_t *c = &ctxs[ctx];

    srg_dec_free(c->dec);
    c->dec = srg_dec_new(&c->code);
    return c->dec ? 0 : -1;
}

/* Channel LLRs of a pass, stored as the equalizer's codes.
   kind 0: uniform random in -31..31
   kind 1: all-zero codeword, mean mu/8 and deviation sigma/8
   kind 2: all-zero codeword, strong positive LLRs 16..31
   The reference decoder takes the expanded codes, as the lanes read them. */
void dec_dpi_lambda(int ctx, int kind, int mu8, int sigma8)
{
    dec_ctx_t *c = &ctxs[ctx];

    for (int i = 0; i < c->n; i++) {
        int v;
        int code;

        if (kind == 0) {
            v = rng_below(63) - 31;
        } else if (kind == 1) {
            double x = mu8 / 8.0 + sigma8 / 8.0 * rng_gauss();

            v = (int)lrint(x);
        } else {
            v = 16 + rng_below(16);
        }
        if (v > 31)
            v = 31;
        if (v < -31)
            v = -31;
        code = srg_xc_code(SRG_XC_FROM_EQ, v);
        c->tx_code[srg_ileave_pos(&c->code, i)] = (uint8_t)code;
        c->lambda[i] = (int8_t)srg_xc_expand(SRG_XC_FROM_EQ, code);
    }
}

/* Channel code at transmitted position j */
int dec_dpi_tx_code(int ctx, int j)
{
    return ctxs[ctx].tx_code[j];
}

/* One reference decoder pass; returns 1 when the frame stopped */
int dec_dpi_pass(int ctx, int first_pass, int iters)
{
    dec_ctx_t *c = &ctxs[ctx];

    memset(c->ext, 0, sizeof c->ext);
    c->stopped = srg_dec_pass(c->dec, c->lambda, first_pass, iters, &c->stop_iter, c->ext,
                              c->decisions, &c->unsat);
    for (int i = 0; i < c->n; i++)
        c->ext_code[srg_ileave_pos(&c->code, i)] = (uint8_t)srg_xc_code(SRG_XC_FROM_DEC, c->ext[i]);
    return c->stopped;
}

int dec_dpi_stop_iter(int ctx)
{
    return ctxs[ctx].stop_iter;
}

int dec_dpi_unsat(int ctx)
{
    return ctxs[ctx].unsat;
}

/* Code of the extrinsic LLR at transmitted position j */
int dec_dpi_ext_code(int ctx, int j)
{
    return ctxs[ctx].ext_code[j];
}

int dec_dpi_decision(int ctx, int i)
{
    return ctxs[ctx].decisions[i];
}

#ifdef __cplusplus
}
#endif
