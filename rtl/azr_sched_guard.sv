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

  // Run at cap c plus the worst pass, the guard's thresholds
  function automatic budget_t threshold(int c);
    return budget_t'(c * ITER_CLOCKS + RUN_OVERHEAD + PASS_TIME);
  endfunction

  // ==========================================================================
  // Configuration terms
  // ==========================================================================

  logic     [ITER_W-1:0] cap_first_eff;
  logic     [ITER_W-1:0] cap_later_eff;
  budget_t               allow_q;
  budget_t               need_first_q;
  budget_t               need_retired_q;
  engine_t               engine_cap_q;
  decoder_t              decoder_cap_q;
  decoder_t              run_later_q;

  assign cap_first_eff = (cfg.cap_first == '0) ? ITER_W'(1) : cfg.cap_first;
  assign cap_later_eff = (cfg.cap_later == '0) ? ITER_W'(1) : cfg.cap_later;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allow_q        <= '0;
      need_first_q   <= '0;
      need_retired_q <= '0;
      engine_cap_q   <= '0;
      decoder_cap_q  <= '0;
      run_later_q    <= '0;
    end else begin
      allow_q <= budget_t'(cfg.latency_allow);
      need_first_q <= budget_t'(int'(cap_first_eff) * ITER_CLOCKS + RUN_OVERHEAD + OUT_CLOCKS);
      need_retired_q <= budget_t'(OUT_CLOCKS);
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
  budget_t budget_q  [SETS];
  budget_t rx_left_q;
  logic    rx_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        budget_q[i] <= '0;
      end
      rx_left_q <= '0;
      rx_pass_q <= 1'b0;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (deadline_set[i]) begin
          budget_q[i] <= allow_q;
        end else if (budget_q[i] != BUDGET_MIN) begin
          budget_q[i] <= budget_q[i] - 1'b1;
        end
      end
      rx_left_q <= budget_t'((SECTOR_WORDS - int'(rx_words)) * WORD_CLOCKS);
      rx_pass_q <= rx_valid && ((SECTOR_WORDS - int'(rx_words)) * WORD_CLOCKS >= PASS_TIME);
    end
  end

  assign rx_pass_ok = rx_pass_q;

  // ==========================================================================
  // Guard pipeline
  // ==========================================================================

  // Stage A: margin of every younger sector, deadline less its own need
  set_mask_t cand_a;
  budget_t   margin_a[SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_a <= '0;
      for (int i = 0; i < SETS; i++) begin
        margin_a[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SETS; i++) begin
        logic    rx_here;
        budget_t left;
        rx_here = rx_valid && (rx_tag == SET_SEL_W'(i));
        left = rx_here ? rx_left_q + allow_q : budget_q[i];
        cand_a[i]   <= older[run_tag][i] && (young_first[i] || young_retired[i]);
        margin_a[i] <= left - (young_retired[i] ? need_retired_q : need_first_q);
      end
    end
  end

  // Stages B1 and B2: least margin
  logic    any_b1 [3];
  budget_t min_b1 [3];
  logic    any_b2;
  budget_t min_b2;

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
      end
      any_b2 <= 1'b0;
      min_b2 <= '0;
    end else begin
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
        fit_c[c] <= !any_b2 || (min_b2 >= threshold(c));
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
