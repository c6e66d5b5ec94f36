// ============================================================================
// azr_intake.sv : equalizer, erasure flags, sector framing and packing
// ============================================================================

module azr_intake
  import azr_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       adc_valid,
    input  logic                                       adc_start,
    input  logic            [  ADC_W*P-1:0]            adc_data,
    input  logic signed     [ FIR_TAPS-1:0][TAP_W-1:0] taps,
    input  logic            [SMP_SEL_W-1:0]            smp_sel,
    output logic                                       in_beat,
    output logic                                       in_mark,
    output logic                                       mark_pending,
    output azr_intake_evt_t                            evt,
    output logic                                       smp_wr_valid,
    output azr_smp_wr_t                                smp_wr
);

  localparam int BEATS_PER_WORD = WORD_POS / P;
  localparam int SLOT_W = $clog2(BEATS_PER_WORD);
  localparam int BEAT_W = P * SMP_FIELD_W;

  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(BEATS_PER_WORD - 1);
  localparam logic [WORD_IDX_W-1:0] WORD_LAST = WORD_IDX_W'(SECTOR_WORDS - 1);
  localparam logic [WORD_IDX_W-1:0] WORDS_ALL = WORD_IDX_W'(SECTOR_WORDS);
  localparam logic [COL_W-1:0] COLS_ALL = COL_W'(BLOCK_COLS);

  typedef struct packed {
    logic         start;
    logic [P-1:0] sign;
  } side_t;

  typedef struct packed {
    logic                    sign;
    logic                    erased;
    logic [EQ_W-1:0] sample;
  } field_t;

  // Delay line of whole beats, deep enough for a guard of 255 samples
  localparam int GUARD_MAX = 255;
  localparam int DL_DEPTH = (GUARD_MAX + P - 1) / P;
  localparam int DL_W = $clog2(DL_DEPTH);
  localparam int DB_W = $clog2(DL_DEPTH + 1);
  localparam int LANE_W = $clog2(P);
  localparam int PEND_W = $clog2(DL_DEPTH + 8) + 1;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic                     in_valid_q;
  logic                     in_start_q;
  logic  [P-1:0][ADC_W-1:0] in_data_q;
  side_t                    in_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_start_q <= 1'b0;
    end else begin
      in_valid_q <= adc_valid;
      in_start_q <= adc_valid && adc_start && cfg.enable;
    end
  end

  always_ff @(posedge clk) begin
    if (adc_valid) begin
      for (int j = 0; j < P; j++) begin
        in_data_q[j] <= adc_data[j*ADC_W+:ADC_W];
      end
    end
  end

  always_comb begin
    in_side.start = in_start_q;
    for (int j = 0; j < P; j++) begin
      in_side.sign[j] = in_data_q[j][ADC_W-1];
    end
  end

  // ==========================================================================
  // Equalizer
  // ==========================================================================

  logic                    eq_valid;
  logic  [P-1:0][EQ_W-1:0] eq_data;
  side_t                   eq_side;

  azr_fir #(
      .SAMPLES(P),
      .side_t (side_t)
  ) u_fir (
      .clk      (clk),
      .rst_n    (rst_n),
      .taps     (taps),
      .in_valid (in_valid_q),
      .in_data  (in_data_q),
      .in_side  (in_side),
      .out_valid(eq_valid),
      .out_data (eq_data),
      .out_side (eq_side)
  );

  // ==========================================================================
  // Erasure flags
  // ==========================================================================

  localparam int SPAN = 16;  // samples per moving sum
  localparam int XHIST = SPAN - 1;
  localparam int XWIN = XHIST + P;
  localparam int GROUP = 4;
  localparam int GROUPS = SPAN / GROUP;
  localparam int PART_W = ADC_W + 2;
  localparam int MSUM_W = ADC_W + 4;
  localparam int ASUM_W = ADC_W + 4;
  localparam int THR_W = 10;
  localparam int DIST_W = 9;
  localparam int DIST_SUM_W = DIST_W + 1;

  localparam logic [DIST_W-1:0] DIST_MAX = '1;

  logic        [ XHIST-1:0][ADC_W-1:0] xhist_q;
  logic        [  XWIN-1:0][ADC_W-1:0] xwin;
  logic        [       2:0]            er_valid_q;
  logic signed [PART_W-1:0]            part_q        [P] [GROUPS];
  logic        [PART_W-1:0]            apart_q       [P] [GROUPS];
  logic signed [MSUM_W-1:0]            msum_q        [P];
  logic        [ASUM_W-1:0]            asum_q        [P];
  logic        [     P-1:0]            flag_q;
  logic        [     P-1:0]            near_q;
  logic        [DIST_W-1:0]            since_q;
  logic        [ THR_W-1:0]            ta_limit;
  logic        [ THR_W-1:0]            dropout_limit;
  logic        [DIST_W-1:0]            span_limit;

  assign ta_limit      = {cfg.ta_threshold, 2'b00};
  assign dropout_limit = {cfg.dropout_threshold, 2'b00};
  assign span_limit    = DIST_W'(cfg.guard_before) + DIST_W'(cfg.guard_after);

  // Element k is stream sample (beat start - 15 + k).
  always_comb begin
    for (int k = 0; k < XHIST; k++) begin
      xwin[k] = xhist_q[k];
    end
    for (int j = 0; j < P; j++) begin
      xwin[XHIST+j] = in_data_q[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xhist_q    <= '0;
      er_valid_q <= '0;
    end else begin
      er_valid_q <= {er_valid_q[1:0], in_valid_q};
      if (in_valid_q) begin
        xhist_q <= xwin[XWIN-1-:XHIST];
      end
    end
  end

  // Sums of four, then of sixteen
  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      for (int j = 0; j < P; j++) begin
        for (int g = 0; g < GROUPS; g++) begin
          logic signed [PART_W-1:0] sum;
          logic [PART_W-1:0] abs_sum;
          sum     = '0;
          abs_sum = '0;
          for (int t = 0; t < GROUP; t++) begin
            logic signed [ ADC_W-1:0] x;
            logic signed [PART_W-1:0] wide_x;
            x       = $signed(xwin[j+GROUP*g+t]);
            wide_x  = {{(PART_W - ADC_W) {x[ADC_W-1]}}, x};
            sum     = sum + wide_x;
            abs_sum = abs_sum + (x[ADC_W-1] ? PART_W'(-wide_x) : PART_W'(wide_x));
          end
          part_q[j][g]  <= sum;
          apart_q[j][g] <= abs_sum;
        end
      end
    end
    if (er_valid_q[0]) begin
      for (int j = 0; j < P; j++) begin
        logic signed [MSUM_W-1:0] total;
        total = '0;
        for (int g = 0; g < GROUPS; g++) begin
          total = total + {{(MSUM_W - PART_W) {part_q[j][g][PART_W-1]}}, part_q[j][g]};
        end
        msum_q[j] <= total;
        asum_q[j] <= ASUM_W'(apart_q[j][0]) + ASUM_W'(apart_q[j][1])
            + ASUM_W'(apart_q[j][2]) + ASUM_W'(apart_q[j][3]);
      end
    end
  end

  // Thermal asperity and drop-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q <= '0;
    end else if (er_valid_q[1]) begin
      for (int j = 0; j < P; j++) begin
        logic signed [MSUM_W:0] wide;
        logic [MSUM_W:0] magnitude;
        wide = {msum_q[j][MSUM_W-1], msum_q[j]};
        magnitude = wide[MSUM_W] ? -wide : wide;
        flag_q[j] <= ((cfg.ta_threshold != '0) && (magnitude >= (MSUM_W + 1)'(ta_limit)))
            || ((cfg.dropout_threshold != '0) && (asum_q[j] < ASUM_W'(dropout_limit)));
      end
    end
  end

  // A sample is erased when a flag lies within GUARD_AFTER + GUARD_BEFORE
  // samples at or before the sample GUARD_BEFORE later, so the guard is a
  // single look-back here and the delay line below supplies the look-ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_q  <= '0;
      since_q <= DIST_MAX;
    end else if (er_valid_q[2]) begin
      logic [DIST_SUM_W-1:0] distance;
      for (int j = 0; j < P; j++) begin
        logic found;
        int   last;
        found = 1'b0;
        last  = 0;
        for (int l = 0; l <= j; l++) begin
          if (flag_q[l]) begin
            found = 1'b1;
            last  = l;
          end
        end
        distance = found ? DIST_SUM_W'(j - last) : DIST_SUM_W'(since_q) + DIST_SUM_W'(j + 1);
        if (distance > DIST_SUM_W'(DIST_MAX)) begin
          distance = DIST_SUM_W'(DIST_MAX);
        end
        near_q[j] <= (distance <= DIST_SUM_W'(span_limit));
        if (j == P - 1) begin
          since_q <= DIST_W'(distance);
        end
      end
    end
  end

  // ==========================================================================
  // Guard delay line
  // ==========================================================================

  // Beats wait ceil(GUARD_BEFORE / P) beats, and the flags are taken the
  // remainder of samples earlier, so every lane meets the flag of the sample
  // exactly GUARD_BEFORE after it. The line advances on valid beats only.
  typedef struct packed {
    logic [P-1:0]           sign;
    logic [P-1:0][EQ_W-1:0] data;
  } dl_beat_t;

  logic     [    DB_W-1:0] delay_beats;
  logic     [  LANE_W-1:0] delay_rem;
  logic     [    DB_W-1:0] delay_q;
  logic     [  LANE_W-1:0] rem_q;
  logic     [    DL_W-1:0] wr_ptr_q;
  logic     [    DB_W-1:0] fill_q;
  dl_beat_t                dl_mem      [DL_DEPTH];
  logic     [DL_DEPTH-1:0] dl_start_q;
  logic     [       P-1:0] near_prev_q;
  dl_beat_t                beat_now;
  dl_beat_t                beat_old;
  logic     [    DL_W-1:0] rd_ptr;
  logic     [     2*P-1:0] near_pair;

  assign delay_beats = DB_W'((DB_W + LANE_W)'(cfg.guard_before) + (DB_W + LANE_W)'(P - 1) >> LANE_W);
  assign delay_rem   = LANE_W'((DB_W + LANE_W)'(delay_beats) * (DB_W + LANE_W)'(P)
                               - (DB_W + LANE_W)'(cfg.guard_before));
  assign beat_now = '{sign: eq_side.sign, data: eq_data};
  assign rd_ptr = wr_ptr_q - DL_W'(delay_q);
  assign beat_old = dl_mem[rd_ptr];
  assign near_pair = {near_q, near_prev_q};

  always_ff @(posedge clk) begin
    if (eq_valid) begin
      dl_mem[wr_ptr_q] <= beat_now;
    end
  end

  logic                   dl_valid;
  logic                   dl_start;
  logic [P-1:0][EQ_W-1:0] dl_data;
  logic [P-1:0]           dl_sign;
  logic [P-1:0]           dl_erased;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q     <= '0;
      rem_q       <= '0;
      wr_ptr_q    <= '0;
      fill_q      <= '0;
      dl_start_q  <= '0;
      near_prev_q <= '0;
      dl_valid    <= 1'b0;
      dl_start    <= 1'b0;
      dl_sign     <= '0;
      dl_erased   <= '0;
    end else begin
      delay_q <= delay_beats;
      rem_q   <= delay_rem;

      // A new depth starts the line empty, so no beat leaves twice.
      if (delay_beats != delay_q) begin
        fill_q     <= '0;
        dl_start_q <= '0;
      end else if (eq_valid) begin
        wr_ptr_q             <= wr_ptr_q + 1'b1;
        dl_start_q[wr_ptr_q] <= eq_side.start;
        near_prev_q          <= near_q;
        if (fill_q != DB_W'(DL_DEPTH)) begin
          fill_q <= fill_q + 1'b1;
        end
      end

      dl_valid <= eq_valid && (delay_beats == delay_q) && (fill_q >= delay_q);
      if (eq_valid) begin
        dl_start <= (delay_q == '0) ? eq_side.start : dl_start_q[rd_ptr];
        dl_sign  <= (delay_q == '0) ? beat_now.sign : beat_old.sign;
        for (int j = 0; j < P; j++) begin
          dl_erased[j] <= near_pair[P+j-int'(rem_q)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eq_valid) begin
      dl_data <= (delay_q == '0) ? beat_now.data : beat_old.data;
    end
  end


  // ==========================================================================
  // Sector framing
  // ==========================================================================

  logic                  active_q;
  logic [    SLOT_W-1:0] slot_q;
  logic [WORD_IDX_W-1:0] word_q;
  logic                  marker;
  logic                  in_sector;
  logic [    SLOT_W-1:0] slot;
  logic [WORD_IDX_W-1:0] word;
  logic                  word_full;
  logic                  sector_end;

  assign marker     = dl_valid && dl_start;
  assign in_sector  = dl_valid && (dl_start || active_q);
  assign slot       = dl_start ? '0 : slot_q;
  assign word       = dl_start ? '0 : word_q;
  assign word_full  = in_sector && (slot == SLOT_LAST);
  assign sector_end = word_full && (word == WORD_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      slot_q   <= '0;
      word_q   <= '0;
    end else if (dl_valid) begin
      if (in_sector) begin
        active_q <= !sector_end;
        slot_q   <= slot + 1'b1;
        word_q   <= word_full ? word + 1'b1 : word;
      end
    end
  end

  // Accepted markers still on their way to the framing
  logic [PEND_W-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PEND_W'(in_valid_q && in_start_q) - PEND_W'(marker);
    end
  end

  assign in_beat      = adc_valid;
  assign in_mark      = adc_valid && adc_start && cfg.enable;
  assign mark_pending = (pending_q != '0);

  // ==========================================================================
  // Word packing
  // ==========================================================================

  // Beats enter at the top, so the first beat of a word ends in lanes 0 to P-1.
  logic [BEAT_W-1:0] beat;
  logic [SMP_WORD_W-1:0] pack_q;

  always_comb begin
    for (int j = 0; j < P; j++) begin
      field_t field;
      field.sign = dl_sign[j];
      field.erased = dl_erased[j];
      field.sample = dl_data[j];
      beat[j*SMP_FIELD_W+:SMP_FIELD_W] = field;
    end
  end

  always_ff @(posedge clk) begin
    if (in_sector) begin
      pack_q <= {beat, pack_q[SMP_WORD_W-1:BEAT_W]};
    end
  end

  // ==========================================================================
  // Sample array write
  // ==========================================================================

  // smp_sel is sampled in the clock in which the first word completes, one
  // clock before its write. The scheduler's answer to the marker is present
  // by then.
  logic                          wr_valid_q;
  logic                          done_q;
  azr_smp_addr_t                 wr_addr_q;
  logic          [SMP_SEL_W-1:0] sel_q;
  logic          [SMP_SEL_W-1:0] sel;

  assign sel = (word == '0) ? smp_sel : sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      done_q     <= 1'b0;
      wr_addr_q  <= '0;
      sel_q      <= '0;
    end else begin
      wr_valid_q <= word_full;
      done_q     <= sector_end;
      if (word_full) begin
        sel_q         <= sel;
        wr_addr_q.sel <= sel;
        wr_addr_q.col <= COL_W'(word >> SB_W);
        wr_addr_q.sb  <= word[SB_W-1:0];
      end
    end
  end

  assign smp_wr_valid = wr_valid_q;
  assign smp_wr.addr  = wr_addr_q;
  assign smp_wr.data  = pack_q;

  // ==========================================================================
  // Erased positions of the sector
  // ==========================================================================

  localparam int ERASED_W = 12;
  localparam int POP_W = LANE_W + 1;

  logic [ERASED_W-1:0] erased_q;
  logic [ERASED_W-1:0] erased_now;
  logic [   POP_W-1:0] erased_pop;
  logic [  ERASED_W:0] erased_sum;

  assign erased_pop = POP_W'($countones(dl_erased));
  assign erased_sum = (ERASED_W + 1)'(dl_start ? '0 : erased_q) + (ERASED_W + 1)'(erased_pop);

  always_comb begin
    erased_now = erased_q;
    if (in_sector) begin
      erased_now = erased_sum[ERASED_W] ? '1 : erased_sum[ERASED_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_q <= '0;
    end else begin
      erased_q <= erased_now;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  assign evt.start  = marker;
  assign evt.trunc  = marker && active_q;
  assign evt.done   = done_q;
  assign evt.words  = word_q;
  assign evt.erased = erased_now;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_wr_valid |=> !smp_wr_valid [* (BEATS_PER_WORD - 1)])
  else $error("azr_intake: sample writes closer than 64 / P clocks");

  a_trunc_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) evt.trunc |-> evt.start)
  else $error("azr_intake: truncation without a marker");

  a_done_with_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt.done |-> smp_wr_valid && (evt.words == WORDS_ALL))
  else $error("azr_intake: done without the last word");

  a_words_range :
  assert property (@(posedge clk) disable iff (!rst_n) evt.words <= WORDS_ALL)
  else $error("azr_intake: word count beyond the sector");

  a_pending_marker :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> pending_q != '0)
  else $error("azr_intake: marker out of the delay line that never entered it");

  a_delay_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (delay_beats != delay_q) |-> pending_q == '0)
  else $error("azr_intake: guard changed with a marker in the delay line");

  if ((1 << DL_W) != DL_DEPTH) begin : g_depth_check
    $error("azr_intake: delay line depth must be a power of two");
  end

  // Every beat leaves the line exactly its delay after it entered.
  logic [31:0] shadow_in;
  logic [31:0] shadow_mem [DL_DEPTH];
  logic [31:0] shadow_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_in <= '0;
    end else if (eq_valid) begin
      shadow_in            <= shadow_in + 1;
      shadow_mem[wr_ptr_q] <= shadow_in;
      shadow_out           <= (delay_q == '0) ? shadow_in : shadow_mem[rd_ptr];
    end
  end

  a_delay_alignment :
  assert property (@(posedge clk) disable iff (!rst_n)
      dl_valid |-> shadow_out + 32'(delay_q) + 1 == shadow_in)
  else $error("azr_intake: delay line out of step with its depth");

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_valid |-> smp_wr.addr.col < COLS_ALL)
  else $error("azr_intake: write beyond the last block column");
  // verilator coverage_on
`endif

endmodule
