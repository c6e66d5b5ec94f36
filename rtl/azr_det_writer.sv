// ============================================================================
// azr_det_writer.sv : engine output words, writes and tap gradient sums
// ============================================================================

module azr_det_writer
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter type job_t      = azr_job_t,
    parameter type job_done_t = azr_job_done_t,
    parameter type led_wr_t   = azr_led_wr_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  tgt_vec_t                   tgt,
    input  logic                       flush,
    input  logic                       quiet,
    input  logic                       idle,
    input  logic                       restart,
    // Output word of the next backward run
    input  logic                       alloc_valid,
    input  logic                       alloc_ctx,
    input  logic        [  WORD_W-1:0] alloc_word,
    input  logic                       alloc_last,
    output logic                       next_buf,
    output logic                       next_free,
    // Job contexts
    input  logic                       accept,
    input  logic                       accept_id,
    input  logic        [         1:0] ctx_killed,
    input  job_t        [         1:0] ctx_job,
    // Extrinsic values
    input  logic                       le_valid,
    input  logic signed [LE_DET_W-1:0] le,
    input  le_side_t                   le_side,
    // Writes
    output logic                       wr_req,
    output led_wr_t                    wr,
    output logic                       wr_last,
    output job_done_t                  wr_done,
    input  logic                       wr_grant,
    output logic                       release_valid,
    output logic                       release_ctx,
    output logic                       release_last
);

  localparam int CLK_W = 16;
  localparam int ORIGIN_FIRST = FIR_TAPS - 1;  // first position with a gradient term
  localparam int DELTA_W = 3;

  typedef logic signed [GRAD_JOB_W-1:0] grad_job_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // ==========================================================================
  // Output words
  // ==========================================================================

  typedef enum logic [1:0] {
    OB_FREE = 2'd0,
    OB_FILL = 2'd1,
    OB_FULL = 2'd2
  } ob_state_e;

  ob_state_e                              ob_state    [2];
  logic      [         1:0]               ob_dead;
  logic      [         1:0]               ob_dead_now;
  logic                                   ob_ctx      [2];
  logic      [  WORD_W-1:0]               ob_word     [2];
  logic                                   ob_last     [2];
  logic      [WORD_POS-1:0][LE_DET_W-1:0] ob_data     [2];
  logic                                   ob_next;
  logic                                   ob_wr;
  logic                                   ob_drop;
  logic                                   ob_release;
  logic      [   CLK_W-1:0]               busy_clocks;
  logic                                   le_take;

  // The charge of a job counts the clocks from the last word of the job
  // before, or from the drop of a cancelled job that ran ahead of it. The
  // last word of a cancelled job that is discarded ends no charge.
  //
  // Values still in the pipeline when the engine was flushed are dropped.
  // A word of a cancelled job keeps its mark after the job has left its
  // context, because the context can then hold a new job.
  assign le_take   = le_valid && !quiet;
  assign next_buf  = ob_next;
  assign next_free = (ob_state[ob_next] == OB_FREE);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ob_dead_now[b] = ob_dead[b] || ctx_killed[ob_ctx[b]];
    end
  end

  assign ob_drop       = (ob_state[ob_wr] == OB_FULL) && ob_dead_now[ob_wr];
  assign wr_req        = (ob_state[ob_wr] == OB_FULL) && !ob_dead_now[ob_wr];
  assign ob_release    = ob_drop || (wr_req && wr_grant);

  assign release_valid = wr_req && wr_grant;
  assign release_ctx   = ob_ctx[ob_wr];
  assign release_last  = ob_last[ob_wr];

  always_ff @(posedge clk) begin
    if (le_take) begin
      ob_data[le_side.buf_id][le_side.index] <= le;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        ob_state[b] <= OB_FREE;
        ob_ctx[b]   <= 1'b0;
        ob_word[b]  <= '0;
        ob_last[b]  <= 1'b0;
      end
      ob_dead     <= '0;
      ob_next     <= 1'b0;
      ob_wr       <= 1'b0;
      busy_clocks <= '0;
    end else if (flush) begin
      for (int b = 0; b < 2; b++) begin
        ob_state[b] <= OB_FREE;
      end
      ob_next     <= 1'b0;
      ob_wr       <= 1'b0;
      busy_clocks <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ob_state[b] != OB_FREE) begin
          ob_dead[b] <= ob_dead_now[b];
        end
      end
      if (alloc_valid) begin
        ob_dead[ob_next]  <= ctx_killed[alloc_ctx];
        ob_state[ob_next] <= OB_FILL;
        ob_ctx[ob_next]   <= alloc_ctx;
        ob_word[ob_next]  <= alloc_word;
        ob_last[ob_next]  <= alloc_last;
        ob_next           <= !ob_next;
      end
      if (le_take && (le_side.index == '0)) begin
        ob_state[le_side.buf_id] <= OB_FULL;
      end
      if (ob_release) begin
        ob_state[ob_wr] <= OB_FREE;
        ob_wr           <= !ob_wr;
      end

      if ((wr_req && wr_grant && ob_last[ob_wr]) || restart) begin
        busy_clocks <= '0;
      end else if (!idle && (busy_clocks != '1)) begin
        busy_clocks <= busy_clocks + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Gradient terms
  // ==========================================================================

  function automatic tgt_t widen_y(input logic [EQ_W-1:0] y);
    return {{(TGT_W - EQ_W) {y[EQ_W-1]}}, y};
  endfunction

  // One term: e_k < 0 against the target of three decisions, and the taps
  // whose raw sign agrees with it count +1, the others -1.
  typedef struct packed {
    logic                valid;
    logic [FIR_TAPS-1:0] up;
  } term_t;

  function automatic term_t grad_term(input logic signed [EQ_W-1:0] y, input grad_pos_t grad,
                                      input logic [2:0] d, input tgt_vec_t target,
                                      input logic valid);
    term_t t;
    logic  neg;
    neg     = $signed(widen_y(y)) < $signed(target[d]);
    t.valid = valid && !(|grad.erased);
    for (int i = 0; i < FIR_TAPS; i++) begin
      t.up[i] = (neg == grad.sign[i]);
    end
    return t;
  endfunction

  function automatic delta_t term_delta(input logic valid, input logic up);
    if (!valid) begin
      return '0;
    end
    return up ? delta_t'(1) : delta_t'(-1);
  endfunction

  // Positions m + 1 and m + 2 of the run, m being the position now out
  typedef struct packed {
    logic                   d;
    logic signed [EQ_W-1:0] y;
    grad_pos_t              grad;
  } hist_t;

  hist_t       cur;
  hist_t       hist1_q;
  hist_t       hist2_q;
  logic  [1:0] top_q;  // decisions at window positions 63 and 62, {63, 62}
  logic  [1:0] prev_top_q;  // the same of the window before
  logic        win_first;
  logic        win_origin;
  logic        win_end;
  logic        in_ctx;

  assign cur        = '{d: le[LE_DET_W-1], y: le_side.y, grad: le_side.grad};
  assign win_first  = le_side.info.win0;
  assign win_origin = le_side.info.win0 && !le_side.info.pre;
  assign win_end    = (le_side.index == '0);
  assign in_ctx     = le_side.info.ctx;

  term_t term_main;
  term_t term_one;
  term_t term_zero;

  always_comb begin
    logic main_ok;
    main_ok = (le_side.index <= IDX_W'(WIN_LEN - 3))
        && (!win_origin || (le_side.index >= IDX_W'(ORIGIN_FIRST - 2)));
    term_main =
        grad_term(hist2_q.y, hist2_q.grad, {hist2_q.d, hist1_q.d, cur.d}, tgt, le_take && main_ok);
    term_one = grad_term(
      hist1_q.y,
      hist1_q.grad,
      {
        hist1_q.d, cur.d, prev_top_q[1]
      },
      tgt,
      le_take && win_end && !win_first
    );
    term_zero =
        grad_term(cur.y, cur.grad, {cur.d, prev_top_q}, tgt, le_take && win_end && !win_first);
  end

  // Segment head, kept for the combination with the segment before
  azr_grad_head_t head_now;

  always_comb begin
    head_now = '0;
    for (int i = 0; i < FIR_TAPS; i++) begin
      head_now.sign[FIR_TAPS-1-i] = cur.grad.sign[i];
    end
    head_now.sign[FIR_TAPS] = hist1_q.grad.sign[0];
    head_now.erased = {
      hist1_q.grad.erased[0], cur.grad.erased[0], cur.grad.erased[1], cur.grad.erased[2]
    };
    for (int c = 0; c < 4; c++) begin
      head_now.err_neg0[c] = $signed(widen_y(cur.y)) < $signed(tgt[{cur.d, 2'(c)}]);
    end
    for (int c = 0; c < 2; c++) begin
      head_now.err_neg1[c] = $signed(widen_y(hist1_q.y)) < $signed(tgt[{hist1_q.d, cur.d, 1'(c)}]);
    end
  end

  // ==========================================================================
  // Gradient sums per context
  // ==========================================================================

  grad_job_t      [FIR_TAPS-1:0] grad_q[2];
  azr_grad_head_t                head_q[2];
  logic           [         1:0] tail_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_q    <= '0;
      hist2_q    <= '0;
      top_q      <= '0;
      prev_top_q <= '0;
      for (int c = 0; c < 2; c++) begin
        grad_q[c] <= '0;
        head_q[c] <= '0;
        tail_q[c] <= '0;
      end
    end else begin
      if (le_take) begin
        hist1_q <= cur;
        hist2_q <= hist1_q;
        if (le_side.index == IDX_W'(WIN_LEN - 1)) begin
          top_q[1] <= cur.d;
        end
        if (le_side.index == IDX_W'(WIN_LEN - 2)) begin
          top_q[0] <= cur.d;
        end
        if (win_end) begin
          prev_top_q <= top_q;
        end
        if (win_end && !ob_dead_now[le_side.buf_id]) begin
          tail_q[in_ctx] <= top_q;
          if (win_first && le_side.info.pre) begin
            head_q[in_ctx] <= head_now;
          end
        end
        for (int i = 0; i < FIR_TAPS; i++) begin
          delta_t delta;
          delta = term_delta(term_main.valid, term_main.up[i]) + term_delta(
              term_one.valid, term_one.up[i]) + term_delta(term_zero.valid, term_zero.up[i]);
          if (!ob_dead_now[le_side.buf_id]) begin
            grad_q[in_ctx][i] <= grad_q[in_ctx][i] + {{(GRAD_JOB_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
          end
        end
      end
      if (accept) begin
        grad_q[accept_id] <= '0;
        head_q[accept_id] <= '0;
        tail_q[accept_id] <= '0;
      end
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================

  // The sample array of the job is not needed for its writes.
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job            = ctx_job[ob_ctx[ob_wr]];
    wr             = '0;
    wr_done        = '0;
    wr.addr.sel    = job.tag;
    wr.addr.col    = COL_W'(ob_word[ob_wr] >> 2);
    wr.addr.sb     = ob_word[ob_wr][SB_W-1:0];
    wr.data        = ob_data[ob_wr];
    wr_last        = ob_last[ob_wr];
    wr_done.tag    = job.tag;
    wr_done.seg    = job.seg;
    wr_done.clocks = (busy_clocks == '1) ? busy_clocks : busy_clocks + 1'b1;
    wr_done.first  = job.first;
    wr_done.grad   = grad_q[ob_ctx[ob_wr]];
    wr_done.head   = head_q[ob_ctx[ob_wr]];
    wr_done.tail_d = tail_q[ob_ctx[ob_wr]];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_fill_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_take |-> (ob_state[le_side.buf_id] == OB_FILL))
  else $error("azr_det_writer: extrinsic into an idle output word");

  a_no_killed_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> !ctx_killed[ob_ctx[ob_wr]])
  else $error("azr_det_writer: write of a cancelled job");

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req && !wr_grant && !flush |=> $stable(
      wr
  ) || !wr_req)
  else $error("azr_det_writer: write payload changed while waiting");

  // A segment has at most 1,216 terms, so the sums never wrap.
  for (genvar c = 0; c < 2; c++) begin : g_grad_range
    for (genvar i = 0; i < FIR_TAPS; i++) begin : g_tap
      a_grad_range :
      assert property (@(posedge clk) disable iff (!rst_n) ($signed(
          grad_q[c][i]
      ) <= $signed(
          grad_job_t'(SEG_LONG)
      )) && ($signed(
          grad_q[c][i]
      ) >= -$signed(
          grad_job_t'(SEG_LONG)
      )))
      else $error("azr_det_writer: segment gradient out of range");
    end
  end

  logic [IDX_W-1:0] last_index;

  always_ff @(posedge clk) begin
    if (le_take) begin
      last_index <= le_side.index;
    end
  end

  a_run_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_take && (le_side.index != IDX_W'(WIN_LEN - 1)) |-> last_index == le_side.index + 1'b1)
  else $error("azr_det_writer: backward run positions out of order");
  // verilator coverage_on
`endif

endmodule
