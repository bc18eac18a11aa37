# Commands of the synthesis tool and the simulator

# Load the simulator hook into the test runner
SIM_HOOK := tools/simulator.py

# Elaborate for synthesis: top, parameters, file list, macro models
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach m,$(4),--ours $(m) --blackbox $(basename $(notdir $(m)))) \
  $(addprefix -G,$(2)) -f $(3)

# Synthesize at the slow corner: top, parameters, file list, macro names, output folder and,
# for a unit, its constraints
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(foreach g,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_LIB)/asap7sc7p5t_$(g)_RVT_SS_nldm_2*.lib.gz)) \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
# The full build, the one without a unit SDC, aims a free period at the core period of its SDC
CORE_PERIOD := $(shell sed -n 's/^set core_period \([0-9][0-9]*\).*/\1/p' syn/constraints.sdc)
SYNTH_CMD = gatesyn tools/synth.tcl $(1) $(3) $(or $(6),syn/constraints.sdc) $(5) $(2) \
  $(addprefix LIB=,$(SLOW_LIBS) $(foreach m,$(4),$(ASAP7_LIB)/$(m).lib)) \
  $(if $(6),,AIM_PERIOD=$(or $(CORE_PERIOD),$(error no core_period in syn/constraints.sdc)))

# Gate-level simulation: ASAP7 cell models and the simulator's options for a netlist started from X
# Run on two threads at most, because the full netlist builds in about 15 GB whatever the count
ASAP7_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATES_SIM_OPTIONS := -nospecify --build-threads=2 --threads=2

# A routed unit is small enough for one thread a job
ROUTED_SIM_OPTIONS := -nospecify

# Synthesize as SYNTH_CMD does and write the inner stages that guide the equivalence checker: the
# same words, then the stages folder
SYNTH_STAGES_CMD = $(subst gatesyn tools/synth.tcl,gatesyn tools/synth_stages.tcl $(7),$(call SYNTH_CMD,$(1),$(2),$(3),$(4),$(5),$(6)))

# Place and route on the stock flow, with the router in place of OpenROAD: work folder, then the
# flow's variables and targets
PNR_EXE := $(shell command -v laypnr)
PNR_FLOW = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile WORK_HOME=$(abspath $(1)) \
  OPENROAD_EXE=$(PNR_EXE) $(2)

# Prove a netlist equal to the RTL: top, parameters, file list, netlist, macro names, output folder,
# where synthesis wrote them its inner stages, and the modules kept as black boxes
EQUIV_CMD = $(PYTHON) tools/equivalence.py --top $(1) $(addprefix --param ,$(2)) --files $(3) \
  --netlist $(4) $(addprefix --lib ,$(SLOW_LIBS) $(foreach m,$(5),$(ASAP7_LIB)/$(m).lib)) --out $(6) \
  $(addprefix --stages ,$(7)) $(addprefix --blackbox ,$(8))
