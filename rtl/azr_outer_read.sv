// ============================================================================
// azr_outer_read.sv : read pass, hard decisions, syndromes and check set
// ============================================================================

module azr_outer_read
  import azr_pkg::*;
  import azr_outer_pkg::*;
#(
    parameter type set_addr_t = azr_set_addr_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         abort,
    output logic                         writes_idle,
    input  logic        [ SET_SEL_W-1:0] tag,
    input  logic                         no_ldpc,
    // Paired reads
    output logic                         req_valid,
    input  logic                         req_ready,
    output set_addr_t                    req,
    output fetch_side_t                  req_side,
    input  logic                         rsp_valid,
    output logic                         rsp_ready,
    input  logic        [LED_WORD_W-1:0] rsp_led,
    input  logic        [LEL_WORD_W-1:0] rsp_lel,
    input  fetch_side_t                  rsp_side,
    // Data area write
    output logic                         dat_wr_valid,
    input  logic                         dat_wr_ready,
    output set_addr_t                    dat_wr,
    output logic        [  WORD_POS-1:0] dat_wr_data,
    // Reliabilities to the least-reliable search
    output logic                         word_valid,
    output logic        [     POS_W-1:0] word_base,
    output mag_t        [  WORD_POS-1:0] word_mag,
    output logic                         word_last,
    // Results
    output logic                         done,
    output logic        [      GF_M-1:0] s1,
    output logic        [      GF_M-1:0] s3,
    output check_set_t                   u_set,
    output logic        [ U_COUNT_W-1:0] u_count
);

  localparam int LAST_WORD = SECTOR_WORDS - 1;
  localparam int INFO_WORDS = INFO_COLS * SUBBANKS;
  localparam int CHUNKS = (BLOCK_ROWS * Z) / WORD_POS;
  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int LANE_W = $clog2(WORD_POS);
  localparam int CIRCS = 4;

  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [Z-1:0] row_bits_t;

  // ==========================================================================
  // Read issue
  // ==========================================================================

  logic      issue_left_q;
  word_idx_t issue_word_q;
  logic      req_fire;

  assign req_valid = issue_left_q;
  assign req.sel   = tag;
  assign req.col   = COL_W'(issue_word_q >> SB_W);
  assign req.sb    = issue_word_q[SB_W-1:0];
  assign req_side  = fetch_side_t'(issue_word_q);
  assign req_fire  = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_left_q <= 1'b0;
      issue_word_q <= '0;
    end else if (start) begin
      issue_left_q <= 1'b1;
      issue_word_q <= '0;
    end else if (abort) begin
      issue_left_q <= 1'b0;
    end else if (req_fire) begin
      issue_left_q <= (int'(issue_word_q) != LAST_WORD);
      issue_word_q <= issue_word_q + 1'b1;
    end
  end

  // ==========================================================================
  // Reported LLRs
  // ==========================================================================

  // The data write is queued at the response, so a full queue holds the
  // response back.
  logic                     wr_full;
  logic                     wr_empty;
  logic                     pop;
  word_idx_t                rsp_word;
  logic                     rsp_info;
  logic      [WORD_POS-1:0] hard;
  mag_t      [WORD_POS-1:0] mag;

  assign rsp_word  = word_idx_t'(rsp_side);
  assign rsp_info  = int'(rsp_word) < INFO_WORDS;
  assign rsp_ready = !wr_full;
  assign pop       = rsp_valid && rsp_ready;

  always_comb begin
    for (int i = 0; i < WORD_POS; i++) begin
      logic signed [LE_LDPC_W:0] sum;
      sum = (LE_LDPC_W + 1)'($signed(rsp_led[i*LE_DET_W+:LE_DET_W]));
      if (!no_ldpc) begin
        sum = sum + (LE_LDPC_W + 1)'($signed(rsp_lel[i*LE_LDPC_W+:LE_LDPC_W]));
      end
      hard[i] = sum[LE_LDPC_W];
      mag[i]  = llr_magnitude(sum);
    end
  end

  typedef struct packed {
    set_addr_t           addr;
    logic [WORD_POS-1:0] data;
  } wr_entry_t;

  wr_entry_t wr_push_data;
  wr_entry_t wr_head;
  logic      wr_drop_q;
  logic      wr_fire;

  assign wr_push_data.addr.sel = tag;
  assign wr_push_data.addr.col = COL_W'(rsp_word >> SB_W);
  assign wr_push_data.addr.sb  = rsp_word[SB_W-1:0];
  assign wr_push_data.data     = hard;

  azr_fifo #(
      .T    (wr_entry_t),
      .DEPTH(2)
  ) u_wr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pop && rsp_info),
      .push_data(wr_push_data),
      .pop      (wr_fire || (wr_drop_q && !wr_empty)),
      .head     (wr_head),
      .empty    (wr_empty),
      .full     (wr_full)
  );

  // An abort drops the writes still queued, together with one pushed in
  // the abort clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_drop_q <= 1'b0;
    end else if (abort) begin
      wr_drop_q <= 1'b1;
    end else if (wr_empty || start) begin
      wr_drop_q <= 1'b0;
    end
  end

  assign dat_wr_valid = !wr_empty && !wr_drop_q;
  assign dat_wr       = wr_head.addr;
  assign dat_wr_data  = wr_head.data;
  assign wr_fire      = dat_wr_valid && dat_wr_ready;
  assign writes_idle  = wr_empty && !wr_drop_q;

  // First word stage
  logic                     w1_valid_q;
  word_idx_t                w1_word_q;
  logic      [WORD_POS-1:0] w1_hard_q;
  mag_t      [WORD_POS-1:0] w1_mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      w1_word_q <= rsp_word;
      w1_hard_q <= hard;
      w1_mag_q  <= mag;
    end
  end

  assign word_valid = w1_valid_q && (int'(w1_word_q) < INFO_WORDS);
  assign word_base  = POS_W'(w1_word_q) << LANE_W;
  assign word_mag   = w1_mag_q;
  assign word_last  = (int'(w1_word_q) == INFO_WORDS - 1);

  // ==========================================================================
  // BCH syndromes
  // ==========================================================================

  logic [Z-1:0] col_bits_q;
  logic         col_valid_q;
  logic         bch_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= word_valid && (w1_word_q[SB_W-1:0] == SB_W'(SUBBANKS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid_q) begin
      col_bits_q[int'(w1_word_q[SB_W-1:0])*WORD_POS+:WORD_POS] <= w1_hard_q;
    end
  end

  azr_ldpc_bch u_bch (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .in_valid(col_valid_q),
      .in_bits (col_bits_q),
      .done    (bch_done),
      .s1      (s1),
      .s3      (s3)
  );

  // ==========================================================================
  // Unsatisfied checks
  // ==========================================================================

  // Each word feeds, for each circulant (r, s) of its column, the rotation
  // of its bits into block row r: check i of the row sees local column
  // (i + s) mod 256.
  logic                                  w2_valid_q;
  logic      [  WORD_POS-1:0]            w2_hard_q;
  logic      [     CIRCS-1:0][ROW_W-1:0] w2_row_q;
  logic      [     CIRCS-1:0][      7:0] w2_amount_q;
  logic                                  w3_valid_q;
  logic      [     CIRCS-1:0][ROW_W-1:0] w3_row_q;
  row_bits_t [     CIRCS-1:0]            w3_bits_q;
  row_bits_t [BLOCK_ROWS-1:0]            u_q;
  logic      [WORD_IDX_W-1:0]            u_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
    end else begin
      w2_valid_q <= w1_valid_q;
      w3_valid_q <= w2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    logic [COL_W-1:0] col;
    col = COL_W'(w1_word_q >> SB_W);
    w2_hard_q <= w1_hard_q;
    for (int t = 0; t < CIRCS; t++) begin
      w2_row_q[t]    <= circ_row(col, 2'(t));
      w2_amount_q[t] <= circ_shift(col, 2'(t)) - {w1_word_q[SB_W-1:0], 6'd0};
    end

    w3_row_q <= w2_row_q;
    for (int t = 0; t < CIRCS; t++) begin
      row_bits_t placed;
      placed = row_bits_t'(w2_hard_q);
      w3_bits_q[t] <= (placed >> w2_amount_q[t]) | (placed << (Z - int'(w2_amount_q[t])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_q       <= '0;
      u_words_q <= '0;
    end else if (start) begin
      u_q       <= '0;
      u_words_q <= '0;
    end else if (w3_valid_q) begin
      for (int r = 0; r < BLOCK_ROWS; r++) begin
        row_bits_t acc;
        acc = u_q[r];
        for (int t = 0; t < CIRCS; t++) begin
          if (int'(w3_row_q[t]) == r) acc = acc ^ w3_bits_q[t];
        end
        u_q[r] <= acc;
      end
      u_words_q <= u_words_q + 1'b1;
    end
  end

  // ==========================================================================
  // Unsatisfied count
  // ==========================================================================

  // The check set is counted one 64-bit chunk per clock once the last word
  // has been folded in.
  logic                pass_done;
  logic                scan_left_q;
  logic [ CHUNK_W-1:0] chunk_q;
  logic                chunk_valid_q;
  logic                chunk_last_q;
  logic [WORD_POS-1:0] chunk_bits_q;
  logic                counted_q;
  logic                bch_seen_q;

  assign pass_done = (int'(u_words_q) == SECTOR_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_left_q   <= 1'b0;
      chunk_q       <= '0;
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
      chunk_bits_q  <= '0;
      u_count       <= '0;
      counted_q     <= 1'b0;
      bch_seen_q    <= 1'b0;
    end else if (start) begin
      scan_left_q   <= 1'b1;
      chunk_q       <= '0;
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
      u_count       <= '0;
      counted_q     <= 1'b0;
      bch_seen_q    <= 1'b0;
    end else begin
      if (bch_done) begin
        bch_seen_q <= 1'b1;
      end

      chunk_valid_q <= scan_left_q && pass_done;
      chunk_last_q  <= (int'(chunk_q) == CHUNKS - 1);
      chunk_bits_q  <= u_q[chunk_q>>2][int'(chunk_q[1:0])*WORD_POS+:WORD_POS];
      if (scan_left_q && pass_done) begin
        chunk_q     <= chunk_q + 1'b1;
        scan_left_q <= (int'(chunk_q) != CHUNKS - 1);
      end

      if (chunk_valid_q) begin
        u_count   <= u_count + U_COUNT_W'($countones(chunk_bits_q));
        counted_q <= chunk_last_q;
      end
    end
  end

  assign u_set = u_q;
  assign done  = counted_q && bch_seen_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // The code tables of circ_row and circ_shift have BLOCK_COLS columns, fewer
  // than a column field can name.
  a_code_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      w1_valid_q |-> int'(w1_word_q) < BLOCK_COLS * SUBBANKS)
  else $error("azr_outer_read: word beyond the code's columns");

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid_q && $past(
      w1_valid_q
  ) |-> w1_word_q == $past(
      w1_word_q
  ) + 1'b1)
  else $error("azr_outer_read: words out of order");

  a_side_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_side[SIDE_W-1:WORD_IDX_W] == '0)
  else $error("azr_outer_read: response tag is not a word index");

  a_words :
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_words_q) <= SECTOR_WORDS)
  else $error("azr_outer_read: more words than a sector holds");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_count) <= CHECKS)
  else $error("azr_outer_read: more unsatisfied checks than the code has");

  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $stable(u_set))
  else $error("azr_outer_read: check set changed after the count");

  a_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !issue_left_q)
  else $error("azr_outer_read: pass started while reads were left");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !abort |=> req_valid && $stable(
      req
  ))
  else $error("azr_outer_read: read request changed while waiting");
  // verilator coverage_on
`endif

endmodule
