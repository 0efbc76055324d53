SYNTH_TOP ?= kal_top
SYNTH_DIR ?= build/synth
PNR_DIR ?= build/pnr
PNR_TARGET ?= finish
FLOW_HOME ?= $(error FLOW_HOME must name the flow directory of OpenROAD-flow-scripts)

.PHONY: synth pnr

# Whole design at the slow corner, through the unit scripts with the SRAM macros as timed black boxes
synth:
	$(MAKE) --no-print-directory synth-unit TOP=$(SYNTH_TOP) SYNTH_UNIT_DIR=$(SYNTH_DIR)

# Layout of one unit with the stock flow, for example make pnr UNIT=kal_regs
pnr:
	test -n "$(UNIT)"
	mkdir -p $(PNR_DIR)/$(UNIT)
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(UNIT) $(PNR_TARGET)
