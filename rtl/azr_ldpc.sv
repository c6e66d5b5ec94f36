// ============================================================================
// azr_ldpc.sv : layered QC-LDPC decoder with end pass and syndromes
// ============================================================================

module azr_ldpc
  import azr_pkg::*;
#(
    parameter type run_t      = azr_run_t,
    parameter type run_done_t = azr_run_done_t,
    parameter type syndrome_t = azr_syndrome_t,
    parameter type led_rd_t   = azr_set_wide_addr_t,
    parameter type lel_wr_t   = azr_lel_wrw_t,
    parameter type dat_wr_t   = azr_dat_wrw_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Only the normalization factor and the early-stop switch are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Runs
    input  logic                                run_valid,
    output logic                                run_ready,
    input  run_t                                run,
    output logic                                run_done_valid,
    output run_done_t                           run_done,
    input  logic                                stop_valid,
    input  logic               [ SET_SEL_W-1:0] stop_tag,
    output logic                                syn_valid,
    output syndrome_t                           syn,
    // Le_det array, wide reads
    output logic                                led_rd_valid,
    input  logic                                led_rd_ready,
    output led_rd_t                             led_rd,
    input  logic                                led_rsp_valid,
    input  logic               [LED_WIDE_W-1:0] led_rsp_data,
    // Le_ldpc array and data area, wide writes
    output logic                                lel_wr_valid,
    input  logic                                lel_wr_ready,
    output lel_wr_t                             lel_wr,
    output logic                                dat_wr_valid,
    input  logic                                dat_wr_ready,
    output dat_wr_t                             dat_wr
);

  localparam int NSLOT = CIRC_PER_CLK;
  localparam int NWB = 16;
  localparam int IDX_W = 6;
  localparam int SHIFT_W = 8;
  localparam int MAG_W = 5;
  localparam int RMAG_W = 5;
  localparam int REC_W = 1 + IDX_W + 2 * RMAG_W;
  localparam int Q_W = POST_W + 1;
  localparam int QE_W = Q_W + 1;
  localparam int WORD_W = Z * POST_W;
  localparam int WB_W = $clog2(NWB + 1);
  localparam int NUM_CIRC = azr_ldpc_code_pkg::NUM_CIRC;
  localparam int MAX_BEATS = azr_ldpc_code_pkg::MAX_LAYER_SIZE / NSLOT;
  localparam int SIGN_DEPTH = (NUM_CIRC / 2 + azr_ldpc_code_pkg::MAX_LAYER_SIZE) / NSLOT;
  localparam int SIGN_ADDR_W = $clog2(SIGN_DEPTH);
  localparam int BEAT_W = $clog2(MAX_BEATS);

  // ==========================================================================
  // Run slots
  // ==========================================================================

  logic                  preload_start;
  logic [ SET_SEL_W-1:0] preload_tag;
  logic                  preload_memory;
  logic                  preload_done;
  logic                  begin_valid;
  logic [      ITER_W:0] begin_cap;
  logic                  begin_no_early_stop;
  logic                  begin_memory;
  logic                  begin_stop;
  logic                  stop_request;
  logic                  lanes_idle;
  logic                  finish_valid;
  logic [  ITER_W-1:0]   finish_iters;
  logic                  finish_converged;
  logic                  finish_stopped;
  logic                  release_run;
  logic [         3:0]   norm;
  logic [         1:0]   write_busy;
  logic [         1:0]   buffer_empty;
  logic                  end_start;
  logic [ SET_SEL_W-1:0] end_tag;
  logic                  end_memory;
  logic                  end_done;
  logic                  syn_done;

  azr_ldpc_runs #(
      .run_t     (run_t),
      .run_done_t(run_done_t)
  ) u_runs (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_norm           (cfg.ldpc_norm),
      .cfg_no_early_stop  (cfg.ldpc_no_early_stop),
      .run_valid          (run_valid),
      .run_ready          (run_ready),
      .run                (run),
      .run_done_valid     (run_done_valid),
      .run_done           (run_done),
      .stop_valid         (stop_valid),
      .stop_tag           (stop_tag),
      .preload_start      (preload_start),
      .preload_tag        (preload_tag),
      .preload_memory     (preload_memory),
      .preload_done       (preload_done),
      .begin_valid        (begin_valid),
      .begin_cap          (begin_cap),
      .begin_no_early_stop(begin_no_early_stop),
      .begin_memory       (begin_memory),
      .begin_stop         (begin_stop),
      .stop_request       (stop_request),
      .lanes_idle         (lanes_idle),
      .finish_valid       (finish_valid),
      .finish_iters       (finish_iters),
      .finish_converged   (finish_converged),
      .finish_stopped     (finish_stopped),
      .release_run        (release_run),
      .norm               (norm),
      .write_busy         (write_busy),
      .buffer_empty       (buffer_empty),
      .end_start          (end_start),
      .end_tag            (end_tag),
      .end_memory         (end_memory),
      .end_done           (end_done),
      .syn_done           (syn_done)
  );

  // ==========================================================================
  // Schedule
  // ==========================================================================

  logic                                              memory;
  logic               [      NSLOT-1:0]              ctl_resv_valid;
  logic               [      NSLOT-1:0][  COL_W-1:0] ctl_resv_col;
  logic               [      NSLOT-1:0]              ctl_rd_valid;
  logic               [      NSLOT-1:0][  COL_W-1:0] ctl_rd_col;
  logic                                              r1_memory;
  logic               [      NSLOT-1:0][SHIFT_W-1:0] r2_shift;
  logic               [      NSLOT-1:0]              sg_rd_valid;
  logic                                              sg_rd_ipar;
  logic                                              sg_rd_lpar;
  logic               [SIGN_ADDR_W-1:0]              sg_rd_addr;
  logic               [      NSLOT-1:0][  IDX_W-1:0] rold_k;
  logic                                              rold_zero;
  logic                                              rold_lpar;
  logic               [      NSLOT-1:0]              r5_valid;
  logic                                              r5_first;
  logic                                              r5_last;
  logic                                              r5_lpar;
  logic               [      NSLOT-1:0][  IDX_W-1:0] r5_k;
  logic               [            1:0]              r5_qbuf;
  logic               [     BEAT_W-1:0]              r5_beat;
  logic                                              r5_ipar;
  logic               [SIGN_ADDR_W-1:0]              r5_saddr;
  logic                                              fin_valid;
  logic                                              fin_unsat;
  logic               [          Z-1:0][  REC_W-1:0] fin_rec;
  logic                                              rec_wr_valid;
  logic                                              rec_wr_ipar;
  logic               [            3:0]              rec_wr_layer;
  logic                                              rec_ld_valid;
  logic                                              rec_ld_ipar;
  logic               [            3:0]              rec_ld_layer;
  logic                                              w0_valid;
  logic               [            1:0]              w0_qbuf;
  logic               [     BEAT_W-1:0]              w0_beat;
  logic                                              w1_valid;
  logic               [      NSLOT-1:0][  IDX_W-1:0] w1_k;
  logic                                              w1_lpar;
  logic               [      NSLOT-1:0]              w2_change;
  logic               [      NSLOT-1:0][SHIFT_W-1:0] w2_shift;
  logic               [      NSLOT-1:0]              w4_valid;
  logic                                              w4_memory;
  logic               [      NSLOT-1:0][  COL_W-1:0] w4_col;
  logic               [       WB_W-1:0]              wb_used;

  azr_ldpc_ctrl #(
      .NSLOT (NSLOT),
      .NWB   (NWB),
      .BEAT_W(BEAT_W)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .begin_valid        (begin_valid),
      .begin_cap          (begin_cap),
      .begin_no_early_stop(begin_no_early_stop),
      .begin_memory       (begin_memory),
      .begin_stop         (begin_stop),
      .stop_request       (stop_request),
      .idle               (lanes_idle),
      .finish_valid       (finish_valid),
      .finish_iters       (finish_iters),
      .finish_converged   (finish_converged),
      .finish_stopped     (finish_stopped),
      .release_run        (release_run),
      .memory             (memory),
      .resv_valid         (ctl_resv_valid),
      .resv_col           (ctl_resv_col),
      .rd_valid           (ctl_rd_valid),
      .rd_col             (ctl_rd_col),
      .r1_memory          (r1_memory),
      .r2_shift           (r2_shift),
      .sg_rd_valid        (sg_rd_valid),
      .sg_rd_ipar         (sg_rd_ipar),
      .sg_rd_lpar         (sg_rd_lpar),
      .sg_rd_addr         (sg_rd_addr),
      .rold_k             (rold_k),
      .rold_zero          (rold_zero),
      .rold_lpar          (rold_lpar),
      .r5_valid           (r5_valid),
      .r5_first           (r5_first),
      .r5_last            (r5_last),
      .r5_lpar            (r5_lpar),
      .r5_k               (r5_k),
      .r5_qbuf            (r5_qbuf),
      .r5_beat            (r5_beat),
      .r5_ipar            (r5_ipar),
      .r5_saddr           (r5_saddr),
      .fin_valid          (fin_valid),
      .fin_unsat          (fin_unsat),
      .rec_wr_valid       (rec_wr_valid),
      .rec_wr_ipar        (rec_wr_ipar),
      .rec_wr_layer       (rec_wr_layer),
      .rec_ld_valid       (rec_ld_valid),
      .rec_ld_ipar        (rec_ld_ipar),
      .rec_ld_layer       (rec_ld_layer),
      .w0_valid           (w0_valid),
      .w0_qbuf            (w0_qbuf),
      .w0_beat            (w0_beat),
      .w1_valid           (w1_valid),
      .w1_k               (w1_k),
      .w1_lpar            (w1_lpar),
      .w2_change          (w2_change),
      .w2_shift           (w2_shift),
      .w4_valid           (w4_valid),
      .w4_memory          (w4_memory),
      .w4_col             (w4_col),
      .wb_used            (wb_used),
      .write_busy         (write_busy)
  );

  // ==========================================================================
  // Le_det port
  // ==========================================================================

  // The end pass goes first. A request that was not taken keeps the port, so
  // the buffer sees a stable request.
  logic    ep_led_valid;
  logic    ep_led_ready;
  led_rd_t ep_led_rd;
  logic    pl_led_valid;
  logic    pl_led_ready;
  led_rd_t pl_led_rd;
  logic    hold_preload;
  logic    grant_preload;

  assign grant_preload = hold_preload || !ep_led_valid;
  assign led_rd_valid  = grant_preload ? pl_led_valid : ep_led_valid;
  assign led_rd        = grant_preload ? pl_led_rd : ep_led_rd;
  assign ep_led_ready  = led_rd_ready && !grant_preload;
  assign pl_led_ready  = led_rd_ready && grant_preload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_preload <= 1'b0;
    end else begin
      hold_preload <= grant_preload && pl_led_valid && !led_rd_ready;
    end
  end

  // ==========================================================================
  // Preload
  // ==========================================================================

  logic              pl_wr_valid;
  logic              pl_wr_memory;
  logic [COL_W-1:0]  pl_wr_col;
  logic [WORD_W-1:0] pl_wr_data;

  azr_ldpc_preload #(
      .led_rd_t(led_rd_t)
  ) u_preload (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (preload_start),
      .tag          (preload_tag),
      .memory       (preload_memory),
      .done         (preload_done),
      .led_rd_valid (pl_led_valid),
      .led_rd_ready (pl_led_ready),
      .led_rd       (pl_led_rd),
      .led_rsp_valid(led_rsp_valid),
      .led_rsp_data (led_rsp_data),
      .wr_valid     (pl_wr_valid),
      .wr_memory    (pl_wr_memory),
      .wr_col       (pl_wr_col),
      .wr_data      (pl_wr_data)
  );

  // ==========================================================================
  // Posterior memories
  // ==========================================================================

  logic                               ep_resv_valid;
  logic                               ep_rd_valid;
  logic [COL_W-1:0]                   ep_rd_col;
  logic [      1:0][NSLOT-1:0][WORD_W-1:0] pm_rd_data;
  logic [NSLOT-1:0][WORD_W-1:0]             pm_wr_data;
  logic [      1:0][ WB_W-1:0]              pm_wb_used;

  for (genvar m = 0; m < 2; m++) begin : g_post
    logic [NSLOT-1:0]              resv_valid;
    logic [NSLOT-1:0][ COL_W-1:0]  resv_col;
    logic [NSLOT-1:0]              rd_valid;
    logic [NSLOT-1:0][ COL_W-1:0]  rd_col;
    logic [NSLOT-1:0]              wr_valid;
    logic [NSLOT-1:0][ COL_W-1:0]  wr_col;
    logic [NSLOT-1:0][WORD_W-1:0]  wr_data;

    // The lanes, the end pass and the preload each own a different memory, so
    // the selections below never meet.
    always_comb begin
      resv_valid = '0;
      resv_col   = ctl_resv_col;
      rd_valid   = '0;
      rd_col     = ctl_rd_col;
      if (int'(memory) == m && !lanes_idle) begin
        resv_valid = ctl_resv_valid;
        rd_valid   = ctl_rd_valid;
      end
      if (int'(end_memory) == m && ep_resv_valid) begin
        resv_valid[0] = 1'b1;
        resv_col[0]   = ep_rd_col;
        rd_valid[0]   = ep_rd_valid;
        rd_col[0]     = ep_rd_col;
      end
      wr_valid = (int'(w4_memory) == m) ? w4_valid : '0;
      wr_col   = w4_col;
      wr_data  = pm_wr_data;
      if (int'(pl_wr_memory) == m && pl_wr_valid) begin
        wr_valid[0] = 1'b1;
        wr_col[0]   = pl_wr_col;
        wr_data[0]  = pl_wr_data;
      end
    end

    azr_ldpc_pmem #(
        .NSLOT(NSLOT),
        .NWB  (NWB)
    ) u_pmem (
        .clk       (clk),
        .rst_n     (rst_n),
        .resv_valid(resv_valid),
        .resv_col  (resv_col),
        .rd_valid  (rd_valid),
        .rd_col    (rd_col),
        .rd_data   (pm_rd_data[m]),
        .wr_valid  (wr_valid),
        .wr_col    (wr_col),
        .wr_data   (wr_data),
        .wb_used   (pm_wb_used[m])
    );

    assign buffer_empty[m] = (pm_wb_used[m] == '0);
  end

  assign wb_used = pm_wb_used[memory];

  // ==========================================================================
  // Read path: select, shift, Q
  // ==========================================================================

  logic [NSLOT-1:0][WORD_W-1:0]             post_r2;
  logic [NSLOT-1:0][WORD_W-1:0]             post_r4;
  logic [NSLOT-1:0][     Z-1:0]             rold_sgn;
  logic [NSLOT-1:0][     Z-1:0][RMAG_W-1:0] rold_mag;
  logic [NSLOT-1:0][     Z-1:0][   Q_W-1:0] q_r5;
  logic [NSLOT-1:0][     Z-1:0]             hd_r5;
  logic [NSLOT-1:0][     Z-1:0]             sgn_r5;
  logic [NSLOT-1:0][     Z-1:0][ MAG_W-1:0] mag_r5;
  logic [NSLOT-1:0][Z*QE_W-1:0]             qs_wr_data;

  always_ff @(posedge clk) begin
    post_r2 <= pm_rd_data[r1_memory];
  end

  for (genvar s = 0; s < NSLOT; s++) begin : g_read_shift
    azr_ldpc_shift #(
        .LANE_W(POST_W),
        .LANES (Z)
    ) u_shift (
        .clk     (clk),
        .in_data (post_r2[s]),
        .in_shift(r2_shift[s]),
        .out_data(post_r4[s])
    );
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSLOT; s++) begin
      for (int i = 0; i < Z; i++) begin
        logic signed [POST_W-1:0] l_read;
        logic signed [   Q_W-1:0] r_old;
        logic signed [   Q_W-1:0] q;
        l_read = $signed(post_r4[s][i*POST_W+:POST_W]);
        r_old  = $signed(Q_W'(rold_mag[s][i]));
        if (rold_sgn[s][i]) begin
          r_old = -r_old;
        end
        q = Q_W'(l_read) - r_old;
        q_r5[s][i]   <= $unsigned(q);
        hd_r5[s][i]  <= l_read[POST_W-1];
        sgn_r5[s][i] <= q[Q_W-1];
        if (q > Q_W'(MSG_MAX)) begin
          mag_r5[s][i] <= MAG_W'(MSG_MAX);
        end else if (q < -Q_W'(MSG_MAX)) begin
          mag_r5[s][i] <= MAG_W'(MSG_MAX);
        end else begin
          mag_r5[s][i] <= $unsigned(q[Q_W-1] ? MAG_W'(-q) : MAG_W'(q));
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      for (int i = 0; i < Z; i++) begin
        qs_wr_data[s][i*QE_W+:QE_W] = {hd_r5[s][i], q_r5[s][i]};
      end
    end
  end

  // ==========================================================================
  // Check memory and check nodes
  // ==========================================================================

  logic [Z-1:0][REC_W-1:0] wb_rec;

  azr_ldpc_cmem #(
      .NSLOT     (NSLOT),
      .SIGN_DEPTH(SIGN_DEPTH)
  ) u_cmem (
      .clk         (clk),
      .rst_n       (rst_n),
      .sg_rd_valid (sg_rd_valid),
      .sg_rd_ipar  (sg_rd_ipar),
      .sg_rd_lpar  (sg_rd_lpar),
      .sg_rd_addr  (sg_rd_addr),
      .rold_k      (rold_k),
      .rold_zero   (rold_zero),
      .rold_lpar   (rold_lpar),
      .rold_sgn    (rold_sgn),
      .rold_mag    (rold_mag),
      .sg_wr_valid (r5_valid),
      .sg_wr_ipar  (r5_ipar),
      .sg_wr_lpar  (r5_lpar),
      .sg_wr_addr  (r5_saddr),
      .sg_wr_data  (sgn_r5),
      .rec_wr_valid(rec_wr_valid),
      .rec_wr_ipar (rec_wr_ipar),
      .rec_wr_layer(rec_wr_layer),
      .rec_wr_data (fin_rec),
      .rec_ld_valid(rec_ld_valid),
      .rec_ld_ipar (rec_ld_ipar),
      .rec_ld_layer(rec_ld_layer)
  );

  azr_ldpc_cnu #(
      .NSLOT(NSLOT)
  ) u_cnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .norm     (norm),
      .in_valid (r5_valid),
      .in_first (r5_first),
      .in_last  (r5_last),
      .in_lpar  (r5_lpar),
      .in_k     (r5_k),
      .in_mag   (mag_r5),
      .in_sgn   (sgn_r5),
      .in_hd    (hd_r5),
      .fin_valid(fin_valid),
      .fin_unsat(fin_unsat),
      .fin_rec  (fin_rec),
      .wb_lpar  (w1_lpar),
      .wb_rec   (wb_rec)
  );

  // ==========================================================================
  // Q store
  // ==========================================================================

  logic [NSLOT-1:0][Z*QE_W-1:0] qs_rd_data;

  azr_ldpc_qstore #(
      .NSLOT(NSLOT),
      .DEPTH(MAX_BEATS),
      .WIDTH(Z * QE_W)
  ) u_qstore (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(r5_valid),
      .wr_buf  (r5_qbuf),
      .wr_addr (r5_beat),
      .wr_data (qs_wr_data),
      .rd_valid(w0_valid),
      .rd_buf  (w0_qbuf),
      .rd_addr (w0_beat),
      .rd_data (qs_rd_data)
  );

  // ==========================================================================
  // Write-back path: new posterior, inverse shift
  // ==========================================================================

  logic [NSLOT-1:0][WORD_W-1:0] post_w2;
  logic [NSLOT-1:0]             change_w2;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSLOT; s++) begin
      logic change;
      change = 1'b0;
      for (int i = 0; i < Z; i++) begin
        logic                     hd_read;
        logic signed [   Q_W-1:0] q;
        logic                     p;
        logic        [ IDX_W-1:0] i1;
        logic        [RMAG_W-1:0] mag1;
        logic        [RMAG_W-1:0] mag2;
        logic        [RMAG_W-1:0] mag;
        logic signed [     Q_W:0] sum;
        logic signed [POST_W-1:0] l_new;
        {hd_read, q} = qs_rd_data[s][i*QE_W+:QE_W];
        {p, i1, mag1, mag2} = wb_rec[i];
        mag = (w1_k[s] == i1) ? mag2 : mag1;
        if (p ^ q[Q_W-1]) begin
          sum = (Q_W + 1)'(q) - $signed((Q_W + 1)'(mag));
        end else begin
          sum = (Q_W + 1)'(q) + $signed((Q_W + 1)'(mag));
        end
        if (sum > (Q_W + 1)'(POST_MAX)) begin
          l_new = POST_W'(POST_MAX);
        end else if (sum < -(Q_W + 1)'(POST_MAX)) begin
          l_new = -POST_W'(POST_MAX);
        end else begin
          l_new = POST_W'(sum);
        end
        post_w2[s][i*POST_W+:POST_W] <= $unsigned(l_new);
        change = change || (l_new[POST_W-1] != hd_read);
      end
      change_w2[s] <= change && w1_valid;
    end
  end

  assign w2_change = change_w2;

  for (genvar s = 0; s < NSLOT; s++) begin : g_write_shift
    azr_ldpc_shift #(
        .LANE_W(POST_W),
        .LANES (Z)
    ) u_shift (
        .clk     (clk),
        .in_data (post_w2[s]),
        .in_shift(w2_shift[s]),
        .out_data(pm_wr_data[s])
    );
  end

  // ==========================================================================
  // End pass and syndromes
  // ==========================================================================

  logic            hd_valid;
  logic [   Z-1:0] hd_bits;
  logic [GF_M-1:0] s1;
  logic [GF_M-1:0] s3;

  azr_ldpc_endpass #(
      .led_rd_t(led_rd_t),
      .lel_wr_t(lel_wr_t),
      .dat_wr_t(dat_wr_t)
  ) u_endpass (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (end_start),
      .tag          (end_tag),
      .done         (end_done),
      .resv_valid   (ep_resv_valid),
      .rd_valid     (ep_rd_valid),
      .rd_col       (ep_rd_col),
      .rd_data      (pm_rd_data[end_memory][0]),
      .led_rd_valid (ep_led_valid),
      .led_rd_ready (ep_led_ready),
      .led_rd       (ep_led_rd),
      .led_rsp_valid(led_rsp_valid),
      .led_rsp_data (led_rsp_data),
      .lel_wr_valid (lel_wr_valid),
      .lel_wr_ready (lel_wr_ready),
      .lel_wr       (lel_wr),
      .dat_wr_valid (dat_wr_valid),
      .dat_wr_ready (dat_wr_ready),
      .dat_wr       (dat_wr),
      .hd_valid     (hd_valid),
      .hd_bits      (hd_bits)
  );

  azr_ldpc_bch u_bch (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (end_start),
      .in_valid(hd_valid),
      .in_bits (hd_bits),
      .done    (syn_done),
      .s1      (s1),
      .s3      (s3)
  );

  assign syn_valid = syn_done;
  assign syn.tag   = end_tag;
  assign syn.s1    = s1;
  assign syn.s3    = s3;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_led_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (led_rd_valid && led_rd_ready) |-> ##2 led_rsp_valid)
  else $error("azr_ldpc: Le_det response missing");

  a_end_pass_own_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ep_resv_valid && !lanes_idle) |-> (end_memory != memory))
  else $error("azr_ldpc: end pass on the memory of the run at the lanes");

  a_preload_own_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl_wr_valid |-> !(ep_resv_valid && (end_memory == pl_wr_memory)) &&
                      !(!lanes_idle && (memory == pl_wr_memory)) &&
                      !((|w4_valid) && (w4_memory == pl_wr_memory)))
  else $error("azr_ldpc: preload into a memory in use");

  a_read_memory_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ctl_rd_valid) |=> (r1_memory == $past(memory)))
  else $error("azr_ldpc: read data taken from the wrong memory");
`endif

endmodule
