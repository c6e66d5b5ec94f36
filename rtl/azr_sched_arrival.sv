// ============================================================================
// azr_sched_arrival.sv : markers, sample arrays and victims
// ============================================================================

module azr_sched_arrival
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  type evt_t      = azr_intake_evt_t,
    parameter  int  ARRAYS     = SAMPLE_ARRAYS,
    parameter  int  SETS       = RESULT_SETS,
    parameter  int  SECTOR_LEN = SECTOR_CLOCKS,
    localparam int  ARRAY_W    = $clog2(ARRAYS),
    localparam int  TAG_W      = $clog2(SETS),
    localparam int  WORDS_W    = $clog2(SECTOR_LEN / WORD_CLOCKS + 1),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Only the marker, its truncation, the end and the word count are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  evt_t                      evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      lms_valid,
    input  logic        [  SEQ_W-1:0] lms_source,
    // Sector table view
    input  sect_t                     entry           [SETS],
    input  set_mask_t                 free_mask,
    input  set_mask_t                 output_mask,
    input  set_mask_t                 presented_mask,
    input  set_mask_t                 decoding,
    input  set_mask_t                 first_open,
    input  set_mask_t                 holder_mask,
    input  logic        [ ARRAYS-1:0] array_taken,
    input  set_mask_t   [   SETS-1:0] older,
    // Marker decisions, in the clock of the marker
    output logic                      marker,
    output set_mask_t                 trunc_oh,
    output set_mask_t                 victim_oh,
    output set_mask_t                 buf_full_oh,
    output set_mask_t                 overflow_oh,
    output logic                      untracked,
    output set_mask_t                 new_oh,
    output logic        [  TAG_W-1:0] new_tag,
    output logic        [ARRAY_W-1:0] new_array,
    output logic                      status_push_due,
    output azr_status_t               status_push_data,
    // Sector being received
    output logic        [  SEQ_W-1:0] seq_next,
    output logic                      rx_valid,
    output logic        [  TAG_W-1:0] rx_tag,
    output logic        [WORDS_W-1:0] rx_words,
    output logic                      receiving,
    output logic        [ARRAY_W-1:0] smp_sel
);

  // ==========================================================================
  // Selection
  // ==========================================================================

  // Age order widened to the tag range
  sel_age_t age;

  always_comb begin
    age = '0;
    for (int i = 0; i < SETS; i++) begin
      age[i] = sel_mask_t'(older[i]);
    end
  end

  // ==========================================================================
  // Marker
  // ==========================================================================

  // An accepted marker can truncate the sector being received (R), take the
  // result set of an overrun victim (V), retire a buffer-full victim (B) and
  // retire the oldest decoding sector when it takes the last free set (O),
  // all in the same clock.
  logic                    trunc_hit;
  logic                    free_array_any;
  set_mask_t               free_oh;
  set_mask_t               unpresented;
  set_mask_t               oldest_unpresented;
  logic                    have_free_set;
  logic                    last_free_set;
  logic                    have_victim;
  logic                    victim_handed;
  logic      [ARRAY_W-1:0] free_array;
  sect_t                   victim;
  sect_t                   rx_entry;
  sect_t                   buf_full_entry;
  logic      [  SEQ_W-1:0] seq_next_q;
  logic                    rx_valid_q;
  logic      [  TAG_W-1:0] rx_tag_q;
  logic      [WORDS_W-1:0] rx_words_q;
  logic                    receiving_q;
  logic      [ARRAY_W-1:0] smp_sel_q;

  // Overrun victim: the oldest holder of a set whose status beat has not
  // been presented, this clock's presentations included
  assign marker             = evt.start;
  assign trunc_hit          = evt.start && evt.trunc && rx_valid_q;
  assign free_oh            = set_mask_t'(lowest_of(sel_mask_t'(free_mask)));
  assign have_free_set      = |free_mask;
  assign last_free_set      = have_free_set && ((free_mask & (free_mask - 1'b1)) == '0);
  assign unpresented        = ~free_mask & ~presented_mask;
  assign oldest_unpresented = set_mask_t'(oldest_of(sel_mask_t'(unpresented), age));
  assign victim_oh          = (marker && !have_free_set) ? oldest_unpresented : '0;
  assign have_victim        = |victim_oh;
  assign victim_handed      = |(victim_oh & output_mask);
  assign untracked          = marker && !have_free_set && !have_victim;
  assign new_oh             = have_free_set ? free_oh : victim_oh;
  assign new_tag            = TAG_W'(index_of(sel_mask_t'(new_oh)));

  always_comb begin
    trunc_oh = '0;
    for (int i = 0; i < SETS; i++) begin
      trunc_oh[i] = trunc_hit && (rx_tag_q == TAG_W'(i));
    end
  end

  // Entries by one-hot select, an AND-OR of the table
  always_comb begin
    victim         = '0;
    rx_entry       = '0;
    buf_full_entry = '0;
    for (int i = 0; i < SETS; i++) begin
      if (victim_oh[i]) begin
        victim = victim | entry[i];
      end
      if (trunc_oh[i]) begin
        rx_entry = rx_entry | entry[i];
      end
      if (buf_full_oh[i]) begin
        buf_full_entry = buf_full_entry | entry[i];
      end
    end
  end

  always_comb begin
    free_array_any = 1'b0;
    free_array     = '0;
    for (int a = ARRAYS - 1; a >= 0; a--) begin
      if (!array_taken[a]) begin
        free_array_any = 1'b1;
        free_array     = ARRAY_W'(a);
      end
    end
  end

  set_mask_t holder_kept;

  assign holder_kept = holder_mask & ~victim_oh;

  always_comb begin
    buf_full_oh = '0;
    new_array   = free_array;
    if (trunc_hit) begin
      new_array = ARRAY_W'(rx_entry.smp);
    end else if (free_array_any) begin
      new_array = free_array;
    end else if (have_victim && victim.has_smp) begin
      new_array = ARRAY_W'(victim.smp);
    end else if (marker) begin
      buf_full_oh = set_mask_t'(oldest_of(sel_mask_t'(holder_kept), age));
      new_array   = ARRAY_W'(buf_full_entry.smp);
    end
  end

  // Last free set: the oldest sector still decoding other than the one the
  // marker truncates, once its first run has ended. A first pass is never
  // cut here, because its unwritten segments would report the previous
  // occupant's Le_det. When it is also the buffer-full victim, the buffer
  // rule retires it and takes its array at once.
  set_mask_t overflow_from;
  set_mask_t overflow_pick;

  assign overflow_from = decoding & ~first_open & ~trunc_oh;
  assign overflow_pick = set_mask_t'(oldest_of(sel_mask_t'(overflow_from), age));
  assign overflow_oh = (marker && last_free_set && (overflow_pick != buf_full_oh)) ? overflow_pick
      : '0;

  // Status-only frames of overrun victims that were not handed off wait in
  // the status queue, so the victim's result set can go to the new sector
  // at once. A handed-off victim is abandoned downstream instead.
  always_comb begin
    status_push_due  = (have_victim && !victim_handed) || untracked;
    status_push_data = '0;
    if (have_victim) begin
      status_push_data = entry_status(victim, victim.truncated ? RSN_TRUNCATED : RSN_OVERRUN);
    end else begin
      status_push_data            = '0;
      status_push_data.seq        = seq_next_q;
      status_push_data.reason     = RSN_OVERRUN;
      status_push_data.lms_valid  = lms_valid;
      status_push_data.lms_source = lms_source;
      for (int k = 0; k < 3; k++) begin
        status_push_data.corr_pos[k] = NO_POSITION;
      end
    end
    status_push_data.outcome = OUT_STATUS_ONLY;
  end

  // ==========================================================================
  // Sector being received
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q  <= '0;
      rx_valid_q  <= 1'b0;
      rx_tag_q    <= '0;
      receiving_q <= 1'b0;
      rx_words_q  <= '0;
      smp_sel_q   <= '0;
    end else begin
      if (marker) begin
        seq_next_q  <= seq_next_q + 1'b1;
        rx_valid_q  <= !untracked;
        rx_tag_q    <= new_tag;
        receiving_q <= 1'b1;
        rx_words_q  <= '0;
        smp_sel_q   <= new_array;
      end else begin
        rx_words_q <= WORDS_W'(evt.words);
        if (evt.done) begin
          rx_valid_q  <= 1'b0;
          receiving_q <= 1'b0;
        end
      end
    end
  end

  assign seq_next  = seq_next_q;
  assign rx_valid  = rx_valid_q;
  assign rx_tag    = rx_tag_q;
  assign rx_words  = rx_words_q;
  assign receiving = receiving_q;
  assign smp_sel   = smp_sel_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_alloc_free_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker && !untracked && !trunc_hit && free_array_any |-> !array_taken[new_array])
  else $error("azr_sched_arrival: sample array allocated twice");

  a_victims_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      victim_oh
  ) && $onehot0(
      buf_full_oh
  ) && $onehot0(
      trunc_oh
  ))
  else $error("azr_sched_arrival: more than one victim of a kind");

  a_buffer_full_holds_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      |buf_full_oh |-> buf_full_entry.has_smp && !trunc_hit)
  else $error("azr_sched_arrival: buffer-full victim without a sample array");

  a_overflow_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) |overflow_oh |-> $onehot(
      overflow_oh
  ) && |(overflow_oh & decoding) && !(|(overflow_oh & buf_full_oh)) && last_free_set)
  else $error("azr_sched_arrival: last-set retirement of a sector not decoding");

  a_victim_unpresented :
  assert property (@(posedge clk) disable iff (!rst_n)
      have_victim |-> !(|(victim_oh & (free_mask | presented_mask))))
  else $error("azr_sched_arrival: overrun victim already presented");

  a_rx_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_q |-> int'(rx_tag_q) < SETS)
  else $error("azr_sched_arrival: sector being received beyond the table");
  // verilator coverage_on
`endif

endmodule
