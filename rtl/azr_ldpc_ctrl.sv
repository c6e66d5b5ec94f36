// ============================================================================
// azr_ldpc_ctrl.sv : layered decoder schedule, interlocks and run control
// ============================================================================

module azr_ldpc_ctrl
  import azr_pkg::*;
#(
    parameter  int SLOTS          = 2,
    parameter  int BUFFER_ENTRIES = 8,
    parameter  int BEAT_W         = 5,
    localparam int INDEX_W        = 6,
    localparam int SHIFT_W        = azr_ldpc_table_pkg::SHIFT_W,
    localparam int CIRCULANT_W    = azr_ldpc_table_pkg::CIRCULANT_W,
    localparam int LAYER_SEQ_W    = 10,
    localparam int ITERATION_W    = ITER_W + 1,
    localparam int FILL_W         = $clog2(BUFFER_ENTRIES + 1),
    localparam int NUM_LAYERS     = azr_ldpc_code_pkg::NUM_LAYERS,
    localparam int NUM_CIRC       = azr_ldpc_code_pkg::NUM_CIRC,
    localparam int SIGN_DEPTH     = (NUM_CIRC / 2 + azr_ldpc_code_pkg::MAX_LAYER_SIZE) / SLOTS,
    localparam int SIGN_ADDR_W    = $clog2(SIGN_DEPTH)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Run at the lanes
    input  logic                                begin_valid,
    input  logic [ITERATION_W-1:0]              begin_cap,
    input  logic                                begin_no_early_stop,
    input  logic                                begin_memory,
    input  logic                                begin_stop,
    input  logic                                stop_request,
    output logic                                idle,
    output logic                                finish_valid,
    output logic [     ITER_W-1:0]              finish_iters,
    output logic                                finish_converged,
    output logic                                finish_stopped,
    input  logic                                release_run,
    output logic                                memory,
    // Posterior reads, issue clock
    output logic [      SLOTS-1:0]              reserve_valid,
    output logic [      SLOTS-1:0][  COL_W-1:0] reserve_col,
    output logic [      SLOTS-1:0]              rd_valid,
    output logic [      SLOTS-1:0][  COL_W-1:0] rd_col,
    // Read data, one clock after issue
    output logic                                read_memory,
    // Shifter input, two clocks after issue
    output logic [      SLOTS-1:0][SHIFT_W-1:0] read_shift,
    // Old signs, three clocks after issue
    output logic [      SLOTS-1:0]              sign_rd_valid,
    output logic                                sign_rd_iteration_parity,
    output logic                                sign_rd_layer_parity,
    output logic [SIGN_ADDR_W-1:0]              sign_rd_addr,
    // Old messages, four clocks after issue
    output logic [      SLOTS-1:0][INDEX_W-1:0] old_index,
    output logic                                old_zero,
    output logic                                old_layer_parity,
    // Check nodes, Q store and new signs, five clocks after issue
    output logic [      SLOTS-1:0]              check_valid,
    output logic                                check_first,
    output logic                                check_last,
    output logic                                check_layer_parity,
    output logic [      SLOTS-1:0][INDEX_W-1:0] check_index,
    output logic [            1:0]              check_buffer,
    output logic [     BEAT_W-1:0]              check_beat,
    output logic                                check_iteration_parity,
    output logic [SIGN_ADDR_W-1:0]              check_sign_addr,
    // Finished layer
    input  logic                                layer_done,
    input  logic                                layer_unsatisfied,
    output logic                                record_wr_valid,
    output logic                                record_wr_iteration_parity,
    output logic [            3:0]              record_wr_layer,
    output logic                                record_load_valid,
    output logic                                record_load_iteration_parity,
    output logic [            3:0]              record_load_layer,
    // Write-back
    output logic                                store_rd_valid,
    output logic [            1:0]              store_rd_buffer,
    output logic [     BEAT_W-1:0]              store_rd_beat,
    output logic                                update_valid,
    output logic [      SLOTS-1:0][INDEX_W-1:0] update_index,
    output logic                                update_layer_parity,
    input  logic [      SLOTS-1:0]              update_change,
    output logic [      SLOTS-1:0][SHIFT_W-1:0] update_shift,
    output logic [      SLOTS-1:0]              post_wr_valid,
    output logic                                post_wr_memory,
    output logic [      SLOTS-1:0][  COL_W-1:0] post_wr_col,
    input  logic [     FILL_W-1:0]              buffer_used,
    output logic [            1:0]              write_busy
);

  // ==========================================================================
  // Schedule tables
  // ==========================================================================


  typedef logic [NUM_LAYERS-1:0][SIGN_ADDR_W-1:0] layer_addr_t;
  typedef logic [NUM_LAYERS-1:0][BEAT_W-1:0] layer_beats_t;

  function automatic layer_addr_t build_sign_base();
    layer_addr_t base;
    int          sum  [2];
    sum[0] = 0;
    sum[1] = 0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      base[l] = SIGN_ADDR_W'(unsigned'(sum[l%2]));
      sum[l%2] += azr_ldpc_code_pkg::LAYER_SIZE[l] / SLOTS;
    end
    return base;
  endfunction

  function automatic layer_beats_t build_last_beat();
    layer_beats_t last;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      last[l] = BEAT_W'(unsigned'(azr_ldpc_table_pkg::last_beat(4'(l), SLOTS)));
    end
    return last;
  endfunction

  localparam layer_addr_t SIGN_BASE = build_sign_base();
  localparam layer_beats_t LAST_BEAT = build_last_beat();

  // ==========================================================================
  // Run state
  // ==========================================================================

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_DECODE = 2'd1,
    ST_FINISH = 2'd2
  } state_e;

  state_e                   state;
  logic   [ITERATION_W-1:0] cap_q;
  logic   [ITERATION_W-1:0] decided_iter;
  logic                     run_ended;
  logic                     converged_q;
  logic                     stopped_q;
  logic                     stop_pending;
  logic   [     ITER_W-1:0] iters_q;
  logic                     no_early_stop_q;
  logic   [            1:0] unsatisfied_flags;
  logic   [            1:0] changed_flags;

  assign idle             = (state == ST_IDLE);
  assign finish_valid     = (state == ST_FINISH);
  assign finish_iters     = iters_q;
  assign finish_converged = converged_q;
  assign finish_stopped   = stopped_q;

  // ==========================================================================
  // Read candidate and the beat after it
  // ==========================================================================

  logic                                candidate_valid;
  logic [      SLOTS-1:0]              candidate_remaining;
  logic [      SLOTS-1:0][  COL_W-1:0] candidate_col;
  logic [      SLOTS-1:0][SHIFT_W-1:0] candidate_shift;
  logic [            3:0]              candidate_layer;
  logic [     BEAT_W-1:0]              candidate_beat;
  logic [ITERATION_W-1:0]              candidate_iter;
  logic [LAYER_SEQ_W-1:0]              candidate_seq;
  logic [            1:0]              candidate_buffer;
  logic [SIGN_ADDR_W-1:0]              candidate_sign_addr;

  logic [CIRCULANT_W-1:0]              ahead_circulant;
  logic [            3:0]              ahead_layer;
  logic [     BEAT_W-1:0]              ahead_beat;
  logic [ITERATION_W-1:0]              ahead_iter;
  logic [LAYER_SEQ_W-1:0]              ahead_seq;
  logic [            1:0]              ahead_buffer;

  logic [ BLOCK_COLS-1:0]              pending;
  logic [LAYER_SEQ_W-1:0]              writeback_done;
  logic [      SLOTS-1:0]              issue;
  logic [      SLOTS-1:0]              allowed;
  logic                                gate;
  logic                                advance;

  always_comb begin
    logic first_ok;
    logic last_ok;
    first_ok = (candidate_beat != '0) || ((writeback_done + LAYER_SEQ_W'(2'd2)) >= candidate_seq);
    last_ok = (candidate_beat != LAST_BEAT[candidate_layer]) || ((writeback_done + LAYER_SEQ_W'(1'b1)) >= candidate_seq);
    gate = (state == ST_DECODE) && !run_ended && candidate_valid && (candidate_iter <= cap_q) && first_ok &&
           last_ok;
  end

  // Slots go in table order
  always_comb begin
    logic prior;
    prior = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      allowed[s] = 1'b0;
      if (candidate_remaining[s]) begin
        allowed[s] = gate && prior && !pending[candidate_col[s]];
        prior = allowed[s];
      end
    end
    issue   = allowed;
    advance = (state == ST_DECODE) && (!candidate_valid || ((candidate_remaining & ~issue) == '0));
  end

  // Only a slot that can go this clock holds its bank, so a stalled read never
  // keeps the write that it waits for out of the memory.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      reserve_valid[s] = allowed[s];
      reserve_col[s]   = candidate_col[s];
      rd_valid[s]      = issue[s];
      rd_col[s]        = candidate_col[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid     <= 1'b0;
      candidate_remaining <= '0;
      candidate_col       <= '0;
      candidate_shift     <= '0;
      candidate_layer     <= '0;
      candidate_beat      <= '0;
      candidate_iter      <= '0;
      candidate_seq       <= '0;
      candidate_buffer    <= '0;
      candidate_sign_addr <= '0;
      ahead_circulant     <= '0;
      ahead_layer         <= '0;
      ahead_beat          <= '0;
      ahead_iter          <= '0;
      ahead_seq           <= '0;
      ahead_buffer        <= '0;
    end else if (begin_valid) begin
      candidate_valid     <= 1'b0;
      candidate_remaining <= '0;
      ahead_circulant     <= '0;
      ahead_layer         <= '0;
      ahead_beat          <= '0;
      ahead_iter          <= ITERATION_W'(1'b1);
      ahead_seq           <= '0;
      ahead_buffer        <= '0;
    end else if (advance) begin
      candidate_valid <= 1'b1;
      candidate_remaining <= '1;
      for (int s = 0; s < SLOTS; s++) begin
        candidate_col[s]   <= azr_ldpc_table_pkg::CIRC_COL[ahead_circulant+CIRCULANT_W'(unsigned'(s))];
        candidate_shift[s] <= azr_ldpc_table_pkg::CIRC_SHIFT[ahead_circulant+CIRCULANT_W'(unsigned'(s))];
      end
      candidate_layer <= ahead_layer;
      candidate_beat <= ahead_beat;
      candidate_iter <= ahead_iter;
      candidate_seq <= ahead_seq;
      candidate_buffer <= ahead_buffer;
      candidate_sign_addr <= SIGN_BASE[ahead_layer] + SIGN_ADDR_W'(ahead_beat);
      ahead_circulant        <= (int'(ahead_circulant) == NUM_CIRC - SLOTS) ? '0 : ahead_circulant + CIRCULANT_W'(unsigned'(SLOTS));
      if (ahead_beat == LAST_BEAT[ahead_layer]) begin
        ahead_beat <= '0;
        ahead_layer <= ahead_layer + 1'b1;
        ahead_seq <= ahead_seq + 1'b1;
        ahead_buffer <= (ahead_buffer == 2'd2) ? 2'd0 : ahead_buffer + 1'b1;
        if (int'(ahead_layer) == NUM_LAYERS - 1) begin
          ahead_iter <= (ahead_iter == '1) ? ahead_iter : ahead_iter + 1'b1;
        end
      end else begin
        ahead_beat <= ahead_beat + 1'b1;
      end
    end else begin
      candidate_remaining <= candidate_remaining & ~issue;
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
    logic [SLOTS-1:0]              valid;
    logic                          memory;
    logic [SLOTS-1:0][SHIFT_W-1:0] shift;
    logic [SLOTS-1:0][INDEX_W-1:0] index;
    logic [3:0]                    layer;
    logic [BEAT_W-1:0]             beat;
    logic [SIGN_ADDR_W-1:0]        sign_addr;
    logic [ITERATION_W-1:0]        iter;
    logic                          first;
    logic                          last;
    logic [1:0]                    buffer;
  } read_tag_t;

  localparam int READ_STAGES = 7;

  read_tag_t                 read_issue;
  read_tag_t [READ_STAGES:1] read_stage;
  logic      [READ_STAGES:1] stage_owned;

  always_comb begin
    read_issue.valid  = issue;
    read_issue.memory = memory;
    read_issue.shift  = candidate_shift;
    for (int s = 0; s < SLOTS; s++) begin
      read_issue.index[s] = INDEX_W'(unsigned'(SLOTS * int'(candidate_beat) + s));
    end
    read_issue.layer = candidate_layer;
    read_issue.beat = candidate_beat;
    read_issue.sign_addr = candidate_sign_addr;
    read_issue.iter = candidate_iter;
    read_issue.first = issue[0] && (candidate_beat == '0);
    read_issue.last = issue[SLOTS-1] && (candidate_beat == LAST_BEAT[candidate_layer]);
    read_issue.buffer = candidate_buffer;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage <= '0;
    end else begin
      read_stage[1] <= read_issue;
      for (int n = 2; n <= READ_STAGES; n++) begin
        read_stage[n] <= read_stage[n-1];
      end
    end
  end

  always_comb begin
    for (int n = 1; n <= READ_STAGES; n++) begin
      stage_owned[n] = (|read_stage[n].valid) && (read_stage[n].memory == memory) && (state != ST_IDLE);
    end
  end

  assign read_memory = read_stage[1].memory;
  assign read_shift = read_stage[2].shift;

  assign sign_rd_valid = (!stage_owned[3] || (read_stage[3].iter == ITERATION_W'(1'b1))) ? '0 : read_stage[3].valid;
  assign sign_rd_iteration_parity = !read_stage[3].iter[0];
  assign sign_rd_layer_parity = read_stage[3].layer[0];
  assign sign_rd_addr = read_stage[3].sign_addr;

  assign old_index = read_stage[4].index;
  assign old_zero = (read_stage[4].iter == ITERATION_W'(1'b1));
  assign old_layer_parity = read_stage[4].layer[0];

  assign check_valid = stage_owned[5] ? read_stage[5].valid : '0;
  assign check_first = stage_owned[5] && read_stage[5].first;
  assign check_last = stage_owned[5] && read_stage[5].last;
  assign check_layer_parity = read_stage[5].layer[0];
  assign check_index = read_stage[5].index;
  assign check_buffer = read_stage[5].buffer;
  assign check_beat = read_stage[5].beat;
  assign check_iteration_parity = read_stage[5].iter[0];
  assign check_sign_addr = read_stage[5].sign_addr;

  // ==========================================================================
  // Layer records
  // ==========================================================================

  // The next layer's old record is loaded once the current layer's first
  // read has passed the old-message stage, and waits a clock for a record
  // write to the same RAM.
  logic       load_request;
  logic       load_iteration_parity;
  logic [3:0] load_layer;
  logic       layer_own;

  assign layer_own = layer_done && stage_owned[READ_STAGES];
  assign record_wr_valid = layer_own && read_stage[READ_STAGES].last;
  assign record_wr_iteration_parity = read_stage[READ_STAGES].iter[0];
  assign record_wr_layer = read_stage[READ_STAGES].layer;

  assign record_load_valid = load_request && !(record_wr_valid && (record_wr_iteration_parity == load_iteration_parity) &&
                                    (record_wr_layer[0] == load_layer[0]));
  assign record_load_iteration_parity = load_iteration_parity;
  assign record_load_layer = load_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_request <= 1'b0;
      load_iteration_parity <= 1'b0;
      load_layer <= '0;
    end else begin
      logic [            3:0] next_layer;
      logic [ITERATION_W-1:0] next_iter;
      next_layer = read_stage[4].layer + 1'b1;
      next_iter  = (int'(read_stage[4].layer) == NUM_LAYERS - 1) ? read_stage[4].iter + 1'b1 : read_stage[4].iter;
      if (stage_owned[4] && read_stage[4].first && (next_iter > ITERATION_W'(1'b1))) begin
        load_request <= 1'b1;
        load_iteration_parity <= !next_iter[0];
        load_layer <= next_layer;
      end else if (record_load_valid || begin_valid) begin
        load_request <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================

  logic                   stage2_valid;
  logic                   stage2_iter_end;
  logic [ITERATION_W-1:0] stage2_iter;

  azr_ldpc_writeback #(
      .SLOTS         (SLOTS),
      .BUFFER_ENTRIES(BUFFER_ENTRIES),
      .BEAT_W        (BEAT_W)
  ) u_writeback (
      .clk                (clk),
      .rst_n              (rst_n),
      .begin_valid        (begin_valid),
      .active             ((state == ST_DECODE) && !run_ended),
      .memory             (memory),
      .decided_iter       (decided_iter),
      .push               (record_wr_valid && (state == ST_DECODE)),
      .push_layer         (read_stage[READ_STAGES].layer),
      .push_iter          (read_stage[READ_STAGES].iter),
      .push_buffer        (read_stage[READ_STAGES].buffer),
      .buffer_used        (buffer_used),
      .writeback_done     (writeback_done),
      .store_rd_valid     (store_rd_valid),
      .store_rd_buffer    (store_rd_buffer),
      .store_rd_beat      (store_rd_beat),
      .update_valid       (update_valid),
      .update_index       (update_index),
      .update_layer_parity(update_layer_parity),
      .update_shift       (update_shift),
      .stage2_valid       (stage2_valid),
      .stage2_iter_end    (stage2_iter_end),
      .stage2_iter        (stage2_iter),
      .post_wr_valid      (post_wr_valid),
      .post_wr_memory     (post_wr_memory),
      .post_wr_col        (post_wr_col),
      .write_busy         (write_busy)
  );

  // ==========================================================================
  // Write-pending marks
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (begin_valid) begin
      pending <= '0;
    end else begin
      logic [BLOCK_COLS-1:0] set;
      logic [BLOCK_COLS-1:0] clr;
      set = '0;
      clr = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (issue[s]) begin
          set[candidate_col[s]] = 1'b1;
        end
        if (post_wr_valid[s] && (post_wr_memory == memory)) begin
          clr[post_wr_col[s]] = 1'b1;
        end
      end
      pending <= (pending | set) & ~clr;
    end
  end

  // ==========================================================================
  // Iteration outcome
  // ==========================================================================

  logic decide;
  logic clean_now;
  logic start_iter;

  assign start_iter = issue[0] && (candidate_beat == '0) && (candidate_layer == '0);
  assign decide = stage2_valid && stage2_iter_end && (state == ST_DECODE);
  assign clean_now  = !unsatisfied_flags[stage2_iter[0]] && !changed_flags[stage2_iter[0]] && !(|update_change);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsatisfied_flags <= '0;
      changed_flags     <= '0;
      decided_iter      <= '0;
      run_ended         <= 1'b0;
      converged_q       <= 1'b0;
      stopped_q         <= 1'b0;
      stop_pending      <= 1'b0;
      iters_q           <= '0;
    end else if (begin_valid) begin
      unsatisfied_flags <= '0;
      changed_flags     <= '0;
      decided_iter      <= '0;
      run_ended         <= 1'b0;
      converged_q       <= 1'b0;
      stopped_q         <= 1'b0;
      stop_pending      <= begin_stop;
      iters_q           <= '0;
    end else begin
      logic [1:0] unsatisfied_next;
      logic [1:0] changed_next;
      logic       stop_now;
      unsatisfied_next = unsatisfied_flags;
      changed_next = changed_flags;
      if (start_iter) begin
        unsatisfied_next[candidate_iter[0]] = 1'b0;
        changed_next[candidate_iter[0]] = 1'b0;
      end
      if (layer_own && layer_unsatisfied) begin
        unsatisfied_next[read_stage[READ_STAGES].iter[0]] = 1'b1;
      end
      if (stage2_valid && (|update_change)) begin
        changed_next[stage2_iter[0]] = 1'b1;
      end
      unsatisfied_flags  <= unsatisfied_next;
      changed_flags    <= changed_next;
      stop_now = stop_pending || stop_request;
      if (stop_request && !run_ended) begin
        stop_pending <= 1'b1;
      end
      if (decide && !run_ended) begin
        decided_iter <= stage2_iter;
        if ((clean_now && !no_early_stop_q) || (stage2_iter >= cap_q) || stop_now) begin
          run_ended   <= 1'b1;
          converged_q <= clean_now;
          stopped_q   <= stop_now;
          iters_q     <= ITER_W'(stage2_iter);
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
          if (run_ended) begin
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
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_pending_interlock :
    assert property (@(posedge clk) disable iff (!rst_n) issue[s] |-> !pending[candidate_col[s]])
    else $error("azr_ldpc_ctrl: read of column %0d with a write pending", candidate_col[s]);

    a_write_was_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (post_wr_valid[s] && (post_wr_memory == memory) && (state != ST_IDLE)) |-> pending[post_wr_col[s]])
    else $error("azr_ldpc_ctrl: write of column %0d that was not pending", post_wr_col[s]);

    a_read_col_range :
    assert property (@(posedge clk) disable iff (!rst_n) issue[s] |-> (int'(candidate_col[s]) < BLOCK_COLS))
    else $error("azr_ldpc_ctrl: read column %0d out of range", candidate_col[s]);
  end

  a_circ_range :
  assert property (@(posedge clk) disable iff (!rst_n) (int'(ahead_circulant) <= NUM_CIRC - SLOTS))
  else $error("azr_ldpc_ctrl: circulant index %0d out of range", ahead_circulant);


  a_sign_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|issue) |-> (int'(candidate_sign_addr) < SIGN_DEPTH))
  else $error("azr_ldpc_ctrl: sign address %0d out of range", candidate_sign_addr);



  a_fin_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n) layer_done |-> (|read_stage[READ_STAGES].valid && read_stage[READ_STAGES].last))
  else $error("azr_ldpc_ctrl: finished layer out of step with the read pipeline");

  a_old_iteration_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_iter |-> ((candidate_iter <= ITERATION_W'(2'd2)) || (decided_iter + ITERATION_W'(2'd2) >= candidate_iter)))
  else
    $error(
        "azr_ldpc_ctrl: iteration %0d started before iteration %0d was decided",
        candidate_iter,
        candidate_iter - 2
    );

  a_begin_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) begin_valid |-> (state == ST_IDLE))
  else $error("azr_ldpc_ctrl: run begun while another is at the lanes");

  a_begin_other_memory :
  assert property (@(posedge clk) disable iff (!rst_n) begin_valid |-> !(write_busy[begin_memory]))
  else $error("azr_ldpc_ctrl: run begun on a memory with write-backs in flight");

  a_at_least_one_iteration :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_FINISH) |-> (iters_q != '0))
  else $error("azr_ldpc_ctrl: run finished without an iteration");

  a_stopped_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_FINISH) && !stopped_q && no_early_stop_q |-> ITERATION_W'(iters_q) == cap_q)
  else $error("azr_ldpc_ctrl: run without early stopping ended before its cap");
`endif

endmodule
