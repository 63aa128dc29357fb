# Whole pair array, 450 MHz, times in ps, for size and a first timing estimate
set period 2222
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Beat operands come straight from the scheduler output registers
set data_inputs [get_ports {bc_* pw_*}]
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset and the scan enable are left untimed here
set_false_path -from [get_ports {rst_n ar_test_en}]
