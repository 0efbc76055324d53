create_clock -name clk -period 10.4 [get_ports clk]
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 1.0 -clock clk $inputs
set_output_delay 1.0 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.01 [all_outputs]
