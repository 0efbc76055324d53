COVERAGE_DIR := build/coverage
# Pass or fail of every pytest node, which the mutant run of CI takes as its unmutated runs
COVERAGE_JUNIT := $(COVERAGE_DIR)/pytest.xml

.PHONY: coverage coverage-check

# Merge and check of the runs the last coverage run left. Only runs whose cocotb tests all passed are merged. A run
# without its coverage.dat, an empty merge, a line of the merge that is not a coverage point and a report without
# its total line all fail.
COVERAGE_CHECK = \
	: > $(COVERAGE_DIR)/runs.txt; \
	missing=0; \
	for results in $$(find $(COVERAGE_DIR) -path '*/run/*' -name results.xml | sort); do \
	  data=$$(dirname $$results)/coverage.dat; \
	  if grep -q '<failure\|<error' $$results; then echo "coverage: $$data left out, its run failed"; \
	  elif [[ ! -s $$data ]]; then echo "coverage: $$data is missing"; missing=1; \
	  else echo $$data >> $(COVERAGE_DIR)/runs.txt; fi; \
	done; \
	for data in $$(find $(COVERAGE_DIR) -path '*/run/*' -name coverage.dat | sort); do \
	  [[ -f $$(dirname $$data)/results.xml ]] || echo "coverage: $$data left out, its run has no results"; \
	done; \
	if [[ ! -s $(COVERAGE_DIR)/runs.txt ]]; then echo "coverage: no passing run to merge"; exit 1; fi; \
	echo "coverage: merging $$(wc -l < $(COVERAGE_DIR)/runs.txt) runs"; \
	rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/report.txt; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/runs.txt); \
	if ! grep -aq "^C '" $(COVERAGE_DIR)/merged.dat || LC_ALL=C grep -aqvE "^(\# SystemC::Coverage-3|C '.*' [0-9]+)$$" \
	  $(COVERAGE_DIR)/merged.dat; then echo "coverage: $(COVERAGE_DIR)/merged.dat is empty or has unparsed lines"; \
	  exit 1; fi; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null; \
	checked=0; $(PYTHON) dv/coverage/check.py $(COVERAGE_DIR)/merged.dat --report $(COVERAGE_DIR)/report.txt \
	  || checked=$$?; \
	if ! grep -qE '^total +[0-9]+/[0-9]+ +[0-9.]+% +[0-9]+/[0-9]+ +[0-9.]+%' $(COVERAGE_DIR)/report.txt; then \
	  echo "coverage: $(COVERAGE_DIR)/report.txt has no total line"; checked=1; fi; \
	[[ $$missing -eq 0 && $$checked -eq 0 ]]

# The test run on coverage builds, which is also the test run of CI. The report and the check still run after a
# failing test, so every figure is printed, and then the target fails. The junit file appears only when pytest has
# ended, and a crashed run leaves one without cases, so a reader waiting for it never takes a partial run.
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_JUNIT) $(COVERAGE_JUNIT).partial
	@find $(COVERAGE_DIR) -path '*/run/*' \( -name coverage.dat -o -name results.xml \) -delete
	@tests=0; KAL_COVERAGE=1 $(PYTHON) -m pytest $(PYTEST_FLAGS) --junitxml=$(COVERAGE_JUNIT).partial dv/tests \
	  || tests=$$?; \
	if [[ -f $(COVERAGE_JUNIT).partial ]]; then mv $(COVERAGE_JUNIT).partial $(COVERAGE_JUNIT); \
	else echo '<testsuites/>' > $(COVERAGE_JUNIT); fi; \
	checked=0; ( $(COVERAGE_CHECK) ) || checked=$$?; \
	if [[ $$tests -ne 0 ]]; then echo "coverage: pytest exited with $$tests, see the pytest summary above"; fi; \
	[[ $$tests -eq 0 && $$checked -eq 0 ]]

coverage-check:
	@$(COVERAGE_CHECK)
