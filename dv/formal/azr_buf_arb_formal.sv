// ============================================================================
// azr_buf_arb_formal.sv : arbiter grant and priority properties
// ============================================================================

module azr_buf_arb_formal #(
    parameter int AGENTS = 3,
    parameter int DATA_W = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [AGENTS-1:0]             req_valid,
    input logic [AGENTS-1:0][DATA_W-1:0] req_data
);

  typedef logic [DATA_W-1:0] data_t;

  data_t              req       [AGENTS];
  logic  [AGENTS-1:0] req_ready;
  logic  [AGENTS-1:0] grant;
  logic               acc_valid;
  data_t              acc;

  always_comb begin
    for (int i = 0; i < AGENTS; i++) begin
      req[i] = req_data[i];
    end
  end

  azr_buf_arb #(
      .AGENTS(AGENTS),
      .req_t (data_t)
  ) u_arb (
      .req_valid(req_valid),
      .req      (req),
      .req_ready(req_ready),
      .grant    (grant),
      .acc_valid(acc_valid),
      .acc      (acc)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  logic  [AGENTS-1:0] ref_ready;
  logic  [AGENTS-1:0] ref_grant;
  data_t              ref_acc;

  always_comb begin
    ref_ready = '0;
    ref_grant = '0;
    ref_acc   = '0;
    for (int i = AGENTS - 1; i >= 0; i--) begin
      if (req_valid[i]) begin
        ref_grant    = '0;
        ref_grant[i] = 1'b1;
        ref_acc      = req_data[i];
      end
    end
    for (int i = 0; i < AGENTS; i++) begin
      ref_ready[i] = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (req_valid[j]) begin
          ref_ready[i] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_one_grant;
  logic p_no_idle_grant;
  logic p_granted_when_asked;
  logic p_priority;
  logic p_ready;
  logic p_payload;

  assign p_one_grant          = (grant & (grant - 1'b1)) == '0;
  assign p_no_idle_grant      = (grant & ~req_valid) == '0;
  assign p_granted_when_asked = acc_valid == (|req_valid) && (grant != '0) == (|req_valid);
  assign p_priority           = grant == ref_grant;
  assign p_ready              = req_ready == ref_ready;
  assign p_payload            = !acc_valid || acc == ref_acc;

`ifdef FORMAL
  always_comb begin
    a_one_grant : assert (p_one_grant);
    a_no_idle_grant : assert (p_no_idle_grant);
    a_granted_when_asked : assert (p_granted_when_asked);
    a_priority : assert (p_priority);
    a_ready : assert (p_ready);
    a_payload : assert (p_payload);
  end
`else
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) p_one_grant)
  else $error("azr_buf_arb_formal: two grants");

  a_no_idle_grant :
  assert property (@(posedge clk) disable iff (!rst_n) p_no_idle_grant)
  else $error("azr_buf_arb_formal: grant without request");

  a_granted_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) p_granted_when_asked)
  else $error("azr_buf_arb_formal: request without grant");

  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n) p_priority)
  else $error("azr_buf_arb_formal: grant not to the highest priority");

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) p_ready)
  else $error("azr_buf_arb_formal: ready wrong");

  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n) p_payload)
  else $error("azr_buf_arb_formal: access not from the granted agent");
`endif

endmodule
