// ============================================================================
// azr_ldpc_endpass.sv : extrinsic output and hard decisions after a run
// ============================================================================

module azr_ldpc_endpass
  import azr_pkg::*;
#(
    parameter type led_rd_t = azr_set_wide_addr_t,
    parameter type lel_wr_t = azr_lel_wrw_t,
    parameter type dat_wr_t = azr_dat_wrw_t,
    localparam int WORD_W = Z * POST_W,
    localparam int DEPTH = 4,
    localparam int CNT_W = 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic    [ SET_SEL_W-1:0] tag,
    output logic                     done,
    // Posterior memory
    output logic                     reserve_valid,
    output logic                     rd_valid,
    output logic    [     COL_W-1:0] rd_col,
    input  logic    [    WORD_W-1:0] rd_data,
    // Le_det wide read
    output logic                     led_rd_valid,
    input  logic                     led_rd_ready,
    output led_rd_t                  led_rd,
    input  logic                     led_rsp_valid,
    input  logic    [LED_WIDE_W-1:0] led_rsp_data,
    // Le_ldpc and data area writes
    output logic                     lel_wr_valid,
    input  logic                     lel_wr_ready,
    output lel_wr_t                  lel_wr,
    output logic                     dat_wr_valid,
    input  logic                     dat_wr_ready,
    output dat_wr_t                  dat_wr,
    // Syndrome unit
    output logic                     decision_valid,
    output logic    [         Z-1:0] decision_bits
);

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                 active;
  logic [    COL_W-1:0] issue_col;
  logic [    COL_W-1:0] done_cols;
  logic [SET_SEL_W-1:0] tag_q;
  logic                 v1;
  logic                 v2;
  logic [    COL_W-1:0] col1;
  logic [    COL_W-1:0] col2;
  logic [    CNT_W-1:0] count;
  logic                 issue;
  logic                 pop;

  assign reserve_valid = active && (int'(issue_col) < BLOCK_COLS);
  assign led_rd_valid  = reserve_valid && ((int'(count) + int'(v1) + int'(v2)) < DEPTH);
  assign led_rd.sel    = tag_q;
  assign led_rd.col    = issue_col;
  assign issue         = led_rd_valid && led_rd_ready;
  assign rd_valid      = issue;
  assign rd_col        = issue_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      issue_col <= '0;
      done_cols <= '0;
      tag_q     <= '0;
      v1        <= 1'b0;
      v2        <= 1'b0;
      col1      <= '0;
      col2      <= '0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      v1   <= issue;
      v2   <= v1;
      col1 <= issue_col;
      col2 <= col1;
      if (start) begin
        active    <= 1'b1;
        issue_col <= '0;
        done_cols <= '0;
        tag_q     <= tag;
      end else begin
        if (issue) begin
          issue_col <= issue_col + 1'b1;
        end
        if (pop) begin
          done_cols <= done_cols + 1'b1;
          if (int'(done_cols) == BLOCK_COLS - 1) begin
            active <= 1'b0;
            done   <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Extrinsic values and hard decisions
  // ==========================================================================

  logic [    WORD_W-1:0] post_q;
  logic [LEL_WIDE_W-1:0] lel_word;
  logic [         Z-1:0] decision_word;

  always_ff @(posedge clk) begin
    if (v1) begin
      post_q <= rd_data;
    end
  end

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic signed [POST_W-1:0] post;
      logic signed [LE_DET_W-1:0] lambda;
      logic signed [POST_W:0] diff;
      post   = $signed(post_q[i*POST_W+:POST_W]);
      lambda = $signed(led_rsp_data[i*LE_DET_W+:LE_DET_W]);
      diff   = (POST_W + 1)'(post) - (POST_W + 1)'(lambda);
      if (diff > (POST_W + 1)'(LE_LDPC_MAX)) begin
        lel_word[i*LE_LDPC_W+:LE_LDPC_W] = LE_LDPC_W'(LE_LDPC_MAX);
      end else if (diff < -(POST_W + 1)'(LE_LDPC_MAX)) begin
        lel_word[i*LE_LDPC_W+:LE_LDPC_W] = -LE_LDPC_W'(LE_LDPC_MAX);
      end else begin
        lel_word[i*LE_LDPC_W+:LE_LDPC_W] = $unsigned(LE_LDPC_W'(diff));
      end
      decision_word[i] = post[POST_W-1];
    end
  end

  assign decision_valid = v2 && (int'(col2) < INFO_COLS);
  assign decision_bits  = decision_word;

  // ==========================================================================
  // Write queue
  // ==========================================================================

  logic [DEPTH-1:0][     COL_W-1:0] q_col;
  logic [DEPTH-1:0][LEL_WIDE_W-1:0] q_lel;
  logic [DEPTH-1:0][         Z-1:0] queue_decision;
  logic [      1:0]                 q_head;
  logic [      1:0]                 q_tail;
  logic                             lel_sent;
  logic                             dat_sent;
  logic                             head_info;
  logic                             lel_fin;
  logic                             dat_fin;

  assign head_info       = int'(q_col[q_head]) < INFO_COLS;
  assign lel_wr_valid    = (count != '0) && !lel_sent;
  assign dat_wr_valid    = (count != '0) && head_info && !dat_sent;
  assign lel_wr.addr.sel = tag_q;
  assign lel_wr.addr.col = q_col[q_head];
  assign lel_wr.data     = q_lel[q_head];
  assign dat_wr.addr.sel = tag_q;
  assign dat_wr.addr.col = q_col[q_head];
  assign dat_wr.data     = queue_decision[q_head];
  assign lel_fin         = lel_sent || (lel_wr_valid && lel_wr_ready);
  assign dat_fin         = !head_info || dat_sent || (dat_wr_valid && dat_wr_ready);
  assign pop             = (count != '0) && lel_fin && dat_fin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_head   <= '0;
      q_tail   <= '0;
      count    <= '0;
      lel_sent <= 1'b0;
      dat_sent <= 1'b0;
    end else begin
      if (start) begin
        q_head <= '0;
        q_tail <= '0;
        count  <= '0;
      end else begin
        if (v2) begin
          q_tail <= q_tail + 1'b1;
        end
        if (pop) begin
          q_head <= q_head + 1'b1;
        end
        count <= count + CNT_W'(v2) - CNT_W'(pop);
      end
      if (pop || start) begin
        lel_sent <= 1'b0;
        dat_sent <= 1'b0;
      end else begin
        lel_sent <= lel_fin && (count != '0);
        dat_sent <= dat_sent || (dat_wr_valid && dat_wr_ready);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (v2) begin
      q_col[q_tail] <= col2;
      q_lel[q_tail] <= lel_word;
      queue_decision[q_tail] <= decision_word;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) v2 |-> led_rsp_valid)
  else $error("azr_ldpc_endpass: Le_det response missing two clocks after the request");

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) v2 |-> ((int'(count) < DEPTH) || pop))
  else $error("azr_ldpc_endpass: write queue overflow");

  a_led_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (led_rd_valid && !led_rd_ready) |=> (led_rd_valid && $stable(
      led_rd
  )))
  else $error("azr_ldpc_endpass: Le_det request changed before it was taken");

  a_lel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lel_wr_valid && !lel_wr_ready) |=> (lel_wr_valid && $stable(
      lel_wr
  )))
  else $error("azr_ldpc_endpass: Le_ldpc write changed before it was taken");

  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dat_wr_valid && !dat_wr_ready) |=> (dat_wr_valid && $stable(
      dat_wr
  )))
  else $error("azr_ldpc_endpass: data write changed before it was taken");
  // verilator coverage_on
`endif

endmodule
