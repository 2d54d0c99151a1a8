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
    int modulation;
    int est_valid;
    uint32_t est_words[SRG_EST_WORDS];
    int nsamples;
    int8_t y[SRG_MODEL_NMAX + 2 * SRG_PILOT_MAX];
    int words;
    uint32_t bits[SRG_MODEL_NMAX / 32];
    uint8_t decisions[SRG_MODEL_NMAX];
    uint64_t status;
    int32_t step_alpha[SRG_PSK8_STATES_MAX];
    int32_t step_beta[SRG_PSK8_STATES_MAX];
    int32_t step_alpha_next[SRG_PSK8_STATES_MAX];
    int32_t step_beta_prev[SRG_PSK8_STATES_MAX];
    uint16_t step_gamma[SRG_PSK8_BRANCHES_MAX];
    int step_ext[3];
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
    state.modulation = SRG_MOD_QPSK;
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

/* Bits of ISI_EST other than ESTIMATE and PERIODS read as zero; MODULATION comes
   through srg_dpi_modulation */
void srg_dpi_est_ctrl(int est_ctrl, int seq)
{
    state.est_ctrl = (uint32_t)est_ctrl & 0x33u;
    state.seq = (uint32_t)seq;
}

/* MODULATION of the frame's profile; srg_dpi_frame_begin selects QPSK */
void srg_dpi_modulation(int modulation)
{
    if (modulation != SRG_MOD_QPSK && modulation != SRG_MOD_8PSK) {
        fprintf(stderr, "srg_dpi: modulation %d is not 0 (QPSK) or 1 (8PSK)\n", modulation);
        return;
    }
    state.modulation = modulation;
}

/* Data samples of the frame: N / 2, or ceil(N / 3) in 8PSK */
int srg_dpi_frame_symbols(void)
{
    srg_isi_t isi;

    memset(&isi, 0, sizeof isi);
    isi.modulation = state.modulation;
    return srg_frame_symbols(&isi, srg_code_n(&state.code));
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
    n = srg_dpi_frame_symbols();
    if (state.nsamples != len + n) {
        fprintf(stderr, "srg_dpi: frame has %d samples, the code and preamble need %d\n",
                state.nsamples, len + n);
        return -1;
    }

    /* Decode the data samples with the taps of the estimation mode */
    srg_isi_from_words(&isi, state.taps_lo, state.taps_hi);
    srg_isi_extra_from_words(&isi, state.extra_lo, state.extra_hi);
    isi.modulation = state.modulation;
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

/* 8PSK references for unit tests; taps come as ISI_TAPS_LO and ISI_TAPS_HI words,
   samples as Q in bits 15:8 over I in bits 7:0 and a-priori values as exchange codes
   expanded with LAMBDA_D */
int srg_dpi_psk8_label(int k)
{
    return srg_psk8_label(k);
}

void srg_dpi_psk8_rot_tap(int tap_i, int tap_q, int odd, int *rot_i, int *rot_q)
{
    srg_psk8_rotate((int8_t)(uint8_t)(tap_i & 0xff), (int8_t)(uint8_t)(tap_q & 0xff), odd & 1,
                    rot_i, rot_q);
}

int srg_dpi_psk8_corr(int tap_i, int tap_q, int sigma, int sample, int symbol)
{
    return (int)srg_psk8_corr((int8_t)(uint8_t)(tap_i & 0xff), (int8_t)(uint8_t)(tap_q & 0xff),
                              sigma & 0xff, (int8_t)(uint8_t)(sample & 0xff),
                              (int8_t)(uint8_t)((sample >> 8) & 0xff), symbol & 7);
}

static void psk8_taps(int taps_lo, int taps_hi, srg_isi_t *isi)
{
    memset(isi, 0, sizeof *isi);
    srg_isi_from_words(isi, (uint32_t)taps_lo, (uint32_t)taps_hi);
    isi->modulation = SRG_MOD_8PSK;
}

int srg_dpi_psk8_energy(int taps_lo, int taps_hi, int sigma, int energy_class)
{
    srg_isi_t isi;
    int32_t table[SRG_PSK8_CLASSES_MAX];

    if (energy_class < 0 || energy_class >= srg_psk8_states(current_build())) {
        fprintf(stderr, "srg_dpi: energy class %d out of range\n", energy_class);
        return -1;
    }
    psk8_taps(taps_lo, taps_hi, &isi);
    srg_psk8_energy_table(current_build(), &isi, sigma & 0xff, table);
    return (int)table[energy_class];
}

static void psk8_row(int sample, int taps_lo, int taps_hi, int sigma, const int *apriori,
                     uint16_t *row)
{
    srg_isi_t isi;
    int32_t table[SRG_PSK8_CLASSES_MAX];

    psk8_taps(taps_lo, taps_hi, &isi);
    srg_psk8_energy_table(current_build(), &isi, sigma & 0xff, table);
    srg_psk8_branch_row(current_build(), &isi, sigma & 0xff, table,
                        (int8_t)(uint8_t)(sample & 0xff), (int8_t)(uint8_t)((sample >> 8) & 0xff),
                        apriori, row);
}

static void psk8_codes(int code0, int code1, int code2, int *apriori)
{
    apriori[0] = srg_xc_expand(SRG_XC_FROM_DEC, code0 & (2 * SRG_XCODE_LEVELS - 1));
    apriori[1] = srg_xc_expand(SRG_XC_FROM_DEC, code1 & (2 * SRG_XCODE_LEVELS - 1));
    apriori[2] = srg_xc_expand(SRG_XC_FROM_DEC, code2 & (2 * SRG_XCODE_LEVELS - 1));
}

/* Branch b = u_0 + 8 u_1 (+ 64 u_2) of the cancelled sample */
int srg_dpi_psk8_branch(int sample, int taps_lo, int taps_hi, int sigma, int code0, int code1,
                        int code2, int branch)
{
    uint16_t row[SRG_PSK8_BRANCHES_MAX];
    int apriori[3];

    if (branch < 0 || branch >= srg_psk8_branches(current_build())) {
        fprintf(stderr, "srg_dpi: branch %d out of range\n", branch);
        return -1;
    }
    psk8_codes(code0, code1, code2, apriori);
    psk8_row(sample, taps_lo, taps_hi, sigma, apriori, row);
    return row[branch];
}

void srg_dpi_psk8_soft(int code0, int code1, int code2, int *soft_i, int *soft_q)
{
    int apriori[3];

    psk8_codes(code0, code1, code2, apriori);
    srg_psk8_soft(apriori[0], apriori[1], apriori[2], soft_i, soft_q);
}

/* Metrics of one step: which 0 loads alpha_{n-1}, which 1 loads beta_n */
void srg_dpi_psk8_step_metric(int which, int state_index, int value)
{
    if (state_index < 0 || state_index >= srg_psk8_states(current_build()) ||
        (which != 0 && which != 1)) {
        fprintf(stderr, "srg_dpi: step metric %d of state %d out of range\n", which,
                state_index);
        return;
    }
    if (which == 0)
        state.step_alpha[state_index] = value;
    else
        state.step_beta[state_index] = value;
}

/* Step over one symbol with the loaded metrics; read back with srg_dpi_psk8_step_result */
void srg_dpi_psk8_step(int sample, int taps_lo, int taps_hi, int sigma, int code0, int code1,
                       int code2)
{
    int apriori[3];

    psk8_codes(code0, code1, code2, apriori);
    psk8_row(sample, taps_lo, taps_hi, sigma, apriori, state.step_gamma);
    srg_psk8_step(current_build(), state.step_alpha, state.step_beta, state.step_gamma, apriori,
                  state.step_alpha_next, state.step_beta_prev, state.step_ext);
}

/* which 0 alpha_n of a state, 1 beta_{n-1} of a state, 2 gamma of a branch,
   3 extrinsic LLR of bit 0 to 2, 4 its LAMBDA_E code */
int srg_dpi_psk8_step_result(int which, int index)
{
    int states = srg_psk8_states(current_build());

    if (which == 0 && index >= 0 && index < states)
        return (int)state.step_alpha_next[index];
    if (which == 1 && index >= 0 && index < states)
        return (int)state.step_beta_prev[index];
    if (which == 2 && index >= 0 && index < 8 * states)
        return state.step_gamma[index];
    if (which == 3 && index >= 0 && index < 3)
        return state.step_ext[index];
    if (which == 4 && index >= 0 && index < 3)
        return srg_xc_code(SRG_XC_FROM_EQ, state.step_ext[index]);
    fprintf(stderr, "srg_dpi: step result %d index %d out of range\n", which, index);
    return -1;
}

#ifdef __cplusplus
}
#endif
