// ============================================================================
// azr_ldpc_cmem.sv : compressed check memory and old messages
// ============================================================================

module azr_ldpc_cmem
  import azr_pkg::*;
#(
    parameter  int NSLOT       = 2,
    parameter  int SIGN_DEPTH  = 152,
    localparam int SIGN_ADDR_W = $clog2(SIGN_DEPTH),
    localparam int IDX_W       = 6,
    localparam int RMAG_W      = 5,
    localparam int REC_W       = 1 + IDX_W + 2 * RMAG_W,
    localparam int REC_DEPTH   = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Old signs, read two clocks before use
    input  logic [      NSLOT-1:0]                        sg_rd_valid,
    input  logic                                          sg_rd_ipar,
    input  logic                                          sg_rd_lpar,
    input  logic [SIGN_ADDR_W-1:0]                        sg_rd_addr,
    // Old messages of the layer being read
    input  logic [      NSLOT-1:0][IDX_W-1:0]             rold_k,
    input  logic                                          rold_zero,
    input  logic                                          rold_lpar,
    output logic [      NSLOT-1:0][    Z-1:0]             rold_sgn,
    output logic [      NSLOT-1:0][    Z-1:0][RMAG_W-1:0] rold_mag,
    // New signs
    input  logic [      NSLOT-1:0]                        sg_wr_valid,
    input  logic                                          sg_wr_ipar,
    input  logic                                          sg_wr_lpar,
    input  logic [SIGN_ADDR_W-1:0]                        sg_wr_addr,
    input  logic [      NSLOT-1:0][    Z-1:0]             sg_wr_data,
    // Layer records
    input  logic                                          rec_wr_valid,
    input  logic                                          rec_wr_ipar,
    input  logic [            3:0]                        rec_wr_layer,
    input  logic [          Z-1:0][REC_W-1:0]             rec_wr_data,
    input  logic                                          rec_ld_valid,
    input  logic                                          rec_ld_ipar,
    input  logic [            3:0]                        rec_ld_layer
);

  // Every RAM is split by iteration parity and by layer parity. Reads take
  // the previous iteration's copy while the current one is written, and the
  // split by layer keeps the tail of one iteration off the RAM that the next
  // iteration starts to read.

  // ==========================================================================
  // Sign RAMs
  // ==========================================================================

  logic [1:0][1:0][NSLOT-1:0][Z-1:0] sg_rdata;
  logic                              sg_sel_ipar;
  logic                              sg_sel_lpar;

  for (genvar ip = 0; ip < 2; ip++) begin : g_sg_iter
    for (genvar lp = 0; lp < 2; lp++) begin : g_sg_layer
      for (genvar s = 0; s < NSLOT; s++) begin : g_sg_slot
        logic ram_we;
        logic ram_re;

        assign ram_we = sg_wr_valid[s] && (int'(sg_wr_ipar) == ip) && (int'(sg_wr_lpar) == lp);
        assign ram_re = sg_rd_valid[s] && (int'(sg_rd_ipar) == ip) && (int'(sg_rd_lpar) == lp);

        azr_ram_sp #(
            .DEPTH(SIGN_DEPTH),
            .WIDTH(Z)
        ) u_ram (
            .clk  (clk),
            .en   (ram_we || ram_re),
            .we   (ram_we),
            .addr (ram_we ? sg_wr_addr : sg_rd_addr),
            .wdata(sg_wr_data[s]),
            .rdata(sg_rdata[ip][lp][s])
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_sel_ipar <= 1'b0;
      sg_sel_lpar <= 1'b0;
    end else if (|sg_rd_valid) begin
      sg_sel_ipar <= sg_rd_ipar;
      sg_sel_lpar <= sg_rd_lpar;
    end
  end

  // ==========================================================================
  // Record RAMs
  // ==========================================================================

  typedef logic [Z*REC_W-1:0] rec_word_t;
  typedef logic [Z-1:0][REC_W-1:0] rec_lanes_t;

  logic [1:0][1:0][Z*REC_W-1:0] rec_rdata;
  logic                         ld_pending;
  logic                         ld_ipar;
  logic                         ld_lpar;

  for (genvar ip = 0; ip < 2; ip++) begin : g_rec_iter
    for (genvar lp = 0; lp < 2; lp++) begin : g_rec_layer
      logic ram_we;
      logic ram_re;

      assign ram_we = rec_wr_valid && (int'(rec_wr_ipar) == ip) && (int'(rec_wr_layer[0]) == lp);
      assign ram_re = rec_ld_valid && (int'(rec_ld_ipar) == ip) && (int'(rec_ld_layer[0]) == lp);

      azr_ram_sp #(
          .DEPTH(REC_DEPTH),
          .WIDTH(Z * REC_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_we || ram_re),
          .we   (ram_we),
          .addr (ram_we ? rec_wr_layer[3:1] : rec_ld_layer[3:1]),
          .wdata(rec_word_t'(rec_wr_data)),
          .rdata(rec_rdata[ip][lp])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_pending <= 1'b0;
      ld_ipar    <= 1'b0;
      ld_lpar    <= 1'b0;
    end else begin
      ld_pending <= rec_ld_valid;
      if (rec_ld_valid) begin
        ld_ipar <= rec_ld_ipar;
        ld_lpar <= rec_ld_layer[0];
      end
    end
  end

  // ==========================================================================
  // Old records, one bank per layer parity
  // ==========================================================================

  logic [1:0][Z-1:0][REC_W-1:0] old_rec;

  always_ff @(posedge clk) begin
    if (ld_pending) begin
      old_rec[ld_lpar] <= rec_lanes_t'(rec_rdata[ld_ipar][ld_lpar]);
    end
  end

  // ==========================================================================
  // Old messages
  // ==========================================================================

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      for (int i = 0; i < Z; i++) begin
        logic              p;
        logic [ IDX_W-1:0] i1;
        logic [RMAG_W-1:0] mag1;
        logic [RMAG_W-1:0] mag2;
        {p, i1, mag1, mag2} = old_rec[rold_lpar][i];
        rold_sgn[s][i] = !rold_zero && (p ^ sg_rdata[sg_sel_ipar][sg_sel_lpar][s][i]);
        rold_mag[s][i] = rold_zero ? '0 : ((rold_k[s] == i1) ? mag2 : mag1);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sign_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((|sg_rd_valid) && (|sg_wr_valid)) |-> ((sg_rd_ipar != sg_wr_ipar) || (sg_rd_lpar != sg_wr_lpar)))
  else $error("azr_ldpc_cmem: sign RAM read and written in one clock");

  a_rec_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_wr_valid && rec_ld_valid) |-> ((rec_wr_ipar != rec_ld_ipar) ||
                                          (rec_wr_layer[0] != rec_ld_layer[0])))
  else $error("azr_ldpc_cmem: record RAM read and written in one clock");

  a_sign_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|sg_rd_valid) |-> (int'(sg_rd_addr) < SIGN_DEPTH))
  else $error("azr_ldpc_cmem: sign read address out of range");

  a_sign_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|sg_wr_valid) |-> (int'(sg_wr_addr) < SIGN_DEPTH))
  else $error("azr_ldpc_cmem: sign write address out of range");
`endif

endmodule
