// ============================================================================
// azr_buf_rsp_formal.sv : read response latency and data source
// ============================================================================

module azr_buf_rsp_formal
  import azr_pkg::*;
#(
    parameter  int ARRAYS = RESULT_SETS,
    parameter  int SEL_W  = SET_SEL_W,
    parameter  int WORD_W = 2,
    parameter  bit WIDE   = 1'b0,
    localparam int RSP_W  = WIDE ? SUBBANKS * WORD_W : WORD_W
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        fire_req,
    input  logic [ SEL_W-1:0]                           sel,
    input  logic [  SB_W-1:0]                           sb,
    input  logic [ARRAYS-1:0][SUBBANKS-1:0][WORD_W-1:0] rdata_flat,
    output logic                                        rsp_valid,
    output logic [ RSP_W-1:0]                           rsp_data
);

  // Requests name an existing array, as the sector buffer checks.
  logic                            fire;
  logic [SUBBANKS-1:0][WORD_W-1:0] rdata[ARRAYS];

  assign fire = fire_req && (int'(sel) < ARRAYS);

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      rdata[a] = rdata_flat[a];
    end
  end

  azr_buf_rsp #(
      .ARRAYS(ARRAYS),
      .SEL_W (SEL_W),
      .WORD_W(WORD_W),
      .WIDE  (WIDE)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (fire),
      .sel      (sel),
      .sb       (sb),
      .rdata    (rdata),
      .rsp_valid(rsp_valid),
      .rsp_data (rsp_data)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  // The RAM answers one clock after the request, the response one later.
  logic             fire_d1;
  logic             fire_d2;
  logic [SEL_W-1:0] sel_d1;
  // Wide reads take every sub-bank
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SB_W-1:0] sb_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RSP_W-1:0] expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_d1 <= 1'b0;
      fire_d2 <= 1'b0;
    end else begin
      fire_d1 <= fire;
      fire_d2 <= fire_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      sel_d1 <= sel;
      sb_d1  <= sb;
    end
  end

  if (WIDE) begin : g_wide
    always_ff @(posedge clk) begin
      if (fire_d1) begin
        expect_q <= RSP_W'(rdata_flat[sel_d1]);
      end
    end
  end else begin : g_narrow
    always_ff @(posedge clk) begin
      if (fire_d1) begin
        expect_q <= rdata_flat[sel_d1][sb_d1];
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_latency;
  logic p_data;

  assign p_latency = rsp_valid == fire_d2;
  assign p_data    = !rsp_valid || (rsp_data == expect_q);

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      a_latency : assert (p_latency);
      a_data : assert (p_data);
    end
  end
`else
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) p_latency)
  else $error("azr_buf_rsp_formal: response not exactly %0d clocks after the request", BUF_RD_LAT);

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n) p_data)
  else $error("azr_buf_rsp_formal: response data not from the requested word");
`endif

endmodule
