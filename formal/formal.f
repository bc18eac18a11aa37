formal/az_corr_rotation_check.sv
formal/az_corr_band_check.sv
formal/az_corr_refill_check.sv
formal/az_corr_refill_port_check.sv
formal/az_corr_refill_link_check.sv
formal/az_corr_check_bind.sv
