GLS_DIR ?= build/gls
GLS_NETLIST ?= $(SYNTH_DIR)/kal_top.v
GLS_LIBERTY ?= $(SYNTH_UNIT_LIBERTY)
GLS_CELL_MODELS ?= $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/*.v)
GLS_JOBS ?= 4

.PHONY: gls gls-netlist gls-top gls-reset gls-unit

# Gate-level checks of the synthesized netlist of make synth, outside CI
gls: gls-reset gls-top

gls-netlist: $(GLS_DIR)/kal_top_flat.v

$(GLS_NETLIST):
	@echo "gls: $@ is missing, run make synth first"
	@exit 1

$(GLS_DIR)/kal_top_flat.v: $(GLS_NETLIST) dv/gls/gls_flat.tcl
	mkdir -p $(GLS_DIR)
	TOP=kal_top NETLIST=$(GLS_NETLIST) OUT=$@ LIBERTY=$(GLS_LIBERTY) MACRO_LIBERTY="$(SYNTH_UNIT_MACRO_LIBERTY)" \
	  yosys -q -l $(GLS_DIR)/kal_top_flat.log -c dv/gls/gls_flat.tcl

# One PDCCH job on Verilator, with the cells mapped back to plain gates from their Liberty functions
gls-top: gls-netlist
	KAL_GLS_NETLIST=$(CURDIR)/$(GLS_DIR)/kal_top_flat.v KAL_GLS_BUILD=$(CURDIR)/$(GLS_DIR)/sim KAL_GLS_JOBS=$(GLS_JOBS) \
	  $(PYTHON) -m pytest -p no:cacheprovider dv/gls/test_gls_top.py

# Reset from X on Icarus with the PDK cell models. A failed macro assertion prints ERROR and fails the run.
gls-reset: $(GLS_NETLIST)
	@test -n "$(GLS_CELL_MODELS)" || { echo "gls: no cell models under PDK_ROOT"; exit 1; }
	mkdir -p $(GLS_DIR)/reset
	$(PYTHON) dv/gls/icarus_models.py $(GLS_DIR)/reset/models $(MACRO_MODELS)
	iverilog -g2012 -gno-specify -o $(GLS_DIR)/reset/kal_gls_reset_tb.vvp -s kal_gls_reset_tb \
	  dv/gls/kal_gls_reset_tb.sv $(GLS_NETLIST) $(GLS_CELL_MODELS) $(addprefix $(GLS_DIR)/reset/models/,$(notdir $(MACRO_MODELS))) \
	  2>&1 | { grep -v "sorry: ifnone with an edge-sensitive path" || true; } | tee $(GLS_DIR)/reset/compile.log
	vvp -n $(GLS_DIR)/reset/kal_gls_reset_tb.vvp | tee $(GLS_DIR)/reset/sim.log
	@! grep -q "^ERROR" $(GLS_DIR)/reset/sim.log || { echo "gls-reset: assertion failures in the macro models"; exit 1; }
	@grep -q "^kal_gls_reset_tb PASS" $(GLS_DIR)/reset/sim.log

# One unit netlist of make synth-unit under that unit's own cocotb tests, for example
# make gls-unit UNIT=kal_regs TEST=test_regs
gls-unit:
	test -n "$(UNIT)" -a -n "$(TEST)"
	test -f $(SYNTH_UNIT_DIR)/$(UNIT).v || $(MAKE) --no-print-directory synth-unit TOP=$(UNIT)
	mkdir -p $(GLS_DIR)
	TOP=$(UNIT) NETLIST=$(SYNTH_UNIT_DIR)/$(UNIT).v OUT=$(GLS_DIR)/$(UNIT)_flat.v LIBERTY=$(GLS_LIBERTY) \
	  MACRO_LIBERTY="$(SYNTH_UNIT_MACRO_LIBERTY)" yosys -q -l $(GLS_DIR)/$(UNIT)_flat.log -c dv/gls/gls_flat.tcl
	KAL_GLS_UNIT=$(UNIT) KAL_GLS_TEST=$(TEST) $(PYTHON) -m pytest -p no:cacheprovider dv/gls/test_gls_unit.py
