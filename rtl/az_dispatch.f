rtl/az_dispatch_check.sv
rtl/az_dispatch_records.sv
rtl/az_dispatch_units.sv
rtl/az_dispatch.sv
