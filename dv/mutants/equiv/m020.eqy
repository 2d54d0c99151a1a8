# Equivalence of mutant m020
#
# The faulted line is a combinational assign at the width of srg_llr
# (LAMBDA_W = SM_W + 2 = 14). If both right-hand sides give the same value
# for every input, the faulted design equals the original.

[gold]
read_verilog -sv m020_gold.v
prep -top m020_line

[gate]
read_verilog -sv m020_gate.v
prep -top m020_line

[strategy sat]
use sat
depth 1
