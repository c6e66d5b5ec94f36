// ============================================================================
// azr_sched_pkg.sv : scheduler table types and functions
// ============================================================================

package azr_sched_pkg;

  import azr_pkg::*;

  localparam int BUDGET_W = 21;  // signed clocks to a deadline
  localparam int DISTANCE_W = 5;  // sectors from an older one to a candidate
  localparam int RUN_SLOTS = 2;  // runs started and not yet reported
  localparam int DECIDE_LAT = 3;  // run done to the credit decision

  // Clocks of a full-length sector, scaled by sector_scaled
  localparam int JOB_CLOCKS = 1700;  // longest segment job, take to job_done
  localparam int OUTER_CLOCKS = 800;  // hand-off and outer decoding, unconverged
  localparam int FRAME_CLOCKS = 260;  // sector frame

  // Clocks given for a sector of SECTOR_CLOCKS, at a sector of length clocks.
  // A scheduler built for short sectors keeps the proportions of its bounds.
  function automatic int sector_scaled(int clocks, int length);
    return (clocks * length) / SECTOR_CLOCKS;
  endfunction

  typedef enum logic [2:0] {
    SECT_FREE,
    SECT_PASS,
    SECT_WAIT_RUN,
    SECT_RUN,
    SECT_DECIDE,
    SECT_RETIRED,
    SECT_OUTPUT
  } sect_state_e;

  typedef struct packed {
    sect_state_e                   state;
    logic [SEQ_W-1:0]              seq;
    logic                          has_smp;
    logic [SMP_SEL_W-1:0]          smp;
    logic [SEG_W:0]                jobs_issued;   // offered to the detector
    logic [SEG_W:0]                jobs_started;
    logic [SEG_W:0]                jobs_done;
    logic [SEGMENTS-1:0]           seg_done;      // segments of the current pass done
    logic [SEGMENTS-1:0]           seg_mask;      // reported mask of the last pass
    logic                          ran;           // an end pass has been written
    logic [3:0]                    gi;            // detector passes completed or cut
    logic [GI_MAX-1:0][ITER_W-1:0] iters;
    logic [11:0]                   erased;
    logic                          lms_valid;
    logic [SEQ_W-1:0]              lms_source;
    logic                          truncated;
    logic                          buf_full;
    logic                          overflow;      // retired by a marker taking the last set
    logic                          stopped;
    logic                          behind;        // run taken behind another run
    logic                          converged;
    logic                          presented;     // status beat on the stream
    azr_reason_e                   reason;
    azr_stamps_t                   stamps;
  } sect_t;

  // Status of a table entry with the fields that the scheduler knows
  // Only the reported fields of the entry are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic azr_status_t entry_status(sect_t entry, azr_reason_e reason);
    azr_status_t status;
    status              = '0;
    status.seq          = entry.seq;
    status.reason       = reason;
    status.global_iters = entry.gi;
    status.ldpc_iters   = entry.iters;
    status.erased       = entry.erased;
    status.lms_valid    = entry.lms_valid;
    status.lms_source   = entry.lms_source;
    for (int k = 0; k < 3; k++) begin
      status.corr_pos[k] = NO_POSITION;
    end
    return status;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Selection over the tag range
  // ==========================================================================

  // Units widen their masks and age order to the whole tag range and cut the
  // result back to their own table size.
  localparam int SEL_SETS = 1 << SET_SEL_W;

  typedef logic [SEL_SETS-1:0] sel_mask_t;
  typedef sel_mask_t [SEL_SETS-1:0] sel_age_t;

  // Oldest entry of a mask, one-hot. age[i][j] is set when i is older than j.
  function automatic sel_mask_t oldest_of(sel_mask_t mask, sel_age_t age);
    sel_mask_t result;
    for (int i = 0; i < SEL_SETS; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < SEL_SETS; j++) begin
        if (j != i && mask[j] && age[j][i]) begin
          beaten = 1'b1;
        end
      end
      result[i] = mask[i] && !beaten;
    end
    return result;
  endfunction

  function automatic sel_mask_t lowest_of(sel_mask_t mask);
    sel_mask_t result;
    result = '0;
    for (int i = SEL_SETS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        result    = '0;
        result[i] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [SET_SEL_W-1:0] index_of(sel_mask_t onehot);
    logic [SET_SEL_W-1:0] index;
    index = '0;
    for (int i = 0; i < SEL_SETS; i++) begin
      if (onehot[i]) begin
        index = index | SET_SEL_W'(i);
      end
    end
    return index;
  endfunction

  // True when sequence number a comes before b
  function automatic logic seq_before(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

endpackage
