// ============================================================================
// azr_detector.sv : detector job dispatch, window engines and buffer ports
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
    // Only the target and the noise predictors are read here.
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

  typedef logic [ENG_W-1:0] eng_t;

  typedef struct packed {
    logic      last;
    job_done_t done;
  } wr_side_t;

  // ==========================================================================
  // Ideal values
  // ==========================================================================

  ideal_vec_t ideal;

  azr_det_ideal u_ideal (
      .clk   (clk),
      .rst_n (rst_n),
      .target(cfg.target),
      .np    (cfg.np),
      .ideal (ideal)
  );

  // Target sums for the tap gradient
  tgt_vec_t tgt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt <= '0;
    end else begin
      for (int d = 0; d < 8; d++) begin
        tgt_t sum;
        sum = '0;
        for (int g = 0; g < 3; g++) begin
          tgt_t coef;
          coef = {{(TGT_W - COEF_W) {cfg.target[g][COEF_W-1]}}, cfg.target[g]};
          sum  = d[2-g] ? sum + coef : sum - coef;
        end
        tgt[d] <= sum;
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic [E-1:0] can_accept;
  logic [E-1:0] idle;
  logic [E-1:0] accept;
  eng_t         pick;
  logic         pick_idle;

  // An idle engine is preferred, otherwise the job waits behind a job that
  // is in its last windows.
  always_comb begin
    pick      = '0;
    pick_idle = 1'b0;
    for (int e = E - 1; e >= 0; e--) begin
      if (can_accept[e] && !idle[e]) begin
        pick = eng_t'(e);
      end
    end
    for (int e = E - 1; e >= 0; e--) begin
      if (can_accept[e] && idle[e]) begin
        pick      = eng_t'(e);
        pick_idle = 1'b1;
      end
    end
  end

  // The ideal values refresh one branch per clock, so jobs are held off
  // after reset until every branch has been computed from the configuration.
  localparam int WARM_CLOCKS = 2 * BRANCHES;
  localparam int WARM_W = $clog2(WARM_CLOCKS + 1);

  logic [WARM_W-1:0] warm;
  logic              warm_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
    end else if (!warm_done) begin
      warm <= warm + 1'b1;
    end
  end

  assign warm_done = (warm == WARM_W'(WARM_CLOCKS));
  assign job_ready = warm_done && (|can_accept);

  always_comb begin
    accept = '0;
    if (job_valid && job_ready) begin
      accept[pick] = 1'b1;
    end
  end

  // ==========================================================================
  // Engines
  // ==========================================================================

  logic      [E-1:0] smp_req;
  smp_rd_t           smp_addr        [E];
  ring_ref_t         smp_ref         [E];
  logic      [E-1:0] smp_grant;
  logic      [E-1:0] lel_req;
  lel_rd_t           lel_addr        [E];
  ring_ref_t         lel_ref         [E];
  logic      [E-1:0] lel_grant;
  logic      [E-1:0] lel_drop;
  logic      [E-1:0] wr_req;
  led_wr_t           wr_payload      [E];
  wr_side_t          wr_side         [E];
  logic      [E-1:0] wr_grant;
  logic      [E-1:0] wr_drop;

  logic              smp_route_valid;
  eng_t              smp_route_id;
  ring_ref_t         smp_route_ref;
  logic              lel_route_valid;
  eng_t              lel_route_id;
  ring_ref_t         lel_route_ref;

  for (genvar e = 0; e < E; e++) begin : g_engine
    logic      wr_last;
    job_done_t wr_done;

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
        .smp_rsp_valid(smp_rsp_valid && (smp_route_id == eng_t'(e))),
        .smp_rsp_ref  (smp_route_ref),
        .smp_rsp_data (smp_rsp_data),
        .lel_req      (lel_req[e]),
        .lel_addr     (lel_addr[e]),
        .lel_ref      (lel_ref[e]),
        .lel_grant    (lel_grant[e]),
        .lel_rsp_valid(lel_rsp_valid && (lel_route_id == eng_t'(e))),
        .lel_rsp_ref  (lel_route_ref),
        .lel_rsp_data (lel_rsp_data),
        .wr_req       (wr_req[e]),
        .wr           (wr_payload[e]),
        .wr_last      (wr_last),
        .wr_done      (wr_done),
        .wr_grant     (wr_grant[e])
    );

    assign wr_side[e]  = '{last: wr_last, done: wr_done};
    assign wr_drop[e]  = cancel_valid && (wr_payload[e].addr.sel == cancel_tag);
    assign lel_drop[e] = cancel_valid && (lel_addr[e].sel == cancel_tag);
  end

  // ==========================================================================
  // Sample reads
  // ==========================================================================

  logic      smp_fire;
  eng_t      smp_out_id;
  ring_ref_t smp_out_ref;

  azr_det_arb #(
      .N        (E),
      .ID_W     (ENG_W),
      .payload_t(smp_rd_t),
      .side_t   (ring_ref_t)
  ) u_smp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (smp_req),
      .req_payload(smp_addr),
      .req_side   (smp_ref),
      .grant      (smp_grant),
      .drop       ('0),
      .flush      (1'b0),
      .out_valid  (smp_rd_valid),
      .out_ready  (smp_rd_ready),
      .out_payload(smp_rd),
      .out_side   (smp_out_ref),
      .out_id     (smp_out_id),
      .fire       (smp_fire)
  );

  // ==========================================================================
  // A priori reads
  // ==========================================================================

  // A read of a cancelled job is withdrawn in the cancel clock, so no a
  // priori read of that job is answered later than two clocks after it.
  logic      lel_fire;
  eng_t      lel_out_id;
  ring_ref_t lel_out_ref;

  azr_det_arb #(
      .N        (E),
      .ID_W     (ENG_W),
      .payload_t(lel_rd_t),
      .side_t   (ring_ref_t)
  ) u_lel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lel_req),
      .req_payload(lel_addr),
      .req_side   (lel_ref),
      .grant      (lel_grant),
      .drop       (lel_drop),
      .flush      (cancel_valid && (lel_rd.sel == cancel_tag)),
      .out_valid  (lel_rd_valid),
      .out_ready  (lel_rd_ready),
      .out_payload(lel_rd),
      .out_side   (lel_out_ref),
      .out_id     (lel_out_id),
      .fire       (lel_fire)
  );

  // ==========================================================================
  // Response routing
  // ==========================================================================

  logic      [BUF_RD_LAT-1:0] smp_pipe_valid;
  eng_t                       smp_pipe_id    [BUF_RD_LAT];
  ring_ref_t                  smp_pipe_ref   [BUF_RD_LAT];
  logic      [BUF_RD_LAT-1:0] lel_pipe_valid;
  eng_t                       lel_pipe_id    [BUF_RD_LAT];
  ring_ref_t                  lel_pipe_ref   [BUF_RD_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_pipe_valid <= '0;
      lel_pipe_valid <= '0;
      for (int s = 0; s < BUF_RD_LAT; s++) begin
        smp_pipe_id[s]  <= '0;
        smp_pipe_ref[s] <= '0;
        lel_pipe_id[s]  <= '0;
        lel_pipe_ref[s] <= '0;
      end
    end else begin
      smp_pipe_valid[0] <= smp_fire;
      smp_pipe_id[0]    <= smp_out_id;
      smp_pipe_ref[0]   <= smp_out_ref;
      lel_pipe_valid[0] <= lel_fire;
      lel_pipe_id[0]    <= lel_out_id;
      lel_pipe_ref[0]   <= lel_out_ref;
      for (int s = 1; s < BUF_RD_LAT; s++) begin
        smp_pipe_valid[s] <= smp_pipe_valid[s-1];
        smp_pipe_id[s]    <= smp_pipe_id[s-1];
        smp_pipe_ref[s]   <= smp_pipe_ref[s-1];
        lel_pipe_valid[s] <= lel_pipe_valid[s-1];
        lel_pipe_id[s]    <= lel_pipe_id[s-1];
        lel_pipe_ref[s]   <= lel_pipe_ref[s-1];
      end
    end
  end

  // The pipe valid only sits in the response assertions below.
  assign smp_route_valid = smp_pipe_valid[BUF_RD_LAT-1];
  assign smp_route_id    = smp_pipe_id[BUF_RD_LAT-1];
  assign smp_route_ref   = smp_pipe_ref[BUF_RD_LAT-1];
  assign lel_route_valid = lel_pipe_valid[BUF_RD_LAT-1];
  assign lel_route_id    = lel_pipe_id[BUF_RD_LAT-1];
  assign lel_route_ref   = lel_pipe_ref[BUF_RD_LAT-1];

  // ==========================================================================
  // Extrinsic writes and job completion
  // ==========================================================================

  logic     wr_fire;
  // The writer's engine is not needed once the write is out.
  /* verilator lint_off UNUSEDSIGNAL */
  eng_t     wr_out_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_side_t wr_out_side;

  azr_det_arb #(
      .N        (E),
      .ID_W     (ENG_W),
      .payload_t(led_wr_t),
      .side_t   (wr_side_t)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wr_req),
      .req_payload(wr_payload),
      .req_side   (wr_side),
      .grant      (wr_grant),
      .drop       (wr_drop),
      .flush      (cancel_valid && (led_wr.addr.sel == cancel_tag)),
      .out_valid  (led_wr_valid),
      .out_ready  (led_wr_ready),
      .out_payload(led_wr),
      .out_side   (wr_out_side),
      .out_id     (wr_out_id),
      .fire       (wr_fire)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_done_valid <= 1'b0;
      job_done       <= '0;
    end else begin
      job_done_valid <= wr_fire && wr_out_side.last &&
          !(cancel_valid && (cancel_tag == wr_out_side.done.tag));
      job_done <= wr_out_side.done;
    end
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

  a_smp_response :
  assert property (@(posedge clk) disable iff (!rst_n) smp_rsp_valid == smp_route_valid)
  else $error("azr_detector: sample response out of step with its request");

  a_lel_response :
  assert property (@(posedge clk) disable iff (!rst_n) lel_rsp_valid == lel_route_valid)
  else $error("azr_detector: a priori response out of step with its request");

  a_smp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_rd_valid && !smp_rd_ready |=> smp_rd_valid && $stable(
      smp_rd
  ))
  else $error("azr_detector: sample read changed before it was taken");

  a_lel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lel_rd_valid && !lel_rd_ready && !(cancel_valid && (lel_rd.sel == cancel_tag)) |=>
      lel_rd_valid && $stable(
      lel_rd
  ))
  else $error("azr_detector: a priori read changed before it was taken");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    led_wr_valid && !led_wr_ready && !cancel_valid |=> led_wr_valid && $stable(
      led_wr
  ))
  else $error("azr_detector: Le_det write changed before it was taken");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept))
  else $error("azr_detector: job given to two engines");

  a_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready && (|(can_accept & idle)) |-> pick_idle)
  else $error("azr_detector: busy engine picked while one is idle");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
