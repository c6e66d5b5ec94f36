// ============================================================================
// azr_ldpc_qstore_slice.sv : one macro-wide slice of the Q store
// ============================================================================

module azr_ldpc_qstore_slice #(
    parameter  int SLOTS   = 2,
    parameter  int DEPTH   = 19,
    parameter  int WIDTH   = 256,
    localparam int BUFFERS = 3,
    localparam int BUF_W   = 2,
    localparam int ADDR_W  = $clog2(DEPTH)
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

  // One buffer per layer in flight, three layers deep, so the write of one
  // layer and the read of an older one never meet in a RAM. Each RAM spans
  // the whole address range so that no read passes its end.

  // ==========================================================================
  // Buffers
  // ==========================================================================

  logic [BUFFERS-1:0][SLOTS-1:0][WIDTH-1:0] ram_rdata;
  logic [  BUF_W-1:0]                       rd_buf_q;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic              ram_we;
      logic              ram_re;
      logic [ADDR_W-1:0] ram_addr;

      assign ram_we   = wr_valid[s] && (int'(wr_buf) == b);
      assign ram_re   = rd_valid && (int'(rd_buf) == b);
      assign ram_addr = ram_we ? wr_addr : rd_addr;

      azr_ram_sp #(
          .DEPTH(1 << ADDR_W),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (ram_we || ram_re),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(wr_data[s]),
          .rdata(ram_rdata[b][s])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_q <= '0;
    end else if (rd_valid) begin
      rd_buf_q <= rd_buf;
    end
  end

  always_comb begin
    rd_data = ram_rdata[0];
    for (int b = 1; b < BUFFERS; b++) begin
      if (int'(rd_buf_q) == b) begin
        rd_data = ram_rdata[b];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_no_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_valid && (|wr_valid)) |-> (rd_buf != wr_buf))
  else $error("azr_ldpc_qstore_slice: read and write of buffer %0d in one clock", rd_buf);

  a_wr_buf_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|wr_valid) |-> (int'(wr_buf) < BUFFERS))
  else $error("azr_ldpc_qstore_slice: write buffer index out of range");

  a_rd_buf_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (int'(rd_buf) < BUFFERS))
  else $error("azr_ldpc_qstore_slice: read buffer index out of range");

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|wr_valid) |-> (int'(wr_addr) < DEPTH))
  else $error("azr_ldpc_qstore_slice: write address %0d out of range", wr_addr);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (int'(rd_addr) < DEPTH))
  else $error("azr_ldpc_qstore_slice: read address %0d out of range", rd_addr);
  // verilator coverage_on
`endif

endmodule
