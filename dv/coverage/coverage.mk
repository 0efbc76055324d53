COVERAGE_DIR := build/coverage

.PHONY: coverage

# Only runs whose cocotb tests all passed are merged. The report and the check still run after a failing test,
# so every figure is printed, and then the target fails.
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@find $(COVERAGE_DIR) -path '*/run/*' \( -name coverage.dat -o -name results.xml \) -delete
	@tests=0; KAL_COVERAGE=1 $(PYTHON) -m pytest $(PYTEST_FLAGS) dv/tests || tests=$$?; \
	: > $(COVERAGE_DIR)/runs.txt; \
	for data in $$(find $(COVERAGE_DIR) -path '*/run/*' -name coverage.dat | sort); do \
	  results=$$(dirname $$data)/results.xml; \
	  if [[ -f $$results ]] && ! grep -q '<failure\|<error' $$results; then echo $$data >> $(COVERAGE_DIR)/runs.txt; \
	  else echo "coverage: $$data left out, its run failed"; fi; \
	done; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/runs.txt); \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null; \
	checked=0; $(PYTHON) dv/coverage/check.py $(COVERAGE_DIR)/merged.dat --report $(COVERAGE_DIR)/report.txt || checked=$$?; \
	if [[ $$tests -ne 0 ]]; then echo "coverage: some tests failed, see the pytest summary above"; fi; \
	[[ $$tests -eq 0 && $$checked -eq 0 ]]
