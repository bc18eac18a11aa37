`verilator_config
// Waivers for Verilator -Wall, one a line, each with its reason

lint_off -rule SYNCASYNCNET  // the assertion macros read each asynchronous reset in disable iff
lint_off -rule UNUSEDPARAM -file "*/az_pkg.sv"  // the package serves every build and the testbench
