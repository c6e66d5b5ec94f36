// ============================================================================
// azr_sched_pkg.sv : scheduler table types and selection helpers
// ============================================================================

package azr_sched_pkg;

  import azr_pkg::*;

  localparam int SETS = RESULT_SETS;
  localparam int BUDGET_W = 21;  // signed clocks to a deadline
  localparam int GUARD_LAT = 5;  // run done to guard result

  // Latency guard timeline, clocks
  localparam int LATER_PASS = SMALL_BUILD ? 6200 : 3800;  // run done to later pass end
  localparam int FIRST_TAIL = 1400;  // last word to first pass end
  localparam int JOB_CLOCKS = 1400;  // one segment job
  localparam int ROUNDS = SEGMENTS / E;  // job rounds of a whole pass

  typedef logic [SETS-1:0] set_mask_t;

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
    logic [SEG_W:0]                jobs_issued;
    logic [SEG_W:0]                jobs_done;
    logic                          ran;          // an end pass has been written
    logic [3:0]                    gi;           // detector passes completed
    logic [GI_MAX-1:0][ITER_W-1:0] iters;
    logic [ITER_W-1:0]             run_cap;      // cap of the next later run
    logic [11:0]                   erased;
    logic                          lms_valid;
    logic [SEQ_W-1:0]              lms_source;
    logic                          truncated;
    logic                          buf_full;
    logic                          converged;
    azr_reason_e                   reason;
  } sect_t;

  // Oldest entry of a mask, one-hot. older[i][j] is set when i is older than j.
  function automatic set_mask_t oldest_of(set_mask_t mask, set_mask_t [SETS-1:0] older);
    set_mask_t result;
    for (int i = 0; i < SETS; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < SETS; j++) begin
        if (j != i && mask[j] && older[j][i]) begin
          beaten = 1'b1;
        end
      end
      result[i] = mask[i] && !beaten;
    end
    return result;
  endfunction

  function automatic set_mask_t lowest_of(set_mask_t mask);
    set_mask_t result;
    result = '0;
    for (int i = SETS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        result    = '0;
        result[i] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [SET_SEL_W-1:0] index_of(set_mask_t onehot);
    logic [SET_SEL_W-1:0] index;
    index = '0;
    for (int i = 0; i < SETS; i++) begin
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
