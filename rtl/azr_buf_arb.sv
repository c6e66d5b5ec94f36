// ============================================================================
// azr_buf_arb.sv : fixed-priority arbiter, one grant per clock
// ============================================================================

module azr_buf_arb #(
    parameter int  AGENTS = 2,
    parameter type req_t  = logic
) (
    input  logic [AGENTS-1:0] req_valid,
    input  req_t              req      [AGENTS],
    output logic [AGENTS-1:0] req_ready,
    output logic [AGENTS-1:0] grant,
    output logic              acc_valid,
    output req_t              acc
);

  // Agent 0 has the highest priority. Ready means that no agent of higher
  // priority asks this clock, so it does not depend on the agent's own valid.
  always_comb begin
    logic higher;
    higher = 1'b0;
    for (int i = 0; i < AGENTS; i++) begin
      req_ready[i] = !higher;
      higher       = higher || req_valid[i];
    end
  end

  assign grant     = req_valid & req_ready;
  assign acc_valid = |req_valid;

  always_comb begin
    acc = '0;
    for (int i = 0; i < AGENTS; i++) begin
      if (grant[i]) begin
        acc = req[i];
      end
    end
  end

endmodule
