// ============================================================================
// azr_output_tb.sv : output framer testbench against the frame rules
// ============================================================================

module azr_output_tb;
  import azr_pkg::*;

  localparam int AXIS_W = 128;
  localparam int DATA_BEATS = K_BITS / AXIS_W;
  localparam int SECTOR_BEATS = DATA_BEATS + 2;
  localparam int LLR_PER_BEAT = AXIS_W / LLR_W;
  localparam int LLR_BEATS = K_BITS / LLR_PER_BEAT;
  localparam int BEATS_PER_WORD = DAT_WIDE_W / AXIS_W;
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
  logic                                abandon_valid;
  logic               [ SET_SEL_W-1:0] abandon_tag;
  logic                                present_hold;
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
  logic                                present_valid;
  logic               [ SET_SEL_W-1:0] present_tag;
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
      .abandon_valid (abandon_valid),
      .abandon_tag   (abandon_tag),
      .present_hold  (present_hold),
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
      .present_valid (present_valid),
      .present_tag   (present_tag),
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
  azr_set_wide_addr_t           dat_addr      [   2];
  int                           ready_percent;
  int                           sink_percent;
  int unsigned                  random_state;

  // Seeded xorshift. Abandons and holds draw from a generator of their own,
  // so the frames and stalls are the same in every simulator. The process
  // that abandons and the one that offers requests run at the same edge, in
  // an order that a simulator may choose, so the clocks at which abandons
  // land can differ between simulators.
  int unsigned abandon_state;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned abandon_random();
    abandon_state ^= abandon_state << 13;
    abandon_state ^= abandon_state >> 17;
    abandon_state ^= abandon_state << 5;
    return abandon_state;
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
      dat_addr[1]   <= dat_addr[0];
      if (dat_rd_valid && dat_rd_ready) begin
        dat_stage[0] <= dat_mem[dat_rd.sel][dat_rd.col];
        dat_addr[0]  <= dat_rd;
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

  // One record per request, in request order. A request abandoned before
  // its status beat is on the bus leaves as a status-only frame.
  typedef struct {
    azr_frame_req_t req;
    logic           full;       // holds its set and sends every beat
    logic           abandoned;
    logic           presented;  // status beat seen on the bus
    logic           after_abandon;
  } expect_t;

  int unsigned seed;
  int          frames;
  int          failures;
  int          cycle;
  expect_t     sector_queue  [$];
  expect_t     llr_queue     [$];
  int          holders       [SETS];
  logic        set_abandoned [SETS];
  int          sector_frames;
  int          llr_frames;
  int          out_events;
  int          beats_taken;
  int          abandons_hit;
  int          abandons_late;
  int          abandons_idle;
  int          hit_queued;
  int          hit_push;
  int          hit_prepared;
  int          hit_reading;
  int          held_clocks;
  int          abandons_offer;
  int          presents;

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

  // Status beat, fields placed as the specification lists them
  function automatic logic [AXIS_W-1:0] status_beat(expect_t e);
    logic [AXIS_W-1:0] data;
    azr_status_t       s;
    s             = e.req.status;
    data          = '0;
    data[11:0]    = s.seq;
    data[13:12]   = e.abandoned ? 2'd3 : s.outcome;
    data[16:14]   = e.abandoned ? 3'd6 : s.reason;
    data[18:17]   = e.abandoned ? 2'd0 : s.bch;
    data[22:19]   = s.global_iters;
    data[54:23]   = s.ldpc_iters;
    data[102:55]  = e.abandoned ? '1 : s.corr_pos;
    data[114:103] = s.erased;
    data[115]     = s.lms_valid;
    data[127:116] = s.lms_source;
    return data;
  endfunction

  // Beat b of a sector frame, b from 0
  function automatic logic [AXIS_W-1:0] sector_beat(expect_t e, int b);
    logic [AXIS_W-1:0] data;
    if (b == 0) return status_beat(e);
    if (b == 1) begin
      data[31:0]   = e.req.seg_mask;
      data[63:32]  = e.req.stamps.stop;
      data[95:64]  = e.req.stamps.run0;
      data[127:96] = e.req.stamps.retire;
      return data;
    end
    for (int i = 0; i < AXIS_W; i++) begin
      int j;
      j = (b - 2) * AXIS_W + i;
      data[i] = dat_mem[e.req.tag][j/Z][j%Z];
      if (e.req.status.outcome == OUT_CORRECTED) begin
        for (int q = 0; q < 3; q++) begin
          if (int'(e.req.status.corr_pos[q]) == j) data[i] = !data[i];
        end
      end
    end
    return data;
  endfunction

  // Beat b of an LLR frame, b from 0
  function automatic logic [AXIS_W-1:0] llr_beat(expect_t e, int b);
    logic [AXIS_W-1:0] data;
    if (b == 0) return AXIS_W'(e.req.status.seq);
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      data[i*LLR_W+:LLR_W] = reported(int'(e.req.tag), (b - 1) * LLR_PER_BEAT + i, e.req.end_pass);
    end
    return data;
  endfunction

  // ==========================================================================
  // Stream monitor
  // ==========================================================================

  // Each TDEST has its own frame in progress. A beat is new on the bus when
  // the clock before did not stall it.
  logic                  in_frame         [2];
  int                    frame_beat       [2];
  expect_t               current          [2];
  logic                  stall_q;
  logic     [AXIS_W-1:0] data_q;
  logic                  last_q;
  logic                  user_q;
  logic                  dest_q;
  logic                  hold_q;
  logic                  sector_due_q;
  int                    sec_loaded;
  int                    words_seen       [SETS];
  int                    sector_checks;
  int                    interleaved;

  always @(posedge clk) begin
    logic [AXIS_W-1:0] expect_data;
    int                length;
    int                dest;
    logic              expect_user;
    logic              new_beat;
    logic              first_present;
    logic              sector_ready;
    if (!rst_n) begin
      in_frame     = '{1'b0, 1'b0};
      frame_beat   = '{0, 0};
      stall_q      = 1'b0;
      hold_q       = 1'b0;
      sector_due_q = 1'b0;
      sec_loaded   = 0;
    end else begin
      if (set_free_valid) begin
        if (holders[set_free_tag] == 0) fail($sformatf("set %0d freed while not held", set_free_tag));
        else holders[set_free_tag]--;
        if (set_abandoned[set_free_tag]) fail($sformatf("abandoned set %0d freed", set_free_tag));
      end
      if (events.sector_out) out_events++;

      // Hold rule
      if (stall_q && (!m_axis_tvalid || (m_axis_tdata !== data_q) || (m_axis_tlast !== last_q)
          || (m_axis_tuser !== user_q) || (m_axis_tdest !== dest_q))) begin
        fail("stream payload changed while TREADY was low");
      end
      new_beat = m_axis_tvalid && !stall_q;

      // A sector beat found ready at the last beat boundary is the new beat
      if (sector_due_q) begin
        sector_checks++;
        if (!(new_beat && !m_axis_tdest)) begin
          fail($sformatf("ready beat %0d of sector frame %0d not sent at the beat boundary",
                         sec_loaded, current[0].req.status.seq));
        end
      end

      // Presentation of the status beat of a frame that holds its set
      first_present = 1'b0;
      if (new_beat) begin
        dest = int'(m_axis_tdest);
        if (!in_frame[dest]) begin
          in_frame[dest]   = 1'b1;
          frame_beat[dest] = 0;
          if ((dest == 0) && (sector_queue.size() != 0)) current[0] = sector_queue.pop_front();
          else if ((dest == 1) && (llr_queue.size() != 0)) current[1] = llr_queue.pop_front();
          else fail($sformatf("frame on TDEST %0d with none expected", dest));
          if (dest == 0) begin
            first_present        = current[0].full && !current[0].abandoned;
            current[0].presented = 1'b1;
            sec_loaded           = 0;
            if (first_present && hold_q) fail("status beat presented while presentation was held");
          end
        end
        if (dest == 0) sec_loaded++;
      end
      if (present_valid !== first_present) begin
        fail($sformatf("present_valid %0b, status beat first on the bus %0b", present_valid,
                       first_present));
      end else if (first_present) begin
        presents++;
        if (present_tag !== current[0].req.tag) begin
          fail($sformatf("present_tag %0d for set %0d", present_tag, current[0].req.tag));
        end
      end

      if (m_axis_tvalid && m_axis_tready) begin
        dest = int'(m_axis_tdest);
        beats_taken++;
        if (!in_frame[dest]) fail("beat taken outside a frame");
        if ((dest == 0) && in_frame[1]) interleaved++;
        if (dest == 0) begin
          length      = (current[0].full && !current[0].abandoned) ? SECTOR_BEATS : 1;
          expect_data = sector_beat(current[0], frame_beat[0]);
          expect_user = (frame_beat[0] < 2);
        end else begin
          length      = LLR_BEATS + 1;
          expect_data = llr_beat(current[1], frame_beat[1]);
          expect_user = (frame_beat[1] == 0);
        end
        if (m_axis_tdata !== expect_data) begin
          fail($sformatf(
               "seq %0d dest %0d beat %0d: TDATA %h, expected %h",
               current[dest].req.status.seq,
               dest,
               frame_beat[dest],
               m_axis_tdata,
               expect_data
               ));
        end
        if (m_axis_tuser !== expect_user) begin
          fail($sformatf(
               "seq %0d dest %0d beat %0d: TUSER %0b",
               current[dest].req.status.seq,
               dest,
               frame_beat[dest],
               m_axis_tuser
               ));
        end
        if (m_axis_tlast !== (frame_beat[dest] == length - 1)) begin
          fail($sformatf(
               "seq %0d dest %0d beat %0d: TLAST %0b",
               current[dest].req.status.seq,
               dest,
               frame_beat[dest],
               m_axis_tlast
               ));
        end
        frame_beat[dest]++;
        if (m_axis_tlast) begin
          in_frame[dest] = 1'b0;
          if (dest == 1) llr_frames++;
          else sector_frames++;
          if ((dest == 0) && current[0].full && !current[0].abandoned && current[0].req.llr_frame) begin
            llr_queue.push_back(current[0]);
          end
        end
      end

      // Within a sector frame the schedule beat is ready once the status beat
      // has gone, and a data beat once its word has arrived in an earlier
      // clock. Frames that may follow the words of an abandoned frame wait
      // for those to be dropped and are left out.
      sector_ready = 1'b0;
      if (in_frame[0] && current[0].full && !current[0].abandoned && !current[0].after_abandon
          && (sec_loaded < SECTOR_BEATS)) begin
        if (sec_loaded == 1) sector_ready = 1'b1;
        else if (sec_loaded >= 2) begin
          sector_ready = words_seen[current[0].req.tag] > (sec_loaded - 2) / BEATS_PER_WORD;
        end
      end
      sector_due_q = sector_ready && (!m_axis_tvalid || m_axis_tready);

      // Data words delivered per set since its column 0
      if (dat_rsp_valid) begin
        if (dat_addr[1].col == '0) words_seen[dat_addr[1].sel] = 1;
        else words_seen[dat_addr[1].sel]++;
      end

      stall_q = m_axis_tvalid && !m_axis_tready;
      data_q  = m_axis_tdata;
      last_q  = m_axis_tlast;
      user_q  = m_axis_tuser;
      dest_q  = m_axis_tdest;
      hold_q  = present_hold;
    end
  end

  // ==========================================================================
  // Abandon and hold
  // ==========================================================================

  logic set_abandoned_q[SETS];
  int   abandon_percent;
  int   hold_percent;
  logic offer_abandoned;
  int   after_count;
  logic push_abandon;
  logic [SET_SEL_W-1:0] push_abandon_tag;
  int   push_abandon_cycle;
  logic near_end;
  logic abandon_expect_hit;

  // No read of an abandoned set after the abandon clock, until the set
  // serves a new request
  always @(posedge clk) begin
    if (rst_n) begin
      if ((dat_rd_valid && set_abandoned_q[dat_rd.sel]) || (led_rd_valid && set_abandoned_q[led_rd.sel])
          || (lel_rd_valid && set_abandoned_q[lel_rd.sel])) begin
        fail("read of an abandoned set after the abandon clock");
      end
      for (int s = 0; s < SETS; s++) set_abandoned_q[s] = set_abandoned[s];
    end
  end

  // Abandons go to a waiting frame, to the frame whose status beat is or
  // was on the bus, which is too late, or to a set the framer does not hold.
  // A request offered and not taken in the abandon clock is turned into a
  // status-only one by the testbench, as the outer decoder does.
  always @(negedge clk) begin
    abandon_valid <= 1'b0;
    abandon_tag   <= '0;
    abandon_expect_hit <= 1'b0;
    // The frame being selected is reached most often near the end of the
    // frame before it
    near_end = in_frame[0] && current[0].full && !current[0].abandoned
        && (frame_beat[0] >= SECTOR_BEATS - 10);
    if (rst_n && push_abandon && (cycle == push_abandon_cycle)) begin
      // Abandon in the clock the request is first offered
      abandon_valid <= 1'b1;
      abandon_tag   <= push_abandon_tag;
      push_abandon = 1'b0;
      if (frame_ready) begin
        abandons_hit++;
        abandon_expect_hit <= 1'b1;
      end else begin
        offer_abandoned = 1'b1;
        abandons_offer++;
      end
    end else if (rst_n && (((abandon_random() % 1000) < abandon_percent)
        || ((abandon_percent != 0) && near_end && ((abandon_random() % 3) == 0)))) begin
      int   choice;
      int   target;
      int   first;
      int   last;
      choice = int'(abandon_random() % 8);
      target = -1;
      first  = -1;
      last   = -1;
      for (int k = 0; k < sector_queue.size(); k++) begin
        if (sector_queue[k].full && !sector_queue[k].abandoned) begin
          if (first < 0) first = k;
          last = k;
        end
      end
      if ((choice < 3) || near_end) target = first;
      else if (choice < 6) target = last;
      if (target >= 0) begin
        abandon_valid <= 1'b1;
        abandon_tag   <= sector_queue[target].req.tag;
        if (m_axis_tvalid && !m_axis_tdest && !in_frame[0] && (target == 0)) begin
          // Status beat on the bus in the abandon clock
          abandons_late++;
        end else begin
          sector_queue[target].abandoned = 1'b1;
          set_abandoned[sector_queue[target].req.tag] = 1'b1;
          holders[sector_queue[target].req.tag] = 0;
          for (int k = target + 1; k < sector_queue.size(); k++) sector_queue[k].after_abandon = 1'b1;
          after_count = 2;
          if (frame_valid && (target == sector_queue.size() - 1) && !frame_ready) begin
            offer_abandoned = 1'b1;
            abandons_offer++;
          end else begin
            abandons_hit++;
            abandon_expect_hit <= 1'b1;
          end
        end
      end else if ((choice == 6) && in_frame[0] && current[0].full && !current[0].abandoned) begin
        abandon_valid <= 1'b1;
        abandon_tag   <= current[0].req.tag;
        abandons_late++;
      end else if (choice == 7) begin
        int   tag;
        logic held;
        tag  = int'(abandon_random() % SETS);
        held = in_frame[0] && current[0].full && (int'(current[0].req.tag) == tag);
        for (int k = 0; k < sector_queue.size(); k++) begin
          if (sector_queue[k].full && !sector_queue[k].abandoned
              && (int'(sector_queue[k].req.tag) == tag)) begin
            held = 1'b1;
          end
        end
        if (!held) begin
          abandon_valid <= 1'b1;
          abandon_tag   <= SET_SEL_W'(tag);
          abandons_idle++;
        end
      end
    end
    present_hold <= rst_n && ((abandon_random() % 100) < hold_percent);
    if (present_hold) held_clocks++;
  end

  // Where each abandon that converted a frame found it
  always @(posedge clk) begin
    if (rst_n && abandon_valid) begin
      if ((u_output.req_in_hit && u_output.req_push) + $countones(u_output.req_hit)
          + $countones(u_output.desc_hit) != int'(abandon_expect_hit)) begin
        fail($sformatf("abandon of set %0d: framer hits %0b %0b %0b, testbench expects %0b",
                       abandon_tag, u_output.req_in_hit && u_output.req_push, u_output.req_hit,
                       u_output.desc_hit, abandon_expect_hit));
      end
      if (u_output.req_in_hit && u_output.req_push) hit_push++;
      if (|u_output.req_hit) hit_queued++;
      if (|u_output.desc_hit) begin
        if (u_output.dat_col_q != '0) hit_reading++;
        else hit_prepared++;
      end
    end
  end

  // ==========================================================================
  // Frame requests
  // ==========================================================================

  task automatic fill_set(int set);
    words_seen[set] = 0;
    for (int c = 0; c < INFO_COLS; c++) begin
      for (int w = 0; w < DAT_WIDE_W / 32; w++) dat_mem[set][c][32*w+:32] = next_random();
    end
    for (int v = 0; v < K_BITS; v++) begin
      led_mem[set][v] = LE_DET_W'(next_random());
      lel_mem[set][v] = LE_LDPC_W'(next_random());
    end
  endtask

  task automatic send_frame(int index);
    expect_t e;
    int      set;
    int      start;

    e.req                 = '0;
    e.req.status_only     = (next_random() % 8) == 0;
    e.req.status.seq      = SEQ_W'(index);
    e.req.status.outcome  = e.req.status_only ? OUT_STATUS_ONLY : azr_outcome_e'(next_random() % 3);
    e.req.status.reason   = azr_reason_e'(next_random() % 8);
    e.req.status.bch      = azr_bch_e'(next_random() % 4);
    e.req.status.global_iters = 4'(next_random());
    e.req.status.ldpc_iters = next_random();
    e.req.status.corr_pos = {3{NO_POSITION}};
    if (e.req.status.outcome == OUT_CORRECTED) begin
      for (int q = 0; q < 3; q++) begin
        if ((q == 0) || (next_random() % 2 == 0))
          e.req.status.corr_pos[q] = 16'(next_random() % K_BITS);
      end
    end
    e.req.status.erased     = 12'(next_random());
    e.req.status.lms_valid  = 1'(next_random());
    e.req.status.lms_source = 12'(next_random());
    e.req.stamps.stop       = next_random();
    e.req.stamps.run0       = next_random();
    e.req.stamps.retire     = next_random();
    e.req.seg_mask          = (next_random() % 2 == 0) ? '1 : SEGMENTS'(next_random());
    e.req.end_pass          = (next_random() % 3) != 0;
    e.req.llr_frame         = !e.req.status_only && ((next_random() % 3) == 0);
    e.full                  = !e.req.status_only;
    e.abandoned             = 1'b0;
    e.presented             = 1'b0;
    e.after_abandon         = (after_count != 0);
    if (after_count != 0) after_count--;
    e.req.tag               = SET_SEL_W'(next_random() % SETS);

    // A result set is refilled only once its frames have left or it was
    // given away by an abandon
    if (e.full) begin
      set   = index % SETS;
      start = cycle;
      while (holders[set] != 0) begin
        @(negedge clk);
        if (cycle - start > WATCHDOG) $fatal(1, "FAIL seed %0d: set %0d never freed", seed, set);
      end
      fill_set(set);
      holders[set]       = 1;
      set_abandoned[set] = 1'b0;
      e.req.tag          = SET_SEL_W'(set);
      if ((abandon_percent != 0) && ((next_random() % 10) == 0)) begin
        e.abandoned        = 1'b1;
        set_abandoned[set] = 1'b1;
        holders[set]       = 0;
        after_count        = 2;
      end
    end

    // The abandon process drives the abandon in the clock of the offer
    offer_abandoned = 1'b0;
    if (e.abandoned) begin
      push_abandon       = 1'b1;
      push_abandon_tag   = e.req.tag;
      push_abandon_cycle = cycle + 1;
    end
    @(negedge clk);

    sector_queue.push_back(e);

    frame_valid     = 1'b1;
    frame           = e.req;
    start           = cycle;
    forever begin
      logic accepted;
      @(posedge clk);
      accepted = frame_ready;
      if (cycle - start > WATCHDOG) $fatal(1, "FAIL seed %0d: frame %0d not taken", seed, index);
      @(negedge clk);
      if (accepted) break;
      if (offer_abandoned && !frame.status_only) begin
        frame.status.outcome  = OUT_STATUS_ONLY;
        frame.status.reason   = RSN_OVERRUN;
        frame.status.bch      = BCH_NOT_RUN;
        frame.status.corr_pos = {3{NO_POSITION}};
        frame.status_only     = 1'b1;
        frame.llr_frame       = 1'b0;
      end
    end
    frame_valid = 1'b0;
    frame       = '0;
  endtask

  initial begin
    int unsigned plus_seed;
    int          start;
    int          expect_llr;
    if ($value$plusargs("seed=%d", plus_seed)) seed = plus_seed;
    else seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 120;
    random_state    = (seed == 0) ? 32'h2545_f491 : seed;
    abandon_state   = random_state ^ 32'h5bd1_e995;
    cycle           = 0;
    failures        = 0;
    sector_frames   = 0;
    llr_frames      = 0;
    out_events      = 0;
    beats_taken     = 0;
    abandons_hit    = 0;
    abandons_late   = 0;
    abandons_idle   = 0;
    hit_queued      = 0;
    hit_push        = 0;
    hit_prepared    = 0;
    hit_reading     = 0;
    held_clocks     = 0;
    abandons_offer  = 0;
    sector_checks   = 0;
    interleaved     = 0;
    after_count     = 0;
    offer_abandoned = 1'b0;
    push_abandon    = 1'b0;
    presents        = 0;
    abandon_percent = 0;
    hold_percent    = 0;
    for (int s = 0; s < SETS; s++) begin
      holders[s]         = 0;
      set_abandoned[s]   = 1'b0;
      set_abandoned_q[s] = 1'b0;
      words_seen[s]      = 0;
    end
    cfg           = '0;
    // Falling edge at time 0, so a random start state is reset at once
    rst_n         = 1'b1;
    #0;
    rst_n         = 1'b0;
    frame_valid   = 1'b0;
    frame         = '0;
    abandon_valid = 1'b0;
    abandon_tag   = '0;
    present_hold  = 1'b0;
    abandon_expect_hit = 1'b0;
    ready_percent = 100;
    sink_percent  = 100;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int k = 0; k < frames; k++) begin
      // Phases of full rate, read stalls, sink stalls, and abandons with
      // presentation held now and then
      ready_percent   = (k % 3 == 1) ? 30 + int'(next_random() % 60) : 100;
      sink_percent    = (k % 3 == 2) ? 20 + int'(next_random() % 70) : 100;
      abandon_percent = (k % 4 == 3) ? 0 : 2 + int'(next_random() % 5);
      hold_percent    = (k % 5 == 4) ? 30 : 0;
      @(negedge clk);
      send_frame(k);
    end

    abandon_percent = 0;
    hold_percent    = 0;
    start = cycle;
    while (busy || (sector_queue.size() != 0) || (llr_queue.size() != 0) || in_frame[0] || in_frame[1]) begin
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
    $display("azr_output_tb: seed %0d sector frames %0d LLR frames %0d beats %0d presented %0d",
             seed, sector_frames, llr_frames, beats_taken, presents);
    $display("azr_output_tb: abandons converted %0d (queued %0d, at the request %0d, selected %0d, reading %0d), offer %0d, late %0d, idle %0d",
             abandons_hit, hit_queued, hit_push, hit_prepared, hit_reading, abandons_offer,
             abandons_late, abandons_idle);
    $display("azr_output_tb: clocks held %0d, ready sector beats checked %0d, sector beats inside LLR frames %0d",
             held_clocks, sector_checks, interleaved);
    if (sector_frames != frames) fail($sformatf("%0d sector frames of %0d", sector_frames, frames));
    if (llr_frames == 0) fail("no LLR frame was sent");
    if (hit_queued + hit_push + hit_prepared + hit_reading != abandons_hit) begin
      fail($sformatf("%0d abandons converted by the testbench, %0d by the framer", abandons_hit,
                     hit_queued + hit_push + hit_prepared + hit_reading));
    end
    if ((hit_queued == 0) || (hit_reading == 0) || (abandons_late == 0)
        || (abandons_idle == 0) || (sector_checks == 0) || (held_clocks == 0)
        || (interleaved == 0)) begin
      fail("an abandon case was not reached");
    end
    if (failures != 0) $fatal(1, "FAIL seed %0d: %0d mismatches", seed, failures);
    $display("PASS azr_output_tb seed %0d", seed);
    $finish;
  end
endmodule
