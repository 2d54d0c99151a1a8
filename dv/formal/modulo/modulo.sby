# Modulo state metric proofs
#
# compare: the wrapped compare of SRG_SM_W bits agrees with the true compare
# of two 16-bit metrics closer than 2^11.
# spread_m1, spread_m2: the radix-4 recursion of ISI memory 1 and 2 from
# equal metrics, with free branch metrics in 0 to 511 each step. The spread
# stays at most memory x 511 and the candidates of a state lie less than
# 2^11 above their minimum.
# step_m1, step_m2: one step of the RTL compare and select (srg_acs_pick)
# on metrics with that spread returns the true minimum modulo 2^SM_W, so the
# wrapped recursion stays exact at every step.
# Every task is a k-induction proof, of depth 2, or 3 for spread_m2 (memory
# 2 needs two steps to reach every state).

[tasks]
compare
spread_m1
spread_m2
step_m1
step_m2

[options]
mode prove
depth 2
spread_m2: depth 3

[engines]
smtbmc bitwuzla

[script]
compare: read_slang srg_modulo_compare.sv --top srg_modulo_compare
compare: prep -top srg_modulo_compare
spread_m1: read_slang srg_modulo_spread.sv --top srg_modulo_spread -G Memory=1
spread_m1: prep -top srg_modulo_spread
spread_m2: read_slang srg_modulo_spread.sv --top srg_modulo_spread -G Memory=2
spread_m2: prep -top srg_modulo_spread
step_m1: read_slang srg_acs_pick.v srg_modulo_step.sv --top srg_modulo_step -G Memory=1
step_m1: prep -top srg_modulo_step
step_m2: read_slang srg_acs_pick.v srg_modulo_step.sv --top srg_modulo_step -G Memory=2
step_m2: prep -top srg_modulo_step

[files]
srg_defs.vh ../../../rtl/srg_defs.vh
srg_acs_pick.v ../../../rtl/srg_acs_pick.v
srg_modulo_compare.sv
srg_modulo_spread.sv
srg_modulo_step.sv
