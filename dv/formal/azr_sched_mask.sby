# ============================================================================
# azr_sched_mask.sby : segment mask of a pass cut by a stop time
# ============================================================================

[tasks]
prove
fault

[options]
fault: mode cover
fault: depth 30
prove: mode prove
prove: depth 2
timeout 900

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -D AZR_SCHED_LEMMAS -D AZR_SCHED_MASK -D AZR_OWN_EXCLUSIVE -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
fault: read_slang -D SYNTHESIS -D FORMAL -D AZR_SCHED_LEMMAS -D AZR_MASK_FAULT -D AZR_OWN_EXCLUSIVE -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
prep -top azr_sched_formal

[files]
rtl/azr_pkg.sv
rtl/azr_ldpc_code_pkg.sv
rtl/azr_sched_pkg.sv
rtl/azr_fifo.sv
rtl/azr_sched_dispatch.sv
rtl/azr_sched_credit.sv
rtl/azr_sched_stop.sv
rtl/azr_sched_handoff.sv
rtl/azr_sched_arrival.sv
rtl/azr_sched_run.sv
rtl/azr_sched_table.sv
rtl/azr_sched.sv
dv/formal/azr_sched_own.sv
dv/formal/azr_sched_mask.sv
dv/formal/azr_sched_formal.sv
