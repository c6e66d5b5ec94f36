// ============================================================================
// azr_formal_tb.sv : random stimulus for the formal wrappers
// ============================================================================

module azr_formal_tb
  import azr_pkg::*;
();

  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef logic [2:0][2:0] arb_data_t;
  typedef logic [4:0][3:0][1:0] rdata_t;

  logic                            fifo_push       [2];
  logic                            fifo_pop        [2];
  logic           [           1:0] fifo_data       [2];
  logic                            fifo_full       [2];
  logic           [           2:0] arb_valid;
  arb_data_t                       arb_data;
  logic                            rsp_fire;
  logic           [           2:0] rsp_sel;
  logic           [           1:0] rsp_sb;
  rdata_t                          rsp_rdata;
  logic                            rsp_valid       [3];
  int                              seed;
  int unsigned                     full_seen       [2];
  int unsigned                     rsp_seen;

  // Output framer stimulus, reset only at the start and in the middle so
  // that whole LLR frames leave
  logic                            out_rst_n;
  azr_cfg_t                        out_cfg;
  logic                            out_req_valid;
  azr_frame_req_t                  out_req;
  logic                            out_pick_first;
  logic                            out_pick_second;
  logic                            out_rearm;
  logic                            out_hold;
  logic           [           2:0] out_rd_ready;
  logic           [DAT_WIDE_W-1:0] out_dat_data;
  logic           [LED_WORD_W-1:0] out_led_data;
  logic           [LEL_WORD_W-1:0] out_lel_data;
  logic                            out_tready;
  logic                            out_started;
  logic                            out_ended;
  logic                            out_released;
  int unsigned                     out_starts;
  int unsigned                     out_frames;
  int unsigned                     out_tracked;

  // Outputs checked inside the wrappers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            fifo_empty      [2];
  logic           [           7:0] rsp_data_wide;
  logic           [           1:0] rsp_data_sets;
  logic           [           1:0] rsp_data_smp;
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic draw();
    for (int i = 0; i < 2; i++) begin
      fifo_push[i] = ($urandom % 100) < 55;
      fifo_pop[i]  = ($urandom % 100) < 45;
      fifo_data[i] = 2'($urandom);
    end
    arb_valid = 3'($urandom);
    arb_data  = arb_data_t'($urandom);
    rsp_fire  = ($urandom % 100) < 60;
    rsp_sel   = 3'($urandom);
    rsp_sb    = 2'($urandom);
    rsp_rdata = rdata_t'({$urandom, $urandom});
    out_cfg = '0;
    out_req_valid = ($urandom % 100) < 40;
    out_req = '0;
    for (int b = 0; b < $bits(azr_frame_req_t); b += 32) begin
      out_req = (out_req << 32) | azr_frame_req_t'($urandom);
    end
    for (int q = 0; q < 3; q++) begin
      out_req.status.corr_pos[q] = 16'($urandom % K_BITS);
    end
    out_req.status_only = ($urandom % 100) < 25;
    out_req.llr_frame = ($urandom % 100) < 50;
    out_pick_first = ($urandom % 100) < 30;
    out_pick_second = ($urandom % 100) < 30;
    out_rearm = ($urandom % 100) < 50;
    out_hold = ($urandom % 100) < 10;
    out_rd_ready = 3'($urandom) | 3'($urandom);
    for (int b = 0; b < DAT_WIDE_W; b += 32) begin
      out_dat_data = (out_dat_data << 32) | DAT_WIDE_W'($urandom);
    end
    for (int b = 0; b < LED_WORD_W; b += 32) begin
      out_led_data = (out_led_data << 32) | LED_WORD_W'($urandom);
    end
    for (int b = 0; b < LEL_WORD_W; b += 32) begin
      out_lel_data = (out_lel_data << 32) | LEL_WORD_W'($urandom);
    end
    out_tready = ($urandom % 100) < 80;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    full_seen    = '{0, 0};
    rsp_seen     = 0;
    out_starts   = 0;
    out_frames   = 0;
    out_tracked  = 0;
    out_dat_data = '0;
    out_led_data = '0;
    out_lel_data = '0;
    // Falling edge at time 0, so a random start state is reset at once
    rst_n        = 1'b1;
    out_rst_n    = 1'b1;
    #0;
    rst_n     = 1'b0;
    out_rst_n = 1'b0;
    draw();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    out_rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      // Reset now and then, as in the proofs
      rst_n = ($urandom % 1000) != 0;
      out_rst_n = (cycle != CYCLES / 2);
      draw();
      for (int i = 0; i < 2; i++) begin
        if (fifo_full[i]) begin
          full_seen[i]++;
        end
      end
      if (rsp_valid[0] && rsp_valid[1] && rsp_valid[2]) begin
        rsp_seen++;
      end
    end
    if (full_seen[0] == 0 || full_seen[1] == 0 || rsp_seen == 0) begin
      $error("azr_formal_tb: stimulus never filled a FIFO or never returned a response");
    end
    if (out_starts == 0 || out_frames == 0 || out_tracked == 0) begin
      $error("azr_formal_tb: no frame or no tracked pair left the framer");
    end
    $display("PASS seed %0d cycles %0d framer frames %0d tracked pairs %0d", seed, CYCLES,
             out_frames, out_tracked);
    $finish;
  end

  // Framer events are counted at the clock edge, after the inputs drawn in
  // the clock before have settled.
  always @(posedge clk) begin
    if (out_rst_n) begin
      out_starts  <= out_starts + 32'(out_started);
      out_frames  <= out_frames + 32'(out_ended);
      out_tracked <= out_tracked + 32'(out_released);
    end
  end

  // ==========================================================================
  // Wrappers
  // ==========================================================================

  azr_fifo_formal #(
      .DEPTH (3),
      .DATA_W(2)
  ) u_fifo3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_req (fifo_push[0]),
      .push_data(fifo_data[0]),
      .pop_req  (fifo_pop[0]),
      .empty    (fifo_empty[0]),
      .full     (fifo_full[0])
  );

  azr_fifo_formal #(
      .DEPTH (4),
      .DATA_W(2)
  ) u_fifo4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_req (fifo_push[1]),
      .push_data(fifo_data[1]),
      .pop_req  (fifo_pop[1]),
      .empty    (fifo_empty[1]),
      .full     (fifo_full[1])
  );

  azr_buf_arb_formal #(
      .AGENTS(2),
      .DATA_W(3)
  ) u_arb2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(arb_valid[1:0]),
      .req_data (arb_data[1:0])
  );

  azr_buf_arb_formal #(
      .AGENTS(3),
      .DATA_W(3)
  ) u_arb3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(arb_valid),
      .req_data (arb_data)
  );

  azr_buf_rsp_formal #(
      .ARRAYS(5),
      .SEL_W (3),
      .WORD_W(2),
      .WIDE  (1'b0)
  ) u_rsp_sets (
      .clk       (clk),
      .rst_n     (rst_n),
      .fire_req  (rsp_fire),
      .sel       (rsp_sel),
      .sb        (rsp_sb),
      .rdata_flat(rsp_rdata),
      .rsp_valid (rsp_valid[0]),
      .rsp_data  (rsp_data_sets)
  );

  azr_buf_rsp_formal #(
      .ARRAYS(5),
      .SEL_W (3),
      .WORD_W(2),
      .WIDE  (1'b1)
  ) u_rsp_wide (
      .clk       (clk),
      .rst_n     (rst_n),
      .fire_req  (rsp_fire),
      .sel       (rsp_sel),
      .sb        (rsp_sb),
      .rdata_flat(rsp_rdata),
      .rsp_valid (rsp_valid[1]),
      .rsp_data  (rsp_data_wide)
  );

  azr_buf_rsp_formal #(
      .ARRAYS(4),
      .SEL_W (2),
      .WORD_W(2),
      .WIDE  (1'b0)
  ) u_rsp_smp (
      .clk       (clk),
      .rst_n     (rst_n),
      .fire_req  (rsp_fire),
      .sel       (rsp_sel[1:0]),
      .sb        (rsp_sb),
      .rdata_flat(rsp_rdata[3:0]),
      .rsp_valid (rsp_valid[2]),
      .rsp_data  (rsp_data_smp)
  );

  azr_output_formal u_output (
      .clk          (clk),
      .rst_n        (out_rst_n),
      .cfg          (out_cfg),
      .req_valid    (out_req_valid),
      .req          (out_req),
      .pick_first   (out_pick_first),
      .pick_second  (out_pick_second),
      .rearm        (out_rearm),
      .hold         (out_hold),
      .dat_rd_ready (out_rd_ready[0]),
      .led_rd_ready (out_rd_ready[1]),
      .lel_rd_ready (out_rd_ready[2]),
      .dat_rsp_data (out_dat_data),
      .led_rsp_data (out_led_data),
      .lel_rsp_data (out_lel_data),
      .m_axis_tready(out_tready),
      .frame_started(out_started),
      .frame_ended  (out_ended),
      .pair_released(out_released)
  );

endmodule
