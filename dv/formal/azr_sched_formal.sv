// ============================================================================
// azr_sched_formal.sv : scheduler in a free environment
// ============================================================================

// Scheduler with a free environment, the intake events framed as the intake
// frames them
module azr_sched_formal
  import azr_pkg::*;
(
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
    input logic                             run_done_req,
    input logic [$bits(azr_run_done_t)-1:0] run_done_bits,
    input logic                             handoff_ready,
    input logic                             set_free_valid,
    input logic [            SET_SEL_W-1:0] set_free_tag,
    input logic                             output_busy
);

  logic                            job_valid;
  logic                            cancel_valid;
  logic            [SET_SEL_W-1:0] cancel_tag;
  logic                            run_valid;
  azr_run_t                        run;

  // Outputs the environment does not read, and the job beyond its tag
  /* verilator lint_off UNUSEDSIGNAL */
  azr_job_t                        job;
  logic            [SMP_SEL_W-1:0] smp_sel;
  logic                            handoff_valid;
  azr_handoff_t                    handoff;
  logic                            idle;
  logic                            receiving;
  logic            [          3:0] held;
  azr_events_t                     events;
  /* verilator lint_on UNUSEDSIGNAL */

  // A sector ends with done or with the next marker, which then truncates it.
  logic                            rx_q;
  azr_intake_evt_t                 evt;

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
  localparam logic [WORD_IDX_W-1:0] WORDS_LAST = WORD_IDX_W'(SECTOR_WORDS - 1);

  always_comb begin
    evt        = '0;
    evt.start  = start_req;
    evt.trunc  = start_req && rx_q;
    evt.done   = done_req && rx_q && !start_req;
    evt.words  = (words > WORDS_LAST) ? WORDS_LAST : words;
    evt.erased = erased;
    if (evt.done) begin
      evt.words = WORD_IDX_W'(SECTOR_WORDS);
    end
  end

  // The detector reports only jobs it has taken, and may report one of a
  // cancelled sector up to the clock after the cancel. The LDPC decoder
  // takes one run at a time here and reports it with its own tag.
  logic          [RESULT_SETS-1:0][SEG_W:0] jobs_out_q;
  logic                                     cancel_q;
  logic          [  SET_SEL_W-1:0]          cancel_tag_q;
  logic                                     run_busy_q;
  logic          [  SET_SEL_W-1:0]          run_tag_q;
  logic                                     run_take_ready;
  azr_run_done_t                            run_done;
  logic                                     job_done_valid;
  logic                                     run_done_valid;
  azr_job_done_t                            job_done;

  assign job_done = azr_job_done_t'(job_done_bits);
  assign job_done_valid = job_done_req && (int'(job_done.tag) < RESULT_SETS)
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
      for (int i = 0; i < RESULT_SETS; i++) begin
        logic [SEG_W:0] count;
        count = jobs_out_q[i];
        if (job_valid && job_ready && (job.tag == SET_SEL_W'(unsigned'(i)))) begin
          count = count + 1'b1;
        end
        if (job_done_valid && (job_done.tag == SET_SEL_W'(unsigned'(i)))) begin
          count = count - 1'b1;
        end
        if (cancel_q && (cancel_tag_q == SET_SEL_W'(unsigned'(i)))) begin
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
  logic                 stop_valid;
  logic [SET_SEL_W-1:0] stop_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 alloc_valid;
  logic [SET_SEL_W-1:0] alloc_tag;

  azr_sched u_sched (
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
`endif

endmodule
