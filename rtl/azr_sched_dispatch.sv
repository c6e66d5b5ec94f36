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
    // Stop times
    input  set_mask_t               stop_near,
    input  set_mask_t               stop_due,
    // Detector
    output logic                    job_valid,
    input  logic                    job_ready,
    output job_t                    job,
    input  logic                    job_done_valid,
    input  logic      [  TAG_W-1:0] job_done_tag,
    output logic                    cancel_valid,
    output logic      [  TAG_W-1:0] cancel_tag,
    // Table updates. A parked job offered again is loaded (job_oh) but not
    // counted as a new segment (job_count_oh).
    output set_mask_t               job_oh,
    output set_mask_t               job_count_oh,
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
  // Parked later-pass jobs
  // ==========================================================================

  // A later-pass job is offered only while its sector's earliest stop time
  // is more than a job away. An offered one whose sector comes near is
  // withdrawn and parked, and offered again before any other job of that
  // sector once the stop time has moved away, because the table has
  // already counted its segment.
  set_mask_t               park_q;
  set_mask_t               park_urgent_q;
  logic      [  SEG_W-1:0] park_seg_q    [SETS];
  logic      [ARRAY_W-1:0] park_smp_q    [SETS];
  set_mask_t               park_ready;
  set_mask_t               later_new;

  assign park_ready = park_q & ~withdraw & ~revoke & ~stop_near;
  assign later_new  = later_ready & ~park_q & ~stop_near;

  // ==========================================================================
  // Order
  // ==========================================================================

  // An urgent later pass, then first passes, then other later passes, each
  // oldest sector first
  set_mask_t later_go;
  set_mask_t urgent_ready;
  set_mask_t first_pick;
  set_mask_t later_pick;
  set_mask_t pick;
  logic      pick_urgent;
  logic      any_ready;

  assign later_go     = later_new | park_ready;
  assign urgent_ready = (later_new & urgent) | (park_ready & park_urgent_q);
  assign first_pick   = set_mask_t'(oldest_of(sel_mask_t'(first_ready), age));
  assign later_pick   = set_mask_t'(oldest_of(sel_mask_t'(later_go), age));
  assign any_ready    = |(later_go | first_ready);

  always_comb begin
    pick_urgent = 1'b0;
    if (|urgent_ready) begin
      pick        = set_mask_t'(oldest_of(sel_mask_t'(urgent_ready), age));
      pick_urgent = 1'b1;
    end else if (|first_ready) begin
      pick = first_pick;
    end else begin
      pick = later_pick;
    end
  end

  logic             job_valid_q;
  job_t             job_q;
  logic             job_urgent_q;
  logic [TAG_W-1:0] job_tag;
  logic [TAG_W-1:0] pick_tag;
  logic             job_take;
  logic             job_drop;
  logic             job_park;
  logic             job_load;
  logic             pick_parked;

  assign job_tag = TAG_W'(job_q.tag);
  assign pick_tag = TAG_W'(index_of(sel_mask_t'(pick)));
  assign job_take = job_valid_q && job_ready;
  assign job_load = (!job_valid_q || job_ready) && !hold && any_ready;
  assign pick_parked = |(pick & park_ready);
  assign job_oh = job_load ? pick : '0;
  assign job_count_oh = (job_load && !pick_parked) ? pick : '0;

  // The table shows a marker's victims one clock late, so their offered job
  // is withdrawn in the marker clock. Taken one clock later, it would read
  // an array the new sector writes and count as the new sector's job.
  assign job_drop = job_valid_q && !job_ready && (withdraw[job_tag] || revoke[job_tag]);
  assign job_park = job_valid_q && !job_ready && !job_drop && !job_q.first && stop_near[job_tag];

  // Payload of the picked entry, an AND-OR of the one-hot pick
  logic [ARRAY_W-1:0] pick_smp;
  logic [  SEG_W-1:0] pick_seg;
  logic               pick_ran;

  always_comb begin
    pick_smp = '0;
    pick_seg = '0;
    pick_ran = 1'b0;
    for (int i = 0; i < SETS; i++) begin
      logic parked;
      parked   = park_ready[i];
      pick_smp = pick_smp | ((parked ? park_smp_q[i] : entry_smp[i]) & {ARRAY_W{pick[i]}});
      pick_seg = pick_seg | ((parked ? park_seg_q[i] : entry_seg[i]) & {SEG_W{pick[i]}});
      pick_ran = pick_ran | ((parked || entry_ran[i]) & pick[i]);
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
      job_urgent_q        <= 1'b0;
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
        job_urgent_q  <= pick_urgent;
      end else if (job_ready || job_drop || job_park) begin
        job_valid_q <= 1'b0;
      end
      need_cancel_q       <= (need_cancel_q & ~cancel_oh) | new_cancel;
      cancel_valid_q      <= |cancel_ok;
      cancel_tag_q        <= TAG_W'(index_of(sel_mask_t'(cancel_oh)));
      cancel_late_valid_q <= cancel_valid_q;
      cancel_late_tag_q   <= cancel_tag_q;
    end
  end

  // Parked jobs, one per sector at most, dropped with their sector's pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q        <= '0;
      park_urgent_q <= '0;
      for (int i = 0; i < SETS; i++) begin
        park_seg_q[i] <= '0;
        park_smp_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (withdraw[i] || revoke[i] || (job_load && pick[i] && pick_parked)) begin
          park_q[i] <= 1'b0;
        end else if (job_park && (job_tag == TAG_W'(i))) begin
          park_q[i]        <= 1'b1;
          park_urgent_q[i] <= job_urgent_q;
          park_seg_q[i]    <= job_q.seg;
          park_smp_q[i]    <= ARRAY_W'(job_q.smp_sel);
        end
      end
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
      job_load |-> |(pick & (later_go | first_ready)))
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
  // or loses its set or array at a marker, and a later-pass job also when
  // its sector's stop time comes near.
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && !withdraw[job_tag] && !revoke[job_tag]
      && !(stop_near[job_tag] && !job.first) |=> job_valid && $stable(
      job
  ))
  else $error("azr_sched_dispatch: job changed while waiting");

  a_park_later_only :
  assert property (@(posedge clk) disable iff (!rst_n) (park_q & ~entry_ran) == '0)
  else $error("azr_sched_dispatch: parked job of a sector without an end pass");

  // Later-pass jobs in flight per sector, and the near flags of the clock
  // before, which the offer in this clock was loaded against
  set_mask_t           near_seen_q;
  logic      [SEG_W:0] later_live_q[SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_seen_q <= '0;
      for (int i = 0; i < SETS; i++) begin
        later_live_q[i] <= '0;
      end
    end else begin
      near_seen_q <= stop_near;
      for (int i = 0; i < SETS; i++) begin
        if (cancel_valid && (cancel_tag == TAG_W'(i))) begin
          later_live_q[i] <= '0;
        end else begin
          later_live_q[i] <= later_live_q[i]
              + (SEG_W + 1)'(job_take && !job_q.first && (job_tag == TAG_W'(i)))
              - (SEG_W + 1)'(job_done_live && (job_done_tag == TAG_W'(i))
              && (later_live_q[i] != '0));
        end
      end
    end
  end

  a_later_not_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.first |-> !near_seen_q[job_tag])
  else $error("azr_sched_dispatch: later-pass job offered within a job of its stop time");

  // First-pass jobs are not held back, so only later-pass jobs are bound to
  // have ended when their sector's stop takes effect.
  for (genvar i = 0; i < SETS; i++) begin : g_stop_checks
    a_no_later_job_at_stop :
    assert property (@(posedge clk) disable iff (!rst_n)
        stop_due[i] |-> (later_live_q[i] == (SEG_W + 1)'(job_done_live && (job_done_tag == TAG_W'(i))
        && (later_live_q[i] != '0))) && !(job_valid && !job.first && (job_tag == TAG_W'(i))))
    else $error("azr_sched_dispatch: later-pass job of sector %0d running at its stop", i);
  end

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
