// ============================================================================
// azr_top.sv : Azumaya-RDC read-channel detector top level
// ============================================================================

module azr_top
  import azr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               adc_valid,
    input  logic               adc_start,
    input  logic [ADC_W*P-1:0] adc_data,
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,
    output logic [      127:0] m_axis_tdata,
    output logic               m_axis_tlast,
    output logic               m_axis_tuser,
    output logic               m_axis_tdest,
    input  logic [       11:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output logic               irq
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  azr_cfg_t                                       cfg;

  // Intake, adaptation and scheduler
  azr_intake_evt_t                                evt;
  logic                                           in_beat;
  logic                                           in_mark;
  logic                                           mark_pending;
  logic signed        [  FIR_TAPS-1:0][TAP_W-1:0] taps;
  logic                                           alloc_valid;
  logic               [ SET_SEL_W-1:0]            alloc_tag;
  logic                                           alloc_cancel;
  logic                                           lms_valid;
  logic               [     SEQ_W-1:0]            lms_source;
  logic               [ SMP_SEL_W-1:0]            smp_sel;
  logic                                           smp_wr_valid;
  azr_smp_wr_t                                    smp_wr;

  // Scheduler and detector
  logic                                           job_valid;
  logic                                           job_ready;
  azr_job_t                                       job;
  logic                                           job_done_valid;
  azr_job_done_t                                  job_done;
  logic                                           cancel_valid;
  logic               [ SET_SEL_W-1:0]            cancel_tag;

  // Detector and sector buffer
  logic                                           det_smp_rd_valid;
  logic                                           det_smp_rd_ready;
  azr_smp_addr_t                                  det_smp_rd;
  logic                                           det_smp_rsp_valid;
  logic               [SMP_WORD_W-1:0]            det_smp_rsp_data;
  logic                                           det_led_wr_valid;
  logic                                           det_led_wr_ready;
  azr_led_wr_t                                    det_led_wr;
  logic                                           det_lel_rd_valid;
  logic                                           det_lel_rd_ready;
  azr_set_addr_t                                  det_lel_rd;
  logic                                           det_lel_rsp_valid;
  logic               [LEL_WORD_W-1:0]            det_lel_rsp_data;

  // Scheduler and LDPC
  logic                                           run_valid;
  logic                                           run_ready;
  logic                                           later_ok;
  azr_run_t                                       run;
  logic                                           run_done_valid;
  azr_run_done_t                                  run_done;
  logic                                           stop_valid;
  logic               [ SET_SEL_W-1:0]            stop_tag;
  logic                                           syn_valid;
  azr_syndrome_t                                  syn;

  // LDPC and sector buffer
  logic                                           ldpc_led_rd_valid;
  logic                                           ldpc_led_rd_ready;
  azr_set_wide_addr_t                             ldpc_led_rd;
  logic                                           ldpc_led_rsp_valid;
  logic               [LED_WIDE_W-1:0]            ldpc_led_rsp_data;
  logic                                           ldpc_lel_wr_valid;
  logic                                           ldpc_lel_wr_ready;
  azr_lel_wrw_t                                   ldpc_lel_wr;
  logic                                           ldpc_dat_wr_valid;
  logic                                           ldpc_dat_wr_ready;
  azr_dat_wrw_t                                   ldpc_dat_wr;

  // Hand-off and frames
  logic                                           handoff_valid;
  logic                                           handoff_ready;
  azr_handoff_t                                   handoff;
  logic                                           frame_valid;
  logic                                           frame_ready;
  azr_frame_req_t                                 frame;
  logic                                           set_free_valid;
  logic               [ SET_SEL_W-1:0]            set_free_tag;
  logic                                           present_valid;
  logic               [ SET_SEL_W-1:0]            present_tag;
  logic                                           present_hold;
  logic                                           abandon_valid;
  logic               [ SET_SEL_W-1:0]            abandon_tag;

  // Output and sector buffer
  logic                                           out_dat_rd_valid;
  logic                                           out_dat_rd_ready;
  azr_set_wide_addr_t                             out_dat_rd;
  logic                                           out_dat_rsp_valid;
  logic               [DAT_WIDE_W-1:0]            out_dat_rsp_data;
  logic                                           out_led_rd_valid;
  logic                                           out_led_rd_ready;
  azr_set_addr_t                                  out_led_rd;
  logic                                           out_led_rsp_valid;
  logic               [LED_WORD_W-1:0]            out_led_rsp_data;
  logic                                           out_lel_rd_valid;
  logic                                           out_lel_rd_ready;
  azr_set_addr_t                                  out_lel_rd;
  logic                                           out_lel_rsp_valid;
  logic               [LEL_WORD_W-1:0]            out_lel_rsp_data;

  // Outer decoder and sector buffer
  logic                                outer_led_rd_valid;
  logic                                outer_led_rd_ready;
  azr_set_addr_t                       outer_led_rd;
  logic                                outer_led_rsp_valid;
  logic               [LED_WORD_W-1:0] outer_led_rsp_data;
  logic                                outer_lel_rd_valid;
  logic                                outer_lel_rd_ready;
  azr_set_addr_t                       outer_lel_rd;
  logic                                outer_lel_rsp_valid;
  logic               [LEL_WORD_W-1:0] outer_lel_rsp_data;
  logic                                outer_dat_wr_valid;
  logic                                outer_dat_wr_ready;
  azr_set_addr_t                       outer_dat_wr;
  logic               [  WORD_POS-1:0] outer_dat_wr_data;

  // Status and counters
  logic                                           idle;
  logic                                           sched_idle;
  logic                                           receiving;
  logic               [           3:0]            held;
  logic                                           output_busy;
  azr_events_t                                    sched_events;
  azr_events_t                                    output_events;
  azr_events_t                                    events;

  assign events = sched_events | output_events;

  // ==========================================================================
  // Registers
  // ==========================================================================

  azr_regs u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .cfg      (cfg),
      .idle     (idle),
      .receiving(receiving),
      .held     (held),
      .events   (events),
      .irq      (irq)
  );

  // ==========================================================================
  // Intake
  // ==========================================================================

  azr_intake u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .adc_valid   (adc_valid),
      .adc_start   (adc_start),
      .adc_data    (adc_data),
      .taps        (taps),
      .smp_sel     (smp_sel),
      .in_beat     (in_beat),
      .in_mark     (in_mark),
      .mark_pending(mark_pending),
      .evt         (evt),
      .smp_wr_valid(smp_wr_valid),
      .smp_wr      (smp_wr)
  );

  // ==========================================================================
  // Equalizer adaptation
  // ==========================================================================

  azr_lms u_lms (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_beat       (in_beat),
      .in_mark       (in_mark),
      .taps          (taps),
      .evt           (evt),
      .alloc_valid   (alloc_valid),
      .alloc_tag     (alloc_tag),
      .alloc_cancel  (alloc_cancel),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .lms_valid     (lms_valid),
      .lms_source    (lms_source)
  );

  // ==========================================================================
  // Sector buffer
  // ==========================================================================

  azr_sector_buffer u_sector_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .smp_wr_valid       (smp_wr_valid),
      .smp_wr             (smp_wr),
      .det_smp_rd_valid   (det_smp_rd_valid),
      .det_smp_rd_ready   (det_smp_rd_ready),
      .det_smp_rd         (det_smp_rd),
      .det_smp_rsp_valid  (det_smp_rsp_valid),
      .det_smp_rsp_data   (det_smp_rsp_data),
      .det_led_wr_valid   (det_led_wr_valid),
      .det_led_wr_ready   (det_led_wr_ready),
      .det_led_wr         (det_led_wr),
      .det_lel_rd_valid   (det_lel_rd_valid),
      .det_lel_rd_ready   (det_lel_rd_ready),
      .det_lel_rd         (det_lel_rd),
      .det_lel_rsp_valid  (det_lel_rsp_valid),
      .det_lel_rsp_data   (det_lel_rsp_data),
      .ldpc_led_rd_valid  (ldpc_led_rd_valid),
      .ldpc_led_rd_ready  (ldpc_led_rd_ready),
      .ldpc_led_rd        (ldpc_led_rd),
      .ldpc_led_rsp_valid (ldpc_led_rsp_valid),
      .ldpc_led_rsp_data  (ldpc_led_rsp_data),
      .ldpc_lel_wr_valid  (ldpc_lel_wr_valid),
      .ldpc_lel_wr_ready  (ldpc_lel_wr_ready),
      .ldpc_lel_wr        (ldpc_lel_wr),
      .ldpc_dat_wr_valid  (ldpc_dat_wr_valid),
      .ldpc_dat_wr_ready  (ldpc_dat_wr_ready),
      .ldpc_dat_wr        (ldpc_dat_wr),
      .out_led_rd_valid   (out_led_rd_valid),
      .out_led_rd_ready   (out_led_rd_ready),
      .out_led_rd         (out_led_rd),
      .out_led_rsp_valid  (out_led_rsp_valid),
      .out_led_rsp_data   (out_led_rsp_data),
      .out_lel_rd_valid   (out_lel_rd_valid),
      .out_lel_rd_ready   (out_lel_rd_ready),
      .out_lel_rd         (out_lel_rd),
      .out_lel_rsp_valid  (out_lel_rsp_valid),
      .out_lel_rsp_data   (out_lel_rsp_data),
      .out_dat_rd_valid   (out_dat_rd_valid),
      .out_dat_rd_ready   (out_dat_rd_ready),
      .out_dat_rd         (out_dat_rd),
      .out_dat_rsp_valid  (out_dat_rsp_valid),
      .out_dat_rsp_data   (out_dat_rsp_data),
      .outer_led_rd_valid (outer_led_rd_valid),
      .outer_led_rd_ready (outer_led_rd_ready),
      .outer_led_rd       (outer_led_rd),
      .outer_led_rsp_valid(outer_led_rsp_valid),
      .outer_led_rsp_data (outer_led_rsp_data),
      .outer_lel_rd_valid (outer_lel_rd_valid),
      .outer_lel_rd_ready (outer_lel_rd_ready),
      .outer_lel_rd       (outer_lel_rd),
      .outer_lel_rsp_valid(outer_lel_rsp_valid),
      .outer_lel_rsp_data (outer_lel_rsp_data),
      .outer_dat_wr_valid (outer_dat_wr_valid),
      .outer_dat_wr_ready (outer_dat_wr_ready),
      .outer_dat_wr       (outer_dat_wr),
      .outer_dat_wr_data  (outer_dat_wr_data)
  );

  // ==========================================================================
  // Detector
  // ==========================================================================

  azr_detector #(
      .job_t     (azr_job_t),
      .job_done_t(azr_job_done_t),
      .smp_rd_t  (azr_smp_addr_t),
      .lel_rd_t  (azr_set_addr_t),
      .led_wr_t  (azr_led_wr_t)
  ) u_detector (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .smp_rd_valid  (det_smp_rd_valid),
      .smp_rd_ready  (det_smp_rd_ready),
      .smp_rd        (det_smp_rd),
      .smp_rsp_valid (det_smp_rsp_valid),
      .smp_rsp_data  (det_smp_rsp_data),
      .led_wr_valid  (det_led_wr_valid),
      .led_wr_ready  (det_led_wr_ready),
      .led_wr        (det_led_wr),
      .lel_rd_valid  (det_lel_rd_valid),
      .lel_rd_ready  (det_lel_rd_ready),
      .lel_rd        (det_lel_rd),
      .lel_rsp_valid (det_lel_rsp_valid),
      .lel_rsp_data  (det_lel_rsp_data)
  );

  // ==========================================================================
  // LDPC decoder
  // ==========================================================================

  azr_ldpc u_ldpc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .run_valid     (run_valid),
      .run_ready     (run_ready),
      .run           (run),
      .run_done_valid(run_done_valid),
      .run_done      (run_done),
      .stop_valid    (stop_valid),
      .stop_tag      (stop_tag),
      .later_ok      (later_ok),
      .syn_valid     (syn_valid),
      .syn           (syn),
      .led_rd_valid  (ldpc_led_rd_valid),
      .led_rd_ready  (ldpc_led_rd_ready),
      .led_rd        (ldpc_led_rd),
      .led_rsp_valid (ldpc_led_rsp_valid),
      .led_rsp_data  (ldpc_led_rsp_data),
      .lel_wr_valid  (ldpc_lel_wr_valid),
      .lel_wr_ready  (ldpc_lel_wr_ready),
      .lel_wr        (ldpc_lel_wr),
      .dat_wr_valid  (ldpc_dat_wr_valid),
      .dat_wr_ready  (ldpc_dat_wr_ready),
      .dat_wr        (ldpc_dat_wr)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  azr_sched #(
      .evt_t     (azr_intake_evt_t),
      .job_t     (azr_job_t),
      .job_done_t(azr_job_done_t),
      .run_t     (azr_run_t),
      .run_done_t(azr_run_done_t),
      .handoff_t (azr_handoff_t)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .evt           (evt),
      .smp_sel       (smp_sel),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .run_valid     (run_valid),
      .run_ready     (run_ready),
      .later_ok      (later_ok),
      .run           (run),
      .run_done_valid(run_done_valid),
      .run_done      (run_done),
      .stop_valid    (stop_valid),
      .stop_tag      (stop_tag),
      .handoff_valid (handoff_valid),
      .handoff_ready (handoff_ready),
      .handoff       (handoff),
      .set_free_valid(set_free_valid),
      .set_free_tag  (set_free_tag),
      .present_valid (present_valid),
      .present_tag   (present_tag),
      .abandon_valid (abandon_valid),
      .abandon_tag   (abandon_tag),
      .idle          (sched_idle),
      .receiving     (receiving),
      .held          (held),
      .events        (sched_events),
      .output_busy   (output_busy),
      .alloc_valid   (alloc_valid),
      .alloc_tag     (alloc_tag),
      .alloc_cancel  (alloc_cancel),
      .lms_valid     (lms_valid),
      .lms_source    (lms_source)
  );

  // A marker in the intake's delay line counts as a sector held.
  assign idle = sched_idle && !mark_pending;

  // ==========================================================================
  // Outer decoder
  // ==========================================================================

  // The scheduler judges presentations up to the marker clock and abandons
  // one clock later, so no status beat may first appear in between.
  assign present_hold = evt.start;

  azr_outer u_outer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .syn_valid    (syn_valid),
      .syn          (syn),
      .handoff_valid(handoff_valid),
      .handoff_ready(handoff_ready),
      .handoff      (handoff),
      .abandon_valid(abandon_valid),
      .abandon_tag  (abandon_tag),
      .frame_valid  (frame_valid),
      .frame_ready  (frame_ready),
      .frame        (frame),
      .led_rd_valid (outer_led_rd_valid),
      .led_rd_ready (outer_led_rd_ready),
      .led_rd       (outer_led_rd),
      .led_rsp_valid(outer_led_rsp_valid),
      .led_rsp_data (outer_led_rsp_data),
      .lel_rd_valid (outer_lel_rd_valid),
      .lel_rd_ready (outer_lel_rd_ready),
      .lel_rd       (outer_lel_rd),
      .lel_rsp_valid(outer_lel_rsp_valid),
      .lel_rsp_data (outer_lel_rsp_data),
      .dat_wr_valid (outer_dat_wr_valid),
      .dat_wr_ready (outer_dat_wr_ready),
      .dat_wr       (outer_dat_wr),
      .dat_wr_data  (outer_dat_wr_data)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  azr_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .frame_valid   (frame_valid),
      .frame_ready   (frame_ready),
      .frame         (frame),
      .abandon_valid (abandon_valid),
      .abandon_tag   (abandon_tag),
      .present_hold  (present_hold),
      .dat_rd_valid  (out_dat_rd_valid),
      .dat_rd_ready  (out_dat_rd_ready),
      .dat_rd        (out_dat_rd),
      .dat_rsp_valid (out_dat_rsp_valid),
      .dat_rsp_data  (out_dat_rsp_data),
      .led_rd_valid  (out_led_rd_valid),
      .led_rd_ready  (out_led_rd_ready),
      .led_rd        (out_led_rd),
      .led_rsp_valid (out_led_rsp_valid),
      .led_rsp_data  (out_led_rsp_data),
      .lel_rd_valid  (out_lel_rd_valid),
      .lel_rd_ready  (out_lel_rd_ready),
      .lel_rd        (out_lel_rd),
      .lel_rsp_valid (out_lel_rsp_valid),
      .lel_rsp_data  (out_lel_rsp_data),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tdest  (m_axis_tdest),
      .present_valid (present_valid),
      .present_tag   (present_tag),
      .set_free_valid(set_free_valid),
      .set_free_tag  (set_free_tag),
      .events        (output_events),
      .busy          (output_busy)
  );

endmodule
