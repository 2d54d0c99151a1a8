# Equivalence of mutant m038
#
# The faulted line is the arm of level_digits in srg_cancel for soft level 1
# (T = 4). Stage 2 takes the digits of level_reg, which is loaded with
# level_next in every cycle, without an enable or a reset, and level_next is
# always an entry of the constant table INDEX_LEVELS. Level 1 stands for a
# magnitude of 1, which no entry of lambda_D holds, so the table never
# holds it. The cone below is that path with the register cut: the level of
# every code index, then its digits. If both versions give the same digits
# for every index, the faulted design equals the original after the first
# clock edge, and the output before it is not valid. The tables come from
# srg_defs.vh of the tree under test (the runner places this folder inside
# it), so a change of lambda_D is proved again.

[gold]
read_verilog -sv -I../rtl m038_gold.v
prep -top m038_digits

[gate]
read_verilog -sv -I../rtl m038_gate.v
prep -top m038_digits

[strategy sat]
use sat
depth 1
