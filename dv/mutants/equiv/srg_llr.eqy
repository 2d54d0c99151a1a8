# Whole-unit proof of srg_llr

# Original unit and faulted copy, at the reduced size
#
# The proof at the full size took 110 s on an idle machine and over 200 s
# under the load of CI, close to the runner's limit of a step. At 16 states
# it takes about 25 s, or 45 s with the 8PSK mode under a load average of
# 17. The faulted lines are the same text in both builds.
[gold]
read_verilog -sv -DSRG_REDUCED -Igold/rtl gold/rtl/srg_llr.v gold/rtl/srg_llr_ext.v gold/rtl/srg_xc_coder.v gold/rtl/srg_xc_expander.v
prep -flatten -top srg_llr

[gate]
read_verilog -sv -DSRG_REDUCED -Igate/rtl gate/rtl/srg_llr.v gate/rtl/srg_llr_ext.v gate/rtl/srg_xc_coder.v gate/rtl/srg_xc_expander.v
prep -flatten -top srg_llr

# Cut at every register, each registered node of the minimum trees
# included. A whole level of the trees in one partition took over a minute
# with PDR and 11 minutes with SAT.
[match *]
nodefault
gold-match *_reg
gold-match m_*

# One partition a register or port
[collect *]
join *

# SAT first, PDR where SAT has no answer
[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
