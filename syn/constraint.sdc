set clk_period 10.4
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# PORTS
# Port delays are taken against the clock pin of one of the unit's flops, so that after clock-tree synthesis they
# see the clock as the flops do. An output changes no earlier than that edge (0.1 ns minimum output delay against
# the 0.1 ns hold uncertainty) and an input is assumed to change no earlier than it, so a path between two units pays
# its hold guard once, in the receiving unit. This assumes the top-level tree clocks both reference flops together.
set flops [get_cells -filter "ref_name =~ sg13g2_*" [all_registers -edge_triggered -cells]]
set ref_pin [lindex [get_pins -of_objects $flops -filter "is_clock"] 0]
set inputs [all_inputs -no_clocks]
set_input_delay -max 2.0 -clock clk -reference_pin $ref_pin $inputs
set_input_delay -min 0.0 -clock clk -reference_pin $ref_pin $inputs
set_output_delay -max 2.0 -clock clk -reference_pin $ref_pin [all_outputs]
set_output_delay -min 0.1 -clock clk -reference_pin $ref_pin [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.01 [all_outputs]
