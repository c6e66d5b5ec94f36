# ============================================================================
# azr_output.sby : output framer order, length and stream proofs
# ============================================================================

[tasks]
order
length
reach

[options]
order: mode bmc
order: depth 14
length: mode prove
length: depth 2
reach: mode cover
reach: depth 7
timeout 900

[engines]
order: abc bmc3
length: smtbmc yices
reach: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL azr_pkg.sv azr_output_pkg.sv azr_fifo.sv azr_output_beat.sv azr_output.sv azr_output_formal.sv --top azr_output_formal
length: read_slang -D SYNTHESIS -D FORMAL -D AZR_OUTPUT_LENGTH azr_pkg.sv azr_output_pkg.sv azr_fifo.sv azr_output_beat.sv azr_output.sv azr_output_formal.sv --top azr_output_formal
reach: read_slang -D SYNTHESIS -D FORMAL azr_pkg.sv azr_output_pkg.sv azr_fifo.sv azr_output_beat.sv azr_output.sv azr_output_formal.sv --top azr_output_formal
prep -top azr_output_formal
# Reads past the last entry of a FIFO whose depth is not a power of two are
# undefined, and the AIGER model takes no undefined bits.
order: flatten
order: memory_map
order: opt -full
order: techmap
order: opt -fast
order: setundef -anyseq

[files]
rtl/azr_pkg.sv
rtl/azr_output_pkg.sv
rtl/azr_fifo.sv
rtl/azr_output_beat.sv
rtl/azr_output.sv
dv/formal/azr_output_formal.sv
