rtl/az_acq_pkg.sv
-f rtl/az_acqfft.f
rtl/az_acq_feed.sv
rtl/az_acq_product.sv
rtl/az_acq_accum.sv
rtl/az_acq_peak.sv
rtl/az_acq.sv
