// ============================================================================
// azr_ldpc_ctrl.sv : layered decoder schedule, interlocks and run control
// ============================================================================

module azr_ldpc_ctrl
  import azr_pkg::*;
#(
    parameter  int NSLOT       = 2,
    parameter  int NWB         = 8,
    parameter  int BEAT_W      = 5,
    localparam int IDX_W       = 6,
    localparam int SHIFT_W     = 8,
    localparam int G_W         = 10,
    localparam int LSEQ_W      = 10,
    localparam int IT_W        = ITER_W + 1,
    localparam int WB_W        = $clog2(NWB + 1),
    localparam int NUM_LAYERS  = azr_ldpc_code_pkg::NUM_LAYERS,
    localparam int NUM_CIRC    = azr_ldpc_code_pkg::NUM_CIRC,
    localparam int SIGN_DEPTH  = (NUM_CIRC / 2 + azr_ldpc_code_pkg::MAX_LAYER_SIZE) / NSLOT,
    localparam int SIGN_ADDR_W = $clog2(SIGN_DEPTH)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Run at the lanes
    input  logic                                              begin_valid,
    input  logic               [       IT_W-1:0]              begin_cap,
    input  logic                                              begin_no_early_stop,
    input  logic                                              begin_memory,
    input  logic                                              begin_stop,
    input  logic                                              stop_request,
    output logic                                              idle,
    output logic                                              finish_valid,
    output logic               [     ITER_W-1:0]              finish_iters,
    output logic                                              finish_converged,
    output logic                                              finish_stopped,
    input  logic                                              release_run,
    output logic                                              memory,
    // Posterior reads, issue clock
    output logic               [      NSLOT-1:0]              resv_valid,
    output logic               [      NSLOT-1:0][  COL_W-1:0] resv_col,
    output logic               [      NSLOT-1:0]              rd_valid,
    output logic               [      NSLOT-1:0][  COL_W-1:0] rd_col,
    // Read data, one clock after issue
    output logic                                              r1_memory,
    // Shifter input, two clocks after issue
    output logic               [      NSLOT-1:0][SHIFT_W-1:0] r2_shift,
    // Old signs, three clocks after issue
    output logic               [      NSLOT-1:0]              sg_rd_valid,
    output logic                                              sg_rd_ipar,
    output logic                                              sg_rd_lpar,
    output logic               [SIGN_ADDR_W-1:0]              sg_rd_addr,
    // Old messages, four clocks after issue
    output logic               [      NSLOT-1:0][  IDX_W-1:0] rold_k,
    output logic                                              rold_zero,
    output logic                                              rold_lpar,
    // Check nodes, Q store and new signs, five clocks after issue
    output logic               [      NSLOT-1:0]              r5_valid,
    output logic                                              r5_first,
    output logic                                              r5_last,
    output logic                                              r5_lpar,
    output logic               [      NSLOT-1:0][  IDX_W-1:0] r5_k,
    output logic               [            1:0]              r5_qbuf,
    output logic               [     BEAT_W-1:0]              r5_beat,
    output logic                                              r5_ipar,
    output logic               [SIGN_ADDR_W-1:0]              r5_saddr,
    // Finished layer
    input  logic                                              fin_valid,
    input  logic                                              fin_unsat,
    output logic                                              rec_wr_valid,
    output logic                                              rec_wr_ipar,
    output logic               [            3:0]              rec_wr_layer,
    output logic                                              rec_ld_valid,
    output logic                                              rec_ld_ipar,
    output logic               [            3:0]              rec_ld_layer,
    // Write-back
    output logic                                              w0_valid,
    output logic               [            1:0]              w0_qbuf,
    output logic               [     BEAT_W-1:0]              w0_beat,
    output logic                                              w1_valid,
    output logic               [      NSLOT-1:0][  IDX_W-1:0] w1_k,
    output logic                                              w1_lpar,
    input  logic               [      NSLOT-1:0]              w2_change,
    output logic               [      NSLOT-1:0][SHIFT_W-1:0] w2_shift,
    output logic               [      NSLOT-1:0]              w4_valid,
    output logic                                              w4_memory,
    output logic               [      NSLOT-1:0][  COL_W-1:0] w4_col,
    input  logic               [       WB_W-1:0]              wb_used,
    output logic               [            1:0]              write_busy
);

  // ==========================================================================
  // Schedule tables
  // ==========================================================================


  localparam int G_RANGE = 1 << G_W;

  typedef logic [G_RANGE-1:0][COL_W-1:0] circ_col_t;
  typedef logic [G_RANGE-1:0][SHIFT_W-1:0] circ_shift_t;
  typedef logic [NUM_LAYERS-1:0][SIGN_ADDR_W-1:0] layer_addr_t;
  typedef logic [NUM_LAYERS-1:0][BEAT_W-1:0] layer_beats_t;

  // The circulant tables cover the whole index range, zero past the last
  // circulant, so no lookup can fall off the end of the package table.
  function automatic circ_col_t build_circ_col();
    circ_col_t table_col;
    table_col = '0;
    for (int g = 0; g < NUM_CIRC; g++) begin
      table_col[g] = COL_W'(unsigned'(azr_ldpc_code_pkg::CIRC_COL[g]));
    end
    return table_col;
  endfunction

  function automatic circ_shift_t build_circ_shift();
    circ_shift_t table_shift;
    table_shift = '0;
    for (int g = 0; g < NUM_CIRC; g++) begin
      table_shift[g] = SHIFT_W'(unsigned'(azr_ldpc_code_pkg::CIRC_SHIFT[g]));
    end
    return table_shift;
  endfunction

  function automatic layer_addr_t build_sign_base();
    layer_addr_t base;
    int          sum  [2];
    sum[0] = 0;
    sum[1] = 0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      base[l] = SIGN_ADDR_W'(unsigned'(sum[l%2]));
      sum[l%2] += azr_ldpc_code_pkg::LAYER_SIZE[l] / NSLOT;
    end
    return base;
  endfunction

  function automatic layer_beats_t build_last_beat();
    layer_beats_t last;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      last[l] = BEAT_W'(unsigned'(azr_ldpc_code_pkg::LAYER_SIZE[l] / NSLOT - 1));
    end
    return last;
  endfunction

  localparam circ_col_t CIRC_COL = build_circ_col();
  localparam circ_shift_t CIRC_SHIFT = build_circ_shift();
  localparam layer_addr_t SIGN_BASE = build_sign_base();
  localparam layer_beats_t LAST_BEAT = build_last_beat();

  function automatic logic [G_W-1:0] start_of(logic [3:0] layer);
    return G_W'(unsigned'(azr_ldpc_code_pkg::LAYER_START[layer]));
  endfunction

  // ==========================================================================
  // Run state
  // ==========================================================================

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_DECODE = 2'd1,
    ST_FINISH = 2'd2
  } state_e;

  state_e              state;
  logic   [  IT_W-1:0] cap_q;
  logic   [  IT_W-1:0] dec_iter;
  logic                dec_stop;
  logic                converged_q;
  logic                stopped_q;
  logic                stop_pending;
  logic   [ITER_W-1:0] iters_q;
  logic                no_early_stop_q;
  logic   [       1:0] unsat_f;
  logic   [       1:0] chg_f;

  assign idle             = (state == ST_IDLE);
  assign finish_valid     = (state == ST_FINISH);
  assign finish_iters     = iters_q;
  assign finish_converged = converged_q;
  assign finish_stopped   = stopped_q;

  // ==========================================================================
  // Read candidate and the beat after it
  // ==========================================================================

  logic                                 cand_valid;
  logic [       NSLOT-1:0]              cand_rem;
  logic [       NSLOT-1:0][  COL_W-1:0] cand_col;
  logic [       NSLOT-1:0][SHIFT_W-1:0] cand_shift;
  logic [             3:0]              cand_layer;
  logic [      BEAT_W-1:0]              cand_beat;
  logic [        IT_W-1:0]              cand_iter;
  logic [      LSEQ_W-1:0]              cand_seq;
  logic [             1:0]              cand_qbuf;
  logic [ SIGN_ADDR_W-1:0]              cand_saddr;

  logic [         G_W-1:0]              a_g;
  logic [             3:0]              a_layer;
  logic [      BEAT_W-1:0]              a_beat;
  logic [        IT_W-1:0]              a_iter;
  logic [      LSEQ_W-1:0]              a_seq;
  logic [             1:0]              a_qbuf;

  logic [  BLOCK_COLS-1:0]              pend;
  logic [      LSEQ_W-1:0]              wb_done;
  logic [       NSLOT-1:0]              iss;
  logic [       NSLOT-1:0]              can;
  logic                                 gate;
  logic                                 advance;

  always_comb begin
    logic first_ok;
    logic last_ok;
    first_ok = (cand_beat != '0) || ((wb_done + LSEQ_W'(2'd2)) >= cand_seq);
    last_ok = (cand_beat != LAST_BEAT[cand_layer]) || ((wb_done + LSEQ_W'(1'b1)) >= cand_seq);
    gate = (state == ST_DECODE) && !dec_stop && cand_valid && (cand_iter <= cap_q) && first_ok &&
           last_ok;
  end

  // Slots go in table order
  always_comb begin
    logic prior;
    prior = 1'b1;
    for (int s = 0; s < NSLOT; s++) begin
      can[s] = 1'b0;
      if (cand_rem[s]) begin
        can[s] = gate && prior && !pend[cand_col[s]];
        prior  = can[s];
      end
    end
    iss     = can;
    advance = (state == ST_DECODE) && (!cand_valid || ((cand_rem & ~iss) == '0));
  end

  // Only a slot that can go this clock holds its bank, so a stalled read never
  // keeps the write that it waits for out of the memory.
  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      resv_valid[s] = can[s];
      resv_col[s]   = cand_col[s];
      rd_valid[s]   = iss[s];
      rd_col[s]     = cand_col[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_rem   <= '0;
      cand_col   <= '0;
      cand_shift <= '0;
      cand_layer <= '0;
      cand_beat  <= '0;
      cand_iter  <= '0;
      cand_seq   <= '0;
      cand_qbuf  <= '0;
      cand_saddr <= '0;
      a_g        <= '0;
      a_layer    <= '0;
      a_beat     <= '0;
      a_iter     <= '0;
      a_seq      <= '0;
      a_qbuf     <= '0;
    end else if (begin_valid) begin
      cand_valid <= 1'b0;
      cand_rem   <= '0;
      a_g        <= '0;
      a_layer    <= '0;
      a_beat     <= '0;
      a_iter     <= IT_W'(1'b1);
      a_seq      <= '0;
      a_qbuf     <= '0;
    end else if (advance) begin
      cand_valid <= 1'b1;
      cand_rem   <= '1;
      for (int s = 0; s < NSLOT; s++) begin
        cand_col[s]   <= CIRC_COL[a_g+G_W'(unsigned'(s))];
        cand_shift[s] <= CIRC_SHIFT[a_g+G_W'(unsigned'(s))];
      end
      cand_layer <= a_layer;
      cand_beat  <= a_beat;
      cand_iter  <= a_iter;
      cand_seq   <= a_seq;
      cand_qbuf  <= a_qbuf;
      cand_saddr <= SIGN_BASE[a_layer] + SIGN_ADDR_W'(a_beat);
      a_g        <= (int'(a_g) == NUM_CIRC - NSLOT) ? '0 : a_g + G_W'(unsigned'(NSLOT));
      if (a_beat == LAST_BEAT[a_layer]) begin
        a_beat  <= '0;
        a_layer <= a_layer + 1'b1;
        a_seq   <= a_seq + 1'b1;
        a_qbuf  <= (a_qbuf == 2'd2) ? 2'd0 : a_qbuf + 1'b1;
        if (int'(a_layer) == NUM_LAYERS - 1) begin
          a_iter <= (a_iter == '1) ? a_iter : a_iter + 1'b1;
        end
      end else begin
        a_beat <= a_beat + 1'b1;
      end
    end else begin
      cand_rem <= cand_rem & ~iss;
    end
  end

  // ==========================================================================
  // Read pipeline tags
  // ==========================================================================

  // Every tag carries the posterior memory of its run. Reads that the last
  // iteration of a run issued past its outcome reach the check nodes after the
  // next run has started, and the memory tells them apart so they update
  // nothing.
  typedef struct packed {
    logic [NSLOT-1:0]              valid;
    logic                          memory;
    logic [NSLOT-1:0][SHIFT_W-1:0] shift;
    logic [NSLOT-1:0][IDX_W-1:0]   k;
    logic [3:0]                    layer;
    logic [BEAT_W-1:0]             beat;
    logic [SIGN_ADDR_W-1:0]        saddr;
    logic [IT_W-1:0]               iter;
    logic                          first;
    logic                          last;
    logic [1:0]                    qbuf;
  } rtag_t;

  localparam int RSTAGES = 7;

  rtag_t             r0;
  rtag_t [RSTAGES:1] r;
  logic  [RSTAGES:1] r_own;

  always_comb begin
    r0.valid  = iss;
    r0.memory = memory;
    r0.shift  = cand_shift;
    for (int s = 0; s < NSLOT; s++) begin
      r0.k[s] = IDX_W'(unsigned'(NSLOT * int'(cand_beat) + s));
    end
    r0.layer = cand_layer;
    r0.beat  = cand_beat;
    r0.saddr = cand_saddr;
    r0.iter  = cand_iter;
    r0.first = iss[0] && (cand_beat == '0);
    r0.last  = iss[NSLOT-1] && (cand_beat == LAST_BEAT[cand_layer]);
    r0.qbuf  = cand_qbuf;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r <= '0;
    end else begin
      r[1] <= r0;
      for (int n = 2; n <= RSTAGES; n++) begin
        r[n] <= r[n-1];
      end
    end
  end

  always_comb begin
    for (int n = 1; n <= RSTAGES; n++) begin
      r_own[n] = (|r[n].valid) && (r[n].memory == memory) && (state != ST_IDLE);
    end
  end

  assign r1_memory   = r[1].memory;
  assign r2_shift    = r[2].shift;

  assign sg_rd_valid = (!r_own[3] || (r[3].iter == IT_W'(1'b1))) ? '0 : r[3].valid;
  assign sg_rd_ipar  = !r[3].iter[0];
  assign sg_rd_lpar  = r[3].layer[0];
  assign sg_rd_addr  = r[3].saddr;

  assign rold_k      = r[4].k;
  assign rold_zero   = (r[4].iter == IT_W'(1'b1));
  assign rold_lpar   = r[4].layer[0];

  assign r5_valid    = r_own[5] ? r[5].valid : '0;
  assign r5_first    = r_own[5] && r[5].first;
  assign r5_last     = r_own[5] && r[5].last;
  assign r5_lpar     = r[5].layer[0];
  assign r5_k        = r[5].k;
  assign r5_qbuf     = r[5].qbuf;
  assign r5_beat     = r[5].beat;
  assign r5_ipar     = r[5].iter[0];
  assign r5_saddr    = r[5].saddr;

  // ==========================================================================
  // Layer records
  // ==========================================================================

  // The next layer's old record is loaded once the current layer's first
  // read has passed the old-message stage, and waits a clock for a record
  // write to the same RAM.
  logic       ld_req;
  logic       ld_ipar;
  logic [3:0] ld_layer;
  logic       layer_own;

  assign layer_own = fin_valid && r_own[RSTAGES];
  assign rec_wr_valid = layer_own && r[RSTAGES].last;
  assign rec_wr_ipar = r[RSTAGES].iter[0];
  assign rec_wr_layer = r[RSTAGES].layer;

  assign rec_ld_valid = ld_req && !(rec_wr_valid && (rec_wr_ipar == ld_ipar) &&
                                    (rec_wr_layer[0] == ld_layer[0]));
  assign rec_ld_ipar = ld_ipar;
  assign rec_ld_layer = ld_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_req   <= 1'b0;
      ld_ipar  <= 1'b0;
      ld_layer <= '0;
    end else begin
      logic [     3:0] next_layer;
      logic [IT_W-1:0] next_iter;
      next_layer = r[4].layer + 1'b1;
      next_iter  = (int'(r[4].layer) == NUM_LAYERS - 1) ? r[4].iter + 1'b1 : r[4].iter;
      if (r_own[4] && r[4].first && (next_iter > IT_W'(1'b1))) begin
        ld_req   <= 1'b1;
        ld_ipar  <= !next_iter[0];
        ld_layer <= next_layer;
      end else if (rec_ld_valid || begin_valid) begin
        ld_req <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write-back queue
  // ==========================================================================

  localparam int WBQ_DEPTH = 4;

  typedef struct packed {
    logic [3:0]      layer;
    logic [IT_W-1:0] iter;
    logic [1:0]      qbuf;
  } wbq_t;

  wbq_t [WBQ_DEPTH-1:0] wbq;
  logic [          1:0] wbq_head;
  logic [          1:0] wbq_tail;
  logic [          2:0] wbq_count;
  logic                 wbq_push;
  logic                 wbq_pop;
  logic [   BEAT_W-1:0] wb_beat;
  wbq_t                 head;
  logic                 credit_ok;
  logic                 w0_go;

  typedef struct packed {
    logic                          valid;
    logic                          memory;
    logic [3:0]                    layer;
    logic [BEAT_W-1:0]             beat;
    logic [IT_W-1:0]               iter;
    logic                          iter_end;
    logic [G_W-1:0]                g;
    logic [NSLOT-1:0][COL_W-1:0]   col;
    logic [NSLOT-1:0][SHIFT_W-1:0] shift;
  } wtag_t;

  wtag_t [4:1] w;

  assign wbq_push = rec_wr_valid && (state == ST_DECODE);
  assign head     = wbq[wbq_head];

  always_comb begin
    int inflight;
    inflight = 0;
    for (int n = 1; n <= 4; n++) begin
      inflight += w[n].valid ? NSLOT : 0;
    end
    credit_ok = (NWB - int'(wb_used) - inflight) >= NSLOT;
  end

  assign w0_go    = (state == ST_DECODE) && !dec_stop && (wbq_count != '0) && credit_ok &&
                    (head.iter <= dec_iter + IT_W'(1'b1));
  assign wbq_pop = w0_go && (wb_beat == LAST_BEAT[head.layer]);
  assign w0_valid = w0_go;
  assign w0_qbuf = head.qbuf;
  assign w0_beat = wb_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbq       <= '0;
      wbq_head  <= '0;
      wbq_tail  <= '0;
      wbq_count <= '0;
      wb_beat   <= '0;
      wb_done   <= '0;
    end else if (begin_valid) begin
      wbq_head  <= '0;
      wbq_tail  <= '0;
      wbq_count <= '0;
      wb_beat   <= '0;
      wb_done   <= '0;
    end else begin
      if (wbq_push) begin
        wbq[wbq_tail] <= '{layer: r[RSTAGES].layer, iter: r[RSTAGES].iter, qbuf: r[RSTAGES].qbuf};
        wbq_tail      <= wbq_tail + 1'b1;
      end
      if (w0_go) begin
        wb_beat <= wbq_pop ? '0 : wb_beat + 1'b1;
      end
      if (wbq_pop) begin
        wbq_head <= wbq_head + 1'b1;
        wb_done  <= wb_done + 1'b1;
      end
      wbq_count <= wbq_count + 3'(wbq_push) - 3'(wbq_pop);
    end
  end

  // ==========================================================================
  // Write-back pipeline tags
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w <= '0;
    end else begin
      w[1].valid    <= w0_go;
      w[1].memory   <= memory;
      w[1].layer    <= head.layer;
      w[1].beat     <= wb_beat;
      w[1].iter     <= head.iter;
      w[1].iter_end <= wbq_pop && (int'(head.layer) == NUM_LAYERS - 1);
      w[1].g        <= start_of(head.layer) + G_W'(unsigned'(NSLOT * int'(wb_beat)));
      w[1].col      <= '0;
      w[1].shift    <= '0;
      w[2]          <= w[1];
      for (int s = 0; s < NSLOT; s++) begin
        w[2].col[s]   <= CIRC_COL[w[1].g+G_W'(unsigned'(s))];
        w[2].shift[s] <= SHIFT_W'(unsigned'(-int'(CIRC_SHIFT[w[1].g+G_W'(unsigned'(s))])));
      end
      w[3] <= w[2];
      w[4] <= w[3];
    end
  end

  assign w1_valid  = w[1].valid;
  assign w1_lpar   = w[1].layer[0];
  assign w4_memory = w[4].memory;
  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      w1_k[s]     = IDX_W'(unsigned'(NSLOT * int'(w[1].beat) + s));
      w2_shift[s] = w[2].shift[s];
      w4_valid[s] = w[4].valid;
      w4_col[s]   = w[4].col[s];
    end
  end

  always_comb begin
    write_busy = '0;
    for (int n = 1; n <= 4; n++) begin
      if (w[n].valid) begin
        write_busy[w[n].memory] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write-pending marks
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= '0;
    end else if (begin_valid) begin
      pend <= '0;
    end else begin
      logic [BLOCK_COLS-1:0] set;
      logic [BLOCK_COLS-1:0] clr;
      set = '0;
      clr = '0;
      for (int s = 0; s < NSLOT; s++) begin
        if (iss[s]) begin
          set[cand_col[s]] = 1'b1;
        end
        if (w4_valid[s] && (w[4].memory == memory)) begin
          clr[w4_col[s]] = 1'b1;
        end
      end
      pend <= (pend | set) & ~clr;
    end
  end

  // ==========================================================================
  // Iteration outcome
  // ==========================================================================

  logic decide;
  logic clean_now;
  logic start_iter;

  assign start_iter = iss[0] && (cand_beat == '0) && (cand_layer == '0);
  assign decide     = w[2].valid && w[2].iter_end && (state == ST_DECODE);
  assign clean_now  = !unsat_f[w[2].iter[0]] && !chg_f[w[2].iter[0]] && !(|w2_change);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_f      <= '0;
      chg_f        <= '0;
      dec_iter     <= '0;
      dec_stop     <= 1'b0;
      converged_q  <= 1'b0;
      stopped_q    <= 1'b0;
      stop_pending <= 1'b0;
      iters_q      <= '0;
    end else if (begin_valid) begin
      unsat_f      <= '0;
      chg_f        <= '0;
      dec_iter     <= '0;
      dec_stop     <= 1'b0;
      converged_q  <= 1'b0;
      stopped_q    <= 1'b0;
      stop_pending <= begin_stop;
      iters_q      <= '0;
    end else begin
      logic [1:0] unsat_n;
      logic [1:0] chg_n;
      logic       stop_now;
      unsat_n = unsat_f;
      chg_n   = chg_f;
      if (start_iter) begin
        unsat_n[cand_iter[0]] = 1'b0;
        chg_n[cand_iter[0]]   = 1'b0;
      end
      if (layer_own && fin_unsat) begin
        unsat_n[r[RSTAGES].iter[0]] = 1'b1;
      end
      if (w[2].valid && (|w2_change)) begin
        chg_n[w[2].iter[0]] = 1'b1;
      end
      unsat_f  <= unsat_n;
      chg_f    <= chg_n;
      stop_now = stop_pending || stop_request;
      if (stop_request && !dec_stop) begin
        stop_pending <= 1'b1;
      end
      if (decide && !dec_stop) begin
        dec_iter <= w[2].iter;
        if ((clean_now && !no_early_stop_q) || (w[2].iter >= cap_q) || stop_now) begin
          dec_stop    <= 1'b1;
          converged_q <= clean_now;
          stopped_q   <= stop_now;
          iters_q     <= ITER_W'(w[2].iter);
        end
      end
    end
  end

  // ==========================================================================
  // Run control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      cap_q           <= '0;
      no_early_stop_q <= 1'b0;
      memory          <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (begin_valid) begin
            state           <= ST_DECODE;
            cap_q           <= begin_cap;
            no_early_stop_q <= begin_no_early_stop;
            memory          <= begin_memory;
          end
        end
        ST_DECODE: begin
          if (dec_stop) begin
            state <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (release_run) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot_checks
    a_pending_interlock :
    assert property (@(posedge clk) disable iff (!rst_n) iss[s] |-> !pend[cand_col[s]])
    else $error("azr_ldpc_ctrl: read of column %0d with a write pending", cand_col[s]);

    a_write_was_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (w4_valid[s] && (w[4].memory == memory) && (state != ST_IDLE)) |-> pend[w4_col[s]])
    else $error("azr_ldpc_ctrl: write of column %0d that was not pending", w4_col[s]);

    a_read_col_range :
    assert property (@(posedge clk) disable iff (!rst_n) iss[s] |-> (int'(cand_col[s]) < BLOCK_COLS))
    else $error("azr_ldpc_ctrl: read column %0d out of range", cand_col[s]);
  end

  a_circ_range :
  assert property (@(posedge clk) disable iff (!rst_n) (int'(a_g) <= NUM_CIRC - NSLOT))
  else $error("azr_ldpc_ctrl: circulant index %0d out of range", a_g);

  a_write_circ_range :
  assert property (@(posedge clk) disable iff (!rst_n) w[1].valid |-> (int'(w[1].g) <= NUM_CIRC - NSLOT))
  else $error("azr_ldpc_ctrl: write-back circulant index %0d out of range", w[1].g);

  a_sign_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|iss) |-> (int'(cand_saddr) < SIGN_DEPTH))
  else $error("azr_ldpc_ctrl: sign address %0d out of range", cand_saddr);

  a_wbq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wbq_push |-> ((int'(wbq_count) < WBQ_DEPTH) || wbq_pop))
  else $error("azr_ldpc_ctrl: write-back queue overflow");

  a_wbq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wbq_pop |-> (wbq_count != '0))
  else $error("azr_ldpc_ctrl: write-back queue underflow");

  a_fin_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> (|r[RSTAGES].valid && r[RSTAGES].last))
  else $error("azr_ldpc_ctrl: finished layer out of step with the read pipeline");

  a_old_iteration_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_iter |-> ((cand_iter <= IT_W'(2'd2)) || (dec_iter + IT_W'(2'd2) >= cand_iter)))
  else
    $error(
        "azr_ldpc_ctrl: iteration %0d started before iteration %0d was decided",
        cand_iter,
        cand_iter - 2
    );

  a_begin_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) begin_valid |-> (state == ST_IDLE))
  else $error("azr_ldpc_ctrl: run begun while another is at the lanes");

  a_begin_other_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      begin_valid |-> !(write_busy[begin_memory]))
  else $error("azr_ldpc_ctrl: run begun on a memory with write-backs in flight");

  a_at_least_one_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_FINISH) |-> (iters_q != '0))
  else $error("azr_ldpc_ctrl: run finished without an iteration");

  a_stopped_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_FINISH) && !stopped_q && no_early_stop_q |-> IT_W'(iters_q) == cap_q)
  else $error("azr_ldpc_ctrl: run without early stopping ended before its cap");
`endif

endmodule
