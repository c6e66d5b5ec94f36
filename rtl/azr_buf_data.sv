// ============================================================================
// azr_buf_data.sv : data areas of the result sets
// ============================================================================

module azr_buf_data
  import azr_pkg::*;
#(
    parameter type set_addr_t      = azr_set_addr_t,
    parameter type set_wide_addr_t = azr_set_wide_addr_t,
    parameter type dat_wrw_t       = azr_dat_wrw_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ldpc_dat_wr_valid,
    output logic                            ldpc_dat_wr_ready,
    input  dat_wrw_t                        ldpc_dat_wr,
    input  logic                            out_dat_rd_valid,
    output logic                            out_dat_rd_ready,
    input  set_wide_addr_t                  out_dat_rd,
    output logic                            out_dat_rsp_valid,
    output logic           [DAT_WIDE_W-1:0] out_dat_rsp_data,
    input  logic                            outer_dat_wr_valid,
    output logic                            outer_dat_wr_ready,
    input  set_addr_t                       outer_dat_wr,
    input  logic           [  WORD_POS-1:0] outer_dat_wr_data
);

  typedef struct packed {
    logic             write;
    logic             wide;
    logic [COL_W-1:0] col;
    logic [SB_W-1:0]  sb;
  } acc_t;

  localparam int DAT_WORD_W = WORD_POS;

  // Agents, highest priority first
  localparam int DAT_AGENTS = 3;
  localparam int DAT_LDPC = 0;
  localparam int DAT_OUTER = 1;
  localparam int DAT_OUT = 2;

  logic out_dat_rd_fire;

  assign out_dat_rd_fire = out_dat_rd_valid && out_dat_rd_ready;

  // ==========================================================================
  // Data areas
  // ==========================================================================

  logic [DAT_AGENTS-1:0]                 dat_valid[RESULT_SETS];
  acc_t                                  dat_acc  [RESULT_SETS] [DAT_AGENTS];
  logic [DAT_AGENTS-1:0]                 dat_ready[RESULT_SETS];
  logic [  SUBBANKS-1:0][DAT_WORD_W-1:0] dat_wdata[RESULT_SETS];
  logic [  SUBBANKS-1:0][DAT_WORD_W-1:0] dat_rdata[RESULT_SETS];

  // The outer decoder writes one sub-bank word, the LDPC all four
  always_comb begin
    for (int a = 0; a < RESULT_SETS; a++) begin
      for (int s = 0; s < SUBBANKS; s++) begin
        if (dat_valid[a][DAT_OUTER] && dat_ready[a][DAT_OUTER]) begin
          dat_wdata[a][s] = outer_dat_wr_data;
        end else begin
          dat_wdata[a][s] = ldpc_dat_wr.data[s*DAT_WORD_W+:DAT_WORD_W];
        end
      end
    end
  end

  for (genvar a = 0; a < RESULT_SETS; a++) begin : g_dat
    always_comb begin
      dat_valid[a][DAT_LDPC] = ldpc_dat_wr_valid && (ldpc_dat_wr.addr.sel == SET_SEL_W'(unsigned'(a)));
      dat_acc[a][DAT_LDPC] = '{write: 1'b1, wide: 1'b1, col: ldpc_dat_wr.addr.col, sb: '0};
      dat_valid[a][DAT_OUT] = out_dat_rd_valid && (out_dat_rd.sel == SET_SEL_W'(unsigned'(a)));
      dat_acc[a][DAT_OUT] = '{write: 1'b0, wide: 1'b1, col: out_dat_rd.col, sb: '0};
      dat_valid[a][DAT_OUTER] = outer_dat_wr_valid
          && (outer_dat_wr.sel == SET_SEL_W'(unsigned'(a)));
      dat_acc[a][DAT_OUTER] = '{
          write: 1'b1,
          wide: 1'b0,
          col: outer_dat_wr.col,
          sb: outer_dat_wr.sb
      };
    end

    azr_buf_array #(
        .DEPTH (INFO_COLS),
        .WORD_W(DAT_WORD_W),
        .AGENTS(DAT_AGENTS),
        .acc_t (acc_t)
    ) u_array (
        .clk      (clk),
        .rst_n    (rst_n),
        .acc_valid(dat_valid[a]),
        .acc      (dat_acc[a]),
        .acc_ready(dat_ready[a]),
        .wdata    (dat_wdata[a]),
        .rdata    (dat_rdata[a])
    );
  end

  always_comb begin
    ldpc_dat_wr_ready  = 1'b0;
    out_dat_rd_ready   = 1'b0;
    outer_dat_wr_ready = 1'b0;
    for (int a = 0; a < RESULT_SETS; a++) begin
      if (outer_dat_wr.sel == SET_SEL_W'(unsigned'(a))) begin
        outer_dat_wr_ready = dat_ready[a][DAT_OUTER];
      end
      if (ldpc_dat_wr.addr.sel == SET_SEL_W'(unsigned'(a))) begin
        ldpc_dat_wr_ready = dat_ready[a][DAT_LDPC];
      end
      if (out_dat_rd.sel == SET_SEL_W'(unsigned'(a))) begin
        out_dat_rd_ready = dat_ready[a][DAT_OUT];
      end
    end
  end

  azr_buf_rsp #(
      .ARRAYS(RESULT_SETS),
      .SEL_W (SET_SEL_W),
      .WORD_W(DAT_WORD_W),
      .WIDE  (1'b1)
  ) u_out_dat_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (out_dat_rd_fire),
      .sel      (out_dat_rd.sel),
      .sb       ('0),
      .rdata    (dat_rdata),
      .rsp_valid(out_dat_rsp_valid),
      .rsp_data (out_dat_rsp_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_sel_ldpc_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_dat_wr_valid |-> (int'(ldpc_dat_wr.addr.sel) < RESULT_SETS))
  else $error("azr_buf_data: ldpc_dat_wr set %0d out of range", ldpc_dat_wr.addr.sel);

  a_sel_out_dat_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dat_rd_valid |-> (int'(out_dat_rd.sel) < RESULT_SETS))
  else $error("azr_buf_data: out_dat_rd set %0d out of range", out_dat_rd.sel);

  a_sel_outer_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_dat_wr_valid |-> (int'(outer_dat_wr.sel) < RESULT_SETS))
  else $error("azr_buf_data: outer_dat_wr set %0d out of range", outer_dat_wr.sel);

  a_outer_dat_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_dat_wr_valid |-> (int'(outer_dat_wr.col) < INFO_COLS))
  else $error("azr_buf_data: outer data write beyond the information columns");

  a_hold_ldpc_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_dat_wr_valid && !ldpc_dat_wr_ready |=> ldpc_dat_wr_valid && $stable(
      ldpc_dat_wr
  ))
  else $error("azr_buf_data: ldpc_dat_wr changed while waiting");

  a_hold_out_dat_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dat_rd_valid && !out_dat_rd_ready |=> out_dat_rd_valid && $stable(
      out_dat_rd
  ))
  else $error("azr_buf_data: out_dat_rd changed while waiting");

  a_hold_outer_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_dat_wr_valid && !outer_dat_wr_ready |=> outer_dat_wr_valid && $stable(
      outer_dat_wr
  ) && $stable(
      outer_dat_wr_data
  ))
  else $error("azr_buf_data: outer_dat_wr changed while waiting");
  // verilator coverage_on
`endif

endmodule
