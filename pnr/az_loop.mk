# Loop engine layout settings

# Place the dump queue's register files by hand, each pin edge set against the M5 tracks
export MACRO_PLACEMENT_TCL = $(AZ_HOME)/pnr/az_loop_macros.tcl
