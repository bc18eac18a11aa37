# Place and route of one unit, outside CI

PNR_OUT ?= build/pnr
PNR_CORES ?= 3
PNR_BOXES ?=
PNR_DIR = $(PNR_OUT)/$(UNIT)
PNR_NETLIST = $(PNR_DIR)/$(if $(PNR_BOXES),lifted,synth)/$(UNIT).v
PROOF_NETLIST = $(if $(PNR_BOXES),$(PNR_DIR)/restored/$(UNIT).v,$(PNR_RESULTS)/6_final.v)
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/azurite/base
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/azurite/base
PNR_VARIABLES = DESIGN_CONFIG=$(abspath syn/config.mk) AZ_UNIT=$(UNIT) \
  AZ_NETLIST=$(abspath $(PNR_NETLIST)) NUM_CORES=$(PNR_CORES)
MACRO_NAMES = $(basename $(notdir $(MACRO_MODELS)))

# Lift the modules of PNR_BOXES out of the unit to ports of its layout, each bit through this buffer
BOX_BUFFER = BUFx2_ASAP7_75t_R A Y
BOX_ARGUMENTS = --map $(PNR_DIR)/lifted/boxes.json $(addprefix --box ,$(PNR_BOXES))

.PHONY: pnr

# Synthesize, place and route one unit, prove it equal to its RTL and check every figure, for
# example make pnr UNIT=az_codeng, or with parts kept out as black boxes, for example
# make pnr UNIT=az_acq PNR_BOXES="az_acq_feed az_acqfft az_acq_product az_acq_accum az_acq_peak"
pnr: syn/unit.sdc syn/config.mk pnr/report.tcl $(MACROS)
	$(if $(UNIT_LIST),,$(error no file list in rtl/ names rtl/$(UNIT).sv; set UNIT))
	$(if $(PNR_EXE),,$(error the router is not on PATH))
	@echo "pnr $(UNIT): copying the sources into $(PNR_DIR)"
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/flow $(if $(PNR_BOXES),$(PNR_DIR)/lifted $(PNR_DIR)/restored)
	@date +%s > $(PNR_DIR)/start_time
	@echo '$(PARAMS)' > $(PNR_DIR)/params.txt

# Read one copy of the sources in synthesis and in the proof, so that edits in rtl/ during
# the run cannot part the two
	@cp -r rtl $(PNR_DIR)/rtl
	@sed -i 's#\(^\|[+ ]\)rtl\(/\|$$\)#\1$(PNR_DIR)/rtl\2#g' $(PNR_DIR)/rtl/*.f
	@printf '+incdir+%s\n%s/az_pkg.sv\n-f %s/az_wrappers.f\n-f %s\n' $(PNR_DIR)/rtl $(PNR_DIR)/rtl \
	  $(PNR_DIR)/rtl $(PNR_DIR)/$(UNIT_LIST) > $(PNR_DIR)/files.f

	@echo "pnr $(UNIT): synthesis"
	@$(call SYNTH_STAGES_CMD,$(UNIT),$(PARAMS) $(addprefix BOX=,$(PNR_BOXES)),$(PNR_DIR)/files.f,$(MACRO_NAMES),$(PNR_DIR)/synth,syn/unit.sdc,$(PNR_DIR)/synth/stages) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/synth/synth.log; exit 1; }
	$(if $(PNR_BOXES),@$(PYTHON) pnr/boxes.py lift --netlist $(PNR_DIR)/synth/$(UNIT).v \
	  --out $(PNR_NETLIST) --buffer "$(BOX_BUFFER)" $(BOX_ARGUMENTS))

	@echo "pnr $(UNIT): place and route on $(PNR_CORES) cores, log in $(PNR_DIR)/flow/flow.log"
	@$(call PNR_FLOW,$(PNR_DIR)/flow,$(PNR_VARIABLES) finish) > $(PNR_DIR)/flow/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow/flow.log; exit 1; }

	@echo "pnr $(UNIT): routed layout report"
	@$(call PNR_FLOW,$(PNR_DIR)/flow,$(PNR_VARIABLES) RUN_SCRIPT=$(abspath pnr/report.tcl) \
	  RUN_LOG_NAME_STEM=pnr_report run) > $(PNR_DIR)/flow/report.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow/report.log; exit 1; }

# Prove the routed netlist even where the layout misses, so that both results are known
	@echo "pnr $(UNIT): equivalence of the routed netlist"
	@{ $(if $(PNR_BOXES),$(PYTHON) pnr/boxes.py restore --netlist $(PNR_RESULTS)/6_final.v \
	  --out $(PROOF_NETLIST) $(BOX_ARGUMENTS) &&) \
	  $(call EQUIV_CMD,$(UNIT),$(PARAMS),$(PNR_DIR)/files.f,$(PROOF_NETLIST),$(MACRO_NAMES),$(PNR_DIR)/equivalence,$(PNR_DIR)/synth/stages,$(PNR_BOXES)); } \
	  || touch $(PNR_DIR)/equivalence_failed

	@cat $(PNR_REPORTS)/pnr_summary.txt
	@echo "pnr $(UNIT): wall time $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start_time) )) s"
	@grep -Eqx 'result +pass' $(PNR_REPORTS)/pnr_summary.txt \
	  || { echo "pnr $(UNIT): FAIL, the layout misses (pnr_summary.txt)"; exit 1; }
	@test ! -e $(PNR_DIR)/equivalence_failed \
	  || { echo "pnr $(UNIT): FAIL, the routed netlist is not proved equal to the RTL"; exit 1; }
	@echo "pnr $(UNIT): PASS"
