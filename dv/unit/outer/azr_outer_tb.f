rtl/azr_pkg.sv
rtl/azr_ldpc_code_pkg.sv
rtl/azr_gf_pkg.sv
rtl/azr_outer_pkg.sv
rtl/azr_fifo.sv
rtl/azr_gf_exp.sv
rtl/azr_gf_inv.sv
rtl/azr_gf_log.sv
rtl/azr_ldpc_bch.sv
rtl/azr_outer.sv
rtl/azr_outer_explain.sv
rtl/azr_outer_fetch.sv
rtl/azr_outer_lrp.sv
rtl/azr_outer_read.sv
rtl/azr_outer_select.sv
rtl/azr_outer_solve.sv
dv/unit/outer/azr_outer_tb.sv
