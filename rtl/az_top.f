+incdir+rtl
rtl/az_pkg.sv
-f rtl/az_wrappers.f
-f rtl/az_fe.f
-f rtl/az_corr.f
-f rtl/az_weil.f
-f rtl/az_loop.f
-f rtl/az_bsync.f
-f rtl/az_acq.f
-f rtl/az_regs.f
-f rtl/az_dispatch.f
-f rtl/az_dma.f
rtl/az_top.sv
