// ============================================================================
// azr_pkg.sv : build parameters, configuration and unit port types
// ============================================================================

package azr_pkg;

  // ==========================================================================
  // Build
  // ==========================================================================

`ifdef AZR_SMALL
  localparam bit SMALL_BUILD = 1'b1;
`else
  localparam bit SMALL_BUILD = 1'b0;
`endif

  localparam int P             = SMALL_BUILD ? 4 : 8;     // samples per clock
  localparam int E             = SMALL_BUILD ? 8 : 16;    // window engines
  localparam int CIRC_PER_CLK  = SMALL_BUILD ? 1 : 2;     // LDPC circulants per clock
  localparam int LANES         = 256 * CIRC_PER_CLK;
  localparam int SECTOR_CLOCKS = 37120 / P;

  // ==========================================================================
  // Sector geometry
  // ==========================================================================

  localparam int Z             = 256;                     // circulant size
  localparam int BLOCK_ROWS    = 16;
  localparam int BLOCK_COLS    = 145;
  localparam int INFO_COLS     = 129;
  localparam int N_BITS        = Z * BLOCK_COLS;          // 37,120
  localparam int K_BITS        = Z * INFO_COLS;           // 33,024
  localparam int DATA_BITS     = 32768;
  localparam int META_BITS     = 224;
  localparam int BCH_PAR_BITS  = 32;

  localparam int SUBBANKS      = 4;
  localparam int WORD_POS      = 64;                      // positions per narrow word
  localparam int SECTOR_WORDS  = N_BITS / WORD_POS;       // 580
  localparam int COL_W         = 8;
  localparam int SB_W          = 2;
  localparam int WORD_IDX_W    = 10;                      // 0..580

  localparam int SEGMENTS      = 32;
  localparam int SEG_SHORT     = 1152;
  localparam int SEG_LONG      = 1216;
  localparam int SHORT_SEGS    = 28;
  localparam int SEG_W         = 5;
  localparam int ACQ_LEN       = 32;
  localparam int WIN_LEN       = 64;

  localparam int SAMPLE_ARRAYS = 4;
  localparam int RESULT_SETS   = 5;
  localparam int SMP_SEL_W     = 2;
  localparam int SET_SEL_W     = 3;

  // ==========================================================================
  // Fixed-point widths
  // ==========================================================================

  localparam int ADC_W         = 6;
  localparam int TAP_W         = 8;
  localparam int FIR_TAPS      = 10;
  localparam int EQ_W          = 8;                       // equalized sample
  localparam int SMP_FIELD_W   = EQ_W + 2;                // {raw sign, erasure, sample}
  localparam int LE_DET_W      = 7;
  localparam int LE_LDPC_W     = 8;
  localparam int LLR_W         = 8;                       // reported LLR
  localparam int MSG_W         = 6;                       // LDPC messages
  localparam int POST_W        = 10;                      // LDPC posterior
  localparam int COEF_W        = 8;                       // NP filter, target
  localparam int GAMMA_W       = 10;                      // channel branch metric
  localparam int GF_M          = 16;
  localparam int ITER_W        = 4;
  localparam int SEQ_W         = 12;
  localparam int GI_MAX        = 8;
  localparam int GRAD_W        = 17;                      // tap gradient of a sector
  localparam int GRAD_JOB_W    = 12;                      // tap gradient of a segment
  localparam int SCALE_W       = 4;                       // SCALE field, factor k/8

  localparam int LE_DET_MAX    = 63;
  localparam int LE_LDPC_MAX   = 127;
  localparam int MSG_MAX       = 31;
  localparam int POST_MAX      = 511;
  localparam int GAMMA_MAX     = 1023;

  // Narrow and wide word widths per array
  localparam int SMP_WORD_W    = WORD_POS * SMP_FIELD_W;
  localparam int LED_WORD_W    = WORD_POS * LE_DET_W;
  localparam int LEL_WORD_W    = WORD_POS * LE_LDPC_W;
  localparam int LED_WIDE_W    = Z * LE_DET_W;
  localparam int LEL_WIDE_W    = Z * LE_LDPC_W;
  localparam int DAT_WIDE_W    = Z;

  // Buffer read latency, handshake to response valid
  localparam int BUF_RD_LAT    = 2;

  // ==========================================================================
  // Scheduler budgets, clocks
  // ==========================================================================

  localparam int ITER_CLOCKS    = SECTOR_CLOCKS / 16;         // one LDPC iteration
  localparam int RUN_OVERHEAD   = SMALL_BUILD ? 450 : 380;    // preload, drain, end pass
  localparam int ENGINE_CREDIT  = E * SECTOR_CLOCKS;          // two passes
  localparam int DECODER_CREDIT = 16 * ITER_CLOCKS;
  localparam int PASS_COST      = 42000;                      // engine clocks of a pass
  localparam int PASS_TIME      = SMALL_BUILD ? 8400 : 4200;  // urgent later pass
  localparam int WORD_CLOCKS    = WORD_POS / P;               // a word at line rate

  // Later run yielding to a waiting first run, and the first run's longest
  // wait from its offer to its first read
  localparam int YIELD_ITERS    = 2;
  localparam int YIELD_WAIT     = 2 * ITER_CLOCKS + RUN_OVERHEAD;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef enum logic [1:0] {
    LLR_NONE   = 2'd0,
    LLR_FAILED = 2'd1,
    LLR_ALL    = 2'd2
  } azr_llr_mode_e;

  typedef struct packed {
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
    logic [7:0]               weight;
    logic [7:0]               offset;
  } azr_np_t;

  typedef struct packed {
    logic                                     enable;
    azr_llr_mode_e                            llr_mode;
    logic signed [FIR_TAPS-1:0][TAP_W-1:0]    fir_tap;
    logic signed [2:0][COEF_W-1:0]            target;
    azr_np_t [7:0]                            np;
    logic [3:0]                               ldpc_norm;
    logic [ITER_W-1:0]                        cap_first;
    logic [ITER_W-1:0]                        cap_later;
    logic [3:0]                               gi_limit;
    logic                                     ldpc_no_early_stop;
    logic [3:0]                               pool_sectors;
    logic [15:0]                              latency_allow;
    logic [7:0]                               ta_threshold;
    logic [7:0]                               dropout_threshold;
    logic [7:0]                               guard_before;
    logic [7:0]                               guard_after;
    logic [3:0]                               lms_step;
    logic [7:0]                               bch_bias;
    logic [7:0]                               check_limit;
    logic [SCALE_W-1:0]                       det_scale;
    logic [SCALE_W-1:0]                       ldpc_scale;
  } azr_cfg_t;

  // ==========================================================================
  // Status beat
  // ==========================================================================

  typedef enum logic [1:0] {
    OUT_CLEAN       = 2'd0,
    OUT_CORRECTED   = 2'd1,
    OUT_FAILED      = 2'd2,
    OUT_STATUS_ONLY = 2'd3
  } azr_outcome_e;

  typedef enum logic [2:0] {
    RSN_NONE      = 3'd0,
    RSN_LIMIT     = 3'd1,
    RSN_CREDIT    = 3'd2,
    RSN_LATENCY   = 3'd3,
    RSN_BUF_FULL  = 3'd4,
    RSN_TRUNCATED = 3'd5,
    RSN_OVERRUN   = 3'd6,
    RSN_WRONG_CW  = 3'd7
  } azr_reason_e;

  typedef enum logic [1:0] {
    BCH_NOT_RUN  = 2'd0,
    BCH_ZERO     = 2'd1,
    BCH_CORRECTED = 2'd2,
    BCH_UNCORR   = 2'd3
  } azr_bch_e;

  localparam logic [15:0] NO_POSITION = 16'hFFFF;

  // Coset word added to the 32 BCH parity bits, bit i on x^i
  localparam logic [BCH_PAR_BITS-1:0] BCH_COSET = 32'h9E37_79B9;

  // Field order is MSB first, so the struct maps onto TDATA[127:0] as
  // documented with seq in the least significant bits.
  typedef struct packed {
    logic [SEQ_W-1:0]               lms_source;
    logic                           lms_valid;
    logic [11:0]                    erased;
    logic [2:0][15:0]               corr_pos;
    logic [GI_MAX-1:0][ITER_W-1:0]  ldpc_iters;
    logic [3:0]                     global_iters;
    azr_bch_e                       bch;
    azr_reason_e                    reason;
    azr_outcome_e                   outcome;
    logic [SEQ_W-1:0]               seq;
  } azr_status_t;

  // ==========================================================================
  // Intake to scheduler
  // ==========================================================================

  typedef struct packed {
    logic                  start;   // start marker accepted
    logic                  trunc;   // the sector being received was cut short
    logic                  done;    // last word of the sector stored
    logic [WORD_IDX_W-1:0] words;   // words of the current sector stored
    logic [11:0]           erased;  // erased samples of the current sector
  } azr_intake_evt_t;

  // ==========================================================================
  // Sector buffer ports
  // ==========================================================================

  typedef struct packed {
    logic [SMP_SEL_W-1:0] sel;
    logic [COL_W-1:0]     col;
    logic [SB_W-1:0]      sb;
  } azr_smp_addr_t;

  typedef struct packed {
    logic [SET_SEL_W-1:0] sel;
    logic [COL_W-1:0]     col;
    logic [SB_W-1:0]      sb;
  } azr_set_addr_t;

  typedef struct packed {
    logic [SET_SEL_W-1:0] sel;
    logic [COL_W-1:0]     col;
  } azr_set_wide_addr_t;

  typedef struct packed {
    azr_smp_addr_t         addr;
    logic [SMP_WORD_W-1:0] data;
  } azr_smp_wr_t;

  typedef struct packed {
    azr_set_addr_t         addr;
    logic [LED_WORD_W-1:0] data;
  } azr_led_wr_t;

  typedef struct packed {
    azr_set_wide_addr_t    addr;
    logic [LEL_WIDE_W-1:0] data;
  } azr_lel_wrw_t;

  typedef struct packed {
    azr_set_wide_addr_t    addr;
    logic [DAT_WIDE_W-1:0] data;
  } azr_dat_wrw_t;

  // ==========================================================================
  // Scheduler to units
  // ==========================================================================

  typedef struct packed {
    logic [SET_SEL_W-1:0] tag;      // sector table index, equal to its result set
    logic [SMP_SEL_W-1:0] smp_sel;
    logic [SEG_W-1:0]     seg;
    logic                 first;    // first pass, Le_ldpc taken as zero
  } azr_job_t;

  // Gradient terms of a segment's positions S and S + 1, which also depend on
  // the decisions at S - 1 and S - 2 made by the segment before.
  typedef struct packed {
    logic [FIR_TAPS:0] sign;        // raw signs of positions S - 9 to S + 1
    logic [3:0]        erased;      // positions S - 2 to S + 1
    logic [3:0]        err_neg0;    // e_S < 0, by 2 d_(S-1) + d_(S-2)
    logic [1:0]        err_neg1;    // e_(S+1) < 0, by d_(S-1)
  } azr_grad_head_t;

  typedef struct packed {
    logic [SET_SEL_W-1:0]                        tag;
    logic [SEG_W-1:0]                            seg;
    logic [15:0]                                 clocks;   // engine clocks charged to the pass
    logic                                        first;
    logic signed [FIR_TAPS-1:0][GRAD_JOB_W-1:0]  grad;     // positions S + 2 to the segment end
    azr_grad_head_t                              head;
    logic [1:0]                                  tail_d;   // decisions at E - 2 and E - 1
  } azr_job_done_t;

  typedef struct packed {
    logic [SET_SEL_W-1:0] tag;
    logic [ITER_W-1:0]    cap;
    logic                 first;    // first run of the sector, later runs yield to it
  } azr_run_t;

  typedef struct packed {
    logic [SET_SEL_W-1:0] tag;
    logic [ITER_W-1:0]    iters;
    logic                 converged;
    logic                 stopped;  // ended on a stop request
    logic                 yielded;  // ended early for a waiting first run
    logic [15:0]          clocks;   // decoder clocks charged to the run
  } azr_run_done_t;

  typedef struct packed {
    logic [SET_SEL_W-1:0] tag;
    logic [GF_M-1:0]      s1;
    logic [GF_M-1:0]      s3;
  } azr_syndrome_t;

  // Clocks since reset at which the sector was retired, its first run ended
  // and it was stopped, 0 where the event did not happen
  localparam int STAMP_W = 32;

  typedef struct packed {
    logic [STAMP_W-1:0] retire;
    logic [STAMP_W-1:0] run0;
    logic [STAMP_W-1:0] stop;
  } azr_stamps_t;

  // Second beat of a sector frame
  typedef struct packed {
    azr_stamps_t         stamps;
    logic [SEGMENTS-1:0] seg_mask;  // segments of the last pass completed
  } azr_sched_beat_t;

  // Sector handed to the outer decoder, in sequence order
  typedef struct packed {
    azr_status_t          status;   // outcome and bch filled in downstream
    azr_stamps_t          stamps;
    logic [SEGMENTS-1:0]  seg_mask;
    logic                 end_pass; // an end pass has completed, Le_ldpc valid
    logic [SET_SEL_W-1:0] tag;
    logic                 status_only;
    logic                 converged;
  } azr_handoff_t;

  typedef struct packed {
    azr_status_t          status;
    azr_stamps_t          stamps;
    logic [SEGMENTS-1:0]  seg_mask;
    logic                 end_pass;
    logic [SET_SEL_W-1:0] tag;
    logic                 status_only;
    logic                 llr_frame;
  } azr_frame_req_t;

  // ==========================================================================
  // Event counters
  // ==========================================================================

  typedef struct packed {
    logic sector_in;
    logic sector_out;
    logic clean;
    logic corrected;
    logic failed;
    logic truncated;
    logic overrun;
    logic lost;
  } azr_events_t;

endpackage
