// ============================================================================
// azr_ldpc_ports.sv : Le_det port and posterior memory port selection
// ============================================================================

module azr_ldpc_ports
  import azr_pkg::*;
#(
    parameter  type led_rd_t       = azr_set_wide_addr_t,
    parameter  int  SLOTS          = CIRC_PER_CLK,
    parameter  int  BUFFER_ENTRIES = 16,
    localparam int  WORD_W         = Z * POST_W,
    localparam int  FILL_W         = $clog2(BUFFER_ENTRIES + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Le_det requests of the preload and the end pass
    input  logic                                         preload_led_valid,
    output logic                                         preload_led_ready,
    input  led_rd_t                                      preload_led_rd,
    input  logic                                         end_led_valid,
    output logic                                         end_led_ready,
    input  led_rd_t                                      end_led_rd,
    input  logic                                         end_stopped,
    output logic                                         grant_preload,
    // Le_det port
    output logic                                         led_rd_valid,
    input  logic                                         led_rd_ready,
    output led_rd_t                                      led_rd,
    // Lanes
    input  logic                                         memory,
    input  logic    [ SLOTS-1:0]                         schedule_reserve_valid,
    input  logic    [ SLOTS-1:0][ COL_W-1:0]             schedule_reserve_col,
    input  logic    [ SLOTS-1:0]                         schedule_rd_valid,
    input  logic    [ SLOTS-1:0][ COL_W-1:0]             schedule_rd_col,
    input  logic                                         post_wr_memory,
    input  logic    [ SLOTS-1:0]                         post_wr_valid,
    input  logic    [ SLOTS-1:0][ COL_W-1:0]             post_wr_col,
    input  logic    [ SLOTS-1:0][WORD_W-1:0]             post_wr_data,
    // End pass
    input  logic                                         end_memory,
    input  logic                                         end_reserve_valid,
    input  logic                                         end_rd_valid,
    input  logic    [ COL_W-1:0]                         end_rd_col,
    output logic    [WORD_W-1:0]                         end_rd_data,
    // Preload
    input  logic                                         preload_wr_memory,
    input  logic                                         preload_wr_valid,
    input  logic    [ COL_W-1:0]                         preload_wr_col,
    input  logic    [WORD_W-1:0]                         preload_wr_data,
    // Posterior memories, read data of slot 0 only
    output logic    [       1:0][ SLOTS-1:0]             mem_reserve_valid,
    output logic    [       1:0][ SLOTS-1:0][ COL_W-1:0] mem_reserve_col,
    output logic    [       1:0][ SLOTS-1:0]             mem_rd_valid,
    output logic    [       1:0][ SLOTS-1:0][ COL_W-1:0] mem_rd_col,
    input  logic    [       1:0][WORD_W-1:0]             mem_rd_data,
    output logic    [       1:0][ SLOTS-1:0]             mem_wr_valid,
    output logic    [       1:0][ SLOTS-1:0][ COL_W-1:0] mem_wr_col,
    output logic    [       1:0][ SLOTS-1:0][WORD_W-1:0] mem_wr_data,
    input  logic    [       1:0][FILL_W-1:0]             mem_buffer_used,
    output logic    [       1:0]                         buffer_empty
);

  // ==========================================================================
  // Le_det port
  // ==========================================================================

  // The preload goes first, so the lanes never wait for the end pass of the
  // run they have left. The end pass of a stopped run goes first instead,
  // because it bounds the stop time. A request that was not taken keeps the
  // port, so the buffer sees a stable request.
  logic hold_preload;
  logic hold_end;

  assign grant_preload = hold_preload ||
      (!hold_end && preload_led_valid && !(end_led_valid && end_stopped));

  assign led_rd_valid = grant_preload ? preload_led_valid : end_led_valid;
  assign led_rd = grant_preload ? preload_led_rd : end_led_rd;
  assign end_led_ready = led_rd_ready && !grant_preload;
  assign preload_led_ready = led_rd_ready && grant_preload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_preload <= 1'b0;
      hold_end     <= 1'b0;
    end else begin
      hold_preload <= grant_preload && preload_led_valid && !led_rd_ready;
      hold_end     <= !grant_preload && end_led_valid && !led_rd_ready;
    end
  end

  // ==========================================================================
  // Posterior memory ports
  // ==========================================================================

  for (genvar m = 0; m < 2; m++) begin : g_post
    logic [SLOTS-1:0]             reserve_valid;
    logic [SLOTS-1:0][ COL_W-1:0] reserve_col;
    logic [SLOTS-1:0]             rd_valid;
    logic [SLOTS-1:0][ COL_W-1:0] rd_col;
    logic [SLOTS-1:0]             wr_valid;
    logic [SLOTS-1:0][ COL_W-1:0] wr_col;
    logic [SLOTS-1:0][WORD_W-1:0] wr_data;

    // The lanes, the end pass and the preload each own a different memory, so
    // the selections below never meet.
    always_comb begin
      reserve_valid = '0;
      reserve_col   = schedule_reserve_col;
      rd_valid      = '0;
      rd_col        = schedule_rd_col;
      if (int'(memory) == m) begin
        reserve_valid = schedule_reserve_valid;
        rd_valid = schedule_rd_valid;
      end
      if (int'(end_memory) == m && end_reserve_valid) begin
        reserve_valid[0] = 1'b1;
        reserve_col[0]   = end_rd_col;
        rd_valid[0]      = end_rd_valid;
        rd_col[0]        = end_rd_col;
      end
      wr_valid = (int'(post_wr_memory) == m) ? post_wr_valid : '0;
      wr_col   = post_wr_col;
      wr_data  = post_wr_data;
      if (int'(preload_wr_memory) == m && preload_wr_valid) begin
        wr_valid[0] = 1'b1;
        wr_col[0]   = preload_wr_col;
        wr_data[0]  = preload_wr_data;
      end
    end

    assign mem_reserve_valid[m] = reserve_valid;
    assign mem_reserve_col[m]   = reserve_col;
    assign mem_rd_valid[m]      = rd_valid;
    assign mem_rd_col[m]        = rd_col;
    assign mem_wr_valid[m]      = wr_valid;
    assign mem_wr_col[m]        = wr_col;
    assign mem_wr_data[m]       = wr_data;
    assign buffer_empty[m]      = (mem_buffer_used[m] == '0);
  end

  // End pass read
  assign end_rd_data = mem_rd_data[end_memory];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_led_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(preload_led_ready && end_led_ready))
  else $error("azr_ldpc_ports: Le_det port granted to both requests");

  a_led_grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (led_rd_valid && !led_rd_ready) |=> (grant_preload == $past(
      grant_preload
  )))
  else $error("azr_ldpc_ports: Le_det port changed owner before its request was taken");

  a_led_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (led_rd_valid && !led_rd_ready) |=> (led_rd_valid && $stable(
      led_rd
  )))
  else $error("azr_ldpc_ports: Le_det request changed before it was taken");

  a_end_read_own_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_reserve_valid && ((|schedule_reserve_valid) || (|schedule_rd_valid)) |->
      (end_memory != memory))
  else $error("azr_ldpc_ports: end pass and lanes read the same memory");

  a_preload_write_own_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      preload_wr_valid && (|post_wr_valid) |-> (post_wr_memory != preload_wr_memory))
  else $error("azr_ldpc_ports: preload and lanes write the same memory");
  // verilator coverage_on
`endif

endmodule
