`verilator_config

// The two-port macro model writes its array from both port clocks, as the macro does.
lint_off -rule MULTIDRIVEN -file "*/dv/sim_models/*"

// The macro models stand in for PDK cells and are not part of the RTL.
coverage_off -file "*/dv/sim_models/*"
