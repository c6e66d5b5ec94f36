// ============================================================================
// azr_sched_stop_formal.sv : stop-time unit with free inputs
// ============================================================================

module azr_sched_stop_formal
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter int SETS = RESULT_SETS,

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  azr_cfg_t                   cfg,
    input  set_mask_t [      SETS-1:0] older,
    input  logic      [     SEQ_W-1:0] entry_seq     [SETS],
    input  set_mask_t                  candidate,
    input  set_mask_t                  first_open,
    input  set_mask_t                  first_run,
    input  set_mask_t                  first_lead,
    input  set_mask_t                  converged_wait,
    input  set_mask_t                  decoding,
    input  set_mask_t                  fresh,
    input  set_mask_t                  deadline_set,
    input  logic                       rx_valid,
    input  logic      [ SET_SEL_W-1:0] rx_tag,
    input  logic      [WORD_IDX_W-1:0] rx_words,
    output set_mask_t                  stop_due
);

  azr_sched_stop #(
      .SETS(SETS)
  ) u_stop (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .older         (older),
      .entry_seq     (entry_seq),
      .candidate     (candidate),
      .first_open    (first_open),
      .first_run     (first_run),
      .first_lead    (first_lead),
      .converged_wait(converged_wait),
      .decoding      (decoding),
      .fresh         (fresh),
      .deadline_set  (deadline_set),
      .rx_valid      (rx_valid),
      .rx_tag        (rx_tag),
      .rx_words      (rx_words),
      .stop_due      (stop_due)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The sector table names existing entries only
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (int'(rx_tag) < SETS);
  end
`endif

endmodule
