rtl/az_corr_pkg.sv
rtl/az_corr_rr.sv
rtl/az_corr_merge.sv
rtl/az_corr_refill.sv
rtl/az_corr_secondary.sv
rtl/az_corr_control.sv
rtl/az_corr_datapath.sv
rtl/az_corr_slice.sv
rtl/az_corr_collector.sv
rtl/az_corr.sv
