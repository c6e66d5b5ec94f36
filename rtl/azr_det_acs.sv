// ============================================================================
// azr_det_acs.sv : add-compare-select column of the 16-state trellis
// ============================================================================

module azr_det_acs
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        step,
    input  init_e       init,
    input  metric_vec_t init_metric,
    input  bm_vec_t     gamma,
    output metric_vec_t metric,
    output metric_vec_t metric_used
);

  localparam int ACC_W = METRIC_W + 2;

  // ==========================================================================
  // Source metrics of this step
  // ==========================================================================

  always_comb begin
    unique case (init)
      INIT_ZERO: metric_used = '0;
      INIT_ACQ:  metric_used = init_metric;
      default:   metric_used = metric;
    endcase
  end

  // ==========================================================================
  // Add, compare, select
  // ==========================================================================

  // The candidates are compared before the reference is taken off, so the
  // normalizing subtract runs beside the comparator, not after it.
  logic signed [ACC_W-1:0] next_full   [STATES];
  metric_vec_t             next_metric;

  always_comb begin
    for (int t = 0; t < STATES; t++) begin
      logic [4:0] br0;
      logic [4:0] br1;
      logic [3:0] src0;
      logic [3:0] src1;
      logic signed [ACC_W-1:0] cand0;
      logic signed [ACC_W-1:0] cand1;
      logic signed [ACC_W-1:0] norm0;
      logic signed [ACC_W-1:0] norm1;
      if (BACKWARD) begin
        br0  = {1'b0, 4'(t)};
        br1  = {1'b1, 4'(t)};
        src0 = {1'b0, 3'(t >> 1)};
        src1 = {1'b1, 3'(t >> 1)};
      end else begin
        br0  = {4'(t), 1'b0};
        br1  = {4'(t), 1'b1};
        src0 = {3'(t), 1'b0};
        src1 = {3'(t), 1'b1};
      end
      cand0 = ACC_W'(metric_used[src0]) + ACC_W'($unsigned(gamma[br0]));
      cand1 = ACC_W'(metric_used[src1]) + ACC_W'($unsigned(gamma[br1]));
      norm0 = cand0 - ACC_W'(metric_used[0]);
      norm1 = cand1 - ACC_W'(metric_used[0]);
      next_full[t] = (cand1 < cand0) ? norm1 : norm0;
      next_metric[t] = METRIC_W'(next_full[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric <= '0;
    end else if (step) begin
      metric <= next_metric;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar t = 0; t < STATES; t++) begin : g_range
    a_metric_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      step |-> (next_full[t] >= ACC_W'(METRIC_MIN)) && (next_full[t] <= ACC_W'(METRIC_MAX)))
    else $error("azr_det_acs: path metric of state %0d out of range", t);
  end

  a_init_known :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !$isunknown(init))
  else $error("azr_det_acs: unknown start selection");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
