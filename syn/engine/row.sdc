# One engine row alone, 450 MHz, times in ps
set period 2222
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

set data_inputs [get_ports {pr_capture_en pr_en pr_row_* pr_col_* pr_cone2_s5 pr_floor2_s5 pr_pt2_s5}]
set_input_delay -clock clk -max 700 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset and the scan enable are left untimed here
set_false_path -from [get_ports {rst_n test_en}]
