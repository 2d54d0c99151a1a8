/* Srirangam-FTN register map */

#ifndef SRG_REGS_H
#define SRG_REGS_H

#include <stdint.h>

/* Register offsets, bytes from the APB base */
#define SRG_REG_ID              0x000u
#define SRG_REG_CTRL            0x004u
#define SRG_REG_STATUS          0x008u
#define SRG_REG_IRQ_STATUS      0x00Cu
#define SRG_REG_IRQ_ENABLE      0x010u
#define SRG_REG_PROF_VALID      0x014u
#define SRG_REG_CHECK_ERR       0x018u
#define SRG_REG_CNT_ADMITTED    0x020u
#define SRG_REG_CNT_DECODED     0x024u
#define SRG_REG_CNT_CONVERGED   0x028u
#define SRG_REG_CNT_REJECTED    0x02Cu
#define SRG_REG_CNT_ABORTED     0x030u
#define SRG_REG_CNT_ITERS       0x034u
#define SRG_REG_CODE_HDR(p)     (0x040u + 0x4u * (uint32_t)(p))
#define SRG_REG_ISI_TAPS_LO(q)  (0x060u + 0x8u * (uint32_t)(q))
#define SRG_REG_ISI_TAPS_HI(q)  (0x064u + 0x8u * (uint32_t)(q))
#define SRG_REG_ISI_EXTRA_LO(q) (0x080u + 0x8u * (uint32_t)(q))
#define SRG_REG_ISI_EXTRA_HI(q) (0x084u + 0x8u * (uint32_t)(q))
#define SRG_REG_ISI_EST(q)      (0x0A0u + 0x4u * (uint32_t)(q))
#define SRG_REG_PILOT_SEQ       0x0B0u
#define SRG_REG_EST_TAPS_LO     0x0C0u
#define SRG_REG_EST_TAPS_HI     0x0C4u
#define SRG_REG_EST_EXTRA_LO    0x0C8u
#define SRG_REG_EST_EXTRA_HI    0x0CCu
#define SRG_REG_EST_INFO        0x0D0u
#define SRG_REG_EST_COUNT       0x0D4u
#define SRG_REG_CODE_ENT(p, e)  (0x400u + 0x400u * (uint32_t)(p) + 0x4u * (uint32_t)(e))

/* Profile counts and limits */
#define SRG_CODE_PROFILES       4u
#define SRG_ISI_PROFILES        4u
#define SRG_CODE_ENTRIES        256u
#define SRG_EXTRA_TAPS          4u
#define SRG_VALIDATE_CYCLES     300u

/* ID */
#define SRG_ID_VALUE            0x53524701u

/* CTRL */
#define SRG_CTRL_ENABLE_SHIFT   0u
#define SRG_CTRL_ENABLE_MASK    0x00000001u
#define SRG_CTRL_ABORT_SHIFT    1u
#define SRG_CTRL_ABORT_MASK     0x00000002u
#define SRG_CTRL_FLUSH_SHIFT    2u
#define SRG_CTRL_FLUSH_MASK     0x00000004u

/* STATUS */
#define SRG_STATUS_IDLE_SHIFT   0u
#define SRG_STATUS_IDLE_MASK    0x00000001u
#define SRG_STATUS_SLOTS_SHIFT  4u
#define SRG_STATUS_SLOTS_MASK   0x00000070u

/* IRQ_STATUS and IRQ_ENABLE */
#define SRG_IRQ_FRAME_DONE_SHIFT 0u
#define SRG_IRQ_FRAME_DONE_MASK  0x00000001u
#define SRG_IRQ_REJECT_SHIFT     1u
#define SRG_IRQ_REJECT_MASK      0x00000002u
#define SRG_IRQ_EMPTY_SHIFT      2u
#define SRG_IRQ_EMPTY_MASK       0x00000004u
#define SRG_IRQ_ALL_MASK         0x00000007u

/* PROF_VALID */
#define SRG_PROF_VALID_CODE_SHIFT 0u
#define SRG_PROF_VALID_CODE_MASK  0x0000000Fu
#define SRG_PROF_VALID_ISI_SHIFT  8u
#define SRG_PROF_VALID_ISI_MASK   0x00000F00u
#define SRG_PROF_VALID_CODE(p)    (0x1u << (uint32_t)(p))
#define SRG_PROF_VALID_ISI(q)     (0x100u << (uint32_t)(q))

/* CHECK_ERR, one bit per failed check */
#define SRG_CHK_ZDIV            (1u << 0)
#define SRG_CHK_NB              (1u << 1)
#define SRG_CHK_MB              (1u << 2)
#define SRG_CHK_NMAX            (1u << 3)
#define SRG_CHK_NENT            (1u << 4)
#define SRG_CHK_ILV             (1u << 5)
#define SRG_CHK_SCALE           (1u << 6)
#define SRG_CHK_COL             (1u << 7)
#define SRG_CHK_SHIFT           (1u << 8)
#define SRG_CHK_ROW_DEG         (1u << 9)
#define SRG_CHK_LAYERS          (1u << 10)
#define SRG_CHK_REPEAT          (1u << 11)
#define SRG_CHK_UNUSED          (1u << 12)
#define SRG_CHK_MASK            0x00001FFFu

/* CODE_HDR */
#define SRG_HDR_ZDIV_SHIFT      0u
#define SRG_HDR_ZDIV_MASK       0x0000000Fu
#define SRG_HDR_NB_SHIFT        4u
#define SRG_HDR_NB_MASK         0x000007F0u
#define SRG_HDR_MB_SHIFT        11u
#define SRG_HDR_MB_MASK         0x0000F800u
#define SRG_HDR_ILV_SHIFT       16u
#define SRG_HDR_ILV_MASK        0x00030000u
#define SRG_HDR_SCALE_SHIFT     18u
#define SRG_HDR_SCALE_MASK      0x007C0000u
#define SRG_HDR_NENT_SHIFT      23u
#define SRG_HDR_NENT_MASK       0xFF800000u

/* ILV codes for an interleaver of m columns per Z/32 */
#define SRG_ILV_M1              0u
#define SRG_ILV_M2              1u
#define SRG_ILV_M4              2u

/* CODE_ENT */
#define SRG_ENT_COL_SHIFT       0u
#define SRG_ENT_COL_MASK        0x0000003Fu
#define SRG_ENT_SHIFT_SHIFT     6u
#define SRG_ENT_SHIFT_MASK      0x00003FC0u
#define SRG_ENT_LAST_SHIFT      14u
#define SRG_ENT_LAST_MASK       0x00004000u

/* ISI_TAPS_LO holds taps 0 and 1, ISI_TAPS_HI taps 2 and 3, signed.
   ISI_EXTRA_LO and ISI_EXTRA_HI hold extra taps 0 to 3 the same way. */
#define SRG_TAP_EVEN_I_SHIFT    0u
#define SRG_TAP_EVEN_I_MASK     0x000000FFu
#define SRG_TAP_EVEN_Q_SHIFT    8u
#define SRG_TAP_EVEN_Q_MASK     0x0000FF00u
#define SRG_TAP_ODD_I_SHIFT     16u
#define SRG_TAP_ODD_I_MASK      0x00FF0000u
#define SRG_TAP_ODD_Q_SHIFT     24u
#define SRG_TAP_ODD_Q_MASK      0xFF000000u

/* ISI_EST */
#define SRG_ISI_EST_MODE_SHIFT    0u
#define SRG_ISI_EST_MODE_MASK     0x00000003u
#define SRG_ISI_EST_PERIODS_SHIFT 4u
#define SRG_ISI_EST_PERIODS_MASK  0x00000030u
#define SRG_ISI_EST_MOD_SHIFT     8u
#define SRG_ISI_EST_MOD_MASK      0x00000100u

/* MODULATION codes */
#define SRG_MOD_QPSK            0u
#define SRG_MOD_8PSK            1u

/* ESTIMATE modes */
#define SRG_EST_OFF             0u
#define SRG_EST_PUBLISH         1u
#define SRG_EST_MAIN            2u
#define SRG_EST_ALL             3u

/* Pilot preamble of P = 8 + 16 M samples, M = 1 << PERIODS */
#define SRG_PILOT_PREFIX        8u
#define SRG_PILOT_PERIOD        16u
#define SRG_PILOT_LEN(periods)  (SRG_PILOT_PREFIX + (SRG_PILOT_PERIOD << (uint32_t)(periods)))

/* PILOT_SEQ, symbol m in bits [2m+1:2m] */
#define SRG_PILOT_SEQ_RESET     0x78CCB400u
#define SRG_PILOT_SYMBOL_SHIFT(m) (2u * (uint32_t)(m))
#define SRG_PILOT_SYMBOL_MASK(m)  (0x3u << SRG_PILOT_SYMBOL_SHIFT(m))

/* EST_TAPS, EST_EXTRA use the layout of ISI_TAPS and ISI_EXTRA */
#define SRG_EST_INFO_TAG_SHIFT  0u
#define SRG_EST_INFO_TAG_MASK   0x0000FFFFu
#define SRG_EST_INFO_SAT_SHIFT  16u
#define SRG_EST_INFO_SAT_MASK   0x00010000u

/* Descriptor, 64 bits */
#define SRG_DESC_TAG_SHIFT      0u
#define SRG_DESC_TAG_MASK       UINT64_C(0x000000000000FFFF)
#define SRG_DESC_CODE_SHIFT     16u
#define SRG_DESC_CODE_MASK      UINT64_C(0x0000000000030000)
#define SRG_DESC_ISI_SHIFT      20u
#define SRG_DESC_ISI_MASK       UINT64_C(0x0000000000300000)
#define SRG_DESC_SCALE_SHIFT    24u
#define SRG_DESC_SCALE_MASK     UINT64_C(0x00000000FF000000)
#define SRG_DESC_OUTER_SHIFT    32u
#define SRG_DESC_OUTER_MASK     UINT64_C(0x0000000700000000)
#define SRG_DESC_INNER_SHIFT    36u
#define SRG_DESC_INNER_MASK     UINT64_C(0x0000003000000000)

/* Status word, 64 bits */
#define SRG_STAT_TAG_SHIFT       0u
#define SRG_STAT_TAG_MASK        UINT64_C(0x000000000000FFFF)
#define SRG_STAT_RESULT_SHIFT    16u
#define SRG_STAT_RESULT_MASK     UINT64_C(0x0000000000070000)
#define SRG_STAT_CONVERGED_SHIFT 19u
#define SRG_STAT_CONVERGED_MASK  UINT64_C(0x0000000000080000)
#define SRG_STAT_OUTER_SHIFT     20u
#define SRG_STAT_OUTER_MASK      UINT64_C(0x0000000000F00000)
#define SRG_STAT_INNER_SHIFT     24u
#define SRG_STAT_INNER_MASK      UINT64_C(0x0000000007000000)
#define SRG_STAT_UNSAT_SHIFT     32u
#define SRG_STAT_UNSAT_MASK      UINT64_C(0x00001FFF00000000)

/* Status RESULT codes */
#define SRG_RES_DECODED         0u
#define SRG_RES_BAD_CODE        1u
#define SRG_RES_BAD_ISI         2u
#define SRG_RES_SHORT           3u
#define SRG_RES_LONG            4u
#define SRG_RES_ABORTED         5u

#endif
