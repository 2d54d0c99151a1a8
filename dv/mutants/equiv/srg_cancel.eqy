# Whole-unit proof of srg_cancel

# Original unit and faulted copy
[gold]
read_verilog -sv -Igold/rtl gold/rtl/srg_cancel.v
prep -flatten -top srg_cancel

[gate]
read_verilog -sv -Igate/rtl gate/rtl/srg_cancel.v
prep -flatten -top srg_cancel

# Cut at the registers and ports only. Matching every named net gave 769
# partitions, one a bit, and a run five times as long.
[match *]
nodefault
gold-match *_reg
gold-match m_*

# One partition a register or port
[collect *]
join *

# SAT takes most partitions. The sum of the products times out there and
# goes to PDR, whose AIG merges the logic that gold and gate share.
[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
