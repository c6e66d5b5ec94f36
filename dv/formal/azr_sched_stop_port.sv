// ============================================================================
// azr_sched_stop_port.sv : deadlines of the stop unit against the ports
// ============================================================================

module azr_sched_stop_port
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SETS  = RESULT_SETS,
    localparam int TAG_W = $clog2(SETS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input azr_cfg_t                   cfg,
    input logic                       adc_valid,
    input logic                       adc_start,
    input logic                       sched_start,
    input logic                       rx_valid,
    input logic        [   TAG_W-1:0] rx_tag,
    input logic signed [BUDGET_W-1:0] left       [SETS]
);

  localparam int RUN_DRAIN = ITER_CLOCKS + RUN_OVERHEAD;
  localparam int STOP_BASE = RUN_DRAIN + 2 * FRAME_CLOCKS;
  localparam int INTAKE_BASE = 7;

  // ==========================================================================
  // Sector at the ports
  // ==========================================================================

  // Clock numbers count edges out of reset. b counts the beats of the sector
  // at the ports, and the sector is matched with the scheduler's once as
  // many markers have reached the scheduler as were taken at the ports.
  longint clock_q;
  longint port_marks_q;
  longint sched_marks_q;
  longint beats_q;
  longint last_beat_q;
  longint stored_q;
  longint delay_q;
  longint lead_min_q;
  longint lead_max_q;
  longint delay_min_q;
  longint delay_max_q;
  longint checks_q;
  logic rx_was_q;
  logic [TAG_W-1:0] rx_tag_was_q;

  longint intake_delay;
  longint lp;
  longint lrtl;

  assign intake_delay = longint'(INTAKE_BASE)
      + (longint'(cfg.guard_before) + longint'(P) - 1) / longint'(P);

  // The spec's deadline of the sector being received, and the one the stop
  // unit holds for it
  always_comb begin
    if (beats_q < longint'(SECTOR_CLOCKS)) begin
      lp = clock_q + longint'(SECTOR_CLOCKS) - beats_q + intake_delay;
    end else begin
      lp = last_beat_q + intake_delay;
    end
    lrtl = longint'(left[rx_tag]) + clock_q - longint'(cfg.latency_allow) + longint'(STOP_BASE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q       <= 0;
      port_marks_q  <= 0;
      sched_marks_q <= 0;
      beats_q       <= 0;
      last_beat_q   <= 0;
      stored_q      <= 0;
      delay_q       <= 0;
      rx_was_q      <= 1'b0;
      rx_tag_was_q  <= '0;
    end else begin
      clock_q <= clock_q + 1;
      if (adc_valid && adc_start && cfg.enable) begin
        port_marks_q <= port_marks_q + 1;
        beats_q      <= 1;
        last_beat_q  <= clock_q + 1;
      end else if (adc_valid && (beats_q < longint'(SECTOR_CLOCKS))) begin
        beats_q     <= beats_q + 1;
        last_beat_q <= clock_q + 1;
      end
      if (sched_start) begin
        sched_marks_q <= sched_marks_q + 1;
      end
      rx_was_q     <= rx_valid;
      rx_tag_was_q <= rx_tag;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // The clocks printed are those of the scheduler's view, which may lag
  // the port formula but never lead it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_min_q  <= 64'sh7fffffffffffffff;
      lead_max_q  <= -64'sh7fffffffffffffff;
      delay_min_q <= 64'sh7fffffffffffffff;
      delay_max_q <= -64'sh7fffffffffffffff;
      checks_q    <= 0;
    end else begin
      if (rx_valid && !sched_start && (port_marks_q == sched_marks_q)) begin
        checks_q <= checks_q + 1;
        if (lrtl - lp < lead_min_q) begin
          lead_min_q <= lrtl - lp;
        end
        if (lrtl - lp > lead_max_q) begin
          lead_max_q <= lrtl - lp;
        end
        if (lrtl < lp) begin
          $error("azr_sched_stop_port: deadline %0d of the stop unit before %0d at the ports",
                 lrtl, lp);
        end
      end
      // The last word is stored in the clock in which the scheduler sees
      // the sector end.
      if (rx_was_q && !rx_valid && !sched_start && (beats_q == longint'(SECTOR_CLOCKS))
          && (port_marks_q == sched_marks_q)) begin
        if (clock_q - last_beat_q < delay_min_q) begin
          delay_min_q <= clock_q - last_beat_q;
        end
        if (clock_q - last_beat_q > delay_max_q) begin
          delay_max_q <= clock_q - last_beat_q;
        end
        $display("azr_sched_stop_port: clock %0d last beat %0d stored %0d delay %0d formula %0d",
                 clock_q, last_beat_q, clock_q, clock_q - last_beat_q, intake_delay);
      end
    end
  end

  final begin
    $display("azr_sched_stop_port: %0d clocks checked, deadline lag %0d to %0d clocks", checks_q,
             lead_min_q, lead_max_q);
    $display("azr_sched_stop_port: last beat to last word stored %0d to %0d clocks", delay_min_q,
             delay_max_q);
  end

endmodule

bind azr_top azr_sched_stop_port #(
    .SETS(RESULT_SETS)
) u_stop_port (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .adc_valid  (adc_valid),
    .adc_start  (adc_start),
    .sched_start(evt.start),
    .rx_valid   (u_sched.rx_valid_q),
    .rx_tag     (u_sched.rx_tag_q),
    .left       (u_sched.u_stop.left_q)
);
