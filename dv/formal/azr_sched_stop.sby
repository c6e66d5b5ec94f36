# ============================================================================
# azr_sched_stop.sby : stop times and near flags against a direct reference
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 12
timeout 900

[engines]
smtbmc bitwuzla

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
