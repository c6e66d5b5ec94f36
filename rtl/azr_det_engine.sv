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

  localparam int PIPE = 8;  // read to branch metric
  localparam int HALF_WIN = WIN_LEN / 2;
  localparam int CLK_W = 16;
  localparam int ALLOC_W = WIN_W;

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

  assign have_free = !ctx[0].valid || !ctx[1].valid;
  assign free_id = ctx[0].valid;
  assign idle = !ctx[0].valid && !ctx[1].valid;
  assign can_accept = have_free && !p_valid &&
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
  // Slot sequencer
  // ==========================================================================

  // A slot is 64 clocks. The forward run takes one window, the acquisition
  // unit runs the backward acquisition for that window in the first half
  // and the next job's forward acquisition in the second half, and the
  // backward run takes the window forwarded in the slot before.

  logic               slot_active;
  logic  [ IDX_W-1:0] slot_clk;
  logic               decide;

  logic               d_f_valid;
  ring_t              d_f_entry;
  init_e              d_f_init;
  logic               d_f_par;
  logic               d_q_valid;
  ring_t              d_q_entry;
  logic               d_a_valid;
  ring_t              d_a_entry;
  logic               d_b_valid;
  ring_t              d_b_entry;
  init_e              d_b_init;
  logic               d_b_par;
  logic               d_b_buf;

  // Window forwarded in the last slot, due for its backward run
  logic               bq_valid;
  ring_t              bq_entry;
  init_e              bq_init;
  logic               bq_par;
  logic               bq_ctx;
  logic  [WORD_W-1:0] bq_word;
  logic               bq_last;

  logic               par;

  // Output words
  typedef enum logic [1:0] {
    OB_FREE = 2'd0,
    OB_FILL = 2'd1,
    OB_FULL = 2'd2
  } ob_state_e;

  ob_state_e                              ob_state   [2];
  logic                                   ob_ctx     [2];
  logic      [  WORD_W-1:0]               ob_word    [2];
  logic                                   ob_last    [2];
  logic      [WORD_POS-1:0][LE_DET_W-1:0] ob_data    [2];
  logic                                   ob_next;
  logic                                   ob_wr;
  logic                                   ob_release;

  // Readiness of the next slot
  logic      [ ALLOC_W-1:0]               f_off;
  logic                                   f_last;
  logic                                   q_need;
  logic                                   f_go;
  logic                                   p_pre;
  logic                                   p_ready;
  logic                                   join_now;
  logic                                   a_go;
  logic                                   quick_join;
  logic                                   ob_ok;
  logic                                   issue;
  ring_t                                  new_head;
  logic      [    RING_W:0]               freed;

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
  assign ob_ok = !bq_valid || (ob_state[ob_next] == OB_FREE);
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
      bq_valid    <= 1'b0;
      bq_entry    <= '0;
      bq_init     <= INIT_ZERO;
      bq_par      <= 1'b0;
      bq_ctx      <= 1'b0;
      bq_word     <= '0;
      bq_last     <= 1'b0;
      par         <= 1'b0;
      f_valid     <= 1'b0;
      f_id        <= 1'b0;
      f_win       <= '0;
      f_entry     <= '0;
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

        bq_valid  <= f_go;
        bq_entry  <= f_entry;
        bq_init   <= q_need ? INIT_ACQ : INIT_ZERO;
        bq_par    <= par;
        bq_ctx    <= f_id;
        bq_word   <= ctx[f_id].first_word + WORD_W'(f_win);
        bq_last   <= f_last;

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
      if (ob_release && ob_last[ob_wr]) begin
        ctx[ob_ctx[ob_wr]].valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read ports and branch metric units
  // ==========================================================================

  localparam int PORT_F = 0;
  localparam int PORT_A = 1;
  localparam int PORT_B = 2;
  localparam int PORTS = 3;

  logic [PORTS-1:0][RING_W-1:0] rd_entry;
  logic [PORTS-1:0][ IDX_W-1:0] rd_index;
  pos_t [PORTS-1:0]             rd_pos;
  logic [ RING-1:0]             la_zero;

  assign la_zero = ent_first;

  always_comb begin
    rd_entry[PORT_F] = d_f_entry;
    rd_index[PORT_F] = slot_clk;
    if (slot_clk < IDX_W'(HALF_WIN)) begin
      rd_entry[PORT_A] = d_q_entry;
      rd_index[PORT_A] = IDX_W'(HALF_WIN - 1) - slot_clk;
    end else begin
      rd_entry[PORT_A] = d_a_entry;
      rd_index[PORT_A] = slot_clk;
    end
    rd_entry[PORT_B] = d_b_entry;
    rd_index[PORT_B] = IDX_W'(WIN_LEN - 1) - slot_clk;
  end

  azr_det_winbuf #(
      .PORTS(PORTS)
  ) u_winbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_valid (smp_rsp_valid),
      .smp_entry (smp_rsp_entry),
      .smp_origin(ent_word[smp_rsp_entry] == '0),
      .smp_data  (smp_rsp_data),
      .lel_valid (lel_rsp_valid),
      .lel_entry (lel_rsp_entry),
      .lel_data  (lel_rsp_data),
      .la_zero   (la_zero),
      .rd_entry  (rd_entry),
      .rd_index  (rd_index),
      .rd_pos    (rd_pos)
  );

  // Run tags, aligned with the branch metrics PIPE clocks after the read
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             fwd;
    init_e            init;
    logic             par;
    logic             buf_id;
    logic [IDX_W-1:0] index;
  } tag_t;

  tag_t                        tag_now [ PORTS];
  tag_t                        tag_q   [ PORTS] [PIPE];
  logic signed [LE_LDPC_W-1:0] la_q    [PIPE-1];
  logic                        erased_q[PIPE-1];

  always_comb begin
    tag_now[PORT_F] = '{
        valid: slot_active && d_f_valid,
        first: slot_clk == '0,
        fwd: 1'b1,
        init: d_f_init,
        par: d_f_par,
        buf_id: 1'b0,
        index: slot_clk
    };
    tag_now[PORT_A] = '{
        valid: slot_active && ((slot_clk < IDX_W'(HALF_WIN)) ? d_q_valid : d_a_valid),
        first: (slot_clk == '0) || (slot_clk == IDX_W'(HALF_WIN)),
        fwd: slot_clk >= IDX_W'(HALF_WIN),
        init: INIT_ZERO,
        par: 1'b0,
        buf_id: 1'b0,
        index: rd_index[PORT_A]
    };
    tag_now[PORT_B] = '{
        valid: slot_active && d_b_valid,
        first: slot_clk == '0,
        fwd: 1'b0,
        init: d_b_init,
        par: d_b_par,
        buf_id: d_b_buf,
        index: rd_index[PORT_B]
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < PORTS; r++) begin
        for (int s = 0; s < PIPE; s++) begin
          tag_q[r][s] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < PORTS; r++) begin
        tag_q[r][0] <= tag_now[r];
        for (int s = 1; s < PIPE; s++) begin
          tag_q[r][s] <= tag_q[r][s-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    la_q[0]     <= rd_pos[PORT_B].la;
    erased_q[0] <= rd_pos[PORT_B].erased;
    for (int s = 1; s < PIPE - 1; s++) begin
      la_q[s]     <= la_q[s-1];
      erased_q[s] <= erased_q[s-1];
    end
  end

  bm_vec_t gamma[PORTS];
  logic    gamma_valid[PORTS];

  for (genvar r = 0; r < PORTS; r++) begin : g_bmu
    azr_det_bmu u_bmu (
        .clk      (clk),
        .rst_n    (rst_n),
        .np       (np),
        .ideal    (ideal),
        .in_valid (tag_q[r][0].valid),
        .in_pos   (rd_pos[r]),
        .out_valid(gamma_valid[r]),
        .out_gamma(gamma[r])
    );
  end

  // ==========================================================================
  // Recursions
  // ==========================================================================

  // The three runs share one tag record, and each uses only its own fields.
  // The running metrics of the acquisition units and the metric the forward
  // and backward units have just left are not needed outside.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag_f;
  tag_t tag_a;
  tag_t tag_b;

  assign tag_f = tag_q[PORT_F][PIPE-1];
  assign tag_a = tag_q[PORT_A][PIPE-1];
  assign tag_b = tag_q[PORT_B][PIPE-1];

  // Recursion start selections
  // Each selection steers all 224 metric multiplexers of its recursion and
  // lies on the add-compare-select loop, so it is decoded from the tag one
  // stage early and taken from a register.
  init_e init_f_q;
  init_e init_a_q;
  init_e init_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_f_q <= INIT_HOLD;
      init_a_q <= INIT_HOLD;
      init_b_q <= INIT_HOLD;
    end else begin
      init_f_q <= tag_q[PORT_F][PIPE-2].first ? tag_q[PORT_F][PIPE-2].init : INIT_HOLD;
      init_a_q <= tag_q[PORT_A][PIPE-2].first ? INIT_ZERO : INIT_HOLD;
      init_b_q <= tag_q[PORT_B][PIPE-2].first ? tag_q[PORT_B][PIPE-2].init : INIT_HOLD;
    end
  end

  metric_vec_t alpha;
  metric_vec_t alpha_used;
  metric_vec_t acq_alpha;
  metric_vec_t acq_alpha_used;
  metric_vec_t acq_beta;
  metric_vec_t acq_beta_used;
  metric_vec_t beta;
  metric_vec_t beta_used;
  metric_vec_t alpha_read;
  /* verilator lint_on UNUSEDSIGNAL */

  azr_det_acs #(
      .BACKWARD(1'b0)
  ) u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_f.valid),
      .init       (init_f_q),
      .init_metric(acq_alpha),
      .gamma      (gamma[PORT_F]),
      .metric     (alpha),
      .metric_used(alpha_used)
  );

  azr_det_acs #(
      .BACKWARD(1'b0)
  ) u_acq_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_a.valid && tag_a.fwd),
      .init       (init_a_q),
      .init_metric('0),
      .gamma      (gamma[PORT_A]),
      .metric     (acq_alpha),
      .metric_used(acq_alpha_used)
  );

  azr_det_acs #(
      .BACKWARD(1'b1)
  ) u_acq_bwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_a.valid && !tag_a.fwd),
      .init       (init_a_q),
      .init_metric('0),
      .gamma      (gamma[PORT_A]),
      .metric     (acq_beta),
      .metric_used(acq_beta_used)
  );

  azr_det_acs #(
      .BACKWARD(1'b1)
  ) u_bwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_b.valid),
      .init       (init_b_q),
      .init_metric(acq_beta),
      .gamma      (gamma[PORT_B]),
      .metric     (beta),
      .metric_used(beta_used)
  );

  azr_det_alpha_mem u_alpha_mem (
      .clk     (clk),
      .wr_valid(tag_f.valid),
      .wr_addr (tag_f.par ? IDX_W'(WIN_LEN - 1) - tag_f.index : tag_f.index),
      .wr_data (alpha_used),
      .rd_addr (tag_b.par ? IDX_W'(WIN_LEN - 1) - tag_b.index : tag_b.index),
      .rd_data (alpha_read)
  );

  // ==========================================================================
  // Extrinsic output
  // ==========================================================================

  typedef struct packed {
    logic             buf_id;
    logic [IDX_W-1:0] index;
  } app_side_t;

  logic                       le_valid;
  logic signed [LE_DET_W-1:0] le;
  app_side_t                  le_side;
  app_side_t                  app_side;

  assign app_side = '{buf_id: tag_b.buf_id, index: tag_b.index};

  azr_det_app #(
      .side_t(app_side_t)
  ) u_app (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_b.valid),
      .alpha    (alpha_read),
      .gamma    (gamma[PORT_B]),
      .beta     (beta_used),
      .la       (la_q[PIPE-2]),
      .erased   (erased_q[PIPE-2]),
      .in_side  (app_side),
      .out_valid(le_valid),
      .out_le   (le),
      .out_side (le_side)
  );

  // ==========================================================================
  // Output words and writes
  // ==========================================================================

  logic ob_drop;
  logic [CLK_W-1:0] busy_clocks;

  assign ob_drop    = (ob_state[ob_wr] == OB_FULL) && ctx[ob_ctx[ob_wr]].killed;
  assign wr_req     = (ob_state[ob_wr] == OB_FULL) && !ctx[ob_ctx[ob_wr]].killed;
  assign ob_release = ob_drop || (wr_req && wr_grant);

  always_comb begin
    wr.addr.sel    = ctx[ob_ctx[ob_wr]].job.tag;
    wr.addr.col    = COL_W'(ob_word[ob_wr] >> 2);
    wr.addr.sb     = ob_word[ob_wr][SB_W-1:0];
    wr.data        = ob_data[ob_wr];
    wr_last        = ob_last[ob_wr];
    wr_done.tag    = ctx[ob_ctx[ob_wr]].job.tag;
    wr_done.seg    = ctx[ob_ctx[ob_wr]].job.seg;
    wr_done.clocks = (busy_clocks == '1) ? busy_clocks : busy_clocks + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (le_valid) begin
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
      ob_next     <= 1'b0;
      ob_wr       <= 1'b0;
      busy_clocks <= '0;
    end else begin
      if (issue && bq_valid) begin
        ob_state[ob_next] <= OB_FILL;
        ob_ctx[ob_next]   <= bq_ctx;
        ob_word[ob_next]  <= bq_word;
        ob_last[ob_next]  <= bq_last;
        ob_next           <= !ob_next;
      end
      if (le_valid && (le_side.index == '0)) begin
        ob_state[le_side.buf_id] <= OB_FULL;
      end
      if (ob_release) begin
        ob_state[ob_wr] <= OB_FREE;
        ob_wr           <= !ob_wr;
      end

      if (ob_release && ob_last[ob_wr]) begin
        busy_clocks <= '0;
      end else if (!idle && (busy_clocks != '1)) begin
        busy_clocks <= busy_clocks + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> can_accept)
  else $error("azr_det_engine: job taken without a free context");

  a_init_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_f_q == (tag_f.first ? tag_f.init : INIT_HOLD))
    && (init_a_q == (tag_a.first ? INIT_ZERO : INIT_HOLD))
    && (init_b_q == (tag_b.first ? tag_b.init : INIT_HOLD)))
  else $error("azr_det_engine: start selection out of step with the tags");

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
  assert property (@(posedge clk) disable iff (!rst_n) tag_now[PORT_F].valid |-> ent_ok[d_f_entry])
  else $error("azr_det_engine: forward run reads a word not yet loaded");

  a_bwd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tag_now[PORT_B].valid |-> ent_ok[d_b_entry])
  else $error("azr_det_engine: backward run reads a word not yet loaded");

  a_acq_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_now[PORT_A].valid |-> ent_ok[rd_entry[PORT_A]])
  else $error("azr_det_engine: acquisition reads a word not yet loaded");

  a_fill_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_valid |-> (ob_state[le_side.buf_id] == OB_FILL))
  else $error("azr_det_engine: extrinsic into an idle output word");

  a_gamma_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gamma_valid[PORT_F] == tag_f.valid) && (gamma_valid[PORT_A] == tag_a.valid) &&
    (gamma_valid[PORT_B] == tag_b.valid))
  else $error("azr_det_engine: branch metrics out of step with their runs");

  a_no_killed_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> !ctx[ob_ctx[ob_wr]].killed)
  else $error("azr_det_engine: write of a cancelled job");

  a_write_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req |-> (ob_word[ob_wr] >= ctx[ob_ctx[ob_wr]].first_word) &&
               (ob_word[ob_wr] < ctx[ob_ctx[ob_wr]].first_word +
                                 WORD_W'(ctx[ob_ctx[ob_wr]].windows)))
  else $error("azr_det_engine: write outside the job's segment");

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req && !wr_grant |=> $stable(
      wr
  ) || !wr_req)
  else $error("azr_det_engine: write payload changed while waiting");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
