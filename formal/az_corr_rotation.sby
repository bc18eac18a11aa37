[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D AZ_CHECK_ROTATION --top az_corr_rotation_fv -f rtl/az_macros_sim.f rtl/az_pkg.sv -f rtl/az_wrappers.f -f rtl/az_corr.f -f formal/formal.f formal/az_corr_fv_env.sv formal/az_corr_rotation_fv.sv
prep -top az_corr_rotation_fv

[files]
rtl ../rtl
formal ../formal
