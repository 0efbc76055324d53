read_liberty $::env(LIBERTY)
read_verilog $::env(NETLIST)
link_design $::env(TOP)

# A combinational block is timed port to port against a virtual clock
create_clock -name clk -period $::env(PERIOD)
set_input_delay 0 -clock clk [all_inputs]
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs]
set_load 0.01 [all_outputs]

report_checks -path_delay max -digits 3
report_worst_slack -max -digits 3
