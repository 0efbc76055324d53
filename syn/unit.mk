SYNTH_UNIT_DIR ?= build/synth-unit
SYNTH_UNIT_LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

.PHONY: synth-unit

# Synthesis and slow-corner timing of one top, for example make synth-unit TOP=kal_sort
synth-unit:
	test -n "$(TOP)"
	mkdir -p $(SYNTH_UNIT_DIR)
	TOP=$(TOP) OUT_DIR=$(SYNTH_UNIT_DIR) LIBERTY=$(SYNTH_UNIT_LIBERTY) \
	  yosys -q -l $(SYNTH_UNIT_DIR)/$(TOP).log -c syn/synth_unit.tcl
	TOP=$(TOP) NETLIST=$(SYNTH_UNIT_DIR)/$(TOP).v LIBERTY=$(SYNTH_UNIT_LIBERTY) \
	  sta -no_init -exit syn/sta_unit.tcl | tee $(SYNTH_UNIT_DIR)/$(TOP).sta
	grep -E "^ +[0-9]+ .* cells$$" $(SYNTH_UNIT_DIR)/$(TOP).stat
