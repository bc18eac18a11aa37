[tasks]
slot
window
port
timing
start
age

[options]
mode prove
timing: depth 14
age: depth 3
timeout 900

[engines]
slot: abc orpos; pdr
window: abc orpos; pdr
port: abc orpos; pdr
timing: smtbmc yices
start: abc pdr
age: smtbmc yices

[script]
slot: read_slang -D AZ_REFILL_SLOT_CHECK=assert -f formal/az_corr_refill_proof.f
window: read_slang -D AZ_REFILL_SLOT_CHECK=assume -D AZ_REFILL_WINDOW_CHECK=assert -D AZ_REFILL_FREE_CHECK=assert -f formal/az_corr_refill_proof.f
port: read_slang -D AZ_REFILL_TRACK_CHECK=assert -D AZ_REFILL_PORT_CHECK=assert -f formal/az_corr_refill_proof.f
timing: read_slang -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assert -f formal/az_corr_refill_proof.f
start: read_slang -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assume -D AZ_REFILL_START_CHECK=assert -f formal/az_corr_refill_proof.f
age: read_slang -D AZ_REFILL_FREE_CHECK=assume -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assume -D AZ_REFILL_START_CHECK=assume -D AZ_REFILL_AGE_CHECK=assert -f formal/az_corr_refill_proof.f
prep -top az_corr_refill_fv
cutpoint w:*u_datapath.p4_code_carry_q
cutpoint w:*u_control.p2_high_equal_q w:*u_control.p2_high_greater_q w:*u_control.p2_low_equal_q w:*u_control.p2_low_greater_q
cutpoint w:*u_control.sec_busy w:*u_control.sec_outstanding w:*u_control.sec_run_ready w:*u_control.sec_fetch_done w:*u_control.sec_apply w:*u_control.sec_req_valid_o w:*u_control.sec_req_o
~window: cutpoint w:*u_slice.trigger_valid w:*u_slice.trigger_half

[files]
rtl ../rtl
formal ../formal
