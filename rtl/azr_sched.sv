// ============================================================================
// azr_sched.sv : sector table, global iterations, retirement and hand-off
// ============================================================================

module azr_sched
  import azr_pkg::*;
  import azr_sched_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  azr_intake_evt_t                 evt,
    output logic            [SMP_SEL_W-1:0] smp_sel,
    output logic                            job_valid,
    input  logic                            job_ready,
    output azr_job_t                        job,
    input  logic                            job_done_valid,
    // The segment of a report is not needed, jobs are counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_job_done_t                   job_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            cancel_valid,
    output logic            [SET_SEL_W-1:0] cancel_tag,
    output logic                            run_valid,
    input  logic                            run_ready,
    output azr_run_t                        run,
    input  logic                            run_done_valid,
    // The tag of a report is that of the run register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_run_done_t                   run_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            abort_valid,
    output logic            [SET_SEL_W-1:0] abort_tag,
    output logic                            handoff_valid,
    input  logic                            handoff_ready,
    output azr_handoff_t                    handoff,
    input  logic                            set_free_valid,
    input  logic            [SET_SEL_W-1:0] set_free_tag,
    output logic                            idle,
    output logic                            receiving,
    output logic            [          3:0] held,
    output azr_events_t                     events,
    input  logic                            output_busy,
    output logic                            alloc_valid,
    output logic            [SET_SEL_W-1:0] alloc_tag,
    input  logic                            lms_valid,
    input  logic            [    SEQ_W-1:0] lms_source
);

  localparam int STATUS_QUEUE = 16;
  localparam int SHORT_WORDS = SEG_SHORT / WORD_POS;
  localparam int LONG_WORDS = SEG_LONG / WORD_POS;
  localparam int ACQ_WORDS = (ACQ_LEN + WORD_POS - 1) / WORD_POS;
  localparam logic [SEG_W:0] JOBS_ALL = (SEG_W + 1)'(SEGMENTS);

  typedef logic [SEGMENTS-1:0][WORD_IDX_W-1:0] seg_table_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Words that must be stored before a segment's first-pass job can start:
  // the segment and 32 positions after it, or the whole sector for the last.
  function automatic seg_table_t seg_ready_table();
    seg_table_t table_words;
    int end_words;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (seg < SHORT_SEGS) begin
        end_words = SHORT_WORDS * (seg + 1);
      end else begin
        end_words = SHORT_WORDS * SHORT_SEGS + LONG_WORDS * (seg - SHORT_SEGS + 1);
      end
      if (seg == SEGMENTS - 1) begin
        table_words[seg] = WORD_IDX_W'(SECTOR_WORDS);
      end else begin
        table_words[seg] = WORD_IDX_W'(end_words + ACQ_WORDS);
      end
    end
    return table_words;
  endfunction

  localparam seg_table_t SEG_READY_WORDS = seg_ready_table();

  // Only the reported fields of the entry are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic azr_status_t entry_status(sect_t entry, azr_reason_e reason);
    azr_status_t status;
    status              = '0;
    status.seq          = entry.seq;
    status.reason       = reason;
    status.global_iters = entry.gi;
    status.ldpc_iters   = entry.iters;
    status.erased       = entry.erased;
    status.lms_valid    = entry.lms_valid;
    status.lms_source   = entry.lms_source;
    for (int k = 0; k < 3; k++) begin
      status.corr_pos[k] = NO_POSITION;
    end
    return status;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // State
  // ==========================================================================

  sect_t                            sect_q          [     SETS];
  sect_t                            sect_d          [     SETS];
  set_mask_t    [         SETS-1:0] older_q;
  set_mask_t    [         SETS-1:0] older_d;
  logic         [        SEQ_W-1:0] seq_next_q;
  logic                             rx_valid_q;
  logic         [    SET_SEL_W-1:0] rx_tag_q;
  logic                             receiving_q;
  logic         [   WORD_IDX_W-1:0] rx_words_q;
  logic         [    SMP_SEL_W-1:0] smp_sel_q;
  logic                             run_valid_q;
  logic                             run_out_q;
  logic                             run_orphan_q;
  azr_run_t                         run_q;
  logic                             abort_want_q;
  logic                             abort_valid_q;
  logic                             handoff_valid_q;
  azr_handoff_t                     handoff_q;
  logic                             idle_q;
  logic         [              3:0] held_q;
  azr_events_t                      events_q;
  logic         [    GUARD_LAT-1:0] decide_pipe_q;
  logic         [    SET_SEL_W-1:0] decide_tag_q    [GUARD_LAT];

  // ==========================================================================
  // Entry classes
  // ==========================================================================

  set_mask_t                        free_mask;
  set_mask_t                        pending_mask;
  set_mask_t                        holder_mask;
  set_mask_t                        wait_run_mask;
  set_mask_t                        first_ready;
  set_mask_t                        later_wait;
  set_mask_t                        later_ran;
  set_mask_t                        later_ready;
  set_mask_t                        young_first;
  set_mask_t                        young_retired;
  set_mask_t                        ran_mask;
  set_mask_t                        cancel_pending;
  set_mask_t                        loop_oldest;
  logic         [SAMPLE_ARRAYS-1:0] array_taken;
  logic                             arrays_full;
  logic                             rx_pass_ok;
  logic         [    SMP_SEL_W-1:0] entry_smp       [     SETS];
  logic         [        SEG_W-1:0] entry_seg       [     SETS];
  logic         [          SEG_W:0] entry_jobs      [     SETS];

  always_comb begin
    array_taken = '0;
    for (int i = 0; i < SETS; i++) begin
      logic rx_here;
      logic in_pass;
      free_mask[i] = (sect_q[i].state == SECT_FREE);
      pending_mask[i] = (sect_q[i].state != SECT_FREE) && (sect_q[i].state != SECT_OUTPUT);
      holder_mask[i] = sect_q[i].has_smp;
      wait_run_mask[i] = (sect_q[i].state == SECT_WAIT_RUN);
      ran_mask[i] = sect_q[i].ran;
      rx_here = rx_valid_q && (rx_tag_q == SET_SEL_W'(i));
      in_pass = (sect_q[i].state == SECT_PASS) && (sect_q[i].jobs_issued < JOBS_ALL)
          && !cancel_pending[i];
      first_ready[i] = in_pass && !sect_q[i].ran
          && (!rx_here || (rx_words_q >= SEG_READY_WORDS[sect_q[i].jobs_issued[SEG_W-1:0]]));
      later_wait[i] = in_pass && sect_q[i].ran && (sect_q[i].jobs_issued == '0);
      later_ran[i] = in_pass && sect_q[i].ran;
      young_first[i] = pending_mask[i] && (sect_q[i].state != SECT_RETIRED) && !sect_q[i].ran;
      young_retired[i] = (sect_q[i].state == SECT_RETIRED);
      entry_smp[i] = sect_q[i].smp;
      entry_seg[i] = sect_q[i].jobs_issued[SEG_W-1:0];
      entry_jobs[i] = sect_q[i].jobs_issued;
      if (sect_q[i].has_smp) begin
        array_taken[sect_q[i].smp] = 1'b1;
      end
    end
  end

  assign arrays_full = &array_taken;
  assign loop_oldest = oldest_of(holder_mask, older_q);

  // ==========================================================================
  // Marker
  // ==========================================================================

  // An accepted marker can truncate the sector being received (R), take the
  // result set of an overrun victim (V) and retire a buffer-full victim (B)
  // in the same clock. Grants and hand-off pause in that clock.
  logic                        marker;
  logic                        trunc_hit;
  set_mask_t                   trunc_oh;
  set_mask_t                   free_oh;
  logic                        have_free_set;
  set_mask_t                   victim_oh;
  logic                        have_victim;
  logic                        untracked;
  set_mask_t                   new_oh;
  logic        [SET_SEL_W-1:0] new_tag;
  logic        [SET_SEL_W-1:0] victim_tag;
  logic                        free_array_any;
  logic        [SMP_SEL_W-1:0] free_array;
  logic                        victim_has_smp;
  set_mask_t                   buf_full_oh;
  logic        [SET_SEL_W-1:0] buf_full_tag;
  logic        [SMP_SEL_W-1:0] new_array;
  logic                        status_push_due;
  azr_status_t                 status_push_data;

  assign marker        = evt.start;
  assign trunc_hit     = evt.start && evt.trunc && rx_valid_q;
  assign free_oh       = lowest_of(free_mask);
  assign have_free_set = |free_mask;
  assign victim_oh     = (marker && !have_free_set) ? oldest_of(pending_mask, older_q) : '0;
  assign have_victim   = |victim_oh;
  assign untracked     = marker && !have_free_set && !have_victim;
  assign new_oh        = have_free_set ? free_oh : victim_oh;
  assign new_tag       = index_of(new_oh);
  assign victim_tag    = index_of(victim_oh);

  always_comb begin
    trunc_oh = '0;
    if (trunc_hit) begin
      trunc_oh[rx_tag_q] = 1'b1;
    end
  end

  always_comb begin
    free_array_any = 1'b0;
    free_array     = '0;
    for (int a = SAMPLE_ARRAYS - 1; a >= 0; a--) begin
      if (!array_taken[a]) begin
        free_array_any = 1'b1;
        free_array     = SMP_SEL_W'(a);
      end
    end
  end

  assign victim_has_smp = have_victim && sect_q[victim_tag].has_smp;

  always_comb begin
    buf_full_oh = '0;
    new_array   = free_array;
    if (trunc_hit) begin
      new_array = sect_q[rx_tag_q].smp;
    end else if (free_array_any) begin
      new_array = free_array;
    end else if (victim_has_smp) begin
      new_array = sect_q[victim_tag].smp;
    end else if (marker) begin
      buf_full_oh = oldest_of(holder_mask & ~victim_oh, older_q);
      new_array   = sect_q[buf_full_tag].smp;
    end
  end

  assign buf_full_tag = index_of(buf_full_oh);

  // Status-only frames of overrun victims wait in the status queue, so the
  // victim's result set can go to the new sector at once.
  always_comb begin
    status_push_due  = have_victim || untracked;
    status_push_data = '0;
    if (have_victim) begin
      status_push_data = entry_status(sect_q[victim_tag],
                                      sect_q[victim_tag].truncated ? RSN_TRUNCATED : RSN_OVERRUN);
    end else begin
      status_push_data            = '0;
      status_push_data.seq        = seq_next_q;
      status_push_data.reason     = RSN_OVERRUN;
      status_push_data.lms_valid  = lms_valid;
      status_push_data.lms_source = lms_source;
      for (int k = 0; k < 3; k++) begin
        status_push_data.corr_pos[k] = NO_POSITION;
      end
    end
    status_push_data.outcome = OUT_STATUS_ONLY;
  end

  // Buffer rule: with every array taken, only the oldest sector may start a
  // later pass, and only when it ends before the next marker can arrive.
  set_mask_t later_go;
  set_mask_t rule4_retire;

  assign later_go     = arrays_full ? (loop_oldest & {SETS{rx_pass_ok}}) : '1;
  assign rule4_retire = later_wait & loop_oldest & {SETS{arrays_full && !rx_pass_ok && !marker}};

  assign later_ready  = later_ran & ~(later_wait & ~later_go);

  // ==========================================================================
  // Status queue
  // ==========================================================================

  logic        status_push;
  logic        status_pop;
  azr_status_t status_head;
  logic        status_empty;
  logic        status_full;
  logic        lost;

  assign status_push = status_push_due && !status_full;
  assign lost        = status_push_due && status_full;

  azr_fifo #(
      .T    (azr_status_t),
      .DEPTH(STATUS_QUEUE)
  ) u_status_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (status_push),
      .push_data(status_push_data),
      .pop      (status_pop),
      .head     (status_head),
      .empty    (status_empty),
      .full     (status_full)
  );

  // ==========================================================================
  // Job dispatch
  // ==========================================================================

  set_mask_t new_cancel;
  logic      job_load;
  set_mask_t job_oh;
  logic      job_done_live;
  logic      job_done_take;

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      new_cancel[i] = (trunc_oh[i] || victim_oh[i] || buf_full_oh[i])
          && (sect_q[i].state == SECT_PASS);
    end
  end

  azr_sched_dispatch u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .hold          (marker),
      .later_ready   (later_ready),
      .first_ready   (first_ready),
      .loop_oldest   (loop_oldest),
      .older         (older_q),
      .entry_smp     (entry_smp),
      .entry_seg     (entry_seg),
      .entry_ran     (ran_mask),
      .new_cancel    (new_cancel),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done_tag  (job_done.tag),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .job_load      (job_load),
      .job_oh        (job_oh),
      .job_done_live (job_done_live),
      .cancel_pending(cancel_pending)
  );

  assign job_done_take = job_done_live && (sect_q[job_done.tag].state == SECT_PASS);

  // ==========================================================================
  // Credit pool and latency guard
  // ==========================================================================

  set_mask_t              deadline_set;
  logic                   credit_ok;
  logic                   guard_ok;
  logic      [ITER_W-1:0] guard_cap;

  always_comb begin
    deadline_set = '0;
    if (rx_valid_q && (evt.done || marker)) begin
      deadline_set[rx_tag_q] = 1'b1;
    end
  end

  azr_sched_guard u_guard (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .marker          (marker),
      .job_charge_valid(job_done_valid),
      .job_charge      (job_done.clocks),
      .run_charge_valid(run_done_valid),
      .run_charge      (run_done.clocks),
      .older           (older_q),
      .run_tag         (run_q.tag),
      .young_first     (young_first),
      .young_retired   (young_retired),
      .entry_jobs      (entry_jobs),
      .deadline_set    (deadline_set),
      .rx_valid        (rx_valid_q),
      .rx_tag          (rx_tag_q),
      .rx_words        (rx_words_q),
      .credit_ok       (credit_ok),
      .guard_ok        (guard_ok),
      .guard_cap       (guard_cap),
      .rx_pass_ok      (rx_pass_ok)
  );

  // Decision on another global iteration, GUARD_LAT clocks after the run
  logic                 decide_now;
  logic [SET_SEL_W-1:0] decide_tag;
  logic [          3:0] gi_limit_eff;

  assign decide_now = decide_pipe_q[GUARD_LAT-1];
  assign decide_tag = decide_tag_q[GUARD_LAT-1];
  assign gi_limit_eff = (cfg.gi_limit == '0) ? 4'd1
      : ((cfg.gi_limit > 4'(GI_MAX)) ? 4'(GI_MAX) : cfg.gi_limit);

  // ==========================================================================
  // LDPC runs
  // ==========================================================================

  set_mask_t                 run_oh;
  logic      [SET_SEL_W-1:0] run_pick;
  logic                      run_load;
  logic                      run_done_take;
  logic                      run_hit_victim;
  logic                      abort_due;

  assign run_oh = oldest_of(wait_run_mask, older_q);
  assign run_pick = index_of(run_oh);
  assign run_load = !run_out_q && !marker && (|wait_run_mask);
  assign run_done_take = run_done_valid && !run_orphan_q;
  assign run_hit_victim = run_out_q && have_victim && (run_q.tag == victim_tag);

  // A run of a sector that loses its place at a marker is stopped.
  assign abort_due = run_out_q && !run_done_valid && (buf_full_oh[run_q.tag] || run_hit_victim);

  // ==========================================================================
  // Hand-off
  // ==========================================================================

  set_mask_t                 head_oh;
  logic      [SET_SEL_W-1:0] head_tag;
  logic                      head_any;
  logic                      queue_first;
  logic                      entry_ready;
  logic                      handoff_load;

  assign head_oh = oldest_of(pending_mask, older_q);
  assign head_tag = index_of(head_oh);
  assign head_any = |pending_mask;
  assign queue_first = !status_empty && (!head_any || seq_before(
      status_head.seq, sect_q[head_tag].seq
  ));
  assign entry_ready = head_any && (sect_q[head_tag].state == SECT_RETIRED);
  assign handoff_load = (!handoff_valid_q || handoff_ready) && !marker && (queue_first || entry_ready);
  assign status_pop = handoff_load && queue_first;

  // ==========================================================================
  // Entry update
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      logic [2:0] last_gi;
      sect_d[i] = sect_q[i];
      last_gi   = 3'(sect_q[i].gi - 1'b1);

      // Frames sent
      if (set_free_valid && (set_free_tag == SET_SEL_W'(i)) && (sect_q[i].state == SECT_OUTPUT)) begin
        sect_d[i].state = SECT_FREE;
      end

      // Detector pass
      if (job_oh[i]) begin
        sect_d[i].jobs_issued = sect_q[i].jobs_issued + 1'b1;
      end
      if (job_done_take && (job_done.tag == SET_SEL_W'(i))) begin
        sect_d[i].jobs_done = sect_q[i].jobs_done + 1'b1;
        if (sect_d[i].jobs_done == JOBS_ALL) begin
          sect_d[i].state = SECT_WAIT_RUN;
          sect_d[i].gi    = sect_q[i].gi + 1'b1;
        end
      end

      // LDPC run
      if (run_load && run_oh[i]) begin
        sect_d[i].state = SECT_RUN;
      end
      if (run_done_take && (run_q.tag == SET_SEL_W'(i)) && (sect_q[i].state == SECT_RUN)) begin
        if (run_done.stopped) begin
          sect_d[i].state   = SECT_RETIRED;
          sect_d[i].reason  = RSN_BUF_FULL;
          sect_d[i].has_smp = 1'b0;
        end else begin
          sect_d[i].iters[last_gi] = run_done.iters;
          sect_d[i].ran            = 1'b1;
          sect_d[i].converged      = run_done.converged;
          if (run_done.converged) begin
            sect_d[i].state   = SECT_RETIRED;
            sect_d[i].reason  = RSN_NONE;
            sect_d[i].has_smp = 1'b0;
          end else if (sect_q[i].buf_full) begin
            sect_d[i].state   = SECT_RETIRED;
            sect_d[i].reason  = RSN_BUF_FULL;
            sect_d[i].has_smp = 1'b0;
          end else begin
            sect_d[i].state = SECT_DECIDE;
          end
        end
      end

      // Another global iteration, or retirement with its reason
      if (decide_now && (decide_tag == SET_SEL_W'(i)) && (sect_q[i].state == SECT_DECIDE)) begin
        sect_d[i].state   = SECT_RETIRED;
        sect_d[i].has_smp = 1'b0;
        if (sect_q[i].gi >= gi_limit_eff) begin
          sect_d[i].reason = RSN_LIMIT;
        end else if (!credit_ok) begin
          sect_d[i].reason = RSN_CREDIT;
        end else if (!guard_ok) begin
          sect_d[i].reason = RSN_LATENCY;
        end else begin
          sect_d[i].state       = SECT_PASS;
          sect_d[i].has_smp     = 1'b1;
          sect_d[i].jobs_issued = '0;
          sect_d[i].jobs_done   = '0;
          sect_d[i].run_cap     = guard_cap;
        end
      end

      // Later pass that can no longer end before the next marker
      if (rule4_retire[i]) begin
        sect_d[i].state   = SECT_RETIRED;
        sect_d[i].reason  = RSN_BUF_FULL;
        sect_d[i].has_smp = 1'b0;
      end

      // Erased samples of the sector being received
      if (rx_valid_q && (rx_tag_q == SET_SEL_W'(i)) && !marker) begin
        sect_d[i].erased = evt.erased;
      end

      // Hand-off
      if (handoff_load && !queue_first && head_oh[i]) begin
        sect_d[i].state = sect_q[i].truncated ? SECT_FREE : SECT_OUTPUT;
      end

      // Truncated sector
      if (trunc_oh[i]) begin
        sect_d[i].state     = SECT_RETIRED;
        sect_d[i].truncated = 1'b1;
        sect_d[i].reason    = RSN_TRUNCATED;
        sect_d[i].has_smp   = 1'b0;
      end

      // Buffer-full victim. A run stops unless its end pass has begun.
      if (buf_full_oh[i]) begin
        sect_d[i].has_smp  = 1'b0;
        sect_d[i].buf_full = 1'b1;
        if (sect_q[i].state != SECT_RUN) begin
          sect_d[i].state  = SECT_RETIRED;
          sect_d[i].reason = RSN_BUF_FULL;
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
        sect_d[i].smp        = new_array;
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

  // Sector being received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q  <= '0;
      rx_valid_q  <= 1'b0;
      rx_tag_q    <= '0;
      receiving_q <= 1'b0;
      rx_words_q  <= '0;
      smp_sel_q   <= '0;
    end else begin
      if (marker) begin
        seq_next_q  <= seq_next_q + 1'b1;
        rx_valid_q  <= !untracked;
        rx_tag_q    <= new_tag;
        receiving_q <= 1'b1;
        rx_words_q  <= '0;
        smp_sel_q   <= new_array;
      end else begin
        rx_words_q <= evt.words;
        if (evt.done) begin
          rx_valid_q  <= 1'b0;
          receiving_q <= 1'b0;
        end
      end
    end
  end

  // LDPC run and stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q   <= 1'b0;
      run_out_q     <= 1'b0;
      run_orphan_q  <= 1'b0;
      run_q         <= '0;
      abort_want_q  <= 1'b0;
      abort_valid_q <= 1'b0;
    end else begin
      if (run_load) begin
        run_valid_q <= 1'b1;
        run_out_q   <= 1'b1;
        run_q.tag   <= run_pick;
        run_q.cap   <= sect_q[run_pick].ran ? sect_q[run_pick].run_cap : cfg.cap_first;
      end else begin
        if (run_ready) begin
          run_valid_q <= 1'b0;
        end
        if (run_done_valid) begin
          run_out_q <= 1'b0;
        end
      end
      if (run_done_valid) begin
        run_orphan_q <= 1'b0;
      end else if (run_hit_victim) begin
        run_orphan_q <= 1'b1;
      end

      // The stop goes out once the decoder has taken the run.
      abort_valid_q <= 1'b0;
      if (run_done_valid) begin
        abort_want_q <= 1'b0;
      end else if ((abort_want_q || abort_due) && !run_valid_q && !abort_valid_q) begin
        abort_valid_q <= 1'b1;
        abort_want_q  <= 1'b0;
      end else if (abort_due) begin
        abort_want_q <= 1'b1;
      end
    end
  end

  // Run outcome into the guard pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_pipe_q <= '0;
      for (int k = 0; k < GUARD_LAT; k++) begin
        decide_tag_q[k] <= '0;
      end
    end else begin
      decide_pipe_q <= {
        decide_pipe_q[GUARD_LAT-2:0], run_done_take && !run_done.stopped && !run_done.converged
      };
      decide_tag_q[0] <= run_q.tag;
      for (int k = 1; k < GUARD_LAT; k++) begin
        decide_tag_q[k] <= decide_tag_q[k-1];
      end
    end
  end

  // Hand-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_valid_q <= 1'b0;
      handoff_q       <= '0;
    end else begin
      if (handoff_load) begin
        handoff_valid_q <= 1'b1;
        if (queue_first) begin
          handoff_q.status      <= status_head;
          handoff_q.tag         <= '0;
          handoff_q.status_only <= 1'b1;
          handoff_q.converged   <= 1'b0;
        end else begin
          handoff_q.status      <= entry_status(sect_q[head_tag], sect_q[head_tag].reason);
          handoff_q.tag         <= head_tag;
          handoff_q.status_only <= sect_q[head_tag].truncated;
          handoff_q.converged   <= sect_q[head_tag].converged;
        end
      end else if (handoff_ready) begin
        handoff_valid_q <= 1'b0;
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
      idle_q   <= (&free_mask) && status_empty && !handoff_valid_q && !output_busy
          && !receiving_q && !marker && !run_out_q && !job_valid;
      held_q <= 4'($countones(~free_mask));
      events_q <= events_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign alloc_valid   = marker && !untracked;
  assign alloc_tag     = new_tag;
  assign smp_sel       = smp_sel_q;
  assign run_valid     = run_valid_q;
  assign run           = run_q;
  assign abort_valid   = abort_valid_q;
  assign abort_tag     = run_q.tag;
  assign handoff_valid = handoff_valid_q;
  assign handoff       = handoff_q;
  assign idle          = idle_q;
  assign receiving     = receiving_q;
  assign held          = held_q;
  assign events        = events_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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
        if (cancel_valid && (cancel_tag == SET_SEL_W'(i))) begin
          in_flight[i] <= '0;
        end else begin
          in_flight[i] <= in_flight[i]
              + (SEG_W + 2)'(job_valid && job_ready && (job.tag == SET_SEL_W'(i)))
              - (SEG_W + 2)'(job_done_live && (job_done.tag == SET_SEL_W'(i)));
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
      marker && !untracked |-> (sect_q[new_tag].state == SECT_FREE) || victim_oh[new_tag])
  else $error("azr_sched: result set allocated twice");

  a_alloc_free_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker && !untracked && !trunc_hit && free_array_any |-> !array_taken[new_array])
  else $error("azr_sched: sample array allocated twice");

  a_arrays_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      holder_mask
  ) == $countones(
      array_taken
  ))
  else $error("azr_sched: two sectors hold one sample array");

  for (genvar i = 0; i < SETS; i++) begin : g_entry_checks
    logic retired;
    assign retired = (sect_q[i].state == SECT_RETIRED) || (sect_q[i].state == SECT_OUTPUT);

    a_retired_idle_engines :
    assert property (@(posedge clk) disable iff (!rst_n)
        retired && !cancel_pending[i] && !(cancel_valid && (cancel_tag == SET_SEL_W'(i)))
        |-> in_flight[i] == '0)
    else $error("azr_sched: retired sector %0d has a job in flight", i);

    a_retired_no_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        retired |-> !(run_out_q && !run_orphan_q && (run_q.tag == SET_SEL_W'(i))))
    else $error("azr_sched: retired sector %0d has a run", i);

    a_retired_no_array :
    assert property (@(posedge clk) disable iff (!rst_n) retired |-> !sect_q[i].has_smp)
    else $error("azr_sched: retired sector %0d holds a sample array", i);

    a_jobs_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        sect_q[i].jobs_done <= sect_q[i].jobs_issued)
    else $error("azr_sched: more jobs done than issued for sector %0d", i);

    a_gi_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) sect_q[i].gi <= 4'(GI_MAX))
    else $error("azr_sched: sector %0d beyond the global iteration limit", i);
  end

  // Only extrinsic values cross: a run reads the Le_det of a whole pass, and
  // a later pass reads the Le_ldpc of a completed end pass.
  a_run_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_load |-> sect_q[run_pick].jobs_done == JOBS_ALL)
  else $error("azr_sched: run started before its pass ended");

  // A job still offered when its sector lost the result set at a marker
  // belongs to that sector, not to the new one, and is cancelled once taken.
  a_later_after_end_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.first && !cancel_pending[job.tag] |-> sect_q[job.tag].ran)
  else $error("azr_sched: later pass without an end pass");

  a_later_pass_rule4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_load && |(job_oh & later_wait) && arrays_full |-> |(job_oh & loop_oldest) && rx_pass_ok)
  else $error("azr_sched: later pass started against the buffer rule");

  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && !run_ready |=> run_valid && $stable(
      run
  ))
  else $error("azr_sched: run changed while waiting");

  a_handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff
  ))
  else $error("azr_sched: hand-off changed while waiting");

  a_run_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) run_done_valid |-> run_out_q && !run_valid)
  else $error("azr_sched: run done without a run");

  a_abort_of_run :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> run_out_q && !run_valid)
  else $error("azr_sched: stop without a run");

  a_set_free_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_free_valid |-> set_free_tag < SET_SEL_W'(SETS) && sect_q[set_free_tag].state == SECT_OUTPUT)
  else $error("azr_sched: result set returned that was not sent");
`endif

endmodule
