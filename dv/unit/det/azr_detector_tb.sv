// ============================================================================
// azr_detector_tb.sv : detector testbench against the reference model
// ============================================================================

// The scoreboard updates its own state with blocking assignments in the
// clock processes, reads reset as data, and keeps its random source class
// in this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module azr_detector_tb;

  import azr_pkg::*;

  import "DPI-C" function void azr_m_reset(input int small_build);
  import "DPI-C" function void azr_m_apb_write(
    input int addr,
    input int data
  );
  import "DPI-C" function void azr_u_det_set(
    input int k,
    input int y,
    input int erased,
    input int la
  );
  import "DPI-C" function void azr_u_det_segment(input int seg);
  import "DPI-C" function int azr_u_det_le(input int k);

  localparam int ADDR_TARGET = 'h030;
  localparam int ADDR_NP = 'h040;
  localparam int ADDR_SCALE = 'h070;
  localparam int TIMEOUT = 40000;
  localparam int SHARE_RELEASE = 7000;
  localparam int STALL_CLOCKS = 120;
  localparam int QUIET_CLOCKS = 16;
  localparam int PICK_SET = 4;
  localparam int PICK_SEL = 2;

  // ==========================================================================
  // Random source
  // ==========================================================================

  class azr_det_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // Uniform in [lo, hi]
    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  azr_cfg_t                       cfg;
  logic                           job_valid;
  logic                           job_ready;
  azr_job_t                       job;
  logic                           job_done_valid;
  azr_job_done_t                  job_done;
  logic                           cancel_valid;
  logic          [ SET_SEL_W-1:0] cancel_tag;
  logic                           smp_rd_valid;
  logic                           smp_rd_ready;
  azr_smp_addr_t                  smp_rd;
  logic                           smp_rsp_valid;
  logic          [SMP_WORD_W-1:0] smp_rsp_data;
  logic                           led_wr_valid;
  logic                           led_wr_ready;
  azr_led_wr_t                    led_wr;
  logic                           lel_rd_valid;
  logic                           lel_rd_ready;
  azr_set_addr_t                  lel_rd;
  logic                           lel_rsp_valid;
  logic          [LEL_WORD_W-1:0] lel_rsp_data;

  azr_detector u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .smp_rd_valid  (smp_rd_valid),
      .smp_rd_ready  (smp_rd_ready),
      .smp_rd        (smp_rd),
      .smp_rsp_valid (smp_rsp_valid),
      .smp_rsp_data  (smp_rsp_data),
      .led_wr_valid  (led_wr_valid),
      .led_wr_ready  (led_wr_ready),
      .led_wr        (led_wr),
      .lel_rd_valid  (lel_rd_valid),
      .lel_rd_ready  (lel_rd_ready),
      .lel_rd        (lel_rd),
      .lel_rsp_valid (lel_rsp_valid),
      .lel_rsp_data  (lel_rsp_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  typedef struct {
    int tag;
    int sel;
    int seg;
    bit first;
    int release_at;
    int taken_at;
  } job_rec_t;

  azr_det_rng                   rng;
  int unsigned                  seed;
  int                           cycle;
  int                           errors;
  int                           checked_values;
  int                           checked_jobs;

  // Arrays of the sector buffer
  logic        [SMP_WORD_W-1:0] smp_mem        [SAMPLE_ARRAYS] [SECTOR_WORDS];
  logic        [LEL_WORD_W-1:0] lel_mem        [  RESULT_SETS] [SECTOR_WORDS];
  logic        [LED_WORD_W-1:0] led_mem        [  RESULT_SETS] [SECTOR_WORDS];
  int                           led_writes     [  RESULT_SETS] [SECTOR_WORDS];

  // Jobs
  job_rec_t                     plan           [            $];
  job_rec_t                     running        [            $];
  int                           cancel_at;
  int                           cancel_set;
  int                           cancel_accepts;
  int                           share_at       [            2];
  int                           share_set      [            2];
  int                           share_accepts  [            2];
  int                           share_limit    [            2];
  int                           cancelled_at   [  RESULT_SETS];
  int                           direct_at      [            2];
  int                           direct_set     [            2];
  int                           done_clocks    [            $];
  int                           charge_slack;
  int                           first_accept;
  int                           last_done;

  // Engine choice at each take, seen from the engines
  logic        [         E-1:0] engine_idle;
  logic        [         E-1:0] engine_open;
  int                           takes_beside;
  int                           takes_behind;

  // Port behaviour
  int                           smp_ready_pct;
  int                           lel_ready_pct;
  int                           wr_ready_pct;
  bit                           smp_hold;

  function automatic void fail(input string message);
    errors++;
    $error("seed %0d cycle %0d: %s", seed, cycle, message);
  endfunction

  function automatic int seg_start(input int seg);
    return (seg < SHORT_SEGS) ? SEG_SHORT * seg : SHORT_SEGS * SEG_SHORT + SEG_LONG * (seg - SHORT_SEGS);
  endfunction

  function automatic int seg_len(input int seg);
    return (seg < SHORT_SEGS) ? SEG_SHORT : SEG_LONG;
  endfunction

  // ==========================================================================
  // Configuration and sector contents
  // ==========================================================================

  int g[3];

  // Scale fields by seed: the reset value, two factors below 8/8, or one
  // factor below 8/8 with the other field 0 or above 8, acting as 8
  task automatic make_scales();
    int det_field;
    int ldpc_field;
    case (seed % 3)
      0: begin
        det_field  = 8;
        ldpc_field = 8;
      end
      1: begin
        det_field  = rng.range(1, 7);
        ldpc_field = rng.range(1, 7);
      end
      default: begin
        det_field  = rng.range(1, 7);
        ldpc_field = rng.chance(50) ? 0 : rng.range(9, 15);
        if (rng.chance(50)) begin
          {det_field, ldpc_field} = {ldpc_field, det_field};
        end
      end
    endcase
    cfg.det_scale  = SCALE_W'(det_field);
    cfg.ldpc_scale = SCALE_W'(ldpc_field);
    azr_m_apb_write(ADDR_SCALE, (ldpc_field << 8) | det_field);
    $display("azr_detector_tb: seed %0d DET_SCALE %0d LDPC_SCALE %0d", seed, det_field, ldpc_field);
  endtask

  task automatic make_config();
    int flavour;
    flavour = rng.range(0, 2);
    cfg = '0;
    cfg.enable = 1'b1;
    for (int i = 0; i < 3; i++) begin
      g[i] = (flavour == 0) ? rng.range(4, 40) : rng.range(-128, 127);
      cfg.target[i] = COEF_W'(g[i]);
    end
    for (int p = 0; p < 8; p++) begin
      if (flavour == 0) begin
        cfg.np[p].a1     = COEF_W'(rng.range(-40, 40));
        cfg.np[p].a2     = COEF_W'(rng.range(-20, 20));
        cfg.np[p].weight = 8'(rng.range(16, 96));
        cfg.np[p].offset = 8'(rng.range(0, 16));
      end else begin
        cfg.np[p].a1     = COEF_W'(rng.range(-128, 127));
        cfg.np[p].a2     = COEF_W'(rng.range(-128, 127));
        cfg.np[p].weight = 8'(rng.range(0, 255));
        cfg.np[p].offset = 8'(rng.range(0, 255));
      end
    end
    azr_m_reset(int'(SMALL_BUILD));
    azr_m_apb_write(ADDR_TARGET, {8'h00, cfg.target[2], cfg.target[1], cfg.target[0]});
    for (int p = 0; p < 8; p++) begin
      azr_m_apb_write(ADDR_NP + 4 * p, {
                      cfg.np[p].offset, cfg.np[p].weight, cfg.np[p].a2, cfg.np[p].a1});
    end
    make_scales();
    $display("azr_detector_tb: seed %0d config flavour %0d target %0d %0d %0d", seed, flavour,
             g[0], g[1], g[2]);
  endtask

  // Noisy partial-response samples of random bits, with erased runs
  task automatic make_samples(input int sel);
    int bits[3];
    int erase_left;
    int noise;
    noise      = rng.range(4, 60);
    erase_left = 0;
    bits       = '{0, 0, 0};
    for (int w = 0; w < SECTOR_WORDS; w++) begin
      for (int j = 0; j < WORD_POS; j++) begin
        int y;
        bit erased;
        bits[2] = bits[1];
        bits[1] = bits[0];
        bits[0] = rng.range(0, 1);
        y = 0;
        for (int i = 0; i < 3; i++) begin
          y += (bits[i] != 0) ? g[i] : -g[i];
        end
        y += rng.range(-noise, noise);
        if (rng.chance(2)) begin
          y = rng.range(-127, 127);
        end
        y = (y > 127) ? 127 : ((y < -127) ? -127 : y);
        if (erase_left == 0 && rng.next() % 1000 < 3) begin
          erase_left = rng.range(1, 40);
        end
        erased = erase_left > 0;
        if (erase_left > 0) begin
          erase_left--;
        end
        smp_mem[sel][w][SMP_FIELD_W*j+:SMP_FIELD_W] = {rng.range(0, 1) == 1, erased, EQ_W'(y)};
      end
    end
  endtask

  task automatic make_apriori(input int tag);
    int spread;
    spread = rng.range(8, 127);
    for (int w = 0; w < SECTOR_WORDS; w++) begin
      for (int j = 0; j < WORD_POS; j++) begin
        lel_mem[tag][w][LE_LDPC_W*j+:LE_LDPC_W] = LE_LDPC_W'(rng.range(-spread, spread));
      end
    end
  endtask

  // ==========================================================================
  // Buffer ports
  // ==========================================================================

  logic [SMP_WORD_W-1:0] smp_pipe[BUF_RD_LAT];
  logic [BUF_RD_LAT-1:0] smp_pipe_valid;
  logic [LEL_WORD_W-1:0] lel_pipe[BUF_RD_LAT];
  logic [BUF_RD_LAT-1:0] lel_pipe_valid;

  assign smp_rsp_valid = smp_pipe_valid[BUF_RD_LAT-1];
  assign smp_rsp_data  = smp_pipe[BUF_RD_LAT-1];
  assign lel_rsp_valid = lel_pipe_valid[BUF_RD_LAT-1];
  assign lel_rsp_data  = lel_pipe[BUF_RD_LAT-1];

  // Every port stalls around the cancels of shared engines, so that reads
  // of the cancelled set are still waiting when they arrive.
  always @(negedge clk) begin
    if (rst_n && smp_hold) begin
      smp_rd_ready <= 1'b0;
      lel_rd_ready <= 1'b1;
      led_wr_ready <= 1'b1;
    end else if (rst_n) begin
      if ((share_at[0] >= 0 && cycle >= share_at[0] - 3 && cycle < share_at[0] + STALL_CLOCKS) ||
          (share_at[1] >= 0 && cycle >= share_at[1] - 3 && cycle < share_at[1] + STALL_CLOCKS)) begin
        smp_rd_ready <= 1'b0;
        lel_rd_ready <= 1'b0;
        led_wr_ready <= 1'b0;
      end else begin
        smp_rd_ready <= rng.chance(smp_ready_pct);
        lel_rd_ready <= rng.chance(lel_ready_pct);
        led_wr_ready <= rng.chance(wr_ready_pct);
      end
    end
  end

  always @(posedge clk) begin
    int word;
    for (int s = BUF_RD_LAT - 1; s > 0; s--) begin
      smp_pipe[s]       <= smp_pipe[s-1];
      smp_pipe_valid[s] <= smp_pipe_valid[s-1];
      lel_pipe[s]       <= lel_pipe[s-1];
      lel_pipe_valid[s] <= lel_pipe_valid[s-1];
    end
    smp_pipe_valid[0] <= rst_n && smp_rd_valid && smp_rd_ready;
    lel_pipe_valid[0] <= rst_n && lel_rd_valid && lel_rd_ready;
    smp_pipe[0]       <= 'x;
    lel_pipe[0]       <= 'x;
    if (rst_n && smp_rd_valid && smp_rd_ready) begin
      word = 4 * int'(smp_rd.col) + int'(smp_rd.sb);
      if (word >= SECTOR_WORDS || int'(smp_rd.sel) >= SAMPLE_ARRAYS) begin
        fail($sformatf("sample read outside the array: sel %0d word %0d", smp_rd.sel, word));
      end else begin
        smp_pipe[0] <= smp_mem[smp_rd.sel][word];
      end
    end
    if (rst_n && lel_rd_valid && lel_rd_ready) begin
      word = 4 * int'(lel_rd.col) + int'(lel_rd.sb);
      if (word >= SECTOR_WORDS || int'(lel_rd.sel) >= RESULT_SETS) begin
        fail($sformatf("Le_ldpc read outside the array: set %0d word %0d", lel_rd.sel, word));
      end else begin
        lel_pipe[0] <= lel_mem[lel_rd.sel][word];
      end
    end
    if (rst_n && led_wr_valid && led_wr_ready) begin
      word = 4 * int'(led_wr.addr.col) + int'(led_wr.addr.sb);
      if (word >= SECTOR_WORDS || int'(led_wr.addr.sel) >= RESULT_SETS) begin
        fail($sformatf("Le_det write outside the array: set %0d word %0d", led_wr.addr.sel, word));
      end else begin
        if (cancelled_at[led_wr.addr.sel] >= 0 && cycle > cancelled_at[led_wr.addr.sel] + 1) begin
          fail($sformatf("Le_det write to set %0d after its cancel", led_wr.addr.sel));
        end
        led_mem[led_wr.addr.sel][word] <= led_wr.data;
        led_writes[led_wr.addr.sel][word]++;
      end
    end
  end

  // ==========================================================================
  // Job driver and completion check
  // ==========================================================================

  // A job waits while a job of its set and segment runs
  function automatic bit set_busy(input job_rec_t r);
    foreach (running[i]) begin
      if (running[i].tag == r.tag && running[i].seg == r.seg) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_job(input job_rec_t r);
    int start;
    int len;
    int lo;
    int hi;
    start = seg_start(r.seg);
    len   = seg_len(r.seg);
    lo    = (start >= 64) ? start - 64 : 0;
    hi    = (start + len + 64 <= N_BITS) ? start + len + 64 : N_BITS;
    for (int k = lo; k < hi; k++) begin
      logic [SMP_FIELD_W-1:0] field;
      logic [  LE_LDPC_W-1:0] la;
      field = smp_mem[r.sel][k/WORD_POS][SMP_FIELD_W*(k%WORD_POS)+:SMP_FIELD_W];
      la    = lel_mem[r.tag][k/WORD_POS][LE_LDPC_W*(k%WORD_POS)+:LE_LDPC_W];
      azr_u_det_set(k, int'($signed(field[EQ_W-1:0])), int'(field[EQ_W]),
                    r.first ? 0 : int'($signed(la)));
    end
    azr_u_det_segment(r.seg);
    for (int w = start / WORD_POS; w < (start + len) / WORD_POS; w++) begin
      if (led_writes[r.tag][w] != 1) begin
        fail($sformatf(
             "set %0d segment %0d word %0d written %0d times", r.tag, r.seg, w, led_writes[r.tag][w]
             ));
      end
    end
    for (int k = start; k < start + len; k++) begin
      int exp_le;
      int got_le;
      exp_le = azr_u_det_le(k);
      got_le = int'($signed(led_mem[r.tag][k/WORD_POS][LE_DET_W*(k%WORD_POS)+:LE_DET_W]));
      checked_values++;
      if (exp_le != got_le) begin
        fail($sformatf(
             "MISMATCH set %0d segment %0d position %0d expected %0d got %0d",
             r.tag,
             r.seg,
             k,
             exp_le,
             got_le
             ));
        if (errors > 20) begin
          $fatal(1, "FAIL seed %0d: too many mismatches", seed);
        end
      end
    end
    checked_jobs++;
  endtask

  // A job is not offered in the clock that cancels its own set.
  always @(negedge clk) begin
    int cancel_now;
    cancel_now = -1;
    if (rst_n && cycle == cancel_at) begin
      cancel_now = cancel_set;
    end
    for (int k = 0; k < 2; k++) begin
      if (rst_n && cycle == share_at[k]) begin
        cancel_now = share_set[k];
      end
      if (rst_n && cycle == direct_at[k]) begin
        cancel_now = direct_set[k];
      end
    end
    job_valid    <= 1'b0;
    cancel_valid <= cancel_now >= 0;
    if (cancel_now >= 0) begin
      cancel_tag <= SET_SEL_W'(cancel_now);
    end
    if (rst_n && plan.size() > 0 && plan[0].release_at <= cycle && !set_busy(
            plan[0]
        ) && plan[0].tag != cancel_now) begin
      job_valid   <= 1'b1;
      job.tag     <= SET_SEL_W'(plan[0].tag);
      job.smp_sel <= SMP_SEL_W'(plan[0].sel);
      job.seg     <= SEG_W'(plan[0].seg);
      job.first   <= plan[0].first;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cancel_valid) begin
      cancelled_at[cancel_tag] = cycle;
      for (int i = running.size() - 1; i >= 0; i--) begin
        if (running[i].tag == int'(cancel_tag)) begin
          running.delete(i);
        end
      end
      for (int j = 0; j < SEGMENTS; j++) begin
        after_cancel.delete(32 * int'(cancel_tag) + j);
      end
    end
    if (rst_n && job_valid && job_ready) begin
      job_rec_t r;
      r = plan.pop_front();
      r.taken_at = cycle;
      if (cancel_valid && int'(cancel_tag) == r.tag) begin
        fail("job taken in its own cancel clock");
      end
      cancelled_at[r.tag] = -1;
      running.push_back(r);
      if (r.tag == cancel_set && cancel_at < 0) begin
        cancel_accepts++;
        if (cancel_accepts == 3) begin
          cancel_at = cycle + rng.range(100, 900);
        end
      end
      // A cancel of a shared engine waits for every job of its set.
      for (int k = 0; k < 2; k++) begin
        if (r.tag == share_set[k] && r.release_at == SHARE_RELEASE && share_at[k] < 0) begin
          share_accepts[k]++;
          if (share_accepts[k] == E) begin
            share_limit[k] = cycle + 3000;
          end
        end
      end
      if (first_accept < 0) begin
        first_accept = cycle;
      end
      if (|(engine_open & ~engine_idle)) begin
        if (|(engine_open & engine_idle)) begin
          takes_beside++;
        end else begin
          takes_behind++;
        end
      end
      for (
          int w = seg_start(r.seg) / WORD_POS;
          w < (seg_start(r.seg) + seg_len(r.seg)) / WORD_POS;
          w++
      ) begin
        led_writes[r.tag][w] = 0;
      end
    end
    if (rst_n && job_done_valid) begin
      int found;
      found = -1;
      for (int i = 0; i < running.size(); i++) begin
        if (running[i].tag == int'(job_done.tag) && running[i].seg == int'(job_done.seg)) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "job_done for set %0d segment %0d that is not running", job_done.tag, job_done.seg));
      end else begin
        check_job(running[found]);
        done_clocks.push_back(int'(job_done.clocks));
        // A job is charged at most the clocks from the clock it was taken
        // to the clock in which its engine passed its last word to the
        // registered write arbiter, at least one clock before the write
        // leaves the port and two before job_done.
        begin
          int own;
          own = cycle - running[found].taken_at - 2;
          if (int'(job_done.clocks) > own) begin
            fail($sformatf(
                 "set %0d segment %0d charged %0d clocks, %0d from its start to its last word",
                 job_done.tag,
                 job_done.seg,
                 job_done.clocks,
                 own
                 ));
          end
          charge_slack = (own - int'(job_done.clocks) < charge_slack) ?
              own - int'(job_done.clocks) : charge_slack;
          if (after_cancel.exists(32 * int'(job_done.tag) + int'(job_done.seg))) begin
            charges_after_cancel++;
            after_cancel.delete(32 * int'(job_done.tag) + int'(job_done.seg));
          end
        end
        // The charge runs from one last-word write to the next, so write
        // stalls move a few clocks between neighbouring jobs.
        if (int'(job_done.clocks) < seg_len(running[found].seg) - WIN_LEN) begin
          fail($sformatf(
               "job charged %0d clocks for %0d positions",
               job_done.clocks,
               seg_len(
                   running[found].seg
               )
               ));
        end
        running.delete(found);
        last_done = cycle;
      end
    end
  end

  // ==========================================================================
  // Engine probes
  // ==========================================================================

  // Cancels that meet a live job of another set on one engine, counted
  // inside the engines because the ports do not show which engine ran a job
  int           drops_beside_live;
  int           drops_tail;
  int           stale_responses;

  // Jobs that an engine charges after a cancelled job left it, by set and
  // segment: a live job beside a dropped one, or a job taken after a drop
  // or flush before the engine wrote another last word
  bit           after_cancel         [int];
  bit   [E-1:0] engine_cancelled;
  int           charges_after_cancel;
  int           restarts_beside_live;
  logic [E-1:0] engine_free;

  // A cancel of a shared engine goes out a few clocks after an engine is
  // seen in its case, or at its time limit if none is. In the first case a
  // loaded job of the cancelled set waits behind a running live job, in the
  // second a live job waits behind a running job of the cancelled set.
  logic [E-1:0] share_case           [2];
  int           drops_head;

  initial begin
    drops_beside_live    = 0;
    drops_tail           = 0;
    drops_head           = 0;
    stale_responses      = 0;
    engine_cancelled     = '0;
    charges_after_cancel = 0;
    restarts_beside_live = 0;
  end

  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (rst_n && share_limit[k] >= 0 && share_at[k] < 0) begin
        if (|share_case[k]) begin
          share_at[k] = cycle + rng.range(1, 30);
        end else if (cycle >= share_limit[k]) begin
          share_at[k] = cycle + 1;
        end
      end
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_probe
    assign engine_free[e] = u_dut.g_engine[e].u_engine.idle && !u_dut.g_engine[e].u_engine.quiet;
    assign engine_idle[e] = u_dut.g_engine[e].u_engine.idle;
    assign engine_open[e] = u_dut.g_engine[e].u_engine.can_accept;

    always_comb begin
      for (int k = 0; k < 2; k++) begin
        share_case[k][e] = 1'b0;
        for (int c = 0; c < 2; c++) begin
          if (u_dut.g_engine[e].u_engine.ctx[c].valid
              && (int'(u_dut.g_engine[e].u_engine.ctx[c].job.tag) == share_set[k])
              && (u_dut.g_engine[e].u_engine.ctx[c].alloc != '0)
              && u_dut.g_engine[e].u_engine.ctx[1-c].valid
              && (int'(u_dut.g_engine[e].u_engine.ctx[1-c].job.tag) != share_set[k])
              && (int'(u_dut.g_engine[e].u_engine.old_id) == ((k == 0) ? 1 - c : c))) begin
            share_case[k][e] = 1'b1;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && u_dut.g_engine[e].u_engine.drop
          && u_dut.g_engine[e].u_engine.ctx_info[!u_dut.g_engine[e].u_engine.drop_id].live) begin
        drops_beside_live++;
        if (u_dut.g_engine[e].u_engine.drop_tail) begin
          drops_tail++;
        end
        if (u_dut.g_engine[e].u_engine.drop_head) begin
          drops_head++;
        end
      end
      if (rst_n) begin
        for (int c = 0; c < 2; c++) begin
          if (u_dut.g_engine[e].u_engine.drop && (c != int'(u_dut.g_engine[e].u_engine.drop_id))
              && u_dut.g_engine[e].u_engine.ctx_info[c].live) begin
            after_cancel[32*int'(u_dut.g_engine[e].u_engine.ctx[c].job.tag)+
                         int'(u_dut.g_engine[e].u_engine.ctx[c].job.seg)] = 1'b1;
          end
        end
        if (u_dut.g_engine[e].u_engine.restart
            && u_dut.g_engine[e].u_engine.ctx_info[!u_dut.g_engine[e].u_engine.drop_id].live) begin
          restarts_beside_live++;
        end
        if (u_dut.g_engine[e].u_engine.accept && engine_cancelled[e]) begin
          after_cancel[32*int'(job.tag)+int'(job.seg)] = 1'b1;
        end
        if (u_dut.g_engine[e].u_engine.drop || u_dut.g_engine[e].u_engine.flush) begin
          engine_cancelled[e] = 1'b1;
        end else if (u_dut.g_engine[e].u_engine.ob_release
                     && u_dut.g_engine[e].u_engine.ob_release_last) begin
          engine_cancelled[e] = 1'b0;
        end
      end
      if (rst_n && ((u_dut.g_engine[e].u_engine.smp_rsp_valid
                     && !u_dut.g_engine[e].u_engine.smp_rsp_ok)
                    || (u_dut.g_engine[e].u_engine.lel_rsp_valid
                        && !u_dut.g_engine[e].u_engine.lel_rsp_ok))) begin
        stale_responses++;
      end
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  // Late sample response of a cancelled job. With every engine idle, a
  // job on engine 0 is cancelled while its first sample read waits for the
  // port, which flushes the engine. The next job reuses the read's window
  // buffer entry, and the port then answers the old read after the new
  // read of that entry was taken. A first job cancelled early puts the ring
  // at entry 0 for both.
  task automatic wait_all_idle();
    bit busy;
    busy = 1'b1;
    while (busy && cycle < TIMEOUT) begin
      @(posedge clk);
      busy = !(&engine_free);
    end
  endtask

  task automatic take_job(input int tag, input int sel, input int seg);
    add_job(tag, sel, seg, 1'b1, cycle);
    while (plan.size() > 0 && cycle < TIMEOUT) begin
      @(posedge clk);
    end
  endtask

  task automatic stale_phase();
    int earlier;
    earlier = stale_responses;
    wait_all_idle();
    take_job(1, 1, 5);
    repeat (8) @(posedge clk);
    direct_at[0]  = cycle + 1;
    direct_set[0] = 1;
    wait_all_idle();
    smp_hold = 1'b1;
    take_job(2, 2, 9);
    repeat (4) @(posedge clk);
    direct_at[1]  = cycle + 1;
    direct_set[1] = 2;
    repeat (2 * QUIET_CLOCKS) @(posedge clk);
    take_job(3, 3, 13);
    repeat (4) @(posedge clk);
    smp_hold = 1'b0;
    while (running.size() > 0 && cycle < TIMEOUT) begin
      @(posedge clk);
    end
    $display("azr_detector_tb: %0d late responses after the cancel of a waiting read",
             stale_responses - earlier);
  endtask

  task automatic add_job(input int tag, input int sel, input int seg, input bit first,
                         input int release_at);
    job_rec_t r;
    r.tag        = tag;
    r.sel        = sel;
    r.seg        = seg;
    r.first      = first;
    r.release_at = release_at;
    plan.push_back(r);
  endtask

  // Segments in a random order
  task automatic shuffle_segments(output int segs[SEGMENTS]);
    for (int j = 0; j < SEGMENTS; j++) begin
      segs[j] = j;
    end
    for (int j = SEGMENTS - 1; j > 0; j--) begin
      int k;
      int tmp;
      k       = rng.range(0, j);
      tmp     = segs[j];
      segs[j] = segs[k];
      segs[k] = tmp;
    end
  endtask

  // Engine choice. A lone job runs until its engine can take a second job,
  // and then E jobs are offered back to back. The first E - 1 find idle
  // engines beside the open busy one and the last finds only that one.
  task automatic pick_phase();
    int beside;
    int behind;
    int segs[SEGMENTS];
    beside = takes_beside;
    behind = takes_behind;
    shuffle_segments(segs);
    wait_all_idle();
    add_job(PICK_SET, PICK_SEL, segs[0], 1'b0, cycle);
    while ((plan.size() > 0 || !(|(engine_open & ~engine_idle))) && cycle < TIMEOUT) begin
      @(posedge clk);
    end
    for (int j = 1; j <= E; j++) begin
      add_job(PICK_SET, PICK_SEL, segs[j], 1'b0, cycle);
    end
    while ((plan.size() > 0 || running.size() > 0) && cycle < TIMEOUT) begin
      @(posedge clk);
    end
    $display(
        "azr_detector_tb: %0d jobs of the engine choice phase beside an open busy engine, %0d behind one",
        takes_beside - beside, takes_behind - behind);
    if (takes_beside == beside || takes_behind == behind) begin
      fail($sformatf(
           "engine choice phase: %0d takes beside an open busy engine, %0d behind one",
           takes_beside - beside,
           takes_behind - behind
           ));
    end
  endtask

  initial begin
    int unsigned plus_seed;
    int          t;
    int          order     [SEGMENTS];
    if ($value$plusargs("seed=%d", plus_seed)) begin
      seed = plus_seed;
    end else begin
      seed = $urandom;
    end
    rng            = new(seed);
    // Falling edge at time 0, so a random start state is reset at once
    rst_n          = 1'b1;
    #0;
    rst_n          = 1'b0;
    cycle          = 0;
    errors         = 0;
    checked_values = 0;
    checked_jobs   = 0;
    first_accept   = -1;
    last_done      = 0;
    cancel_at      = -1;
    cancel_accepts = 0;
    cancel_set     = 0;
    share_set      = '{4, 2};
    for (int k = 0; k < 2; k++) begin
      share_at[k]      = -1;
      share_accepts[k] = 0;
      share_limit[k]   = -1;
      direct_at[k]     = -1;
      direct_set[k]    = -1;
    end
    smp_hold       = 1'b0;
    charge_slack   = 1 << 30;
    takes_beside   = 0;
    takes_behind   = 0;
    job_valid      = 1'b0;
    job            = '0;
    cancel_valid   = 1'b0;
    cancel_tag     = '0;
    smp_rd_ready   = 1'b0;
    lel_rd_ready   = 1'b0;
    led_wr_ready   = 1'b0;
    smp_pipe_valid = '0;
    lel_pipe_valid = '0;
    for (int s = 0; s < RESULT_SETS; s++) begin
      cancelled_at[s] = -1;
      for (int w = 0; w < SECTOR_WORDS; w++) begin
        led_mem[s][w]    = '0;
        led_writes[s][w] = 0;
      end
    end
    smp_ready_pct = rng.range(60, 100);
    lel_ready_pct = rng.range(60, 100);
    wr_ready_pct  = rng.range(50, 100);

    make_config();
    for (int a = 0; a < SAMPLE_ARRAYS; a++) begin
      make_samples(a);
    end
    for (int s = 0; s < RESULT_SETS; s++) begin
      make_apriori(s);
    end

    // Later pass of set 1 at full rate, so engines take jobs back to back
    shuffle_segments(order);
    for (int j = 0; j < SEGMENTS; j++) begin
      add_job(1, 1, order[j], 1'b0, 0);
    end

    // First pass of set 0 streaming in segment order
    t = 200;
    for (int j = 0; j < SEGMENTS; j++) begin
      add_job(0, 0, j, 1'b1, t);
      t += rng.range(40, 160);
    end

    // Set 2 is cancelled while some of its jobs run and others wait
    for (int j = 0; j < 8; j++) begin
      add_job(2, 2, rng.range(4 * j, 4 * j + 3), 1'b0, t);
    end
    cancel_set = 2;

    // Later pass of set 0 after its first pass
    for (int j = 0; j < 6; j++) begin
      add_job(0, 0, rng.range(0, SEGMENTS - 1) == j ? SEGMENTS - 1 : 5 * j + rng.range(0, 4), 1'b0,
              t);
    end
    add_job(0, 0, SEGMENTS - 1, 1'b0, t);

    // Sets 3 and 4 share every engine, set 3 running and set 4 waiting, and
    // set 4 is cancelled. Then set 2 runs with set 3 waiting, and set 2 is
    // cancelled.
    begin
      int segs[3][SEGMENTS];
      for (int m = 0; m < 3; m++) begin
        shuffle_segments(segs[m]);
      end
      for (int j = 0; j < E; j++) begin
        add_job(3, 3, segs[0][j], 1'b0, SHARE_RELEASE);
      end
      for (int j = 0; j < E; j++) begin
        add_job(4, 1, segs[1][j], 1'b0, SHARE_RELEASE);
      end
      for (int j = 0; j < E; j++) begin
        add_job(2, 2, segs[2][j], 1'b0, SHARE_RELEASE);
      end
      for (int j = 0; j < E; j++) begin
        add_job(3, 3, segs[0][E+j], 1'b0, SHARE_RELEASE);
      end
    end

    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    while ((plan.size() > 0 || running.size() > 0 || share_at[0] < 0 || share_at[0] >= cycle ||
            share_at[1] < 0 || share_at[1] >= cycle) && cycle < TIMEOUT) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    stale_phase();
    pick_phase();

    if (plan.size() > 0 || running.size() > 0) begin
      fail($sformatf(
           "%0d jobs not taken and %0d not done at the time limit", plan.size(), running.size()));
    end
    if (checked_jobs == 0) begin
      fail("no job was checked");
    end
    if (cancel_at < 0 || cancel_at >= cycle) begin
      fail("the cancel was never issued");
    end
    if (share_at[0] < 0 || share_at[0] >= cycle || share_at[1] < 0 || share_at[1] >= cycle) begin
      fail("a cancel of shared engines was never issued");
    end
    if (charges_after_cancel == 0 || restarts_beside_live == 0) begin
      fail($sformatf(
           "charges after a cancel not exercised: %0d jobs, %0d behind a dropped job",
           charges_after_cancel,
           restarts_beside_live
           ));
    end
    if (stale_responses == 0) begin
      fail("no late read response of a cancelled job reached an engine");
    end
    if (drops_tail == 0 || drops_head == 0) begin
      fail($sformatf(
           "cancel beside a live job not exercised: %0d from the ring head, %0d from the tail",
           drops_head,
           drops_tail
           ));
    end
    begin
      int lo;
      int hi;
      lo = 1 << 30;
      hi = 0;
      foreach (done_clocks[i]) begin
        lo = (done_clocks[i] < lo) ? done_clocks[i] : lo;
        hi = (done_clocks[i] > hi) ? done_clocks[i] : hi;
      end
      $display(
          "azr_detector_tb: %0d jobs, %0d values checked, charged clocks %0d to %0d, %0d clocks",
          checked_jobs, checked_values, lo, hi, last_done - first_accept);
      $display("azr_detector_tb: set %0d cancelled at cycle %0d", cancel_set, cancel_at);
      $display("azr_detector_tb: sets %0d and %0d cancelled at cycles %0d and %0d", share_set[0],
               share_set[1], share_at[0], share_at[1]);
      $display(
          "azr_detector_tb: %0d drops beside a live job, %0d from the ring head, %0d from the tail, %0d stale responses",
          drops_beside_live, drops_head, drops_tail, stale_responses);
      $display(
          "azr_detector_tb: %0d jobs charged after a cancelled job, %0d behind a dropped job, least margin to the own clocks %0d",
          charges_after_cancel, restarts_beside_live, charge_slack);
      $display(
          "azr_detector_tb: %0d jobs taken with an idle and a busy engine open, %0d with only busy engines open",
          takes_beside, takes_behind);
    end
    if (errors == 0) begin
      $display("PASS seed %0d cycles %0d", seed, cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL seed %0d cycles %0d errors %0d", seed, cycle, errors);
    end
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on BLKSEQ */
