# Equivalence of mutant m069
#
# The faulted line is in a function of srg_cancel that runs only at
# elaboration, where it fills the constant table INDEX_LEVELS from
# lambda_D. The fault changes soft_level of magnitude 1, which no entry of lambda_D holds.
# srg_cancel reads the two functions only through that table, so if both
# versions give the same table, the faulted design equals the original. The
# tables come from srg_defs.vh of the tree under test (the runner places this
# folder inside it), so a change of lambda_D is proved again.

[gold]
read_verilog -sv -I../rtl m069_gold.v
prep -top m069_levels

[gate]
read_verilog -sv -I../rtl m069_gate.v
prep -top m069_levels

[strategy sat]
use sat
depth 1
