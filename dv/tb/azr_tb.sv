// ============================================================================
// azr_tb.sv : top-level self-checking testbench
// ============================================================================

module azr_tb;

  import azr_pkg::*;
  import azr_tb_dpi_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] REG_ERROR = 12'h010;
  localparam logic [11:0] REG_FIR0 = 12'h020;
  localparam logic [11:0] REG_TARGET = 12'h030;
  localparam logic [11:0] REG_NP0 = 12'h040;
  localparam logic [11:0] REG_LDPC = 12'h060;
  localparam logic [11:0] REG_BUDGET = 12'h064;
  localparam logic [11:0] REG_CNT_IN = 12'h080;
  localparam logic [11:0] REG_CNT_OUT = 12'h084;
  localparam logic [11:0] REG_CNT_CLEAN = 12'h088;
  localparam logic [11:0] REG_CNT_CORRECTED = 12'h08C;
  localparam logic [11:0] REG_CNT_FAILED = 12'h090;
  localparam logic [11:0] REG_CNT_TRUNCATED = 12'h094;
  localparam logic [11:0] REG_CNT_OVERRUN = 12'h098;
  localparam logic [11:0] REG_CNT_LOST = 12'h09C;
  localparam logic [11:0] REG_ID = 12'h0FC;
  localparam logic [11:0] REG_UNMAPPED = 12'h0F0;
  localparam logic [11:0] REG_FIR1 = 12'h024;
  localparam logic [11:0] REG_FIR2 = 12'h028;
  localparam logic [11:0] REG_ERASURE = 12'h068;
  localparam logic [11:0] REG_ADAPT = 12'h06C;
  localparam logic [11:0] REG_SCALE = 12'h070;

  // Register map: reset value, writable bits and configuration lock
  localparam int MAPPED = 31;
  localparam logic [11:0] MAP_ADDR[MAPPED] = '{
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h020, 12'h024, 12'h028,
      12'h030, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058,
      12'h05C, 12'h060, 12'h064, 12'h068, 12'h06C, 12'h070, 12'h080, 12'h084,
      12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C, 12'h0FC
  };
  localparam logic [31:0] MAP_MASK[MAPPED] = '{
      32'h0000_0007, 32'h0, 32'h0, 32'h0000_001F, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
      32'h0000_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
      32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
      32'h0001_FFFF, 32'hFFFF_000F, 32'hFFFF_FFFF, 32'h00FF_FF0F, 32'h0000_0F0F, 32'h0, 32'h0,
      32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0
  };
  localparam logic [11:0] UNMAPPED_ADDR[10] = '{
      12'h014, 12'h01C, 12'h02C, 12'h034, 12'h03C, 12'h074, 12'h07C, 12'h0A0, 12'h0F8, 12'hFFC
  };

  localparam int DATA_BEATS = K_BITS / 128;
  localparam int LLR_BEATS = K_BITS / 16;
  localparam int SECTOR_BEATS = DATA_BEATS + 2;
  localparam int FRAME_BEATS = SECTOR_BEATS + LLR_BEATS + 1;
  localparam logic [31:0] ALL_SEGMENTS = 32'hFFFF_FFFF;
  localparam logic [31:0] ADAPT_RESET = 32'h0004_C000;
  localparam int FIELDS = 10;
  localparam int FIELD_ERASED = 7;

  localparam int FIELD_LO[FIELDS] = '{0, 12, 14, 17, 19, 23, 55, 103, 115, 116};
  localparam int FIELD_W[FIELDS] = '{12, 2, 3, 2, 4, 32, 48, 12, 1, 12};
  localparam string FIELD_NAME[FIELDS] = '{
      "SEQ",
      "OUT",
      "RSN",
      "BCH",
      "GI",
      "ITERS",
      "CORR",
      "ERASED",
      "LMSV",
      "LMSSRC"
  };

  // SEQ, ERASED, LMSV and LMSSRC follow from the input alone, so they are
  // compared first and a wrong tap state is named before the decoding it
  // spoils
  localparam int FIELD_ORDER[FIELDS] = '{0, 7, 8, 9, 1, 2, 3, 4, 5, 6};

  localparam int PRINT_LIMIT = 4;
  localparam int LATENCY_TARGET = SECTOR_CLOCKS * 3 / 2;
  localparam int PASS_TARGET = 2;
  localparam int ITER_TARGET = 16;
  localparam logic [31:0] LDPC_RESET = 32'h0000_8986;

  // Stop times and latency, constants of the specification
  localparam int SECTOR_INPUT_BEATS = SMALL_BUILD ? 9280 : 4640;
  localparam int RUN_DRAIN = SMALL_BUILD ? 1030 : 670;
  localparam int FRAME_CLOCKS = 260;
  localparam int STOP_BASE = RUN_DRAIN + 2 * FRAME_CLOCKS;
  localparam int OUTER_CLOCKS = 800;
  localparam int STOP_LAT = 24;
  localparam int STOP_REACH = 31;
  localparam int YIELD_ITERS = 2;
  // INTAKE_DELAY is INTAKE_BASE + ceil(GUARD_BEFORE / P)
  localparam int INTAKE_BASE = 7;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  // The specification gives no figure for the pipeline between the ports and
  // the scheduler's view of a marker, so this many clocks are allowed.
  localparam int PORT_DELAY = 64;

  localparam logic [11:0] DUMP_REG[6] = '{
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_CNT_IN,
      REG_CNT_OUT,
      REG_CNT_LOST
  };

  // Result sets and overrun victims at the ports
  localparam int SETS = 5;
  // Clocks from the Bth sample beat after a marker's beat, B =
  // ceil(GUARD_BEFORE / P), to the clock at which presentation is judged
  localparam int PRESENT_BASE = 6;
  // Longest segment job, after which a sector retired for the last free
  // result set gives back its sample array
  localparam int JOB_CLOCKS = 1700;
  localparam int HELD_NO = 0;
  localparam int HELD_YES = 1;
  localparam int HELD_OPEN = 2;
  localparam int STATE_NO_PASS = 1;
  localparam int STATE_CONVERGED = 2;
  localparam int STATE_NO_RUN = 3;
  localparam int STATE_RUN_CUT = 4;
  localparam int STATE_FULL_RUN = 5;
  localparam int STATES = 6;
  localparam string STATE_NAME[STATES] = '{
      "full frame",
      "no pass completed",
      "converged",
      "no run after its last pass",
      "last run cut below its cap",
      "last run unconverged at its cap"
  };

  typedef enum int {
    FRAME_NONE,
    FRAME_SCHEDULE,
    FRAME_SECTOR,
    FRAME_LLR
  } frame_e;

  // ==========================================================================
  // Ports of the block
  // ==========================================================================

  logic                clk;
  // The clock process samples reset as the model's view of it, while the
  // block resets asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  logic                rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                adc_valid;
  logic                adc_start;
  logic [ADC_BITS-1:0] adc_data;
  logic                m_axis_tvalid;
  logic                m_axis_tready;
  logic [       127:0] m_axis_tdata;
  logic                m_axis_tlast;
  logic                m_axis_tuser;
  logic                m_axis_tdest;
  logic [        11:0] paddr;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [        31:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;

  azr_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_start    (adc_start),
      .adc_data     (adc_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tdest (m_axis_tdest),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  // Case
  int             seed;
  int             llr_mode;
  int             reset_clocks;
  int             watchdog;
  longint         max_cycles;
  int             regcheck;
  bit             latency_check;
  bit             budget_check;
  int             gi_limit;
  int             cap_first;
  int             cap_later;
  bit             no_early_stop;
  bit             first_clock;
  bit             pause_request;
  bit             resume_request;
  logic   [ 31:0] shadow             [logic [11:0]];
  logic   [ 11:0] program_addr       [$];
  logic   [ 31:0] program_data       [$];

  // Progress
  bit             started;
  bit             stream_done;
  bit             reset_request;
  bit             in_reset;
  bit             reset_applied;
  bit             abort;
  bit             enabled;
  bit             apb_error_expected;
  logic   [ 31:0] apb_read_data;
  longint         cycle;
  longint         idle_clocks;
  int             errors;
  int             markers;
  int             driven_sector;

  // Scoreboard, cleared by reset
  frame_e         frame_kind;
  int             frame_beat;
  int             frame_seq;
  int             frame_errors;
  longint         frame_start_cycle;
  bit     [127:0] frame_status;
  bit     [127:0] frame_status_in;
  bit             frame_latency_due;
  int             next_seq;
  int             sector_frames;
  int             frame_written;
  bit             frame_standin;
  bit             frame_standin_wrong;
  int             standin_wrong_frames;
  int             written_sector     [int];
  bit     [127:0] replayed_status;
  int             llr_pending        [$];
  bit     [127:0] status_of          [int];
  // The model's ERASED of an overrun victim's frame, compared once the
  // victim analysis tells whether the new sector itself was the victim
  logic   [ 11:0] erased_model_of    [int];
  int             erased_unchecked;
  logic   [ 31:0] segmask_of         [int];
  int             count_out          [4];
  int             count_truncated;
  int             count_overrun;
  longint         last_sample_cycle  [int];
  longint         marker_cycle       [int];
  longint         beat_cycle         [$];
  int             marker_beat        [int];
  longint         status_cycle_of    [int];
  longint         stamp_base;
  bit             stamped_of         [int];
  longint         stop_clock_of      [int];
  longint         run0_clock_of      [int];
  longint         retire_clock_of    [int];
  longint         allow_of           [int];
  int             guard_beats_of     [int];
  int             stop_pending       [$];
  int             hard_pending       [$];
  bit             full_frame_of      [int];

  // Frames per TDEST, cleared by reset
  bit             llr_open;
  bit             llr_presented;
  int             llr_seq;
  int             llr_beat;
  int             llr_errors;
  longint         llr_start_cycle;
  int             beat_dest;
  int             llr_between;
  bit             sector_llr_due;
  bit     [127:0] data_expected      [DATA_BEATS];
  bit     [127:0] llr_expected       [int];
  bit             llr_due_of         [int];

  // Result sets and clock stamps, cleared by reset
  longint         clock_base;
  longint         present_cycle      [int];
  longint         sector_end_cycle   [int];
  longint         frames_end_cycle   [int];
  longint         retire_cycle       [int];
  logic   [ 31:0] stopclk_of         [int];
  logic   [ 31:0] run0clk_of         [int];
  int             overrun_state_of   [int];
  int             victim_marker_of   [int];

  // Totals over the run
  int             total_frames;
  int             total_llr_frames;
  int             total_resets;
  int             total_outcome      [4];
  int             total_reason       [8];
  longint         total_stalls;
  longint         total_beats;
  longint         worst_latency;
  int             worst_latency_seq;
  int             late_sectors;
  int             first_gi_sectors;
  int             budget_retired;
  int             budget_decodable;
  int             buffer_retired;
  longint         total_passes;
  longint         total_iters;
  int             decoded_frames;
  longint         first_marker_cycle;
  longint         last_status_cycle;
  int             cut_pass_frames;
  int             cut_run_frames;
  int             no_end_pass_frames;
  int             stale_set_frames;
  int             overrun_run_frames;
  int             stop_sectors;
  int             stop_pairs;
  int             stopped_sectors;
  int             drain_checks;
  int             drain_unchecked;
  int             drain_near;
  int             drain_margin;
  longint         drain_worst;
  int             drain_worst_seq;
  longint         stop_early_margin;
  int             stop_early_checks;
  longint         stop_late_margin;
  int             stop_late_checks;
  int             latency_allow_checks;
  longint         latency_allow_margin;
  int             yielded_runs;
  int             yield_at_limit;
  int             yield_above;
  int             yield_iters        [16];
  int             hard_checks;
  bit             victim_check;
  int             victim_decided;
  int             victim_undecided;
  int             victim_unexplained;
  int             victim_new;
  int             victim_first_pass;
  int             victim_older;
  int             victim_close;
  int             victim_later;
  int             set_markers;
  int             set_retired;
  int             set_unseen;
  int             set_undecided;
  int             set_idle;
  int             array_full;
  int             array_undecided;
  int             second_gi_frames;
  int             interleaved_frames;
  int             inverted_frames;
  longint         sector_bubbles;
  int             victim_state       [STATES];
  bit             upper_active;
  longint         steady_passes;
  longint         steady_iters;
  int             steady_frames;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void fail(input string message);
    errors++;
    $error("seed %0d cycle %0d: %s", seed, cycle, message);
  endfunction

  function automatic void mismatch(input int seq, input string field, input logic [127:0] expected,
                                   input logic [127:0] got);
    int count;
    if (beat_dest != 0) count = ++llr_errors;
    else count = ++frame_errors;
    errors++;
    if (count <= PRINT_LIMIT)
      $error(
          "MISMATCH seed %0d sector %0d field %s expected %0h got %0h",
          seed,
          seq,
          field,
          expected,
          got
      );
  endfunction

  // Mismatch found after the sector's frame has passed, in decimal
  function automatic void deferred_mismatch(input int seq, input string field,
                                            input longint expected, input longint got);
    errors++;
    $error("MISMATCH seed %0d sector %0d field %s expected %0d got %0d", seed, seq, field, expected,
           got);
  endfunction

  function automatic logic [127:0] wide(input int value);
    return 128'($unsigned(value));
  endfunction

  function automatic logic [127:0] field_of(input logic [127:0] word, input int lo,
                                            input int width);
    return (word >> lo) & ((128'd1 << width) - 128'd1);
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  function automatic void scoreboard_clear();
    stop_drain(1'b1);
    frame_kind      = FRAME_NONE;
    frame_beat      = 0;
    next_seq        = 0;
    sector_frames   = 0;
    markers         = 0;
    count_truncated = 0;
    count_overrun   = 0;
    llr_pending.delete();
    status_of.delete();
    erased_model_of.delete();
    segmask_of.delete();
    written_sector.delete();
    last_sample_cycle.delete();
    marker_cycle.delete();
    beat_cycle.delete();
    marker_beat.delete();
    status_cycle_of.delete();
    stamped_of.delete();
    stop_clock_of.delete();
    run0_clock_of.delete();
    retire_clock_of.delete();
    allow_of.delete();
    guard_beats_of.delete();
    stop_pending.delete();
    hard_pending.delete();
    full_frame_of.delete();
    llr_open        = 1'b0;
    llr_presented   = 1'b0;
    llr_seq         = 0;
    llr_beat        = 0;
    llr_errors      = 0;
    llr_start_cycle = 0;
    beat_dest       = 0;
    llr_between     = 0;
    sector_llr_due  = 1'b0;
    foreach (data_expected[i]) data_expected[i] = '0;
    llr_expected.delete();
    llr_due_of.delete();
    present_cycle.delete();
    sector_end_cycle.delete();
    frames_end_cycle.delete();
    retire_cycle.delete();
    stopclk_of.delete();
    run0clk_of.delete();
    overrun_state_of.delete();
    foreach (count_out[i]) count_out[i] = 0;
  endfunction

  function automatic int outstanding();
    return azr_m_sectors() - sector_frames + llr_pending.size() +
        (frame_kind != FRAME_NONE ? 1 : 0) + (llr_open ? 1 : 0);
  endfunction

  // Expected status of the sector in replayed_status
  function automatic void replay(input int seq, input bit [127:0] status_in, input bit full_frame,
                                 input bit [127:0] schedule_in);
    if (azr_tb_replay(seq, status_in, int'(full_frame), schedule_in, replayed_status) != 0) begin
      fail($sformatf("model does not know sector %0d", seq));
      replayed_status = '0;
    end
  endfunction

  function automatic void sector_summary();
    string fields;
    fields = $sformatf(
        "OUT %0d RSN %0d BCH %0d GI %0d ITERS %08h CORR %012h",
        frame_status[13:12],
        frame_status[16:14],
        frame_status[18:17],
        frame_status[22:19],
        frame_status[54:23],
        frame_status[102:55]
    );
    $display("sector %4d %s ERASED %0d LMS %0d/%0d clock %0d %s", frame_status[11:0], fields,
             frame_status[114:103], frame_status[115], frame_status[127:116], frame_start_cycle,
             frame_errors == 0 ? "ok" : $sformatf("%0d MISMATCHES", frame_errors));
  endfunction

  // Register caps as a run sees them, a cap of 0 acting as 1
  function automatic int cap_of(input int g);
    int cap;
    cap = g == 0 ? cap_first : cap_later;
    return cap < 1 ? 1 : cap;
  endfunction

  // Global iterations a sector may get
  function automatic int gi_allowed();
    if (gi_limit < 1) return 1;
    return gi_limit > GI_MAX ? GI_MAX : gi_limit;
  endfunction

  // ==========================================================================
  // Stop times
  // ==========================================================================

  // Testbench cycle of a clock stamp of the schedule beat, NEVER for 0
  function automatic longint stamp_cycle(input logic [31:0] stamp);
    return stamp == '0 ? NEVER : stamp_base + longint'(stamp);
  endfunction

  function automatic longint allow_for(input int y);
    return allow_of.exists(y) ? allow_of[y] : longint'(shadow[REG_BUDGET][31:16]);
  endfunction

  // Beats of ceil(GUARD_BEFORE / P), and INTAKE_DELAY, as sector y saw them
  function automatic int guard_beats_for(input int y);
    if (guard_beats_of.exists(y)) return guard_beats_of[y];
    return (int'(shadow[REG_ERASURE][23:16]) + P - 1) / P;
  endfunction

  function automatic int intake_delay(input int y);
    return INTAKE_BASE + guard_beats_for(y);
  endfunction

  // L_Y once y's beats have ended. INTAKE_DELAY holds when the beats after
  // the last one follow in the next clocks. Otherwise the last word may wait
  // for the beats that carry the guard samples, so the latest L_Y is taken
  // from the beat ceil(GUARD_BEFORE / P) after the last one, NEVER when the
  // stream ends first.
  function automatic longint last_word(input int y, input bit latest);
    int last;
    int guard;

    last  = marker_beat[y] + SECTOR_INPUT_BEATS - 1;
    guard = guard_beats_for(y);
    if (!latest) return beat_cycle[last] + longint'(intake_delay(y));
    if (last + guard >= beat_cycle.size()) return NEVER;
    return beat_cycle[last+guard] + longint'(INTAKE_BASE);
  endfunction

  // Beats of sector y taken on adc_data, a truncated sector's up to the
  // next marker
  function automatic int beats_of(input int y);
    int taken;

    taken = (marker_beat.exists(y + 1) ? marker_beat[y+1] : beat_cycle.size()) - marker_beat[y];
    return taken > SECTOR_INPUT_BEATS ? SECTOR_INPUT_BEATS : taken;
  endfunction

  // First clock at which the stop time that sector y sets for a sector d
  // sequence numbers older is due, NEVER when y's beats end before it.
  // While y is received with b beats taken, L_Y - t is SECTOR_INPUT_BEATS -
  // b + INTAKE_DELAY, so t >= T(O, Y) holds once b reaches the beats needed
  // below, and after y's last beat it holds from L_Y + offset on, with the
  // earliest or the latest L_Y.
  function automatic longint stop_due(input int y, input int d, input bit latest);
    longint offset;
    longint needed;
    longint word;
    int     taken;
    int     beat;

    offset = allow_for(y) - longint'(STOP_BASE) - longint'(d) * longint'(OUTER_CLOCKS);
    needed = longint'(SECTOR_INPUT_BEATS) + longint'(intake_delay(y)) + offset;
    taken  = beats_of(y);
    if (needed <= 1) return marker_cycle[y];
    if (needed <= longint'(taken)) begin
      beat = marker_beat[y] + int'(needed) - 1;
      return beat_cycle[beat];
    end
    if (taken < SECTOR_INPUT_BEATS) return NEVER;
    word = last_word(y, latest);
    return word == NEVER ? NEVER : word + offset;
  endfunction

  // A full frame that converged in its first global iteration
  function automatic bit first_converged(input int seq);
    logic [1:0] outcome;
    logic [2:0] reason;
    logic [3:0] gi;

    if (!status_of.exists(seq)) return 1'b0;
    outcome = status_of[seq][13:12];
    reason  = status_of[seq][16:14];
    gi      = status_of[seq][22:19];
    return outcome != OUT_STATUS_ONLY && gi == 4'd1 &&
        (reason == RSN_NONE || reason == RSN_WRONG_CW);
  endfunction

  // Clocks at which sector y is a candidate while an older sector decodes:
  // surely before sure_end, and possibly up to and including may_end. A
  // sector that converged in its first global iteration stays a candidate
  // until its hand-off, which follows the retirement of every older sector.
  // A status-only or unreported sector may have been one.
  function automatic void candidate_window(input int y, output longint sure_end,
                                           output longint may_end);
    if (!stamped_of.exists(y) || !stamped_of[y]) begin
      sure_end = marker_cycle[y];
      may_end  = NEVER;
      return;
    end
    if (first_converged(y)) begin
      sure_end = NEVER;
      may_end  = NEVER;
    end else if (run0_clock_of[y] != NEVER) begin
      sure_end = run0_clock_of[y];
      may_end  = run0_clock_of[y];
    end else begin
      sure_end = retire_clock_of[y];
      may_end  = retire_clock_of[y];
    end
  endfunction

  // STOPCLK, or RETCLK of a sector not stopped, against S_O(t) of every
  // younger sector. The stop must follow a clock t with t >= S_O(t) by at
  // most STOP_LAT, counting every sector that may have been a candidate,
  // and come no later than STOP_LAT after the first such clock of the
  // sectors that surely were.
  function automatic void stop_check(input int o);
    longint retire;
    longint stop;
    longint due;
    longint due_latest;
    longint sure_end;
    longint may_end;
    longint sure_first;
    longint may_first;
    longint allowed_first;
    longint got;
    longint limit;
    int     d;

    retire        = retire_clock_of[o];
    stop          = stop_clock_of[o];
    sure_first    = NEVER;
    may_first     = NEVER;
    allowed_first = NEVER;
    stop_sectors++;
    for (int y = o + 1; marker_cycle.exists(y) && marker_cycle[y] < retire; y++) begin
      d   = y - o > STOP_REACH ? STOP_REACH : y - o;
      due        = stop_due(y, d, 1'b0);
      due_latest = stop_due(y, d, 1'b1);
      candidate_window(y, sure_end, may_end);
      stop_pairs++;
      if (due_latest < sure_end && due_latest < retire && due_latest < sure_first)
        sure_first = due_latest;
      if (due <= may_end && due < may_first) may_first = due;
      if (stop != NEVER && due <= stop && may_end >= stop - longint'(STOP_LAT) &&
          due < allowed_first)
        allowed_first = due;
    end

    if (stop != NEVER) begin
      stopped_sectors++;
      if (allowed_first == NEVER)
        deferred_mismatch(o, "STOPCLK, the earliest clock a stop time was due",
                          may_first == NEVER ? 0 : may_first - stamp_base, stop - stamp_base);
      else begin
        if (stop_early_checks == 0 || stop - allowed_first < stop_early_margin)
          stop_early_margin = stop - allowed_first;
        stop_early_checks++;
      end
      got = stop;
    end else got = retire;

    if (sure_first != NEVER) begin
      stop_late_checks++;
      limit = sure_first + longint'(STOP_LAT);
      if (got > limit)
        deferred_mismatch(o, stop != NEVER ? "STOPCLK, STOP_LAT after the first stop time due" :
                          "RETCLK of a sector not stopped, STOP_LAT after the first stop time due",
                          limit - stamp_base, got - stamp_base);
      else if (stop_late_checks == 1 || limit - got < stop_late_margin)
        stop_late_margin = limit - got;
    end
  endfunction

  // A hard sector that does not converge in its first global iteration
  // gets a second one with a run. That run reaches CAP_LATER, converges or
  // yields, unless the next sector converged in its first global iteration
  // and stayed a candidate.
  function automatic void hard_check_sector(input int seq);
    logic [2:0] reason;
    int         gi;
    int         second;
    bit         converged;

    reason    = status_of[seq][16:14];
    gi        = int'(status_of[seq][22:19]);
    second    = int'(status_of[seq][30:27]);
    converged = reason == RSN_NONE || reason == RSN_WRONG_CW;
    if (status_of[seq][13:12] == OUT_STATUS_ONLY || (converged && gi == 1)) return;
    hard_checks++;
    if (gi < 2) deferred_mismatch(seq, "GI of a hard sector", 2, longint'(gi));
    else if (gi == 2 && segmask_of[seq] != ALL_SEGMENTS)
      deferred_mismatch(seq, "SEGMASK of a hard sector's second pass", longint'(ALL_SEGMENTS),
                        longint'(segmask_of[seq]));
    else if (gi == 2 && second == 0)
      deferred_mismatch(seq, "ITERS of a hard sector's second run, at least", 1, 0);
    if (!first_converged(seq + 1) && gi >= 2 && second != cap_of(1) && !(converged && gi == 2) &&
        !(gi > 2 && second >= YIELD_ITERS))
      deferred_mismatch(seq, "ITERS of a hard sector's second run, the next sector not a candidate",
                        longint'(cap_of(1)), longint'(second));
  endfunction

  // Each sector's check waits for the frames of the younger sectors whose
  // candidacy it depends on, or for the end of the run or a reset
  function automatic bit younger_reported(input int o, input int reach);
    for (int y = o + 1; y <= o + reach; y++) if (!stamped_of.exists(y)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void stop_drain(input bit all);
    int keep[$];

    foreach (stop_pending[i]) begin
      if (all || younger_reported(stop_pending[i], STOP_REACH)) stop_check(stop_pending[i]);
      else keep.push_back(stop_pending[i]);
    end
    stop_pending = keep;
    keep.delete();
    foreach (hard_pending[i]) begin
      if (all || younger_reported(hard_pending[i], 1)) hard_check_sector(hard_pending[i]);
      else keep.push_back(hard_pending[i]);
    end
    hard_pending = keep;
  endfunction

  // First run of a stopped sector, the only run whose end the ports show.
  // The specification promises RUN_DRAIN only with TREADY always high.
  function automatic void run_drain_check(input int seq);
    longint drain;

    drain = run0_clock_of[seq] - stop_clock_of[seq];
    $display("drain     %0d STOPCLK %0d RUN0CLK %0d, %0d clocks against RUN_DRAIN %0d", seq,
             stop_clock_of[seq] - stamp_base, run0_clock_of[seq] - stamp_base, drain, RUN_DRAIN);
    if (drain > longint'(RUN_DRAIN) - longint'(drain_margin)) drain_near++;
    if (drain_worst_seq < 0 || drain > drain_worst) begin
      drain_worst     = drain;
      drain_worst_seq = seq;
    end
    if (!upper_active) begin
      drain_unchecked++;
      return;
    end
    drain_checks++;
    if (drain > longint'(RUN_DRAIN))
      deferred_mismatch(seq, "RUN0CLK of a first run stopped, RUN_DRAIN after STOPCLK",
                        stop_clock_of[seq] + longint'(RUN_DRAIN) - stamp_base,
                        run0_clock_of[seq] - stamp_base);
  endfunction

  // Clock stamps of a sector frame, checked for what the status beat
  // implies, then queued for the stop-time check
  function automatic void stop_record(input int seq, input azr_reason_e reason,
                                      input logic [3:0] first_iters,
                                      input logic [127:32] schedule, input bit full_frame);
    longint marker;
    longint status_at;
    int     sector;
    int     hard;
    int     period;
    bit     stopped_rsn;

    allow_of[seq]       = longint'(shadow[REG_BUDGET][31:16]);
    guard_beats_of[seq] = (int'(shadow[REG_ERASURE][23:16]) + P - 1) / P;
    stamped_of[seq] = 1'b0;
    sector          = written_sector.exists(seq) ? written_sector[seq] : -1;
    hard   = sector - int'(azr_tb_case_get("hard_sector"));
    period = int'(azr_tb_case_get("repeat_period"));
    if (period > 0 && hard >= 0) hard = hard % period;
    if (azr_tb_case_get("hard_check") != 0.0 && sector >= 0 &&
        azr_tb_case_get("hard_sector") >= 0.0 && hard >= 0 &&
        hard < int'(azr_tb_case_get("hard_count")))
      hard_pending.push_back(seq);
    if (full_frame) begin
      stop_clock_of[seq]   = stamp_cycle(schedule[63:32]);
      run0_clock_of[seq]   = stamp_cycle(schedule[95:64]);
      retire_clock_of[seq] = stamp_cycle(schedule[127:96]);
      marker               = marker_cycle.exists(seq) ? marker_cycle[seq] : 0;
      status_at            = status_cycle_of.exists(seq) ? status_cycle_of[seq] : cycle;
      stopped_rsn          = reason == RSN_LATENCY;
      if (retire_clock_of[seq] == NEVER)
        mismatch(seq, "RETCLK of a full frame", 128'(1), '0);
      else if (retire_clock_of[seq] <= marker || retire_clock_of[seq] >= status_at)
        deferred_mismatch(seq, "RETCLK between the marker and the status beat",
                          status_at - stamp_base, longint'(schedule[127:96]));
      else stamped_of[seq] = 1'b1;
      if ((run0_clock_of[seq] == NEVER) != (first_iters == 4'd0))
        mismatch(seq, "RUN0CLK against ITERS of the first run", 128'(first_iters),
                 128'(schedule[95:64]));
      else if (run0_clock_of[seq] != NEVER &&
               (run0_clock_of[seq] <= marker || run0_clock_of[seq] >= status_at))
        deferred_mismatch(seq, "RUN0CLK between the marker and the status beat",
                          status_at - stamp_base, longint'(schedule[95:64]));
      if (stopped_rsn && stop_clock_of[seq] == NEVER)
        mismatch(seq, "STOPCLK of a sector retired with RSN 3", 128'(1), '0);
      if (stop_clock_of[seq] != NEVER) begin
        // A stopped holder that a marker's sample-array rule takes before
        // its run ends leaves with RSN 4 and keeps its STOPCLK.
        if (!stopped_rsn && reason != RSN_NONE && reason != RSN_WRONG_CW && reason != RSN_BUF_FULL)
          mismatch(seq, "RSN of a stopped sector", wide(int'(RSN_LATENCY)), 128'(reason));
        if (stop_clock_of[seq] <= marker || stop_clock_of[seq] > retire_clock_of[seq])
          deferred_mismatch(seq, "STOPCLK between the marker and RETCLK",
                            longint'(schedule[127:96]), longint'(schedule[63:32]));
      end
      if (stop_clock_of[seq] != NEVER && run0_clock_of[seq] != NEVER &&
          run0_clock_of[seq] > stop_clock_of[seq])
        run_drain_check(seq);
      if (stamped_of[seq]) stop_pending.push_back(seq);
    end
    stop_drain(1'b0);
  endfunction

  // Stop-time and latency figures of the run
  function automatic void stop_summary();
    $display(
        "summary: stop times checked on %0d sectors against %0d younger sectors, %0d stopped, least margin %0d clocks after the earliest allowed STOPCLK, %0d bounded from above with a least margin of %0d clocks, INTAKE_DELAY %0d + ceil(GUARD_BEFORE / P)",
        stop_sectors, stop_pairs, stopped_sectors, stop_early_checks > 0 ? stop_early_margin : 0,
        stop_late_checks, stop_late_checks > 0 ? stop_late_margin : 0, INTAKE_BASE);
    if (drain_worst_seq < 0)
      $display("summary: RUN_DRAIN not checked, no first run ended after its stop");
    else
      $display(
          "summary: RUN_DRAIN %0d checked on %0d first runs ended after their stop, %0d unchecked with TREADY low at times, worst %0d clocks (sector %0d), %0d above RUN_DRAIN - %0d",
          RUN_DRAIN, drain_checks, drain_unchecked, drain_worst, drain_worst_seq, drain_near,
          drain_margin);
    if (!upper_active)
      $display("summary: latency against LATENCY_ALLOW not checked, TREADY is not always high");
    else
      $display(
          "summary: latency against LATENCY_ALLOW from L_Y checked on %0d sectors, least margin %0d clocks",
          latency_allow_checks, latency_allow_checks > 0 ? latency_allow_margin : 0);
    $display(
        "summary: %0d yielded later runs, %0d at YIELD_ITERS and %0d above, %0d hard sectors checked",
        yielded_runs, yield_at_limit, yield_above, hard_checks);
    if (yielded_runs > 0) begin
      string counts;
      counts = "";
      foreach (yield_iters[i])
      if (yield_iters[i] > 0) counts = {counts, $sformatf(" %0d at %0d", yield_iters[i], i)};
      $display("summary: yielded runs by ITERS:%s", counts);
    end
  endfunction

  // ==========================================================================
  // Result sets and overrun victims
  // ==========================================================================

  // Specification clock of a testbench cycle
  function automatic longint port_clock(input longint at);
    return at - clock_base;
  endfunction

  // Mismatch of a clock, printed in decimal
  function automatic void clock_mismatch(input int seq, input string field, input longint expected,
                                         input longint got);
    errors++;
    $error("MISMATCH seed %0d sector %0d field %s expected clock %0d got clock %0d", seed, seq, field,
           expected, got);
  endfunction

  // Mismatch of a marker's outcome
  function automatic void rule_mismatch(input int seq, input string field,
                                        input logic [127:0] expected, input logic [127:0] got);
    errors++;
    $error("MISMATCH seed %0d sector %0d field %s expected %0h got %0h", seed, seq, field, expected,
           got);
  endfunction

  // Clock m + PRESENT_LAG of marker n, at which presentation is judged,
  // or the end of time when the stream stopped before it
  function automatic longint present_judged(input int n);
    int guard;
    int beat;

    guard = int'(shadow[REG_ERASURE][23:16]);
    beat  = marker_beat[n] + (guard + P - 1) / P;
    if (beat < beat_cycle.size()) return beat_cycle[beat] + longint'(PRESENT_BASE);
    return 64'h0FFF_FFFF_FFFF_FFFF;
  endfunction

  function automatic bit truncated_of(input int seq);
    logic [127:0] status;

    if (!status_of.exists(seq) || full_frame_of[seq]) return 1'b0;
    status = status_of[seq];
    return status[16:14] == RSN_TRUNCATED;
  endfunction

  // A victim loses its set at the marker that chose it, and its status-only
  // frame follows that choice, so the frame neither frees the set nor
  // counts as presented before it
  function automatic bit overrun_of(input int seq);
    logic [127:0] status;

    if (!status_of.exists(seq) || full_frame_of[seq]) return 1'b0;
    status = status_of[seq];
    return status[16:14] == RSN_OVERRUN;
  endfunction

  function automatic bit presented_by(input int seq, input longint judged);
    return present_cycle.exists(seq) && present_cycle[seq] <= judged && !overrun_of(seq);
  endfunction

  // State of an overrun victim
  function automatic int overrun_state(input logic [127:0] status);
    int gi;
    int iters;

    gi = int'(status[22:19]);
    if (gi == 0) return STATE_NO_PASS;
    if (azr_m_replay_converged() != 0) return STATE_CONVERGED;
    if (gi > GI_MAX) return STATE_FULL_RUN;
    iters = int'(status[23+4*(gi-1)+:4]);
    if (iters == 0) return STATE_NO_RUN;
    return iters < cap_of(gi - 1) ? STATE_RUN_CUT : STATE_FULL_RUN;
  endfunction

  // Clock stamps of the schedule beat. RETCLK is never 0 and comes after
  // the sector's last sample beat and before its status beat was presented.
  function automatic void schedule_stamps(input int seq, input logic [127:0] status,
                                          input logic [127:0] schedule);
    longint retired;

    stopclk_of[seq]   = schedule[63:32];
    run0clk_of[seq]   = schedule[95:64];
    retired           = clock_base + longint'(schedule[127:96]);
    retire_cycle[seq] = retired;
    if (schedule[127:96] == 32'd0) mismatch(seq, "RETCLK", 128'(1), '0);
    if (last_sample_cycle.exists(seq) && retired <= last_sample_cycle[seq])
      clock_mismatch(seq, "RETCLK not after the sector's last sample beat",
                     port_clock(last_sample_cycle[seq]) + 1, port_clock(retired));
    if (present_cycle.exists(seq) && retired >= present_cycle[seq])
      clock_mismatch(seq, "RETCLK not before the status beat was presented",
                     port_clock(present_cycle[seq]) - 1, port_clock(retired));
  endfunction

  // Frame of an overrun victim
  function automatic void victim_frame(input int n, input int victim);
    logic [127:0] status;
    string        at;

    if (!status_of.exists(victim)) return;
    status = status_of[victim];
    at     = $sformatf("the overrun victim at the marker of sector %0d", n);
    if (full_frame_of[victim])
      rule_mismatch(victim, {"frame length of ", at}, wide(1), wide(SECTOR_BEATS));
    if (status[13:12] != OUT_STATUS_ONLY)
      rule_mismatch(victim, {"OUT of ", at}, wide(int'(OUT_STATUS_ONLY)), 128'(status[13:12]));
    if (status[16:14] != RSN_OVERRUN)
      rule_mismatch(victim, {"RSN of ", at}, wide(int'(RSN_OVERRUN)), 128'(status[16:14]));
    if (status[18:17] != 2'd0) rule_mismatch(victim, {"BCH of ", at}, '0, 128'(status[18:17]));
    if (status[102:55] !== 48'hFFFF_FFFF_FFFF)
      rule_mismatch(victim, {"CORR of ", at}, 128'(48'hFFFF_FFFF_FFFF), 128'(status[102:55]));
    if (victim == n && status[54:19] != '0)
      rule_mismatch(victim, {"GI and ITERS of a new sector as ", at}, '0, 128'(status[54:19]));
    if (erased_model_of.exists(victim)) begin
      if (status[114:103] != ((victim == n) ? 12'd0 : erased_model_of[victim]))
        rule_mismatch(victim, {"ERASED of ", at}, (victim == n) ? '0 : 128'(erased_model_of[victim]),
                      128'(status[114:103]));
      erased_model_of.delete(victim);
    end
  endfunction

  // Marker n overran an older sector whose last run ended unconverged below
  // the limit, so that sector was in a later global iteration, and sector
  // n's own first pass ran to its end
  function automatic bit later_victim(input int n, input int victim);
    logic [3:0] gi;

    if (!overrun_state_of.exists(victim) || !status_of.exists(n) || !full_frame_of[n]) return 1'b0;
    if (overrun_state_of[victim] != STATE_RUN_CUT && overrun_state_of[victim] != STATE_FULL_RUN)
      return 1'b0;
    if (int'(status_of[victim][22:19]) >= gi_allowed()) return 1'b0;
    gi = status_of[n][22:19];
    return gi >= 4'd2 || (gi == 4'd1 && segmask_of[n] == ALL_SEGMENTS);
  endfunction

  // Marker n takes the last free result set. The oldest other sector still
  // decoding, told by its RETCLK, is retired by it with RSN 4, or RSN 0 or
  // 7 when its run converged.
  function automatic void last_set_check(input int n);
    logic   [127:0] status;
    longint         judged;
    longint         stopped;
    longint         run0;
    int             rsn;

    set_markers++;
    judged      = present_judged(n);
    for (int s = 0; s < n; s++) begin
      if (!status_of.exists(s)) begin
        set_unseen++;
        $display("result sets: marker of sector %0d took the last free set, sector %0d left no frame", n, s);
        return;
      end
      status = status_of[s];
      if (!full_frame_of[s]) begin
        if (status[16:14] == RSN_TRUNCATED) continue;
        if (victim_marker_of.exists(s)) continue;
        set_unseen++;
        $display(
            "result sets: marker of sector %0d took the last free set, sector %0d was overrun later, so its retirement there is not seen",
            n, s);
        return;
      end

      // Still decoding at the marker clock, past its first run. A sector
      // that the marker retires in its own clock was decoding up to it.
      if (!retire_cycle.exists(s) || retire_cycle[s] < judged) continue;
      stopped = stopclk_of[s] == 32'd0 ? -1 : clock_base + longint'(stopclk_of[s]);
      if (stopped >= 0 && stopped < judged) continue;
      run0 = run0clk_of[s] == 32'd0 ? -1 : clock_base + longint'(run0clk_of[s]);
      if (run0 < 0 || run0 >= judged) continue;

      rsn = int'(status[16:14]);
      // RSN 4 with STOPCLK 0, stamped with the marker clock by either rule
      if (stopped < 0 && rsn == int'(RSN_BUF_FULL)) begin
        if (retire_cycle[s] != judged)
          clock_mismatch(s, $sformatf(
                         "RETCLK of the sector retired by the marker of sector %0d, which took the last free result set",
                         n), port_clock(judged), port_clock(retire_cycle[s]));
        set_retired++;
        $display(
            "result sets: marker of sector %0d at clock %0d took the last free set and retired sector %0d at clock %0d",
            n, port_clock(judged), s, port_clock(retire_cycle[s]));
        return;
      end

      // Retired in the marker clock for a reason of its own, which it keeps
      if (stopped < 0 && retire_cycle[s] == judged &&
          (rsn == int'(RSN_NONE) || rsn == int'(RSN_WRONG_CW))) begin
        set_retired++;
        $display("result sets: marker of sector %0d took the last free set as sector %0d left with RSN %0d",
                 n, s, rsn);
        return;
      end
      if (retire_cycle[s] != judged)
        clock_mismatch(s, $sformatf(
                       "RETCLK of the oldest sector decoding at the marker of sector %0d, which took the last free result set",
                       n), port_clock(judged), port_clock(retire_cycle[s]));
      else
        mismatch(s, $sformatf("RSN of the sector retired by the marker of sector %0d", n),
                 128'(int'(RSN_BUF_FULL)), 128'(rsn));
      return;
    end
    set_idle++;
    $display("result sets: marker of sector %0d took the last free set with no other sector decoding past its first run",
             n);
  endfunction

  // Result sets over the markers since the last reset, judged once the
  // stream is done or a reset ends it. A set is taken at an accepted marker
  // and freed at the last beat of the sector's frames, and a victim gives
  // its set to the new sector. A set freed within the port allowance of a
  // marker, or held by a truncated sector, leaves the count of free sets
  // open, and a marker whose outcome turns on it is undecided.
  function automatic void result_set_checks(input longint epoch_end);
    logic   [127:0] status;
    int             holders[$];
    int             kept   [$];
    int             certain;
    int             doubtful;
    int             victim;
    int             place;
    bit             settled;
    longint         judged;
    longint         freed;

    victim_marker_of.delete();
    settled = 1'b1;
    for (int n = 0; n < markers; n++) begin
      judged = present_judged(n);
      if (judged + longint'(PORT_DELAY) >= epoch_end) begin
        settled = 1'b0;
        break;
      end

      // Sets freed by the marker
      kept.delete();
      certain  = 0;
      doubtful = 0;
      foreach (holders[i]) begin
        freed = frames_end_cycle.exists(holders[i]) && !overrun_of(holders[i]) ?
            frames_end_cycle[holders[i]] : -1;
        if (freed >= 0 && freed + longint'(PORT_DELAY) < marker_cycle[n]) continue;
        kept.push_back(holders[i]);
        if ((freed >= 0 && freed <= judged) || truncated_of(holders[i])) doubtful++;
        else certain++;
      end
      holders = kept;

      // A free set, the last one retiring the oldest sector still decoding
      if (certain + doubtful < SETS) begin
        if (certain + doubtful == SETS - 1 && doubtful == 0) last_set_check(n);
        else if (certain + doubtful == SETS - 1) begin
          set_undecided++;
          $display("result sets: marker of sector %0d, whether it took the last free set is open", n);
          if (victim_check) fail($sformatf("last free set at the marker of sector %0d undecided", n));
        end
        holders.push_back(n);
        continue;
      end
      if (certain < SETS) begin
        victim_undecided++;
        $display("result sets: marker of sector %0d, whether it found a free set is open", n);
        if (victim_check) fail($sformatf("overrun victim at the marker of sector %0d undecided", n));
        settled = 1'b0;
        break;
      end

      // Oldest holder whose status beat was not presented by the judged clock
      victim = n;
      place  = -1;
      foreach (holders[i]) begin
        if (presented_by(holders[i], judged)) continue;
        victim = holders[i];
        place  = i;
        break;
      end
      foreach (holders[i]) begin
        if (place >= 0 && i > place) break;
        if (present_cycle.exists(holders[i]) && !overrun_of(holders[i]) &&
            present_cycle[holders[i]] > judged - longint'(PORT_DELAY) &&
            present_cycle[holders[i]] <= judged + longint'(PORT_DELAY)) begin
          victim_close++;
          $display(
              "result sets: marker of sector %0d, status beat of sector %0d presented %0d clocks from the judged clock",
              n, holders[i], present_cycle[holders[i]] - judged);
        end
      end
      victim_decided++;
      victim_marker_of[victim] = n;
      if (victim == n) victim_new++;
      else victim_older++;
      if (victim != n && status_of.exists(victim)) begin
        status = status_of[victim];
        if (status[22:19] == 4'd0) victim_first_pass++;
      end
      if (overrun_state_of.exists(victim)) victim_state[overrun_state_of[victim]]++;
      $display("result sets: marker of sector %0d at clock %0d found no free set, victim %0d%s", n,
               port_clock(marker_cycle[n]), victim, victim == n ? ", the new sector" :
               (overrun_state_of.exists(victim) ? {", ", STATE_NAME[overrun_state_of[victim]]} : ""));
      victim_frame(n, victim);
      if (victim != n && later_victim(n, victim)) victim_later++;
      if (place >= 0) begin
        holders.delete(place);
        holders.push_back(n);
      end
    end

    // Every overrun is the victim of a marker
    if (settled)
      foreach (status_of[seq]) begin
        status = status_of[seq];
        if (full_frame_of[seq] || status[16:14] != RSN_OVERRUN || victim_marker_of.exists(seq)) continue;
        victim_unexplained++;
        rule_mismatch(seq, "overrun of a sector that no marker made a victim", '0, 128'(1));
      end
    // ERASED of an overrun frame that no settled marker chose is not checked
    if (erased_model_of.size() != 0) begin
      erased_unchecked += erased_model_of.size();
      $display("result sets: ERASED of %0d overrun frames not checked, no settled marker chose them",
               erased_model_of.size());
      erased_model_of.delete();
    end
    buffer_full_checks();
    sample_array_checks(epoch_end);
  endfunction

  // A sector retired for buffer full carries the clock at which a younger
  // sector's marker was taken, whichever rule retired it
  function automatic void buffer_full_checks();
    logic   [127:0] status;
    longint         judged;
    longint         nearest;
    bit             matched;

    foreach (status_of[seq]) begin
      status = status_of[seq];
      if (!full_frame_of[seq] || status[16:14] != RSN_BUF_FULL || !retire_cycle.exists(seq)) continue;
      matched = 1'b0;
      nearest = clock_base;
      for (int n = seq + 1; n < markers; n++) begin
        judged = present_judged(n);
        if (judged > retire_cycle[seq]) break;
        nearest = judged;
        if (judged == retire_cycle[seq]) matched = 1'b1;
      end
      if (!matched)
        clock_mismatch(seq, "RETCLK of a sector retired for buffer full, a younger marker's clock",
                       port_clock(nearest), port_clock(retire_cycle[seq]));
    end
  endfunction

  // Whether sector s holds a sample array in clock judged of marker n. A
  // sector holds one from its marker to its RETCLK, and a holder retired
  // in that clock still counts. A sector retired for the last free result
  // set gives its array back once its started jobs end, an overrun victim
  // at the marker that chose it, and a truncated sector before its status
  // beat.
  function automatic int array_held(input int s, input int n, input longint judged);
    logic   [127:0] status;
    longint         retired;
    int             chooser;

    if (!status_of.exists(s)) return HELD_OPEN;
    status = status_of[s];
    if (!full_frame_of[s]) begin
      if (status[16:14] == RSN_TRUNCATED)
        return status_cycle_of.exists(s) && status_cycle_of[s] < judged ? HELD_NO : HELD_OPEN;
      if (!victim_marker_of.exists(s)) return HELD_OPEN;
      chooser = victim_marker_of[s];
      if (chooser == s) return HELD_NO;
      if (n <= chooser) return HELD_OPEN;
      return present_judged(chooser) + longint'(PORT_DELAY) < judged ? HELD_NO : HELD_OPEN;
    end
    retired = retire_cycle[s];
    if (retired >= judged) return HELD_YES;
    if (status[16:14] == RSN_BUF_FULL &&
        retired + longint'(JOB_CLOCKS) + longint'(PORT_DELAY) >= judged)
      return HELD_OPEN;
    return HELD_NO;
  endfunction

  // A marker at which every sample array is surely held retires the oldest
  // holder in its own clock, so that sector's RETCLK is the marker clock
  function automatic void sample_array_checks(input longint epoch_end);
    int     holders[$];
    int     open;
    int     oldest;
    longint judged;

    for (int n = 0; n < markers; n++) begin
      judged = present_judged(n);
      if (judged + longint'(PORT_DELAY) >= epoch_end) break;
      if (victim_marker_of.exists(n) && victim_marker_of[n] == n) continue;
      holders.delete();
      open = 0;
      for (int s = 0; s < n; s++) begin
        case (array_held(s, n, judged))
          HELD_YES: holders.push_back(s);
          HELD_OPEN: open++;
          default: ;
        endcase
      end
      if (holders.size() + open < SAMPLE_ARRAYS) continue;
      if (holders.size() < SAMPLE_ARRAYS) begin
        array_undecided++;
        $display("sample arrays: marker of sector %0d, whether it found every array taken is open", n);
        continue;
      end
      array_full++;
      if (holders.size() > SAMPLE_ARRAYS) begin
        fail($sformatf("%0d sectors hold a sample array at the marker of sector %0d, sectors %0d to %0d",
                       holders.size(), n, holders[0], holders[$]));
        continue;
      end
      oldest = holders[0];
      $display(
          "sample arrays: marker of sector %0d at clock %0d found every array taken, oldest holder %0d retired at clock %0d with RSN %0d",
          n, port_clock(judged), oldest, port_clock(retire_cycle[oldest]),
          status_of[oldest][16:14]);
      if (retire_cycle[oldest] != judged)
        clock_mismatch(oldest, $sformatf(
                       "RETCLK of the oldest holder of a sample array at the marker of sector %0d, which found every array taken",
                       n), port_clock(judged), port_clock(retire_cycle[oldest]));
    end
  endfunction

  // Sequence numbers away from both ends of the stream
  function automatic bit steady_counted(input int seq);
    int skip;
    int sectors;

    skip    = int'(azr_tb_case_get("steady_skip"));
    sectors = int'(azr_tb_case_get("sectors"));
    return skip > 0 && seq >= skip && seq < sectors - skip;
  endfunction

  // Steady-state passes and iterations per sector time. The window runs
  // from the marker of the first counted sector to the marker after the
  // last one, one sector time per counted sector.
  task automatic steady_summary();
    int     skip;
    int     sectors;
    int     counted;
    longint window;

    skip    = int'(azr_tb_case_get("steady_skip"));
    sectors = int'(azr_tb_case_get("sectors"));
    if (skip <= 0) return;
    counted = sectors - 2 * skip;
    if (counted < 1 || !marker_cycle.exists(skip) || !marker_cycle.exists(sectors - skip)) begin
      fail($sformatf("steady_skip %0d leaves no window in %0d sectors", skip, sectors));
      return;
    end
    if (steady_frames != counted) begin
      fail($sformatf("%0d of the %0d counted sectors left a frame", steady_frames, counted));
      return;
    end
    window = marker_cycle[sectors-skip] - marker_cycle[skip];
    $display(
        "summary: steady state, sectors %0d to %0d over %0d clocks: %0d detector passes and %0d LDPC iterations, %.2f passes and %.2f iterations per sector time against %.2f and %0d",
        skip,
        sectors - skip - 1,
        window,
        steady_passes,
        steady_iters,
        real'(steady_passes) * real'(SECTOR_CLOCKS) / real'(window),
        real'(steady_iters) * real'(SECTOR_CLOCKS) / real'(window),
        real'(PASS_TARGET),
        ITER_TARGET
    );
  endtask

  // Scheduler rules seen in one status beat, independent of the model
  function automatic void schedule_checks(input int seq, input logic [127:0] status,
                                          input logic [31:0] segmask);
    azr_outcome_e outcome;
    azr_reason_e  reason;
    int           gi;
    int           iters;
    int           sector;
    bit           converged;
    bit           cut_pass;
    bit           any_run;
    int           full_gi;

    outcome   = azr_outcome_e'(status[13:12]);
    reason    = azr_reason_e'(status[16:14]);
    gi        = int'(status[22:19]);
    converged = reason == RSN_NONE || reason == RSN_WRONG_CW;
    sector    = written_sector.exists(seq) ? written_sector[seq] : -1;
    cut_pass  = segmask != ALL_SEGMENTS;
    any_run   = status[54:23] != '0;

    if (outcome == OUT_STATUS_ONLY) begin
      if (reason != RSN_TRUNCATED && reason != RSN_OVERRUN)
        mismatch(seq, "reason of a status-only frame", wide(int'(RSN_OVERRUN)), wide(int'(reason)));
    end else begin
      if (gi < 1 || gi > gi_allowed())
        mismatch(seq, "GI outside 1 to GI_LIMIT", wide(gi_allowed()), wide(gi));
      if (reason == RSN_LIMIT && gi != gi_allowed())
        mismatch(seq, "GI of a sector retired at the limit", wide(gi_allowed()), wide(gi));
      if (reason == RSN_CREDIT && gi >= gi_allowed())
        mismatch(seq, "GI of a sector retired for credit", wide(gi_allowed() - 1), wide(gi));
      if (reason == RSN_TRUNCATED || reason == RSN_OVERRUN)
        mismatch(seq, "reason of a full frame", wide(int'(RSN_NONE)), wide(int'(reason)));
    end

    // Only a stop time cuts a pass, jobs start in segment order and the
    // cut pass has no run
    if (cut_pass) begin
      if (reason != RSN_LATENCY && !(reason == RSN_BUF_FULL && gi >= 2))
        mismatch(seq, "SEGMASK of a sector not stopped by a stop time or the last free set",
                 wide(ALL_SEGMENTS),
                 wide(segmask));
      if ((segmask & (segmask + 32'd1)) != 32'd0)
        mismatch(seq, "SEGMASK not a run of segments from 0", '0, wide(segmask));
      if (gi >= 1 && gi <= GI_MAX && status[23+4*(gi-1)+:4] != 4'd0)
        mismatch(seq, "ITERS after a cut pass", '0, 128'(status[23+4*(gi-1)+:4]));
    end

    // Run caps. Every first run but the last is at its cap, and every later
    // run but the last is at its cap or yielded after YIELD_ITERS iterations.
    for (int g = 0; g < GI_MAX; g++) begin
      iters = int'(status[23+4*g+:4]);
      if (g >= gi && iters != 0)
        mismatch(seq, $sformatf("ITERS of global iteration %0d not done", g), '0, wide(iters));
      if (g < gi && iters > cap_of(g))
        mismatch(seq, $sformatf("ITERS of global iteration %0d above its cap", g), wide(cap_of(g)),
                 wide(iters));
      if (g < gi - 1 && iters != cap_of(g)) begin
        if (g == 0 || iters < YIELD_ITERS)
          mismatch(seq, $sformatf("ITERS of global iteration %0d before the last", g),
                   wide(cap_of(g)), wide(iters));
        else yield_count(iters);
      end
    end

    // A later run that yielded and then retired the sector for the limit or
    // for credit
    if (gi >= 2 && gi <= GI_MAX && !converged &&
        (reason == RSN_LIMIT || reason == RSN_CREDIT)) begin
      iters = int'(status[23+4*(gi-1)+:4]);
      if (iters < cap_of(gi - 1) && iters >= YIELD_ITERS) yield_count(iters);
      else if (iters < cap_of(gi - 1))
        mismatch(seq, "ITERS of a last run below its cap and below YIELD_ITERS",
                 wide(cap_of(gi - 1)), wide(iters));
    end
    if (outcome != OUT_STATUS_ONLY && !(reason == RSN_BUF_FULL && gi == 1) &&
        !(reason == RSN_LATENCY && gi == 1) && !(converged && gi == 1 && !no_early_stop) &&
        int'(status[26:23]) != cap_of(0))
      mismatch(seq, "ITERS of the first run", wide(cap_of(0)), wide(int'(status[26:23])));

    // Stop times are checked from the schedule beat's stamps
    if (reason == RSN_LATENCY) begin
      if (!marker_cycle.exists(seq + 1))
        mismatch(seq, "RSN 3 with no younger sector", '0, wide(seq + 1));
      if (cut_pass) cut_pass_frames++;
      else if (gi >= 1 && gi <= GI_MAX && status[23+4*(gi-1)+:4] != 4'd0 &&
               int'(status[23+4*(gi-1)+:4]) < cap_of(gi - 1))
        cut_run_frames++;
    end

    // No end pass: every Le_ldpc of the frames is zero, even in a result
    // set that an older sector has used
    if (outcome != OUT_STATUS_ONLY && !any_run) begin
      no_end_pass_frames++;
      if (seq >= RESULT_SETS) stale_set_frames++;
    end

    // Overrun sector whose last global iteration has an unconverged run
    // below the limit. With credit to spare it was still in that run at the
    // marker, because it would otherwise have begun its next pass.
    if (outcome == OUT_STATUS_ONLY && reason == RSN_OVERRUN && gi >= 1 && gi < gi_allowed() &&
        status[23+4*(gi-1)+:4] != 4'd0 && azr_m_replay_converged() == 0)
      overrun_run_frames++;

    // Sectors written to fail, as a wrong codeword with expect_wrong_cw 1
    if (azr_tb_case_get("expect_wrong_cw") != 0.0 && sector >= 0 && azr_tb_special(sector) != 0) begin
      if (outcome != OUT_FAILED ||
          (azr_tb_case_get("expect_wrong_cw") == 1.0 && reason != RSN_WRONG_CW))
        mismatch(seq, $sformatf("OUT and RSN of a %s sector",
                                azr_tb_special(sector) == 1 ? "coset-free" : "zero-sample"),
                 wide(int'(OUT_FAILED) + 16 * int'(RSN_WRONG_CW)),
                 wide(int'(outcome) + 16 * int'(reason)));
      if (status[102:55] !== {3{NO_POSITION}})
        mismatch(seq, "CORR of a wrong codeword", {80'h0, {3{NO_POSITION}}}, 128'(status[102:55]));
    end

    // Sectors written with inverted positions, corrected with expect_inverted 1
    if (azr_tb_case_get("expect_inverted") != 0.0 && sector >= 0 && azr_tb_inverted_count(sector) != 0)
      inverted_check(seq, sector, status[13:12], status[18:17], status[102:55]);

    // Throughput and latency, the latency taken at the frame's last beat
    if (outcome != OUT_STATUS_ONLY) begin
      decoded_frames++;
      total_passes += longint'(gi);
      for (int g = 0; g < gi && g < GI_MAX; g++) total_iters += longint'(status[23+4*g+:4]);
    end
    if (steady_counted(seq)) begin
      steady_frames++;
      if (outcome != OUT_STATUS_ONLY) begin
        steady_passes += longint'(gi);
        for (int g = 0; g < gi && g < GI_MAX; g++) steady_iters += longint'(status[23+4*g+:4]);
      end
    end
    last_status_cycle = cycle;
    frame_latency_due = outcome != OUT_STATUS_ONLY && converged && gi == 1;

    // Failed budget retirements that the full budget would have decoded
    if (outcome == OUT_FAILED && (reason == RSN_CREDIT || reason == RSN_LATENCY)) begin
      budget_retired++;
      full_gi = azr_m_full_budget(seq);
      if (full_gi > 0) begin
        budget_decodable++;
        $display(
            "budget: sector %0d retired with RSN %0d after %0d global iterations decodes in %0d",
            seq, reason, gi, full_gi);
        if (budget_check) mismatch(seq, "retired for budget but decodable", '0, wide(full_gi));
      end
    end
    if (reason == RSN_BUF_FULL) buffer_retired++;
  endfunction

  // OUT 1, BCH 2 (1 with no information position inverted) and the inverted
  // information positions in CORR, ascending, taken from the stimulus alone
  function automatic void inverted_check(input int seq, input int sector, input logic [1:0] outcome,
                                         input logic [1:0] bch, input logic [47:0] corr);
    logic [47:0] corr_expected;
    azr_bch_e    bch_expected;
    int          count;
    int          position;

    corr_expected = {3{NO_POSITION}};
    count         = 0;
    for (position = azr_tb_inverted_info(sector, 0); position >= 0;
         position = azr_tb_inverted_info(sector, count)) begin
      if (count < 3) corr_expected[16*count+:16] = 16'(position);
      count++;
    end
    bch_expected = count == 0 ? BCH_ZERO : BCH_CORRECTED;
    inverted_frames++;
    if (count > 3)
      fail($sformatf("sector %0d has %0d inverted information positions, CORR holds three", seq,
                     count));
    if (outcome != OUT_CORRECTED)
      mismatch(seq, "OUT of a sector with inverted positions", wide(int'(OUT_CORRECTED)),
               128'(outcome));
    if (bch != bch_expected)
      mismatch(seq, "BCH of a sector with inverted positions", 128'(bch_expected), 128'(bch));
    if (corr !== corr_expected)
      mismatch(seq, "CORR of a sector with inverted positions", 128'(corr_expected), 128'(corr));
  endfunction

  // Clocks from the last sample to the last beat of the sector frame, and
  // with TREADY always high, that beat against A_Y = L_Y + LATENCY_ALLOW
  function automatic void sector_latency(input int seq);
    longint latency;
    longint deadline;

    first_gi_sectors++;
    if (!last_sample_cycle.exists(seq)) begin
      fail($sformatf("no last sample recorded for sector %0d", seq));
      return;
    end
    latency = cycle - last_sample_cycle[seq];
    if (latency > worst_latency) begin
      worst_latency     = latency;
      worst_latency_seq = seq;
    end
    if (latency > longint'(LATENCY_TARGET)) begin
      late_sectors++;
      if (latency_check)
        mismatch(seq, "latency after the last sample", wide(LATENCY_TARGET), wide(int'(latency)));
    end
    if (!upper_active || !marker_beat.exists(seq) || beats_of(seq) < SECTOR_INPUT_BEATS) return;
    deadline = last_word(seq, 1'b1);
    if (deadline == NEVER) return;
    deadline += allow_for(seq);
    latency_allow_checks++;
    if (cycle > deadline) begin
      if (latency_check)
        deferred_mismatch(seq, "last beat of the sector frame, L_Y + LATENCY_ALLOW",
                          deadline - stamp_base, cycle - stamp_base);
    end else if (latency_allow_checks == 1 || deadline - cycle < latency_allow_margin)
      latency_allow_margin = deadline - cycle;
  endfunction

  function automatic void yield_count(input int iters);
    yielded_runs++;
    yield_iters[iters]++;
    if (iters == YIELD_ITERS) yield_at_limit++;
    else yield_above++;
  endfunction

  // Status beat of a sector frame. A full frame is replayed once its
  // schedule beat has given the segment mask.
  function automatic void status_beat();
    int seq;

    seq             = int'(m_axis_tdata[11:0]);
    frame_seq         = seq;
    frame_errors      = 0;
    frame_start_cycle = cycle;
    frame_status_in   = m_axis_tdata;
    if (seq != next_seq % 4096) mismatch(seq, "sequence", wide(next_seq % 4096), wide(seq));
    next_seq = seq + 1;

    status_of[seq]      = m_axis_tdata;
    frame_written       = written_sector.exists(seq) ? written_sector[seq] : -1;
    frame_standin       = 1'b0;
    frame_standin_wrong = 1'b0;

    status_cycle_of[seq] = cycle;
    full_frame_of[seq]   = !m_axis_tlast;
    if (llr_open) interleaved_frames++;
    sector_frames++;
    total_frames++;
    if (m_axis_tlast) begin
      sector_end_cycle[seq] = cycle;
      frames_end_cycle[seq] = cycle;
      sector_status(1'b0, {96'h0, ALL_SEGMENTS});
    end else begin
      frame_kind = FRAME_SCHEDULE;
      frame_beat = 0;
    end
  endfunction

  // Schedule beat, second beat of a full sector frame
  function automatic void schedule_beat();
    if (m_axis_tdest !== 1'b0) mismatch(frame_seq, "TDEST of the schedule beat", '0, 128'(m_axis_tdest));
    if (m_axis_tuser !== 1'b1) mismatch(frame_seq, "TUSER of the schedule beat", 128'(1), 128'(m_axis_tuser));
    if (m_axis_tlast !== 1'b0) mismatch(frame_seq, "TLAST at beat 1", '0, 128'(m_axis_tlast));
    sector_status(1'b1, m_axis_tdata);
    frame_kind = FRAME_SECTOR;
    frame_beat = 0;
  endfunction

  // Replay and status comparison of the frame in frame_status_in
  function automatic void sector_status(input bit full_frame, input bit [127:0] schedule);
    bit   [127:0] expected;
    // The model gives SEGMASK, the clock stamps are checked by their rules
    /* verilator lint_off UNUSEDSIGNAL */
    bit   [127:0] schedule_expected;
    /* verilator lint_on UNUSEDSIGNAL */
    bit   [127:0] llr_beat_expected;
    bit   [ 31:0] segmask;
    bit           status_only;
    int           seq;
    int           length_expected;
    int           length_got;
    logic [127:0] field_expected;
    logic [127:0] field_got;

    seq             = frame_seq;
    segmask         = schedule[31:0];
    segmask_of[seq] = segmask;
    replay(seq, frame_status_in, full_frame, schedule);
    expected = replayed_status;
    foreach (FIELD_ORDER[i]) begin
      field_expected = field_of(expected, FIELD_LO[FIELD_ORDER[i]], FIELD_W[FIELD_ORDER[i]]);
      field_got      = field_of(frame_status_in, FIELD_LO[FIELD_ORDER[i]], FIELD_W[FIELD_ORDER[i]]);
      // A new sector that is its own overrun victim has ERASED 0, which the
      // victim analysis of result_set_checks decides
      if (!full_frame && (frame_status_in[16:14] == RSN_OVERRUN) && (FIELD_ORDER[i] == FIELD_ERASED)) begin
        erased_model_of[seq] = 12'(field_expected);
        continue;
      end
      if (field_got !== field_expected)
        mismatch(seq, FIELD_NAME[FIELD_ORDER[i]], field_expected, field_got);
    end
    // SEGMASK, clock stamps, expected beats of both frames
    if (full_frame) begin
      azr_m_schedule_beat(schedule_expected);
      if (schedule[31:0] !== schedule_expected[31:0])
        mismatch(seq, "SEGMASK", 128'(schedule_expected[31:0]), 128'(schedule[31:0]));
      schedule_stamps(seq, frame_status_in, schedule);
      for (int b = 0; b < DATA_BEATS; b++) azr_m_data_beat(b, data_expected[b]);
      if (azr_m_replay_converged() != 0 && frame_status_in[22:19] == 4'd2) second_gi_frames++;
      frame_standin = (azr_m_replay_standin() != 0);
    end else if (expected[16:14] == RSN_OVERRUN) overrun_state_of[seq] = overrun_state(frame_status_in);
    sector_llr_due = full_frame && (llr_mode == 2 || (llr_mode == 1 && expected[13:12] == OUT_FAILED));
    if (sector_llr_due)
      for (int b = 0; b < LLR_BEATS; b++) begin
        azr_m_llr_beat(b, llr_beat_expected);
        llr_expected[seq*4096+b] = llr_beat_expected;
      end

    schedule_checks(seq, frame_status_in, segmask);
    stop_record(seq, azr_reason_e'(frame_status_in[16:14]), frame_status_in[26:23],
                schedule[127:32], full_frame);

    frame_status = expected;
    if (erased_model_of.exists(seq)) frame_status[114:103] = frame_status_in[114:103];
    count_out[azr_outcome_e'(expected[13:12])]++;
    total_outcome[expected[13:12]]++;
    total_reason[expected[16:14]]++;
    if (azr_reason_e'(expected[16:14]) == RSN_TRUNCATED) count_truncated++;
    if (azr_reason_e'(expected[16:14]) == RSN_OVERRUN) count_overrun++;

    status_only     = azr_outcome_e'(expected[13:12]) == OUT_STATUS_ONLY;
    length_expected = status_only ? 1 : SECTOR_BEATS;
    length_got      = frame_kind == FRAME_SCHEDULE ? SECTOR_BEATS : 1;
    if (length_got != length_expected)
      mismatch(seq, "frame length", wide(length_expected), wide(length_got));
    if (frame_kind != FRAME_SCHEDULE) sector_summary();
  endfunction

  // Header beat of an LLR frame
  function automatic void llr_header();
    int seq;

    seq             = int'(m_axis_tdata[11:0]);
    llr_seq         = seq;
    llr_errors      = 0;
    llr_start_cycle = cycle;
    llr_open        = 1'b1;
    llr_presented   = 1'b0;
    llr_beat        = 0;
    if (m_axis_tdata[127:12] !== '0) mismatch(seq, "LLR header", '0, m_axis_tdata);
    if (m_axis_tlast !== 1'b0) mismatch(seq, "TLAST on the LLR header", '0, 128'(m_axis_tlast));
    if (llr_pending.size() == 0) begin
      mismatch(seq, "LLR frame without sector", '0, wide(seq));
      return;
    end
    if (llr_pending[0] != seq) mismatch(seq, "LLR sequence", wide(llr_pending[0]), wide(seq));
    void'(llr_pending.pop_front());
  endfunction

  // LLR beat
  function automatic void llr_data_beat();
    bit [127:0] expected;
    int         key;

    if (m_axis_tuser !== 1'b0) mismatch(llr_seq, "TUSER inside LLR frame", '0, 128'(m_axis_tuser));
    key      = llr_seq * 4096 + llr_beat;
    expected = llr_expected.exists(key) ? llr_expected[key] : '0;
    if (m_axis_tdata !== expected)
      mismatch(llr_seq, $sformatf("LLR beat %0d", llr_beat), expected, m_axis_tdata);
    if (m_axis_tlast !== (llr_beat == LLR_BEATS - 1))
      mismatch(llr_seq, $sformatf("TLAST at LLR frame beat %0d", llr_beat + 1),
               128'(llr_beat == LLR_BEATS - 1), 128'(m_axis_tlast));
    llr_expected.delete(key);

    if (llr_beat == LLR_BEATS - 1 || m_axis_tlast === 1'b1) begin
      for (int b = llr_beat + 1; b < LLR_BEATS; b++) llr_expected.delete(llr_seq * 4096 + b);
      frames_end_cycle[llr_seq] = cycle;
      total_llr_frames++;
      $display("llr    %4d clock %0d %s", llr_seq, llr_start_cycle,
               llr_errors == 0 ? "ok" : $sformatf("%0d MISMATCHES", llr_errors));
      llr_open = 1'b0;
    end else llr_beat++;
  endfunction

  // Data beat of a sector frame
  function automatic void data_beat();
    bit           [127:0] written;
    azr_outcome_e         outcome;
    int                   last_beat;

    last_beat = DATA_BEATS - 1;
    if (m_axis_tuser !== 1'b0) mismatch(frame_seq, "TUSER inside frame", '0, 128'(m_axis_tuser));
    if (m_axis_tdata !== data_expected[frame_beat])
      mismatch(frame_seq, $sformatf("data beat %0d", frame_beat), data_expected[frame_beat],
               m_axis_tdata);

    // A clean or corrected sector must also give back the data written. A
    // closed form applied without passing the LDPC test may be wrong, as
    // Section 5.7 of the specification states, so such a frame is counted.
    outcome = azr_outcome_e'(frame_status[13:12]);
    if (frame_written >= 0 && (outcome == OUT_CLEAN || outcome == OUT_CORRECTED)) begin
      azr_tb_written_beat(frame_written, frame_beat, written);
      if (m_axis_tdata !== written && outcome == OUT_CORRECTED && frame_standin) begin
        if (!frame_standin_wrong) standin_wrong_frames++;
        frame_standin_wrong = 1'b1;
      end else if (m_axis_tdata !== written) begin
        mismatch(frame_seq, $sformatf("written data beat %0d", frame_beat), written, m_axis_tdata);
      end
    end
    if (m_axis_tlast !== (frame_beat == last_beat))
      mismatch(frame_seq, $sformatf("TLAST at beat %0d", frame_beat + 2), 128'(frame_beat == last_beat),
               128'(m_axis_tlast));

    if (frame_beat == last_beat || m_axis_tlast === 1'b1) begin
      sector_end_cycle[frame_seq] = cycle;
      if (frame_latency_due) sector_latency(frame_seq);
      sector_summary();
      if (sector_llr_due) begin
        llr_pending.push_back(frame_seq);
        llr_due_of[frame_seq] = 1'b1;
      end else frames_end_cycle[frame_seq] = cycle;
      frame_kind = FRAME_NONE;
    end else frame_beat++;
  endfunction

  // Beats on TVALID, taken or not
  function automatic void present_beat();
    int seq;

    seq = int'(m_axis_tdata[11:0]);
    if (m_axis_tdest === 1'b0 && frame_kind == FRAME_NONE && !present_cycle.exists(seq))
      present_cycle[seq] = cycle;
    if (m_axis_tdest === 1'b1 && !llr_open && !llr_presented) begin
      llr_presented = 1'b1;
      beat_dest     = 1;
      if (!sector_end_cycle.exists(seq) || sector_end_cycle[seq] >= cycle)
        mismatch(seq, "LLR header presented before the last beat of its sector frame",
                 wide(int'(sector_end_cycle.exists(seq) ? port_clock(sector_end_cycle[seq]) : 0)),
                 wide(int'(port_clock(cycle))));
      beat_dest = 0;
    end
  endfunction

  // Beats taken, per TDEST. A sector frame runs at full rate, so at most
  // the LLR beat already on TVALID goes between two of its beats.
  function automatic void take_beat();
    total_beats++;
    if ($isunknown(m_axis_tdest)) begin
      mismatch(next_seq, "TDEST", '0, 128'(m_axis_tdest));
      return;
    end
    if (m_axis_tdest) begin
      if (frame_kind != FRAME_NONE && ++llr_between == 2)
        mismatch(frame_seq, $sformatf("LLR beats taken after sector frame beat %0d",
                                      frame_kind == FRAME_SCHEDULE ? 0 : frame_beat + 1), wide(1),
                 wide(llr_between));
      beat_dest = 1;
      if (llr_open) llr_data_beat();
      else if (m_axis_tuser !== 1'b1)
        mismatch(llr_pending.size() > 0 ? llr_pending[0] : -1, "first LLR beat without TUSER",
                 128'(1), 128'(m_axis_tuser));
      else llr_header();
      beat_dest = 0;
    end else begin
      llr_between = 0;
      if (frame_kind == FRAME_SCHEDULE) schedule_beat();
      else if (frame_kind != FRAME_NONE) data_beat();
      else if (m_axis_tuser !== 1'b1) begin
        frame_errors = 0;
        mismatch(next_seq, "first beat without TUSER", 128'(1), 128'(m_axis_tuser));
      end else status_beat();
    end
  endfunction

  // ==========================================================================
  // Clock process: model feed, APB mirror, sink, next stimulus
  // ==========================================================================

  // Every action on a clock edge happens here in a fixed order, so the model
  // sees beats and register writes in the order the block takes them.
  // Blocking assignments keep that order visible to the functions called.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin : tick
    bit [ 5:0] flags;
    // The stream always returns eight lanes, the small build drives four
    /* verilator lint_off UNUSEDSIGNAL */
    bit [47:0] next_adc;
    /* verilator lint_on UNUSEDSIGNAL */

    if (started) begin
      cycle++;
      azr_m_clock(cycle);

      // Reset of the model
      if (!rst_n) reset_applied = 1'b1;
      if (!rst_n) begin
        if (!in_reset) begin
          result_set_checks(cycle);
          azr_m_reset(int'(SMALL_BUILD));
          scoreboard_clear();
          enabled = 1'b0;
        end
        in_reset   = 1'b1;
        clock_base = cycle;
      end else in_reset = 1'b0;
      if (!rst_n) stamp_base = cycle;

      // Samples
      if (rst_n && adc_valid) begin
        azr_m_push_beat(int'(adc_start), adc_data);
        beat_cycle.push_back(cycle);
        if (adc_start && enabled) begin
          written_sector[markers] = driven_sector;
          marker_cycle[markers] = cycle;
          marker_beat[markers] = beat_cycle.size() - 1;
          if (first_marker_cycle < 0) first_marker_cycle = cycle;
          markers++;
        end
        if (markers > 0 && !last_sample_cycle.exists(
                (markers - 1) % 4096
            ) && azr_m_sector_complete(
                markers - 1
            ) == 1)
          last_sample_cycle[(markers-1)%4096] = cycle;
      end

      // Register writes
      if (rst_n && psel && penable && pready && pwrite && !pslverr && !apb_error_expected) begin
        azr_m_apb_write(int'(paddr), int'(pwdata));
        if (paddr == REG_CTRL) enabled = pwdata[0];
      end

      // Output stream, with the clock at which each frame's first beat shows
      if (rst_n && m_axis_tvalid && !m_axis_tready) total_stalls++;
      if (rst_n && m_axis_tvalid) present_beat();
      if (rst_n && frame_kind != FRAME_NONE && m_axis_tready &&
          !(m_axis_tvalid && m_axis_tdest === 1'b0))
        sector_bubbles++;
      if (rst_n && m_axis_tvalid && m_axis_tready) begin
        take_beat();
        idle_clocks = 0;
      end else if (outstanding() > 0) idle_clocks++;
      else idle_clocks = 0;

      if (!abort && idle_clocks > longint'(watchdog)) begin
        fail($sformatf(
             "no output beat for %0d clocks with %0d frames outstanding", watchdog, outstanding()));
        abort = 1'b1;
      end
      if (!abort && cycle > max_cycles) begin
        fail($sformatf(
             "cycle limit %0d reached with %0d frames outstanding", max_cycles, outstanding()));
        abort = 1'b1;
      end

      // Next beat and sink ready
      flags = 6'($unsigned(azr_tb_clock(next_adc)));
      driven_sector = azr_tb_clock_sector();
      adc_valid     <= flags[0];
      adc_start     <= flags[1];
      adc_data      <= next_adc[ADC_BITS-1:0];
      m_axis_tready <= azr_tb_ready() != 0;
      if (flags[2]) reset_request = 1'b1;
      if (flags[3]) stream_done = 1'b1;
      if (flags[4]) pause_request = 1'b1;
      if (flags[5]) resume_request = 1'b1;

      // Every port busy in reset and in the first clock after it
      if (first_clock && !rst_n) begin
        adc_valid     <= 1'b1;
        adc_start     <= 1'b1;
        m_axis_tready <= 1'b1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // APB driver
  // ==========================================================================

  function automatic logic [31:0] reg_mask(input logic [11:0] addr);
    foreach (MAP_ADDR[i]) if (MAP_ADDR[i] == addr) return MAP_MASK[i];
    return 32'h0;
  endfunction

  function automatic bit config_reg(input logic [11:0] addr);
    return addr >= REG_FIR0 && addr <= REG_SCALE && reg_mask(addr) != 32'h0;
  endfunction

  // Each access starts on the clock edge it is called at and ends with one
  // idle clock. Back-to-back accesses without it were lost in Verilator 5.052
  // when issued from a loop.
  // PRDATA of the last access is left in apb_read_data.
  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] data,
                            input bit error_expected);
    apb_error_expected <= error_expected;
    psel               <= 1'b1;
    penable            <= 1'b0;
    pwrite             <= write;
    paddr              <= addr;
    pwdata             <= write ? data : 32'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (pready !== 1'b1) fail($sformatf("PREADY low in the access phase at %03h", addr));
    if (pslverr !== error_expected)
      fail($sformatf(
           "%s %03h: PSLVERR expected %0d got %0d",
           write ? "write" : "read",
           addr,
           error_expected,
           pslverr
           ));
    apb_read_data = prdata;
    if (write && !error_expected && shadow.exists(addr)) shadow[addr] = data & reg_mask(addr);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // Two accesses with no idle clock between them: the second setup phase
  // follows the first access phase at once. PRDATA of the second is left
  // in apb_read_data.
  task automatic apb_pair(input logic [11:0] first_addr, input bit first_write,
                          input logic [31:0] first_data, input bit first_error,
                          input logic [11:0] second_addr, input bit second_write,
                          input logic [31:0] second_data, input bit second_error);
    apb_error_expected <= first_error;
    psel               <= 1'b1;
    penable            <= 1'b0;
    pwrite             <= first_write;
    paddr              <= first_addr;
    pwdata             <= first_write ? first_data : 32'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== first_error)
      fail($sformatf("back-to-back %s %03h: PREADY %0d PSLVERR %0d, expected 1 %0d",
                     first_write ? "write" : "read", first_addr, pready, pslverr, first_error));
    if (first_write && !first_error && shadow.exists(first_addr))
      shadow[first_addr] = first_data & reg_mask(first_addr);

    apb_error_expected <= second_error;
    penable            <= 1'b0;
    pwrite             <= second_write;
    paddr              <= second_addr;
    pwdata             <= second_write ? second_data : 32'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== second_error)
      fail($sformatf("back-to-back %s %03h: PREADY %0d PSLVERR %0d, expected 1 %0d",
                     second_write ? "write" : "read", second_addr, pready, pslverr, second_error));
    apb_read_data = prdata;
    if (second_write && !second_error && shadow.exists(second_addr))
      shadow[second_addr] = second_data & reg_mask(second_addr);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // Write then read of one register, and a refused write then a good one,
  // each pair with no idle clock
  task automatic check_back_to_back(input bit enabled_now);
    logic [11:0] config_addr;
    logic [31:0] value;

    config_addr = REG_FIR1;
    value       = 32'h5A3C_0F81;
    if (!enabled_now) begin
      apb_pair(config_addr, 1'b1, value, 1'b0, config_addr, 1'b0, 32'h0, 1'b0);
      if (apb_read_data !== value)
        fail($sformatf("read at once after a write of %03h: expected %08h got %08h", config_addr,
                       value, apb_read_data));
      apb_pair(REG_ID, 1'b1, 32'h0, 1'b1, config_addr, 1'b1, 32'h0, 1'b0);
      apb_expect(config_addr, 32'h0);
      apb_expect(REG_ID, 32'h415A_5200 | 32'(SMALL_BUILD));
      apb_pair(REG_UNMAPPED, 1'b0, 32'h0, 1'b1, REG_TARGET, 1'b0, 32'h0, 1'b0);
      if (apb_read_data !== shadow[REG_TARGET])
        fail($sformatf("read of TARGET after a refused read: expected %08h got %08h",
                       shadow[REG_TARGET], apb_read_data));
    end else begin
      apb_pair(REG_IRQ_ENABLE, 1'b1, 32'h0000_0005, 1'b0, REG_IRQ_ENABLE, 1'b0, 32'h0, 1'b0);
      if (apb_read_data !== 32'h0000_0005)
        fail($sformatf("read at once after a write of IRQ_ENABLE: expected 00000005 got %08h",
                       apb_read_data));
      apb_pair(config_addr, 1'b1, ~shadow[config_addr], 1'b1, REG_IRQ_ENABLE, 1'b1,
               32'h0000_001F, 1'b0);
      apb_expect(config_addr, shadow[config_addr]);
      apb_expect(REG_IRQ_ENABLE, 32'h0000_001F);
    end
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit error_expected = 1'b0);
    apb_access(addr, 1'b1, data, error_expected);
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input bit error_expected = 1'b0);
    apb_access(addr, 1'b0, 32'h0, error_expected);
    if (apb_read_data !== expected)
      fail($sformatf("read %03h: expected %08h got %08h", addr, expected, apb_read_data));
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  function automatic logic [31:0] ctrl_word(input bit enable);
    return {29'h0, 2'(llr_mode), enable};
  endfunction

  // Reset values, read-only and unmapped addresses
  task automatic check_reset_registers();
    apb_expect(REG_CTRL, 32'h0000_0002);
    apb_expect(REG_STATUS, 32'h0000_0001);
    apb_expect(REG_IRQ_STATUS, 32'h0);
    apb_expect(REG_FIR0, 32'h0000_0040);
    apb_expect(REG_TARGET, 32'h0010_2010);
    apb_expect(REG_NP0 + 12'h1C, 32'h0040_0000);
    apb_expect(REG_LDPC, 32'h0000_8986);
    apb_expect(REG_BUDGET, SMALL_BUILD ? 32'h3660_0004 : 32'h1B30_0004);
    apb_expect(REG_CNT_IN, 32'h0);
    apb_expect(REG_ID, 32'h415A_5200 | 32'(SMALL_BUILD));
    apb_expect(REG_UNMAPPED, 32'h0, 1'b1);
    apb_write(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
    apb_write(REG_ID, 32'h0, 1'b1);
    apb_write(REG_UNMAPPED, 32'h1234_5678, 1'b1);
  endtask

  // Locked configuration while enabled
  task automatic check_locked_registers();
    apb_write(REG_FIR0, 32'h0000_0040, 1'b1);
    apb_expect(REG_FIR0, program_data[0]);
    apb_write(REG_CTRL, ctrl_word(1'b1) ^ 32'h2, 1'b1);
    apb_expect(REG_CTRL, ctrl_word(1'b1));
    apb_write(REG_CTRL, ctrl_word(1'b1));
  endtask

  // Reset values of the whole map
  function automatic void shadow_reset();
    shadow.delete();
    foreach (MAP_ADDR[i]) shadow[MAP_ADDR[i]] = 32'h0;
    shadow[REG_CTRL]   = 32'h0000_0002;
    shadow[REG_STATUS] = 32'h0000_0001;
    shadow[REG_FIR0]   = 32'h0000_0040;
    shadow[REG_TARGET] = 32'h0010_2010;
    for (int p = 0; p < 8; p++) shadow[REG_NP0+12'(4*p)] = 32'h0040_0000;
    shadow[REG_LDPC]   = 32'h0000_8986;
    shadow[REG_BUDGET] = SMALL_BUILD ? 32'h3660_0004 : 32'h1B30_0004;
    shadow[REG_ADAPT]  = ADAPT_RESET;
    shadow[REG_SCALE]  = 32'h0000_0808;
    shadow[REG_ID]     = 32'h415A_5200 | 32'(SMALL_BUILD);
  endfunction

  task automatic check_shadow();
    foreach (shadow[addr]) apb_expect(addr, shadow[addr]);
  endtask

  // Writable registers and ID only, the others move with traffic
  task automatic check_config();
    foreach (shadow[addr]) if (reg_mask(addr) != 32'h0 || addr == REG_ID) apb_expect(addr, shadow[addr]);
  endtask

  // Reset values, read-back of writable bits, read-only, W1C and unmapped
  // addresses, with every register back at its reset value afterwards
  task automatic check_register_map();
    logic [31:0] reset_value;
    logic [31:0] pattern[3] = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h0};

    shadow_reset();
    check_shadow();
    foreach (MAP_ADDR[i]) begin
      if (MAP_ADDR[i] == REG_CTRL || MAP_MASK[i] == 32'h0) continue;
      reset_value = shadow[MAP_ADDR[i]];
      foreach (pattern[j]) begin
        apb_write(MAP_ADDR[i], pattern[j]);
        apb_expect(MAP_ADDR[i], pattern[j] & MAP_MASK[i]);
      end
      apb_write(MAP_ADDR[i], reset_value);
    end
    apb_write(REG_CTRL, 32'hFFFF_FFFC);
    apb_expect(REG_CTRL, 32'h0000_0004);
    apb_write(REG_CTRL, 32'h0000_0000);
    apb_expect(REG_CTRL, 32'h0000_0000);
    apb_write(REG_CTRL, 32'h0000_0002);

    // Read-only and W1C registers keep their values
    foreach (MAP_ADDR[i]) begin
      if (MAP_MASK[i] != 32'h0) continue;
      apb_write(MAP_ADDR[i], 32'hFFFF_FFFF, MAP_ADDR[i] != REG_IRQ_STATUS &&
                MAP_ADDR[i] != REG_ERROR);
    end
    foreach (UNMAPPED_ADDR[i]) begin
      apb_expect(UNMAPPED_ADDR[i], 32'h0, 1'b1);
      apb_write(UNMAPPED_ADDR[i], 32'h1234_5678, 1'b1);
    end
    check_back_to_back(1'b0);
    check_shadow();
  endtask

  // Configuration writes while locked fail and change nothing
  task automatic check_locked_writes(input bit enabled_now);
    foreach (MAP_ADDR[i]) begin
      if (!config_reg(MAP_ADDR[i])) continue;
      apb_write(MAP_ADDR[i], ~shadow[MAP_ADDR[i]], 1'b1);
    end
    apb_write(REG_CTRL, ctrl_word(enabled_now) ^ 32'h2, 1'b1);
    apb_write(REG_CTRL, ctrl_word(!enabled_now) ^ 32'h4, 1'b1);
    apb_write(REG_CTRL, ctrl_word(enabled_now));
    apb_write(REG_IRQ_ENABLE, 32'h0000_0001);
    apb_write(REG_IRQ_ENABLE, 32'h0000_001F);
    check_back_to_back(1'b1);
    check_config();
  endtask

  // Counters against the frames seen so far
  task automatic check_counters();
    apb_expect(REG_CNT_IN, $unsigned(azr_m_sectors()));
    apb_expect(REG_CNT_OUT, $unsigned(sector_frames));
    apb_expect(REG_CNT_CLEAN, $unsigned(count_out[OUT_CLEAN]));
    apb_expect(REG_CNT_CORRECTED, $unsigned(count_out[OUT_CORRECTED]));
    apb_expect(REG_CNT_FAILED, $unsigned(count_out[OUT_FAILED]));
    apb_expect(REG_CNT_TRUNCATED, $unsigned(count_truncated));
    apb_expect(REG_CNT_OVERRUN, $unsigned(count_overrun));
  endtask

  // ENABLE cleared with a sector being received: writes stay locked while
  // the block is busy, sectors in flight complete, then STATUS.IDLE is set
  task automatic pause_markers();
    longint limit;
    bit     idle;
    bit     locked_seen;

    apb_write(REG_CTRL, ctrl_word(1'b0));
    if (outstanding() == 0) fail("pause with no sector in flight");
    limit = cycle + 8 * longint'(SECTOR_CLOCKS) + 4 * longint'(FRAME_BEATS);
    idle  = 1'b0;
    locked_seen = 1'b0;
    while (!idle && !abort) begin
      apb_access(REG_STATUS, 1'b0, 32'h0, 1'b0);
      idle = apb_read_data[0];
      if (idle && outstanding() != 0)
        fail($sformatf("STATUS.IDLE set with %0d frames outstanding", outstanding()));
      if (!idle && !locked_seen) begin
        check_locked_writes(1'b0);
        locked_seen = 1'b1;
      end
      if (cycle > limit) begin
        fail("STATUS.IDLE not set after ENABLE was cleared");
        abort = 1'b1;
      end
    end
    if (!locked_seen) fail("block idle at once after ENABLE was cleared");
    check_counters();
    apb_write(REG_ERASURE, shadow[REG_ERASURE]);
    if (azr_tb_case_get("pause_budget") >= 0.0)
      apb_write(REG_BUDGET, 32'(longint'(azr_tb_case_get("pause_budget"))));
    apb_expect(REG_STATUS, 32'h0000_0001);
  endtask

  // Interrupt enable and level against IRQ_STATUS, sources kept
  task automatic check_interrupts();
    logic [31:0] irq_status;

    apb_access(REG_IRQ_STATUS, 1'b0, 32'h0, 1'b0);
    irq_status = apb_read_data;
    if (irq_status[4] !== 1'b1) fail("IRQ_STATUS.FRAME clear after frames");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
    apb_write(REG_IRQ_ENABLE, 32'h0000_0010);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq low with FRAME set and enabled");
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFE0);
    apb_write(REG_IRQ_STATUS, 32'h0);
    apb_expect(REG_IRQ_STATUS, irq_status);
    apb_write(REG_IRQ_ENABLE, 32'h0000_001F);
  endtask

  // Releases reset on the current edge and programs the block, with an
  // access and a sample beat in the first clock after reset
  task automatic release_and_program();
    rst_n <= 1'b1;
    shadow_reset();

    // The read held in its access phase through reset completes now
    if (first_clock) begin
      @(posedge clk);
      if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'h0000_0001)
        fail($sformatf(
             "first clock after reset: PREADY %0d PSLVERR %0d STATUS %08h, expected 1 0 00000001",
             pready,
             pslverr,
             prdata
             ));
      psel    <= 1'b0;
      penable <= 1'b0;
      @(posedge clk);
    end
    if (regcheck == 1) check_reset_registers();
    if (regcheck >= 2) check_register_map();
    foreach (program_addr[i]) apb_write(program_addr[i], program_data[i]);
    foreach (program_addr[i]) apb_expect(program_addr[i], program_data[i]);
    apb_write(REG_IRQ_ENABLE, 32'h0000_001F);
    apb_write(REG_CTRL, ctrl_word(1'b1));
    if (regcheck == 1) check_locked_registers();
    if (regcheck >= 2) check_locked_writes(1'b1);
  endtask

  // Reset held for the given clocks, a STATUS read in its access phase
  // throughout when first_clock is set
  task automatic reset_and_release(input int clocks);
    rst_n <= 1'b0;
    if (first_clock) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= REG_STATUS;
      @(posedge clk);
      penable <= 1'b1;
      clocks--;
    end
    repeat (clocks) @(posedge clk);
    release_and_program();
  endtask

  task automatic final_checks();
    logic [31:0] irq_status;

    apb_expect(REG_STATUS, 32'h0000_0001);
    apb_expect(REG_CNT_IN, $unsigned(azr_m_sectors()));
    apb_expect(REG_CNT_OUT, $unsigned(sector_frames));
    apb_expect(REG_CNT_CLEAN, $unsigned(count_out[OUT_CLEAN]));
    apb_expect(REG_CNT_CORRECTED, $unsigned(count_out[OUT_CORRECTED]));
    apb_expect(REG_CNT_FAILED, $unsigned(count_out[OUT_FAILED]));
    apb_expect(REG_CNT_TRUNCATED, $unsigned(count_truncated));
    apb_expect(REG_CNT_OVERRUN, $unsigned(count_overrun));
    apb_expect(REG_CNT_LOST, 32'h0);
    apb_expect(REG_ERROR, 32'h0);

    // Interrupt sources after the run, then cleared
    apb_access(REG_IRQ_STATUS, 1'b0, 32'h0, 1'b0);
    irq_status = apb_read_data;
    if (irq_status[0] !== (count_out[OUT_FAILED] > 0))
      fail($sformatf(
           "IRQ_STATUS.FAILED %0d with %0d failed frames", irq_status[0], count_out[OUT_FAILED]));
    if (irq_status[31:5] !== '0) fail("IRQ_STATUS unlisted bits set");
    if (irq_status[1] !== 1'b0) fail("IRQ_STATUS.LOST set");
    if (irq_status[2] !== (count_overrun > 0))
      fail($sformatf("IRQ_STATUS.OVERRUN %0d with %0d overrun frames", irq_status[2], count_overrun
           ));
    if (irq_status[3] !== (count_truncated > 0))
      fail($sformatf(
           "IRQ_STATUS.TRUNCATED %0d with %0d truncated frames", irq_status[3], count_truncated));
    if (irq_status[4] !== (sector_frames > 0))
      fail($sformatf("IRQ_STATUS.FRAME %0d with %0d frames", irq_status[4], sector_frames));
    if (irq !== (irq_status[4:0] != 5'h0)) fail("irq does not follow IRQ_STATUS");
    apb_write(REG_IRQ_STATUS, 32'h0000_001F);
    apb_expect(REG_IRQ_STATUS, 32'h0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high after IRQ_STATUS was cleared");

    if (sector_frames != azr_m_sectors())
      fail($sformatf("%0d sectors accepted, %0d sector frames", azr_m_sectors(), sector_frames));
    if (llr_pending.size() != 0) fail($sformatf("%0d LLR frames missing", llr_pending.size()));
    if (markers != azr_m_sectors())
      fail($sformatf(
           "model accepted %0d markers, %0d were sent while enabled", azr_m_sectors(), markers));
  endtask

  // State seen through the registers after a hang
  task automatic register_dump();
    string line;
    line = "registers:";
    foreach (DUMP_REG[i]) begin
      apb_access(DUMP_REG[i], 1'b0, 32'h0, 1'b0);
      line = {line, $sformatf(" %03h=%08h", DUMP_REG[i], apb_read_data)};
    end
    $display("%s, model sectors %0d, sector frames %0d", line, azr_m_sectors(), sector_frames);
  endtask

  // Stimulus that a case exists for must have been reached
  function automatic void expect_at_least(input string key, input string what, input int count);
    int wanted;
    wanted = int'(azr_tb_case_get(key));
    if (count < wanted) fail($sformatf("%0d %s, the case needs at least %0d", count, what, wanted));
  endfunction

  task automatic finish_run();
    result_set_checks(cycle);
    stop_drain(1'b1);
    $display("summary: %0d sector frames, %0d LLR frames, %0d resets, %0d beats, %0d stalls",
             total_frames, total_llr_frames, total_resets, total_beats, total_stalls);
    $display("summary: OUT clean %0d corrected %0d failed %0d status-only %0d", total_outcome[0],
             total_outcome[1], total_outcome[2], total_outcome[3]);
    $display("summary: RSN %0d %0d %0d %0d %0d %0d %0d %0d", total_reason[0], total_reason[1],
             total_reason[2], total_reason[3], total_reason[4], total_reason[5], total_reason[6],
             total_reason[7]);
    if (first_gi_sectors == 0 && latency_check)
      fail("latency check enabled but no sector converged in its first global iteration");
    if (first_gi_sectors == 0)
      $display(
          "summary: first-iteration latency not measured, no sector converged in its first global iteration"
      );
    else
      $display(
          "summary: first-iteration latency worst %0d clocks (sector %0d) against %0d, %0d of %0d late",
          worst_latency,
          worst_latency_seq,
          LATENCY_TARGET,
          late_sectors,
          first_gi_sectors
      );
    $display(
        "summary: budget retirements %0d, of which the model decodes %0d with the full budget; buffer-full retirements %0d",
        budget_retired, budget_decodable, buffer_retired);
    $display(
        "summary: stop times %0d in a pass and %0d in a run, %0d frames without an end pass (%0d from a used result set)",
        cut_pass_frames, cut_run_frames, no_end_pass_frames, stale_set_frames);
    $display("summary: %0d overrun frames whose last global iteration has an unconverged run",
             overrun_run_frames);
    stop_summary();
    expect_at_least("expect_stopped", "frames with a nonzero STOPCLK", stopped_sectors);
    expect_at_least("expect_yield", "yielded later runs", yielded_runs);
    expect_at_least("expect_yield_above", "yielded later runs above YIELD_ITERS", yield_above);
    expect_at_least("expect_corrected", "corrected frames", total_outcome[OUT_CORRECTED]);
    expect_at_least("expect_cut_pass", "frames stopped in a pass", cut_pass_frames);
    expect_at_least("expect_cut_run", "frames stopped in a run", cut_run_frames);
    expect_at_least("expect_drain_near",
                    "first runs ending above RUN_DRAIN - drain_near after their stop", drain_near);
    expect_at_least("expect_buffer_full", "buffer-full frames", buffer_retired);
    expect_at_least("expect_no_end_pass", "frames without an end pass from a used result set",
                    stale_set_frames);
    expect_at_least("expect_overrun_run", "overrun frames with an unconverged last run",
                    overrun_run_frames);
    $display(
        "summary: overrun victims settled at %0d markers (%0d new sectors, %0d older holders, %0d of them with no pass completed), %0d undecided, %0d overruns no marker explains, %0d presentations within %0d clocks of the judged clock, ERASED of %0d overrun frames not checked",
        victim_decided, victim_new, victim_older, victim_first_pass, victim_undecided,
        victim_unexplained, victim_close, PORT_DELAY, erased_unchecked);
    $display(
        "summary: overrun victims left as %0d with no pass completed, %0d converged, %0d with no run after the last pass, %0d with a cut run, %0d with an unconverged run at its cap",
        victim_state[STATE_NO_PASS], victim_state[STATE_CONVERGED], victim_state[STATE_NO_RUN],
        victim_state[STATE_RUN_CUT],
        victim_state[STATE_FULL_RUN]);
    $display(
        "summary: %0d full frames whose marker overran an older sector in a later global iteration",
        victim_later);
    $display(
        "summary: %0d markers took the last free result set, %0d retired a decoding sector, %0d with none decoding, %0d not seen, %0d undecided",
        set_markers, set_retired, set_idle, set_unseen, set_undecided);
    $display("summary: %0d markers found every sample array taken, %0d undecided", array_full,
             array_undecided);
    $display(
        "summary: %0d sector frames begun inside an LLR frame, %0d clocks with TREADY high and no beat inside a sector frame, %0d sectors converged in their second global iteration",
        interleaved_frames, sector_bubbles, second_gi_frames);
    $display(
        "summary: %0d corrected frames whose data differ from the data written, each a closed form applied without passing the LDPC test",
        standin_wrong_frames);
    if (azr_tb_case_get("expect_inverted") != 0.0) begin
      $display("summary: %0d of %0d sectors with inverted positions checked", inverted_frames,
               azr_tb_inverted_sectors());
      if (azr_tb_inverted_sectors() == 0) fail("expect_inverted set but no sector has inverted positions");
      else if (inverted_frames != azr_tb_inverted_sectors())
        fail($sformatf("%0d sectors with inverted positions checked, the case inverts positions in %0d",
                       inverted_frames, azr_tb_inverted_sectors()));
    end
    expect_at_least("expect_victims", "markers with a settled overrun victim", victim_decided);
    expect_at_least("expect_new_victim", "new sectors as their own victim", victim_new);
    expect_at_least("expect_first_pass", "older victims with no pass completed", victim_first_pass);
    expect_at_least("expect_waiting", "victims older than the new sector", victim_older);
    expect_at_least("expect_converged", "converged victims", victim_state[STATE_CONVERGED]);
    expect_at_least("expect_later_victim",
                    "full frames whose marker overran an older sector in a later global iteration",
                    victim_later);
    expect_at_least("expect_run_pending", "victims with no run after their last pass",
                    victim_state[STATE_NO_RUN]);
    expect_at_least("expect_set_retired", "sectors retired by a marker taking the last free set",
                    set_retired);
    expect_at_least("expect_arrays_full", "markers that found every sample array taken",
                    array_full);
    expect_at_least("expect_second_gi", "sectors converged in their second global iteration",
                    second_gi_frames);
    expect_at_least("expect_interleaved", "sector frames begun inside an LLR frame",
                    interleaved_frames);
    if (decoded_frames > 0 && last_status_cycle > first_marker_cycle)
      $display(
          "summary: %0d detector passes and %0d LDPC iterations over %0d decoded sectors, %.2f passes and %.2f iterations per sector time",
          total_passes,
          total_iters,
          decoded_frames,
          real'(total_passes) * real'(SECTOR_CLOCKS) / real'(last_status_cycle - first_marker_cycle),
          real'(total_iters) * real'(SECTOR_CLOCKS) / real'(last_status_cycle - first_marker_cycle)
      );
    steady_summary();
    if (errors == 0) begin
      $display("PASS seed %0d cycles %0d", seed, cycle);
      $finish;
    end else $fatal(1, "FAIL seed %0d cycles %0d errors %0d", seed, cycle, errors);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  localparam int SETTINGS = 34;
  localparam string SETTING_NAME[SETTINGS] = '{
      "small",
      "seed",
      "sectors",
      "snr",
      "density",
      "jitter",
      "ta_fraction",
      "dropout_fraction",
      "np",
      "llr_units",
      "llr_mode",
      "ldpc",
      "bp",
      "valid_pct",
      "lead_beats",
      "gap_beats",
      "gap_idle",
      "tail_beats",
      "trunc_sector",
      "trunc_beat",
      "reset_sector",
      "reset_beat",
      "reset_clocks",
      "regcheck",
      "watchdog",
      "max_cycles",
      "budget",
      "hard_sector",
      "hard_count",
      "hard_snr",
      "stall_at",
      "stall_clocks",
      "latency_check",
      "budget_check"
  };

  // Every variable of the testbench starts from a known value, so a run
  // from random initial state differs only inside the block
  function automatic void testbench_clear();
    started            = 1'b0;
    stream_done        = 1'b0;
    reset_request      = 1'b0;
    pause_request      = 1'b0;
    resume_request     = 1'b0;
    in_reset           = 1'b0;
    reset_applied      = 1'b0;
    abort              = 1'b0;
    enabled            = 1'b0;
    apb_error_expected = 1'b0;
    apb_read_data      = '0;
    cycle              = 0;
    idle_clocks        = 0;
    errors             = 0;
    driven_sector      = -1;
    frame_seq          = 0;
    frame_errors       = 0;
    frame_start_cycle  = 0;
    frame_status       = '0;
    frame_status_in    = '0;
    frame_latency_due  = 1'b0;
    frame_written      = -1;
    frame_standin      = 1'b0;
    frame_standin_wrong = 1'b0;
    standin_wrong_frames = 0;
    replayed_status    = '0;
    total_frames       = 0;
    total_llr_frames   = 0;
    total_resets       = 0;
    foreach (total_outcome[i]) total_outcome[i] = 0;
    foreach (total_reason[i]) total_reason[i] = 0;
    total_stalls       = 0;
    total_beats        = 0;
    worst_latency      = 0;
    late_sectors       = 0;
    first_gi_sectors   = 0;
    budget_retired     = 0;
    budget_decodable   = 0;
    buffer_retired     = 0;
    total_passes       = 0;
    total_iters        = 0;
    decoded_frames     = 0;
    last_status_cycle  = 0;
    cut_pass_frames    = 0;
    cut_run_frames     = 0;
    no_end_pass_frames = 0;
    stale_set_frames   = 0;
    overrun_run_frames = 0;
    stamp_base         = 0;
    stop_sectors       = 0;
    stop_pairs         = 0;
    stopped_sectors    = 0;
    drain_checks       = 0;
    drain_unchecked    = 0;
    drain_near         = 0;
    drain_worst        = 0;
    drain_worst_seq    = -1;
    stop_early_margin  = 0;
    stop_early_checks  = 0;
    stop_late_margin   = 0;
    stop_late_checks   = 0;
    latency_allow_checks = 0;
    latency_allow_margin = 0;
    yielded_runs       = 0;
    yield_at_limit     = 0;
    yield_above        = 0;
    foreach (yield_iters[i]) yield_iters[i] = 0;
    hard_checks        = 0;
    victim_check       = 1'b0;
    victim_decided     = 0;
    victim_undecided   = 0;
    victim_unexplained = 0;
    erased_unchecked   = 0;
    victim_new         = 0;
    victim_first_pass  = 0;
    victim_older       = 0;
    victim_close       = 0;
    victim_later       = 0;
    set_markers        = 0;
    set_retired        = 0;
    set_unseen         = 0;
    set_undecided      = 0;
    set_idle           = 0;
    array_full         = 0;
    array_undecided    = 0;
    second_gi_frames   = 0;
    interleaved_frames = 0;
    inverted_frames    = 0;
    sector_bubbles     = 0;
    clock_base         = 0;
    victim_marker_of.delete();
    foreach (victim_state[i]) victim_state[i] = 0;
    upper_active       = 1'b0;
    steady_passes      = 0;
    steady_iters       = 0;
    steady_frames      = 0;
    program_addr.delete();
    program_data.delete();
    scoreboard_clear();
  endfunction

  initial begin : main
    string        case_file;
    string        value;
    int           planned;
    logic  [16:4] ldpc_reg;

    testbench_clear();
    rst_n         = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = 4'hF;
    pprot         = 3'h0;
    adc_valid     = 1'b0;
    adc_start     = 1'b0;
    adc_data      = '0;
    m_axis_tready = 1'b0;

    // Settings
    if ($value$plusargs("case=%s", case_file))
      if (azr_tb_case_load(case_file) != 0) $fatal(1, "FAIL case file %s", case_file);
    foreach (SETTING_NAME[i]) begin
      if ($value$plusargs({SETTING_NAME[i], "=%s"}, value))
        void'(azr_tb_case_set(SETTING_NAME[i], value));
    end
    seed               = int'(azr_tb_case_get("seed"));
    llr_mode           = int'(azr_tb_case_get("llr_mode"));
    reset_clocks       = int'(azr_tb_case_get("reset_clocks"));
    watchdog           = int'(azr_tb_case_get("watchdog"));
    regcheck           = int'(azr_tb_case_get("regcheck"));
    first_clock        = azr_tb_case_get("first_clock") != 0.0;
    latency_check      = azr_tb_case_get("latency_check") != 0.0;
    budget_check       = azr_tb_case_get("budget_check") != 0.0;
    victim_check       = azr_tb_case_get("victim_check") != 0.0;
    drain_margin       = int'(azr_tb_case_get("drain_near"));
    upper_active       = azr_tb_case_get("bp") == 0.0 && azr_tb_case_get("stall_at") < 0.0 &&
        azr_tb_case_get("stall2_at") < 0.0 && azr_tb_case_get("stall_rate") == 0.0;
    first_marker_cycle = -1;
    worst_latency_seq  = -1;
    if ((azr_tb_case_get("small") != 0.0) != SMALL_BUILD)
      $fatal(1, "FAIL case is for the %s build", SMALL_BUILD ? "large" : "small");

    planned  = azr_tb_stream_build(P);
    ldpc_reg = LDPC_RESET[16:4];
    for (int i = 0; i < azr_tb_reg_count(); i++) begin
      program_addr.push_back(12'($unsigned(azr_tb_reg_addr(i))));
      program_data.push_back($unsigned(azr_tb_reg_data(i)));
      if (program_addr[i] == REG_LDPC) ldpc_reg = program_data[i][16:4];
    end
    cap_first     = int'(ldpc_reg[7:4]);
    cap_later     = int'(ldpc_reg[11:8]);
    gi_limit      = int'(ldpc_reg[15:12]);
    no_early_stop = ldpc_reg[16];
    max_cycles    = longint'(azr_tb_case_get("max_cycles"));
    if (max_cycles == 0)
      max_cycles = longint'(planned) + 4 * longint'(SECTOR_CLOCKS) + longint'(azr_tb_case_get(
          "sectors"
      )) * longint'(FRAME_BEATS) * 4;
    $display("azr_tb: case %s seed %0d sectors %0d, %0d planned clocks, P %0d", case_file, seed,
             int'(azr_tb_case_get("sectors")), planned, P);
    azr_tb_report();

    // Power-on reset with a falling edge, so a block that starts from random
    // state is reset at once rather than at the first clock edge
    #0 rst_n = 1'b0;
    started = 1'b1;
    reset_and_release(4);
    while (!stream_done && !abort) begin
      @(negedge clk);
      if (reset_request) begin
        reset_request = 1'b0;
        total_resets++;
        @(posedge clk);
        reset_and_release(reset_clocks);
      end
      if (pause_request) begin
        pause_request = 1'b0;
        @(posedge clk);
        pause_markers();
      end
      if (resume_request) begin
        resume_request = 1'b0;
        @(posedge clk);
        apb_write(REG_CTRL, ctrl_word(1'b1));
      end
    end

    // Drain with markers off
    @(posedge clk);
    if (!abort) begin
      apb_write(REG_CTRL, ctrl_word(1'b0));
      while (outstanding() > 0 && !abort) @(posedge clk);
      repeat (32) @(posedge clk);
    end
    if (abort) register_dump();
    else begin
      if (regcheck >= 2) check_interrupts();
      final_checks();
    end
    finish_run();
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Outputs in reset, from the second clock of the first reset, because a
  // block started from random state may hold its flops until the first edge
  assert property (@(posedge clk) !rst_n && reset_applied |->
      !m_axis_tvalid && !pready && !pslverr && !irq)
  else fail("TVALID, PREADY, PSLVERR or irq high in reset");

  // No wait states
  assert property (@(posedge clk) rst_n |-> pready)
  else fail("PREADY low out of reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_axis_tvalid, pready, irq}))
  else fail("unknown value on TVALID, PREADY or irq");

  // AXI4-Stream hold
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else fail("TVALID dropped before TREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tdest}
  ))
  else fail("TDATA, TLAST, TUSER or TDEST changed before TREADY");

  // Status beats within the global iteration limit and the run caps
  function automatic bit within_caps(input logic [127:0] status);
    int gi;
    gi = int'(status[22:19]);
    if (gi > GI_MAX) return 1'b0;
    for (int g = 0; g < GI_MAX; g++)
    if (int'(status[23+4*g+:4]) > (g < gi ? cap_of(g) : 0)) return 1'b0;
    return 1'b1;
  endfunction

  // Open sector frame, so that its schedule beat is not taken for a status beat
  logic beat_taken;
  logic sector_frame_open;
  logic status_taken;

  assign beat_taken   = m_axis_tvalid && m_axis_tready;
  assign status_taken = beat_taken && m_axis_tuser && !m_axis_tdest && !sector_frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sector_frame_open <= 1'b0;
    else if (beat_taken && !m_axis_tdest) sector_frame_open <= !m_axis_tlast;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      status_taken && m_axis_tdata[13:12] != OUT_STATUS_ONLY |->
      m_axis_tdata[22:19] >= 4'd1 && int'(m_axis_tdata[22:19]) <= gi_allowed())
  else fail("status beat with GI outside 1 to GI_LIMIT");

  assert property (@(posedge clk) disable iff (!rst_n) status_taken |-> within_caps(m_axis_tdata))
  else fail("status beat with ITERS above the run caps");

  // Stimulus reached
  cover property (@(posedge clk) disable iff (!rst_n) status_taken && m_axis_tdata[22:19] > 4'd1);
  cover property (@(posedge clk) disable iff (!rst_n)
      status_taken && m_axis_tdata[16:14] == RSN_BUF_FULL);
  cover property (@(posedge clk) disable iff (!rst_n)
      status_taken && (m_axis_tdata[16:14] == RSN_CREDIT || m_axis_tdata[16:14] == RSN_LATENCY));
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast ##1 m_axis_tvalid && m_axis_tuser);
  cover property (@(posedge clk) m_axis_tvalid ##1 !rst_n);
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tuser && m_axis_tdest);
`endif

endmodule
