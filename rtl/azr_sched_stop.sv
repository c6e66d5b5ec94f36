// ============================================================================
// azr_sched_stop.sv : stop times set by younger candidate sectors
// ============================================================================

module azr_sched_stop
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SETS       = RESULT_SETS,
    parameter  int SECTOR_LEN = SECTOR_CLOCKS,
    localparam int TAG_W      = $clog2(SETS),
    localparam int WORDS      = SECTOR_LEN / WORD_CLOCKS,
    localparam int WORDS_W    = $clog2(WORDS + 1),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Cap, allowance and LLR mode only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sector table view
    input  set_mask_t [   SETS-1:0] older,
    input  logic      [  SEQ_W-1:0] entry_seq     [SETS],
    input  set_mask_t               candidate,
    input  set_mask_t               first_open,
    input  set_mask_t               first_run,
    input  set_mask_t               first_lead,
    input  set_mask_t               converged_wait,
    input  set_mask_t               decoding,
    input  set_mask_t               fresh,
    input  set_mask_t               deadline_set,
    input  logic                    rx_valid,
    input  logic      [  TAG_W-1:0] rx_tag,
    input  logic      [WORDS_W-1:0] rx_words,
    // Sectors whose earliest stop time has been reached
    output set_mask_t               stop_due
);

  localparam int COUNT_W = $clog2(SETS + 1);
  localparam int DISTANCE_MAX = (1 << DISTANCE_W) - 1;

  // Stop-time bounds, clocks
  localparam int ITER_LEN = SECTOR_LEN / 16;
  localparam int RUN_EXTRA = sector_scaled(RUN_OVERHEAD, SECTOR_LEN);
  localparam int RUN_DRAIN = ITER_LEN + RUN_EXTRA;  // a stopped run's end
  localparam int LDPC_DRAIN = 2 * RUN_DRAIN;  // iterating run and the one behind it
  localparam int JOB_LEN = sector_scaled(JOB_CLOCKS, SECTOR_LEN);
  localparam int STOP_DRAIN = (JOB_LEN > LDPC_DRAIN) ? JOB_LEN : LDPC_DRAIN;
  localparam int FRAME_LEN = sector_scaled(FRAME_CLOCKS, SECTOR_LEN);
  localparam int SECTOR_OUT = sector_scaled(OUTER_CLOCKS, SECTOR_LEN) + FRAME_LEN;
  localparam int LLR_LEN = sector_scaled(LLR_CLOCKS, SECTOR_LEN);
  localparam int UNIT_W = $clog2(SECTOR_OUT + LLR_LEN + 1);
  localparam int COST_W = UNIT_W + DISTANCE_W;

  typedef logic signed [BUDGET_W-1:0] budget_t;
  typedef logic [DISTANCE_W-1:0] distance_t;

  // Deadlines stop counting here, far enough from the most negative value
  // that a bound can still be taken off without wrapping.
  localparam budget_t LEFT_FLOOR = budget_t'(-(1 << (BUDGET_W - 2)));

  // ==========================================================================
  // Configuration terms
  // ==========================================================================

  // Bounds of a candidate's remaining path by its phase and by the first
  // runs ahead of it, with its own frame included
  logic    [ITER_W-1:0] cap_first_eff;
  budget_t              allow_q;
  logic    [UNIT_W-1:0] unit_q;
  budget_t              before_run_q  [SETS];
  budget_t              in_run_q      [SETS];
  budget_t              after_run_q;

  assign cap_first_eff = (cfg.cap_first == '0) ? ITER_W'(1) : cfg.cap_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allow_q <= '0;
      unit_q  <= '0;
      for (int k = 0; k < SETS; k++) begin
        before_run_q[k] <= '0;
        in_run_q[k]     <= '0;
      end
      after_run_q <= '0;
    end else begin
      budget_t run_first;
      run_first = budget_t'(int'(cap_first_eff) * ITER_LEN + RUN_EXTRA);
      allow_q <= budget_t'(cfg.latency_allow);
      unit_q  <= UNIT_W'(SECTOR_OUT) + ((cfg.llr_mode == LLR_NONE) ? '0 : UNIT_W'(LLR_LEN));
      for (int k = 0; k < SETS; k++) begin
        before_run_q[k] <= budget_t'(LDPC_DRAIN + FRAME_LEN) + budget_t'(k + 1) * run_first;
        in_run_q[k] <= budget_t'(RUN_DRAIN + FRAME_LEN) + budget_t'(k + 1) * run_first;
      end
      after_run_q <= budget_t'(STOP_DRAIN + FRAME_LEN);
    end
  end

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  // Clocks left to each sector's deadline. The sector being received uses
  // the earliest clock at which its last word can be stored.
  budget_t left_q      [SETS];
  budget_t rx_budget_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        left_q[i] <= '0;
      end
      rx_budget_q <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (deadline_set[i]) begin
          left_q[i] <= allow_q;
        end else if (left_q[i] > LEFT_FLOOR) begin
          left_q[i] <= left_q[i] - 1'b1;
        end
      end
      rx_budget_q <= budget_t'((WORDS - 1 - int'(rx_words)) * WORD_CLOCKS + 1) + allow_q;
    end
  end

  // ==========================================================================
  // Candidate stage A: phase and first runs ahead
  // ==========================================================================

  // A new entry's deadline is valid two clocks after its marker, once the
  // word count of the sector being received has been reloaded, so the
  // entry joins the candidates only then.
  set_mask_t fresh_q;
  set_mask_t fresh_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= '0;
      fresh_late_q <= '0;
    end else begin
      fresh_q      <= fresh;
      fresh_late_q <= fresh_q;
    end
  end

  logic      [COUNT_W-1:0] ahead_a [SETS];
  logic                    in_run_a[SETS];
  logic                    after_a [SETS];
  budget_t                 left_a  [SETS];
  set_mask_t               cand_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        ahead_a[i]  <= '0;
        in_run_a[i] <= 1'b0;
        after_a[i]  <= 1'b0;
        left_a[i]   <= '0;
      end
      cand_a <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        logic [COUNT_W-1:0] count;
        count = '0;
        for (int j = 0; j < SETS; j++) begin
          if (j != i && first_open[j] && !first_lead[j] && older[j][i]) begin
            count = count + 1'b1;
          end
        end
        ahead_a[i]  <= count;
        in_run_a[i] <= first_run[i];
        after_a[i]  <= converged_wait[i];
        left_a[i]   <= (rx_valid && (rx_tag == TAG_W'(i))) ? rx_budget_q : left_q[i];
      end
      cand_a <= candidate & ~(fresh | fresh_q | fresh_late_q);
    end
  end

  // ==========================================================================
  // Candidate stage B: clocks from now to the candidate's own stop time
  // ==========================================================================

  // A marker can give a retired entry's set to a new sector in the same
  // clock, so each stage drops the entries being reallocated. Otherwise a
  // candidate or a stop of the previous occupant would apply to the new one.
  budget_t   slack_b[SETS];
  set_mask_t cand_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        slack_b[i] <= '0;
      end
      cand_b <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        budget_t bound;
        if (after_a[i]) begin
          bound = after_run_q;
        end else if (in_run_a[i]) begin
          bound = in_run_q[ahead_a[i]];
        end else begin
          bound = before_run_q[ahead_a[i]];
        end
        slack_b[i] <= left_a[i] - bound;
      end
      cand_b <= cand_a & ~fresh;
    end
  end

  // ==========================================================================
  // Candidate stage C: latest value since the sector became a candidate
  // ==========================================================================

  budget_t   slack_c[SETS];
  set_mask_t cand_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        slack_c[i] <= '0;
      end
      cand_c <= '0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (cand_c[i] && (slack_c[i] > slack_b[i])) begin
          slack_c[i] <= slack_c[i] - 1'b1;
        end else begin
          slack_c[i] <= slack_b[i];
        end
      end
      cand_c <= cand_b & candidate & ~fresh;
    end
  end

  // ==========================================================================
  // Pairs: frames of the sectors from the older one to the candidate
  // ==========================================================================

  distance_t              distance_p[SETS] [SETS];
  logic      [COST_W-1:0] cost_p    [SETS] [SETS];
  set_mask_t              hit_p     [SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int o = 0; o < SETS; o++) begin
        for (int y = 0; y < SETS; y++) begin
          distance_p[o][y] <= '0;
          cost_p[o][y]     <= '0;
        end
        hit_p[o] <= '0;
      end
    end else begin
      for (int o = 0; o < SETS; o++) begin
        for (int y = 0; y < SETS; y++) begin
          logic [SEQ_W-1:0] diff;
          diff = entry_seq[y] - entry_seq[o];
          distance_p[o][y] <= (diff > SEQ_W'(DISTANCE_MAX)) ? distance_t'(DISTANCE_MAX)
              : distance_t'(diff);
          cost_p[o][y] <= COST_W'(distance_p[o][y]) * COST_W'(unit_q);
          hit_p[o][y] <= (o != y) && older[o][y] && decoding[o] && !fresh[o] && cand_c[y]
              && (slack_c[y] <= budget_t'(cost_p[o][y]));
        end
      end
    end
  end

  // ==========================================================================
  // Stop
  // ==========================================================================

  set_mask_t stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= '0;
    end else begin
      for (int o = 0; o < SETS; o++) begin
        stop_q[o] <= (|hit_p[o]) && decoding[o] && !fresh[o];
      end
    end
  end

  assign stop_due = stop_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  for (genvar i = 0; i < SETS; i++) begin : g_checks
    budget_t slack_past;
    logic    cand_past;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slack_past <= '0;
        cand_past  <= 1'b0;
      end else begin
        slack_past <= slack_c[i];
        cand_past  <= cand_c[i];
      end
    end

    // A candidate's stop time is an absolute clock, so the clocks left to
    // it fall by one per clock at most.
    a_stop_time_never_earlier :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_c[i] && cand_past |-> slack_c[i] >= slack_past - budget_t'(1))
    else $error("azr_sched_stop: stop time of candidate %0d moved earlier", i);

    // The bound tables hold SETS entries and are read at the count of
    // first runs ahead, which leaves out the candidate itself.
    a_ahead_in_table :
    assert property (@(posedge clk) disable iff (!rst_n) int'(ahead_a[i]) < SETS)
    else $error("azr_sched_stop: bound table of candidate %0d read past its end", i);

    a_stop_only_older :
    assert property (@(posedge clk) disable iff (!rst_n) stop_due[i] |-> $past(decoding[i]))
    else $error("azr_sched_stop: stop of sector %0d that was not decoding", i);
  end

  a_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> int'(rx_tag) < SETS)
  else $error("azr_sched_stop: tag of the sector being received out of range");
  // verilator coverage_on
`endif

endmodule
