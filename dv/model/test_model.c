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
void srg_dpi_desc(long long desc);
void srg_dpi_sample(int iq);
int srg_dpi_frame_run(void);
int srg_dpi_bits_word(int index);
long long srg_dpi_status(void);
int srg_dpi_decision(int index);
int srg_dpi_code_check(void);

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
    run_test(&tally, "frame_zero", test_frame_zero);
    run_test(&tally, "decode_wrong_llrs", test_decode_wrong_llrs);
    run_test(&tally, "frame_random", test_frame_random);
    run_test(&tally, "dpi", test_dpi);
    run_test(&tally, "loaders", test_loaders);
    run_test(&tally, "case_files", test_case_files);

    printf("%d passed, %d failed\n", tally.passed, tally.failed);
    return tally.failed ? 1 : 0;
}
