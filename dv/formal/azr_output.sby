# ============================================================================
# azr_output.sby : output framer order, length and stream proofs
# ============================================================================

[tasks]
order
length
reach

[options]
order: mode prove
order: depth 2
length: mode prove
length: depth 2
reach: mode cover
reach: depth 7
timeout 900

[engines]
order: smtbmc yices
length: smtbmc yices
reach: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL azr_pkg.sv azr_output_pkg.sv azr_fifo.sv azr_output_beat.sv azr_output_llr.sv azr_output.sv azr_output_formal.sv --top azr_output_formal
length: read_slang -D SYNTHESIS -D FORMAL -D AZR_OUTPUT_LENGTH azr_pkg.sv azr_output_pkg.sv azr_fifo.sv azr_output_beat.sv azr_output_llr.sv azr_output.sv azr_output_formal.sv --top azr_output_formal
reach: read_slang -D SYNTHESIS -D FORMAL azr_pkg.sv azr_output_pkg.sv azr_fifo.sv azr_output_beat.sv azr_output_llr.sv azr_output.sv azr_output_formal.sv --top azr_output_formal
prep -top azr_output_formal

[files]
rtl/azr_pkg.sv
rtl/azr_output_pkg.sv
rtl/azr_fifo.sv
rtl/azr_output_beat.sv
rtl/azr_output_llr.sv
rtl/azr_output.sv
dv/formal/azr_output_formal.sv
