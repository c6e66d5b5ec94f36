// ============================================================================
// azr_output_llr.sv : LLR frame queue, reads and beats
// ============================================================================

module azr_output_llr
  import azr_pkg::*;
  import azr_output_pkg::*;
#(
    parameter type set_addr_t = azr_set_addr_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       job_push,
    input  llr_job_t                   job,
    output logic                       led_rd_valid,
    input  logic                       led_rd_ready,
    output set_addr_t                  led_rd,
    input  logic                       led_rsp_valid,
    input  logic      [LED_WORD_W-1:0] led_rsp_data,
    output logic                       lel_rd_valid,
    input  logic                       lel_rd_ready,
    output set_addr_t                  lel_rd,
    input  logic                       lel_rsp_valid,
    input  logic      [LEL_WORD_W-1:0] lel_rsp_data,
    output logic                       beat_offer,
    input  logic                       beat_ready,
    output logic                       beat_valid,
    output beat_t                      beat,
    output logic                       busy
);

  localparam int WORD_W = COL_W + SB_W;
  localparam int INFO_WORDS = INFO_COLS * SUBBANKS;

  localparam logic [WORD_W-1:0] WORD_LAST = WORD_W'(INFO_WORDS - 1);
  localparam logic [RSP_CNT_W-1:0] RSP_FULL = RSP_CNT_W'(RSP_DEPTH);

  typedef logic [LED_WORD_W-1:0] led_word_t;
  typedef logic [LEL_WORD_W-1:0] lel_word_t;

  // ==========================================================================
  // Job and descriptor queues
  // ==========================================================================

  // One job per result set at most, so the job queue never overflows.
  logic        job_pop;
  llr_job_t    job_head;
  logic        job_empty;
  logic        job_full;
  logic        select;
  logic        iss_active_q;
  frame_desc_t desc_push_data;
  logic        desc_pop;
  frame_desc_t desc;
  logic        desc_empty;
  logic        desc_full;

  azr_fifo #(
      .T    (llr_job_t),
      .DEPTH(RESULT_SETS)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job),
      .pop      (job_pop),
      .head     (job_head),
      .empty    (job_empty),
      .full     (job_full)
  );

  assign select  = !iss_active_q && !desc_full && !job_empty;
  assign job_pop = select;

  always_comb begin
    desc_push_data             = '0;
    desc_push_data.kind        = FRM_LLR;
    desc_push_data.status.seq  = job_head.seq;
    desc_push_data.tag         = job_head.tag;
    desc_push_data.free_at_end = 1'b1;
    desc_push_data.no_ldpc     = job_head.no_ldpc;
  end

  azr_fifo #(
      .T    (frame_desc_t),
      .DEPTH(2)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (select),
      .push_data(desc_push_data),
      .pop      (desc_pop),
      .head     (desc),
      .empty    (desc_empty),
      .full     (desc_full)
  );

  // ==========================================================================
  // Read issue
  // ==========================================================================

  // Each response FIFO has a credit count of reads in flight plus words
  // held, because responses cannot be stalled.
  logic [SET_SEL_W-1:0] iss_tag_q;
  logic [   WORD_W-1:0] led_word_q;
  logic                 led_left_q;
  logic [   WORD_W-1:0] lel_word_q;
  logic                 lel_left_q;
  logic [RSP_CNT_W-1:0] led_used_q;
  logic [RSP_CNT_W-1:0] lel_used_q;
  logic                 led_take;
  logic                 lel_take;
  logic                 led_left_d;
  logic                 lel_left_d;
  logic                 llr_pop;

  assign led_rd_valid = led_left_q && (led_used_q != RSP_FULL);
  assign lel_rd_valid = lel_left_q && (lel_used_q != RSP_FULL);
  assign led_rd.sel   = iss_tag_q;
  assign led_rd.col   = led_word_q[WORD_W-1:SB_W];
  assign led_rd.sb    = led_word_q[SB_W-1:0];
  assign lel_rd.sel   = iss_tag_q;
  assign lel_rd.col   = lel_word_q[WORD_W-1:SB_W];
  assign lel_rd.sb    = lel_word_q[SB_W-1:0];
  assign led_take     = led_rd_valid && led_rd_ready;
  assign lel_take     = lel_rd_valid && lel_rd_ready;
  assign led_left_d   = led_left_q && !(led_take && (led_word_q == WORD_LAST));
  assign lel_left_d   = lel_left_q && !(lel_take && (lel_word_q == WORD_LAST));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active_q <= 1'b0;
      iss_tag_q    <= '0;
      led_word_q   <= '0;
      led_left_q   <= 1'b0;
      lel_word_q   <= '0;
      lel_left_q   <= 1'b0;
    end else if (select) begin
      iss_active_q <= 1'b1;
      iss_tag_q    <= job_head.tag;
      led_word_q   <= '0;
      led_left_q   <= 1'b1;
      lel_word_q   <= '0;
      lel_left_q   <= 1'b1;
    end else begin
      iss_active_q <= led_left_d || lel_left_d;
      led_left_q   <= led_left_d;
      lel_left_q   <= lel_left_d;
      if (led_take) begin
        led_word_q <= led_word_q + 1'b1;
      end
      if (lel_take) begin
        lel_word_q <= lel_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_used_q <= '0;
      lel_used_q <= '0;
    end else begin
      led_used_q <= led_used_q + RSP_CNT_W'(led_take) - RSP_CNT_W'(llr_pop);
      lel_used_q <= lel_used_q + RSP_CNT_W'(lel_take) - RSP_CNT_W'(llr_pop);
    end
  end

  // ==========================================================================
  // Response FIFOs
  // ==========================================================================

  led_word_t led_head;
  lel_word_t lel_head;
  logic      led_empty;
  logic      lel_empty;

  // Read credits bound the response FIFOs, so their full flags stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  azr_fifo #(
      .T    (led_word_t),
      .DEPTH(RSP_DEPTH)
  ) u_led_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (led_rsp_valid),
      .push_data(led_rsp_data),
      .pop      (llr_pop),
      .head     (led_head),
      .empty    (led_empty),
      .full     ()
  );

  azr_fifo #(
      .T    (lel_word_t),
      .DEPTH(RSP_DEPTH)
  ) u_lel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lel_rsp_valid),
      .push_data(lel_rsp_data),
      .pop      (llr_pop),
      .head     (lel_head),
      .empty    (lel_empty),
      .full     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Beats
  // ==========================================================================

  // The data-area inputs of the beat maker serve sector frames only.
  /* verilator lint_off PINCONNECTEMPTY */
  azr_output_beat u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(!desc_empty),
      .desc_pop  (desc_pop),
      .desc      (desc),
      .dat_valid (1'b0),
      .dat_pop   (),
      .dat_head  ('0),
      .llr_valid (!led_empty && !lel_empty),
      .llr_pop   (llr_pop),
      .led_head  (led_head),
      .lel_head  (lel_head),
      .at_header (),
      .beat_offer(beat_offer),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat      (beat)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign busy = !job_empty || iss_active_q || !desc_empty || (led_used_q != '0)
      || (lel_used_q != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_job_queue :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !job_full)
  else $error("azr_output_llr: LLR job queue overflow");

  a_led_credit :
  assert property (@(posedge clk) disable iff (!rst_n) led_used_q <= RSP_FULL)
  else $error("azr_output_llr: Le_det reads beyond the response FIFO");

  a_lel_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lel_used_q <= RSP_FULL)
  else $error("azr_output_llr: Le_ldpc reads beyond the response FIFO");

  a_desc_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_empty |-> desc.kind == FRM_LLR)
  else $error("azr_output_llr: descriptor of a sector frame in the LLR path");

  a_led_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      led_rd_valid && !led_rd_ready |=> led_rd_valid && $stable(
      led_rd
  ))
  else $error("azr_output_llr: Le_det read changed while waiting");

  a_lel_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lel_rd_valid && !lel_rd_ready |=> lel_rd_valid && $stable(
      lel_rd
  ))
  else $error("azr_output_llr: Le_ldpc read changed while waiting");
  // verilator coverage_on
`endif

endmodule
