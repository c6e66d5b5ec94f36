// ============================================================================
// azr_ldpc_cmem.sv : compressed check memory and old messages
// ============================================================================

module azr_ldpc_cmem
  import azr_pkg::*;
#(
    parameter  int SLOTS        = 2,
    parameter  int SIGN_DEPTH   = 164,
    localparam int SIGN_ADDR_W  = $clog2(SIGN_DEPTH),
    localparam int INDEX_W      = 6,
    localparam int RECORD_MAG_W = 5,
    localparam int RECORD_W     = 1 + INDEX_W + 2 * RECORD_MAG_W,
    localparam int REC_DEPTH    = 8
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Old signs, read two clocks before use
    input  logic [      SLOTS-1:0]                                 sign_rd_valid,
    input  logic                                                   sign_rd_iteration_parity,
    input  logic                                                   sign_rd_layer_parity,
    input  logic [SIGN_ADDR_W-1:0]                                 sign_rd_addr,
    // Old messages of the layer being read
    input  logic [      SLOTS-1:0][ INDEX_W-1:0]                   old_index,
    input  logic                                                   old_zero,
    output logic [      SLOTS-1:0][       Z-1:0]                   old_sign,
    output logic [      SLOTS-1:0][       Z-1:0][RECORD_MAG_W-1:0] old_magnitude,
    // New signs
    input  logic [      SLOTS-1:0]                                 sign_wr_valid,
    input  logic                                                   sign_wr_iteration_parity,
    input  logic                                                   sign_wr_layer_parity,
    input  logic [SIGN_ADDR_W-1:0]                                 sign_wr_addr,
    input  logic [      SLOTS-1:0][       Z-1:0]                   sign_wr_data,
    // Layer records
    input  logic                                                   record_wr_valid,
    input  logic                                                   record_wr_iteration_parity,
    input  logic [            3:0]                                 record_wr_layer,
    input  logic [          Z-1:0][RECORD_W-1:0]                   record_wr_data,
    input  logic                                                   record_load_valid,
    input  logic                                                   record_load_iteration_parity,
    input  logic [            3:0]                                 record_load_layer
);

  // Every RAM is split by iteration parity and by layer parity. Reads take
  // the previous iteration's copy while the current one is written, and the
  // split by layer keeps the tail of one iteration off the RAM that the next
  // iteration starts to read.

  // ==========================================================================
  // Sign RAMs
  // ==========================================================================

  // Each RAM spans the whole address range so that no read passes its end.
  // The schedule uses the first SIGN_DEPTH words, which the assertions check.

  logic [1:0][1:0][SLOTS-1:0][Z-1:0] sign_rdata;
  logic                              sign_sel_iteration_parity;
  logic                              sign_sel_layer_parity;

  for (genvar ip = 0; ip < 2; ip++) begin : g_sign_iteration
    for (genvar lp = 0; lp < 2; lp++) begin : g_sign_layer
      for (genvar s = 0; s < SLOTS; s++) begin : g_sign_slot
        logic ram_we;
        logic ram_re;

        assign ram_we = sign_wr_valid[s] && (int'(sign_wr_iteration_parity) == ip) && (int'(sign_wr_layer_parity) == lp);
        assign ram_re = sign_rd_valid[s] && (int'(sign_rd_iteration_parity) == ip) && (int'(sign_rd_layer_parity) == lp);

        azr_ram_sp #(
            .DEPTH(1 << SIGN_ADDR_W),
            .WIDTH(Z)
        ) u_ram (
            .clk  (clk),
            .en   (ram_we || ram_re),
            .we   (ram_we),
            .addr (ram_we ? sign_wr_addr : sign_rd_addr),
            .wdata(sign_wr_data[s]),
            .rdata(sign_rdata[ip][lp][s])
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_sel_iteration_parity <= 1'b0;
      sign_sel_layer_parity <= 1'b0;
    end else if (|sign_rd_valid) begin
      sign_sel_iteration_parity <= sign_rd_iteration_parity;
      sign_sel_layer_parity <= sign_rd_layer_parity;
    end
  end

  // ==========================================================================
  // Record RAMs
  // ==========================================================================

  typedef logic [Z*RECORD_W-1:0] rec_word_t;
  typedef logic [Z-1:0][RECORD_W-1:0] rec_lanes_t;

  logic [1:0][1:0][Z*RECORD_W-1:0] rec_rdata;
  logic                            load_pending;
  logic                            load_iteration_parity;
  logic                            load_layer_parity;

  for (genvar ip = 0; ip < 2; ip++) begin : g_rec_iter
    for (genvar lp = 0; lp < 2; lp++) begin : g_rec_layer
      logic ram_we;
      logic ram_re;

      assign ram_we = record_wr_valid && (int'(record_wr_iteration_parity) == ip) && (int'(record_wr_layer[0]) == lp);
      assign ram_re = record_load_valid && (int'(record_load_iteration_parity) == ip) && (int'(record_load_layer[0]) == lp);

      azr_ram_sp #(
          .DEPTH(REC_DEPTH),
          .WIDTH(Z * RECORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_we || ram_re),
          .we   (ram_we),
          .addr (ram_we ? record_wr_layer[3:1] : record_load_layer[3:1]),
          .wdata(rec_word_t'(record_wr_data)),
          .rdata(rec_rdata[ip][lp])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending <= 1'b0;
      load_iteration_parity    <= 1'b0;
      load_layer_parity    <= 1'b0;
    end else begin
      load_pending <= record_load_valid;
      if (record_load_valid) begin
        load_iteration_parity <= record_load_iteration_parity;
        load_layer_parity <= record_load_layer[0];
      end
    end
  end

  // ==========================================================================
  // Old records, one bank per layer parity
  // ==========================================================================

  // The old messages are those of the layer whose signs were read one clock
  // before. Its bank of records is selected a clock ahead from that read's
  // layer parity, so no port steers the wide selection in the clock of use.
  logic       [1:0][Z-1:0][RECORD_W-1:0] old_rec;
  rec_lanes_t                            load_rec;
  rec_lanes_t                            old_rec_selected;

  assign load_rec = rec_lanes_t'(rec_rdata[load_iteration_parity][load_layer_parity]);

  always_ff @(posedge clk) begin
    if (load_pending) begin
      old_rec[load_layer_parity] <= load_rec;
    end
    if (load_pending && (load_layer_parity == sign_rd_layer_parity)) begin
      old_rec_selected <= load_rec;
    end else begin
      old_rec_selected <= old_rec[sign_rd_layer_parity];
    end
  end

  // ==========================================================================
  // Old messages
  // ==========================================================================

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int i = 0; i < Z; i++) begin
        logic                    p;
        logic [     INDEX_W-1:0] i1;
        logic [RECORD_MAG_W-1:0] mag1;
        logic [RECORD_MAG_W-1:0] mag2;
        {p, i1, mag1, mag2} = old_rec_selected[i];
        old_sign[s][i] = !old_zero && (p ^ sign_rdata[sign_sel_iteration_parity][sign_sel_layer_parity][s][i]);
        old_magnitude[s][i] = old_zero ? '0 : ((old_index[s] == i1) ? mag2 : mag1);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_sign_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((|sign_rd_valid) && (|sign_wr_valid)) |-> ((sign_rd_iteration_parity != sign_wr_iteration_parity) || (sign_rd_layer_parity != sign_wr_layer_parity)))
  else $error("azr_ldpc_cmem: sign RAM read and written in one clock");

  a_rec_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (record_wr_valid && record_load_valid) |-> ((record_wr_iteration_parity != record_load_iteration_parity) ||
                                          (record_wr_layer[0] != record_load_layer[0])))
  else $error("azr_ldpc_cmem: record RAM read and written in one clock");

  a_sign_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|sign_rd_valid) |-> (int'(sign_rd_addr) < SIGN_DEPTH))
  else $error("azr_ldpc_cmem: sign read address out of range");

  a_sign_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|sign_wr_valid) |-> (int'(sign_wr_addr) < SIGN_DEPTH))
  else $error("azr_ldpc_cmem: sign write address out of range");
  // verilator coverage_on
`endif

endmodule
