// ============================================================================
// azr_det_pick_check.sv : engine choice of the detector dispatch
// ============================================================================

// Which of several open engines takes a job is left free, so only the
// preference of an idle engine over a busy one is checked.

module azr_det_pick_check
  import azr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         job_valid,
    input logic         job_ready,
    input logic [E-1:0] eng_can_accept,
    input logic [E-1:0] eng_idle,
    input logic [E-1:0] eng_accept
);

  logic         take;
  logic [E-1:0] open_idle;
  logic [E-1:0] open_busy;
  logic         p_count;
  logic         p_open;
  logic         p_idle;
  logic         c_idle_beside_busy;
  logic         c_behind_busy;

  always_comb begin
    take      = job_valid && job_ready;
    open_idle = eng_can_accept & eng_idle;
    open_busy = eng_can_accept & ~eng_idle;
    // A taken job goes to one engine, and no engine is given a job otherwise
    p_count   = take ? ((eng_accept != '0) && ((eng_accept & (eng_accept - 1'b1)) == '0)) :
        (eng_accept == '0);
    // Only an engine that can take a job is given one
    p_open    = (eng_accept & ~eng_can_accept) == '0;
    // An idle engine that can take the job is preferred to a busy one
    p_idle    = !take || !(|open_idle) || (|(eng_accept & open_idle));
    // The case that tells the two apart: an idle and a busy engine are open
    c_idle_beside_busy = take && (|open_idle) && (|open_busy);
    // No idle engine is open, so the job waits behind a running job
    c_behind_busy = take && !(|open_idle) && (|open_busy);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_pick_count : assert (p_count);
      a_pick_open : assert (p_open);
      a_pick_idle_first : assert (p_idle);
      c_pick_idle_beside_busy : cover (c_idle_beside_busy);
      c_pick_behind_busy : cover (c_behind_busy);
    end
  end
`else
  // verilator coverage_off
  a_pick_count :
  assert property (@(posedge clk) disable iff (!rst_n) p_count)
  else
    $error(
        "azr_det_pick_check: job given to %0d engines (accept %b)",
        $countones($sampled(eng_accept)),
        $sampled(eng_accept)
    );

  a_pick_open :
  assert property (@(posedge clk) disable iff (!rst_n) p_open)
  else
    $error(
        "azr_det_pick_check: job given to an engine that cannot take it (accept %b, open %b)",
        $sampled(eng_accept),
        $sampled(eng_can_accept)
    );

  a_pick_idle_first :
  assert property (@(posedge clk) disable iff (!rst_n) p_idle)
  else
    $error(
        "azr_det_pick_check: job given to a busy engine while an idle one is open (accept %b, idle and open %b)",
        $sampled(eng_accept),
        $sampled(open_idle)
    );
  // verilator coverage_on

  c_pick_idle_beside_busy :
  cover property (@(posedge clk) disable iff (!rst_n) c_idle_beside_busy);

  c_pick_behind_busy :
  cover property (@(posedge clk) disable iff (!rst_n) c_behind_busy);
`endif

endmodule

bind azr_det_dispatch azr_det_pick_check u_pick_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .eng_can_accept(eng_can_accept),
    .eng_idle      (eng_idle),
    .eng_accept    (eng_accept)
);
