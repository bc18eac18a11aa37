rtl/az_loop_pkg.sv
rtl/az_cordic.sv
rtl/az_loop_mul.sv
rtl/az_loop_monitor.sv
rtl/az_loop_filter.sv
rtl/az_loop_seed.sv
rtl/az_loop_issue.sv
rtl/az_loop_lock.sv
rtl/az_loop.sv
