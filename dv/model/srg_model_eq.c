/* Equalizer pass */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

#define BM_MAX      511
#define LLR_MAX     31
#define WINDOW      128
#define WARMUP      16
#define STATES_MAX  64
#define EXTRA_TAPS  4
#define SOFT_TABLE  32
#define SAMPLE_MIN  (-128)
#define SAMPLE_MAX  127
#define ROT_COS     237
#define ROT_SIN     98
#define ROT_SHIFT   8
#define SOFT_C      118
#define SOFT_D      49
#define SOFT_SHIFT  11
#define PSK8_TAPS   5

/* round(16 tanh(a / 4)) for a = 0 .. 31 */
static const int8_t soft_table[SOFT_TABLE] = {
    0,  4,  7,  10, 12, 14, 14, 15, 15, 16, 16, 16, 16, 16, 16, 16,
    16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16,
};

/* Bits b0 + 2 b1 + 4 b2 of 8PSK symbol k */
static const int psk8_labels[8] = {0, 4, 5, 1, 3, 7, 6, 2};

/* QPSK labels are the symbol index */
static const int qpsk_labels[4] = {0, 1, 2, 3};

typedef struct {
    int taps;
    int states;
    int branches;
    int radix_bits;
    int nsym;
    int nbits;
    const int *labels;
    const uint16_t *gamma;
    srg_eq_stats_t *stats;
} trellis_t;

static int64_t shift_floor(int64_t x, int bits)
{
    if (x >= 0)
        return x >> bits;
    return -((-x + ((int64_t)1 << bits) - 1) >> bits);
}

static int clamp_int(int x, int lo, int hi)
{
    return x < lo ? lo : (x > hi ? hi : x);
}

static int sym_xi(int u)
{
    return 1 - 2 * (u & 1);
}

static int sym_xq(int u)
{
    return 1 - 2 * ((u >> 1) & 1);
}

static int penalty(int bit, int llr)
{
    if (bit == 0)
        return llr < 0 ? -llr : 0;
    return llr > 0 ? llr : 0;
}

static const uint16_t *gamma_row(const trellis_t *tr, int n)
{
    return tr->gamma + (size_t)n * (size_t)tr->branches;
}

int srg_soft_value(int llr)
{
    int magnitude = llr < 0 ? -llr : llr;

    /* Values past the LLR limit keep the table's last entry */
    if (magnitude >= SOFT_TABLE)
        magnitude = SOFT_TABLE - 1;
    return llr < 0 ? -soft_table[magnitude] : soft_table[magnitude];
}

void srg_cancel(const srg_build_t *build, const srg_isi_t *isi, int nsym, const int8_t *y,
                const int8_t *apriori, int8_t *y_out)
{
    int n;
    int j;

    if (!apriori) {
        memmove(y_out, y, (size_t)nsym * 2);
        return;
    }
    for (n = 0; n < nsym; n++) {
        int32_t ii = 0;
        int32_t iq = 0;
        int yi = y[2 * n];
        int yq = y[2 * n + 1];

        /* Sum the extra taps against the soft symbols n-L-1 to n-L-4 */
        for (j = 0; j < EXTRA_TAPS; j++) {
            int m = n - build->isi_mem - 1 - j;
            int si;
            int sq;

            if (m < 0)
                continue;
            si = srg_soft_value(apriori[2 * m]);
            sq = srg_soft_value(apriori[2 * m + 1]);
            ii += isi->xi[j] * si - isi->xq[j] * sq;
            iq += isi->xi[j] * sq + isi->xq[j] * si;
        }

        /* Subtract the rounded interference and limit */
        y_out[2 * n] = (int8_t)clamp_int(yi - (int)shift_floor((int64_t)ii + 16, 5), SAMPLE_MIN,
                                         SAMPLE_MAX);
        y_out[2 * n + 1] = (int8_t)clamp_int(yq - (int)shift_floor((int64_t)iq + 16, 5),
                                             SAMPLE_MIN, SAMPLE_MAX);
    }
}

/* Record the spread of one step's metrics and stop on a broken bound */
static void check_spread(const trellis_t *tr, const int32_t *metric, int *worst,
                         const char *name, int n)
{
    int32_t lo = metric[0];
    int32_t hi = metric[0];
    int s;

    for (s = 1; s < tr->states; s++) {
        if (metric[s] < lo)
            lo = metric[s];
        if (metric[s] > hi)
            hi = metric[s];
    }
    if (hi - lo > *worst)
        *worst = hi - lo;
    if (hi - lo > (tr->taps - 1) * BM_MAX) {
        fprintf(stderr, "srg_model: %s spread %d at symbol %d exceeds %d x %d\n", name,
                (int)(hi - lo), n, tr->taps - 1, BM_MAX);
        abort();
    }
}

static void check_gap(const trellis_t *tr, int32_t lo, int32_t hi, int n)
{
    if (hi - lo > tr->stats->candidate_gap)
        tr->stats->candidate_gap = hi - lo;
    if (hi - lo > tr->taps * BM_MAX) {
        fprintf(stderr, "srg_model: candidate gap %d at symbol %d exceeds %d x %d\n",
                (int)(hi - lo), n, tr->taps, BM_MAX);
        abort();
    }
}

/* Compute the branch metrics of every symbol */
static void branch_metrics(const trellis_t *tr, const srg_isi_t *isi, int sigma,
                           const int8_t *y, const int8_t *apriori, uint16_t *gamma)
{
    int32_t energy[4 * STATES_MAX];
    int32_t corr[4][4];
    int b;
    int k;
    int n;
    int u;

    /* Build the energy table */
    for (b = 0; b < tr->branches; b++) {
        int32_t si = 0;
        int32_t sq = 0;

        for (k = 0; k < tr->taps; k++) {
            u = (b >> (2 * k)) & 3;
            si += isi->hi[k] * sym_xi(u) - isi->hq[k] * sym_xq(u);
            sq += isi->hi[k] * sym_xq(u) + isi->hq[k] * sym_xi(u);
        }
        energy[b] = (int32_t)shift_floor((int64_t)sigma * (si * si + sq * sq), 12);
    }

    for (n = 0; n < tr->nsym; n++) {
        int yi = y[2 * n];
        int yq = y[2 * n + 1];
        int a_i = apriori[2 * n];
        int a_q = apriori[2 * n + 1];
        int32_t v;
        uint16_t *row = gamma + (size_t)n * (size_t)tr->branches;

        /* Correlate the sample with the conjugated taps */
        for (k = 0; k < tr->taps; k++) {
            int ci = yi * isi->hi[k] + yq * isi->hq[k];
            int cq = yq * isi->hi[k] - yi * isi->hq[k];

            for (u = 0; u < 4; u++)
                corr[k][u] = (int32_t)shift_floor(
                    (int64_t)sigma * (ci * sym_xi(u) + cq * sym_xq(u)), 10);
        }
        v = (int32_t)shift_floor((int64_t)sigma * (yi * yi + yq * yq), 10);

        /* Add the a-priori penalties of the new symbol */
        for (b = 0; b < tr->branches; b++) {
            int32_t metric = v + energy[b];
            int32_t total;

            for (k = 0; k < tr->taps; k++)
                metric -= corr[k][(b >> (2 * k)) & 3];
            if (metric < 0)
                metric = 0;
            total = metric + 2 * (penalty(b & 1, a_i) + penalty((b >> 1) & 1, a_q));
            row[b] = (uint16_t)(total > BM_MAX ? BM_MAX : total);
        }
    }
}

/* Advance the forward metrics over symbol n */
static void forward_step(const trellis_t *tr, int n, const int32_t *prev, int32_t *next)
{
    const uint16_t *gamma = gamma_row(tr, n);
    int s;
    int u;

    for (s = 0; s < tr->states; s++) {
        int32_t best = 0;
        int32_t worst = 0;

        for (u = 0; u < 1 << tr->radix_bits; u++) {
            int b = s + u * tr->states;
            int32_t cand = prev[b >> tr->radix_bits] + gamma[b];

            if (u == 0 || cand < best)
                best = cand;
            if (u == 0 || cand > worst)
                worst = cand;
        }
        check_gap(tr, best, worst, n);
        next[s] = best;
    }
    check_spread(tr, next, &tr->stats->alpha_spread, "forward", n);
}

/* Step the backward metrics from beta_n to beta_{n-1} */
static void backward_step(const trellis_t *tr, int n, const int32_t *next, int32_t *prev)
{
    const uint16_t *gamma = gamma_row(tr, n);
    int s;
    int u;

    for (s = 0; s < tr->states; s++) {
        int32_t best = 0;
        int32_t worst = 0;

        for (u = 0; u < 1 << tr->radix_bits; u++) {
            int b = (s << tr->radix_bits) | u;
            int32_t cand = gamma[b] + next[b & (tr->states - 1)];

            if (u == 0 || cand < best)
                best = cand;
            if (u == 0 || cand > worst)
                worst = cand;
        }
        check_gap(tr, best, worst, n - 1);
        prev[s] = best;
    }
    check_spread(tr, prev, &tr->stats->beta_spread, "backward", n - 1);
}

/* Run one engine forward, keeping alpha_{n-1} in row n for n in [first, last) */
static void forward_engine(const trellis_t *tr, int start, int first, int last, int32_t *alpha)
{
    int32_t cur[STATES_MAX];
    int32_t next[STATES_MAX];
    int n;

    memset(cur, 0, sizeof cur);
    for (n = start; n < last; n++) {
        if (n >= first)
            memcpy(alpha + (size_t)n * (size_t)tr->states, cur,
                   sizeof(int32_t) * (size_t)tr->states);
        forward_step(tr, n, cur, next);
        memcpy(cur, next, sizeof cur);
    }
}

/* Produce the extrinsic LLRs of window [a, e) */
static void window_output(const trellis_t *tr, int a, int e, const int32_t *alpha,
                          const int8_t *apriori, int32_t *beta, int8_t *ext)
{
    int32_t cur[STATES_MAX];
    int32_t prev[STATES_MAX];
    int f = e + WARMUP < tr->nsym ? e + WARMUP : tr->nsym;
    int n;
    int b;
    int i;

    /* Run the backward warm-up and the window */
    memset(cur, 0, sizeof cur);
    for (n = f - 1; n >= a; n--) {
        if (n < e)
            memcpy(beta + (size_t)(n - a) * (size_t)tr->states, cur,
                   sizeof(int32_t) * (size_t)tr->states);
        if (n > a) {
            backward_step(tr, n, cur, prev);
            memcpy(cur, prev, sizeof cur);
        }
    }

    /* Combine the metrics into bit LLRs */
    for (n = a; n < e; n++) {
        const int32_t *alpha_row = alpha + (size_t)n * (size_t)tr->states;
        const int32_t *beta_row = beta + (size_t)(n - a) * (size_t)tr->states;
        const uint16_t *gamma = gamma_row(tr, n);
        int32_t best[3][2];
        int found[3][2];

        memset(found, 0, sizeof found);
        for (b = 0; b < tr->branches; b++) {
            int32_t lambda = alpha_row[b >> tr->radix_bits] + gamma[b] +
                             beta_row[b & (tr->states - 1)];
            int label = tr->labels[b & ((1 << tr->radix_bits) - 1)];

            for (i = 0; i < tr->radix_bits; i++) {
                int bit = (label >> i) & 1;

                if (!found[i][bit] || lambda < best[i][bit]) {
                    best[i][bit] = lambda;
                    found[i][bit] = 1;
                }
            }
        }
        for (i = 0; i < tr->radix_bits; i++) {
            int position = tr->radix_bits * n + i;
            int32_t llr = best[i][1] - best[i][0];
            int32_t shifted;

            /* Leave the pad positions of an 8PSK frame unwritten */
            if (position >= tr->nbits)
                continue;
            shifted = (int32_t)shift_floor((int64_t)llr - 2 * apriori[position], 1);
            ext[position] = (int8_t)clamp_int(shifted, -LLR_MAX, LLR_MAX);
        }
    }
}

/* Run both engines and every window over the branch metrics of tr */
static void run_trellis(const trellis_t *tr, const int8_t *prior, int8_t *ext)
{
    int nsym = tr->nsym;
    int32_t *alpha;
    int32_t *beta;
    int windows;
    int engine0_windows;
    int w;

    alpha = (int32_t *)malloc(sizeof(int32_t) * (size_t)nsym * (size_t)tr->states);
    beta = (int32_t *)malloc(sizeof(int32_t) * WINDOW * (size_t)tr->states);
    if (!alpha || !beta) {
        fprintf(stderr, "srg_model: out of memory\n");
        abort();
    }

    /* Split the windows between the two engines */
    windows = (nsym + WINDOW - 1) / WINDOW;
    engine0_windows = (windows + 1) / 2;
    if (windows == 1) {
        forward_engine(tr, 0, 0, nsym, alpha);
    } else {
        int a = WINDOW * engine0_windows;

        forward_engine(tr, 0, 0, a, alpha);
        forward_engine(tr, a - WARMUP, a, nsym, alpha);
    }

    for (w = 0; w < windows; w++) {
        int a = WINDOW * w;
        int e = a + WINDOW < nsym ? a + WINDOW : nsym;

        window_output(tr, a, e, alpha, prior, beta, ext);
    }

    free(alpha);
    free(beta);
}

static void check_build(const srg_build_t *build)
{
    if (build->isi_mem != 2 && build->isi_mem != 3) {
        fprintf(stderr, "srg_model: isi_mem %d is not a build size\n", build->isi_mem);
        abort();
    }
}

void srg_eq_pass_stats(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                       int nsym, const int8_t *y, const int8_t *apriori, int8_t *ext,
                       srg_eq_stats_t *stats)
{
    trellis_t tr;
    srg_eq_stats_t local_stats;
    uint16_t *gamma;
    int8_t *prior;
    int8_t *cancelled;

    check_build(build);
    if (nsym <= 0)
        return;

    memset(&local_stats, 0, sizeof local_stats);
    tr.taps = build->isi_mem + 1;
    tr.states = 1 << (2 * build->isi_mem);
    tr.branches = tr.states * 4;
    tr.radix_bits = 2;
    tr.nsym = nsym;
    tr.nbits = 2 * nsym;
    tr.labels = qpsk_labels;
    tr.stats = &local_stats;

    gamma = (uint16_t *)malloc(sizeof(uint16_t) * (size_t)nsym * (size_t)tr.branches);
    prior = (int8_t *)calloc((size_t)nsym * 2, 1);
    cancelled = (int8_t *)malloc((size_t)nsym * 2);
    if (!gamma || !prior || !cancelled) {
        fprintf(stderr, "srg_model: out of memory\n");
        abort();
    }

    /* Copy the a-priori LLRs, because ext may overwrite them */
    if (apriori)
        memcpy(prior, apriori, (size_t)nsym * 2);

    /* Cancel the extra taps with the pass-start soft symbols */
    srg_cancel(build, isi, nsym, y, apriori ? prior : NULL, cancelled);
    tr.gamma = gamma;
    branch_metrics(&tr, isi, sigma, cancelled, prior, gamma);
    run_trellis(&tr, prior, ext);

    if (stats)
        *stats = local_stats;
    free(gamma);
    free(prior);
    free(cancelled);
}

void srg_eq_pass(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                 int nsym, const int8_t *y, const int8_t *apriori, int8_t *ext)
{
    srg_eq_stats_t stats;

    srg_eq_pass_stats(build, isi, sigma, nsym, y, apriori, ext, &stats);
}

int srg_frame_symbols(const srg_isi_t *isi, int nbits)
{
    if (isi->modulation == SRG_MOD_8PSK)
        return (nbits + 2) / 3;
    return nbits / 2;
}

int srg_psk8_label(int k)
{
    return psk8_labels[k & 7];
}

int srg_psk8_mem(const srg_build_t *build)
{
    return build->isi_mem - 1;
}

int srg_psk8_states(const srg_build_t *build)
{
    return 1 << (3 * srg_psk8_mem(build));
}

int srg_psk8_branches(const srg_build_t *build)
{
    return 8 * srg_psk8_states(build);
}

/* QPSK point (1 + j) j^m of the 8PSK symbols 2m and 2m + 1 */
static int quarter_i(int m)
{
    static const int values[4] = {1, -1, -1, 1};

    return values[m & 3];
}

static int quarter_q(int m)
{
    static const int values[4] = {1, 1, -1, -1};

    return values[m & 3];
}

void srg_psk8_rotate(int tap_i, int tap_q, int odd, int *rot_i, int *rot_q)
{
    int sine = odd ? -ROT_SIN : ROT_SIN;
    int half = 1 << (ROT_SHIFT - 1);

    *rot_i = (int)shift_floor((int64_t)tap_i * ROT_COS + tap_q * sine + half, ROT_SHIFT);
    *rot_q = (int)shift_floor((int64_t)tap_q * ROT_COS - tap_i * sine + half, ROT_SHIFT);
}

int32_t srg_psk8_corr(int tap_i, int tap_q, int sigma, int yi, int yq, int u)
{
    int rot_i;
    int rot_q;
    int32_t ci;
    int32_t cq;

    srg_psk8_rotate(tap_i, tap_q, u & 1, &rot_i, &rot_q);
    ci = yi * rot_i + yq * rot_q;
    cq = yq * rot_i - yi * rot_q;
    return (int32_t)shift_floor(
        (int64_t)sigma * (ci * quarter_i(u >> 1) + cq * quarter_q(u >> 1)), 10);
}

int srg_psk8_class(const srg_build_t *build, int branch)
{
    int newest = branch & 7;
    int index = 0;
    int i;

    for (i = 1; i <= srg_psk8_mem(build); i++)
        index |= (((branch >> (3 * i)) - newest) & 7) << (3 * (i - 1));
    return index;
}

void srg_psk8_energy_table(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                           int32_t *table)
{
    int mem = srg_psk8_mem(build);
    int index;
    int i;

    /* Sum the canonical branch (0, d_1, .., d_L8) of each class */
    for (index = 0; index < srg_psk8_states(build); index++) {
        int32_t si = 0;
        int32_t sq = 0;

        for (i = 0; i <= mem; i++) {
            int d = i == 0 ? 0 : (index >> (3 * (i - 1))) & 7;
            int rot_i;
            int rot_q;

            srg_psk8_rotate(isi->hi[i], isi->hq[i], d & 1, &rot_i, &rot_q);
            si += rot_i * quarter_i(d >> 1) - rot_q * quarter_q(d >> 1);
            sq += rot_i * quarter_q(d >> 1) + rot_q * quarter_i(d >> 1);
        }
        table[index] = (int32_t)shift_floor((int64_t)sigma * (si * si + sq * sq), 12);
    }
}

void srg_psk8_branch_row(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                         const int32_t *energy, int yi, int yq, const int *apriori,
                         uint16_t *row)
{
    int mem = srg_psk8_mem(build);
    int32_t corr[3][8];
    int32_t v;
    int b;
    int k;
    int u;

    /* Correlate the sample with each tap at every symbol */
    for (k = 0; k <= mem; k++)
        for (u = 0; u < 8; u++)
            corr[k][u] = srg_psk8_corr(isi->hi[k], isi->hq[k], sigma, yi, yq, u);
    v = (int32_t)shift_floor((int64_t)sigma * (yi * yi + yq * yq), 10);

    /* Add the energy of the class and the penalties of the three bits */
    for (b = 0; b < srg_psk8_branches(build); b++) {
        int label = psk8_labels[b & 7];
        int32_t metric = v + energy[srg_psk8_class(build, b)];
        int32_t total;
        int i;

        for (k = 0; k <= mem; k++)
            metric -= corr[k][(b >> (3 * k)) & 7];
        if (metric < 0)
            metric = 0;
        total = metric;
        for (i = 0; i < 3; i++)
            total += 2 * penalty((label >> i) & 1, apriori[i]);
        row[b] = (uint16_t)(total > BM_MAX ? BM_MAX : total);
    }
}

void srg_psk8_soft(int llr0, int llr1, int llr2, int *soft_i, int *soft_q)
{
    int x0 = srg_soft_value(llr0);
    int x1 = srg_soft_value(llr1);
    int x2 = srg_soft_value(llr2);
    int size_i = 16 * SOFT_C + SOFT_D * x2;
    int size_q = 16 * SOFT_C - SOFT_D * x2;
    int half = 1 << (SOFT_SHIFT - 1);
    int mag_i = ((x0 < 0 ? -x0 : x0) * size_i + half) >> SOFT_SHIFT;
    int mag_q = ((x1 < 0 ? -x1 : x1) * size_q + half) >> SOFT_SHIFT;

    *soft_i = llr0 < 0 ? -mag_i : mag_i;
    *soft_q = llr1 < 0 ? -mag_q : mag_q;
}

void srg_psk8_cancel(const srg_build_t *build, const srg_isi_t *isi, int nsym,
                     const int8_t *y, const int8_t *apriori, int8_t *y_out)
{
    int mem = build->isi_mem;
    int *soft;
    int n;
    int j;

    soft = (int *)calloc((size_t)nsym * 2, sizeof(int));
    if (!soft) {
        fprintf(stderr, "srg_model: out of memory\n");
        abort();
    }
    if (apriori)
        for (n = 0; n < nsym; n++)
            srg_psk8_soft(apriori[3 * n], apriori[3 * n + 1], apriori[3 * n + 2],
                          &soft[2 * n], &soft[2 * n + 1]);

    for (n = 0; n < nsym; n++) {
        int32_t ii = 0;
        int32_t iq = 0;

        /* Sum tap L and the extra taps against the soft symbols n-L to n-L-4 */
        for (j = 0; j < PSK8_TAPS; j++) {
            int m = n - mem - j;
            int tap_i = j == 0 ? isi->hi[mem] : isi->xi[j - 1];
            int tap_q = j == 0 ? isi->hq[mem] : isi->xq[j - 1];

            if (m < 0)
                continue;
            ii += tap_i * soft[2 * m] - tap_q * soft[2 * m + 1];
            iq += tap_i * soft[2 * m + 1] + tap_q * soft[2 * m];
        }

        /* Subtract the rounded interference and limit */
        y_out[2 * n] = (int8_t)clamp_int(y[2 * n] - (int)shift_floor((int64_t)ii + 16, 5),
                                         SAMPLE_MIN, SAMPLE_MAX);
        y_out[2 * n + 1] = (int8_t)clamp_int(
            y[2 * n + 1] - (int)shift_floor((int64_t)iq + 16, 5), SAMPLE_MIN, SAMPLE_MAX);
    }
    free(soft);
}

static void psk8_pass(const srg_build_t *build, const srg_isi_t *isi, int sigma, int nbits,
                      const int8_t *y, const int8_t *apriori, int8_t *ext,
                      srg_eq_stats_t *stats)
{
    trellis_t tr;
    int32_t energy[SRG_PSK8_CLASSES_MAX];
    uint16_t *gamma;
    int8_t *prior;
    int8_t *cancelled;
    int nsym = (nbits + 2) / 3;
    int n;

    tr.taps = build->isi_mem;
    tr.states = srg_psk8_states(build);
    tr.branches = srg_psk8_branches(build);
    tr.radix_bits = 3;
    tr.nsym = nsym;
    tr.nbits = nbits;
    tr.labels = psk8_labels;
    tr.stats = stats;

    gamma = (uint16_t *)malloc(sizeof(uint16_t) * (size_t)nsym * (size_t)tr.branches);
    prior = (int8_t *)calloc((size_t)nsym * 3, 1);
    cancelled = (int8_t *)malloc((size_t)nsym * 2);
    if (!gamma || !prior || !cancelled) {
        fprintf(stderr, "srg_model: out of memory\n");
        abort();
    }

    /* Copy the a-priori LLRs and read the pads as a strong zero bit */
    if (apriori)
        memcpy(prior, apriori, (size_t)nbits);
    for (n = nbits; n < 3 * nsym; n++)
        prior[n] = SRG_PSK8_PAD_LLR;

    /* Cancel taps L to L+4, then take the metrics of every symbol */
    srg_psk8_cancel(build, isi, nsym, y, prior, cancelled);
    srg_psk8_energy_table(build, isi, sigma, energy);
    for (n = 0; n < nsym; n++) {
        int a[3];

        a[0] = prior[3 * n];
        a[1] = prior[3 * n + 1];
        a[2] = prior[3 * n + 2];
        srg_psk8_branch_row(build, isi, sigma, energy, cancelled[2 * n], cancelled[2 * n + 1], a,
                            gamma + (size_t)n * (size_t)tr.branches);
    }
    tr.gamma = gamma;
    run_trellis(&tr, prior, ext);

    free(gamma);
    free(prior);
    free(cancelled);
}

void srg_eq_pass_bits(const srg_build_t *build, const srg_isi_t *isi, int sigma, int nbits,
                      const int8_t *y, const int8_t *apriori, int8_t *ext,
                      srg_eq_stats_t *stats)
{
    srg_eq_stats_t local_stats;

    check_build(build);
    if (isi->modulation != SRG_MOD_8PSK) {
        srg_eq_pass_stats(build, isi, sigma, nbits / 2, y, apriori, ext, stats);
        return;
    }
    if (nbits <= 0)
        return;
    memset(&local_stats, 0, sizeof local_stats);
    psk8_pass(build, isi, sigma, nbits, y, apriori, ext, &local_stats);
    if (stats)
        *stats = local_stats;
}

void srg_psk8_step(const srg_build_t *build, const int32_t *alpha_prev, const int32_t *beta_next,
                   const uint16_t *gamma, const int *apriori, int32_t *alpha_next,
                   int32_t *beta_prev, int *ext)
{
    int states = srg_psk8_states(build);
    int32_t best[3][2];
    int found[3][2];
    int s;
    int u;
    int b;
    int i;

    /* Fold over the oldest symbol forward and the newest backward */
    for (s = 0; s < states; s++) {
        for (u = 0; u < 8; u++) {
            int32_t forward = alpha_prev[(s + u * states) >> 3] + gamma[s + u * states];
            int32_t backward = gamma[(s << 3) | u] + beta_next[((s << 3) | u) & (states - 1)];

            if (u == 0 || forward < alpha_next[s])
                alpha_next[s] = forward;
            if (u == 0 || backward < beta_prev[s])
                beta_prev[s] = backward;
        }
    }

    /* Take the bit LLRs from the sums of every branch */
    memset(found, 0, sizeof found);
    for (b = 0; b < 8 * states; b++) {
        int32_t lambda = alpha_prev[b >> 3] + gamma[b] + beta_next[b & (states - 1)];
        int label = psk8_labels[b & 7];

        for (i = 0; i < 3; i++) {
            int bit = (label >> i) & 1;

            if (!found[i][bit] || lambda < best[i][bit]) {
                best[i][bit] = lambda;
                found[i][bit] = 1;
            }
        }
    }
    for (i = 0; i < 3; i++) {
        int64_t shifted = shift_floor((int64_t)best[i][1] - best[i][0] - 2 * apriori[i], 1);

        ext[i] = (int)(shifted > LLR_MAX ? LLR_MAX : (shifted < -LLR_MAX ? -LLR_MAX : shifted));
    }
}
