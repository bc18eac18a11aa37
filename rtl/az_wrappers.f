+incdir+rtl
rtl/az_ram_pkg.sv
rtl/az_sync.sv
rtl/az_reset_sync.sv
rtl/az_ram_1p.sv
rtl/az_ram_1r1w.sv
rtl/az_fifo.sv
rtl/az_fifo_ram.sv
rtl/az_skid.sv
rtl/az_async_fifo.sv
