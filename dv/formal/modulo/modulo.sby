# Modulo state metric proofs
#
# compare: the wrapped compare of SRG_SM_W bits agrees with the true compare
# of two 16-bit metrics closer than 2^11.
#
# spread_m1: the radix-4 recursion of ISI memory 1 from equal metrics, with
# free branch metrics in 0 to 511 each step. The spread stays at most 511 and
# the candidates of a state lie less than 2 x 511 above their minimum.
#
# local_m2, row_m2: the same for ISI memory 2, proved as an invariant in two
# parts. The invariant is that the lowest metrics of the four newest symbols
# lie within 511 of each other, which holds for equal metrics. local_m2: the
# new metric of a state lies within 511 above its lowest source, and with
# sources within 2 x 511 of each other its candidates lie within 3 x 511.
# row_m2: with the sources of state u + 4x being the states whose newest
# symbol is x, the invariant holds again after the step and every pair of
# metrics lies within 2 x 511.
#
# step_m1, step_m2: one step of the RTL compare and select (srg_acs_pick)
# on metrics with that spread returns the true minimum modulo 2^SM_W, so the
# wrapped recursion stays exact at every step.
#
# select_psk8: the five-way select of the 8PSK step (srg_acs_pick and
# srg_acs_fold) on a partial and four candidates within 3 x 511 of each
# other picks exactly the lowest index among the true minima, the partial
# counted lowest, and returns that minimum modulo 2^SM_W.
#
# fold_psk8_m1, fold_psk8_m2: both cycles of one 8PSK state through the RTL,
# the four-way pick into the partial and the five-way select, on eight
# sources within the 8PSK spread (511 at memory 1, 2 x 511 at memory 2) and
# free branch metrics. The partial and the result are the true minima modulo
# 2^SM_W, and the select takes the partial on ties.
#
# state_psk8_m1, state_psk8_m2: both cycles of back-to-back 8PSK steps
# through srg_acs_psk8_state, the state that both recursions instantiate,
# with its candidate selects, partial register and update select, on sources
# within the 8PSK spread and free branch metrics. The ports that a cycle
# does not select carry free values. The first cycle holds the metric, the
# partial is the true minimum of the first four candidates, and the second
# cycle gives the true minimum of all eight, each modulo 2^SM_W.
#
# spread_psk8_m1: the radix-8 recursion of 8PSK memory 1 from equal metrics
# with free branch metrics. The spread stays at most 511 and the candidates
# of a state lie within 2 x 511 of their minimum.
#
# local_psk8_m1: the single state step of radix 8 at memory 1. Every state of
# 8PSK memory 1 has all eight states as its sources, so each new metric lies
# within 511 above the lowest old one, which is the spread bound of
# spread_psk8_m1 proved a second way.
#
# spread_psk8_m1 is left out of the default tasks, because its induction did
# not finish in 1,800 s with any engine tried. Run it by name.
#
# local_psk8_m2, row_psk8_m2: the invariant of local_m2 and row_m2 for the
# radix-8 trellis of 8PSK memory 2, so its spread stays at most 2 x 511 and
# the candidates of a state lie within 3 x 511.
#
# Every task but local_psk8_m2 is a k-induction proof of depth 2. The
# harnesses with no state check their assertions at every step of it.
# local_psk8_m2, whose harness has no state, is proved by PDR (tag pdr),
# which took 59 s of processor time where k-induction with Bitwuzla took
# 273 s. PDR took 77 s on local_psk8_m1 alone but 880 s in a CI run beside
# make coverage, so that task stays with Bitwuzla (97 s in such a run).

[tasks]
compare : default
spread_m1 : default
local_m2 : default
row_m2 : default
step_m1 : default
step_m2 : default
select_psk8 : default
fold_psk8_m1 : default
fold_psk8_m2 : default
state_psk8_m1 : default
state_psk8_m2 : default
spread_psk8_m1
local_psk8_m1 : default
local_psk8_m2 : default pdr
row_psk8_m2 : default

[options]
mode prove
depth 2

[engines]
~pdr: smtbmc bitwuzla
pdr: abc pdr

[script]
compare: read_slang srg_modulo_compare.sv --top srg_modulo_compare
compare: prep -top srg_modulo_compare
spread_m1: read_slang srg_modulo_spread.sv --top srg_modulo_spread -G Memory=1
spread_m1: prep -top srg_modulo_spread
local_m2: read_slang srg_modulo_local.sv --top srg_modulo_local -G Memory=2
local_m2: prep -top srg_modulo_local
row_m2: read_slang srg_modulo_row.sv --top srg_modulo_row
row_m2: prep -top srg_modulo_row
step_m1: read_slang srg_acs_pick.v srg_modulo_step.sv --top srg_modulo_step -G Memory=1
step_m1: prep -top srg_modulo_step
step_m2: read_slang srg_acs_pick.v srg_modulo_step.sv --top srg_modulo_step -G Memory=2
step_m2: prep -top srg_modulo_step
select_psk8: read_slang srg_acs_pick.v srg_acs_fold.v srg_modulo_select.sv --top srg_modulo_select
select_psk8: prep -top srg_modulo_select
fold_psk8_m1: read_slang srg_acs_pick.v srg_acs_fold.v srg_modulo_fold.sv --top srg_modulo_fold -G Memory=1
fold_psk8_m1: prep -top srg_modulo_fold
fold_psk8_m2: read_slang srg_acs_pick.v srg_acs_fold.v srg_modulo_fold.sv --top srg_modulo_fold -G Memory=2
fold_psk8_m2: prep -top srg_modulo_fold
state_psk8_m1: read_slang srg_acs_pick.v srg_acs_fold.v srg_acs_psk8_state.v srg_modulo_state.sv --top srg_modulo_state -G Memory=1
state_psk8_m1: prep -top srg_modulo_state
state_psk8_m2: read_slang srg_acs_pick.v srg_acs_fold.v srg_acs_psk8_state.v srg_modulo_state.sv --top srg_modulo_state -G Memory=2
state_psk8_m2: prep -top srg_modulo_state
spread_psk8_m1: read_slang srg_modulo_spread8.sv --top srg_modulo_spread8 -G Memory=1
spread_psk8_m1: prep -top srg_modulo_spread8
local_psk8_m1: read_slang srg_modulo_local.sv --top srg_modulo_local -G Memory=1 -G Radix=8
local_psk8_m1: prep -top srg_modulo_local
local_psk8_m2: read_slang srg_modulo_local.sv --top srg_modulo_local -G Memory=2 -G Radix=8
local_psk8_m2: prep -top srg_modulo_local
row_psk8_m2: read_slang srg_modulo_row.sv --top srg_modulo_row -G Radix=8
row_psk8_m2: prep -top srg_modulo_row

[files]
srg_defs.vh ../../../rtl/srg_defs.vh
srg_acs_pick.v ../../../rtl/srg_acs_pick.v
srg_acs_fold.v ../../../rtl/srg_acs_fold.v
srg_acs_psk8_state.v ../../../rtl/srg_acs_psk8_state.v
srg_modulo_compare.sv
srg_modulo_spread.sv
srg_modulo_local.sv
srg_modulo_row.sv
srg_modulo_step.sv
srg_modulo_select.sv
srg_modulo_fold.sv
srg_modulo_state.sv
srg_modulo_spread8.sv
