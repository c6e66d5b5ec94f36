// ============================================================================
// azr_sched_stop_check.sv : stop times against a direct reference
// ============================================================================

module azr_sched_stop_check
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SETS        = RESULT_SETS,
    parameter  int SECTOR_LEN  = SECTOR_CLOCKS,
    parameter  int COST_W      = 15,
    parameter  int NEAR_W      = 15,
    parameter  int NEAR_MARGIN = 18,
    localparam int TAG_W       = $clog2(SETS),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic        [          15:0] latency_allow,
    input set_mask_t   [      SETS-1:0] older,
    input logic        [     SEQ_W-1:0] entry_seq    [SETS],
    input set_mask_t                    candidate,
    input set_mask_t                    decoding,
    input set_mask_t                    fresh,
    input logic                         rx_valid,
    input logic        [     TAG_W-1:0] rx_tag,
    input logic        [WORD_IDX_W-1:0] words,
    input logic                         words_done,
    input set_mask_t                    stop_due,
    input set_mask_t                    stop_near,
    // Unit state named in the lemmas
    input logic signed [  BUDGET_W-1:0] left_q       [SETS],
    input logic        [WORD_IDX_W-1:0] words_q,
    input logic signed [  BUDGET_W-1:0] rx_now_q,
    input logic signed [  BUDGET_W-1:0] rx_next_q,
    input set_mask_t                    fresh_1_q,
    input set_mask_t                    fresh_2_q,
    input set_mask_t                    fresh_3_q,
    input logic        [DISTANCE_W-1:0] distance_q   [SETS][SETS],
    input logic        [    COST_W-1:0] cost_q       [SETS][SETS],
    input logic        [    NEAR_W-1:0] near_q       [SETS][SETS]
);

  localparam int DISTANCE_MAX = (1 << DISTANCE_W) - 1;
  localparam int RUN_DRAIN = SECTOR_LEN / 16 + sector_scaled(RUN_OVERHEAD, SECTOR_LEN);
  localparam int STOP_BASE = RUN_DRAIN + 2 * sector_scaled(FRAME_CLOCKS, SECTOR_LEN);
  localparam int OUTER_LEN = sector_scaled(OUTER_CLOCKS, SECTOR_LEN);
  localparam int JOB_LEN = sector_scaled(JOB_CLOCKS, SECTOR_LEN);
  localparam int INTAKE_WORD = 7;
  localparam int WIDE_W = BUDGET_W + 4;

  // Clocks from the reference condition to the stop: one for the register
  // of the stop and two for the costs of a new candidate. The word-count
  // lemma is stated while a sector is received, since the allowance may be
  // written between sectors and the counts are set again at the marker.
  localparam int STOP_UNIT_LAT = 3;
  localparam int WARM = 4;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Clocks left to each candidate's own stop time, A_Y - STOP_BASE less
  // the clock, with the deadline of the sector being received taken from
  // its word count. Written from the formula, without the unit's stages.
  function automatic wide_t rx_left(logic [15:0] allow, logic [WORD_IDX_W-1:0] count);
    return wide_t'(allow) + wide_t'(SECTOR_LEN + INTAKE_WORD - STOP_BASE)
        - wide_t'(count) * wide_t'(WORD_CLOCKS);
  endfunction

  localparam wide_t FLOOR = wide_t'(-(1 << (BUDGET_W - 2)));

  logic      [2:0] warm_q;
  wide_t           ref_left_q [SETS];
  set_mask_t       ref_hit;
  set_mask_t       ref_near;
  set_mask_t       ref_hit_q;
  set_mask_t       ref_near_q;
  logic      [2:0] pend_q     [SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
      for (int i = 0; i < SETS; i++) begin
        ref_left_q[i] <= '0;
      end
    end else begin
      if (warm_q < 3'(WARM)) begin
        warm_q <= warm_q + 1'b1;
      end
      for (int i = 0; i < SETS; i++) begin
        wide_t offer;
        wide_t fall;
        offer = words_done ? wide_t'(latency_allow) - wide_t'(STOP_BASE) :
            rx_left(latency_allow, words);
        fall = (ref_left_q[i] > FLOOR) ? ref_left_q[i] - 1 : ref_left_q[i];
        if (fresh[i]) begin
          ref_left_q[i] <= rx_left(latency_allow, '0);
        end else if (rx_valid && (rx_tag == TAG_W'(i)) && (offer > fall)) begin
          ref_left_q[i] <= offer;
        end else begin
          ref_left_q[i] <= fall;
        end
      end
    end
  end

  // A candidate counts from the clock after its marker, when the table
  // shows it. An older sector that its marker reallocates is not stopped.
  always_comb begin
    for (int o = 0; o < SETS; o++) begin
      ref_hit[o]  = 1'b0;
      ref_near[o] = 1'b0;
      for (int y = 0; y < SETS; y++) begin
        logic  [SEQ_W-1:0] diff;
        wide_t             cost;
        logic              pair;
        diff = entry_seq[y] - entry_seq[o];
        cost = (diff > SEQ_W'(DISTANCE_MAX)) ? wide_t'(DISTANCE_MAX * OUTER_LEN)
            : wide_t'(diff) * wide_t'(OUTER_LEN);
        pair = (o != y) && older[o][y] && candidate[y] && !fresh[y] && !fresh[o];
        if (pair && (ref_left_q[y] <= cost)) begin
          ref_hit[o] = decoding[o];
        end
        if (pair && (ref_left_q[y] < cost + wide_t'(JOB_LEN))) begin
          ref_near[o] = 1'b1;
        end
      end
    end
  end

  // Clocks for which the reference has held a stop of a decoding sector
  // that the unit has not yet made
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hit_q  <= '0;
      ref_near_q <= '0;
      for (int o = 0; o < SETS; o++) begin
        pend_q[o] <= '0;
      end
    end else begin
      ref_hit_q  <= ref_hit;
      ref_near_q <= ref_near;
      for (int o = 0; o < SETS; o++) begin
        if (fresh[o] || !decoding[o] || stop_due[o]) begin
          pend_q[o] <= '0;
        end else if ((ref_hit[o] || (pend_q[o] != '0)) && (pend_q[o] != '1)) begin
          pend_q[o] <= pend_q[o] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_not_early;
  logic p_latency;
  logic p_near;
  logic l_left;
  logic l_words;
  logic l_pairs;
  logic c_stop;
  logic c_near_only;
  logic c_kept;

  always_comb begin
    p_not_early = 1'b1;
    p_latency   = 1'b1;
    p_near      = 1'b1;
    l_left      = 1'b1;
    l_pairs     = 1'b1;
    c_kept      = 1'b0;
    for (int o = 0; o < SETS; o++) begin
      if (stop_due[o] && !ref_hit_q[o]) begin
        p_not_early = 1'b0;
      end
      if (int'(pend_q[o]) > STOP_UNIT_LAT) begin
        p_latency = 1'b0;
      end
      if (ref_near_q[o] && !stop_near[o]) begin
        p_near = 1'b0;
      end
      if (wide_t'(left_q[o]) != ref_left_q[o]) begin
        l_left = 1'b0;
      end
      // The pair stages follow the sequence numbers once a marker of either
      // entry has passed through them.
      for (int y = 0; y < SETS; y++) begin
        logic      [SEQ_W-1:0] diff;
        int                    distance;
        set_mask_t             pair;
        diff     = entry_seq[y] - entry_seq[o];
        distance = (diff > SEQ_W'(DISTANCE_MAX)) ? DISTANCE_MAX : int'(diff);
        pair     = '0;
        pair[o]  = 1'b1;
        pair[y]  = 1'b1;
        if ((warm_q >= 3'(WARM)) && (((fresh_1_q & pair) == '0)
            && (int'(distance_q[o][y]) != distance)
            || (((fresh_1_q | fresh_2_q) & pair) == '0)
            && (int'(cost_q[o][y]) != distance * OUTER_LEN)
            || (((fresh_1_q | fresh_2_q | fresh_3_q) & pair) == '0)
            && (int'(near_q[o][y]) != distance * OUTER_LEN + JOB_LEN + NEAR_MARGIN))) begin
          l_pairs = 1'b0;
        end
      end
      if (rx_valid && (rx_tag == TAG_W'(o)) && !words_done && (words != '0)
          && (ref_left_q[o] > rx_left(
              latency_allow, words
          ) + 1)) begin
        c_kept = 1'b1;
      end
    end
    l_words = (warm_q < 3'(WARM)) || !rx_valid || (words == '0) ||
        ((wide_t'(rx_now_q) == rx_left(latency_allow, words_q)) &&
         (wide_t'(rx_next_q) == rx_left(latency_allow, words_q + 1'b1)));
    c_stop = |stop_due;
    c_near_only = |(stop_near & ~stop_due & decoding);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_not_early : assert (p_not_early);
      a_latency : assert (p_latency);
      a_near : assert (p_near);
      l_left_a : assert (l_left);
      l_words_a : assert (l_words);
      l_pairs_a : assert (l_pairs);
      c_stop_due : cover (c_stop);
      c_near_first : cover (c_near_only);
      c_hold : cover (c_kept);
    end
  end
`else
  a_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) p_not_early)
  else $error("azr_sched_stop_check: stop before the reference stop time");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) p_latency)
  else
    $error("azr_sched_stop_check: stop later than %0d clocks after the reference", STOP_UNIT_LAT);

  a_near :
  assert property (@(posedge clk) disable iff (!rst_n) p_near)
  else $error("azr_sched_stop_check: stop time within a job without the near flag");

  l_left_a :
  assert property (@(posedge clk) disable iff (!rst_n) l_left)
  else $error("azr_sched_stop_check: clocks left apart from the reference");

  l_words_a :
  assert property (@(posedge clk) disable iff (!rst_n) l_words)
  else $error("azr_sched_stop_check: clocks left of the word counts apart from the reference");

  l_pairs_a :
  assert property (@(posedge clk) disable iff (!rst_n) l_pairs)
  else $error("azr_sched_stop_check: pair costs apart from the sequence numbers");

  c_stop_due :
  cover property (@(posedge clk) disable iff (!rst_n) c_stop);
  c_near_first :
  cover property (@(posedge clk) disable iff (!rst_n) c_near_only);
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) c_kept);
`endif

endmodule

bind azr_sched_stop azr_sched_stop_check #(
    .SETS       (SETS),
    .SECTOR_LEN (SECTOR_LEN),
    .COST_W     (COST_W),
    .NEAR_W     (NEAR_W),
    .NEAR_MARGIN(NEAR_MARGIN)
) u_stop_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .latency_allow(cfg.latency_allow),
    .older        (older),
    .entry_seq    (entry_seq),
    .candidate    (candidate),
    .decoding     (decoding),
    .fresh        (fresh),
    .rx_valid     (rx_valid),
    .rx_tag       (rx_tag),
    .words        (words),
    .words_done   (words_done),
    .stop_due     (stop_due),
    .stop_near    (stop_near),
    .left_q       (left_q),
    .words_q      (words_q),
    .rx_now_q     (rx_now_q),
    .rx_next_q    (rx_next_q),
    .fresh_1_q    (fresh_1_q),
    .fresh_2_q    (fresh_2_q),
    .fresh_3_q    (fresh_3_q),
    .distance_q   (distance_q),
    .cost_q       (cost_q),
    .near_q       (near_q)
);
