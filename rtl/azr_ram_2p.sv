// ============================================================================
// azr_ram_2p.sv : two-port RAM wrapper, one read and one write
// ============================================================================

module azr_ram_2p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // ==========================================================================
  // Mapping
  // ==========================================================================

`ifdef AZR_SYNTH_MACROS
  // Arrays of up to 4,096 bits stay in flops, all others use 64 x 64
  // register-file macros.
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS_MAX;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array

    // ========================================================================
    // Behavioural array
    // ========================================================================

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

`ifdef AZR_SYNTH_MACROS
  if (USE_MACROS) begin : g_tiled

    // ========================================================================
    // Tiling with 64 x 64 register files
    // ========================================================================

    localparam int TILE_D = 64;
    localparam int TILE_W = 64;
    localparam int TILE_A = 6;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int PAD_W = COLS * TILE_W;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [       PAD_W-1:0] wr_data_pad;
    logic [TILE_A+ROW_W-1:0] rd_addr_ext;
    logic [TILE_A+ROW_W-1:0] wr_addr_ext;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] rd_row_q;
    logic [       ROW_W-1:0] wr_row;
    logic [       PAD_W-1:0] row_data    [ROWS];

    always_comb begin
      wr_data_pad             = '0;
      wr_data_pad[WIDTH-1:0]  = wr_data;
      rd_addr_ext             = '0;
      rd_addr_ext[ADDR_W-1:0] = rd_addr;
      wr_addr_ext             = '0;
      wr_addr_ext[ADDR_W-1:0] = wr_addr;
    end

    assign rd_row = rd_addr_ext[TILE_A+:ROW_W];
    assign wr_row = wr_addr_ext[TILE_A+:ROW_W];

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && (rd_row == ROW_W'(unsigned'(r)));
      assign row_wr_en = wr_en && (wr_row == ROW_W'(unsigned'(r)));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_addr_ext[TILE_A-1:0]),
            .rdata_out(row_data[r][c*TILE_W+:TILE_W]),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_addr_ext[TILE_A-1:0]),
            .wdata_in (wr_data_pad[c*TILE_W+:TILE_W]),
            .wmask_in ('1)
        );
      end
    end

    assign rd_data = row_data[rd_row_q][WIDTH-1:0];

  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Neither the behavioural array nor the macro is relied on for a read and
  // a write of one address in one clock.
  a_no_collision :
  assert property (@(posedge clk) rd_en && wr_en |-> (rd_addr != wr_addr))
  else $error("azr_ram_2p: read and write of address %0d in one clock", rd_addr);

  a_rd_range :
  assert property (@(posedge clk) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("azr_ram_2p: read address %0d beyond depth %0d", rd_addr, DEPTH);

  a_wr_range :
  assert property (@(posedge clk) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("azr_ram_2p: write address %0d beyond depth %0d", wr_addr, DEPTH);
  // verilator coverage_on
`endif

endmodule
