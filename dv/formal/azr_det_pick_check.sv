// ============================================================================
// azr_det_pick_check.sv : engine choice of the detector dispatch
// ============================================================================

// Which of several open engines takes a job is left free and not checked.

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

  localparam int WARM_CLOCKS = 64;
  localparam int WARM_W = $clog2(WARM_CLOCKS + 1);

  // Clocks since reset, held at the warm-up length
  logic [WARM_W-1:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
    end else if (warm_q != WARM_W'(WARM_CLOCKS)) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  // Rule
  logic         take;
  logic [E-1:0] open_idle;
  logic [E-1:0] open_busy;
  logic         p_ready;
  logic         p_count;
  logic         p_open;
  logic         p_idle;
  logic         c_idle_beside_busy;
  logic         c_behind_busy;

  always_comb begin
    take      = job_valid && job_ready;
    open_idle = eng_can_accept & eng_idle;
    open_busy = eng_can_accept & ~eng_idle;
    // Jobs are held off during the warm-up and taken whenever an engine is open after it
    p_ready   = (warm_q == WARM_W'(WARM_CLOCKS)) ? (job_ready == (|eng_can_accept)) : !job_ready;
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
  // The proof starts in reset, so that the warm-up counts agree
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      a_pick_ready : assert (p_ready);
      a_pick_count : assert (p_count);
      a_pick_open : assert (p_open);
      a_pick_idle_first : assert (p_idle);
    end
  end
`else
  // verilator coverage_off
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) p_ready)
  else
    $error(
        "azr_det_pick_check: job_ready %0b with open engines %b, %0d clocks after reset",
        $sampled(job_ready),
        $sampled(eng_can_accept),
        $sampled(warm_q)
    );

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
