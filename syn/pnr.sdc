# Srirangam-FTN layout constraints, reduced build

# Clock, 320 MHz
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Port reference
#
# Port delays count from the clock's arrival at the register behind
# s_apb_prdata[0], so each corner times the ports against its own tree, as
# for a neighbour on a tree like this one. Against the ideal edge at the
# clock port, every input misses hold by the whole insertion delay once the
# tree is built. A virtual clock with a set latency cannot follow the tree
# at both corners, because the tree takes about twice as long at WC as at BC.
#
# A flat netlist names the register u_regs.apb_rdata_reg, and one that keeps
# the units as modules names it u_regs/apb_rdata_reg.
set port_reference [get_pins -quiet {u_regs.apb_rdata_reg\[0\]*/CLK}]
if {[llength $port_reference] == 0} {
    set port_reference [get_pins -quiet {u_regs/apb_rdata_reg\[0\]*/CLK}]
}
if {[llength $port_reference] != 1} {
    error "pnr.sdc: no single port reference register"
}

# Clock uncertainty
#
# Setup keeps 60 ps. Hold launches and captures on the same clock edge
# with the tree propagated, so cycle-to-cycle jitter does not apply to it
# and it takes 20 ps of its own. With 60 ps on hold as well, almost every
# register that feeds another needed padding at BC (syn/README.rst, Hold).
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
#
# Logic outside the block is given 30 percent of the cycle before each input
# and after each output. A register right at an input port on the other side
# launches no sooner than its clock to output delay, over 20 ps at BC, which
# the minimum input delay takes. A register right at an output port on the
# other side needs up to 14 ps of hold, so the minimum output delay is
# -15 ps, and every output must hold its value 15 ps past the clock edge,
# with the hold uncertainty on top.
set input_max  [expr {0.30 * $clock_period}]
set input_min  20
set output_max [expr {0.30 * $clock_period}]
set output_min -15

# Leave the reset input out until placement
#
# The reset net drives every control register and has no buffers until the
# placement repair builds its tree. Timed before that, it fills the early
# repairs with one unbuffered net, so syn/pnr_reset.tcl adds its delays
# ahead of the clock tree and they hold from there to sign-off.
set data_inputs [all_inputs -no_clocks]
set data_inputs [delete_from_list $data_inputs [get_ports rst_n]]
set data_outputs [all_outputs]

set_input_delay -max $input_max -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $port_reference $data_outputs
set_output_delay -min $output_min -clock clk -reference_pin $port_reference $data_outputs

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 $data_outputs

# Timing exceptions
#
# There are none. Reset is synchronous and is timed like any other input
# from the clock tree on. This file follows syn/srg.sdc, which synthesis
# reads with ideal clocks, so change both.
