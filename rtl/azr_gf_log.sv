// ============================================================================
// azr_gf_log.sv : pipelined discrete logarithm in GF(2^16)
// ============================================================================

module azr_gf_log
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
    output logic             out_zero,
    output logic  [GF_M-1:0] out_log,
    output side_t            out_side
);

  localparam int STAGES = 6;
  localparam int MOD255_W = 8;
  localparam int MOD257_W = 9;

  typedef logic [GF_M-1:0] elem_t;

  function automatic elem_t pow2k(elem_t x, logic [3:0] k);
    return gf_mul_const(x, SQR_POW[k]);
  endfunction

  // 128 t mod 257 without a multiplier, because 256 = -1 mod 257
  function automatic logic [MOD257_W-1:0] garner_step(logic [MOD257_W-1:0] t);
    logic [MOD257_W-1:0] half;
    half = t >> 1;
    if (t[0]) begin
      return MOD257_W'(128) - half;
    end else if (half == '0) begin
      return '0;
    end else begin
      return MOD257_W'(257) - half;
    end
  endfunction

  logic  [STAGES-1:0] valid_q;
  side_t              side_q  [STAGES];
  logic  [STAGES-1:0] zero_q;

  // ==========================================================================
  // Powers
  // ==========================================================================

  elem_t              u1_q;
  elem_t              x3_q;
  elem_t              u2_q;
  elem_t              x15_q;
  elem_t              u3_q;
  elem_t              v3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= in_side;
    zero_q[0] <= (in_value == '0);
    for (int s = 1; s < STAGES; s++) begin
      side_q[s] <= side_q[s-1];
      zero_q[s] <= zero_q[s-1];
    end

    // u = x^257, x^3
    u1_q  <= gf_mul(gf_mul_const(in_value, FROB256), in_value);
    x3_q  <= gf_mul(pow2k(in_value, 1), in_value);

    // x^15
    u2_q  <= u1_q;
    x15_q <= gf_mul(pow2k(x3_q, 2), x3_q);

    // v = x^255
    u3_q  <= u2_q;
    v3_q  <= gf_mul(pow2k(x15_q, 4), x15_q);
  end

  // ==========================================================================
  // Tables and Garner step
  // ==========================================================================

  logic [MOD255_W-1:0] mod255_q;
  logic [MOD257_W-1:0] mod257_q;
  logic [MOD255_W-1:0] mod255_g_q;
  logic [MOD257_W-1:0] step_q;
  logic [    GF_M-1:0] log_q;

  always_ff @(posedge clk) begin
    mod255_q   <= LOG255_TABLE[log255_index(u3_q)];
    mod257_q   <= LOG257_TABLE[log257_index(v3_q)];

    mod255_g_q <= mod255_q;
    begin
      logic [MOD257_W:0] diff;
      diff = {1'b0, mod257_q} - (MOD257_W + 1)'(mod255_q);
      if (diff[MOD257_W]) begin
        diff = diff + (MOD257_W + 1)'(257);
      end
      step_q <= garner_step(diff[MOD257_W-1:0]);
    end

    // a + 255 q
    log_q <= GF_M'(mod255_g_q) + {step_q[MOD255_W-1:0], 8'd0} - GF_M'(step_q);
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_zero  = zero_q[STAGES-1];
  assign out_log   = log_q;
  assign out_side  = side_q[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_log_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_zero |-> out_log != 16'hFFFF)
  else $error("azr_gf_log: logarithm out of range");

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[4] |-> int'(step_q) < 257)
  else $error("azr_gf_log: Garner step out of range");
  // verilator coverage_on
`endif

endmodule
