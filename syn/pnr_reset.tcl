# Reset input delays

# Add the reset budget
#
# Runs ahead of the clock tree, after the placement repair has buffered the
# reset net. The budget, period and reference register follow syn/pnr.sdc,
# so change both.
set reset_clock_period 3125
set reset_reference [get_pins -quiet {u_regs.apb_rdata_reg\[0\]*/CLK}]
if {[llength $reset_reference] == 0} {
    set reset_reference [get_pins -quiet {u_regs/apb_rdata_reg\[0\]*/CLK}]
}
set_input_delay -max [expr {0.30 * $reset_clock_period}] -clock clk \
    -reference_pin $reset_reference [get_ports rst_n]
set_input_delay -min 20 -clock clk -reference_pin $reset_reference [get_ports rst_n]
puts "pnr_reset: rst_n timed from here on"
