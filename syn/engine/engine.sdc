# Pair engine alone, 450 MHz, times in ps
set period 2222
create_clock -name clk -period $period [get_ports {clk_capture clk_front clk_back}]
set_clock_uncertainty 100 [get_clocks clk]

# The row operands come straight from the scheduler registers through the array fan-out
set data_inputs [get_ports {pe_row_* pe_col_* pe_cone2_s5 pe_floor2_s5 pe_pt2_s5}]
set_input_delay -clock clk -max 700 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset is left untimed until its tree is built
set_false_path -from [get_ports rst_n]
