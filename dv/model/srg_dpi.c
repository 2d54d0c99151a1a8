/* Reference model DPI layer */

#include <stdio.h>
#include <string.h>

#include "srg_model.h"

typedef struct {
    srg_build_t build;
    srg_code_t code;
    uint32_t taps_lo;
    uint32_t taps_hi;
    uint32_t extra_lo;
    uint32_t extra_hi;
    uint64_t desc;
    uint32_t est_ctrl;
    uint32_t seq;
    int est_valid;
    uint32_t est_words[SRG_EST_WORDS];
    int nsamples;
    int8_t y[SRG_MODEL_NMAX + 2 * SRG_PILOT_MAX];
    int words;
    uint32_t bits[SRG_MODEL_NMAX / 32];
    uint8_t decisions[SRG_MODEL_NMAX];
    uint64_t status;
} dpi_state_t;

/* The simulator calls these functions one at a time, so one state serves the testbench */
static dpi_state_t state;

/* Verilator compiles this file as C++, so the imports need C linkage there */
#ifdef __cplusplus
extern "C" {
#endif

/* Use the full build until the testbench names one */
static const srg_build_t *current_build(void)
{
    if (state.build.isi_mem == 0) {
        state.build.isi_mem = 3;
        state.build.nmax = SRG_MODEL_NMAX;
    }
    return &state.build;
}

void srg_dpi_build(int isi_mem, int nmax)
{
    if ((isi_mem != 2 && isi_mem != 3) || nmax <= 0 || nmax > SRG_MODEL_NMAX) {
        fprintf(stderr, "srg_dpi: build isi_mem %d nmax %d is not supported\n", isi_mem, nmax);
        return;
    }
    state.build.isi_mem = isi_mem;
    state.build.nmax = nmax;
}

void srg_dpi_frame_begin(void)
{
    state.nsamples = 0;
    state.words = 0;
    state.status = 0;
    state.extra_lo = 0;
    state.extra_hi = 0;
    state.est_ctrl = 0;
    state.seq = SRG_PILOT_SEQ_RESET;
    state.est_valid = 0;
    memset(state.est_words, 0, sizeof state.est_words);
    memset(state.bits, 0, sizeof state.bits);
    memset(state.decisions, 0, sizeof state.decisions);
}

void srg_dpi_code_hdr(int hdr)
{
    srg_code_from_hdr(&state.code, (uint32_t)hdr);
}

void srg_dpi_code_ent(int index, int ent)
{
    if (index < 0 || index >= SRG_MODEL_NENT_MAX) {
        fprintf(stderr, "srg_dpi: entry index %d out of range\n", index);
        return;
    }
    state.code.ent[index] = (uint16_t)((uint32_t)ent & 0x7fffu);
}

void srg_dpi_taps(int lo, int hi)
{
    state.taps_lo = (uint32_t)lo;
    state.taps_hi = (uint32_t)hi;
}

void srg_dpi_extra_taps(int lo, int hi)
{
    state.extra_lo = (uint32_t)lo;
    state.extra_hi = (uint32_t)hi;
}

void srg_dpi_desc(long long desc)
{
    state.desc = (uint64_t)desc;
}

/* Bits of ISI_EST other than ESTIMATE and PERIODS read as zero */
void srg_dpi_est_ctrl(int est_ctrl, int seq)
{
    state.est_ctrl = (uint32_t)est_ctrl & 0x33u;
    state.seq = (uint32_t)seq;
}

void srg_dpi_sample(int iq)
{
    if (state.nsamples >= SRG_MODEL_NMAX / 2 + SRG_PILOT_MAX) {
        fprintf(stderr, "srg_dpi: more than %d samples in a frame\n",
                SRG_MODEL_NMAX / 2 + SRG_PILOT_MAX);
        state.nsamples++;
        return;
    }
    state.y[2 * state.nsamples] = (int8_t)(uint8_t)(iq & 0xff);
    state.y[2 * state.nsamples + 1] = (int8_t)(uint8_t)((iq >> 8) & 0xff);
    state.nsamples++;
}

/* Estimate of the frame's preamble and its register words */
static void take_estimate(const srg_est_t *est)
{
    srg_est_words(current_build(), est, (int)(state.desc & 0xffffu), state.est_words);
    state.est_valid = 1;
}

int srg_dpi_estimate(void)
{
    int len = srg_pilot_len(state.est_ctrl);
    srg_est_t est;

    state.est_valid = 0;
    if (len == 0 || state.nsamples < len)
        return 0;
    srg_estimate(current_build(), state.est_ctrl, state.seq, state.y, &est);
    take_estimate(&est);
    return 1;
}

int srg_dpi_est_word(int index)
{
    if (!state.est_valid) {
        fprintf(stderr, "srg_dpi: estimate word %d read with no estimate\n", index);
        return 0;
    }
    if (index < 0 || index >= SRG_EST_WORDS) {
        fprintf(stderr, "srg_dpi: estimate word %d out of range\n", index);
        return 0;
    }
    return (int)state.est_words[index];
}

int srg_dpi_frame_run(void)
{
    srg_isi_t isi;
    srg_outcome_t outcome;
    srg_est_t est;
    int len = srg_pilot_len(state.est_ctrl);
    uint32_t check = srg_code_check(current_build(), &state.code);
    int sigma = (int)((state.desc >> 24) & 0xff);
    int outer_max = (int)((state.desc >> 32) & 0x7) + 1;
    int inner = (int)((state.desc >> 36) & 0x3) + 1;
    int n;

    /* Refuse frames that the block would reject */
    if (check != 0) {
        fprintf(stderr, "srg_dpi: code profile fails check 0x%04x\n", (unsigned)check);
        return -1;
    }
    n = srg_code_n(&state.code);
    if (state.nsamples != len + n / 2) {
        fprintf(stderr, "srg_dpi: frame has %d samples, the code and preamble need %d\n",
                state.nsamples, len + n / 2);
        return -1;
    }

    /* Decode the data samples with the taps of the estimation mode */
    srg_isi_from_words(&isi, state.taps_lo, state.taps_hi);
    srg_isi_extra_from_words(&isi, state.extra_lo, state.extra_hi);
    if (srg_frame_decode_pilot(current_build(), &state.code, &isi, state.est_ctrl, state.seq,
                               sigma, outer_max, inner, state.y, state.bits, state.decisions,
                               &outcome, &est))
        take_estimate(&est);
    state.words = srg_code_k(&state.code) / 32;

    /* Assemble the status word */
    state.status = state.desc & 0xffffu;
    state.status |= (uint64_t)(outcome.converged & 1) << 19;
    state.status |= (uint64_t)(outcome.outer & 0xf) << 20;
    state.status |= (uint64_t)(outcome.inner & 0x7) << 24;
    state.status |= (uint64_t)(outcome.unsat & 0x1fff) << 32;
    return state.words;
}

int srg_dpi_bits_word(int index)
{
    if (index < 0 || index >= state.words) {
        fprintf(stderr, "srg_dpi: bits word %d out of range\n", index);
        return 0;
    }
    return (int)state.bits[index];
}

long long srg_dpi_status(void)
{
    return (long long)state.status;
}

int srg_dpi_decision(int index)
{
    if (index < 0 || index >= SRG_MODEL_NMAX) {
        fprintf(stderr, "srg_dpi: decision index %d out of range\n", index);
        return 0;
    }
    return state.decisions[index];
}

int srg_dpi_code_check(void)
{
    return (int)srg_code_check(current_build(), &state.code);
}

/* Exchange code counts; -1 with a message for an argument out of range */
void srg_dpi_xc_clear(void)
{
    srg_xc_stats_clear();
}

static int xc_direction_ok(int direction)
{
    if (direction != SRG_XC_FROM_EQ && direction != SRG_XC_FROM_DEC) {
        fprintf(stderr, "srg_dpi: exchange direction %d out of range\n", direction);
        return 0;
    }
    return 1;
}

static int xc_count(long count)
{
    return count > 0x7fffffffL ? 0x7fffffff : (int)count;
}

int srg_dpi_xc_tie(int direction, int q)
{
    if (!xc_direction_ok(direction))
        return -1;
    if (q < 1 || q >= SRG_XCODE_LEVELS) {
        fprintf(stderr, "srg_dpi: tie above level %d out of range\n", q);
        return -1;
    }
    return xc_count(srg_xc_stats(direction)->ties[q]);
}

int srg_dpi_xc_saturated(int direction)
{
    if (!xc_direction_ok(direction))
        return -1;
    return xc_count(srg_xc_stats(direction)->saturated);
}

int srg_dpi_xc_code_count(int direction, int code)
{
    if (!xc_direction_ok(direction))
        return -1;
    if (code < 0 || code >= 2 * SRG_XCODE_LEVELS) {
        fprintf(stderr, "srg_dpi: exchange code %d out of range\n", code);
        return -1;
    }
    return xc_count(srg_xc_stats(direction)->codes[code]);
}

#ifdef __cplusplus
}
#endif
