# Planted-fault campaign

MUTANT_JOBS ?= 2
MUTANTS ?=
MUTANT_FLAGS ?=

.PHONY: mutants

# Run every row of the fault table, or the units or rows named in MUTANTS; a catching test that
# passed in the last make test of the same tree counts as its clean run
mutants: dv/mutants/mutants.rst
	$(PYTHON) dv/mutants/run.py --hook $(SIM_HOOK) --jobs $(MUTANT_JOBS) $(MUTANT_FLAGS) $(MUTANTS)
