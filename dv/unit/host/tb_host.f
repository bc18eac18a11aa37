+incdir+rtl
rtl/az_pkg.sv
-f rtl/az_wrappers.f
-f rtl/az_macros_sim.f
-f rtl/az_regs.f
-f rtl/az_dispatch.f
dv/unit/host/tb_host.sv
