+incdir+rtl
rtl/az_pkg.sv
rtl/az_saturate.sv
dv/unit/saturate/az_saturate_tb.sv
