// ============================================================================
// azr_det_arb.sv : round-robin request arbiter with a held output
// ============================================================================

module azr_det_arb #(
    parameter int  N         = 16,
    parameter int  ID_W      = 4,
    parameter type payload_t = logic,
    parameter type side_t    = logic
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic     [   N-1:0] req,
    input  payload_t [   N-1:0] req_payload,
    input  side_t    [   N-1:0] req_side,
    output logic     [   N-1:0] grant,
    input  logic     [   N-1:0] drop,
    input  logic                flush,
    output logic                out_valid,
    input  logic                out_ready,
    output payload_t            out_payload,
    output side_t               out_side,
    output logic     [ID_W-1:0] out_id,
    output logic                fire
);

  logic [ID_W-1:0] rr;
  logic [ID_W-1:0] winner;
  logic            any;
  logic            load;

  // ==========================================================================
  // Round-robin choice
  // ==========================================================================

  always_comb begin
    winner = '0;
    any    = 1'b0;
    for (int i = N - 1; i >= 0; i--) begin
      logic [ID_W-1:0] k;
      k = rr + ID_W'(i);
      if (req[k]) begin
        winner = k;
        any    = 1'b1;
      end
    end
  end

  assign fire = out_valid && out_ready;
  assign load = !out_valid || out_ready;

  always_comb begin
    grant = '0;
    if (load && any) begin
      grant[winner] = 1'b1;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // The payload is registered so that it holds while the buffer keeps
  // ready low, whatever the other requesters do.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_id    <= '0;
      rr        <= '0;
    end else begin
      if (load) begin
        out_valid <= any && !drop[winner];
        if (any) begin
          out_id <= winner;
          rr     <= winner + 1'b1;
        end
      end else if (flush) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && any) begin
      out_payload <= req_payload[winner];
      out_side    <= req_side[winner];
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
  a_power_of_two :
  assert property (@(posedge clk) (1 << ID_W) == N)
  else $error("azr_det_arb: requester count must be a power of two");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> (out_valid && $stable(
      out_payload
  ) && $stable(
      out_id
  )) || $past(
      flush
  ))
  else $error("azr_det_arb: request changed before it was taken");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("azr_det_arb: more than one grant");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
