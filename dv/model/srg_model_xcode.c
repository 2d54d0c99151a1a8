/* Exchange LLR codes */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

/* Tables of the specification. A build with a 3-bit index, for the accuracy
   run's candidates only, starts from the first pair of 3-bit tables tried. */
#if SRG_XCODE_IDX_W == 3
static const int lambda_e_spec[SRG_XCODE_LEVELS] = {0, 2, 4, 7, 11, 16, 22, 31};
static const int lambda_d_spec[SRG_XCODE_LEVELS] = {0, 2, 4, 7, 11, 16, 22, 31};
#else
static const int lambda_e_spec[SRG_XCODE_LEVELS] = {0, 1, 2, 3, 4, 5, 6, 7, 9, 11, 13, 15, 18, 21, 25, 31};
static const int lambda_d_spec[SRG_XCODE_LEVELS] = {0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 31};
#endif

/* Tables in force, replaced only for accuracy runs */
static int chosen[2][SRG_XCODE_LEVELS];
static const int *lambda_e = lambda_e_spec;
static const int *lambda_d = lambda_d_spec;
static int full_storage;

/* Counts of coded exchange writes since the last clear */
static srg_xc_stats_t stats[2];

const int *srg_xc_table(int direction)
{
    return direction == SRG_XC_FROM_EQ ? lambda_e : lambda_d;
}

const int *srg_xc_spec_table(int direction)
{
    return direction == SRG_XC_FROM_EQ ? lambda_e_spec : lambda_d_spec;
}

int srg_xc_code(int direction, int value)
{
    const int *levels = srg_xc_table(direction);
    int magnitude = value < 0 ? -value : value;
    int index = 0;
    int q;

    /* Nearest magnitude, the lower index on a tie */
    for (q = 1; q < SRG_XCODE_LEVELS; q++)
        if (2 * magnitude > levels[q - 1] + levels[q])
            index = q;

    /* The sign only off zero */
    return (value < 0 && index != 0) ? (SRG_XCODE_SIGN | index) : index;
}

int srg_xc_expand(int direction, int code)
{
    int magnitude = srg_xc_table(direction)[code & (SRG_XCODE_LEVELS - 1)];

    return (code & SRG_XCODE_SIGN) ? -magnitude : magnitude;
}

int srg_xc_store(int direction, int value)
{
    const int *levels = srg_xc_table(direction);
    srg_xc_stats_t *count = &stats[direction == SRG_XC_FROM_EQ ? 0 : 1];
    int magnitude = value < 0 ? -value : value;
    int code;
    int q;

    if (full_storage)
        return value;
    code = srg_xc_code(direction, value);

    /* Count ties, saturated values and codes */
    for (q = 1; q < SRG_XCODE_LEVELS; q++)
        if (2 * magnitude == levels[q - 1] + levels[q])
            count->ties[q]++;
    if (magnitude == SRG_XC_LLR_MAX)
        count->saturated++;
    count->codes[code]++;
    return srg_xc_expand(direction, code);
}

const srg_xc_stats_t *srg_xc_stats(int direction)
{
    return &stats[direction == SRG_XC_FROM_EQ ? 0 : 1];
}

void srg_xc_stats_clear(void)
{
    memset(stats, 0, sizeof stats);
}

void srg_xc_set_full(int full)
{
    full_storage = full;
}

int srg_xc_set_tables(const int e[SRG_XCODE_LEVELS], const int d[SRG_XCODE_LEVELS])
{
    const int *tables[2] = {e, d};
    int t;
    int q;

    /* Zero first, rising, at most 31 */
    for (t = 0; t < 2; t++) {
        if (tables[t][0] != 0)
            return -1;
        for (q = 1; q < SRG_XCODE_LEVELS; q++)
            if (tables[t][q] <= tables[t][q - 1] || tables[t][q] > SRG_XC_LLR_MAX)
                return -1;
    }
    memcpy(chosen[0], e, sizeof chosen[0]);
    memcpy(chosen[1], d, sizeof chosen[1]);
    lambda_e = chosen[0];
    lambda_d = chosen[1];
    return 0;
}
