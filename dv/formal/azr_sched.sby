# ============================================================================
# azr_sched.sby : scheduler sample array ownership proofs
# ============================================================================

[tasks]
exclusive
rx_owner

[options]
exclusive: mode bmc
exclusive: depth 14
rx_owner: mode bmc
rx_owner: depth 14
timeout 600

[engines]
exclusive: smtbmc yices
rx_owner: smtbmc yices

[script]
exclusive: read_slang -D SYNTHESIS -D FORMAL -D AZR_FORMAL_EXCLUSIVE_ONLY azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_formal.sv --top azr_sched_formal
rx_owner: read_slang -D SYNTHESIS -D FORMAL -D AZR_FORMAL_RX_OWNER_ONLY azr_pkg.sv azr_ldpc_code_pkg.sv azr_sched_pkg.sv azr_fifo.sv azr_sched_dispatch.sv azr_sched_credit.sv azr_sched_stop.sv azr_sched_handoff.sv azr_sched_arrival.sv azr_sched_run.sv azr_sched_table.sv azr_sched.sv azr_sched_own.sv azr_sched_formal.sv --top azr_sched_formal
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
dv/formal/azr_sched_formal.sv
