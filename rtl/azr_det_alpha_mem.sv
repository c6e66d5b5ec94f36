// ============================================================================
// azr_det_alpha_mem.sv : forward metrics of one window
// ============================================================================

module azr_det_alpha_mem
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                    clk,
    input  logic                    wr_valid,
    input  logic        [IDX_W-1:0] wr_addr,
    input  metric_vec_t             wr_data,
    input  logic        [IDX_W-1:0] rd_addr,
    output metric_vec_t             rd_data
);

  // The backward run reads each address in the clock that the forward run of
  // the next window rewrites it, so a read returns the contents from before
  // the write of the same clock.
  metric_vec_t mem[WORD_POS];

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      mem[wr_addr] <= wr_data;
    end
  end

  assign rd_data = mem[rd_addr];

endmodule
