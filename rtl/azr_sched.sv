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
    input  logic                      later_ok,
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
    input  logic                      present_valid,
    input  logic        [  TAG_W-1:0] present_tag,
    output logic                      abandon_valid,
    output logic        [  TAG_W-1:0] abandon_tag,
    output logic                      idle,
    output logic                      receiving,
    output logic        [        3:0] held,
    output azr_events_t               events,
    input  logic                      output_busy,
    output logic                      alloc_valid,
    output logic        [  TAG_W-1:0] alloc_tag,
    output logic                      alloc_cancel,
    input  logic                      lms_valid,
    input  logic        [  SEQ_W-1:0] lms_source
);

  localparam int TAGS = 1 << TAG_W;  // index range of a tag

  // Table entries and the request structs keep the build's field widths.
  if ((ARRAY_W > SMP_SEL_W) || (TAG_W > SET_SEL_W) || (WORDS_W > WORD_IDX_W)) begin : g_size_error
    $error("azr_sched: sizes beyond the fields of the table and request structs");
  end

  // ==========================================================================
  // State
  // ==========================================================================

  sect_t                     sect_q       [SETS];
  sect_t                     sect_view    [TAGS];
  set_mask_t   [   SETS-1:0] older_q;
  logic        [  SEQ_W-1:0] seq_next_q;
  logic                      rx_valid_q;
  logic        [  TAG_W-1:0] rx_tag_q;
  logic                      receiving_q;
  logic        [WORDS_W-1:0] rx_words_q;
  logic        [ARRAY_W-1:0] smp_sel_q;
  logic                      idle_q;
  logic        [        3:0] held_q;
  azr_events_t               events_q;
  logic        [  TAG_W-1:0] job_done_tag;

  assign job_done_tag = TAG_W'(job_done.tag);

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

  set_mask_t                 free_mask;
  set_mask_t                 pending_mask;
  set_mask_t                 output_mask;
  set_mask_t                 presented_mask;
  set_mask_t                 holder_mask;
  set_mask_t                 ran_mask;
  logic        [ ARRAYS-1:0] array_taken;
  logic        [ARRAY_W-1:0] entry_smp        [SETS];
  logic        [  SEG_W-1:0] entry_seg        [SETS];
  logic        [  SEQ_W-1:0] entry_seq        [SETS];
  set_mask_t                 first_ready;
  set_mask_t                 later_ready;
  set_mask_t                 urgent;
  set_mask_t                 withdraw;
  set_mask_t                 first_wait;
  set_mask_t                 later_wait;
  set_mask_t                 in_run;
  set_mask_t                 stopping;
  set_mask_t                 first_open;
  set_mask_t                 candidate;
  set_mask_t                 decoding;
  set_mask_t                 cancel_pending;
  set_mask_t                 run_offered;
  logic                      rx_pass_ok;

  // ==========================================================================
  // Markers
  // ==========================================================================

  logic                      marker;
  set_mask_t                 trunc_oh;
  set_mask_t                 victim_oh;
  set_mask_t                 buf_full_oh;
  set_mask_t                 overflow_oh;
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
      .output_mask     (output_mask),
      .presented_mask  (presented_mask),
      .decoding        (decoding),
      .first_open      (first_open),
      .holder_mask     (holder_mask),
      .array_taken     (array_taken),
      .older           (older_q),
      .marker          (marker),
      .trunc_oh        (trunc_oh),
      .victim_oh       (victim_oh),
      .buf_full_oh     (buf_full_oh),
      .overflow_oh     (overflow_oh),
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
  set_mask_t revoke_oh;
  set_mask_t job_oh;
  set_mask_t job_count_oh;
  set_mask_t stop_near;
  set_mask_t stop_due;
  set_mask_t job_start;
  set_mask_t job_offered;
  logic      job_done_live;
  logic      job_done_take;

  assign revoke_oh = trunc_oh | victim_oh | buf_full_oh;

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
      .revoke        (revoke_oh),
      .stop_near     (stop_near),
      .stop_due      (stop_due),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done_tag  (job_done_tag),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .job_oh        (job_oh),
      .job_count_oh  (job_count_oh),
      .job_start     (job_start),
      .job_offered   (job_offered),
      .job_done_live (job_done_live),
      .cancel_pending(cancel_pending)
  );

  assign job_done_take = job_done_live && (sect_view[job_done_tag].state == SECT_PASS);

  // ==========================================================================
  // Credit pool and stop times
  // ==========================================================================

  logic credit_ok;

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
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .older     (older_q),
      .entry_seq (entry_seq),
      .candidate (candidate),
      .decoding  (decoding),
      .fresh     (marker ? new_oh : '0),
      .rx_valid  (rx_valid_q),
      .rx_tag    (rx_tag_q),
      .words     (evt.words),
      .words_done(evt.done),
      .stop_due  (stop_due),
      .stop_near (stop_near)
  );

  // ==========================================================================
  // LDPC runs
  // ==========================================================================

  set_mask_t run_load_oh;
  set_mask_t run_take_oh;
  logic      run_take_behind;
  set_mask_t run_done_oh;
  set_mask_t orphan;
  logic      runs_idle;

  azr_sched_run #(
      .run_t     (run_t),
      .run_done_t(run_done_t),
      .SETS      (SETS)
  ) u_run (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold           (marker),
      .cfg            (cfg),
      .older          (older_q),
      .first_wait     (first_wait),
      .later_wait     (later_wait),
      .in_run         (in_run),
      .stopping       (stopping),
      .victim_oh      (victim_oh),
      .new_oh         (marker && !untracked ? new_oh : '0),
      .run_valid      (run_valid),
      .run_ready      (run_ready),
      .later_ok       (later_ok),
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
      .orphan         (orphan),
      .runs_idle      (runs_idle)
  );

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
      .output_mask     (output_mask),
      .older           (older_q),
      .victim_oh       (victim_oh),
      .handoff_take_oh (handoff_take_oh),
      .handoff_valid   (handoff_valid),
      .handoff_ready   (handoff_ready),
      .handoff         (handoff),
      .abandon_valid   (abandon_valid),
      .abandon_tag     (abandon_tag)
  );

  // ==========================================================================
  // Sector table
  // ==========================================================================

  azr_sched_table #(
      .evt_t     (evt_t),
      .job_done_t(job_done_t),
      .run_done_t(run_done_t),
      .ARRAYS    (ARRAYS),
      .SETS      (SETS),
      .SECTOR_LEN(SECTOR_LEN)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .evt            (evt),
      .marker         (marker),
      .untracked      (untracked),
      .new_oh         (new_oh),
      .new_tag        (new_tag),
      .new_array      (new_array),
      .seq_next       (seq_next_q),
      .lms_valid      (lms_valid),
      .lms_source     (lms_source),
      .trunc_oh       (trunc_oh),
      .victim_oh      (victim_oh),
      .buf_full_oh    (buf_full_oh),
      .overflow_oh    (overflow_oh),
      .rx_valid       (rx_valid_q),
      .rx_tag         (rx_tag_q),
      .rx_words       (rx_words_q),
      .set_free_valid (set_free_valid),
      .set_free_tag   (set_free_tag),
      .present_valid  (present_valid),
      .present_tag    (present_tag),
      .stop_due       (stop_due),
      .rx_pass_ok     (rx_pass_ok),
      .job_oh         (job_count_oh),
      .job_start      (job_start),
      .job_offered    (job_offered),
      .cancel_pending (cancel_pending),
      .job_done_take  (job_done_take),
      .job_done       (job_done),
      .run_load_oh    (run_load_oh),
      .run_take_oh    (run_take_oh),
      .run_take_behind(run_take_behind),
      .run_done_valid (run_done_valid),
      .run_done       (run_done),
      .run_done_oh    (run_done_oh),
      .orphan         (orphan),
      .credit_ok      (credit_ok),
      .handoff_take_oh(handoff_take_oh),
      .entry          (sect_q),
      .older          (older_q),
      .free_mask      (free_mask),
      .pending_mask   (pending_mask),
      .output_mask    (output_mask),
      .presented_mask (presented_mask),
      .holder_mask    (holder_mask),
      .ran_mask       (ran_mask),
      .array_taken    (array_taken),
      .entry_smp      (entry_smp),
      .entry_seg      (entry_seg),
      .entry_seq      (entry_seq),
      .first_ready    (first_ready),
      .later_ready    (later_ready),
      .urgent         (urgent),
      .withdraw       (withdraw),
      .first_wait     (first_wait),
      .later_wait     (later_wait),
      .in_run         (in_run),
      .stopping       (stopping),
      .first_open     (first_open),
      .candidate      (candidate),
      .decoding       (decoding),
      .new_cancel     (new_cancel)
  );

  // Status and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q   <= 1'b1;
      held_q   <= '0;
      events_q <= '0;
    end else begin
      idle_q <= (&free_mask) && status_empty && !handoff_valid && !output_busy && !receiving_q
          && !marker && runs_idle && !job_valid;
      held_q <= 4'($countones(~free_mask));
      events_q <= '0;
      events_q.sector_in <= marker;
      events_q.lost <= lost;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // A set whose previous occupant has a cancel still to be sent, or gets
  // one at this marker, sees that cancel after the marker clock. azr_lms
  // takes it for the previous occupant and not for the new sector.
  assign alloc_valid  = marker && !untracked;
  assign alloc_tag    = new_tag;
  assign alloc_cancel = alloc_valid && |(new_oh & (cancel_pending | new_cancel));

  assign smp_sel      = smp_sel_q;
  assign idle         = idle_q;
  assign receiving    = receiving_q;
  assign held         = held_q;
  assign events       = events_q;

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

  // alloc_cancel tells azr_lms exactly whether a cancel of the set's
  // previous occupant follows the marker: one owed is sent before any
  // other use of the tag, and a set taken without one sees no cancel until
  // its new sector is cancelled itself.
  set_mask_t cancel_owed_q;
  set_mask_t cancel_none_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_owed_q <= '0;
      cancel_none_q <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (alloc_valid && (alloc_tag == TAG_W'(i))) begin
          cancel_owed_q[i] <= alloc_cancel;
          cancel_none_q[i] <= !alloc_cancel;
        end else begin
          if (cancel_valid && (cancel_tag == TAG_W'(i))) begin
            cancel_owed_q[i] <= 1'b0;
          end
          if (new_cancel[i]) begin
            cancel_none_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < SETS; i++) begin : g_alloc_cancel_checks
    a_alloc_cancel_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel_owed_q[i] |-> cancel_pending[i] || (cancel_valid && (cancel_tag == TAG_W'(i))))
    else $error("azr_sched: cancel owed to the previous occupant of set %0d not sent", i);

    a_alloc_no_cancel :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel_none_q[i] |-> !(cancel_valid && (cancel_tag == TAG_W'(i))))
    else $error("azr_sched: cancel of set %0d after a marker that announced none", i);
  end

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
      && (!present_valid || (int'(present_tag) < SETS))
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

    // The set of an overrun victim whose run goes on is written by no job
    // or run of its new sector until that run has reported.
    a_orphan_set_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        orphan[i] |-> !job_oh[i] && !job_start[i] && !run_load_oh[i])
    else $error("azr_sched: set %0d used before the run of its overrun victim ended", i);

    a_buffer_full_no_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_full_oh[i] |-> (in_flight[i] == '0) && !job_start[i])
    else $error("azr_sched: buffer-full marker cut a pass of sector %0d", i);
  end

  // A job still offered when its sector lost the result set at a marker
  // belongs to that sector, not to the new one, and is withdrawn or
  // cancelled once taken.
  a_later_after_end_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.first && !cancel_pending[TAG_W'(job.tag)] |-> sect_view[TAG_W'(job.tag)].ran)
  else $error("azr_sched: later pass without an end pass");

  // A status beat is presented once, for a sector that holds its set. A
  // presentation of a set that an overrun gave to a new sector would mean
  // that the victim's frame had gone out in full.
  a_present_of_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      present_valid |-> (int'(present_tag) < SETS) && (sect_view[present_tag].state == SECT_OUTPUT)
      && !sect_view[present_tag].presented)
  else
    $error("azr_sched: status beat of set %0d presented for no sector waiting on it", present_tag);

  a_abandon_of_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      abandon_valid |-> (int'(abandon_tag) < SETS) && !sect_view[abandon_tag].presented
      && (sect_view[abandon_tag].state != SECT_OUTPUT))
  else $error("azr_sched: abandon of set %0d that is not an overrun victim's", abandon_tag);

  a_set_free_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_free_valid |-> sect_view[set_free_tag].state == SECT_OUTPUT)
  else $error("azr_sched: result set returned that was not sent");
  // verilator coverage_on
`endif

endmodule
