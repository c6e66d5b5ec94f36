// ============================================================================
// azr_ldpc_runs.sv : LDPC run slots, stop requests and completion
// ============================================================================

module azr_ldpc_runs
  import azr_pkg::*;
#(
    parameter  type run_t       = azr_run_t,
    parameter  type run_done_t  = azr_run_done_t,
    localparam int  ITERATION_W = ITER_W + 1,
    localparam int  CLOCKS_W    = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic      [            3:0]             cfg_norm,
    input  logic                                    cfg_no_early_stop,
    // Scheduler
    input  logic                                    run_valid,
    output logic                                    run_ready,
    input  run_t                                    run,
    output logic                                    run_done_valid,
    output run_done_t                               run_done,
    input  logic                                    stop_valid,
    input  logic      [  SET_SEL_W-1:0]             stop_tag,
    output logic                                    later_ok,
    // Preload
    output logic                                    preload_start,
    output logic      [  SET_SEL_W-1:0]             preload_tag,
    output logic                                    preload_memory,
    input  logic                                    preload_done,
    // Runs at the lanes
    output logic                                    begin_valid,
    output logic      [ITERATION_W-1:0]             begin_cap,
    output logic                                    begin_no_early_stop,
    output logic      [            3:0]             begin_norm,
    output logic                                    begin_memory,
    output logic                                    begin_stop,
    output logic      [            1:0]             stop_request,
    output logic      [            1:0]             yield_request,
    input  logic                                    lanes_free,
    input  logic                                    lanes_closing,
    input  logic      [            1:0]             context_idle,
    input  logic      [            1:0]             context_issuing,
    input  logic      [            1:0]             finish_valid,
    input  logic      [            1:0][ITER_W-1:0] finish_iters,
    input  logic      [            1:0]             finish_converged,
    input  logic      [            1:0]             finish_stopped,
    input  logic      [            1:0]             finish_yielded,
    output logic      [            1:0]             release_run,
    // Posterior memories
    input  logic      [            1:0]             write_busy,
    input  logic      [            1:0]             buffer_empty,
    // End pass
    output logic                                    end_start,
    output logic      [  SET_SEL_W-1:0]             end_tag,
    output logic                                    end_memory,
    output logic                                    end_stopped,
    input  logic                                    end_done,
    input  logic                                    syn_done
);

  // ==========================================================================
  // Slots
  // ==========================================================================

  typedef struct packed {
    logic                   valid;
    logic [SET_SEL_W-1:0]   tag;
    logic [ITERATION_W-1:0] cap;
    logic                   memory;
    logic                   no_early_stop;
    logic [3:0]             norm;
    logic                   stop;
    logic                   first;
    logic                   loaded;
    logic [CLOCKS_W-1:0]    clocks;
  } pending_t;

  typedef struct packed {
    logic                 valid;
    logic [SET_SEL_W-1:0] tag;
    logic                 first;
    logic [CLOCKS_W-1:0]  clocks;
  } lane_t;

  typedef struct packed {
    logic                 valid;
    logic [SET_SEL_W-1:0] tag;
    logic                 memory;
    logic [ITER_W-1:0]    iters;
    logic                 converged;
    logic                 stopped;
    logic                 yielded;
    logic                 first;
    logic [CLOCKS_W-1:0]  clocks;
    logic                 started;
    logic                 syn_seen;
    logic                 end_seen;
  } ending_t;

  pending_t                pending;
  lane_t    [         1:0] lane;
  ending_t                 ending;
  logic                    next_memory;
  logic                    older;
  logic                    run_take;
  logic                    stop_pending_hit;
  logic                    release_memory;
  logic                    end_finish;
  logic     [CLOCKS_W-1:0] refused_clocks;
  logic                    first_waiting;

  function automatic logic [CLOCKS_W-1:0] count_up(logic [CLOCKS_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // A run is taken only when the memory it will use holds nothing of an older
  // run, so its preload can start at once.
  always_comb begin
    logic free;
    free = buffer_empty[next_memory] && !write_busy[next_memory] && context_idle[next_memory] &&
        !lane[next_memory].valid;
    if (ending.valid && (ending.memory == next_memory)) begin
      free = 1'b0;
    end
    run_ready = !pending.valid && free;
  end

  assign run_take = run_valid && run_ready;
  assign preload_start = run_take;
  assign preload_tag = run.tag;
  assign preload_memory = next_memory;

  assign stop_pending_hit = stop_valid && pending.valid && (stop_tag == pending.tag);

  assign begin_valid = pending.valid && pending.loaded && lanes_free &&
      context_idle[pending.memory] && !lane[pending.memory].valid;
  assign begin_cap = pending.cap;
  assign begin_no_early_stop = pending.no_early_stop;
  assign begin_norm = pending.norm;
  assign begin_memory = pending.memory;
  assign begin_stop = pending.stop || stop_pending_hit;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      stop_request[m] = stop_valid && lane[m].valid && (stop_tag == lane[m].tag);
    end
  end

  // ==========================================================================
  // Yield and later runs
  // ==========================================================================

  // A first run waits once it is offered or taken. Registered, so the run
  // port does not reach the lanes' control in the same clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_waiting <= 1'b0;
    end else begin
      first_waiting <= (run_valid && run.first) || (pending.valid && pending.first);
    end
  end

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      yield_request[m] = first_waiting && lane[m].valid && !lane[m].first;
    end
  end

  // A later run offered now is taken now, and its preload ends about when
  // the run at the lanes issues its last read.
  assign later_ok = run_ready && lanes_closing;

  // The older run leaves the lanes first when both have finished
  always_comb begin
    release_run    = '0;
    release_memory = older;
    if (!ending.valid) begin
      if (finish_valid[older] && lane[older].valid) begin
        release_run[older] = 1'b1;
      end else if (finish_valid[!older] && lane[!older].valid) begin
        release_run[!older] = 1'b1;
        release_memory      = !older;
      end
    end
  end

  assign end_start = ending.valid && !ending.started;
  assign end_tag = ending.tag;
  assign end_memory = ending.memory;
  assign end_stopped = ending.stopped;
  assign end_finish = ending.valid && ending.started && (ending.syn_seen || syn_done) &&
      (ending.end_seen || end_done);

  // Clocks in which a run is offered but cannot be taken while the lanes are
  // free are charged to it, so every clock the lanes lose is charged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_clocks <= '0;
    end else if (run_take) begin
      refused_clocks <= '0;
    end else if (run_valid && lanes_free) begin
      refused_clocks <= count_up(refused_clocks);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= '0;
      lane        <= '0;
      ending      <= '0;
      next_memory <= 1'b0;
      older       <= 1'b0;
    end else begin

      // Waiting for the lanes
      if (run_take) begin
        pending.valid         <= 1'b1;
        pending.tag           <= run.tag;
        pending.cap           <= (run.cap == '0) ? ITERATION_W'(1'b1) : ITERATION_W'(run.cap);
        pending.memory        <= next_memory;
        pending.no_early_stop <= cfg_no_early_stop;
        pending.norm          <= cfg_norm;
        pending.stop          <= stop_valid && (stop_tag == run.tag);
        pending.first         <= run.first;
        pending.loaded        <= 1'b0;
        pending.clocks        <= lanes_free ? count_up(refused_clocks) : refused_clocks;
        next_memory           <= !next_memory;
      end else if (begin_valid) begin
        pending.valid <= 1'b0;
      end else if (pending.valid) begin
        if (stop_pending_hit) begin
          pending.stop <= 1'b1;
        end
        if (preload_done) begin
          pending.loaded <= 1'b1;
        end
        if (lanes_free) begin
          pending.clocks <= count_up(pending.clocks);
        end
      end

      // At the lanes
      for (int m = 0; m < 2; m++) begin
        if (begin_valid && (int'(pending.memory) == m)) begin
          lane[m].valid  <= 1'b1;
          lane[m].tag    <= pending.tag;
          lane[m].first  <= pending.first;
          lane[m].clocks <= count_up(pending.clocks);
        end else if (release_run[m]) begin
          lane[m].valid <= 1'b0;
        end else if (lane[m].valid && context_issuing[m]) begin
          lane[m].clocks <= count_up(lane[m].clocks);
        end
      end
      if (begin_valid) begin
        older <= lane[!pending.memory].valid ? !pending.memory : pending.memory;
      end else if (|release_run) begin
        older <= !release_memory;
      end

      // End pass
      if (|release_run) begin
        ending.valid     <= 1'b1;
        ending.tag       <= lane[release_memory].tag;
        ending.memory    <= release_memory;
        ending.iters     <= finish_iters[release_memory];
        ending.converged <= finish_converged[release_memory];
        ending.stopped   <= finish_stopped[release_memory];
        ending.yielded   <= finish_yielded[release_memory];
        ending.first     <= lane[release_memory].first;
        ending.clocks    <= lane[release_memory].clocks;
        ending.started   <= 1'b0;
        ending.syn_seen  <= 1'b0;
        ending.end_seen  <= 1'b0;
      end else if (end_finish) begin
        ending.valid <= 1'b0;
      end else if (ending.valid) begin
        if (end_start) begin
          ending.started <= 1'b1;
        end
        if (syn_done) begin
          ending.syn_seen <= 1'b1;
        end
        if (end_done) begin
          ending.end_seen <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_done_valid <= 1'b0;
      run_done       <= '0;
    end else begin
      run_done_valid <= end_finish;
      if (end_finish) begin
        run_done.tag       <= ending.tag;
        run_done.iters     <= ending.iters;
        run_done.converged <= ending.converged;
        run_done.stopped   <= ending.stopped;
        run_done.yielded   <= ending.yielded;
        run_done.clocks    <= ending.clocks;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_valid && !run_ready) |=> (run_valid && $stable(
      run
  )))
  else $error("azr_ldpc_runs: run request changed before it was taken");

  a_pending_memory_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending.valid |-> !lane[pending.memory].valid &&
                        !(ending.valid && (ending.memory == pending.memory)))
  else $error("azr_ldpc_runs: preload into a memory in use");

  a_tags_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_take |-> !(lane[0].valid && (lane[0].tag == run.tag)) &&
                   !(lane[1].valid && (lane[1].tag == run.tag)) &&
                   !(ending.valid && (ending.tag == run.tag)))
  else $error("azr_ldpc_runs: second run of sector %0d accepted", run.tag);

  a_end_events_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (syn_done || end_done) |-> (ending.valid && ending.started))
  else $error("azr_ldpc_runs: end pass event without an end pass");

  a_first_never_yields :
  assert property (@(posedge clk) disable iff (!rst_n) end_finish |-> !(ending.first && ending.yielded))
  else $error("azr_ldpc_runs: first run of sector %0d yielded", ending.tag);

  a_yield_iterations :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_finish && ending.yielded |-> (ending.iters >= ITER_W'(YIELD_ITERS)) && !ending.stopped)
  else $error("azr_ldpc_runs: yield without its iterations or on a stop");

  // The scheduler offers a later run one clock after it sees later_ok, so
  // later_ok holds until a run is taken.
  a_later_ok_holds :
  assert property (@(posedge clk) disable iff (!rst_n) later_ok && !run_take |=> later_ok)
  else $error("azr_ldpc_runs: later_ok fell before a run was taken");

  a_stopped_is_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) run_done_valid |-> (run_done.iters != '0))
  else $error("azr_ldpc_runs: run reported without an iteration");
  // verilator coverage_on
`endif

endmodule
