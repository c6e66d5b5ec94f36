// ============================================================================
// azr_det_engine.sv : sliding-window max-log-MAP engine for segment jobs
// ============================================================================

module azr_det_engine
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter type job_t      = azr_job_t,
    parameter type job_done_t = azr_job_done_t,
    parameter type smp_rd_t   = azr_smp_addr_t,
    parameter type lel_rd_t   = azr_set_addr_t,
    parameter type led_wr_t   = azr_led_wr_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  azr_np_t    [  PATTERNS-1:0] np,
    input  ideal_vec_t                  ideal,
    input  tgt_vec_t                    tgt,
    input  scale_t                      det_scale,
    input  scale_t                      ldpc_scale,
    // Jobs
    output logic                        can_accept,
    output logic                        idle,
    input  logic                        accept,
    input  job_t                        job,
    input  logic                        cancel_valid,
    input  logic       [ SET_SEL_W-1:0] cancel_tag,
    // Sample reads
    output logic                        smp_req,
    output smp_rd_t                     smp_addr,
    output ring_ref_t                   smp_ref,
    input  logic                        smp_grant,
    input  logic                        smp_rsp_valid,
    input  ring_ref_t                   smp_rsp_ref,
    input  logic       [SMP_WORD_W-1:0] smp_rsp_data,
    // A priori reads
    output logic                        lel_req,
    output lel_rd_t                     lel_addr,
    output ring_ref_t                   lel_ref,
    input  logic                        lel_grant,
    input  logic                        lel_rsp_valid,
    input  ring_ref_t                   lel_rsp_ref,
    input  logic       [LEL_WORD_W-1:0] lel_rsp_data,
    // Extrinsic writes
    output logic                        wr_req,
    output led_wr_t                     wr,
    output logic                        wr_last,
    output job_done_t                   wr_done,
    input  logic                        wr_grant
);

  localparam int QUIET = 16;  // clocks from a flush to the end of its pipeline
  localparam int QUIET_W = $clog2(QUIET + 1);
  localparam int CANCEL_CLOCKS = WIN_LEN;  // cancel flag to the next slot boundary
  localparam int CANCEL_W = $clog2(CANCEL_CLOCKS + 2);

  typedef logic [RING_W:0] fill_t;

  function automatic fill_t ring_dist(input ring_t from, input ring_t to);
    if (to >= from) begin
      return fill_t'(to - from);
    end
    return fill_t'(to) + fill_t'(RING) - fill_t'(from);
  endfunction

  function automatic ring_t ring_back(input ring_t r, input fill_t n);
    if (fill_t'(r) >= n) begin
      return ring_t'(fill_t'(r) - n);
    end
    return ring_t'(fill_t'(r) + fill_t'(RING) - n);
  endfunction

  // ==========================================================================
  // Job contexts
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    logic              killed;
    logic              load_started;
    job_t              job;
    logic [WORD_W-1:0] first_word;    // word of the segment start
    logic [WIN_W-1:0]  windows;
    logic              has_pre;
    logic              has_post;
    logic [WORD_W-1:0] load_word;     // first word to load
    logic [WIN_W-1:0]  load_words;
    ring_t             base;
    logic [WIN_W-1:0]  alloc;
  } ctx_t;

  ctx_t                  ctx                                        [CTX];
  slot_ctx_t [  CTX-1:0] ctx_info;
  logic                  old_id;  // context taken first of two held

  logic                  p_valid;
  logic                  p_id;
  logic                  f_valid;
  logic                  f_id;
  logic      [WIN_W-1:0] f_win;

  logic                  free_id;
  logic                  have_free;
  logic                  flush;
  logic                  quiet;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      ctx_info[c] = '{
          live: ctx[c].valid && !ctx[c].killed,
          first_word: ctx[c].first_word,
          windows: ctx[c].windows,
          has_pre: ctx[c].has_pre,
          has_post: ctx[c].has_post,
          base: ctx[c].base,
          alloc: ctx[c].alloc
      };
    end
  end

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
  fill_t                 count;
  logic  [     RING-1:0] ent_smp_ok;
  logic  [     RING-1:0] ent_lel_ok;
  logic  [     RING-1:0] ent_first;
  logic  [     RING-1:0] ent_gen;
  logic  [     RING-1:0] ent_ctx;
  logic  [   WORD_W-1:0] ent_word   [RING];
  logic  [SET_SEL_W-1:0] ent_tag    [RING];
  logic  [     RING-1:0] ent_ok;

  assign ent_ok = ent_smp_ok & ent_lel_ok;

  // ==========================================================================
  // Cancel
  // ==========================================================================

  // A cancel that leaves no live job flushes the engine at once, and the
  // engine takes no job until the pipeline has drained. A cancelled job
  // beside a live one is dropped at the next slot boundary. Its words are
  // taken off the ring, from the head when they come first and from the
  // tail otherwise.
  //
  // The flush has priority over every other state update, so the next-state
  // terms use drop_kill, which leaves the flush out. This keeps the cancel
  // compare off the ring arithmetic, and only the request ports take drop.
  logic  [QUIET_W-1:0] quiet_clk;
  logic  [    CTX-1:0] ctx_dead;
  logic                decide;
  logic                drop_kill;
  logic                drop;
  logic                drop_id;
  logic                keep_newer;
  logic                drop_head;
  logic                drop_tail;
  logic                drop_all;
  ring_t               drop_target;
  logic                restart;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      ctx_dead[c] = !ctx[c].valid || ctx[c].killed ||
          (cancel_valid && (ctx[c].job.tag == cancel_tag));
    end
  end

  assign flush = cancel_valid && (&ctx_dead) && !idle;

  assign drop_id = !(ctx[0].valid && ctx[0].killed);
  assign drop_kill = decide && ctx[drop_id].valid && ctx[drop_id].killed;
  assign drop = drop_kill && !flush;
  assign keep_newer = ctx[!drop_id].valid && (old_id == drop_id);
  assign drop_head = drop_kill && (count != '0) && (ent_ctx[head] == drop_id);
  assign drop_tail = drop_kill && (count != '0) && (ent_ctx[head] != drop_id) && !keep_newer &&
      (ctx[drop_id].alloc != '0);
  assign drop_all = !(keep_newer && (ctx[!drop_id].alloc != '0));
  assign drop_target = drop_all ? tail : ctx[!drop_id].base;

  // A dropped job that ran ahead of the other context ends the charge, so
  // the job behind it is charged from the drop.
  assign restart = drop && !(ctx[!drop_id].valid && (old_id != drop_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_clk <= '0;
    end else if (flush) begin
      quiet_clk <= QUIET_W'(QUIET);
    end else if (quiet_clk != '0) begin
      quiet_clk <= quiet_clk - 1'b1;
    end
  end

  assign quiet = quiet_clk != '0;

  // ==========================================================================
  // Loader
  // ==========================================================================

  logic              load_active;
  logic              load_id;
  logic [ WIN_W-1:0] load_off;
  logic [WORD_W-1:0] load_word;
  logic              load_ready;
  logic              smp_take;
  logic              load_done;
  logic              load_free;

  assign load_word = ctx[load_id].load_word + WORD_W'(load_off);
  assign load_ready = load_active && !ctx[load_id].killed && (int'(count) < RING) && !drop_kill;
  assign smp_req = load_ready && !flush;
  assign smp_ref = '{gen: !ent_gen[tail], entry: tail};
  assign smp_take = load_ready && smp_grant;
  assign load_done = smp_take && ((load_off + 1'b1) == ctx[load_id].load_words);
  assign load_free = load_done || !load_active || ctx[load_id].killed;

  always_comb begin
    smp_addr     = '0;
    smp_addr.sel = ctx[load_id].job.smp_sel;
    smp_addr.col = COL_W'(load_word >> 2);
    smp_addr.sb  = load_word[SB_W-1:0];
  end

  // A priori requests follow the allocations. First-pass words and words of
  // a cancelled job skip them.
  ring_t lel_ptr;
  fill_t lel_pending;
  logic  lel_pass;
  logic  lel_ready;
  logic  lel_skip;
  logic  lel_take;

  assign lel_pass  = ent_first[lel_ptr] || ctx[ent_ctx[lel_ptr]].killed;
  assign lel_ready = (lel_pending != '0) && !lel_pass && !drop_kill;
  assign lel_skip  = (lel_pending != '0) && lel_pass && !drop_kill;
  assign lel_req   = (lel_pending != '0) && !lel_pass && !drop;
  assign lel_ref   = '{gen: ent_gen[lel_ptr], entry: lel_ptr};
  assign lel_take  = lel_skip || (lel_ready && lel_grant);

  always_comb begin
    lel_addr     = '0;
    lel_addr.sel = ent_tag[lel_ptr];
    lel_addr.col = COL_W'(ent_word[lel_ptr] >> 2);
    lel_addr.sb  = ent_word[lel_ptr][SB_W-1:0];
  end

  // Responses to an earlier owner of a reallocated entry are dropped.
  logic smp_rsp_ok;
  logic lel_rsp_ok;

  assign smp_rsp_ok = smp_rsp_valid && (ent_gen[smp_rsp_ref.entry] == smp_rsp_ref.gen) &&
      !(smp_take && (tail == smp_rsp_ref.entry));
  assign lel_rsp_ok = lel_rsp_valid && (ent_gen[lel_rsp_ref.entry] == lel_rsp_ref.gen) &&
      !(smp_take && (tail == lel_rsp_ref.entry));

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================

  logic                   issue;
  logic                   joined;
  ring_t                  new_head;
  logic                   slot_active;
  logic      [ IDX_W-1:0] slot_clk;
  logic                   d_f_valid;
  ring_t                  d_f_entry;
  init_e                  d_f_init;
  logic                   d_f_par;
  logic                   d_q_valid;
  ring_t                  d_q_entry;
  logic                   d_a_valid;
  ring_t                  d_a_entry;
  logic                   d_b_valid;
  ring_t                  d_b_entry;
  init_e                  d_b_init;
  logic                   d_b_par;
  logic                   d_b_buf;
  bwd_info_t              d_b_info;
  logic                   ob_next;
  logic                   ob_next_free;
  logic                   ob_alloc_valid;
  logic                   ob_alloc_ctx;
  logic      [WORD_W-1:0] ob_alloc_word;
  logic                   ob_alloc_last;

  azr_det_slot u_slot (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .ctx_info    (ctx_info),
      .p_valid     (p_valid),
      .p_id        (p_id),
      .ent_ok      (ent_ok),
      .head        (head),
      .ob_next     (ob_next),
      .ob_next_free(ob_next_free),
      .decide      (decide),
      .issue       (issue),
      .joined      (joined),
      .new_head    (new_head),
      .f_valid     (f_valid),
      .f_id        (f_id),
      .f_win       (f_win),
      .slot_active (slot_active),
      .slot_clk    (slot_clk),
      .d_f_valid   (d_f_valid),
      .d_f_entry   (d_f_entry),
      .d_f_init    (d_f_init),
      .d_f_par     (d_f_par),
      .d_q_valid   (d_q_valid),
      .d_q_entry   (d_q_entry),
      .d_a_valid   (d_a_valid),
      .d_a_entry   (d_a_entry),
      .d_b_valid   (d_b_valid),
      .d_b_entry   (d_b_entry),
      .d_b_init    (d_b_init),
      .d_b_par     (d_b_par),
      .d_b_buf     (d_b_buf),
      .d_b_info    (d_b_info),
      .alloc_valid (ob_alloc_valid),
      .alloc_ctx   (ob_alloc_ctx),
      .alloc_word  (ob_alloc_word),
      .alloc_last  (ob_alloc_last)
  );

  // ==========================================================================
  // Contexts, ring and loader state
  // ==========================================================================

  logic  ob_release;
  logic  ob_release_ctx;
  logic  ob_release_last;
  ring_t head_next;
  ring_t tail_next;
  fill_t count_next;
  fill_t lel_left;

  always_comb begin
    if (issue) begin
      head_next = new_head;
    end else if (drop_head) begin
      head_next = drop_target;
    end else begin
      head_next = head;
    end
    tail_next = drop_tail ? ctx[drop_id].base : (smp_take ? ring_inc(tail) : tail);
    if (!issue && drop_head && drop_all) begin
      count_next = '0;
    end else begin
      count_next = count + fill_t'(smp_take) - ring_dist(head, head_next) -
          (drop_tail ? fill_t'(ctx[drop_id].alloc) : '0);
    end
    if (drop_tail) begin
      lel_left = (lel_pending > fill_t'(ctx[drop_id].alloc)) ?
          lel_pending - fill_t'(ctx[drop_id].alloc) : '0;
    end else begin
      lel_left = (lel_pending > count_next) ? count_next : lel_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        ctx[c] <= '0;
      end
      old_id     <= 1'b0;
      p_valid    <= 1'b0;
      p_id       <= 1'b0;
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      ent_smp_ok <= '0;
      ent_lel_ok <= '0;
      ent_first  <= '0;
      ent_gen    <= '0;
      ent_ctx    <= '0;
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
      // Allocation
      if (smp_take) begin
        ent_smp_ok[tail]   <= 1'b0;
        ent_lel_ok[tail]   <= ctx[load_id].job.first;
        ent_first[tail]    <= ctx[load_id].job.first;
        ent_gen[tail]      <= !ent_gen[tail];
        ent_ctx[tail]      <= load_id;
        ent_word[tail]     <= load_word;
        ent_tag[tail]      <= ctx[load_id].job.tag;
        ctx[load_id].alloc <= ctx[load_id].alloc + 1'b1;
        if (load_off == '0) begin
          ctx[load_id].base <= tail;
        end
        load_off <= load_off + 1'b1;
      end
      head  <= head_next;
      tail  <= tail_next;
      count <= count_next;

      // A priori requests
      if (drop_kill) begin
        lel_pending <= lel_left;
        lel_ptr     <= ring_back(tail_next, lel_left);
      end else begin
        lel_pending <= lel_pending + fill_t'(smp_take) - fill_t'(lel_take);
        if (lel_take) begin
          lel_ptr <= ring_inc(lel_ptr);
        end
      end

      // Responses
      if (smp_rsp_ok) begin
        ent_smp_ok[smp_rsp_ref.entry] <= 1'b1;
      end
      if (lel_rsp_ok) begin
        ent_lel_ok[lel_rsp_ref.entry] <= 1'b1;
      end

      // Next job to load
      if (load_free) begin
        if (accept) begin
          load_active               <= 1'b1;
          load_id                   <= free_id;
          load_off                  <= '0;
          ctx[free_id].load_started <= 1'b1;
        end else if (ctx[!load_id].valid && !ctx[!load_id].load_started &&
                     !ctx[!load_id].killed) begin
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
        ) + WIN_W'(job.seg != '0) + WIN_W'(job.seg != SEG_W'(SEGMENTS - 1));
        ctx[free_id].alloc <= '0;
        if (!load_free) begin
          ctx[free_id].load_started <= 1'b0;
        end
        old_id  <= ctx[!free_id].valid ? !free_id : free_id;
        p_valid <= 1'b1;
        p_id    <= free_id;
      end else if (joined || (drop_kill && (p_id == drop_id))) begin
        p_valid <= 1'b0;
      end

      // Cancel
      for (int c = 0; c < CTX; c++) begin
        if (cancel_valid && ctx[c].valid && (ctx[c].job.tag == cancel_tag)) begin
          ctx[c].killed <= 1'b1;
        end
      end
      if (drop_kill) begin
        ctx[drop_id].valid <= 1'b0;
      end

      // Job end at its last word
      if (ob_release && ob_release_last) begin
        ctx[ob_release_ctx].valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Configuration copies
  // ==========================================================================

  // The branch-metric multiplies and the gradient compares start from these
  // copies, not from the register block and ideal table across the detector.
  // The configuration is locked while the block runs, so the extra clock is
  // never seen.
  azr_np_t    [PATTERNS-1:0] np_q;
  ideal_vec_t                ideal_q;
  tgt_vec_t                  tgt_q;
  scale_t                    det_scale_q;
  scale_t                    ldpc_scale_q;

  always_ff @(posedge clk) begin
    np_q         <= np;
    ideal_q      <= ideal;
    tgt_q        <= tgt;
    det_scale_q  <= det_scale;
    ldpc_scale_q <= ldpc_scale;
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
      .np         (np_q),
      .ideal      (ideal_q),
      .det_scale  (det_scale_q),
      .ldpc_scale (ldpc_scale_q),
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
      .smp_valid  (smp_rsp_ok),
      .smp_entry  (smp_rsp_ref.entry),
      .smp_origin (ent_word[smp_rsp_ref.entry] == '0),
      .smp_data   (smp_rsp_data),
      .lel_valid  (lel_rsp_ok),
      .lel_entry  (lel_rsp_ref.entry),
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

  logic [CTX-1:0] ctx_killed;
  job_t [CTX-1:0] ctx_job;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      ctx_killed[c] = ctx[c].killed;
      ctx_job[c]    = ctx[c].job;
    end
  end

  azr_det_writer #(
      .job_t     (job_t),
      .job_done_t(job_done_t),
      .led_wr_t  (led_wr_t)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tgt          (tgt_q),
      .flush        (flush),
      .quiet        (quiet),
      .idle         (idle),
      .restart      (restart),
      .alloc_valid  (ob_alloc_valid),
      .alloc_ctx    (ob_alloc_ctx),
      .alloc_word   (ob_alloc_word),
      .alloc_last   (ob_alloc_last),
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
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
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

  // The ring depth is no power of two, so every index into it is checked.
  a_ring_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(head) < RING) && (int'(tail) < RING) && (int'(lel_ptr) < RING)
    && (int'(ctx[0].base) < RING) && (int'(ctx[1].base) < RING))
  else $error("azr_det_engine: ring pointer beyond the window buffer");

  a_response_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!smp_rsp_valid || (int'(smp_rsp_ref.entry) < RING))
    && (!lel_rsp_valid || (int'(lel_rsp_ref.entry) < RING)))
  else $error("azr_det_engine: response to an entry beyond the window buffer");

  a_ring_tail :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_dist(
      head, tail
  )) == int'(count) % RING)
  else $error("azr_det_engine: ring head, tail and count disagree");

  a_lel_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (lel_pending <= count) && (int'(ring_dist(
      lel_ptr, tail
  )) == int'(lel_pending) % RING))
  else $error("azr_det_engine: a priori requests out of step with the ring");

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

  a_no_read_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
    (smp_req |-> !ctx[load_id].killed) and (lel_req |-> !ctx[ent_ctx[lel_ptr]].killed))
  else $error("azr_det_engine: read for a cancelled job");

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> quiet && idle)
  else $error("azr_det_engine: flushed engine not idle");

  a_quiet_no_accept :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !accept)
  else $error("azr_det_engine: job taken while the pipeline drains");

  // A cancelled job leaves its context within CANCEL_CLOCKS of its flag.
  logic [CANCEL_W-1:0] killed_clocks[CTX];

  for (genvar c = 0; c < CTX; c++) begin : g_cancel
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        killed_clocks[c] <= '0;
      end else if (ctx[c].valid && ctx[c].killed) begin
        killed_clocks[c] <= killed_clocks[c] + 1'b1;
      end else begin
        killed_clocks[c] <= '0;
      end
    end

    a_cancel_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(killed_clocks[c]) <= CANCEL_CLOCKS)
    else $error("azr_det_engine: cancelled job held its context past %0d clocks", CANCEL_CLOCKS);
  end

  // A job is charged no clock before it was taken, and no more than its
  // windows, two slots (the first window's acquisition and the last
  // window's backward run) and the last word's way to its write, beside the
  // clocks in which the engine held a job with no slot running or a write
  // waited. The wait count starts and ends with the charge.
  localparam int CHARGE_SLOTS = 2;
  localparam int CHARGE_TAIL = 15;  // datapath latency and the write
  localparam int CHARGE_W = 16;

  logic [CHARGE_W-1:0] taken_clocks  [CTX];
  logic [CHARGE_W-1:0] waited_clocks;
  logic                charge_last;

  assign charge_last = ob_release && ob_release_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_clocks <= '0;
      for (int c = 0; c < CTX; c++) begin
        taken_clocks[c] <= '0;
      end
    end else begin
      if (flush || restart || charge_last) begin
        waited_clocks <= '0;
      end else if (!idle && (!slot_active || (wr_req && !wr_grant)) && (waited_clocks != '1)) begin
        waited_clocks <= waited_clocks + 1'b1;
      end
      for (int c = 0; c < CTX; c++) begin
        if (accept && (free_id == 1'(c))) begin
          taken_clocks[c] <= CHARGE_W'(1);
        end else if (taken_clocks[c] != '1) begin
          taken_clocks[c] <= taken_clocks[c] + 1'b1;
        end
      end
    end
  end

  a_charge_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_last |-> int'(wr_done.clocks) <= int'(taken_clocks[ob_release_ctx]))
  else $error("azr_det_engine: charge of %0d clocks starts before the job", wr_done.clocks);

  a_charge_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_last |-> int'(wr_done.clocks) <=
      (int'(ctx[ob_release_ctx].windows) + CHARGE_SLOTS) * WIN_LEN + CHARGE_TAIL +
        int'(waited_clocks) + 1)
  else $error("azr_det_engine: job charged %0d clocks beyond its windows", wr_done.clocks);

  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush);

  c_drop_beside_live :
  cover property (@(posedge clk) disable iff (!rst_n) drop && ctx[!drop_id].valid);

  c_drop_tail :
  cover property (@(posedge clk) disable iff (!rst_n) drop_tail && !flush);

  c_stale_response :
  cover property (@(posedge clk) disable iff (!rst_n)
    (smp_rsp_valid && !smp_rsp_ok) || (lel_rsp_valid && !lel_rsp_ok));
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
