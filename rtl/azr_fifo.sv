// ============================================================================
// azr_fifo.sv : synchronous FIFO in flops
// ============================================================================

module azr_fifo #(
    parameter  type T       = logic,
    parameter  int  DEPTH   = 2,
    localparam int  PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int  COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic push,
    input  T     push_data,
    input  logic pop,
    output T     head,
    output logic empty,
    output logic full
);

  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  T                   mem     [DEPTH];
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count_q;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_LAST) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PTR_LAST) ? '0 : rd_ptr + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= push_data;
    end
  end

  assign head  = mem[rd_ptr];
  assign empty = (count_q == '0);
  assign full  = (count_q == COUNT_FULL);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("azr_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("azr_fifo: pop while empty");

  // A depth that is no power of two leaves pointer values past the last word.
  a_pointers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(wr_ptr) < DEPTH) && (int'(rd_ptr) < DEPTH) && (int'(count_q) <= DEPTH))
  else $error("azr_fifo: pointer past the last word");
  // verilator coverage_on
`endif

endmodule
