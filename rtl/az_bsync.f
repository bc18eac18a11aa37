rtl/az_bsync_pkg.sv
rtl/az_bsync_divide.sv
rtl/az_bsync_trellis.sv
rtl/az_bsync_search.sv
rtl/az_bsync.sv
