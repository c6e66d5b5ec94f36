// ============================================================================
// azr_output_tb.sv : output framer testbench against the frame rules
// ============================================================================

module azr_output_tb;
  import azr_pkg::*;

  localparam int AXIS_W = 128;
  localparam int DATA_BEATS = K_BITS / AXIS_W;
  localparam int LLR_PER_BEAT = AXIS_W / LLR_W;
  localparam int LLR_BEATS = K_BITS / LLR_PER_BEAT;
  localparam int SETS = RESULT_SETS;
  localparam int WATCHDOG = 200000;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  azr_cfg_t                            cfg;
  logic                                frame_valid;
  logic                                frame_ready;
  azr_frame_req_t                      frame;
  logic                                dat_rd_valid;
  logic                                dat_rd_ready;
  azr_set_wide_addr_t                  dat_rd;
  logic                                dat_rsp_valid;
  logic               [DAT_WIDE_W-1:0] dat_rsp_data;
  logic                                led_rd_valid;
  logic                                led_rd_ready;
  azr_set_addr_t                       led_rd;
  logic                                led_rsp_valid;
  logic               [LED_WORD_W-1:0] led_rsp_data;
  logic                                lel_rd_valid;
  logic                                lel_rd_ready;
  azr_set_addr_t                       lel_rd;
  logic                                lel_rsp_valid;
  logic               [LEL_WORD_W-1:0] lel_rsp_data;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready;
  logic               [    AXIS_W-1:0] m_axis_tdata;
  logic                                m_axis_tlast;
  logic                                m_axis_tuser;
  logic                                m_axis_tdest;
  logic                                set_free_valid;
  logic               [ SET_SEL_W-1:0] set_free_tag;
  azr_events_t                         events;
  logic                                busy;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  azr_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .frame_valid   (frame_valid),
      .frame_ready   (frame_ready),
      .frame         (frame),
      .dat_rd_valid  (dat_rd_valid),
      .dat_rd_ready  (dat_rd_ready),
      .dat_rd        (dat_rd),
      .dat_rsp_valid (dat_rsp_valid),
      .dat_rsp_data  (dat_rsp_data),
      .led_rd_valid  (led_rd_valid),
      .led_rd_ready  (led_rd_ready),
      .led_rd        (led_rd),
      .led_rsp_valid (led_rsp_valid),
      .led_rsp_data  (led_rsp_data),
      .lel_rd_valid  (lel_rd_valid),
      .lel_rd_ready  (lel_rd_ready),
      .lel_rd        (lel_rd),
      .lel_rsp_valid (lel_rsp_valid),
      .lel_rsp_data  (lel_rsp_data),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tdest  (m_axis_tdest),
      .set_free_valid(set_free_valid),
      .set_free_tag  (set_free_tag),
      .events        (events),
      .busy          (busy)
  );

  // ==========================================================================
  // Result sets
  // ==========================================================================

  // Responses come exactly two clocks after the request handshake
  logic        [DAT_WIDE_W-1:0] dat_mem       [SETS] [INFO_COLS];
  logic signed [  LE_DET_W-1:0] led_mem       [SETS] [   K_BITS];
  logic signed [ LE_LDPC_W-1:0] lel_mem       [SETS] [   K_BITS];
  logic        [DAT_WIDE_W-1:0] dat_stage     [   2];
  logic        [LED_WORD_W-1:0] led_stage     [   2];
  logic        [LEL_WORD_W-1:0] lel_stage     [   2];
  logic        [           1:0] dat_pipe;
  logic        [           1:0] led_pipe;
  logic        [           1:0] lel_pipe;
  int                           ready_percent;
  int                           sink_percent;
  int unsigned                  random_state;

  // Seeded xorshift, the same stimulus in every simulator
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int narrow_base(logic [COL_W-1:0] col, logic [SB_W-1:0] sb);
    return int'(col) * Z + int'(sb) * WORD_POS;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_pipe      <= '0;
      led_pipe      <= '0;
      lel_pipe      <= '0;
      dat_rd_ready  <= 1'b0;
      led_rd_ready  <= 1'b0;
      lel_rd_ready  <= 1'b0;
      m_axis_tready <= 1'b0;
    end else begin
      dat_rd_ready  <= (next_random() % 100) < ready_percent;
      led_rd_ready  <= (next_random() % 100) < ready_percent;
      lel_rd_ready  <= (next_random() % 100) < ready_percent;
      m_axis_tready <= (next_random() % 100) < sink_percent;

      dat_pipe      <= {dat_pipe[0], dat_rd_valid && dat_rd_ready};
      led_pipe      <= {led_pipe[0], led_rd_valid && led_rd_ready};
      lel_pipe      <= {lel_pipe[0], lel_rd_valid && lel_rd_ready};
      dat_stage[1]  <= dat_stage[0];
      led_stage[1]  <= led_stage[0];
      lel_stage[1]  <= lel_stage[0];
      if (dat_rd_valid && dat_rd_ready) begin
        dat_stage[0] <= dat_mem[dat_rd.sel][dat_rd.col];
      end
      if (led_rd_valid && led_rd_ready) begin
        for (int i = 0; i < WORD_POS; i++)
        led_stage[0][i*LE_DET_W+:LE_DET_W] <= led_mem[led_rd.sel][narrow_base(
            led_rd.col, led_rd.sb
        )+i];
      end
      if (lel_rd_valid && lel_rd_ready) begin
        for (int i = 0; i < WORD_POS; i++)
        lel_stage[0][i*LE_LDPC_W+:LE_LDPC_W] <= lel_mem[lel_rd.sel][narrow_base(
            lel_rd.col, lel_rd.sb
        )+i];
      end
    end
  end

  assign dat_rsp_valid = dat_pipe[1];
  assign dat_rsp_data  = dat_pipe[1] ? dat_stage[1] : 'x;
  assign led_rsp_valid = led_pipe[1];
  assign led_rsp_data  = led_pipe[1] ? led_stage[1] : 'x;
  assign lel_rsp_valid = lel_pipe[1];
  assign lel_rsp_data  = lel_pipe[1] ? lel_stage[1] : 'x;

  // ==========================================================================
  // Expected frames
  // ==========================================================================

  int unsigned    seed;
  int             frames;
  int             failures;
  int             cycle;
  azr_frame_req_t sector_queue  [   $];
  azr_frame_req_t llr_queue     [   $];
  int             holders       [SETS];
  int             sector_frames;
  int             llr_frames;
  int             out_events;
  int             beats_taken;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    failures++;
    $error("seed %0d: %s", seed, message);
    if (failures > 20) $fatal(1, "FAIL seed %0d: too many mismatches", seed);
  endtask

  function automatic logic [LLR_W-1:0] reported(int set, int v, logic end_pass);
    int sum;
    sum = int'(led_mem[set][v]) + (end_pass ? int'(lel_mem[set][v]) : 0);
    if (sum > LE_LDPC_MAX) sum = LE_LDPC_MAX;
    if (sum < -LE_LDPC_MAX) sum = -LE_LDPC_MAX;
    return LLR_W'(sum);
  endfunction

  // Beat b of a sector frame, b from 0
  function automatic logic [AXIS_W-1:0] sector_beat(azr_frame_req_t req, int b);
    logic [AXIS_W-1:0] data;
    if (b == 0) return AXIS_W'(req.status);
    if (b == 1) return AXIS_W'(req.seg_mask);
    for (int i = 0; i < AXIS_W; i++) begin
      int j;
      j = (b - 2) * AXIS_W + i;
      data[i] = dat_mem[req.tag][j/Z][j%Z];
      if (req.status.outcome == OUT_CORRECTED) begin
        for (int q = 0; q < 3; q++) begin
          if (int'(req.status.corr_pos[q]) == j) data[i] = !data[i];
        end
      end
    end
    return data;
  endfunction

  // Beat b of an LLR frame, b from 0
  function automatic logic [AXIS_W-1:0] llr_beat(azr_frame_req_t req, int b);
    logic [AXIS_W-1:0] data;
    if (b == 0) return AXIS_W'(req.status.seq);
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      data[i*LLR_W+:LLR_W] = reported(int'(req.tag), (b - 1) * LLR_PER_BEAT + i, req.end_pass);
    end
    return data;
  endfunction

  // ==========================================================================
  // Stream monitor
  // ==========================================================================

  logic           in_frame;
  logic           frame_dest;
  int             frame_beat;
  azr_frame_req_t current;

  always @(posedge clk) begin
    logic [AXIS_W-1:0] expect_data;
    int                length;
    logic              expect_user;
    if (!rst_n) begin
      in_frame   = 1'b0;
      frame_beat = 0;
    end else begin
      if (set_free_valid) begin
        if (holders[set_free_tag] == 0) fail($sformatf("set %0d freed twice", set_free_tag));
        else holders[set_free_tag]--;
      end
      if (events.sector_out) out_events++;

      if (m_axis_tvalid && m_axis_tready) begin
        beats_taken++;
        if (!in_frame) begin
          frame_dest = m_axis_tdest;
          frame_beat = 0;
          in_frame   = 1'b1;
          if (!m_axis_tdest && sector_queue.size() != 0) current = sector_queue.pop_front();
          else if (m_axis_tdest && llr_queue.size() != 0) current = llr_queue.pop_front();
          else fail($sformatf("frame on TDEST %0d with none expected", m_axis_tdest));
        end
        if (m_axis_tdest != frame_dest) fail("TDEST changed inside a frame");

        if (!frame_dest) begin
          length      = current.status_only ? 1 : DATA_BEATS + 2;
          expect_data = sector_beat(current, frame_beat);
          expect_user = (frame_beat < 2);
        end else begin
          length      = LLR_BEATS + 1;
          expect_data = llr_beat(current, frame_beat);
          expect_user = (frame_beat == 0);
        end
        if (m_axis_tdata !== expect_data) begin
          fail($sformatf(
               "seq %0d dest %0d beat %0d: TDATA %h, expected %h",
               current.status.seq,
               frame_dest,
               frame_beat,
               m_axis_tdata,
               expect_data
               ));
        end
        if (m_axis_tuser !== expect_user) begin
          fail($sformatf(
               "seq %0d dest %0d beat %0d: TUSER %0b",
               current.status.seq,
               frame_dest,
               frame_beat,
               m_axis_tuser
               ));
        end
        if (m_axis_tlast !== (frame_beat == length - 1)) begin
          fail($sformatf(
               "seq %0d dest %0d beat %0d: TLAST %0b",
               current.status.seq,
               frame_dest,
               frame_beat,
               m_axis_tlast
               ));
        end
        frame_beat++;
        if (m_axis_tlast) begin
          in_frame = 1'b0;
          if (frame_dest) llr_frames++;
          else sector_frames++;
        end
      end
    end
  end

  // ==========================================================================
  // Frame requests
  // ==========================================================================

  task automatic fill_set(int set);
    for (int c = 0; c < INFO_COLS; c++) begin
      for (int w = 0; w < DAT_WIDE_W / 32; w++) dat_mem[set][c][32*w+:32] = next_random();
    end
    for (int v = 0; v < K_BITS; v++) begin
      led_mem[set][v] = LE_DET_W'(next_random());
      lel_mem[set][v] = LE_LDPC_W'(next_random());
    end
  endtask

  task automatic send_frame(int index);
    azr_frame_req_t req;
    int             set;
    int             start;

    req                 = '0;
    req.status_only     = (next_random() % 8) == 0;
    req.status.seq      = SEQ_W'(index);
    req.status.outcome  = req.status_only ? OUT_STATUS_ONLY : azr_outcome_e'(next_random() % 3);
    req.status.reason   = azr_reason_e'(next_random() % 8);
    req.status.bch      = azr_bch_e'(next_random() % 4);
    req.status.corr_pos = {3{NO_POSITION}};
    if (req.status.outcome == OUT_CORRECTED) begin
      for (int q = 0; q < 3; q++) begin
        if ((q == 0) || (next_random() % 2 == 0))
          req.status.corr_pos[q] = 16'(next_random() % K_BITS);
      end
    end
    req.status.erased = 12'(next_random());
    req.seg_mask      = (next_random() % 2 == 0) ? '1 : SEGMENTS'(next_random());
    req.end_pass      = (next_random() % 3) != 0;
    req.llr_frame     = !req.status_only && ((next_random() % 3) == 0);

    // A result set is refilled only once its frames have left
    if (!req.status_only) begin
      set   = index % SETS;
      start = cycle;
      while (holders[set] != 0) begin
        @(negedge clk);
        if (cycle - start > WATCHDOG) $fatal(1, "FAIL seed %0d: set %0d never freed", seed, set);
      end
      fill_set(set);
      holders[set] = 1;
      req.tag      = SET_SEL_W'(set);
    end

    sector_queue.push_back(req);
    if (req.llr_frame) llr_queue.push_back(req);

    frame_valid = 1'b1;
    frame       = req;
    start       = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) $fatal(1, "FAIL seed %0d: frame %0d not taken", seed, index);
    end while (!frame_ready);
    @(negedge clk);
    frame_valid = 1'b0;
    frame       = '0;
  endtask

  initial begin
    int unsigned plus_seed;
    int          start;
    if ($value$plusargs("seed=%d", plus_seed)) seed = plus_seed;
    else seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    random_state  = (seed == 0) ? 32'h2545_f491 : seed;
    cycle         = 0;
    failures      = 0;
    sector_frames = 0;
    llr_frames    = 0;
    out_events    = 0;
    beats_taken   = 0;
    for (int s = 0; s < SETS; s++) holders[s] = 0;
    cfg           = '0;
    // Falling edge at time 0, so a random start state is reset at once
    rst_n         = 1'b1;
    #0;
    rst_n         = 1'b0;
    frame_valid   = 1'b0;
    frame         = '0;
    ready_percent = 100;
    sink_percent  = 100;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int k = 0; k < frames; k++) begin
      // Phases of full rate, read stalls and sink stalls
      ready_percent = (k % 3 == 1) ? 30 + int'(next_random() % 60) : 100;
      sink_percent  = (k % 3 == 2) ? 20 + int'(next_random() % 70) : 100;
      @(negedge clk);
      send_frame(k);
    end

    start = cycle;
    while (busy || (sector_queue.size() != 0) || (llr_queue.size() != 0) || in_frame) begin
      @(negedge clk);
      if (cycle - start > WATCHDOG) $fatal(1, "FAIL seed %0d: frames left unsent", seed);
    end
    repeat (4) @(negedge clk);

    for (int s = 0; s < SETS; s++) begin
      if (holders[s] != 0) fail($sformatf("set %0d never freed", s));
    end
    if (out_events != sector_frames) begin
      fail($sformatf("%0d sector_out events for %0d sector frames", out_events, sector_frames));
    end
    $display("azr_output_tb: seed %0d sector frames %0d LLR frames %0d beats %0d", seed,
             sector_frames, llr_frames, beats_taken);
    if (sector_frames != frames) fail($sformatf("%0d sector frames of %0d", sector_frames, frames));
    if (llr_frames == 0) fail("no LLR frame was sent");
    if (failures != 0) $fatal(1, "FAIL seed %0d: %0d mismatches", seed, failures);
    $display("PASS azr_output_tb seed %0d", seed);
    $finish;
  end
endmodule
