set clk_period 10.4
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# PORTS
set inputs [all_inputs -no_clocks]
set_input_delay -max 2.0 -clock clk $inputs
set_input_delay -min 0.3 -clock clk $inputs
set_output_delay -max 2.0 -clock clk [all_outputs]
set_output_delay -min -0.3 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.01 [all_outputs]
