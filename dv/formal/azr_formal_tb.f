rtl/azr_pkg.sv
rtl/azr_fifo.sv
rtl/azr_buf_arb.sv
rtl/azr_buf_rsp.sv
rtl/azr_output_pkg.sv
rtl/azr_output_beat.sv
rtl/azr_output_llr.sv
rtl/azr_output.sv
dv/formal/azr_fifo_formal.sv
dv/formal/azr_buf_arb_formal.sv
dv/formal/azr_buf_rsp_formal.sv
dv/formal/azr_output_formal.sv
dv/formal/azr_formal_tb.sv
