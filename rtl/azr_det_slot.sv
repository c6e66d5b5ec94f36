// ============================================================================
// azr_det_slot.sv : window slot sequencer of one engine
// ============================================================================

module azr_det_slot
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    // Job contexts and window buffer
    input  slot_ctx_t [   CTX-1:0] ctx_info,
    input  logic                   p_valid,
    input  logic                   p_id,
    input  logic      [  RING-1:0] ent_ok,
    input  ring_t                  head,
    // Output words of the writer
    input  logic                   ob_next,
    input  logic                   ob_next_free,
    // Slot decision
    output logic                   decide,
    output logic                   issue,
    output logic                   joined,
    output ring_t                  new_head,
    output logic                   f_valid,
    output logic                   f_id,
    output logic      [ WIN_W-1:0] f_win,
    // Runs of the slot
    output logic                   slot_active,
    output logic      [ IDX_W-1:0] slot_clk,
    output logic                   d_f_valid,
    output ring_t                  d_f_entry,
    output init_e                  d_f_init,
    output logic                   d_f_par,
    output logic                   d_q_valid,
    output ring_t                  d_q_entry,
    output logic                   d_a_valid,
    output ring_t                  d_a_entry,
    output logic                   d_b_valid,
    output ring_t                  d_b_entry,
    output init_e                  d_b_init,
    output logic                   d_b_par,
    output logic                   d_b_buf,
    output bwd_info_t              d_b_info,
    // Output word of the next backward run
    output logic                   alloc_valid,
    output logic                   alloc_ctx,
    output logic      [WORD_W-1:0] alloc_word,
    output logic                   alloc_last
);

  // A slot is 64 clocks. The forward run takes one window, the acquisition
  // unit runs the backward acquisition for that window in the first half
  // and the next job's forward acquisition in the second half, and the
  // backward run takes the window forwarded in the slot before.

  // ==========================================================================
  // Window due for its backward run
  // ==========================================================================

  logic                   bq_valid;
  ring_t                  bq_entry;
  init_e                  bq_init;
  logic                   bq_par;
  logic                   bq_ctx;
  logic      [WORD_W-1:0] bq_word;
  logic                   bq_last;
  bwd_info_t              bq_info;
  logic                   par;
  ring_t                  f_entry;

  // ==========================================================================
  // Readiness of the next slot
  // ==========================================================================

  // A cancelled context is passed over at the next slot boundary. Its
  // forward windows and its pending backward run are not issued.
  // The running job's base and the waiting job's geometry are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_ctx_t              f_ctx;
  slot_ctx_t              p_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   f_live;
  logic                   bq_live;
  logic      [ WIN_W-1:0] f_off;
  logic                   f_last;
  logic                   q_need;
  logic                   f_go;
  logic                   p_ready;
  logic                   join_now;
  logic                   a_go;
  logic                   quick_join;
  logic                   ob_ok;

  assign f_ctx = ctx_info[f_id];
  assign p_ctx = ctx_info[p_id];
  assign f_live = f_valid && f_ctx.live;
  assign bq_live = bq_valid && ctx_info[bq_ctx].live;

  assign decide = !slot_active || (slot_clk == IDX_W'(WIN_LEN - 1));
  assign f_off = f_win + WIN_W'(f_ctx.has_pre);
  assign f_last = (f_win + 1'b1) == f_ctx.windows;
  assign q_need = !f_last || f_ctx.has_post;
  assign f_go = f_live && (f_off < f_ctx.alloc) && ent_ok[f_entry] &&
      (!q_need || (((f_off + 1'b1) < f_ctx.alloc) && ent_ok[ring_inc(
      f_entry
  )]));
  assign p_ready = p_valid && p_ctx.live && (p_ctx.alloc != '0) &&
      (!p_ctx.has_pre || ent_ok[p_ctx.base]);
  assign join_now = p_ready && (!f_live || (f_go && f_last));
  assign a_go = join_now && p_ctx.has_pre;
  assign quick_join = p_ready && !p_ctx.has_pre && !f_live;
  assign ob_ok = !bq_live || ob_next_free;
  assign issue = decide && !quick_join && ob_ok && (bq_live || f_go || join_now);
  assign joined = quick_join || (issue && join_now);

  always_comb begin
    if (bq_live) begin
      new_head = bq_entry;
    end else if (f_go) begin
      new_head = f_entry;
    end else if (a_go) begin
      new_head = p_ctx.base;
    end else begin
      new_head = head;
    end
  end

  assign alloc_valid = issue && bq_live;
  assign alloc_ctx   = bq_ctx;
  assign alloc_word  = bq_word;
  assign alloc_last  = bq_last;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active <= 1'b0;
      slot_clk    <= '0;
      d_f_valid   <= 1'b0;
      d_f_entry   <= '0;
      d_f_init    <= INIT_HOLD;
      d_f_par     <= 1'b0;
      d_q_valid   <= 1'b0;
      d_q_entry   <= '0;
      d_a_valid   <= 1'b0;
      d_a_entry   <= '0;
      d_b_valid   <= 1'b0;
      d_b_entry   <= '0;
      d_b_init    <= INIT_ZERO;
      d_b_par     <= 1'b0;
      d_b_buf     <= 1'b0;
      d_b_info    <= '0;
      bq_valid    <= 1'b0;
      bq_entry    <= '0;
      bq_init     <= INIT_ZERO;
      bq_par      <= 1'b0;
      bq_ctx      <= 1'b0;
      bq_word     <= '0;
      bq_last     <= 1'b0;
      bq_info     <= '0;
      par         <= 1'b0;
      f_valid     <= 1'b0;
      f_id        <= 1'b0;
      f_win       <= '0;
      f_entry     <= '0;
    end else if (flush) begin
      slot_active <= 1'b0;
      slot_clk    <= '0;
      d_f_valid   <= 1'b0;
      d_q_valid   <= 1'b0;
      d_a_valid   <= 1'b0;
      d_b_valid   <= 1'b0;
      bq_valid    <= 1'b0;
      par         <= 1'b0;
      f_valid     <= 1'b0;
    end else begin
      if (slot_active) begin
        slot_clk <= slot_clk + 1'b1;
      end
      if (decide) begin
        slot_active <= issue;
        if (!bq_live) begin
          bq_valid <= 1'b0;
        end
        if (!f_live) begin
          f_valid <= 1'b0;
        end
      end

      if (quick_join) begin
        f_valid <= 1'b1;
        f_id    <= p_id;
        f_win   <= '0;
        f_entry <= p_ctx.base;
      end

      if (issue) begin
        slot_clk  <= '0;
        d_f_valid <= f_go;
        d_f_entry <= f_entry;
        d_f_par   <= par;
        if (f_win == '0) begin
          d_f_init <= f_ctx.has_pre ? INIT_ACQ : INIT_ZERO;
        end else begin
          d_f_init <= INIT_HOLD;
        end
        d_q_valid <= f_go && q_need;
        d_q_entry <= ring_inc(f_entry);
        d_a_valid <= a_go;
        d_a_entry <= p_ctx.base;
        d_b_valid <= bq_live;
        d_b_entry <= bq_entry;
        d_b_init  <= bq_init;
        d_b_par   <= bq_par;
        d_b_buf   <= ob_next;
        d_b_info  <= bq_info;

        bq_valid  <= f_go;
        bq_entry  <= f_entry;
        bq_init   <= q_need ? INIT_ACQ : INIT_ZERO;
        bq_par    <= par;
        bq_ctx    <= f_id;
        bq_word   <= f_ctx.first_word + WORD_W'(f_win);
        bq_last   <= f_last;
        bq_info   <= '{ctx: f_id, win0: f_win == '0, pre: f_ctx.has_pre};

        if (f_go) begin
          par <= !par;
        end

        if (f_go && !f_last) begin
          f_win   <= f_win + 1'b1;
          f_entry <= ring_inc(f_entry);
        end else if (join_now) begin
          f_valid <= 1'b1;
          f_id    <= p_id;
          f_win   <= '0;
          f_entry <= p_ctx.has_pre ? ring_inc(p_ctx.base) : p_ctx.base;
        end else if (f_go) begin
          f_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  a_issue_at_decide :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> decide)
  else $error("azr_det_slot: slot issued inside a slot");

  a_live_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> (!f_go || f_ctx.live) && (!bq_live || ctx_info[bq_ctx].live))
  else $error("azr_det_slot: run issued for a cancelled job");

  a_ring_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(f_entry) < RING) && (int'(bq_entry) < RING) && (int'(d_f_entry) < RING)
    && (int'(d_q_entry) < RING) && (int'(d_a_entry) < RING) && (int'(d_b_entry) < RING))
  else $error("azr_det_slot: window buffer entry beyond the ring");

  a_slot_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_active && !decide && !flush |=> slot_active && (slot_clk == $past(
      slot_clk
  ) + 1'b1))
  else $error("azr_det_slot: slot cut short");
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
