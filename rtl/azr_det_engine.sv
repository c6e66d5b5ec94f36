// ============================================================================
// azr_det_engine.sv : sliding-window max-log-MAP engine for segment jobs
// ============================================================================

module azr_det_engine
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  azr_np_t       [  PATTERNS-1:0] np,
    input  ideal_vec_t                     ideal,
    input  tgt_vec_t                       tgt,
    // Jobs
    output logic                           can_accept,
    output logic                           idle,
    input  logic                           accept,
    input  azr_job_t                       job,
    input  logic                           cancel_valid,
    input  logic          [ SET_SEL_W-1:0] cancel_tag,
    // Sample reads
    output logic                           smp_req,
    output azr_smp_addr_t                  smp_addr,
    output logic          [    RING_W-1:0] smp_entry,
    input  logic                           smp_grant,
    input  logic                           smp_rsp_valid,
    input  logic          [    RING_W-1:0] smp_rsp_entry,
    input  logic          [SMP_WORD_W-1:0] smp_rsp_data,
    // A priori reads
    output logic                           lel_req,
    output azr_set_addr_t                  lel_addr,
    output logic          [    RING_W-1:0] lel_entry,
    input  logic                           lel_grant,
    input  logic                           lel_rsp_valid,
    input  logic          [    RING_W-1:0] lel_rsp_entry,
    input  logic          [LEL_WORD_W-1:0] lel_rsp_data,
    // Extrinsic writes
    output logic                           wr_req,
    output azr_led_wr_t                    wr,
    output logic                           wr_last,
    output azr_job_done_t                  wr_done,
    input  logic                           wr_grant
);

  localparam int ALLOC_W = WIN_W;
  localparam int QUIET = 16;  // clocks from a flush to the end of its pipeline
  localparam int QUIET_W = $clog2(QUIET + 1);
  localparam int READS_W = RING_W + 2;

  typedef logic [RING_W-1:0] ring_t;

  function automatic ring_t ring_inc(input ring_t r);
    return (r == ring_t'(RING - 1)) ? '0 : r + 1'b1;
  endfunction

  // ==========================================================================
  // Job contexts
  // ==========================================================================

  typedef struct packed {
    logic               valid;
    logic               killed;
    logic               load_started;
    azr_job_t           job;
    logic [WORD_W-1:0]  first_word;    // word of the segment start
    logic [WIN_W-1:0]   windows;
    logic               has_pre;
    logic               has_post;
    logic [WORD_W-1:0]  load_word;     // first word to load
    logic [ALLOC_W-1:0] load_words;
    ring_t              base;
    logic [ALLOC_W-1:0] alloc;
  } ctx_t;

  ctx_t              ctx       [CTX];

  logic              f_valid;
  logic              f_id;
  logic  [WIN_W-1:0] f_win;
  ring_t             f_entry;
  logic              p_valid;
  logic              p_id;

  logic              free_id;
  logic              have_free;
  logic              flush;
  logic              quiet;

  assign have_free = !ctx[0].valid || !ctx[1].valid;
  assign free_id = ctx[0].valid;
  assign idle = !ctx[0].valid && !ctx[1].valid;
  assign can_accept = have_free && !p_valid && !quiet && !flush &&
      (!f_valid || ((f_win + WIN_W'(ACCEPT_WIN)) >= ctx[f_id].windows));

  // ==========================================================================
  // Window buffer ring state
  // ==========================================================================

  ring_t                 head;
  ring_t                 tail;
  logic  [     RING_W:0] count;
  logic  [     RING-1:0] ent_smp_ok;
  logic  [     RING-1:0] ent_lel_ok;
  logic  [     RING-1:0] ent_first;
  logic  [   WORD_W-1:0] ent_word   [RING];
  logic  [SET_SEL_W-1:0] ent_tag    [RING];
  logic  [     RING-1:0] ent_ok;

  assign ent_ok = ent_smp_ok & ent_lel_ok;

  // ==========================================================================
  // Loader
  // ==========================================================================

  logic               load_active;
  logic               load_id;
  logic [ALLOC_W-1:0] load_off;
  logic [ WORD_W-1:0] load_word;
  logic               smp_take;
  logic               load_done;

  assign load_word = ctx[load_id].load_word + WORD_W'(load_off);
  assign smp_req   = load_active && (count < (RING_W + 1)'(RING));
  assign smp_entry = tail;
  assign smp_take  = smp_req && smp_grant;
  assign load_done = smp_take && ((load_off + 1'b1) == ctx[load_id].load_words);

  always_comb begin
    smp_addr.sel = ctx[load_id].job.smp_sel;
    smp_addr.col = COL_W'(load_word >> 2);
    smp_addr.sb  = load_word[SB_W-1:0];
  end

  // A priori requests follow the allocations, and first-pass words skip them.
  ring_t            lel_ptr;
  logic  [RING_W:0] lel_pending;
  logic             lel_skip;
  logic             lel_take;

  assign lel_skip  = (lel_pending != '0) && ent_first[lel_ptr];
  assign lel_req   = (lel_pending != '0) && !ent_first[lel_ptr];
  assign lel_entry = lel_ptr;
  assign lel_take  = lel_skip || (lel_req && lel_grant);

  always_comb begin
    lel_addr.sel = ent_tag[lel_ptr];
    lel_addr.col = COL_W'(ent_word[lel_ptr] >> 2);
    lel_addr.sb  = ent_word[lel_ptr][SB_W-1:0];
  end

  // ==========================================================================
  // Cancel
  // ==========================================================================

  // A cancel that leaves no live job flushes the engine at once. The engine
  // then waits until its reads have returned and the pipeline has drained,
  // so that nothing of the old job reaches a new one.
  logic [QUIET_W-1:0] quiet_clk;
  logic [READS_W-1:0] reads_out;
  logic [    CTX-1:0] ctx_dead;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      ctx_dead[c] = !ctx[c].valid || ctx[c].killed || (cancel_valid && (ctx[c].job.tag == cancel_tag));
    end
  end

  assign flush = cancel_valid && (&ctx_dead) && !idle;
  logic drain_q;

  assign quiet = drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_clk <= '0;
      reads_out <= '0;
      drain_q   <= 1'b0;
    end else begin
      if (flush) begin
        quiet_clk <= QUIET_W'(QUIET);
        drain_q   <= 1'b1;
      end else if (quiet_clk != '0) begin
        quiet_clk <= quiet_clk - 1'b1;
      end else if (reads_out == '0) begin
        drain_q <= 1'b0;
      end
      reads_out <= reads_out + READS_W'(smp_take) + READS_W'(lel_req && lel_grant)
          - READS_W'(smp_rsp_valid) - READS_W'(lel_rsp_valid);
    end
  end

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================

  // A slot is 64 clocks. The forward run takes one window, the acquisition
  // unit runs the backward acquisition for that window in the first half
  // and the next job's forward acquisition in the second half, and the
  // backward run takes the window forwarded in the slot before.

  logic                    slot_active;
  logic      [  IDX_W-1:0] slot_clk;
  logic                    decide;

  logic                    d_f_valid;
  ring_t                   d_f_entry;
  init_e                   d_f_init;
  logic                    d_f_par;
  logic                    d_q_valid;
  ring_t                   d_q_entry;
  logic                    d_a_valid;
  ring_t                   d_a_entry;
  logic                    d_b_valid;
  ring_t                   d_b_entry;
  init_e                   d_b_init;
  logic                    d_b_par;
  logic                    d_b_buf;
  bwd_info_t               d_b_info;

  // Window forwarded in the last slot, due for its backward run
  logic                    bq_valid;
  ring_t                   bq_entry;
  init_e                   bq_init;
  logic                    bq_par;
  logic                    bq_ctx;
  logic      [ WORD_W-1:0] bq_word;
  logic                    bq_last;
  bwd_info_t               bq_info;

  logic                    par;

  // Output words, held by the writer
  logic                    ob_next;
  logic                    ob_next_free;
  logic                    ob_release;
  logic                    ob_release_ctx;
  logic                    ob_release_last;

  // Readiness of the next slot
  logic      [ALLOC_W-1:0] f_off;
  logic                    f_last;
  logic                    q_need;
  logic                    f_go;
  logic                    p_pre;
  logic                    p_ready;
  logic                    join_now;
  logic                    a_go;
  logic                    quick_join;
  logic                    ob_ok;
  logic                    issue;
  ring_t                   new_head;
  logic      [   RING_W:0] freed;

  assign decide = !slot_active || (slot_clk == IDX_W'(WIN_LEN - 1));
  assign f_off = ALLOC_W'(f_win) + ALLOC_W'(ctx[f_id].has_pre);
  assign f_last = (f_win + 1'b1) == ctx[f_id].windows;
  assign q_need = !f_last || ctx[f_id].has_post;
  assign f_go     = f_valid && (f_off < ctx[f_id].alloc) && ent_ok[f_entry] &&
      (!q_need || (((f_off + 1'b1) < ctx[f_id].alloc) && ent_ok[ring_inc(
      f_entry
  )]));
  assign p_pre = ctx[p_id].has_pre;
  assign p_ready = p_valid && (ctx[p_id].alloc != '0) && (!p_pre || ent_ok[ctx[p_id].base]);
  assign join_now = p_ready && (!f_valid || (f_go && f_last));
  assign a_go = join_now && p_pre;
  assign quick_join = p_ready && !p_pre && !f_valid;
  assign ob_ok = !bq_valid || ob_next_free;
  assign issue = decide && !quick_join && ob_ok && (bq_valid || f_go || join_now);

  always_comb begin
    if (bq_valid) begin
      new_head = bq_entry;
    end else if (f_go) begin
      new_head = f_entry;
    end else if (a_go) begin
      new_head = ctx[p_id].base;
    end else begin
      new_head = head;
    end
    if (new_head >= head) begin
      freed = (RING_W + 1)'(new_head - head);
    end else begin
      freed = (RING_W + 1)'(new_head) + (RING_W + 1)'(RING) - (RING_W + 1)'(head);
    end
    if (!issue) begin
      freed = '0;
    end
  end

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
      end

      if (quick_join) begin
        f_valid <= 1'b1;
        f_id    <= p_id;
        f_win   <= '0;
        f_entry <= ctx[p_id].base;
      end

      if (issue) begin
        slot_clk  <= '0;
        d_f_valid <= f_go;
        d_f_entry <= f_entry;
        d_f_par   <= par;
        if (f_win == '0) begin
          d_f_init <= ctx[f_id].has_pre ? INIT_ACQ : INIT_ZERO;
        end else begin
          d_f_init <= INIT_HOLD;
        end
        d_q_valid <= f_go && q_need;
        d_q_entry <= ring_inc(f_entry);
        d_a_valid <= a_go;
        d_a_entry <= ctx[p_id].base;
        d_b_valid <= bq_valid;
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
        bq_word   <= ctx[f_id].first_word + WORD_W'(f_win);
        bq_last   <= f_last;
        bq_info   <= '{ctx: f_id, win0: f_win == '0, pre: ctx[f_id].has_pre};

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
          f_entry <= p_pre ? ring_inc(ctx[p_id].base) : ctx[p_id].base;
        end else if (f_go) begin
          f_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Contexts, ring and loader state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        ctx[c] <= '0;
      end
      p_valid    <= 1'b0;
      p_id       <= 1'b0;
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      ent_smp_ok <= '0;
      ent_lel_ok <= '0;
      ent_first  <= '0;
      for (int e = 0; e < RING; e++) begin
        ent_word[e] <= '0;
        ent_tag[e]  <= '0;
      end
      lel_ptr     <= '0;
      lel_pending <= '0;
      load_active <= 1'b0;
      load_id     <= 1'b0;
      load_off    <= '0;
    end else if (flush) begin
      for (int c = 0; c < CTX; c++) begin
        ctx[c].valid <= 1'b0;
      end
      p_valid     <= 1'b0;
      head        <= '0;
      tail        <= '0;
      count       <= '0;
      ent_smp_ok  <= '0;
      ent_lel_ok  <= '0;
      lel_ptr     <= '0;
      lel_pending <= '0;
      load_active <= 1'b0;
    end else begin
      // Loader and allocation
      if (smp_take) begin
        tail               <= ring_inc(tail);
        ent_smp_ok[tail]   <= 1'b0;
        ent_lel_ok[tail]   <= ctx[load_id].job.first;
        ent_first[tail]    <= ctx[load_id].job.first;
        ent_word[tail]     <= load_word;
        ent_tag[tail]      <= ctx[load_id].job.tag;
        ctx[load_id].alloc <= ctx[load_id].alloc + 1'b1;
        if (load_off == '0) begin
          ctx[load_id].base <= tail;
        end
        load_off <= load_off + 1'b1;
      end
      count       <= count + (RING_W + 1)'(smp_take) - freed;
      head        <= issue ? new_head : head;
      lel_pending <= lel_pending + (RING_W + 1)'(smp_take) - (RING_W + 1)'(lel_take);
      if (lel_take) begin
        lel_ptr <= ring_inc(lel_ptr);
      end
      if (smp_rsp_valid) begin
        ent_smp_ok[smp_rsp_entry] <= 1'b1;
      end
      if (lel_rsp_valid) begin
        ent_lel_ok[lel_rsp_entry] <= 1'b1;
      end

      if (load_done || !load_active) begin
        if (accept) begin
          load_active               <= 1'b1;
          load_id                   <= free_id;
          load_off                  <= '0;
          ctx[free_id].load_started <= 1'b1;
        end else if (ctx[!load_id].valid && !ctx[!load_id].load_started) begin
          load_active                <= 1'b1;
          load_id                    <= !load_id;
          load_off                   <= '0;
          ctx[!load_id].load_started <= 1'b1;
        end else begin
          load_active <= 1'b0;
        end
      end

      // Job intake
      if (accept) begin
        ctx[free_id].valid <= 1'b1;
        ctx[free_id].killed <= cancel_valid && (cancel_tag == job.tag);
        ctx[free_id].job <= job;
        ctx[free_id].first_word <= seg_first_word(job.seg);
        ctx[free_id].windows <= seg_windows(job.seg);
        ctx[free_id].has_pre <= (job.seg != '0);
        ctx[free_id].has_post <= (job.seg != SEG_W'(SEGMENTS - 1));
        ctx[free_id].load_word <= seg_first_word(job.seg) - WORD_W'(job.seg != '0);
        ctx[free_id].load_words <= seg_windows(
            job.seg
        ) + ALLOC_W'(job.seg != '0) + ALLOC_W'(job.seg != SEG_W'(SEGMENTS - 1));
        ctx[free_id].alloc <= '0;
        if (!(load_done || !load_active)) begin
          ctx[free_id].load_started <= 1'b0;
        end
        p_valid <= 1'b1;
        p_id    <= free_id;
      end else if (quick_join || (issue && join_now)) begin
        p_valid <= 1'b0;
      end

      // Cancel
      for (int c = 0; c < CTX; c++) begin
        if (cancel_valid && ctx[c].valid && (ctx[c].job.tag == cancel_tag)) begin
          ctx[c].killed <= 1'b1;
        end
      end

      // Job end at its last word
      if (ob_release && ob_release_last) begin
        ctx[ob_release_ctx].valid <= 1'b0;
      end
    end
  end
  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic                                   le_valid;
  logic signed [LE_DET_W-1:0]             le;
  le_side_t                               le_side;
  logic        [         2:0]             port_valid;
  logic        [         2:0][RING_W-1:0] port_entry;

  azr_det_datapath u_datapath (
      .clk        (clk),
      .rst_n      (rst_n),
      .np         (np),
      .ideal      (ideal),
      .slot_active(slot_active),
      .slot_clk   (slot_clk),
      .d_f_valid  (d_f_valid),
      .d_f_entry  (d_f_entry),
      .d_f_init   (d_f_init),
      .d_f_par    (d_f_par),
      .d_q_valid  (d_q_valid),
      .d_q_entry  (d_q_entry),
      .d_a_valid  (d_a_valid),
      .d_a_entry  (d_a_entry),
      .d_b_valid  (d_b_valid),
      .d_b_entry  (d_b_entry),
      .d_b_init   (d_b_init),
      .d_b_par    (d_b_par),
      .d_b_buf    (d_b_buf),
      .d_b_info   (d_b_info),
      .smp_valid  (smp_rsp_valid),
      .smp_entry  (smp_rsp_entry),
      .smp_origin (ent_word[smp_rsp_entry] == '0),
      .smp_data   (smp_rsp_data),
      .lel_valid  (lel_rsp_valid),
      .lel_entry  (lel_rsp_entry),
      .lel_data   (lel_rsp_data),
      .la_zero    (ent_first),
      .port_valid (port_valid),
      .port_entry (port_entry),
      .le_valid   (le_valid),
      .le         (le),
      .le_side    (le_side)
  );

  // ==========================================================================
  // Output words and writes
  // ==========================================================================

  logic     [1:0] ctx_killed;
  azr_job_t [1:0] ctx_job;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      ctx_killed[c] = ctx[c].killed;
      ctx_job[c]    = ctx[c].job;
    end
  end

  azr_det_writer u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tgt          (tgt),
      .flush        (flush),
      .quiet        (quiet),
      .idle         (idle),
      .alloc_valid  (issue && bq_valid),
      .alloc_ctx    (bq_ctx),
      .alloc_word   (bq_word),
      .alloc_last   (bq_last),
      .next_buf     (ob_next),
      .next_free    (ob_next_free),
      .accept       (accept),
      .accept_id    (free_id),
      .ctx_killed   (ctx_killed),
      .ctx_job      (ctx_job),
      .le_valid     (le_valid),
      .le           (le),
      .le_side      (le_side),
      .wr_req       (wr_req),
      .wr           (wr),
      .wr_last      (wr_last),
      .wr_done      (wr_done),
      .wr_grant     (wr_grant),
      .release_valid(ob_release),
      .release_ctx  (ob_release_ctx),
      .release_last (ob_release_last)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> can_accept)
  else $error("azr_det_engine: job taken without a free context");

  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ctx[0].valid && ctx[1].valid && !ctx[0].load_started && !ctx[1].load_started))
  else $error("azr_det_engine: two jobs waiting on one engine");

  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= RING)
  else $error("azr_det_engine: window buffer overfilled");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) smp_take |-> (int'(count) < RING))
  else $error("azr_det_engine: allocation into a full window buffer");

  a_fwd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) port_valid[0] |-> ent_ok[port_entry[0]])
  else $error("azr_det_engine: forward run reads a word not yet loaded");

  a_bwd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) port_valid[2] |-> ent_ok[port_entry[2]])
  else $error("azr_det_engine: backward run reads a word not yet loaded");

  a_acq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) port_valid[1] |-> ent_ok[port_entry[1]])
  else $error("azr_det_engine: acquisition reads a word not yet loaded");

  a_write_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req |-> ({wr.addr.col, wr.addr.sb} >= ctx[ob_release_ctx].first_word) &&
               ({wr.addr.col, wr.addr.sb} < ctx[ob_release_ctx].first_word +
                                          WORD_W'(ctx[ob_release_ctx].windows)))
  else $error("azr_det_engine: write outside the job's segment");

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> quiet && idle)
  else $error("azr_det_engine: flushed engine not idle");

  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush);

  a_quiet_no_accept :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !accept)
  else $error("azr_det_engine: job taken while the pipeline drains");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
