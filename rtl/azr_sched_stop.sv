// ============================================================================
// azr_sched_stop.sv : stop times set by younger candidate sectors
// ============================================================================

module azr_sched_stop
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SETS       = RESULT_SETS,
    parameter  int SECTOR_LEN = SECTOR_CLOCKS,
    localparam int TAG_W      = $clog2(SETS),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Latency allowance only
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sector table view
    input  set_mask_t [      SETS-1:0] older,
    input  logic      [     SEQ_W-1:0] entry_seq [SETS],
    input  set_mask_t                  candidate,
    input  set_mask_t                  decoding,
    input  set_mask_t                  fresh,
    input  logic                       rx_valid,
    input  logic      [     TAG_W-1:0] rx_tag,
    // Intake events
    input  logic      [WORD_IDX_W-1:0] words,
    input  logic                       words_done,
    // Sectors whose earliest stop time has been reached
    output set_mask_t                  stop_due,
    // Sectors whose earliest stop time is within a job
    output set_mask_t                  stop_near
);

  localparam int DISTANCE_MAX = (1 << DISTANCE_W) - 1;

  // Stop-time terms, clocks
  localparam int ITER_LEN = SECTOR_LEN / 16;
  localparam int RUN_DRAIN = ITER_LEN + sector_scaled(RUN_OVERHEAD, SECTOR_LEN);
  localparam int FRAME_LEN = sector_scaled(FRAME_CLOCKS, SECTOR_LEN);
  localparam int STOP_BASE = RUN_DRAIN + 2 * FRAME_LEN;
  localparam int OUTER_LEN = sector_scaled(OUTER_CLOCKS, SECTOR_LEN);
  localparam int JOB_LEN = sector_scaled(JOB_CLOCKS, SECTOR_LEN);
  localparam int COST_MAX = DISTANCE_MAX * OUTER_LEN;
  localparam int COST_W = $clog2(COST_MAX + 1);

  // A word count at the scheduler proves the beats that completed the word
  // and the guard beats behind it, which reached the ports INTAKE_WORD
  // clocks before the count is read. The deadline of a sector being received
  // is taken from those beats alone, so it is never earlier than the one at
  // the ports and later by at most WORD_LEAD clocks.
  localparam int INTAKE_WORD = 7;
  localparam int WORD_LEAD = INTAKE_WORD + WORD_CLOCKS - 1;

  // Later-pass jobs are held back this many clocks early, which covers the
  // lead of the deadline and the clocks from the comparison to the offer.
  localparam int NEAR_MARGIN = WORD_LEAD + 4;
  localparam int NEAR_W = $clog2(COST_MAX + JOB_LEN + NEAR_MARGIN + 1);

  typedef logic signed [BUDGET_W-1:0] budget_t;
  typedef logic [DISTANCE_W-1:0] distance_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [NEAR_W-1:0] near_t;

  // Clocks left stop falling here, far enough from the most negative value
  // that no cost can reach it.
  localparam budget_t LEFT_FLOOR = budget_t'(-(1 << (BUDGET_W - 2)));

  // ==========================================================================
  // Configuration terms
  // ==========================================================================

  // Clocks from the clock of the last word stored, and from a word count
  // of the sector being received, to its own stop time
  budget_t done_left_q;
  budget_t rx_first_q;
  budget_t rx_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_left_q <= '0;
      rx_first_q  <= '0;
      rx_second_q <= '0;
    end else begin
      done_left_q <= budget_t'(cfg.latency_allow) - budget_t'(STOP_BASE);
      rx_first_q <= budget_t'(cfg.latency_allow) + budget_t'(SECTOR_LEN + INTAKE_WORD - STOP_BASE);
      rx_second_q <= budget_t'(cfg.latency_allow)
          + budget_t'(SECTOR_LEN + INTAKE_WORD - STOP_BASE - WORD_CLOCKS);
    end
  end

  // ==========================================================================
  // Word count of the sector being received
  // ==========================================================================

  // The count rises by one word at a time and restarts at 0 with a marker,
  // so the clocks left for the next count are ready before it arrives.
  logic    [WORD_IDX_W-1:0] words_q;
  budget_t                  rx_now_q;
  budget_t                  rx_next_q;
  logic                     word_step;
  budget_t                  rx_left;

  assign word_step = (words != words_q);

  always_comb begin
    if (words == '0) begin
      rx_left = rx_first_q;
    end else if (word_step) begin
      rx_left = rx_next_q;
    end else begin
      rx_left = rx_now_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q   <= '0;
      rx_now_q  <= '0;
      rx_next_q <= '0;
    end else begin
      words_q <= words;
      if (words == '0) begin
        rx_now_q  <= rx_first_q;
        rx_next_q <= rx_second_q;
      end else if (word_step) begin
        rx_now_q  <= rx_next_q;
        rx_next_q <= rx_next_q - budget_t'(WORD_CLOCKS);
      end
    end
  end

  // ==========================================================================
  // Candidate stage: clocks left to each sector's own stop time
  // ==========================================================================

  // left_q[y] is A_Y - STOP_BASE less the present clock. It keeps the latest
  // value, so a stop time never moves earlier.
  budget_t left_q[SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        left_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SETS; i++) begin
        logic    rx_here;
        budget_t fall;
        budget_t offer;
        rx_here = rx_valid && (rx_tag == TAG_W'(i));
        fall    = (left_q[i] > LEFT_FLOOR) ? left_q[i] - 1'b1 : left_q[i];
        offer   = words_done ? done_left_q : rx_left;
        if (fresh[i]) begin
          left_q[i] <= rx_first_q;
        end else if (rx_here && (offer >= left_q[i])) begin
          left_q[i] <= offer;
        end else begin
          left_q[i] <= fall;
        end
      end
    end
  end

  // ==========================================================================
  // Pairs: outer decoding of the sectors from the older one to the candidate
  // ==========================================================================

  // The distances of a new entry are ready two clocks after its marker and
  // its near costs three, so the entry joins the candidates only then.
  set_mask_t fresh_1_q;
  set_mask_t fresh_2_q;
  set_mask_t fresh_3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_1_q <= '0;
      fresh_2_q <= '0;
      fresh_3_q <= '0;
    end else begin
      fresh_1_q <= fresh;
      fresh_2_q <= fresh_1_q;
      fresh_3_q <= fresh_2_q;
    end
  end

  distance_t distance_q[SETS][SETS];
  cost_t     cost_q    [SETS][SETS];
  near_t     near_q    [SETS][SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int o = 0; o < SETS; o++) begin
        for (int y = 0; y < SETS; y++) begin
          distance_q[o][y] <= '0;
          cost_q[o][y]     <= '0;
          near_q[o][y]     <= '0;
        end
      end
    end else begin
      for (int o = 0; o < SETS; o++) begin
        for (int y = 0; y < SETS; y++) begin
          logic [SEQ_W-1:0] diff;
          diff = entry_seq[y] - entry_seq[o];
          distance_q[o][y] <= (diff > SEQ_W'(DISTANCE_MAX)) ? distance_t'(DISTANCE_MAX)
              : distance_t'(diff);
          cost_q[o][y] <= cost_t'(distance_q[o][y]) * cost_t'(OUTER_LEN);
          near_q[o][y] <= near_t'(cost_q[o][y]) + near_t'(JOB_LEN + NEAR_MARGIN);
        end
      end
    end
  end

  // ==========================================================================
  // Stop and near
  // ==========================================================================

  set_mask_t            cand_stop;
  set_mask_t            cand_near;
  set_mask_t            joining;
  set_mask_t [SETS-1:0] hit;
  set_mask_t [SETS-1:0] close;
  set_mask_t            stop_q;
  set_mask_t            near_out_q;

  assign cand_stop = candidate & ~(fresh | fresh_1_q | fresh_2_q);
  assign cand_near = candidate & ~(fresh | fresh_1_q | fresh_2_q | fresh_3_q);
  assign joining   = fresh_1_q | fresh_2_q | fresh_3_q;

  // A candidate whose costs are not ready yet counts as near for every
  // older sector, so no later-pass job is offered against it unseen.
  always_comb begin
    for (int o = 0; o < SETS; o++) begin
      for (int y = 0; y < SETS; y++) begin
        hit[o][y] = (o != y) && older[o][y] && cand_stop[y]
            && (left_q[y] <= budget_t'(cost_q[o][y]));
        close[o][y] = (o != y) && older[o][y]
            && ((cand_near[y] && (left_q[y] <= budget_t'(near_q[o][y]))) || joining[y]);
      end
    end
  end

  // A marker can give a retired entry's set to a new sector in the same
  // clock, so the stop of the previous occupant is dropped there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q     <= '0;
      near_out_q <= '0;
    end else begin
      for (int o = 0; o < SETS; o++) begin
        stop_q[o]     <= (|hit[o]) && decoding[o] && !fresh[o];
        near_out_q[o] <= (|close[o]) && !fresh[o];
      end
    end
  end

  assign stop_due  = stop_q;
  assign stop_near = near_out_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  for (genvar i = 0; i < SETS; i++) begin : g_checks
    budget_t left_past;
    logic    cand_past;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        left_past <= '0;
        cand_past <= 1'b0;
      end else begin
        left_past <= left_q[i];
        cand_past <= cand_stop[i];
      end
    end

    // A candidate's stop time is an absolute clock, so the clocks left to
    // it fall by one per clock at most.
    a_stop_time_never_earlier :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_stop[i] && cand_past |-> left_q[i] >= left_past - budget_t'(1))
    else $error("azr_sched_stop: stop time of candidate %0d moved earlier", i);

    a_stop_only_decoding :
    assert property (@(posedge clk) disable iff (!rst_n) stop_due[i] |-> $past(decoding[i]))
    else $error("azr_sched_stop: stop of sector %0d that was not decoding", i);

    a_stop_is_near :
    assert property (@(posedge clk) disable iff (!rst_n) stop_due[i] |-> stop_near[i])
    else $error("azr_sched_stop: stop of sector %0d without its near flag", i);
  end

  a_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> int'(rx_tag) < SETS)
  else $error("azr_sched_stop: tag of the sector being received out of range");

  a_word_steps :
  assert property (@(posedge clk) disable iff (!rst_n) (words != '0) && (words != $past(
      words
  )) |-> words == $past(
      words
  ) + 1'b1)
  else $error("azr_sched_stop: word count moved by more than one word");
  // verilator coverage_on
`endif

endmodule
