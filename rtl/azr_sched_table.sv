// ============================================================================
// azr_sched_table.sv : sector table entries, ages and the iteration decision
// ============================================================================

module azr_sched_table
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  type evt_t      = azr_intake_evt_t,
    parameter  type job_done_t = azr_job_done_t,
    parameter  type run_done_t = azr_run_done_t,
    parameter  int  ARRAYS     = SAMPLE_ARRAYS,
    parameter  int  SETS       = RESULT_SETS,
    parameter  int  SECTOR_LEN = SECTOR_CLOCKS,
    localparam int  ARRAY_W    = $clog2(ARRAYS),
    localparam int  TAG_W      = $clog2(SETS),
    localparam int  WORDS      = SECTOR_LEN / WORD_CLOCKS,
    localparam int  WORDS_W    = $clog2(WORDS + 1),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Global iteration limit only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                cfg,
    // Erased samples of the sector being received only
    input  evt_t                    evt,
    /* verilator lint_on UNUSEDSIGNAL */
    // Marker decisions
    input  logic                    marker,
    input  logic                    untracked,
    input  set_mask_t               new_oh,
    input  logic      [  TAG_W-1:0] new_tag,
    input  logic      [ARRAY_W-1:0] new_array,
    input  logic      [  SEQ_W-1:0] seq_next,
    input  logic                    lms_valid,
    input  logic      [  SEQ_W-1:0] lms_source,
    input  set_mask_t               trunc_oh,
    input  set_mask_t               victim_oh,
    input  set_mask_t               buf_full_oh,
    input  set_mask_t               overflow_oh,
    // Sector being received and frames sent
    input  logic                    rx_valid,
    input  logic      [  TAG_W-1:0] rx_tag,
    input  logic      [WORDS_W-1:0] rx_words,
    input  logic                    set_free_valid,
    input  logic      [  TAG_W-1:0] set_free_tag,
    input  logic                    present_valid,
    input  logic      [  TAG_W-1:0] present_tag,
    // Stop times and the buffer rule
    input  set_mask_t               stop_due,
    input  logic                    rx_pass_ok,
    // Detector jobs
    input  set_mask_t               job_oh,
    input  set_mask_t               job_start,
    input  set_mask_t               job_offered,
    input  set_mask_t               cancel_pending,
    input  logic                    job_done_take,
    // Only the tag and segment of a report are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_done_t               job_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // LDPC runs
    input  set_mask_t               run_load_oh,
    input  set_mask_t               run_take_oh,
    input  logic                    run_take_behind,
    input  logic                    run_done_valid,
    // Only the tag, iterations and outcome of a report are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_done_t               run_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  set_mask_t               run_done_oh,
    input  set_mask_t               orphan,
    input  logic                    credit_ok,
    // Hand-off
    input  set_mask_t               handoff_take_oh,
    // Table and entry classes
    output sect_t                   entry          [SETS],
    output set_mask_t [   SETS-1:0] older,
    output set_mask_t               free_mask,
    output set_mask_t               pending_mask,
    output set_mask_t               output_mask,
    output set_mask_t               presented_mask,
    output set_mask_t               holder_mask,
    output set_mask_t               ran_mask,
    output logic      [ ARRAYS-1:0] array_taken,
    output logic      [ARRAY_W-1:0] entry_smp      [SETS],
    output logic      [  SEG_W-1:0] entry_seg      [SETS],
    output logic      [  SEQ_W-1:0] entry_seq      [SETS],
    output set_mask_t               first_ready,
    output set_mask_t               later_ready,
    output set_mask_t               urgent,
    output set_mask_t               withdraw,
    output set_mask_t               first_wait,
    output set_mask_t               later_wait,
    output set_mask_t               in_run,
    output set_mask_t               stopping,
    output set_mask_t               first_open,
    output set_mask_t               candidate,
    output set_mask_t               decoding,
    output set_mask_t               new_cancel
);

  localparam int SHORT_WORDS = WORDS / SEGMENTS;
  localparam int LONG_WORDS = SHORT_WORDS + 1;
  localparam int SHORT_SEGMENTS = SEGMENTS - WORDS % SEGMENTS;
  localparam int ACQ_WORDS = (ACQ_LEN + WORD_POS - 1) / WORD_POS;
  localparam logic [SEG_W:0] JOBS_ALL = (SEG_W + 1)'(SEGMENTS);

  typedef logic [SEGMENTS-1:0][WORDS_W-1:0] seg_table_t;

  sect_t                 sect_q        [SETS];
  sect_t                 sect_d        [SETS];
  set_mask_t [ SETS-1:0] older_q;
  set_mask_t [ SETS-1:0] older_d;
  logic      [TAG_W-1:0] job_done_tag;
  logic      [TAG_W-1:0] run_done_tag;
  logic                  run_done_take;

  assign job_done_tag  = TAG_W'(job_done.tag);
  assign run_done_tag  = TAG_W'(run_done.tag);
  assign run_done_take = |run_done_oh;

  // ==========================================================================
  // Selection and segment readiness
  // ==========================================================================

  // Age order widened to the tag range
  sel_age_t age;

  always_comb begin
    age = '0;
    for (int i = 0; i < SETS; i++) begin
      age[i] = sel_mask_t'(older_q[i]);
    end
  end

  // Words that must be stored before a segment's first-pass job can start:
  // the segment and 32 positions after it, or the whole sector for the last.
  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic seg_table_t seg_ready_table();
    seg_table_t table_words;
    int end_words;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (seg < SHORT_SEGMENTS) begin
        end_words = SHORT_WORDS * (seg + 1);
      end else begin
        end_words = SHORT_WORDS * SHORT_SEGMENTS + LONG_WORDS * (seg - SHORT_SEGMENTS + 1);
      end
      if (seg == SEGMENTS - 1) begin
        table_words[seg] = WORDS_W'(WORDS);
      end else begin
        table_words[seg] = WORDS_W'(end_words + ACQ_WORDS);
      end
    end
    return table_words;
  endfunction
  // verilator coverage_on

  localparam seg_table_t SEG_READY_WORDS = seg_ready_table();

  // ==========================================================================
  // Entry classes
  // ==========================================================================

  set_mask_t later_in_pass;
  set_mask_t loop_oldest;
  logic      arrays_full;
  set_mask_t halted;
  set_mask_t present_now;

  // A stopped sector and one retired by a marker that took the last free
  // set wind down alike.
  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      halted[i] = sect_q[i].stopped || sect_q[i].overflow;
      present_now[i] = present_valid && (present_tag == TAG_W'(i))
          && (sect_q[i].state == SECT_OUTPUT);
    end
  end

  always_comb begin
    array_taken = '0;
    for (int i = 0; i < SETS; i++) begin
      logic rx_here;
      logic in_pass;
      logic active;
      rx_here = rx_valid && (rx_tag == TAG_W'(i));
      active = (sect_q[i].state == SECT_PASS) || (sect_q[i].state == SECT_WAIT_RUN)
          || (sect_q[i].state == SECT_RUN);
      // The run of an overrun victim can still write Le_ldpc and data of the
      // set, so the new sector's jobs wait until that run has reported. Its
      // samples go to its own array meanwhile.
      in_pass = (sect_q[i].state == SECT_PASS) && (sect_q[i].jobs_issued < JOBS_ALL)
          && !cancel_pending[i] && !halted[i] && !orphan[i];
      free_mask[i] = (sect_q[i].state == SECT_FREE);
      pending_mask[i] = (sect_q[i].state != SECT_FREE) && (sect_q[i].state != SECT_OUTPUT);
      output_mask[i] = (sect_q[i].state == SECT_OUTPUT);
      presented_mask[i] = sect_q[i].presented || present_now[i];
      holder_mask[i] = sect_q[i].has_smp;
      ran_mask[i] = sect_q[i].ran;
      // A stop due in this clock already holds back the run, so no run
      // is offered in the clock the stop takes effect.
      first_wait[i] = (sect_q[i].state == SECT_WAIT_RUN) && !sect_q[i].ran && !halted[i]
          && !stop_due[i];
      later_wait[i] = (sect_q[i].state == SECT_WAIT_RUN) && sect_q[i].ran && !halted[i]
          && !stop_due[i];
      first_ready[i] = in_pass && !sect_q[i].ran
          && (!rx_here || (rx_words >= SEG_READY_WORDS[sect_q[i].jobs_issued[SEG_W-1:0]]));
      later_in_pass[i] = in_pass && sect_q[i].ran;
      first_open[i] = active && !sect_q[i].ran && !sect_q[i].truncated;
      candidate[i] = first_open[i] || ((sect_q[i].state == SECT_RETIRED) && sect_q[i].converged
          && (sect_q[i].gi == 4'd1));
      decoding[i] = (active || (sect_q[i].state == SECT_DECIDE)) && !halted[i]
          && !sect_q[i].buf_full;
      withdraw[i] = halted[i] || sect_q[i].buf_full || cancel_pending[i]
          || (sect_q[i].state != SECT_PASS);
      entry_smp[i] = ARRAY_W'(sect_q[i].smp);
      entry_seg[i] = sect_q[i].jobs_issued[SEG_W-1:0];
      entry_seq[i] = sect_q[i].seq;
      if (sect_q[i].has_smp) begin
        array_taken[ARRAY_W'(sect_q[i].smp)] = 1'b1;
      end
    end
  end

  assign arrays_full = &array_taken;
  assign loop_oldest = set_mask_t'(oldest_of(sel_mask_t'(holder_mask), age));

  // Buffer rule: with every array taken, the oldest holder is the only one
  // that can lose its array within a pass. Its later pass begins only while
  // it can end before the sector being received can end, and goes ahead of
  // first passes from then on.
  set_mask_t at_risk;
  set_mask_t begun;
  set_mask_t held_back;

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      begun[i] = (sect_q[i].jobs_issued != '0);
    end
  end

  assign at_risk     = later_in_pass & loop_oldest & {SETS{arrays_full}};
  assign held_back   = at_risk & ~begun & {SETS{!rx_pass_ok}};
  assign urgent      = at_risk & ~held_back;
  assign later_ready = later_in_pass & ~held_back;

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      in_run[i]   = (sect_q[i].state == SECT_RUN);
      stopping[i] = halted[i] || sect_q[i].buf_full;
    end
  end

  // A buffer-full victim has no job in flight. Its cancel only covers a
  // break of the buffer rule, which an assertion reports. A first pass cut
  // by a stop or a last-set marker is cancelled once its started jobs have
  // reported, which finds no job left and tells azr_lms that the pass gives
  // no update.
  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      logic cut_first;
      cut_first = halted[i] && (sect_q[i].state == SECT_PASS) && !sect_q[i].ran
          && (sect_q[i].gi == '0) && (sect_q[i].jobs_done == sect_q[i].jobs_started)
          && !job_offered[i] && !job_start[i];
      new_cancel[i] = ((trunc_oh[i] || victim_oh[i] || buf_full_oh[i])
          && (sect_q[i].state == SECT_PASS)) || cut_first;
    end
  end

  // ==========================================================================
  // Decision on another global iteration
  // ==========================================================================

  // The credit pool is read DECIDE_LAT clocks after the run, once the
  // run's own charge has been taken off.
  logic [DECIDE_LAT-1:0] decide_pipe_q;
  logic [     TAG_W-1:0] decide_tag_q  [DECIDE_LAT];
  logic                  decide_now;
  logic [     TAG_W-1:0] decide_tag;
  logic [           3:0] gi_limit_eff;

  assign decide_now = decide_pipe_q[DECIDE_LAT-1];
  assign decide_tag = decide_tag_q[DECIDE_LAT-1];
  assign gi_limit_eff = (cfg.gi_limit == '0) ? 4'd1
      : ((cfg.gi_limit > 4'(GI_MAX)) ? 4'(GI_MAX) : cfg.gi_limit);

  // ==========================================================================
  // Clock stamps
  // ==========================================================================

  // now_q is the clock whose edge comes next, 1 at the first edge out of
  // reset. A retirement decided DECIDE_LAT clocks after run_done is stamped
  // with the clock of run_done, which decided_q holds.
  localparam logic [STAMP_W-1:0] FIRST_CLOCK = STAMP_W'(1);

  logic [STAMP_W-1:0] now_q;
  logic [STAMP_W-1:0] decided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q     <= FIRST_CLOCK;
      decided_q <= FIRST_CLOCK - STAMP_W'(DECIDE_LAT);
    end else begin
      now_q     <= now_q + 1'b1;
      decided_q <= decided_q + 1'b1;
    end
  end

  // ==========================================================================
  // Entry update
  // ==========================================================================

  function automatic sect_t retire(sect_t current, azr_reason_e reason, logic [STAMP_W-1:0] clock);
    sect_t result;
    result               = current;
    result.state         = SECT_RETIRED;
    result.reason        = reason;
    result.has_smp       = 1'b0;
    // A marker that retires the sector by the last-set or the sample-array
    // rule stamps the retirement in its own clock, which the sector keeps
    // while it winds down.
    result.stamps.retire = (current.overflow || current.buf_full) ? current.stamps.retire : clock;
    return result;
  endfunction

  // Reason of a sector that winds down after a stop or a last-set marker
  function automatic azr_reason_e halt_reason(logic stopped);
    return stopped ? RSN_LATENCY : RSN_BUF_FULL;
  endfunction

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      logic [2:0] last_gi;
      logic       drained;
      sect_d[i] = sect_q[i];
      last_gi = 3'(sect_q[i].gi - 1'b1);
      drained = (sect_q[i].jobs_done == sect_q[i].jobs_started) && !job_offered[i] && !job_start[i];

      // Frames sent
      if (set_free_valid && (set_free_tag == TAG_W'(i)) && (sect_q[i].state == SECT_OUTPUT)) begin
        sect_d[i].state = SECT_FREE;
      end

      // Stop time reached
      if (stop_due[i] && decoding[i]) begin
        sect_d[i].stopped     = 1'b1;
        sect_d[i].stamps.stop = now_q;
      end

      // Status beat presented
      if (present_now[i]) begin
        sect_d[i].presented = 1'b1;
      end

      // Detector pass
      if (job_oh[i]) begin
        sect_d[i].jobs_issued = sect_q[i].jobs_issued + 1'b1;
      end
      if (job_start[i]) begin
        sect_d[i].jobs_started = sect_q[i].jobs_started + 1'b1;
      end
      if (job_done_take && (job_done_tag == TAG_W'(i))) begin
        sect_d[i].jobs_done = sect_q[i].jobs_done + 1'b1;
        sect_d[i].seg_done[job_done.seg] = 1'b1;
        if (sect_d[i].jobs_done == JOBS_ALL) begin
          sect_d[i].state    = SECT_WAIT_RUN;
          sect_d[i].gi       = sect_q[i].gi + 1'b1;
          sect_d[i].seg_mask = '1;
        end
      end

      // Stopped sector: started jobs drain, the cut pass is reported by its
      // completed segments, and work that has not started is dropped.
      if (halted[i] && (sect_q[i].state == SECT_PASS) && drained) begin
        sect_d[i] = retire(sect_d[i], halt_reason(sect_q[i].stopped), now_q);
        if (sect_q[i].jobs_started != '0) begin
          sect_d[i].gi       = sect_q[i].gi + 1'b1;
          sect_d[i].seg_mask = sect_q[i].seg_done;
        end
      end
      if (halted[i] && (sect_q[i].state == SECT_WAIT_RUN)) begin
        sect_d[i] = retire(sect_d[i], halt_reason(sect_q[i].stopped), now_q);
      end

      // LDPC run
      if (run_load_oh[i]) begin
        sect_d[i].state = SECT_RUN;
      end
      if (run_take_oh[i]) begin
        sect_d[i].behind = run_take_behind;
      end else if (run_done_valid && (run_done_tag != TAG_W'(i))) begin
        sect_d[i].behind = 1'b0;
      end
      if (run_done_oh[i]) begin
        sect_d[i].iters[last_gi] = run_done.iters;
        sect_d[i].ran            = 1'b1;
        sect_d[i].converged      = run_done.converged;
        if (!sect_q[i].ran) begin
          sect_d[i].stamps.run0 = now_q;
        end
        if (run_done.converged) begin
          sect_d[i] = retire(sect_d[i], RSN_NONE, now_q);
        end else if (sect_q[i].buf_full) begin
          sect_d[i] = retire(sect_d[i], RSN_BUF_FULL, now_q);
        end else if (sect_q[i].stopped || stop_due[i]) begin
          sect_d[i] = retire(sect_d[i], RSN_LATENCY, now_q);
        end else if (sect_q[i].overflow) begin
          sect_d[i] = retire(sect_d[i], RSN_BUF_FULL, now_q);
        end else begin
          sect_d[i].state = SECT_DECIDE;
        end
      end

      // Another global iteration, or retirement with its reason
      if (decide_now && (decide_tag == TAG_W'(i)) && (sect_q[i].state == SECT_DECIDE)) begin
        if (sect_q[i].gi >= gi_limit_eff) begin
          sect_d[i] = retire(sect_d[i], RSN_LIMIT, decided_q);
        end else if (!credit_ok) begin
          sect_d[i] = retire(sect_d[i], RSN_CREDIT, decided_q);
        end else if (sect_q[i].stopped || stop_due[i]) begin
          sect_d[i] = retire(sect_d[i], RSN_LATENCY, now_q);
        end else if (sect_q[i].overflow) begin
          sect_d[i] = retire(sect_d[i], RSN_BUF_FULL, now_q);
        end else begin
          sect_d[i].state        = SECT_PASS;
          sect_d[i].jobs_issued  = '0;
          sect_d[i].jobs_started = '0;
          sect_d[i].jobs_done    = '0;
          sect_d[i].seg_done     = '0;
        end
      end

      // Erased samples of the sector being received. The count of a new
      // sector's marker beat is loaded with the entry below.
      if (rx_valid && (rx_tag == TAG_W'(i)) && !marker) begin
        sect_d[i].erased = evt.erased;
      end

      // Hand-off
      if (handoff_take_oh[i]) begin
        sect_d[i].state = sect_q[i].truncated ? SECT_FREE : SECT_OUTPUT;
      end

      // Truncated sector
      if (trunc_oh[i]) begin
        sect_d[i]           = retire(sect_d[i], RSN_TRUNCATED, now_q);
        sect_d[i].truncated = 1'b1;
      end

      // Buffer-full victim, retired in the marker clock, unless an earlier
      // last-set marker has already stamped it. A started run ends after its
      // current iteration and keeps that stamp. A victim that retires for
      // another reason in this clock keeps that reason, so a pass cut by a
      // stop keeps RSN 3 with its mask. One whose run has just ended goes no
      // further, because its array is gone.
      if (buf_full_oh[i]) begin
        sect_d[i].has_smp = 1'b0;
        if (sect_d[i].state != SECT_RETIRED) begin
          sect_d[i].buf_full = 1'b1;
          if (!sect_d[i].overflow) begin
            sect_d[i].stamps.retire = now_q;
          end
          if ((sect_q[i].state != SECT_RUN) || run_done_oh[i]) begin
            sect_d[i] = retire(sect_d[i], RSN_BUF_FULL, now_q);
          end
        end
      end

      // Last free set taken. The sector winds down as at a stop with RSN 4.
      // Its array goes back at once unless jobs may still be running, and
      // one waiting for its run is retired at once with that run dropped.
      // One retired for another reason in this clock keeps that reason.
      if (overflow_oh[i] && (sect_d[i].state != SECT_RETIRED)) begin
        sect_d[i].overflow      = 1'b1;
        sect_d[i].stamps.retire = now_q;
        if (sect_d[i].state == SECT_WAIT_RUN) begin
          sect_d[i] = retire(sect_d[i], halt_reason(sect_d[i].stopped), now_q);
        end else if (sect_d[i].state != SECT_PASS) begin
          sect_d[i].has_smp = 1'b0;
        end
      end

      // Overrun victim
      if (victim_oh[i]) begin
        sect_d[i].state   = SECT_FREE;
        sect_d[i].has_smp = 1'b0;
      end

      // New sector
      if (marker && !untracked && new_oh[i]) begin
        sect_d[i]            = '0;
        sect_d[i].state      = SECT_PASS;
        sect_d[i].seq        = seq_next;
        sect_d[i].has_smp    = 1'b1;
        sect_d[i].smp        = SMP_SEL_W'(new_array);
        sect_d[i].seg_mask   = '1;
        sect_d[i].reason     = RSN_NONE;
        sect_d[i].erased     = evt.erased;
        sect_d[i].lms_valid  = lms_valid;
        sect_d[i].lms_source = lms_source;
      end
    end
  end

  // A new entry is younger than every other.
  always_comb begin
    older_d = older_q;
    if (marker && !untracked) begin
      for (int j = 0; j < SETS; j++) begin
        older_d[new_tag][j] = 1'b0;
        if (j != int'(new_tag)) begin
          older_d[j][new_tag] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        sect_q[i] <= '0;
      end
      older_q <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        sect_q[i] <= sect_d[i];
      end
      older_q <= older_d;
    end
  end

  // Run outcome into the decision pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_pipe_q <= '0;
      for (int k = 0; k < DECIDE_LAT; k++) begin
        decide_tag_q[k] <= '0;
      end
    end else begin
      decide_pipe_q   <= {decide_pipe_q[DECIDE_LAT-2:0], run_done_take && !run_done.converged};
      decide_tag_q[0] <= run_done_tag;
      for (int k = 1; k < DECIDE_LAT; k++) begin
        decide_tag_q[k] <= decide_tag_q[k-1];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign entry = sect_q;
  assign older = older_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Clock and erased count of the clock before
  logic [STAMP_W-1:0] marker_now_q;
  logic [$bits(evt.erased)-1:0] marker_erased_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_now_q    <= '0;
      marker_erased_q <= '0;
    end else begin
      marker_now_q    <= now_q;
      marker_erased_q <= evt.erased;
    end
  end

  for (genvar i = 0; i < SETS; i++) begin : g_entry_checks
    a_jobs_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sect_q[i].jobs_done <= sect_q[i].jobs_started)
        && (sect_q[i].jobs_started <= sect_q[i].jobs_issued))
    else $error("azr_sched_table: job counts out of order for sector %0d", i);

    a_gi_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) sect_q[i].gi <= 4'(GI_MAX))
    else $error("azr_sched_table: sector %0d beyond the global iteration limit", i);

    // Only extrinsic values cross: a run reads the Le_det of a whole pass,
    // and a later pass reads the Le_ldpc of a completed end pass.
    a_run_after_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_load_oh[i] |-> sect_q[i].jobs_done == JOBS_ALL)
    else $error("azr_sched_table: run of sector %0d started before its pass ended", i);

    // Only a buffer-full victim whose run goes on, and a last-set victim
    // with no job left, decode without an array.
    a_decoding_holds_array :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((sect_q[i].state == SECT_PASS) || (sect_q[i].state == SECT_WAIT_RUN)
        || (((sect_q[i].state == SECT_DECIDE) || (sect_q[i].state == SECT_RUN))
        && !sect_q[i].buf_full && !sect_q[i].overflow)) |-> sect_q[i].has_smp)
    else $error("azr_sched_table: sector %0d decodes without a sample array", i);

    a_stopped_no_new_run :
    assert property (@(posedge clk) disable iff (!rst_n) sect_q[i].stopped |-> !run_load_oh[i])
    else $error("azr_sched_table: run loaded for stopped sector %0d", i);

    a_stop_due_no_new_run :
    assert property (@(posedge clk) disable iff (!rst_n) stop_due[i] |-> !run_load_oh[i])
    else $error("azr_sched_table: run loaded for sector %0d in the clock of its stop", i);

    a_stopped_no_new_job :
    assert property (@(posedge clk) disable iff (!rst_n) sect_q[i].stopped |-> !job_oh[i])
    else $error("azr_sched_table: job offered for stopped sector %0d", i);

    a_cut_mask_only_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sect_q[i].state != SECT_FREE) && (sect_q[i].seg_mask != '1)
        |-> (sect_q[i].stopped && (sect_q[i].reason == RSN_LATENCY))
        || (sect_q[i].overflow && (sect_q[i].reason == RSN_BUF_FULL)))
    else $error("azr_sched_table: sector %0d has a cut pass without a stop", i);

    a_overflow_no_new_work :
    assert property (@(posedge clk) disable iff (!rst_n)
        sect_q[i].overflow |-> !run_load_oh[i] && !job_oh[i])
    else $error("azr_sched_table: work given to sector %0d after a last-set marker", i);

    // A stop stamp is written only by a stop
    a_stop_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sect_q[i].state != SECT_FREE) && (sect_q[i].stamps.stop != '0) |-> sect_q[i].stopped)
    else $error("azr_sched_table: sector %0d has a stop clock without a stop", i);

    // A buffer-full victim is retired in its marker clock, unless a last-set
    // marker retired it earlier, and keeps that stamp until the set is
    // taken again.
    a_buffer_full_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_full_oh[i] && !sect_q[i].overflow
        |=> !sect_q[i].buf_full || (sect_q[i].stamps.retire == marker_now_q))
    else $error("azr_sched_table: buffer-full victim %0d not stamped with its marker clock", i);

    // The stamp of the clock before, held in a register of its own
    logic [STAMP_W-1:0] retire_stamp_q;
    logic               stamp_kept_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        retire_stamp_q <= '0;
        stamp_kept_q   <= 1'b0;
      end else begin
        retire_stamp_q <= sect_q[i].stamps.retire;
        stamp_kept_q   <= sect_q[i].buf_full && !(marker && !untracked && new_oh[i]);
      end
    end

    a_buffer_full_stamp_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        stamp_kept_q |-> sect_q[i].stamps.retire == retire_stamp_q)
    else $error("azr_sched_table: retirement clock of buffer-full victim %0d moved", i);

    // A new entry starts with the erased samples of its marker beat, so a
    // sector truncated after one beat reports them.
    a_new_entry_erased :
    assert property (@(posedge clk) disable iff (!rst_n)
        marker && !untracked && new_oh[i] |=> sect_q[i].erased == marker_erased_q)
    else $error("azr_sched_table: new entry %0d without the erased samples of its marker beat", i);

    a_retire_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sect_q[i].state == SECT_RETIRED) && !sect_q[i].truncated |-> sect_q[i].stamps.retire != '0)
    else $error("azr_sched_table: sector %0d retired without a clock", i);
  end

  a_later_pass_buffer_rule :
  assert property (@(posedge clk) disable iff (!rst_n) |(job_oh & at_risk & ~begun) |-> rx_pass_ok)
  else $error("azr_sched_table: later pass begun against the buffer rule");

  a_new_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) marker && !untracked |-> $onehot(
      new_oh
  ) && new_oh[new_tag])
  else $error("azr_sched_table: new entry and its tag disagree");
  // verilator coverage_on
`endif

endmodule
