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
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    hold,
    // Status-only frames of overrun victims and untracked sectors
    input  logic                    status_push_due,
    input  azr_status_t             status_push_data,
    output logic                    lost,
    output logic                    status_empty,
    // Sector table view
    input  sect_t                   entry           [SETS],
    input  set_mask_t               pending,
    input  set_mask_t               output_mask,
    input  set_mask_t   [ SETS-1:0] older,
    // Overrun victim of a marker
    input  set_mask_t               victim_oh,
    // Entry taken by the hand-off register
    output set_mask_t               handoff_take_oh,
    // Outer decoder
    output logic                    handoff_valid,
    input  logic                    handoff_ready,
    output handoff_t                handoff,
    // Handed-off victim, to the outer decoder and output
    output logic                    abandon_valid,
    output logic        [TAG_W-1:0] abandon_tag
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
  // register is empty, so it is taken in the next clock and an overrun
  // victim found in the register is abandoned at once.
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
          handoff_q.stamps      <= head.stamps;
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
  // Abandon
  // ==========================================================================

  // A victim that has left the table is abandoned in the clock after the
  // marker. One still waiting in the register is abandoned once the outer
  // decoder has taken it, so the abandon never comes ahead of the sector.
  logic             victim_out;
  logic             victim_held;
  logic             abandon_now;
  logic [TAG_W-1:0] victim_tag;
  logic             abandon_wait_q;
  logic             abandon_due_q;
  logic [TAG_W-1:0] abandon_wait_tag_q;
  logic             abandon_valid_q;
  logic [TAG_W-1:0] abandon_tag_q;

  assign victim_out = |(victim_oh & output_mask);
  assign victim_tag = TAG_W'(index_of(sel_mask_t'(victim_oh)));
  assign victim_held = victim_out && handoff_valid_q && !handoff_q.status_only
      && (TAG_W'(handoff_q.tag) == victim_tag) && !handoff_ready;
  assign abandon_now = victim_out && !victim_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_wait_q     <= 1'b0;
      abandon_due_q      <= 1'b0;
      abandon_wait_tag_q <= '0;
      abandon_valid_q    <= 1'b0;
      abandon_tag_q      <= '0;
    end else begin
      abandon_valid_q <= 1'b0;
      if (abandon_now) begin
        abandon_valid_q <= 1'b1;
        abandon_tag_q   <= victim_tag;
      end else if (abandon_due_q) begin
        abandon_valid_q <= 1'b1;
        abandon_tag_q   <= abandon_wait_tag_q;
        abandon_due_q   <= 1'b0;
      end
      if (victim_held) begin
        abandon_wait_q     <= 1'b1;
        abandon_wait_tag_q <= victim_tag;
      end else if (abandon_wait_q && handoff_ready) begin
        abandon_wait_q <= 1'b0;
        abandon_due_q  <= 1'b1;
      end
    end
  end

  assign abandon_valid = abandon_valid_q;
  assign abandon_tag   = abandon_tag_q;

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

  a_victim_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(victim_oh))
  else $error("azr_sched_handoff: two overrun victims at one marker");

  // One victim at most waits in the register, because the register holds
  // one sector and a victim's set goes to a new sector.
  a_abandon_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abandon_wait_q || abandon_due_q) |-> !victim_held && !(abandon_wait_q && abandon_due_q))
  else $error("azr_sched_handoff: second abandon while one waits");

  c_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_valid);

  c_abandon_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) victim_held);

  a_queue_no_push_pop_full :
  assert property (@(posedge clk) disable iff (!rst_n) status_pop |-> !status_empty)
  else $error("azr_sched_handoff: status queue popped while empty");

  a_mask_of_complete_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff.status_only && (handoff.status.reason != RSN_LATENCY)
      && (handoff.status.reason != RSN_BUF_FULL) |-> handoff.seg_mask == '1)
  else $error("azr_sched_handoff: segment mask cut without a stop");
  // verilator coverage_on
`endif

endmodule
