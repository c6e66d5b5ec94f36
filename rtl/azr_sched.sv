// ============================================================================
// azr_sched.sv : sector table, global iterations, retirement and stops
// ============================================================================

module azr_sched
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  type evt_t      = azr_intake_evt_t,
    parameter  type job_t      = azr_job_t,
    parameter  type job_done_t = azr_job_done_t,
    parameter  type run_t      = azr_run_t,
    parameter  type run_done_t = azr_run_done_t,
    parameter  type handoff_t  = azr_handoff_t,
    parameter  int  ARRAYS     = SAMPLE_ARRAYS,
    parameter  int  SETS       = RESULT_SETS,
    parameter  int  SECTOR_LEN = SECTOR_CLOCKS,
    localparam int  ARRAY_W    = $clog2(ARRAYS),
    localparam int  TAG_W      = $clog2(SETS),
    localparam int  WORDS      = SECTOR_LEN / WORD_CLOCKS,
    localparam int  WORDS_W    = $clog2(WORDS + 1),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  evt_t                      evt,
    output logic        [ARRAY_W-1:0] smp_sel,
    output logic                      job_valid,
    input  logic                      job_ready,
    output job_t                      job,
    input  logic                      job_done_valid,
    // Only the tag, segment and clocks of a report are needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_done_t                 job_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      cancel_valid,
    output logic        [  TAG_W-1:0] cancel_tag,
    output logic                      run_valid,
    input  logic                      run_ready,
    output run_t                      run,
    input  logic                      run_done_valid,
    // A stopped run still reports its iterations and end pass like any other.
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_done_t                 run_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      stop_valid,
    output logic        [  TAG_W-1:0] stop_tag,
    output logic                      handoff_valid,
    input  logic                      handoff_ready,
    output handoff_t                  handoff,
    input  logic                      set_free_valid,
    input  logic        [  TAG_W-1:0] set_free_tag,
    output logic                      idle,
    output logic                      receiving,
    output logic        [        3:0] held,
    output azr_events_t               events,
    input  logic                      output_busy,
    output logic                      alloc_valid,
    output logic        [  TAG_W-1:0] alloc_tag,
    input  logic                      lms_valid,
    input  logic        [  SEQ_W-1:0] lms_source
);

  localparam int TAGS = 1 << TAG_W;  // index range of a tag
  localparam int SHORT_WORDS = WORDS / SEGMENTS;
  localparam int LONG_WORDS = SHORT_WORDS + 1;
  localparam int SHORT_SEGMENTS = SEGMENTS - WORDS % SEGMENTS;
  localparam int ACQ_WORDS = (ACQ_LEN + WORD_POS - 1) / WORD_POS;
  localparam logic [SEG_W:0] JOBS_ALL = (SEG_W + 1)'(SEGMENTS);

  typedef logic [SEGMENTS-1:0][WORDS_W-1:0] seg_table_t;

  // Table entries and the request structs keep the build's field widths.
  if ((ARRAY_W > SMP_SEL_W) || (TAG_W > SET_SEL_W) || (WORDS_W > WORD_IDX_W)) begin : g_size_error
    $error("azr_sched: sizes beyond the fields of the table and request structs");
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Oldest entry of a mask, one-hot. age[i][j] is set when i is older than j.
  function automatic set_mask_t oldest_of(set_mask_t mask, set_mask_t [SETS-1:0] age);
    set_mask_t result;
    for (int i = 0; i < SETS; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < SETS; j++) begin
        if (j != i && mask[j] && age[j][i]) begin
          beaten = 1'b1;
        end
      end
      result[i] = mask[i] && !beaten;
    end
    return result;
  endfunction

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
  // State
  // ==========================================================================

  sect_t                        sect_q        [      SETS];
  sect_t                        sect_d        [      SETS];
  sect_t                        sect_view     [      TAGS];
  set_mask_t   [      SETS-1:0] older_q;
  set_mask_t   [      SETS-1:0] older_d;
  logic        [     SEQ_W-1:0] seq_next_q;
  logic                         rx_valid_q;
  logic        [     TAG_W-1:0] rx_tag_q;
  logic                         receiving_q;
  logic        [   WORDS_W-1:0] rx_words_q;
  logic        [   ARRAY_W-1:0] smp_sel_q;
  logic                         idle_q;
  logic        [           3:0] held_q;
  azr_events_t                  events_q;
  logic        [DECIDE_LAT-1:0] decide_pipe_q;
  logic        [     TAG_W-1:0] job_done_tag;
  logic        [     TAG_W-1:0] run_done_tag;
  logic        [     TAG_W-1:0] decide_tag_q  [DECIDE_LAT];

  assign job_done_tag = TAG_W'(job_done.tag);
  assign run_done_tag = TAG_W'(run_done.tag);

  // Reads by tag go through a view sized to the tag's range, so no index
  // can fall past the end of the table.
  for (genvar t = 0; t < TAGS; t++) begin : g_view
    if (t < SETS) begin : g_entry
      assign sect_view[t] = sect_q[t];
    end else begin : g_none
      assign sect_view[t] = '0;
    end
  end

  // ==========================================================================
  // Entry classes
  // ==========================================================================

  set_mask_t               free_mask;
  set_mask_t               pending_mask;
  set_mask_t               holder_mask;
  set_mask_t               ran_mask;
  set_mask_t               first_wait;
  set_mask_t               later_wait;
  set_mask_t               first_ready;
  set_mask_t               later_in_pass;
  set_mask_t               later_ready;
  set_mask_t               urgent;
  set_mask_t               cancel_pending;
  set_mask_t               loop_oldest;
  set_mask_t               run_offered;
  set_mask_t               first_open;
  set_mask_t               first_run;
  set_mask_t               first_lead;
  set_mask_t               converged_wait;
  set_mask_t               candidate;
  set_mask_t               decoding;
  set_mask_t               withdraw;
  logic      [ ARRAYS-1:0] array_taken;
  logic                    arrays_full;
  logic                    rx_pass_ok;
  logic      [ARRAY_W-1:0] entry_smp      [SETS];
  logic      [  SEG_W-1:0] entry_seg      [SETS];
  logic      [  SEQ_W-1:0] entry_seq      [SETS];

  always_comb begin
    array_taken = '0;
    for (int i = 0; i < SETS; i++) begin
      logic rx_here;
      logic in_pass;
      logic active;
      rx_here = rx_valid_q && (rx_tag_q == TAG_W'(i));
      active = (sect_q[i].state == SECT_PASS) || (sect_q[i].state == SECT_WAIT_RUN)
          || (sect_q[i].state == SECT_RUN);
      in_pass = (sect_q[i].state == SECT_PASS) && (sect_q[i].jobs_issued < JOBS_ALL)
          && !cancel_pending[i] && !sect_q[i].stopped;
      free_mask[i] = (sect_q[i].state == SECT_FREE);
      pending_mask[i] = (sect_q[i].state != SECT_FREE) && (sect_q[i].state != SECT_OUTPUT);
      holder_mask[i] = sect_q[i].has_smp;
      ran_mask[i] = sect_q[i].ran;
      first_wait[i] = (sect_q[i].state == SECT_WAIT_RUN) && !sect_q[i].ran;
      later_wait[i] = (sect_q[i].state == SECT_WAIT_RUN) && sect_q[i].ran;
      first_ready[i] = in_pass && !sect_q[i].ran
          && (!rx_here || (rx_words_q >= SEG_READY_WORDS[sect_q[i].jobs_issued[SEG_W-1:0]]));
      later_in_pass[i] = in_pass && sect_q[i].ran;
      first_open[i] = active && !sect_q[i].ran && !sect_q[i].truncated;
      first_run[i] = first_open[i] && (sect_q[i].state == SECT_RUN) && !run_offered[i]
          && sect_q[i].behind;
      first_lead[i] = first_open[i] && (sect_q[i].state == SECT_RUN) && !run_offered[i]
          && !sect_q[i].behind;
      converged_wait[i] = (sect_q[i].state == SECT_RETIRED) && sect_q[i].converged
          && (sect_q[i].gi == 4'd1);
      candidate[i] = first_open[i] || converged_wait[i];
      decoding[i] = (active || (sect_q[i].state == SECT_DECIDE)) && !sect_q[i].stopped
          && !sect_q[i].buf_full;
      withdraw[i] = sect_q[i].stopped || sect_q[i].buf_full || cancel_pending[i]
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
  assign loop_oldest = oldest_of(holder_mask, older_q);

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

  // ==========================================================================
  // Markers
  // ==========================================================================

  logic                      marker;
  set_mask_t                 trunc_oh;
  set_mask_t                 victim_oh;
  set_mask_t                 buf_full_oh;
  logic                      untracked;
  set_mask_t                 new_oh;
  logic        [  TAG_W-1:0] new_tag;
  logic        [ARRAY_W-1:0] new_array;
  logic                      status_push_due;
  azr_status_t               status_push_data;

  azr_sched_arrival #(
      .evt_t     (evt_t),
      .ARRAYS    (ARRAYS),
      .SETS      (SETS),
      .SECTOR_LEN(SECTOR_LEN)
  ) u_arrival (
      .clk             (clk),
      .rst_n           (rst_n),
      .evt             (evt),
      .lms_valid       (lms_valid),
      .lms_source      (lms_source),
      .entry           (sect_q),
      .free_mask       (free_mask),
      .pending_mask    (pending_mask),
      .holder_mask     (holder_mask),
      .array_taken     (array_taken),
      .older           (older_q),
      .marker          (marker),
      .trunc_oh        (trunc_oh),
      .victim_oh       (victim_oh),
      .buf_full_oh     (buf_full_oh),
      .untracked       (untracked),
      .new_oh          (new_oh),
      .new_tag         (new_tag),
      .new_array       (new_array),
      .status_push_due (status_push_due),
      .status_push_data(status_push_data),
      .seq_next        (seq_next_q),
      .rx_valid        (rx_valid_q),
      .rx_tag          (rx_tag_q),
      .rx_words        (rx_words_q),
      .receiving       (receiving_q),
      .smp_sel         (smp_sel_q)
  );

  // ==========================================================================
  // Job dispatch
  // ==========================================================================

  set_mask_t new_cancel;
  logic      job_load;
  set_mask_t job_oh;
  set_mask_t job_start;
  set_mask_t job_offered;
  logic      job_done_live;
  logic      job_done_take;

  // A buffer-full victim has no job in flight. Its cancel only covers a
  // break of the buffer rule, which an assertion reports.
  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      new_cancel[i] = (trunc_oh[i] || victim_oh[i] || buf_full_oh[i])
          && (sect_q[i].state == SECT_PASS);
    end
  end

  azr_sched_dispatch #(
      .job_t (job_t),
      .ARRAYS(ARRAYS),
      .SETS  (SETS)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .hold          (marker),
      .later_ready   (later_ready),
      .first_ready   (first_ready),
      .urgent        (urgent),
      .withdraw      (withdraw),
      .older         (older_q),
      .entry_smp     (entry_smp),
      .entry_seg     (entry_seg),
      .entry_ran     (ran_mask),
      .new_cancel    (new_cancel),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done_tag  (job_done_tag),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .job_load      (job_load),
      .job_oh        (job_oh),
      .job_start     (job_start),
      .job_offered   (job_offered),
      .job_done_live (job_done_live),
      .cancel_pending(cancel_pending)
  );

  assign job_done_take = job_done_live && (sect_view[job_done_tag].state == SECT_PASS);

  // ==========================================================================
  // Credit pool and stop times
  // ==========================================================================

  set_mask_t deadline_set;
  logic      credit_ok;
  set_mask_t stop_due;

  always_comb begin
    deadline_set = '0;
    if (rx_valid_q && (evt.done || marker)) begin
      deadline_set[rx_tag_q] = 1'b1;
    end
  end

  azr_sched_credit #(
      .SECTOR_LEN(SECTOR_LEN)
  ) u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .marker          (marker),
      .job_charge_valid(job_done_valid),
      .job_charge      (job_done.clocks),
      .run_charge_valid(run_done_valid),
      .run_charge      (run_done.clocks),
      .rx_valid        (rx_valid_q),
      .rx_words        (rx_words_q),
      .credit_ok       (credit_ok),
      .rx_pass_ok      (rx_pass_ok)
  );

  azr_sched_stop #(
      .SETS      (SETS),
      .SECTOR_LEN(SECTOR_LEN)
  ) u_stop (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .older         (older_q),
      .entry_seq     (entry_seq),
      .candidate     (candidate),
      .first_open    (first_open),
      .first_run     (first_run),
      .first_lead    (first_lead),
      .converged_wait(converged_wait | first_lead),
      .decoding      (decoding),
      .fresh         (marker ? new_oh : '0),
      .deadline_set  (deadline_set),
      .rx_valid      (rx_valid_q),
      .rx_tag        (rx_tag_q),
      .rx_words      (rx_words_q),
      .stop_due      (stop_due)
  );

  // Decision on another global iteration, DECIDE_LAT clocks after the run
  logic              decide_now;
  logic [ TAG_W-1:0] decide_tag;
  logic [       3:0] gi_limit_eff;
  logic [ITER_W-1:0] cap_first_eff;
  logic [ITER_W-1:0] cap_later_eff;

  assign decide_now = decide_pipe_q[DECIDE_LAT-1];
  assign decide_tag = decide_tag_q[DECIDE_LAT-1];
  assign gi_limit_eff = (cfg.gi_limit == '0) ? 4'd1
      : ((cfg.gi_limit > 4'(GI_MAX)) ? 4'(GI_MAX) : cfg.gi_limit);
  assign cap_first_eff = (cfg.cap_first == '0) ? ITER_W'(1) : cfg.cap_first;
  assign cap_later_eff = (cfg.cap_later == '0) ? ITER_W'(1) : cfg.cap_later;

  // ==========================================================================
  // LDPC runs
  // ==========================================================================

  set_mask_t in_run;
  set_mask_t stopping;
  set_mask_t run_load_oh;
  set_mask_t run_take_oh;
  logic      run_take_behind;
  set_mask_t run_done_oh;
  logic      run_done_take;
  logic      runs_idle;

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      in_run[i]   = (sect_q[i].state == SECT_RUN);
      stopping[i] = sect_q[i].stopped || sect_q[i].buf_full;
    end
  end

  azr_sched_run #(
      .run_t     (run_t),
      .run_done_t(run_done_t),
      .SETS      (SETS)
  ) u_run (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold           (marker),
      .cap_first      (cap_first_eff),
      .cap_later      (cap_later_eff),
      .older          (older_q),
      .first_wait     (first_wait),
      .later_wait     (later_wait),
      .in_run         (in_run),
      .stopping       (stopping),
      .victim_oh      (victim_oh),
      .new_oh         (marker && !untracked ? new_oh : '0),
      .run_valid      (run_valid),
      .run_ready      (run_ready),
      .run            (run),
      .run_done_valid (run_done_valid),
      .run_done       (run_done),
      .stop_valid     (stop_valid),
      .stop_tag       (stop_tag),
      .run_load_oh    (run_load_oh),
      .run_take_oh    (run_take_oh),
      .run_take_behind(run_take_behind),
      .run_done_oh    (run_done_oh),
      .run_offered    (run_offered),
      .runs_idle      (runs_idle)
  );

  assign run_done_take = |run_done_oh;

  // ==========================================================================
  // Hand-off
  // ==========================================================================

  set_mask_t handoff_take_oh;
  logic      lost;
  logic      status_empty;

  azr_sched_handoff #(
      .handoff_t(handoff_t),
      .SETS     (SETS)
  ) u_handoff (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold            (marker),
      .status_push_due (status_push_due),
      .status_push_data(status_push_data),
      .lost            (lost),
      .status_empty    (status_empty),
      .entry           (sect_q),
      .pending         (pending_mask),
      .older           (older_q),
      .handoff_take_oh (handoff_take_oh),
      .handoff_valid   (handoff_valid),
      .handoff_ready   (handoff_ready),
      .handoff         (handoff)
  );

  // ==========================================================================
  // Entry update
  // ==========================================================================

  function automatic sect_t retire(sect_t entry, azr_reason_e reason);
    sect_t result;
    result         = entry;
    result.state   = SECT_RETIRED;
    result.reason  = reason;
    result.has_smp = 1'b0;
    return result;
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
        sect_d[i].stopped = 1'b1;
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
      if (sect_q[i].stopped && (sect_q[i].state == SECT_PASS) && drained) begin
        sect_d[i] = retire(sect_d[i], RSN_LATENCY);
        if (sect_q[i].jobs_started != '0) begin
          sect_d[i].gi       = sect_q[i].gi + 1'b1;
          sect_d[i].seg_mask = sect_q[i].seg_done;
        end
      end
      if (sect_q[i].stopped && (sect_q[i].state == SECT_WAIT_RUN)) begin
        sect_d[i] = retire(sect_d[i], RSN_LATENCY);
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
        if (run_done.converged) begin
          sect_d[i] = retire(sect_d[i], RSN_NONE);
        end else if (sect_q[i].buf_full) begin
          sect_d[i] = retire(sect_d[i], RSN_BUF_FULL);
        end else if (sect_q[i].stopped || stop_due[i]) begin
          sect_d[i] = retire(sect_d[i], RSN_LATENCY);
        end else begin
          sect_d[i].state = SECT_DECIDE;
        end
      end

      // Another global iteration, or retirement with its reason
      if (decide_now && (decide_tag == TAG_W'(i)) && (sect_q[i].state == SECT_DECIDE)) begin
        if (sect_q[i].gi >= gi_limit_eff) begin
          sect_d[i] = retire(sect_d[i], RSN_LIMIT);
        end else if (!credit_ok) begin
          sect_d[i] = retire(sect_d[i], RSN_CREDIT);
        end else if (sect_q[i].stopped || stop_due[i]) begin
          sect_d[i] = retire(sect_d[i], RSN_LATENCY);
        end else begin
          sect_d[i].state        = SECT_PASS;
          sect_d[i].jobs_issued  = '0;
          sect_d[i].jobs_started = '0;
          sect_d[i].jobs_done    = '0;
          sect_d[i].seg_done     = '0;
        end
      end

      // Erased samples of the sector being received
      if (rx_valid_q && (rx_tag_q == TAG_W'(i)) && !marker) begin
        sect_d[i].erased = evt.erased;
      end

      // Hand-off
      if (handoff_take_oh[i]) begin
        sect_d[i].state = sect_q[i].truncated ? SECT_FREE : SECT_OUTPUT;
      end

      // Truncated sector
      if (trunc_oh[i]) begin
        sect_d[i]           = retire(sect_d[i], RSN_TRUNCATED);
        sect_d[i].truncated = 1'b1;
      end

      // Buffer-full victim. A started run ends after its current iteration.
      if (buf_full_oh[i]) begin
        sect_d[i].has_smp  = 1'b0;
        sect_d[i].buf_full = 1'b1;
        if (sect_q[i].state != SECT_RUN) begin
          sect_d[i] = retire(sect_d[i], RSN_BUF_FULL);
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
        sect_d[i].seq        = seq_next_q;
        sect_d[i].has_smp    = 1'b1;
        sect_d[i].smp        = SMP_SEL_W'(new_array);
        sect_d[i].seg_mask   = '1;
        sect_d[i].reason     = RSN_NONE;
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

  // ==========================================================================
  // Registers
  // ==========================================================================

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

  // Status and events
  azr_events_t events_d;

  always_comb begin
    events_d           = '0;
    events_d.sector_in = marker;
    events_d.lost      = lost;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q   <= 1'b1;
      held_q   <= '0;
      events_q <= '0;
    end else begin
      idle_q <= (&free_mask) && status_empty && !handoff_valid && !output_busy && !receiving_q
          && !marker && runs_idle && !job_valid;
      held_q <= 4'($countones(~free_mask));
      events_q <= events_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign alloc_valid = marker && !untracked;
  assign alloc_tag   = new_tag;
  assign smp_sel     = smp_sel_q;
  assign idle        = idle_q;
  assign receiving   = receiving_q;
  assign held        = held_q;
  assign events      = events_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Shadow counts of sectors and jobs
  logic [     31:0] accepted_count;
  logic [     31:0] handed_count;
  logic [     31:0] lost_count;
  logic             lost_seen;
  logic             handed_any;
  logic [SEQ_W-1:0] handed_last;
  logic [SEG_W+1:0] in_flight      [SETS];
  logic             handoff_take;

  assign handoff_take = handoff_valid && handoff_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_count <= '0;
      handed_count   <= '0;
      lost_count     <= '0;
      lost_seen      <= 1'b0;
      handed_any     <= 1'b0;
      handed_last    <= '0;
      for (int i = 0; i < SETS; i++) begin
        in_flight[i] <= '0;
      end
    end else begin
      accepted_count <= accepted_count + 32'(marker);
      handed_count   <= handed_count + 32'(handoff_take);
      lost_count     <= lost_count + 32'(lost);
      if (lost) begin
        lost_seen <= 1'b1;
      end
      if (handoff_take) begin
        handed_any  <= 1'b1;
        handed_last <= handoff.status.seq;
      end
      for (int i = 0; i < SETS; i++) begin
        if (cancel_valid && (cancel_tag == TAG_W'(i))) begin
          in_flight[i] <= '0;
        end else begin
          in_flight[i] <= in_flight[i] + (SEG_W + 2)'(job_start[i])
              - (SEG_W + 2)'(job_done_live && (job_done_tag == TAG_W'(i)));
        end
      end
    end
  end

  a_handoff_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_take && handed_any && !lost_seen |-> handoff.status.seq == handed_last + 1'b1)
  else $error("azr_sched: hand-off out of sequence");

  a_handoff_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_take && handed_any |-> seq_before(
      handed_last, handoff.status.seq
  ))
  else $error("azr_sched: hand-off repeats or goes back");

  a_every_sector_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> accepted_count == handed_count + lost_count)
  else $error("azr_sched: idle with a sector neither handed off nor lost");

  a_no_excess_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) handed_count + lost_count <= accepted_count)
  else $error("azr_sched: more sectors left than arrived");

  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker && !untracked |-> (int'(new_tag) < SETS)
      && ((sect_view[new_tag].state == SECT_FREE) || victim_oh[new_tag]))
  else $error("azr_sched: result set allocated twice");

  a_arrays_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      holder_mask
  ) == $countones(
      array_taken
  ))
  else $error("azr_sched: two sectors hold one sample array");

  // Every tag that indexes the table is in range, so the view's spare
  // entries are never read.
  a_tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rx_valid_q || (int'(rx_tag_q) < SETS))
      && (!job_done_valid || (int'(job_done.tag) < SETS))
      && (!set_free_valid || (int'(set_free_tag) < SETS)))
  else $error("azr_sched: tag beyond the sector table");

  for (genvar i = 0; i < SETS; i++) begin : g_entry_checks
    logic retired;
    assign retired = (sect_q[i].state == SECT_RETIRED) || (sect_q[i].state == SECT_OUTPUT);

    a_retired_idle_engines :
    assert property (@(posedge clk) disable iff (!rst_n)
        retired && !cancel_pending[i] && !(cancel_valid && (cancel_tag == TAG_W'(i)))
        |-> in_flight[i] == '0)
    else $error("azr_sched: retired sector %0d has a job in flight", i);

    a_retired_no_run :
    assert property (@(posedge clk) disable iff (!rst_n) retired |-> !run_offered[i])
    else $error("azr_sched: retired sector %0d has a run", i);

    a_retired_no_array :
    assert property (@(posedge clk) disable iff (!rst_n) retired |-> !sect_q[i].has_smp)
    else $error("azr_sched: retired sector %0d holds a sample array", i);

    // A job reads the sample array of its sector, which the sector keeps
    // until the job has reported or been cancelled.
    a_no_read_after_handover :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight[i] != '0 && !cancel_pending[i] && !(cancel_valid && (cancel_tag == TAG_W'(i)))
        |-> sect_q[i].has_smp)
    else $error("azr_sched: a job of sector %0d reads an array handed to another sector", i);

    a_buffer_full_no_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_full_oh[i] |-> (in_flight[i] == '0) && !job_start[i])
    else $error("azr_sched: buffer-full marker cut a pass of sector %0d", i);

    a_jobs_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sect_q[i].jobs_done <= sect_q[i].jobs_started)
        && (sect_q[i].jobs_started <= sect_q[i].jobs_issued))
    else $error("azr_sched: job counts out of order for sector %0d", i);

    a_gi_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) sect_q[i].gi <= 4'(GI_MAX))
    else $error("azr_sched: sector %0d beyond the global iteration limit", i);

    // Only extrinsic values cross: a run reads the Le_det of a whole pass,
    // and a later pass reads the Le_ldpc of a completed end pass.
    a_run_after_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_load_oh[i] |-> sect_q[i].jobs_done == JOBS_ALL)
    else $error("azr_sched: run of sector %0d started before its pass ended", i);

    a_stopped_no_new_job :
    assert property (@(posedge clk) disable iff (!rst_n) sect_q[i].stopped |-> !job_oh[i])
    else $error("azr_sched: job offered for stopped sector %0d", i);

    a_cut_mask_only_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sect_q[i].state != SECT_FREE) && (sect_q[i].seg_mask != '1)
        |-> sect_q[i].stopped && (sect_q[i].reason == RSN_LATENCY))
    else $error("azr_sched: sector %0d has a cut pass without a stop", i);
  end

  // A job still offered when its sector lost the result set at a marker
  // belongs to that sector, not to the new one, and is withdrawn or
  // cancelled once taken.
  a_later_after_end_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.first && !cancel_pending[TAG_W'(job.tag)] |-> sect_view[TAG_W'(job.tag)].ran)
  else $error("azr_sched: later pass without an end pass");

  a_later_pass_buffer_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_load && |(job_oh & at_risk & ~begun) |-> rx_pass_ok)
  else $error("azr_sched: later pass begun against the buffer rule");

  a_set_free_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_free_valid |-> sect_view[set_free_tag].state == SECT_OUTPUT)
  else $error("azr_sched: result set returned that was not sent");
  // verilator coverage_on
`endif

endmodule
