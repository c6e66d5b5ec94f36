// ============================================================================
// azr_sched_credit.sv : credit pool and buffer time of a later pass
// ============================================================================

module azr_sched_credit
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SECTOR_LEN = SECTOR_CLOCKS,
    localparam int WORDS      = SECTOR_LEN / WORD_CLOCKS,
    localparam int WORDS_W    = $clog2(WORDS + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Caps and pool size only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   marker,
    input  logic                   job_charge_valid,
    input  logic     [       15:0] job_charge,
    input  logic                   run_charge_valid,
    input  logic     [       15:0] run_charge,
    input  logic                   rx_valid,
    input  logic     [WORDS_W-1:0] rx_words,
    // Pool state three clocks after a charge
    output logic                   credit_ok,
    // A later pass ends before the sector being received can end
    output logic                   rx_pass_ok
);

  localparam int ENGINE_W = 24;
  localparam int DECODER_W = 20;

  // Credits and costs, clocks
  localparam int ITER_LEN = SECTOR_LEN / 16;
  localparam int RUN_EXTRA = sector_scaled(RUN_OVERHEAD, SECTOR_LEN);
  localparam int ENGINE_LEN = E * SECTOR_LEN;  // two passes
  localparam int DECODER_LEN = 16 * ITER_LEN;
  localparam int PASS_ENGINE = sector_scaled(PASS_COST, SECTOR_LEN);
  localparam int PASS_LEN = sector_scaled(PASS_TIME, SECTOR_LEN);

  typedef logic signed [ENGINE_W-1:0] engine_t;
  typedef logic signed [DECODER_W-1:0] decoder_t;

  // ==========================================================================
  // Configuration terms
  // ==========================================================================

  logic     [ITER_W-1:0] cap_later_eff;
  engine_t               engine_cap_q;
  decoder_t              decoder_cap_q;
  decoder_t              run_later_q;

  assign cap_later_eff = (cfg.cap_later == '0) ? ITER_W'(1) : cfg.cap_later;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_cap_q  <= '0;
      decoder_cap_q <= '0;
      run_later_q   <= '0;
    end else begin
      engine_cap_q  <= engine_t'(int'(cfg.pool_sectors) * ENGINE_LEN);
      decoder_cap_q <= decoder_t'(int'(cfg.pool_sectors) * DECODER_LEN);
      run_later_q   <= decoder_t'(int'(cap_later_eff) * ITER_LEN + RUN_EXTRA);
    end
  end

  // ==========================================================================
  // Pool
  // ==========================================================================

  logic            job_charge_q;
  logic     [15:0] job_clocks_q;
  logic            run_charge_q;
  logic     [15:0] run_clocks_q;
  logic            marker_q;
  engine_t         engine_q;
  decoder_t        decoder_q;
  engine_t         engine_d;
  decoder_t        decoder_d;
  logic            credit_ok_q;

  always_comb begin
    engine_d = engine_q - (job_charge_q ? engine_t'(job_clocks_q) : '0)
        + (marker_q ? engine_t'(ENGINE_LEN) : '0);
    decoder_d = decoder_q - (run_charge_q ? decoder_t'(run_clocks_q) : '0)
        + (marker_q ? decoder_t'(DECODER_LEN) : '0);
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
      credit_ok_q  <= 1'b0;
    end else begin
      job_charge_q <= job_charge_valid;
      job_clocks_q <= job_charge;
      run_charge_q <= run_charge_valid;
      run_clocks_q <= run_charge;
      marker_q     <= marker;
      engine_q     <= engine_d;
      decoder_q    <= decoder_d;
      credit_ok_q  <= (engine_q >= engine_t'(PASS_ENGINE)) && (decoder_q >= run_later_q);
    end
  end

  assign credit_ok = credit_ok_q;

  // ==========================================================================
  // Buffer time
  // ==========================================================================

  // The word count is up to two clocks old, which is at most one word, so
  // one word is taken off the time left.
  logic rx_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_pass_q <= 1'b0;
    end else begin
      rx_pass_q <= rx_valid && ((WORDS - 2 - int'(rx_words)) * WORD_CLOCKS + 1 >= PASS_LEN);
    end
  end

  assign rx_pass_ok = rx_pass_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Shadow of the pool without the limit, to check the arithmetic
  engine_t  engine_shadow;
  decoder_t decoder_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_shadow  <= '0;
      decoder_shadow <= '0;
    end else begin
      engine_shadow <= engine_q - (job_charge_q ? engine_t'(job_clocks_q) : '0)
          + (marker_q ? engine_t'(ENGINE_LEN) : '0);
      decoder_shadow <= decoder_q - (run_charge_q ? decoder_t'(run_clocks_q) : '0)
          + (marker_q ? decoder_t'(DECODER_LEN) : '0);
    end
  end

  a_engine_limit :
  assert property (@(posedge clk) disable iff (!rst_n) engine_q <= engine_cap_q || $changed(
      engine_cap_q
  ) || $past(
      !rst_n
  ))
  else $error("azr_sched_credit: engine credit above its limit");

  a_decoder_limit :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_q <= decoder_cap_q || $changed(
      decoder_cap_q
  ) || $past(
      !rst_n
  ))
  else $error("azr_sched_credit: decoder credit above its limit");

  a_engine_sum :
  assert property (@(posedge clk) disable iff (!rst_n) engine_q == ((engine_shadow > $past(
      engine_cap_q
  )) ? $past(
      engine_cap_q
  ) : engine_shadow) || $past(
      !rst_n
  ))
  else $error("azr_sched_credit: engine credit is not the sum of additions and charges");

  a_decoder_sum :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_q == ((decoder_shadow > $past(
      decoder_cap_q
  )) ? $past(
      decoder_cap_q
  ) : decoder_shadow) || $past(
      !rst_n
  ))
  else $error("azr_sched_credit: decoder credit is not the sum of additions and charges");

  a_engine_range :
  assert property (@(posedge clk) disable iff (!rst_n) engine_q > engine_t'(-(2 ** 22)))
  else $error("azr_sched_credit: engine credit underflow");
  // verilator coverage_on
`endif

endmodule
