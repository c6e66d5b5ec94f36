// ============================================================================
// azr_buf_led.sv : Le_det arrays of the result sets
// ============================================================================

module azr_buf_led
  import azr_pkg::*;
#(
    parameter type set_addr_t      = azr_set_addr_t,
    parameter type set_wide_addr_t = azr_set_wide_addr_t,
    parameter type led_wr_t        = azr_led_wr_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ldpc_led_rd_valid,
    output logic                            ldpc_led_rd_ready,
    input  set_wide_addr_t                  ldpc_led_rd,
    output logic                            ldpc_led_rsp_valid,
    output logic           [LED_WIDE_W-1:0] ldpc_led_rsp_data,
    input  logic                            det_led_wr_valid,
    output logic                            det_led_wr_ready,
    input  led_wr_t                         det_led_wr,
    input  logic                            out_led_rd_valid,
    output logic                            out_led_rd_ready,
    input  set_addr_t                       out_led_rd,
    output logic                            out_led_rsp_valid,
    output logic           [LED_WORD_W-1:0] out_led_rsp_data,
    input  logic                            outer_led_rd_valid,
    output logic                            outer_led_rd_ready,
    input  set_addr_t                       outer_led_rd,
    output logic                            outer_led_rsp_valid,
    output logic           [LED_WORD_W-1:0] outer_led_rsp_data
);

  typedef struct packed {
    logic             write;
    logic             wide;
    logic [COL_W-1:0] col;
    logic [SB_W-1:0]  sb;
  } acc_t;

  // Agents, highest priority first
  localparam int LED_AGENTS = 4;
  localparam int LED_LDPC = 0;
  localparam int LED_DET = 1;
  localparam int LED_OUT = 2;
  localparam int LED_OUTER = 3;

  logic ldpc_led_rd_fire;
  logic out_led_rd_fire;
  logic outer_led_rd_fire;

  assign ldpc_led_rd_fire  = ldpc_led_rd_valid && ldpc_led_rd_ready;
  assign out_led_rd_fire   = out_led_rd_valid && out_led_rd_ready;
  assign outer_led_rd_fire = outer_led_rd_valid && outer_led_rd_ready;

  // ==========================================================================
  // Le_det arrays
  // ==========================================================================

  logic [LED_AGENTS-1:0]                 led_valid [RESULT_SETS];
  acc_t                                  led_acc   [RESULT_SETS] [LED_AGENTS];
  logic [LED_AGENTS-1:0]                 led_ready [RESULT_SETS];
  logic [  SUBBANKS-1:0][LED_WORD_W-1:0] led_wdata;
  logic [  SUBBANKS-1:0][LED_WORD_W-1:0] led_rdata [RESULT_SETS];

  always_comb begin
    for (int s = 0; s < SUBBANKS; s++) begin
      led_wdata[s] = det_led_wr.data;
    end
  end

  for (genvar a = 0; a < RESULT_SETS; a++) begin : g_led
    always_comb begin
      led_valid[a][LED_LDPC] = ldpc_led_rd_valid && (ldpc_led_rd.sel == SET_SEL_W'(unsigned'(a)));
      led_acc[a][LED_LDPC] = '{write: 1'b0, wide: 1'b1, col: ldpc_led_rd.col, sb: '0};
      led_valid[a][LED_DET] = det_led_wr_valid && (det_led_wr.addr.sel == SET_SEL_W'(unsigned'(a)));
      led_acc[a][LED_DET] = '{
          write: 1'b1,
          wide: 1'b0,
          col: det_led_wr.addr.col,
          sb: det_led_wr.addr.sb
      };
      led_valid[a][LED_OUT] = out_led_rd_valid && (out_led_rd.sel == SET_SEL_W'(unsigned'(a)));
      led_acc[a][LED_OUT] = '{write: 1'b0, wide: 1'b0, col: out_led_rd.col, sb: out_led_rd.sb};
      led_valid[a][LED_OUTER] = outer_led_rd_valid
          && (outer_led_rd.sel == SET_SEL_W'(unsigned'(a)));
      led_acc[a][LED_OUTER] = '{
          write: 1'b0,
          wide: 1'b0,
          col: outer_led_rd.col,
          sb: outer_led_rd.sb
      };
    end

    azr_buf_array #(
        .DEPTH (BLOCK_COLS),
        .WORD_W(LED_WORD_W),
        .AGENTS(LED_AGENTS),
        .acc_t (acc_t)
    ) u_array (
        .clk      (clk),
        .rst_n    (rst_n),
        .acc_valid(led_valid[a]),
        .acc      (led_acc[a]),
        .acc_ready(led_ready[a]),
        .wdata    (led_wdata),
        .rdata    (led_rdata[a])
    );
  end

  always_comb begin
    ldpc_led_rd_ready  = 1'b0;
    det_led_wr_ready   = 1'b0;
    out_led_rd_ready   = 1'b0;
    outer_led_rd_ready = 1'b0;
    for (int a = 0; a < RESULT_SETS; a++) begin
      if (outer_led_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        outer_led_rd_ready = led_ready[a][LED_OUTER];
      end
      if (ldpc_led_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        ldpc_led_rd_ready = led_ready[a][LED_LDPC];
      end
      if (det_led_wr.addr.sel == SET_SEL_W'(unsigned'(a))) begin
        det_led_wr_ready = led_ready[a][LED_DET];
      end
      if (out_led_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        out_led_rd_ready = led_ready[a][LED_OUT];
      end
    end
  end

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(LED_WORD_W),
      .WIDE  (1'b1)
  ) u_ldpc_led_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (ldpc_led_rd_fire),
      .sel      (ldpc_led_rd.sel),
      .sb       ('0),
      .rdata    (led_rdata),
      .rsp_valid(ldpc_led_rsp_valid),
      .rsp_data (ldpc_led_rsp_data)
  );

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(LED_WORD_W),
      .WIDE  (1'b0)
  ) u_out_led_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (out_led_rd_fire),
      .sel      (out_led_rd.sel),
      .sb       (out_led_rd.sb),
      .rdata    (led_rdata),
      .rsp_valid(out_led_rsp_valid),
      .rsp_data (out_led_rsp_data)
  );

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(LED_WORD_W),
      .WIDE  (1'b0)
  ) u_outer_led_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (outer_led_rd_fire),
      .sel      (outer_led_rd.sel),
      .sb       (outer_led_rd.sb),
      .rdata    (led_rdata),
      .rsp_valid(outer_led_rsp_valid),
      .rsp_data (outer_led_rsp_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_sel_ldpc_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_led_rd_valid |-> (int'(ldpc_led_rd.sel) < RESULT_SETS))
  else $error("azr_buf_led: ldpc_led_rd set %0d out of range", ldpc_led_rd.sel);

  a_sel_det_led_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_led_wr_valid |-> (int'(det_led_wr.addr.sel) < RESULT_SETS))
  else $error("azr_buf_led: det_led_wr set %0d out of range", det_led_wr.addr.sel);

  a_sel_out_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_led_rd_valid |-> (int'(out_led_rd.sel) < RESULT_SETS))
  else $error("azr_buf_led: out_led_rd set %0d out of range", out_led_rd.sel);

  a_sel_outer_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_led_rd_valid |-> (int'(outer_led_rd.sel) < RESULT_SETS))
  else $error("azr_buf_led: outer_led_rd set %0d out of range", outer_led_rd.sel);

  a_hold_det_led_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_led_wr_valid && !det_led_wr_ready |=> det_led_wr_valid && $stable(
      det_led_wr
  ))
  else $error("azr_buf_led: det_led_wr changed while waiting");

  a_hold_ldpc_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_led_rd_valid && !ldpc_led_rd_ready |=> ldpc_led_rd_valid && $stable(
      ldpc_led_rd
  ))
  else $error("azr_buf_led: ldpc_led_rd changed while waiting");

  a_hold_out_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_led_rd_valid && !out_led_rd_ready |=> out_led_rd_valid && $stable(
      out_led_rd
  ))
  else $error("azr_buf_led: out_led_rd changed while waiting");

  a_hold_outer_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_led_rd_valid && !outer_led_rd_ready |=> outer_led_rd_valid && $stable(
      outer_led_rd
  ))
  else $error("azr_buf_led: outer_led_rd changed while waiting");
  // verilator coverage_on
`endif

endmodule
