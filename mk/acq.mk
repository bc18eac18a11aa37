# Acquisition time under full load, outside CI

ACQ_TIME_OUT := build/acq-time

.PHONY: acq-time

# Run the 41-bin search of the time target alone in Verilator, as make test runs the long top-level
# tests; it takes about an hour there. Build it without coverage, which would lengthen the run by
# about 60%
acq-time: $(DESIGN) $(MACROS) dv/tb/tb.f
	@mkdir -p $(ACQ_TIME_OUT)
	@echo "full_verilator az_tb rtl/az_macros_sim.f,rtl/az_top.f,dv/tb/tb.f dv/tests/test_top_acq_time.py -" > $(ACQ_TIME_OUT)/tests.txt
	AZ_ACQ_TIME=full COCOTB_TEST_FILTER=AcqTime41Bins VERILATOR_COVERAGE=0 $(PYTHON) dv/run_tests.py --hook $(VERILATOR_HOOK) \
	  --table $(ACQ_TIME_OUT)/tests.txt --out $(ACQ_TIME_OUT) --timeout 21600 test_top_acq_time
