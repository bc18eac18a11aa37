# Gate-level tests of the synthesized top and of routed units

GATES_OUT := build/gates
# The smoke test needs about 25,000 core cycles, nine hours at the netlist's speed, so the default is
# the register test of about 500 cycles
GATES_TEST ?= test_top_host
GATES_FILTER ?= RegisterResetAndAccess
GATES_TIMEOUT ?= 14400
GATES_SOURCES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/macros/*.sv) syn/constraints.sdc tools/synth.tcl

.PHONY: gates gates-synth

# Run one top-level test on the netlist, from X, with the cell and RAM models
gates: $(GATES_OUT)/netlist.f dv/gates/gates.f $(MACROS)
	@echo "netlist az_tb $(MACROS),$<,dv/gates/gates.f dv/tests/$(GATES_TEST).py -" > $(GATES_OUT)/tests.txt
	@echo "gates: running $(GATES_TEST) $(GATES_FILTER) on the netlist"
	COCOTB_TEST_FILTER=$(GATES_FILTER) /usr/bin/time -v -o $(GATES_OUT)/sim_time.txt \
	  $(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) \
	  --table $(GATES_OUT)/tests.txt --out $(GATES_OUT) --jobs 1 --timeout $(GATES_TIMEOUT) $(GATES_TEST)
	@grep -E 'Elapsed|Maximum resident' $(GATES_OUT)/sim_time.txt

gates-synth: $(GATES_OUT)/az_top.v

# Synthesize the full build as make synth does, in a folder of its own
$(GATES_OUT)/az_top.v: $(GATES_SOURCES)
	@mkdir -p $(GATES_OUT)
	@echo "gates: synthesizing $(TOP) into $(GATES_OUT)"
	/usr/bin/time -v -o $(GATES_OUT)/synth_time.txt \
	  $(call SYNTH_CMD,$(TOP),$(PARAMS_full),$(DESIGN),$(basename $(notdir $(MACRO_MODELS))),$(GATES_OUT)) \
	  > $(GATES_OUT)/synth.log 2>&1 || { tail -20 $(GATES_OUT)/synth.log; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(GATES_OUT)/synth_time.txt

# Rename the netlist's top so that the wrapper in dv/gates takes the RTL's place
$(GATES_OUT)/netlist.f: $(GATES_OUT)/az_top.v tools/tools.mk
	$(if $(ASAP7_CELL_MODELS),,$(error no ASAP7 cell models found; set FLOW_HOME))
	sed 's/^module $(TOP)\b/module $(TOP)_netlist/' $< > $(GATES_OUT)/$(TOP)_netlist.v
	@grep -q '^module $(TOP)_netlist\b' $(GATES_OUT)/$(TOP)_netlist.v || { echo "no module $(TOP) in $<"; exit 1; }
	{ printf '%s\n' $(GATES_SIM_OPTIONS); printf -- '-v %s\n' $(ASAP7_CELL_MODELS); \
	  echo $(GATES_OUT)/$(TOP)_netlist.v; } > $@

# Unit tests on a routed unit, outside CI, for example make gates-routed UNIT=az_fe after
# make pnr UNIT=az_fe. Only the unit is a netlist, and the rest of its testbench stays RTL.
ROUTED_OUT ?= build/gates_routed/$(UNIT)
ROUTED_TIMEOUT ?= 14400
ROUTED_ROWS_az_fe := fe_phase0 fe_phase_mid fe_phase_end fe_jitter fe_agc fe_capture
ROUTED_ROWS_az_dispatch := host
ROUTED_ROWS ?= $(ROUTED_ROWS_$(UNIT))
ROUTED_PARAMS = $(shell cat $(PNR_DIR)/params.txt 2>/dev/null)

# Test modules to run instead of the rows whole, for example ROUTED_TESTS=test_dispatch
ROUTED_TESTS ?=

.PHONY: gates-routed

gates-routed: dv/tests.txt dv/gates/routed_table.py
	$(if $(ROUTED_ROWS),,$(error no rows run on a routed $(UNIT); set UNIT to one with ROUTED_ROWS_<unit> in mk/gates.mk))
	$(if $(wildcard dv/gates/$(UNIT).sv),,$(error no wrapper dv/gates/$(UNIT).sv for the routed $(UNIT)))
	$(if $(ASAP7_CELL_MODELS),,$(error no ASAP7 cell models found; set FLOW_HOME))
	@test -f $(PNR_RESULTS)/6_final.v -a -f $(PNR_DIR)/params.txt \
	  || { echo "gates-routed $(UNIT): FAIL, no routed netlist; run make pnr UNIT=$(UNIT) first"; exit 1; }
	@diff -rq -x '*.f' rtl $(PNR_DIR)/rtl \
	  || { echo "gates-routed $(UNIT): FAIL, rtl/ has changed since the layout; run make pnr again"; exit 1; }
	@rm -rf $(ROUTED_OUT)
	@mkdir -p $(ROUTED_OUT)

# Rename the routed top so that the wrapper takes the RTL's place, and give the wrapper the
# parameters of the layout
	@echo "gates-routed $(UNIT): netlist $(PNR_RESULTS)/6_final.v, parameters: $(or $(ROUTED_PARAMS),defaults)"
	@sed 's/^module $(UNIT)\b/module $(UNIT)_netlist/' $(PNR_RESULTS)/6_final.v > $(ROUTED_OUT)/$(UNIT)_netlist.v
	@test "$$(grep -c '^module ' $(ROUTED_OUT)/$(UNIT)_netlist.v)" = 1 \
	  -a "$$(grep -c '^module $(UNIT)_netlist\b' $(ROUTED_OUT)/$(UNIT)_netlist.v)" = 1 \
	  || { echo "gates-routed $(UNIT): FAIL, the routed netlist is not one module $(UNIT)"; exit 1; }
	@{ printf '%s\n' $(ROUTED_SIM_OPTIONS) $(addprefix +define+AZ_NETLIST_,$(ROUTED_PARAMS)); \
	  printf -- '-v %s\n' $(ASAP7_CELL_MODELS); \
	  echo $(ROUTED_OUT)/$(UNIT)_netlist.v; echo dv/gates/az_known_count.sv; \
	  echo dv/gates/$(UNIT).sv; } > $(ROUTED_OUT)/netlist.f

	$(PYTHON) dv/gates/routed_table.py --unit $(UNIT) --netlist-list $(ROUTED_OUT)/netlist.f \
	  --out $(ROUTED_OUT) $(ROUTED_ROWS)
	@echo "gates-routed $(UNIT): running $(or $(ROUTED_TESTS),$(ROUTED_ROWS)) on the netlist, $(JOBS) jobs"
	$(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) --table $(ROUTED_OUT)/tests.txt --out $(ROUTED_OUT) \
	  --jobs $(JOBS) --timeout $(ROUTED_TIMEOUT) $(or $(ROUTED_TESTS),$(addprefix routed_,$(ROUTED_ROWS)))
