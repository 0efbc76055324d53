set top $::env(TOP)
set netlist $::env(NETLIST)
set liberty $::env(LIBERTY)
set out $::env(OUT)

# CELL FUNCTIONS
# Cells become modules built from their Liberty functions, so Verilator needs no UDPs. The clock-gate cells have no
# function there and come out undriven, so the check below fails if the netlist uses one.
yosys read_liberty -ignore_miss_func $liberty
foreach macro $::env(MACRO_LIBERTY) {
  yosys read_liberty -lib $macro
}

# FLAT NETLIST
yosys read_verilog $netlist
yosys hierarchy -check -top $top
yosys flatten
yosys opt_clean -purge
# Single-bit nets keep Verilator from seeing false loops through a bus
yosys splitnets
yosys check -assert
yosys tee -o $out.stat stat
yosys write_verilog -noattr $out
