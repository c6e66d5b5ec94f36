// ============================================================================
// azr_sched_own.sv : sample array ownership checker bound into the scheduler
// ============================================================================

module azr_sched_own
  import azr_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [RESULT_SETS-1:0]                has_smp,
    input logic [RESULT_SETS-1:0][SMP_SEL_W-1:0] smp,
    input logic                                  rx_valid,
    input logic [  SET_SEL_W-1:0]                rx_tag,
    input logic [  SMP_SEL_W-1:0]                smp_sel
);

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_exclusive;
  logic p_rx_owner;

  // No sample array is held by two sectors
  always_comb begin
    p_exclusive = 1'b1;
    for (int i = 0; i < RESULT_SETS; i++) begin
      for (int j = i + 1; j < RESULT_SETS; j++) begin
        if (has_smp[i] && has_smp[j] && (smp[i] == smp[j])) begin
          p_exclusive = 1'b0;
        end
      end
    end
  end

  // The array the intake writes belongs to the sector being received
  assign p_rx_owner = !rx_valid
      || ((int'(rx_tag) < RESULT_SETS) && has_smp[rx_tag] && (smp[rx_tag] == smp_sel));

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifndef AZR_FORMAL_RX_OWNER_ONLY
      a_exclusive : assert (p_exclusive);
`endif
`ifndef AZR_FORMAL_EXCLUSIVE_ONLY
      a_rx_owner : assert (p_rx_owner);
`endif
    end
  end
`else
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) p_exclusive)
  else $error("azr_sched_own: sample array held by two sectors");

  a_rx_owner :
  assert property (@(posedge clk) disable iff (!rst_n) p_rx_owner)
  else $error("azr_sched_own: intake writes an array its sector does not hold");
`endif

endmodule

bind azr_sched azr_sched_own u_own (
    .clk(clk),
    .rst_n(rst_n),
    .has_smp({
      sect_q[4].has_smp, sect_q[3].has_smp, sect_q[2].has_smp, sect_q[1].has_smp, sect_q[0].has_smp
    }),
    .smp({sect_q[4].smp, sect_q[3].smp, sect_q[2].smp, sect_q[1].smp, sect_q[0].smp}),
    .rx_valid(rx_valid_q),
    .rx_tag(rx_tag_q),
    .smp_sel(smp_sel_q)
);
