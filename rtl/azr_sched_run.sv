// ============================================================================
// azr_sched_run.sv : LDPC run order, outstanding runs and stops
// ============================================================================

module azr_sched_run
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  type run_t      = azr_run_t,
    parameter  type run_done_t = azr_run_done_t,
    parameter  int  SETS       = RESULT_SETS,
    localparam int  TAG_W      = $clog2(SETS),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  hold,
    // Caps only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sector table view
    input  set_mask_t [ SETS-1:0] older,
    input  set_mask_t             first_wait,
    input  set_mask_t             later_wait,
    input  set_mask_t             in_run,
    input  set_mask_t             stopping,
    input  set_mask_t             victim_oh,
    input  set_mask_t             new_oh,
    // LDPC
    output logic                  run_valid,
    input  logic                  run_ready,
    input  logic                  later_ok,
    output run_t                  run,
    input  logic                  run_done_valid,
    // Only the tag of a report is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_done_t             run_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  stop_valid,
    output logic      [TAG_W-1:0] stop_tag,
    // Table updates
    output set_mask_t             run_load_oh,
    output set_mask_t             run_take_oh,
    output logic                  run_take_behind,
    output set_mask_t             run_done_oh,
    output set_mask_t             run_offered,
    output set_mask_t             orphan,
    output logic                  runs_idle
);

  // ==========================================================================
  // Selection
  // ==========================================================================

  // Age order widened to the tag range
  sel_age_t age;

  always_comb begin
    age = '0;
    for (int i = 0; i < SETS; i++) begin
      age[i] = sel_mask_t'(older[i]);
    end
  end

  localparam int RUNS_W = $clog2(RUN_SLOTS + 1);

  logic [ITER_W-1:0] cap_first_eff;
  logic [ITER_W-1:0] cap_later_eff;

  assign cap_first_eff = (cfg.cap_first == '0) ? ITER_W'(1) : cfg.cap_first;
  assign cap_later_eff = (cfg.cap_later == '0) ? ITER_W'(1) : cfg.cap_later;

  // ==========================================================================
  // Order
  // ==========================================================================

  // First runs, then later runs, each oldest sector first. The decoder can
  // take a run while another iterates, so up to RUN_SLOTS are outstanding.
  // A later run is offered only while the decoder shows later_ok, so a first
  // run never waits behind two later runs.
  set_mask_t              first_oldest;
  set_mask_t              later_oldest;
  set_mask_t              run_oh;
  logic      [ TAG_W-1:0] run_pick;
  logic                   run_load;
  logic                   run_take;
  logic                   run_valid_q;
  run_t                   run_q;
  logic      [RUNS_W-1:0] runs_out_q;
  set_mask_t              orphan_q;
  set_mask_t              offered_oh;
  set_mask_t              done_oh;

  assign first_oldest = set_mask_t'(oldest_of(sel_mask_t'(first_wait), age));
  assign later_oldest = set_mask_t'(oldest_of(sel_mask_t'(later_wait), age));
  assign run_oh = (|first_wait) ? first_oldest : later_oldest;
  assign run_pick = TAG_W'(index_of(sel_mask_t'(run_oh)));
  assign run_take = run_valid_q && run_ready;
  assign run_load = !run_valid_q && (runs_out_q < RUNS_W'(RUN_SLOTS)) && !hold
      && ((|first_wait) || ((|later_wait) && later_ok));

  always_comb begin
    offered_oh = '0;
    done_oh    = '0;
    for (int i = 0; i < SETS; i++) begin
      offered_oh[i] = run_valid_q && (int'(run_q.tag) == i);
      done_oh[i]    = run_done_valid && (int'(run_done.tag) == i);
    end
  end

  assign run_load_oh = run_load ? run_oh : '0;
  assign run_take_oh = run_take ? offered_oh : '0;

  // A run taken while an earlier one is still outstanding waits for it.
  assign run_take_behind = (runs_out_q > RUNS_W'(run_done_valid));
  assign run_done_oh = done_oh & ~orphan_q & in_run;
  assign run_offered = offered_oh;
  assign orphan = orphan_q;
  assign runs_idle = (runs_out_q == '0) && !run_valid_q;

  // ==========================================================================
  // Stop requests
  // ==========================================================================

  // A started run of a stopped, buffer-full or overrun sector is asked to
  // stop once.
  set_mask_t             stop_want;
  set_mask_t             stop_oh;
  set_mask_t             stop_sent_q;
  set_mask_t             stop_sent_d;
  logic                  stop_valid_q;
  logic      [TAG_W-1:0] stop_tag_q;

  // An offered run is never withdrawn. It is stopped once taken.
  assign stop_want = ~stop_sent_q & ~done_oh & ~offered_oh & (orphan_q | (in_run & stopping));
  assign stop_oh   = set_mask_t'(lowest_of(sel_mask_t'(stop_want)));

  always_comb begin
    stop_sent_d = stop_sent_q | stop_oh;
    for (int i = 0; i < SETS; i++) begin
      if (done_oh[i] || (new_oh[i] && !orphan_q[i])) begin
        stop_sent_d[i] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q  <= 1'b0;
      run_q        <= '0;
      runs_out_q   <= '0;
      orphan_q     <= '0;
      stop_sent_q  <= '0;
      stop_valid_q <= 1'b0;
      stop_tag_q   <= '0;
    end else begin
      if (run_load) begin
        run_valid_q <= 1'b1;
        run_q.tag   <= ($bits(run_q.tag))'(run_pick);
        run_q.cap   <= (|(run_oh & first_wait)) ? cap_first_eff : cap_later_eff;
        run_q.first <= |(run_oh & first_wait);
      end else if (run_take) begin
        run_valid_q <= 1'b0;
      end
      runs_out_q <= runs_out_q + RUNS_W'(run_take) - RUNS_W'(run_done_valid);

      // The run of an overrun victim goes on without a table entry, and the
      // new sector of its set waits for its report.
      for (int i = 0; i < SETS; i++) begin
        if (done_oh[i]) begin
          orphan_q[i] <= 1'b0;
        end else if (victim_oh[i] && in_run[i]) begin
          orphan_q[i] <= 1'b1;
        end
      end

      stop_valid_q <= |stop_oh;
      if (|stop_oh) begin
        stop_tag_q <= TAG_W'(index_of(sel_mask_t'(stop_oh)));
      end
      stop_sent_q <= stop_sent_d;
    end
  end

  assign run_valid  = run_valid_q;
  assign run        = run_q;
  assign stop_valid = stop_valid_q;
  assign stop_tag   = stop_tag_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  set_mask_t              run_busy;
  logic      [ITER_W-1:0] run_cap   [SETS];
  set_mask_t              run_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_busy  <= '0;
      run_first <= '0;
      for (int i = 0; i < SETS; i++) begin
        run_cap[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (run_take && offered_oh[i]) begin
          run_busy[i]  <= 1'b1;
          run_cap[i]   <= run_q.cap;
          run_first[i] <= run_q.first;
        end else if (done_oh[i]) begin
          run_busy[i] <= 1'b0;
        end
      end
    end
  end

  // A later run that yields to a first run ends unconverged below its cap
  // without a stop, and its sector is decided like any unconverged run.
  logic run_yield;

  assign run_yield = run_done_valid && (|(done_oh & ~orphan_q & ~run_first)) && !run_done.converged
      && !run_done.stopped && (run_done.iters < run_cap[TAG_W'(run_done.tag)]);

  c_later_run_yield :
  cover property (@(posedge clk) disable iff (!rst_n) run_yield);

  a_first_run_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_load && |first_wait |-> |(run_oh & first_wait))
  else $error("azr_sched_run: later run started ahead of a first run");

  a_later_run_ok :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid && !run.first |-> later_ok)
  else $error("azr_sched_run: later run offered without later_ok");

  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && !run_ready |=> run_valid && $stable(
      run
  ))
  else $error("azr_sched_run: run changed while waiting");

  a_runs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) runs_out_q <= RUNS_W'(RUN_SLOTS))
  else $error("azr_sched_run: more runs outstanding than the decoder holds");

  a_run_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done_valid |-> (runs_out_q != '0) && (|(done_oh & run_busy)))
  else $error("azr_sched_run: run done without a run");

  a_stop_of_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_valid |-> (int'(stop_tag) < SETS) && run_busy[stop_tag])
  else $error("azr_sched_run: stop without a run");

  a_run_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!run_valid || (int'(run.tag) < SETS)) && (!run_done_valid || (int'(run_done.tag) < SETS)))
  else $error("azr_sched_run: run tag beyond the table");

  a_run_cap :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |-> run.cap != '0)
  else $error("azr_sched_run: run with a cap of 0");
  // verilator coverage_on
`endif

endmodule
