rtl/az_dispatch_check.sv
rtl/az_dispatch.sv
