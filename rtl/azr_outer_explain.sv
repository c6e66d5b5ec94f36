// ============================================================================
// azr_outer_explain.sv : parity explanation of the closed form's checks
// ============================================================================

module azr_outer_explain
  import azr_pkg::*;
  import azr_outer_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic             abort,
    input  check_set_t       u_set,
    // Closed form
    input  logic             closed_valid,
    input  logic       [1:0] closed_on,
    input  pos_t       [1:0] closed_pos,
    // Result
    output logic             ready,
    output logic             explained
);

  localparam int CIRCS = 4;
  localparam int ROOTS = 2;
  localparam int LANE_W = $clog2(Z);
  localparam int CHUNK = 64;
  localparam int CHUNKS = CHECKS / CHUNK;
  localparam int STEPS = EXPLAIN_PASSES * EXPLAIN_COLS;
  localparam int STEP_W = $clog2(STEPS);
  localparam int ORDER_W = $clog2(EXPLAIN_COLS);

  typedef logic [Z-1:0] row_bits_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ROW_W-1:0] row_t;

  // Lane j of the result is bit (j - amount) mod 256 of the row
  function automatic row_bits_t rotate_up(row_bits_t bits, lane_t amount);
    row_bits_t result;
    result = bits;
    for (int b = 0; b < LANE_W; b++) begin
      if (amount[b]) result = (result << (1 << b)) | (result >> (Z - (1 << b)));
    end
    return result;
  endfunction

  // Bit i of the result is lane (i + amount) mod 256
  function automatic row_bits_t rotate_down(row_bits_t bits, lane_t amount);
    row_bits_t result;
    result = bits;
    for (int b = 0; b < LANE_W; b++) begin
      if (amount[b]) result = (result >> (1 << b)) | (result << (Z - (1 << b)));
    end
    return result;
  endfunction

  function automatic logic [COL_W-1:0] order_col(logic [ORDER_W-1:0] index);
    return COL_W'(EXPLAIN_ORDER[index]);
  endfunction

  // Neighbours in the order share no block row
  function automatic bit order_apart();
    for (int j = 0; j < EXPLAIN_COLS; j++) begin
      for (int a = 0; a < CIRCS; a++) begin
        for (int b = 0; b < CIRCS; b++) begin
          if (azr_ldpc_code_pkg::COL_LAYERS[EXPLAIN_ORDER[j]][a]
              == azr_ldpc_code_pkg::COL_LAYERS[EXPLAIN_ORDER[(j+1)%EXPLAIN_COLS]][b]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  if (!order_apart()) begin : g_order_check
    $error("azr_outer_explain: neighbours in EXPLAIN_ORDER share a block row");
  end

  // ==========================================================================
  // Checks of the closed form
  // ==========================================================================

  // The positions are taken into flops of their own first, so the code
  // table look-up does not hang on the solver's widely used output.
  logic                         take_valid_q;
  logic  [ROOTS-1:0]            take_on_q;
  pos_t  [ROOTS-1:0]            take_pos_q;
  logic  [ROOTS-1:0]            closed_on_q;
  row_t  [ROOTS-1:0][CIRCS-1:0] closed_row_q;
  lane_t [ROOTS-1:0][CIRCS-1:0] closed_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
      take_on_q    <= '0;
      closed_on_q  <= '0;
    end else if (start || abort) begin
      take_valid_q <= 1'b0;
      take_on_q    <= '0;
      closed_on_q  <= '0;
    end else begin
      take_valid_q <= closed_valid;
      if (closed_valid) take_on_q <= closed_on;
      if (take_valid_q) closed_on_q <= take_on_q;
    end
  end

  always_ff @(posedge clk) begin
    if (closed_valid) begin
      for (int p = 0; p < ROOTS; p++) begin
        take_pos_q[p] <= closed_on[p] ? closed_pos[p] : '0;
      end
    end
    if (take_valid_q) begin
      for (int p = 0; p < ROOTS; p++) begin
        logic [COL_W-1:0] col;
        col = take_pos_q[p][POS_W-1-:COL_W];
        for (int k = 0; k < CIRCS; k++) begin
          closed_row_q[p][k]  <= circ_row(col, 2'(k));
          closed_lane_q[p][k] <= take_pos_q[p][LANE_W-1:0] - circ_shift(col, 2'(k));
        end
      end
    end
  end

  // ==========================================================================
  // Step in hand
  // ==========================================================================

  // Three passes of the 16 parity block columns in EXPLAIN_ORDER
  logic               run_q;
  logic [ STEP_W-1:0] step_q;
  logic [ORDER_W-1:0] order_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      step_q  <= '0;
      order_q <= '0;
    end else if (start || abort) begin
      run_q   <= 1'b0;
      step_q  <= '0;
      order_q <= '0;
    end else if (take_valid_q) begin
      run_q   <= 1'b1;
      step_q  <= '0;
      order_q <= '0;
    end else if (run_q) begin
      run_q   <= (int'(step_q) != STEPS - 1);
      step_q  <= step_q + 1'b1;
      order_q <= order_q + 1'b1;
    end
  end

  // Rows and shifts of the column's circulants, and the closed form's check
  // in each of those rows
  logic                         pick_valid_q;
  logic                         pick_last_q;
  row_t  [CIRCS-1:0]            pick_row_q;
  lane_t [CIRCS-1:0]            pick_shift_q;
  logic  [CIRCS-1:0][ROOTS-1:0] pick_flip_q;
  lane_t [CIRCS-1:0][ROOTS-1:0] pick_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_last_q  <= 1'b0;
    end else if (start || abort) begin
      pick_valid_q <= 1'b0;
      pick_last_q  <= 1'b0;
    end else begin
      pick_valid_q <= run_q;
      pick_last_q  <= run_q && (int'(step_q) == STEPS - 1);
    end
  end

  always_ff @(posedge clk) begin
    logic [COL_W-1:0] col;
    col = order_col(order_q);
    for (int t = 0; t < CIRCS; t++) begin
      row_t row;
      row = circ_row(col, 2'(t));
      pick_row_q[t]   <= row;
      pick_shift_q[t] <= circ_shift(col, 2'(t));
      for (int p = 0; p < ROOTS; p++) begin
        logic  hit;
        lane_t lane;
        hit  = 1'b0;
        lane = '0;
        for (int k = 0; k < CIRCS; k++) begin
          if (closed_row_q[p][k] == row) begin
            hit  = 1'b1;
            lane = closed_lane_q[p][k];
          end
        end
        pick_flip_q[t][p] <= closed_on_q[p] && hit;
        pick_lane_q[t][p] <= lane;
      end
    end
  end

  // ==========================================================================
  // Rows of R in position order
  // ==========================================================================

  // R is held row by row from the first visit on. Before it, a row is U
  // with the closed form's checks flipped; a check shared by both positions
  // is flipped twice and stays as it is in U. Every block row has a parity
  // circulant, so the first pass visits them all.
  check_set_t                  set_q;
  logic       [BLOCK_ROWS-1:0] held_q;

  logic                        lanes_valid_q;
  logic                        lanes_last_q;
  row_t       [     CIRCS-1:0] lanes_row_q;
  lane_t      [     CIRCS-1:0] lanes_shift_q;
  row_bits_t  [     CIRCS-1:0] lanes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid_q <= 1'b0;
      lanes_last_q  <= 1'b0;
    end else if (start || abort) begin
      lanes_valid_q <= 1'b0;
      lanes_last_q  <= 1'b0;
    end else begin
      lanes_valid_q <= pick_valid_q;
      lanes_last_q  <= pick_valid_q && pick_last_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < CIRCS; t++) begin
      row_bits_t bits;
      if (held_q[pick_row_q[t]]) begin
        bits = set_q[pick_row_q[t]];
      end else begin
        bits = u_set[pick_row_q[t]];
        for (int p = 0; p < ROOTS; p++) begin
          bits = bits ^ (row_bits_t'(pick_flip_q[t][p]) << pick_lane_q[t][p]);
        end
      end
      lanes_q[t] <= rotate_up(bits, pick_shift_q[t]);
    end
    lanes_row_q   <= pick_row_q;
    lanes_shift_q <= pick_shift_q;
  end

  // ==========================================================================
  // Flips of the column's parity positions
  // ==========================================================================

  // A position with two or more of its four checks in R is flipped, and the
  // rows are written back. The next column's reads in the same clock are of
  // other rows.
  row_bits_t                  flip;
  logic      [BLOCK_ROWS-1:0] write_row;
  row_bits_t [BLOCK_ROWS-1:0] write_bits;

  always_comb begin
    flip = (lanes_q[0] & (lanes_q[1] | lanes_q[2] | lanes_q[3]))
        | (lanes_q[1] & (lanes_q[2] | lanes_q[3])) | (lanes_q[2] & lanes_q[3]);
    write_row = '0;
    write_bits = '0;
    for (int t = 0; t < CIRCS; t++) begin
      if (lanes_valid_q) begin
        write_row[lanes_row_q[t]]  = 1'b1;
        write_bits[lanes_row_q[t]] = rotate_down(lanes_q[t] ^ flip, lanes_shift_q[t]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (start || abort || closed_valid) begin
      held_q <= '0;
    end else begin
      held_q <= held_q | write_row;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      if (write_row[r]) set_q[r] <= write_bits[r];
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  // R is reduced to 64 chunk flags in the clock after its last write, and
  // the flags to the result in the next.
  logic [CHECKS-1:0] set_flat;
  logic [CHUNKS-1:0] chunk_left_q;
  logic              set_final_q;
  logic              chunk_final_q;
  logic              ready_q;
  logic              explained_q;

  assign set_flat = set_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_left_q[c] <= |set_flat[c*CHUNK+:CHUNK];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_final_q   <= 1'b0;
      chunk_final_q <= 1'b0;
      ready_q       <= 1'b0;
      explained_q   <= 1'b0;
    end else if (start || abort || closed_valid) begin
      set_final_q   <= 1'b0;
      chunk_final_q <= 1'b0;
      ready_q       <= 1'b0;
      explained_q   <= 1'b0;
    end else begin
      set_final_q   <= lanes_valid_q && lanes_last_q;
      chunk_final_q <= set_final_q;
      if (chunk_final_q) begin
        ready_q     <= 1'b1;
        explained_q <= (chunk_left_q == '0);
      end
    end
  end

  assign ready     = ready_q;
  assign explained = explained_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Passes over check indices from the definition, on U and the positions
  function automatic logic reference_explained(check_set_t u, logic [ROOTS-1:0] on,
                                               pos_t [ROOTS-1:0] pos);
    logic [CHECKS-1:0] left;
    left = u;
    for (int p = 0; p < ROOTS; p++) begin
      if (on[p]) begin
        for (int k = 0; k < CIRCS; k++) begin
          logic [COL_W-1:0] col;
          col = pos[p][POS_W-1-:COL_W];
          left[Z*azr_ldpc_code_pkg::COL_LAYERS[col][k]
              + (int'(pos[p][LANE_W-1:0]) - azr_ldpc_code_pkg::CIRC_SHIFT[azr_ldpc_code_pkg::COL_CIRC[col][k]]
              + Z) % Z] ^= 1'b1;
        end
      end
    end
    for (int pass = 0; pass < EXPLAIN_PASSES; pass++) begin
      for (int j = 0; j < EXPLAIN_COLS; j++) begin
        logic [ COL_W-1:0] col;
        logic [CHECKS-1:0] toggles;
        col = order_col(ORDER_W'(j));
        toggles = '0;
        for (int i = 0; i < Z; i++) begin
          int checks[CIRCS];
          int count;
          count = 0;
          for (int k = 0; k < CIRCS; k++) begin
            checks[k] = Z * azr_ldpc_code_pkg::COL_LAYERS[col][k]
                + (i - azr_ldpc_code_pkg::CIRC_SHIFT[azr_ldpc_code_pkg::COL_CIRC[col][k]] + Z) % Z;
            count += int'(left[checks[k]]);
          end
          if (count >= 2) begin
            for (int k = 0; k < CIRCS; k++) toggles[checks[k]] = 1'b1;
          end
        end
        left = left ^ toggles;
      end
    end
    return left == '0;
  endfunction

  logic [ROOTS-1:0] check_on_q;
  pos_t [ROOTS-1:0] check_pos_q;
  logic             reference_q;

  always_ff @(posedge clk) begin
    if (closed_valid) begin
      check_on_q  <= closed_on;
      check_pos_q <= closed_pos;
    end
    if (chunk_final_q) begin
      reference_q <= reference_explained(u_set, check_on_q, check_pos_q);
    end
  end

  a_explained_reference :
  assert property (@(posedge clk) disable iff (!rst_n) ready && !$past(
      ready
  ) |-> explained == reference_q)
  else $error("azr_outer_explain: result differs from the reference passes");

  // The code tables of circ_row and circ_shift have BLOCK_COLS columns, fewer
  // than a column field can name.
  a_code_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_valid |-> (!closed_on[0] || (int'(closed_pos[0]) < BLOCK_COLS * Z))
      && (!closed_on[1] || (int'(closed_pos[1]) < BLOCK_COLS * Z)))
  else $error("azr_outer_explain: closed form position beyond the code's columns");

  a_closed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_valid |-> !take_valid_q && !run_q && !pick_valid_q && !lanes_valid_q)
  else $error("azr_outer_explain: closed form while a scan runs");

  a_scan_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && !start && !abort |=> pick_valid_q
      && (run_q ? (step_q == $past(
      step_q
  ) + 1'b1) : (int'($past(
      step_q
  )) == STEPS - 1)))
  else $error("azr_outer_explain: scan skipped or repeated a step");

  a_order_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q |-> int'(order_q) == int'(step_q) % EXPLAIN_COLS)
  else $error("azr_outer_explain: column index out of step with the pass");

  a_scan_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_final_q && !start && !abort && !closed_valid |=> ready)
  else $error("azr_outer_explain: last column written and no result");

  a_rows_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q |-> (pick_row_q[0] != pick_row_q[1]) && (pick_row_q[0] != pick_row_q[2])
      && (pick_row_q[0] != pick_row_q[3]) && (pick_row_q[1] != pick_row_q[2])
      && (pick_row_q[1] != pick_row_q[3]) && (pick_row_q[2] != pick_row_q[3]))
  else $error("azr_outer_explain: two circulants of a parity column in one row");

  // The read of a row never meets its write-back
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q && lanes_valid_q |-> (write_row & (
      (BLOCK_ROWS'(1) << pick_row_q[0]) | (BLOCK_ROWS'(1) << pick_row_q[1])
      | (BLOCK_ROWS'(1) << pick_row_q[2]) | (BLOCK_ROWS'(1) << pick_row_q[3]))) == '0)
  else $error("azr_outer_explain: a row read in the clock of its write-back");

  a_rows_held :
  assert property (@(posedge clk) disable iff (!rst_n) set_final_q |-> held_q == '1)
  else $error("azr_outer_explain: a block row holds no parity circulant");

  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_q |-> $stable(u_set))
  else $error("azr_outer_explain: check set changed during the scan");

  c_explained :
  cover property (@(posedge clk) disable iff (!rst_n) ready && !$past(ready) && explained);

  c_not_explained :
  cover property (@(posedge clk) disable iff (!rst_n) ready && !$past(ready) && !explained);

  // A flip in a later pass, where the first pass left a wrong bit behind
  c_later_pass_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
      lanes_valid_q && (held_q == '1) && (flip != '0) && (int'(step_q) > EXPLAIN_COLS + 2));
  // verilator coverage_on
`endif

endmodule
