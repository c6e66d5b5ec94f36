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
    localparam int QUEUE_DEPTH = 3,
    localparam int QUEUE_PTR_W = 2,
    localparam int CREDIT_W = 3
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

  // The stage register and the queue together hold every column in flight.
  // A column is issued only while fewer than CREDITS are held or on their
  // way, which keeps one column a clock with the stage bypassing an empty
  // queue.
  localparam int CREDITS = QUEUE_DEPTH + 1;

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
  logic                 stage_valid;
  logic [QUEUE_PTR_W:0] count;
  logic                 issue;
  logic                 pop;
  logic [ CREDIT_W-1:0] held;

  assign held          = CREDIT_W'(count) + CREDIT_W'(v1) + CREDIT_W'(v2) + CREDIT_W'(stage_valid);
  assign led_rd_valid  = active && (int'(issue_col) < BLOCK_COLS) && (int'(held) < CREDITS);
  assign led_rd.sel    = tag_q;
  assign led_rd.col    = issue_col;
  assign issue         = led_rd_valid && led_rd_ready;

  // The posterior read trails the Le_det request by one clock, so both words
  // arrive together and only the registered result sees the input ports.
  // Between reads the bank of the next column stays reserved.
  assign reserve_valid = (active && (int'(issue_col) < BLOCK_COLS)) || v1;
  assign rd_valid      = v1;
  assign rd_col        = v1 ? col1 : issue_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      issue_col <= '0;
      done_cols <= '0;
      tag_q     <= '0;
      v1        <= 1'b0;
      v2        <= 1'b0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      v1   <= issue;
      v2   <= v1;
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

  always_ff @(posedge clk) begin
    col1 <= issue_col;
    col2 <= col1;
  end

  // ==========================================================================
  // Extrinsic values and hard decisions
  // ==========================================================================

  logic [LEL_WIDE_W-1:0] lel_word;
  logic [         Z-1:0] decision_word;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic signed [POST_W-1:0] post;
      logic signed [LE_DET_W-1:0] lambda;
      logic signed [POST_W:0] diff;
      post   = $signed(rd_data[i*POST_W+:POST_W]);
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

  // ==========================================================================
  // Stage register
  // ==========================================================================

  logic [     COL_W-1:0] stage_col;
  logic [LEL_WIDE_W-1:0] stage_lel;
  logic [         Z-1:0] stage_decision;
  logic                  stage_hold;
  logic                  stage_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_new   <= 1'b0;
    end else begin
      stage_valid <= !start && (v2 || stage_hold);
      stage_new   <= !start && v2;
    end
  end

  always_ff @(posedge clk) begin
    if (v2) begin
      stage_col      <= col2;
      stage_lel      <= lel_word;
      stage_decision <= decision_word;
    end
  end

  assign decision_valid = stage_new && (int'(stage_col) < INFO_COLS);
  assign decision_bits  = stage_decision;

  // ==========================================================================
  // Write queue
  // ==========================================================================

  // The stage register is the head while the queue is empty. A stage word
  // that is not written in its own clock moves to the queue tail, or stays
  // while the queue is full, when the credits leave no column on its way.
  // The free tail entry takes the stage word whether or not the ports take
  // it, so that no queue register waits on a ready input.
  logic [QUEUE_DEPTH-1:0][     COL_W-1:0] queue_col;
  logic [QUEUE_DEPTH-1:0][LEL_WIDE_W-1:0] queue_lel;
  logic [QUEUE_DEPTH-1:0][         Z-1:0] queue_decision;
  logic [QUEUE_PTR_W-1:0]                 queue_head;
  logic [QUEUE_PTR_W-1:0]                 queue_tail;
  logic                                   queue_empty;
  logic                                   head_valid;
  logic [      COL_W-1:0]                 head_col;
  logic [ LEL_WIDE_W-1:0]                 head_lel;
  logic [          Z-1:0]                 head_decision;
  logic                                   head_info;
  logic                                   push;
  logic                                   stage_left;
  logic                                   queue_room;
  logic                                   queue_pop;
  logic                                   lel_sent;
  logic                                   dat_sent;
  logic                                   lel_fin;
  logic                                   dat_fin;

  assign queue_empty     = (count == '0);
  assign head_valid      = !queue_empty || stage_valid;
  assign head_col        = queue_empty ? stage_col : queue_col[queue_head];
  assign head_lel        = queue_empty ? stage_lel : queue_lel[queue_head];
  assign head_decision   = queue_empty ? stage_decision : queue_decision[queue_head];
  assign head_info       = int'(head_col) < INFO_COLS;

  assign lel_wr_valid    = head_valid && !lel_sent;
  assign dat_wr_valid    = head_valid && head_info && !dat_sent;
  assign lel_wr.addr.sel = tag_q;
  assign lel_wr.addr.col = head_col;
  assign lel_wr.data     = head_lel;
  assign dat_wr.addr.sel = tag_q;
  assign dat_wr.addr.col = head_col;
  assign dat_wr.data     = head_decision;
  assign lel_fin         = lel_sent || (lel_wr_valid && lel_wr_ready);
  assign dat_fin         = !head_info || dat_sent || (dat_wr_valid && dat_wr_ready);
  assign pop             = head_valid && lel_fin && dat_fin;
  assign queue_pop       = pop && !queue_empty;
  assign stage_left      = stage_valid && !(pop && queue_empty);
  assign queue_room      = int'(count) < QUEUE_DEPTH;
  assign push            = stage_left && queue_room;
  assign stage_hold      = stage_left && !queue_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
      count      <= '0;
      lel_sent   <= 1'b0;
      dat_sent   <= 1'b0;
    end else begin
      if (start) begin
        queue_head <= '0;
        queue_tail <= '0;
        count      <= '0;
      end else begin
        if (push) begin
          queue_tail <= (int'(queue_tail) == QUEUE_DEPTH - 1) ? '0 : queue_tail + 1'b1;
        end
        if (queue_pop) begin
          queue_head <= (int'(queue_head) == QUEUE_DEPTH - 1) ? '0 : queue_head + 1'b1;
        end
        count <= count + (QUEUE_PTR_W + 1)'(push) - (QUEUE_PTR_W + 1)'(queue_pop);
      end
      if (pop || start) begin
        lel_sent <= 1'b0;
        dat_sent <= 1'b0;
      end else begin
        lel_sent <= lel_fin && head_valid;
        dat_sent <= dat_sent || (dat_wr_valid && dat_wr_ready);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid && queue_room) begin
      queue_col[queue_tail]      <= stage_col;
      queue_lel[queue_tail]      <= stage_lel;
      queue_decision[queue_tail] <= stage_decision;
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
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= QUEUE_DEPTH)
  else $error("azr_ldpc_endpass: write queue overflow");

  a_queue_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(queue_head) < QUEUE_DEPTH) && (int'(queue_tail) < QUEUE_DEPTH))
  else $error("azr_ldpc_endpass: queue pointer past the last entry");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) <= CREDITS)
  else $error("azr_ldpc_endpass: more columns in flight than credits");

  a_stage_held :
  assert property (@(posedge clk) disable iff (!rst_n) stage_hold |-> !v2)
  else $error("azr_ldpc_endpass: stage word overwritten");

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (queue_empty && !stage_valid && !v1 && !v2))
  else $error("azr_ldpc_endpass: end pass done with columns in flight");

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
