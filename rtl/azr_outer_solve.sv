// ============================================================================
// azr_outer_solve.sv : closed forms and trials of the BCH outer code
// ============================================================================

module azr_outer_solve
  import azr_pkg::*;
  import azr_outer_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic  [    GF_M-1:0] s1,
    input  logic  [    GF_M-1:0] s3,
    input  pos_t  [LIST_LEN-1:0] list_pos,
    input  mag_t  [LIST_LEN-1:0] list_mag,
    output logic                 cand_valid,
    output cand_t                cand
);

  // Entry 0 solves the word's own syndromes, entry 1 + t removes list
  // entry t first. One entry enters per clock and the records leave in
  // entry order.
  typedef logic [GF_M-1:0] elem_t;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_EMPTY,
    KIND_SINGLE,
    KIND_PAIR
  } kind_e;

  typedef struct packed {
    logic [CAND_W-1:0] index;
    logic              has_entry;
    pos_t              entry_pos;
    mag_t              entry_mag;
  } entry_t;

  typedef struct packed {
    entry_t entry;
    elem_t  x;
    elem_t  x3;
    elem_t  s1p;
    elem_t  diff;
  } inv_side_t;

  typedef struct packed {
    entry_t entry;
    kind_e  kind;
    elem_t  sum1;
    elem_t  sum3;
  } log_side_t;

  function automatic elem_t gf_cube(elem_t x);
    return azr_gf_pkg::gf_mul(azr_gf_pkg::gf_mul_const(x, azr_gf_pkg::SQR_POW[1]), x);
  endfunction

  // ==========================================================================
  // Feed
  // ==========================================================================

  logic                feed_q;
  logic   [CAND_W-1:0] feed_index_q;
  entry_t              feed_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q       <= 1'b0;
      feed_index_q <= '0;
    end else if (start) begin
      feed_q       <= 1'b1;
      feed_index_q <= '0;
    end else if (feed_q) begin
      feed_q       <= (int'(feed_index_q) != CANDS - 1);
      feed_index_q <= feed_index_q + 1'b1;
    end
  end

  always_comb begin
    logic [LIST_W-1:0] slot;
    slot                 = LIST_W'(feed_index_q - 1'b1);
    feed_entry.index     = feed_index_q;
    feed_entry.has_entry = (feed_index_q != '0);
    feed_entry.entry_pos = list_pos[slot];
    feed_entry.entry_mag = list_mag[slot];
  end

  // Element of the list entry, alpha^(33,023 - position)
  logic   exp_valid;
  elem_t  exp_value;
  entry_t exp_entry;

  azr_gf_exp #(
      .side_t(entry_t)
  ) u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_q),
      .in_exp   (GF_M'(LAST_POS) - feed_entry.entry_pos),
      .in_side  (feed_entry),
      .out_valid(exp_valid),
      .out_value(exp_value),
      .out_side (exp_entry)
  );

  // ==========================================================================
  // Syndromes of the entry and the discriminant
  // ==========================================================================

  logic   c1_valid_q;
  entry_t c1_entry_q;
  elem_t  c1_x_q;
  elem_t  c1_x3_q;
  elem_t  c1_s1p_q;
  elem_t  c1_s3p_q;
  logic   p1_valid_q;
  entry_t p1_entry_q;
  elem_t  p1_x_q;
  elem_t  p1_x3_q;
  elem_t  p1_s1p_q;
  elem_t  p1_cube_q;
  elem_t  p1_diff_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= exp_valid;
      p1_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    elem_t x;
    elem_t x3;
    x  = exp_entry.has_entry ? exp_value : '0;
    x3 = gf_cube(x);
    c1_entry_q <= exp_entry;
    c1_x_q     <= x;
    c1_x3_q    <= x3;
    c1_s1p_q   <= s1 ^ x;
    c1_s3p_q   <= s3 ^ x3;

    p1_entry_q <= c1_entry_q;
    p1_x_q     <= c1_x_q;
    p1_x3_q    <= c1_x3_q;
    p1_s1p_q   <= c1_s1p_q;
    p1_cube_q  <= gf_cube(c1_s1p_q);
    p1_diff_q  <= c1_s3p_q ^ gf_cube(c1_s1p_q);
  end

  // ==========================================================================
  // c = (s3 + s1^3) / s1^3
  // ==========================================================================

  inv_side_t inv_in_side;
  logic      inv_valid;
  elem_t     inv_value;
  inv_side_t inv_side;

  assign inv_in_side.entry = p1_entry_q;
  assign inv_in_side.x     = p1_x_q;
  assign inv_in_side.x3    = p1_x3_q;
  assign inv_in_side.s1p   = p1_s1p_q;
  assign inv_in_side.diff  = p1_diff_q;

  azr_gf_inv #(
      .side_t(inv_side_t)
  ) u_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p1_valid_q),
      .in_value (p1_cube_q),
      .in_side  (inv_in_side),
      .out_valid(inv_valid),
      .out_value(inv_value),
      .out_side (inv_side)
  );

  logic      p3_valid_q;
  inv_side_t p3_side_q;
  elem_t     p3_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= inv_valid;
    end
  end

  always_ff @(posedge clk) begin
    p3_side_q <= inv_side;
    p3_c_q    <= azr_gf_pkg::gf_mul(inv_side.diff, inv_value);
  end

  // ==========================================================================
  // Roots
  // ==========================================================================

  // With s1' = 0 there is no root, with s3' = s1'^3 the single root is s1',
  // and otherwise the pair s1' y and s1' (y + 1) when Tr(c) = 0.
  logic   p4_valid_q;
  entry_t p4_entry_q;
  kind_e  p4_kind_q;
  elem_t  p4_x_q;
  elem_t  p4_x3_q;
  elem_t  p4_root_a_q;
  elem_t  p4_root_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    elem_t y;
    elem_t pair_a;
    logic  trace;
    kind_e kind;
    y      = azr_gf_pkg::gf_mul_const(p3_c_q, azr_gf_pkg::QUAD_SOLVE);
    pair_a = azr_gf_pkg::gf_mul(p3_side_q.s1p, y);
    trace  = ^(p3_c_q & azr_gf_pkg::TRACE_MASK);
    if (p3_side_q.s1p == '0) begin
      kind = (!p3_side_q.entry.has_entry && (p3_side_q.diff == '0)) ? KIND_EMPTY : KIND_NONE;
    end else if (p3_side_q.diff == '0) begin
      kind = KIND_SINGLE;
    end else if (!trace) begin
      kind = KIND_PAIR;
    end else begin
      kind = KIND_NONE;
    end
    p4_entry_q  <= p3_side_q.entry;
    p4_kind_q   <= kind;
    p4_x_q      <= p3_side_q.x;
    p4_x3_q     <= p3_side_q.x3;
    p4_root_a_q <= (kind == KIND_SINGLE) ? p3_side_q.s1p : pair_a;
    p4_root_b_q <= (kind == KIND_PAIR) ? pair_a ^ p3_side_q.s1p : '0;
  end

  // Syndromes of the candidate's own positions
  logic      p5_valid_q;
  log_side_t p5_side_q;
  elem_t     p5_root_a_q;
  elem_t     p5_root_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    elem_t root_a;
    elem_t root_b;
    root_a = (p4_kind_q == KIND_SINGLE || p4_kind_q == KIND_PAIR) ? p4_root_a_q : '0;
    root_b = (p4_kind_q == KIND_PAIR) ? p4_root_b_q : '0;
    p5_side_q.entry <= p4_entry_q;
    p5_side_q.kind  <= p4_kind_q;
    p5_root_a_q     <= root_a;
    p5_root_b_q     <= root_b;
    p5_side_q.sum1  <= p4_x_q ^ root_a ^ root_b;
    p5_side_q.sum3  <= p4_x3_q ^ gf_cube(root_a) ^ gf_cube(root_b);
  end

  // ==========================================================================
  // Positions
  // ==========================================================================

  logic      log_a_valid;
  logic      log_a_zero;
  elem_t     log_a;
  log_side_t log_side;
  logic      log_b_valid;
  logic      log_b_zero;
  elem_t     log_b;

  azr_gf_log #(
      .side_t(log_side_t)
  ) u_log_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p5_valid_q),
      .in_value (p5_root_a_q),
      .in_side  (p5_side_q),
      .out_valid(log_a_valid),
      .out_zero (log_a_zero),
      .out_log  (log_a),
      .out_side (log_side)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  azr_gf_log #(
      .side_t(logic)
  ) u_log_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p5_valid_q),
      .in_value (p5_root_b_q),
      .in_side  (1'b0),
      .out_valid(log_b_valid),
      .out_zero (log_b_zero),
      .out_log  (log_b),
      .out_side ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand       <= '0;
    end else begin
      cand_valid <= log_a_valid;
      if (log_a_valid) begin
        logic in_a;
        logic in_b;
        pos_t pos_a;
        pos_t pos_b;
        logic clash;
        pos_a = pos_t'(LAST_POS) - log_a;
        pos_b = pos_t'(LAST_POS) - log_b;
        in_a = !log_a_zero && (int'(log_a) <= LAST_POS);
        in_b = !log_b_zero && (int'(log_b) <= LAST_POS);
        clash = log_side.entry.has_entry
            && ((pos_a == log_side.entry.entry_pos)
            || ((log_side.kind == KIND_PAIR) && (pos_b == log_side.entry.entry_pos)));
        cand.index     <= log_side.entry.index;
        cand.has_entry <= log_side.entry.has_entry;
        cand.entry_pos <= log_side.entry.entry_pos;
        cand.entry_mag <= log_side.entry.entry_mag;
        cand.root_pos  <= {pos_b, pos_a};
        cand.sum1      <= log_side.sum1;
        cand.sum3      <= log_side.sum3;
        cand.empty     <= (log_side.kind == KIND_EMPTY);
        case (log_side.kind)
          KIND_EMPTY: begin
            cand.valid     <= 1'b1;
            cand.roots     <= 2'd0;
            cand.no_trials <= 1'b1;
          end
          KIND_SINGLE: begin
            cand.valid     <= in_a && !clash;
            cand.roots     <= 2'd1;
            cand.no_trials <= !log_side.entry.has_entry && in_a;
          end
          KIND_PAIR: begin
            cand.valid     <= in_a && in_b && !clash;
            cand.roots     <= 2'd2;
            cand.no_trials <= 1'b0;
          end
          default: begin
            cand.valid     <= 1'b0;
            cand.roots     <= 2'd0;
            cand.no_trials <= 1'b0;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_logs_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) log_a_valid == log_b_valid)
  else $error("azr_outer_solve: logarithm pipelines out of step");

  a_roots_solve :
  assert property (@(posedge clk) disable iff (!rst_n)
      p5_valid_q && (p5_side_q.kind == KIND_PAIR || p5_side_q.kind == KIND_SINGLE)
      |-> (p5_side_q.sum1 == s1) && (p5_side_q.sum3 == s3))
  else $error("azr_outer_solve: roots do not reproduce the syndromes");

  a_root_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && cand.valid && !cand.empty |-> cand.roots != 2'd0)
  else $error("azr_outer_solve: candidate without a root");

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && $past(
      cand_valid
  ) |-> cand.index == $past(
      cand.index
  ) + 1'b1)
  else $error("azr_outer_solve: records out of entry order");

  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !feed_q)
  else $error("azr_outer_solve: started while entries were left");
  // verilator coverage_on
`endif

endmodule
