// ============================================================================
// azr_sector_buffer.sv : sample arrays and result sets with arbiters
// ============================================================================

module azr_sector_buffer
  import azr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input azr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Intake
    input logic        smp_wr_valid,
    input azr_smp_wr_t smp_wr,

    // Detector
    input  logic                           det_smp_rd_valid,
    output logic                           det_smp_rd_ready,
    input  azr_smp_addr_t                  det_smp_rd,
    output logic                           det_smp_rsp_valid,
    output logic          [SMP_WORD_W-1:0] det_smp_rsp_data,
    input  logic                           det_led_wr_valid,
    output logic                           det_led_wr_ready,
    input  azr_led_wr_t                    det_led_wr,
    input  logic                           det_lel_rd_valid,
    output logic                           det_lel_rd_ready,
    input  azr_set_addr_t                  det_lel_rd,
    output logic                           det_lel_rsp_valid,
    output logic          [LEL_WORD_W-1:0] det_lel_rsp_data,

    // LDPC
    input  logic                                ldpc_led_rd_valid,
    output logic                                ldpc_led_rd_ready,
    input  azr_set_wide_addr_t                  ldpc_led_rd,
    output logic                                ldpc_led_rsp_valid,
    output logic               [LED_WIDE_W-1:0] ldpc_led_rsp_data,
    input  logic                                ldpc_lel_wr_valid,
    output logic                                ldpc_lel_wr_ready,
    input  azr_lel_wrw_t                        ldpc_lel_wr,
    input  logic                                ldpc_dat_wr_valid,
    output logic                                ldpc_dat_wr_ready,
    input  azr_dat_wrw_t                        ldpc_dat_wr,

    // Output
    input  logic                                out_led_rd_valid,
    output logic                                out_led_rd_ready,
    input  azr_set_addr_t                       out_led_rd,
    output logic                                out_led_rsp_valid,
    output logic               [LED_WORD_W-1:0] out_led_rsp_data,
    input  logic                                out_lel_rd_valid,
    output logic                                out_lel_rd_ready,
    input  azr_set_addr_t                       out_lel_rd,
    output logic                                out_lel_rsp_valid,
    output logic               [LEL_WORD_W-1:0] out_lel_rsp_data,
    input  logic                                out_dat_rd_valid,
    output logic                                out_dat_rd_ready,
    input  azr_set_wide_addr_t                  out_dat_rd,
    output logic                                out_dat_rsp_valid,
    output logic               [DAT_WIDE_W-1:0] out_dat_rsp_data,

    // Outer decoder
    input  logic                           outer_led_rd_valid,
    output logic                           outer_led_rd_ready,
    input  azr_set_addr_t                  outer_led_rd,
    output logic                           outer_led_rsp_valid,
    output logic          [LED_WORD_W-1:0] outer_led_rsp_data,
    input  logic                           outer_lel_rd_valid,
    output logic                           outer_lel_rd_ready,
    input  azr_set_addr_t                  outer_lel_rd,
    output logic                           outer_lel_rsp_valid,
    output logic          [LEL_WORD_W-1:0] outer_lel_rsp_data,
    input  logic                           outer_dat_wr_valid,
    output logic                           outer_dat_wr_ready,
    input  azr_set_addr_t                  outer_dat_wr,
    input  logic          [  WORD_POS-1:0] outer_dat_wr_data
);

  localparam int DAT_WORD_W = WORD_POS;

  typedef struct packed {
    logic             write;
    logic             wide;
    logic [COL_W-1:0] col;
    logic [SB_W-1:0]  sb;
  } acc_t;

  // Agents of each array, highest priority first
  localparam int SMP_AGENTS = 2;
  localparam int SMP_INTAKE = 0;
  localparam int SMP_DET = 1;

  localparam int LED_AGENTS = 4;
  localparam int LED_LDPC = 0;
  localparam int LED_DET = 1;
  localparam int LED_OUT = 2;
  localparam int LED_OUTER = 3;

  localparam int LEL_AGENTS = 4;
  localparam int LEL_LDPC = 0;
  localparam int LEL_DET = 1;
  localparam int LEL_OUT = 2;
  localparam int LEL_OUTER = 3;

  localparam int DAT_AGENTS = 3;
  localparam int DAT_LDPC = 0;
  localparam int DAT_OUTER = 1;
  localparam int DAT_OUT = 2;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic det_smp_rd_fire;
  logic det_lel_rd_fire;
  logic ldpc_led_rd_fire;
  logic out_led_rd_fire;
  logic out_lel_rd_fire;
  logic out_dat_rd_fire;
  logic outer_led_rd_fire;
  logic outer_lel_rd_fire;

  assign outer_led_rd_fire = outer_led_rd_valid && outer_led_rd_ready;
  assign outer_lel_rd_fire = outer_lel_rd_valid && outer_lel_rd_ready;
  assign det_smp_rd_fire   = det_smp_rd_valid && det_smp_rd_ready;
  assign det_lel_rd_fire   = det_lel_rd_valid && det_lel_rd_ready;
  assign ldpc_led_rd_fire  = ldpc_led_rd_valid && ldpc_led_rd_ready;
  assign out_led_rd_fire   = out_led_rd_valid && out_led_rd_ready;
  assign out_lel_rd_fire   = out_lel_rd_valid && out_lel_rd_ready;
  assign out_dat_rd_fire   = out_dat_rd_valid && out_dat_rd_ready;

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
  logic intake_served;

  always_comb begin
    intake_served = 1'b0;
    for (int a = 0; a < SAMPLE_ARRAYS; a++) begin
      intake_served = intake_served || (smp_valid[a][SMP_INTAKE] && smp_ready[a][SMP_INTAKE]);
    end
  end

  a_intake_served :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_valid |-> intake_served)
  else $error("azr_sector_buffer: intake write not served");

  a_intake_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_wr_valid && det_smp_rd_valid && (smp_wr.addr.sel == det_smp_rd.sel) |-> !det_smp_rd_ready)
  else $error("azr_sector_buffer: detector read granted against an intake write");

  // Set selects in range
  a_sel_ldpc_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_led_rd_valid |-> (int'(ldpc_led_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: ldpc_led_rd set %0d out of range", ldpc_led_rd.sel);

  a_sel_ldpc_lel_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_lel_wr_valid |-> (int'(ldpc_lel_wr.addr.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: ldpc_lel_wr set %0d out of range", ldpc_lel_wr.addr.sel);

  a_sel_ldpc_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_dat_wr_valid |-> (int'(ldpc_dat_wr.addr.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: ldpc_dat_wr set %0d out of range", ldpc_dat_wr.addr.sel);

  a_sel_det_led_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_led_wr_valid |-> (int'(det_led_wr.addr.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: det_led_wr set %0d out of range", det_led_wr.addr.sel);

  a_sel_det_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_lel_rd_valid |-> (int'(det_lel_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: det_lel_rd set %0d out of range", det_lel_rd.sel);

  a_sel_out_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_led_rd_valid |-> (int'(out_led_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: out_led_rd set %0d out of range", out_led_rd.sel);

  a_sel_out_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_lel_rd_valid |-> (int'(out_lel_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: out_lel_rd set %0d out of range", out_lel_rd.sel);

  a_sel_out_dat_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dat_rd_valid |-> (int'(out_dat_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: out_dat_rd set %0d out of range", out_dat_rd.sel);

  a_sel_outer_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_led_rd_valid |-> (int'(outer_led_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: outer_led_rd set %0d out of range", outer_led_rd.sel);

  a_sel_outer_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_lel_rd_valid |-> (int'(outer_lel_rd.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: outer_lel_rd set %0d out of range", outer_lel_rd.sel);

  a_sel_outer_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_dat_wr_valid |-> (int'(outer_dat_wr.sel) < RESULT_SETS))
  else $error("azr_sector_buffer: outer_dat_wr set %0d out of range", outer_dat_wr.sel);

  a_outer_dat_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_dat_wr_valid |-> (int'(outer_dat_wr.col) < INFO_COLS))
  else $error("azr_sector_buffer: outer data write beyond the information columns");

  // Payload holds while a request waits
  a_hold_det_smp_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_smp_rd_valid && !det_smp_rd_ready |=> det_smp_rd_valid && $stable(
      det_smp_rd
  ))
  else $error("azr_sector_buffer: det_smp_rd changed while waiting");

  a_hold_det_led_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_led_wr_valid && !det_led_wr_ready |=> det_led_wr_valid && $stable(
      det_led_wr
  ))
  else $error("azr_sector_buffer: det_led_wr changed while waiting");

  a_hold_det_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_lel_rd_valid && !det_lel_rd_ready |=> det_lel_rd_valid && $stable(
      det_lel_rd
  ))
  else $error("azr_sector_buffer: det_lel_rd changed while waiting");

  a_hold_ldpc_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_led_rd_valid && !ldpc_led_rd_ready |=> ldpc_led_rd_valid && $stable(
      ldpc_led_rd
  ))
  else $error("azr_sector_buffer: ldpc_led_rd changed while waiting");

  a_hold_ldpc_lel_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_lel_wr_valid && !ldpc_lel_wr_ready |=> ldpc_lel_wr_valid && $stable(
      ldpc_lel_wr
  ))
  else $error("azr_sector_buffer: ldpc_lel_wr changed while waiting");

  a_hold_ldpc_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_dat_wr_valid && !ldpc_dat_wr_ready |=> ldpc_dat_wr_valid && $stable(
      ldpc_dat_wr
  ))
  else $error("azr_sector_buffer: ldpc_dat_wr changed while waiting");

  a_hold_out_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_led_rd_valid && !out_led_rd_ready |=> out_led_rd_valid && $stable(
      out_led_rd
  ))
  else $error("azr_sector_buffer: out_led_rd changed while waiting");

  a_hold_out_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_lel_rd_valid && !out_lel_rd_ready |=> out_lel_rd_valid && $stable(
      out_lel_rd
  ))
  else $error("azr_sector_buffer: out_lel_rd changed while waiting");

  a_hold_out_dat_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dat_rd_valid && !out_dat_rd_ready |=> out_dat_rd_valid && $stable(
      out_dat_rd
  ))
  else $error("azr_sector_buffer: out_dat_rd changed while waiting");

  a_hold_outer_led_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_led_rd_valid && !outer_led_rd_ready |=> outer_led_rd_valid && $stable(
      outer_led_rd
  ))
  else $error("azr_sector_buffer: outer_led_rd changed while waiting");

  a_hold_outer_lel_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_lel_rd_valid && !outer_lel_rd_ready |=> outer_lel_rd_valid && $stable(
      outer_lel_rd
  ))
  else $error("azr_sector_buffer: outer_lel_rd changed while waiting");

  a_hold_outer_dat_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_dat_wr_valid && !outer_dat_wr_ready |=> outer_dat_wr_valid && $stable(
      outer_dat_wr
  ) && $stable(
      outer_dat_wr_data
  ))
  else $error("azr_sector_buffer: outer_dat_wr changed while waiting");
`endif

endmodule
