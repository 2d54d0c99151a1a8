/* Srirangam-FTN reference model */

#ifndef SRG_MODEL_H
#define SRG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SRG_MODEL_NMAX      16384
#define SRG_MODEL_NENT_MAX  256
#define SRG_MODEL_LAYERS    16

/* Code profile, fields as in the CODE_HDR and CODE_ENT registers */
typedef struct {
    int zdiv;
    int nb;
    int mb;
    int ilv;
    int scale;
    int nent;
    uint16_t ent[SRG_MODEL_NENT_MAX];
} srg_code_t;

/* ISI profile, signed taps; extra taps xi, xq are taps L+1 to L+4.
   modulation is the MODULATION field of ISI_EST (SRG_MOD_QPSK or SRG_MOD_8PSK). */
typedef struct {
    int8_t hi[4];
    int8_t hq[4];
    int8_t xi[4];
    int8_t xq[4];
    int modulation;
} srg_isi_t;

#define SRG_MOD_QPSK  0
#define SRG_MOD_8PSK  1

/* Build size: isi_mem 3 and nmax 16384, or isi_mem 2 and nmax 2048 */
typedef struct {
    int isi_mem;
    int nmax;
} srg_build_t;

/* Decoded frame outcome, fields as in the status word */
typedef struct {
    int converged;
    int outer;
    int inner;
    int unsat;
} srg_outcome_t;

/* Header register word to and from the structure */
uint32_t srg_code_hdr_word(const srg_code_t *code);
void srg_code_from_hdr(srg_code_t *code, uint32_t hdr);

/* Profile checks: returns the CHECK_ERR bit mask, 0 when the profile is legal */
uint32_t srg_code_check(const srg_build_t *build, const srg_code_t *code);

/* Derived sizes */
int srg_code_n(const srg_code_t *code);
int srg_code_k(const srg_code_t *code);

/* Interleaver: transmitted position of codeword bit i */
int srg_ileave_pos(const srg_code_t *code, int i);

/* One QPSK equalizer pass, whatever the profile's modulation.
   y holds 2*nsym samples, I then Q of each symbol.
   apriori and ext hold 2*nsym LLRs in transmitted order; apriori may be NULL (all zero). */
void srg_eq_pass(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                 int nsym, const int8_t *y, const int8_t *apriori, int8_t *ext);

/* Decoder state of one frame (check messages and edge signs persist across passes) */
typedef struct srg_dec srg_dec_t;

srg_dec_t *srg_dec_new(const srg_code_t *code);
void srg_dec_free(srg_dec_t *dec);

/* One decoder pass on channel LLRs lambda (codeword order).
   Returns 1 when the frame stopped in this pass, with *stop_iter set (1 to iters).
   Writes the decisions of the stopping iteration, or of the last iteration, to decisions (N bytes, 0 or 1),
   and the extrinsic LLRs (codeword order) to ext when the frame did not stop.
   *unsat is the number of unsatisfied checks of those decisions. */
int srg_dec_pass(srg_dec_t *dec, const int8_t *lambda, int first_pass, int iters,
                 int *stop_iter, int8_t *ext, uint8_t *decisions, int *unsat);

/* Whole frame through the outer loop. bits receives K/32 words. */
void srg_frame_decode(const srg_build_t *build, const srg_code_t *code, const srg_isi_t *isi,
                      int sigma, int outer_max, int inner, const int8_t *y,
                      uint32_t *bits, srg_outcome_t *outcome);

/* CHECK_ERR bit positions */
#define SRG_CHK_ZDIV        0
#define SRG_CHK_NB          1
#define SRG_CHK_MB          2
#define SRG_CHK_NMAX        3
#define SRG_CHK_NENT        4
#define SRG_CHK_ILV         5
#define SRG_CHK_SCALE       6
#define SRG_CHK_COL         7
#define SRG_CHK_SHIFT       8
#define SRG_CHK_ROW_DEG     9
#define SRG_CHK_LAYERS      10
#define SRG_CHK_REPEAT      11
#define SRG_CHK_UNUSED      12

/* Entry word fields */
int srg_ent_col(uint16_t ent);
int srg_ent_shift(uint16_t ent);
int srg_ent_last(uint16_t ent);

/* ISI profile from the ISI_TAPS_LO and ISI_TAPS_HI words; clears the extra taps and
   selects QPSK */
void srg_isi_from_words(srg_isi_t *isi, uint32_t lo, uint32_t hi);

/* Extra taps from the ISI_EXTRA_LO and ISI_EXTRA_HI words */
void srg_isi_extra_from_words(srg_isi_t *isi, uint32_t lo, uint32_t hi);

/* Soft value of a bit in sixteenths, from its a-priori LLR (-31 to 31) */
int srg_soft_value(int llr);

/* Cancelled samples y_out (2*nsym, I then Q) from y and the a-priori LLRs of the pass.
   apriori may be NULL (all zero), which copies y. */
void srg_cancel(const srg_build_t *build, const srg_isi_t *isi, int nsym, const int8_t *y,
                const int8_t *apriori, int8_t *y_out);

/* Exchange codes: a sign bit over a 4-bit magnitude index. The equalizer's extrinsic
   LLRs are stored with table lambda_E, the decoder's with lambda_D. */
#ifndef SRG_XCODE_IDX_W
#define SRG_XCODE_IDX_W   4
#endif
#define SRG_XCODE_LEVELS  (1 << SRG_XCODE_IDX_W)
#define SRG_XCODE_SIGN    SRG_XCODE_LEVELS
#define SRG_XC_FROM_EQ    0
#define SRG_XC_FROM_DEC   1
#define SRG_XC_LLR_MAX    31

/* Table in force and table of the specification of a direction */
const int *srg_xc_table(int direction);
const int *srg_xc_spec_table(int direction);

/* Code of a value (-31 to 31) and value of a code */
int srg_xc_code(int direction, int value);
int srg_xc_expand(int direction, int code);

/* Value read back after an exchange write of value */
int srg_xc_store(int direction, int value);

/* Coded exchange writes of one direction since the last clear: values on the tie
   between levels q - 1 and q (ties[q], q = 1 to LEVELS - 1), values of magnitude 31
   and each code written. Writes with 6-bit storage are not counted. Two levels whose
   sum is odd have no integer value halfway between them, so their count stays 0. */
typedef struct {
    long ties[SRG_XCODE_LEVELS];
    long saturated;
    long codes[2 * SRG_XCODE_LEVELS];
} srg_xc_stats_t;

const srg_xc_stats_t *srg_xc_stats(int direction);
void srg_xc_stats_clear(void);

/* Keep the 6-bit values in the exchange (1) or code them (0, the default).
   The accuracy run uses 6-bit storage to measure the cost of compression. */
void srg_xc_set_full(int full);

/* Replace both tables, for choosing tables in short runs; -1 when a table is
   not zero first, rising and at most 31 */
int srg_xc_set_tables(const int e[SRG_XCODE_LEVELS], const int d[SRG_XCODE_LEVELS]);

/* Case files (dv/tests/cases): 0 on success, -1 with a message on stderr */
int srg_code_load_file(const char *path, srg_code_t *code);
int srg_isi_load_file(const char *path, srg_isi_t *isi);

/* State metric extremes seen in one equalizer pass, warm-ups included */
typedef struct {
    int alpha_spread;
    int beta_spread;
    int candidate_gap;
} srg_eq_stats_t;

/* Equalizer pass as srg_eq_pass, also filling stats (may be NULL).
   The pass aborts the program when a spread exceeds isi_mem x 511 or a candidate gap
   exceeds (isi_mem + 1) x 511. */
void srg_eq_pass_stats(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                       int nsym, const int8_t *y, const int8_t *apriori, int8_t *ext,
                       srg_eq_stats_t *stats);

/* Whole frame as srg_frame_decode, also writing the final decisions (N bytes, may be NULL) */
void srg_frame_decode_full(const srg_build_t *build, const srg_code_t *code,
                           const srg_isi_t *isi, int sigma, int outer_max, int inner,
                           const int8_t *y, uint32_t *bits, uint8_t *decisions,
                           srg_outcome_t *outcome);

/* Symbols of a frame of nbits coded bits: nbits / 2 for QPSK, ceil(nbits / 3) for 8PSK */
int srg_frame_symbols(const srg_isi_t *isi, int nbits);

/* Equalizer pass of either modulation over a frame of nbits coded bits.
   y holds the srg_frame_symbols samples, apriori (may be NULL, all zero) and ext hold
   nbits LLRs in transmitted order. In 8PSK the pad bits past nbits read as +31 and
   are never written. stats may be NULL. */
void srg_eq_pass_bits(const srg_build_t *build, const srg_isi_t *isi, int sigma, int nbits,
                      const int8_t *y, const int8_t *apriori, int8_t *ext,
                      srg_eq_stats_t *stats);

/* 8PSK: symbol k lies at angle pi/8 + k pi/4 and carries label b0 + 2 b1 + 4 b2 */
#define SRG_PSK8_POINTS     8
#define SRG_PSK8_PAD_LLR    31
#define SRG_PSK8_BRANCHES_MAX 512
#define SRG_PSK8_CLASSES_MAX  64
#define SRG_PSK8_STATES_MAX   64

int srg_psk8_label(int k);

/* Trellis memory L - 1, states 8^(L-1) and branches 8^L of a build */
int srg_psk8_mem(const srg_build_t *build);
int srg_psk8_states(const srg_build_t *build);
int srg_psk8_branches(const srg_build_t *build);

/* Tap turned for the points of even (odd 0) or odd (odd 1) k, 9-bit result */
void srg_psk8_rotate(int tap_i, int tap_q, int odd, int *rot_i, int *rot_q);

/* Correlation term t_k(u) of the sample y with the rotated taps of tap k */
int32_t srg_psk8_corr(int tap_i, int tap_q, int sigma, int yi, int yq, int u);

/* Energy class of branch b (u_0 in the low bits) and the table of 8^(L-1) classes */
int srg_psk8_class(const srg_build_t *build, int branch);
void srg_psk8_energy_table(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                           int32_t *table);

/* Branch metrics gamma of one symbol for every branch b = u_0 + 8 u_1 (+ 64 u_2),
   from the cancelled sample, the energy table and the a-priori LLRs a[0..2] */
void srg_psk8_branch_row(const srg_build_t *build, const srg_isi_t *isi, int sigma,
                         const int32_t *energy, int yi, int yq, const int *apriori,
                         uint16_t *row);

/* Soft symbol in sixteenths of the three a-priori LLRs of a symbol */
void srg_psk8_soft(int llr0, int llr1, int llr2, int *soft_i, int *soft_q);

/* Cancellation of taps L to L+4 with the 8PSK soft symbols. apriori holds 3 * nsym
   LLRs (pads included) or is NULL (all zero). */
void srg_psk8_cancel(const srg_build_t *build, const srg_isi_t *isi, int nsym,
                     const int8_t *y, const int8_t *apriori, int8_t *y_out);

/* One 8PSK step with plain integer metrics: alpha_{n-1} and beta_n in, gamma_n of every
   branch and the a-priori LLRs of the symbol; alpha_n, beta_{n-1} and the three
   extrinsic LLRs out */
void srg_psk8_step(const srg_build_t *build, const int32_t *alpha_prev, const int32_t *beta_next,
                   const uint16_t *gamma, const int *apriori, int32_t *alpha_next,
                   int32_t *beta_prev, int *ext);

/* Pilot preamble and tap estimation */
#define SRG_PILOT_SEQ_RESET  0x78CCB400u
#define SRG_PILOT_PREFIX     8
#define SRG_PILOT_PERIOD     16
#define SRG_PILOT_MAX        (SRG_PILOT_PREFIX + SRG_PILOT_PERIOD * 8)
#define SRG_EST_TAPS_MAX     8

/* ISI_EST register fields and modes */
#define SRG_EST_MODE(ctrl)     ((int)((ctrl) & 3u))
#define SRG_EST_PERIODS(ctrl)  ((int)(((ctrl) >> 4) & 3u))
#define SRG_EST_OFF          0
#define SRG_EST_PUBLISH      1
#define SRG_EST_MAIN         2
#define SRG_EST_ALL          3

/* Estimate registers, in the order of their offsets */
#define SRG_EST_WORD_TAPS_LO   0
#define SRG_EST_WORD_TAPS_HI   1
#define SRG_EST_WORD_EXTRA_LO  2
#define SRG_EST_WORD_EXTRA_HI  3
#define SRG_EST_WORD_INFO      4
#define SRG_EST_WORDS          5
#define SRG_EST_INFO_SAT       16

/* Tap estimate of one preamble: taps 0 to L+4 in channel order (taps = L + 5),
   the correlations they were rounded from, and the limit flag */
typedef struct {
    int taps;
    int32_t ci[SRG_EST_TAPS_MAX];
    int32_t cq[SRG_EST_TAPS_MAX];
    int8_t hi[SRG_EST_TAPS_MAX];
    int8_t hq[SRG_EST_TAPS_MAX];
    int sat;
} srg_est_t;

/* Preamble length P of an ISI_EST value, 0 when ESTIMATE is 0 */
int srg_pilot_len(uint32_t est_ctrl);

/* Symbol index u of preamble symbol i for a PILOT_SEQ value */
int srg_pilot_symbol(uint32_t seq, int i);

/* Estimate from the P = srg_pilot_len(est_ctrl) preamble samples y (I then Q of each);
   ESTIMATE itself is not looked at, so mode 0 with PERIODS set also gives an estimate */
void srg_estimate(const srg_build_t *build, uint32_t est_ctrl, uint32_t seq, const int8_t *y,
                  srg_est_t *est);

/* EST_TAPS_LO, EST_TAPS_HI, EST_EXTRA_LO, EST_EXTRA_HI and EST_INFO of an estimate */
void srg_est_words(const srg_build_t *build, const srg_est_t *est, int tag,
                   uint32_t words[SRG_EST_WORDS]);

/* Taps of a frame in mode 0 to 3: mode 2 replaces taps 0 to L, mode 3 also the extra taps */
void srg_est_apply(const srg_build_t *build, const srg_est_t *est, int mode, srg_isi_t *isi);

/* Whole frame whose samples y start with the preamble of est_ctrl (P + S samples).
   Writes the estimate to est (may be NULL) and returns 1 when the frame has a preamble.
   A frame in mode 0 decodes exactly as srg_frame_decode_full. */
int srg_frame_decode_pilot(const srg_build_t *build, const srg_code_t *code,
                           const srg_isi_t *isi, uint32_t est_ctrl, uint32_t seq, int sigma,
                           int outer_max, int inner, const int8_t *y, uint32_t *bits,
                           uint8_t *decisions, srg_outcome_t *outcome, srg_est_t *est);

#ifdef __cplusplus
}
#endif

#endif
