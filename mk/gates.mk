# Gate-level test of the synthesized top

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
