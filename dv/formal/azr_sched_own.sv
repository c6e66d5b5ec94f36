// ============================================================================
// azr_sched_own.sv : array and result set ownership checker
// ============================================================================

module azr_sched_own
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int ARRAYS  = SAMPLE_ARRAYS,
    parameter  int SETS    = RESULT_SETS,
    localparam int ARRAY_W = $clog2(ARRAYS),
    localparam int TAG_W   = $clog2(SETS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input sect_t                            entry           [SETS],
    input logic                             rx_valid,
    input logic     [  TAG_W-1:0]           rx_tag,
    input logic     [ARRAY_W-1:0]           smp_sel,
    input logic     [   SETS-1:0]           job_oh,
    input logic                             job_valid,
    input logic                             job_take,
    input azr_job_t                         job,
    input logic     [   SETS-1:0]           cancel_pending,
    input logic     [   SETS-1:0]           run_load_oh,
    input logic     [   SETS-1:0]           orphan,
    input logic                             run_valid,
    input logic                             run_take,
    input azr_run_t                         run,
    // Markers and result sets
    input logic                             marker,
    input logic                             untracked,
    input logic     [   SETS-1:0][SETS-1:0] older,
    input logic     [   SETS-1:0]           new_oh,
    input logic     [   SETS-1:0]           victim_oh,
    input logic     [   SETS-1:0]           overflow_oh,
    input logic     [   SETS-1:0]           buf_full_oh,
    input logic     [   SETS-1:0]           trunc_oh,
    input logic     [   SETS-1:0]           decoding,
    input logic     [   SETS-1:0]           first_open,
    input logic     [   SETS-1:0]           presented,
    input logic                             status_push_due,
    input logic                             abandon_valid,
    input logic     [  TAG_W-1:0]           abandon_tag,
    input logic                             abandon_wait,
    input logic                             abandon_due,
    input logic     [  TAG_W-1:0]           abandon_wait_tag
);

  // ==========================================================================
  // Owners of the job and run offered
  // ==========================================================================

  // A job or run belongs to the sector that held its set when it was loaded.
  logic [SEQ_W-1:0] job_seq_q;
  logic [SEQ_W-1:0] run_seq_q;
  logic [SEQ_W-1:0] job_seq;
  logic [SEQ_W-1:0] run_seq;

  always_comb begin
    job_seq = '0;
    run_seq = '0;
    for (int i = 0; i < SETS; i++) begin
      if (job_oh[i]) begin
        job_seq = job_seq | entry[i].seq;
      end
      if (run_load_oh[i]) begin
        run_seq = run_seq | entry[i].seq;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_seq_q <= '0;
      run_seq_q <= '0;
    end else begin
      if (job_oh != '0) begin
        job_seq_q <= job_seq;
      end
      if (run_load_oh != '0) begin
        run_seq_q <= run_seq;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_exclusive;
  logic p_rx_owner;
  logic p_job_owner;
  logic p_job_offer;
  logic p_job_cancelled;
  logic p_run_owner;
  logic p_run_orphan;
  logic p_offers;
  logic p_orphan_quiet;
  logic p_victim;
  logic p_victim_status;
  logic p_abandon;
  logic p_overflow;

  // No sample array is held by two sectors, and each held array exists
  always_comb begin
    p_exclusive = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      if (entry[i].has_smp && (int'(entry[i].smp) >= ARRAYS)) begin
        p_exclusive = 1'b0;
      end
      for (int j = i + 1; j < SETS; j++) begin
        if (entry[i].has_smp && entry[j].has_smp && (entry[i].smp == entry[j].smp)) begin
          p_exclusive = 1'b0;
        end
      end
    end
  end

  // The array the intake writes belongs to the sector being received
  assign p_rx_owner = !rx_valid || ((int'(rx_tag) < SETS) && entry[rx_tag].has_smp
      && (ARRAY_W'(entry[rx_tag].smp) == smp_sel));

  // A job starts only on the set and array of the sector it was loaded for
  assign p_job_owner = !job_take || ((int'(job.tag) < SETS) && (entry[job.tag].seq == job_seq_q)
      && (entry[job.tag].state == SECT_PASS) && entry[job.tag].has_smp
      && (entry[job.tag].smp == job.smp_sel));

  // Lemma for the induction: the job offered belongs to the sector that
  // holds its set in its pass, with the same array.
  assign p_job_offer = !job_valid || ((int'(job.tag) < SETS) && (entry[job.tag].seq == job_seq_q)
      && (entry[job.tag].state == SECT_PASS) && entry[job.tag].has_smp
      && (entry[job.tag].smp == job.smp_sel));

  // A job that starts for a sector no longer holding its set or array has a
  // cancel of its set pending, so its completion is dropped.
  assign p_job_cancelled = p_job_owner || ((int'(job.tag) < SETS) && cancel_pending[job.tag]);

  // A run starts only on the set of the sector it was loaded for
  assign p_run_owner = !run_take || ((int'(run.tag) < SETS) && (entry[run.tag].seq == run_seq_q)
      && (entry[run.tag].state == SECT_RUN));

  // A run that starts for a sector no longer holding its set is an orphan,
  // which the run unit stops and whose report it drops.
  assign p_run_orphan = p_run_owner || ((int'(run.tag) < SETS) && orphan[run.tag]);

  // Lemma for the induction: the job and run offered belong to their set's
  // sector, or a cancel or stop of the set is on its way.
  assign p_offers = (!job_valid || ((int'(job.tag) < SETS) && (cancel_pending[job.tag]
      || ((entry[job.tag].seq == job_seq_q) && (entry[job.tag].state == SECT_PASS)
      && entry[job.tag].has_smp && (entry[job.tag].smp == job.smp_sel)))))
      && (!run_valid || ((int'(run.tag) < SETS) && (orphan[run.tag]
      || ((entry[run.tag].seq == run_seq_q) && (entry[run.tag].state == SECT_RUN)))));

  // The set of an orphan run is not used by its new sector: no job of the
  // set is offered or has started, and the sector has no run of its own.
  always_comb begin
    p_orphan_quiet = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      if (orphan[i] && ((entry[i].jobs_issued != '0) || (entry[i].jobs_started != '0)
          || entry[i].ran || (entry[i].state == SECT_WAIT_RUN) || (entry[i].state == SECT_RUN)
          || (entry[i].state == SECT_DECIDE) || (job_valid && (int'(job.tag) == i))
          || run_load_oh[i])) begin
        p_orphan_quiet = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Result sets at markers
  // ==========================================================================

  // The overrun victim holds its set, has not been presented, and no older
  // holder has been presented either.
  always_comb begin
    p_victim = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      if (marker && victim_oh[i]) begin
        if ((entry[i].state == SECT_FREE) || presented[i]) begin
          p_victim = 1'b0;
        end
        for (int j = 0; j < SETS; j++) begin
          if ((j != i) && (entry[j].state != SECT_FREE) && !presented[j] && older[j][i]) begin
            p_victim = 1'b0;
          end
        end
      end
      // With every holder presented, the new sector is the victim.
      if (marker && untracked && ((entry[i].state == SECT_FREE) || !presented[i])) begin
        p_victim = 1'b0;
      end
    end
  end

  // A victim leaves through the status queue exactly when it was not handed
  // off, and the new sector that is its own victim does as well.
  logic victim_out;

  always_comb begin
    victim_out = 1'b0;
    for (int i = 0; i < SETS; i++) begin
      if (victim_oh[i] && (entry[i].state == SECT_OUTPUT)) begin
        victim_out = 1'b1;
      end
    end
  end

  assign p_victim_status = !marker || (status_push_due == ((|victim_oh && !victim_out) || untracked));

  // A set that a marker takes from a handed-off sector is abandoned in the
  // next clock, or once the outer decoder takes the sector from the
  // hand-off register.
  logic [SETS-1:0] handover_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handover_q <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        handover_q[i] <= marker && victim_oh[i] && (entry[i].state == SECT_OUTPUT);
      end
    end
  end

  always_comb begin
    p_abandon = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      if (handover_q[i] && !(abandon_valid && (int'(abandon_tag) == i))
          && !((abandon_wait || abandon_due) && (int'(abandon_wait_tag) == i))) begin
        p_abandon = 1'b0;
      end
    end
    // Lemma for the induction: a waiting abandon names a set in range.
    if ((abandon_valid && !(int'(abandon_tag) < SETS)) || ((abandon_wait || abandon_due)
        && !(int'(abandon_wait_tag) < SETS)) || (abandon_wait && abandon_due)) begin
      p_abandon = 1'b0;
    end
  end

  // A marker that takes the last free set retires one sector that is still
  // decoding past its first run, neither truncated nor the buffer-full
  // victim, and the oldest such sector.
  always_comb begin
    p_overflow = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      if (overflow_oh[i]) begin
        if (!marker || !decoding[i] || first_open[i] || trunc_oh[i] || buf_full_oh[i] || new_oh[i]) begin
          p_overflow = 1'b0;
        end
        for (int j = 0; j < SETS; j++) begin
          if ((j != i) && decoding[j] && !first_open[j] && !trunc_oh[j] && older[j][i]) begin
            p_overflow = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef AZR_OWN_SETS
      a_victim : assert (p_victim);
      a_victim_status : assert (p_victim_status);
      a_abandon : assert (p_abandon);
      a_overflow : assert (p_overflow);
`endif
`ifdef AZR_OWN_EXCLUSIVE
      a_exclusive : assert (p_exclusive);
      a_rx_owner : assert (p_rx_owner);
`endif
`ifdef AZR_OWN_JOBS
      a_job_owner : assert (p_job_owner);
      a_job_offer : assert (p_job_offer);
`endif
`ifdef AZR_OWN_RUNS
      a_run_owner : assert (p_run_owner);
`endif
`ifdef AZR_OWN_CANCEL
      a_job_cancelled : assert (p_job_cancelled);
      a_run_orphan : assert (p_run_orphan);
      a_offers : assert (p_offers);
`endif
`ifdef AZR_OWN_QUIET
      a_orphan_quiet : assert (p_orphan_quiet);
`endif
    end
  end
`else
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) p_exclusive)
  else $error("azr_sched_own: sample array held by two sectors");

  a_rx_owner :
  assert property (@(posedge clk) disable iff (!rst_n) p_rx_owner)
  else $error("azr_sched_own: intake writes an array its sector does not hold");

  a_job_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) p_job_cancelled)
  else
    $error("azr_sched_own: job of set %0d started for another sector, no cancel pending", job.tag);

  a_offers :
  assert property (@(posedge clk) disable iff (!rst_n) p_offers)
  else $error("azr_sched_own: job or run offered for a sector that no longer holds its set");

  a_run_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) p_run_orphan)
  else $error("azr_sched_own: run of set %0d started for another sector, not an orphan", run.tag);

  a_orphan_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) p_orphan_quiet)
  else $error("azr_sched_own: set with an orphan run used by its new sector");

  a_victim :
  assert property (@(posedge clk) disable iff (!rst_n) p_victim)
  else $error("azr_sched_own: overrun victim is not the oldest holder not presented");

  a_victim_status :
  assert property (@(posedge clk) disable iff (!rst_n) p_victim_status)
  else $error("azr_sched_own: overrun victim's status frame not due exactly once");

  a_abandon :
  assert property (@(posedge clk) disable iff (!rst_n) p_abandon)
  else $error("azr_sched_own: set of a handed-off victim reused without an abandon");

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) p_overflow)
  else $error("azr_sched_own: last-set marker retired a sector other than the oldest decoding");

  a_job_owner :
  assert property (@(posedge clk) disable iff (!rst_n) p_job_owner)
  else $error("azr_sched_own: job of set %0d started for another sector", job.tag);

  a_job_offer :
  assert property (@(posedge clk) disable iff (!rst_n) p_job_offer)
  else $error("azr_sched_own: job of set %0d offered for another sector", job.tag);

  // Runs that start for a sector no longer holding their set, as the run of
  // an overrun victim may, are counted here and not failed.
  c_run_other :
  cover property (@(posedge clk) disable iff (!rst_n) !p_run_owner);
`endif

endmodule

bind azr_sched azr_sched_own #(
    .ARRAYS(ARRAYS),
    .SETS  (SETS)
) u_own (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry           (sect_q),
    .rx_valid        (rx_valid_q),
    .rx_tag          (rx_tag_q),
    .smp_sel         (smp_sel_q),
    .job_oh          (job_oh),
    .job_valid       (job_valid),
    .job_take        (job_valid && job_ready),
    .job             (job),
    .cancel_pending  (cancel_pending),
    .run_load_oh     (run_load_oh),
    .orphan          (u_run.orphan_q),
    .run_valid       (run_valid),
    .run_take        (run_valid && run_ready),
    .run             (run),
    .marker          (marker),
    .untracked       (untracked),
    .older           (older_q),
    .new_oh          (new_oh),
    .victim_oh       (victim_oh),
    .overflow_oh     (overflow_oh),
    .buf_full_oh     (buf_full_oh),
    .trunc_oh        (trunc_oh),
    .decoding        (decoding),
    .first_open      (first_open),
    .presented       (presented_mask),
    .status_push_due (status_push_due),
    .abandon_valid   (abandon_valid),
    .abandon_tag     (abandon_tag),
    .abandon_wait    (u_handoff.abandon_wait_q),
    .abandon_due     (u_handoff.abandon_due_q),
    .abandon_wait_tag(u_handoff.abandon_wait_tag_q)
);
