# Mutant m093
#
# The fault selects alpha with (b ^ 1) >> 2 in place of b >> 2. The genvar b
# numbers the branches, and flipping its bit 0 before a shift by two leaves
# the same state index, so both versions elaborate to the same select. The
# runner places these lines ahead of srg_llr.eqy, which proves the whole
# unit.
