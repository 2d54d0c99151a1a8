# Posterior read-after-write hazard, reduced build
#
# layout0 to layout3: bounded proofs from reset to depth 46 (steps 0 to 45),
# one for each profile layout of the harness. On layout 2 a first pass
# writes back its first word at step 38, holds a second-layer read of word
# 7 until that word is written back at step 42, reads it at step 44, and
# has then written back two whole groups of the first layer.
# witness1 to witness3: the same runs with one more assertion that fails
# once two whole groups of the first layer are written back and a write-back
# has overlapped a read of a later layer, to show whether the bound reaches
# that point. witness2 fails at step 45. witness1 and witness3 pass,
# because the second layer of layouts 1 and 3 first waits on a word of the
# first layer's last group, so its reads and the write-backs first overlap
# beyond this depth.
# mutant: layout 0 on a scheduler copy without the scoreboard stall (see
# formal-hazard-mutant in dv/formal/tests.mk), which must fail.

[tasks]
layout0 default proof
layout1 default proof
layout2 default proof
layout3 default proof
witness1 witness
witness2 witness
witness3 witness
mutant

[options]
mode bmc
depth 46

[engines]
abc bmc3

[script]
layout0: read_slang -D SRG_REDUCED -I . -G LAYOUT=0 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
layout1: read_slang -D SRG_REDUCED -I . -G LAYOUT=1 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
layout2: read_slang -D SRG_REDUCED -I . -G LAYOUT=2 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
layout3: read_slang -D SRG_REDUCED -I . -G LAYOUT=3 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
witness1: read_slang -D SRG_REDUCED -D HAZARD_WITNESS -I . -G LAYOUT=1 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
witness2: read_slang -D SRG_REDUCED -D HAZARD_WITNESS -I . -G LAYOUT=2 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
witness3: read_slang -D SRG_REDUCED -D HAZARD_WITNESS -I . -G LAYOUT=3 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
mutant: read_slang -D SRG_REDUCED -I . -G LAYOUT=0 --top hazard_formal srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
setundef -undriven -anyconst w:scale0 w:scale1 w:watch
setundef -undriven -anyseq
prep -top hazard_formal
cutpoint w:u_dp.grp_zero_reg w:u_dp.grp_unsat_reg
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/srg_defs.vh
../../../rtl/srg_ldpc_rot.v
../../../rtl/srg_ldpc_dp.v
proof: ../../../rtl/srg_ldpc_sched.v
witness: ../../../rtl/srg_ldpc_sched.v
mutant: srg_ldpc_sched.v ../../../build/formal/hazard-mutant/srg_ldpc_sched.v
srg_ram_keep.v
hazard_formal.sv
