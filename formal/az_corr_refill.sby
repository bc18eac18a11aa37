[tasks]
slot pdr free_trigger
port pdr free_trigger
timing free_trigger
window induction
start induction free_trigger
age induction free_trigger
taps induction

[options]
mode prove
induction: depth 3
timing: depth 4
timeout 600

[engines]
pdr: abc orpos; pdr
induction: smtbmc yices
timing: smtbmc yices

[script]
slot: read_slang -D AZ_REFILL_SLOT_CHECK=assert -f formal/az_corr_refill_proof.f
port: read_slang -D AZ_REFILL_TRACK_CHECK=assert -D AZ_REFILL_PORT_CHECK=assert -f formal/az_corr_refill_proof.f
timing: read_slang -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_CONTROL_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assert -f formal/az_corr_refill_proof.f
window: read_slang -D AZ_REFILL_SLOT_CHECK=assume -D AZ_REFILL_WINDOW_CHECK=assert -D AZ_REFILL_FREE_CHECK=assert -D AZ_REFILL_CONTROL_CHECK=assert -f formal/az_corr_refill_proof.f
start: read_slang -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assume -D AZ_REFILL_CONTROL_CHECK=assume -D AZ_REFILL_START_CHECK=assert -f formal/az_corr_refill_proof.f
age: read_slang -D AZ_REFILL_FREE_CHECK=assume -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assume -D AZ_REFILL_START_CHECK=assume -D AZ_REFILL_AGE_CHECK=assert -f formal/az_corr_refill_proof.f
taps: read_slang -D AZ_REFILL_SLOT_CHECK=assume -D AZ_REFILL_WINDOW_CHECK=assume -D AZ_REFILL_CONTROL_CHECK=assume -D AZ_REFILL_FREE_CHECK=assume -D AZ_REFILL_TRACK_CHECK=assume -D AZ_REFILL_PORT_CHECK=assume -D AZ_REFILL_TIMING_CHECK=assume -D AZ_REFILL_START_CHECK=assume -D AZ_REFILL_AGE_CHECK=assume -D AZ_REFILL_TAPS_CHECK=assert -f formal/az_corr_refill_proof.f
prep -top az_corr_refill_fv
cutpoint w:*u_datapath.p4_code_carry_q
cutpoint w:*u_control.p2_high_equal_q w:*u_control.p2_high_greater_q w:*u_control.p2_low_equal_q w:*u_control.p2_low_greater_q
cutpoint w:*u_control.sec_busy w:*u_control.sec_outstanding w:*u_control.sec_run_ready w:*u_control.sec_fetch_done w:*u_control.sec_apply w:*u_control.sec_req_valid_o w:*u_control.sec_req_o
cutpoint w:*u_slice.event_in_ready
free_trigger: cutpoint w:*u_slice.trigger_valid w:*u_slice.trigger_half

[files]
rtl ../rtl
formal ../formal
