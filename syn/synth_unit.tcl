set top $::env(TOP)
set out $::env(OUT_DIR)
set liberty $::env(LIBERTY)

# The SRAM macros stay black boxes, with their ports taken from the macro Liberty files
set macro_liberty {}
if {[info exists ::env(MACRO_LIBERTY)]} {
  set macro_liberty $::env(MACRO_LIBERTY)
}
yosys read_liberty -lib $liberty
foreach macro $macro_liberty {
  yosys read_liberty -lib $macro
}
# Top parameters as NAME=VALUE pairs, for the reduced sizes of the layout runs
set params {}
if {[info exists ::env(PARAMS)]} {
  foreach param $::env(PARAMS) {
    lappend params -G $param
  }
}
yosys read_slang -DSYNTHESIS -f rtl/$top.f --top $top {*}$params
yosys hierarchy -check -top $top
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert

yosys synth -top $top -flatten
yosys dfflibmap -liberty $liberty
yosys abc -liberty $liberty -D 10400
yosys opt_clean -purge

# Flops take the name of the register they hold, so timing can be reported per stage.
yosys rename -wire t:sg13g2_df*
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys check -assert
yosys tee -o $out/$top.stat stat -liberty $liberty
yosys write_verilog -noattr $out/$top.v
