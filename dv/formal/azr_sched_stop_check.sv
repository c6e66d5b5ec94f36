// ============================================================================
// azr_sched_stop_check.sv : stop times never move earlier
// ============================================================================

module azr_sched_stop_check
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter int SETS   = RESULT_SETS,
    parameter int COST_W = 17,

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input logic                       clk,
    input logic                       rst_n,
    input set_mask_t                  cand_c,
    input logic signed [BUDGET_W-1:0] slack_c [SETS],
    input logic        [  COST_W-1:0] cost_p  [SETS][SETS],
    input set_mask_t                  stop_due
);

  localparam int WIDE_W = BUDGET_W + COST_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // ==========================================================================
  // History
  // ==========================================================================

  // Clocks left to a candidate's stop time, and to the stop time it sets for
  // each older sector, which is earlier by the cost of the frames between.
  // The second follows from the first while that cost holds, and is checked
  // in simulation only because proving the subtraction by bit-level
  // induction does not finish.
  set_mask_t              cand_past_q;
  wide_t                  slack_past_q[SETS];
  logic      [COST_W-1:0] cost_past_q [SETS] [SETS];
  set_mask_t              stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_past_q <= '0;
      stopped_q   <= '0;
      for (int y = 0; y < SETS; y++) begin
        slack_past_q[y] <= '0;
        for (int o = 0; o < SETS; o++) begin
          cost_past_q[o][y] <= '0;
        end
      end
    end else begin
      cand_past_q <= cand_c;
      stopped_q   <= stopped_q | stop_due;
      for (int y = 0; y < SETS; y++) begin
        slack_past_q[y] <= wide_t'(slack_c[y]);
        for (int o = 0; o < SETS; o++) begin
          cost_past_q[o][y] <= cost_p[o][y];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_candidate;
  logic p_older;
  logic c_kept;
  logic c_later;
  logic c_stop;

  always_comb begin
    p_candidate = 1'b1;
    p_older     = 1'b1;
    c_kept      = 1'b0;
    c_later     = 1'b0;
    for (int y = 0; y < SETS; y++) begin
      if (cand_c[y] && cand_past_q[y]) begin
        if (wide_t'(slack_c[y]) < slack_past_q[y] - wide_t'(1)) begin
          p_candidate = 1'b0;
        end
        if (wide_t'(slack_c[y]) == slack_past_q[y] - wide_t'(1)) begin
          c_kept = 1'b1;
        end
        if (wide_t'(slack_c[y]) > slack_past_q[y]) begin
          c_later = 1'b1;
        end
        for (int o = 0; o < SETS; o++) begin
          if ((o != y) && (cost_p[o][y] == cost_past_q[o][y])
              && (wide_t'(slack_c[y]) - wide_t'(cost_p[o][y])
              < slack_past_q[y] - wide_t'(cost_past_q[o][y]) - wide_t'(1))) begin
            p_older = 1'b0;
          end
        end
      end
    end
    c_stop = |stop_due;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_candidate : assert (p_candidate);
      c_candidate_kept : cover (c_kept);
      c_candidate_later : cover (c_later);
      c_stop_due : cover (c_stop);
    end
  end
`else
  a_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) p_candidate)
  else $error("azr_sched_stop_check: stop time of a candidate moved earlier");

  a_older :
  assert property (@(posedge clk) disable iff (!rst_n) p_older)
  else $error("azr_sched_stop_check: stop time of an older sector moved earlier");

  c_candidate_kept :
  cover property (@(posedge clk) disable iff (!rst_n) c_kept);
  c_candidate_later :
  cover property (@(posedge clk) disable iff (!rst_n) c_later);
  c_stop_due :
  cover property (@(posedge clk) disable iff (!rst_n) c_stop);
`endif

endmodule

bind azr_sched_stop azr_sched_stop_check #(
    .SETS  (SETS),
    .COST_W(COST_W)
) u_stop_check (
    .clk     (clk),
    .rst_n   (rst_n),
    .cand_c  (cand_c),
    .slack_c (slack_c),
    .cost_p  (cost_p),
    .stop_due(stop_due)
);
