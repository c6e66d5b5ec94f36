dv/tb/azr_tb_dpi_pkg.sv
dv/tb/azr_tb.sv
dv/formal/azr_det_pick_check.sv
