-D FORMAL
-D SYNTHESIS
-D AZ_CHECK_REFILL
-D AZ_REFILL_LAYERED
-D AZ_REQUEST_WAIT=4
-D AZ_RESPONSE_LATENCY=8
-D AZ_ISSUE_BOUND=10
-D AZ_BEYOND_BOUND=14
-D AZ_REFILL_BOUND=98
--top az_corr_refill_fv
-f rtl/az_macros_sim.f
rtl/az_pkg.sv
-f rtl/az_wrappers.f
-f rtl/az_corr.f
-f formal/formal.f
formal/az_corr_fv_env.sv
formal/az_corr_refill_fv.sv
