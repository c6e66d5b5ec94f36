# ============================================================================
# azr_buf_rsp.sby : read response latency and data proofs
# ============================================================================

[tasks]
sets_narrow
sets_wide
samples_narrow

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
sets_narrow: read_slang -D SYNTHESIS -D FORMAL -G ARRAYS=5 -G SEL_W=3 -G WIDE=0 azr_pkg.sv azr_buf_rsp.sv azr_buf_rsp_formal.sv --top azr_buf_rsp_formal
sets_wide: read_slang -D SYNTHESIS -D FORMAL -G ARRAYS=5 -G SEL_W=3 -G WIDE=1 azr_pkg.sv azr_buf_rsp.sv azr_buf_rsp_formal.sv --top azr_buf_rsp_formal
samples_narrow: read_slang -D SYNTHESIS -D FORMAL -G ARRAYS=4 -G SEL_W=2 -G WIDE=0 azr_pkg.sv azr_buf_rsp.sv azr_buf_rsp_formal.sv --top azr_buf_rsp_formal
prep -top azr_buf_rsp_formal

[files]
rtl/azr_pkg.sv
rtl/azr_buf_rsp.sv
dv/formal/azr_buf_rsp_formal.sv
