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
SYNTH_CMD = gatesyn tools/synth.tcl $(1) $(3) $(or $(6),syn/constraints.sdc) $(5) $(2) \
  $(addprefix LIB=,$(SLOW_LIBS) $(foreach m,$(4),$(ASAP7_LIB)/$(m).lib))
