# ============================================================================
# azr_fifo.sby : FIFO order and occupancy proofs
# ============================================================================

[tasks]
depth2
depth3
depth4

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth2: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=2 azr_fifo.sv azr_fifo_formal.sv --top azr_fifo_formal
depth3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 azr_fifo.sv azr_fifo_formal.sv --top azr_fifo_formal
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 azr_fifo.sv azr_fifo_formal.sv --top azr_fifo_formal
prep -top azr_fifo_formal

[files]
rtl/azr_fifo.sv
dv/formal/azr_fifo_formal.sv
