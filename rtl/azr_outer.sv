// ============================================================================
// azr_outer.sv : syndrome store and sector decision
// ============================================================================

module azr_outer
  import azr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           syn_valid,
    input  azr_syndrome_t  syn,
    input  logic           handoff_valid,
    output logic           handoff_ready,
    input  azr_handoff_t   handoff,
    output logic           frame_valid,
    input  logic           frame_ready,
    output azr_frame_req_t frame
);

  localparam int SETS = RESULT_SETS;

  // ==========================================================================
  // Syndrome store
  // ==========================================================================

  // s1 and s3 are kept for the soft-aided correction of unconverged sectors,
  // which does not read them yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GF_M-1:0] s1_q       [SETS];
  logic [GF_M-1:0] s3_q       [SETS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SETS-1:0] syn_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        s1_q[i] <= '0;
        s3_q[i] <= '0;
      end
      syn_zero_q <= '0;
    end else if (syn_valid) begin
      s1_q[syn.tag]       <= syn.s1;
      s3_q[syn.tag]       <= syn.s3;
      syn_zero_q[syn.tag] <= (syn.s1 == '0) && (syn.s3 == '0);
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The decision passes straight through, so every sector in flight between
  // the scheduler and the framer is seen by one of them.
  azr_status_t status;
  logic        syn_zero;

  assign syn_zero = syn_zero_q[handoff.tag];

  always_comb begin
    status = handoff.status;
    if (handoff.status_only) begin
      status.outcome = OUT_STATUS_ONLY;
      status.bch     = BCH_NOT_RUN;
    end else if (handoff.converged && syn_zero) begin
      status.outcome = OUT_CLEAN;
      status.reason  = RSN_NONE;
      status.bch     = BCH_ZERO;
    end else if (handoff.converged) begin
      status.outcome = OUT_FAILED;
      status.reason  = RSN_WRONG_CW;
      status.bch     = BCH_NOT_RUN;
    end else begin
      // Unconverged: the soft-aided BCH correction takes this branch
      status.outcome = OUT_FAILED;
      status.bch     = BCH_NOT_RUN;
    end
  end

  // ==========================================================================
  // Frame request
  // ==========================================================================

  logic llr_frame;

  always_comb begin
    case (cfg.llr_mode)
      LLR_FAILED: llr_frame = (status.outcome == OUT_FAILED);
      LLR_ALL:    llr_frame = 1'b1;
      default:    llr_frame = 1'b0;
    endcase
    if (handoff.status_only) begin
      llr_frame = 1'b0;
    end
  end

  assign frame_valid       = handoff_valid;
  assign handoff_ready     = frame_ready;
  assign frame.status      = status;
  assign frame.tag         = handoff.tag;
  assign frame.status_only = handoff.status_only;
  assign frame.llr_frame   = llr_frame;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_syn_tag :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> syn.tag < SET_SEL_W'(SETS))
  else $error("azr_outer: syndrome for a result set that does not exist");

  a_handoff_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff.status_only |-> handoff.tag < SET_SEL_W'(SETS))
  else $error("azr_outer: hand-off of a result set that does not exist");

  a_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && !frame_ready |=> frame_valid && $stable(
      frame
  ))
  else $error("azr_outer: frame request changed while waiting");
`endif

endmodule
