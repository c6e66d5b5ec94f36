rtl/azr_pkg.sv
rtl/azr_ldpc_code_pkg.sv
rtl/azr_ldpc_table_pkg.sv
rtl/azr_gf_pkg.sv
rtl/azr_det_pkg.sv
rtl/azr_outer_pkg.sv
rtl/azr_output_pkg.sv
rtl/azr_sched_pkg.sv
rtl/azr_buf_arb.sv
rtl/azr_buf_array.sv
rtl/azr_buf_rsp.sv
rtl/azr_buf_samples.sv
rtl/azr_buf_led.sv
rtl/azr_buf_lel.sv
rtl/azr_buf_data.sv
rtl/azr_det_acs.sv
rtl/azr_det_alpha_mem.sv
rtl/azr_det_app.sv
rtl/azr_det_arb.sv
rtl/azr_det_bmu.sv
rtl/azr_det_datapath.sv
rtl/azr_det_writer.sv
rtl/azr_det_slot.sv
rtl/azr_det_engine.sv
rtl/azr_det_ideal.sv
rtl/azr_det_winbuf.sv
rtl/azr_det_dispatch.sv
rtl/azr_detector.sv
rtl/azr_fifo.sv
rtl/azr_fir.sv
rtl/azr_intake.sv
rtl/azr_lms.sv
rtl/azr_ldpc.sv
rtl/azr_ldpc_bch.sv
rtl/azr_ldpc_cmem.sv
rtl/azr_ldpc_cnu.sv
rtl/azr_ldpc_ctrl.sv
rtl/azr_ldpc_endpass.sv
rtl/azr_ldpc_pmem.sv
rtl/azr_ldpc_ports.sv
rtl/azr_ldpc_preload.sv
rtl/azr_ldpc_qstore_slice.sv
rtl/azr_ldpc_qstore.sv
rtl/azr_ldpc_runs.sv
rtl/azr_ldpc_shift.sv
rtl/azr_ldpc_vnu.sv
rtl/azr_ldpc_writeback.sv
rtl/azr_gf_exp.sv
rtl/azr_gf_inv.sv
rtl/azr_gf_log.sv
rtl/azr_outer.sv
rtl/azr_outer_explain.sv
rtl/azr_outer_fetch.sv
rtl/azr_outer_lrp.sv
rtl/azr_outer_read.sv
rtl/azr_outer_select.sv
rtl/azr_outer_solve.sv
rtl/azr_output_beat.sv
rtl/azr_output_llr.sv
rtl/azr_output.sv
rtl/azr_ram_sp.sv
rtl/azr_ram_2p.sv
rtl/azr_regs.sv
rtl/azr_sched.sv
rtl/azr_sched_dispatch.sv
rtl/azr_sched_credit.sv
rtl/azr_sched_stop.sv
rtl/azr_sched_handoff.sv
rtl/azr_sched_arrival.sv
rtl/azr_sched_run.sv
rtl/azr_sched_table.sv
rtl/azr_sector_buffer.sv
rtl/azr_top.sv
