# ============================================================================
# azr_buf_arb.sby : array arbiter grant proofs
# ============================================================================

[tasks]
agents2
agents3

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
agents2: read_slang -D SYNTHESIS -D FORMAL -G AGENTS=2 azr_buf_arb.sv azr_buf_arb_formal.sv --top azr_buf_arb_formal
agents3: read_slang -D SYNTHESIS -D FORMAL -G AGENTS=3 azr_buf_arb.sv azr_buf_arb_formal.sv --top azr_buf_arb_formal
prep -top azr_buf_arb_formal

[files]
rtl/azr_buf_arb.sv
dv/formal/azr_buf_arb_formal.sv
