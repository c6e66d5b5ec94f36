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
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the normalization factor and the early-stop switch are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Runs
    input  logic                       run_valid,
    output logic                       run_ready,
    input  run_t                       run,
    output logic                       run_done_valid,
    output run_done_t                  run_done,
    input  logic                       stop_valid,
    input  logic      [ SET_SEL_W-1:0] stop_tag,
    output logic                       later_ok,
    output logic                       syn_valid,
    output syndrome_t                  syn,
    // Le_det array, wide reads
    output logic                       led_rd_valid,
    input  logic                       led_rd_ready,
    output led_rd_t                    led_rd,
    input  logic                       led_rsp_valid,
    input  logic      [LED_WIDE_W-1:0] led_rsp_data,
    // Le_ldpc array and data area, wide writes
    output logic                       lel_wr_valid,
    input  logic                       lel_wr_ready,
    output lel_wr_t                    lel_wr,
    output logic                       dat_wr_valid,
    input  logic                       dat_wr_ready,
    output dat_wr_t                    dat_wr
);

  localparam int SLOTS = CIRC_PER_CLK;
  localparam int BUFFER_ENTRIES = 16;
  localparam int INDEX_W = 6;
  localparam int SHIFT_W = 8;
  localparam int MAG_W = 5;
  localparam int RECORD_MAG_W = 5;
  localparam int RECORD_W = 1 + INDEX_W + 2 * RECORD_MAG_W;
  localparam int Q_W = POST_W + 1;
  localparam int QE_W = Q_W + 1;
  localparam int WORD_W = Z * POST_W;
  localparam int FILL_W = $clog2(BUFFER_ENTRIES + 1);
  localparam int NUM_CIRC = azr_ldpc_code_pkg::NUM_CIRC;
  localparam int MAX_BEATS = azr_ldpc_code_pkg::MAX_LAYER_SIZE / SLOTS;
  localparam int SIGN_DEPTH = (NUM_CIRC / 2 + azr_ldpc_code_pkg::MAX_LAYER_SIZE) / SLOTS;
  localparam int SIGN_ADDR_W = $clog2(SIGN_DEPTH);
  localparam int BEAT_W = $clog2(MAX_BEATS);

  // ==========================================================================
  // Run slots
  // ==========================================================================

  logic                             preload_start;
  logic [SET_SEL_W-1:0]             preload_tag;
  logic                             preload_memory;
  logic                             preload_done;
  logic                             begin_valid;
  logic [     ITER_W:0]             begin_cap;
  logic                             begin_no_early_stop;
  logic [          3:0]             begin_norm;
  logic                             begin_memory;
  logic                             begin_stop;
  logic [          1:0]             stop_request;
  logic [          1:0]             yield_request;
  logic                             lanes_free;
  logic                             lanes_closing;
  logic [          1:0]             context_idle;
  logic [          1:0]             context_issuing;
  logic [          1:0]             finish_valid;
  logic [          1:0][ITER_W-1:0] finish_iters;
  logic [          1:0]             finish_converged;
  logic [          1:0]             finish_stopped;
  logic [          1:0]             finish_yielded;
  logic [          1:0]             release_run;
  logic [          3:0]             norm;
  logic [          1:0][FILL_W-1:0] post_buffer_used;
  logic [          1:0]             write_busy;
  logic [          1:0]             buffer_empty;
  logic                             end_start;
  logic [SET_SEL_W-1:0]             end_tag;
  logic                             end_memory;
  logic                             end_stopped;
  logic                             end_done;
  logic                             syn_done;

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
      .later_ok           (later_ok),
      .preload_start      (preload_start),
      .preload_tag        (preload_tag),
      .preload_memory     (preload_memory),
      .preload_done       (preload_done),
      .begin_valid        (begin_valid),
      .begin_cap          (begin_cap),
      .begin_no_early_stop(begin_no_early_stop),
      .begin_norm         (begin_norm),
      .begin_memory       (begin_memory),
      .begin_stop         (begin_stop),
      .stop_request       (stop_request),
      .yield_request      (yield_request),
      .lanes_free         (lanes_free),
      .lanes_closing      (lanes_closing),
      .context_idle       (context_idle),
      .context_issuing    (context_issuing),
      .finish_valid       (finish_valid),
      .finish_iters       (finish_iters),
      .finish_converged   (finish_converged),
      .finish_stopped     (finish_stopped),
      .finish_yielded     (finish_yielded),
      .release_run        (release_run),
      .write_busy         (write_busy),
      .buffer_empty       (buffer_empty),
      .end_start          (end_start),
      .end_tag            (end_tag),
      .end_memory         (end_memory),
      .end_stopped        (end_stopped),
      .end_done           (end_done),
      .syn_done           (syn_done)
  );

  // ==========================================================================
  // Schedule
  // ==========================================================================

  logic                                 memory;
  logic [      SLOTS-1:0]               schedule_reserve_valid;
  logic [      SLOTS-1:0][   COL_W-1:0] schedule_reserve_col;
  logic [      SLOTS-1:0]               schedule_rd_valid;
  logic [      SLOTS-1:0][   COL_W-1:0] schedule_rd_col;
  logic                                 read_memory;
  logic [      SLOTS-1:0][ SHIFT_W-1:0] read_shift;
  logic [      SLOTS-1:0]               sign_rd_valid;
  logic                                 sign_rd_iteration_parity;
  logic                                 sign_rd_layer_parity;
  logic [SIGN_ADDR_W-1:0]               sign_rd_addr;
  logic [      SLOTS-1:0][ INDEX_W-1:0] old_index;
  logic                                 old_zero;
  logic                                 old_layer_parity;
  logic [      SLOTS-1:0]               check_valid;
  logic                                 check_first;
  logic                                 check_last;
  logic                                 check_layer_parity;
  logic [      SLOTS-1:0][ INDEX_W-1:0] check_index;
  logic [            1:0]               check_buffer;
  logic [     BEAT_W-1:0]               check_beat;
  logic                                 check_iteration_parity;
  logic [SIGN_ADDR_W-1:0]               check_sign_addr;
  logic                                 layer_done;
  logic                                 layer_unsatisfied;
  logic [          Z-1:0][RECORD_W-1:0] layer_record;
  logic                                 record_wr_valid;
  logic                                 record_wr_iteration_parity;
  logic [            3:0]               record_wr_layer;
  logic                                 record_load_valid;
  logic                                 record_load_iteration_parity;
  logic [            3:0]               record_load_layer;
  logic                                 store_rd_valid;
  logic [            1:0]               store_rd_buffer;
  logic [     BEAT_W-1:0]               store_rd_beat;
  logic                                 update_valid;
  logic [      SLOTS-1:0][ INDEX_W-1:0] update_index;
  logic                                 update_layer_parity;
  logic [      SLOTS-1:0]               update_change;
  logic [      SLOTS-1:0][ SHIFT_W-1:0] update_shift;
  logic [      SLOTS-1:0]               post_wr_valid;
  logic                                 post_wr_memory;
  logic [      SLOTS-1:0][   COL_W-1:0] post_wr_col;

  azr_ldpc_ctrl #(
      .SLOTS (SLOTS),
      .BUFFER_ENTRIES   (BUFFER_ENTRIES),
      .BEAT_W(BEAT_W)
  ) u_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .begin_valid                 (begin_valid),
      .begin_cap                   (begin_cap),
      .begin_no_early_stop         (begin_no_early_stop),
      .begin_norm                  (begin_norm),
      .begin_memory                (begin_memory),
      .begin_stop                  (begin_stop),
      .stop_request                (stop_request),
      .yield_request               (yield_request),
      .lanes_free                  (lanes_free),
      .lanes_closing               (lanes_closing),
      .context_idle                (context_idle),
      .context_issuing             (context_issuing),
      .finish_valid                (finish_valid),
      .finish_iters                (finish_iters),
      .finish_converged            (finish_converged),
      .finish_stopped              (finish_stopped),
      .finish_yielded              (finish_yielded),
      .release_run                 (release_run),
      .norm                        (norm),
      .memory                      (memory),
      .reserve_valid               (schedule_reserve_valid),
      .reserve_col                 (schedule_reserve_col),
      .rd_valid                    (schedule_rd_valid),
      .rd_col                      (schedule_rd_col),
      .read_memory                 (read_memory),
      .read_shift                  (read_shift),
      .sign_rd_valid               (sign_rd_valid),
      .sign_rd_iteration_parity    (sign_rd_iteration_parity),
      .sign_rd_layer_parity        (sign_rd_layer_parity),
      .sign_rd_addr                (sign_rd_addr),
      .old_index                   (old_index),
      .old_zero                    (old_zero),
      .old_layer_parity            (old_layer_parity),
      .check_valid                 (check_valid),
      .check_first                 (check_first),
      .check_last                  (check_last),
      .check_layer_parity          (check_layer_parity),
      .check_index                 (check_index),
      .check_buffer                (check_buffer),
      .check_beat                  (check_beat),
      .check_iteration_parity      (check_iteration_parity),
      .check_sign_addr             (check_sign_addr),
      .layer_done                  (layer_done),
      .layer_unsatisfied           (layer_unsatisfied),
      .record_wr_valid             (record_wr_valid),
      .record_wr_iteration_parity  (record_wr_iteration_parity),
      .record_wr_layer             (record_wr_layer),
      .record_load_valid           (record_load_valid),
      .record_load_iteration_parity(record_load_iteration_parity),
      .record_load_layer           (record_load_layer),
      .store_rd_valid              (store_rd_valid),
      .store_rd_buffer             (store_rd_buffer),
      .store_rd_beat               (store_rd_beat),
      .update_valid                (update_valid),
      .update_index                (update_index),
      .update_layer_parity         (update_layer_parity),
      .update_change               (update_change),
      .update_shift                (update_shift),
      .post_wr_valid               (post_wr_valid),
      .post_wr_memory              (post_wr_memory),
      .post_wr_col                 (post_wr_col),
      .buffer_used                 (post_buffer_used),
      .write_busy                  (write_busy)
  );

  // ==========================================================================
  // Preload
  // ==========================================================================

  logic                 preload_led_valid;
  logic                 preload_led_ready;
  led_rd_t              preload_led_rd;
  logic                 preload_wr_valid;
  logic                 preload_wr_memory;
  logic    [ COL_W-1:0] preload_wr_col;
  logic    [WORD_W-1:0] preload_wr_data;

  azr_ldpc_preload #(
      .led_rd_t(led_rd_t)
  ) u_preload (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (preload_start),
      .tag          (preload_tag),
      .memory       (preload_memory),
      .done         (preload_done),
      .led_rd_valid (preload_led_valid),
      .led_rd_ready (preload_led_ready),
      .led_rd       (preload_led_rd),
      .led_rsp_valid(led_rsp_valid),
      .led_rsp_data (led_rsp_data),
      .wr_valid     (preload_wr_valid),
      .wr_memory    (preload_wr_memory),
      .wr_col       (preload_wr_col),
      .wr_data      (preload_wr_data)
  );

  // ==========================================================================
  // Le_det port and posterior memory ports
  // ==========================================================================

  logic                                         end_led_valid;
  logic                                         end_led_ready;
  led_rd_t                                      end_led_rd;
  logic                                         grant_preload;
  logic                                         end_reserve_valid;
  logic                                         end_rd_valid;
  logic    [ COL_W-1:0]                         end_rd_col;
  logic    [WORD_W-1:0]                         end_rd_data;
  logic    [       1:0][ SLOTS-1:0][WORD_W-1:0] post_rd_data;
  logic    [ SLOTS-1:0][WORD_W-1:0]             post_wr_data;
  logic    [       1:0][ SLOTS-1:0]             mem_reserve_valid;
  logic    [       1:0][ SLOTS-1:0][ COL_W-1:0] mem_reserve_col;
  logic    [       1:0][ SLOTS-1:0]             mem_rd_valid;
  logic    [       1:0][ SLOTS-1:0][ COL_W-1:0] mem_rd_col;
  logic    [       1:0][ SLOTS-1:0]             mem_wr_valid;
  logic    [       1:0][ SLOTS-1:0][ COL_W-1:0] mem_wr_col;
  logic    [       1:0][ SLOTS-1:0][WORD_W-1:0] mem_wr_data;

  azr_ldpc_ports #(
      .led_rd_t      (led_rd_t),
      .SLOTS         (SLOTS),
      .BUFFER_ENTRIES(BUFFER_ENTRIES)
  ) u_ports (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .preload_led_valid     (preload_led_valid),
      .preload_led_ready     (preload_led_ready),
      .preload_led_rd        (preload_led_rd),
      .end_led_valid         (end_led_valid),
      .end_led_ready         (end_led_ready),
      .end_led_rd            (end_led_rd),
      .end_stopped           (end_stopped),
      .grant_preload         (grant_preload),
      .led_rd_valid          (led_rd_valid),
      .led_rd_ready          (led_rd_ready),
      .led_rd                (led_rd),
      .memory                (memory),
      .schedule_reserve_valid(schedule_reserve_valid),
      .schedule_reserve_col  (schedule_reserve_col),
      .schedule_rd_valid     (schedule_rd_valid),
      .schedule_rd_col       (schedule_rd_col),
      .post_wr_memory        (post_wr_memory),
      .post_wr_valid         (post_wr_valid),
      .post_wr_col           (post_wr_col),
      .post_wr_data          (post_wr_data),
      .end_memory            (end_memory),
      .end_reserve_valid     (end_reserve_valid),
      .end_rd_valid          (end_rd_valid),
      .end_rd_col            (end_rd_col),
      .end_rd_data           (end_rd_data),
      .preload_wr_memory     (preload_wr_memory),
      .preload_wr_valid      (preload_wr_valid),
      .preload_wr_col        (preload_wr_col),
      .preload_wr_data       (preload_wr_data),
      .mem_reserve_valid     (mem_reserve_valid),
      .mem_reserve_col       (mem_reserve_col),
      .mem_rd_valid          (mem_rd_valid),
      .mem_rd_col            (mem_rd_col),
      .mem_rd_data           ({post_rd_data[1][0], post_rd_data[0][0]}),
      .mem_wr_valid          (mem_wr_valid),
      .mem_wr_col            (mem_wr_col),
      .mem_wr_data           (mem_wr_data),
      .mem_buffer_used       (post_buffer_used),
      .buffer_empty          (buffer_empty)
  );

  // ==========================================================================
  // Posterior memories
  // ==========================================================================

  for (genvar m = 0; m < 2; m++) begin : g_post
    azr_ldpc_pmem #(
        .SLOTS(SLOTS),
        .BUFFER_ENTRIES(BUFFER_ENTRIES)
    ) u_pmem (
        .clk          (clk),
        .rst_n        (rst_n),
        .reserve_valid(mem_reserve_valid[m]),
        .reserve_col  (mem_reserve_col[m]),
        .rd_valid     (mem_rd_valid[m]),
        .rd_col       (mem_rd_col[m]),
        .rd_data      (post_rd_data[m]),
        .wr_valid     (mem_wr_valid[m]),
        .wr_col       (mem_wr_col[m]),
        .wr_data      (mem_wr_data[m]),
        .buffer_used  (post_buffer_used[m])
    );
  end

  // ==========================================================================
  // Check memory and check nodes
  // ==========================================================================

  logic [SLOTS-1:0][       Z-1:0]                   old_sign;
  logic [SLOTS-1:0][       Z-1:0][RECORD_MAG_W-1:0] old_magnitude;
  logic [SLOTS-1:0][       Z-1:0]                   decision_check;
  logic [SLOTS-1:0][       Z-1:0]                   sign_check;
  logic [SLOTS-1:0][       Z-1:0][       MAG_W-1:0] magnitude_check;
  logic [    Z-1:0][RECORD_W-1:0]                   wb_rec;

  azr_ldpc_cmem #(
      .SLOTS     (SLOTS),
      .SIGN_DEPTH(SIGN_DEPTH)
  ) u_cmem (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sign_rd_valid               (sign_rd_valid),
      .sign_rd_iteration_parity    (sign_rd_iteration_parity),
      .sign_rd_layer_parity        (sign_rd_layer_parity),
      .sign_rd_addr                (sign_rd_addr),
      .old_index                   (old_index),
      .old_zero                    (old_zero),
      .old_sign                    (old_sign),
      .old_magnitude               (old_magnitude),
      .sign_wr_valid               (check_valid),
      .sign_wr_iteration_parity    (check_iteration_parity),
      .sign_wr_layer_parity        (check_layer_parity),
      .sign_wr_addr                (check_sign_addr),
      .sign_wr_data                (sign_check),
      .record_wr_valid             (record_wr_valid),
      .record_wr_iteration_parity  (record_wr_iteration_parity),
      .record_wr_layer             (record_wr_layer),
      .record_wr_data              (layer_record),
      .record_load_valid           (record_load_valid),
      .record_load_iteration_parity(record_load_iteration_parity),
      .record_load_layer           (record_load_layer)
  );

  azr_ldpc_cnu #(
      .SLOTS(SLOTS)
  ) u_cnu (
      .clk              (clk),
      .rst_n            (rst_n),
      .norm             (norm),
      .in_valid         (check_valid),
      .in_first         (check_first),
      .in_last          (check_last),
      .in_lpar          (check_layer_parity),
      .in_k             (check_index),
      .in_mag           (magnitude_check),
      .in_sgn           (sign_check),
      .in_hd            (decision_check),
      .layer_done       (layer_done),
      .layer_unsatisfied(layer_unsatisfied),
      .layer_record     (layer_record),
      .wb_lpar          (update_layer_parity),
      .wb_rec           (wb_rec)
  );

  // ==========================================================================
  // Q store
  // ==========================================================================

  logic [SLOTS-1:0][Z*QE_W-1:0] store_wr_data;
  logic [SLOTS-1:0][Z*QE_W-1:0] store_rd_data;

  azr_ldpc_qstore #(
      .SLOTS(SLOTS),
      .DEPTH(MAX_BEATS),
      .WIDTH(Z * QE_W)
  ) u_qstore (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(check_valid),
      .wr_buf  (check_buffer),
      .wr_addr (check_beat),
      .wr_data (store_wr_data),
      .rd_valid(store_rd_valid),
      .rd_buf  (store_rd_buffer),
      .rd_addr (store_rd_beat),
      .rd_data (store_rd_data)
  );

  // ==========================================================================
  // Variable-node update
  // ==========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_vnu
    azr_ldpc_vnu u_vnu (
        .clk            (clk),
        .rst_n          (rst_n),
        .read_memory    (read_memory),
        .read_data      ({post_rd_data[1][s], post_rd_data[0][s]}),
        .read_shift     (read_shift[s]),
        .old_sign       (old_sign[s]),
        .old_magnitude  (old_magnitude[s]),
        .check_decision (decision_check[s]),
        .check_sign     (sign_check[s]),
        .check_magnitude(magnitude_check[s]),
        .store_wr_data  (store_wr_data[s]),
        .store_rd_data  (store_rd_data[s]),
        .record         (wb_rec),
        .update_valid   (update_valid),
        .update_index   (update_index[s]),
        .update_shift   (update_shift[s]),
        .update_change  (update_change[s]),
        .wr_data        (post_wr_data[s])
    );
  end

  // ==========================================================================
  // End pass and syndromes
  // ==========================================================================

  logic            decision_valid;
  logic [   Z-1:0] decision_bits;
  logic [GF_M-1:0] s1;
  logic [GF_M-1:0] s3;

  azr_ldpc_endpass #(
      .led_rd_t(led_rd_t),
      .lel_wr_t(lel_wr_t),
      .dat_wr_t(dat_wr_t)
  ) u_endpass (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (end_start),
      .tag           (end_tag),
      .done          (end_done),
      .reserve_valid (end_reserve_valid),
      .rd_valid      (end_rd_valid),
      .rd_col        (end_rd_col),
      .rd_data       (end_rd_data),
      .led_rd_valid  (end_led_valid),
      .led_rd_ready  (end_led_ready),
      .led_rd        (end_led_rd),
      .led_rsp_valid (led_rsp_valid),
      .led_rsp_data  (led_rsp_data),
      .lel_wr_valid  (lel_wr_valid),
      .lel_wr_ready  (lel_wr_ready),
      .lel_wr        (lel_wr),
      .dat_wr_valid  (dat_wr_valid),
      .dat_wr_ready  (dat_wr_ready),
      .dat_wr        (dat_wr),
      .decision_valid(decision_valid),
      .decision_bits (decision_bits)
  );

  azr_ldpc_bch u_bch (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (end_start),
      .in_valid(decision_valid),
      .in_bits (decision_bits),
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
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_led_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (led_rd_valid && led_rd_ready) |-> ##2 led_rsp_valid)
  else $error("azr_ldpc: Le_det response missing");

  a_end_pass_own_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      (end_reserve_valid && !lanes_free) |-> (end_memory != memory))
  else $error("azr_ldpc: end pass on the memory of the run at the lanes");

  a_preload_own_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      preload_wr_valid |-> !(end_reserve_valid && (end_memory == preload_wr_memory)) &&
                      !(!lanes_free && (memory == preload_wr_memory)) &&
                      !((|post_wr_valid) && (post_wr_memory == preload_wr_memory)))
  else $error("azr_ldpc: preload into a memory in use");

  // The check memory takes the old messages' layer parity from the sign read
  a_old_parity_follows_sign_read :
  assert property (@(posedge clk) disable iff (!rst_n) old_layer_parity == $past(
      sign_rd_layer_parity
  ))
  else $error("azr_ldpc: old messages not of the layer whose signs were read");

  // A first run's wait, from its offer to its first read, while no other
  // first run is outstanding and the buffer takes every LDPC request at once
  logic       first_wait_active;
  logic       first_wait_taken;
  logic       first_wait_memory;
  logic       first_wait_exempt;
  int         first_wait_clocks;
  int         first_wait_max;
  logic [1:0] memory_first;
  logic       first_pending;
  logic       port_stall;
  logic       other_first;
  logic       first_read;

  assign other_first = (!first_wait_taken && first_pending) || (!lanes_free &&
      memory_first[memory] && !(first_wait_taken && (memory == first_wait_memory)));
  assign port_stall = (led_rd_valid && !led_rd_ready) || (lel_wr_valid && !lel_wr_ready) ||
      (dat_wr_valid && !dat_wr_ready);
  assign first_read = first_wait_taken && (|schedule_rd_valid) && (memory == first_wait_memory);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait_active <= 1'b0;
      first_wait_taken  <= 1'b0;
      first_wait_memory <= 1'b0;
      first_wait_exempt <= 1'b0;
      first_wait_clocks <= 0;
      first_wait_max    <= 0;
      memory_first      <= '0;
      first_pending     <= 1'b0;
    end else begin
      if (preload_start) begin
        memory_first[preload_memory] <= run.first;
      end
      if (preload_start && run.first) begin
        first_pending <= 1'b1;
      end else if (begin_valid) begin
        first_pending <= 1'b0;
      end
      if (!first_wait_active) begin
        if (run_valid && run.first) begin
          first_wait_active <= 1'b1;
          first_wait_taken <= preload_start;
          first_wait_memory <= preload_memory;
          first_wait_exempt <= first_pending || port_stall || (!lanes_free && memory_first[memory]);
          first_wait_clocks <= 1;
        end
      end else if (first_read) begin
        first_wait_active <= 1'b0;
        if (!first_wait_exempt && (first_wait_clocks > first_wait_max)) begin
          first_wait_max <= first_wait_clocks;
        end
      end else begin
        first_wait_clocks <= first_wait_clocks + 1;
        if (!first_wait_taken) begin
          first_wait_taken  <= preload_start;
          first_wait_memory <= preload_memory;
        end
        if (port_stall || other_first) begin
          first_wait_exempt <= 1'b1;
        end
      end
    end
  end

  a_first_run_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_wait_active && !first_wait_exempt |-> (first_wait_clocks <= YIELD_WAIT))
  else
    $error("azr_ldpc: first run waited %0d clocks, more than %0d", first_wait_clocks, YIELD_WAIT);

  // A run's end against its take and its stop, while the buffer takes every
  // LDPC request at once and no other run keeps this one waiting. Left out
  // are a run taken while the run at the lanes has more than LATER_LEAD
  // beats left, a stop that finds the run still waiting behind such a run, a
  // preload held off by a stopped run's end pass and, for the take, an end
  // pass held off by the next run's preload. A stop by stop time never meets
  // the first three, because the scheduler stops the sector of the other run
  // at least OUTER_CLOCKS - STOP_LAT clocks earlier or later.
  localparam int RUN_TAGS = 1 << SET_SEL_W;
  localparam int RUN_DRAIN = ITER_CLOCKS + RUN_OVERHEAD;

  int                   end_clock;
  int                   take_clock    [RUN_TAGS];
  int                   stop_clock    [RUN_TAGS];
  int                   take_budget   [RUN_TAGS];
  logic [ RUN_TAGS-1:0] run_open;
  logic [ RUN_TAGS-1:0] stop_seen;
  logic [ RUN_TAGS-1:0] take_exempt;
  logic [ RUN_TAGS-1:0] stop_exempt;
  logic                 waiting_valid;
  logic [SET_SEL_W-1:0] waiting_tag;
  logic                 preload_held;
  logic                 end_held;

  assign preload_held = preload_led_valid && !grant_preload;
  assign end_held     = end_led_valid && grant_preload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_clock     <= 0;
      run_open      <= '0;
      stop_seen     <= '0;
      take_exempt   <= '0;
      stop_exempt   <= '0;
      waiting_valid <= 1'b0;
      waiting_tag   <= '0;
      for (int t = 0; t < RUN_TAGS; t++) begin
        take_clock[t]  <= 0;
        stop_clock[t]  <= 0;
        take_budget[t] <= 0;
      end
    end else begin
      end_clock <= end_clock + 1;

      if (preload_start) begin
        waiting_valid <= 1'b1;
        waiting_tag   <= run.tag;
      end else if (begin_valid) begin
        waiting_valid <= 1'b0;
      end

      for (int t = 0; t < RUN_TAGS; t++) begin
        logic taking;
        logic waiting;
        logic stopping;
        logic held;
        taking = preload_start && (int'(run.tag) == t);
        waiting = taking || (waiting_valid && (int'(waiting_tag) == t));
        stopping = stop_valid && (int'(stop_tag) == t) && (taking || (run_open[t] && !stop_seen[t]));
        held = port_stall || (waiting && preload_held);
        if (taking) begin
          run_open[t]    <= 1'b1;
          take_clock[t]  <= end_clock;
          take_budget[t] <= ((run.cap == '0) ? 1 : int'(run.cap)) * ITER_CLOCKS + RUN_OVERHEAD;
          stop_seen[t]   <= stopping;
          stop_clock[t]  <= end_clock;
          take_exempt[t] <= held || !lanes_closing;
          stop_exempt[t] <= held || (stopping && !lanes_closing);
        end else if (run_open[t]) begin
          if (run_done_valid && (int'(run_done.tag) == t)) begin
            run_open[t] <= 1'b0;
          end
          if (stopping) begin
            stop_seen[t]  <= 1'b1;
            stop_clock[t] <= end_clock;
          end
          take_exempt[t] <= take_exempt[t] || held || (end_held && (int'(end_tag) == t));
          stop_exempt[t] <= stop_exempt[t] || held || (stopping && waiting && !lanes_closing);
        end
      end
    end
  end

  a_run_within_take_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done_valid && run_open[run_done.tag] && !take_exempt[run_done.tag] |->
      (end_clock - take_clock[run_done.tag] <= take_budget[run_done.tag]))
  else
    $error(
        "azr_ldpc: run of set %0d ended %0d clocks after its take, budget %0d",
        run_done.tag,
        end_clock - take_clock[run_done.tag],
        take_budget[run_done.tag]
    );

  a_stopped_run_within_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done_valid && run_open[run_done.tag] && stop_seen[run_done.tag] &&
      !stop_exempt[run_done.tag] |-> (end_clock - stop_clock[run_done.tag] <= RUN_DRAIN))
  else
    $error(
        "azr_ldpc: run of set %0d ended %0d clocks after its stop, more than %0d",
        run_done.tag,
        end_clock - stop_clock[run_done.tag],
        RUN_DRAIN
    );

  a_later_ok_taken :
  assert property (@(posedge clk) disable iff (!rst_n) later_ok && run_valid |-> run_ready)
  else $error("azr_ldpc: later run offered under later_ok and not taken");

  a_read_memory_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|schedule_rd_valid) |=> (read_memory == $past(
      memory
  )))
  else $error("azr_ldpc: read data taken from the wrong memory");
  // verilator coverage_on
`endif

endmodule
