+incdir+rtl
rtl/az_pkg.sv
dv/gates/az_known_check.sv
dv/gates/az_top.sv
dv/tb/az_tb.sv
