rtl/azr_pkg.sv
rtl/azr_ldpc_code_pkg.sv
rtl/azr_ldpc_table_pkg.sv
rtl/azr_gf_pkg.sv
rtl/azr_ram_sp.sv
rtl/azr_ldpc_shift.sv
rtl/azr_ldpc_vnu.sv
rtl/azr_ldpc_writeback.sv
rtl/azr_ldpc_bch.sv
rtl/azr_ldpc_qstore_slice.sv
rtl/azr_ldpc_qstore.sv
rtl/azr_ldpc_runs.sv
rtl/azr_ldpc_cnu.sv
rtl/azr_ldpc_cmem.sv
rtl/azr_ldpc_pmem.sv
rtl/azr_ldpc_ports.sv
rtl/azr_ldpc_preload.sv
rtl/azr_ldpc_endpass.sv
rtl/azr_ldpc_ctrl.sv
rtl/azr_ldpc.sv
dv/unit/ldpc/azr_ldpc_tb.sv
