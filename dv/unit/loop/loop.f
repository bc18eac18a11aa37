+incdir+rtl
rtl/az_pkg.sv
-f rtl/az_wrappers.f
-f rtl/az_loop.f
