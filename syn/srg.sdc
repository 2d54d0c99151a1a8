# Srirangam-FTN timing constraints
#
# syn/pnr.sdc repeats these for the layout flow, so change both.

# Clock, 320 MHz
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
#
# Setup keeps 60 ps. Hold launches and captures on the same clock edge,
# which the layout times with propagated clocks, so cycle-to-cycle jitter
# does not apply to it and it takes 20 ps of its own.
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

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# Timing exceptions
#
# There are none. Reset is synchronous and is timed like any other input.
