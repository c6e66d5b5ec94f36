// ============================================================================
// azr_ldpc_qstore.sv : Q messages held from read to write-back
// ============================================================================

module azr_ldpc_qstore #(
    parameter  int SLOTS   = 2,
    parameter  int DEPTH   = 19,
    parameter  int WIDTH   = 3072,
    localparam int BUF_W   = 2,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int SLICE_W = 256,
    localparam int SLICES  = WIDTH / SLICE_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [ SLOTS-1:0]            wr_valid,
    input  logic [ BUF_W-1:0]            wr_buf,
    input  logic [ADDR_W-1:0]            wr_addr,
    input  logic [ SLOTS-1:0][WIDTH-1:0] wr_data,
    input  logic                         rd_valid,
    input  logic [ BUF_W-1:0]            rd_buf,
    input  logic [ADDR_W-1:0]            rd_addr,
    output logic [ SLOTS-1:0][WIDTH-1:0] rd_data
);

  // The store is cut into slices one macro wide. Each slice keeps its own
  // copy of the read buffer register, so every path of the store lies inside
  // one slice, and a slice is laid out on a die small enough for a short
  // clock tree.

  // ==========================================================================
  // Slices
  // ==========================================================================

  for (genvar i = 0; i < SLICES; i++) begin : g_slice
    logic [SLOTS-1:0][SLICE_W-1:0] slice_wr_data;
    logic [SLOTS-1:0][SLICE_W-1:0] slice_rd_data;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign slice_wr_data[s]               = wr_data[s][i*SLICE_W+:SLICE_W];
      assign rd_data[s][i*SLICE_W+:SLICE_W] = slice_rd_data[s];
    end

    azr_ldpc_qstore_slice #(
        .SLOTS(SLOTS),
        .DEPTH(DEPTH),
        .WIDTH(SLICE_W)
    ) u_slice (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(wr_valid),
        .wr_buf  (wr_buf),
        .wr_addr (wr_addr),
        .wr_data (slice_wr_data),
        .rd_valid(rd_valid),
        .rd_buf  (rd_buf),
        .rd_addr (rd_addr),
        .rd_data (slice_rd_data)
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (WIDTH % SLICE_W != 0) begin : g_width_check
    $error("azr_ldpc_qstore: width %0d is not a multiple of the slice width %0d", WIDTH, SLICE_W);
  end
`endif

endmodule
