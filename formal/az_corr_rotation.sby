[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D AZ_CHECK_ROTATION --top az_corr_free_fv -f rtl/az_macros_sim.f rtl/az_pkg.sv -f rtl/az_wrappers.f -f rtl/az_corr.f -f formal/formal.f formal/az_corr_fv_env.sv formal/az_corr_free_fv.sv
prep -top az_corr_free_fv
cutpoint w:*u_datapath.p4_code_carry_q
cutpoint w:*u_control.p2_high_equal_q w:*u_control.p2_high_greater_q w:*u_control.p2_low_equal_q w:*u_control.p2_low_greater_q
cutpoint w:*u_control.sec_busy w:*u_control.sec_outstanding w:*u_control.sec_run_ready w:*u_control.sec_fetch_done w:*u_control.sec_apply w:*u_control.sec_req_valid_o w:*u_control.sec_req_o
cutpoint w:*u_slice.event_in_ready

[files]
rtl ../rtl
formal ../formal
