dv/tb/azr_tb_dpi_pkg.sv
dv/tb/azr_tb.sv
