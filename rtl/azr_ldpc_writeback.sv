// ============================================================================
// azr_ldpc_writeback.sv : LDPC write-back queue and update pipeline tags
// ============================================================================

module azr_ldpc_writeback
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
    localparam int NUM_CIRC       = azr_ldpc_code_pkg::NUM_CIRC
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [            1:0]                  ended,
    input  logic [            1:0][ITERATION_W-1:0] decided_iter,
    // Finished layers
    input  logic                                    push,
    input  logic                                    push_memory,
    input  logic [            3:0]                  push_layer,
    input  logic [ITERATION_W-1:0]                  push_iter,
    input  logic [            1:0]                  push_buffer,
    input  logic [            1:0][     FILL_W-1:0] buffer_used,
    output logic [LAYER_SEQ_W-1:0]                  writeback_done,
    // Q store read
    output logic                                    store_rd_valid,
    output logic [            1:0]                  store_rd_buffer,
    output logic [     BEAT_W-1:0]                  store_rd_beat,
    // New posterior, one clock after the Q store read
    output logic                                    update_valid,
    output logic [      SLOTS-1:0][    INDEX_W-1:0] update_index,
    output logic                                    update_layer_parity,
    output logic [      SLOTS-1:0][    SHIFT_W-1:0] update_shift,
    output logic                                    stage2_valid,
    output logic                                    stage2_memory,
    output logic                                    stage2_iter_end,
    output logic [ITERATION_W-1:0]                  stage2_iter,
    // Posterior write, four clocks after the Q store read
    output logic [      SLOTS-1:0]                  post_wr_valid,
    output logic                                    post_wr_memory,
    output logic [      SLOTS-1:0][      COL_W-1:0] post_wr_col,
    output logic [            1:0]                  busy
);

  typedef logic [NUM_LAYERS-1:0][BEAT_W-1:0] layer_beats_t;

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

  localparam layer_beats_t LAST_BEAT = build_last_beat();

  // ==========================================================================
  // Write-back queue
  // ==========================================================================

  localparam int QUEUE_DEPTH = 4;

  typedef struct packed {
    logic                   memory;
    logic [3:0]             layer;
    logic [ITERATION_W-1:0] iter;
    logic [1:0]             buffer;
  } queue_entry_t;

  queue_entry_t [QUEUE_DEPTH-1:0] queue;
  logic         [            1:0] queue_head;
  logic         [            1:0] queue_tail;
  logic         [            2:0] queue_count;
  logic                           queue_push;
  logic                           queue_pop;
  logic         [     BEAT_W-1:0] writeback_beat;
  queue_entry_t                   head;
  logic                           credit_ok;
  logic                           writeback_go;
  logic                           skip;

  typedef struct packed {
    logic                          valid;
    logic                          memory;
    logic [3:0]                    layer;
    logic [BEAT_W-1:0]             beat;
    logic [ITERATION_W-1:0]        iter;
    logic                          iter_end;
    logic [CIRCULANT_W-1:0]        g;
    logic [SLOTS-1:0][COL_W-1:0]   col;
    logic [SLOTS-1:0][SHIFT_W-1:0] shift;
  } write_tag_t;

  write_tag_t [4:1] write_stage;

  assign queue_push = push;
  assign head       = queue[queue_head];

  // Credit is counted in the write buffer of the head layer's memory
  always_comb begin
    int inflight;
    inflight = 0;
    for (int n = 1; n <= 4; n++) begin
      inflight += (write_stage[n].valid && (write_stage[n].memory == head.memory)) ? SLOTS : 0;
    end
    credit_ok = (BUFFER_ENTRIES - int'(buffer_used[head.memory]) - inflight) >= SLOTS;
  end

  // Layers of a run that has reached its outcome are dropped whole, one a
  // clock, and still count as written back so the layer sequence moves on.
  assign skip = (queue_count != '0) && ended[head.memory];
  assign writeback_go = (queue_count != '0) && !ended[head.memory] && credit_ok &&
      (head.iter <= decided_iter[head.memory] + ITERATION_W'(1'b1));
  assign queue_pop = skip || (writeback_go && (writeback_beat == LAST_BEAT[head.layer]));
  assign store_rd_valid = writeback_go;
  assign store_rd_buffer = head.buffer;
  assign store_rd_beat = writeback_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue          <= '0;
      queue_head     <= '0;
      queue_tail     <= '0;
      queue_count    <= '0;
      writeback_beat <= '0;
      writeback_done <= '0;
    end else begin
      if (queue_push) begin
        queue[queue_tail] <= '{
            memory: push_memory,
            layer: push_layer,
            iter: push_iter,
            buffer: push_buffer
        };
        queue_tail <= queue_tail + 1'b1;
      end
      if (writeback_go) begin
        writeback_beat <= queue_pop ? '0 : writeback_beat + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
        writeback_done <= writeback_done + 1'b1;
      end
      queue_count <= queue_count + 3'(queue_push) - 3'(queue_pop);
    end
  end

  // ==========================================================================
  // Write-back pipeline tags
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_stage <= '0;
    end else begin
      write_stage[1].valid <= writeback_go;
      write_stage[1].memory <= head.memory;
      write_stage[1].layer <= head.layer;
      write_stage[1].beat <= writeback_beat;
      write_stage[1].iter <= head.iter;
      write_stage[1].iter_end <= queue_pop && (int'(head.layer) == NUM_LAYERS - 1);
      write_stage[1].g <= azr_ldpc_table_pkg::start_of(
          head.layer
      ) + CIRCULANT_W'(unsigned'(SLOTS * int'(writeback_beat)));
      write_stage[1].col <= '0;
      write_stage[1].shift <= '0;
      write_stage[2] <= write_stage[1];
      for (int s = 0; s < SLOTS; s++) begin
        write_stage[2].col[s]   <= azr_ldpc_table_pkg::CIRC_COL[write_stage[1].g+CIRCULANT_W'(unsigned'(s))];
        write_stage[2].shift[s] <= SHIFT_W'(unsigned'(-int'(azr_ldpc_table_pkg::CIRC_SHIFT[write_stage[1].g+CIRCULANT_W'(unsigned'(s))])));
      end
      write_stage[3] <= write_stage[2];
      write_stage[4] <= write_stage[3];
    end
  end

  assign update_valid = write_stage[1].valid;
  assign update_layer_parity = write_stage[1].layer[0];
  assign post_wr_memory = write_stage[4].memory;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      update_index[s]  = INDEX_W'(unsigned'(SLOTS * int'(write_stage[1].beat) + s));
      update_shift[s]  = write_stage[2].shift[s];
      post_wr_valid[s] = write_stage[4].valid;
      post_wr_col[s]   = write_stage[4].col[s];
    end
  end

  always_comb begin
    busy = '0;
    for (int n = 1; n <= 4; n++) begin
      if (write_stage[n].valid) begin
        busy[write_stage[n].memory] = 1'b1;
      end
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (3'(e) < queue_count) begin
        busy[queue[queue_head+2'(e)].memory] = 1'b1;
      end
    end
  end

  assign stage2_valid    = write_stage[2].valid;
  assign stage2_memory   = write_stage[2].memory;
  assign stage2_iter_end = write_stage[2].iter_end;
  assign stage2_iter     = write_stage[2].iter;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_write_circ_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage[1].valid |-> (int'(write_stage[1].g) <= NUM_CIRC - SLOTS))
  else $error("azr_ldpc_writeback: circulant index %0d out of range", write_stage[1].g);

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> ((int'(queue_count) < QUEUE_DEPTH) || queue_pop))
  else $error("azr_ldpc_writeback: write-back queue overflow");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> (queue_count != '0))
  else $error("azr_ldpc_writeback: write-back queue underflow");

  a_skip_whole_layer :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> (writeback_beat == '0))
  else $error("azr_ldpc_writeback: layer of a finished run dropped after part of it was written");
  // verilator coverage_on
`endif

endmodule
