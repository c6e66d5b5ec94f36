// ============================================================================
// azr_det_ideal.sv : ideal branch values from target and predictors
// ============================================================================

module azr_det_ideal
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic       [         2:0][COEF_W-1:0] target,
    input  azr_np_t    [PATTERNS-1:0]             np,
    output ideal_vec_t                            ideal
);

  localparam int S_W = COEF_W + 2;  // s(u, v, w)
  localparam int PROD_W = COEF_W + S_W;
  localparam int ACC_W = PROD_W + 1;
  localparam int BR_W = 5;

  // Noiseless response to three bits, newest first
  function automatic logic signed [S_W-1:0] response(input logic [2:0] bits);
    logic signed [S_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < 3; i++) begin
      if (bits[2-i]) begin
        sum = sum + S_W'($signed(target[i]));
      end else begin
        sum = sum - S_W'($signed(target[i]));
      end
    end
    return sum;
  endfunction

  // The configuration is static while enabled, so one branch per clock is
  // refreshed continuously and every value settles within 35 clocks.

  // ==========================================================================
  // Branch counter
  // ==========================================================================

  logic [BR_W-1:0] branch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch <= '0;
    end else begin
      branch <= branch + 1'b1;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic signed [   S_W-1:0] s_now_q;
  logic signed [   S_W-1:0] s_prev_q;
  logic signed [   S_W-1:0] s_prev2_q;
  logic signed [COEF_W-1:0] a1_q;
  logic signed [COEF_W-1:0] a2_q;
  logic        [  BR_W-1:0] branch_q;

  always_ff @(posedge clk) begin
    s_now_q   <= response(branch[4:2]);
    s_prev_q  <= response(branch[3:1]);
    s_prev2_q <= response(branch[2:0]);
    a1_q      <= np[branch[4:2]].a1;
    a2_q      <= np[branch[4:2]].a2;
    branch_q  <= branch;
  end

  // ==========================================================================
  // Predictor products
  // ==========================================================================

  logic signed [PROD_W-1:0] p1_q;
  logic signed [PROD_W-1:0] p2_q;
  logic signed [   S_W-1:0] s_now_qq;
  logic        [  BR_W-1:0] branch_qq;

  always_ff @(posedge clk) begin
    p1_q      <= PROD_W'(a1_q) * PROD_W'(s_prev_q);
    p2_q      <= PROD_W'(a2_q) * PROD_W'(s_prev2_q);
    s_now_qq  <= s_now_q;
    branch_qq <= branch_q;
  end

  // ==========================================================================
  // Ideal value
  // ==========================================================================

  logic signed [ACC_W-1:0] acc;

  assign acc = ACC_W'(p1_q) + ACC_W'(p2_q) + ACC_W'(64);

  always_ff @(posedge clk) begin
    ideal[branch_qq] <= IDEAL_W'(s_now_qq) - IDEAL_W'(acc >>> 7);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  a_acc_range :
  assert property (@(posedge clk) disable iff (!rst_n) ((acc >>> 7) < 800) && ((acc >>> 7) > -800))
  else $error("azr_det_ideal: predicted response out of range");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
