// ============================================================================
// azr_fir.sv : multi-lane equalizer FIR with rounding and saturation
// ============================================================================

module azr_fir
  import azr_pkg::*;
#(
    parameter int  SAMPLES = P,
    parameter type side_t  = logic
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic signed [FIR_TAPS-1:0][TAP_W-1:0] taps,
    input  logic                                  in_valid,
    input  logic        [ SAMPLES-1:0][ADC_W-1:0] in_data,
    input  side_t                                 in_side,
    output logic                                  out_valid,
    output logic        [ SAMPLES-1:0][ EQ_W-1:0] out_data,
    output side_t                                 out_side
);

  localparam int HIST = FIR_TAPS - 1;
  localparam int WIN = HIST + SAMPLES;
  localparam int PROD_W = ADC_W + TAP_W;
  localparam int ACC_W = PROD_W + $clog2(FIR_TAPS);
  localparam int SHIFT = 6;
  localparam int EQ_MAX = 127;
  localparam int PAIRS = FIR_TAPS / 2;

  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1 << (SHIFT - 1));
  localparam logic signed [ACC_W-SHIFT-1:0] Y_MAX = (ACC_W - SHIFT)'(EQ_MAX);
  localparam logic signed [ACC_W-SHIFT-1:0] Y_MIN = (ACC_W - SHIFT)'(-EQ_MAX);

  // ==========================================================================
  // Sample history
  // ==========================================================================

  logic [HIST-1:0][ADC_W-1:0] hist;
  logic [ WIN-1:0][ADC_W-1:0] win;

  // Window element k is stream sample (beat start - HIST + k).
  always_comb begin
    for (int k = 0; k < HIST; k++) begin
      win[k] = hist[k];
    end
    for (int j = 0; j < SAMPLES; j++) begin
      win[HIST+j] = in_data[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist <= '0;
    end else if (in_valid) begin
      hist <= win[WIN-1-:HIST];
    end
  end

  // ==========================================================================
  // Pipeline control
  // ==========================================================================

  localparam int STAGES = 4;

  logic  [STAGES-1:0] valid_q;
  side_t              side_q  [STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int s = 0; s < STAGES; s++) begin
        side_q[s] <= '0;
      end
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      if (in_valid) begin
        side_q[0] <= in_side;
      end
      for (int s = 1; s < STAGES; s++) begin
        if (valid_q[s-1]) begin
          side_q[s] <= side_q[s-1];
        end
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_side  = side_q[STAGES-1];

  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic signed [PROD_W-1:0] prod_q[SAMPLES] [FIR_TAPS];
  logic signed [ ACC_W-1:0] part_q[SAMPLES] [       3];
  logic signed [ ACC_W-1:0] sum_q [SAMPLES];
  logic        [  EQ_W-1:0] y_q   [SAMPLES];

  for (genvar j = 0; j < SAMPLES; j++) begin : g_lane
    logic signed [ACC_W-1:0] pair[PAIRS];
    logic signed [ACC_W-SHIFT-1:0] scaled;

    // Products
    always_ff @(posedge clk) begin
      if (in_valid) begin
        for (int i = 0; i < FIR_TAPS; i++) begin
          prod_q[j][i] <= PROD_W'($signed(win[HIST+j-i])) * PROD_W'($signed(taps[i]));
        end
      end
    end

    // Adder tree, rounding constant folded into the last pair
    always_comb begin
      for (int m = 0; m < PAIRS; m++) begin
        pair[m] = ACC_W'(prod_q[j][2*m]) + ACC_W'(prod_q[j][2*m+1]);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        part_q[j][0] <= pair[0] + pair[1];
        part_q[j][1] <= pair[2] + pair[3];
        part_q[j][2] <= pair[4] + ROUND;
      end
      if (valid_q[1]) begin
        sum_q[j] <= part_q[j][0] + part_q[j][1] + part_q[j][2];
      end
    end

    // Shift and saturate
    assign scaled = $signed(sum_q[j][ACC_W-1:SHIFT]);

    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        if (scaled > Y_MAX) begin
          y_q[j] <= Y_MAX[EQ_W-1:0];
        end else if (scaled < Y_MIN) begin
          y_q[j] <= Y_MIN[EQ_W-1:0];
        end else begin
          y_q[j] <= scaled[EQ_W-1:0];
        end
      end
    end

    assign out_data[j] = y_q[j];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // The adder tree is laid out for ten taps.
  if (FIR_TAPS != 10) begin : g_taps_check
    $error("azr_fir: adder tree expects 10 taps");
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("azr_fir: unknown output valid");

  a_side_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_side))
  else $error("azr_fir: unknown side data");
  // verilator coverage_on
`endif

endmodule
