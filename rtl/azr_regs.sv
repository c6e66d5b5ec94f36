// ============================================================================
// azr_regs.sv : APB registers, counters and interrupt
// ============================================================================

module azr_regs
  import azr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic        [11:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic        [31:0] pwdata,
    // PSTRB and PPROT are ignored, so every write covers the whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ 3:0] pstrb,
    input  logic        [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output azr_cfg_t           cfg,
    input  logic               idle,
    input  logic               receiving,
    input  logic        [ 3:0] held,
    input  azr_events_t        events,
    output logic               irq
);

  // ==========================================================================
  // Map
  // ==========================================================================

  typedef enum logic [4:0] {
    REG_NONE,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERROR,
    REG_FIR0,
    REG_FIR1,
    REG_FIR2,
    REG_TARGET,
    REG_NP,
    REG_LDPC,
    REG_BUDGET,
    REG_ERASURE,
    REG_ADAPT,
    REG_SCALE,
    REG_CNT_IN,
    REG_CNT_OUT,
    REG_CNT_CLEAN,
    REG_CNT_CORRECTED,
    REG_CNT_FAILED,
    REG_CNT_TRUNCATED,
    REG_CNT_OVERRUN,
    REG_CNT_LOST,
    REG_ID
  } azr_reg_e;

  typedef enum logic [2:0] {
    CNT_IN,
    CNT_OUT,
    CNT_CLEAN,
    CNT_CORRECTED,
    CNT_FAILED,
    CNT_TRUNCATED,
    CNT_OVERRUN,
    CNT_LOST
  } azr_cnt_e;

  localparam int NUM_COUNTERS = 8;
  localparam int IRQ_BITS = 5;

  localparam logic [11:0] ADDR_CTRL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h008;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] ADDR_ERROR = 12'h010;
  localparam logic [11:0] ADDR_FIR0 = 12'h020;
  localparam logic [11:0] ADDR_FIR1 = 12'h024;
  localparam logic [11:0] ADDR_FIR2 = 12'h028;
  localparam logic [11:0] ADDR_TARGET = 12'h030;
  localparam logic [11:0] ADDR_NP = 12'b0000_010?_??00;
  localparam logic [11:0] ADDR_LDPC = 12'h060;
  localparam logic [11:0] ADDR_BUDGET = 12'h064;
  localparam logic [11:0] ADDR_ERASURE = 12'h068;
  localparam logic [11:0] ADDR_ADAPT = 12'h06C;
  localparam logic [11:0] ADDR_SCALE = 12'h070;
  localparam logic [11:0] ADDR_CNT = 12'b0000_100?_??00;
  localparam logic [11:0] ADDR_ID = 12'h0FC;

  // IRQ_STATUS bits
  localparam int IRQ_FAILED = 0;
  localparam int IRQ_LOST = 1;
  localparam int IRQ_OVERRUN = 2;
  localparam int IRQ_TRUNCATED = 3;
  localparam int IRQ_FRAME = 4;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h415A5200 | 32'(SMALL_BUILD);
  localparam logic [15:0] LATENCY_RESET = SMALL_BUILD ? 16'd13920 : 16'd6960;
  localparam logic [SCALE_W-1:0] SCALE_RESET = SCALE_W'(8);

  localparam azr_np_t NP_RESET = '{a1: '0, a2: '0, weight: 8'h40, offset: 8'h00};

  localparam azr_cfg_t CFG_RESET = '{
      enable: 1'b0,
      llr_mode: LLR_FAILED,
      fir_tap: '{0: 8'h40, default: 8'h00},
      target: {8'h10, 8'h20, 8'h10},
      np: '{default: NP_RESET},
      ldpc_norm: 4'd6,
      cap_first: 4'd8,
      cap_later: 4'd9,
      gi_limit: 4'd8,
      ldpc_no_early_stop: 1'b0,
      pool_sectors: 4'd4,
      latency_allow: LATENCY_RESET,
      ta_threshold: '0,
      dropout_threshold: '0,
      guard_before: '0,
      guard_after: '0,
      lms_step: '0,
      bch_bias: 8'd192,
      check_limit: 8'd4,
      det_scale: SCALE_RESET,
      ldpc_scale: SCALE_RESET
  };

  // ==========================================================================
  // Decode
  // ==========================================================================

  azr_reg_e       reg_sel;
  logic     [2:0] np_sel;
  azr_cnt_e       cnt_sel;
  logic           access;
  logic           rd_access;
  logic           wr_access;
  logic           locked;

  always_comb begin
    reg_sel = REG_NONE;
    np_sel  = paddr[4:2];
    cnt_sel = azr_cnt_e'(paddr[4:2]);
    if (paddr[1:0] == 2'b00) begin
      casez (paddr)
        ADDR_CTRL:       reg_sel = REG_CTRL;
        ADDR_STATUS:     reg_sel = REG_STATUS;
        ADDR_IRQ_STATUS: reg_sel = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE: reg_sel = REG_IRQ_ENABLE;
        ADDR_ERROR:      reg_sel = REG_ERROR;
        ADDR_FIR0:       reg_sel = REG_FIR0;
        ADDR_FIR1:       reg_sel = REG_FIR1;
        ADDR_FIR2:       reg_sel = REG_FIR2;
        ADDR_TARGET:     reg_sel = REG_TARGET;
        ADDR_NP:         reg_sel = REG_NP;
        ADDR_LDPC:       reg_sel = REG_LDPC;
        ADDR_BUDGET:     reg_sel = REG_BUDGET;
        ADDR_ERASURE:    reg_sel = REG_ERASURE;
        ADDR_ADAPT:      reg_sel = REG_ADAPT;
        ADDR_SCALE:      reg_sel = REG_SCALE;
        ADDR_CNT: begin
          unique case (cnt_sel)
            CNT_IN:        reg_sel = REG_CNT_IN;
            CNT_OUT:       reg_sel = REG_CNT_OUT;
            CNT_CLEAN:     reg_sel = REG_CNT_CLEAN;
            CNT_CORRECTED: reg_sel = REG_CNT_CORRECTED;
            CNT_FAILED:    reg_sel = REG_CNT_FAILED;
            CNT_TRUNCATED: reg_sel = REG_CNT_TRUNCATED;
            CNT_OVERRUN:   reg_sel = REG_CNT_OVERRUN;
            CNT_LOST:      reg_sel = REG_CNT_LOST;
          endcase
        end
        ADDR_ID:         reg_sel = REG_ID;
        default:         reg_sel = REG_NONE;
      endcase
    end
  end

  // No access completes in reset, because PREADY follows rst_n.
  assign pready    = rst_n;
  assign access    = rst_n && psel && penable;
  assign rd_access = access && !pwrite;
  assign wr_access = access && pwrite;

  // ==========================================================================
  // Storage
  // ==========================================================================

  azr_cfg_t                    cfg_q;
  logic     [    IRQ_BITS-1:0] irq_status_q;
  logic     [    IRQ_BITS-1:0] irq_enable_q;
  logic                        error_lost_q;
  logic     [            31:0] counter_q    [NUM_COUNTERS];
  logic     [NUM_COUNTERS-1:0] count_evt;
  logic     [    IRQ_BITS-1:0] irq_set;

  assign locked = cfg_q.enable || !idle;

  // ==========================================================================
  // Write checks
  // ==========================================================================

  logic wr_error;
  logic rd_error;
  logic cfg_write;
  logic ctrl_write;

  always_comb begin
    wr_error   = 1'b0;
    cfg_write  = 1'b0;
    ctrl_write = 1'b0;
    case (reg_sel)
      REG_CTRL: begin
        if (locked && (azr_llr_mode_e'(pwdata[2:1]) != cfg_q.llr_mode)) begin
          wr_error = 1'b1;
        end else begin
          ctrl_write = 1'b1;
        end
      end
      REG_FIR0, REG_FIR1, REG_FIR2, REG_TARGET, REG_NP, REG_LDPC, REG_BUDGET, REG_ERASURE,
      REG_ADAPT, REG_SCALE: begin
        if (locked) begin
          wr_error = 1'b1;
        end else begin
          cfg_write = 1'b1;
        end
      end
      REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERROR: begin
      end
      default: wr_error = 1'b1;
    endcase
  end

  assign rd_error = (reg_sel == REG_NONE);
  assign pslverr  = (rd_access && rd_error) || (wr_access && wr_error);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else if (wr_access && ctrl_write) begin
      cfg_q.enable   <= pwdata[0];
      cfg_q.llr_mode <= azr_llr_mode_e'(pwdata[2:1]);
    end else if (wr_access && cfg_write) begin
      case (reg_sel)
        REG_FIR0: begin
          for (int i = 0; i < 4; i++) cfg_q.fir_tap[i] <= pwdata[8*i+:8];
        end
        REG_FIR1: begin
          for (int i = 0; i < 4; i++) cfg_q.fir_tap[4+i] <= pwdata[8*i+:8];
        end
        REG_FIR2: begin
          cfg_q.fir_tap[8] <= pwdata[7:0];
          cfg_q.fir_tap[9] <= pwdata[15:8];
        end
        REG_TARGET: begin
          for (int i = 0; i < 3; i++) cfg_q.target[i] <= pwdata[8*i+:8];
        end
        REG_NP: begin
          cfg_q.np[np_sel] <= '{
              a1: $signed(pwdata[7:0]),
              a2: $signed(pwdata[15:8]),
              weight: pwdata[23:16],
              offset: pwdata[31:24]
          };
        end
        REG_LDPC: begin
          cfg_q.ldpc_norm <= pwdata[3:0];
          cfg_q.cap_first <= pwdata[7:4];
          cfg_q.cap_later <= pwdata[11:8];
          cfg_q.gi_limit <= pwdata[15:12];
          cfg_q.ldpc_no_early_stop <= pwdata[16];
        end
        REG_BUDGET: begin
          cfg_q.pool_sectors  <= pwdata[3:0];
          cfg_q.latency_allow <= pwdata[31:16];
        end
        REG_ERASURE: begin
          cfg_q.ta_threshold      <= pwdata[7:0];
          cfg_q.dropout_threshold <= pwdata[15:8];
          cfg_q.guard_before      <= pwdata[23:16];
          cfg_q.guard_after       <= pwdata[31:24];
        end
        REG_ADAPT: begin
          cfg_q.lms_step <= pwdata[3:0];
          cfg_q.bch_bias    <= pwdata[15:8];
          cfg_q.check_limit <= pwdata[23:16];
        end
        REG_SCALE: begin
          cfg_q.det_scale  <= pwdata[SCALE_W-1:0];
          cfg_q.ldpc_scale <= pwdata[8+:SCALE_W];
        end
        default: begin
        end
      endcase
    end
  end

  assign cfg = cfg_q;

  // ==========================================================================
  // Interrupt and error
  // ==========================================================================

  always_comb begin
    irq_set                = '0;
    irq_set[IRQ_FAILED]    = events.failed;
    irq_set[IRQ_LOST]      = events.lost;
    irq_set[IRQ_OVERRUN]   = events.overrun;
    irq_set[IRQ_TRUNCATED] = events.truncated;
    irq_set[IRQ_FRAME]     = events.sector_out;
  end

  // A bit set and cleared in the same clock stays set, so no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      error_lost_q <= 1'b0;
    end else begin
      if (wr_access && reg_sel == REG_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~pwdata[IRQ_BITS-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (wr_access && reg_sel == REG_IRQ_ENABLE) begin
        irq_enable_q <= pwdata[IRQ_BITS-1:0];
      end
      if (events.lost) begin
        error_lost_q <= 1'b1;
      end else if (wr_access && reg_sel == REG_ERROR && pwdata[0]) begin
        error_lost_q <= 1'b0;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Counters
  // ==========================================================================

  always_comb begin
    count_evt                = '0;
    count_evt[CNT_IN]        = events.sector_in;
    count_evt[CNT_OUT]       = events.sector_out;
    count_evt[CNT_CLEAN]     = events.clean;
    count_evt[CNT_CORRECTED] = events.corrected;
    count_evt[CNT_FAILED]    = events.failed;
    count_evt[CNT_TRUNCATED] = events.truncated;
    count_evt[CNT_OVERRUN]   = events.overrun;
    count_evt[CNT_LOST]      = events.lost;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) counter_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (count_evt[i]) begin
          counter_q[i] <= counter_q[i] + 32'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [31:0] rd_word;

  always_comb begin
    rd_word = '0;
    case (reg_sel)
      REG_CTRL: begin
        rd_word[0]   = cfg_q.enable;
        rd_word[2:1] = cfg_q.llr_mode;
      end
      REG_STATUS: begin
        rd_word[0]   = idle;
        rd_word[1]   = receiving;
        rd_word[5:2] = held;
      end
      REG_IRQ_STATUS: rd_word[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: rd_word[IRQ_BITS-1:0] = irq_enable_q;
      REG_ERROR: rd_word[0] = error_lost_q;
      REG_FIR0: rd_word = {cfg_q.fir_tap[3], cfg_q.fir_tap[2], cfg_q.fir_tap[1], cfg_q.fir_tap[0]};
      REG_FIR1: rd_word = {cfg_q.fir_tap[7], cfg_q.fir_tap[6], cfg_q.fir_tap[5], cfg_q.fir_tap[4]};
      REG_FIR2: rd_word[15:0] = {cfg_q.fir_tap[9], cfg_q.fir_tap[8]};
      REG_TARGET: rd_word[23:0] = {cfg_q.target[2], cfg_q.target[1], cfg_q.target[0]};
      REG_NP: begin
        rd_word = {
          cfg_q.np[np_sel].offset, cfg_q.np[np_sel].weight, cfg_q.np[np_sel].a2, cfg_q.np[np_sel].a1
        };
      end
      REG_LDPC: begin
        rd_word[16:0] = {
          cfg_q.ldpc_no_early_stop,
          cfg_q.gi_limit,
          cfg_q.cap_later,
          cfg_q.cap_first,
          cfg_q.ldpc_norm
        };
      end
      REG_BUDGET: begin
        rd_word[3:0]   = cfg_q.pool_sectors;
        rd_word[31:16] = cfg_q.latency_allow;
      end
      REG_ERASURE: begin
        rd_word = {
          cfg_q.guard_after, cfg_q.guard_before, cfg_q.dropout_threshold, cfg_q.ta_threshold
        };
      end
      REG_ADAPT: begin
        rd_word[3:0]   = cfg_q.lms_step;
        rd_word[15:8]  = cfg_q.bch_bias;
        rd_word[23:16] = cfg_q.check_limit;
      end
      REG_SCALE: begin
        rd_word[SCALE_W-1:0] = cfg_q.det_scale;
        rd_word[8+:SCALE_W]  = cfg_q.ldpc_scale;
      end
      REG_CNT_IN: rd_word = counter_q[CNT_IN];
      REG_CNT_OUT: rd_word = counter_q[CNT_OUT];
      REG_CNT_CLEAN: rd_word = counter_q[CNT_CLEAN];
      REG_CNT_CORRECTED: rd_word = counter_q[CNT_CORRECTED];
      REG_CNT_FAILED: rd_word = counter_q[CNT_FAILED];
      REG_CNT_TRUNCATED: rd_word = counter_q[CNT_TRUNCATED];
      REG_CNT_OVERRUN: rd_word = counter_q[CNT_OVERRUN];
      REG_CNT_LOST: rd_word = counter_q[CNT_LOST];
      REG_ID: rd_word = ID_VALUE;
      default: rd_word = '0;
    endcase
  end

  assign prdata = rd_access ? rd_word : '0;

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off

  // ==========================================================================
  // Assertions
  // ==========================================================================

  azr_cfg_t                cfg_held;
  logic                    rejected;
  logic     [IRQ_BITS-1:0] irq_set_q;

  assign rejected = pslverr && pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_set_q <= '0;
    end else begin
      irq_set_q <= irq_set;
    end
  end

  always_comb begin
    cfg_held        = cfg_q;
    cfg_held.enable = 1'b0;
  end

  // Outputs in reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq);

  // Error only in an access phase
  a_slverr_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  // Configuration holds while locked, ENABLE excepted
  a_cfg_locked :
  assert property (@(posedge clk) disable iff (!rst_n) locked |=> $stable(cfg_held));

  // A rejected write changes nothing
  a_error_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) rejected |=> $stable({cfg_q, irq_enable_q}));

  // A write is visible to an access in the next clock
  a_write_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_access && (reg_sel == REG_ADAPT) && cfg_write |=> cfg_q.check_limit == $past(
      pwdata[23:16]
  ) && cfg_q.bch_bias == $past(
      pwdata[15:8]
  ) && cfg_q.lms_step == $past(
      pwdata[3:0]
  ));

  // Unmapped reads return zero
  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rd_access && rd_error |-> prdata == '0);

  // Events are never dropped from IRQ_STATUS
  a_irq_set :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_set |=> &(irq_status_q | ~irq_set_q));

  // verilator coverage_on
`endif

endmodule
