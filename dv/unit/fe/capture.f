+incdir+rtl
rtl/az_pkg.sv
-f rtl/az_wrappers.f
-f rtl/az_fe.f
dv/unit/fe/az_fe_capture_tb.sv
