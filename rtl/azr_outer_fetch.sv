// ============================================================================
// azr_outer_fetch.sv : paired narrow reads of Le_det and Le_ldpc
// ============================================================================

module azr_outer_fetch
  import azr_pkg::*;
#(
    parameter type side_t     = logic,
    parameter type set_addr_t = azr_set_addr_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    output logic                       idle,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  set_addr_t                  req,
    input  side_t                      req_side,
    output logic                       rsp_valid,
    input  logic                       rsp_ready,
    output logic      [LED_WORD_W-1:0] rsp_led,
    output logic      [LEL_WORD_W-1:0] rsp_lel,
    output side_t                      rsp_side,
    output logic                       led_rd_valid,
    input  logic                       led_rd_ready,
    output set_addr_t                  led_rd,
    input  logic                       led_rsp_valid,
    input  logic      [LED_WORD_W-1:0] led_rsp_data,
    output logic                       lel_rd_valid,
    input  logic                       lel_rd_ready,
    output set_addr_t                  lel_rd,
    input  logic                       lel_rsp_valid,
    input  logic      [LEL_WORD_W-1:0] lel_rsp_data
);

  // Responses cannot stall, so each array has a credit count of reads in
  // flight plus words held, and a request is taken once both reads are out.
  localparam int DEPTH = 4;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(DEPTH);

  typedef logic [LED_WORD_W-1:0] led_word_t;
  typedef logic [LEL_WORD_W-1:0] lel_word_t;

  logic             led_sent_q;
  logic             lel_sent_q;
  logic [CNT_W-1:0] led_used_q;
  logic [CNT_W-1:0] lel_used_q;
  logic             led_fire;
  logic             lel_fire;
  logic             take;
  logic             pop;
  logic             drain_q;
  logic             side_empty;
  logic             led_pop;
  logic             lel_pop;
  logic             side_pop;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // A flush withdraws the request and drops every word read for it, also
  // the half of a pair whose other read never went out.
  assign led_rd_valid = req_valid && !drain_q && !led_sent_q && (led_used_q != FULL);
  assign lel_rd_valid = req_valid && !drain_q && !lel_sent_q && (lel_used_q != FULL);
  assign led_rd = req;
  assign lel_rd = req;
  assign led_fire = led_rd_valid && led_rd_ready;
  assign lel_fire = lel_rd_valid && lel_rd_ready;
  assign take = req_valid && !drain_q && (led_sent_q || led_fire) && (lel_sent_q || lel_fire);
  assign req_ready = take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_sent_q <= 1'b0;
      lel_sent_q <= 1'b0;
      led_used_q <= '0;
      lel_used_q <= '0;
      drain_q    <= 1'b0;
    end else begin
      led_sent_q <= !flush && !take && (led_sent_q || led_fire);
      lel_sent_q <= !flush && !take && (lel_sent_q || lel_fire);
      led_used_q <= led_used_q + CNT_W'(led_fire) - CNT_W'(led_pop);
      lel_used_q <= lel_used_q + CNT_W'(lel_fire) - CNT_W'(lel_pop);
      if (flush) begin
        drain_q <= 1'b1;
      end else if (drain_q && (led_used_q == '0) && (lel_used_q == '0) && side_empty) begin
        drain_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Response queues
  // ==========================================================================

  logic led_empty;
  logic lel_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  azr_fifo #(
      .T    (side_t),
      .DEPTH(DEPTH)
  ) u_side_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (take),
      .push_data(req_side),
      .pop      (side_pop),
      .head     (rsp_side),
      .empty    (side_empty),
      .full     ()
  );

  azr_fifo #(
      .T    (led_word_t),
      .DEPTH(DEPTH)
  ) u_led_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (led_rsp_valid),
      .push_data(led_rsp_data),
      .pop      (led_pop),
      .head     (rsp_led),
      .empty    (led_empty),
      .full     ()
  );

  azr_fifo #(
      .T    (lel_word_t),
      .DEPTH(DEPTH)
  ) u_lel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lel_rsp_valid),
      .push_data(lel_rsp_data),
      .pop      (lel_pop),
      .head     (rsp_lel),
      .empty    (lel_empty),
      .full     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_valid = !drain_q && !led_empty && !lel_empty;
  assign pop = rsp_valid && rsp_ready;
  assign led_pop = drain_q ? !led_empty : pop;
  assign lel_pop = drain_q ? !lel_empty : pop;
  assign side_pop = drain_q ? !side_empty : pop;
  assign idle = !drain_q && !led_sent_q && !lel_sent_q && (led_used_q == '0) && (lel_used_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !flush && !drain_q |=> req_valid && $stable(
      req
  ) && $stable(
      req_side
  ))
  else $error("azr_outer_fetch: request changed while waiting");

  a_led_credit :
  assert property (@(posedge clk) disable iff (!rst_n) led_used_q <= FULL)
  else $error("azr_outer_fetch: Le_det reads beyond the queue");

  a_lel_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lel_used_q <= FULL)
  else $error("azr_outer_fetch: Le_ldpc reads beyond the queue");

  a_flush_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) drain_q |-> !led_rd_valid && !lel_rd_valid)
  else $error("azr_outer_fetch: read issued while flushing");

  a_side_present :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !side_empty)
  else $error("azr_outer_fetch: response without its request");
  // verilator coverage_on
`endif

endmodule
