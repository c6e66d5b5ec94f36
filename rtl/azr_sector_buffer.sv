// ============================================================================
// azr_sector_buffer.sv : sample arrays and result sets with arbiters
// ============================================================================

module azr_sector_buffer
  import azr_pkg::*;
#(
    parameter type smp_wr_t        = azr_smp_wr_t,
    parameter type smp_addr_t      = azr_smp_addr_t,
    parameter type set_addr_t      = azr_set_addr_t,
    parameter type set_wide_addr_t = azr_set_wide_addr_t,
    parameter type led_wr_t        = azr_led_wr_t,
    parameter type lel_wrw_t       = azr_lel_wrw_t,
    parameter type dat_wrw_t       = azr_dat_wrw_t
) (
    input logic     clk,
    input logic     rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input azr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Intake
    input logic    smp_wr_valid,
    input smp_wr_t smp_wr,

    // Detector
    input  logic                       det_smp_rd_valid,
    output logic                       det_smp_rd_ready,
    input  smp_addr_t                  det_smp_rd,
    output logic                       det_smp_rsp_valid,
    output logic      [SMP_WORD_W-1:0] det_smp_rsp_data,
    input  logic                       det_led_wr_valid,
    output logic                       det_led_wr_ready,
    input  led_wr_t                    det_led_wr,
    input  logic                       det_lel_rd_valid,
    output logic                       det_lel_rd_ready,
    input  set_addr_t                  det_lel_rd,
    output logic                       det_lel_rsp_valid,
    output logic      [LEL_WORD_W-1:0] det_lel_rsp_data,

    // LDPC
    input  logic                            ldpc_led_rd_valid,
    output logic                            ldpc_led_rd_ready,
    input  set_wide_addr_t                  ldpc_led_rd,
    output logic                            ldpc_led_rsp_valid,
    output logic           [LED_WIDE_W-1:0] ldpc_led_rsp_data,
    input  logic                            ldpc_lel_wr_valid,
    output logic                            ldpc_lel_wr_ready,
    input  lel_wrw_t                        ldpc_lel_wr,
    input  logic                            ldpc_dat_wr_valid,
    output logic                            ldpc_dat_wr_ready,
    input  dat_wrw_t                        ldpc_dat_wr,

    // Output
    input  logic                            out_led_rd_valid,
    output logic                            out_led_rd_ready,
    input  set_addr_t                       out_led_rd,
    output logic                            out_led_rsp_valid,
    output logic           [LED_WORD_W-1:0] out_led_rsp_data,
    input  logic                            out_lel_rd_valid,
    output logic                            out_lel_rd_ready,
    input  set_addr_t                       out_lel_rd,
    output logic                            out_lel_rsp_valid,
    output logic           [LEL_WORD_W-1:0] out_lel_rsp_data,
    input  logic                            out_dat_rd_valid,
    output logic                            out_dat_rd_ready,
    input  set_wide_addr_t                  out_dat_rd,
    output logic                            out_dat_rsp_valid,
    output logic           [DAT_WIDE_W-1:0] out_dat_rsp_data,

    // Outer decoder
    input  logic                       outer_led_rd_valid,
    output logic                       outer_led_rd_ready,
    input  set_addr_t                  outer_led_rd,
    output logic                       outer_led_rsp_valid,
    output logic      [LED_WORD_W-1:0] outer_led_rsp_data,
    input  logic                       outer_lel_rd_valid,
    output logic                       outer_lel_rd_ready,
    input  set_addr_t                  outer_lel_rd,
    output logic                       outer_lel_rsp_valid,
    output logic      [LEL_WORD_W-1:0] outer_lel_rsp_data,
    input  logic                       outer_dat_wr_valid,
    output logic                       outer_dat_wr_ready,
    input  set_addr_t                  outer_dat_wr,
    input  logic      [  WORD_POS-1:0] outer_dat_wr_data
);

  // ==========================================================================
  // Sample arrays
  // ==========================================================================

  azr_buf_samples #(
      .smp_wr_t  (smp_wr_t),
      .smp_addr_t(smp_addr_t)
  ) u_samples (
      .clk              (clk),
      .rst_n            (rst_n),
      .smp_wr_valid     (smp_wr_valid),
      .smp_wr           (smp_wr),
      .det_smp_rd_valid (det_smp_rd_valid),
      .det_smp_rd_ready (det_smp_rd_ready),
      .det_smp_rd       (det_smp_rd),
      .det_smp_rsp_valid(det_smp_rsp_valid),
      .det_smp_rsp_data (det_smp_rsp_data)
  );

  // ==========================================================================
  // Le_det arrays
  // ==========================================================================

  azr_buf_led #(
      .set_addr_t     (set_addr_t),
      .set_wide_addr_t(set_wide_addr_t),
      .led_wr_t       (led_wr_t)
  ) u_led (
      .clk                (clk),
      .rst_n              (rst_n),
      .ldpc_led_rd_valid  (ldpc_led_rd_valid),
      .ldpc_led_rd_ready  (ldpc_led_rd_ready),
      .ldpc_led_rd        (ldpc_led_rd),
      .ldpc_led_rsp_valid (ldpc_led_rsp_valid),
      .ldpc_led_rsp_data  (ldpc_led_rsp_data),
      .det_led_wr_valid   (det_led_wr_valid),
      .det_led_wr_ready   (det_led_wr_ready),
      .det_led_wr         (det_led_wr),
      .out_led_rd_valid   (out_led_rd_valid),
      .out_led_rd_ready   (out_led_rd_ready),
      .out_led_rd         (out_led_rd),
      .out_led_rsp_valid  (out_led_rsp_valid),
      .out_led_rsp_data   (out_led_rsp_data),
      .outer_led_rd_valid (outer_led_rd_valid),
      .outer_led_rd_ready (outer_led_rd_ready),
      .outer_led_rd       (outer_led_rd),
      .outer_led_rsp_valid(outer_led_rsp_valid),
      .outer_led_rsp_data (outer_led_rsp_data)
  );

  // ==========================================================================
  // Le_ldpc arrays
  // ==========================================================================

  azr_buf_lel #(
      .set_addr_t(set_addr_t),
      .lel_wrw_t (lel_wrw_t)
  ) u_lel (
      .clk                (clk),
      .rst_n              (rst_n),
      .ldpc_lel_wr_valid  (ldpc_lel_wr_valid),
      .ldpc_lel_wr_ready  (ldpc_lel_wr_ready),
      .ldpc_lel_wr        (ldpc_lel_wr),
      .det_lel_rd_valid   (det_lel_rd_valid),
      .det_lel_rd_ready   (det_lel_rd_ready),
      .det_lel_rd         (det_lel_rd),
      .det_lel_rsp_valid  (det_lel_rsp_valid),
      .det_lel_rsp_data   (det_lel_rsp_data),
      .out_lel_rd_valid   (out_lel_rd_valid),
      .out_lel_rd_ready   (out_lel_rd_ready),
      .out_lel_rd         (out_lel_rd),
      .out_lel_rsp_valid  (out_lel_rsp_valid),
      .out_lel_rsp_data   (out_lel_rsp_data),
      .outer_lel_rd_valid (outer_lel_rd_valid),
      .outer_lel_rd_ready (outer_lel_rd_ready),
      .outer_lel_rd       (outer_lel_rd),
      .outer_lel_rsp_valid(outer_lel_rsp_valid),
      .outer_lel_rsp_data (outer_lel_rsp_data)
  );

  // ==========================================================================
  // Data areas
  // ==========================================================================

  azr_buf_data #(
      .set_addr_t     (set_addr_t),
      .set_wide_addr_t(set_wide_addr_t),
      .dat_wrw_t      (dat_wrw_t)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .ldpc_dat_wr_valid (ldpc_dat_wr_valid),
      .ldpc_dat_wr_ready (ldpc_dat_wr_ready),
      .ldpc_dat_wr       (ldpc_dat_wr),
      .out_dat_rd_valid  (out_dat_rd_valid),
      .out_dat_rd_ready  (out_dat_rd_ready),
      .out_dat_rd        (out_dat_rd),
      .out_dat_rsp_valid (out_dat_rsp_valid),
      .out_dat_rsp_data  (out_dat_rsp_data),
      .outer_dat_wr_valid(outer_dat_wr_valid),
      .outer_dat_wr_ready(outer_dat_wr_ready),
      .outer_dat_wr      (outer_dat_wr),
      .outer_dat_wr_data (outer_dat_wr_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Clocks since reset, so that a read cut off by reset is not checked
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != 2'(BUF_RD_LAT)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // Every read is answered exactly BUF_RD_LAT clocks after its handshake
  a_latency_det_smp_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> det_smp_rsp_valid == $past(
      det_smp_rd_valid && det_smp_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: det_smp_rd response out of step");

  a_latency_det_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> det_lel_rsp_valid == $past(
      det_lel_rd_valid && det_lel_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: det_lel_rd response out of step");

  a_latency_ldpc_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> ldpc_led_rsp_valid == $past(
      ldpc_led_rd_valid && ldpc_led_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: ldpc_led_rd response out of step");

  a_latency_out_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> out_led_rsp_valid == $past(
      out_led_rd_valid && out_led_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: out_led_rd response out of step");

  a_latency_out_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> out_lel_rsp_valid == $past(
      out_lel_rd_valid && out_lel_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: out_lel_rd response out of step");

  a_latency_out_dat_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> out_dat_rsp_valid == $past(
      out_dat_rd_valid && out_dat_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: out_dat_rd response out of step");

  a_latency_outer_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> outer_led_rsp_valid == $past(
      outer_led_rd_valid && outer_led_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: outer_led_rd response out of step");

  a_latency_outer_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == 2'(BUF_RD_LAT)) |-> outer_lel_rsp_valid == $past(
      outer_lel_rd_valid && outer_lel_rd_ready, BUF_RD_LAT
  ))
  else $error("azr_sector_buffer: outer_lel_rd response out of step");
  // verilator coverage_on
`endif

endmodule
