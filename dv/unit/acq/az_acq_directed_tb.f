dv/unit/acq/az_acq_directed_tb.sv
