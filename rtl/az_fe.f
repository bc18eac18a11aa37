rtl/az_fe.sv
rtl/az_time.sv
