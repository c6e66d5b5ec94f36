// ============================================================================
// azr_det_dispatch.sv : detector job dispatch and buffer port arbitration
// ============================================================================

module azr_det_dispatch
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter type job_done_t = azr_job_done_t,
    parameter type smp_rd_t   = azr_smp_addr_t,
    parameter type lel_rd_t   = azr_set_addr_t,
    parameter type led_wr_t   = azr_led_wr_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic       [          2:0][COEF_W-1:0] target,
    input  azr_np_t    [ PATTERNS-1:0]             np,
    input  logic       [  SCALE_W-1:0]             det_scale_field,
    input  logic       [  SCALE_W-1:0]             ldpc_scale_field,
    // Jobs
    input  logic                                   job_valid,
    output logic                                   job_ready,
    output logic                                   job_done_valid,
    output job_done_t                              job_done,
    input  logic                                   cancel_valid,
    input  logic       [SET_SEL_W-1:0]             cancel_tag,
    // Sample array
    output logic                                   smp_rd_valid,
    input  logic                                   smp_rd_ready,
    output smp_rd_t                                smp_rd,
    input  logic                                   smp_rsp_valid,
    // Le_det array
    output logic                                   led_wr_valid,
    input  logic                                   led_wr_ready,
    output led_wr_t                                led_wr,
    // Le_ldpc array
    output logic                                   lel_rd_valid,
    input  logic                                   lel_rd_ready,
    output lel_rd_t                                lel_rd,
    input  logic                                   lel_rsp_valid,
    // Engine configuration
    output ideal_vec_t                             ideal,
    output tgt_vec_t                               tgt,
    output scale_t                                 det_scale,
    output scale_t                                 ldpc_scale,
    // Engine jobs
    input  logic       [        E-1:0]             eng_can_accept,
    input  logic       [        E-1:0]             eng_idle,
    output logic       [        E-1:0]             eng_accept,
    // Engine sample reads
    input  logic       [        E-1:0]             eng_smp_req,
    input  smp_rd_t    [        E-1:0]             eng_smp_addr,
    input  ring_ref_t  [        E-1:0]             eng_smp_ref,
    output logic       [        E-1:0]             eng_smp_grant,
    output logic       [        E-1:0]             eng_smp_rsp_valid,
    output ring_ref_t                              eng_smp_rsp_ref,
    // Engine a priori reads
    input  logic       [        E-1:0]             eng_lel_req,
    input  lel_rd_t    [        E-1:0]             eng_lel_addr,
    input  ring_ref_t  [        E-1:0]             eng_lel_ref,
    output logic       [        E-1:0]             eng_lel_grant,
    output logic       [        E-1:0]             eng_lel_rsp_valid,
    output ring_ref_t                              eng_lel_rsp_ref,
    // Engine extrinsic writes
    input  logic       [        E-1:0]             eng_wr_req,
    input  led_wr_t    [        E-1:0]             eng_wr,
    input  logic       [        E-1:0]             eng_wr_last,
    input  job_done_t  [        E-1:0]             eng_wr_done,
    output logic       [        E-1:0]             eng_wr_grant
);

  typedef logic [ENG_W-1:0] eng_t;

  typedef struct packed {
    logic      last;
    job_done_t done;
  } wr_side_t;

  // ==========================================================================
  // Ideal values
  // ==========================================================================

  azr_det_ideal u_ideal (
      .clk   (clk),
      .rst_n (rst_n),
      .target(target),
      .np    (np),
      .ideal (ideal)
  );

  // Target sums for the tap gradient
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt <= '0;
    end else begin
      for (int d = 0; d < 8; d++) begin
        tgt_t sum;
        sum = '0;
        for (int g = 0; g < 3; g++) begin
          tgt_t coef;
          coef = {{(TGT_W - COEF_W) {target[g][COEF_W-1]}}, target[g]};
          sum  = d[2-g] ? sum + coef : sum - coef;
        end
        tgt[d] <= sum;
      end
    end
  end

  // Extrinsic scale factors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_scale  <= scale_t'(SCALE_ONE);
      ldpc_scale <= scale_t'(SCALE_ONE);
    end else begin
      det_scale  <= scale_factor(det_scale_field);
      ldpc_scale <= scale_factor(ldpc_scale_field);
    end
  end

  // ==========================================================================
  // Job choice
  // ==========================================================================

  eng_t pick;
  logic pick_idle;

  // An idle engine is preferred, otherwise the job waits behind a job that
  // is in its last windows.
  always_comb begin
    pick      = '0;
    pick_idle = 1'b0;
    for (int e = E - 1; e >= 0; e--) begin
      if (eng_can_accept[e] && !eng_idle[e]) begin
        pick = eng_t'(e);
      end
    end
    for (int e = E - 1; e >= 0; e--) begin
      if (eng_can_accept[e] && eng_idle[e]) begin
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
  assign job_ready = warm_done && (|eng_can_accept);

  always_comb begin
    eng_accept = '0;
    if (job_valid && job_ready) begin
      eng_accept[pick] = 1'b1;
    end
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
      .req        (eng_smp_req),
      .req_payload(eng_smp_addr),
      .req_side   (eng_smp_ref),
      .grant      (eng_smp_grant),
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
  logic      [E-1:0] lel_drop;
  logic              lel_fire;
  eng_t              lel_out_id;
  ring_ref_t         lel_out_ref;

  for (genvar e = 0; e < E; e++) begin : g_lel_drop
    assign lel_drop[e] = cancel_valid && (eng_lel_addr[e].sel == cancel_tag);
  end

  azr_det_arb #(
      .N        (E),
      .ID_W     (ENG_W),
      .payload_t(lel_rd_t),
      .side_t   (ring_ref_t)
  ) u_lel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eng_lel_req),
      .req_payload(eng_lel_addr),
      .req_side   (eng_lel_ref),
      .grant      (eng_lel_grant),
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
  logic smp_route_valid;
  eng_t smp_route_id;
  logic lel_route_valid;
  eng_t lel_route_id;

  assign smp_route_valid = smp_pipe_valid[BUF_RD_LAT-1];
  assign smp_route_id    = smp_pipe_id[BUF_RD_LAT-1];
  assign eng_smp_rsp_ref = smp_pipe_ref[BUF_RD_LAT-1];
  assign lel_route_valid = lel_pipe_valid[BUF_RD_LAT-1];
  assign lel_route_id    = lel_pipe_id[BUF_RD_LAT-1];
  assign eng_lel_rsp_ref = lel_pipe_ref[BUF_RD_LAT-1];

  for (genvar e = 0; e < E; e++) begin : g_route
    assign eng_smp_rsp_valid[e] = smp_rsp_valid && (smp_route_id == eng_t'(e));
    assign eng_lel_rsp_valid[e] = lel_rsp_valid && (lel_route_id == eng_t'(e));
  end

  // ==========================================================================
  // Extrinsic writes and job completion
  // ==========================================================================

  wr_side_t [E-1:0] wr_side;
  logic     [E-1:0] wr_drop;
  logic             wr_fire;
  // The writer's engine is not needed once the write is out.
  /* verilator lint_off UNUSEDSIGNAL */
  eng_t             wr_out_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_side_t         wr_out_side;

  for (genvar e = 0; e < E; e++) begin : g_wr_side
    assign wr_side[e] = '{last: eng_wr_last[e], done: eng_wr_done[e]};
    assign wr_drop[e] = cancel_valid && (eng_wr[e].addr.sel == cancel_tag);
  end

  azr_det_arb #(
      .N        (E),
      .ID_W     (ENG_W),
      .payload_t(led_wr_t),
      .side_t   (wr_side_t)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eng_wr_req),
      .req_payload(eng_wr),
      .req_side   (wr_side),
      .grant      (eng_wr_grant),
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
  a_smp_response :
  assert property (@(posedge clk) disable iff (!rst_n) smp_rsp_valid == smp_route_valid)
  else $error("azr_det_dispatch: sample response out of step with its request");

  a_lel_response :
  assert property (@(posedge clk) disable iff (!rst_n) lel_rsp_valid == lel_route_valid)
  else $error("azr_det_dispatch: a priori response out of step with its request");

  a_smp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_rd_valid && !smp_rd_ready |=> smp_rd_valid && $stable(
      smp_rd
  ))
  else $error("azr_det_dispatch: sample read changed before it was taken");

  a_lel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lel_rd_valid && !lel_rd_ready && !(cancel_valid && (lel_rd.sel == cancel_tag)) |=>
      lel_rd_valid && $stable(
      lel_rd
  ))
  else $error("azr_det_dispatch: a priori read changed before it was taken");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    led_wr_valid && !led_wr_ready && !cancel_valid |=> led_wr_valid && $stable(
      led_wr
  ))
  else $error("azr_det_dispatch: Le_det write changed before it was taken");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_accept))
  else $error("azr_det_dispatch: job given to two engines");

  a_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready && (|(eng_can_accept & eng_idle)) |-> pick_idle)
  else $error("azr_det_dispatch: busy engine picked while one is idle");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
