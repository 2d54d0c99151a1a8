# Equivalence of mutant m061
#
# The faulted line is in a function of srg_cancel that runs only at
# elaboration, where it fills the constant table INDEX_LEVELS from
# lambda_D. The fault changes the clear of index_levels, whose every field the loop below then writes.
# srg_cancel reads the two functions only through that table, so if both
# versions give the same table, the faulted design equals the original. The
# tables come from srg_defs.vh of the tree under test (the runner places this
# folder inside it), so a change of lambda_D is proved again.

[gold]
read_verilog -sv -I../rtl m061_gold.v
prep -top m061_levels

[gate]
read_verilog -sv -I../rtl m061_gate.v
prep -top m061_levels

[strategy sat]
use sat
depth 1
