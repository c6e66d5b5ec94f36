rtl/azr_pkg.sv
rtl/azr_det_pkg.sv
rtl/azr_det_ideal.sv
rtl/azr_det_bmu.sv
rtl/azr_det_acs.sv
rtl/azr_det_app.sv
rtl/azr_det_winbuf.sv
rtl/azr_ram_2p.sv
rtl/azr_det_alpha_mem.sv
rtl/azr_det_datapath.sv
rtl/azr_det_writer.sv
rtl/azr_det_slot.sv
rtl/azr_det_engine.sv
rtl/azr_det_arb.sv
rtl/azr_det_dispatch.sv
rtl/azr_detector.sv
dv/unit/det/azr_detector_tb.sv
dv/formal/azr_det_pick_check.sv
