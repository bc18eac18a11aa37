rtl/az_acqfft_twiddle.sv
rtl/az_acqfft_delay.sv
rtl/az_saturate.sv
rtl/az_acqfft_stage.sv
rtl/az_acqfft_rotate.sv
rtl/az_acqfft.sv
