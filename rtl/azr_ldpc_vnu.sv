// ============================================================================
// azr_ldpc_vnu.sv : variable-node update of one circulant slot
// ============================================================================

module azr_ldpc_vnu
  import azr_pkg::*;
#(
    localparam int SHIFT_W      = 8,
    localparam int INDEX_W      = 6,
    localparam int MAG_W        = 5,
    localparam int RECORD_MAG_W = 5,
    localparam int RECORD_W     = 1 + INDEX_W + 2 * RECORD_MAG_W,
    localparam int Q_W          = POST_W + 1,
    localparam int QE_W         = Q_W + 1,
    localparam int WORD_W       = Z * POST_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Posterior read, both memories
    input  logic                                 read_memory,
    input  logic [        1:0][      WORD_W-1:0] read_data,
    input  logic [SHIFT_W-1:0]                   read_shift,
    // Old check messages
    input  logic [      Z-1:0]                   old_sign,
    input  logic [      Z-1:0][RECORD_MAG_W-1:0] old_magnitude,
    // Messages to the check nodes
    output logic [      Z-1:0]                   check_decision,
    output logic [      Z-1:0]                   check_sign,
    output logic [      Z-1:0][       MAG_W-1:0] check_magnitude,
    output logic [ Z*QE_W-1:0]                   store_wr_data,
    // Write-back
    input  logic [ Z*QE_W-1:0]                   store_rd_data,
    input  logic [      Z-1:0][    RECORD_W-1:0] record,
    input  logic                                 update_valid,
    input  logic [INDEX_W-1:0]                   update_index,
    input  logic [SHIFT_W-1:0]                   update_shift,
    output logic                                 update_change,
    output logic [ WORD_W-1:0]                   wr_data
);

  // ==========================================================================
  // Read path: select, shift, Q
  // ==========================================================================

  logic [WORD_W-1:0]          post_read;
  logic [WORD_W-1:0]          post_shifted;
  logic [     Z-1:0][Q_W-1:0] check_q;

  always_ff @(posedge clk) begin
    post_read <= read_data[read_memory];
  end

  azr_ldpc_shift #(
      .LANE_W(POST_W),
      .LANES (Z)
  ) u_read_shift (
      .clk     (clk),
      .in_data (post_read),
      .in_shift(read_shift),
      .out_data(post_shifted)
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < Z; i++) begin
      logic signed [POST_W-1:0] l_read;
      logic signed [   Q_W-1:0] r_old;
      logic signed [   Q_W-1:0] q;
      l_read = $signed(post_shifted[i*POST_W+:POST_W]);
      r_old  = $signed(Q_W'(old_magnitude[i]));
      if (old_sign[i]) begin
        r_old = -r_old;
      end
      q = Q_W'(l_read) - r_old;
      check_q[i] <= $unsigned(q);
      check_decision[i] <= l_read[POST_W-1];
      check_sign[i] <= q[Q_W-1];
      if (q > Q_W'(MSG_MAX)) begin
        check_magnitude[i] <= MAG_W'(MSG_MAX);
      end else if (q < -Q_W'(MSG_MAX)) begin
        check_magnitude[i] <= MAG_W'(MSG_MAX);
      end else begin
        check_magnitude[i] <= $unsigned(q[Q_W-1] ? MAG_W'(-q) : MAG_W'(q));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      store_wr_data[i*QE_W+:QE_W] = {check_decision[i], check_q[i]};
    end
  end

  // ==========================================================================
  // Write-back path: new posterior, inverse shift
  // ==========================================================================

  logic [WORD_W-1:0] post_update;
  logic              change;

  always_comb begin
    change = 1'b0;
    for (int i = 0; i < Z; i++) begin
      logic                           decision_read;
      logic signed [         Q_W-1:0] q;
      logic                           p;
      logic        [     INDEX_W-1:0] i1;
      logic        [RECORD_MAG_W-1:0] mag1;
      logic        [RECORD_MAG_W-1:0] mag2;
      logic        [RECORD_MAG_W-1:0] mag;
      logic signed [           Q_W:0] sum;
      logic signed [      POST_W-1:0] l_new;
      {decision_read, q} = store_rd_data[i*QE_W+:QE_W];
      {p, i1, mag1, mag2} = record[i];
      mag = (update_index == i1) ? mag2 : mag1;
      if (p ^ q[Q_W-1]) begin
        sum = (Q_W + 1)'(q) - $signed((Q_W + 1)'(mag));
      end else begin
        sum = (Q_W + 1)'(q) + $signed((Q_W + 1)'(mag));
      end
      if (sum > (Q_W + 1)'(POST_MAX)) begin
        l_new = POST_W'(POST_MAX);
      end else if (sum < -(Q_W + 1)'(POST_MAX)) begin
        l_new = -POST_W'(POST_MAX);
      end else begin
        l_new = POST_W'(sum);
      end
      post_update[i*POST_W+:POST_W] = $unsigned(l_new);
      change = change || (l_new[POST_W-1] != decision_read);
    end
  end

  logic [WORD_W-1:0] post_update_q;

  always_ff @(posedge clk) begin
    post_update_q <= post_update;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_change <= 1'b0;
    end else begin
      update_change <= change && update_valid;
    end
  end

  azr_ldpc_shift #(
      .LANE_W(POST_W),
      .LANES (Z)
  ) u_write_shift (
      .clk     (clk),
      .in_data (post_update_q),
      .in_shift(update_shift),
      .out_data(wr_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_change_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) update_change |-> $past(update_valid))
  else $error("azr_ldpc_vnu: decision change without an update");

  a_update_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> !$isunknown(update_index))
  else $error("azr_ldpc_vnu: update without a known column index");
  // verilator coverage_on
`endif

endmodule
