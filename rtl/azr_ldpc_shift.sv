// ============================================================================
// azr_ldpc_shift.sv : pipelined cyclic lane shifter
// ============================================================================

module azr_ldpc_shift #(
    parameter  int LANE_W  = 10,
    parameter  int LANES   = 256,
    localparam int SHIFT_W = $clog2(LANES),
    localparam int LOW_W   = SHIFT_W / 2,
    localparam int DATA_W  = LANE_W * LANES
) (
    input  logic               clk,
    input  logic [ DATA_W-1:0] in_data,
    input  logic [SHIFT_W-1:0] in_shift,
    output logic [ DATA_W-1:0] out_data
);

  // Output lane i takes input lane (i + shift) mod LANES, two clocks later.

  // ==========================================================================
  // Rotation
  // ==========================================================================

  function automatic logic [DATA_W-1:0] rotate(logic [DATA_W-1:0] data, int lanes);
    logic [2*DATA_W-1:0] twice;
    twice = {data, data};
    return twice[lanes*LANE_W+:DATA_W];
  endfunction

  // ==========================================================================
  // Low shift bits
  // ==========================================================================

  logic [ DATA_W-1:0] low_rot;
  logic [ DATA_W-1:0] mid_data;
  logic [SHIFT_W-1:0] mid_shift;

  always_comb begin
    low_rot = in_data;
    for (int b = 0; b < LOW_W; b++) begin
      if (in_shift[b]) begin
        low_rot = rotate(low_rot, 1 << b);
      end
    end
  end

  always_ff @(posedge clk) begin
    mid_data  <= low_rot;
    mid_shift <= in_shift;
  end

  // ==========================================================================
  // High shift bits
  // ==========================================================================

  logic [DATA_W-1:0] high_rot;

  always_comb begin
    high_rot = mid_data;
    for (int b = LOW_W; b < SHIFT_W; b++) begin
      if (mid_shift[b]) begin
        high_rot = rotate(high_rot, 1 << b);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data <= high_rot;
  end

endmodule
