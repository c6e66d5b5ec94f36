// ============================================================================
// azr_det_pkg.sv : detector widths, trellis types and engine records
// ============================================================================

package azr_det_pkg;

  import azr_pkg::*;

  // ==========================================================================
  // Trellis
  // ==========================================================================

  localparam int STATES = 16;
  localparam int BRANCHES = 32;
  localparam int PATTERNS = 8;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int IDEAL_W = 12;  // ideal value c
  localparam int Z_W = 10;  // filtered sample z_p
  localparam int E_W = 8;  // clamped error
  localparam int E_MAX = 255;
  localparam int BM_W = 11;  // gamma with a priori
  localparam int METRIC_W = 14;  // path metric
  localparam int METRIC_MIN = -4600;
  localparam int METRIC_MAX = 5750;
  localparam int SUM_W = 16;  // alpha + gamma + beta
  localparam int APP_W = 18;

  // ==========================================================================
  // Engine geometry
  // ==========================================================================

  localparam int RING = 6;  // window buffer words
  localparam int RING_W = 3;
  localparam int IDX_W = 6;  // lane in a word
  localparam int WORD_W = WORD_IDX_W;  // word of a sector
  localparam int WIN_W = 5;  // window of a segment
  localparam int ENG_W = (E > 1) ? $clog2(E) : 1;
  localparam int CTX = 2;  // jobs held per engine
  localparam int ACCEPT_WIN = 4;  // windows left to take a job

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef metric_t [STATES-1:0] metric_vec_t;
  typedef logic [BM_W-1:0] bm_t;
  typedef bm_t [BRANCHES-1:0] bm_vec_t;
  typedef logic signed [IDEAL_W-1:0] ideal_t;
  typedef ideal_t [BRANCHES-1:0] ideal_vec_t;

  // One position as seen by a branch metric unit
  typedef struct packed {
    logic signed [EQ_W-1:0]      y0;      // y_k
    logic signed [EQ_W-1:0]      y1;      // y_(k-1)
    logic signed [EQ_W-1:0]      y2;      // y_(k-2)
    logic                        erased;
    logic signed [LE_LDPC_W-1:0] la;
  } pos_t;

  // Raw signs and erasures around a position, for the tap gradient. Element
  // i belongs to position k - i.
  typedef struct packed {
    logic [FIR_TAPS-1:0] sign;
    logic [2:0]          erased;
  } grad_pos_t;

  // Backward run of a window as the writer needs it
  typedef struct packed {
    logic ctx;   // job context
    logic win0;  // first window of the job
    logic pre;   // the segment has a word before it
  } bwd_info_t;

  // Extrinsic value side data, one position of a backward run
  typedef struct packed {
    logic                   buf_id;
    logic [IDX_W-1:0]       index;
    bwd_info_t              info;
    logic signed [EQ_W-1:0] y;
    grad_pos_t              grad;
  } le_side_t;

  // Target sum g0 a_k + g1 a_(k-1) + g2 a_(k-2), by 4 d_k + 2 d_(k-1) + d_(k-2)
  localparam int TGT_W = 10;
  typedef logic signed [TGT_W-1:0] tgt_t;
  typedef tgt_t [7:0] tgt_vec_t;

  typedef logic [RING_W-1:0] ring_t;

  // Window buffer entry of a read, with the entry's allocation parity so
  // that a response to an earlier owner of the entry is recognized
  typedef struct packed {
    logic  gen;
    ring_t entry;
  } ring_ref_t;

  // Job context as the slot sequencer sees it
  typedef struct packed {
    logic              live;        // held and not cancelled
    logic [WORD_W-1:0] first_word;  // word of the segment start
    logic [WIN_W-1:0]  windows;
    logic              has_pre;
    logic              has_post;
    ring_t             base;
    logic [WIN_W-1:0]  alloc;
  } slot_ctx_t;

  // Recursion start for the first step of a run
  typedef enum logic [1:0] {
    INIT_HOLD = 2'd0,
    INIT_ZERO = 2'd1,
    INIT_ACQ  = 2'd2
  } init_e;

  function automatic ring_t ring_inc(input ring_t r);
    return (r == ring_t'(RING - 1)) ? '0 : r + 1'b1;
  endfunction

  // Segment geometry
  function automatic logic [WORD_W-1:0] seg_first_word(input logic [SEG_W-1:0] seg);
    logic [WORD_W-1:0] s;
    s = WORD_W'(seg);
    if (seg < SEG_W'(SHORT_SEGS)) begin
      return (s << 4) + (s << 1);
    end
    return WORD_W'(SHORT_SEGS * SEG_SHORT / WORD_POS) + ((s - WORD_W'(SHORT_SEGS)) << 4) +
        ((s - WORD_W'(SHORT_SEGS)) << 1) + (s - WORD_W'(SHORT_SEGS));
  endfunction

  function automatic logic [WIN_W-1:0] seg_windows(input logic [SEG_W-1:0] seg);
    return (seg < SEG_W'(SHORT_SEGS)) ? WIN_W'(SEG_SHORT / WORD_POS) : WIN_W'(SEG_LONG / WORD_POS);
  endfunction

  // ==========================================================================
  // Extrinsic scales
  // ==========================================================================

  localparam int SCALE_ONE = 8;  // factor 8/8
  localparam int SCALE_SHIFT = 3;
  localparam int SCALE_ROUND = 1 << (SCALE_SHIFT - 1);
  localparam int LA_PROD_W = LE_LDPC_W + SCALE_W;
  localparam int EXT_W = 10;  // clamped APP - La
  localparam int EXT_CLAMP = 511;
  localparam int EXT_PROD_W = EXT_W + SCALE_W;

  typedef logic [SCALE_W-1:0] scale_t;

  // Register field to factor
  function automatic scale_t scale_factor(input logic [SCALE_W-1:0] field);
    if ((field == '0) || (field > SCALE_W'(SCALE_ONE))) begin
      return scale_t'(SCALE_ONE);
    end
    return field;
  endfunction

  // k * x by shifts and adds, k at most 8
  function automatic logic signed [LA_PROD_W-1:0] la_product(input logic signed [LE_LDPC_W-1:0] x,
                                                             input scale_t k);
    logic signed [LA_PROD_W-1:0] wide;
    logic signed [LA_PROD_W-1:0] sum;
    wide = LA_PROD_W'(x);
    sum  = '0;
    for (int b = 0; b < SCALE_W; b++) begin
      if (k[b]) begin
        sum = sum + (wide <<< b);
      end
    end
    return sum;
  endfunction

  // Scaled a priori value (k * La + 4) >>> 3
  function automatic logic signed [LE_LDPC_W-1:0] la_scaled(input logic signed [LE_LDPC_W-1:0] la,
                                                            input scale_t k);
    logic signed [LA_PROD_W-1:0] sum;
    sum = la_product(la, k) + LA_PROD_W'(SCALE_ROUND);
    return LE_LDPC_W'(sum >>> SCALE_SHIFT);
  endfunction

  // k * x + 4 by shifts and adds
  function automatic logic signed [EXT_PROD_W-1:0] ext_product(input logic signed [EXT_W-1:0] x,
                                                               input scale_t k);
    logic signed [EXT_PROD_W-1:0] wide;
    logic signed [EXT_PROD_W-1:0] sum;
    wide = EXT_PROD_W'(x);
    sum  = EXT_PROD_W'(SCALE_ROUND);
    for (int b = 0; b < SCALE_W; b++) begin
      if (k[b]) begin
        sum = sum + (wide <<< b);
      end
    end
    return sum;
  endfunction

endpackage
