/* Exchange code unit testbench shim to the reference model */

#include "../../model/srg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

int xcode_dpi_index_bits(void)
{
    return SRG_XCODE_IDX_W;
}

int xcode_dpi_spec_level(int direction, int q)
{
    return srg_xc_spec_table(direction)[q];
}

/* 1 when the model codes with the tables of the specification */
int xcode_dpi_spec_in_force(int direction)
{
    const int *spec = srg_xc_spec_table(direction);
    const int *table = srg_xc_table(direction);
    int q;

    for (q = 0; q < SRG_XCODE_LEVELS; q++)
        if (table[q] != spec[q])
            return 0;
    return 1;
}

int xcode_dpi_code(int direction, int value)
{
    return srg_xc_code(direction, value);
}

int xcode_dpi_expand(int direction, int code)
{
    return srg_xc_expand(direction, code);
}

#ifdef __cplusplus
}
#endif
