# Azurite-GNSS build and test

include tools/tools.mk

PYTHON ?= python3
JOBS ?= 2
TESTS ?=
TEST_FLAGS ?=
RANDOM_START_SEED ?= 1
CI_TIMES := build/ci_stage_times.txt
TOP := az_top
DESIGN := rtl/az_top.f
MACROS := rtl/az_macros_sim.f
BUILDS := full nb1 nb2 noweil noloop
PARAMS_full :=
PARAMS_nb1 := NUM_BANDS=1
PARAMS_nb2 := NUM_BANDS=2
PARAMS_noweil := HAS_WEIL=0
PARAMS_noloop := HAS_LOOP=0
MACRO_MODELS = $(shell grep -v '^\s*\(#\|//\)' $(MACROS))
LINT_FLAGS := --top-module $(TOP) lint/verilator.vlt -Wall
SLANG_FLAGS := --top $(TOP) -f lint/slang.f --error-limit=0 -Wextra -Werror

.PHONY: ci lint lint-docs test test-times elab synth synth-unit clean $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) elab-$(b))

# Run every check, even after one fails, and report the wall time and the processor time of each
# stage; the shell's children times include every process that the stage waited for
CPU_SECONDS = awk 'END { split($$0, t, /[ ms]+/); printf "%.0f", 60 * t[1] + t[2] + 60 * t[3] + t[4] }' \
  build/ci_times.txt

ci:
	@mkdir -p build
	@rm -f $(CI_TIMES)
	@failed=""; total=0; \
	for stage in lint test elab coverage mutants; do \
	  start=$$(date +%s); times > build/ci_times.txt; before=$$($(CPU_SECONDS)); \
	  case $$stage in lint|elab) parallel=-j$(JOBS);; *) parallel=;; esac; \
	  case $$stage in coverage) target=coverage-report;; *) target=$$stage;; esac; \
	  $(MAKE) --no-print-directory -k $$parallel $$target MUTANT_JOBS=$(JOBS) || failed="$$failed $$stage"; \
	  times > build/ci_times.txt; cpu=$$(( $$($(CPU_SECONDS)) - before )); total=$$(( total + cpu )); \
	  echo "$$stage $$(( $$(date +%s) - start )) s, CPU $$cpu s" >> $(CI_TIMES); \
	done; \
	echo "CPU of all stages $$total s" >> $(CI_TIMES); \
	echo "stage times:"; cat $(CI_TIMES); \
	if [ -n "$$failed" ]; then echo "make ci: failed:$$failed"; exit 1; fi

# Lint every shipped build with Verilator and slang, and check the reference documents
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-docs

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%: $(DESIGN) $(MACROS)
	@echo "lint $*: Verilator"
	verilator --lint-only $(LINT_FLAGS) $(addprefix -G,$(PARAMS_$*)) -f $(MACROS) -f $(DESIGN)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%: $(DESIGN) $(MACROS)
	@echo "lint $*: slang"
	slang $(SLANG_FLAGS) $(addprefix -G ,$(PARAMS_$*)) -f $(MACROS) -f $(DESIGN)

# Check the interface specification, the register header, the test plan and the design review
# against the RTL and the tests, and every make target that a document names
lint-docs: $(DESIGN) $(MACROS)
	@echo "lint: reference documents"
	$(PYTHON) dv/check_docs.py --build build/check_docs

# Rows that run in Verilator: the long top-level tests, because the simulator takes about six
# times as long on the full top level (tools/README.rst), on a model built without coverage; the
# register tests whose assertions sit in generate loops, so that both simulators check them; and a
# front-end and a sample FIFO test, which stand for the random-start copies of their rows. Verilator
# counts the line, branch and cover-point coverage of every unit model
VERILATOR_HOOK := dv/verilator.py
VERILATOR_ROWS := full_verilator host_verilator fe_phase0_verilator wrap_async_fifo_verilator
ROW_HOOKS := $(foreach r,$(VERILATOR_ROWS),--row-hook $(r)=$(VERILATOR_HOOK))

# Unit rows that the simulator runs only in part: their shortest job and every catching test of a
# planted fault, so that make mutants finds its clean runs. The simulator takes two to 3.5 times as
# long as Verilator on them, CI's processor budget cannot hold both whole runs, and their
# random-start copies run them whole in Verilator
PARTIAL_ROWS := acq_directed acq_model loop_model corr_2x2 weil codeng dma fe_capture

# Every unit row and the full build's smoke, host and reset modules run again in Verilator from
# its random initial state, as rows named ROW:rand, unless RANDOM_START_SEED is empty (dv/run_tests.py random_rows gives the rule)
RANDOM_START := $(if $(RANDOM_START_SEED),--random-start $(RANDOM_START_SEED) \
  --random-hook $(VERILATOR_HOOK) $(addprefix --partial-row ,$(PARTIAL_ROWS)))

# Run every unit and top-level test, the longest jobs first, with the formal proofs beside them
# unless TESTS names what to run
test: $(DESIGN) $(MACROS) dv/tb/tb.f
	$(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) $(ROW_HOOKS) --jobs $(JOBS) $(RANDOM_START) \
	  $(if $(TESTS),,$(FORMAL_ALSO)) $(TEST_FLAGS) $(TESTS)

# Run the tests and write their times into dv/test_times.txt, which orders and splits the jobs
test-times: $(DESIGN) $(MACROS) dv/tb/tb.f
	$(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) $(ROW_HOOKS) --jobs $(JOBS) --record-times \
	  $(RANDOM_START) $(TEST_FLAGS) $(TESTS)

# Elaborate every shipped build for synthesis
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: $(DESIGN) $(MACROS)
	@echo "elab $*: synthesis reads the design"
	$(call ELAB_CMD,$(TOP),$(PARAMS_$*),$(DESIGN),$(MACRO_MODELS))

# Synthesize the full build at the core clock and report the worst slack
synth: $(DESIGN) $(MACROS) syn/constraints.sdc
	mkdir -p build/synth
	$(call SYNTH_CMD,$(TOP),$(PARAMS_full),$(DESIGN),$(basename $(notdir $(MACRO_MODELS))),build/synth)

# Synthesize one unit at the core clock, for example
# make synth-unit UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=13 NUM_BANDS=2"
UNIT ?=
PARAMS ?=
UNIT_DIR = build/synth/$(UNIT)
UNIT_LIST = $(firstword $(filter-out $(DESIGN),$(shell grep -l '^rtl/$(UNIT)\.sv' rtl/*.f)))

synth-unit: syn/unit.sdc $(MACROS)
	$(if $(UNIT_LIST),,$(error no file list in rtl/ names rtl/$(UNIT).sv; set UNIT))
	mkdir -p $(UNIT_DIR)
	printf '+incdir+rtl\nrtl/az_pkg.sv\n-f rtl/az_wrappers.f\n-f %s\n' $(UNIT_LIST) > $(UNIT_DIR)/files.f
	$(call SYNTH_CMD,$(UNIT),$(PARAMS),$(UNIT_DIR)/files.f,$(basename $(notdir $(MACRO_MODELS))),$(UNIT_DIR),syn/unit.sdc)

clean:
	rm -rf build

include $(wildcard mk/*.mk)

$(DESIGN) $(MACROS) dv/tb/tb.f:
	$(error missing $@)
