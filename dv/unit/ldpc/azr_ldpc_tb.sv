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
  logic                                stop_valid;
  logic               [ SET_SEL_W-1:0] stop_tag;
  logic                                later_ok;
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
      .stop_valid    (stop_valid),
      .stop_tag      (stop_tag),
      .later_ok      (later_ok),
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
  // Result sets
  // ==========================================================================

  logic          [LED_WIDE_W-1:0] led_mem       [ RESULT_SETS] [BLOCK_COLS];
  logic          [LEL_WIDE_W-1:0] lel_mem       [ RESULT_SETS] [BLOCK_COLS];
  logic          [DAT_WIDE_W-1:0] dat_mem       [ RESULT_SETS] [ INFO_COLS];
  int                             lel_writes    [ RESULT_SETS] [BLOCK_COLS];
  int                             dat_writes    [ RESULT_SETS] [ INFO_COLS];
  logic                           tag_busy      [ RESULT_SETS];
  int                             tag_cap       [ RESULT_SETS];
  int                             tag_norm      [ RESULT_SETS];
  logic                           tag_stop_sent [ RESULT_SETS];
  logic                           tag_stop_early[ RESULT_SETS];
  logic                           tag_first     [ RESULT_SETS];
  int                             tag_yield_iter[ RESULT_SETS];
  int                             tag_expect    [ RESULT_SETS];
  logic                           tag_offered   [ RESULT_SETS];
  logic                           tag_read      [ RESULT_SETS];
  logic                           tag_exempt    [ RESULT_SETS];
  longint                         tag_offer_at  [ RESULT_SETS];
  logic                           tag_syn_seen  [ RESULT_SETS];
  azr_syndrome_t                  tag_syn       [ RESULT_SETS];
  string                          tag_name      [ RESULT_SETS];
  longint                         tag_open      [ RESULT_SETS];
  int                             stall_pct;
  int                             errors;
  int                             port_errors;
  int                             runs_checked;
  int                             runs_yielded;
  logic          [ SET_SEL_W-1:0] rsp_tag       [1:BUF_RD_LAT];
  logic          [     COL_W-1:0] rsp_col       [1:BUF_RD_LAT];
  logic                           rsp_valid     [1:BUF_RD_LAT];

  // Ready stalls and the Le_det response two clocks after the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_rd_ready  <= 1'b0;
      lel_wr_ready  <= 1'b0;
      dat_wr_ready  <= 1'b0;
      led_rsp_valid <= 1'b0;
      led_rsp_data  <= '0;
      port_errors   <= 0;
      for (int n = 1; n <= BUF_RD_LAT; n++) begin
        rsp_valid[n] <= 1'b0;
      end
    end else begin
      led_rd_ready <= (rnd(100) >= 32'(stall_pct));
      lel_wr_ready <= (rnd(100) >= 32'(stall_pct));
      dat_wr_ready <= (rnd(100) >= 32'(stall_pct));
      rsp_valid[1] <= led_rd_valid && led_rd_ready;
      rsp_tag[1]   <= led_rd.sel;
      rsp_col[1]   <= led_rd.col;
      for (int n = 2; n <= BUF_RD_LAT; n++) begin
        rsp_valid[n] <= rsp_valid[n-1];
        rsp_tag[n]   <= rsp_tag[n-1];
        rsp_col[n]   <= rsp_col[n-1];
      end
      led_rsp_valid <= rsp_valid[BUF_RD_LAT-1];
      led_rsp_data <= rsp_valid[BUF_RD_LAT-1] ?
          led_mem[rsp_tag[BUF_RD_LAT-1]][rsp_col[BUF_RD_LAT-1]] : 'x;
      if (led_rd_valid && led_rd_ready) begin
        if (int'(led_rd.sel) >= RESULT_SETS || !tag_busy[led_rd.sel] ||
            int'(led_rd.col) >= BLOCK_COLS) begin
          $error("Le_det read of set %0d column %0d with no run of that set", led_rd.sel,
                 led_rd.col);
          port_errors <= port_errors + 1;
        end
      end
      if (lel_wr_valid && lel_wr_ready) begin
        if (int'(lel_wr.addr.sel) >= RESULT_SETS || !tag_busy[lel_wr.addr.sel] ||
            int'(lel_wr.addr.col) >= BLOCK_COLS) begin
          $error("Le_ldpc write to set %0d column %0d", lel_wr.addr.sel, lel_wr.addr.col);
          port_errors <= port_errors + 1;
        end else begin
          lel_mem[lel_wr.addr.sel][lel_wr.addr.col] <= lel_wr.data;
          lel_writes[lel_wr.addr.sel][lel_wr.addr.col] <=
              lel_writes[lel_wr.addr.sel][lel_wr.addr.col] + 1;
        end
      end
      if (dat_wr_valid && dat_wr_ready) begin
        if (int'(dat_wr.addr.sel) >= RESULT_SETS || !tag_busy[dat_wr.addr.sel] ||
            int'(dat_wr.addr.col) >= INFO_COLS) begin
          $error("Data write to set %0d column %0d", dat_wr.addr.sel, dat_wr.addr.col);
          port_errors <= port_errors + 1;
        end else begin
          dat_mem[dat_wr.addr.sel][dat_wr.addr.col] <= dat_wr.data;
          dat_writes[dat_wr.addr.sel][dat_wr.addr.col] <=
              dat_writes[dat_wr.addr.sel][dat_wr.addr.col] + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (syn_valid && int'(syn.tag) < RESULT_SETS) begin
      tag_syn_seen[syn.tag] <= 1'b1;
      tag_syn[syn.tag]      <= syn;
    end
  end

  // ==========================================================================
  // Channel
  // ==========================================================================

  byte unsigned info    [DATA_BITS + META_BITS];
  byte unsigned codeword[               N_BITS];

  // Codeword bits to Le_det values of magnitude lo..63 in one result set, with
  // flips per 10,000 positions. A random word instead of a codeword leaves
  // most runs unconverged.
  task automatic make_channel(input logic [SET_SEL_W-1:0] tag, input int flips, input int lo,
                              input bit random_word);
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
      led_mem[tag][v/Z][(v%Z)*LE_DET_W+:LE_DET_W] = LE_DET_W'(le);
    end
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  // A run of cap c takes about c iterations of ITER_CLOCKS, and ready stalls
  // of up to 40 % stretch it. Four times the length of c + 2 iterations
  // bounds each run, and a run waits for the lanes no longer than the open
  // runs ahead of it, so a hang fails within one run's bound.
  localparam int RUN_STRETCH = 4;

  longint watch_clock;
  longint tag_deadline[RESULT_SETS];

  function automatic longint run_limit(input int cap);
    int iterations;
    int clocks;
    iterations = (cap < 1) ? 1 : cap;
    clocks     = RUN_STRETCH * (iterations + 2) * ITER_CLOCKS;
    return longint'(clocks);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_clock <= 0;
    end else begin
      watch_clock <= watch_clock + 1;
      for (int t = 0; t < RESULT_SETS; t++) begin
        if (tag_busy[t] && (watch_clock > tag_deadline[t])) begin
          $fatal(1,
                 "azr_ldpc_tb: FAILED, watchdog: %s of set %0d open past its bound of %0d clocks",
                 tag_name[t], t, tag_deadline[t] - tag_open[t]);
        end
      end
    end
  end

  // ==========================================================================
  // Runs
  // ==========================================================================

  // Hands a run over once the decoder takes it. The set's Le_det must be in
  // place and the set free. A later run offered as the scheduler offers it
  // waits for later_ok and must then be taken in its first clock.
  task automatic submit(input string name, input logic [SET_SEL_W-1:0] tag, input int cap,
                        input int norm, input bit first, input bit wait_ok,
                        input bit stop_at_take = 1'b0);
    longint latest;
    latest = watch_clock;
    for (int t = 0; t < RESULT_SETS; t++) begin
      if (tag_busy[t] && (tag_deadline[t] > latest)) begin
        latest = tag_deadline[t];
      end
    end
    tag_open[tag]       = watch_clock;
    tag_deadline[tag]   = latest + run_limit(cap);
    tag_busy[tag]       = 1'b1;
    tag_cap[tag]        = cap;
    tag_norm[tag]       = norm;
    tag_name[tag]       = name;
    tag_stop_sent[tag]  = 1'b0;
    tag_stop_early[tag] = 1'b0;
    tag_syn_seen[tag]   = 1'b0;
    tag_first[tag]      = first;
    tag_yield_iter[tag] = 0;
    tag_offered[tag]    = 1'b0;
    tag_read[tag]       = 1'b0;
    tag_exempt[tag]     = 1'b0;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      lel_writes[tag][c] = 0;
      lel_mem[tag][c]    = 'x;
    end
    for (int c = 0; c < INFO_COLS; c++) begin
      dat_writes[tag][c] = 0;
      dat_mem[tag][c]    = 'x;
    end
    @(negedge clk);
    if (!first && wait_ok) begin
      while (!later_ok) begin
        @(negedge clk);
      end
    end
    cfg.ldpc_norm = 4'(norm);
    run_valid     = 1'b1;
    run.tag       = tag;
    run.cap       = ITER_W'(cap);
    run.first     = first;
    if (stop_at_take) begin
      tag_stop_sent[tag]  = 1'b1;
      tag_stop_early[tag] = 1'b1;
      stop_tag            = tag;
    end

    // Ready depends on registers alone, so a stop raised with it here falls
    // in the clock of the take.
    stop_valid = stop_at_take && run_ready;
    @(posedge clk);
    if (!first && wait_ok && !run_ready) begin
      $error("%s: later run offered under later_ok and not taken", name);
      errors++;
    end
    while (!run_ready) begin
      @(negedge clk);
      stop_valid = stop_at_take && run_ready;
      @(posedge clk);
    end
    @(negedge clk);
    run_valid = 1'b0;
    run       = 'x;
    if (stop_at_take) begin
      stop_valid = 1'b0;
      stop_tag   = 'x;
    end
  endtask

  // Stops a run the given clocks after its take, called in the clock after
  // the take as submit returns
  task automatic stop_after_take(input logic [SET_SEL_W-1:0] tag, input int after, input bit early);
    repeat (after - 1) @(negedge clk);
    stop_valid          = 1'b1;
    stop_tag            = tag;
    tag_stop_sent[tag]  = 1'b1;
    tag_stop_early[tag] = early;
    @(negedge clk);
    stop_valid = 1'b0;
    stop_tag   = 'x;
  endtask

  // A stop while the run still waits for the lanes must end it after its
  // first iteration.
  task automatic send_stop(input logic [SET_SEL_W-1:0] tag, input bit early);
    @(negedge clk);
    stop_valid = 1'b1;
    stop_tag   = tag;
    if (tag_busy[tag]) begin
      tag_stop_sent[tag]  = 1'b1;
      tag_stop_early[tag] = early;
    end
    @(negedge clk);
    stop_valid = 1'b0;
    stop_tag   = 'x;
  endtask

  // The watchdog bounds both waits, since each run is open while they last
  task automatic wait_idle();
    logic any;
    do begin
      any = 1'b0;
      for (int t = 0; t < RESULT_SETS; t++) begin
        any = any || tag_busy[t];
      end
      if (any) begin
        @(posedge clk);
      end
    end while (any);
  endtask

  task automatic wait_tag(input logic [SET_SEL_W-1:0] tag);
    while (tag_busy[tag]) begin
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Completion against the model
  // ==========================================================================

  // A stopped run is replayed in the model with its reported iterations as the
  // cap, the way the scheduler's status lets the model replay it.
  task automatic check_run(input azr_run_done_t done);
    logic  [SET_SEL_W-1:0] tag;
    int                    cap;
    int                    exp_iters;
    int                    exp_conv;
    logic  [     GF_M-1:0] exp_s1;
    logic  [     GF_M-1:0] exp_s3;
    int                    run_errors;
    string                 name;

    tag        = done.tag;
    run_errors = errors;
    if (int'(tag) >= RESULT_SETS || !tag_busy[tag]) begin
      $error("run_done for set %0d with no run open", tag);
      errors++;
      return;
    end
    name = tag_name[tag];

    if (done.stopped && !tag_stop_sent[tag]) begin
      $error("%s: reported stopped with no stop request", name);
      errors++;
    end
    if (tag_stop_early[tag] && !(done.stopped && int'(done.iters) == 1)) begin
      $error("%s: stopped before its first iteration, reported %0d iterations stopped %0d", name,
             done.iters, done.stopped);
      errors++;
    end
    cap = done.stopped ? int'(done.iters) : tag_cap[tag];
    if (done.stopped && (int'(done.iters) < 1 || int'(done.iters) > tag_cap[tag])) begin
      $error("%s: stopped after %0d iterations, cap %0d", name, done.iters, tag_cap[tag]);
      errors++;
    end

    // A yielded run is replayed with its iterations as the cap. It needs a
    // first run waiting, YIELD_ITERS iterations and no stop, and ends at most
    // two iterations after the one it was reading when the first run began
    // to wait.
    if (done.yielded) begin
      runs_yielded++;
      cap = int'(done.iters);
      if (tag_first[tag] || done.stopped || tag_yield_iter[tag] == 0 ||
          int'(done.iters) < YIELD_ITERS || int'(done.iters) >= tag_cap[tag]) begin
        $error(
            "%s: yielded after %0d iterations, cap %0d, first %0d, stopped %0d, first run seen at iteration %0d",
            name, done.iters, tag_cap[tag], tag_first[tag], done.stopped, tag_yield_iter[tag]);
        errors++;
      end
    end
    if (!tag_first[tag] && !done.stopped && tag_yield_iter[tag] != 0 &&
        int'(done.iters) > ((tag_yield_iter[tag] + 2 > YIELD_ITERS) ?
                            tag_yield_iter[tag] + 2 : YIELD_ITERS)) begin
      $error("%s: %0d iterations after a first run waited at iteration %0d", name, done.iters,
             tag_yield_iter[tag]);
      errors++;
    end
    if (tag_expect[tag] != 0 && int'(done.iters) != tag_expect[tag]) begin
      $error("%s: %0d iterations, %0d expected by the yield rule", name, done.iters,
             tag_expect[tag]);
      errors++;
    end

    for (int v = 0; v < N_BITS; v++) begin
      azr_u_ldpc_set_lambda(v, int'($signed(led_mem[tag][v/Z][(v%Z)*LE_DET_W+:LE_DET_W])));
    end
    azr_u_ldpc_run(cap, tag_norm[tag]);
    exp_iters = azr_u_ldpc_iters();
    exp_conv  = azr_u_ldpc_converged();
    exp_s1    = GF_M'(azr_u_bch_s1());
    exp_s3    = GF_M'(azr_u_bch_s3());

    if (int'(done.iters) != exp_iters || int'(done.converged) != exp_conv) begin
      $error("%s: iterations %0d converged %0d, expected %0d and %0d", name, done.iters,
             done.converged, exp_iters, exp_conv);
      errors++;
    end
    if (!tag_syn_seen[tag]) begin
      $error("%s: no syndrome event before run_done", name);
      errors++;
    end else if (tag_syn[tag].s1 != exp_s1 || tag_syn[tag].s3 != exp_s3) begin
      $error("%s: syndromes s1 %04h s3 %04h, expected %04h %04h", name, tag_syn[tag].s1,
             tag_syn[tag].s3, exp_s1, exp_s3);
      errors++;
    end

    for (int c = 0; c < BLOCK_COLS; c++) begin
      if (lel_writes[tag][c] != 1) begin
        $error("%s: column %0d written %0d times to Le_ldpc", name, c, lel_writes[tag][c]);
        errors++;
      end
    end
    for (int c = 0; c < INFO_COLS; c++) begin
      if (dat_writes[tag][c] != 1) begin
        $error("%s: column %0d written %0d times to the data area", name, c, dat_writes[tag][c]);
        errors++;
      end
    end
    for (int v = 0; v < N_BITS && errors - run_errors < 20; v++) begin
      int got;
      int exp;
      got = int'($signed(lel_mem[tag][v/Z][(v%Z)*LE_LDPC_W+:LE_LDPC_W]));
      exp = azr_u_ldpc_le_ldpc(v);
      if (got != exp) begin
        $error("%s: Le_ldpc of position %0d is %0d, expected %0d", name, v, got, exp);
        errors++;
      end
      if (v < K_BITS) begin
        got = int'(dat_mem[tag][v/Z][v%Z]);
        exp = azr_u_ldpc_hd(v);
        if (got != exp) begin
          $error("%s: hard decision of position %0d is %0d, expected %0d", name, v, got, exp);
          errors++;
        end
      end
    end

    runs_checked++;
    $display(
        "%s: set %0d %s cap %0d norm %0d stalls %0d%%, iterations %0d converged %0d stopped %0d yielded %0d clocks %0d %s",
        name, tag, tag_first[tag] ? "first" : "later", tag_cap[tag], tag_norm[tag], stall_pct,
        done.iters, done.converged, done.stopped, done.yielded, done.clocks,
        (errors == run_errors) ? "ok" : "MISMATCH");
    tag_busy[tag]   = 1'b0;
    tag_expect[tag] = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && run_done_valid) begin
      azr_run_done_t done;
      done = run_done;
      @(negedge clk);
      check_run(done);
    end
  end

  // ==========================================================================
  // Lane measurements
  // ==========================================================================

  // Clocks from a run's last read to the next run's first read, and from the
  // start of one iteration to the start of the next within a run
  int   last_read_clock;
  int   clock_count;
  int   gap_sum;
  int   gap_count;
  int   gap_max;
  int   iter_clock;
  int   iter_sum;
  int   iter_count;
  int   iter_min;
  int   iter_max;
  int   stray_reads;
  int   drain_overlap;
  int   decoder_merges;
  int   end_overlap;
  logic measuring;
  logic previous_measured;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_count       <= 0;
      last_read_clock   <= -1;
      iter_clock        <= -1;
      previous_measured <= 1'b0;
      stray_reads       <= 0;
      drain_overlap     <= 0;
      decoder_merges    <= 0;
      end_overlap       <= 0;
    end else begin
      if (|(u_dut.g_post[0].u_pmem.insert_select[0] & u_dut.g_post[0].u_pmem.entry_valid) ||
          |(u_dut.g_post[1].u_pmem.insert_select[0] & u_dut.g_post[1].u_pmem.entry_valid) ||
          |(u_dut.g_post[0].u_pmem.insert_select[CIRC_PER_CLK-1] & u_dut.g_post[0].u_pmem.entry_valid) ||
          |(u_dut.g_post[1].u_pmem.insert_select[CIRC_PER_CLK-1] & u_dut.g_post[1].u_pmem.entry_valid)) begin
        decoder_merges <= decoder_merges + 1;
      end
      if (u_dut.u_ctrl.u_writeback.skip) begin
        stray_reads <= stray_reads + 1;
      end
      if ((u_dut.context_issuing[0] && u_dut.u_ctrl.context_state[1] != 2'd0) ||
          (u_dut.context_issuing[1] && u_dut.u_ctrl.context_state[0] != 2'd0)) begin
        drain_overlap <= drain_overlap + 1;
      end
      if (u_dut.end_reserve_valid && !u_dut.lanes_free) begin
        end_overlap <= end_overlap + 1;
      end
      if (!measuring) begin
        previous_measured <= 1'b0;
      end
      clock_count <= clock_count + 1;
      if (u_dut.begin_valid) begin
        iter_clock <= -1;
      end
      if (|u_dut.u_ctrl.issue) begin
        if (u_dut.u_ctrl.start_iter && u_dut.u_ctrl.candidate_iter == 5'd1 && measuring) begin
          if (previous_measured) begin
            gap_sum   <= gap_sum + clock_count - last_read_clock;
            gap_count <= gap_count + 1;
            if (clock_count - last_read_clock > gap_max) begin
              gap_max <= clock_count - last_read_clock;
            end
          end
          previous_measured <= 1'b1;
        end
        last_read_clock <= clock_count;
      end
      if (u_dut.u_ctrl.start_iter) begin
        if (iter_clock >= 0 && u_dut.u_ctrl.candidate_iter != 5'd1 && measuring) begin
          iter_sum   <= iter_sum + clock_count - iter_clock;
          iter_count <= iter_count + 1;
          if (clock_count - iter_clock < iter_min) iter_min <= clock_count - iter_clock;
          if (clock_count - iter_clock > iter_max) iter_max <= clock_count - iter_clock;
        end
        iter_clock <= clock_count;
      end
    end
  end

  // ==========================================================================
  // First-run waits and yields
  // ==========================================================================

  // Read beats left in an iteration of a later run up to which a waiting
  // first run lets it make two more iterations, at most two beats short of
  // an iteration
  localparam int ITERATION_BEATS = azr_ldpc_code_pkg::NUM_CIRC / CIRC_PER_CLK;
  localparam int YIELD_BUDGET = YIELD_WAIT - 2 * ITER_CLOCKS - 24;
  localparam int YIELD_LEAD = (YIELD_BUDGET < ITERATION_BEATS - 2) ?
      YIELD_BUDGET : ITERATION_BEATS - 2;

  // A first run waits from the clock it is offered to its first read. The
  // wait is bounded by YIELD_WAIT when no other first run is ahead of it and
  // the ports never stall. The iteration that a later run at the lanes reads
  // when a first run begins to wait bounds its iterations.
  longint yield_clock;
  int     first_wait_max;
  int     first_waits;
  int     first_waits_bounded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_clock <= 0;
    end else begin
      logic [SET_SEL_W-1:0] lane_tag;
      logic                 waiting;
      lane_tag = u_dut.u_runs.lane[u_dut.u_ctrl.memory].tag;
      if (run_valid && run.first && tag_busy[run.tag] && !tag_offered[run.tag]) begin
        tag_offered[run.tag]  = 1'b1;
        tag_offer_at[run.tag] = yield_clock;
      end
      if (u_dut.u_ctrl.start_iter && u_dut.u_ctrl.candidate_iter == 5'd1 &&
          tag_busy[lane_tag] && !tag_read[lane_tag]) begin
        tag_read[lane_tag] = 1'b1;
        if (tag_first[lane_tag]) begin
          int wait_clocks;
          wait_clocks = int'(yield_clock - tag_offer_at[lane_tag]);
          first_waits++;
          if (!tag_exempt[lane_tag]) begin
            first_waits_bounded++;
            if (wait_clocks > first_wait_max) begin
              first_wait_max = wait_clocks;
            end
            if (wait_clocks > YIELD_WAIT) begin
              $error("%s: first run waited %0d clocks, bound %0d", tag_name[lane_tag], wait_clocks,
                     YIELD_WAIT);
              errors++;
            end
          end
        end
      end
      waiting = 1'b0;
      for (int t = 0; t < RESULT_SETS; t++) begin
        if (tag_busy[t] && tag_first[t] && tag_offered[t] && !tag_read[t]) begin
          waiting = 1'b1;
          if (stall_pct != 0 || (!u_dut.lanes_free && tag_first[lane_tag] && lane_tag != 3'(t))) begin
            tag_exempt[t] = 1'b1;
          end
          for (int o = 0; o < RESULT_SETS; o++) begin
            if (o != t && tag_busy[o] && tag_first[o] && tag_offered[o] && !tag_read[o] &&
                tag_offer_at[o] < tag_offer_at[t]) begin
              tag_exempt[t] = 1'b1;
            end
          end
        end
      end
      if (waiting && u_dut.context_issuing[u_dut.u_ctrl.memory] && tag_busy[lane_tag] &&
          !tag_first[lane_tag] && tag_yield_iter[lane_tag] == 0) begin
        tag_yield_iter[lane_tag] = u_dut.u_ctrl.candidate_valid ?
            int'(u_dut.u_ctrl.candidate_iter) : 1;
      end
      yield_clock <= yield_clock + 1;
    end
  end

  // Waits until the run of a set reads iteration k, and then the given
  // clocks, so a first run offered next arrives inside that iteration.
  task automatic wait_iteration(input logic [SET_SEL_W-1:0] tag, input int k, input int after);
    while (!(u_dut.context_issuing[u_dut.u_ctrl.memory] &&
             u_dut.u_runs.lane[u_dut.u_ctrl.memory].tag == tag &&
             u_dut.u_ctrl.candidate_valid && int'(u_dut.u_ctrl.candidate_iter) == k)) begin
      @(posedge clk);
    end
    repeat (after) @(posedge clk);
  endtask

  // ==========================================================================
  // Run ends after the take and after a stop
  // ==========================================================================

  // Clocks from a run's take, and from its first stop at or after the take,
  // to its run_done. RUN(cap) and RUN_DRAIN are checked on runs that no other
  // run keeps waiting. Left out are runs with port stalls, runs taken while
  // the run at the lanes has more than LATER_LEAD beats left, stops that find
  // the run still waiting behind such a run, preloads held off by a stopped
  // run's end pass and, for the take, end passes held off by the next run's
  // preload.
  localparam int RUN_DRAIN = ITER_CLOCKS + RUN_OVERHEAD;
  localparam int STOP_OFFSETS[20] = '{
      0,
      1,
      2,
      3,
      4,
      5,
      6,
      8,
      12,
      16,
      24,
      32,
      48,
      64,
      100,
      140,
      150,
      160,
      300,
      450
  };

  longint end_clock;
  longint tag_take_at       [RESULT_SETS];
  longint tag_stop_at       [RESULT_SETS];
  logic   tag_taken         [RESULT_SETS];
  logic   tag_stop_seen     [RESULT_SETS];
  logic   tag_take_free     [RESULT_SETS];
  logic   tag_stop_free     [RESULT_SETS];
  logic   tag_held          [RESULT_SETS];
  logic   tag_end_held      [RESULT_SETS];
  int     take_end_max;
  int     take_overhead_max;
  int     take_checked;
  int     stop_end_max;
  int     stop_checked;
  int     held_stop_max;
  int     waiting_stop_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_clock <= 0;
    end else begin
      logic                 waiting_valid;
      logic [SET_SEL_W-1:0] waiting_tag;
      logic                 stall;
      waiting_valid = u_dut.u_runs.pending.valid;
      waiting_tag = u_dut.u_runs.pending.tag;
      stall = (led_rd_valid && !led_rd_ready) || (lel_wr_valid && !lel_wr_ready) ||
          (dat_wr_valid && !dat_wr_ready);
      if (run_valid && run_ready) begin
        tag_taken[run.tag]     = 1'b1;
        tag_take_at[run.tag]   = end_clock;
        tag_stop_seen[run.tag] = 1'b0;
        tag_take_free[run.tag] = u_dut.lanes_closing;
        tag_stop_free[run.tag] = 1'b1;
        tag_held[run.tag]      = 1'b0;
        tag_end_held[run.tag]  = 1'b0;
        waiting_valid          = 1'b1;
        waiting_tag            = run.tag;
      end
      if (stop_valid && int'(stop_tag) < RESULT_SETS && tag_taken[stop_tag] &&
          !tag_stop_seen[stop_tag]) begin
        tag_stop_seen[stop_tag] = 1'b1;
        tag_stop_at[stop_tag]   = end_clock;
        if (waiting_valid && (waiting_tag == stop_tag) && !u_dut.lanes_closing) begin
          tag_stop_free[stop_tag] = 1'b0;
        end
      end
      for (int t = 0; t < RESULT_SETS; t++) begin
        if (tag_taken[t] && stall) begin
          tag_held[t] = 1'b1;
        end
      end
      if (waiting_valid && u_dut.preload_led_valid && !u_dut.grant_preload) begin
        tag_held[waiting_tag] = 1'b1;
      end
      if (u_dut.end_led_valid && u_dut.grant_preload && int'(u_dut.end_tag) < RESULT_SETS) begin
        tag_end_held[u_dut.end_tag] = 1'b1;
      end

      if (run_done_valid && int'(run_done.tag) < RESULT_SETS && tag_taken[run_done.tag]) begin
        logic [SET_SEL_W-1:0] tag;
        int                   take_end;
        int                   stop_end;
        int                   budget;
        tag            = run_done.tag;
        tag_taken[tag] = 1'b0;
        take_end       = int'(end_clock - tag_take_at[tag]);
        budget         = ((tag_cap[tag] < 1) ? 1 : tag_cap[tag]) * ITER_CLOCKS + RUN_OVERHEAD;
        if (tag_take_free[tag] && !tag_held[tag] && !tag_end_held[tag]) begin
          take_checked++;
          if (take_end - int'(run_done.iters) * ITER_CLOCKS > take_overhead_max) begin
            take_overhead_max = take_end - int'(run_done.iters) * ITER_CLOCKS;
          end
          if (run_done.iters == ITER_W'(1) && take_end > take_end_max) begin
            take_end_max = take_end;
          end
          if (take_end > budget) begin
            $error("%s: run_done %0d clocks after the take, RUN(%0d) is %0d", tag_name[tag],
                   take_end, tag_cap[tag], budget);
            errors++;
          end
        end
        if (tag_stop_seen[tag]) begin
          stop_end = int'(end_clock - tag_stop_at[tag]);
          if (!tag_stop_free[tag]) begin
            if (stop_end > waiting_stop_max) waiting_stop_max = stop_end;
          end else if (tag_held[tag]) begin
            if (stop_end > held_stop_max) held_stop_max = stop_end;
          end else begin
            stop_checked++;
            if (stop_end > stop_end_max) begin
              stop_end_max = stop_end;
            end
            if (stop_end > RUN_DRAIN) begin
              $error("%s: run_done %0d clocks after the stop, RUN_DRAIN is %0d", tag_name[tag],
                     stop_end, RUN_DRAIN);
              errors++;
            end
          end
        end
      end
      end_clock <= end_clock + 1;
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================

  initial begin
    int seed;

    // The same seed plusarg gives the same stimulus in every simulator
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom() % 100000);
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd(2));
    $display("azr_ldpc_tb: seed %0d, %0d circulants per clock", seed, CIRC_PER_CLK);

    errors              = 0;
    runs_checked        = 0;
    runs_yielded        = 0;
    first_wait_max      = 0;
    first_waits         = 0;
    first_waits_bounded = 0;
    stall_pct           = 0;
    measuring           = 1'b0;
    gap_sum             = 0;
    gap_count           = 0;
    gap_max             = 0;
    iter_sum            = 0;
    iter_count          = 0;
    iter_min            = 1 << 30;
    iter_max            = 0;
    cfg                 = '0;
    run_valid           = 1'b0;
    run                 = '0;
    stop_valid          = 1'b0;
    stop_tag            = '0;
    take_end_max        = 0;
    take_overhead_max   = 0;
    take_checked        = 0;
    stop_end_max        = 0;
    stop_checked        = 0;
    held_stop_max       = 0;
    waiting_stop_max    = 0;
    for (int t = 0; t < RESULT_SETS; t++) begin
      tag_taken[t]     = 1'b0;
      tag_busy[t]      = 1'b0;
      tag_expect[t]    = 0;
      tag_first[t]     = 1'b0;
      tag_offered[t]   = 1'b0;
      tag_read[t]      = 1'b0;
      tag_syn_seen[t]  = 1'b0;
      tag_stop_sent[t] = 1'b0;
    end
    // Falling edge at time 0, so a random start state is reset at once
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // One run at a time
    make_channel(3'd1, 30, 8, 1'b0);
    submit("converging", 3'd1, 8, 6, 1'b1, 1'b0);
    wait_tag(3'd1);
    stall_pct = 20;
    make_channel(3'd2, 1400, 1, 1'b0);
    submit("cap reached", 3'd2, 4, 6, 1'b0, 1'b1);
    wait_tag(3'd2);
    make_channel(3'd4, 100, 4, 1'b0);
    stall_pct = 30;
    submit("norm 5", 3'd4, 15, 5, 1'b1, 1'b0);
    wait_tag(3'd4);
    make_channel(3'd0, 0, 1, 1'b1);
    stall_pct = 25;
    submit("random word", 3'd0, 2, 7, 1'b0, 1'b0);
    wait_tag(3'd0);
    submit("cap zero", 3'd0, 0, 6, 1'b1, 1'b0);
    wait_tag(3'd0);

    // Back to back without stalls, unconverged runs at cap 8
    stall_pct = 0;
    measuring = 1'b1;
    for (int t = 0; t < RESULT_SETS; t++) begin
      make_channel(3'(t), 1400, 1, 1'b0);
    end
    for (int n = 0; n < 8; n++) begin
      logic [SET_SEL_W-1:0] tag;
      tag = 3'(n % RESULT_SETS);
      wait_tag(tag);
      if (n >= RESULT_SETS) begin
        make_channel(tag, 1400, 1, 1'b0);
      end
      submit($sformatf("back to back %0d", n), tag, 8, 6, 1'b0, 1'b1);
    end
    wait_idle();
    measuring = 1'b0;

    // Back to back with stalls, a mix of converging and capped runs, of first
    // and later runs, and of later runs offered with and without later_ok
    stall_pct = 15;
    for (int n = 0; n < 10; n++) begin
      logic [SET_SEL_W-1:0] tag;
      int                   kind;
      int                   cap;
      int                   norm;
      bit                   first;
      tag  = 3'(n % RESULT_SETS);
      kind = int'(rnd(3));
      wait_tag(tag);
      make_channel(tag, (kind == 0) ? 30 : ((kind == 1) ? 60 : 1400), (kind == 2) ? 1 : 8, 1'b0);
      cap   = 1 + int'(rnd(12));
      norm  = 5 + int'(rnd(4));
      first = rnd(2) != 0;
      submit($sformatf("mixed %0d", n), tag, cap, norm, first, rnd(2) != 0);
    end
    wait_idle();

    // Short runs under heavy stalls, so end passes outlast the runs behind them
    stall_pct = 40;
    for (int n = 0; n < 10; n++) begin
      logic [SET_SEL_W-1:0] tag;
      tag = 3'(n % RESULT_SETS);
      wait_tag(tag);
      make_channel(tag, (n % 3 == 0) ? 30 : 1400, (n % 3 == 0) ? 8 : 1, 1'b0);
      submit($sformatf("short %0d", n), tag, 1 + int'(rnd(2)), 6, n % 2 == 0, 1'b1);
    end
    wait_idle();

    // Stop requests: at the lanes, waiting for the lanes, and for no open run
    stall_pct = 10;
    make_channel(3'd0, 1400, 1, 1'b0);
    make_channel(3'd1, 1400, 1, 1'b0);
    make_channel(3'd2, 1400, 1, 1'b0);
    submit("stop at the lanes", 3'd0, 12, 6, 1'b1, 1'b0);
    submit("stop while waiting", 3'd1, 12, 6, 1'b1, 1'b0);
    send_stop(3'd1, 1'b1);
    repeat (700 + int'(rnd(600))) @(posedge clk);
    send_stop(3'd0, 1'b0);
    send_stop(3'd3, 1'b0);
    submit("after stops", 3'd2, 3, 6, 1'b1, 1'b0);
    wait_idle();

    // Stop for a run that has read all of its cap and drains under the next
    make_channel(3'd3, 1400, 1, 1'b0);
    make_channel(3'd4, 1400, 1, 1'b0);
    submit("stop while draining", 3'd3, 2, 6, 1'b1, 1'b0);
    submit("behind the drain", 3'd4, 3, 6, 1'b1, 1'b0);
    while (u_dut.u_ctrl.context_state[u_dut.u_runs.lane[1].valid &&
                                      u_dut.u_runs.lane[1].tag == 3'd3] != 2'd2) begin
      @(posedge clk);
    end
    send_stop(3'd3, 1'b0);
    wait_idle();

    // Yield: a first run offered at the start of the first, second and
    // fifth iteration of a later run, three quarters into its first and
    // fourth, just inside the last YIELD_LEAD beats of its third, and behind
    // a later run taken under later_ok. An offer at the start of iteration k
    // ends the later run after iteration k + 1, and one in the last
    // YIELD_LEAD beats after iteration k + 2. The offer inside YIELD_LEAD
    // gives the longest wait. An offer at the start of an iteration lands a
    // few beats into it, so when YIELD_LEAD reaches that far, as in the large
    // build, every offer ends the later run after iteration k + 2.
    stall_pct = 0;
    for (int k = 0; k < 6; k++) begin
      int at;
      bit late;
      int next;
      int after;
      at    = (k == 0) ? 1 : ((k == 1) ? 2 : ((k == 2) ? 5 : ((k == 3) ? 1 : ((k == 4) ? 4 : 3))));
      late  = k >= 3;
      next  = at + ((late || YIELD_LEAD + 16 >= ITERATION_BEATS) ? 2 : 1);
      after = late ? 3 * ITER_CLOCKS / 4 : 0;
      if (k == 5) begin
        after = ITERATION_BEATS - YIELD_LEAD + 8;
      end
      make_channel(3'd0, 1400, 1, 1'b0);
      make_channel(3'd1, 1400, 1, 1'b0);
      submit($sformatf("later, first run %s in iteration %0d", late ? "late" : "early", at), 3'd0,
             12, 6, 1'b0, 1'b1);
      tag_expect[0] = (next > YIELD_ITERS) ? next : YIELD_ITERS;
      wait_iteration(3'd0, at, after);
      submit($sformatf("first, offered %s in iteration %0d", late ? "late" : "early", at), 3'd1, 3,
             6, 1'b1, 1'b0);
      wait_idle();
    end

    // The later run behind the one at the lanes is taken under later_ok, and
    // the first run is offered right after it
    make_channel(3'd2, 1400, 1, 1'b0);
    make_channel(3'd3, 1400, 1, 1'b0);
    make_channel(3'd4, 1400, 1, 1'b0);
    submit("later at the lanes", 3'd2, 4, 6, 1'b0, 1'b1);
    submit("later under later_ok", 3'd3, 12, 6, 1'b0, 1'b1);
    tag_expect[3] = YIELD_ITERS;
    submit("first behind two later runs", 3'd4, 3, 6, 1'b1, 1'b0);
    wait_idle();

    // A first run never yields, and a stop wins over a yield
    make_channel(3'd0, 1400, 1, 1'b0);
    make_channel(3'd1, 1400, 1, 1'b0);
    submit("first at the lanes", 3'd0, 6, 6, 1'b1, 1'b1);
    tag_expect[0] = 6;
    wait_iteration(3'd0, 3, ITER_CLOCKS / 4);
    submit("first behind a first run", 3'd1, 2, 6, 1'b1, 1'b0);
    wait_idle();
    make_channel(3'd2, 1400, 1, 1'b0);
    make_channel(3'd3, 1400, 1, 1'b0);
    submit("later, stopped and yielding", 3'd2, 12, 6, 1'b0, 1'b1);
    wait_iteration(3'd2, 3, ITER_CLOCKS / 4);
    submit("first behind a stop", 3'd3, 2, 6, 1'b1, 1'b0);
    send_stop(3'd2, 1'b0);
    wait_idle();

    // Early stopping and a yield in one run, with converging channels
    make_channel(3'd4, 60, 4, 1'b0);
    make_channel(3'd0, 30, 8, 1'b0);
    submit("later, converging", 3'd4, 12, 6, 1'b0, 1'b1);
    submit("first, converging", 3'd0, 8, 6, 1'b1, 1'b0);
    wait_idle();

    // Yields under stalls, first and later runs at random
    stall_pct = 20;
    for (int n = 0; n < 8; n++) begin
      logic [SET_SEL_W-1:0] tag;
      int                   cap;
      bit                   first;
      tag = 3'(n % RESULT_SETS);
      wait_tag(tag);
      make_channel(tag, 1400, 1, 1'b0);
      cap   = 2 + int'(rnd(10));
      first = rnd(3) == 0;
      submit($sformatf("yield mix %0d", n), tag, cap, 6, first, 1'b1);
      repeat (int'(rnd(2 * ITER_CLOCKS))) @(posedge clk);
    end
    wait_idle();

    // Stops in the first clocks of a run from an idle decoder, so no preload
    // was done ahead, the first in the clock of the take
    stall_pct = 0;
    foreach (STOP_OFFSETS[i]) begin
      logic  [SET_SEL_W-1:0] tag;
      string                 name;
      tag  = 3'(i % RESULT_SETS);
      name = $sformatf("stopped %0d clocks after an idle take", STOP_OFFSETS[i]);
      make_channel(tag, 1400, 1, 1'b0);
      if (STOP_OFFSETS[i] == 0) begin
        submit(name, tag, 8, 6, 1'b1, 1'b0, 1'b1);
      end else begin
        submit(name, tag, 8, 6, 1'b1, 1'b0);
        stop_after_take(tag, STOP_OFFSETS[i], STOP_OFFSETS[i] < 140);
      end
      wait_idle();
    end

    // Stops of a later run taken under later_ok, which waits for the last
    // LATER_LEAD beats of the run ahead
    for (int n = 0; n < 4; n++) begin
      make_channel(3'd0, 1400, 1, 1'b0);
      make_channel(3'd1, 1400, 1, 1'b0);
      submit("later ahead", 3'd0, 1 + n % 2, 6, 1'b0, 1'b1);
      if (n == 0) begin
        submit("later under later_ok, stopped at its take", 3'd1, 8, 6, 1'b0, 1'b1, 1'b1);
      end else begin
        submit($sformatf("later under later_ok, stopped %0d clocks after its take", 2 * n), 3'd1, 8,
               6, 1'b0, 1'b1);
        stop_after_take(3'd1, 2 * n, 1'b1);
      end
      wait_idle();
    end

    // A first run taken in the clock in which the run ahead leaves the lanes
    for (int n = 0; n < 2; n++) begin
      make_channel(3'd2, 1400, 1, 1'b0);
      make_channel(3'd3, 1400, 1, 1'b0);
      submit("first ahead", 3'd2, 1 + n, 6, 1'b1, 1'b0);
      while (!(u_dut.lanes_free && (u_dut.u_runs.lane[0].valid || u_dut.u_runs.lane[1].valid))) begin
        @(negedge clk);
      end
      submit("first behind the last read, stopped at its take", 3'd3, 8, 6, 1'b1, 1'b0, 1'b1);
      wait_idle();
    end

    // A run taken while the end pass of a stopped run holds the Le_det port
    for (int n = 0; n < 3; n++) begin
      make_channel(3'd4, 1400, 1, 1'b0);
      make_channel(3'd0, 1400, 1, 1'b0);
      submit("stopped ahead", 3'd4, 8, 6, 1'b1, 1'b0);
      stop_after_take(3'd4, 1, 1'b1);
      while (!(u_dut.end_led_valid && u_dut.end_stopped)) begin
        @(negedge clk);
      end
      repeat (n * 40) @(negedge clk);
      submit("behind a stopped end pass, stopped at its take", 3'd0, 8, 6, 1'b0, 1'b1, 1'b1);
      wait_idle();
    end

    // A first run stopped at its take while a later run yields to it
    make_channel(3'd1, 1400, 1, 1'b0);
    make_channel(3'd2, 1400, 1, 1'b0);
    submit("later, yielding to a stopped first run", 3'd1, 12, 6, 1'b0, 1'b1);
    wait_iteration(3'd1, 1, 10);
    submit("first behind a yield, stopped at its take", 3'd2, 8, 6, 1'b1, 1'b0, 1'b1);
    wait_idle();

    // Unstopped runs at every cap from an idle decoder, and at the largest
    // cap under later_ok
    for (int c = 1; c <= 15; c++) begin
      make_channel(3'(c % RESULT_SETS), 1400, 1, 1'b0);
      submit($sformatf("idle take at cap %0d", c), 3'(c % RESULT_SETS), c, 6, 1'b1, 1'b0);
      wait_idle();
    end
    make_channel(3'd0, 1400, 1, 1'b0);
    make_channel(3'd1, 1400, 1, 1'b0);
    submit("later ahead", 3'd0, 1, 6, 1'b0, 1'b1);
    submit("later under later_ok at cap 15", 3'd1, 15, 6, 1'b0, 1'b1);
    wait_idle();

    // Drain and pipeline overlap measured on the unconverged back-to-back runs
    if (gap_count > 0) begin
      $display(
          "azr_ldpc_tb: %0d clocks from a run's last read to the next run's first read (mean of %0d, max %0d)",
          gap_sum / gap_count, gap_count, gap_max);
    end else begin
      $error("azr_ldpc_tb: no back-to-back run boundary measured");
      errors++;
    end
    if (iter_count > 0) begin
      $display("azr_ldpc_tb: %0.2f clocks per iteration (mean of %0d, %0d to %0d)",
               real'(iter_sum) / real'(iter_count), iter_count, iter_min, iter_max);
    end else begin
      $error("azr_ldpc_tb: no iteration measured");
      errors++;
    end

    // The cases must reach the run hand-over paths
    $display(
        "azr_ldpc_tb: %0d layers of finished runs dropped, %0d clocks of a run draining under the next, %0d end-pass clocks under the next run",
        stray_reads, drain_overlap, end_overlap);
    $display("azr_ldpc_tb: %0d clocks with a posterior write merged into a buffered entry",
             decoder_merges);
    if (stray_reads == 0 || drain_overlap == 0 || end_overlap == 0) begin
      $error("azr_ldpc_tb: run hand-over not exercised");
      errors++;
    end

    // First-run waits and yields
    $display(
        "azr_ldpc_tb: %0d runs yielded, largest first-run wait %0d clocks over %0d of %0d first runs (bound %0d, %0d in the decoder's own count)",
        runs_yielded, first_wait_max, first_waits_bounded, first_waits, YIELD_WAIT,
        u_dut.first_wait_max);
    if (runs_yielded < 5 || first_waits_bounded < 6) begin
      $error("azr_ldpc_tb: yields or bounded first-run waits not exercised");
      errors++;
    end
    if (u_dut.first_wait_max != first_wait_max) begin
      $error("azr_ldpc_tb: decoder counted a largest wait of %0d clocks", u_dut.first_wait_max);
      errors++;
    end

    // Run ends after the take and after a stop
    $display(
        "azr_ldpc_tb: run_done at most %0d clocks after the take of a one-iteration run and %0d clocks past its iterations over %0d runs (RUN_OVERHEAD %0d)",
        take_end_max, take_overhead_max, take_checked, RUN_OVERHEAD);
    $display(
        "azr_ldpc_tb: run_done at most %0d clocks after a stop over %0d stopped runs (RUN_DRAIN %0d), %0d behind a stopped end pass, %0d behind a yielding run",
        stop_end_max, stop_checked, RUN_DRAIN, held_stop_max, waiting_stop_max);
    if (stop_checked < 30 || take_checked < 40 || held_stop_max == 0 || waiting_stop_max == 0) begin
      $error("azr_ldpc_tb: run ends after a take or a stop not exercised");
      errors++;
    end

    errors += port_errors;
    if (runs_checked != 124) begin
      $error("azr_ldpc_tb: %0d runs checked, 124 expected", runs_checked);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "azr_ldpc_tb: FAILED with %0d errors", errors);
    end
    $display("azr_ldpc_tb: PASSED");
    $finish;
  end

endmodule
