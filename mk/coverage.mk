# Line, branch and cover-point coverage under Verilator

COVERAGE_OUT := build/coverage
COVERAGE_TARGET := 90
COVERAGE_JOBS ?= 3
COVERAGE_TIMEOUT ?= 3600
COVERAGE_RESULTS ?= build/test/results.json

.PHONY: coverage coverage-report

# Run the rows that make test runs in Verilator, and only those, then merge and report
coverage: $(DESIGN) $(MACROS) dv/tb/tb.f
	@mkdir -p $(COVERAGE_OUT)
	-$(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) $(ROW_HOOKS) $(RANDOM_START) \
	  --only-hook $(VERILATOR_HOOK) --out $(COVERAGE_OUT) --jobs $(COVERAGE_JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) $(TESTS) 2>&1 | tee $(COVERAGE_OUT)/tests.log
	$(MAKE) --no-print-directory coverage-report COVERAGE_RESULTS=$(COVERAGE_OUT)/results.json

# Merge the data that every Verilator job of the run in COVERAGE_RESULTS left, make test's by
# default, and report rtl/ against the target. A job without data fails the report
coverage-report:
	@mkdir -p $(COVERAGE_OUT)
	@echo "coverage: merging the data of the Verilator jobs in $(COVERAGE_RESULTS)"
	rm -f $(COVERAGE_OUT)/merged.dat $(COVERAGE_OUT)/*.info $(COVERAGE_OUT)/report.txt
	$(PYTHON) dv/code_coverage/report.py --results $(COVERAGE_RESULTS) --list-data \
	  > $(COVERAGE_OUT)/data.txt
	verilator_coverage --write $(COVERAGE_OUT)/merged.dat $$(cat $(COVERAGE_OUT)/data.txt)
	verilator_coverage --filter-type line --write-info $(COVERAGE_OUT)/line.info \
	  $(COVERAGE_OUT)/merged.dat
	verilator_coverage --filter-type branch --write-info $(COVERAGE_OUT)/branch.info \
	  $(COVERAGE_OUT)/merged.dat
	$(PYTHON) dv/code_coverage/report.py --target $(COVERAGE_TARGET) --results $(COVERAGE_RESULTS) \
	  --info $(COVERAGE_OUT)/line.info $(COVERAGE_OUT)/branch.info --data $(COVERAGE_OUT)/merged.dat \
	  --uncovered $(COVERAGE_OUT)/uncovered.txt > $(COVERAGE_OUT)/report.txt; \
	  status=$$?; cat $(COVERAGE_OUT)/report.txt; exit $$status
