yosys -import

set top $::env(TOP)
set out $::env(OUT_DIR)
set liberty $::env(LIBERTY)
set file_list $::env(FILE_LIST)

# Reduced array sizes come in as NAME=VALUE pairs
set params {}
if {[info exists ::env(PARAMS)]} {
  foreach pair $::env(PARAMS) {
    lappend params -G $pair
  }
}

read_liberty -lib $liberty
read_slang -DSYNTHESIS {*}$params -f $file_list --top $top
hierarchy -check -top $top
yosys proc
select -assert-none t:\$dlatch* t:\$adlatch* t:\$sr*
check -assert

synth -top $top -flatten
select -assert-none t:\$mem t:\$mem_v2
dfflibmap -liberty $liberty
abc -liberty $liberty -D 10400
opt_clean -purge

# Flop names follow the registers they hold, so timing can be grouped by register
yosys rename -wire t:sg13g2_df*
hilomap -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
check -assert
tee -o $out/$top.stat stat -liberty $liberty
write_verilog -noattr $out/$top.v
