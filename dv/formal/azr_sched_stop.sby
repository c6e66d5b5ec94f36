# ============================================================================
# azr_sched_stop.sby : stop times of the scheduler never move earlier
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 8
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_sched_stop.sv azr_sched_stop_check.sv azr_sched_stop_formal.sv --top azr_sched_stop_formal
prep -top azr_sched_stop_formal

[files]
rtl/azr_pkg.sv
rtl/azr_ldpc_code_pkg.sv
rtl/azr_sched_pkg.sv
rtl/azr_sched_stop.sv
dv/formal/azr_sched_stop_check.sv
dv/formal/azr_sched_stop_formal.sv
