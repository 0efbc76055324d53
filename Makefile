SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

PYTHON ?= python3
# Yosys abc can hang under a long TMPDIR.
export TMPDIR := /tmp

# Shipped builds: one file list per top, the top module named like the list
TOPS := $(sort $(basename $(notdir $(wildcard rtl/*.f))))
# Packages in dependency order: the shared ones first, then the unit packages that import them
PACKAGES_SHARED := rtl/kal_pkg.sv rtl/kal_tables_pkg.sv rtl/kal_regs_pkg.sv
PACKAGES := $(PACKAGES_SHARED) $(filter-out $(PACKAGES_SHARED),$(sort $(wildcard rtl/*_pkg.sv)))
SV_SOURCES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

# The macro models stand in for the PDK cells so lint needs no PDK, and yosys keeps them as black boxes as synthesis does.
MACRO_MODELS := $(sort $(wildcard dv/sim_models/RM_IHPSG13_*.sv))
MACROS := $(basename $(notdir $(MACRO_MODELS)))

LINT_WAIVERS := rtl/kal_lint.vlt
VERIBLE_FLAGS := --column_limit=120
ELAB_DIR := build/elab
PYTEST_FLAGS ?= -n auto

.PHONY: all ci lint lint-verilator lint-slang elab test formal format format-check tables accuracy false-detection

all: lint elab test

# Every check of CI, each run once. The coverage run is the test run, so the plain builds of `test` are not made.
# The other checks run beside it at a lower priority and take the cores the tests leave idle, and their output is
# printed when they end. The mutant run takes its unmutated results from the coverage run's junit file.
CI_DIR := build/ci
CI_BESIDE := lint elab formal mutants

ci:
	@rm -rf $(CI_DIR) $(COVERAGE_JUNIT)
	@mkdir -p $(CI_DIR); names=($(CI_BESIDE)); pids=(); SECONDS=0; \
	for name in "$${names[@]}"; do \
	  flags=(); if [[ $$name == mutants ]]; then flags=(MUTANTS_FLAGS="--baseline-from $(COVERAGE_JUNIT)"); fi; \
	  ( SECONDS=0; status=0; nice -n 10 $(MAKE) --no-print-directory $$name "$${flags[@]}" || status=$$?; \
	    echo "ci: $$name took $$SECONDS s"; exit $$status ) > $(CI_DIR)/$$name.log 2>&1 & \
	  pids+=($$!); \
	done; \
	failed=""; \
	$(MAKE) --no-print-directory coverage || failed=" coverage"; \
	echo "ci: coverage took $$SECONDS s"; \
	for i in "$${!names[@]}"; do \
	  wait $${pids[i]} || failed="$$failed $${names[i]}"; \
	  echo; cat $(CI_DIR)/$${names[i]}.log; \
	done; \
	echo "ci: $$SECONDS s in all"; \
	if [[ -n "$$failed" ]]; then echo "ci failed:$$failed"; exit 1; fi

lint: format-check lint-verilator lint-slang

# Each loop runs every top before it fails, so one run reports every failing top.
lint-verilator:
	@failed=""; \
	verilator --lint-only -Wall $(LINT_WAIVERS) $(PACKAGES) || failed="$$failed packages"; \
	for top in $(TOPS); do \
	  echo "verilator lint $$top"; \
	  verilator --lint-only -Wall --top-module $$top $(LINT_WAIVERS) $(MACRO_MODELS) -f rtl/$$top.f \
	    || failed="$$failed $$top"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "verilator lint failed:$$failed"; exit 1; fi

lint-slang:
	@failed=""; \
	slang -q -Werror --lint-only $(PACKAGES) || failed="$$failed packages"; \
	for top in $(TOPS); do \
	  echo "slang $$top"; \
	  slang -q -Werror --top $$top $(MACRO_MODELS) -f rtl/$$top.f || failed="$$failed $$top"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "slang failed:$$failed"; exit 1; fi

# Slang drives an undriven variable with constant x, and opt_clean turns that into a module-level connect, so
# such a connect is reported as an undriven net. The x defaults of proc's muxes are folded away first.
elab:
	@mkdir -p $(ELAB_DIR)
	@failed=""; \
	for top in $(TOPS); do \
	  echo "yosys elab $$top"; \
	  if ! yosys -q -l $(ELAB_DIR)/$$top.log -p " \
	    read_slang --ignore-assertions $(addprefix --blackboxed-module ,$(MACROS)) --top $$top \
	      $(MACRO_MODELS) -f rtl/$$top.f; \
	    hierarchy -check -top $$top; \
	    proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; \
	    check -assert; \
	    select -assert-none t:\$$mem t:\$$mem_v2; \
	    opt_expr -mux_undef; \
	    opt_clean; \
	    write_rtlil $(ELAB_DIR)/$$top.il"; then \
	    failed="$$failed $$top"; \
	  elif grep -nE "^  connect .*[0-9]+'[01xz]*[xz]" $(ELAB_DIR)/$$top.il; then \
	    echo "elab $$top: undriven net (driven by constant x)"; \
	    failed="$$failed $$top"; \
	  fi; \
	done; \
	if [[ -n "$$failed" ]]; then echo "elab failed:$$failed"; exit 1; fi

test:
	$(PYTHON) -m pytest $(PYTEST_FLAGS) dv/tests

# Proofs at small sizes; sby fails on a counterexample and on an undecided or timed-out task. Up to FORMAL_PARALLEL
# sby files run at once, each writing its exit code, and no sby file at all is a failure.
FORMAL_DIR := build/formal
FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_PARALLEL ?= 4

formal:
	@mkdir -p $(FORMAL_DIR)
	@if [[ -z "$(FORMAL_JOBS)" ]]; then echo "formal: no sby file in dv/formal"; exit 1; fi
	@for job in $(FORMAL_JOBS); do \
	  while (( $$(jobs -rp | wc -l) >= $(FORMAL_PARALLEL) )); do wait -n || true; done; \
	  rm -f $(FORMAL_DIR)/$$job.code; \
	  ( status=0; (cd dv/formal && sby -f --prefix ../../$(FORMAL_DIR)/$$job $$job.sby) > $(FORMAL_DIR)/$$job.log 2>&1 \
	    || status=$$?; echo $$status > $(FORMAL_DIR)/$$job.code ) & \
	done; \
	wait; \
	failed=""; \
	for job in $(FORMAL_JOBS); do \
	  echo "sby $$job"; \
	  [[ "$$(cat $(FORMAL_DIR)/$$job.code 2>/dev/null)" == 0 ]] || failed="$$failed $$job"; \
	  grep -E "summary|DONE" $(FORMAL_DIR)/$$job.log | tail -n 8; \
	done; \
	if [[ -n "$$failed" ]]; then echo "formal failed:$$failed"; exit 1; fi

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(SV_SOURCES)

format-check:
	verible-verilog-format $(VERIBLE_FLAGS) --verify --inplace $(SV_SOURCES)

tables:
	$(PYTHON) rtl/gen_kal_tables.py

# Statistical targets on the model, outside CI
accuracy:
	$(PYTHON) dv/stats.py accuracy

false-detection:
	$(PYTHON) dv/stats.py false-detection

include syn/unit.mk
include syn/synth.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include dv/gls/gls.mk
