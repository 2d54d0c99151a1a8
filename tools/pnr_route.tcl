# Layout tool hook after detail routing

# Repair timing on extracted wires
#
# The repairs before routing time estimated wires, and once extracted some
# ends at BC missed hold by up to 21 ps. This repairs setup and hold at both
# corners on extracted wires and routes the changed nets again. The 3 ps of
# hold margin cover the gap between its selective extraction and the full
# extraction of the final report.
repair_routed_timing -hold_margin 3 \
    -extract_args [list -ext_model_file $::env(RCX_RULES)]
puts "pnr_route: timing repaired on extracted wires"
