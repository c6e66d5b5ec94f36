// ============================================================================
// azr_intake.sv : equalizer, sector framing and sample word packing
// ============================================================================

module azr_intake
  import azr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            adc_valid,
    input  logic                            adc_start,
    input  logic            [  ADC_W*P-1:0] adc_data,
    input  logic            [SMP_SEL_W-1:0] smp_sel,
    output azr_intake_evt_t                 evt,
    output logic                            smp_wr_valid,
    output azr_smp_wr_t                     smp_wr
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
      .taps     (cfg.fir_tap),
      .in_valid (in_valid_q),
      .in_data  (in_data_q),
      .in_side  (in_side),
      .out_valid(eq_valid),
      .out_data (eq_data),
      .out_side (eq_side)
  );

  // Erasure flags are zero in this release. The erasure detector and its
  // delay line go between the equalizer and the packing below.
  logic [P-1:0] erased;

  assign erased = '0;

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

  assign marker     = eq_valid && eq_side.start;
  assign in_sector  = eq_valid && (eq_side.start || active_q);
  assign slot       = eq_side.start ? '0 : slot_q;
  assign word       = eq_side.start ? '0 : word_q;
  assign word_full  = in_sector && (slot == SLOT_LAST);
  assign sector_end = word_full && (word == WORD_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      slot_q   <= '0;
      word_q   <= '0;
    end else if (eq_valid) begin
      if (in_sector) begin
        active_q <= !sector_end;
        slot_q   <= slot + 1'b1;
        word_q   <= word_full ? word + 1'b1 : word;
      end
    end
  end

  // ==========================================================================
  // Word packing
  // ==========================================================================

  // Beats enter at the top, so the first beat of a word ends in lanes 0 to P-1.
  logic [BEAT_W-1:0] beat;
  logic [SMP_WORD_W-1:0] pack_q;

  always_comb begin
    for (int j = 0; j < P; j++) begin
      field_t field;
      field.sign = eq_side.sign[j];
      field.erased = erased[j];
      field.sample = eq_data[j];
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
  assign smp_wr.addr = wr_addr_q;
  assign smp_wr.data = pack_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  assign evt.start = marker;
  assign evt.trunc = marker && active_q;
  assign evt.done = done_q;
  assign evt.words = word_q;
  assign evt.erased = '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_valid |-> smp_wr.addr.col < COLS_ALL)
  else $error("azr_intake: write beyond the last block column");
`endif

endmodule
