# Equivalence of mutant m027
#
# The faulted line is a combinational assign at the width of srg_llr
# (LAMBDA_W = SM_W + 2 = 14). If both right-hand sides give the same value
# for every input, the faulted design equals the original.

[gold]
read_verilog -sv m027_gold.v
prep -top m027_line

[gate]
read_verilog -sv m027_gate.v
prep -top m027_line

[strategy sat]
use sat
depth 1
