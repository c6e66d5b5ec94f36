// ============================================================================
// azr_gf_inv.sv : pipelined GF(2^16) inverse by addition chain
// ============================================================================

module azr_gf_inv
  import azr_gf_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic  [GF_M-1:0] in_value,
    input  side_t            in_side,
    output logic             out_valid,
    output logic  [GF_M-1:0] out_value,
    output side_t            out_side
);

  // x^-1 = x^65534 = (x^32767)^2, with x^(2^k - 1) built up for k = 2, 3, 6,
  // 12, 14 and 15, one multiplier per stage. Zero maps to zero.
  localparam int STAGES = 6;

  typedef logic [GF_M-1:0] elem_t;

  function automatic elem_t pow2k(elem_t x, logic [3:0] k);
    return gf_mul_const(x, SQR_POW[k]);
  endfunction

  logic  [STAGES-1:0] valid_q;
  side_t              side_q  [STAGES];
  elem_t              x_q     [STAGES];
  elem_t              x3_q    [STAGES];
  elem_t              acc_q   [STAGES];

  // ==========================================================================
  // Chain
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    // x^3
    side_q[0] <= in_side;
    x_q[0]    <= in_value;
    x3_q[0]   <= gf_mul(pow2k(in_value, 1), in_value);
    acc_q[0]  <= '0;

    // x^7
    side_q[1] <= side_q[0];
    x_q[1]    <= x_q[0];
    x3_q[1]   <= x3_q[0];
    acc_q[1]  <= gf_mul(pow2k(x3_q[0], 1), x_q[0]);

    // x^63
    side_q[2] <= side_q[1];
    x_q[2]    <= x_q[1];
    x3_q[2]   <= x3_q[1];
    acc_q[2]  <= gf_mul(pow2k(acc_q[1], 3), acc_q[1]);

    // x^4095
    side_q[3] <= side_q[2];
    x_q[3]    <= x_q[2];
    x3_q[3]   <= x3_q[2];
    acc_q[3]  <= gf_mul(pow2k(acc_q[2], 6), acc_q[2]);

    // x^16383
    side_q[4] <= side_q[3];
    x_q[4]    <= x_q[3];
    x3_q[4]   <= x3_q[3];
    acc_q[4]  <= gf_mul(pow2k(acc_q[3], 2), x3_q[3]);

    // x^65534
    side_q[5] <= side_q[4];
    x_q[5]    <= x_q[4];
    x3_q[5]   <= x3_q[4];
    acc_q[5]  <= pow2k(gf_mul(pow2k(acc_q[4], 1), x_q[4]), 1);
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_value = acc_q[STAGES-1];
  assign out_side  = side_q[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  elem_t x_out;

  assign x_out = x_q[STAGES-1];

  a_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && (x_out != '0) |-> gf_mul(
      x_out, out_value
  ) == elem_t'(1))
  else $error("azr_gf_inv: product with the input is not one");

  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (x_out == '0) |-> out_value == '0)
  else $error("azr_gf_inv: inverse of zero is not zero");
  // verilator coverage_on
`endif

endmodule
