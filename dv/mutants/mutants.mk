# MUTANTS
# Runs every row of dv/mutants/mutants.csv on its own copy of the RTL under build/mutants/.
MUTANTS_FLAGS ?=

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANTS_FLAGS)
