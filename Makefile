# Azurite-GNSS build and test

include tools/tools.mk

PYTHON ?= python3
JOBS ?= 2
TESTS ?=
TOP := az_top
DESIGN := rtl/az_top.f
MACROS := rtl/az_macros_sim.f
BUILDS := full nb1 noweil noloop
PARAMS_full :=
PARAMS_nb1 := NUM_BANDS=1
PARAMS_noweil := HAS_WEIL=0
PARAMS_noloop := HAS_LOOP=0
MACRO_MODELS = $(shell grep -v '^\s*\(#\|//\)' $(MACROS))
LINT_FLAGS := --top-module $(TOP) lint/verilator.vlt -Wall
SLANG_FLAGS := --top $(TOP) -f lint/slang.f --error-limit=0 -Wextra -Werror

.PHONY: ci lint test elab synth clean $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) elab-$(b))

# Run all three checks, even after one fails
ci:
	$(MAKE) -k lint test elab

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%: $(DESIGN) $(MACROS)
	@echo "lint $*: Verilator"
	verilator --lint-only $(LINT_FLAGS) $(addprefix -G,$(PARAMS_$*)) -f $(MACROS) -f $(DESIGN)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%: $(DESIGN) $(MACROS)
	@echo "lint $*: slang"
	slang $(SLANG_FLAGS) $(addprefix -G ,$(PARAMS_$*)) -f $(MACROS) -f $(DESIGN)

# Run every unit and top-level test through the simulator
test: $(DESIGN) $(MACROS) dv/tb/tb.f
	$(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) --jobs $(JOBS) $(TESTS)

# Elaborate every shipped build for synthesis
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: $(DESIGN) $(MACROS)
	@echo "elab $*: synthesis reads the design"
	$(call ELAB_CMD,$(TOP),$(PARAMS_$*),$(DESIGN),$(MACRO_MODELS))

# Synthesize the full build at the core clock and report the worst slack
synth: $(DESIGN) $(MACROS) syn/constraints.sdc
	mkdir -p build/synth
	$(call SYNTH_CMD,$(TOP),$(PARAMS_full),$(DESIGN),$(basename $(notdir $(MACRO_MODELS))),build/synth)

clean:
	rm -rf build

$(DESIGN) $(MACROS) dv/tb/tb.f:
	$(error missing $@)
