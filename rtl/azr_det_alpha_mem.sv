// ============================================================================
// azr_det_alpha_mem.sv : forward metrics of one window
// ============================================================================

module azr_det_alpha_mem
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // Forward run, one position per clock
    input  logic                    fwd_valid,
    input  logic        [IDX_W-1:0] fwd_index,
    input  logic                    fwd_par,
    input  metric_vec_t             fwd_metric,
    // Backward run, one clock ahead of its use
    input  logic                    bwd_valid,
    input  logic        [IDX_W-1:0] bwd_index,
    input  logic                    bwd_par,
    output metric_vec_t             bwd_metric
);

  localparam logic [IDX_W-1:0] LAST = IDX_W'(WIN_LEN - 1);

  function automatic logic [IDX_W-1:0] slot_addr(input logic [IDX_W-1:0] index,
                                                 input logic reverse);
    return reverse ? LAST - index : index;
  endfunction

  // ==========================================================================
  // Write stage
  // ==========================================================================

  // Windows alternate between rising and falling addresses, so the backward
  // run of one window frees each address just ahead of the forward run of the
  // next. Writes go out one clock after the forward step, which keeps every
  // write two clocks behind the read of its address. The last position of a
  // window is formed in the clock before the backward run needs it, so it
  // takes the bypass register and never enters the store.
  logic                    wr_en;
  logic        [IDX_W-1:0] wr_addr;
  metric_vec_t             wr_data;
  metric_vec_t             last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en   <= 1'b0;
      wr_addr <= '0;
    end else begin
      wr_en   <= fwd_valid && (fwd_index != LAST);
      wr_addr <= slot_addr(fwd_index, fwd_par);
    end
  end

  always_ff @(posedge clk) begin
    wr_data <= fwd_metric;
    if (fwd_valid && (fwd_index == LAST)) begin
      last_q <= fwd_metric;
    end
  end

  // ==========================================================================
  // Store and read
  // ==========================================================================

  logic        rd_en;
  logic        bypass_q;
  metric_vec_t rd_data;

  assign rd_en = bwd_valid && (bwd_index != LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= bwd_index == LAST;
    end
  end

  azr_ram_2p #(
      .DEPTH(WIN_LEN),
      .WIDTH(STATES * METRIC_W)
  ) u_store (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(slot_addr(bwd_index, bwd_par)),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  assign bwd_metric = bypass_q ? last_q : rd_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // A window forwarded for a job that is then cancelled has no backward
  // run, so only the use of the bypass register is checked.
  logic last_ready;
  logic use_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ready <= 1'b0;
      use_q      <= 1'b0;
    end else begin
      use_q <= bwd_valid && (bwd_index == LAST);
      if (fwd_valid && (fwd_index == LAST)) begin
        last_ready <= 1'b1;
      end else if (use_q) begin
        last_ready <= 1'b0;
      end
    end
  end

  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !wr_en)
  else $error("azr_det_alpha_mem: store written in reset");

  a_bypass_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) use_q |-> last_ready)
  else $error("azr_det_alpha_mem: last position used before the forward run formed it");
  // verilator coverage_on
`endif

endmodule
