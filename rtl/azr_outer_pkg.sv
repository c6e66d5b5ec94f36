// ============================================================================
// azr_outer_pkg.sv : outer decoder widths, records and code lookups
// ============================================================================

package azr_outer_pkg;

  import azr_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int POS_W = 16;
  localparam int MAG_W = 7;  // |reported LLR|
  localparam int ROW_W = 4;  // block row
  localparam int CHECK_W = ROW_W + 8;  // check index
  localparam int LIST_LEN = 16;  // least-reliable list
  localparam int LIST_W = $clog2(LIST_LEN);
  localparam int CHECKS = BLOCK_ROWS * Z;  // 4,096
  localparam int U_COUNT_W = $clog2(CHECKS + 1);
  localparam int CANDS = LIST_LEN + 1;  // closed form and trials
  localparam int CAND_W = $clog2(CANDS);
  localparam int SCORE_W = 10;
  localparam int SIDE_W = 12;
  localparam int LAST_POS = K_BITS - 1;  // 33,023

  // Parity block columns in the order of the explanation passes. Neighbours,
  // the last and the first included, have no block row in common, so a
  // column's write-back never meets the next column's reads.
  localparam int EXPLAIN_COLS = 16;
  localparam int EXPLAIN_PASSES = 3;
  localparam int EXPLAIN_ORDER[EXPLAIN_COLS] = '{
      129,
      136,
      142,
      130,
      137,
      133,
      140,
      143,
      131,
      139,
      135,
      144,
      132,
      141,
      134,
      138
  };

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SIDE_W-1:0] fetch_side_t;
  typedef logic [BLOCK_ROWS-1:0][Z-1:0] check_set_t;

  // ==========================================================================
  // Candidates
  // ==========================================================================

  // A trial candidate lists its list entry first and its roots after it. The
  // closed form has no list entry. sum1 and sum3 are the syndromes of the
  // candidate's positions, checked against the word's own.
  typedef struct packed {
    logic              valid;
    logic [CAND_W-1:0] index;
    logic              has_entry;
    logic [1:0]        roots;
    logic              no_trials;  // closed form settles the sector
    logic              empty;      // s1 = s3 = 0
    pos_t              entry_pos;
    mag_t              entry_mag;
    pos_t [1:0]        root_pos;
    logic [GF_M-1:0]   sum1;
    logic [GF_M-1:0]   sum3;
  } cand_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  function automatic mag_t llr_magnitude(logic signed [LE_LDPC_W:0] sum);
    logic [LE_LDPC_W:0] abs_sum;
    abs_sum = sum[LE_LDPC_W] ? (LE_LDPC_W + 1)'(-sum) : sum;
    return (abs_sum > (LE_LDPC_W + 1)'(LE_LDPC_MAX)) ? mag_t'(LE_LDPC_MAX) : abs_sum[MAG_W-1:0];
  endfunction

  // Block row and shift of circulant t of a block column
  function automatic logic [ROW_W-1:0] circ_row(logic [COL_W-1:0] col, logic [1:0] t);
    return ROW_W'(azr_ldpc_code_pkg::COL_LAYERS[col][t]);
  endfunction

  function automatic logic [7:0] circ_shift(logic [COL_W-1:0] col, logic [1:0] t);
    return 8'(azr_ldpc_code_pkg::CIRC_SHIFT[azr_ldpc_code_pkg::COL_CIRC[col][t]]);
  endfunction

endpackage
