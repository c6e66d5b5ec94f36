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

  localparam int PARITY_COLS = BLOCK_COLS - INFO_COLS;
  localparam int PCOL_W = $clog2(PARITY_COLS);
  localparam int CIRCS = 4;
  localparam int ROOTS = 2;
  localparam int LANE_W = $clog2(Z);
  localparam int CHUNK = 64;
  localparam int CHUNKS = CHECKS / CHUNK;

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
  // Parity column in hand
  // ==========================================================================

  logic              run_q;
  logic [PCOL_W-1:0] col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      col_q <= '0;
    end else if (start || abort) begin
      run_q <= 1'b0;
      col_q <= '0;
    end else if (take_valid_q) begin
      run_q <= 1'b1;
      col_q <= '0;
    end else if (run_q) begin
      run_q <= (int'(col_q) != PARITY_COLS - 1);
      col_q <= col_q + 1'b1;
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
      pick_last_q  <= run_q && (int'(col_q) == PARITY_COLS - 1);
    end
  end

  always_ff @(posedge clk) begin
    logic [COL_W-1:0] col;
    col = COL_W'(INFO_COLS) + COL_W'(col_q);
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
  // Left checks of the column's rows
  // ==========================================================================

  // R is U with the closed form's checks flipped. A check shared by both
  // positions is flipped twice and stays as it is in U.
  logic                  left_valid_q;
  logic                  left_last_q;
  row_t      [CIRCS-1:0] left_row_q;
  lane_t     [CIRCS-1:0] left_shift_q;
  row_bits_t [CIRCS-1:0] left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= 1'b0;
      left_last_q  <= 1'b0;
    end else if (start || abort) begin
      left_valid_q <= 1'b0;
      left_last_q  <= 1'b0;
    end else begin
      left_valid_q <= pick_valid_q;
      left_last_q  <= pick_valid_q && pick_last_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < CIRCS; t++) begin
      row_bits_t bits;
      bits = u_set[pick_row_q[t]];
      for (int p = 0; p < ROOTS; p++) begin
        bits = bits ^ (row_bits_t'(pick_flip_q[t][p]) << pick_lane_q[t][p]);
      end
      left_q[t] <= bits;
    end
    left_row_q   <= pick_row_q;
    left_shift_q <= pick_shift_q;
  end

  // ==========================================================================
  // Parity positions with two checks left
  // ==========================================================================

  logic                  mark_valid_q;
  logic                  mark_last_q;
  row_t      [CIRCS-1:0] mark_row_q;
  lane_t     [CIRCS-1:0] mark_shift_q;
  row_bits_t             mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_last_q  <= 1'b0;
    end else if (start || abort) begin
      mark_valid_q <= 1'b0;
      mark_last_q  <= 1'b0;
    end else begin
      mark_valid_q <= left_valid_q;
      mark_last_q  <= left_valid_q && left_last_q;
    end
  end

  always_ff @(posedge clk) begin
    row_bits_t [CIRCS-1:0] lanes;
    for (int t = 0; t < CIRCS; t++) begin
      lanes[t] = rotate_up(left_q[t], left_shift_q[t]);
    end
    mark_q <= (lanes[0] & (lanes[1] | lanes[2] | lanes[3])) | (lanes[1] & (lanes[2] | lanes[3]))
        | (lanes[2] & lanes[3]);
    mark_row_q <= left_row_q;
    mark_shift_q <= left_shift_q;
  end

  // ==========================================================================
  // Checks left and not yet explained
  // ==========================================================================

  // A row is loaded from R the first time a parity column reaches it. Marks
  // of earlier columns only clear rows that those columns loaded, so a row
  // is never loaded and cleared in one clock.
  check_set_t                  pend_q;
  logic       [BLOCK_ROWS-1:0] loaded_q;
  logic       [BLOCK_ROWS-1:0] load_row;
  row_bits_t  [BLOCK_ROWS-1:0] load_bits;
  logic       [BLOCK_ROWS-1:0] clear_row;
  row_bits_t  [BLOCK_ROWS-1:0] clear_bits;

  always_comb begin
    load_row   = '0;
    load_bits  = '0;
    clear_row  = '0;
    clear_bits = '0;
    for (int t = 0; t < CIRCS; t++) begin
      if (left_valid_q && !loaded_q[left_row_q[t]]) begin
        load_row[left_row_q[t]]  = 1'b1;
        load_bits[left_row_q[t]] = left_q[t];
      end
      if (mark_valid_q) begin
        clear_row[mark_row_q[t]]  = 1'b1;
        clear_bits[mark_row_q[t]] = rotate_down(mark_q, mark_shift_q[t]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (start || abort || closed_valid) begin
      loaded_q <= '0;
    end else begin
      loaded_q <= loaded_q | load_row;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      if (load_row[r]) pend_q[r] <= load_bits[r];
      else if (clear_row[r]) pend_q[r] <= pend_q[r] & ~clear_bits[r];
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  // The set is reduced to 64 chunk flags in the clock after its last write,
  // and the flags to the result in the next.
  logic [CHECKS-1:0] pend_flat;
  logic [CHUNKS-1:0] chunk_left_q;
  logic              pend_final_q;
  logic              chunk_final_q;
  logic              ready_q;
  logic              explained_q;

  assign pend_flat = pend_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_left_q[c] <= |pend_flat[c*CHUNK+:CHUNK];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_final_q  <= 1'b0;
      chunk_final_q <= 1'b0;
      ready_q       <= 1'b0;
      explained_q   <= 1'b0;
    end else if (start || abort || closed_valid) begin
      pend_final_q  <= 1'b0;
      chunk_final_q <= 1'b0;
      ready_q       <= 1'b0;
      explained_q   <= 1'b0;
    end else begin
      pend_final_q  <= mark_valid_q && mark_last_q;
      chunk_final_q <= pend_final_q;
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
  // Check by check from the definition, on U and the positions themselves
  function automatic logic reference_explained(check_set_t u, logic [ROOTS-1:0] on,
                                               pos_t [ROOTS-1:0] pos);
    check_set_t left;
    left = u;
    for (int p = 0; p < ROOTS; p++) begin
      if (on[p]) begin
        for (int k = 0; k < CIRCS; k++) begin
          logic [COL_W-1:0] col;
          col = pos[p][POS_W-1-:COL_W];
          left[circ_row(col, 2'(k))][lane_t'(pos[p][LANE_W-1:0]-circ_shift(col, 2'(k)))] ^= 1'b1;
        end
      end
    end
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      for (int i = 0; i < Z; i++) begin
        logic found;
        if (!left[r][i]) continue;
        found = 1'b0;
        for (int b = INFO_COLS; b < BLOCK_COLS; b++) begin
          for (int t = 0; t < CIRCS; t++) begin
            if (int'(circ_row(COL_W'(b), 2'(t))) == r) begin
              lane_t lane;
              int    count;
              lane  = lane_t'(i) + circ_shift(COL_W'(b), 2'(t));
              count = 0;
              for (int k = 0; k < CIRCS; k++) begin
                count += int
                    '(left[circ_row(COL_W'(b), 2'(k))][lane_t'(lane-circ_shift(COL_W'(b), 2'(k)))]);
              end
              if (count >= 2) found = 1'b1;
            end
          end
        end
        if (!found) return 1'b0;
      end
    end
    return 1'b1;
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
  else $error("azr_outer_explain: result differs from the check-by-check reference");

  // The code tables of circ_row and circ_shift have BLOCK_COLS columns, fewer
  // than a column field can name.
  a_code_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_valid |-> (!closed_on[0] || (int'(closed_pos[0]) < BLOCK_COLS * Z))
      && (!closed_on[1] || (int'(closed_pos[1]) < BLOCK_COLS * Z)))
  else $error("azr_outer_explain: closed form position beyond the code's columns");

  a_closed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_valid |-> !take_valid_q && !run_q && !pick_valid_q && !left_valid_q && !mark_valid_q)
  else $error("azr_outer_explain: closed form while a scan runs");

  a_scan_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q && !start && !abort |=> pick_valid_q
      && (run_q ? (col_q == $past(
      col_q
  ) + 1'b1) : (int'($past(
      col_q
  )) == PARITY_COLS - 1)))
  else $error("azr_outer_explain: scan skipped or repeated a column");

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

  a_load_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (load_row & clear_row) == '0)
  else $error("azr_outer_explain: row loaded and cleared in one clock");

  a_rows_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) pend_final_q |-> loaded_q == '1)
  else $error("azr_outer_explain: a block row holds no parity circulant");

  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_q |-> $stable(u_set))
  else $error("azr_outer_explain: check set changed during the scan");

  c_explained :
  cover property (@(posedge clk) disable iff (!rst_n) ready && !$past(ready) && explained);

  c_not_explained :
  cover property (@(posedge clk) disable iff (!rst_n) ready && !$past(ready) && !explained);
  // verilator coverage_on
`endif

endmodule
