rtl/az_regs_chan.sv
rtl/az_regs.sv
