+incdir+rtl
rtl/az_pkg.sv
-f rtl/az_wrappers.f
-f rtl/az_weil.f
dv/unit/weil/az_weil_tb.sv
