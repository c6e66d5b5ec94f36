// ============================================================================
// azr_ldpc_ctrl.sv : layered decoder schedule, interlocks and run control
// ============================================================================

module azr_ldpc_ctrl
  import azr_pkg::*;
#(
    parameter  int SLOTS          = 2,
    parameter  int BUFFER_ENTRIES = 16,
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
    // Runs at the lanes, one context per posterior memory
    input  logic                                begin_valid,
    input  logic [ITERATION_W-1:0]              begin_cap,
    input  logic                                begin_no_early_stop,
    input  logic [            3:0]              begin_norm,
    input  logic                                begin_memory,
    input  logic                                begin_stop,
    input  logic [            1:0]              stop_request,
    input  logic [            1:0]              yield_request,
    output logic                                lanes_free,
    output logic                                lanes_closing,
    output logic [            1:0]              context_idle,
    output logic [            1:0]              context_issuing,
    output logic [            1:0]              finish_valid,
    output logic [            1:0][ ITER_W-1:0] finish_iters,
    output logic [            1:0]              finish_converged,
    output logic [            1:0]              finish_stopped,
    output logic [            1:0]              finish_yielded,
    input  logic [            1:0]              release_run,
    output logic                                memory,
    output logic [            3:0]              norm,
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
    input  logic [            1:0][ FILL_W-1:0] buffer_used,
    output logic [            1:0]              write_busy
);

  // ==========================================================================
  // Schedule tables
  // ==========================================================================


  // The marks cover every value of a column index, so no lookup can pass
  // their end. Marks past the last column are never set.
  localparam int COL_RANGE = 1 << COL_W;

  typedef logic [NUM_LAYERS-1:0][SIGN_ADDR_W-1:0] layer_addr_t;
  typedef logic [NUM_LAYERS-1:0][BEAT_W-1:0] layer_beats_t;

  // Elaboration-time table, no logic of its own
  // verilator coverage_off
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
  // verilator coverage_on

  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic layer_beats_t build_last_beat();
    layer_beats_t last;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      last[l] = BEAT_W'(unsigned'(azr_ldpc_table_pkg::last_beat(4'(l), SLOTS)));
    end
    return last;
  endfunction
  // verilator coverage_on

  localparam layer_addr_t SIGN_BASE = build_sign_base();
  localparam layer_beats_t LAST_BEAT = build_last_beat();

  // ==========================================================================
  // Run contexts
  // ==========================================================================

  // A context per posterior memory. A run issues in ISSUE, has issued all
  // reads of its cap in DRAIN while the next run may issue, and waits in
  // FINISH for its last reads and writes to leave the pipelines.
  typedef enum logic [1:0] {
    CTX_IDLE   = 2'd0,
    CTX_ISSUE  = 2'd1,
    CTX_DRAIN  = 2'd2,
    CTX_FINISH = 2'd3
  } context_e;

  context_e [1:0]                  context_state;
  logic     [1:0][ITERATION_W-1:0] cap_q;
  logic     [1:0]                  no_early_stop_q;
  logic     [1:0][            3:0] norm_q;
  logic     [1:0][ITERATION_W-1:0] decided_iter;
  logic     [1:0]                  run_ended;
  logic     [1:0]                  converged_q;
  logic     [1:0]                  stopped_q;
  logic     [1:0]                  yielded_q;
  logic     [1:0]                  yield_lowered;
  logic     [1:0]                  stop_pending;
  logic     [1:0][     ITER_W-1:0] iters_q;
  logic     [1:0][            1:0] unsatisfied_flags;
  logic     [1:0][            1:0] changed_flags;
  logic     [1:0]                  read_busy;
  logic     [1:0]                  writeback_busy;
  logic                            issuing;
  logic                            exhausted;

  assign issuing = (context_state[memory] == CTX_ISSUE);
  assign lanes_free = (context_state[0] != CTX_ISSUE) && (context_state[1] != CTX_ISSUE);

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      context_idle[m]     = (context_state[m] == CTX_IDLE);
      context_issuing[m]  = (context_state[m] == CTX_ISSUE);
      finish_valid[m]     = (context_state[m] == CTX_FINISH) && !read_busy[m] && !writeback_busy[m];
      finish_iters[m]     = iters_q[m];
      finish_converged[m] = converged_q[m];
      finish_stopped[m]   = stopped_q[m];
      finish_yielded[m]   = yielded_q[m];
    end
  end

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

  logic [LAYER_SEQ_W-1:0]              last_seq;
  logic [            1:0]              last_buffer;
  logic                                last_complete;

  logic [  COL_RANGE-1:0]              pending;
  logic [LAYER_SEQ_W-1:0]              writeback_done;
  logic [      SLOTS-1:0]              issue;
  logic [      SLOTS-1:0]              allowed;
  logic                                gate;
  logic                                advance;

  // Layer sequence numbers run on across runs and wrap, so the distance to
  // the written-back count is taken modulo the counter width.
  always_comb begin
    logic [LAYER_SEQ_W-1:0] ahead_of_writeback;
    logic                   first_ok;
    logic                   last_ok;
    ahead_of_writeback = candidate_seq - writeback_done;
    first_ok = (candidate_beat != '0) || (ahead_of_writeback <= LAYER_SEQ_W'(2'd2));
    last_ok = (candidate_beat != LAST_BEAT[candidate_layer]) ||
        (ahead_of_writeback <= LAYER_SEQ_W'(1'b1));
    gate = issuing && !run_ended[memory] && candidate_valid &&
        (candidate_iter <= cap_q[memory]) && first_ok && last_ok;
    exhausted = issuing && candidate_valid && (candidate_iter > cap_q[memory]);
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
    advance = issuing && (!candidate_valid || ((candidate_remaining & ~issue) == '0));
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

  // A new run's first layer takes the sequence number after the last layer
  // read, or the number of a layer left part-read by a finished run, whose
  // reads never reach the write-back.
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
      if (last_complete) begin
        ahead_seq    <= last_seq + 1'b1;
        ahead_buffer <= (last_buffer == 2'd2) ? 2'd0 : last_buffer + 1'b1;
      end else begin
        ahead_seq    <= last_seq;
        ahead_buffer <= last_buffer;
      end
    end else if (advance) begin
      candidate_valid <= 1'b1;
      candidate_remaining <= '1;
      for (int s = 0; s < SLOTS; s++) begin
        candidate_col[s] <=
            azr_ldpc_table_pkg::CIRC_COL[ahead_circulant+CIRCULANT_W'(unsigned'(s))];
        candidate_shift[s] <=
            azr_ldpc_table_pkg::CIRC_SHIFT[ahead_circulant+CIRCULANT_W'(unsigned'(s))];
      end
      candidate_layer <= ahead_layer;
      candidate_beat <= ahead_beat;
      candidate_iter <= ahead_iter;
      candidate_seq <= ahead_seq;
      candidate_buffer <= ahead_buffer;
      candidate_sign_addr <= SIGN_BASE[ahead_layer] + SIGN_ADDR_W'(ahead_beat);
      ahead_circulant <= (int'(ahead_circulant) == NUM_CIRC - SLOTS) ? '0 :
          ahead_circulant + CIRCULANT_W'(unsigned'(SLOTS));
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq      <= '0;
      last_buffer   <= '0;
      last_complete <= 1'b0;
    end else if (|issue) begin
      last_seq      <= candidate_seq;
      last_buffer   <= candidate_buffer;
      last_complete <= issue[SLOTS-1] && (candidate_beat == LAST_BEAT[candidate_layer]);
    end
  end

  // ==========================================================================
  // Read pipeline tags
  // ==========================================================================

  // Every tag carries the posterior memory of its run, which selects the
  // memory's read data and the context that the layer reports to.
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
    read_busy = '0;
    for (int n = 1; n <= READ_STAGES; n++) begin
      if (|read_stage[n].valid) begin
        read_busy[read_stage[n].memory] = 1'b1;
      end
    end
  end

  assign read_memory = read_stage[1].memory;
  assign read_shift = read_stage[2].shift;

  assign sign_rd_valid = (read_stage[3].iter == ITERATION_W'(1'b1)) ? '0 : read_stage[3].valid;
  assign sign_rd_iteration_parity = !read_stage[3].iter[0];
  assign sign_rd_layer_parity = read_stage[3].layer[0];
  assign sign_rd_addr = read_stage[3].sign_addr;

  assign old_index = read_stage[4].index;
  assign old_zero = (read_stage[4].iter == ITERATION_W'(1'b1));
  assign old_layer_parity = read_stage[4].layer[0];

  assign check_valid = read_stage[5].valid;
  assign check_first = read_stage[5].first;
  assign check_last = read_stage[5].last;
  assign check_layer_parity = read_stage[5].layer[0];
  assign check_index = read_stage[5].index;
  assign check_buffer = read_stage[5].buffer;
  assign check_beat = read_stage[5].beat;
  assign check_iteration_parity = read_stage[5].iter[0];
  assign check_sign_addr = read_stage[5].sign_addr;

  // The check nodes scale a layer's minima one clock after its last read
  assign norm = norm_q[read_stage[6].memory];

  // ==========================================================================
  // Layer records
  // ==========================================================================

  // The next layer's old record is loaded once the current layer's first
  // read has passed the old-message stage, and waits a clock for a record
  // write to the same RAM.
  logic       load_request;
  logic       load_iteration_parity;
  logic [3:0] load_layer;

  assign record_wr_valid = layer_done && read_stage[READ_STAGES].last;
  assign record_wr_iteration_parity = read_stage[READ_STAGES].iter[0];
  assign record_wr_layer = read_stage[READ_STAGES].layer;

  assign record_load_valid = load_request && !(record_wr_valid &&
      (record_wr_iteration_parity == load_iteration_parity) &&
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
      next_iter = (int'(read_stage[4].layer) == NUM_LAYERS - 1) ?
          read_stage[4].iter + 1'b1 : read_stage[4].iter;
      if ((|read_stage[4].valid) && read_stage[4].first && (next_iter > ITERATION_W'(1'b1))) begin
        load_request <= 1'b1;
        load_iteration_parity <= !next_iter[0];
        load_layer <= next_layer;
      end else if (record_load_valid) begin
        load_request <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================

  logic                   stage2_valid;
  logic                   stage2_memory;
  logic                   stage2_iter_end;
  logic [ITERATION_W-1:0] stage2_iter;

  azr_ldpc_writeback #(
      .SLOTS         (SLOTS),
      .BUFFER_ENTRIES(BUFFER_ENTRIES),
      .BEAT_W        (BEAT_W)
  ) u_writeback (
      .clk                (clk),
      .rst_n              (rst_n),
      .ended              (run_ended),
      .decided_iter       (decided_iter),
      .push               (record_wr_valid),
      .push_memory        (read_stage[READ_STAGES].memory),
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
      .stage2_memory      (stage2_memory),
      .stage2_iter_end    (stage2_iter_end),
      .stage2_iter        (stage2_iter),
      .post_wr_valid      (post_wr_valid),
      .post_wr_memory     (post_wr_memory),
      .post_wr_col        (post_wr_col),
      .busy               (writeback_busy)
  );

  assign write_busy = read_busy | writeback_busy;

  // ==========================================================================
  // Write-pending marks
  // ==========================================================================

  // The marks belong to the issuing run. Writes of a run still draining go to
  // the other memory and clear nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (begin_valid) begin
      pending <= '0;
    end else begin
      logic [COL_RANGE-1:0] set;
      logic [COL_RANGE-1:0] clear;
      set   = '0;
      clear = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (issue[s]) begin
          set[candidate_col[s]] = 1'b1;
        end
        if (post_wr_valid[s] && (post_wr_memory == memory)) begin
          clear[post_wr_col[s]] = 1'b1;
        end
      end
      pending <= (pending | set) & ~clear;
    end
  end

  // ==========================================================================
  // Iteration outcome
  // ==========================================================================

  logic decide;
  logic clean_now;
  logic start_iter;
  logic layer_memory;

  assign start_iter = issue[0] && (candidate_beat == '0) && (candidate_layer == '0);
  assign decide = stage2_valid && stage2_iter_end && !run_ended[stage2_memory];
  assign clean_now = !unsatisfied_flags[stage2_memory][stage2_iter[0]] &&
      !changed_flags[stage2_memory][stage2_iter[0]] && !(|update_change);
  assign layer_memory = read_stage[READ_STAGES].memory;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsatisfied_flags <= '0;
      changed_flags     <= '0;
      decided_iter      <= '0;
      run_ended         <= '0;
      converged_q       <= '0;
      stopped_q         <= '0;
      yielded_q         <= '0;
      stop_pending      <= '0;
      iters_q           <= '0;
    end else begin
      logic [1:0][1:0] unsatisfied_next;
      logic [1:0][1:0] changed_next;
      unsatisfied_next = unsatisfied_flags;
      changed_next     = changed_flags;
      if (start_iter) begin
        unsatisfied_next[memory][candidate_iter[0]] = 1'b0;
        changed_next[memory][candidate_iter[0]]     = 1'b0;
      end
      if (layer_done && layer_unsatisfied) begin
        unsatisfied_next[layer_memory][read_stage[READ_STAGES].iter[0]] = 1'b1;
      end
      if (stage2_valid && (|update_change)) begin
        changed_next[stage2_memory][stage2_iter[0]] = 1'b1;
      end
      unsatisfied_flags <= unsatisfied_next;
      changed_flags     <= changed_next;

      for (int m = 0; m < 2; m++) begin
        if (stop_request[m] && !run_ended[m]) begin
          stop_pending[m] <= 1'b1;
        end
      end

      if (decide) begin
        logic stop_now;
        stop_now = stop_pending[stage2_memory] || stop_request[stage2_memory];
        decided_iter[stage2_memory] <= stage2_iter;
        if ((clean_now && !no_early_stop_q[stage2_memory]) ||
            (stage2_iter >= cap_q[stage2_memory]) || stop_now) begin
          run_ended[stage2_memory] <= 1'b1;
          converged_q[stage2_memory] <= clean_now;
          stopped_q[stage2_memory] <= stop_now;
          yielded_q[stage2_memory]   <= yield_lowered[stage2_memory] && !stop_now &&
              (stage2_iter >= cap_q[stage2_memory]);
          iters_q[stage2_memory] <= ITER_W'(stage2_iter);
        end
      end

      if (begin_valid) begin
        unsatisfied_flags[begin_memory] <= '0;
        changed_flags[begin_memory]     <= '0;
        decided_iter[begin_memory]      <= '0;
        run_ended[begin_memory]         <= 1'b0;
        converged_q[begin_memory]       <= 1'b0;
        stopped_q[begin_memory]         <= 1'b0;
        yielded_q[begin_memory]         <= 1'b0;
        stop_pending[begin_memory]      <= begin_stop;
        iters_q[begin_memory]           <= '0;
      end
    end
  end

  // ==========================================================================
  // Yield and the end of the run at the lanes
  // ==========================================================================

  // The issuing run has at most LATER_LEAD beats left, about the length of a
  // preload and the offer before it.
  localparam int LATER_LEAD = BLOCK_COLS + 16;
  localparam int CLOSING_CIRCULANT = NUM_CIRC - SLOTS * LATER_LEAD;

  // A later run yields once, by lowering its cap to the iteration after the
  // one being read, or to the second after it when at most YIELD_LEAD beats
  // of the current one are left, and to no less than YIELD_ITERS. The first
  // run then waits at most YIELD_LEAD beats and two iterations. YIELD_LEAD
  // keeps 24 clocks of YIELD_WAIT for the hand-over and interlock stalls.
  // It also stays two beats short of an iteration, so a yield decided at the
  // first read of a run makes one more iteration. That run went to the lanes
  // while the first run already waited behind up to LATER_LEAD beats of the
  // run before it, and two more iterations would overrun YIELD_WAIT.
  localparam int ITERATION_BEATS = NUM_CIRC / SLOTS;
  localparam int YIELD_BUDGET = YIELD_WAIT - 2 * ITER_CLOCKS - 24;
  localparam int YIELD_LEAD = (YIELD_BUDGET < ITERATION_BEATS - 2) ?
      YIELD_BUDGET : ITERATION_BEATS - 2;
  localparam int YIELD_CIRCULANT = NUM_CIRC - SLOTS * YIELD_LEAD;

  logic                   yield_apply;
  logic                   yield_late;
  logic [ITERATION_W-1:0] yield_next;
  logic [ITERATION_W-1:0] yield_cap;

  assign yield_late = (ahead_iter != candidate_iter) || (int'(ahead_circulant) >= YIELD_CIRCULANT);
  assign yield_next = candidate_iter + (yield_late ? ITERATION_W'(2'd2) : ITERATION_W'(1'b1));
  assign yield_cap = (yield_next < ITERATION_W'(YIELD_ITERS)) ?
      ITERATION_W'(YIELD_ITERS) : yield_next;
  assign yield_apply = issuing && candidate_valid && yield_request[memory] &&
      !run_ended[memory] && !yield_lowered[memory] && (yield_cap < cap_q[memory]);

  assign lanes_closing = lanes_free || run_ended[memory] || (ahead_iter > cap_q[memory]) ||
      ((ahead_iter == cap_q[memory]) && (int'(ahead_circulant) >= CLOSING_CIRCULANT));

  // ==========================================================================
  // Context states
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_state   <= {CTX_IDLE, CTX_IDLE};
      cap_q           <= '0;
      yield_lowered   <= '0;
      no_early_stop_q <= '0;
      norm_q          <= '0;
      memory          <= 1'b0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        case (context_state[m])
          CTX_IDLE: begin
            if (begin_valid && (int'(begin_memory) == m)) begin
              context_state[m]   <= CTX_ISSUE;
              cap_q[m]           <= begin_cap;
              yield_lowered[m]   <= 1'b0;
              no_early_stop_q[m] <= begin_no_early_stop;
              norm_q[m]          <= begin_norm;
            end
          end
          CTX_ISSUE: begin
            if (run_ended[m]) begin
              context_state[m] <= CTX_FINISH;
            end else if (exhausted && (int'(memory) == m)) begin
              context_state[m] <= CTX_DRAIN;
            end
            if (yield_apply && (int'(memory) == m)) begin
              cap_q[m]         <= yield_cap;
              yield_lowered[m] <= 1'b1;
            end
          end
          CTX_DRAIN: begin
            if (run_ended[m]) begin
              context_state[m] <= CTX_FINISH;
            end
          end
          CTX_FINISH: begin
            if (release_run[m]) begin
              context_state[m] <= CTX_IDLE;
            end
          end
          default: begin
            context_state[m] <= CTX_IDLE;
          end
        endcase
      end
      if (begin_valid) begin
        memory <= begin_memory;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_pending_interlock :
    assert property (@(posedge clk) disable iff (!rst_n) issue[s] |-> !pending[candidate_col[s]])
    else $error("azr_ldpc_ctrl: read of column %0d with a write pending", candidate_col[s]);

    a_write_was_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (post_wr_valid[s] && (post_wr_memory == memory) && issuing) |-> pending[post_wr_col[s]])
    else $error("azr_ldpc_ctrl: write of column %0d that was not pending", post_wr_col[s]);

    a_read_col_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue[s] |-> (int'(candidate_col[s]) < BLOCK_COLS))
    else $error("azr_ldpc_ctrl: read column %0d out of range", candidate_col[s]);
  end

  for (genvar m = 0; m < 2; m++) begin : g_context_checks
    a_release_finished :
    assert property (@(posedge clk) disable iff (!rst_n) release_run[m] |-> finish_valid[m])
    else $error("azr_ldpc_ctrl: context %0d released before it finished", m);

    a_at_least_one_iteration :
    assert property (@(posedge clk) disable iff (!rst_n) finish_valid[m] |-> (iters_q[m] != '0))
    else $error("azr_ldpc_ctrl: run finished without an iteration");

    a_cap_without_early_stop :
    assert property (@(posedge clk) disable iff (!rst_n)
        finish_valid[m] && !stopped_q[m] && no_early_stop_q[m] |->
        ITERATION_W'(iters_q[m]) == cap_q[m])
    else $error("azr_ldpc_ctrl: run without early stopping ended before its cap");
  end

  a_circ_range :
  assert property (@(posedge clk) disable iff (!rst_n) (int'(ahead_circulant) <= NUM_CIRC - SLOTS))
  else $error("azr_ldpc_ctrl: circulant index %0d out of range", ahead_circulant);

  a_sign_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|issue) |-> (int'(candidate_sign_addr) < SIGN_DEPTH))
  else $error("azr_ldpc_ctrl: sign address %0d out of range", candidate_sign_addr);

  a_layer_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      layer_done |-> (|read_stage[READ_STAGES].valid && read_stage[READ_STAGES].last))
  else $error("azr_ldpc_ctrl: finished layer out of step with the read pipeline");

  a_old_iteration_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_iter |-> ((candidate_iter <= ITERATION_W'(2'd2)) ||
                      (decided_iter[memory] + ITERATION_W'(2'd2) >= candidate_iter)))
  else
    $error(
        "azr_ldpc_ctrl: iteration %0d started before iteration %0d was decided",
        candidate_iter,
        candidate_iter - 2
    );

  a_begin_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      begin_valid |-> lanes_free && (context_state[begin_memory] == CTX_IDLE))
  else $error("azr_ldpc_ctrl: run begun while the lanes or its context were busy");

  a_begin_other_memory :
  assert property (@(posedge clk) disable iff (!rst_n) begin_valid |-> !write_busy[begin_memory])
  else $error("azr_ldpc_ctrl: run begun on a memory with reads or writes in flight");

  a_yield_only_lowers :
  assert property (@(posedge clk) disable iff (!rst_n)
      yield_apply |-> (yield_cap >= ITERATION_W'(YIELD_ITERS)) &&
                      (yield_cap > decided_iter[memory]))
  else $error("azr_ldpc_ctrl: yield to a cap already decided or below YIELD_ITERS");

  for (genvar m = 0; m < 2; m++) begin : g_yield_checks
    a_yielded_at_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        finish_valid[m] && yielded_q[m] |->
        !stopped_q[m] && (ITERATION_W'(iters_q[m]) == cap_q[m]) &&
        (int'(iters_q[m]) >= YIELD_ITERS))
    else $error("azr_ldpc_ctrl: yielded run not ended at its lowered cap");
  end

  a_one_issuing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((context_state[0] == CTX_ISSUE) && (context_state[1] == CTX_ISSUE)))
  else $error("azr_ldpc_ctrl: two runs issue at once");
  // verilator coverage_on
`endif

endmodule
