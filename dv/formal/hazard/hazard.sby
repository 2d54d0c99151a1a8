# Posterior read-after-write hazard, reduced build, any legal small profile
#
# The four proof tasks prove the harness checks and its helper invariants
# by 1-induction, each task one group of them (hazard_invariants.svh).
# mutant runs the two checks alone from reset on a scheduler copy without
# the scoreboard stall (formal-hazard-mutant in dv/formal/tests.mk) and
# must fail with a counterexample. cover shows that the runs reach a read
# held by the scoreboard and the wrap to the next iteration, so the
# assumptions leave the proof something to prove.

[tasks]
pass default
front default
flight default
owed default
cover default
mutant

[options]
pass: mode prove
pass: depth 1
front: mode prove
front: depth 1
flight: mode prove
flight: depth 1
owed: mode prove
owed: depth 1
mutant: mode bmc
mutant: depth 40
cover: mode cover
cover: depth 30

[engines]
pass: smtbmc bitwuzla
front: smtbmc bitwuzla
flight: smtbmc bitwuzla
owed: smtbmc bitwuzla
cover: smtbmc yices
mutant: abc bmc3

[script]
pass: read_slang -D SRG_REDUCED -D HAZARD_PROVE=1 -I . --top hazard_formal srg_xc_coder.v srg_xc_expander.v srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
front: read_slang -D SRG_REDUCED -D HAZARD_PROVE=2 -I . --top hazard_formal srg_xc_coder.v srg_xc_expander.v srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
flight: read_slang -D SRG_REDUCED -D HAZARD_PROVE=4 -I . --top hazard_formal srg_xc_coder.v srg_xc_expander.v srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
owed: read_slang -D SRG_REDUCED -D HAZARD_PROVE=8 -I . --top hazard_formal srg_xc_coder.v srg_xc_expander.v srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
cover: read_slang -D SRG_REDUCED -D HAZARD_COVER -D HAZARD_CHECKS_ONLY -I . --top hazard_formal srg_xc_coder.v srg_xc_expander.v srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
mutant: read_slang -D SRG_REDUCED -D HAZARD_CHECKS_ONLY -I . --top hazard_formal srg_xc_coder.v srg_xc_expander.v srg_ldpc_rot.v srg_ldpc_dp.v srg_ldpc_sched.v srg_ram_keep.v hazard_formal.sv
setundef -undriven -anyconst w:watch
setundef -undriven -anyseq
prep -top hazard_formal
cutpoint w:u_dp.grp_zero_reg w:u_dp.grp_unsat_reg
flatten
memory_map
mutant: techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../../../rtl/srg_defs.vh
../../../rtl/srg_xc_coder.v
../../../rtl/srg_xc_expander.v
../../../rtl/srg_ldpc_rot.v
../../../rtl/srg_ldpc_dp.v
~mutant: ../../../rtl/srg_ldpc_sched.v
mutant: srg_ldpc_sched.v ../../../build/formal/hazard-mutant/srg_ldpc_sched.v
srg_ram_keep.v
hazard_formal.sv
hazard_invariants.svh
