// ============================================================================
// azr_buf_samples.sv : sample arrays with intake and detector ports
// ============================================================================

module azr_buf_samples
  import azr_pkg::*;
#(
    parameter type smp_wr_t   = azr_smp_wr_t,
    parameter type smp_addr_t = azr_smp_addr_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       smp_wr_valid,
    input  smp_wr_t                    smp_wr,
    input  logic                       det_smp_rd_valid,
    output logic                       det_smp_rd_ready,
    input  smp_addr_t                  det_smp_rd,
    output logic                       det_smp_rsp_valid,
    output logic      [SMP_WORD_W-1:0] det_smp_rsp_data
);

  typedef struct packed {
    logic             write;
    logic             wide;
    logic [COL_W-1:0] col;
    logic [SB_W-1:0]  sb;
  } acc_t;

  // Agents, highest priority first
  localparam int SMP_AGENTS = 2;
  localparam int SMP_INTAKE = 0;
  localparam int SMP_DET = 1;

  logic det_smp_rd_fire;

  assign det_smp_rd_fire = det_smp_rd_valid && det_smp_rd_ready;

  // ==========================================================================
  // Sample arrays
  // ==========================================================================

  logic [SMP_AGENTS-1:0]                 smp_valid [SAMPLE_ARRAYS];
  acc_t                                  smp_acc   [SAMPLE_ARRAYS] [SMP_AGENTS];
  logic [SMP_AGENTS-1:0]                 smp_ready [SAMPLE_ARRAYS];
  logic [  SUBBANKS-1:0][SMP_WORD_W-1:0] smp_wdata;
  logic [  SUBBANKS-1:0][SMP_WORD_W-1:0] smp_rdata [SAMPLE_ARRAYS];

  always_comb begin
    for (int s = 0; s < SUBBANKS; s++) begin
      smp_wdata[s] = smp_wr.data;
    end
  end

  for (genvar a = 0; a < SAMPLE_ARRAYS; a++) begin : g_smp
    always_comb begin
      smp_valid[a][SMP_INTAKE] = smp_wr_valid && (smp_wr.addr.sel == SMP_SEL_W'(unsigned'(a)));
      smp_acc[a][SMP_INTAKE] = '{
          write: 1'b1,
          wide: 1'b0,
          col: smp_wr.addr.col,
          sb: smp_wr.addr.sb
      };
      smp_valid[a][SMP_DET] = det_smp_rd_valid && (det_smp_rd.sel == SMP_SEL_W'(unsigned'(a)));
      smp_acc[a][SMP_DET] = '{write: 1'b0, wide: 1'b0, col: det_smp_rd.col, sb: det_smp_rd.sb};
    end

    azr_buf_array #(
        .DEPTH (BLOCK_COLS),
        .WORD_W(SMP_WORD_W),
        .AGENTS(SMP_AGENTS),
        .acc_t (acc_t)
    ) u_array (
        .clk      (clk),
        .rst_n    (rst_n),
        .acc_valid(smp_valid[a]),
        .acc      (smp_acc[a]),
        .acc_ready(smp_ready[a]),
        .wdata    (smp_wdata),
        .rdata    (smp_rdata[a])
    );
  end

  always_comb begin
    det_smp_rd_ready = 1'b0;
    for (int a = 0; a < SAMPLE_ARRAYS; a++) begin
      if (det_smp_rd.sel == SMP_SEL_W'(unsigned'(a))) begin
        det_smp_rd_ready = smp_ready[a][SMP_DET];
      end
    end
  end

  azr_buf_rsp #(
      .ARRAYS(SAMPLE_ARRAYS),
      .SEL_W (SMP_SEL_W),
      .WORD_W(SMP_WORD_W),
      .WIDE  (1'b0)
  ) u_det_smp_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .fire     (det_smp_rd_fire),
      .sel      (det_smp_rd.sel),
      .sb       (det_smp_rd.sb),
      .rdata    (smp_rdata),
      .rsp_valid(det_smp_rsp_valid),
      .rsp_data (det_smp_rsp_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  logic intake_served;

  always_comb begin
    intake_served = 1'b0;
    for (int a = 0; a < SAMPLE_ARRAYS; a++) begin
      intake_served = intake_served || (smp_valid[a][SMP_INTAKE] && smp_ready[a][SMP_INTAKE]);
    end
  end

  a_intake_served :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_valid |-> intake_served)
  else $error("azr_buf_samples: intake write not served");

  a_intake_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_wr_valid && det_smp_rd_valid && (smp_wr.addr.sel == det_smp_rd.sel) |-> !det_smp_rd_ready)
  else $error("azr_buf_samples: detector read granted against an intake write");

  a_hold_det_smp_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_smp_rd_valid && !det_smp_rd_ready |=> det_smp_rd_valid && $stable(
      det_smp_rd
  ))
  else $error("azr_buf_samples: det_smp_rd changed while waiting");
  // verilator coverage_on
`endif

endmodule
