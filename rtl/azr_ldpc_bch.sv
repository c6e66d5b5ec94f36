// ============================================================================
// azr_ldpc_bch.sv : BCH syndromes of the decoded information word
// ============================================================================

module azr_ldpc_bch
  import azr_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            start,
    input  logic            in_valid,
    input  logic [   Z-1:0] in_bits,
    output logic            done,
    output logic [GF_M-1:0] s1,
    output logic [GF_M-1:0] s3
);

  localparam int GROUPS = 16;
  localparam int GROUP_LANES = Z / GROUPS;
  localparam int COUNT_W = $clog2(INFO_COLS + 1);

  // ==========================================================================
  // Lane sums, first half
  // ==========================================================================

  logic [GROUPS-1:0][GF_M-1:0] part1;
  logic [GROUPS-1:0][GF_M-1:0] part3;
  logic                        part_valid;

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GF_M-1:0] acc1;
      logic [GF_M-1:0] acc3;
      acc1 = '0;
      acc3 = '0;
      for (int i = g * GROUP_LANES; i < (g + 1) * GROUP_LANES; i++) begin
        if (in_bits[i]) begin
          acc1 = acc1 ^ azr_gf_pkg::S1_LANE[i];
          acc3 = acc3 ^ azr_gf_pkg::S3_LANE[i];
        end
      end
      part1[g] <= acc1;
      part3[g] <= acc3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
    end else begin
      part_valid <= in_valid && !start;
    end
  end

  // ==========================================================================
  // Horner step over columns
  // ==========================================================================

  logic [   GF_M-1:0] sum1;
  logic [   GF_M-1:0] sum3;
  logic [   GF_M-1:0] acc1;
  logic [   GF_M-1:0] acc3;
  logic [COUNT_W-1:0] count;

  always_comb begin
    sum1 = '0;
    sum3 = '0;
    for (int g = 0; g < GROUPS; g++) begin
      sum1 = sum1 ^ part1[g];
      sum3 = sum3 ^ part3[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc1  <= '0;
      acc3  <= '0;
      count <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        acc1  <= '0;
        acc3  <= '0;
        count <= '0;
      end else if (part_valid) begin
        acc1  <= azr_gf_pkg::gf_mul_const(acc1, azr_gf_pkg::MUL_A256) ^ sum1;
        acc3  <= azr_gf_pkg::gf_mul_const(acc3, azr_gf_pkg::MUL_A768) ^ sum3;
        count <= count + 1'b1;
        done  <= (int'(count) == INFO_COLS - 1);
      end
    end
  end

  // Syndromes of the word less the BCH coset word
  assign s1 = acc1 ^ azr_gf_pkg::BCH_COSET_S1;
  assign s3 = acc3 ^ azr_gf_pkg::BCH_COSET_S3;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_column_count :
  assert property (@(posedge clk) disable iff (!rst_n) part_valid |-> (int'(count) < INFO_COLS))
  else $error("azr_ldpc_bch: more than %0d information columns", INFO_COLS);
  // verilator coverage_on
`endif

endmodule
