-f rtl/az_codeng.f
rtl/az_weil_pkg.sv
rtl/az_weil_builder.sv
rtl/az_weil_window.sv
rtl/az_weil.sv
