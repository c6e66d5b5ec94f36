// ============================================================================
// azr_gf_exp.sv : pipelined power of alpha in GF(2^16)
// ============================================================================

module azr_gf_exp
  import azr_gf_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic  [GF_M-1:0] in_exp,
    input  side_t            in_side,
    output logic             out_valid,
    output logic  [GF_M-1:0] out_value,
    output side_t            out_side
);

  localparam int STAGES = 3;
  localparam int NIBBLES = GF_M / 4;

  typedef logic [GF_M-1:0] elem_t;

  // Product of alpha^(2^k) over the set bits of one exponent nibble. The
  // nibble is the only variable, so each output bit is a 4-input function.
  function automatic elem_t nibble_power(int group, logic [3:0] nibble);
    elem_t product;
    product = elem_t'(1);
    for (int k = 0; k < 4; k++) begin
      if (nibble[k]) product = gf_mul(product, ALPHA_POW2[4*group+k]);
    end
    return product;
  endfunction

  logic  [STAGES-1:0] valid_q;
  side_t              side_q  [ STAGES];
  elem_t              part_q  [NIBBLES];
  elem_t              pair_q  [      2];
  elem_t              value_q;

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

    // Nibble powers
    for (int g = 0; g < NIBBLES; g++) begin
      part_q[g] <= nibble_power(g, in_exp[4*g+:4]);
    end

    // Product tree
    pair_q[0] <= gf_mul(part_q[0], part_q[1]);
    pair_q[1] <= gf_mul(part_q[2], part_q[3]);
    value_q   <= gf_mul(pair_q[0], pair_q[1]);
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_value = value_q;
  assign out_side  = side_q[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_value != '0)
  else $error("azr_gf_exp: power of alpha is zero");
  // verilator coverage_on
`endif

endmodule
