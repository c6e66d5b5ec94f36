// ============================================================================
// azr_sched_formal.sv : scheduler in a free environment
// ============================================================================

// Scheduler with a free environment, the intake events framed as the intake
// frames them
module azr_sched_formal
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int ARRAYS     = SAMPLE_ARRAYS,
    parameter  int SETS       = RESULT_SETS,
    parameter  int SECTOR_LEN = SECTOR_CLOCKS,
    localparam int ARRAY_W    = $clog2(ARRAYS),
    localparam int TAG_W      = $clog2(SETS),
    localparam int WORDS      = SECTOR_LEN / WORD_CLOCKS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [     $bits(azr_cfg_t)-1:0] cfg_bits,
    input logic                             start_req,
    input logic                             done_req,
    input logic [           WORD_IDX_W-1:0] words,
    input logic [                     11:0] erased,
    input logic                             job_ready,
    input logic                             job_done_req,
    input logic [$bits(azr_job_done_t)-1:0] job_done_bits,
    input logic                             run_ready,
    input logic                             later_ok,
    input logic                             run_done_req,
    input logic [$bits(azr_run_done_t)-1:0] run_done_bits,
    input logic                             handoff_ready,
    input logic                             set_free_valid,
    input logic [                TAG_W-1:0] set_free_tag,
    input logic                             present_req,
    input logic [                TAG_W-1:0] present_req_tag,
    input logic                             output_busy
);

  logic                          job_valid;
  logic                          cancel_valid;
  logic            [  TAG_W-1:0] cancel_tag;
  logic                          run_valid;
  azr_run_t                      run;

  // Outputs the environment does not read, and the job beyond its tag
  /* verilator lint_off UNUSEDSIGNAL */
  azr_job_t                      job;
  logic            [ARRAY_W-1:0] smp_sel;
  logic                          handoff_valid;
  azr_handoff_t                  handoff;
  logic                          idle;
  logic                          receiving;
  logic            [        3:0] held;
  azr_events_t                   events;
  /* verilator lint_on UNUSEDSIGNAL */

  // A sector ends with done or with the next marker, which then truncates it.
  logic                          rx_q;
  azr_intake_evt_t               evt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_q <= 1'b0;
    end else if (evt.start) begin
      rx_q <= 1'b1;
    end else if (evt.done) begin
      rx_q <= 1'b0;
    end
  end

  // The last word is stored in the clock of done, so the count reaches the
  // sector length only there.
  localparam logic [WORD_IDX_W-1:0] WORDS_LAST = WORD_IDX_W'(WORDS - 1);

  always_comb begin
    evt        = '0;
    evt.start  = start_req;
    evt.trunc  = start_req && rx_q;
    evt.done   = done_req && rx_q && !start_req;
    evt.words  = (words > WORDS_LAST) ? WORDS_LAST : words;
    evt.erased = erased;
    if (evt.done) begin
      evt.words = WORD_IDX_W'(WORDS);
    end
  end

  // The detector reports only jobs it has taken, and may report one of a
  // cancelled sector up to the clock after the cancel. The LDPC decoder
  // takes one run at a time here and reports it with its own tag.
  logic          [     SETS-1:0][SEG_W:0] jobs_out_q;
  logic                                   cancel_q;
  logic          [    TAG_W-1:0]          cancel_tag_q;
  logic                                   run_busy_q;
  logic          [SET_SEL_W-1:0]          run_tag_q;
  logic                                   run_take_ready;
  azr_run_done_t                          run_done;
  logic                                   job_done_valid;
  logic                                   run_done_valid;
  azr_job_done_t                          job_done;

  assign job_done = azr_job_done_t'(job_done_bits);
  assign job_done_valid = job_done_req && (int'(job_done.tag) < SETS)
      && (jobs_out_q[job_done.tag] != '0);
  assign run_done_valid = run_done_req && run_busy_q;
  assign run_take_ready = run_ready && !run_busy_q;

  always_comb begin
    run_done     = azr_run_done_t'(run_done_bits);
    run_done.tag = run_tag_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_out_q   <= '0;
      cancel_q     <= 1'b0;
      cancel_tag_q <= '0;
      run_busy_q   <= 1'b0;
      run_tag_q    <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        logic [SEG_W:0] count;
        count = jobs_out_q[i];
        if (job_valid && job_ready && (job.tag == SET_SEL_W'(unsigned'(i)))) begin
          count = count + 1'b1;
        end
        if (job_done_valid && (job_done.tag == SET_SEL_W'(unsigned'(i)))) begin
          count = count - 1'b1;
        end
        if (cancel_q && (cancel_tag_q == TAG_W'(unsigned'(i)))) begin
          count = '0;
        end
        jobs_out_q[i] <= count;
      end
      cancel_q     <= cancel_valid;
      cancel_tag_q <= cancel_tag;
      if (run_valid && run_take_ready) begin
        run_busy_q <= 1'b1;
        run_tag_q  <= run.tag;
      end else if (run_done_valid) begin
        run_busy_q <= 1'b0;
      end
    end
  end


  // Stops are not read by this environment.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             stop_valid;
  logic [TAG_W-1:0] stop_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // The output presents the status beat of a handed-off sector at most once,
  // in any clock after the hand-off, and never that of an abandoned one.
  logic             present_valid;
  logic             abandon_valid;
  logic [TAG_W-1:0] abandon_tag;

  assign present_valid = present_req && (int'(present_req_tag) < SETS)
      && (u_sched.sect_view[present_req_tag].state == SECT_OUTPUT)
      && !u_sched.sect_view[present_req_tag].presented;
  logic             alloc_valid;
  logic [TAG_W-1:0] alloc_tag;

  azr_sched #(
      .ARRAYS    (ARRAYS),
      .SETS      (SETS),
      .SECTOR_LEN(SECTOR_LEN)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (azr_cfg_t'(cfg_bits)),
      .evt           (evt),
      .smp_sel       (smp_sel),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .run_valid     (run_valid),
      .run_ready     (run_take_ready),
      .later_ok      (later_ok),
      .run           (run),
      .run_done_valid(run_done_valid),
      .run_done      (run_done),
      .stop_valid    (stop_valid),
      .stop_tag      (stop_tag),
      .handoff_valid (handoff_valid),
      .handoff_ready (handoff_ready),
      .handoff       (handoff),
      .set_free_valid(set_free_valid),
      .set_free_tag  (set_free_tag),
      .present_valid (present_valid),
      .present_tag   (present_req_tag),
      .abandon_valid (abandon_valid),
      .abandon_tag   (abandon_tag),
      .idle          (idle),
      .receiving     (receiving),
      .held          (held),
      .events        (events),
      .output_busy   (output_busy),
      .alloc_valid   (alloc_valid),
      .alloc_tag     (alloc_tag),
      .lms_valid     (1'b0),
      .lms_source    ('0)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

`ifdef AZR_OWN_REACH
  // One lifetime of set 0 from reset: a marker gives it a sector, a stop
  // time cuts it, and the set is handed off, sent and freed.
  logic [2:0] life_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_q <= '0;
    end else begin
      case (life_q)
        3'd0: life_q <= (u_sched.marker && !u_sched.untracked && u_sched.new_oh[0]) ? 3'd1 : 3'd0;
        3'd1: life_q <= u_sched.sect_q[0].stopped ? 3'd2 : 3'd1;
        3'd2: life_q <= (u_sched.sect_q[0].state == SECT_OUTPUT) ? 3'd3 : 3'd2;
        3'd3: life_q <= (u_sched.sect_q[0].state == SECT_FREE) ? 3'd4 : 3'd3;
        default: life_q <= life_q;
      endcase
    end
  end

  always_comb begin
    if (rst_n) begin
      c_lifetime : cover (life_q == 3'd4);
      // A handed-off victim abandoned, and a last-set retirement
      c_abandon : cover (abandon_valid);
      c_last_set : cover (u_sched.marker && (u_sched.overflow_oh != '0));
      // A marker passing over a presented holder to a younger victim
      c_skip_presented :
      cover (u_sched.marker && (u_sched.victim_oh != '0)
          && ((u_sched.presented_mask & ~u_sched.free_mask) != '0));
    end
  end
`endif

`ifdef AZR_SCHED_LEMMAS
  // Lemmas for the induction: the jobs this environment may still report
  // for a sector are jobs the scheduler counts as started and not done,
  // except while a cancel of the set is on its way.
  localparam logic [SEG_W:0] JOBS_ALL = (SEG_W + 1)'(SEGMENTS);

  logic            l_jobs;
  logic [SETS-1:0] stale_q;

  // A job of the set's previous sector, taken after a marker gave the set to
  // a new sector, counts as started for the new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (u_sched.u_table.sect_d[i].jobs_started == '0) begin
          stale_q[i] <= 1'b0;
        end else if (u_sched.job_start[i] && u_sched.u_dispatch.need_cancel_q[i]) begin
          stale_q[i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    l_jobs = (int'(u_sched.u_dispatch.cancel_tag_q) < SETS)
        && (int'(u_sched.u_dispatch.cancel_late_tag_q) < SETS)
        && (!u_sched.u_dispatch.job_valid_q || (int'(u_sched.u_dispatch.job_q.tag) < SETS))
        && (cancel_q == u_sched.u_dispatch.cancel_late_valid_q)
        && (cancel_tag_q == u_sched.u_dispatch.cancel_late_tag_q)
        && (cancel_valid == u_sched.u_dispatch.cancel_valid_q)
        && (!u_sched.rx_valid_q || (int'(u_sched.rx_words_q) < WORDS))
        && (rx_q == u_sched.receiving);
    for (int i = 0; i < SETS; i++) begin
      logic window;
      window = u_sched.u_dispatch.need_cancel_q[i]
          || (u_sched.u_dispatch.cancel_valid_q && (u_sched.u_dispatch.cancel_tag_q == TAG_W'(i)))
          || (cancel_q && (cancel_tag_q == TAG_W'(i)));
      if ((u_sched.sect_q[i].jobs_done + stale_q[i] > u_sched.sect_q[i].jobs_started)
          || (u_sched.sect_q[i].jobs_issued > JOBS_ALL)
          || (u_sched.sect_q[i].jobs_started > u_sched.sect_q[i].jobs_issued + stale_q[i])
          || (u_sched.u_dispatch.job_valid_q && (u_sched.u_dispatch.job_q.tag == SET_SEL_W'(i))
          && !u_sched.u_dispatch.need_cancel_q[i]
          && (u_sched.sect_q[i].jobs_started >= u_sched.sect_q[i].jobs_issued + stale_q[i]))) begin
        l_jobs = 1'b0;
      end
      if (!window && u_sched.u_dispatch.job_valid_q && (u_sched.u_dispatch.job_q.tag == SET_SEL_W'(i))
          && (u_sched.sect_q[i].state != SECT_PASS) && (u_sched.sect_q[i].state != SECT_RETIRED)) begin
        l_jobs = 1'b0;
      end
      if (!window && (jobs_out_q[i] != '0)
          && ((u_sched.sect_q[i].state != SECT_PASS)
          || (jobs_out_q[i] > (u_sched.sect_q[i].jobs_started - u_sched.sect_q[i].jobs_done))
          || (jobs_out_q[i] + stale_q[i]
          > (u_sched.sect_q[i].jobs_started - u_sched.sect_q[i].jobs_done)))) begin
        l_jobs = 1'b0;
      end
    end
  end

  // The decoder here holds one run, which the run unit counts, and a
  // sector never has a run offered while another of its set is running.
  logic l_runs;

  assign l_runs = (u_sched.u_run.runs_out_q == 2'(run_busy_q))
      && (!run_busy_q || ((int'(run_tag_q) < SETS) && (u_sched.u_run.orphan_q[run_tag_q]
      || (u_sched.sect_q[run_tag_q].state == SECT_RUN))))
      && !(run_valid && run_busy_q && (run.tag == run_tag_q));

  always_comb begin
    if (rst_n) begin
      l_jobs_a : assert (l_jobs);
`ifdef AZR_OWN_CANCEL
      l_runs_a : assert (l_runs);
`endif
    end
  end
`endif
`endif

endmodule
