GLS_DIR ?= build/gls
GLS_NETLIST ?= $(SYNTH_DIR)/kal_top.v
GLS_LIBERTY ?= $(SYNTH_UNIT_LIBERTY)
GLS_CELL_MODELS ?= $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/*.v)
GLS_JOBS ?= 4

# Units whose outputs reach a control output of the block or a handshake of another unit, each checked leaving
# reset from X on Icarus
GLS_RESET_UNITS ?= kal_regs kal_jobq kal_enc kal_llr_in kal_srch kal_cons kal_rrec kal_sort kal_list kal_dec kal_leaf \
  kal_tree
# Unit netlists run in kal_top, one build per group, with commas between the units of a group. The larger units go
# at most two to a build, and kal_list with kal_rrec took 5.6 GB in its two compilers with GLS_JOBS=2.
GLS_TOP_GROUPS ?= kal_regs,kal_jobq,kal_llr_in,kal_dec kal_leaf,kal_enc kal_sort kal_list,kal_rrec kal_cons,kal_srch \
  kal_tree

.PHONY: gls gls-netlist gls-top gls-top-full gls-reset gls-reset-top gls-unit gls-tools

# Gate-level checks on the unit netlists of make synth-unit, outside CI. The flat netlist of make synth does not fit
# this machine in a simulator, so the targets on it (gls-top-full, gls-reset-top) are kept apart.
gls: gls-reset gls-top

gls-tools:
	@for tool in yosys slang openroad verilator iverilog vvp $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "gls: $$tool is not on PATH"; exit 1; }; \
	done
	@$(PYTHON) -c "import cocotb, cocotb_tools, pytest" 2> /dev/null \
	  || { echo "gls: cocotb or pytest is missing"; exit 1; }
	@test -n "$(GLS_CELL_MODELS)" || { echo "gls: no cell models under PDK_ROOT"; exit 1; }
	@for file in $(GLS_LIBERTY) $(SYNTH_UNIT_MACRO_LIBERTY); do \
	  test -f $$file || { echo "gls: $$file is missing"; exit 1; }; \
	done

# A unit netlist is made again when a file of the unit's list changes. It is kept after a gls-top run, which would
# otherwise delete it as an intermediate of the flat netlist.
.PRECIOUS: $(SYNTH_UNIT_DIR)/%.v
unit_sources = $(shell cat rtl/$(1).f)
.SECONDEXPANSION:
$(SYNTH_UNIT_DIR)/%.v: rtl/%.f $$(call unit_sources,$$*) syn/synth_unit.tcl
	$(MAKE) --no-print-directory synth-unit TOP=$*

# Cells become plain gates and flops from their Liberty functions, for Verilator.
$(GLS_DIR)/%_flat.v: $(SYNTH_UNIT_DIR)/%.v dv/gls/gls_flat.tcl
	mkdir -p $(GLS_DIR)
	TOP=$* NETLIST=$< OUT=$@ LIBERTY=$(GLS_LIBERTY) MACRO_LIBERTY="$(SYNTH_UNIT_MACRO_LIBERTY)" \
	  yosys -q -l $(GLS_DIR)/$*_flat.log -c dv/gls/gls_flat.tcl

# Reset from X on Icarus with the PDK cell models, one unit netlist at a time, or one with UNIT=kal_regs
gls-reset: gls-tools
	@failed=""; \
	for unit in $(or $(UNIT),$(GLS_RESET_UNITS)); do \
	  echo "gls-reset $$unit"; \
	  $(MAKE) --no-print-directory $(SYNTH_UNIT_DIR)/$$unit.v \
	    && KAL_GLS_UNIT=$$unit KAL_GLS_NETLIST=$(CURDIR)/$(SYNTH_UNIT_DIR)/$$unit.v \
	      KAL_GLS_CELL_MODELS="$(GLS_CELL_MODELS)" KAL_GLS_BUILD=$(CURDIR)/$(GLS_DIR)/reset_$$unit \
	      $(PYTHON) -m pytest -p no:cacheprovider dv/gls/test_gls_reset.py \
	    || failed="$$failed $$unit"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "gls-reset failed:$$failed"; exit 1; fi

# The PDCCH and UCI jobs of test_gls_top.py on kal_top from RTL with the unit netlists of each group in place of their
# RTL, or of one group with GROUP=kal_regs,kal_jobq
gls-top: gls-tools
	@failed=""; \
	for group in $(or $(GROUP),$(GLS_TOP_GROUPS)); do \
	  units="$${group//,/ }"; \
	  echo "gls-top $$units"; \
	  $(MAKE) --no-print-directory $$(printf "$(GLS_DIR)/%s_flat.v " $$units) \
	    && KAL_GLS_UNITS="$$units" KAL_GLS_NETLIST_DIR=$(CURDIR)/$(GLS_DIR) KAL_GLS_JOBS=$(GLS_JOBS) \
	      KAL_GLS_BUILD=$(CURDIR)/$(GLS_DIR)/top_$${group//,/-} \
	      $(PYTHON) -m pytest -p no:cacheprovider dv/gls/test_gls_top.py::test_gls_top_units \
	    || failed="$$failed $$group"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "gls-top failed:$$failed"; exit 1; fi

# One unit netlist under that unit's own cocotb tests, for example make gls-unit UNIT=kal_regs, which runs test_regs
# unless TEST names another module. The kal_enc and kal_srch tests drive kal_enc_tb and kal_srch_tb, which are built
# from RTL around the netlist.
gls-unit: gls-tools
	@test -n "$(UNIT)" || { echo "gls-unit: set UNIT"; exit 1; }
	$(MAKE) --no-print-directory $(GLS_DIR)/$(UNIT)_flat.v
	KAL_GLS_UNIT=$(UNIT) KAL_GLS_TEST=$(or $(TEST),test_$(UNIT:kal_%=%)) \
	  KAL_GLS_NETLIST=$(CURDIR)/$(GLS_DIR)/$(UNIT)_flat.v \
	  $(PYTHON) -m pytest -p no:cacheprovider dv/gls/test_gls_unit.py

# WHOLE-BLOCK NETLIST
gls-netlist: $(GLS_DIR)/kal_top_flat.v

$(GLS_NETLIST):
	@echo "gls: $@ is missing, run make synth first"
	@exit 1

$(GLS_DIR)/kal_top_flat.v: $(GLS_NETLIST) dv/gls/gls_flat.tcl
	mkdir -p $(GLS_DIR)
	TOP=kal_top NETLIST=$(GLS_NETLIST) OUT=$@ LIBERTY=$(GLS_LIBERTY) MACRO_LIBERTY="$(SYNTH_UNIT_MACRO_LIBERTY)" \
	  yosys -q -l $(GLS_DIR)/kal_top_flat.log -c dv/gls/gls_flat.tcl

gls-top-full: gls-tools gls-netlist
	KAL_GLS_NETLIST=$(CURDIR)/$(GLS_DIR)/kal_top_flat.v KAL_GLS_BUILD=$(CURDIR)/$(GLS_DIR)/sim KAL_GLS_JOBS=$(GLS_JOBS) \
	  $(PYTHON) -m pytest -p no:cacheprovider dv/gls/test_gls_top.py::test_gls_top

# A failed macro assertion prints ERROR and fails the run.
gls-reset-top: gls-tools $(GLS_NETLIST)
	mkdir -p $(GLS_DIR)/reset
	$(PYTHON) dv/gls/icarus_models.py $(GLS_DIR)/reset/models $(MACRO_MODELS)
	iverilog -g2012 -gno-specify -o $(GLS_DIR)/reset/kal_gls_reset_tb.vvp -s kal_gls_reset_tb \
	  dv/gls/kal_gls_reset_tb.sv $(GLS_NETLIST) $(GLS_CELL_MODELS) \
	  $(addprefix $(GLS_DIR)/reset/models/,$(notdir $(MACRO_MODELS))) \
	  2>&1 | { grep -v "sorry: ifnone with an edge-sensitive path" || true; } | tee $(GLS_DIR)/reset/compile.log
	vvp -n $(GLS_DIR)/reset/kal_gls_reset_tb.vvp | tee $(GLS_DIR)/reset/sim.log
	@! grep -q "^ERROR" $(GLS_DIR)/reset/sim.log \
	  || { echo "gls-reset-top: assertion failures in the macro models"; exit 1; }
	@grep -q "^kal_gls_reset_tb PASS" $(GLS_DIR)/reset/sim.log
