// ============================================================================
// azr_sched_dispatch.sv : detector job order, cancels and job reports
// ============================================================================

module azr_sched_dispatch
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  type job_t   = azr_job_t,
    parameter  int  ARRAYS  = SAMPLE_ARRAYS,
    parameter  int  SETS    = RESULT_SETS,
    localparam int  ARRAY_W = $clog2(ARRAYS),
    localparam int  TAG_W   = $clog2(SETS),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    hold,
    // Ready jobs and their payloads per table entry
    input  set_mask_t               later_ready,
    input  set_mask_t               first_ready,
    input  set_mask_t               urgent,
    input  set_mask_t               withdraw,
    input  set_mask_t [   SETS-1:0] older,
    input  logic      [ARRAY_W-1:0] entry_smp     [SETS],
    input  logic      [  SEG_W-1:0] entry_seg     [SETS],
    input  set_mask_t               entry_ran,
    input  set_mask_t               new_cancel,
    input  set_mask_t               revoke,
    // Detector
    output logic                    job_valid,
    input  logic                    job_ready,
    output job_t                    job,
    input  logic                    job_done_valid,
    input  logic      [  TAG_W-1:0] job_done_tag,
    output logic                    cancel_valid,
    output logic      [  TAG_W-1:0] cancel_tag,
    // Table updates
    output set_mask_t               job_oh,
    output set_mask_t               job_start,
    output set_mask_t               job_offered,
    output logic                    job_done_live,
    output set_mask_t               cancel_pending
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

  // ==========================================================================
  // Order
  // ==========================================================================

  // An urgent later pass, then first passes, then other later passes, each
  // oldest sector first
  set_mask_t urgent_ready;
  set_mask_t first_pick;
  set_mask_t later_pick;
  set_mask_t pick;
  logic      any_ready;

  assign urgent_ready = later_ready & urgent;
  assign first_pick   = set_mask_t'(oldest_of(sel_mask_t'(first_ready), age));
  assign later_pick   = set_mask_t'(oldest_of(sel_mask_t'(later_ready), age));
  assign any_ready    = |(later_ready | first_ready);

  always_comb begin
    if (|urgent_ready) begin
      pick = set_mask_t'(oldest_of(sel_mask_t'(urgent_ready), age));
    end else if (|first_ready) begin
      pick = first_pick;
    end else begin
      pick = later_pick;
    end
  end

  logic             job_valid_q;
  job_t             job_q;
  logic [TAG_W-1:0] job_tag;
  logic [TAG_W-1:0] pick_tag;
  logic             job_take;
  logic             job_drop;
  logic             job_load;

  assign job_tag  = TAG_W'(job_q.tag);
  assign pick_tag = TAG_W'(index_of(sel_mask_t'(pick)));
  assign job_take = job_valid_q && job_ready;
  assign job_load = (!job_valid_q || job_ready) && !hold && any_ready;
  assign job_oh   = job_load ? pick : '0;

  // The table shows a marker's victims one clock late, so their offered job
  // is withdrawn in the marker clock. Taken one clock later, it would read
  // an array the new sector writes and count as the new sector's job.
  assign job_drop = job_valid_q && !job_ready && (withdraw[job_tag] || revoke[job_tag]);

  // Payload of the picked entry, an AND-OR of the one-hot pick
  logic [ARRAY_W-1:0] pick_smp;
  logic [  SEG_W-1:0] pick_seg;
  logic               pick_ran;

  always_comb begin
    pick_smp = '0;
    pick_seg = '0;
    pick_ran = 1'b0;
    for (int i = 0; i < SETS; i++) begin
      pick_smp = pick_smp | (entry_smp[i] & {ARRAY_W{pick[i]}});
      pick_seg = pick_seg | (entry_seg[i] & {SEG_W{pick[i]}});
      pick_ran = pick_ran | (entry_ran[i] & pick[i]);
    end
  end

  always_comb begin
    job_start   = '0;
    job_offered = '0;
    if (job_take) begin
      job_start[job_tag] = 1'b1;
    end
    if (job_valid_q) begin
      job_offered[job_tag] = 1'b1;
    end
  end

  // ==========================================================================
  // Cancel
  // ==========================================================================

  // A cancel waits while the job register still offers a job of the sector,
  // so that the job is cancelled after it has been taken.
  set_mask_t             need_cancel_q;
  set_mask_t             cancel_ok;
  set_mask_t             cancel_oh;
  logic                  cancel_valid_q;
  logic      [TAG_W-1:0] cancel_tag_q;
  logic                  cancel_late_valid_q;
  logic      [TAG_W-1:0] cancel_late_tag_q;

  always_comb begin
    cancel_ok = need_cancel_q;
    if (job_valid_q) begin
      cancel_ok[job_tag] = 1'b0;
    end
  end

  assign cancel_oh = set_mask_t'(lowest_of(sel_mask_t'(cancel_ok)));

  // A job done of a cancelled sector can still arrive until the cancel has
  // been seen, so it is dropped for two clocks after the cancel pulse.
  assign job_done_live = job_done_valid && !need_cancel_q[job_done_tag]
      && !(cancel_valid_q && (cancel_tag_q == job_done_tag))
      && !(cancel_late_valid_q && (cancel_late_tag_q == job_done_tag));

  assign cancel_pending = need_cancel_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q         <= 1'b0;
      job_q               <= '0;
      need_cancel_q       <= '0;
      cancel_valid_q      <= 1'b0;
      cancel_tag_q        <= '0;
      cancel_late_valid_q <= 1'b0;
      cancel_late_tag_q   <= '0;
    end else begin
      if (job_load) begin
        job_valid_q   <= 1'b1;
        job_q.tag     <= ($bits(job_q.tag))'(pick_tag);
        job_q.smp_sel <= ($bits(job_q.smp_sel))'(pick_smp);
        job_q.seg     <= pick_seg;
        job_q.first   <= !pick_ran;
      end else if (job_ready || job_drop) begin
        job_valid_q <= 1'b0;
      end
      need_cancel_q       <= (need_cancel_q & ~cancel_oh) | new_cancel;
      cancel_valid_q      <= |cancel_ok;
      cancel_tag_q        <= TAG_W'(index_of(sel_mask_t'(cancel_oh)));
      cancel_late_valid_q <= cancel_valid_q;
      cancel_late_tag_q   <= cancel_tag_q;
    end
  end

  assign job_valid    = job_valid_q;
  assign job          = job_q;
  assign cancel_valid = cancel_valid_q;
  assign cancel_tag   = cancel_tag_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_no_cancel_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cancel_valid)
  else $error("azr_sched_dispatch: cancel offered in reset");

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) job_load |-> $onehot(pick))
  else $error("azr_sched_dispatch: job pick is not one-hot");

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_load |-> |(pick & (later_ready | first_ready)))
  else $error("azr_sched_dispatch: job picked for a sector with no job ready");

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_load && |urgent_ready |-> |(pick & urgent_ready))
  else $error("azr_sched_dispatch: urgent later pass not dispatched first");

  a_first_before_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_load && !(|urgent_ready) && |first_ready |-> |(pick & first_ready))
  else $error("azr_sched_dispatch: later pass dispatched before a ready first-pass job");

  a_urgent_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(urgent))
  else $error("azr_sched_dispatch: more than one urgent later pass");

  // An offered job may be withdrawn only when its sector has been stopped
  // or loses its set or array at a marker.
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && !withdraw[job_tag] && !revoke[job_tag] |=> job_valid && $stable(
      job
  ))
  else $error("azr_sched_dispatch: job changed while waiting");

  a_job_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> int'(job.tag) < SETS)
  else $error("azr_sched_dispatch: job of a tag out of range");

  a_job_done_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_done_valid |-> int'(job_done_tag) < SETS)
  else $error("azr_sched_dispatch: job done of a tag out of range");

  a_cancel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> int'(cancel_tag) < SETS)
  else $error("azr_sched_dispatch: cancel of a tag out of range");
  // verilator coverage_on
`endif

endmodule
