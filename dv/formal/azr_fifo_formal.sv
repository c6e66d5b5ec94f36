// ============================================================================
// azr_fifo_formal.sv : FIFO against a shift-register reference
// ============================================================================

module azr_fifo_formal #(
    parameter int DEPTH  = 3,
    parameter int DATA_W = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_req,
    input  logic [DATA_W-1:0] push_data,
    input  logic              pop_req,
    output logic              empty,
    output logic              full
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [DATA_W-1:0] data_t;

  // Legal use only: no pop when empty, no push when full unless it pops too.
  logic  push;
  logic  pop;
  data_t head;

  assign pop  = pop_req && !empty;
  assign push = push_req && (!full || pop);

  azr_fifo #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  data_t               ref_data  [DEPTH];
  logic  [COUNT_W-1:0] ref_count;
  logic  [COUNT_W-1:0] ref_keep;

  assign ref_keep = pop ? ref_count - 1'b1 : ref_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_keep + COUNT_W'(push);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop && i < DEPTH - 1) begin
        ref_data[i] <= ref_data[i+1];
      end
      if (push && COUNT_W'(unsigned'(i)) == ref_keep) begin
        ref_data[i] <= push_data;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_count;
  logic p_empty;
  logic p_full;
  logic p_order;

  // Constant at a depth of 2**n - 1, kept for the other depths
  /* verilator lint_off CMPCONST */
  assign p_count = ref_count <= COUNT_W'(unsigned'(DEPTH));
  /* verilator lint_on CMPCONST */
  assign p_empty = empty == (ref_count == '0);
  assign p_full  = full == (ref_count == COUNT_W'(unsigned'(DEPTH)));
  assign p_order = empty || (head == ref_data[0]);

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
      a_count : assert (p_count);
      a_empty : assert (p_empty);
      a_full : assert (p_full);
      a_order : assert (p_order);
    end
  end
`else
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) p_count)
  else $error("azr_fifo_formal: occupancy beyond depth");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) p_empty)
  else $error("azr_fifo_formal: empty flag wrong");

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) p_full)
  else $error("azr_fifo_formal: full flag wrong");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_order)
  else $error("azr_fifo_formal: head out of order");
`endif

endmodule
