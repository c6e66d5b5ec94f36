# ============================================================================
# azr_sched.sby : scheduler ownership at the smallest colliding size
# ============================================================================

[tasks]
exclusive
sets
cancelled
jobs
runs
quiet
reach

[options]
exclusive: mode prove
exclusive: depth 2
sets: mode prove
sets: depth 3
cancelled: mode prove
cancelled: depth 3
jobs: mode prove
jobs: depth 3
runs: mode bmc
runs: depth 8
quiet: mode prove
quiet: depth 3
reach: mode cover
reach: depth 20
timeout 900

[engines]
smtbmc yices

[script]
exclusive: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_EXCLUSIVE -D AZR_SCHED_LEMMAS -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
sets: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_SETS -D AZR_OWN_EXCLUSIVE -D AZR_SCHED_LEMMAS -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
jobs: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_JOBS -D AZR_OWN_EXCLUSIVE -D AZR_SCHED_LEMMAS -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
quiet: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_QUIET -D AZR_OWN_JOBS -D AZR_OWN_EXCLUSIVE -D AZR_SCHED_LEMMAS -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
runs: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_RUNS -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
cancelled: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_CANCEL -D AZR_OWN_QUIET -D AZR_OWN_JOBS -D AZR_OWN_EXCLUSIVE -D AZR_SCHED_LEMMAS -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
reach: read_slang -D SYNTHESIS -D FORMAL -D AZR_OWN_REACH -G ARRAYS=2 -G SETS=3 -G SECTOR_LEN=256 azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_mask.sv azr_sched_formal.sv --top azr_sched_formal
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
