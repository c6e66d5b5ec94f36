// ============================================================================
// azr_buf_lel.sv : Le_ldpc arrays of the result sets
// ============================================================================

module azr_buf_lel
  import azr_pkg::*;
#(
    parameter type set_addr_t = azr_set_addr_t,
    parameter type lel_wrw_t  = azr_lel_wrw_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ldpc_lel_wr_valid,
    output logic                       ldpc_lel_wr_ready,
    input  lel_wrw_t                   ldpc_lel_wr,
    input  logic                       det_lel_rd_valid,
    output logic                       det_lel_rd_ready,
    input  set_addr_t                  det_lel_rd,
    output logic                       det_lel_rsp_valid,
    output logic      [LEL_WORD_W-1:0] det_lel_rsp_data,
    input  logic                       out_lel_rd_valid,
    output logic                       out_lel_rd_ready,
    input  set_addr_t                  out_lel_rd,
    output logic                       out_lel_rsp_valid,
    output logic      [LEL_WORD_W-1:0] out_lel_rsp_data,
    input  logic                       outer_lel_rd_valid,
    output logic                       outer_lel_rd_ready,
    input  set_addr_t                  outer_lel_rd,
    output logic                       outer_lel_rsp_valid,
    output logic      [LEL_WORD_W-1:0] outer_lel_rsp_data
);

  typedef struct packed {
    logic             write;
    logic             wide;
    logic [COL_W-1:0] col;
    logic [SB_W-1:0]  sb;
  } acc_t;

  // Agents, highest priority first
  localparam int LEL_AGENTS = 4;
  localparam int LEL_LDPC = 0;
  localparam int LEL_DET = 1;
  localparam int LEL_OUT = 2;
  localparam int LEL_OUTER = 3;

  logic det_lel_rd_fire;
  logic out_lel_rd_fire;
  logic outer_lel_rd_fire;

  assign det_lel_rd_fire   = det_lel_rd_valid && det_lel_rd_ready;
  assign out_lel_rd_fire   = out_lel_rd_valid && out_lel_rd_ready;
  assign outer_lel_rd_fire = outer_lel_rd_valid && outer_lel_rd_ready;

  // ==========================================================================
  // Le_ldpc arrays
  // ==========================================================================

  logic [LEL_AGENTS-1:0]                 lel_valid [RESULT_SETS];
  acc_t                                  lel_acc   [RESULT_SETS] [LEL_AGENTS];
  logic [LEL_AGENTS-1:0]                 lel_ready [RESULT_SETS];
  logic [  SUBBANKS-1:0][LEL_WORD_W-1:0] lel_wdata;
  logic [  SUBBANKS-1:0][LEL_WORD_W-1:0] lel_rdata [RESULT_SETS];

  always_comb begin
    for (int s = 0; s < SUBBANKS; s++) begin
      lel_wdata[s] = ldpc_lel_wr.data[s*LEL_WORD_W+:LEL_WORD_W];
    end
  end

  for (genvar a = 0; a < RESULT_SETS; a++) begin : g_lel
    always_comb begin
      lel_valid[a][LEL_LDPC] = ldpc_lel_wr_valid && (ldpc_lel_wr.addr.sel == SET_SEL_W'(unsigned'(a)));
      lel_acc[a][LEL_LDPC] = '{write: 1'b1, wide: 1'b1, col: ldpc_lel_wr.addr.col, sb: '0};
      lel_valid[a][LEL_DET] = det_lel_rd_valid && (det_lel_rd.sel == SET_SEL_W'(unsigned'(a)));
      lel_acc[a][LEL_DET] = '{write: 1'b0, wide: 1'b0, col: det_lel_rd.col, sb: det_lel_rd.sb};
      lel_valid[a][LEL_OUT] = out_lel_rd_valid && (out_lel_rd.sel == SET_SEL_W'(unsigned'(a)));
      lel_acc[a][LEL_OUT] = '{write: 1'b0, wide: 1'b0, col: out_lel_rd.col, sb: out_lel_rd.sb};
      lel_valid[a][LEL_OUTER] = outer_lel_rd_valid
          && (outer_lel_rd.sel == SET_SEL_W'(unsigned'(a)));
      lel_acc[a][LEL_OUTER] = '{
          write: 1'b0,
          wide: 1'b0,
          col: outer_lel_rd.col,
          sb: outer_lel_rd.sb
      };
    end

    azr_buf_array #(
        .DEPTH (BLOCK_COLS),
        .WORD_W(LEL_WORD_W),
        .AGENTS(LEL_AGENTS),
        .acc_t (acc_t)
    ) u_array (
        .clk      (clk),
        .rst_n    (rst_n),
        .acc_valid(lel_valid[a]),
        .acc      (lel_acc[a]),
        .acc_ready(lel_ready[a]),
        .wdata    (lel_wdata),
        .rdata    (lel_rdata[a])
    );
  end

  always_comb begin
    ldpc_lel_wr_ready  = 1'b0;
    det_lel_rd_ready   = 1'b0;
    out_lel_rd_ready   = 1'b0;
    outer_lel_rd_ready = 1'b0;
    for (int a = 0; a < RESULT_SETS; a++) begin
      if (outer_lel_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        outer_lel_rd_ready = lel_ready[a][LEL_OUTER];
      end
      if (ldpc_lel_wr.addr.sel == SET_SEL_W'(unsigned'(a))) begin
        ldpc_lel_wr_ready = lel_ready[a][LEL_LDPC];
      end
      if (det_lel_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        det_lel_rd_ready = lel_ready[a][LEL_DET];
      end
      if (out_lel_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        out_lel_rd_ready = lel_ready[a][LEL_OUT];
      end
    end
  end

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(LEL_WORD_W),
      .WIDE  (1'b0)
  ) u_det_lel_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (det_lel_rd_fire),
      .sel      (det_lel_rd.sel),
      .sb       (det_lel_rd.sb),
      .rdata    (lel_rdata),
      .rsp_valid(det_lel_rsp_valid),
      .rsp_data (det_lel_rsp_data)
  );

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(LEL_WORD_W),
      .WIDE  (1'b0)
  ) u_out_lel_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (out_lel_rd_fire),
      .sel      (out_lel_rd.sel),
      .sb       (out_lel_rd.sb),
      .rdata    (lel_rdata),
      .rsp_valid(out_lel_rsp_valid),
      .rsp_data (out_lel_rsp_data)
  );

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(LEL_WORD_W),
      .WIDE  (1'b0)
  ) u_outer_lel_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (outer_lel_rd_fire),
      .sel      (outer_lel_rd.sel),
      .sb       (outer_lel_rd.sb),
      .rdata    (lel_rdata),
      .rsp_valid(outer_lel_rsp_valid),
      .rsp_data (outer_lel_rsp_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_sel_ldpc_lel_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_lel_wr_valid |-> (int'(ldpc_lel_wr.addr.sel) < RESULT_SETS))
  else $error("azr_buf_lel: ldpc_lel_wr set %0d out of range", ldpc_lel_wr.addr.sel);

  a_sel_det_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_lel_rd_valid |-> (int'(det_lel_rd.sel) < RESULT_SETS))
  else $error("azr_buf_lel: det_lel_rd set %0d out of range", det_lel_rd.sel);

  a_sel_out_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_lel_rd_valid |-> (int'(out_lel_rd.sel) < RESULT_SETS))
  else $error("azr_buf_lel: out_lel_rd set %0d out of range", out_lel_rd.sel);

  a_sel_outer_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_lel_rd_valid |-> (int'(outer_lel_rd.sel) < RESULT_SETS))
  else $error("azr_buf_lel: outer_lel_rd set %0d out of range", outer_lel_rd.sel);

  a_hold_det_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_lel_rd_valid && !det_lel_rd_ready |=> det_lel_rd_valid && $stable(
      det_lel_rd
  ))
  else $error("azr_buf_lel: det_lel_rd changed while waiting");

  a_hold_ldpc_lel_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_lel_wr_valid && !ldpc_lel_wr_ready |=> ldpc_lel_wr_valid && $stable(
      ldpc_lel_wr
  ))
  else $error("azr_buf_lel: ldpc_lel_wr changed while waiting");

  a_hold_out_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_lel_rd_valid && !out_lel_rd_ready |=> out_lel_rd_valid && $stable(
      out_lel_rd
  ))
  else $error("azr_buf_lel: out_lel_rd changed while waiting");

  a_hold_outer_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_lel_rd_valid && !outer_lel_rd_ready |=> outer_lel_rd_valid && $stable(
      outer_lel_rd
  ))
  else $error("azr_buf_lel: outer_lel_rd changed while waiting");
  // verilator coverage_on
`endif

endmodule
