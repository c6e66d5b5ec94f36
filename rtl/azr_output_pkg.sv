// ============================================================================
// azr_output_pkg.sv : output framer beat counts and records
// ============================================================================

package azr_output_pkg;

  import azr_pkg::*;

  // ==========================================================================
  // Beats
  // ==========================================================================

  localparam int AXIS_W = 128;
  localparam int DATA_BEATS = K_BITS / AXIS_W;
  localparam int SECTOR_BEATS = DATA_BEATS + 2;  // status, schedule, data
  localparam int LLR_PER_BEAT = AXIS_W / LLR_W;
  localparam int LLR_BEATS = K_BITS / LLR_PER_BEAT;
  localparam int BEAT_W = $clog2(LLR_BEATS + 1);

  localparam logic [BEAT_W-1:0] SECTOR_LAST = BEAT_W'(SECTOR_BEATS - 1);
  localparam logic [BEAT_W-1:0] SCHEDULE_BEAT = BEAT_W'(1);
  localparam logic [BEAT_W-1:0] DATA_FIRST = BEAT_W'(2);
  localparam logic [BEAT_W-1:0] LLR_LAST = BEAT_W'(LLR_BEATS);

  // Data words a frame can have in flight or held when it is abandoned
  localparam int RSP_DEPTH = 4;
  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef enum logic [1:0] {
    FRM_STATUS,
    FRM_SECTOR,
    FRM_LLR
  } frame_kind_e;

  typedef struct packed {
    frame_kind_e          kind;
    azr_status_t          status;
    azr_stamps_t          stamps;
    logic [SEGMENTS-1:0]  seg_mask;
    logic [SET_SEL_W-1:0] tag;
    logic                 free_at_end;
    logic                 no_ldpc;
    logic                 llr;
    logic [RSP_CNT_W-1:0] drop;
  } frame_desc_t;

  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic [SET_SEL_W-1:0] tag;
    logic                 no_ldpc;
  } llr_job_t;

  typedef struct packed {
    logic [AXIS_W-1:0]    data;
    logic                 last;
    logic                 user;
    logic                 dest;
    logic                 free;
    logic [SET_SEL_W-1:0] free_tag;
    logic                 present;
    azr_events_t          events;
  } beat_t;

endpackage
