// ============================================================================
// azr_ldpc_table_pkg.sv : LDPC schedule lookups sized to their indexes
// ============================================================================

package azr_ldpc_table_pkg;

  localparam int CIRCULANT_W = 10;
  localparam int SHIFT_W = 8;
  localparam int NUM_CIRC = azr_ldpc_code_pkg::NUM_CIRC;
  localparam int CIRCULANT_RANGE = 1 << CIRCULANT_W;

  typedef logic [CIRCULANT_RANGE-1:0][azr_pkg::COL_W-1:0] circ_col_t;
  typedef logic [CIRCULANT_RANGE-1:0][SHIFT_W-1:0] circ_shift_t;

  // The circulant tables cover the whole index range, zero past the last
  // circulant, so no lookup can fall off the end of the package table.
  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic circ_col_t build_circ_col();
    circ_col_t table_col;
    table_col = '0;
    for (int g = 0; g < NUM_CIRC; g++) begin
      table_col[g] = azr_pkg::COL_W'(unsigned'(azr_ldpc_code_pkg::CIRC_COL[g]));
    end
    return table_col;
  endfunction
  // verilator coverage_on

  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic circ_shift_t build_circ_shift();
    circ_shift_t table_shift;
    table_shift = '0;
    for (int g = 0; g < NUM_CIRC; g++) begin
      table_shift[g] = SHIFT_W'(unsigned'(azr_ldpc_code_pkg::CIRC_SHIFT[g]));
    end
    return table_shift;
  endfunction
  // verilator coverage_on

  localparam circ_col_t CIRC_COL = build_circ_col();
  localparam circ_shift_t CIRC_SHIFT = build_circ_shift();

  function automatic int last_beat(logic [3:0] layer, int slots);
    return azr_ldpc_code_pkg::LAYER_SIZE[layer] / slots - 1;
  endfunction

  function automatic logic [CIRCULANT_W-1:0] start_of(logic [3:0] layer);
    return CIRCULANT_W'(unsigned'(azr_ldpc_code_pkg::LAYER_START[layer]));
  endfunction

endpackage
