// ============================================================================
// azr_ldpc_tb.sv : unit testbench of the LDPC decoder
// ============================================================================

module azr_ldpc_tb;

  import azr_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void azr_enc_sector(
    input  byte unsigned info    [DATA_BITS + META_BITS],
    output byte unsigned codeword[               N_BITS]
  );
  import "DPI-C" function void azr_u_ldpc_set_lambda(
    input int v,
    input int le_det
  );
  import "DPI-C" function void azr_u_ldpc_run(
    input int cap,
    input int norm
  );
  import "DPI-C" function int azr_u_ldpc_iters();
  import "DPI-C" function int azr_u_ldpc_converged();
  import "DPI-C" function int azr_u_ldpc_le_ldpc(input int v);
  import "DPI-C" function int azr_u_ldpc_hd(input int v);
  import "DPI-C" function int azr_u_bch_s1();
  import "DPI-C" function int azr_u_bch_s3();

  localparam int TIMEOUT = 200000;

  // ==========================================================================
  // Stimulus generator
  // ==========================================================================

  // A seeded xorshift generator gives the same stimulus in every simulator.
  logic [63:0] rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return 32'(rng_state[63:32] % 32'(range));
  endfunction

  // ==========================================================================
  // Clock, reset and the device
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  azr_cfg_t                            cfg;
  logic                                run_valid;
  logic                                run_ready;
  azr_run_t                            run;
  logic                                run_done_valid;
  azr_run_done_t                       run_done;
  logic                                syn_valid;
  azr_syndrome_t                       syn;
  logic                                led_rd_valid;
  logic                                led_rd_ready;
  azr_set_wide_addr_t                  led_rd;
  logic                                led_rsp_valid;
  logic               [LED_WIDE_W-1:0] led_rsp_data;
  logic                                lel_wr_valid;
  logic                                lel_wr_ready;
  azr_lel_wrw_t                        lel_wr;
  logic                                dat_wr_valid;
  logic                                dat_wr_ready;
  azr_dat_wrw_t                        dat_wr;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  azr_ldpc u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .run_valid     (run_valid),
      .run_ready     (run_ready),
      .run           (run),
      .abort_valid   (1'b0),
      .abort_tag     ('0),
      .run_done_valid(run_done_valid),
      .run_done      (run_done),
      .syn_valid     (syn_valid),
      .syn           (syn),
      .led_rd_valid  (led_rd_valid),
      .led_rd_ready  (led_rd_ready),
      .led_rd        (led_rd),
      .led_rsp_valid (led_rsp_valid),
      .led_rsp_data  (led_rsp_data),
      .lel_wr_valid  (lel_wr_valid),
      .lel_wr_ready  (lel_wr_ready),
      .lel_wr        (lel_wr),
      .dat_wr_valid  (dat_wr_valid),
      .dat_wr_ready  (dat_wr_ready),
      .dat_wr        (dat_wr)
  );

  // ==========================================================================
  // Result set model
  // ==========================================================================

  logic          [LED_WIDE_W-1:0] led_mem      [BLOCK_COLS];
  logic          [LEL_WIDE_W-1:0] lel_mem      [BLOCK_COLS];
  logic          [DAT_WIDE_W-1:0] dat_mem      [ INFO_COLS];
  int                             lel_writes   [BLOCK_COLS];
  int                             dat_writes   [ INFO_COLS];
  logic          [ SET_SEL_W-1:0] cur_tag;
  int                             stall_pct;
  int                             errors;
  int                             port_errors;
  logic                           rsp_p1_valid;
  logic          [     COL_W-1:0] rsp_p1_col;
  logic                           syn_seen;
  azr_syndrome_t                  syn_q;

  // Ready stalls and the Le_det response two clocks after the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_rd_ready  <= 1'b0;
      lel_wr_ready  <= 1'b0;
      dat_wr_ready  <= 1'b0;
      rsp_p1_valid  <= 1'b0;
      rsp_p1_col    <= '0;
      led_rsp_valid <= 1'b0;
      led_rsp_data  <= '0;
      port_errors   <= 0;
    end else begin
      led_rd_ready <= (rnd(100) >= 32'(stall_pct));
      lel_wr_ready <= (rnd(100) >= 32'(stall_pct));
      dat_wr_ready <= (rnd(100) >= 32'(stall_pct));
      rsp_p1_valid <= led_rd_valid && led_rd_ready;
      rsp_p1_col <= led_rd.col;
      led_rsp_valid <= rsp_p1_valid;
      led_rsp_data <= rsp_p1_valid ? led_mem[rsp_p1_col] : 'x;
      if (led_rd_valid && led_rd_ready) begin
        if (led_rd.sel != cur_tag || int'(led_rd.col) >= BLOCK_COLS) begin
          $error("Le_det read of set %0d column %0d, expected set %0d", led_rd.sel, led_rd.col,
                 cur_tag);
          port_errors <= port_errors + 1;
        end
      end
      if (lel_wr_valid && lel_wr_ready) begin
        if (lel_wr.addr.sel != cur_tag || int'(lel_wr.addr.col) >= BLOCK_COLS) begin
          $error("Le_ldpc write to set %0d column %0d", lel_wr.addr.sel, lel_wr.addr.col);
          port_errors <= port_errors + 1;
        end else begin
          lel_mem[lel_wr.addr.col]    <= lel_wr.data;
          lel_writes[lel_wr.addr.col] <= lel_writes[lel_wr.addr.col] + 1;
        end
      end
      if (dat_wr_valid && dat_wr_ready) begin
        if (dat_wr.addr.sel != cur_tag || int'(dat_wr.addr.col) >= INFO_COLS) begin
          $error("Data write to set %0d column %0d", dat_wr.addr.sel, dat_wr.addr.col);
          port_errors <= port_errors + 1;
        end else begin
          dat_mem[dat_wr.addr.col]    <= dat_wr.data;
          dat_writes[dat_wr.addr.col] <= dat_writes[dat_wr.addr.col] + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (syn_valid) begin
      syn_seen <= 1'b1;
      syn_q    <= syn;
    end
  end

  // ==========================================================================
  // Channel
  // ==========================================================================

  byte unsigned info    [DATA_BITS + META_BITS];
  byte unsigned codeword[               N_BITS];

  // Codeword bits to LLRs of magnitude lo..63, with flips per 10,000 positions.
  // A random word instead of a codeword leaves most runs unconverged.
  task automatic make_channel(input int flips, input int lo, input bit random_word);
    for (int j = 0; j < DATA_BITS + META_BITS; j++) begin
      info[j] = 8'(rnd(2));
    end
    azr_enc_sector(info, codeword);
    for (int v = 0; v < N_BITS; v++) begin
      int bit_v;
      int mag;
      int le;
      bit_v = (random_word != 1'b0) ? int'(rnd(2)) : int'(codeword[v]);
      mag   = lo + int'(rnd(32'(LE_DET_MAX - lo + 1)));
      le    = (bit_v != 0) ? -mag : mag;
      if (int'(rnd(10000)) < flips) begin
        le = -le;
      end
      azr_u_ldpc_set_lambda(v, le);
      led_mem[v/Z][(v%Z)*LE_DET_W+:LE_DET_W] = LE_DET_W'(le);
    end
  endtask

  // ==========================================================================
  // One run against the model
  // ==========================================================================

  int clocks_of_run;
  int iters_of_run;

  task automatic do_run(input string name, input int cap, input int norm, input int stalls,
                        input logic [SET_SEL_W-1:0] tag);
    int exp_iters;
    int exp_conv;
    int exp_s1;
    int exp_s3;
    int run_errors;
    int waited;
    string verdict;

    azr_u_ldpc_run(cap, norm);
    exp_iters = azr_u_ldpc_iters();
    exp_conv  = azr_u_ldpc_converged();
    exp_s1    = azr_u_bch_s1();
    exp_s3    = azr_u_bch_s3();

    run_errors = errors;
    stall_pct  = stalls;
    cur_tag    = tag;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      lel_writes[c] = 0;
      lel_mem[c]    = 'x;
    end
    for (int c = 0; c < INFO_COLS; c++) begin
      dat_writes[c] = 0;
      dat_mem[c]    = 'x;
    end
    syn_seen = 1'b0;

    @(negedge clk);
    cfg.ldpc_norm = 4'(norm);
    run_valid     = 1'b1;
    run.tag       = tag;
    run.cap       = ITER_W'(cap);
    @(posedge clk);
    while (!run_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    run_valid = 1'b0;
    run       = 'x;

    waited    = 0;
    while (!run_done_valid && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!run_done_valid) begin
      $fatal(1, "%s: no run_done within %0d clocks", name, TIMEOUT);
    end

    // Run outcome
    clocks_of_run = int'(run_done.clocks);
    iters_of_run  = int'(run_done.iters);
    if (run_done.tag != tag) begin
      $error("%s: run_done tag %0d, expected %0d", name, run_done.tag, tag);
      errors++;
    end
    if (int'(run_done.iters) != exp_iters || int'(run_done.converged) != exp_conv) begin
      $error("%s: iterations %0d converged %0d, expected %0d and %0d", name, run_done.iters,
             run_done.converged, exp_iters, exp_conv);
      errors++;
    end
    if (!syn_seen) begin
      $error("%s: no syndrome event before run_done", name);
      errors++;
    end else if (syn_q.tag != tag || int'(syn_q.s1) != exp_s1 || int'(syn_q.s3) != exp_s3) begin
      $error("%s: syndromes s1 %04h s3 %04h tag %0d, expected %04h %04h tag %0d", name, syn_q.s1,
             syn_q.s3, syn_q.tag, exp_s1[15:0], exp_s3[15:0], tag);
      errors++;
    end

    // Every Le_ldpc value and every hard decision
    @(posedge clk);
    for (int c = 0; c < BLOCK_COLS; c++) begin
      if (lel_writes[c] != 1) begin
        $error("%s: column %0d written %0d times to Le_ldpc", name, c, lel_writes[c]);
        errors++;
      end
    end
    for (int c = 0; c < INFO_COLS; c++) begin
      if (dat_writes[c] != 1) begin
        $error("%s: column %0d written %0d times to the data area", name, c, dat_writes[c]);
        errors++;
      end
    end
    for (int v = 0; v < N_BITS && errors - run_errors < 20; v++) begin
      int got;
      int exp;
      got = int'($signed(lel_mem[v/Z][(v%Z)*LE_LDPC_W+:LE_LDPC_W]));
      exp = azr_u_ldpc_le_ldpc(v);
      if (got != exp) begin
        $error("%s: Le_ldpc of position %0d is %0d, expected %0d", name, v, got, exp);
        errors++;
      end
      if (v < K_BITS) begin
        got = int'(dat_mem[v/Z][v%Z]);
        exp = azr_u_ldpc_hd(v);
        if (got != exp) begin
          $error("%s: hard decision of position %0d is %0d, expected %0d", name, v, got, exp);
          errors++;
        end
      end
    end

    verdict = (errors == run_errors) ? "ok" : "MISMATCH";
    $display("%s: cap %0d norm %0d stalls %0d%%, iterations %0d converged %0d clocks %0d %s", name,
             cap, norm, stalls, run_done.iters, run_done.converged, run_done.clocks, verdict);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  initial begin
    int seed;
    int clocks_cap1;
    int clocks_capn;
    int iters_n;

    // The same seed plusarg gives the same stimulus in every simulator
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom() % 100000);
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd(2));
    $display("azr_ldpc_tb: seed %0d, %0d circulants per clock", seed, CIRC_PER_CLK);

    errors    = 0;
    stall_pct = 0;
    cur_tag   = '0;
    cfg       = '0;
    run_valid = 1'b0;
    run       = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Converging, default NORM
    make_channel(30, 8, 1'b0);
    do_run("converging", 8, 6, 20, 3'd1);

    // Unconverged at the cap, then the same input for one iteration
    make_channel(1400, 1, 1'b0);
    do_run("cap reached", 4, 6, 0, 3'd2);
    clocks_capn = clocks_of_run;
    iters_n     = iters_of_run;
    do_run("cap one", 1, 6, 0, 3'd2);
    clocks_cap1 = clocks_of_run;

    // Other NORM values and stalls
    make_channel(100, 4, 1'b0);
    do_run("norm 5", 15, 5, 30, 3'd4);
    make_channel(20, 1, 1'b0);
    do_run("norm 8", 10, 8, 10, 3'd0);
    make_channel(150, 2, 1'b0);
    do_run("norm 15", 6, 15, 40, 3'd3);

    // Not a codeword, and a cap of zero that acts as one
    make_channel(0, 1, 1'b1);
    do_run("random word", 2, 7, 25, 3'd4);
    do_run("cap zero", 0, 6, 10, 3'd1);

    if (iters_n > 1) begin
      $display("azr_ldpc_tb: %0d clocks per iteration beyond the first (cap %0d vs cap 1)",
               (clocks_capn - clocks_cap1) / (iters_n - 1), iters_n);
    end
    errors += port_errors;
    if (errors != 0) begin
      $fatal(1, "azr_ldpc_tb: FAILED with %0d errors", errors);
    end
    $display("azr_ldpc_tb: PASSED");
    $finish;
  end

endmodule
