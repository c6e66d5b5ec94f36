rtl/azr_pkg.sv
rtl/azr_output_pkg.sv
rtl/azr_fifo.sv
rtl/azr_output_beat.sv
rtl/azr_output_llr.sv
rtl/azr_output.sv
dv/unit/output/azr_output_tb.sv
