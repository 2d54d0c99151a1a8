# Frame flow proofs at the reduced size, smallest code (N = 64)
#
# joint proves order, exactly-once and ownership on ingress, loop and
# egress together by k-induction, with invariants that tie the harness
# owners to the state of the three units. progress proves the wait bound of
# the oldest frame by k-induction on the wait plus a bound on the cycles it
# still needs, taking the properties that joint proves as assumptions.
# joint_cover shows that rejected and aborted frames reach the status
# output, joint_cover_long that long frames do, joint_cover_late that
# decoded frames of one pass do and joint_cover_twice that decoded frames
# of two passes do. The last three take a steady source of frames of one
# length and check only from the step given by skip, because proving that
# no earlier step reaches the output takes far longer. The skips of
# joint_cover_late (61) and joint_cover_twice (67) are the first steps at
# which their covers are reached. If the timing of the flow changes, set
# them to the steps that the task logs report.
#
# egress_ind, loop_ind and ingress prove each unit alone, with the rules
# of its neighbours as assumptions. They add the properties that only one
# unit has (held output words, rejection results, pass numbers and flags),
# and do not by themselves prove the three units together. ingress also
# proves the 8PSK symbol count. Its helper invariants (INGRESS_INVARIANTS)
# tie the reference to the queue, preamble, hand-offs and symbol count of
# the unit, and are proved with the other assertions of the task. PDR,
# which proved it before, took over 600 s once the symbol count was added.
#
# The longest tasks come first, so that the jobs end at about the same time.

[tasks]
ingress default
joint_cover_twice default
joint_cover_late default
joint default
joint_cover default
joint_cover_long default
progress default
egress_ind default
loop_ind default

[options]
joint: mode prove
joint: depth 3
joint_cover: mode cover
joint_cover: depth 12
joint_cover_late: mode cover
joint_cover_late: depth 72
joint_cover_late: skip 61
joint_cover_twice: mode cover
joint_cover_twice: depth 72
joint_cover_twice: skip 67
joint_cover_long: mode cover
joint_cover_long: depth 48
joint_cover_long: skip 36
progress: mode prove
progress: depth 3
egress_ind: mode prove
egress_ind: depth 3
loop_ind: mode prove
loop_ind: depth 3
ingress: mode prove
ingress: depth 3

[engines]
joint: smtbmc bitwuzla
joint_cover: smtbmc yices
joint_cover_late: smtbmc yices
joint_cover_twice: smtbmc yices
joint_cover_long: smtbmc yices
progress: smtbmc bitwuzla
egress_ind: smtbmc bitwuzla
loop_ind: smtbmc bitwuzla
ingress: smtbmc bitwuzla

[script]
joint: read_slang -D SRG_REDUCED -D FLOW_INVARIANTS -I . --top flow_formal srg_preamble.v srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v srg_pilot_standin.sv flow_formal.sv
joint_cover: read_slang -D SRG_REDUCED -D FLOW_COVER_EARLY -I . --top flow_formal srg_preamble.v srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v srg_pilot_standin.sv flow_formal.sv
joint_cover_late: read_slang -D SRG_REDUCED -D FLOW_COVER_LATE -I . --top flow_formal srg_preamble.v srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v srg_pilot_standin.sv flow_formal.sv
joint_cover_twice: read_slang -D SRG_REDUCED -D FLOW_COVER_LATE -D FLOW_COVER_TWICE -I . --top flow_formal srg_preamble.v srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v srg_pilot_standin.sv flow_formal.sv
joint_cover_long: read_slang -D SRG_REDUCED -D FLOW_COVER_LATE -D FLOW_COVER_LONG -I . --top flow_formal srg_preamble.v srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v srg_pilot_standin.sv flow_formal.sv
progress: read_slang -D SRG_REDUCED -D FLOW_INVARIANTS -D FLOW_PROGRESS -I . --top flow_formal srg_preamble.v srg_ingress.v srg_loop.v srg_egress.v srg_ram_free.v srg_pilot_standin.sv flow_formal.sv
egress_ind: read_slang -D SRG_REDUCED -D EGRESS_INVARIANTS -I . --top egress_formal srg_egress.v egress_formal.sv
loop_ind: read_slang -D SRG_REDUCED -D LOOP_INVARIANTS -I . --top loop_formal srg_loop.v loop_formal.sv
ingress: read_slang -D SRG_REDUCED -D INGRESS_INVARIANTS -I . --top ingress_formal srg_preamble.v srg_ingress.v srg_ram_free.v srg_pilot_standin.sv ingress_formal.sv
setundef -undriven -anyseq
joint: prep -top flow_formal
joint_cover: prep -top flow_formal
joint_cover_late: prep -top flow_formal
joint_cover_twice: prep -top flow_formal
joint_cover_long: prep -top flow_formal
progress: prep -top flow_formal
egress_ind: prep -top egress_formal
loop_ind: prep -top loop_formal
ingress: prep -top ingress_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/srg_defs.vh
../../../rtl/srg_slot_entry.vh
../../../rtl/srg_preamble.v
../../../rtl/srg_ingress.v
../../../rtl/srg_loop.v
../../../rtl/srg_egress.v
srg_ram_free.v
srg_pilot_standin.sv
flow_formal.sv
flow_wrap3.svh
egress_formal.sv
loop_formal.sv
ingress_formal.sv
