// ============================================================================
// azr_detector.sv : detector window engines and their dispatch
// ============================================================================

module azr_detector
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter type job_t      = azr_job_t,
    parameter type job_done_t = azr_job_done_t,
    parameter type smp_rd_t   = azr_smp_addr_t,
    parameter type lel_rd_t   = azr_set_addr_t,
    parameter type led_wr_t   = azr_led_wr_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the target, the noise predictors and the scales are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Jobs
    input  logic                       job_valid,
    output logic                       job_ready,
    input  job_t                       job,
    output logic                       job_done_valid,
    output job_done_t                  job_done,
    input  logic                       cancel_valid,
    input  logic      [ SET_SEL_W-1:0] cancel_tag,
    // Sample array
    output logic                       smp_rd_valid,
    input  logic                       smp_rd_ready,
    output smp_rd_t                    smp_rd,
    input  logic                       smp_rsp_valid,
    input  logic      [SMP_WORD_W-1:0] smp_rsp_data,
    // Le_det array
    output logic                       led_wr_valid,
    input  logic                       led_wr_ready,
    output led_wr_t                    led_wr,
    // Le_ldpc array
    output logic                       lel_rd_valid,
    input  logic                       lel_rd_ready,
    output lel_rd_t                    lel_rd,
    input  logic                       lel_rsp_valid,
    input  logic      [LEL_WORD_W-1:0] lel_rsp_data
);

  // ==========================================================================
  // Dispatch and buffer ports
  // ==========================================================================

  ideal_vec_t         ideal;
  tgt_vec_t           tgt;
  scale_t             det_scale;
  scale_t             ldpc_scale;
  logic       [E-1:0] can_accept;
  logic       [E-1:0] idle;
  logic       [E-1:0] accept;
  logic       [E-1:0] smp_req;
  smp_rd_t    [E-1:0] smp_addr;
  ring_ref_t  [E-1:0] smp_ref;
  logic       [E-1:0] smp_grant;
  logic       [E-1:0] smp_route;
  ring_ref_t          smp_route_ref;
  logic       [E-1:0] lel_req;
  lel_rd_t    [E-1:0] lel_addr;
  ring_ref_t  [E-1:0] lel_ref;
  logic       [E-1:0] lel_grant;
  logic       [E-1:0] lel_route;
  ring_ref_t          lel_route_ref;
  logic       [E-1:0] wr_req;
  led_wr_t    [E-1:0] wr_payload;
  logic       [E-1:0] wr_last;
  job_done_t  [E-1:0] wr_done;
  logic       [E-1:0] wr_grant;

  azr_det_dispatch #(
      .job_done_t(job_done_t),
      .smp_rd_t  (smp_rd_t),
      .lel_rd_t  (lel_rd_t),
      .led_wr_t  (led_wr_t)
  ) u_dispatch (
      .clk              (clk),
      .rst_n            (rst_n),
      .target           (cfg.target),
      .np               (cfg.np),
      .det_scale_field  (cfg.det_scale),
      .ldpc_scale_field (cfg.ldpc_scale),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_done_valid   (job_done_valid),
      .job_done         (job_done),
      .cancel_valid     (cancel_valid),
      .cancel_tag       (cancel_tag),
      .smp_rd_valid     (smp_rd_valid),
      .smp_rd_ready     (smp_rd_ready),
      .smp_rd           (smp_rd),
      .smp_rsp_valid    (smp_rsp_valid),
      .led_wr_valid     (led_wr_valid),
      .led_wr_ready     (led_wr_ready),
      .led_wr           (led_wr),
      .lel_rd_valid     (lel_rd_valid),
      .lel_rd_ready     (lel_rd_ready),
      .lel_rd           (lel_rd),
      .lel_rsp_valid    (lel_rsp_valid),
      .ideal            (ideal),
      .tgt              (tgt),
      .det_scale        (det_scale),
      .ldpc_scale       (ldpc_scale),
      .eng_can_accept   (can_accept),
      .eng_idle         (idle),
      .eng_accept       (accept),
      .eng_smp_req      (smp_req),
      .eng_smp_addr     (smp_addr),
      .eng_smp_ref      (smp_ref),
      .eng_smp_grant    (smp_grant),
      .eng_smp_rsp_valid(smp_route),
      .eng_smp_rsp_ref  (smp_route_ref),
      .eng_lel_req      (lel_req),
      .eng_lel_addr     (lel_addr),
      .eng_lel_ref      (lel_ref),
      .eng_lel_grant    (lel_grant),
      .eng_lel_rsp_valid(lel_route),
      .eng_lel_rsp_ref  (lel_route_ref),
      .eng_wr_req       (wr_req),
      .eng_wr           (wr_payload),
      .eng_wr_last      (wr_last),
      .eng_wr_done      (wr_done),
      .eng_wr_grant     (wr_grant)
  );

  // ==========================================================================
  // Engines
  // ==========================================================================

  for (genvar e = 0; e < E; e++) begin : g_engine
    azr_det_engine #(
        .job_t     (job_t),
        .job_done_t(job_done_t),
        .smp_rd_t  (smp_rd_t),
        .lel_rd_t  (lel_rd_t),
        .led_wr_t  (led_wr_t)
    ) u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .np           (cfg.np),
        .ideal        (ideal),
        .tgt          (tgt),
        .det_scale    (det_scale),
        .ldpc_scale   (ldpc_scale),
        .can_accept   (can_accept[e]),
        .idle         (idle[e]),
        .accept       (accept[e]),
        .job          (job),
        .cancel_valid (cancel_valid),
        .cancel_tag   (cancel_tag),
        .smp_req      (smp_req[e]),
        .smp_addr     (smp_addr[e]),
        .smp_ref      (smp_ref[e]),
        .smp_grant    (smp_grant[e]),
        .smp_rsp_valid(smp_route[e]),
        .smp_rsp_ref  (smp_route_ref),
        .smp_rsp_data (smp_rsp_data),
        .lel_req      (lel_req[e]),
        .lel_addr     (lel_addr[e]),
        .lel_ref      (lel_ref[e]),
        .lel_grant    (lel_grant[e]),
        .lel_rsp_valid(lel_route[e]),
        .lel_rsp_ref  (lel_route_ref),
        .lel_rsp_data (lel_rsp_data),
        .wr_req       (wr_req[e]),
        .wr           (wr_payload[e]),
        .wr_last      (wr_last[e]),
        .wr_done      (wr_done[e]),
        .wr_grant     (wr_grant[e])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  localparam int TAGS = 1 << SET_SEL_W;

  // A tag counts as cancelled from the second clock after the cancel until
  // a new job of that tag is taken.
  logic [TAGS-1:0] cancelled;
  logic [TAGS-1:0] cancelled_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled     <= '0;
      cancelled_old <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        cancelled_old[t] <= cancelled[t];
        if (cancel_valid && (int'(cancel_tag) == t)) begin
          cancelled[t] <= 1'b1;
        end
        if (job_valid && job_ready && (int'(job.tag) == t)) begin
          cancelled[t]     <= 1'b0;
          cancelled_old[t] <= 1'b0;
        end
      end
    end
  end

  a_no_write_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
    led_wr_valid && led_wr_ready |-> !cancelled_old[led_wr.addr.sel])
  else $error("azr_detector: Le_det write of a cancelled job");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
