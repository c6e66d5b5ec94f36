// ============================================================================
// azr_det_app.sv : a posteriori difference and detector extrinsic
// ============================================================================

module azr_det_app
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  metric_vec_t                 alpha,
    input  bm_vec_t                     gamma,
    input  metric_vec_t                 beta,
    input  logic signed [LE_LDPC_W-1:0] la,
    input  scale_t                      det_scale,
    input  logic                        erased,
    input  side_t                       in_side,
    output logic                        out_valid,
    output logic signed [ LE_DET_W-1:0] out_le,
    output side_t                       out_side
);

  localparam int STAGES = 6;
  localparam int LA_DELAY = 3;  // stages ahead of the one that takes off La
  localparam int HALF = BRANCHES / 2;
  localparam int GROUPS = HALF / 4;

  function automatic logic signed [SUM_W-1:0] min2(input logic signed [SUM_W-1:0] a,
                                                   input logic signed [SUM_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // ==========================================================================
  // Control pipeline
  // ==========================================================================

  logic        [  STAGES-1:0]                valid_q;
  side_t                                     side_q   [STAGES];
  logic        [  STAGES-2:0]                erased_q;
  logic signed [LA_DELAY-1:0][LE_LDPC_W-1:0] la_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= in_side;
    for (int s = 1; s < STAGES; s++) begin
      side_q[s] <= side_q[s-1];
    end
    erased_q <= {erased_q[STAGES-3:0], erased};
    la_q     <= {la_q[LA_DELAY-2:0], la};
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_side  = side_q[STAGES-1];

  // ==========================================================================
  // Stage 1: branch sums
  // ==========================================================================

  logic signed [SUM_W-1:0] sum_q[BRANCHES];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      sum_q[b] <= SUM_W'(alpha[b%STATES]) + SUM_W'($unsigned(gamma[b])) + SUM_W'(beta[b/2]);
    end
  end

  // ==========================================================================
  // Stage 2 and 3: least sum per decision
  // ==========================================================================

  logic signed [SUM_W-1:0] part_q[2*GROUPS];
  logic signed [SUM_W-1:0] best_q[2];

  always_ff @(posedge clk) begin
    for (int g = 0; g < 2 * GROUPS; g++) begin
      part_q[g] <= min2(min2(sum_q[4*g], sum_q[4*g+1]), min2(sum_q[4*g+2], sum_q[4*g+3]));
    end
    for (int d = 0; d < 2; d++) begin
      best_q[d] <= min2(min2(part_q[GROUPS*d], part_q[GROUPS*d+1]),
                        min2(part_q[GROUPS*d+2], part_q[GROUPS*d+3]));
    end
  end

  // ==========================================================================
  // Stage 4: APP - La, clamped
  // ==========================================================================

  // A difference beyond 500 saturates the output at every factor, so the
  // product is formed on the difference clamped to 10 bits.
  logic signed [APP_W-1:0] ext;
  logic signed [EXT_W-1:0] ext_q;

  assign ext = APP_W'(best_q[1]) - APP_W'(best_q[0]) - APP_W'($signed(la_q[LA_DELAY-1]));

  always_ff @(posedge clk) begin
    if (ext > APP_W'(EXT_CLAMP)) begin
      ext_q <= EXT_W'(EXT_CLAMP);
    end else if (ext < APP_W'(-EXT_CLAMP)) begin
      ext_q <= EXT_W'(-EXT_CLAMP);
    end else begin
      ext_q <= EXT_W'(ext);
    end
  end

  // ==========================================================================
  // Stage 5: scale
  // ==========================================================================

  logic signed [EXT_PROD_W-1:0] prod_q;

  always_ff @(posedge clk) begin
    prod_q <= ext_product(ext_q, det_scale);
  end

  // ==========================================================================
  // Stage 6: extrinsic
  // ==========================================================================

  logic signed [EXT_PROD_W-1:0] scaled;

  assign scaled = prod_q >>> SCALE_SHIFT;

  always_ff @(posedge clk) begin
    if (erased_q[STAGES-2]) begin
      out_le <= '0;
    end else if (scaled > EXT_PROD_W'(LE_DET_MAX)) begin
      out_le <= LE_DET_W'(LE_DET_MAX);
    end else if (scaled < EXT_PROD_W'(-LE_DET_MAX)) begin
      out_le <= LE_DET_W'(-LE_DET_MAX);
    end else begin
      out_le <= LE_DET_W'(scaled);
    end
  end

endmodule
