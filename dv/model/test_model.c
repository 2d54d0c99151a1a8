/* Reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

void srg_dpi_build(int isi_mem, int nmax);
void srg_dpi_frame_begin(void);
void srg_dpi_code_hdr(int hdr);
void srg_dpi_code_ent(int index, int ent);
void srg_dpi_taps(int lo, int hi);
void srg_dpi_extra_taps(int lo, int hi);
void srg_dpi_desc(long long desc);
void srg_dpi_est_ctrl(int est_ctrl, int seq);
void srg_dpi_sample(int iq);
int srg_dpi_estimate(void);
int srg_dpi_est_word(int index);
int srg_dpi_frame_run(void);
int srg_dpi_bits_word(int index);
long long srg_dpi_status(void);
int srg_dpi_decision(int index);
int srg_dpi_code_check(void);
void srg_dpi_xc_clear(void);
int srg_dpi_xc_tie(int direction, int q);
int srg_dpi_xc_saturated(int direction);
int srg_dpi_xc_code_count(int direction, int code);
void srg_dpi_modulation(int modulation);
int srg_dpi_frame_symbols(void);
int srg_dpi_psk8_label(int k);
void srg_dpi_psk8_rot_tap(int tap_i, int tap_q, int odd, int *rot_i, int *rot_q);
int srg_dpi_psk8_corr(int tap_i, int tap_q, int sigma, int sample, int symbol);
int srg_dpi_psk8_energy(int taps_lo, int taps_hi, int sigma, int energy_class);
int srg_dpi_psk8_branch(int sample, int taps_lo, int taps_hi, int sigma, int code0, int code1,
                        int code2, int branch);
void srg_dpi_psk8_soft(int code0, int code1, int code2, int *soft_i, int *soft_q);
void srg_dpi_psk8_step_metric(int which, int state_index, int value);
void srg_dpi_psk8_step(int sample, int taps_lo, int taps_hi, int sigma, int code0, int code1,
                       int code2);
int srg_dpi_psk8_step_result(int which, int index);

#define BM_MAX 511

typedef struct {
    int passed;
    int failed;
    int checks_failed;
    const char *scratch;
    const char *const *files;
    int nfiles;
} tally_t;

static const srg_build_t full_build = {3, 16384};
static const srg_build_t reduced_build = {2, 2048};

static void expect(tally_t *tally, int ok, const char *what, long got, long want)
{
    if (!ok) {
        printf("    mismatch: %s: got %ld, expected %ld\n", what, got, want);
        tally->checks_failed++;
    }
}

static void expect_eq(tally_t *tally, long got, long want, const char *what)
{
    expect(tally, got == want, what, got, want);
}

#define EXPECT_EQ(tally, got, want, what) expect_eq((tally), (long)(got), (long)(want), (what))

static void run_test(tally_t *tally, const char *name, void (*test)(tally_t *))
{
    int before = tally->checks_failed;

    printf("test %s\n", name);
    fflush(stdout);
    test(tally);
    if (tally->checks_failed == before) {
        printf("  PASS %s\n", name);
        tally->passed++;
    } else {
        printf("  FAIL %s (%d mismatches)\n", name, tally->checks_failed - before);
        tally->failed++;
    }
    fflush(stdout);
}

/* Deterministic generator for test data */
static uint32_t rng_next(uint32_t *state)
{
    uint32_t x = *state;

    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    *state = x;
    return x;
}

static int rng_range(uint32_t *state, int lo, int hi)
{
    return lo + (int)(rng_next(state) % (uint32_t)(hi - lo + 1));
}

static uint16_t ent_word(int col, int shift, int last)
{
    return (uint16_t)(col | (shift << 6) | (last << 14));
}

static void code_init(srg_code_t *code, int zdiv, int nb, int mb, int ilv, int scale)
{
    memset(code, 0, sizeof *code);
    code->zdiv = zdiv;
    code->nb = nb;
    code->mb = mb;
    code->ilv = ilv;
    code->scale = scale;
}

static void code_add(srg_code_t *code, int col, int shift, int last)
{
    code->ent[code->nent++] = ent_word(col, shift, last);
}

/* Three layers over six columns, column weights 2 and 3 */
static void small_code(srg_code_t *code, int zdiv, int ilv)
{
    static const int layout[15][3] = {
        {0, 0, 0}, {1, 5, 0}, {2, 9, 0}, {3, 13, 0}, {4, 0, 1},
        {0, 7, 0}, {2, 1, 0}, {3, 20, 0}, {5, 0, 0}, {1, 11, 1},
        {1, 17, 0}, {3, 2, 0}, {4, 30, 0}, {5, 3, 0}, {0, 25, 1},
    };
    int e;

    code_init(code, zdiv, 6, 3, ilv, 12);
    for (e = 0; e < 15; e++)
        code_add(code, layout[e][0], layout[e][1], layout[e][2]);
}

/* Four layers over eight columns, two windows at Z = 64 */
static void four_layer_code(srg_code_t *code, int zdiv, int ilv)
{
    static const int layout[17][3] = {
        {0, 0, 0}, {1, 5, 0}, {2, 9, 0}, {4, 0, 1},
        {0, 7, 0}, {3, 20, 0}, {5, 0, 0}, {6, 33, 1},
        {1, 17, 0}, {3, 2, 0}, {4, 30, 0}, {7, 3, 1},
        {2, 25, 0}, {5, 41, 0}, {6, 12, 0}, {7, 60, 0}, {0, 50, 1},
    };
    int e;

    code_init(code, zdiv, 8, 4, ilv, 12);
    for (e = 0; e < 17; e++)
        code_add(code, layout[e][0], layout[e][1] % (zdiv * 32), layout[e][2]);
}

static int sym_xi(int u)
{
    return 1 - 2 * (u & 1);
}

static int sym_xq(int u)
{
    return 1 - 2 * ((u >> 1) & 1);
}

/* Noise-free samples of symbol sequence u (index n + taps - 1 holds symbol n);
   taps must be even so that the samples are exact */
static void channel(const srg_isi_t *isi, int taps, int nsym, const int *u, int8_t *y)
{
    int n;
    int k;

    for (n = 0; n < nsym; n++) {
        int si = 0;
        int sq = 0;

        for (k = 0; k < taps; k++) {
            int sym = u[n + taps - 1 - k];

            si += isi->hi[k] * sym_xi(sym) - isi->hq[k] * sym_xq(sym);
            sq += isi->hi[k] * sym_xq(sym) + isi->hq[k] * sym_xi(sym);
        }
        y[2 * n] = (int8_t)(si / 2);
        y[2 * n + 1] = (int8_t)(sq / 2);
    }
}

static void set_taps(srg_isi_t *isi, const int *taps_i, const int *taps_q, int taps)
{
    int k;

    memset(isi, 0, sizeof *isi);
    for (k = 0; k < taps; k++) {
        isi->hi[k] = (int8_t)taps_i[k];
        isi->hq[k] = (int8_t)taps_q[k];
    }
}

/* Even taps with a dominant first tap */
static void strong_taps(srg_isi_t *isi, int taps)
{
    static const int taps_i[4] = {60, -24, 12, 6};
    static const int taps_q[4] = {10, 16, -8, 4};

    set_taps(isi, taps_i, taps_q, taps);
}

/* Count unsatisfied checks straight from the entry list */
static int syndrome_count(const srg_code_t *code, const uint8_t *bits)
{
    int z = code->zdiv * 32;
    int start = 0;
    int unsat = 0;
    int e;
    int t;

    for (e = 0; e < code->nent; e++) {
        if (!srg_ent_last(code->ent[e]))
            continue;
        for (t = 0; t < z; t++) {
            int parity = 0;
            int j;

            for (j = start; j <= e; j++) {
                int col = srg_ent_col(code->ent[j]);

                parity ^= bits[col * z + (t + srg_ent_shift(code->ent[j])) % z];
            }
            unsat += parity;
        }
        start = e + 1;
    }
    return unsat;
}

/* Pick a random codeword by elimination over the parity-check matrix */
static void random_codeword(const srg_code_t *code, uint32_t *rng, uint8_t *word)
{
    int z = code->zdiv * 32;
    int n = srg_code_n(code);
    int m = code->mb * z;
    size_t stride = (size_t)(n + 63) / 64;
    uint64_t *h = calloc((size_t)m * stride, sizeof(uint64_t));
    int *pivot_col = malloc(sizeof(int) * (size_t)m);
    uint8_t *is_pivot = calloc((size_t)n, 1);
    int rank = 0;
    int row = 0;
    int e;
    int c;
    int r;

    for (e = 0; e < code->nent; e++) {
        int col = srg_ent_col(code->ent[e]);
        int t;

        for (t = 0; t < z; t++) {
            int bit = col * z + (t + srg_ent_shift(code->ent[e])) % z;

            h[(size_t)(row + t) * stride + (size_t)bit / 64] ^= (uint64_t)1 << (bit % 64);
        }
        if (srg_ent_last(code->ent[e]))
            row += z;
    }

    /* Reduce to row echelon form */
    for (c = 0; c < n && rank < m; c++) {
        size_t word_index = (size_t)c / 64;
        uint64_t mask = (uint64_t)1 << (c % 64);
        int found = -1;

        for (r = rank; r < m && found < 0; r++) {
            if (h[(size_t)r * stride + word_index] & mask)
                found = r;
        }
        if (found < 0)
            continue;
        if (found != rank) {
            size_t j;

            for (j = 0; j < stride; j++) {
                uint64_t tmp = h[(size_t)found * stride + j];

                h[(size_t)found * stride + j] = h[(size_t)rank * stride + j];
                h[(size_t)rank * stride + j] = tmp;
            }
        }
        for (r = 0; r < m; r++) {
            if (r != rank && (h[(size_t)r * stride + word_index] & mask)) {
                size_t j;

                for (j = 0; j < stride; j++)
                    h[(size_t)r * stride + j] ^= h[(size_t)rank * stride + j];
            }
        }
        pivot_col[rank] = c;
        is_pivot[c] = 1;
        rank++;
    }

    /* Choose the free bits and solve for the pivots */
    for (c = 0; c < n; c++)
        word[c] = is_pivot[c] ? 0 : (uint8_t)(rng_next(rng) & 1);
    for (r = 0; r < rank; r++) {
        int parity = 0;

        for (c = 0; c < n; c++) {
            if (c != pivot_col[r] && ((h[(size_t)r * stride + (size_t)c / 64] >> (c % 64)) & 1))
                parity ^= word[c];
        }
        word[pivot_col[r]] = (uint8_t)parity;
    }
    free(h);
    free(pivot_col);
    free(is_pivot);
}

/* Interleaver */

static void test_interleaver(tally_t *tally)
{
    /* Hand-worked positions for Z = 64 and four block columns (N = 256) */
    static const int hand[3][6][2] = {
        {{0, 0}, {1, 128}, {2, 1}, {3, 129}, {254, 127}, {255, 255}},
        {{1, 64}, {3, 192}, {5, 65}, {6, 129}, {4, 1}, {255, 255}},
        {{7, 224}, {8, 1}, {9, 33}, {100, 140}, {31, 227}, {255, 255}},
    };
    srg_code_t code;
    int ilv;
    int zdiv;
    int j;

    for (ilv = 0; ilv < 3; ilv++) {
        code_init(&code, 2, 4, 1, ilv, 16);
        for (j = 0; j < 6; j++) {
            char what[64];

            sprintf(what, "m %d pi(%d)", 1 << ilv, hand[ilv][j][0]);
            EXPECT_EQ(tally, srg_ileave_pos(&code, hand[ilv][j][0]), hand[ilv][j][1], what);
        }
    }

    /* Check that every size gives a permutation */
    for (zdiv = 1; zdiv <= 8; zdiv++) {
        for (ilv = 0; ilv < 3; ilv++) {
            int nb = 8;
            int n;
            uint8_t seen[16384];
            int bad = 0;
            int i;

            code_init(&code, zdiv, nb, 1, ilv, 16);
            n = srg_code_n(&code);
            memset(seen, 0, sizeof seen);
            for (i = 0; i < n; i++) {
                int pos = srg_ileave_pos(&code, i);

                if (pos < 0 || pos >= n || seen[pos])
                    bad++;
                else
                    seen[pos] = 1;
            }
            EXPECT_EQ(tally, bad, 0, "interleaver positions outside or repeated");
        }
    }
}

/* Profile checks */

static void expect_check(tally_t *tally, const srg_build_t *build, const srg_code_t *code,
                         uint32_t want, const char *what)
{
    uint32_t got = srg_code_check(build, code);

    if (got != want) {
        printf("    mismatch: %s: CHECK_ERR 0x%04x, expected 0x%04x\n", what, (unsigned)got,
               (unsigned)want);
        tally->checks_failed++;
    }
}

static void test_code_check(tally_t *tally)
{
    srg_code_t code;
    srg_code_t base;
    int l;
    int c;

    small_code(&base, 1, 1);
    expect_check(tally, &full_build, &base, 0, "legal small code, full build");
    expect_check(tally, &reduced_build, &base, 0, "legal small code, reduced build");

    /* Bit 0: ZDIV */
    code = base;
    code.zdiv = 9;
    expect_check(tally, &reduced_build, &code, 1u << 0, "ZDIV 9");
    code.zdiv = 0;
    expect_check(tally, &full_build, &code, (1u << 0) | (1u << 8), "ZDIV 0 (every shift >= Z)");

    /* Bit 1: NB, with 64 columns in two layers so that nothing else fails */
    code_init(&code, 1, 65, 2, 0, 16);
    for (c = 0; c < 64; c++)
        code_add(&code, c, 0, c == 31 || c == 63);
    expect_check(tally, &full_build, &code, 1u << 1, "NB 65");
    code.nb = 64;
    expect_check(tally, &full_build, &code, 0, "NB 64");
    code_init(&code, 1, 1, 1, 0, 16);
    code_add(&code, 0, 0, 1);
    expect_check(tally, &full_build, &code, (1u << 1) | (1u << 2), "NB 1 (MB 1 not below NB)");

    /* Bit 2: MB */
    code_init(&code, 1, 2, 2, 0, 16);
    code_add(&code, 0, 0, 0);
    code_add(&code, 1, 0, 1);
    code_add(&code, 0, 1, 0);
    code_add(&code, 1, 3, 1);
    expect_check(tally, &full_build, &code, 1u << 2, "MB equal to NB");
    code_init(&code, 1, 20, 17, 0, 16);
    for (l = 0; l < 17; l++) {
        code_add(&code, l, 0, 0);
        code_add(&code, 17 + l % 3, 0, 1);
    }
    expect_check(tally, &full_build, &code, 1u << 2, "MB 17 with 17 layers");
    code = base;
    code.mb = 0;
    expect_check(tally, &full_build, &code, (1u << 2) | (1u << 10), "MB 0 (layer count differs)");

    /* Bit 3: N against the build maximum */
    code_init(&code, 8, 16, 1, 0, 16);
    for (c = 0; c < 16; c++)
        code_add(&code, c, 3 * c, c == 15);
    expect_check(tally, &full_build, &code, 0, "N 4096 in the full build");
    expect_check(tally, &reduced_build, &code, 1u << 3, "N 4096 in the reduced build");
    code_init(&code, 8, 64, 1, 0, 16);
    for (c = 0; c < 32; c++)
        code_add(&code, c, 0, 0);
    for (c = 32; c < 64; c++)
        code_add(&code, c, 0, 0);
    expect_check(tally, &full_build, &code, (1u << 9) | (1u << 10), "64 columns in one unmarked layer");
    code.ent[63] = ent_word(63, 0, 1);
    code.ent[31] = ent_word(31, 0, 1);
    code.mb = 2;
    expect_check(tally, &full_build, &code, 0, "N 16384 in the full build");
    code.nb = 64;
    code.zdiv = 8;
    expect_check(tally, &reduced_build, &code, 1u << 3, "N 16384 in the reduced build");

    /* Bit 4: NENT */
    code = base;
    code.nent = 0;
    expect_check(tally, &full_build, &code, (1u << 4) | (1u << 10) | (1u << 12),
                 "NENT 0 (no layers, every column unused)");
    code_init(&code, 1, 17, 16, 0, 16);
    for (l = 0; l < 16; l++) {
        int placed = 0;

        for (c = 0; c < 17; c++) {
            if (c == l)
                continue;
            placed++;
            code_add(&code, c, (c + l) % 32, placed == 16);
        }
    }
    expect_check(tally, &full_build, &code, 0, "NENT 256");
    code.nent = 257;
    expect_check(tally, &full_build, &code, 1u << 4, "NENT 257 (entries 0 to 255 scanned)");

    /* Bit 5: interleaver */
    code = base;
    code.ilv = 3;
    expect_check(tally, &full_build, &code, 1u << 5, "ILV 3");
    code.ilv = 2;
    expect_check(tally, &full_build, &code, 1u << 5, "m 4 with NB 6");
    code.ilv = 0;
    expect_check(tally, &full_build, &code, 0, "m 1 with NB 6");

    /* Bit 6: SCALE */
    code = base;
    code.scale = 0;
    expect_check(tally, &full_build, &code, 1u << 6, "SCALE 0");
    code.scale = 17;
    expect_check(tally, &full_build, &code, 1u << 6, "SCALE 17");
    code.scale = 16;
    expect_check(tally, &full_build, &code, 0, "SCALE 16");

    /* Bits 7 and 8: entry fields */
    code = base;
    code.ent[4] = ent_word(6, 0, 1);
    expect_check(tally, &full_build, &code, 1u << 7, "COL equal to NB");
    code = base;
    code.ent[1] = ent_word(1, 32, 0);
    expect_check(tally, &full_build, &code, 1u << 8, "SHIFT equal to Z");
    code.ent[1] = ent_word(1, 31, 0);
    expect_check(tally, &full_build, &code, 0, "SHIFT Z - 1");

    /* Bit 9: layer degree */
    code_init(&code, 1, 40, 2, 0, 16);
    for (c = 0; c < 40; c++)
        code_add(&code, c, 0, c == 32 || c == 39);
    expect_check(tally, &full_build, &code, 1u << 9, "layer of 33 entries");
    code.ent[32] = ent_word(32, 0, 0);
    code.ent[31] = ent_word(31, 0, 1);
    expect_check(tally, &full_build, &code, 0, "layer of 32 entries");

    /* Bit 10: layer count and final mark */
    code = base;
    code.mb = 2;
    expect_check(tally, &full_build, &code, 1u << 10, "three layers with MB 2");
    code = base;
    code.ent[14] = ent_word(0, 25, 0);
    code.mb = 2;
    expect_check(tally, &full_build, &code, 1u << 10, "two marked layers, last entry unmarked");

    /* Bit 11: repeated column */
    code = base;
    code.ent[3] = ent_word(1, 13, 0);
    expect_check(tally, &full_build, &code, 1u << 11, "column 1 twice in layer 0");

    /* Bit 12: unused column */
    code = base;
    code.nb = 7;
    code.ilv = 0;
    expect_check(tally, &full_build, &code, 1u << 12, "column 6 unused");

    /* Independent bits together */
    code = base;
    code.scale = 0;
    code.ent[1] = ent_word(1, 40, 0);
    code.ent[3] = ent_word(1, 13, 0);
    expect_check(tally, &full_build, &code, (1u << 6) | (1u << 8) | (1u << 11),
                 "SCALE, SHIFT and repeat together");

    /* Header word round trip */
    code = base;
    code.nent = 300;
    {
        srg_code_t back;

        memset(&back, 0, sizeof back);
        srg_code_from_hdr(&back, srg_code_hdr_word(&code));
        EXPECT_EQ(tally, srg_code_hdr_word(&code), 0x96311861u, "header word");
        EXPECT_EQ(tally, back.nent, 300, "NENT from header");
        EXPECT_EQ(tally, back.scale, 12, "SCALE from header");
    }
}

/* Decoder arithmetic */

static void fill_columns(int8_t *lambda, const int *per_col, int cols, int z)
{
    int c;
    int t;

    for (c = 0; c < cols; c++) {
        for (t = 0; t < z; t++)
            lambda[c * z + t] = (int8_t)per_col[c];
    }
}

static void expect_columns(tally_t *tally, const int8_t *ext, const uint8_t *dec,
                           const int *want_ext, const int *want_dec, int cols, int z,
                           const char *what)
{
    int c;
    int t;
    int bad = 0;

    for (c = 0; c < cols; c++) {
        for (t = 0; t < z; t++) {
            int ok = 1;

            if (want_ext && ext[c * z + t] != want_ext[c])
                ok = 0;
            if (dec[c * z + t] != want_dec[c])
                ok = 0;
            if (!ok && bad < 4) {
                printf("    mismatch: %s: bit %d ext %d dec %d, expected ext %d dec %d\n", what,
                       c * z + t, ext[c * z + t], dec[c * z + t], want_ext ? want_ext[c] : 0,
                       want_dec[c]);
            }
            bad += !ok;
        }
    }
    if (bad)
        tally->checks_failed++;
}

/* Two layers over four columns, worked by hand from the algorithm text */
static void test_minsum_two_layers(tally_t *tally)
{
    static const int lambda1[4] = {6, -3, 10, -5};
    static const int ext_one[4] = {-2, 1, -2, 0};
    static const int ext_two[4] = {-4, 1, -4, 0};
    static const int dec_one[4] = {0, 1, 0, 1};
    static const int lambda2[4] = {20, -31, 31, 3};
    static const int dec_pass2[4] = {1, 1, 0, 1};
    srg_code_t code;
    srg_dec_t *dec;
    int8_t lambda[128];
    int8_t ext[128];
    uint8_t decisions[128];
    int stop_iter;
    int unsat;
    int stopped;

    code_init(&code, 1, 4, 2, 0, 12);
    code_add(&code, 0, 0, 0);
    code_add(&code, 1, 3, 0);
    code_add(&code, 2, 7, 1);
    code_add(&code, 1, 5, 0);
    code_add(&code, 2, 0, 0);
    code_add(&code, 3, 30, 1);
    fill_columns(lambda, lambda1, 4, 32);

    /* Run one iteration of the first pass */
    dec = srg_dec_new(&code);
    stopped = srg_dec_pass(dec, lambda, 1, 1, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 0, "one iteration stops");
    EXPECT_EQ(tally, unsat, 32, "one iteration unsatisfied checks");
    expect_columns(tally, ext, decisions, ext_one, dec_one, 4, 32, "one iteration");
    srg_dec_free(dec);

    /* Run two iterations, then a second pass that rebuilds the posteriors */
    dec = srg_dec_new(&code);
    stopped = srg_dec_pass(dec, lambda, 1, 2, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 0, "two iterations stop");
    EXPECT_EQ(tally, unsat, 32, "two iterations unsatisfied checks");
    expect_columns(tally, ext, decisions, ext_two, dec_one, 4, 32, "two iterations");

    fill_columns(lambda, lambda2, 4, 32);
    stopped = srg_dec_pass(dec, lambda, 0, 1, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 1, "second pass stops");
    EXPECT_EQ(tally, stop_iter, 1, "second pass stop iteration");
    EXPECT_EQ(tally, unsat, 0, "second pass unsatisfied checks");
    expect_columns(tally, ext, decisions, NULL, dec_pass2, 4, 32, "second pass");

    /* Check that a first pass ignores the messages left by earlier passes */
    fill_columns(lambda, lambda1, 4, 32);
    stopped = srg_dec_pass(dec, lambda, 1, 2, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 0, "reused context stops");
    EXPECT_EQ(tally, unsat, 32, "reused context unsatisfied checks");
    expect_columns(tally, ext, decisions, ext_two, dec_one, 4, 32, "reused context");
    srg_dec_free(dec);
}

/* Sixteen layers that drive one posterior into saturation and back */
static void test_minsum_saturation(tally_t *tally)
{
    int lambda_col[17];
    int want_dec[17];
    int ext_pass1[17];
    int ext_pass2[17];
    srg_code_t code;
    srg_dec_t *dec;
    int8_t lambda[17 * 32];
    int8_t ext[17 * 32];
    uint8_t decisions[17 * 32];
    int stop_iter;
    int unsat;
    int stopped;
    int l;

    code_init(&code, 1, 17, 16, 0, 8);
    for (l = 1; l <= 16; l++) {
        code_add(&code, 0, 0, 0);
        code_add(&code, l, 0, 1);
    }
    lambda_col[0] = 31;
    want_dec[0] = 0;
    ext_pass1[0] = -24;
    ext_pass2[0] = -24;
    for (l = 1; l <= 16; l++) {
        lambda_col[l] = l <= 8 ? 31 : -31;
        want_dec[l] = l > 8;
        ext_pass1[l] = l == 16 ? 11 : 15;
        ext_pass2[l] = l <= 8 ? -4 : 11;
    }
    fill_columns(lambda, lambda_col, 17, 32);

    dec = srg_dec_new(&code);
    stopped = srg_dec_pass(dec, lambda, 1, 1, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 0, "first pass stops");
    EXPECT_EQ(tally, unsat, 256, "first pass unsatisfied checks");
    expect_columns(tally, ext, decisions, ext_pass1, want_dec, 17, 32, "first pass");

    stopped = srg_dec_pass(dec, lambda, 0, 1, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 0, "second pass stops");
    EXPECT_EQ(tally, unsat, 256, "second pass unsatisfied checks");
    expect_columns(tally, ext, decisions, ext_pass2, want_dec, 17, 32, "second pass");
    srg_dec_free(dec);
}

/* Weak messages leave the hard decisions, so the count shows the shift direction */
static void test_minsum_shifts(tally_t *tally)
{
    srg_code_t code;
    srg_dec_t *dec;
    int8_t lambda[128];
    int8_t ext[128];
    uint8_t decisions[128];
    int stop_iter;
    int unsat;
    int stopped;
    int v;
    int bad = 0;

    code_init(&code, 1, 4, 2, 0, 1);
    code_add(&code, 0, 0, 0);
    code_add(&code, 1, 3, 0);
    code_add(&code, 2, 7, 1);
    code_add(&code, 1, 5, 0);
    code_add(&code, 2, 0, 0);
    code_add(&code, 3, 30, 1);
    for (v = 0; v < 128; v++)
        lambda[v] = 5;
    lambda[0] = -5;
    lambda[35] = -5;
    lambda[71] = -5;

    dec = srg_dec_new(&code);
    stopped = srg_dec_pass(dec, lambda, 1, 3, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 0, "weak messages stop");
    EXPECT_EQ(tally, unsat, 3, "unsatisfied checks with shifted bits");
    for (v = 0; v < 128; v++) {
        if (decisions[v] != (lambda[v] < 0) || ext[v] != 0)
            bad++;
    }
    EXPECT_EQ(tally, bad, 0, "bits changed by messages that round to zero");
    srg_dec_free(dec);
}

/* Equalizer */

/* Memoryless channel worked by hand: h0 = 32, sample (10, -4) */
static void test_eq_memoryless(tally_t *tally)
{
    static const int cases[4][6] = {
        /* sigma, A_I, A_Q, E_I, E_Q, build */
        {100, 0, 0, 31, -13, 3},
        {64, 0, 0, 20, -8, 3},
        {100, -6, 5, 31, -13, 3},
        {100, 0, 0, 31, -13, 2},
    };
    srg_isi_t isi;
    int8_t y[64];
    int8_t prior[64];
    int8_t ext[64];
    int c;
    int n;

    memset(&isi, 0, sizeof isi);
    isi.hi[0] = 32;
    for (n = 0; n < 32; n++) {
        y[2 * n] = 10;
        y[2 * n + 1] = -4;
    }
    for (c = 0; c < 4; c++) {
        const srg_build_t *build = cases[c][5] == 3 ? &full_build : &reduced_build;
        int bad = 0;

        for (n = 0; n < 32; n++) {
            prior[2 * n] = (int8_t)cases[c][1];
            prior[2 * n + 1] = (int8_t)cases[c][2];
        }
        srg_eq_pass(build, &isi, cases[c][0], 32, y, prior, ext);
        for (n = 0; n < 32; n++) {
            if (ext[2 * n] != cases[c][3] || ext[2 * n + 1] != cases[c][4]) {
                if (!bad)
                    printf("    mismatch: case %d symbol %d: E %d %d, expected %d %d\n", c, n,
                           ext[2 * n], ext[2 * n + 1], cases[c][3], cases[c][4]);
                bad++;
            }
        }
        if (bad)
            tally->checks_failed++;
    }
}

/* Branch metric of one symbol sequence, written from the channel model */
static int branch_metric(const srg_isi_t *isi, int taps, int sigma, int yi, int yq,
                         const int *syms, int a_i, int a_q)
{
    long si = 0;
    long sq = 0;
    long corr = 0;
    long v;
    long e;
    long m;
    long pen = 0;
    int k;

    for (k = 0; k < taps; k++) {
        long ci = (long)yi * isi->hi[k] + (long)yq * isi->hq[k];
        long cq = (long)yq * isi->hi[k] - (long)yi * isi->hq[k];
        long dot = ci * sym_xi(syms[k]) + cq * sym_xq(syms[k]);
        long prod = sigma * dot;

        /* Round each correlation term toward minus infinity */
        corr += prod >= 0 ? prod / 1024 : -((-prod + 1023) / 1024);
        si += isi->hi[k] * sym_xi(syms[k]) - isi->hq[k] * sym_xq(syms[k]);
        sq += isi->hi[k] * sym_xq(syms[k]) + isi->hq[k] * sym_xi(syms[k]);
    }
    v = sigma * ((long)yi * yi + (long)yq * yq) / 1024;
    e = sigma * (si * si + sq * sq) / 4096;
    m = v - corr + e;
    if (m < 0)
        m = 0;
    if (syms[0] & 1)
        pen += a_i > 0 ? a_i : 0;
    else
        pen += a_i < 0 ? -a_i : 0;
    if (syms[0] & 2)
        pen += a_q > 0 ? a_q : 0;
    else
        pen += a_q < 0 ? -a_q : 0;
    m += 2 * pen;
    return (int)(m > BM_MAX ? BM_MAX : m);
}

/* Short frames against a search over every symbol sequence */
static void test_eq_exhaustive(tally_t *tally)
{
    uint32_t rng = 0x1234567u;
    int trial;

    for (trial = 0; trial < 12; trial++) {
        int mem = trial % 2 ? 2 : 3;
        const srg_build_t *build = mem == 3 ? &full_build : &reduced_build;
        int taps = mem + 1;
        int nsym = 4;
        int total = nsym + mem;
        long count = 1L << (2 * total);
        srg_isi_t isi;
        int sigma = rng_range(&rng, 1, 255);
        int8_t y[8];
        int8_t prior[8];
        int8_t ext[8];
        int best[4][2][2];
        long seq;
        int n;
        int k;
        int i;
        int bad = 0;

        memset(&isi, 0, sizeof isi);
        for (k = 0; k < taps; k++) {
            isi.hi[k] = (int8_t)rng_range(&rng, trial < 6 ? -40 : -128, trial < 6 ? 40 : 127);
            isi.hq[k] = (int8_t)rng_range(&rng, trial < 6 ? -40 : -128, trial < 6 ? 40 : 127);
        }
        for (n = 0; n < 2 * nsym; n++) {
            y[n] = (int8_t)rng_range(&rng, -128, 127);
            prior[n] = (int8_t)(trial < 4 ? 0 : rng_range(&rng, -31, 31));
        }
        srg_eq_pass(build, &isi, sigma, nsym, y, prior, ext);

        /* Take the cheapest sequence for every bit value */
        for (n = 0; n < nsym; n++) {
            for (i = 0; i < 2; i++)
                best[n][i][0] = best[n][i][1] = -1;
        }
        for (seq = 0; seq < count; seq++) {
            int syms[12];
            int cost = 0;

            /* Symbol j of the sequence is symbol j - mem of the frame */
            for (k = 0; k < total; k++)
                syms[k] = (int)((seq >> (2 * k)) & 3);
            for (n = 0; n < nsym; n++) {
                int window[4];

                for (k = 0; k < taps; k++)
                    window[k] = syms[n + mem - k];
                cost += branch_metric(&isi, taps, sigma, y[2 * n], y[2 * n + 1], window,
                                      prior[2 * n], prior[2 * n + 1]);
            }
            for (n = 0; n < nsym; n++) {
                for (i = 0; i < 2; i++) {
                    int bit = (syms[n + mem] >> i) & 1;

                    if (best[n][i][bit] < 0 || cost < best[n][i][bit])
                        best[n][i][bit] = cost;
                }
            }
        }
        for (n = 0; n < nsym; n++) {
            for (i = 0; i < 2; i++) {
                int llr = best[n][i][1] - best[n][i][0] - 2 * prior[2 * n + i];
                int want = llr >= 0 ? llr / 2 : -((-llr + 1) / 2);

                want = want > 31 ? 31 : (want < -31 ? -31 : want);
                if (ext[2 * n + i] != want) {
                    printf("    mismatch: trial %d symbol %d bit %d: E %d, expected %d\n", trial,
                           n, i, ext[2 * n + i], want);
                    bad++;
                }
            }
        }
        if (bad)
            tally->checks_failed++;
    }
}

/* Noise-free random symbols at a high noise scale */
static void check_eq_signs(tally_t *tally, const srg_build_t *build, int nsym, uint32_t seed)
{
    int taps = build->isi_mem + 1;
    int *u = malloc(sizeof(int) * (size_t)(nsym + taps));
    int8_t *y = malloc((size_t)nsym * 2);
    int8_t *ext = malloc((size_t)nsym * 2);
    srg_isi_t isi;
    uint32_t rng = seed;
    int n;
    int i;
    int bad = 0;

    strong_taps(&isi, taps);
    for (n = 0; n < nsym + taps; n++)
        u[n] = rng_range(&rng, 0, 3);
    channel(&isi, taps, nsym, u, y);
    srg_eq_pass(build, &isi, 255, nsym, y, NULL, ext);

    /* Skip the last isi_mem symbols, whose later taps fall past the frame */
    for (n = 0; n < nsym - build->isi_mem; n++) {
        for (i = 0; i < 2; i++) {
            int bit = (u[n + taps - 1] >> i) & 1;
            int ok = bit ? ext[2 * n + i] < 0 : ext[2 * n + i] > 0;

            if (!ok) {
                if (bad < 4)
                    printf("    mismatch: L %d S %d symbol %d bit %d: E %d for bit %d\n",
                           build->isi_mem, nsym, n, i, ext[2 * n + i], bit);
                bad++;
            }
        }
    }
    if (bad)
        tally->checks_failed++;
    free(u);
    free(y);
    free(ext);
}

static void test_eq_signs(tally_t *tally)
{
    static const int sizes[5] = {64, 128, 160, 384, 8192};
    int s;

    for (s = 0; s < 5; s++) {
        check_eq_signs(tally, &full_build, sizes[s], 100u + (uint32_t)s);
        if (sizes[s] <= 1024)
            check_eq_signs(tally, &reduced_build, sizes[s], 200u + (uint32_t)s);
    }
    check_eq_signs(tally, &reduced_build, 1024, 300u);
}

/* Count the extrinsic LLRs in [lo, hi) that change when samples [first, last) change */
static int eq_changes(const srg_build_t *build, const srg_isi_t *isi, int sigma, int nsym,
                      const int8_t *y, const int8_t *prior, int first, int last, int lo, int hi)
{
    int8_t *moved = malloc((size_t)nsym * 2);
    int8_t *ext_a = malloc((size_t)nsym * 2);
    int8_t *ext_b = malloc((size_t)nsym * 2);
    int changes = 0;
    int j;

    memcpy(moved, y, (size_t)nsym * 2);
    for (j = 2 * first; j < 2 * last; j++)
        moved[j] = (int8_t)(y[j] > 0 ? -40 : 40);
    srg_eq_pass(build, isi, sigma, nsym, y, prior, ext_a);
    srg_eq_pass(build, isi, sigma, nsym, moved, prior, ext_b);
    for (j = 2 * lo; j < 2 * hi; j++)
        changes += ext_a[j] != ext_b[j];
    free(moved);
    free(ext_a);
    free(ext_b);
    return changes;
}

/* Window edges: each output may depend only on the samples its engine and window read.
   Random samples show the cut-offs; a chain channel (two equal taps, zero samples)
   carries one sample's information without loss, which shows the warm-up lengths. */
static void check_windows(tally_t *tally, const srg_build_t *build, int nsym, uint32_t seed)
{
    int taps = build->isi_mem + 1;
    int windows = (nsym + 127) / 128;
    int engine0 = (windows + 1) / 2;
    int8_t *y = malloc((size_t)nsym * 2);
    int8_t *zero = calloc((size_t)nsym * 2, 1);
    int8_t *prior = malloc((size_t)nsym * 2);
    srg_isi_t isi;
    srg_isi_t chain;
    uint32_t rng = seed;
    int n;
    int w;
    char what[96];

    memset(&isi, 0, sizeof isi);
    for (n = 0; n < taps; n++) {
        isi.hi[n] = (int8_t)rng_range(&rng, -50, 50);
        isi.hq[n] = (int8_t)rng_range(&rng, -50, 50);
    }
    for (n = 0; n < 2 * nsym; n++) {
        y[n] = (int8_t)rng_range(&rng, -60, 60);
        prior[n] = (int8_t)rng_range(&rng, -4, 4);
    }
    memset(&chain, 0, sizeof chain);
    chain.hi[0] = 40;
    chain.hi[1] = 40;

    /* Engine 1 starts from its warm-up at a - 16 */
    if (windows > 1) {
        int a = 128 * engine0;

        sprintf(what, "S %d: samples before a - 16 reach engine 1", nsym);
        EXPECT_EQ(tally, eq_changes(build, &isi, 12, nsym, y, prior, 0, a - 16, a, nsym), 0, what);
        sprintf(what, "S %d: chain sample a - 17 reaches engine 1", nsym);
        EXPECT_EQ(tally, eq_changes(build, &chain, 12, nsym, zero, zero, a - 17, a - 16, a, nsym),
                  0, what);
        sprintf(what, "S %d: chain sample a - 16 reaches engine 1", nsym);
        expect(tally, eq_changes(build, &chain, 12, nsym, zero, zero, a - 16, a - 15, a, nsym) > 0,
               what, 0, 1);
    }

    /* Each window's backward warm-up ends 16 symbols past the window */
    for (w = 0; w < windows; w++) {
        int a = 128 * w;
        int e = a + 128 < nsym ? a + 128 : nsym;
        int f = e + 16 < nsym ? e + 16 : nsym;

        if (f < nsym) {
            sprintf(what, "S %d window %d: samples from f reach the window", nsym, w);
            EXPECT_EQ(tally, eq_changes(build, &isi, 12, nsym, y, prior, f, nsym, a, e), 0, what);
            sprintf(what, "S %d window %d: chain sample f reaches the window", nsym, w);
            EXPECT_EQ(tally, eq_changes(build, &chain, 12, nsym, zero, zero, f, f + 1, a, e), 0,
                      what);
        }
        sprintf(what, "S %d window %d: chain sample f - 1 reaches the window", nsym, w);
        expect(tally, eq_changes(build, &chain, 12, nsym, zero, zero, f - 1, f, a, e) > 0, what,
               0, 1);
    }
    free(y);
    free(zero);
    free(prior);
}

static void test_eq_windows(tally_t *tally)
{
    check_windows(tally, &full_build, 64, 11u);
    check_windows(tally, &full_build, 160, 12u);
    check_windows(tally, &full_build, 384, 13u);
    check_windows(tally, &full_build, 544, 14u);
    check_windows(tally, &reduced_build, 160, 15u);
    check_windows(tally, &reduced_build, 1024, 16u);
}

/* A-priori LLRs are read before the pass writes the same buffer */
static void test_eq_in_place(tally_t *tally)
{
    int8_t y[2 * 288];
    int8_t prior[2 * 288];
    int8_t ext[2 * 288];
    int8_t shared[2 * 288];
    srg_isi_t isi;
    uint32_t rng = 77u;
    int n;

    strong_taps(&isi, 4);
    for (n = 0; n < 2 * 288; n++) {
        y[n] = (int8_t)rng_range(&rng, -80, 80);
        prior[n] = (int8_t)rng_range(&rng, -31, 31);
    }
    memcpy(shared, prior, sizeof shared);
    srg_eq_pass(&full_build, &isi, 40, 288, y, prior, ext);
    srg_eq_pass(&full_build, &isi, 40, 288, y, shared, shared);
    EXPECT_EQ(tally, memcmp(ext, shared, sizeof ext) != 0, 0, "in-place pass differs");
}

/* Metric spread on saturated samples at the largest noise scale */
static void test_eq_spread(tally_t *tally)
{
    uint32_t rng = 99u;
    int size;

    for (size = 0; size < 2; size++) {
        const srg_build_t *build = size ? &reduced_build : &full_build;
        int mem = build->isi_mem;
        int nsym = size ? 1024 : 4096;
        int8_t *y = malloc((size_t)nsym * 2);
        int8_t *prior = malloc((size_t)nsym * 2);
        int8_t *ext = malloc((size_t)nsym * 2);
        srg_eq_stats_t most;
        int tapset;
        int pattern;
        int n;
        char what[96];

        memset(&most, 0, sizeof most);
        for (tapset = 0; tapset < 5; tapset++) {
            for (pattern = 0; pattern < 4; pattern++) {
                srg_isi_t isi;
                srg_eq_stats_t stats;

                /* Choose taps that can match a saturated sample, or extreme taps */
                memset(&isi, 0, sizeof isi);
                for (n = 0; n <= mem; n++) {
                    if (tapset == 0) {
                        isi.hi[n] = (int8_t)(n < 2 ? 127 : 0);
                    } else if (tapset == 1) {
                        isi.hi[n] = (int8_t)(rng_next(&rng) & 1 ? 127 : -128);
                        isi.hq[n] = (int8_t)(rng_next(&rng) & 1 ? 127 : -128);
                    } else if (tapset == 2) {
                        isi.hi[n] = (int8_t)(n & 1 ? -64 : 64);
                        isi.hq[n] = (int8_t)(n < 2 ? 63 : -64);
                    } else if (tapset == 3) {
                        isi.hi[n] = (int8_t)(n == 0 || n == mem ? 127 : 0);
                    } else {
                        isi.hi[n] = (int8_t)(254 / (mem + 1));
                        isi.hq[n] = (int8_t)(n & 1 ? 20 : -20);
                    }
                }

                /* Saturate every sample */
                for (n = 0; n < 2 * nsym; n++) {
                    if (pattern == 0)
                        y[n] = 127;
                    else if (pattern == 1)
                        y[n] = -128;
                    else
                        y[n] = (int8_t)(rng_next(&rng) & 1 ? 127 : -128);
                    prior[n] = (int8_t)(pattern == 3 ? (rng_next(&rng) & 1 ? 31 : -31) : 0);
                }

                srg_eq_pass_stats(build, &isi, 255, nsym, y, prior, ext, &stats);
                printf("    L %d taps %d samples %d: spreads %d %d, candidate gap %d\n", mem,
                       tapset, pattern, stats.alpha_spread, stats.beta_spread,
                       stats.candidate_gap);
                sprintf(what, "L %d taps %d samples %d: spread", mem, tapset, pattern);
                expect(tally, stats.alpha_spread <= mem * BM_MAX &&
                       stats.beta_spread <= mem * BM_MAX, what,
                       stats.alpha_spread > stats.beta_spread ? stats.alpha_spread
                                                              : stats.beta_spread,
                       mem * BM_MAX);
                sprintf(what, "L %d taps %d samples %d: candidate gap", mem, tapset, pattern);
                expect(tally, stats.candidate_gap <= (mem + 1) * BM_MAX, what,
                       stats.candidate_gap, (mem + 1) * BM_MAX);
                if (stats.alpha_spread > most.alpha_spread)
                    most.alpha_spread = stats.alpha_spread;
                if (stats.beta_spread > most.beta_spread)
                    most.beta_spread = stats.beta_spread;
            }
        }

        /* The spread must reach its bound somewhere, or the measurement is idle */
        sprintf(what, "L %d: largest forward spread", mem);
        EXPECT_EQ(tally, most.alpha_spread, mem * BM_MAX, what);
        sprintf(what, "L %d: largest backward spread", mem);
        EXPECT_EQ(tally, most.beta_spread, mem * BM_MAX, what);
        free(y);
        free(prior);
        free(ext);
    }
}

/* Interference cancellation */

/* exp(x) from its series, so the soft table is checked without the maths library */
static double series_exp(double x)
{
    double term = 1.0;
    double sum = 1.0;
    int i;

    for (i = 1; i < 120; i++) {
        term *= x / i;
        sum += term;
    }
    return sum;
}

static void test_soft_values(tally_t *tally)
{
    static const int spot[5][2] = {{0, 0}, {1, 4}, {8, 15}, {9, 16}, {31, 16}};
    char what[64];
    int a;

    for (a = 0; a < 5; a++) {
        sprintf(what, "T(%d)", spot[a][0]);
        EXPECT_EQ(tally, srg_soft_value(spot[a][0]), spot[a][1], what);
    }

    /* Compare every entry with round(16 tanh(a / 4)) */
    for (a = 0; a < 32; a++) {
        double growth = series_exp(a / 2.0);
        double value = 16.0 * (growth - 1.0) / (growth + 1.0);

        sprintf(what, "T(%d) against 16 tanh(a / 4) = %.3f", a, value);
        EXPECT_EQ(tally, srg_soft_value(a), (int)(value + 0.5), what);
    }

    /* Negative LLRs take the negated entry */
    for (a = 0; a < 32; a++) {
        sprintf(what, "xs(-%d)", a);
        EXPECT_EQ(tally, srg_soft_value(-a), -srg_soft_value(a), what);
    }
    EXPECT_EQ(tally, srg_soft_value(-1), -4, "xs(-1)");
    EXPECT_EQ(tally, srg_soft_value(-9), -16, "xs(-9)");
    EXPECT_EQ(tally, srg_soft_value(-31), -16, "xs(-31)");
}

/* Cancelled last symbol of a frame of L + 2 symbols: extra tap 0 against symbol 0 */
static void cancel_single(tally_t *tally, const srg_build_t *build, const int *tap,
                          const int *llr, const int *sample, const int *want, const char *name)
{
    int nsym = build->isi_mem + 2;
    int8_t y[2 * 8];
    int8_t prior[2 * 8];
    int8_t out[2 * 8];
    srg_isi_t isi;
    char what[128];
    int n;

    memset(&isi, 0, sizeof isi);
    isi.hi[0] = 32;
    isi.xi[0] = (int8_t)tap[0];
    isi.xq[0] = (int8_t)tap[1];
    memset(prior, 0, sizeof prior);
    prior[0] = (int8_t)llr[0];
    prior[1] = (int8_t)llr[1];
    for (n = 0; n < nsym; n++) {
        y[2 * n] = (int8_t)sample[0];
        y[2 * n + 1] = (int8_t)sample[1];
    }
    srg_cancel(build, &isi, nsym, y, prior, out);
    sprintf(what, "L %d %s: y'I", build->isi_mem, name);
    EXPECT_EQ(tally, out[2 * (nsym - 1)], want[0], what);
    sprintf(what, "L %d %s: y'Q", build->isi_mem, name);
    EXPECT_EQ(tally, out[2 * (nsym - 1) + 1], want[1], what);
    for (n = 0; n < nsym - 1; n++) {
        sprintf(what, "L %d %s: symbol %d before the tap reaches symbol 0", build->isi_mem,
                name, n);
        EXPECT_EQ(tally, out[2 * n] != y[2 * n] || out[2 * n + 1] != y[2 * n + 1], 0, what);
    }
}

static void test_cancel_rounding(tally_t *tally)
{
    /* Tap I Q, LLR I Q, sample I Q, expected y' I Q, with the sums worked out by hand */
    static const struct {
        int tap[2];
        int llr[2];
        int sample[2];
        int want[2];
        const char *name;
    } cases[] = {
        {{-1, 0}, {9, 0}, {10, 5}, {10, 5}, "II = -16 rounds to 0"},
        {{1, 0}, {7, 0}, {10, 5}, {10, 5}, "II = 15 rounds to 0"},
        {{1, 0}, {9, 9}, {10, 5}, {9, 4}, "II = 16 rounds to 1, IQ = 16 too"},
        {{3, 0}, {9, 9}, {10, 5}, {8, 3}, "II = 48 rounds to 2, IQ = 48 too"},
        {{-3, 0}, {9, 0}, {10, 5}, {11, 5}, "II = -48 rounds to -1"},
        {{-7, 0}, {2, 0}, {10, 5}, {12, 5}, "II = -49 rounds to -2, IQ = 0"},
        {{0, 1}, {9, 0}, {10, 5}, {10, 4}, "IQ from tap Q and soft I"},
        {{0, 2}, {0, 9}, {10, 5}, {11, 5}, "II from tap Q and soft Q"},
        {{20, -12}, {4, -2}, {10, -20}, {5, -11}, "complex tap, II 156, IQ -284"},
        {{55, 0}, {9, -9}, {-100, 100}, {-128, 127}, "both rails reached exactly"},
        {{57, 0}, {9, -9}, {-100, 100}, {-128, 127}, "both rails passed by one"},
        {{-128, 0}, {31, -31}, {127, -128}, {127, -128}, "rails at the largest tap"},
        {{127, 127}, {-31, 31}, {127, -128}, {127, -128}, "upper rail from both parts of the tap"},
        {{127, -128}, {-9, -31}, {0, 0}, {127, -1}, "largest single-tap sum, II -4080"},
    };
    size_t c;

    for (c = 0; c < sizeof cases / sizeof cases[0]; c++) {
        cancel_single(tally, &full_build, cases[c].tap, cases[c].llr, cases[c].sample,
                      cases[c].want, cases[c].name);
        cancel_single(tally, &reduced_build, cases[c].tap, cases[c].llr, cases[c].sample,
                      cases[c].want, cases[c].name);
    }
}

/* Four taps against the first symbols, so the symbols before the frame count as zero */
static void check_cancel_positions(tally_t *tally, const srg_build_t *build)
{
    static const int soft_llr[4] = {4, 3, 2, 1};
    static const int want_tail[4] = {-3, -9, -16, -24};
    int lower = build->isi_mem + 4;
    int nsym = lower + 3;
    int8_t y[2 * 16];
    int8_t prior[2 * 16];
    int8_t out[2 * 16];
    srg_isi_t isi;
    char what[96];
    int n;

    memset(&isi, 0, sizeof isi);
    memset(y, 0, sizeof y);
    for (n = 0; n < 4; n++)
        isi.xi[n] = (int8_t)(8 * (n + 1));
    for (n = 0; n < nsym; n++) {
        prior[2 * n] = (int8_t)(n < 4 ? soft_llr[n] : 31);
        prior[2 * n + 1] = (int8_t)(n < 4 ? 0 : -31);
    }

    /* Hand sums: 8*12; 8*10 + 16*12; 8*7 + 16*10 + 24*12; 8*4 + 16*7 + 24*10 + 32*12 */
    srg_cancel(build, &isi, nsym, y, prior, out);
    for (n = 0; n <= lower; n++) {
        int want = n <= build->isi_mem ? 0 : want_tail[n - build->isi_mem - 1];

        sprintf(what, "L %d symbol %d: y'I", build->isi_mem, n);
        EXPECT_EQ(tally, out[2 * n], want, what);
        sprintf(what, "L %d symbol %d: y'Q", build->isi_mem, n);
        EXPECT_EQ(tally, out[2 * n + 1], 0, what);
    }
}

static void test_cancel_positions(tally_t *tally)
{
    check_cancel_positions(tally, &full_build);
    check_cancel_positions(tally, &reduced_build);
}

static long floor_div(long num, long den)
{
    long quotient = num / den;

    if (num % den != 0 && (num < 0) != (den < 0))
        quotient--;
    return quotient;
}

/* Random samples, taps and LLRs against a second reading of the formulas */
static void check_cancel_random(tally_t *tally, const srg_build_t *build, uint32_t seed)
{
    static const int table[32] = {0,  4,  7,  10, 12, 14, 14, 15, 15, 16, 16,
                                  16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16,
                                  16, 16, 16, 16, 16, 16, 16, 16, 16, 16};
    enum { NSYM = 400 };
    int8_t y[2 * NSYM];
    int8_t prior[2 * NSYM];
    int8_t out[2 * NSYM];
    int8_t in_place[2 * NSYM];
    srg_isi_t isi;
    uint32_t rng = seed;
    int trial;
    int bad = 0;
    int limited = 0;
    char what[96];

    for (trial = 0; trial < 20; trial++) {
        int span = trial < 10 ? 40 : 128;
        int n;
        int j;

        memset(&isi, 0, sizeof isi);
        for (j = 0; j < 4; j++) {
            isi.xi[j] = (int8_t)rng_range(&rng, -span, span < 128 ? span : 127);
            isi.xq[j] = (int8_t)rng_range(&rng, -span, span < 128 ? span : 127);
        }
        for (n = 0; n < 2 * NSYM; n++) {
            y[n] = (int8_t)rng_range(&rng, -128, 127);
            prior[n] = (int8_t)rng_range(&rng, -31, 31);
        }
        srg_cancel(build, &isi, NSYM, y, prior, out);
        memcpy(in_place, y, sizeof y);
        srg_cancel(build, &isi, NSYM, in_place, prior, in_place);
        bad += memcmp(in_place, out, sizeof out) != 0;

        for (n = 0; n < NSYM; n++) {
            long sum_i = 0;
            long sum_q = 0;
            long want_i;
            long want_q;

            for (j = 0; j < 4; j++) {
                int m = n - build->isi_mem - 1 - j;
                int a_i = m < 0 ? 0 : prior[2 * m];
                int a_q = m < 0 ? 0 : prior[2 * m + 1];
                int s_i = a_i < 0 ? -table[-a_i] : table[a_i];
                int s_q = a_q < 0 ? -table[-a_q] : table[a_q];

                sum_i += isi.xi[j] * s_i - isi.xq[j] * s_q;
                sum_q += isi.xi[j] * s_q + isi.xq[j] * s_i;
            }

            /* Floor division written out, so no shift of a negative value is relied on */
            want_i = y[2 * n] - floor_div(sum_i + 16, 32);
            want_q = y[2 * n + 1] - floor_div(sum_q + 16, 32);
            limited += want_i < -128 || want_i > 127 || want_q < -128 || want_q > 127;
            want_i = want_i < -128 ? -128 : (want_i > 127 ? 127 : want_i);
            want_q = want_q < -128 ? -128 : (want_q > 127 ? 127 : want_q);
            if (out[2 * n] != want_i || out[2 * n + 1] != want_q) {
                if (!bad)
                    printf("    mismatch: L %d trial %d symbol %d: y' %d %d, expected %ld %ld\n",
                           build->isi_mem, trial, n, out[2 * n], out[2 * n + 1], want_i,
                           want_q);
                bad++;
            }
        }
    }
    sprintf(what, "L %d random cancelled samples differ", build->isi_mem);
    EXPECT_EQ(tally, bad, 0, what);
    sprintf(what, "L %d random cases reach the limit", build->isi_mem);
    expect(tally, limited > 0, what, limited, 1);
    printf("    L %d: 8000 symbols, %d limited\n", build->isi_mem, limited);
}

static void test_cancel_random(tally_t *tally)
{
    check_cancel_random(tally, &full_build, 101u);
    check_cancel_random(tally, &reduced_build, 102u);
}

static uint32_t checksum(const int8_t *data, int len)
{
    uint32_t hash = 2166136261u;
    int i;

    for (i = 0; i < len; i++) {
        hash ^= (uint8_t)data[i];
        hash *= 16777619u;
    }
    return hash;
}

/* Random taps 0 to L, samples and LLRs of one pass */
static void pass_inputs(const srg_build_t *build, uint32_t seed, int nsym, srg_isi_t *isi,
                        int8_t *y, int8_t *prior)
{
    uint32_t rng = seed;
    int k;
    int n;

    memset(isi, 0, sizeof *isi);
    for (k = 0; k <= build->isi_mem; k++) {
        isi->hi[k] = (int8_t)rng_range(&rng, -60, 60);
        isi->hq[k] = (int8_t)rng_range(&rng, -60, 60);
    }
    for (n = 0; n < 2 * nsym; n++) {
        y[n] = (int8_t)rng_range(&rng, -100, 100);
        prior[n] = (int8_t)rng_range(&rng, -31, 31);
    }
}

/* Zero extra taps, a first pass or zero a-priori LLRs decode as without cancellation.
   The checksums are those of the extrinsic LLRs of the model without cancellation on
   the same inputs: without a-priori LLRs, then with them. */
static void test_cancel_neutral(tally_t *tally)
{
    static const struct {
        int mem;
        int nsym;
        uint32_t seed;
        uint32_t sum_first;
        uint32_t sum_later;
    } cases[3] = {
        {3, 300, 31u, 0xb2265ba9u, 0x2a118b2eu},
        {2, 200, 32u, 0x92b88cbau, 0x681d5f11u},
        {3, 64, 33u, 0x5dd650b1u, 0x44b0a239u},
    };
    int c;

    for (c = 0; c < 3; c++) {
        const srg_build_t *build = cases[c].mem == 3 ? &full_build : &reduced_build;
        int nsym = cases[c].nsym;
        int8_t *y = malloc((size_t)nsym * 2);
        int8_t *prior = malloc((size_t)nsym * 2);
        int8_t *zero = calloc((size_t)nsym * 2, 1);
        int8_t *ext = malloc((size_t)nsym * 2);
        int8_t *out = malloc((size_t)nsym * 2);
        srg_isi_t isi;
        uint32_t rng = 500u + (uint32_t)c;
        char what[96];
        int j;

        pass_inputs(build, cases[c].seed, nsym, &isi, y, prior);
        srg_eq_pass(build, &isi, 40, nsym, y, NULL, ext);
        sprintf(what, "case %d: first pass, zero extra taps", c);
        EXPECT_EQ(tally, checksum(ext, 2 * nsym), cases[c].sum_first, what);
        srg_eq_pass(build, &isi, 40, nsym, y, prior, ext);
        sprintf(what, "case %d: later pass, zero extra taps", c);
        EXPECT_EQ(tally, checksum(ext, 2 * nsym), cases[c].sum_later, what);
        srg_cancel(build, &isi, nsym, y, prior, out);
        sprintf(what, "case %d: zero extra taps change y", c);
        EXPECT_EQ(tally, memcmp(out, y, (size_t)nsym * 2) != 0, 0, what);

        /* Nonzero extra taps without a-priori information */
        for (j = 0; j < 4; j++) {
            isi.xi[j] = (int8_t)rng_range(&rng, -128, 127);
            isi.xq[j] = (int8_t)rng_range(&rng, -128, 127);
        }
        srg_eq_pass(build, &isi, 40, nsym, y, NULL, ext);
        sprintf(what, "case %d: first pass with extra taps", c);
        EXPECT_EQ(tally, checksum(ext, 2 * nsym), cases[c].sum_first, what);
        srg_eq_pass(build, &isi, 40, nsym, y, zero, ext);
        sprintf(what, "case %d: zero a-priori LLRs with extra taps", c);
        EXPECT_EQ(tally, checksum(ext, 2 * nsym), cases[c].sum_first, what);
        srg_cancel(build, &isi, nsym, y, NULL, out);
        sprintf(what, "case %d: no a-priori LLRs change y", c);
        EXPECT_EQ(tally, memcmp(out, y, (size_t)nsym * 2) != 0, 0, what);
        srg_cancel(build, &isi, nsym, y, zero, out);
        sprintf(what, "case %d: zero a-priori LLRs change y", c);
        EXPECT_EQ(tally, memcmp(out, y, (size_t)nsym * 2) != 0, 0, what);

        free(y);
        free(prior);
        free(zero);
        free(ext);
        free(out);
    }
}

/* A later pass equalizes y' with the pass-start LLRs, also when it writes over them */
static void test_cancel_pass(tally_t *tally)
{
    static const int sizes[3][2] = {{3, 300}, {2, 200}, {3, 544}};
    int c;

    for (c = 0; c < 3; c++) {
        const srg_build_t *build = sizes[c][0] == 3 ? &full_build : &reduced_build;
        int nsym = sizes[c][1];
        int8_t *y = malloc((size_t)nsym * 2);
        int8_t *prior = malloc((size_t)nsym * 2);
        int8_t *cancelled = malloc((size_t)nsym * 2);
        int8_t *ext = malloc((size_t)nsym * 2);
        int8_t *plain = malloc((size_t)nsym * 2);
        int8_t *shared = malloc((size_t)nsym * 2);
        srg_isi_t isi;
        srg_isi_t bare;
        char what[96];
        int j;

        pass_inputs(build, 40u + (uint32_t)c, nsym, &isi, y, prior);
        bare = isi;
        for (j = 0; j < 4; j++) {
            isi.xi[j] = (int8_t)(j & 1 ? -30 + 8 * j : 45 - 10 * j);
            isi.xq[j] = (int8_t)(j < 2 ? 20 : -25);
        }

        srg_cancel(build, &isi, nsym, y, prior, cancelled);
        srg_eq_pass(build, &isi, 40, nsym, y, prior, ext);
        srg_eq_pass(build, &bare, 40, nsym, cancelled, prior, plain);
        sprintf(what, "L %d S %d: pass differs from a pass on y'", build->isi_mem, nsym);
        EXPECT_EQ(tally, memcmp(ext, plain, (size_t)nsym * 2) != 0, 0, what);
        srg_eq_pass(build, &bare, 40, nsym, y, prior, plain);
        sprintf(what, "L %d S %d: extra taps leave the pass unchanged", build->isi_mem, nsym);
        EXPECT_EQ(tally, memcmp(ext, plain, (size_t)nsym * 2) != 0, 1, what);

        memcpy(shared, prior, (size_t)nsym * 2);
        srg_eq_pass(build, &isi, 40, nsym, y, shared, shared);
        sprintf(what, "L %d S %d: in-place pass differs", build->isi_mem, nsym);
        EXPECT_EQ(tally, memcmp(ext, shared, (size_t)nsym * 2) != 0, 0, what);

        free(y);
        free(prior);
        free(cancelled);
        free(ext);
        free(plain);
        free(shared);
    }
}

/* Whole frames */

/* Map codeword bits onto symbols in transmitted order and pass them through the channel */
static void transmit(const srg_code_t *code, const srg_isi_t *isi, int taps,
                     const uint8_t *word, uint32_t *rng, int noise, int8_t *y)
{
    int n = srg_code_n(code);
    int nsym = n / 2;
    uint8_t *tx = malloc((size_t)n);
    int *u = calloc((size_t)(nsym + taps), sizeof(int));
    int i;

    for (i = 0; i < n; i++)
        tx[srg_ileave_pos(code, i)] = word[i];
    for (i = 0; i < taps - 1; i++)
        u[i] = rng_range(rng, 0, 3);
    for (i = 0; i < nsym; i++)
        u[i + taps - 1] = tx[2 * i] | (tx[2 * i + 1] << 1);
    channel(isi, taps, nsym, u, y);

    /* Add roughly Gaussian noise from four uniform draws */
    for (i = 0; noise > 0 && i < n; i++) {
        int sum = 0;
        int d;

        for (d = 0; d < 4; d++)
            sum += rng_range(rng, -noise, noise);
        sum += y[i];
        y[i] = (int8_t)(sum > 127 ? 127 : (sum < -128 ? -128 : sum));
    }
    free(tx);
    free(u);
}

static void check_zero_frame(tally_t *tally, const srg_build_t *build, const srg_code_t *code)
{
    int n = srg_code_n(code);
    int k = srg_code_k(code);
    int taps = build->isi_mem + 1;
    uint8_t *word = calloc((size_t)n, 1);
    uint8_t *decisions = malloc((size_t)n);
    int8_t *y = malloc((size_t)n);
    uint32_t bits[512];
    srg_isi_t isi;
    srg_outcome_t outcome;
    uint32_t rng = 5u;
    int any = 0;
    int i;
    char what[96];

    strong_taps(&isi, taps);
    transmit(code, &isi, taps, word, &rng, 0, y);
    srg_frame_decode_full(build, code, &isi, 64, 4, 2, y, bits, decisions, &outcome);
    sprintf(what, "L %d N %d zero frame", build->isi_mem, n);
    EXPECT_EQ(tally, outcome.converged, 1, what);
    EXPECT_EQ(tally, outcome.outer, 1, what);
    EXPECT_EQ(tally, outcome.inner, 1, what);
    EXPECT_EQ(tally, outcome.unsat, 0, what);
    for (i = 0; i < k / 32; i++)
        any |= bits[i] != 0;
    for (i = 0; i < n; i++)
        any |= decisions[i];
    EXPECT_EQ(tally, any, 0, what);
    free(word);
    free(decisions);
    free(y);
}

static void test_frame_zero(tally_t *tally)
{
    srg_code_t code;

    small_code(&code, 1, 1);
    check_zero_frame(tally, &full_build, &code);
    check_zero_frame(tally, &reduced_build, &code);
    four_layer_code(&code, 2, 2);
    EXPECT_EQ(tally, srg_code_check(&full_build, &code), 0, "four-layer code legal");
    check_zero_frame(tally, &full_build, &code);
    check_zero_frame(tally, &reduced_build, &code);
}

/* Strong wrong channel LLRs on the all-zero codeword */
static void test_decode_wrong_llrs(tally_t *tally)
{
    static const int wrong[4] = {3, 70, 150, 181};
    srg_code_t code;
    srg_isi_t isi;
    srg_dec_t *dec;
    int8_t y[192];
    int8_t eq_ext[192];
    int8_t lambda[192];
    int8_t ext[192];
    uint8_t word[192];
    uint8_t decisions[192];
    uint32_t rng = 8u;
    int stop_iter;
    int unsat;
    int stopped;
    int i;
    int any = 0;

    small_code(&code, 1, 1);
    strong_taps(&isi, 4);
    memset(word, 0, sizeof word);
    transmit(&code, &isi, 4, word, &rng, 0, y);
    srg_eq_pass(&full_build, &isi, 64, 96, y, NULL, eq_ext);
    for (i = 0; i < 192; i++)
        lambda[i] = eq_ext[srg_ileave_pos(&code, i)];
    for (i = 0; i < 4; i++)
        lambda[wrong[i]] = -31;

    dec = srg_dec_new(&code);
    stopped = srg_dec_pass(dec, lambda, 1, 4, &stop_iter, ext, decisions, &unsat);
    EXPECT_EQ(tally, stopped, 1, "stops with four wrong LLRs");
    EXPECT_EQ(tally, unsat, 0, "unsatisfied checks with four wrong LLRs");
    for (i = 0; i < 192; i++)
        any |= decisions[i];
    EXPECT_EQ(tally, any, 0, "decisions with four wrong LLRs");
    printf("    stopped in iteration %d\n", stop_iter);
    srg_dec_free(dec);
}

/* Noise scale 2048 / var for the noise that transmit adds */
static int noise_scale(int noise)
{
    int var;
    int sigma;

    if (noise == 0)
        return 64;
    var = 4 * ((2 * noise + 1) * (2 * noise + 1) - 1) / 12;
    sigma = 2048 / var;
    return sigma < 1 ? 1 : (sigma > 255 ? 255 : sigma);
}

/* Random codewords, so the interleaver direction matters */
static int check_random_frame(tally_t *tally, const srg_build_t *build, const srg_code_t *code,
                              int noise, int outer, int inner, uint32_t seed, int must_converge)
{
    int n = srg_code_n(code);
    int k = srg_code_k(code);
    int taps = build->isi_mem + 1;
    uint8_t *word = malloc((size_t)n);
    uint8_t *decisions = malloc((size_t)n);
    int8_t *y = malloc((size_t)n);
    uint32_t bits[512];
    srg_isi_t isi;
    srg_outcome_t outcome;
    uint32_t rng = seed;
    int bad = 0;
    int i;
    char what[128];

    random_codeword(code, &rng, word);
    sprintf(what, "L %d N %d noise %d: codeword", build->isi_mem, n, noise);
    EXPECT_EQ(tally, syndrome_count(code, word), 0, what);
    strong_taps(&isi, taps);
    transmit(code, &isi, taps, word, &rng, noise, y);
    srg_frame_decode_full(build, code, &isi, noise_scale(noise), outer, inner, y, bits,
                          decisions, &outcome);
    printf("    L %d N %d noise %d: converged %d outer %d inner %d unsat %d\n", build->isi_mem,
           n, noise, outcome.converged, outcome.outer, outcome.inner, outcome.unsat);

    /* Check the outcome against the decisions */
    sprintf(what, "L %d N %d noise %d: unsat", build->isi_mem, n, noise);
    EXPECT_EQ(tally, outcome.unsat, syndrome_count(code, decisions), what);
    sprintf(what, "L %d N %d noise %d: converged", build->isi_mem, n, noise);
    EXPECT_EQ(tally, outcome.converged, outcome.unsat == 0, what);
    if (!outcome.converged) {
        EXPECT_EQ(tally, outcome.outer, outer, what);
        EXPECT_EQ(tally, outcome.inner, inner, what);
    }
    for (i = 0; i < k; i++)
        bad += (int)((bits[i / 32] >> (i % 32)) & 1) != decisions[i];
    sprintf(what, "L %d N %d noise %d: packed bits", build->isi_mem, n, noise);
    EXPECT_EQ(tally, bad, 0, what);

    /* Noise-free frames, and the noisy frames chosen to converge, must come back exactly */
    if (noise == 0 || must_converge) {
        bad = 0;
        for (i = 0; i < n; i++)
            bad += decisions[i] != word[i];
        sprintf(what, "L %d N %d noise %d: decided bits differ", build->isi_mem, n, noise);
        EXPECT_EQ(tally, bad, 0, what);
        sprintf(what, "L %d N %d noise %d: converged", build->isi_mem, n, noise);
        EXPECT_EQ(tally, outcome.converged, 1, what);
    }
    if (noise == 0) {
        sprintf(what, "L %d N %d: outer count of a clean frame", build->isi_mem, n);
        EXPECT_EQ(tally, outcome.outer, 1, what);
    }
    free(word);
    free(decisions);
    free(y);
    return outcome.converged;
}

static void test_frame_random(tally_t *tally)
{
    srg_code_t code;
    uint32_t seed;
    int ilv;

    for (ilv = 0; ilv < 2; ilv++) {
        small_code(&code, 2, ilv);
        check_random_frame(tally, &full_build, &code, 0, 2, 2, 40u + (uint32_t)ilv, 0);
        check_random_frame(tally, &reduced_build, &code, 0, 2, 2, 50u + (uint32_t)ilv, 0);
    }
    for (ilv = 0; ilv < 3; ilv++) {
        four_layer_code(&code, 2 + ilv, ilv);
        check_random_frame(tally, &full_build, &code, 0, 2, 2, 45u + (uint32_t)ilv, 0);
        check_random_frame(tally, &reduced_build, &code, 0, 2, 2, 55u + (uint32_t)ilv, 0);
    }
    small_code(&code, 4, 1);
    check_random_frame(tally, &full_build, &code, 14, 4, 2, 60u, 0);
    check_random_frame(tally, &full_build, &code, 30, 8, 4, 61u, 0);
    check_random_frame(tally, &reduced_build, &code, 14, 4, 2, 62u, 0);
    check_random_frame(tally, &full_build, &code, 60, 3, 1, 63u, 0);

    /* Frames that need the a-priori feedback: one pass fails, eight passes converge */
    for (seed = 1; seed <= 4; seed++) {
        int once = check_random_frame(tally, &full_build, &code, 20, 1, 2, seed, 0);

        EXPECT_EQ(tally, once, 0, "noise 20 frame converges in one pass");
        check_random_frame(tally, &full_build, &code, 20, 8, 2, seed, 1);
    }
    four_layer_code(&code, 4, 2);
    for (seed = 2; seed <= 4; seed++)
        check_random_frame(tally, &reduced_build, &code, 18, 8, 2, seed, 1);
}

/* Code of v under the rule: the level nearest to |v|, the lower index on a tie, and
   the sign only for a negative value off level 0 */
static int rule_code(const int *levels, int value)
{
    int magnitude = value < 0 ? -value : value;
    int best = 0;
    int q;

    for (q = 1; q < SRG_XCODE_LEVELS; q++) {
        int distance = levels[q] > magnitude ? levels[q] - magnitude : magnitude - levels[q];
        int best_distance = levels[best] > magnitude ? levels[best] - magnitude
                                                     : magnitude - levels[best];

        if (distance < best_distance)
            best = q;
    }
    return (value < 0 && best != 0) ? (SRG_XCODE_SIGN | best) : best;
}

static const char *direction_name(int direction)
{
    return direction == SRG_XC_FROM_EQ ? "lambda_E" : "lambda_D";
}

/* Print a table on one line */
static void print_table(const char *name, const int *levels)
{
    int q;

    printf("    %s:", name);
    for (q = 0; q < SRG_XCODE_LEVELS; q++)
        printf(" %d", levels[q]);
    printf("\n");
}

/* Spread the levels evenly from first at index 1 to top at the last index */
static void spread_table(int *levels, int first, int top)
{
    int steps = SRG_XCODE_LEVELS - 2;
    int q;

    levels[0] = 0;
    for (q = 1; q < SRG_XCODE_LEVELS; q++)
        levels[q] = first + ((top - first) * (q - 1) + steps / 2) / steps;
}

/* Put level q at q and the last level at 31 */
static void unit_table(int *levels)
{
    int q;

    for (q = 0; q < SRG_XCODE_LEVELS - 1; q++)
        levels[q] = q;
    levels[SRG_XCODE_LEVELS - 1] = SRG_XC_LLR_MAX;
}

/* Take the gaps of a table in reverse order, which keeps its top */
static void mirror_table(int *levels, const int *from)
{
    int top = from[SRG_XCODE_LEVELS - 1];
    int q;

    for (q = 0; q < SRG_XCODE_LEVELS; q++)
        levels[q] = top - from[SRG_XCODE_LEVELS - 1 - q];
}

/* Code of -1: level 1 at 1 keeps the sign, level 1 at 2 ties with level 0 and gives
   the all-zero code, and a higher level 1 is farther than level 0 */
static int minus_one_code(const int *levels)
{
    return levels[1] == 1 ? (SRG_XCODE_SIGN | 1) : 0;
}

#if SRG_XCODE_IDX_W == 4
/* Tables of the specification, and codes of both worked by hand (value, code) */
static const int hand_lambda[2][SRG_XCODE_LEVELS] = {
    {0, 1, 2, 3, 4, 5, 6, 7, 9, 11, 13, 15, 18, 21, 25, 31},
    {0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 31},
};
static const int hand_codes_e[][2] = {
    {0, 0},    {1, 1},    {-1, 17},  {2, 2},    {-2, 18},  {7, 7},    {8, 7},
    {-8, 23},  {9, 8},    {10, 8},   {-10, 24}, {12, 9},   {14, 10},  {-14, 26},
    {16, 11},  {17, 12},  {-17, 28}, {19, 12},  {20, 13},  {22, 13},  {23, 13},
    {-23, 29}, {24, 14},  {27, 14},  {28, 14},  {-28, 30}, {29, 15},  {30, 15},
    {31, 15},  {-31, 31},
};
static const int hand_codes_d[][2] = {
    {0, 0},    {1, 0},    {-1, 0},   {2, 1},    {-2, 17},  {3, 1},    {-3, 17},
    {4, 2},    {5, 2},    {6, 3},    {-6, 19},  {15, 7},   {-15, 23}, {16, 8},
    {17, 8},   {-17, 24}, {21, 10},  {26, 13},  {27, 13},  {-27, 29}, {28, 14},
    {29, 14},  {-29, 30}, {30, 15},  {-30, 31}, {31, 15},  {-31, 31},
};
#endif

/* Compare every value -31 to 31 of both directions with the rule, code each level
   and each tie, and count the negative-zero codes. Ties found go to ties_out. */
static void check_codes_against_rule(tally_t *tally, const char *tables, int ties_out[2])
{
    char what[128];
    int direction;
    int value;
    int q;

    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        const int *levels = srg_xc_table(direction);
        int negative_zero = 0;
        int mismatches = 0;
        int ties = 0;

        for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++) {
            int code = srg_xc_code(direction, value);

            if (code != rule_code(levels, value) && mismatches++ < 4) {
                sprintf(what, "%s %s: code of %d", tables, direction_name(direction), value);
                EXPECT_EQ(tally, code, rule_code(levels, value), what);
            }
            negative_zero += code == SRG_XCODE_SIGN;
        }
        sprintf(what, "%s %s: values coded against the rule", tables, direction_name(direction));
        EXPECT_EQ(tally, mismatches, 0, what);
        sprintf(what, "%s %s: negative-zero codes", tables, direction_name(direction));
        EXPECT_EQ(tally, negative_zero, 0, what);

        /* Each level codes to its own index, with the sign off level 0 */
        for (q = 0; q < SRG_XCODE_LEVELS; q++) {
            sprintf(what, "%s %s: code of level %d (%d)", tables, direction_name(direction), q,
                    levels[q]);
            EXPECT_EQ(tally, srg_xc_code(direction, levels[q]), q, what);
            EXPECT_EQ(tally, srg_xc_code(direction, -levels[q]), q ? (SRG_XCODE_SIGN | q) : 0,
                      what);
        }

        /* A value halfway between two levels takes the lower index, one above it the upper */
        for (q = 1; q < SRG_XCODE_LEVELS; q++) {
            int sum = levels[q - 1] + levels[q];

            if (sum % 2)
                continue;
            ties++;
            sprintf(what, "%s %s: code of the tie %d between levels %d and %d", tables,
                    direction_name(direction), sum / 2, q - 1, q);
            EXPECT_EQ(tally, srg_xc_code(direction, sum / 2), q - 1, what);
            EXPECT_EQ(tally, srg_xc_code(direction, -sum / 2),
                      q - 1 ? (SRG_XCODE_SIGN | (q - 1)) : 0, what);
            sprintf(what, "%s %s: code of %d above the tie between levels %d and %d", tables,
                    direction_name(direction), sum / 2 + 1, q - 1, q);
            EXPECT_EQ(tally, srg_xc_code(direction, sum / 2 + 1), q, what);
        }

        /* -1 keeps its sign only when level 1 is at 1 */
        sprintf(what, "%s %s: code of -1 with level 1 at %d", tables, direction_name(direction),
                levels[1]);
        EXPECT_EQ(tally, srg_xc_code(direction, -1), minus_one_code(levels), what);
        if (ties_out)
            ties_out[direction] = ties;
    }
}

/* Coding rule of the specification tables, then of other legal tables */
static void test_xcode_rule(tally_t *tally)
{
    enum { OTHER_TABLES = 6 };
    int other[OTHER_TABLES][SRG_XCODE_LEVELS];
    const int *spec_e = srg_xc_spec_table(SRG_XC_FROM_EQ);
    const int *spec_d = srg_xc_spec_table(SRG_XC_FROM_DEC);
    int level_one[4] = {0, 0, 0, 0};
    int ties[2];
    char what[128];
    int direction;
    int t;

    /* Check that the specification tables are in force and follow the rule */
    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        const int *levels = srg_xc_spec_table(direction);

        print_table(direction_name(direction), levels);
        sprintf(what, "%s: table in force is the specification's", direction_name(direction));
        EXPECT_EQ(tally, memcmp(srg_xc_table(direction), levels, SRG_XCODE_LEVELS * sizeof(int)),
                  0, what);
    }
    check_codes_against_rule(tally, "specification", ties);
    printf("    %d ties in lambda_E, %d in lambda_D\n", ties[0], ties[1]);

#if SRG_XCODE_IDX_W == 4
    /* Check the codes worked by hand, with the worked tables set explicitly */
    {
        size_t h;

        for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
            sprintf(what, "%s: specification table as worked by hand", direction_name(direction));
            EXPECT_EQ(tally, memcmp(srg_xc_spec_table(direction), hand_lambda[direction],
                                    sizeof hand_lambda[direction]),
                      0, what);
        }
        EXPECT_EQ(tally, ties[0], 6, "ties in the specification lambda_E");
        EXPECT_EQ(tally, ties[1], 14, "ties in the specification lambda_D");
        EXPECT_EQ(tally, srg_xc_set_tables(hand_lambda[0], hand_lambda[1]), 0,
                  "worked tables accepted");
        for (h = 0; h < sizeof hand_codes_e / sizeof hand_codes_e[0]; h++) {
            sprintf(what, "lambda_E worked by hand: code of %d", hand_codes_e[h][0]);
            EXPECT_EQ(tally, srg_xc_code(SRG_XC_FROM_EQ, hand_codes_e[h][0]), hand_codes_e[h][1],
                      what);
        }
        for (h = 0; h < sizeof hand_codes_d / sizeof hand_codes_d[0]; h++) {
            sprintf(what, "lambda_D worked by hand: code of %d", hand_codes_d[h][0]);
            EXPECT_EQ(tally, srg_xc_code(SRG_XC_FROM_DEC, hand_codes_d[h][0]),
                      hand_codes_d[h][1], what);
        }
        printf("    %d lambda_E and %d lambda_D codes worked by hand\n",
               (int)(sizeof hand_codes_e / sizeof hand_codes_e[0]),
               (int)(sizeof hand_codes_d / sizeof hand_codes_d[0]));
    }
#else
    printf("    codes worked by hand are for the 4-bit index and not checked with %d bits\n",
           SRG_XCODE_IDX_W);
#endif

    /* Build other legal tables, with level 1 at 1, 2, 3 and above */
    unit_table(other[0]);
    spread_table(other[1], 1, SRG_XC_LLR_MAX);
    spread_table(other[2], 2, SRG_XC_LLR_MAX - 1);
    spread_table(other[3], 3, SRG_XC_LLR_MAX - 2);
    mirror_table(other[4], spec_e);
    mirror_table(other[5], spec_d);

    /* Pair each table as lambda_E with another as lambda_D and code with both */
    for (t = 0; t < OTHER_TABLES; t++) {
        int reversed = OTHER_TABLES - 1 - t;

        sprintf(what, "table %d", t);
        print_table(what, other[t]);
        level_one[other[t][1] < 3 ? other[t][1] : 3]++;
        sprintf(what, "table set %d accepted", t);
        EXPECT_EQ(tally, srg_xc_set_tables(other[t], other[reversed]), 0, what);
        sprintf(what, "table set %d", t);
        check_codes_against_rule(tally, what, NULL);
    }
    expect(tally, level_one[1] > 0, "other tables with level 1 at 1", level_one[1], 1);
    expect(tally, level_one[2] > 0, "other tables with level 1 at 2", level_one[2], 1);
    expect(tally, level_one[3] > 0, "other tables with level 1 above 2", level_one[3], 1);
    EXPECT_EQ(tally, srg_xc_set_tables(spec_e, spec_d), 0, "specification tables restored");
}

/* Every code expands to its level with its sign, and the negative zero to 0 */
static void test_xcode_expand(tally_t *tally)
{
    char what[128];
    int direction;
    int code;
    int other;
    int value;

    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        const int *levels = srg_xc_table(direction);
        int expanded = 0;
        int shared = 0;

        for (code = 0; code < 2 * SRG_XCODE_LEVELS; code++) {
            int magnitude = levels[code % SRG_XCODE_LEVELS];
            int want = code >= SRG_XCODE_SIGN ? -magnitude : magnitude;

            sprintf(what, "%s: value of code %d", direction_name(direction), code);
            EXPECT_EQ(tally, srg_xc_expand(direction, code), want, what);
            expanded += srg_xc_expand(direction, code) == want;

            /* Only the two zero codes share a value */
            for (other = 0; other < code; other++)
                if (srg_xc_expand(direction, other) == srg_xc_expand(direction, code) &&
                    !(other == 0 && code == SRG_XCODE_SIGN))
                    shared++;
        }
        printf("    %s: %d codes expanded to their levels\n", direction_name(direction), expanded);
        sprintf(what, "%s: codes expanded to their levels", direction_name(direction));
        EXPECT_EQ(tally, expanded, 1 << (SRG_XCODE_IDX_W + 1), what);
        sprintf(what, "%s: pairs of nonzero codes with the same value", direction_name(direction));
        EXPECT_EQ(tally, shared, 0, what);
        sprintf(what, "%s: value of the negative zero", direction_name(direction));
        EXPECT_EQ(tally, srg_xc_expand(direction, SRG_XCODE_SIGN), 0, what);

#if SRG_XCODE_IDX_W == 4
        /* Expand all 32 codes with the table worked by hand */
        for (code = 0; code < 32; code++) {
            int magnitude = hand_lambda[direction][code & 15];

            sprintf(what, "%s worked by hand: value of code %d", direction_name(direction), code);
            EXPECT_EQ(tally, srg_xc_expand(direction, code), code & 16 ? -magnitude : magnitude,
                      what);
        }
#endif

        /* A stored value is the level nearest to the value, with its sign */
        for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++) {
            int stored = srg_xc_store(direction, value);
            int back = srg_xc_expand(direction, rule_code(levels, value));

            sprintf(what, "%s: stored value of %d", direction_name(direction), value);
            EXPECT_EQ(tally, stored, back, what);
            sprintf(what, "%s: stored value of %d keeps the sign", direction_name(direction),
                    value);
            EXPECT_EQ(tally, stored * value >= 0, 1, what);
        }
    }
#if SRG_XCODE_IDX_W != 4
    printf("    expansions worked by hand are for the 4-bit index and not checked with %d bits\n",
           SRG_XCODE_IDX_W);
#endif
}

/* 6-bit storage keeps every value, and coding comes back after it */
static void test_xcode_full(tally_t *tally)
{
    char what[128];
    int direction;
    int value;
    int changed = 0;

    srg_xc_set_full(1);
    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++) {
            sprintf(what, "%s: 6-bit stored value of %d", direction_name(direction), value);
            EXPECT_EQ(tally, srg_xc_store(direction, value), value, what);
        }
    }
    srg_xc_set_full(0);
    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++)
        for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++)
            changed += srg_xc_store(direction, value) != value;
    printf("    %d of 126 values change when coded\n", changed);
    expect(tally, changed > 0, "coded storage after 6-bit storage changes values", changed, 1);
}

/* Tables that are not zero first, strictly rising and at most 31 are refused */
#define XC_LAST (SRG_XCODE_LEVELS - 1)
#define XC_HALF (SRG_XCODE_LEVELS / 2)

static void test_xcode_tables(tally_t *tally)
{
    /* One entry of the legal base changed, low and in the upper half */
    static const struct {
        int index;
        int value;
        const char *name;
    } bad_change[] = {
        {0, 1, "level 0 not zero"},
        {XC_LAST, SRG_XC_LLR_MAX + 1, "last level above 31"},
        {1, 0, "level 1 at zero"},
        {1, -2, "negative level 1"},
        {XC_LAST, 2 * (XC_LAST - 1), "last two levels equal"},
        {XC_HALF, 2 * (XC_HALF - 1), "repeat in the upper half"},
        {XC_HALF, 2 * (XC_HALF - 1) - 1, "fall in the upper half"},
        {3, 4, "repeat in the lower half"},
        {4, 5, "fall in the lower half"},
    };
    const int bad_tables = (int)(sizeof bad_change / sizeof bad_change[0]);
    int base[SRG_XCODE_LEVELS];
    const int *spec_e = srg_xc_spec_table(SRG_XC_FROM_EQ);
    const int *spec_d = srg_xc_spec_table(SRG_XC_FROM_DEC);
    int before[2][SRG_XCODE_LEVELS];
    int good[SRG_XCODE_LEVELS];
    int bad[SRG_XCODE_LEVELS];
    char what[96];
    int changed = 0;
    int value;
    int b;
    int q;

    /* Build the legal base 0 2 4 .. and 31 at the top */
    for (q = 0; q < XC_LAST; q++)
        base[q] = 2 * q;
    base[XC_LAST] = SRG_XC_LLR_MAX;
    EXPECT_EQ(tally, srg_xc_set_tables(base, base), 0, "base of the bad tables accepted");
    EXPECT_EQ(tally, srg_xc_set_tables(spec_e, spec_d), 0, "specification tables set again");

    /* Refuse each bad table in either place, and keep the tables in force */
    spread_table(good, 1, 28);
    memcpy(before[0], srg_xc_table(SRG_XC_FROM_EQ), sizeof before[0]);
    memcpy(before[1], srg_xc_table(SRG_XC_FROM_DEC), sizeof before[1]);
    for (b = 0; b < bad_tables; b++) {
        memcpy(bad, base, sizeof bad);
        bad[bad_change[b].index] = bad_change[b].value;
        sprintf(what, "bad table %d (%s) as lambda_E refused", b, bad_change[b].name);
        EXPECT_EQ(tally, srg_xc_set_tables(bad, good), -1, what);
        sprintf(what, "bad table %d (%s) as lambda_D refused", b, bad_change[b].name);
        EXPECT_EQ(tally, srg_xc_set_tables(good, bad), -1, what);
    }
    printf("    %d bad tables refused as lambda_E and as lambda_D\n", bad_tables);
    EXPECT_EQ(tally, memcmp(srg_xc_table(SRG_XC_FROM_EQ), before[0], sizeof before[0]), 0,
              "lambda_E unchanged by refused tables");
    EXPECT_EQ(tally, memcmp(srg_xc_table(SRG_XC_FROM_DEC), before[1], sizeof before[1]), 0,
              "lambda_D unchanged by refused tables");

    /* A legal pair is taken in order, and the specification tables stay as they are */
    print_table("legal lambda_E", good);
    EXPECT_EQ(tally, srg_xc_set_tables(good, spec_d), 0, "legal tables accepted");
    EXPECT_EQ(tally, memcmp(srg_xc_table(SRG_XC_FROM_EQ), good, sizeof good), 0,
              "lambda_E replaced");
    for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++) {
        sprintf(what, "code of %d with the replaced lambda_E", value);
        EXPECT_EQ(tally, srg_xc_code(SRG_XC_FROM_EQ, value), rule_code(good, value), what);
        changed += rule_code(good, value) != rule_code(spec_e, value);
    }
    printf("    %d of 63 codes change with the replaced lambda_E\n", changed);
    expect(tally, changed > 0, "codes changed by the replaced lambda_E", changed, 1);
#if SRG_XCODE_IDX_W == 4
    EXPECT_EQ(tally, srg_xc_code(SRG_XC_FROM_EQ, 3), 2, "code of 3 with the replaced lambda_E");
#endif
    EXPECT_EQ(tally, memcmp(srg_xc_table(SRG_XC_FROM_DEC), spec_d, sizeof good), 0,
              "lambda_D kept");
    EXPECT_EQ(tally, memcmp(srg_xc_spec_table(SRG_XC_FROM_EQ), before[0], sizeof good), 0,
              "specification lambda_E unchanged");
    EXPECT_EQ(tally, srg_xc_set_tables(spec_e, spec_d), 0, "specification tables restored");
    EXPECT_EQ(tally, memcmp(srg_xc_table(SRG_XC_FROM_EQ), before[0], sizeof good), 0,
              "lambda_E restored");
}

/* Counts of coded writes, directly and through the DPI layer */
static void test_xcode_stats(tally_t *tally)
{
    const srg_xc_stats_t *eq = srg_xc_stats(SRG_XC_FROM_EQ);
    const srg_xc_stats_t *dec = srg_xc_stats(SRG_XC_FROM_DEC);
    char what[128];
    int direction;
    int value;
    int q;
    int c;

    /* Every value once from the equalizer, and 9, -9 and 31 from the decoder */
    srg_xc_stats_clear();
    for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++)
        srg_xc_store(SRG_XC_FROM_EQ, value);
    srg_xc_store(SRG_XC_FROM_DEC, 9);
    srg_xc_store(SRG_XC_FROM_DEC, -9);
    srg_xc_store(SRG_XC_FROM_DEC, 31);

    /* 6-bit writes are not counted */
    srg_xc_set_full(1);
    srg_xc_store(SRG_XC_FROM_EQ, 31);
    srg_xc_store(SRG_XC_FROM_DEC, 9);
    srg_xc_set_full(0);

    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        const int *levels = srg_xc_table(direction);
        const srg_xc_stats_t *stats = direction == SRG_XC_FROM_EQ ? eq : dec;
        long codes = 0;

        for (q = 1; q < SRG_XCODE_LEVELS; q++) {
            int sum = levels[q - 1] + levels[q];
            long want;

            /* A tie needs an even sum, and the tie at 0.5 is value 0 alone */
            if (direction == SRG_XC_FROM_EQ)
                want = sum % 2 ? 0 : (sum == 0 ? 1 : 2);
            else
                want = (2 * 9 == sum) * 2 + (2 * 31 == sum);
            sprintf(what, "%s: ties between levels %d and %d", direction_name(direction), q - 1,
                    q);
            EXPECT_EQ(tally, stats->ties[q], want, what);
            EXPECT_EQ(tally, srg_dpi_xc_tie(direction, q), want, what);
        }
        sprintf(what, "%s: saturated values", direction_name(direction));
        EXPECT_EQ(tally, stats->saturated, direction == SRG_XC_FROM_EQ ? 2 : 1, what);
        EXPECT_EQ(tally, srg_dpi_xc_saturated(direction), stats->saturated, what);
        for (c = 0; c < 2 * SRG_XCODE_LEVELS; c++) {
            long want = 0;

            if (direction == SRG_XC_FROM_EQ) {
                for (value = -SRG_XC_LLR_MAX; value <= SRG_XC_LLR_MAX; value++)
                    want += rule_code(levels, value) == c;
            } else {
                want = (rule_code(levels, 9) == c) + (rule_code(levels, -9) == c) +
                       (rule_code(levels, 31) == c);
            }
            sprintf(what, "%s: writes of code %d", direction_name(direction), c);
            EXPECT_EQ(tally, stats->codes[c], want, what);
            EXPECT_EQ(tally, srg_dpi_xc_code_count(direction, c), want, what);
            codes += stats->codes[c];
        }
        sprintf(what, "%s: coded writes", direction_name(direction));
        EXPECT_EQ(tally, codes, direction == SRG_XC_FROM_EQ ? 63 : 3, what);
        sprintf(what, "%s: negative-zero writes", direction_name(direction));
        EXPECT_EQ(tally, stats->codes[SRG_XCODE_SIGN], 0, what);
    }

    /* Arguments out of range */
    EXPECT_EQ(tally, srg_dpi_xc_tie(2, 1), -1, "DPI tie of direction 2");
    EXPECT_EQ(tally, srg_dpi_xc_tie(SRG_XC_FROM_EQ, 0), -1, "DPI tie below level 0");
    EXPECT_EQ(tally, srg_dpi_xc_tie(SRG_XC_FROM_EQ, SRG_XCODE_LEVELS), -1,
              "DPI tie above the last level");
    EXPECT_EQ(tally, srg_dpi_xc_saturated(-1), -1, "DPI saturated of direction -1");
    EXPECT_EQ(tally, srg_dpi_xc_code_count(SRG_XC_FROM_DEC, 2 * SRG_XCODE_LEVELS), -1,
              "DPI count of code 2^W");
    printf("    messages about direction 2, levels 0 and %d, direction -1 and code %d are "
           "expected here\n",
           SRG_XCODE_LEVELS, 2 * SRG_XCODE_LEVELS);

    /* Clear through the DPI layer */
    srg_dpi_xc_clear();
    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        long left = 0;

        for (q = 1; q < SRG_XCODE_LEVELS; q++)
            left += srg_dpi_xc_tie(direction, q);
        left += srg_dpi_xc_saturated(direction);
        for (c = 0; c < 2 * SRG_XCODE_LEVELS; c++)
            left += srg_dpi_xc_code_count(direction, c);
        sprintf(what, "%s: counts after a clear", direction_name(direction));
        EXPECT_EQ(tally, left, 0, what);
    }
}

/* Noisy frames that take several passes, for the exchange storage tests */
typedef struct {
    int reduced;
    int four_layer;
    int noise;
    int outer;
    int inner;
    uint32_t seed;
    uint32_t sum_full;
    uint32_t sum_coded;
} xc_frame_t;

/* FNV-1a of the final decisions of a frame, then of its converged flag, outer and
   inner counts and unsatisfied checks, each as four bytes from the lowest */
static uint32_t frame_checksum(const xc_frame_t *frame, uint8_t *decisions, int *n_out,
                               srg_outcome_t *outcome)
{
    const srg_build_t *build = frame->reduced ? &reduced_build : &full_build;
    int fields[4];
    int taps = build->isi_mem + 1;
    srg_code_t code;
    srg_isi_t isi;
    uint8_t word[1024];
    int8_t y[1024];
    uint32_t bits[32];
    uint32_t rng = frame->seed;
    uint32_t hash;
    int n;
    int f;
    int b;

    if (frame->four_layer)
        four_layer_code(&code, 4, 2);
    else
        small_code(&code, 4, 1);
    n = srg_code_n(&code);
    random_codeword(&code, &rng, word);
    strong_taps(&isi, taps);
    transmit(&code, &isi, taps, word, &rng, frame->noise, y);
    srg_frame_decode_full(build, &code, &isi, noise_scale(frame->noise), frame->outer,
                          frame->inner, y, bits, decisions, outcome);
    hash = checksum((const int8_t *)decisions, n);
    fields[0] = outcome->converged;
    fields[1] = outcome->outer;
    fields[2] = outcome->inner;
    fields[3] = outcome->unsat;
    for (f = 0; f < 4; f++) {
        for (b = 0; b < 4; b++) {
            hash ^= (uint32_t)(fields[f] >> (8 * b)) & 0xffu;
            hash *= 16777619u;
        }
    }
    *n_out = n;
    return hash;
}

/* Noisy frames of several passes (build, code, noise, outer, inner, seed, checksums).
   The first checksum is frame_checksum with 6-bit storage, the second with codes. Release 1.2 stored the exchanged
   LLRs as 6-bit values, so with 6-bit storage every frame must still decode exactly
   as the release 1.2 model did. These values were taken from this model and are
   also what the release 1.2 model sources give when built with this test. Frames 0,
   2 and 3 decode differently with codes, so a code reaching 6-bit storage shows.
   The second checksums were taken from this model with the tables of release 1.3,
   and a change of either table or of the coding rule changes them. */
static const xc_frame_t xc_frames[] = {
    {0, 0, 20, 8, 2, 1u, 0x77e93681u, 0xd54a95a2u},
    {0, 0, 20, 8, 2, 2u, 0x6c0aafbfu, 0x6c0aafbfu},
    {0, 0, 30, 8, 4, 61u, 0x80c9bf57u, 0xae42884fu},
    {0, 0, 60, 3, 1, 63u, 0x672077a4u, 0xb54337f2u},
    {1, 1, 18, 8, 2, 3u, 0x74237a7bu, 0x74237a7bu},
};

#define XC_FRAMES ((int)(sizeof xc_frames / sizeof xc_frames[0]))

/* 6-bit storage decodes as release 1.2 */
static void test_xcode_frames_full(tally_t *tally)
{
    uint8_t decisions[1024];
    srg_outcome_t outcome;
    char what[96];
    int n;
    int f;

    srg_xc_set_full(1);
    for (f = 0; f < XC_FRAMES; f++) {
        uint32_t sum = frame_checksum(&xc_frames[f], decisions, &n, &outcome);

        printf("    frame %d, 6-bit storage: converged %d outer %d inner %d unsat %d, "
               "checksum 0x%08x\n",
               f, outcome.converged, outcome.outer, outcome.inner, outcome.unsat, sum);
        sprintf(what, "frame %d checksum with 6-bit storage", f);
        EXPECT_EQ(tally, sum, xc_frames[f].sum_full, what);
    }
    srg_xc_set_full(0);
}

/* Frame f of the coded storage test. Past the frames above, frame 0 is repeated at
   noise 14: it converges in one pass, and its equalizer values reach the top levels
   of lambda_E (25 and 31, tie at 28), which the noisier frames never do. */
#define XC_CODED_FRAMES (XC_FRAMES + 1)

static xc_frame_t coded_frame(int f)
{
    xc_frame_t frame = xc_frames[f < XC_FRAMES ? f : 0];

    if (f >= XC_FRAMES) {
        frame.noise = 14;
        frame.sum_coded = 0xdee4a934u;
    }
    return frame;
}

/* Coded storage changes the stored values of these frames, and their decoding */
static void test_xcode_frames_coded(tally_t *tally)
{
    uint8_t decisions[2][1024];
    srg_outcome_t outcome[2];
    char what[96];
    long ties_all[2][SRG_XCODE_LEVELS];
    long saturated_all[2] = {0, 0};
    int frames_changed = 0;
    int direction;
    int q;
    int n;
    int f;

    memset(ties_all, 0, sizeof ties_all);
    for (f = 0; f < XC_CODED_FRAMES; f++) {
        xc_frame_t frame = coded_frame(f);
        const srg_xc_stats_t *stats[2];
        long ties[2] = {0, 0};
        uint32_t sum;
        int differ;
        int i;

        srg_xc_set_full(1);
        frame_checksum(&frame, decisions[0], &n, &outcome[0]);
        srg_xc_set_full(0);
        srg_xc_stats_clear();
        sum = frame_checksum(&frame, decisions[1], &n, &outcome[1]);
        stats[0] = srg_xc_stats(SRG_XC_FROM_EQ);
        stats[1] = srg_xc_stats(SRG_XC_FROM_DEC);

        /* A value on a tie lies between two levels, so its stored value changed */
        for (direction = 0; direction < 2; direction++)
            for (q = 1; q < SRG_XCODE_LEVELS; q++)
                ties[direction] += stats[direction]->ties[q];
        differ = outcome[0].converged != outcome[1].converged ||
                 outcome[0].outer != outcome[1].outer || outcome[0].inner != outcome[1].inner ||
                 outcome[0].unsat != outcome[1].unsat;
        for (i = 0; i < n; i++)
            differ |= decisions[0][i] != decisions[1][i];
        frames_changed += differ;
        printf("    frame %d (noise %d), codes: converged %d outer %d inner %d unsat %d, ties %ld "
               "and %ld, %s 6-bit storage\n",
               f, frame.noise, outcome[1].converged, outcome[1].outer, outcome[1].inner,
               outcome[1].unsat, ties[0], ties[1], differ ? "differs from" : "as with");
        sprintf(what, "frame %d checksum with codes", f);
        EXPECT_EQ(tally, sum, frame.sum_coded, what);
        sprintf(what, "frame %d: equalizer values on a tie", f);
        expect(tally, ties[0] > 0, what, ties[0], 1);
        if (outcome[1].outer > 1) {
            sprintf(what, "frame %d: decoder values on a tie", f);
            expect(tally, ties[1] > 0, what, ties[1], 1);
        }
        sprintf(what, "frame %d: negative-zero writes", f);
        EXPECT_EQ(tally, stats[0]->codes[SRG_XCODE_SIGN] + stats[1]->codes[SRG_XCODE_SIGN], 0,
                  what);

        /* Every pass writes N equalizer values, every pass but the last N decoder values */
        for (direction = 0; direction < 2; direction++) {
            long writes = 0;
            int c;

            for (c = 0; c < 2 * SRG_XCODE_LEVELS; c++)
                writes += stats[direction]->codes[c];
            sprintf(what, "frame %d: %s writes counted", f, direction_name(direction));
            EXPECT_EQ(tally, writes, (long)n * (outcome[1].outer - direction), what);
            for (q = 1; q < SRG_XCODE_LEVELS; q++)
                ties_all[direction][q] += stats[direction]->ties[q];
            saturated_all[direction] += stats[direction]->saturated;
        }
    }
    expect(tally, frames_changed > 0, "frames decoded differently with codes", frames_changed, 1);

    /* These frames reach every tie and saturate on both sides. Two levels with an odd
       sum have no value halfway between them, so they never tie (shown as -). */
    for (direction = 0; direction < 2; direction++) {
        const int *levels = srg_xc_table(direction);

        printf("    %s over the frames: ties", direction_name(direction));
        for (q = 1; q < SRG_XCODE_LEVELS; q++) {
            if ((levels[q - 1] + levels[q]) % 2)
                printf(" -");
            else
                printf(" %ld", ties_all[direction][q]);
        }
        printf(", saturated %ld\n", saturated_all[direction]);
        for (q = 1; q < SRG_XCODE_LEVELS; q++) {
            int odd = (levels[q - 1] + levels[q]) % 2;

            sprintf(what, "%s: ties between levels %d and %d over the frames",
                    direction_name(direction), q - 1, q);
            expect(tally, odd ? ties_all[direction][q] == 0 : ties_all[direction][q] > 0, what,
                   ties_all[direction][q], odd ? 0 : 1);
        }
        sprintf(what, "%s: saturated values over the frames", direction_name(direction));
        expect(tally, saturated_all[direction] > 0, what, saturated_all[direction], 1);
    }
}

/* Noisy random codeword through taps 0 to 3 and the four extra taps (even, so exact) */
#define DPI_EXTRA_NOISE 6

static void transmit_extra(const srg_code_t *code, const srg_isi_t *isi, const uint8_t *word,
                           uint32_t *rng, int noise, int8_t *y)
{
    int n = srg_code_n(code);
    int nsym = n / 2;
    int lower = 7;
    uint8_t *tx = malloc((size_t)n);
    int *u = calloc((size_t)(nsym + lower), sizeof(int));
    int i;
    int k;

    for (i = 0; i < n; i++)
        tx[srg_ileave_pos(code, i)] = word[i];
    for (i = 0; i < lower; i++)
        u[i] = rng_range(rng, 0, 3);
    for (i = 0; i < nsym; i++)
        u[i + lower] = tx[2 * i] | (tx[2 * i + 1] << 1);
    for (i = 0; i < nsym; i++) {
        int si = 0;
        int sq = 0;

        for (k = 0; k <= lower; k++) {
            int sym = u[i + lower - k];
            int tap_i = k < 4 ? isi->hi[k] : isi->xi[k - 4];
            int tap_q = k < 4 ? isi->hq[k] : isi->xq[k - 4];

            si += tap_i * sym_xi(sym) - tap_q * sym_xq(sym);
            sq += tap_i * sym_xq(sym) + tap_q * sym_xi(sym);
        }
        y[2 * i] = (int8_t)(si / 2);
        y[2 * i + 1] = (int8_t)(sq / 2);
    }

    /* Add roughly Gaussian noise from four uniform draws */
    for (i = 0; i < n; i++) {
        int sum = y[i];
        int d;

        for (d = 0; d < 4; d++)
            sum += rng_range(rng, -noise, noise);
        y[i] = (int8_t)(sum > 127 ? 127 : (sum < -128 ? -128 : sum));
    }
    free(tx);
    free(u);
}

/* Count the differences of a DPI frame from a direct decode */
static int dpi_differences(const srg_outcome_t *outcome, const uint32_t *bits,
                           const uint8_t *decisions, int words, int n)
{
    long long status = srg_dpi_status();
    int bad = 0;
    int i;

    bad += (int)((status >> 19) & 1) != outcome->converged;
    bad += (int)((status >> 20) & 0xf) != outcome->outer;
    bad += (int)((status >> 24) & 7) != outcome->inner;
    bad += (int)((status >> 32) & 0x1fff) != outcome->unsat;
    for (i = 0; i < words; i++)
        bad += (uint32_t)srg_dpi_bits_word(i) != bits[i];
    for (i = 0; i < n; i++)
        bad += srg_dpi_decision(i) != decisions[i];
    return bad;
}

/* Extra taps through the DPI layer; the taps registered before stay in place */
static void dpi_extra_frames(tally_t *tally, const srg_code_t *code, const srg_isi_t *isi,
                             uint32_t *rng)
{
    static const uint32_t extra_lo = 0x06f20814u;
    static const uint32_t extra_hi = 0x0206fc0au;
    srg_isi_t with_extra = *isi;
    srg_outcome_t outcome[2];
    uint8_t word[384];
    uint8_t decisions[2][384];
    uint32_t bits[2][8];
    int8_t y[384];
    int changed = 0;
    int words;
    int pass;
    int i;

    srg_isi_extra_from_words(&with_extra, extra_lo, extra_hi);
    EXPECT_EQ(tally, with_extra.xi[0] == 20 && with_extra.xq[0] == 8 && with_extra.xi[1] == -14 &&
                         with_extra.xq[1] == 6 && with_extra.xi[2] == 10 &&
                         with_extra.xq[2] == -4 && with_extra.xi[3] == 6 && with_extra.xq[3] == 2,
              1, "extra tap words");
    random_codeword(code, rng, word);
    transmit_extra(code, &with_extra, word, rng, DPI_EXTRA_NOISE, y);
    srg_frame_decode_full(&full_build, code, &with_extra, 40, 4, 1, y, bits[0], decisions[0],
                          &outcome[0]);
    srg_frame_decode_full(&full_build, code, isi, 40, 4, 1, y, bits[1], decisions[1],
                          &outcome[1]);
    printf("    extra taps: converged %d outer %d, without them: converged %d outer %d\n",
           outcome[0].converged, outcome[0].outer, outcome[1].converged, outcome[1].outer);
    changed = outcome[0].outer != outcome[1].outer || outcome[0].unsat != outcome[1].unsat;
    for (i = 0; i < 384; i++)
        changed |= decisions[0][i] != decisions[1][i];
    EXPECT_EQ(tally, changed, 1, "DPI extra frame decodes alike with and without extra taps");

    for (pass = 0; pass < 2; pass++) {
        srg_dpi_frame_begin();
        if (pass == 0)
            srg_dpi_extra_taps((int)extra_lo, (int)extra_hi);
        srg_dpi_desc(0x0042LL | (40LL << 24) | (3LL << 32));
        for (i = 0; i < 192; i++)
            srg_dpi_sample((y[2 * i] & 0xff) | ((y[2 * i + 1] & 0xff) << 8));
        words = srg_dpi_frame_run();
        EXPECT_EQ(tally, words, 6, "DPI extra frame bits words");
        EXPECT_EQ(tally, dpi_differences(&outcome[pass], bits[pass], decisions[pass], words, 384),
                  0, pass == 0 ? "DPI frame with extra taps" : "DPI frame after frame_begin");
    }
}

/* Value that the reader sees after storing value with an explicit table under the
   rule, or the value itself without a table */
static int rule_store(const int *levels, int value)
{
    int code;
    int magnitude;

    if (!levels)
        return value;
    code = rule_code(levels, value);
    magnitude = levels[code & (SRG_XCODE_LEVELS - 1)];
    return (code & SRG_XCODE_SIGN) ? -magnitude : magnitude;
}

/* Outer loop as the specification states it, with its own stores: lambda_i =
   store_E(E_pi(i)) in every pass, and A_pi(i) = store_D(D_i) after a pass that neither
   stops the frame nor is the last. A is all zero on the first pass. */
static void reference_frame(const srg_build_t *build, const srg_code_t *code,
                            const srg_isi_t *isi, int sigma, int outer_max, int inner,
                            const int8_t *y, const int *table_e, const int *table_d,
                            uint8_t *decisions, srg_outcome_t *outcome)
{
    int n = srg_code_n(code);
    srg_dec_t *dec = srg_dec_new(code);
    int8_t *apriori = calloc((size_t)n, 1);
    int8_t *eq_ext = malloc((size_t)n);
    int8_t *lambda = malloc((size_t)n);
    int8_t *dec_ext = malloc((size_t)n);
    int pass;
    int i;

    memset(outcome, 0, sizeof *outcome);
    for (pass = 1; pass <= outer_max; pass++) {
        int stop_iter;
        int unsat;

        srg_eq_pass(build, isi, sigma, n / 2, y, apriori, eq_ext);

        /* Decode the stored channel LLRs */
        for (i = 0; i < n; i++)
            lambda[i] = (int8_t)rule_store(table_e, eq_ext[srg_ileave_pos(code, i)]);
        if (srg_dec_pass(dec, lambda, pass == 1, inner, &stop_iter, dec_ext, decisions, &unsat)) {
            outcome->converged = 1;
            outcome->outer = pass;
            outcome->inner = stop_iter;
            break;
        }
        if (pass == outer_max) {
            outcome->outer = outer_max;
            outcome->inner = inner;
            outcome->unsat = unsat;
            break;
        }

        /* Store the decoder output as the next a-priori LLRs */
        for (i = 0; i < n; i++)
            apriori[srg_ileave_pos(code, i)] = (int8_t)rule_store(table_d, dec_ext[i]);
    }
    srg_dec_free(dec);
    free(apriori);
    free(eq_ext);
    free(lambda);
    free(dec_ext);
}

/* Frames of the outer loop test: the frames of the storage tests, and frames through
   the four extra taps that take several passes */
#define LOOP_EXTRA_FRAMES 4
#define LOOP_FRAMES       (XC_CODED_FRAMES + LOOP_EXTRA_FRAMES)
#define LOOP_N_MAX        1024

typedef struct {
    const srg_build_t *build;
    srg_code_t code;
    srg_isi_t isi;
    int sigma;
    int outer;
    int inner;
    int extra;
    int8_t y[LOOP_N_MAX];
} loop_frame_t;

static const struct {
    int noise;
    int outer;
    int inner;
    uint32_t seed;
} loop_extra[LOOP_EXTRA_FRAMES] = {
    {16, 8, 1, 22u},
    {18, 8, 1, 24u},
    {18, 8, 1, 25u},
    {22, 8, 1, 21u},
};

static void loop_frame(int f, loop_frame_t *frame)
{
    uint8_t word[LOOP_N_MAX];
    uint32_t rng;

    memset(frame, 0, sizeof *frame);
    if (f < XC_CODED_FRAMES) {
        xc_frame_t xc = coded_frame(f);

        frame->build = xc.reduced ? &reduced_build : &full_build;
        if (xc.four_layer)
            four_layer_code(&frame->code, 4, 2);
        else
            small_code(&frame->code, 4, 1);
        rng = xc.seed;
        random_codeword(&frame->code, &rng, word);
        strong_taps(&frame->isi, frame->build->isi_mem + 1);
        transmit(&frame->code, &frame->isi, frame->build->isi_mem + 1, word, &rng, xc.noise,
                 frame->y);
        frame->sigma = noise_scale(xc.noise);
        frame->outer = xc.outer;
        frame->inner = xc.inner;
        return;
    }

    /* Taps 60+10j, -24+16j, 12-8j, 6+4j and extra taps 20+8j, -14+6j, 10-4j, 6+2j */
    f -= XC_CODED_FRAMES;
    frame->build = &full_build;
    small_code(&frame->code, 4, 1);
    strong_taps(&frame->isi, 4);
    srg_isi_extra_from_words(&frame->isi, 0x06f20814u, 0x0206fc0au);
    rng = loop_extra[f].seed;
    random_codeword(&frame->code, &rng, word);
    transmit_extra(&frame->code, &frame->isi, word, &rng, loop_extra[f].noise, frame->y);
    frame->sigma = noise_scale(loop_extra[f].noise);
    frame->outer = loop_extra[f].outer;
    frame->inner = loop_extra[f].inner;
    frame->extra = 1;
}

static int same_outcome(const srg_outcome_t *a, const uint8_t *a_bits, const srg_outcome_t *b,
                        const uint8_t *b_bits, int n)
{
    return a->converged == b->converged && a->outer == b->outer && a->inner == b->inner &&
           a->unsat == b->unsat && memcmp(a_bits, b_bits, (size_t)n) == 0;
}

/* Decode every frame with the model and with the reference outer loop; the count of
   frames that differ */
static int loop_differences(const loop_frame_t *frames, const int *table_e, const int *table_d,
                            int verbose)
{
    uint8_t got[LOOP_N_MAX];
    uint8_t want[LOOP_N_MAX];
    uint32_t bits[LOOP_N_MAX / 32];
    srg_outcome_t model;
    srg_outcome_t reference;
    int differ = 0;
    int f;

    for (f = 0; f < LOOP_FRAMES; f++) {
        const loop_frame_t *frame = &frames[f];
        int n = srg_code_n(&frame->code);

        srg_frame_decode_full(frame->build, &frame->code, &frame->isi, frame->sigma, frame->outer,
                              frame->inner, frame->y, bits, got, &model);
        reference_frame(frame->build, &frame->code, &frame->isi, frame->sigma, frame->outer,
                        frame->inner, frame->y, table_e, table_d, want, &reference);
        if (!same_outcome(&model, got, &reference, want, n)) {
            differ++;
            if (verbose)
                printf("    frame %d: model converged %d outer %d inner %d unsat %d, reference "
                       "converged %d outer %d inner %d unsat %d\n",
                       f, model.converged, model.outer, model.inner, model.unsat,
                       reference.converged, reference.outer, reference.inner, reference.unsat);
        }
    }
    return differ;
}

/* Frames decode as the outer loop of the specification with its stores, for the tables
   of the specification, 6-bit storage and other tables in both places */
static void test_xcode_outer_loop(tally_t *tally)
{
    static loop_frame_t frames[LOOP_FRAMES];
    const int *spec_e = srg_xc_spec_table(SRG_XC_FROM_EQ);
    const int *spec_d = srg_xc_spec_table(SRG_XC_FROM_DEC);
    const int *table_e = spec_e;
    const int *table_d = spec_d;
    int table_a[SRG_XCODE_LEVELS];
    int table_b[SRG_XCODE_LEVELS];
    uint8_t decisions[2][LOOP_N_MAX];
    uint32_t bits[LOOP_N_MAX / 32];
    srg_outcome_t outcome[2];
    char what[128];
    int cancelled = 0;
    int several = 0;
    int differ;
    int f;

#if SRG_XCODE_IDX_W == 4
    table_e = hand_lambda[0];
    table_d = hand_lambda[1];
#else
    printf("    the reference takes the model's own tables of the specification with %d bits\n",
           SRG_XCODE_IDX_W);
#endif

    /* Build the frames, and show that the extra-tap frames need cancellation */
    for (f = 0; f < LOOP_FRAMES; f++) {
        loop_frame(f, &frames[f]);
        if (!frames[f].extra)
            continue;
        reference_frame(frames[f].build, &frames[f].code, &frames[f].isi, frames[f].sigma,
                        frames[f].outer, frames[f].inner, frames[f].y, table_e, table_d,
                        decisions[0], &outcome[0]);
        {
            srg_isi_t plain = frames[f].isi;
            int n = srg_code_n(&frames[f].code);

            memset(plain.xi, 0, sizeof plain.xi);
            memset(plain.xq, 0, sizeof plain.xq);
            reference_frame(frames[f].build, &frames[f].code, &plain, frames[f].sigma,
                            frames[f].outer, frames[f].inner, frames[f].y, table_e, table_d,
                            decisions[1], &outcome[1]);
            cancelled += !same_outcome(&outcome[0], decisions[0], &outcome[1], decisions[1], n);
        }
        several += outcome[0].outer > 2;
        printf("    frame %d (extra taps): converged %d outer %d inner %d unsat %d, without "
               "cancellation converged %d outer %d unsat %d\n",
               f, outcome[0].converged, outcome[0].outer, outcome[0].inner, outcome[0].unsat,
               outcome[1].converged, outcome[1].outer, outcome[1].unsat);
    }
    expect(tally, several == LOOP_EXTRA_FRAMES, "extra-tap frames past two passes", several,
           LOOP_EXTRA_FRAMES);
    expect(tally, cancelled > 0, "extra-tap frames changed by cancellation", cancelled, 1);

    /* Tables of the specification */
    EXPECT_EQ(tally, srg_xc_set_tables(spec_e, spec_d), 0, "specification tables set");
    differ = loop_differences(frames, table_e, table_d, 1);
    printf("    specification tables: %d of %d frames differ from the reference\n", differ,
           LOOP_FRAMES);
    EXPECT_EQ(tally, differ, 0, "frames unlike the reference with the specification tables");

    /* The comparison sees a store left out or made with the other table */
    {
        static const char *const name[4] = {"channel LLRs not stored", "a-priori LLRs not stored",
                                            "tables swapped", "no stores"};
        const int *wrong[4][2] = {
            {NULL, table_d}, {table_e, NULL}, {table_d, table_e}, {NULL, NULL}};
        int v;

        for (v = 0; v < 4; v++) {
            if (v == 2 && memcmp(table_e, table_d, sizeof table_a) == 0) {
                printf("    the two tables are equal, so swapping them is not checked\n");
                continue;
            }
            differ = loop_differences(frames, wrong[v][0], wrong[v][1], 0);
            printf("    reference with %s: %d frames differ\n", name[v], differ);
            sprintf(what, "frames that see a reference with %s", name[v]);
            expect(tally, differ > 0, what, differ, 1);
        }
    }

    /* 6-bit storage decodes with no stores */
    srg_xc_set_full(1);
    differ = loop_differences(frames, NULL, NULL, 1);
    srg_xc_set_full(0);
    printf("    6-bit storage: %d frames differ from the reference\n", differ);
    EXPECT_EQ(tally, differ, 0, "frames unlike the reference with 6-bit storage");

    /* Other tables in both places, in both orders */
    unit_table(table_a);
    mirror_table(table_b, spec_e);
    EXPECT_EQ(tally, srg_xc_set_tables(table_a, table_b), 0, "tables a and b accepted");
    differ = loop_differences(frames, table_a, table_b, 1);
    printf("    tables a and b: %d frames differ from the reference\n", differ);
    EXPECT_EQ(tally, differ, 0, "frames unlike the reference with tables a and b");
    EXPECT_EQ(tally, srg_xc_set_tables(table_b, table_a), 0, "tables b and a accepted");
    differ = loop_differences(frames, table_b, table_a, 1);
    printf("    tables b and a: %d frames differ from the reference\n", differ);
    EXPECT_EQ(tally, differ, 0, "frames unlike the reference with tables b and a");
    differ = loop_differences(frames, table_a, table_b, 0);
    expect(tally, differ > 0, "frames that tell tables b and a from a and b", differ, 1);
    EXPECT_EQ(tally, srg_xc_set_tables(spec_e, spec_d), 0, "specification tables restored");

    /* The model with the specification tables again decodes as before */
    for (f = 0; f < LOOP_FRAMES; f++) {
        srg_frame_decode_full(frames[f].build, &frames[f].code, &frames[f].isi, frames[f].sigma,
                              frames[f].outer, frames[f].inner, frames[f].y, bits, decisions[0],
                              &outcome[0]);
        reference_frame(frames[f].build, &frames[f].code, &frames[f].isi, frames[f].sigma,
                        frames[f].outer, frames[f].inner, frames[f].y, table_e, table_d,
                        decisions[1], &outcome[1]);
        sprintf(what, "frame %d with the specification tables restored", f);
        EXPECT_EQ(tally,
                  same_outcome(&outcome[0], decisions[0], &outcome[1], decisions[1],
                               srg_code_n(&frames[f].code)),
                  1, what);
    }
}

/* Soft level of every a-priori code, T(LAMBDA_D[q]) negated by the sign bit */
static void test_xcode_soft_levels(tally_t *tally)
{
#if SRG_XCODE_IDX_W == 4
    static const int soft_level[SRG_XCODE_LEVELS] = {0,  7,  12, 14, 15, 16, 16, 16,
                                                     16, 16, 16, 16, 16, 16, 16, 16};
    char what[96];
    int matched = 0;
    int code;

    for (code = 0; code < 2 * SRG_XCODE_LEVELS; code++) {
        int level = soft_level[code & (SRG_XCODE_LEVELS - 1)];
        int want = (code & SRG_XCODE_SIGN) ? -level : level;
        int got = srg_soft_value(srg_xc_expand(SRG_XC_FROM_DEC, code));

        sprintf(what, "soft level of a-priori code %d", code);
        EXPECT_EQ(tally, got, want, what);
        matched += got == want;
    }
    printf("    %d of 32 a-priori codes give the soft level of the specification\n", matched);
#else
    (void)tally;
    printf("    soft levels of the specification are for the 4-bit index and not checked with "
           "%d bits\n",
           SRG_XCODE_IDX_W);
#endif
}

/* DPI layer against direct calls */
static void test_dpi(tally_t *tally)
{
    srg_code_t code;
    srg_isi_t isi;
    srg_outcome_t outcome;
    int8_t y[384];
    uint8_t word[384];
    uint8_t decisions[384];
    uint32_t bits[8];
    uint32_t rng = 21u;
    int words;
    int i;
    int bad;
    long long status;
    long long desc;

    small_code(&code, 2, 1);
    strong_taps(&isi, 4);

    /* Send the all-zero codeword with tag 0xBEEF, 2 outer and 2 inner iterations */
    memset(word, 0, sizeof word);
    transmit(&code, &isi, 4, word, &rng, 0, y);
    srg_dpi_build(3, 16384);
    srg_dpi_frame_begin();
    srg_dpi_code_hdr((int)srg_code_hdr_word(&code));
    for (i = 0; i < code.nent; i++)
        srg_dpi_code_ent(i, code.ent[i] | 0x18000);
    srg_dpi_taps((int)0x10e80a3cu, (int)0x0406f80cu);
    EXPECT_EQ(tally, srg_dpi_code_check(), 0, "DPI code check");
    desc = 0xBEEFLL | (2LL << 16) | (64LL << 24) | (1LL << 32) | (1LL << 36);
    srg_dpi_desc(desc);
    for (i = 0; i < 192; i++)
        srg_dpi_sample((y[2 * i] & 0xff) | ((y[2 * i + 1] & 0xff) << 8));
    words = srg_dpi_frame_run();
    EXPECT_EQ(tally, words, 6, "DPI bits words");
    status = srg_dpi_status();
    EXPECT_EQ(tally, (long)(status >> 32), 0, "DPI status high word");
    EXPECT_EQ(tally, (long)(status & 0xffffffffLL), 0x0118BEEFL, "DPI status low word");
    bad = 0;
    for (i = 0; i < words; i++)
        bad += srg_dpi_bits_word(i) != 0;
    for (i = 0; i < 384; i++)
        bad += srg_dpi_decision(i) != 0;
    EXPECT_EQ(tally, bad, 0, "DPI zero frame bits");

    /* Send a noisy random codeword and compare with a direct call */
    random_codeword(&code, &rng, word);
    transmit(&code, &isi, 4, word, &rng, 45, y);
    srg_frame_decode_full(&full_build, &code, &isi, 48, 3, 2, y, bits, decisions, &outcome);
    srg_dpi_frame_begin();
    srg_dpi_desc(0x1234LL | (48LL << 24) | (2LL << 32) | (1LL << 36));
    for (i = 0; i < 192; i++)
        srg_dpi_sample((y[2 * i] & 0xff) | ((y[2 * i + 1] & 0xff) << 8));
    words = srg_dpi_frame_run();
    EXPECT_EQ(tally, words, 6, "DPI noisy bits words");
    status = srg_dpi_status();
    EXPECT_EQ(tally, status & 0xffff, 0x1234, "DPI noisy tag");
    EXPECT_EQ(tally, (status >> 16) & 7, 0, "DPI noisy result");
    EXPECT_EQ(tally, (status >> 19) & 1, outcome.converged, "DPI noisy converged");
    EXPECT_EQ(tally, (status >> 20) & 0xf, outcome.outer, "DPI noisy outer");
    EXPECT_EQ(tally, (status >> 24) & 7, outcome.inner, "DPI noisy inner");
    EXPECT_EQ(tally, (status >> 32) & 0x1fff, outcome.unsat, "DPI noisy unsat");
    EXPECT_EQ(tally, status & ~0x1fff07ffffffLL & ~0xffffLL, 0, "DPI noisy reserved bits");
    bad = 0;
    for (i = 0; i < words; i++)
        bad += (uint32_t)srg_dpi_bits_word(i) != bits[i];
    for (i = 0; i < 384; i++)
        bad += srg_dpi_decision(i) != decisions[i];
    EXPECT_EQ(tally, bad, 0, "DPI noisy bits");

    /* Send a frame through the extra taps, then the same samples without them */
    dpi_extra_frames(tally, &code, &isi, &rng);

    /* Refuse a short frame and an illegal profile */
    srg_dpi_frame_begin();
    for (i = 0; i < 191; i++)
        srg_dpi_sample(0);
    EXPECT_EQ(tally, srg_dpi_frame_run(), -1, "DPI short frame");
    srg_dpi_code_ent(code.nent - 1, ent_word(0, 25, 0));
    EXPECT_EQ(tally, srg_dpi_code_check(), 1 << 10, "DPI code check of an unmarked layer");
    srg_dpi_build(2, 2048);
    srg_dpi_code_ent(code.nent - 1, ent_word(0, 25, 1));
    EXPECT_EQ(tally, srg_dpi_code_check(), 0, "DPI code check in the reduced build");
    srg_dpi_build(3, 16384);
}

/* Tap estimation */

#define PILOT_FRANK 0x78CCB400u
#define PILOT_BEFORE 7

typedef struct {
    int taps;
    int hi[SRG_EST_TAPS_MAX];
    int hq[SRG_EST_TAPS_MAX];
} channel_t;

/* Periodic autocorrelation of a pilot sequence at shift d, real and imaginary parts */
static void sequence_correlation(uint32_t seq, int d, int *re, int *im)
{
    int m;

    *re = 0;
    *im = 0;
    for (m = 0; m < 16; m++) {
        int a = (int)((seq >> (2 * m)) & 3u);
        int b = (int)((seq >> (2 * ((m - d + 16) % 16))) & 3u);

        /* x_a times the conjugate of x_b */
        *re += sym_xi(a) * sym_xi(b) + sym_xq(a) * sym_xq(b);
        *im += sym_xq(a) * sym_xi(b) - sym_xi(a) * sym_xq(b);
    }
}

/* Samples of a frame with a preamble: PILOT_BEFORE random symbols, the preamble of seq
   and the codeword in transmitted order (word may be NULL for a preamble alone),
   through taps 0 to taps-1, which must be even; then uniform noise as transmit_extra */
static int transmit_pilot(const srg_code_t *code, const channel_t *ch, uint32_t est_ctrl,
                          uint32_t seq, const uint8_t *word, uint32_t *rng, int noise, int8_t *y)
{
    int len = srg_pilot_len(est_ctrl);
    int nsym = word ? srg_code_n(code) / 2 : 0;
    int total = len + nsym;
    int *u = calloc((size_t)(PILOT_BEFORE + total), sizeof(int));
    uint8_t *tx = NULL;
    int i;
    int k;

    for (i = 0; i < PILOT_BEFORE; i++)
        u[i] = rng_range(rng, 0, 3);
    for (i = 0; i < len; i++)
        u[PILOT_BEFORE + i] = (int)((seq >> (2 * ((i + 8) % 16))) & 3u);
    if (word) {
        tx = malloc((size_t)(2 * nsym));
        for (i = 0; i < 2 * nsym; i++)
            tx[srg_ileave_pos(code, i)] = word[i];
        for (i = 0; i < nsym; i++)
            u[PILOT_BEFORE + len + i] = tx[2 * i] | (tx[2 * i + 1] << 1);
    }

    for (i = 0; i < total; i++) {
        int si = 0;
        int sq = 0;

        for (k = 0; k < ch->taps; k++) {
            int sym = u[PILOT_BEFORE + i - k];

            si += ch->hi[k] * sym_xi(sym) - ch->hq[k] * sym_xq(sym);
            sq += ch->hi[k] * sym_xq(sym) + ch->hq[k] * sym_xi(sym);
        }
        y[2 * i] = (int8_t)(si / 2);
        y[2 * i + 1] = (int8_t)(sq / 2);
    }

    /* Add noise from four uniform draws */
    for (i = 0; noise > 0 && i < 2 * total; i++) {
        int sum = y[i];
        int d;

        for (d = 0; d < 4; d++)
            sum += rng_range(rng, -noise, noise);
        y[i] = (int8_t)(sum > 127 ? 127 : (sum < -128 ? -128 : sum));
    }
    free(u);
    free(tx);
    return total;
}

/* Random even taps 0 to L+4 with a strong tap 0, whose samples stay within 8 bits */
static void random_channel(const srg_build_t *build, uint32_t *rng, channel_t *ch)
{
    int k;

    ch->taps = build->isi_mem + 5;
    for (k = 0; k < SRG_EST_TAPS_MAX; k++) {
        int limit = k <= build->isi_mem ? 6 : 4;

        ch->hi[k] = k < ch->taps ? 2 * rng_range(rng, -limit, limit) : 0;
        ch->hq[k] = k < ch->taps ? 2 * rng_range(rng, -limit, limit) : 0;
    }
    ch->hi[0] = 2 * rng_range(rng, 14, 20) * (rng_range(rng, 0, 1) ? 1 : -1);
}

static uint32_t tap_pair(int tap_i, int tap_q)
{
    return (uint32_t)(tap_i & 0xff) | ((uint32_t)(tap_q & 0xff) << 8);
}

/* Estimate registers written out from the taps by hand */
static void expected_words(int mem, const channel_t *ch, int tag, int sat, uint32_t *words)
{
    words[0] = tap_pair(ch->hi[0], ch->hq[0]) | tap_pair(ch->hi[1], ch->hq[1]) << 16;
    words[1] = tap_pair(ch->hi[2], ch->hq[2]);
    if (mem == 3)
        words[1] |= tap_pair(ch->hi[3], ch->hq[3]) << 16;
    words[2] = tap_pair(ch->hi[mem + 1], ch->hq[mem + 1]) |
               tap_pair(ch->hi[mem + 2], ch->hq[mem + 2]) << 16;
    words[3] = tap_pair(ch->hi[mem + 3], ch->hq[mem + 3]) |
               tap_pair(ch->hi[mem + 4], ch->hq[mem + 4]) << 16;
    words[4] = (uint32_t)tag | (uint32_t)sat << 16;
}

static int est_differences(const srg_est_t *est, const channel_t *ch)
{
    int bad = est->taps != ch->taps;
    int k;

    for (k = 0; k < ch->taps && k < SRG_EST_TAPS_MAX; k++)
        bad += (est->hi[k] != ch->hi[k]) + (est->hq[k] != ch->hq[k]);
    return bad;
}

static int word_differences(const uint32_t *got, const uint32_t *want)
{
    int bad = 0;
    int i;

    for (i = 0; i < SRG_EST_WORDS; i++)
        bad += got[i] != want[i];
    return bad;
}

/* Frank sequence, its autocorrelation, preamble order and length */
static void test_pilot_sequence(tally_t *tally)
{
    static const int preamble[24] = {0, 3, 0, 3, 0, 2, 3, 1, 0, 0, 0, 0, 0, 1, 3, 2,
                                     0, 3, 0, 3, 0, 2, 3, 1};
    uint32_t frank = 0;
    int bad = 0;
    int ctrl;
    int a;
    int b;
    int d;
    int i;
    char what[96];

    /* Build (1 + j) j^(ab) for symbol 4a + b and pack its indices */
    for (a = 0; a < 4; a++) {
        for (b = 0; b < 4; b++) {
            int re = 1;
            int im = 1;
            int e;

            for (e = 0; e < (a * b) % 4; e++) {
                int t = re;

                re = -im;
                im = t;
            }
            frank |= (uint32_t)((re < 0) + 2 * (im < 0)) << (2 * (4 * a + b));
        }
    }
    EXPECT_EQ(tally, frank, SRG_PILOT_SEQ_RESET, "Frank sequence from its formula");
    EXPECT_EQ(tally, SRG_PILOT_SEQ_RESET, PILOT_FRANK, "PILOT_SEQ reset value");

    for (d = 0; d < 16; d++) {
        int re;
        int im;

        sequence_correlation(SRG_PILOT_SEQ_RESET, d, &re, &im);
        sprintf(what, "Frank autocorrelation at shift %d, real part", d);
        EXPECT_EQ(tally, re, d == 0 ? 32 : 0, what);
        sprintf(what, "Frank autocorrelation at shift %d, imaginary part", d);
        EXPECT_EQ(tally, im, 0, what);
    }

    /* Preamble symbols start with the cyclic prefix s_8 .. s_15 */
    for (i = 0; i < 24; i++)
        bad += srg_pilot_symbol(SRG_PILOT_SEQ_RESET, i) != preamble[i];
    for (i = 24; i < 136; i++)
        bad += srg_pilot_symbol(SRG_PILOT_SEQ_RESET, i) != preamble[8 + (i - 8) % 16];
    EXPECT_EQ(tally, bad, 0, "Frank preamble symbols");

    for (ctrl = 0; ctrl < 256; ctrl++) {
        int want = (ctrl & 3) ? 8 + 16 * (1 << ((ctrl >> 4) & 3)) : 0;

        sprintf(what, "preamble length of ISI_EST 0x%02x", ctrl);
        EXPECT_EQ(tally, srg_pilot_len((uint32_t)ctrl), want, what);
    }
}

/* Noise-free frames through even taps give the taps back, and decode */
static void check_pilot_exact(tally_t *tally, const srg_build_t *build, int periods_log2,
                              uint32_t seed)
{
    uint32_t est_ctrl = (uint32_t)(periods_log2 << 4) | SRG_EST_ALL;
    srg_code_t code;
    channel_t ch;
    srg_isi_t profile;
    srg_est_t est;
    srg_outcome_t outcome;
    uint8_t word[384];
    uint8_t decisions[384];
    uint32_t bits[8];
    uint32_t words[SRG_EST_WORDS];
    uint32_t want[SRG_EST_WORDS];
    int8_t y[2 * (136 + 192)];
    uint32_t rng = seed;
    int bad = 0;
    int k;
    int i;
    char what[96];

    small_code(&code, 2, 1);
    random_channel(build, &rng, &ch);
    random_codeword(&code, &rng, word);
    EXPECT_EQ(tally, transmit_pilot(&code, &ch, est_ctrl, SRG_PILOT_SEQ_RESET, word, &rng, 0, y),
              8 + (16 << periods_log2) + 192, "preamble and data samples");

    /* Give the profile other taps, so only the estimate can decode the frame */
    memset(&profile, 0, sizeof profile);
    profile.hi[0] = 64;
    sprintf(what, "L %d M %d: frame has a preamble", build->isi_mem, 1 << periods_log2);
    EXPECT_EQ(tally, srg_frame_decode_pilot(build, &code, &profile, est_ctrl, SRG_PILOT_SEQ_RESET,
                                            64, 2, 2, y, bits, decisions, &outcome, &est),
              1, what);
    sprintf(what, "L %d M %d: estimated taps", build->isi_mem, 1 << periods_log2);
    EXPECT_EQ(tally, est_differences(&est, &ch), 0, what);
    sprintf(what, "L %d M %d: SAT", build->isi_mem, 1 << periods_log2);
    EXPECT_EQ(tally, est.sat, 0, what);
    for (k = 0; k < ch.taps; k++)
        bad += est.ci[k] != 16 * (1 << periods_log2) * ch.hi[k] ||
               est.cq[k] != 16 * (1 << periods_log2) * ch.hq[k];
    sprintf(what, "L %d M %d: correlations are 16 M h_k", build->isi_mem, 1 << periods_log2);
    EXPECT_EQ(tally, bad, 0, what);

    srg_est_words(build, &est, 0xA5C3, words);
    expected_words(build->isi_mem, &ch, 0xA5C3, 0, want);
    sprintf(what, "L %d M %d: estimate register words", build->isi_mem, 1 << periods_log2);
    EXPECT_EQ(tally, word_differences(words, want), 0, what);

    bad = 0;
    for (i = 0; i < 384; i++)
        bad += decisions[i] != word[i];
    sprintf(what, "L %d M %d: decoded with the estimate", build->isi_mem, 1 << periods_log2);
    EXPECT_EQ(tally, bad, 0, what);
    EXPECT_EQ(tally, outcome.converged, 1, what);
    printf("    L %d M %d: taps 0 %d%+dj, %d taps, words %08x %08x %08x %08x, outer %d\n",
           build->isi_mem, 1 << periods_log2, est.hi[0], est.hq[0], est.taps,
           (unsigned)words[0], (unsigned)words[1], (unsigned)words[2], (unsigned)words[3],
           outcome.outer);
}

static void test_pilot_exact(tally_t *tally)
{
    int m;

    for (m = 0; m < 4; m++) {
        check_pilot_exact(tally, &full_build, m, 70u + (uint32_t)m);
        check_pilot_exact(tally, &reduced_build, m, 80u + (uint32_t)m);
    }
}

/* Rounding of halves: one nonzero sample value a in each period, at preamble sample 8 */
static void test_pilot_rounding(tally_t *tally)
{
    /* a, then the estimate of +a/16 and of -a/16 */
    static const int cases[6][3] = {
        {8, 1, 0}, {24, 2, -1}, {40, 3, -2}, {7, 0, 0}, {9, 1, -1}, {0, 0, 0},
    };
    int b;
    int m;
    int c;

    for (b = 0; b < 2; b++) {
        const srg_build_t *build = b == 0 ? &full_build : &reduced_build;

        for (m = 0; m < 4; m++) {
            uint32_t est_ctrl = (uint32_t)(m << 4) | SRG_EST_PUBLISH;
            int len = srg_pilot_len(est_ctrl);

            for (c = 0; c < 6; c++) {
                int8_t y[2 * 136];
                srg_est_t est;
                int bad = 0;
                int k;
                int j;
                char what[96];

                memset(y, 0, sizeof y);
                for (j = 0; j < 1 << m; j++)
                    y[2 * (8 + 16 * j)] = (int8_t)cases[c][0];
                srg_estimate(build, est_ctrl, SRG_PILOT_SEQ_RESET, y, &est);

                /* cI_k = M a xI(p_(8-k)) and cQ_k = -M a xQ(p_(8-k)) */
                for (k = 0; k < build->isi_mem + 5; k++) {
                    int u = srg_pilot_symbol(SRG_PILOT_SEQ_RESET, 8 - k);

                    bad += est.hi[k] != (sym_xi(u) > 0 ? cases[c][1] : cases[c][2]);
                    bad += est.hq[k] != (sym_xq(u) > 0 ? cases[c][2] : cases[c][1]);
                }
                sprintf(what, "L %d M %d P %d: a = %d rounds", build->isi_mem, 1 << m, len,
                        cases[c][0]);
                EXPECT_EQ(tally, bad, 0, what);
                EXPECT_EQ(tally, est.sat, 0, what);
            }
        }
    }
    printf("    halves +0.5, +1.5, +2.5 round to 1, 2, 3 and -0.5, -1.5, -2.5 to 0, -1, -2\n");
}

/* Saturation: samples g x(p_(i-k0)) give 2g at tap k0 and zero elsewhere */
static void test_pilot_saturation(tally_t *tally)
{
    /* g real and imaginary, the limited result and SAT */
    static const int cases[9][4] = {
        {63, 0, 126, 0},   {64, 0, 127, 1},    {127, 0, 127, 1},
        {-64, 0, -128, 0}, {-65, 0, -128, 1},  {-127, 0, -128, 1},
        {0, 63, 126, 0},   {0, 64, 127, 1},    {0, -65, -128, 1},
    };
    int b;
    int m;
    int c;
    int spot;
    int beyond = 0;

    for (b = 0; b < 2; b++) {
        const srg_build_t *build = b == 0 ? &full_build : &reduced_build;
        int taps = build->isi_mem + 5;

        for (m = 0; m < 4; m += 3) {
            uint32_t est_ctrl = (uint32_t)(m << 4) | SRG_EST_MAIN;
            int len = srg_pilot_len(est_ctrl);

            for (spot = 0; spot < 3; spot++) {
                int k0 = spot == 0 ? 0 : (spot == 1 ? taps - 1 : 7);

                for (c = 0; c < 9; c++) {
                    int gi = cases[c][0];
                    int gq = cases[c][1];
                    int8_t y[2 * 136];
                    uint32_t words[SRG_EST_WORDS];
                    channel_t want;
                    srg_est_t est;
                    int i;
                    char what[128];

                    memset(y, 0, sizeof y);
                    for (i = 8; i < len; i++) {
                        int u = srg_pilot_symbol(SRG_PILOT_SEQ_RESET, i - k0);

                        y[2 * i] = (int8_t)(gi * sym_xi(u) - gq * sym_xq(u));
                        y[2 * i + 1] = (int8_t)(gi * sym_xq(u) + gq * sym_xi(u));
                    }
                    srg_estimate(build, est_ctrl, SRG_PILOT_SEQ_RESET, y, &est);

                    /* Tap 7 lies beyond the reduced build's taps and leaves every estimate zero */
                    memset(&want, 0, sizeof want);
                    want.taps = taps;
                    if (k0 < taps) {
                        want.hi[k0] = gi ? cases[c][2] : 0;
                        want.hq[k0] = gq ? cases[c][2] : 0;
                    }
                    sprintf(what, "L %d M %d tap %d g %d%+dj: estimate", build->isi_mem, 1 << m,
                            k0, gi, gq);
                    EXPECT_EQ(tally, est_differences(&est, &want), 0, what);
                    sprintf(what, "L %d M %d tap %d g %d%+dj: SAT", build->isi_mem, 1 << m, k0,
                            gi, gq);
                    EXPECT_EQ(tally, est.sat, k0 < taps ? cases[c][3] : 0, what);
                    srg_est_words(build, &est, 0x0102, words);
                    sprintf(what, "L %d M %d tap %d g %d%+dj: EST_INFO", build->isi_mem, 1 << m,
                            k0, gi, gq);
                    EXPECT_EQ(tally, words[SRG_EST_WORD_INFO],
                              0x0102u | (uint32_t)(k0 < taps ? cases[c][3] : 0) << 16, what);
                    if (k0 >= taps)
                        beyond++;

                    /* The largest sum, 254 x 16 x 8, still fits 17 bits */
                    if (m == 3 && k0 == 0 && gi == 127) {
                        EXPECT_EQ(tally, est.ci[0], 32512, "correlation of g = 127 at M = 8");
                        EXPECT_EQ(tally, est.cq[0], 0, "correlation of g = 127 at M = 8");
                    }
                }
            }
        }
    }
    printf("    %d cases of tap 7 beyond the reduced build\n", beyond);
    expect(tally, beyond == 18, "cases beyond the reduced build", beyond, 18);
}

/* Expected estimate of a noise-free preamble through even taps, from the sequence's
   periodic autocorrelation A(d): c_k = (M / 2) sum_j h_j A(k - j) */
static void formula_estimate(const srg_build_t *build, uint32_t seq, int periods_log2,
                             const channel_t *ch, channel_t *want, int *sat)
{
    int periods = 1 << periods_log2;
    int k;
    int j;

    *sat = 0;
    want->taps = build->isi_mem + 5;
    memset(want->hi, 0, sizeof want->hi);
    memset(want->hq, 0, sizeof want->hq);
    for (k = 0; k < want->taps; k++) {
        long ci = 0;
        long cq = 0;
        long vi;
        long vq;

        for (j = 0; j < ch->taps; j++) {
            int re;
            int im;

            sequence_correlation(seq, k - j, &re, &im);
            ci += (long)periods * (ch->hi[j] * re - ch->hq[j] * im) / 2;
            cq += (long)periods * (ch->hi[j] * im + ch->hq[j] * re) / 2;
        }
        vi = floor_div(ci + 8 * periods, 16 * periods);
        vq = floor_div(cq + 8 * periods, 16 * periods);
        *sat |= vi < -128 || vi > 127 || vq < -128 || vq > 127;
        want->hi[k] = (int)(vi < -128 ? -128 : (vi > 127 ? 127 : vi));
        want->hq[k] = (int)(vq < -128 ? -128 : (vq > 127 ? 127 : vq));
    }
}

/* Sequences without perfect autocorrelation give the formula's value, not the taps */
static void test_pilot_other_sequences(tally_t *tally)
{
    static const uint32_t sequences[4] = {0x00000000u, 0x1B2D3C4Eu, 0x78CCB401u, 0xFFFF0000u};
    int b;
    int s;
    int m;

    for (b = 0; b < 2; b++) {
        const srg_build_t *build = b == 0 ? &full_build : &reduced_build;

        for (s = 0; s < 4; s++) {
            for (m = 0; m < 4; m++) {
                uint32_t est_ctrl = (uint32_t)(m << 4) | SRG_EST_PUBLISH;
                uint32_t rng = 90u + (uint32_t)(16 * b + 4 * s + m);
                int8_t y[2 * 136];
                channel_t ch;
                channel_t want;
                srg_est_t est;
                int sat;
                int d;
                int perfect = 1;
                char what[96];

                random_channel(build, &rng, &ch);
                transmit_pilot(NULL, &ch, est_ctrl, sequences[s], NULL, &rng, 0, y);
                srg_estimate(build, est_ctrl, sequences[s], y, &est);
                formula_estimate(build, sequences[s], m, &ch, &want, &sat);
                sprintf(what, "L %d M %d sequence %08x: estimate", build->isi_mem, 1 << m,
                        (unsigned)sequences[s]);
                EXPECT_EQ(tally, est_differences(&est, &want), 0, what);
                EXPECT_EQ(tally, est.sat, sat, what);

                /* Such a sequence mixes the taps */
                for (d = 1; d < 16; d++) {
                    int re;
                    int im;

                    sequence_correlation(sequences[s], d, &re, &im);
                    perfect &= re == 0 && im == 0;
                }
                sprintf(what, "L %d M %d sequence %08x: estimate equals the taps",
                        build->isi_mem, 1 << m, (unsigned)sequences[s]);
                EXPECT_EQ(tally, perfect, 0, what);
                EXPECT_EQ(tally, est_differences(&est, &ch) != 0, 1, what);
                if (m == 0)
                    printf("    L %d sequence %08x: tap 0 %d%+dj from %d%+dj, SAT %d\n",
                           build->isi_mem, (unsigned)sequences[s], est.hi[0], est.hq[0],
                           ch.hi[0], ch.hq[0], est.sat);
            }
        }
    }
}

/* Modes replace the right taps, and a frame decodes with them */
#define MODES_NOISE 13
#define MODES_SIGMA 8

static void check_pilot_modes(tally_t *tally, const srg_build_t *build, uint32_t seed)
{
    int mem = build->isi_mem;
    srg_code_t code;
    channel_t ch;
    srg_isi_t profile;
    srg_est_t est;
    srg_outcome_t outcome[4];
    srg_outcome_t plain;
    uint8_t word[384];
    uint8_t decisions[4][384];
    uint8_t plain_decisions[384];
    uint32_t bits[4][8];
    uint32_t plain_bits[8];
    int8_t y[2 * (136 + 192)];
    uint32_t rng = seed;
    int mode;
    int k;
    int changed = 0;
    char what[96];

    small_code(&code, 2, 1);
    random_channel(build, &rng, &ch);
    ch.hi[0] = 50;
    ch.hq[0] = -8;
    for (k = mem + 1; k < ch.taps; k++) {
        ch.hi[k] = 2 * rng_range(&rng, 3, 6) * (k & 1 ? -1 : 1);
        ch.hq[k] = 2 * rng_range(&rng, -4, 4);
    }
    random_codeword(&code, &rng, word);

    /* Profile taps with tap 1 on and the extra taps negated */
    memset(&profile, 0, sizeof profile);
    for (k = 0; k < 4; k++) {
        profile.hi[k] = (int8_t)(k > mem ? 33 : (k == 1 ? -ch.hi[k] : ch.hi[k]));
        profile.hq[k] = (int8_t)(k > mem ? -33 : (k == 1 ? -ch.hq[k] : ch.hq[k]));
        profile.xi[k] = (int8_t)(-ch.hi[mem + 1 + k]);
        profile.xq[k] = (int8_t)(-ch.hq[mem + 1 + k]);
    }

    for (mode = 1; mode <= 3; mode++) {
        uint32_t est_ctrl = (uint32_t)(1 << 4) | (uint32_t)mode;
        int len = srg_pilot_len(est_ctrl);
        srg_isi_t expect_isi = profile;
        srg_isi_t applied = profile;
        int bad = 0;
        int i;

        rng = seed + 1000u;
        transmit_pilot(&code, &ch, est_ctrl, SRG_PILOT_SEQ_RESET, word, &rng, MODES_NOISE, y);
        srg_frame_decode_pilot(build, &code, &profile, est_ctrl, SRG_PILOT_SEQ_RESET,
                               MODES_SIGMA, 4, 2, y, bits[mode], decisions[mode], &outcome[mode],
                               &est);

        /* Write out the taps of the mode by hand */
        if (mode >= 2) {
            for (k = 0; k <= mem; k++) {
                expect_isi.hi[k] = est.hi[k];
                expect_isi.hq[k] = est.hq[k];
            }
        }
        if (mode == 3) {
            for (k = 0; k < 4; k++) {
                expect_isi.xi[k] = est.hi[mem + 1 + k];
                expect_isi.xq[k] = est.hq[mem + 1 + k];
            }
        }
        srg_est_apply(build, &est, mode, &applied);
        sprintf(what, "L %d mode %d: applied taps", mem, mode);
        EXPECT_EQ(tally, memcmp(&applied, &expect_isi, sizeof applied) != 0, 0, what);

        srg_frame_decode_full(build, &code, &expect_isi, MODES_SIGMA, 4, 2, y + 2 * len,
                              plain_bits, plain_decisions, &plain);
        bad += memcmp(&plain, &outcome[mode], sizeof plain) != 0;
        bad += memcmp(plain_bits, bits[mode], 6 * sizeof plain_bits[0]) != 0;
        for (i = 0; i < 384; i++)
            bad += plain_decisions[i] != decisions[mode][i];
        sprintf(what, "L %d mode %d: frame differs from a decode with the mode's taps", mem,
                mode);
        EXPECT_EQ(tally, bad, 0, what);
        printf("    L %d mode %d: converged %d outer %d inner %d unsat %d\n", mem, mode,
               outcome[mode].converged, outcome[mode].outer, outcome[mode].inner,
               outcome[mode].unsat);
    }

    /* The modes must lead to different decodes for the check above to mean anything */
    for (mode = 2; mode <= 3; mode++)
        changed += memcmp(&outcome[mode], &outcome[mode - 1], sizeof plain) != 0 ||
                   memcmp(decisions[mode], decisions[mode - 1], sizeof decisions[0]) != 0;
    sprintf(what, "L %d: modes 1, 2 and 3 decode alike", mem);
    EXPECT_EQ(tally, changed, 2, what);

    /* Mode 0 has no preamble, whatever PERIODS holds */
    rng = seed + 2000u;
    transmit_pilot(&code, &ch, 0, SRG_PILOT_SEQ_RESET, word, &rng, MODES_NOISE, y);
    sprintf(what, "L %d mode 0: frame has a preamble", mem);
    EXPECT_EQ(tally, srg_frame_decode_pilot(build, &code, &profile, 0x30, 0, MODES_SIGMA, 4, 2,
                                            y, bits[0], decisions[0], &outcome[0], &est),
              0, what);
    srg_frame_decode_full(build, &code, &profile, MODES_SIGMA, 4, 2, y, plain_bits,
                          plain_decisions, &plain);
    sprintf(what, "L %d mode 0: frame differs from a plain decode", mem);
    EXPECT_EQ(tally, memcmp(&plain, &outcome[0], sizeof plain) != 0 ||
                         memcmp(plain_decisions, decisions[0], sizeof plain_decisions) != 0,
              0, what);
}

static void test_pilot_modes(tally_t *tally)
{
    check_pilot_modes(tally, &full_build, 111u);
    check_pilot_modes(tally, &reduced_build, 112u);
}

static void feed_samples(const int8_t *y, int first, int count)
{
    int i;

    for (i = first; i < first + count; i++)
        srg_dpi_sample((y[2 * i] & 0xff) | ((y[2 * i + 1] & 0xff) << 8));
}

/* Estimation through the DPI layer against direct calls */
static void check_dpi_pilot(tally_t *tally, const srg_build_t *build, uint32_t est_ctrl,
                            uint32_t seq, uint32_t seed)
{
    uint32_t ctrl = est_ctrl & 0x33u;
    int len = srg_pilot_len(ctrl);
    srg_code_t code;
    channel_t ch;
    srg_isi_t profile;
    srg_est_t est;
    srg_outcome_t outcome;
    uint8_t word[384];
    uint8_t decisions[384];
    uint32_t bits[8];
    uint32_t words[SRG_EST_WORDS];
    int8_t y[2 * (136 + 192)];
    uint32_t rng = seed;
    int bad = 0;
    int i;
    char what[96];

    small_code(&code, 2, 1);
    random_channel(build, &rng, &ch);
    random_codeword(&code, &rng, word);
    transmit_pilot(&code, &ch, ctrl, seq, word, &rng, 4, y);
    strong_taps(&profile, 4);
    srg_isi_extra_from_words(&profile, 0x06f20814u, 0x0206fc0au);
    srg_frame_decode_pilot(build, &code, &profile, ctrl, seq, 48, 3, 2, y, bits, decisions,
                           &outcome, &est);
    srg_est_words(build, &est, 0x4D2E, words);

    srg_dpi_build(build->isi_mem, build->nmax);
    srg_dpi_frame_begin();
    srg_dpi_code_hdr((int)srg_code_hdr_word(&code));
    for (i = 0; i < code.nent; i++)
        srg_dpi_code_ent(i, code.ent[i]);
    srg_dpi_taps((int)0x10e80a3cu, (int)0x0406f80cu);
    srg_dpi_extra_taps((int)0x06f20814u, (int)0x0206fc0au);
    srg_dpi_desc(0x4D2ELL | (48LL << 24) | (2LL << 32) | (1LL << 36));
    srg_dpi_est_ctrl((int)est_ctrl, (int)seq);

    /* No estimate until the whole preamble is in */
    feed_samples(y, 0, len - 1);
    sprintf(what, "L %d ISI_EST %08x: estimate after P - 1 samples", build->isi_mem,
            (unsigned)est_ctrl);
    EXPECT_EQ(tally, srg_dpi_estimate(), 0, what);
    feed_samples(y, len - 1, 1);
    sprintf(what, "L %d ISI_EST %08x: estimate after P samples", build->isi_mem,
            (unsigned)est_ctrl);
    EXPECT_EQ(tally, srg_dpi_estimate(), 1, what);
    for (i = 0; i < SRG_EST_WORDS; i++)
        bad += (uint32_t)srg_dpi_est_word(i) != words[i];
    sprintf(what, "L %d ISI_EST %08x: estimate words", build->isi_mem, (unsigned)est_ctrl);
    EXPECT_EQ(tally, bad, 0, what);
    EXPECT_EQ(tally, srg_dpi_est_word(SRG_EST_WORDS), 0, "estimate word out of range");
    printf("    a message about estimate word 5 is expected here\n");

    /* The data samples and the decode */
    feed_samples(y, len, 192);
    sprintf(what, "L %d ISI_EST %08x: bits words", build->isi_mem, (unsigned)est_ctrl);
    EXPECT_EQ(tally, srg_dpi_frame_run(), 6, what);
    sprintf(what, "L %d ISI_EST %08x: DPI frame differs", build->isi_mem, (unsigned)est_ctrl);
    EXPECT_EQ(tally, dpi_differences(&outcome, bits, decisions, 6, 384), 0, what);
    sprintf(what, "L %d ISI_EST %08x: status tag", build->isi_mem, (unsigned)est_ctrl);
    EXPECT_EQ(tally, srg_dpi_status() & 0xffff, 0x4D2E, what);
    bad = 0;
    for (i = 0; i < SRG_EST_WORDS; i++)
        bad += (uint32_t)srg_dpi_est_word(i) != words[i];
    sprintf(what, "L %d ISI_EST %08x: estimate words after the run", build->isi_mem,
            (unsigned)est_ctrl);
    EXPECT_EQ(tally, bad, 0, what);

    /* A new frame has estimation off until told, so the same samples are too many */
    srg_dpi_frame_begin();
    feed_samples(y, 0, len + 192);
    sprintf(what, "L %d ISI_EST %08x: estimate after frame_begin", build->isi_mem,
            (unsigned)est_ctrl);
    EXPECT_EQ(tally, srg_dpi_estimate(), 0, what);
    EXPECT_EQ(tally, srg_dpi_frame_run(), -1, what);
    printf("    a message about %d samples is expected here\n", len + 192);
    srg_dpi_build(3, 16384);
}

static void test_dpi_pilot(tally_t *tally)
{
    check_dpi_pilot(tally, &full_build, 0x23u, SRG_PILOT_SEQ_RESET, 121u);
    check_dpi_pilot(tally, &reduced_build, 0x32u, SRG_PILOT_SEQ_RESET, 122u);
    check_dpi_pilot(tally, &full_build, 0xFFFFFF8Du, SRG_PILOT_SEQ_RESET, 123u);
    check_dpi_pilot(tally, &reduced_build, 0x13u, 0x1B2D3C4Eu, 124u);
}

static int write_isi(tally_t *tally, const char *path, const char *text)
{
    FILE *file = fopen(path, "w");

    if (!file) {
        printf("    cannot write %s\n", path);
        tally->checks_failed++;
        return 0;
    }
    fputs(text, file);
    fclose(file);
    return 1;
}

/* Case-file loaders */
static void test_loaders(tally_t *tally)
{
    char code_path[512];
    char isi_path[512];
    srg_code_t code;
    srg_code_t loaded;
    srg_isi_t isi;
    FILE *file;
    int e;

    small_code(&code, 1, 1);
    sprintf(code_path, "%s/loader.code", tally->scratch);
    sprintf(isi_path, "%s/loader.isi", tally->scratch);

    /* Write the files in the case format */
    file = fopen(code_path, "w");
    if (!file) {
        printf("    cannot write %s\n", code_path);
        tally->checks_failed++;
        return;
    }
    fprintf(file, "// small code\n// three layers\n%08x\n", (unsigned)srg_code_hdr_word(&code));
    for (e = 0; e < code.nent; e++)
        fprintf(file, "%04x\n", code.ent[e]);
    fclose(file);
    file = fopen(isi_path, "w");
    if (!file) {
        printf("    cannot write %s\n", isi_path);
        tally->checks_failed++;
        return;
    }
    fprintf(file, "// taps\n10e8fc3c\n0406f80c\n");
    fclose(file);

    EXPECT_EQ(tally, srg_code_load_file(code_path, &loaded), 0, "code file load");
    EXPECT_EQ(tally, srg_code_hdr_word(&loaded), srg_code_hdr_word(&code), "loaded header");
    EXPECT_EQ(tally, memcmp(loaded.ent, code.ent, sizeof code.ent), 0, "loaded entries");
    EXPECT_EQ(tally, srg_isi_load_file(isi_path, &isi), 0, "ISI file load");
    EXPECT_EQ(tally, isi.hi[0], 60, "tap 0 I");
    EXPECT_EQ(tally, isi.hq[0], -4, "tap 0 Q");
    EXPECT_EQ(tally, isi.hi[1], -24, "tap 1 I");
    EXPECT_EQ(tally, isi.hq[1], 16, "tap 1 Q");
    EXPECT_EQ(tally, isi.hi[2], 12, "tap 2 I");
    EXPECT_EQ(tally, isi.hq[2], -8, "tap 2 Q");
    EXPECT_EQ(tally, isi.hi[3], 6, "tap 3 I");
    EXPECT_EQ(tally, isi.hq[3], 4, "tap 3 Q");

    EXPECT_EQ(tally, isi.xi[0] | isi.xq[0] | isi.xi[1] | isi.xq[1] | isi.xi[2] | isi.xq[2] |
                         isi.xi[3] | isi.xq[3],
              0, "extra taps of a two-word file");

    /* Read the extra taps of a four-word file */
    if (!write_isi(tally, isi_path, "// taps\n10e8fc3c\n0406f80c\n// extra taps\n7f80fe01\n00ff1d03\n"))
        return;
    EXPECT_EQ(tally, srg_isi_load_file(isi_path, &isi), 0, "four-word ISI file load");
    EXPECT_EQ(tally, isi.hi[3], 6, "tap 3 I of a four-word file");
    EXPECT_EQ(tally, isi.xi[0], 1, "extra tap 0 I");
    EXPECT_EQ(tally, isi.xq[0], -2, "extra tap 0 Q");
    EXPECT_EQ(tally, isi.xi[1], -128, "extra tap 1 I");
    EXPECT_EQ(tally, isi.xq[1], 127, "extra tap 1 Q");
    EXPECT_EQ(tally, isi.xi[2], 3, "extra tap 2 I");
    EXPECT_EQ(tally, isi.xq[2], 29, "extra tap 2 Q");
    EXPECT_EQ(tally, isi.xi[3], -1, "extra tap 3 I");
    EXPECT_EQ(tally, isi.xq[3], 0, "extra tap 3 Q");

    /* Clear the extra taps with the main tap words */
    srg_isi_from_words(&isi, 0x10e8fc3cu, 0x0406f80cu);
    EXPECT_EQ(tally, isi.xi[1] | isi.xq[1] | isi.xi[2] | isi.xq[3], 0,
              "extra taps after srg_isi_from_words");
    srg_isi_extra_from_words(&isi, 0x7f80fe01u, 0x00ff1d03u);
    EXPECT_EQ(tally, isi.xi[1] == -128 && isi.xq[3] == 0 && isi.hi[0] == 60, 1,
              "extra taps from words");

    /* Refuse three and five tap words */
    if (!write_isi(tally, isi_path, "10e8fc3c\n0406f80c\n7f80fe01\n"))
        return;
    printf("    a message about the fourth tap word is expected here\n");
    EXPECT_EQ(tally, srg_isi_load_file(isi_path, &isi), -1, "three-word ISI file");
    if (!write_isi(tally, isi_path, "10e8fc3c\n0406f80c\n7f80fe01\n00ff1d03\n00000000\n"))
        return;
    printf("    a message about text after the tap words is expected here\n");
    EXPECT_EQ(tally, srg_isi_load_file(isi_path, &isi), -1, "five-word ISI file");

    /* Refuse a file with a missing entry */
    file = fopen(code_path, "w");
    if (!file) {
        tally->checks_failed++;
        return;
    }
    fprintf(file, "%08x\n0000\n", (unsigned)srg_code_hdr_word(&code));
    fclose(file);
    printf("    a message about entry 1 is expected here\n");
    EXPECT_EQ(tally, srg_code_load_file(code_path, &loaded), -1, "short code file");
}

/* Case files from dv/tests/cases: checks as their comments give them, and clean frames */
static int ends_with(const char *text, const char *tail)
{
    size_t len = strlen(text);
    size_t tail_len = strlen(tail);

    return len >= tail_len && strcmp(text + len - tail_len, tail) == 0;
}

/* Read the expected masks from the comment lines; 0 when the file states none */
static int expected_masks(const char *path, unsigned *full, unsigned *reduced)
{
    FILE *file = fopen(path, "r");
    char line[512];
    int found = 0;

    if (!file)
        return 0;
    while (fgets(line, sizeof line, file) && line[0] == '/') {
        const char *at = strstr(line, "expected CHECK_ERR");

        if (at && sscanf(at, "expected CHECK_ERR full %x reduced %x", full, reduced) == 2)
            found = 1;
        else if (strstr(line, "fits full and reduced build")) {
            *full = 0;
            *reduced = 0;
            found = 1;
        } else if (strstr(line, "fits full only build")) {
            *full = 0;
            *reduced = 1u << SRG_CHK_NMAX;
            found = 1;
        }
    }
    fclose(file);
    return found;
}

static void test_case_files(tally_t *tally)
{
    int codes = 0;
    int isis = 0;
    int i;

    for (i = 0; i < tally->nfiles; i++) {
        const char *path = tally->files[i];
        srg_code_t code;
        unsigned full;
        unsigned reduced;
        char what[600];

        if (!ends_with(path, ".code"))
            continue;
        codes++;
        if (srg_code_load_file(path, &code) != 0) {
            printf("    cannot load %s\n", path);
            tally->checks_failed++;
            continue;
        }
        if (!expected_masks(path, &full, &reduced)) {
            printf("    %s states no expected check result\n", path);
            tally->checks_failed++;
            continue;
        }
        sprintf(what, "%s full build", path);
        expect_check(tally, &full_build, &code, full, what);
        sprintf(what, "%s reduced build", path);
        expect_check(tally, &reduced_build, &code, reduced, what);

        /* Decode a clean random codeword of every legal code up to N = 4096 */
        if (full == 0 && srg_code_n(&code) <= 4096) {
            check_random_frame(tally, &full_build, &code, 0, 2, 2, 70u + (uint32_t)i, 0);
            if (reduced == 0)
                check_random_frame(tally, &reduced_build, &code, 0, 2, 2, 80u + (uint32_t)i, 0);
        }
    }
    for (i = 0; i < tally->nfiles; i++) {
        srg_isi_t isi;

        if (!ends_with(tally->files[i], ".isi"))
            continue;
        isis++;
        if (srg_isi_load_file(tally->files[i], &isi) != 0) {
            printf("    cannot load %s\n", tally->files[i]);
            tally->checks_failed++;
        }
    }
    printf("    %d code files, %d ISI files\n", codes, isis);
    expect(tally, codes > 0 && isis > 0, "case files given", codes, 1);
}

/* 8PSK reference from the algorithm's formulas, sharing no code with the model's trellis */
static const int psk8_ref_label[8] = {0, 4, 5, 1, 3, 7, 6, 2};
static const int psk8_quarter_i[4] = {1, -1, -1, 1};
static const int psk8_quarter_q[4] = {1, 1, -1, -1};

typedef struct {
    int mem;
    int states;
    int branches;
    int sigma;
    int rot_i[3][2];
    int rot_q[3][2];
    long energy[64];
} psk8_ref_t;

static void psk8_ref_rotate(int hi, int hq, int odd, int *ri, int *rq)
{
    if (odd) {
        *ri = (int)floor_div((long)hi * 237 - (long)hq * 98 + 128, 256);
        *rq = (int)floor_div((long)hq * 237 + (long)hi * 98 + 128, 256);
    } else {
        *ri = (int)floor_div((long)hi * 237 + (long)hq * 98 + 128, 256);
        *rq = (int)floor_div((long)hq * 237 - (long)hi * 98 + 128, 256);
    }
}

/* Sum of rotated taps times the QPSK parts of symbols u[0..mem], u[0] newest */
static void psk8_ref_sum(const psk8_ref_t *ref, const int *u, long *si, long *sq)
{
    int i;

    *si = 0;
    *sq = 0;
    for (i = 0; i <= ref->mem; i++) {
        int ri = ref->rot_i[i][u[i] & 1];
        int rq = ref->rot_q[i][u[i] & 1];
        int xi = psk8_quarter_i[u[i] >> 1];
        int xq = psk8_quarter_q[u[i] >> 1];

        *si += ri * xi - rq * xq;
        *sq += ri * xq + rq * xi;
    }
}

static void psk8_ref_init(psk8_ref_t *ref, const srg_build_t *build, const srg_isi_t *isi,
                          int sigma)
{
    int k;
    int c;

    ref->mem = build->isi_mem - 1;
    ref->states = ref->mem == 2 ? 64 : 8;
    ref->branches = 8 * ref->states;
    ref->sigma = sigma;
    for (k = 0; k <= ref->mem; k++)
        for (c = 0; c < 2; c++)
            psk8_ref_rotate(isi->hi[k], isi->hq[k], c, &ref->rot_i[k][c], &ref->rot_q[k][c]);

    /* Energy of the canonical branch (0, d_1, d_2) of each class */
    for (c = 0; c < ref->states; c++) {
        int u[3] = {0, c & 7, (c >> 3) & 7};
        long si;
        long sq;

        psk8_ref_sum(ref, u, &si, &sq);
        ref->energy[c] = floor_div((long)sigma * (si * si + sq * sq), 4096);
    }
}

static int psk8_ref_penalty(int bit, int llr)
{
    if (bit)
        return llr > 0 ? llr : 0;
    return llr < 0 ? -llr : 0;
}

/* Branch metric of symbols u[0..mem] (u[0] newest) at cancelled sample (yi, yq) */
static int psk8_ref_gamma(const psk8_ref_t *ref, int yi, int yq, const int *apriori,
                          const int *u)
{
    long v = floor_div((long)ref->sigma * (yi * yi + yq * yq), 1024);
    long metric;
    int d1 = ref->mem >= 1 ? (u[1] - u[0]) & 7 : 0;
    int d2 = ref->mem >= 2 ? (u[2] - u[0]) & 7 : 0;
    int label = psk8_ref_label[u[0]];
    int i;

    metric = v + ref->energy[d1 + 8 * d2];
    for (i = 0; i <= ref->mem; i++) {
        int ri = ref->rot_i[i][u[i] & 1];
        int rq = ref->rot_q[i][u[i] & 1];
        long ci = (long)yi * ri + (long)yq * rq;
        long cq = (long)yq * ri - (long)yi * rq;

        metric -= floor_div(ref->sigma * (ci * psk8_quarter_i[u[i] >> 1] +
                                          cq * psk8_quarter_q[u[i] >> 1]), 1024);
    }
    if (metric < 0)
        metric = 0;
    for (i = 0; i < 3; i++)
        metric += 2 * psk8_ref_penalty((label >> i) & 1, apriori[i]);
    return metric > BM_MAX ? BM_MAX : (int)metric;
}

/* Soft symbol in sixteenths, magnitudes first */
static void psk8_ref_soft(int a0, int a1, int a2, int *si, int *sq)
{
    int t0 = srg_soft_value(a0);
    int t1 = srg_soft_value(a1);
    int t2 = srg_soft_value(a2);
    int mi = ((t0 < 0 ? -t0 : t0) * (16 * 118 + 49 * t2) + 1024) / 2048;
    int mq = ((t1 < 0 ? -t1 : t1) * (16 * 118 - 49 * t2) + 1024) / 2048;

    *si = a0 < 0 ? -mi : mi;
    *sq = a1 < 0 ? -mq : mq;
}

/* A-priori LLRs of the S symbols with the pads at +31, and the cancelled samples */
static void psk8_ref_inputs(const srg_build_t *build, const srg_isi_t *isi, int nbits,
                            const int8_t *y, const int8_t *apriori, int *prior, int *yc)
{
    int nsym = (nbits + 2) / 3;
    int mem = build->isi_mem;
    int n;

    for (n = 0; n < 3 * nsym; n++)
        prior[n] = n >= nbits ? 31 : (apriori ? apriori[n] : 0);
    for (n = 0; n < nsym; n++) {
        long ii = 0;
        long iq = 0;
        int k;

        for (k = mem; k <= mem + 4; k++) {
            int m = n - k;
            int hi = k == mem ? isi->hi[mem] : isi->xi[k - mem - 1];
            int hq = k == mem ? isi->hq[mem] : isi->xq[k - mem - 1];
            int si;
            int sq;

            if (m < 0)
                continue;
            psk8_ref_soft(prior[3 * m], prior[3 * m + 1], prior[3 * m + 2], &si, &sq);
            ii += (long)hi * si - (long)hq * sq;
            iq += (long)hi * sq + (long)hq * si;
        }
        ii = y[2 * n] - floor_div(ii + 16, 32);
        iq = y[2 * n + 1] - floor_div(iq + 16, 32);
        yc[2 * n] = ii > 127 ? 127 : (ii < -128 ? -128 : (int)ii);
        yc[2 * n + 1] = iq > 127 ? 127 : (iq < -128 ? -128 : (int)iq);
    }
}

/* Branch metrics of every symbol, branch b = u_0 + 8 u_1 (+ 64 u_2) */
static int *psk8_ref_gammas(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                            int nbits, const int8_t *y, const int8_t *apriori, int *prior)
{
    psk8_ref_t ref;
    int nsym = (nbits + 2) / 3;
    int *yc = malloc(sizeof(int) * 2 * (size_t)nsym);
    int *gamma;
    int n;
    int b;

    psk8_ref_init(&ref, build, isi, sigma);
    gamma = malloc(sizeof(int) * (size_t)nsym * (size_t)ref.branches);
    psk8_ref_inputs(build, isi, nbits, y, apriori, prior, yc);
    for (n = 0; n < nsym; n++)
        for (b = 0; b < ref.branches; b++) {
            int u[3] = {b & 7, (b >> 3) & 7, (b >> 6) & 7};

            gamma[n * ref.branches + b] = psk8_ref_gamma(&ref, yc[2 * n], yc[2 * n + 1],
                                                         prior + 3 * n, u);
        }
    free(yc);
    return gamma;
}

static int psk8_ref_ext(long one, long zero, int apriori)
{
    long e = floor_div(one - zero - 2 * apriori, 2);

    return e > 31 ? 31 : (e < -31 ? -31 : (int)e);
}

/* Max-log LLRs by trying every symbol sequence, the L8 symbols before the frame included */
static void psk8_brute_force(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                             int nbits, const int8_t *y, const int8_t *apriori, int8_t *ext)
{
    int mem = build->isi_mem - 1;
    int nsym = (nbits + 2) / 3;
    int branches = 8 << (3 * mem);
    int *prior = malloc(sizeof(int) * 3 * (size_t)nsym);
    int *gamma = psk8_ref_gammas(build, isi, sigma, nbits, y, apriori, prior);
    int length = nsym + mem;
    long count = 1L << (3 * length);
    long best[16][3][2];
    long seq;
    int n;
    int i;

    for (n = 0; n < nsym; n++)
        for (i = 0; i < 3; i++)
            best[n][i][0] = best[n][i][1] = -1;
    for (seq = 0; seq < count; seq++) {
        long total = 0;

        /* Symbol j of the sequence is digit j; frame symbol n is j = n + mem */
        for (n = 0; n < nsym; n++)
            total += gamma[n * branches +
                           (int)(((seq >> (3 * (n + mem))) & 7) |
                                 (((seq >> (3 * (n + mem - 1))) & 7) << 3) |
                                 (mem >= 2 ? ((seq >> (3 * (n + mem - 2))) & 7) << 6 : 0))];
        for (n = 0; n < nsym; n++) {
            int label = psk8_ref_label[(seq >> (3 * (n + mem))) & 7];

            for (i = 0; i < 3; i++) {
                long *slot = &best[n][i][(label >> i) & 1];

                if (*slot < 0 || total < *slot)
                    *slot = total;
            }
        }
    }
    for (n = 0; n < nbits; n++)
        ext[n] = (int8_t)psk8_ref_ext(best[n / 3][n % 3][1], best[n / 3][n % 3][0], prior[n]);
    free(prior);
    free(gamma);
}

/* Windowed pass written from the window and engine rules */
static void psk8_ref_pass(const srg_build_t *build, const srg_isi_t *isi, int sigma, int nbits,
                          const int8_t *y, const int8_t *apriori, int8_t *ext)
{
    int states = build->isi_mem == 3 ? 64 : 8;
    int branches = 8 * states;
    int nsym = (nbits + 2) / 3;
    int *prior = malloc(sizeof(int) * 3 * (size_t)nsym);
    int *gamma = psk8_ref_gammas(build, isi, sigma, nbits, y, apriori, prior);
    long *alpha = malloc(sizeof(long) * (size_t)(nsym + 1) * (size_t)states);
    long *alpha1 = malloc(sizeof(long) * (size_t)(nsym + 1) * (size_t)states);
    long *beta = malloc(sizeof(long) * (size_t)(nsym + 1) * (size_t)states);
    int windows = (nsym + 127) / 128;
    int split = 128 * ((windows + 1) / 2);
    int w;
    int n;
    int s;
    int b;

    /* Row n + 1 holds alpha_n: engine 0 from the frame start, engine 1 from equal metrics
       at split - 17 */
    for (w = 0; w < 2; w++) {
        long *table = w == 0 ? alpha : alpha1;
        int start = w == 0 ? -1 : split - 17;

        if (w == 1 && windows == 1)
            break;
        for (n = start; n < nsym; n++) {
            long *row = table + (size_t)(n + 1) * (size_t)states;

            for (s = 0; s < states; s++) {
                long m = -1;

                if (n == start) {
                    row[s] = 0;
                    continue;
                }
                for (b = s; b < branches; b += states) {
                    long c = table[(size_t)n * (size_t)states + (size_t)(b >> 3)] +
                             gamma[n * branches + b];

                    if (m < 0 || c < m)
                        m = c;
                }
                row[s] = m;
            }
        }
    }

    for (w = 0; w < windows; w++) {
        int a = 128 * w;
        int e = a + 128 < nsym ? a + 128 : nsym;
        int f = e + 16 < nsym ? e + 16 : nsym;

        /* Row n holds beta_n, starting from equal metrics at f - 1 */
        for (s = 0; s < states; s++)
            beta[(size_t)(f - 1) * (size_t)states + (size_t)s] = 0;
        for (n = f - 1; n > a; n--)
            for (s = 0; s < states; s++) {
                long m = -1;
                int u;

                for (u = 0; u < 8; u++) {
                    b = 8 * s + u;
                    long c = gamma[n * branches + b] +
                             beta[(size_t)n * (size_t)states + (size_t)(b % states)];

                    if (m < 0 || c < m)
                        m = c;
                }
                beta[(size_t)(n - 1) * (size_t)states + (size_t)s] = m;
            }
        for (n = a; n < e; n++) {
            long best[3][2] = {{-1, -1}, {-1, -1}, {-1, -1}};
            int i;

            const long *from = windows > 1 && n >= split ? alpha1 : alpha;

            for (b = 0; b < branches; b++) {
                long l = from[(size_t)n * (size_t)states + (size_t)(b >> 3)] +
                         gamma[n * branches + b] +
                         beta[(size_t)n * (size_t)states + (size_t)(b % states)];
                int label = psk8_ref_label[b & 7];

                for (i = 0; i < 3; i++) {
                    long *slot = &best[i][(label >> i) & 1];

                    if (*slot < 0 || l < *slot)
                        *slot = l;
                }
            }
            for (i = 0; i < 3 && 3 * n + i < nbits; i++)
                ext[3 * n + i] = (int8_t)psk8_ref_ext(best[i][1], best[i][0], prior[3 * n + i]);
        }
    }
    free(prior);
    free(gamma);
    free(alpha);
    free(alpha1);
    free(beta);
}

/* Labels from the point coordinates: b0 for I < 0, b1 for Q < 0, b2 for |I| < |Q| */
static void test_psk8_labels(tally_t *tally)
{
    static const int hand[8] = {0, 4, 5, 1, 3, 7, 6, 2};
    char what[96];
    int k;

    for (k = 0; k < 8; k++) {
        int pi;
        int pq;
        int label;
        int next = srg_psk8_label((k + 1) & 7) ^ srg_psk8_label(k);

        /* Turn the QPSK point of k >> 1, scaled by 100, by -pi/8 or +pi/8 */
        srg_psk8_rotate(100 * psk8_quarter_i[k >> 1], 100 * psk8_quarter_q[k >> 1], k & 1, &pi,
                        &pq);
        label = (pi < 0) | (pq < 0) << 1 | ((pi < 0 ? -pi : pi) < (pq < 0 ? -pq : pq)) << 2;
        sprintf(what, "label of symbol %d from its point (%d, %d)", k, pi, pq);
        EXPECT_EQ(tally, srg_psk8_label(k), label, what);
        sprintf(what, "label of symbol %d", k);
        EXPECT_EQ(tally, srg_psk8_label(k), hand[k], what);
        sprintf(what, "half-turn of symbol %d flips b0 and b1", k);
        EXPECT_EQ(tally, srg_psk8_label(k + 4), srg_psk8_label(k) ^ 3, what);
        sprintf(what, "symbols %d and %d differ in one bit", k, (k + 1) & 7);
        EXPECT_EQ(tally, next == 1 || next == 2 || next == 4, 1, what);
    }
}

/* Rotated taps at the rails, a worked value and the 9-bit range of every tap */
static void test_psk8_rotate(tally_t *tally)
{
    static const int hand[][5] = {
        /* tap I, tap Q, odd, rotated I, rotated Q */
        {127, 127, 0, 166, 69},     {127, 127, 1, 69, 166},
        {-128, -128, 0, -167, -69}, {-128, -128, 1, -69, -167},
        {127, -128, 0, 69, -167},   {-128, 127, 1, -167, 69},
        {110, 110, 0, 144, 60},     {64, 0, 0, 59, -24},
        {64, 0, 1, 59, 25},         {0, 0, 1, 0, 0},
    };
    int worst = 0;
    int mismatches = 0;
    int c;
    char what[96];

    for (c = 0; c < (int)(sizeof hand / sizeof hand[0]); c++) {
        int ri;
        int rq;

        srg_psk8_rotate(hand[c][0], hand[c][1], hand[c][2], &ri, &rq);
        sprintf(what, "tap %d%+dj %s turn, I", hand[c][0], hand[c][1], hand[c][2] ? "odd" : "even");
        EXPECT_EQ(tally, ri, hand[c][3], what);
        sprintf(what, "tap %d%+dj %s turn, Q", hand[c][0], hand[c][1], hand[c][2] ? "odd" : "even");
        EXPECT_EQ(tally, rq, hand[c][4], what);
    }

    /* Every 8-bit tap against the second reading, within 9 bits */
    for (c = 0; c < 2 * 65536; c++) {
        int hi = (c & 0xff) - 128;
        int hq = ((c >> 8) & 0xff) - 128;
        int odd = c >> 16;
        int ri;
        int rq;
        int wi;
        int wq;

        srg_psk8_rotate(hi, hq, odd, &ri, &rq);
        psk8_ref_rotate(hi, hq, odd, &wi, &wq);
        mismatches += ri != wi || rq != wq;
        if ((ri < 0 ? -ri : ri) > worst)
            worst = ri < 0 ? -ri : ri;
        if ((rq < 0 ? -rq : rq) > worst)
            worst = rq < 0 ? -rq : rq;
    }
    printf("    131072 rotations, largest magnitude %d\n", worst);
    EXPECT_EQ(tally, mismatches, 0, "rotations against the second reading");
    EXPECT_EQ(tally, worst, 167, "largest rotated tap magnitude");
}

/* Soft symbols at the ends of the table and their range */
static void test_psk8_soft(tally_t *tally)
{
    static const int hand[][5] = {
        /* a0, a1, a2, soft I, soft Q */
        {31, 31, 31, 21, 9},    {-31, -31, 31, -21, -9}, {31, 31, -31, 9, 21},
        {-31, 31, -31, -9, 21}, {31, -31, 0, 15, -15},   {0, 0, 0, 0, 0},
        {0, 0, 31, 0, 0},       {-1, 1, 1, -4, 3},       {31, 0, 31, 21, 0},
    };
    int worst = 0;
    int c;
    char what[96];

    for (c = 0; c < (int)(sizeof hand / sizeof hand[0]); c++) {
        int si;
        int sq;

        srg_psk8_soft(hand[c][0], hand[c][1], hand[c][2], &si, &sq);
        sprintf(what, "soft symbol of %d %d %d, I", hand[c][0], hand[c][1], hand[c][2]);
        EXPECT_EQ(tally, si, hand[c][3], what);
        sprintf(what, "soft symbol of %d %d %d, Q", hand[c][0], hand[c][1], hand[c][2]);
        EXPECT_EQ(tally, sq, hand[c][4], what);
    }
    for (c = 0; c < 63 * 63 * 63; c++) {
        int a0 = c % 63 - 31;
        int a1 = (c / 63) % 63 - 31;
        int a2 = c / (63 * 63) - 31;
        int si;
        int sq;
        int wi;
        int wq;

        srg_psk8_soft(a0, a1, a2, &si, &sq);
        psk8_ref_soft(a0, a1, a2, &wi, &wq);
        if (si != wi || sq != wq) {
            sprintf(what, "soft symbol of %d %d %d against the second reading", a0, a1, a2);
            EXPECT_EQ(tally, si * 100 + sq, wi * 100 + wq, what);
        }
        if ((si < 0 ? -si : si) > worst)
            worst = si < 0 ? -si : si;
        if ((sq < 0 ? -sq : sq) > worst)
            worst = sq < 0 ? -sq : sq;
    }
    EXPECT_EQ(tally, worst, 21, "largest soft symbol part");
}

/* S = ceil(N / 3) against the multiply by 43691 for every N a multiple of 32 */
static void test_psk8_symbols(tally_t *tally)
{
    srg_isi_t isi;
    int counts[3] = {0, 0, 0};
    int bad = 0;
    int n;

    memset(&isi, 0, sizeof isi);
    isi.modulation = SRG_MOD_8PSK;
    for (n = 32; n <= 16384; n += 32) {
        long product = ((long)(n + 2) * 43691) >> 17;
        int ceiling = n / 3 + (n % 3 != 0);

        counts[n % 3]++;
        if (product != ceiling || srg_frame_symbols(&isi, n) != ceiling) {
            printf("    N %d: ceiling %d, multiply %ld, model %d\n", n, ceiling, product,
                   srg_frame_symbols(&isi, n));
            bad++;
        }
    }
    printf("    512 lengths, N mod 3 = 0, 1, 2: %d, %d, %d\n", counts[0], counts[1], counts[2]);
    EXPECT_EQ(tally, bad, 0, "lengths where S differs");
    EXPECT_EQ(tally, srg_frame_symbols(&isi, 416), 139, "S of N = 416");
    EXPECT_EQ(tally, srg_frame_symbols(&isi, 4640), 1547, "S of N = 4640");
    EXPECT_EQ(tally, srg_frame_symbols(&isi, 10240), 3414, "S of N = 10240");
    isi.modulation = SRG_MOD_QPSK;
    EXPECT_EQ(tally, srg_frame_symbols(&isi, 10240), 5120, "QPSK symbols of N = 10240");
}

/* Random taps 0 to L+4, samples and LLRs of an 8PSK pass */
static void psk8_inputs(const srg_build_t *build, uint32_t seed, int nbits, int tap_limit,
                        srg_isi_t *isi, int8_t *y, int8_t *prior)
{
    uint32_t rng = seed;
    int nsym = (nbits + 2) / 3;
    int k;
    int n;

    memset(isi, 0, sizeof *isi);
    isi->modulation = SRG_MOD_8PSK;
    for (k = 0; k <= build->isi_mem; k++) {
        isi->hi[k] = (int8_t)rng_range(&rng, -tap_limit, tap_limit);
        isi->hq[k] = (int8_t)rng_range(&rng, -tap_limit, tap_limit);
    }
    for (k = 0; k < 4; k++) {
        isi->xi[k] = (int8_t)rng_range(&rng, -30, 30);
        isi->xq[k] = (int8_t)rng_range(&rng, -30, 30);
    }
    for (n = 0; n < 2 * nsym; n++)
        y[n] = (int8_t)rng_range(&rng, -128, 127);
    for (n = 0; n < nbits; n++)
        prior[n] = (int8_t)rng_range(&rng, -31, 31);
}

static int count_differences(const int8_t *a, const int8_t *b, int len)
{
    int bad = 0;
    int i;

    for (i = 0; i < len; i++)
        bad += a[i] != b[i];
    return bad;
}

/* Positions from nbits to end that no longer hold the fill value 99 */
static int pads_written(const int8_t *ext, int nbits, int end)
{
    int written = 0;
    int i;

    for (i = nbits; i < end; i++)
        written += ext[i] != 99;
    return written;
}

/* Short frames against every symbol sequence, with and without a-priori LLRs */
static void test_psk8_brute_force(tally_t *tally)
{
    static const struct {
        const srg_build_t *build;
        int nbits;
        int tap_limit;
        int sigma;
    } cases[] = {
        {&full_build, 15, 60, 40},  {&full_build, 14, 127, 255}, {&full_build, 13, 90, 9},
        {&full_build, 12, 127, 128}, {&reduced_build, 18, 60, 40}, {&reduced_build, 17, 127, 255},
        {&reduced_build, 16, 100, 3}, {&reduced_build, 12, 127, 90},
    };
    int c;
    char what[128];

    for (c = 0; c < (int)(sizeof cases / sizeof cases[0]); c++) {
        int8_t y[2 * 6];
        int8_t prior[18];
        int8_t ext[18];
        int8_t want[18];
        srg_isi_t isi;
        int first;

        psk8_inputs(cases[c].build, 300u + (uint32_t)c, cases[c].nbits, cases[c].tap_limit, &isi,
                    y, prior);
        for (first = 1; first >= 0; first--) {
            memset(ext, 99, sizeof ext);
            srg_eq_pass_bits(cases[c].build, &isi, cases[c].sigma, cases[c].nbits, y,
                             first ? NULL : prior, ext, NULL);
            psk8_brute_force(cases[c].build, &isi, cases[c].sigma, cases[c].nbits, y,
                             first ? NULL : prior, want);
            sprintf(what, "L %d N %d sigma %d %s: LLRs that differ from the search",
                    cases[c].build->isi_mem, cases[c].nbits, cases[c].sigma,
                    first ? "first pass" : "with a-priori");
            EXPECT_EQ(tally, count_differences(ext, want, cases[c].nbits), 0, what);
            sprintf(what, "L %d N %d: pad positions written", cases[c].build->isi_mem,
                    cases[c].nbits);
            EXPECT_EQ(tally, pads_written(ext, cases[c].nbits, 18), 0, what);
        }

        /* Give the pads as +31 in a frame without pads: the frame's LLRs must not change */
        if (cases[c].nbits % 3 != 0) {
            int whole = 3 * ((cases[c].nbits + 2) / 3);
            int8_t padded[18];
            int8_t full_ext[18];
            int i;

            memcpy(padded, prior, sizeof padded);
            for (i = cases[c].nbits; i < whole; i++)
                padded[i] = 31;
            srg_eq_pass_bits(cases[c].build, &isi, cases[c].sigma, cases[c].nbits, y, prior, ext,
                             NULL);
            srg_eq_pass_bits(cases[c].build, &isi, cases[c].sigma, whole, y, padded, full_ext,
                             NULL);
            sprintf(what, "L %d N %d: LLRs that change with the pads given as +31",
                    cases[c].build->isi_mem, cases[c].nbits);
            EXPECT_EQ(tally, count_differences(ext, full_ext, cases[c].nbits), 0, what);
        }
        printf("    L %d N %d sigma %d: %d LLRs match the search over %ld sequences\n",
               cases[c].build->isi_mem, cases[c].nbits, cases[c].sigma, cases[c].nbits,
               1L << (3 * ((cases[c].nbits + 2) / 3 + cases[c].build->isi_mem - 1)));
    }
}

/* 8PSK passes of the frame lengths of the windows, against the windowed reference.
   The checksums are those of the extrinsic LLRs (nbits bytes) taken from this model,
   first pass then with a-priori LLRs, at a time when every LLR of these passes equalled
   psk8_ref_pass; they hold the 8PSK results fixed from here on. */
static const struct {
    int full;
    int nbits;
    uint32_t seed;
    uint32_t sum_first;
    uint32_t sum_later;
} psk8_passes[] = {
    /* one window (N mod 3 = 0), two windows, short last windows (N mod 3 = 2, 1) */
    {1, 384, 500u, 0x6d784258u, 0xe60fb505u},
    {1, 576, 501u, 0xd4245b44u, 0x8923cd4au},
    {1, 416, 502u, 0xa24c1e14u, 0x6abf3239u},
    {1, 640, 503u, 0x5bf774f5u, 0xa73d7a5cu},
    {1, 4640, 504u, 0xfc5a2542u, 0xce26aaceu},
    {1, 1024, 505u, 0x42d7da37u, 0xcf16aca0u},
    {0, 384, 510u, 0xaf159414u, 0xdce93f81u},
    {0, 576, 511u, 0x90a71cb5u, 0xaf0bfd03u},
    {0, 416, 512u, 0x6c9c9abau, 0x9e9945c4u},
    {0, 640, 513u, 0x5ebca41bu, 0xc70938a3u},
    {0, 2048, 514u, 0x18af8c58u, 0x37cfe460u},
    {0, 1024, 515u, 0xc68d684cu, 0x766b8b92u},
};

static void test_psk8_windows(tally_t *tally)
{
    int c;
    char what[128];

    for (c = 0; c < (int)(sizeof psk8_passes / sizeof psk8_passes[0]); c++) {
        const srg_build_t *build = psk8_passes[c].full ? &full_build : &reduced_build;
        int nbits = psk8_passes[c].nbits;
        int nsym = (nbits + 2) / 3;
        int8_t *y = malloc(2 * (size_t)nsym);
        int8_t *prior = malloc((size_t)nbits);
        int8_t *ext = malloc((size_t)nbits + 2);
        int8_t *want = malloc((size_t)nbits);
        srg_eq_stats_t stats;
        srg_isi_t isi;
        uint32_t sums[2];
        int first;

        psk8_inputs(build, psk8_passes[c].seed, nbits, 60, &isi, y, prior);
        for (first = 1; first >= 0; first--) {
            memset(ext, 99, (size_t)nbits + 2);
            srg_eq_pass_bits(build, &isi, 64, nbits, y, first ? NULL : prior, ext, &stats);
            psk8_ref_pass(build, &isi, 64, nbits, y, first ? NULL : prior, want);
            sprintf(what, "L %d N %d %s: LLRs that differ from the reference", build->isi_mem,
                    nbits, first ? "first pass" : "with a-priori");
            EXPECT_EQ(tally, count_differences(ext, want, nbits), 0, what);
            sprintf(what, "L %d N %d: pad positions written", build->isi_mem, nbits);
            EXPECT_EQ(tally, pads_written(ext, nbits, 3 * nsym), 0, what);
            sums[first] = checksum(ext, nbits);
        }
        printf("    L %d N %d S %d windows %d last %d: checksums 0x%08x 0x%08x, spreads %d %d"
               " gap %d\n", build->isi_mem, nbits, nsym, (nsym + 127) / 128,
               nsym - 128 * ((nsym - 1) / 128), sums[1], sums[0], stats.alpha_spread,
               stats.beta_spread, stats.candidate_gap);
        sprintf(what, "L %d N %d: first pass checksum", build->isi_mem, nbits);
        EXPECT_EQ(tally, sums[1], psk8_passes[c].sum_first, what);
        sprintf(what, "L %d N %d: later pass checksum", build->isi_mem, nbits);
        EXPECT_EQ(tally, sums[0], psk8_passes[c].sum_later, what);
        free(y);
        free(prior);
        free(ext);
        free(want);
    }
}

/* Send a codeword as 8PSK points of radius 32 through taps 0 to L+4 with noise */
static void transmit_psk8(const srg_build_t *build, const srg_code_t *code, const srg_isi_t *isi,
                          const uint8_t *word, uint32_t *rng, int noise, int8_t *y)
{
    static const int point_i[8] = {42, 17, -17, -42, -42, -17, 17, 42};
    static const int point_q[8] = {17, 42, 42, 17, -17, -42, -42, -17};
    int n = srg_code_n(code);
    int nsym = (n + 2) / 3;
    int mem = build->isi_mem;
    uint8_t *tx = calloc((size_t)n + 2, 1);
    int *u = malloc(sizeof(int) * (size_t)(nsym + mem + 5));
    int i;
    int k;

    for (i = 0; i < n; i++)
        tx[srg_ileave_pos(code, i)] = word[i];
    for (i = 0; i < mem + 5; i++)
        u[i] = rng_range(rng, 0, 7);

    /* Find the symbol of each label */
    for (i = 0; i < nsym; i++) {
        int label = tx[3 * i] | tx[3 * i + 1] << 1 | tx[3 * i + 2] << 2;

        for (k = 0; k < 8; k++)
            if (psk8_ref_label[k] == label)
                u[i + mem + 5] = k;
    }

    /* Samples are half the tap sum over points scaled by 32 */
    for (i = 0; i < nsym; i++) {
        long si = 0;
        long sq = 0;

        for (k = 0; k <= mem + 4; k++) {
            int sym = u[i + mem + 5 - k];
            int hi = k <= mem ? isi->hi[k] : isi->xi[k - mem - 1];
            int hq = k <= mem ? isi->hq[k] : isi->xq[k - mem - 1];

            si += (long)hi * point_i[sym] - (long)hq * point_q[sym];
            sq += (long)hi * point_q[sym] + (long)hq * point_i[sym];
        }
        for (k = 0; k < 2; k++) {
            long v = floor_div((k ? sq : si) + 32, 64);
            int d;

            for (d = 0; d < 4; d++)
                v += rng_range(rng, -noise, noise);
            y[2 * i + k] = (int8_t)(v > 127 ? 127 : (v < -128 ? -128 : v));
        }
    }
    free(tx);
    free(u);
}

/* Whole 8PSK frames through the outer loop, and the same frames through the DPI layer */
static void check_psk8_frame(tally_t *tally, const srg_build_t *build, const srg_code_t *code,
                             int noise, int outer, uint32_t seed, const char *known)
{
    int n = srg_code_n(code);
    int k = srg_code_k(code);
    int nsym = (n + 2) / 3;
    uint8_t *word = malloc((size_t)n);
    uint8_t *decisions = malloc((size_t)n);
    int8_t *y = malloc(2 * (size_t)nsym);
    uint32_t bits[512];
    srg_isi_t isi;
    srg_outcome_t outcome;
    uint32_t rng = seed;
    uint32_t lo;
    uint32_t hi;
    long long status;
    int sigma = noise_scale(noise);
    int bad = 0;
    int i;
    char what[128];

    random_codeword(code, &rng, word);
    strong_taps(&isi, build->isi_mem + 1);
    srg_isi_extra_from_words(&isi, 0x06f20814u, 0x0206fc0au);
    isi.modulation = SRG_MOD_8PSK;
    transmit_psk8(build, code, &isi, word, &rng, noise, y);
    srg_frame_decode_full(build, code, &isi, sigma, outer, 2, y, bits, decisions, &outcome);
    for (i = 0; i < n; i++)
        bad += decisions[i] != word[i];
    printf("    L %d N %d S %d noise %d: converged %d outer %d inner %d, %d bits differ\n",
           build->isi_mem, n, nsym, noise, outcome.converged, outcome.outer, outcome.inner, bad);

    /* A listed frame that misses is reported and does not fail the test */
    if (known && (bad || !outcome.converged)) {
        printf("    known issue, L %d N %d noise %d outer %d: %s\n", build->isi_mem, n, noise,
               outer, known);
    } else {
        sprintf(what, "L %d N %d noise %d: decided bits differ", build->isi_mem, n, noise);
        EXPECT_EQ(tally, bad, 0, what);
        sprintf(what, "L %d N %d noise %d: converged", build->isi_mem, n, noise);
        EXPECT_EQ(tally, outcome.converged, 1, what);
    }

    /* Run the frame through the DPI layer with the modulation set */
    lo = (uint32_t)(uint8_t)isi.hi[0] | (uint32_t)(uint8_t)isi.hq[0] << 8 |
         (uint32_t)(uint8_t)isi.hi[1] << 16 | (uint32_t)(uint8_t)isi.hq[1] << 24;
    hi = (uint32_t)(uint8_t)isi.hi[2] | (uint32_t)(uint8_t)isi.hq[2] << 8 |
         (uint32_t)(uint8_t)isi.hi[3] << 16 | (uint32_t)(uint8_t)isi.hq[3] << 24;
    srg_dpi_build(build->isi_mem, build->nmax);
    srg_dpi_frame_begin();
    srg_dpi_modulation(SRG_MOD_8PSK);
    srg_dpi_code_hdr((int)srg_code_hdr_word(code));
    for (i = 0; i < code->nent; i++)
        srg_dpi_code_ent(i, code->ent[i]);
    srg_dpi_taps((int)lo, (int)hi);
    srg_dpi_extra_taps((int)0x06f20814u, (int)0x0206fc0au);
    srg_dpi_desc((long long)sigma << 24 | (long long)(outer - 1) << 32 | 1LL << 36 | 0x5a);
    sprintf(what, "L %d N %d: DPI symbol count", build->isi_mem, n);
    EXPECT_EQ(tally, srg_dpi_frame_symbols(), nsym, what);
    for (i = 0; i < nsym; i++)
        srg_dpi_sample((uint8_t)y[2 * i] | (uint8_t)y[2 * i + 1] << 8);
    sprintf(what, "L %d N %d: DPI words", build->isi_mem, n);
    EXPECT_EQ(tally, srg_dpi_frame_run(), k / 32, what);
    status = srg_dpi_status();
    bad = 0;
    for (i = 0; i < k / 32; i++)
        bad += (uint32_t)srg_dpi_bits_word(i) != bits[i];
    for (i = 0; i < n; i++)
        bad += srg_dpi_decision(i) != decisions[i];
    sprintf(what, "L %d N %d: DPI results that differ", build->isi_mem, n);
    EXPECT_EQ(tally, bad, 0, what);
    sprintf(what, "L %d N %d: DPI status outer", build->isi_mem, n);
    EXPECT_EQ(tally, (status >> 20) & 0xf, outcome.outer, what);
    sprintf(what, "L %d N %d: DPI status converged", build->isi_mem, n);
    EXPECT_EQ(tally, (status >> 19) & 1, outcome.converged, what);

    /* A frame of N / 2 samples is refused in 8PSK */
    printf("    L %d N %d: an 8PSK frame of N / 2 samples, to be refused\n", build->isi_mem, n);
    fflush(stdout);
    srg_dpi_frame_begin();
    srg_dpi_modulation(SRG_MOD_8PSK);
    for (i = 0; i < n / 2; i++)
        srg_dpi_sample(0);
    sprintf(what, "L %d N %d: 8PSK frame with the QPSK sample count", build->isi_mem, n);
    EXPECT_EQ(tally, srg_dpi_frame_run(), -1, what);
    free(word);
    free(decisions);
    free(y);
}

static void test_psk8_frames(tally_t *tally)
{
    srg_code_t code;

    small_code(&code, 2, 1);
    check_psk8_frame(tally, &full_build, &code, 0, 2, 600u, NULL);
    check_psk8_frame(tally, &reduced_build, &code, 0, 2, 601u,
                     "the clean frame through taps 0 to 6 keeps 2 wrong bits after 2 outer "
                     "passes and converges in the third");
    check_psk8_frame(tally, &reduced_build, &code, 0, 6, 601u, NULL);
    four_layer_code(&code, 2, 0);
    check_psk8_frame(tally, &full_build, &code, 4, 4, 602u, NULL);
    check_psk8_frame(tally, &reduced_build, &code, 4, 4, 603u, NULL);
    four_layer_code(&code, 4, 2);
    check_psk8_frame(tally, &full_build, &code, 6, 6, 604u, NULL);
    check_psk8_frame(tally, &reduced_build, &code, 6, 6, 605u, NULL);
}

/* Scalar DPI references against the model and worked values */
static void test_psk8_dpi(tally_t *tally)
{
    static const int codes[][3] = {{15, 15, 15}, {31, 31, 15}, {0, 0, 0}, {20, 3, 27}};
    srg_isi_t isi;
    int32_t table[SRG_PSK8_CLASSES_MAX];
    uint16_t row[SRG_PSK8_BRANCHES_MAX];
    int32_t alpha[64];
    int32_t beta[64];
    int32_t alpha_next[64];
    int32_t beta_prev[64];
    int ext[3];
    int apriori[3];
    int ri;
    int rq;
    int si;
    int sq;
    int b;
    int c;
    int s;
    int bad;
    uint32_t rng = 700u;
    char what[128];

    srg_dpi_psk8_rot_tap(127, 127, 0, &ri, &rq);
    EXPECT_EQ(tally, ri * 1000 + rq, 166069, "DPI rotated tap 127+127j even");
    srg_dpi_psk8_rot_tap(0x80, 0x80, 1, &ri, &rq);
    EXPECT_EQ(tally, ri * 1000 + rq, -69167, "DPI rotated tap -128-128j odd");
    srg_dpi_psk8_soft(15, 15, 15, &si, &sq);
    EXPECT_EQ(tally, si * 100 + sq, 2109, "DPI soft symbol of codes 15 15 15");
    srg_dpi_psk8_soft(31, 31, 15, &si, &sq);
    EXPECT_EQ(tally, si * 100 + sq, -2109, "DPI soft symbol of codes 31 31 15");
    EXPECT_EQ(tally, srg_dpi_psk8_label(5), 7, "DPI label of symbol 5");

    for (c = 0; c < 2; c++) {
        const srg_build_t *build = c ? &reduced_build : &full_build;
        int states = srg_psk8_states(build);
        uint32_t lo = rng_next(&rng);
        uint32_t hi = rng_next(&rng);
        int sample = (int)(rng_next(&rng) & 0xffff);
        int code;

        srg_dpi_build(build->isi_mem, build->nmax);
        memset(&isi, 0, sizeof isi);
        srg_isi_from_words(&isi, lo, hi);
        srg_psk8_energy_table(build, &isi, 200, table);
        bad = 0;
        for (b = 0; b < states; b++)
            bad += srg_dpi_psk8_energy((int)lo, (int)hi, 200, b) != table[b];
        sprintf(what, "L %d: DPI energy entries that differ", build->isi_mem);
        EXPECT_EQ(tally, bad, 0, what);
        sprintf(what, "L %d: DPI energy class out of range", build->isi_mem);
        EXPECT_EQ(tally, srg_dpi_psk8_energy((int)lo, (int)hi, 200, states), -1, what);

        /* Compare correlation terms and branch metrics with the reference */
        for (code = 0; code < 4; code++) {
            psk8_ref_t ref;
            int yi = (int8_t)(sample & 0xff);
            int yq = (int8_t)(sample >> 8);

            psk8_ref_init(&ref, build, &isi, 200);
            for (s = 0; s < 3; s++)
                apriori[s] = srg_xc_expand(SRG_XC_FROM_DEC, codes[code][s]);
            bad = 0;
            for (b = 0; b < 8 * states; b++) {
                int u[3] = {b & 7, (b >> 3) & 7, (b >> 6) & 7};

                bad += srg_dpi_psk8_branch(sample, (int)lo, (int)hi, 200, codes[code][0],
                                           codes[code][1], codes[code][2], b) !=
                       psk8_ref_gamma(&ref, yi, yq, apriori, u);
            }
            for (b = 0; b < 8; b++)
                bad += srg_dpi_psk8_corr(isi.hi[1], isi.hq[1], 200, sample, b) !=
                       srg_psk8_corr(isi.hi[1], isi.hq[1], 200, yi, yq, b);
            sprintf(what, "L %d codes %d %d %d: DPI branch metrics that differ",
                    build->isi_mem, codes[code][0], codes[code][1], codes[code][2]);
            EXPECT_EQ(tally, bad, 0, what);
        }

        /* One step with random metrics against the recursion written out here */
        for (s = 0; s < states; s++) {
            alpha[s] = rng_range(&rng, 0, 1000);
            beta[s] = rng_range(&rng, 0, 1000);
            srg_dpi_psk8_step_metric(0, s, alpha[s]);
            srg_dpi_psk8_step_metric(1, s, beta[s]);
        }
        srg_dpi_psk8_step(sample, (int)lo, (int)hi, 200, 20, 3, 27);
        for (s = 0; s < 3; s++)
            apriori[s] = srg_xc_expand(SRG_XC_FROM_DEC, codes[3][s]);
        srg_psk8_branch_row(build, &isi, 200, table, (int8_t)(sample & 0xff),
                            (int8_t)(sample >> 8), apriori, row);
        srg_psk8_step(build, alpha, beta, row, apriori, alpha_next, beta_prev, ext);
        bad = 0;
        for (s = 0; s < states; s++) {
            int32_t fwd = -1;
            int32_t bwd = -1;
            int u;

            for (u = 0; u < 8; u++) {
                int32_t f = alpha[(s + states * u) >> 3] + row[s + states * u];
                int32_t g = row[8 * s + u] + beta[(8 * s + u) % states];

                fwd = fwd < 0 || f < fwd ? f : fwd;
                bwd = bwd < 0 || g < bwd ? g : bwd;
            }
            bad += alpha_next[s] != fwd || beta_prev[s] != bwd;
            bad += srg_dpi_psk8_step_result(0, s) != fwd;
            bad += srg_dpi_psk8_step_result(1, s) != bwd;
        }
        for (b = 0; b < 8 * states; b++)
            bad += srg_dpi_psk8_step_result(2, b) != row[b];
        for (s = 0; s < 3; s++) {
            long best[2] = {-1, -1};

            for (b = 0; b < 8 * states; b++) {
                long l = alpha[b >> 3] + row[b] + beta[b % states];
                long *slot = &best[(psk8_ref_label[b & 7] >> s) & 1];

                if (*slot < 0 || l < *slot)
                    *slot = l;
            }
            bad += ext[s] != psk8_ref_ext(best[1], best[0], apriori[s]);
        }
        for (s = 0; s < 3; s++) {
            bad += srg_dpi_psk8_step_result(3, s) != ext[s];
            bad += srg_dpi_psk8_step_result(4, s) != srg_xc_code(SRG_XC_FROM_EQ, ext[s]);
        }
        sprintf(what, "L %d: DPI step results that differ", build->isi_mem);
        EXPECT_EQ(tally, bad, 0, what);
    }
    srg_dpi_build(3, 16384);
}

int main(int argc, char **argv)
{
    tally_t tally;

    memset(&tally, 0, sizeof tally);
    tally.scratch = argc > 1 ? argv[1] : ".";
    tally.files = (const char *const *)(argv + 2);
    tally.nfiles = argc > 2 ? argc - 2 : 0;

    run_test(&tally, "interleaver", test_interleaver);
    run_test(&tally, "code_check", test_code_check);
    run_test(&tally, "minsum_two_layers", test_minsum_two_layers);
    run_test(&tally, "minsum_saturation", test_minsum_saturation);
    run_test(&tally, "minsum_shifts", test_minsum_shifts);
    run_test(&tally, "eq_memoryless", test_eq_memoryless);
    run_test(&tally, "eq_exhaustive", test_eq_exhaustive);
    run_test(&tally, "eq_signs", test_eq_signs);
    run_test(&tally, "eq_windows", test_eq_windows);
    run_test(&tally, "eq_in_place", test_eq_in_place);
    run_test(&tally, "eq_spread", test_eq_spread);
    run_test(&tally, "soft_values", test_soft_values);
    run_test(&tally, "cancel_rounding", test_cancel_rounding);
    run_test(&tally, "cancel_positions", test_cancel_positions);
    run_test(&tally, "cancel_random", test_cancel_random);
    run_test(&tally, "cancel_neutral", test_cancel_neutral);
    run_test(&tally, "cancel_pass", test_cancel_pass);
    run_test(&tally, "frame_zero", test_frame_zero);
    run_test(&tally, "decode_wrong_llrs", test_decode_wrong_llrs);
    run_test(&tally, "frame_random", test_frame_random);
    run_test(&tally, "xcode_rule", test_xcode_rule);
    run_test(&tally, "xcode_expand", test_xcode_expand);
    run_test(&tally, "xcode_full", test_xcode_full);
    run_test(&tally, "xcode_tables", test_xcode_tables);
    run_test(&tally, "xcode_stats", test_xcode_stats);
    run_test(&tally, "xcode_frames_full", test_xcode_frames_full);
    run_test(&tally, "xcode_frames_coded", test_xcode_frames_coded);
    run_test(&tally, "xcode_outer_loop", test_xcode_outer_loop);
    run_test(&tally, "xcode_soft_levels", test_xcode_soft_levels);
    run_test(&tally, "dpi", test_dpi);
    run_test(&tally, "pilot_sequence", test_pilot_sequence);
    run_test(&tally, "pilot_exact", test_pilot_exact);
    run_test(&tally, "pilot_rounding", test_pilot_rounding);
    run_test(&tally, "pilot_saturation", test_pilot_saturation);
    run_test(&tally, "pilot_other_sequences", test_pilot_other_sequences);
    run_test(&tally, "pilot_modes", test_pilot_modes);
    run_test(&tally, "dpi_pilot", test_dpi_pilot);
    run_test(&tally, "loaders", test_loaders);
    run_test(&tally, "case_files", test_case_files);
    run_test(&tally, "psk8_labels", test_psk8_labels);
    run_test(&tally, "psk8_rotate", test_psk8_rotate);
    run_test(&tally, "psk8_soft", test_psk8_soft);
    run_test(&tally, "psk8_symbols", test_psk8_symbols);
    run_test(&tally, "psk8_brute_force", test_psk8_brute_force);
    run_test(&tally, "psk8_windows", test_psk8_windows);
    run_test(&tally, "psk8_frames", test_psk8_frames);
    run_test(&tally, "psk8_dpi", test_psk8_dpi);

    printf("%d passed, %d failed\n", tally.passed, tally.failed);
    return tally.failed ? 1 : 0;
}
