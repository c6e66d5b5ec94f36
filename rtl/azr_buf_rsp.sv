// ============================================================================
// azr_buf_rsp.sv : buffer read response select and register
// ============================================================================

module azr_buf_rsp
  import azr_pkg::*;
#(
    parameter  int ARRAYS = RESULT_SETS,
    parameter  int SEL_W  = SET_SEL_W,
    parameter  int WORD_W = LED_WORD_W,
    parameter  bit WIDE   = 1'b0,
    localparam int RSP_W  = WIDE ? SUBBANKS * WORD_W : WORD_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            fire,
    input  logic [   SEL_W-1:0]             sel,
    input  logic [    SB_W-1:0]             sb,
    input  logic [SUBBANKS-1:0][WORD_W-1:0] rdata    [ARRAYS],
    output logic                            rsp_valid,
    output logic [   RSP_W-1:0]             rsp_data
);

  // ==========================================================================
  // Access stage
  // ==========================================================================

  // One-hot selects are kept in flops so that the wide select fans out from
  // a register while the macro output settles.
  logic                            read_q;
  logic [ARRAYS-1:0][SUBBANKS-1:0] hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      hit_q  <= '0;
    end else begin
      read_q <= fire;
      for (int a = 0; a < ARRAYS; a++) begin
        for (int s = 0; s < SUBBANKS; s++) begin
          hit_q[a][s] <= fire && (sel == SEL_W'(unsigned'(a))) && (WIDE || (sb == SB_W'(unsigned'(s))));
        end
      end
    end
  end

  // ==========================================================================
  // Response stage
  // ==========================================================================

  logic [RSP_W-1:0] data;

  always_comb begin
    data = '0;
    for (int a = 0; a < ARRAYS; a++) begin
      for (int s = 0; s < SUBBANKS; s++) begin
        if (WIDE) begin
          data[s*WORD_W+:WORD_W] = data[s*WORD_W+:WORD_W] | ({WORD_W{hit_q[a][s]}} & rdata[a][s]);
        end else begin
          data[WORD_W-1:0] = data[WORD_W-1:0] | ({WORD_W{hit_q[a][s]}} & rdata[a][s]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rsp_data <= data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> ##BUF_RD_LAT rsp_valid)
  else $error("azr_buf_rsp: response not %0d clocks after the request", BUF_RD_LAT);

  a_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(fire, BUF_RD_LAT))
  else $error("azr_buf_rsp: response without a request");

  logic [ARRAYS-1:0] array_hit;

  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      array_hit[a] = |hit_q[a];
    end
  end

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> $onehot(
      array_hit
  ) && (WIDE || $onehot(
      hit_q
  )))
  else $error("azr_buf_rsp: response from no array or several");
  // verilator coverage_on
`endif

endmodule
