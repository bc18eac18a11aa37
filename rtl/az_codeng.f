rtl/az_codeng_pkg.sv
rtl/az_codeng_lfsr_jump.sv
rtl/az_codeng_secondary.sv
rtl/az_codeng.sv
