rtl/azr_pkg.sv
rtl/azr_ldpc_code_pkg.sv
rtl/azr_ram_sp.sv
rtl/azr_ldpc_pmem.sv
dv/unit/ldpc/azr_ldpc_pmem_tb.sv
