// ============================================================================
// azr_ldpc_cnu.sv : check-node units of one layer
// ============================================================================

module azr_ldpc_cnu
  import azr_pkg::*;
#(
    parameter int SLOTS = 2,
    localparam int MAG_W = 5,
    localparam int ACC_W = MAG_W + 1,
    localparam int INDEX_W = 6,
    localparam int RECORD_MAG_W = 5,
    localparam int RECORD_W = 1 + INDEX_W + 2 * RECORD_MAG_W
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [      3:0]                          norm,
    // Messages of the layer being read
    input  logic [SLOTS-1:0]                          in_valid,
    input  logic                                      in_first,
    input  logic                                      in_last,
    input  logic                                      in_lpar,
    input  logic [SLOTS-1:0][ INDEX_W-1:0]            in_k,
    input  logic [SLOTS-1:0][       Z-1:0][MAG_W-1:0] in_mag,
    input  logic [SLOTS-1:0][       Z-1:0]            in_sgn,
    input  logic [SLOTS-1:0][       Z-1:0]            in_hd,
    // Finished layer
    output logic                                      layer_done,
    output logic                                      layer_unsatisfied,
    output logic [    Z-1:0][RECORD_W-1:0]            layer_record,
    // Record for the write-back
    input  logic                                      wb_lpar,
    output logic [    Z-1:0][RECORD_W-1:0]            wb_rec
);

  localparam logic [ACC_W-1:0] EMPTY = '1;

  // ==========================================================================
  // Accumulation over the layer's reads
  // ==========================================================================

  logic [Z-1:0][  ACC_W-1:0] acc_m1;
  logic [Z-1:0][  ACC_W-1:0] acc_m2;
  logic [Z-1:0][INDEX_W-1:0] acc_i1;
  logic [Z-1:0]              acc_p;
  logic [Z-1:0]              acc_par;
  logic                      last_q;
  logic                      lpar_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Z; i++) begin
      logic [  ACC_W-1:0] new1;
      logic [  ACC_W-1:0] new2;
      logic [INDEX_W-1:0] new_i;
      logic [  ACC_W-1:0] old1;
      logic [  ACC_W-1:0] old2;
      logic [INDEX_W-1:0] old_i;
      logic               sign_x;
      logic               par_x;

      // Incoming pair, ties to the earlier slot
      new1   = EMPTY;
      new2   = EMPTY;
      new_i  = '0;
      sign_x = 1'b0;
      par_x  = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (in_valid[s]) begin
          logic [ACC_W-1:0] x;
          x      = {1'b0, in_mag[s][i]};
          sign_x = sign_x ^ in_sgn[s][i];
          par_x  = par_x ^ in_hd[s][i];
          if (x < new1) begin
            new2  = new1;
            new1  = x;
            new_i = in_k[s];
          end else if (x < new2) begin
            new2 = x;
          end
        end
      end

      // Merge, ties to the accumulated (earlier) entry
      old1  = in_first ? EMPTY : acc_m1[i];
      old2  = in_first ? EMPTY : acc_m2[i];
      old_i = in_first ? '0 : acc_i1[i];
      if (|in_valid) begin
        if (new1 < old1) begin
          acc_m1[i] <= new1;
          acc_i1[i] <= new_i;
          acc_m2[i] <= (old1 < new2) ? old1 : new2;
        end else begin
          acc_m1[i] <= old1;
          acc_i1[i] <= old_i;
          acc_m2[i] <= (old2 < new1) ? old2 : new1;
        end
        acc_p[i]   <= (in_first ? 1'b0 : acc_p[i]) ^ sign_x;
        acc_par[i] <= (in_first ? 1'b0 : acc_par[i]) ^ par_x;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 1'b0;
      lpar_q <= 1'b0;
    end else begin
      last_q <= in_last && (|in_valid);
      if (|in_valid) begin
        lpar_q <= in_lpar;
      end
    end
  end

  // ==========================================================================
  // Finished records, one bank per layer parity
  // ==========================================================================

  function automatic logic [RECORD_MAG_W-1:0] scale(logic [MAG_W-1:0] m, logic [3:0] factor);
    logic [MAG_W+3:0] product;
    logic [MAG_W+3:0] scaled;
    product = (MAG_W + 4)'(m) * (MAG_W + 4)'(factor);
    scaled  = product >> 3;
    return (scaled > (MAG_W + 4)'(unsigned'(MSG_MAX))) ? RECORD_MAG_W'(unsigned'(MSG_MAX)) : RECORD_MAG_W'(scaled);
  endfunction

  logic [1:0][Z-1:0][RECORD_W-1:0] bank;
  logic                            layer_done_parity;

  always_ff @(posedge clk) begin
    if (last_q) begin
      for (int i = 0; i < Z; i++) begin
        bank[lpar_q][i] <= {
          acc_p[i], acc_i1[i], scale(acc_m1[i][MAG_W-1:0], norm), scale(acc_m2[i][MAG_W-1:0], norm)
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_done <= 1'b0;
      layer_unsatisfied <= 1'b0;
      layer_done_parity <= 1'b0;
    end else begin
      layer_done <= last_q;
      if (last_q) begin
        layer_unsatisfied <= |acc_par;
        layer_done_parity <= lpar_q;
      end
    end
  end

  assign layer_record = bank[layer_done_parity];
  assign wb_rec = bank[wb_lpar];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_full_at_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_q |-> ((acc_m1[0] != EMPTY) && (acc_m2[0] != EMPTY)))
  else $error("azr_ldpc_cnu: layer finished with fewer than two messages");

  a_first_has_input :
  assert property (@(posedge clk) disable iff (!rst_n) (in_first || in_last) |-> (|in_valid))
  else $error("azr_ldpc_cnu: layer boundary without a message");
  // verilator coverage_on
`endif

endmodule
