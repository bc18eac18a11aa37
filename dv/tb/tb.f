dv/tb/az_tb.sv
