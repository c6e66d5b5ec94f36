// ============================================================================
// azr_det_datapath.sv : engine window buffer, recursions and extrinsic
// ============================================================================

module azr_det_datapath
  import azr_pkg::*;
  import azr_det_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  azr_np_t     [  PATTERNS-1:0]             np,
    input  ideal_vec_t                               ideal,
    input  scale_t                                   det_scale,
    input  scale_t                                   ldpc_scale,
    // Slot
    input  logic                                     slot_active,
    input  logic        [     IDX_W-1:0]             slot_clk,
    input  logic                                     d_f_valid,
    input  logic        [    RING_W-1:0]             d_f_entry,
    input  init_e                                    d_f_init,
    input  logic                                     d_f_par,
    input  logic                                     d_q_valid,
    input  logic        [    RING_W-1:0]             d_q_entry,
    input  logic                                     d_a_valid,
    input  logic        [    RING_W-1:0]             d_a_entry,
    input  logic                                     d_b_valid,
    input  logic        [    RING_W-1:0]             d_b_entry,
    input  init_e                                    d_b_init,
    input  logic                                     d_b_par,
    input  logic                                     d_b_buf,
    input  bwd_info_t                                d_b_info,
    // Window buffer fill
    input  logic                                     smp_valid,
    input  logic        [    RING_W-1:0]             smp_entry,
    input  logic                                     smp_origin,
    input  logic        [SMP_WORD_W-1:0]             smp_data,
    input  logic                                     lel_valid,
    input  logic        [    RING_W-1:0]             lel_entry,
    input  logic        [LEL_WORD_W-1:0]             lel_data,
    input  logic        [      RING-1:0]             la_zero,
    // Reads in this clock, for the engine's checks
    output logic        [           2:0]             port_valid,
    output logic        [           2:0][RING_W-1:0] port_entry,
    // Extrinsic values
    output logic                                     le_valid,
    output logic signed [  LE_DET_W-1:0]             le,
    output le_side_t                                 le_side
);

  localparam int PIPE = 8;  // read to branch metric
  localparam int HALF_WIN = WIN_LEN / 2;

  // ==========================================================================
  // Read ports and branch metric units
  // ==========================================================================

  localparam int PORT_F = 0;
  localparam int PORT_A = 1;
  localparam int PORT_B = 2;
  localparam int PORTS = 3;

  logic      [PORTS-1:0][RING_W-1:0] rd_entry;
  logic      [PORTS-1:0][ IDX_W-1:0] rd_index;
  pos_t      [PORTS-1:0]             rd_pos;
  grad_pos_t                         rd_grad;

  always_comb begin
    rd_entry[PORT_F] = d_f_entry;
    rd_index[PORT_F] = slot_clk;
    if (slot_clk < IDX_W'(HALF_WIN)) begin
      rd_entry[PORT_A] = d_q_entry;
      rd_index[PORT_A] = IDX_W'(HALF_WIN - 1) - slot_clk;
    end else begin
      rd_entry[PORT_A] = d_a_entry;
      rd_index[PORT_A] = slot_clk;
    end
    rd_entry[PORT_B] = d_b_entry;
    rd_index[PORT_B] = IDX_W'(WIN_LEN - 1) - slot_clk;
  end

  azr_det_winbuf #(
      .PORTS(PORTS)
  ) u_winbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_valid (smp_valid),
      .smp_entry (smp_entry),
      .smp_origin(smp_origin),
      .smp_data  (smp_data),
      .lel_valid (lel_valid),
      .lel_entry (lel_entry),
      .lel_data  (lel_data),
      .la_zero   (la_zero),
      .rd_entry  (rd_entry),
      .rd_index  (rd_index),
      .rd_pos    (rd_pos),
      .rd_grad   (rd_grad)
  );

  // Run tags, aligned with the branch metrics PIPE clocks after the read
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             fwd;
    init_e            init;
    logic             par;
    logic             buf_id;
    logic [IDX_W-1:0] index;
    bwd_info_t        info;
  } tag_t;

  tag_t                        tag_now [ PORTS];
  tag_t                        tag_q   [ PORTS] [PIPE];
  logic signed [LE_LDPC_W-1:0] la_q    [PIPE-1];
  logic                        erased_q[PIPE-1];
  logic signed [     EQ_W-1:0] y_q     [PIPE-1];
  grad_pos_t                   grad_q  [PIPE-1];

  always_comb begin
    tag_now[PORT_F] = '{
        valid: slot_active && d_f_valid,
        first: slot_clk == '0,
        fwd: 1'b1,
        init: d_f_init,
        par: d_f_par,
        buf_id: 1'b0,
        index: slot_clk,
        info: '0
    };
    tag_now[PORT_A] = '{
        valid: slot_active && ((slot_clk < IDX_W'(HALF_WIN)) ? d_q_valid : d_a_valid),
        first: (slot_clk == '0) || (slot_clk == IDX_W'(HALF_WIN)),
        fwd: slot_clk >= IDX_W'(HALF_WIN),
        init: INIT_ZERO,
        par: 1'b0,
        buf_id: 1'b0,
        index: rd_index[PORT_A],
        info: '0
    };
    tag_now[PORT_B] = '{
        valid: slot_active && d_b_valid,
        first: slot_clk == '0,
        fwd: 1'b0,
        init: d_b_init,
        par: d_b_par,
        buf_id: d_b_buf,
        index: rd_index[PORT_B],
        info: d_b_info
    };
    for (int r = 0; r < PORTS; r++) begin
      port_valid[r] = tag_now[r].valid;
      port_entry[r] = rd_entry[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < PORTS; r++) begin
        for (int s = 0; s < PIPE; s++) begin
          tag_q[r][s] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < PORTS; r++) begin
        tag_q[r][0] <= tag_now[r];
        for (int s = 1; s < PIPE; s++) begin
          tag_q[r][s] <= tag_q[r][s-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    la_q[0]     <= la_scaled(rd_pos[PORT_B].la, ldpc_scale);
    erased_q[0] <= rd_pos[PORT_B].erased;
    y_q[0]      <= rd_pos[PORT_B].y0;
    grad_q[0]   <= rd_grad;
    for (int s = 1; s < PIPE - 1; s++) begin
      la_q[s]     <= la_q[s-1];
      erased_q[s] <= erased_q[s-1];
      y_q[s]      <= y_q[s-1];
      grad_q[s]   <= grad_q[s-1];
    end
  end

  bm_vec_t gamma[PORTS];
  logic    gamma_valid[PORTS];

  for (genvar r = 0; r < PORTS; r++) begin : g_bmu
    azr_det_bmu u_bmu (
        .clk      (clk),
        .rst_n    (rst_n),
        .np       (np),
        .ideal    (ideal),
        .la_scale (ldpc_scale),
        .in_valid (tag_q[r][0].valid),
        .in_pos   (rd_pos[r]),
        .out_valid(gamma_valid[r]),
        .out_gamma(gamma[r])
    );
  end

  // ==========================================================================
  // Recursions
  // ==========================================================================

  // The three runs share one tag record, and each uses only its own fields.
  // The running metrics of the acquisition units and the metric the forward
  // and backward units have just left are not needed outside.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag_f;
  tag_t tag_a;
  tag_t tag_b;

  assign tag_f = tag_q[PORT_F][PIPE-1];
  assign tag_a = tag_q[PORT_A][PIPE-1];
  assign tag_b = tag_q[PORT_B][PIPE-1];

  // Recursion start selections
  // Each selection steers all 224 metric multiplexers of its recursion and
  // lies on the add-compare-select loop, so it is decoded from the tag one
  // stage early and taken from a register.
  init_e init_f_q;
  init_e init_a_q;
  init_e init_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_f_q <= INIT_HOLD;
      init_a_q <= INIT_HOLD;
      init_b_q <= INIT_HOLD;
    end else begin
      init_f_q <= tag_q[PORT_F][PIPE-2].first ? tag_q[PORT_F][PIPE-2].init : INIT_HOLD;
      init_a_q <= tag_q[PORT_A][PIPE-2].first ? INIT_ZERO : INIT_HOLD;
      init_b_q <= tag_q[PORT_B][PIPE-2].first ? tag_q[PORT_B][PIPE-2].init : INIT_HOLD;
    end
  end

  metric_vec_t alpha;
  metric_vec_t alpha_used;
  metric_vec_t acq_alpha;
  metric_vec_t acq_alpha_used;
  metric_vec_t acq_beta;
  metric_vec_t acq_beta_used;
  metric_vec_t beta;
  metric_vec_t beta_used;
  metric_vec_t alpha_read;
  /* verilator lint_on UNUSEDSIGNAL */

  azr_det_acs #(
      .BACKWARD(1'b0)
  ) u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_f.valid),
      .init       (init_f_q),
      .init_metric(acq_alpha),
      .gamma      (gamma[PORT_F]),
      .metric     (alpha),
      .metric_used(alpha_used)
  );

  azr_det_acs #(
      .BACKWARD(1'b0)
  ) u_acq_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_a.valid && tag_a.fwd),
      .init       (init_a_q),
      .init_metric('0),
      .gamma      (gamma[PORT_A]),
      .metric     (acq_alpha),
      .metric_used(acq_alpha_used)
  );

  azr_det_acs #(
      .BACKWARD(1'b1)
  ) u_acq_bwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_a.valid && !tag_a.fwd),
      .init       (init_a_q),
      .init_metric('0),
      .gamma      (gamma[PORT_A]),
      .metric     (acq_beta),
      .metric_used(acq_beta_used)
  );

  azr_det_acs #(
      .BACKWARD(1'b1)
  ) u_bwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (tag_b.valid),
      .init       (init_b_q),
      .init_metric(acq_beta),
      .gamma      (gamma[PORT_B]),
      .metric     (beta),
      .metric_used(beta_used)
  );

  // The store is read one clock ahead of the backward step that uses it.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag_b_early;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_b_early = tag_q[PORT_B][PIPE-2];

  azr_det_alpha_mem u_alpha_mem (
      .clk       (clk),
      .rst_n     (rst_n),
      .fwd_valid (tag_f.valid),
      .fwd_index (tag_f.index),
      .fwd_par   (tag_f.par),
      .fwd_metric(alpha_used),
      .bwd_valid (tag_b_early.valid),
      .bwd_index (tag_b_early.index),
      .bwd_par   (tag_b_early.par),
      .bwd_metric(alpha_read)
  );

  // ==========================================================================
  // Extrinsic output
  // ==========================================================================

  le_side_t app_side;

  assign app_side = '{
          buf_id: tag_b.buf_id,
          index: tag_b.index,
          info: tag_b.info,
          y: y_q[PIPE-2],
          grad: grad_q[PIPE-2]
      };

  azr_det_app #(
      .side_t(le_side_t)
  ) u_app (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_b.valid),
      .alpha    (alpha_read),
      .gamma    (gamma[PORT_B]),
      .beta     (beta_used),
      .la       (la_q[PIPE-2]),
      .det_scale(det_scale),
      .erased   (erased_q[PIPE-2]),
      .in_side  (app_side),
      .out_valid(le_valid),
      .out_le   (le),
      .out_side (le_side)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_gamma_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gamma_valid[PORT_F] == tag_f.valid) && (gamma_valid[PORT_A] == tag_a.valid) &&
    (gamma_valid[PORT_B] == tag_b.valid))
  else $error("azr_det_datapath: branch metrics out of step with their runs");

  a_grad_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_q[PORT_B][1].valid |-> grad_q[0].erased[0] == erased_q[0])
  else $error("azr_det_datapath: gradient erasure out of step with the branch metric");

  a_init_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_f_q == (tag_f.first ? tag_f.init : INIT_HOLD))
    && (init_a_q == (tag_a.first ? INIT_ZERO : INIT_HOLD))
    && (init_b_q == (tag_b.first ? tag_b.init : INIT_HOLD)))
  else $error("azr_det_datapath: start selection out of step with the tags");

  // verilator coverage_on
`endif

endmodule
