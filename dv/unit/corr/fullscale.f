rtl/az_pkg.sv
-f rtl/az_macros_sim.f
-f rtl/az_wrappers.f
-f rtl/az_corr.f
dv/unit/corr/az_corr_fullscale_tb.sv
