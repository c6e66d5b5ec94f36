// ============================================================================
// azr_buf_array.sv : one buffer array of four sub-banks with arbiter
// ============================================================================

module azr_buf_array
  import azr_pkg::*;
#(
    parameter  int  DEPTH  = BLOCK_COLS,
    parameter  int  WORD_W = SMP_WORD_W,
    parameter  int  AGENTS = 2,
    parameter  type acc_t  = logic,
    localparam int  ADDR_W = $clog2(DEPTH)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [  AGENTS-1:0]             acc_valid,
    input  acc_t                            acc      [AGENTS],
    output logic [  AGENTS-1:0]             acc_ready,
    input  logic [SUBBANKS-1:0][WORD_W-1:0] wdata,
    output logic [SUBBANKS-1:0][WORD_W-1:0] rdata
);

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  logic              sel_valid;
  acc_t              sel;
  logic [AGENTS-1:0] grant;

  azr_buf_arb #(
      .AGENTS(AGENTS),
      .req_t (acc_t)
  ) u_arb (
      .req_valid(acc_valid),
      .req      (acc),
      .req_ready(acc_ready),
      .grant    (grant),
      .acc_valid(sel_valid),
      .acc      (sel)
  );

  // ==========================================================================
  // Sub-banks
  // ==========================================================================

  for (genvar s = 0; s < SUBBANKS; s++) begin : g_bank
    logic bank_en;

    assign bank_en = sel_valid && (sel.wide || (sel.sb == SB_W'(unsigned'(s))));

    azr_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en),
        .we   (sel.write),
        .addr (sel.col[ADDR_W-1:0]),
        .wdata(wdata[s]),
        .rdata(rdata[s])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("azr_buf_array: two grants in one clock");

  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (|acc_valid) |-> (|grant))
  else $error("azr_buf_array: requests left without a grant");

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> (int'(sel.col) < DEPTH))
  else $error("azr_buf_array: column %0d beyond depth %0d", sel.col, DEPTH);
  // verilator coverage_on
`endif

endmodule
