// ============================================================================
// azr_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module azr_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Mapping
  // ==========================================================================

`ifdef AZR_SYNTH_MACROS
  // Arrays of up to 4,096 bits stay in flops. Deep arrays use the 2048-word
  // macro, all others 256-word macros.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int DEEP_MIN = 1024;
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
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end

  end

`ifdef AZR_SYNTH_MACROS
  if (USE_MACROS && DEPTH > DEEP_MIN) begin : g_deep

    // ========================================================================
    // Tiling with 2048 x 39 macros
    // ========================================================================

    localparam int TILE_D = 2048;
    localparam int TILE_W = 39;
    localparam int TILE_A = 11;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int PAD_W = COLS * TILE_W;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [   PAD_W-1:0] wdata_pad;
    logic [  TILE_A-1:0] tile_addr;
    logic [   ROW_W-1:0] row;
    logic [   ROW_W-1:0] row_q;
    logic [   PAD_W-1:0] row_data [ROWS];
    logic [TILE_A+ROW_W-1:0] addr_ext;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata;
      addr_ext = '0;
      addr_ext[ADDR_W-1:0] = addr;
    end

    assign tile_addr = addr_ext[TILE_A-1:0];
    assign row       = addr_ext[TILE_A+:ROW_W];

    always_ff @(posedge clk) begin
      if (en) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;
      assign row_en = en && (row == ROW_W'(unsigned'(r)));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_W+:TILE_W]),
            .rd_out (row_data[r][c*TILE_W+:TILE_W])
        );
      end
    end

    assign rdata = row_data[row_q][WIDTH-1:0];

  end

  if (USE_MACROS && DEPTH <= DEEP_MIN) begin : g_tiled

    // ========================================================================
    // Tiling with 256-word macros
    // ========================================================================

    localparam int TILE_D = 256;
    localparam int TILE_A = 8;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // Width split: 256-bit macros, then one each of 128, 64 and 32 bits
    localparam int WIDE_TILES = WIDTH / 256;
    localparam int REST = ((WIDTH - 256 * WIDE_TILES + 31) / 32) * 32;
    localparam bit HAS_128 = REST >= 128;
    localparam bit HAS_64 = (REST % 128) >= 64;
    localparam bit HAS_32 = (REST % 64) >= 32;
    localparam int OFS_128 = 256 * WIDE_TILES;
    localparam int OFS_64 = OFS_128 + (HAS_128 ? 128 : 0);
    localparam int OFS_32 = OFS_64 + (HAS_64 ? 64 : 0);
    localparam int PAD_W = 256 * WIDE_TILES + REST;

    logic [   PAD_W-1:0] wdata_pad;
    logic [  TILE_A-1:0] tile_addr;
    logic [   ROW_W-1:0] row;
    logic [   ROW_W-1:0] row_q;
    logic [   PAD_W-1:0] row_data [ROWS];
    logic [TILE_A+ROW_W-1:0] addr_ext;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata;
      addr_ext = '0;
      addr_ext[ADDR_W-1:0] = addr;
    end

    assign tile_addr = addr_ext[TILE_A-1:0];
    assign row       = addr_ext[TILE_A+:ROW_W];

    always_ff @(posedge clk) begin
      if (en) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;
      assign row_en = en && (row == ROW_W'(unsigned'(r)));

      for (genvar c = 0; c < WIDE_TILES; c++) begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*256+:256]),
            .rd_out (row_data[r][c*256+:256])
        );
      end

      if (HAS_128) begin : g_128
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[OFS_128+:128]),
            .rd_out (row_data[r][OFS_128+:128])
        );
      end

      if (HAS_64) begin : g_64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[OFS_64+:64]),
            .rd_out (row_data[r][OFS_64+:64])
        );
      end

      if (HAS_32) begin : g_32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[OFS_32+:32]),
            .rd_out (row_data[r][OFS_32+:32])
        );
      end
    end

    assign rdata = row_data[row_q][WIDTH-1:0];

  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_addr_range :
  assert property (@(posedge clk) en |-> (int'(addr) < DEPTH))
  else $error("azr_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
  // verilator coverage_on
`endif

endmodule
