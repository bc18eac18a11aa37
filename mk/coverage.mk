# Line, branch and cover-point coverage under Verilator

COVERAGE_OUT := build/coverage
COVERAGE_TARGET := 90
COVERAGE_JOBS ?= 3
COVERAGE_TIMEOUT ?= 2400
COVERAGE_LOG ?= $(COVERAGE_OUT)/tests.log
COVERAGE_LOGS ?= $(COVERAGE_LOG)
COVERAGE_HOOK := dv/verilator.py

# Every row with an RTL top level, since the model row runs pytest alone
COVERAGE_ROWS ?= $(shell awk '!/^\#/ && NF == 5 && $$2 != "-" {print $$1}' dv/tests.txt)

.PHONY: coverage coverage-report

# Run the rows with coverage, then merge and report. Only the named rows' data is removed first,
# so that rows run in parts keep the data of the parts before
coverage: $(DESIGN) $(MACROS) dv/tb/tb.f
	@mkdir -p $(COVERAGE_OUT)
	rm -f $(foreach r,$(COVERAGE_ROWS),$(COVERAGE_OUT)/$(r)/*/coverage.dat \
	  $(COVERAGE_OUT)/$(r)/*/*/coverage.dat)
	-VERILATOR_COVERAGE=1 $(PYTHON) dv/run_tests.py --hook $(COVERAGE_HOOK) --out $(COVERAGE_OUT) --jobs $(COVERAGE_JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) $(COVERAGE_ROWS) 2>&1 | tee $(COVERAGE_LOG)
	$(MAKE) --no-print-directory coverage-report COVERAGE_LOGS=$(COVERAGE_LOG)

# Merge each test's data and report rtl/ against the target; name every runner log of the rows.
# A module that the timing table splits leaves one file for each of its tests, a folder deeper
coverage-report:
	@echo "merging coverage data"
	rm -f $(COVERAGE_OUT)/merged.dat $(COVERAGE_OUT)/*.info
	files=$$(ls $(foreach r,$(COVERAGE_ROWS),$(COVERAGE_OUT)/$(r)/*/coverage.dat \
	  $(COVERAGE_OUT)/$(r)/*/*/coverage.dat) 2>/dev/null); \
	  test -n "$$files" && verilator_coverage --write $(COVERAGE_OUT)/merged.dat $$files
	verilator_coverage --filter-type line --write-info $(COVERAGE_OUT)/line.info \
	  $(COVERAGE_OUT)/merged.dat
	verilator_coverage --filter-type branch --write-info $(COVERAGE_OUT)/branch.info \
	  $(COVERAGE_OUT)/merged.dat
	$(PYTHON) dv/code_coverage/report.py --target $(COVERAGE_TARGET) --tests $(COVERAGE_LOGS) \
	  --info $(COVERAGE_OUT)/line.info $(COVERAGE_OUT)/branch.info --data $(COVERAGE_OUT)/merged.dat \
	  --uncovered $(COVERAGE_OUT)/uncovered.txt > $(COVERAGE_OUT)/report.txt; \
	  status=$$?; cat $(COVERAGE_OUT)/report.txt; exit $$status
