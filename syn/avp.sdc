# ASAP7 libraries use picoseconds, so 2222 is the 450 MHz period of 2.222 ns

# CLOCK
create_clock -name clk -period 2222 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# INPUTS
# The I/O budgets assume a register on the other side of every port, with
# 40 % of the period for the outside logic and wires.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 889 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs

# OUTPUTS
set_output_delay -clock clk -max 889 [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]

# RESET
# Assertion of rst_n is asynchronous, and in a unit it also reaches the clock
# gates, where a hold check against the falling clock edge cannot be met by
# any delay. The release of a unit reset comes from the reset synchronizer on
# clk and stays timed by recovery, so only hold and removal from rst_n are
# left out.
set_false_path -hold -from [get_ports rst_n]

# TEST ENABLE
# The test enable of a unit is static: it is set before a test and held
# through it, and the top ties it low. No path from it is timed, and the top,
# which has no such port, finds none.
set test_enables [get_ports -quiet {*test_en}]
if {[llength $test_enables] > 0} {
  set_false_path -from $test_enables
}
