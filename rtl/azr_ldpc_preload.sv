// ============================================================================
// azr_ldpc_preload.sv : Le_det load of the idle posterior memory
// ============================================================================

module azr_ldpc_preload
  import azr_pkg::*;
#(
    parameter  type led_rd_t = azr_set_wide_addr_t,
    localparam int  WORD_W   = Z * POST_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic    [ SET_SEL_W-1:0] tag,
    input  logic                     memory,
    output logic                     done,
    // Le_det wide read
    output logic                     led_rd_valid,
    input  logic                     led_rd_ready,
    output led_rd_t                  led_rd,
    input  logic                     led_rsp_valid,
    input  logic    [LED_WIDE_W-1:0] led_rsp_data,
    // Posterior write
    output logic                     wr_valid,
    output logic                     wr_memory,
    output logic    [     COL_W-1:0] wr_col,
    output logic    [    WORD_W-1:0] wr_data
);

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                            active;
  logic [    COL_W-1:0]            issue_col;
  logic [    COL_W-1:0]            loaded_cols;
  logic [SET_SEL_W-1:0]            tag_q;
  logic                            memory_q;
  logic [ BUF_RD_LAT:1]            in_flight;
  logic [ BUF_RD_LAT:1][COL_W-1:0] flight_col;
  logic                            issue;

  assign led_rd_valid = active && (int'(issue_col) < BLOCK_COLS);
  assign led_rd.sel   = tag_q;
  assign led_rd.col   = issue_col;
  assign issue        = led_rd_valid && led_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      issue_col   <= '0;
      loaded_cols <= '0;
      tag_q       <= '0;
      memory_q    <= 1'b0;
      in_flight   <= '0;
      flight_col  <= '0;
      done        <= 1'b0;
    end else begin
      done          <= 1'b0;
      in_flight[1]  <= issue;
      flight_col[1] <= issue_col;
      for (int n = 2; n <= BUF_RD_LAT; n++) begin
        in_flight[n]  <= in_flight[n-1];
        flight_col[n] <= flight_col[n-1];
      end
      if (start) begin
        active      <= 1'b1;
        issue_col   <= '0;
        loaded_cols <= '0;
        tag_q       <= tag;
        memory_q    <= memory;
      end else begin
        if (issue) begin
          issue_col <= issue_col + 1'b1;
        end
        if (in_flight[BUF_RD_LAT]) begin
          loaded_cols <= loaded_cols + 1'b1;
          if (int'(loaded_cols) == BLOCK_COLS - 1) begin
            active <= 1'b0;
            done   <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Posterior words
  // ==========================================================================

  assign wr_valid  = in_flight[BUF_RD_LAT];
  assign wr_memory = memory_q;
  assign wr_col    = flight_col[BUF_RD_LAT];

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      wr_data[i*POST_W+:POST_W] = {
        {(POST_W - LE_DET_W) {led_rsp_data[(i+1)*LE_DET_W-1]}}, led_rsp_data[i*LE_DET_W+:LE_DET_W]
      };
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_response_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight[BUF_RD_LAT] |-> led_rsp_valid)
  else $error("azr_ldpc_preload: Le_det response missing");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active && (in_flight == '0))
  else $error("azr_ldpc_preload: preload started while one is running");

  a_led_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (led_rd_valid && !led_rd_ready) |=> (led_rd_valid && $stable(
      led_rd
  )))
  else $error("azr_ldpc_preload: Le_det request changed before it was taken");

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (int'(wr_col) < BLOCK_COLS))
  else $error("azr_ldpc_preload: column out of range");
  // verilator coverage_on
`endif

endmodule
