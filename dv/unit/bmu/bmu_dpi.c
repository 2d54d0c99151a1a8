/* QPSK branch metric reference */

#include <stdint.h>

#include "srg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static int64_t floor_shift(int64_t x, int bits)
{
    return x >= 0 ? x >> bits : -((-x + (((int64_t)1 << bits) - 1)) >> bits);
}

static int point_i(int u)
{
    return 1 - 2 * (u & 1);
}

static int point_q(int u)
{
    return 1 - 2 * ((u >> 1) & 1);
}

static int tap_part(uint32_t lo, uint32_t hi, int k, int quadrature)
{
    uint32_t word = k < 2 ? lo : hi;

    return (int8_t)(uint8_t)(word >> (16 * (k & 1) + 8 * quadrature));
}

static int penalty(int bit, int llr)
{
    if (bit == 0)
        return llr < 0 ? -llr : 0;
    return llr > 0 ? llr : 0;
}

/* Energy of branch b = u_0 + 4 u_1 + .. over taps 0 to taps - 1 */
static int32_t qpsk_energy(uint32_t lo, uint32_t hi, int sigma, int taps, int branch)
{
    int64_t si = 0;
    int64_t sq = 0;
    int k;

    for (k = 0; k < taps; k++) {
        int u = (branch >> (2 * k)) & 3;
        int h_i = tap_part(lo, hi, k, 0);
        int h_q = tap_part(lo, hi, k, 1);

        si += h_i * point_i(u) - h_q * point_q(u);
        sq += h_i * point_q(u) + h_q * point_i(u);
    }
    return (int32_t)floor_shift((int64_t)sigma * (si * si + sq * sq), 12);
}

/* Table entry of class u_1 + 4 u_2 + .. with u_0 = 0 */
int bmu_dpi_qpsk_energy(int taps_lo, int taps_hi, int sigma, int taps, int energy_class)
{
    return qpsk_energy((uint32_t)taps_lo, (uint32_t)taps_hi, sigma & 0xff, taps,
                       energy_class << 2);
}

/* Branch metric of branch b for a sample (I low byte) and two exchange codes */
int bmu_dpi_qpsk_branch(int sample, int taps_lo, int taps_hi, int sigma, int taps, int code0,
                        int code1, int branch)
{
    int yi = (int8_t)(uint8_t)(sample & 0xff);
    int yq = (int8_t)(uint8_t)((sample >> 8) & 0xff);
    int a_i = srg_xc_expand(SRG_XC_FROM_DEC, code0 & 31);
    int a_q = srg_xc_expand(SRG_XC_FROM_DEC, code1 & 31);
    int64_t metric;
    int64_t total;
    int k;

    /* Quarter turns are exact in integers, so the branch's own energy is the table's */
    sigma &= 0xff;
    metric = floor_shift((int64_t)sigma * (yi * yi + yq * yq), 10) +
             qpsk_energy((uint32_t)taps_lo, (uint32_t)taps_hi, sigma, taps, branch);

    /* Subtract the correlation term of each tap */
    for (k = 0; k < taps; k++) {
        int u = (branch >> (2 * k)) & 3;
        int h_i = tap_part((uint32_t)taps_lo, (uint32_t)taps_hi, k, 0);
        int h_q = tap_part((uint32_t)taps_lo, (uint32_t)taps_hi, k, 1);
        int64_t ci = yi * h_i + yq * h_q;
        int64_t cq = yq * h_i - yi * h_q;

        metric -= floor_shift((int64_t)sigma * (ci * point_i(u) + cq * point_q(u)), 10);
    }
    if (metric < 0)
        metric = 0;
    total = metric + 2 * (penalty(branch & 1, a_i) + penalty((branch >> 1) & 1, a_q));
    return (int)(total > 511 ? 511 : total);
}

#ifdef __cplusplus
}
#endif
