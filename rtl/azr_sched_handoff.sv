// ============================================================================
// azr_sched_handoff.sv : status queue and in-order hand-off
// ============================================================================

module azr_sched_handoff
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  type handoff_t = azr_handoff_t,
    parameter  int  SETS      = RESULT_SETS,
    localparam int  TAG_W     = $clog2(SETS),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   hold,
    // Status-only frames of overrun victims and untracked sectors
    input  logic                   status_push_due,
    input  azr_status_t            status_push_data,
    output logic                   lost,
    output logic                   status_empty,
    // Sector table view
    input  sect_t                  entry           [SETS],
    input  set_mask_t              pending,
    input  set_mask_t   [SETS-1:0] older,
    // Entry taken by the hand-off register
    output set_mask_t              handoff_take_oh,
    // Outer decoder
    output logic                   handoff_valid,
    input  logic                   handoff_ready,
    output handoff_t               handoff
);

  // ==========================================================================
  // Selection
  // ==========================================================================

  // Age order widened to the tag range
  sel_age_t age;

  always_comb begin
    age = '0;
    for (int i = 0; i < SETS; i++) begin
      age[i] = sel_mask_t'(older[i]);
    end
  end

  localparam int STATUS_QUEUE = 16;

  // ==========================================================================
  // Status queue
  // ==========================================================================

  logic        status_push;
  logic        status_pop;
  azr_status_t status_head;
  logic        status_full;

  assign status_push = status_push_due && !status_full;
  assign lost        = status_push_due && status_full;

  azr_fifo #(
      .T    (azr_status_t),
      .DEPTH(STATUS_QUEUE)
  ) u_status_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (status_push),
      .push_data(status_push_data),
      .pop      (status_pop),
      .head     (status_head),
      .empty    (status_empty),
      .full     (status_full)
  );

  // ==========================================================================
  // Head of the sequence
  // ==========================================================================

  set_mask_t head_oh;
  sect_t     head;
  logic      head_any;
  logic      queue_first;
  logic      entry_ready;
  logic      handoff_load;
  logic      handoff_valid_q;
  handoff_t  handoff_q;

  assign head_oh  = set_mask_t'(oldest_of(sel_mask_t'(pending), age));
  assign head_any = |pending;

  always_comb begin
    head = '0;
    for (int i = 0; i < SETS; i++) begin
      if (head_oh[i]) begin
        head = head | entry[i];
      end
    end
  end

  // A sector is loaded only while the outer decoder is ready and the
  // register is empty, so it is taken in the next clock. A sector left
  // waiting in the register would count as started while the outer decoder
  // had not yet taken it, and could not be chosen as an overrun victim.
  assign queue_first = !status_empty && (!head_any || seq_before(status_head.seq, head.seq));
  assign entry_ready = head_any && (head.state == SECT_RETIRED);
  assign handoff_load = !handoff_valid_q && handoff_ready && !hold && (queue_first || entry_ready);
  assign status_pop = handoff_load && queue_first;
  assign handoff_take_oh = (handoff_load && !queue_first) ? head_oh : '0;

  // ==========================================================================
  // Hand-off register
  // ==========================================================================

  logic [TAG_W-1:0] head_tag;

  assign head_tag = TAG_W'(index_of(sel_mask_t'(head_oh)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_valid_q <= 1'b0;
      handoff_q       <= '0;
    end else begin
      if (handoff_load) begin
        handoff_valid_q <= 1'b1;
        if (queue_first) begin
          handoff_q.status      <= status_head;
          handoff_q.stamps      <= '0;
          handoff_q.seg_mask    <= '1;
          handoff_q.end_pass    <= 1'b0;
          handoff_q.tag         <= '0;
          handoff_q.status_only <= 1'b1;
          handoff_q.converged   <= 1'b0;
        end else begin
          handoff_q.status      <= entry_status(head, head.reason);
          handoff_q.stamps      <= '0;
          handoff_q.seg_mask    <= head.seg_mask;
          handoff_q.end_pass    <= head.ran;
          handoff_q.tag         <= ($bits(handoff_q.tag))'(head_tag);
          handoff_q.status_only <= head.truncated;
          handoff_q.converged   <= head.converged;
        end
      end else if (handoff_ready) begin
        handoff_valid_q <= 1'b0;
      end
    end
  end

  assign handoff_valid = handoff_valid_q;
  assign handoff       = handoff_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_oh))
  else $error("azr_sched_handoff: two heads of the sequence");

  a_handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff
  ))
  else $error("azr_sched_handoff: hand-off changed while waiting");

  // The outer decoder keeps ready high until it takes a hand-off.
  a_handoff_taken :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_valid |-> handoff_ready)
  else $error("azr_sched_handoff: hand-off not taken in the clock after its load");

  a_queue_no_push_pop_full :
  assert property (@(posedge clk) disable iff (!rst_n) status_pop |-> !status_empty)
  else $error("azr_sched_handoff: status queue popped while empty");

  a_mask_of_complete_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff.status_only && handoff.status.reason != RSN_LATENCY
      |-> handoff.seg_mask == '1)
  else $error("azr_sched_handoff: segment mask cut without a stop");
  // verilator coverage_on
`endif

endmodule
