`verilator_config

// Packages hold constants for every unit, and one build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/kal_*pkg.sv"
