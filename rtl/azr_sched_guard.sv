// ============================================================================
// azr_sched_guard.sv : credit pool, deadlines and latency guard
// ============================================================================

module azr_sched_guard
  import azr_pkg::*;
  import azr_sched_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Caps, limits and budgets only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       marker,
    input  logic                       job_charge_valid,
    input  logic      [          15:0] job_charge,
    input  logic                       run_charge_valid,
    input  logic      [          15:0] run_charge,
    // Sector table view
    input  set_mask_t [      SETS-1:0] older,
    input  logic      [ SET_SEL_W-1:0] run_tag,
    input  set_mask_t                  young_first,
    input  set_mask_t                  young_retired,
    input  logic      [       SEG_W:0] entry_jobs      [SETS],
    input  set_mask_t                  deadline_set,
    input  logic                       rx_valid,
    input  logic      [ SET_SEL_W-1:0] rx_tag,
    input  logic      [WORD_IDX_W-1:0] rx_words,
    // Results, GUARD_LAT clocks after the table view
    output logic                       credit_ok,
    output logic                       guard_ok,
    output logic      [    ITER_W-1:0] guard_cap,
    // Rule 4, one clock after rx_words
    output logic                       rx_pass_ok
);

  localparam int ENGINE_W = 24;
  localparam int DECODER_W = 20;
  localparam int CAPS = 1 << ITER_W;

  typedef logic signed [BUDGET_W-1:0] budget_t;
  typedef logic signed [ENGINE_W-1:0] engine_t;
  typedef logic signed [DECODER_W-1:0] decoder_t;

  localparam budget_t BUDGET_MIN = {1'b1, {(BUDGET_W - 1) {1'b0}}};
  localparam int YOUNGER = SETS - 1;
  localparam int ROUND_SHIFT = $clog2(E);
  localparam int ROUND_W = $clog2(ROUNDS + 1);

  // Iterations of the capped run, the guard's thresholds
  function automatic budget_t threshold(int c);
    return budget_t'(c * ITER_CLOCKS);
  endfunction

  // ==========================================================================
  // Configuration terms
  // ==========================================================================

  logic     [ITER_W-1:0] cap_first_eff;
  logic     [ITER_W-1:0] cap_later_eff;
  budget_t               allow_q;
  budget_t               run_first;
  budget_t               need_first_q   [ YOUNGER];
  budget_t               need_retired_q;
  budget_t               need_path_q    [ROUNDS+1];
  logic                  own_ok_q;
  engine_t               engine_cap_q;
  decoder_t              decoder_cap_q;
  decoder_t              run_later_q;

  assign cap_first_eff = (cfg.cap_first == '0) ? ITER_W'(1) : cfg.cap_first;
  assign cap_later_eff = (cfg.cap_later == '0) ? ITER_W'(1) : cfg.cap_later;
  assign run_first = budget_t'(int'(cap_first_eff) * ITER_CLOCKS + RUN_OVERHEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allow_q <= '0;
      for (int k = 0; k < YOUNGER; k++) begin
        need_first_q[k] <= '0;
      end
      need_retired_q <= '0;
      for (int r = 0; r <= ROUNDS; r++) begin
        need_path_q[r] <= '0;
      end
      own_ok_q      <= 1'b0;
      engine_cap_q  <= '0;
      decoder_cap_q <= '0;
      run_later_q   <= '0;
    end else begin
      allow_q <= budget_t'(cfg.latency_allow);

      // Later pass, run overhead and output, plus the first runs queued behind
      for (int k = 0; k < YOUNGER; k++) begin
        need_first_q[k] <= budget_t'(LATER_PASS + RUN_OVERHEAD + OUT_CLOCKS)
            + budget_t'(k + 1) * run_first;
      end
      need_retired_q <= budget_t'(LATER_PASS + RUN_OVERHEAD + OUT_CLOCKS);

      // First pass finished behind the later pass, then its own run. The
      // later pass time covers one round of the remaining first-pass jobs.
      need_path_q[0] <= BUDGET_MIN;
      for (int r = 1; r <= ROUNDS; r++) begin
        need_path_q[r] <= budget_t'(LATER_PASS + (r - 1) * JOB_CLOCKS + OUT_CLOCKS) + run_first;
      end
      own_ok_q <= allow_q >= budget_t'(FIRST_TAIL + OUT_CLOCKS) + run_first;
      engine_cap_q <= engine_t'(int'(cfg.pool_sectors) * ENGINE_CREDIT);
      decoder_cap_q <= decoder_t'(int'(cfg.pool_sectors) * DECODER_CREDIT);
      run_later_q <= decoder_t'(int'(cap_later_eff) * ITER_CLOCKS + RUN_OVERHEAD);
    end
  end

  // ==========================================================================
  // Credit pool
  // ==========================================================================

  logic                     job_charge_q;
  logic     [         15:0] job_clocks_q;
  logic                     run_charge_q;
  logic     [         15:0] run_clocks_q;
  logic                     marker_q;
  engine_t                  engine_q;
  decoder_t                 decoder_q;
  engine_t                  engine_d;
  decoder_t                 decoder_d;
  logic     [GUARD_LAT-3:0] credit_pipe;

  always_comb begin
    engine_d = engine_q - (job_charge_q ? engine_t'(job_clocks_q) : '0)
        + (marker_q ? engine_t'(ENGINE_CREDIT) : '0);
    decoder_d = decoder_q - (run_charge_q ? decoder_t'(run_clocks_q) : '0)
        + (marker_q ? decoder_t'(DECODER_CREDIT) : '0);
    if (engine_d > engine_cap_q) begin
      engine_d = engine_cap_q;
    end
    if (decoder_d > decoder_cap_q) begin
      decoder_d = decoder_cap_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_charge_q <= 1'b0;
      job_clocks_q <= '0;
      run_charge_q <= 1'b0;
      run_clocks_q <= '0;
      marker_q     <= 1'b0;
      engine_q     <= '0;
      decoder_q    <= '0;
      credit_pipe  <= '0;
    end else begin
      job_charge_q <= job_charge_valid;
      job_clocks_q <= job_charge;
      run_charge_q <= run_charge_valid;
      run_clocks_q <= run_charge;
      marker_q <= marker;
      engine_q <= engine_d;
      decoder_q <= decoder_d;
      credit_pipe <= {
        credit_pipe[GUARD_LAT-4:0], (engine_q >= engine_t'(PASS_COST)) && (decoder_q >= run_later_q)
      };
    end
  end

  assign credit_ok = credit_pipe[GUARD_LAT-3];

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  // Clocks left to each sector's deadline. The sector being received uses
  // the earliest time its last word can be stored.
  budget_t budget_q   [SETS];
  budget_t rx_left_q;
  budget_t rx_budget_q;
  logic    rx_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        budget_q[i] <= '0;
      end
      rx_left_q   <= '0;
      rx_budget_q <= '0;
      rx_pass_q   <= 1'b0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (deadline_set[i]) begin
          budget_q[i] <= allow_q;
        end else if (budget_q[i] != BUDGET_MIN) begin
          budget_q[i] <= budget_q[i] - 1'b1;
        end
      end
      rx_left_q   <= budget_t'((SECTOR_WORDS - int'(rx_words)) * WORD_CLOCKS);
      // Two clocks old, so two clocks are taken off
      rx_budget_q <= rx_left_q + allow_q - budget_t'(2);
      rx_pass_q   <= rx_valid && ((SECTOR_WORDS - int'(rx_words)) * WORD_CLOCKS >= PASS_TIME);
    end
  end

  assign rx_pass_ok = rx_pass_q;

  // ==========================================================================
  // Guard pipeline
  // ==========================================================================

  // Stage A: margin of every younger sector after its own need, and whether
  // its first pass and run fit behind the later pass
  set_mask_t older_s;
  set_mask_t first_s;
  set_mask_t cand_a;
  set_mask_t path_ok_a;
  budget_t   margin_a  [SETS];

  assign older_s = older[run_tag];
  assign first_s = older_s & young_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_a    <= '0;
      path_ok_a <= '0;
      for (int i = 0; i < SETS; i++) begin
        margin_a[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SETS; i++) begin
        logic                          rx_here;
        budget_t                       left;
        logic    [$clog2(YOUNGER)-1:0] ahead;
        logic    [        ROUND_W-1:0] rounds;
        budget_t                       need;
        rx_here = rx_valid && (rx_tag == SET_SEL_W'(i));
        left = rx_here ? rx_budget_q : budget_q[i];

        // First runs of younger sectors ahead of this one
        ahead = '0;
        for (int j = 0; j < SETS; j++) begin
          if (j != i && first_s[j] && older[j][i]) begin
            ahead = ahead + 1'b1;
          end
        end
        need = young_retired[i] ? need_retired_q : need_first_q[ahead];

        // Job rounds left of the first pass, rounded up
        rounds = ROUND_W'(((SEG_W + 2)'(SEGMENTS) - (SEG_W + 2)'(entry_jobs[i])
            + (SEG_W + 2)'(E - 1)) >> ROUND_SHIFT);

        cand_a[i] <= older_s[i] && (young_first[i] || young_retired[i]);
        path_ok_a[i] <= !first_s[i] || (own_ok_q && (left >= need_path_q[rounds]));
        margin_a[i] <= left - need;
      end
    end
  end

  // Stages B1 and B2: least margin
  logic    any_b1 [3];
  budget_t min_b1 [3];
  logic    ok_b1  [3];
  logic    any_b2;
  budget_t min_b2;
  logic    ok_b2;

  function automatic budget_t pick_min(logic a_valid, budget_t a, logic b_valid, budget_t b);
    if (!a_valid) begin
      return b;
    end
    if (!b_valid) begin
      return a;
    end
    return (a < b) ? a : b;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 3; k++) begin
        any_b1[k] <= 1'b0;
        min_b1[k] <= '0;
        ok_b1[k]  <= 1'b0;
      end
      any_b2 <= 1'b0;
      min_b2 <= '0;
      ok_b2  <= 1'b0;
    end else begin
      ok_b1[0] <= path_ok_a[0] && path_ok_a[1];
      ok_b1[1] <= path_ok_a[2] && path_ok_a[3];
      ok_b1[2] <= path_ok_a[4];
      ok_b2 <= ok_b1[0] && ok_b1[1] && ok_b1[2];
      any_b1[0] <= cand_a[0] || cand_a[1];
      min_b1[0] <= pick_min(cand_a[0], margin_a[0], cand_a[1], margin_a[1]);
      any_b1[1] <= cand_a[2] || cand_a[3];
      min_b1[1] <= pick_min(cand_a[2], margin_a[2], cand_a[3], margin_a[3]);
      any_b1[2] <= cand_a[4];
      min_b1[2] <= margin_a[4];
      any_b2 <= any_b1[0] || any_b1[1] || any_b1[2];
      min_b2 <= pick_min(
          any_b1[2],
          min_b1[2],
          any_b1[0] || any_b1[1],
          pick_min(
              any_b1[0], min_b1[0], any_b1[1], min_b1[1])
      );
    end
  end

  // Stage C: caps that fit before the earliest deadline
  logic [CAPS-1:1] fit_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_c <= '0;
    end else begin
      for (int c = 1; c < CAPS; c++) begin
        fit_c[c] <= !any_b2 || (ok_b2 && (min_b2 >= threshold(c)));
      end
    end
  end

  // Stage D: largest fitting cap up to the later cap
  logic              guard_ok_q;
  logic [ITER_W-1:0] guard_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_ok_q  <= 1'b0;
      guard_cap_q <= ITER_W'(1);
    end else begin
      logic [ITER_W-1:0] cap;
      cap = ITER_W'(1);
      for (int c = 1; c < CAPS; c++) begin
        if (fit_c[c] && (ITER_W'(c) <= cap_later_eff)) begin
          cap = ITER_W'(c);
        end
      end
      guard_ok_q  <= fit_c[1];
      guard_cap_q <= cap;
    end
  end

  assign guard_ok  = guard_ok_q;
  assign guard_cap = guard_cap_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Shadow of the pool without the limit, to check the arithmetic
  engine_t  engine_shadow;
  decoder_t decoder_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_shadow  <= '0;
      decoder_shadow <= '0;
    end else begin
      engine_shadow <= engine_q - (job_charge_q ? engine_t'(job_clocks_q) : '0)
          + (marker_q ? engine_t'(ENGINE_CREDIT) : '0);
      decoder_shadow <= decoder_q - (run_charge_q ? decoder_t'(run_clocks_q) : '0)
          + (marker_q ? decoder_t'(DECODER_CREDIT) : '0);
    end
  end

  a_engine_limit :
  assert property (@(posedge clk) disable iff (!rst_n) engine_q <= engine_cap_q || $changed(
      engine_cap_q
  ) || $past(
      !rst_n
  ))
  else $error("azr_sched_guard: engine credit above its limit");

  a_decoder_limit :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_q <= decoder_cap_q || $changed(
      decoder_cap_q
  ) || $past(
      !rst_n
  ))
  else $error("azr_sched_guard: decoder credit above its limit");

  a_engine_sum :
  assert property (@(posedge clk) disable iff (!rst_n) engine_q == ((engine_shadow > $past(
      engine_cap_q
  )) ? $past(
      engine_cap_q
  ) : engine_shadow) || $past(
      !rst_n
  ))
  else $error("azr_sched_guard: engine credit is not the sum of additions and charges");

  a_decoder_sum :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_q == ((decoder_shadow > $past(
      decoder_cap_q
  )) ? $past(
      decoder_cap_q
  ) : decoder_shadow) || $past(
      !rst_n
  ))
  else $error("azr_sched_guard: decoder credit is not the sum of additions and charges");

  a_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (guard_cap >= ITER_W'(1)) && (guard_cap <= $past(
      cap_later_eff
  )))
  else $error("azr_sched_guard: run cap out of range");

  a_engine_range :
  assert property (@(posedge clk) disable iff (!rst_n) engine_q > engine_t'(-(2 ** 22)))
  else $error("azr_sched_guard: engine credit underflow");
`endif

endmodule
