// ============================================================================
// azr_ldpc_runs.sv : LDPC run slots, stop requests and completion
// ============================================================================

module azr_ldpc_runs
  import azr_pkg::*;
#(
    parameter  type run_t      = azr_run_t,
    parameter  type run_done_t = azr_run_done_t,
    localparam int  IT_W       = ITER_W + 1,
    localparam int  CLOCKS_W   = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [          3:0] cfg_norm,
    input  logic                 cfg_no_early_stop,
    // Scheduler
    input  logic                 run_valid,
    output logic                 run_ready,
    input  run_t                 run,
    output logic                 run_done_valid,
    output run_done_t            run_done,
    input  logic                 stop_valid,
    input  logic [SET_SEL_W-1:0] stop_tag,
    // Preload
    output logic                 preload_start,
    output logic [SET_SEL_W-1:0] preload_tag,
    output logic                 preload_memory,
    input  logic                 preload_done,
    // Run at the lanes
    output logic                 begin_valid,
    output logic [     IT_W-1:0] begin_cap,
    output logic                 begin_no_early_stop,
    output logic                 begin_memory,
    output logic                 begin_stop,
    output logic                 stop_request,
    input  logic                 lanes_idle,
    input  logic                 finish_valid,
    input  logic [   ITER_W-1:0] finish_iters,
    input  logic                 finish_converged,
    input  logic                 finish_stopped,
    output logic                 release_run,
    output logic [          3:0] norm,
    // Posterior memories
    input  logic [          1:0] write_busy,
    input  logic [          1:0] buffer_empty,
    // End pass
    output logic                 end_start,
    output logic [SET_SEL_W-1:0] end_tag,
    output logic                 end_memory,
    input  logic                 end_done,
    input  logic                 syn_done
);

  // ==========================================================================
  // Slots
  // ==========================================================================

  typedef struct packed {
    logic                 valid;
    logic [SET_SEL_W-1:0] tag;
    logic [IT_W-1:0]      cap;
    logic                 memory;
    logic                 no_early_stop;
    logic [3:0]           norm;
    logic                 stop;
    logic                 loaded;
    logic [CLOCKS_W-1:0]  clocks;
  } pending_t;

  typedef struct packed {
    logic                 valid;
    logic [SET_SEL_W-1:0] tag;
    logic                 memory;
    logic [CLOCKS_W-1:0]  clocks;
  } decoding_t;

  typedef struct packed {
    logic                 valid;
    logic [SET_SEL_W-1:0] tag;
    logic                 memory;
    logic [ITER_W-1:0]    iters;
    logic                 converged;
    logic                 stopped;
    logic [CLOCKS_W-1:0]  clocks;
    logic                 started;
    logic                 syn_seen;
    logic                 end_seen;
  } ending_t;

  pending_t  pending;
  decoding_t decoding;
  ending_t   ending;
  logic      next_memory;
  logic      run_take;
  logic      stop_pending_hit;
  logic      stop_decoding_hit;
  logic      end_finish;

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
    free = buffer_empty[next_memory] && !write_busy[next_memory];
    if (decoding.valid && (decoding.memory == next_memory)) begin
      free = 1'b0;
    end
    if (ending.valid && (ending.memory == next_memory)) begin
      free = 1'b0;
    end
    run_ready = !pending.valid && free;
  end

  assign run_take          = run_valid && run_ready;
  assign preload_start     = run_take;
  assign preload_tag       = run.tag;
  assign preload_memory    = next_memory;

  assign stop_pending_hit  = stop_valid && pending.valid && (stop_tag == pending.tag);
  assign stop_decoding_hit = stop_valid && decoding.valid && (stop_tag == decoding.tag);

  assign begin_valid = pending.valid && pending.loaded && lanes_idle && !decoding.valid;
  assign begin_cap = pending.cap;
  assign begin_no_early_stop = pending.no_early_stop;
  assign begin_memory = pending.memory;
  assign begin_stop = pending.stop || stop_pending_hit;
  assign stop_request = stop_decoding_hit;

  assign release_run = finish_valid && decoding.valid && !ending.valid;

  assign end_start = ending.valid && !ending.started && !write_busy[ending.memory];
  assign end_tag = ending.tag;
  assign end_memory = ending.memory;
  assign end_finish = ending.valid && ending.started && (ending.syn_seen || syn_done) &&
                      (ending.end_seen || end_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= '0;
      decoding    <= '0;
      ending      <= '0;
      next_memory <= 1'b0;
      norm        <= '0;
    end else begin

      // Waiting for the lanes
      if (run_take) begin
        pending.valid         <= 1'b1;
        pending.tag           <= run.tag;
        pending.cap           <= (run.cap == '0) ? IT_W'(1'b1) : IT_W'(run.cap);
        pending.memory        <= next_memory;
        pending.no_early_stop <= cfg_no_early_stop;
        pending.norm          <= cfg_norm;
        pending.stop          <= stop_valid && (stop_tag == run.tag);
        pending.loaded        <= 1'b0;
        pending.clocks        <= decoding.valid ? '0 : CLOCKS_W'(1'b1);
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
        if (!decoding.valid) begin
          pending.clocks <= count_up(pending.clocks);
        end
      end

      // At the lanes
      if (begin_valid) begin
        decoding.valid  <= 1'b1;
        decoding.tag    <= pending.tag;
        decoding.memory <= pending.memory;
        decoding.clocks <= count_up(pending.clocks);
        norm            <= pending.norm;
      end else if (release_run) begin
        decoding.valid <= 1'b0;
      end else if (decoding.valid) begin
        decoding.clocks <= count_up(decoding.clocks);
      end

      // End pass
      if (release_run) begin
        ending.valid     <= 1'b1;
        ending.tag       <= decoding.tag;
        ending.memory    <= decoding.memory;
        ending.iters     <= finish_iters;
        ending.converged <= finish_converged;
        ending.stopped   <= finish_stopped;
        ending.clocks    <= decoding.clocks;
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
        run_done.clocks    <= ending.clocks;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_valid && !run_ready) |=> (run_valid && $stable(
      run
  )))
  else $error("azr_ldpc_runs: run request changed before it was taken");

  a_memories_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decoding.valid && ending.valid) |-> (decoding.memory != ending.memory))
  else $error("azr_ldpc_runs: two runs on one posterior memory");

  a_pending_memory_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending.valid |-> !(decoding.valid && (decoding.memory == pending.memory)) &&
                        !(ending.valid && (ending.memory == pending.memory)))
  else $error("azr_ldpc_runs: preload into a memory in use");

  a_tags_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_take |-> !(decoding.valid && (decoding.tag == run.tag)) &&
                   !(ending.valid && (ending.tag == run.tag)))
  else $error("azr_ldpc_runs: second run of sector %0d accepted", run.tag);

  a_end_events_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (syn_done || end_done) |-> (ending.valid && ending.started))
  else $error("azr_ldpc_runs: end pass event without an end pass");

  a_stopped_is_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done_valid |-> (run_done.iters != '0))
  else $error("azr_ldpc_runs: run reported without an iteration");
`endif

endmodule
