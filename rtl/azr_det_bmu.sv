// ============================================================================
// azr_det_bmu.sv : pipelined branch metrics of one position
// ============================================================================

module azr_det_bmu
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  azr_np_t    [PATTERNS-1:0] np,
    input  ideal_vec_t                ideal,
    input  scale_t                    la_scale,
    input  logic                      in_valid,
    input  pos_t                      in_pos,
    output logic                      out_valid,
    output bm_vec_t                   out_gamma
);

  localparam int STAGES = 7;
  localparam int PROD_W = 2 * COEF_W;
  localparam int ACC_W = PROD_W + 1;
  localparam int DIFF_W = IDEAL_W + 1;
  localparam int SQ_W = 2 * E_W;
  localparam int PART_W = 8 + E_W;
  localparam int WE_W = 8 + SQ_W;
  localparam int CH_W = WE_W - 10 + 1;
  localparam int AP_W = LE_LDPC_W;
  localparam int GCH_W = 10;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // A priori and erasure travel beside the datapath, the a priori value
  // scaled in the first stage
  logic        [STAGES-2:0]           erased_q;
  logic signed [STAGES-2:0][AP_W-1:0] la_q;

  always_ff @(posedge clk) begin
    erased_q <= {erased_q[STAGES-3:0], in_pos.erased};
    la_q     <= {la_q[STAGES-3:0], la_scaled(in_pos.la, la_scale)};
  end

  // ==========================================================================
  // Stage 1: predictor products
  // ==========================================================================

  logic signed [PATTERNS-1:0][PROD_W-1:0] p1_q;
  logic signed [PATTERNS-1:0][PROD_W-1:0] p2_q;
  logic signed [    EQ_W-1:0]             y0_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      p1_q[p] <= PROD_W'($signed(np[p].a1)) * PROD_W'(in_pos.y1);
      p2_q[p] <= PROD_W'($signed(np[p].a2)) * PROD_W'(in_pos.y2);
    end
    y0_q <= in_pos.y0;
  end

  // ==========================================================================
  // Stage 2: filtered samples
  // ==========================================================================

  logic signed [PATTERNS-1:0][Z_W-1:0] z_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      logic signed [ACC_W-1:0] acc;
      acc = ACC_W'($signed(p1_q[p])) + ACC_W'($signed(p2_q[p])) + ACC_W'(64);
      z_q[p] <= Z_W'(y0_q) - Z_W'(acc >>> 7);
    end
  end

  // ==========================================================================
  // Stage 3: clamped error per branch
  // ==========================================================================

  logic [BRANCHES-1:0][E_W-1:0] e_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      logic signed [DIFF_W-1:0] diff;
      logic        [DIFF_W-1:0] mag;
      diff = DIFF_W'($signed(z_q[b/4])) - DIFF_W'(ideal[b]);
      mag  = diff[DIFF_W-1] ? DIFF_W'(-diff) : DIFF_W'(diff);
      e_q[b] <= (mag > DIFF_W'(E_MAX)) ? E_W'(E_MAX) : mag[E_W-1:0];
    end
  end

  // ==========================================================================
  // Stage 4: square
  // ==========================================================================

  logic [BRANCHES-1:0][SQ_W-1:0] sq_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      sq_q[b] <= SQ_W'(e_q[b]) * SQ_W'(e_q[b]);
    end
  end

  // ==========================================================================
  // Stage 5: weight partial products
  // ==========================================================================

  // The 8 x 16 weight product is split into two 8 x 8 halves to keep the
  // multiplier inside one clock.
  logic [BRANCHES-1:0][PART_W-1:0] lo_q;
  logic [BRANCHES-1:0][PART_W-1:0] hi_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      lo_q[b] <= PART_W'(np[b/4].weight) * PART_W'(sq_q[b][7:0]);
      hi_q[b] <= PART_W'(np[b/4].weight) * PART_W'(sq_q[b][15:8]);
    end
  end

  // ==========================================================================
  // Stage 6: channel term
  // ==========================================================================

  logic [BRANCHES-1:0][GCH_W-1:0] ch_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      logic [WE_W-1:0] we;
      logic [CH_W-1:0] ch;
      we = WE_W'(lo_q[b]) + (WE_W'(hi_q[b]) << 8);
      ch = CH_W'(we >> 10) + CH_W'(np[b/4].offset);
      if (erased_q[STAGES-3]) begin
        ch_q[b] <= '0;
      end else if (ch > CH_W'(GAMMA_MAX)) begin
        ch_q[b] <= GCH_W'(GAMMA_MAX);
      end else begin
        ch_q[b] <= ch[GCH_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Stage 7: a priori term
  // ==========================================================================

  logic signed [AP_W-1:0] la_now;
  logic        [  AP_W:0] ap_one;
  logic        [  AP_W:0] ap_zero;

  assign la_now  = la_q[STAGES-2];
  assign ap_one  = la_now[AP_W-1] ? '0 : (AP_W + 1)'(la_now);
  assign ap_zero = la_now[AP_W-1] ? (AP_W + 1)'(-(AP_W + 1)'(la_now)) : '0;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BRANCHES; b++) begin
      out_gamma[b] <= BM_W'(ch_q[b]) + BM_W'((b >= BRANCHES / 2) ? ap_one : ap_zero);
    end
  end

endmodule
