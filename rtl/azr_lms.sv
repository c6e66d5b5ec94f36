// ============================================================================
// azr_lms.sv : equalizer taps and block sign-sign adaptation
// ============================================================================

module azr_lms
  import azr_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sample input, as it reaches the equalizer
    input  logic                                       in_beat,
    input  logic                                       in_mark,
    output logic signed     [ FIR_TAPS-1:0][TAP_W-1:0] taps,
    // Markers as the scheduler sees them, start and trunc only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_intake_evt_t                            evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       alloc_valid,
    input  logic            [SET_SEL_W-1:0]            alloc_tag,
    // The set's previous occupant is cancelled after the marker clock
    input  logic                                       alloc_cancel,
    // First-pass results
    input  logic                                       job_done_valid,
    input  azr_job_done_t                              job_done,
    input  logic                                       cancel_valid,
    input  logic            [SET_SEL_W-1:0]            cancel_tag,
    // Adaptation state at the marker now in evt
    output logic                                       lms_valid,
    output logic            [    SEQ_W-1:0]            lms_source
);

  localparam int TAGS = RESULT_SETS;
  localparam int RECS = 4;
  localparam int REC_W = 2;
  localparam int AGE_W = 15;
  localparam int LOG = 4;
  localparam int LOG_W = 2;
  localparam int JOBS_W = SEG_W + 1;
  localparam int DELTA_W = 3;
  localparam int TAP_MAX = 127;
  localparam int TAP_MIN = -128;

  // A sector's update is due at a marker 2 sectors after its own marker.
  localparam logic [AGE_W-1:0] AGE_DUE = AGE_W'(2 * SECTOR_CLOCKS - 1);
  localparam logic [AGE_W-1:0] AGE_SECTOR = AGE_W'(SECTOR_CLOCKS - 1);
  localparam logic [JOBS_W-1:0] JOBS_LAST = JOBS_W'(SEGMENTS - 1);

  typedef logic signed [FIR_TAPS-1:0][TAP_W-1:0] taps_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [REC_W-1:0] rec_t;

  // Sign of a tap gradient
  typedef struct packed {
    logic neg;
    logic nonzero;
  } sgn_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic taps_t apply_update(input taps_t base, input sgn_t [FIR_TAPS-1:0] sgn,
                                         input logic [3:0] step);
    taps_t result;
    for (int i = 0; i < FIR_TAPS; i++) begin
      logic signed [TAP_W+1:0] next;
      next = $signed({{2{base[i][TAP_W-1]}}, base[i]});
      if (sgn[i].nonzero) begin
        next = sgn[i].neg ? next + (TAP_W + 2)'(step) : next - (TAP_W + 2)'(step);
      end
      if (next > (TAP_W + 2)'(TAP_MAX)) begin
        next = (TAP_W + 2)'(TAP_MAX);
      end else if (next < (TAP_W + 2)'(TAP_MIN)) begin
        next = (TAP_W + 2)'(TAP_MIN);
      end
      result[i] = TAP_W'(next);
    end
    return result;
  endfunction

  // Sign extensions are spelled out, because a size cast of a selected
  // packed element does not keep its sign in every tool.
  function automatic grad_t widen_job(input logic [GRAD_JOB_W-1:0] value);
    return {{(GRAD_W - GRAD_JOB_W) {value[GRAD_JOB_W-1]}}, value};
  endfunction

  function automatic grad_t widen_delta(input logic [DELTA_W-1:0] value);
    return {{(GRAD_W - DELTA_W) {value[DELTA_W-1]}}, value};
  endfunction

  // Terms at a segment's positions S and S + 1 once the decisions at S - 1
  // and S - 2 are known, {d_(S-1), d_(S-2)} in tail.
  function automatic delta_t [FIR_TAPS-1:0] head_terms(input azr_grad_head_t head,
                                                       input logic [1:0] tail);
    delta_t [FIR_TAPS-1:0] delta;
    logic                  ok0;
    logic                  ok1;
    logic                  neg0;
    logic                  neg1;
    ok0  = !(|head.erased[2:0]);
    ok1  = !(|head.erased[3:1]);
    neg0 = head.err_neg0[tail];
    neg1 = head.err_neg1[tail[1]];
    for (int i = 0; i < FIR_TAPS; i++) begin
      delta[i] = '0;
      if (ok0) begin
        delta[i] = $signed(delta[i]) +
            ((neg0 == head.sign[FIR_TAPS-1-i]) ? delta_t'(1) : delta_t'(-1));
      end
      if (ok1) begin
        delta[i] = $signed(delta[i]) +
            ((neg1 == head.sign[FIR_TAPS-i]) ? delta_t'(1) : delta_t'(-1));
      end
    end
    return delta;
  endfunction

  // ==========================================================================
  // Sector records, in sequence order
  // ==========================================================================

  // A record is made at the marker on the equalizer side, bound to its result
  // set when the scheduler sees the marker, and completed when the first pass
  // has ended. A truncated sector's record is replaced by the next one.
  typedef struct packed {
    logic                 valid;
    logic [SEQ_W-1:0]     seq;
    logic [AGE_W-1:0]     age;    // beats after the marker beat
    logic                 bound;
    logic [SET_SEL_W-1:0] tag;
    logic                 held;   // set's previous occupant still ending its first pass
    logic                 dead;   // no update will come
    logic                 done;   // gradient complete
    sgn_t [FIR_TAPS-1:0]  sgn;
  } rec_s;

  rec_s              rec_q     [RECS];
  rec_t              head_q;
  logic  [  REC_W:0] count_q;
  logic  [SEQ_W-1:0] in_seq_q;
  logic  [AGE_W-1:0] rx_age_q;
  logic              rx_any_q;
  logic              rx_rec_q;
  logic              enable_q;
  logic              loaded_q;
  taps_t             taps_q;

  // Application at an accepted marker
  rec_t              rec0;
  rec_t              rec1;
  rec_t              rec_last;
  rec_t              rec_new;
  logic              due0;
  logic              due1;
  logic              apply0;
  logic              apply1;
  logic              step_on;
  logic              trunc_in;
  logic              replace;
  logic              pop_dead;
  logic  [  REC_W:0] pops;
  taps_t             taps_base;
  taps_t             taps_one;
  taps_t             taps_two;

  assign rec0 = head_q;
  assign rec1 = head_q + 1'b1;
  assign rec_last = head_q + REC_W'(count_q - 1'b1);
  assign step_on = (cfg.lms_step != '0);
  assign due0     = in_mark && (count_q != '0) && rec_q[rec0].valid && !rec_q[rec0].dead
      && (rec_q[rec0].age == AGE_DUE);
  assign due1     = due0 && (count_q > (REC_W + 1)'(1)) && rec_q[rec1].valid && !rec_q[rec1].dead
      && (rec_q[rec1].age == AGE_DUE);
  assign apply0 = due0 && rec_q[rec0].done && step_on;
  assign apply1 = due1 && rec_q[rec1].done && step_on;
  assign trunc_in = in_mark && rx_any_q && (rx_age_q < AGE_SECTOR);
  assign replace = trunc_in && rx_rec_q;
  assign pop_dead = !in_mark && (count_q != '0) && rec_q[rec0].dead;
  assign pops = (REC_W + 1)'(due0) + (REC_W + 1)'(due1) + (REC_W + 1)'(pop_dead);
  assign rec_new = replace ? rec_last : head_q + REC_W'(count_q);

  assign taps_base = (!loaded_q || (cfg.enable && !enable_q)) ? cfg.fir_tap : taps_q;
  assign taps_one = apply0 ? apply_update(taps_base, rec_q[rec0].sgn, cfg.lms_step) : taps_base;
  assign taps_two = apply1 ? apply_update(taps_one, rec_q[rec1].sgn, cfg.lms_step) : taps_one;
  assign taps = taps_q;

  // ==========================================================================
  // Result sets in their first pass
  // ==========================================================================

  logic           [     TAGS-1:0] active_q;
  logic           [     TAGS-1:0] pend_cancel_q;
  logic           [     TAGS-1:0] handover_q;
  logic           [   JOBS_W-1:0] jobs_q            [TAGS];
  grad_t          [ FIR_TAPS-1:0] grad_q            [TAGS];
  logic           [ SEGMENTS-1:0] head_valid_q      [TAGS];
  azr_grad_head_t                 head_mem_q        [TAGS] [SEGMENTS];
  logic           [ SEGMENTS-1:0] tail_valid_q      [TAGS];
  logic           [          1:0] tail_mem_q        [TAGS] [SEGMENTS];
  logic           [SET_SEL_W-1:0] last_tag_q;
  logic                           last_tracked_q;
  logic                           cancel_late_q;
  logic           [SET_SEL_W-1:0] cancel_late_tag_q;
  logic                           jd_valid_q;
  // The engine clocks of a job are for the scheduler.
  /* verilator lint_off UNUSEDSIGNAL */
  azr_job_done_t                  jd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           fin_valid_q;
  logic           [SET_SEL_W-1:0] fin_tag_q;
  logic           [    SEQ_W-1:0] eq_seq_q;

  logic                           jd_take;
  logic                           jd_live;
  logic                           handover;
  logic           [    SEG_W-1:0] jd_seg;
  logic           [SET_SEL_W-1:0] jd_tag;
  logic                           lo_hit;
  logic                           hi_hit;
  delta_t         [ FIR_TAPS-1:0] lo_delta;
  delta_t         [ FIR_TAPS-1:0] hi_delta;

  // Jobs of a sector that is being cancelled still report until the clock
  // after the cancel, and none of them may count toward a new sector.
  assign jd_take = job_done_valid && job_done.first && active_q[job_done.tag]
      && !pend_cancel_q[job_done.tag]
      && !(cancel_valid && (cancel_tag == job_done.tag))
      && !(cancel_late_q && (cancel_late_tag_q == job_done.tag));

  assign jd_seg = jd_q.seg;
  assign jd_tag = jd_q.tag;
  assign jd_live = jd_valid_q && active_q[jd_tag] && !pend_cancel_q[jd_tag];
  assign lo_hit = (jd_seg != '0) && tail_valid_q[jd_tag][jd_seg-1'b1];
  assign hi_hit = (jd_seg != SEG_W'(SEGMENTS - 1)) && head_valid_q[jd_tag][jd_seg+1'b1];
  assign lo_delta = head_terms(jd_q.head, tail_mem_q[jd_tag][jd_seg-1'b1]);
  assign hi_delta = head_terms(head_mem_q[jd_tag][jd_seg+1'b1], jd_q.tail_d);

  // A marker can give a set to a new sector while the last job of the
  // previous occupant's completed first pass is still being summed here.
  // That occupant keeps the set's sums until its gradient is complete in the
  // next clock, and the new sector's sums start then.
  assign handover = alloc_valid && !alloc_cancel && jd_live && (jd_tag == alloc_tag);

  // Record bound to a result set whose first pass is still open
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic open_rec(input rec_s r, input logic [SET_SEL_W-1:0] tag);
    return r.valid && r.bound && !r.done && !r.dead && (r.tag == tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Taps and records
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RECS; r++) begin
        rec_q[r] <= '0;
      end
      head_q   <= '0;
      count_q  <= '0;
      in_seq_q <= '0;
      rx_age_q <= '0;
      rx_any_q <= 1'b0;
      rx_rec_q <= 1'b0;
      enable_q <= 1'b0;
      loaded_q <= 1'b0;
      taps_q   <= '0;
    end else begin
      enable_q <= cfg.enable;
      loaded_q <= 1'b1;
      if (!loaded_q || (cfg.enable && !enable_q) || in_mark) begin
        taps_q <= taps_two;
      end

      // Ages count beats
      if (in_beat) begin
        for (int r = 0; r < RECS; r++) begin
          if (rec_q[r].age != AGE_DUE) begin
            rec_q[r].age <= rec_q[r].age + 1'b1;
          end
        end
        if (rx_age_q != AGE_DUE) begin
          rx_age_q <= rx_age_q + 1'b1;
        end
      end

      // Binding as the scheduler sees the marker
      if (evt.start) begin
        for (int r = 0; r < RECS; r++) begin
          if (rec_q[r].valid && (rec_q[r].seq == eq_seq_q)) begin
            rec_q[r].bound <= alloc_valid;
            rec_q[r].tag   <= alloc_tag;
            rec_q[r].held  <= handover;
            rec_q[r].dead  <= !alloc_valid;
          end
          // Only a previous occupant that the scheduler cancels has its first
          // pass cut. One whose pass has completed ends it here within two
          // clocks and gives its update.
          if (alloc_cancel && open_rec(rec_q[r], alloc_tag)) begin
            rec_q[r].dead <= 1'b1;
          end
        end
      end

      // A cancel ends a first pass that is still open
      if (cancel_valid && !pend_cancel_q[cancel_tag] && active_q[cancel_tag]) begin
        for (int r = 0; r < RECS; r++) begin
          if (open_rec(rec_q[r], cancel_tag)) begin
            rec_q[r].dead <= 1'b1;
          end
        end
      end

      // Gradient complete, for the record of the set's previous occupant
      // when the set has been handed over
      if (fin_valid_q) begin
        for (int r = 0; r < RECS; r++) begin
          if (rec_q[r].held && (rec_q[r].tag == fin_tag_q)) begin
            rec_q[r].held <= 1'b0;
          end
          if (open_rec(rec_q[r], fin_tag_q) && !rec_q[r].held) begin
            rec_q[r].done <= 1'b1;
            for (int i = 0; i < FIR_TAPS; i++) begin
              rec_q[r].sgn[i].neg     <= grad_q[fin_tag_q][i][GRAD_W-1];
              rec_q[r].sgn[i].nonzero <= (grad_q[fin_tag_q][i] != '0);
            end
          end
        end
      end

      // Records leave at their marker, or at once when dead
      if (due0) begin
        rec_q[rec0].valid <= 1'b0;
      end
      if (due1) begin
        rec_q[rec1].valid <= 1'b0;
      end
      if (pop_dead) begin
        rec_q[rec0].valid <= 1'b0;
        if (count_q == (REC_W + 1)'(1)) begin
          rx_rec_q <= 1'b0;
        end
      end
      head_q <= head_q + REC_W'(pops);

      // New sector on the equalizer side
      if (in_mark) begin
        rec_q[rec_new]       <= '0;
        rec_q[rec_new].valid <= 1'b1;
        rec_q[rec_new].seq   <= in_seq_q;
        in_seq_q             <= in_seq_q + 1'b1;
        rx_age_q             <= '0;
        rx_any_q             <= 1'b1;
        rx_rec_q             <= 1'b1;
        count_q              <= count_q - pops + (REC_W + 1)'(!replace);
      end else begin
        count_q <= count_q - pops;
      end
    end
  end

  // ==========================================================================
  // Gradient sums
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q          <= '0;
      pend_cancel_q     <= '0;
      handover_q        <= '0;
      last_tag_q        <= '0;
      last_tracked_q    <= 1'b0;
      cancel_late_q     <= 1'b0;
      cancel_late_tag_q <= '0;
      jd_valid_q        <= 1'b0;
      jd_q              <= '0;
      fin_valid_q       <= 1'b0;
      fin_tag_q         <= '0;
      eq_seq_q          <= '0;
      for (int t = 0; t < TAGS; t++) begin
        jobs_q[t]       <= '0;
        grad_q[t]       <= '0;
        head_valid_q[t] <= '0;
        tail_valid_q[t] <= '0;
      end
    end else begin
      cancel_late_q     <= cancel_valid;
      cancel_late_tag_q <= cancel_tag;
      jd_valid_q        <= jd_take;
      if (jd_take) begin
        jd_q <= job_done;
      end
      fin_valid_q <= 1'b0;

      // One segment in, combined with its neighbours where they are known
      if (jd_live) begin
        for (int i = 0; i < FIR_TAPS; i++) begin
          grad_q[jd_tag][i] <= grad_q[jd_tag][i] + widen_job(jd_q.grad[i]) +
              widen_delta(lo_hit ? lo_delta[i] : '0) + widen_delta(hi_hit ? hi_delta[i] : '0);
        end
        if (!lo_hit && (jd_seg != '0)) begin
          head_valid_q[jd_tag][jd_seg] <= 1'b1;
        end
        if (!hi_hit && (jd_seg != SEG_W'(SEGMENTS - 1))) begin
          tail_valid_q[jd_tag][jd_seg] <= 1'b1;
        end
        jobs_q[jd_tag] <= jobs_q[jd_tag] + 1'b1;
        if (jobs_q[jd_tag] == JOBS_LAST) begin
          fin_valid_q <= 1'b1;
          fin_tag_q   <= jd_tag;
        end
      end
      // A handed-over set starts the new sector's sums once the previous
      // occupant's gradient is complete.
      if (fin_valid_q) begin
        if (handover_q[fin_tag_q]) begin
          handover_q[fin_tag_q]   <= 1'b0;
          jobs_q[fin_tag_q]       <= '0;
          grad_q[fin_tag_q]       <= '0;
          head_valid_q[fin_tag_q] <= '0;
          tail_valid_q[fin_tag_q] <= '0;
        end else begin
          active_q[fin_tag_q] <= 1'b0;
        end
      end

      // Cancels
      if (cancel_valid) begin
        if (pend_cancel_q[cancel_tag]) begin
          pend_cancel_q[cancel_tag] <= 1'b0;
        end else begin
          active_q[cancel_tag] <= 1'b0;
        end
      end

      // Markers: truncation of the sector before, then the new sector
      if (evt.start) begin
        eq_seq_q <= eq_seq_q + 1'b1;
        if (evt.trunc && last_tracked_q) begin
          active_q[last_tag_q]      <= 1'b0;
          pend_cancel_q[last_tag_q] <= 1'b1;
        end
        last_tracked_q <= alloc_valid;
        if (alloc_valid) begin
          last_tag_q          <= alloc_tag;
          active_q[alloc_tag] <= 1'b1;
          if (handover) begin
            handover_q[alloc_tag] <= 1'b1;
          end else begin
            jobs_q[alloc_tag]       <= '0;
            grad_q[alloc_tag]       <= '0;
            head_valid_q[alloc_tag] <= '0;
            tail_valid_q[alloc_tag] <= '0;
          end
          // The scheduler's next cancel of the set is its previous
          // occupant's, whatever pass that occupant was in, and the new
          // sector's first pass ignores it.
          pend_cancel_q[alloc_tag] <= alloc_cancel;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (jd_live) begin
      if (!lo_hit && (jd_seg != '0)) begin
        head_mem_q[jd_tag][jd_seg] <= jd_q.head;
      end
      if (!hi_hit && (jd_seg != SEG_W'(SEGMENTS - 1))) begin
        tail_mem_q[jd_tag][jd_seg] <= jd_q.tail_d;
      end
    end
  end

  // ==========================================================================
  // Adaptation state for the status beat
  // ==========================================================================

  // Updates are applied on the equalizer side and named in the status of the
  // sector whose marker applied them, which the scheduler sees some beats
  // later, so they wait in a short queue.
  logic [SEQ_W-1:0] log_at_q       [LOG];
  logic [SEQ_W-1:0] log_src_q      [LOG];
  logic [LOG_W-1:0] log_head_q;
  logic [  LOG_W:0] log_count_q;
  logic             shown_valid_q;
  logic [SEQ_W-1:0] shown_source_q;
  logic             log_push;
  logic             log_match;

  assign log_push  = apply0 || apply1;
  assign log_match = (log_count_q != '0) && (log_at_q[log_head_q] == eq_seq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_head_q     <= '0;
      log_count_q    <= '0;
      shown_valid_q  <= 1'b0;
      shown_source_q <= '0;
      for (int l = 0; l < LOG; l++) begin
        log_at_q[l]  <= '0;
        log_src_q[l] <= '0;
      end
    end else begin
      if (log_push) begin
        log_at_q[log_head_q+LOG_W'(log_count_q)]  <= in_seq_q;
        log_src_q[log_head_q+LOG_W'(log_count_q)] <= apply1 ? rec_q[rec1].seq : rec_q[rec0].seq;
      end
      if (evt.start && log_match) begin
        shown_valid_q  <= 1'b1;
        shown_source_q <= log_src_q[log_head_q];
        log_head_q     <= log_head_q + 1'b1;
      end
      log_count_q <= log_count_q + (LOG_W + 1)'(log_push) - (LOG_W + 1)'(evt.start && log_match);
    end
  end

  assign lms_valid  = log_match ? 1'b1 : shown_valid_q;
  assign lms_source = log_match ? log_src_q[log_head_q] : shown_source_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_first_pass_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      due0 |-> rec_q[rec0].done && (!due1 || rec_q[rec1].done))
  else $error("azr_lms: first pass of a sector not complete at its update marker");

  a_due_behind_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_mark && (count_q > (REC_W + 1)'(1)) && rec_q[rec0].dead |->
      rec_q[rec1].age != AGE_DUE)
  else $error("azr_lms: update due behind a record not yet dropped");

  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_mark && !replace |-> (count_q - pops) < (REC_W + 1)'(RECS))
  else $error("azr_lms: sector records overflow");

  a_log_room :
  assert property (@(posedge clk) disable iff (!rst_n) log_push |-> log_count_q < (LOG_W + 1)'(LOG))
  else $error("azr_lms: update log overflow");

  a_marker_order :
  assert property (@(posedge clk) disable iff (!rst_n) evt.start |-> eq_seq_q != in_seq_q)
  else $error("azr_lms: scheduler marker ahead of the equalizer");

  // The result-set state has RESULT_SETS entries, fewer than a tag can name.
  a_tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!alloc_valid || (int'(alloc_tag) < TAGS))
      && (!job_done_valid || (int'(job_done.tag) < TAGS))
      && (!cancel_valid || (int'(cancel_tag) < TAGS))
      && (!jd_valid_q || (int'(jd_tag) < TAGS))
      && (!fin_valid_q || (int'(fin_tag_q) < TAGS))
      && (!last_tracked_q || (int'(last_tag_q) < TAGS)))
  else $error("azr_lms: result-set state indexed past its end");

  // A set taken without a cancel of its previous occupant is either done
  // with that occupant's first pass or ends it within two clocks.
  a_alloc_without_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_cancel && active_q[alloc_tag] && !pend_cancel_q[alloc_tag]
      |-> handover || (fin_valid_q && (fin_tag_q == alloc_tag)))
  else $error("azr_lms: set %0d taken while its previous occupant's first pass is open", alloc_tag);

  // A pending cancel of a set's previous occupant is one the scheduler
  // still owes, and a cut first pass has no last job left to sum.
  a_alloc_pending_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && pend_cancel_q[alloc_tag] |-> alloc_cancel
      || (cancel_valid && (cancel_tag == alloc_tag)))
  else $error("azr_lms: set %0d taken with a pending cancel the scheduler does not owe", alloc_tag);

  a_alloc_cancel_no_last_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_cancel && jd_live && (jd_tag == alloc_tag) |-> jobs_q[jd_tag] != JOBS_LAST)
  else $error("azr_lms: first pass of set %0d cut in the clock of its last job", alloc_tag);

  a_handover_last_job :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> jobs_q[jd_tag] == JOBS_LAST)
  else $error("azr_lms: set handed over before its previous occupant's last job");

  a_jobs_range :
  assert property (@(posedge clk) disable iff (!rst_n) jd_live |-> jobs_q[jd_tag] <= JOBS_LAST)
  else $error("azr_lms: more first-pass jobs than segments");

  for (genvar t = 0; t < TAGS; t++) begin : g_grad_range
    for (genvar i = 0; i < FIR_TAPS; i++) begin : g_tap
      a_grad_range :
      assert property (@(posedge clk) disable iff (!rst_n) ($signed(
          grad_q[t][i]
      ) <= $signed(
          grad_t'(N_BITS)
      )) && ($signed(
          grad_q[t][i]
      ) >= -$signed(
          grad_t'(N_BITS)
      )))
      else $error("azr_lms: gradient sum out of range");
    end
  end
  // verilator coverage_on
`endif

endmodule
