# The op fields select tens of thousands of multiplexer inputs, so high-fanout nets are buffered
# before timing, as the floorplan step of the layout flow does.
read_lef $::env(TECH_LEF)
read_lef $::env(CELL_LEF)
read_liberty $::env(LIBERTY)
read_verilog $::env(NETLIST)
link_design $::env(TOP)

create_clock -name clk -period $::env(PERIOD) [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 1.0 -clock clk $inputs
set_output_delay 1.0 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs

set_max_fanout 16 [current_design]
buffer_ports -inputs
repair_design -pre_placement -buffer_gain 4.0
write_verilog $::env(OUT_NETLIST)
