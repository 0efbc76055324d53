set clk_period 10.4
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# PORTS
# Every port delay is measured against the clock as the unit's flops see it, at the clock pin of one of its flops,
# which is the ideal clock before clock-tree synthesis and the propagated clock after it. One hold budget holds at
# every unit boundary: with the 0.1 ns hold uncertainty, the minimum output delay of 0.1 ns guarantees that an
# output changes no earlier than that clock edge, and the minimum input delay of 0 assumes exactly that, so a path
# across a boundary pays its hold guard once, in the receiving unit.
set ref_pin [lindex [get_pins -of_objects [all_registers -edge_triggered -cells] -filter "is_clock"] 0]
set inputs [all_inputs -no_clocks]
set_input_delay -max 2.0 -clock clk -reference_pin $ref_pin $inputs
set_input_delay -min 0.0 -clock clk -reference_pin $ref_pin $inputs
set_output_delay -max 2.0 -clock clk -reference_pin $ref_pin [all_outputs]
set_output_delay -min 0.1 -clock clk -reference_pin $ref_pin [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.01 [all_outputs]
