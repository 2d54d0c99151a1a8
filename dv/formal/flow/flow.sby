# Frame flow proofs at the reduced size, smallest code (N = 64)
#
# egress_ind and loop_ind prove egress and the loop alone by k-induction,
# with invariants that tie the harness shadows to the unit state. ingress
# proves ingress alone by PDR, and ingress_cover shows that its fills and
# rejections are reachable. These are the tasks that make runs, except
# ingress_cover. shallow checks all three units together by BMC and
# passed to depth 36 in 52 minutes. safety and bound (PDR on all three
# units), egress and loop (PDR without the invariants) were not decided in
# runs of 15 to 50 minutes on 8 cores and are kept for longer runs.

[tasks]
safety
shallow
bound
egress
egress_ind
loop
loop_ind
ingress
ingress_cover

[options]
safety: mode prove
shallow: mode bmc
shallow: depth 36
bound: mode prove
egress: mode prove
egress_ind: mode prove
egress_ind: depth 3
loop: mode prove
loop_ind: mode prove
loop_ind: depth 3
ingress: mode prove
ingress_cover: mode cover
ingress_cover: depth 44

[engines]
safety: abc pdr
shallow: smtbmc bitwuzla
bound: abc pdr
egress: abc pdr
egress_ind: smtbmc bitwuzla
loop: abc pdr
loop_ind: smtbmc bitwuzla
ingress: abc pdr
ingress_cover: smtbmc bitwuzla

[script]
safety: read_slang -D SRG_REDUCED -I . --top flow_formal srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v flow_formal.sv
shallow: read_slang -D SRG_REDUCED -I . --top flow_formal srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v flow_formal.sv
bound: read_slang -D SRG_REDUCED -D FLOW_BOUND=250 -I . --top flow_formal srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v flow_formal.sv
egress: read_slang -D SRG_REDUCED -I . --top egress_formal srg_egress.v egress_formal.sv
egress_ind: read_slang -D SRG_REDUCED -D EGRESS_INVARIANTS -I . --top egress_formal srg_egress.v egress_formal.sv
loop: read_slang -D SRG_REDUCED -I . --top loop_formal srg_loop.v loop_formal.sv
loop_ind: read_slang -D SRG_REDUCED -D LOOP_INVARIANTS -I . --top loop_formal srg_loop.v loop_formal.sv
ingress: read_slang -D SRG_REDUCED -I . --top ingress_formal srg_ingress.v srg_ram_free.v ingress_formal.sv
ingress_cover: read_slang -D SRG_REDUCED -I . --top ingress_formal srg_ingress.v srg_ram_free.v ingress_formal.sv
setundef -undriven -anyseq
safety: prep -top flow_formal
shallow: prep -top flow_formal
bound: prep -top flow_formal
egress: prep -top egress_formal
egress_ind: prep -top egress_formal
loop: prep -top loop_formal
loop_ind: prep -top loop_formal
ingress: prep -top ingress_formal
ingress_cover: prep -top ingress_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/srg_defs.vh
../../../rtl/srg_ingress.v
../../../rtl/srg_loop.v
../../../rtl/srg_egress.v
srg_ram_free.v
flow_formal.sv
egress_formal.sv
loop_formal.sv
ingress_formal.sv
