// ============================================================================
// azr_outer_tb.sv : outer decoder testbench against the model
// ============================================================================

module azr_outer_tb;
  import azr_pkg::*;

  import "DPI-C" function int azr_outer_gen(
    input int seed,
    input int bias,
    input int check_limit,
    input int no_ldpc
  );
  import "DPI-C" function int azr_outer_strong_pair(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_directed(
    input int seed,
    input int info_errors,
    input int parity_errors,
    input int apart,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function void azr_outer_place_clear();
  import "DPI-C" function void azr_outer_place(input int position);
  import "DPI-C" function int azr_outer_placed(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_in_u(input int position);
  import "DPI-C" function void azr_outer_place_trial(input int position);
  import "DPI-C" function int azr_outer_displaced(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_shared(
    input int seed,
    input int weight,
    input int shared,
    input int linked,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_cancelled(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_marked(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_pair_first(
    input int seed,
    input int parity_errors,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_wrong_info(input int i);
  import "DPI-C" function int azr_outer_closed(input int i);
  import "DPI-C" function int azr_outer_written(input int v);
  import "DPI-C" function int azr_outer_standin();
  import "DPI-C" function int azr_outer_trial_over_closed();
  import "DPI-C" function int azr_outer_explained_over_trial();
  import "DPI-C" function int azr_outer_lone_checks();
  import "DPI-C" function int azr_outer_chained(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_chained_limit(
    input int seed,
    input int bias,
    input int check_limit
  );
  import "DPI-C" function int azr_outer_left();
  import "DPI-C" function int azr_outer_led(input int v);
  import "DPI-C" function int azr_outer_lel(input int v);
  import "DPI-C" function int azr_outer_hard(input int v);
  import "DPI-C" function int azr_outer_bch();
  import "DPI-C" function int azr_outer_pos(input int i);
  import "DPI-C" function int azr_outer_s1();
  import "DPI-C" function int azr_outer_candidates();
  import "DPI-C" function int azr_outer_unsatisfied();

  localparam int SB_WORDS = Z / WORD_POS;
  localparam int INFO_WORDS = K_BITS / WORD_POS;
  localparam int WATCHDOG = 20000;
  localparam int KINDS = 23;

  // Reset values of BCH_BIAS and CHECK_LIMIT (ADAPT, 0x0004C000)
  localparam int BIAS_RESET = 192;
  localparam int LIMIT_RESET = 4;

  // Count up to which a supported candidate passes the LDPC test
  localparam int SUPPORT_LIMIT = 24;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  azr_cfg_t                        cfg;
  logic                            syn_valid;
  azr_syndrome_t                   syn;
  logic                            handoff_valid;
  logic                            handoff_ready;
  azr_handoff_t                    handoff;
  logic                            abandon_valid;
  logic           [ SET_SEL_W-1:0] abandon_tag;
  logic                            frame_valid;
  logic                            frame_ready;
  azr_frame_req_t                  frame;
  logic                            led_rd_valid;
  logic                            led_rd_ready;
  azr_set_addr_t                   led_rd;
  logic                            led_rsp_valid;
  logic           [LED_WORD_W-1:0] led_rsp_data;
  logic                            lel_rd_valid;
  logic                            lel_rd_ready;
  azr_set_addr_t                   lel_rd;
  logic                            lel_rsp_valid;
  logic           [LEL_WORD_W-1:0] lel_rsp_data;
  logic                            dat_wr_valid;
  logic                            dat_wr_ready;
  azr_set_addr_t                   dat_wr;
  logic           [  WORD_POS-1:0] dat_wr_data;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  azr_outer u_outer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .syn_valid    (syn_valid),
      .syn          (syn),
      .handoff_valid(handoff_valid),
      .handoff_ready(handoff_ready),
      .handoff      (handoff),
      .abandon_valid(abandon_valid),
      .abandon_tag  (abandon_tag),
      .frame_valid  (frame_valid),
      .frame_ready  (frame_ready),
      .frame        (frame),
      .led_rd_valid (led_rd_valid),
      .led_rd_ready (led_rd_ready),
      .led_rd       (led_rd),
      .led_rsp_valid(led_rsp_valid),
      .led_rsp_data (led_rsp_data),
      .lel_rd_valid (lel_rd_valid),
      .lel_rd_ready (lel_rd_ready),
      .lel_rd       (lel_rd),
      .lel_rsp_valid(lel_rsp_valid),
      .lel_rsp_data (lel_rsp_data),
      .dat_wr_valid (dat_wr_valid),
      .dat_wr_ready (dat_wr_ready),
      .dat_wr       (dat_wr),
      .dat_wr_data  (dat_wr_data)
  );

  // ==========================================================================
  // Result set arrays
  // ==========================================================================

  // Responses come exactly two clocks after the request handshake
  logic signed [  LE_DET_W-1:0] led_mem       [    N_BITS];
  logic signed [ LE_LDPC_W-1:0] lel_mem       [    N_BITS];
  logic        [  WORD_POS-1:0] dat_mem       [INFO_WORDS];
  int                           dat_writes    [INFO_WORDS];
  logic        [LED_WORD_W-1:0] led_stage     [         2];
  logic        [LEL_WORD_W-1:0] lel_stage     [         2];
  logic        [           1:0] led_pipe;
  logic        [           1:0] lel_pipe;
  logic        [ SET_SEL_W-1:0] tag_now;
  int                           ready_percent;
  int                           bad_writes;
  int                           late_accesses;
  int unsigned                  random_state;

  // Seeded xorshift, the same stimulus in every simulator
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int word_base(logic [COL_W-1:0] col, logic [SB_W-1:0] sb);
    return int'(col) * Z + int'(sb) * WORD_POS;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_writes   <= 0;
      late_accesses <= 0;
      led_pipe     <= '0;
      lel_pipe     <= '0;
      led_rd_ready <= 1'b0;
      lel_rd_ready <= 1'b0;
      dat_wr_ready <= 1'b0;
      frame_ready  <= 1'b0;
    end else begin
      led_rd_ready <= (next_random() % 100) < ready_percent;
      lel_rd_ready <= (next_random() % 100) < ready_percent;
      dat_wr_ready <= (next_random() % 100) < ready_percent;
      frame_ready  <= (next_random() % 4) != 0;

      led_pipe     <= {led_pipe[0], led_rd_valid && led_rd_ready};
      lel_pipe     <= {lel_pipe[0], lel_rd_valid && lel_rd_ready};
      led_stage[1] <= led_stage[0];
      lel_stage[1] <= lel_stage[0];
      if (abandon_expect && (cycle > abandon_cycle) && (led_rd_valid || lel_rd_valid || dat_wr_valid)) begin
        late_accesses <= late_accesses + 1;
      end
      if ((led_rd_valid && led_rd_ready && (led_rd.sel != tag_now))
          || (lel_rd_valid && lel_rd_ready && (lel_rd.sel != tag_now))
          || (dat_wr_valid && dat_wr_ready && ((dat_wr.sel != tag_now) || (int'(dat_wr.col) >= INFO_COLS)))) begin
        bad_writes <= bad_writes + 1;
      end
      if (led_rd_valid && led_rd_ready) begin
        for (int i = 0; i < WORD_POS; i++)
        led_stage[0][i*LE_DET_W+:LE_DET_W] <= led_mem[word_base(led_rd.col, led_rd.sb)+i];
      end
      if (lel_rd_valid && lel_rd_ready) begin
        for (int i = 0; i < WORD_POS; i++)
        lel_stage[0][i*LE_LDPC_W+:LE_LDPC_W] <= lel_mem[word_base(lel_rd.col, lel_rd.sb)+i];
      end
      if (dat_wr_valid && dat_wr_ready) begin
        if ((dat_wr.sel == tag_now) && (int'(dat_wr.col) < INFO_COLS)) begin
          dat_mem[int'(dat_wr.col)*SB_WORDS+int'(dat_wr.sb)] <= dat_wr_data;
          dat_writes[int'(dat_wr.col)*SB_WORDS+int'(dat_wr.sb)] <= dat_writes[int'(dat_wr.col)*SB_WORDS+int'(dat_wr.sb)] + 1;
        end
      end
    end
  end

  assign led_rsp_valid = led_pipe[1];
  assign led_rsp_data  = led_pipe[1] ? led_stage[1] : 'x;
  assign lel_rsp_valid = lel_pipe[1];
  assign lel_rsp_data  = lel_pipe[1] ? lel_stage[1] : 'x;

  // ==========================================================================
  // Abandons
  // ==========================================================================

  // A plan per sector says where its abandon lands: in the clock of the
  // hand-off, in the read pass, in the solve, in the decision clock, while
  // the frame request waits, for another set while the pass runs, or while
  // idle before the hand-off. The plan follows the decoder's state, and the
  // expected frame follows the plan alone.
  typedef enum int {
    PLAN_NONE,
    PLAN_TAKE,
    PLAN_READ,
    PLAN_SOLVE,
    PLAN_DECIDE,
    PLAN_FRAME,
    PLAN_OTHER,
    PLAN_IDLE,
    PLANS
  } plan_e;

  localparam int OD_READ = 1;
  localparam int OD_SOLVE = 2;
  localparam int OD_DECIDE = 3;
  localparam int OD_FRAME = 4;

  plan_e                 plan;
  logic                  plan_done;
  int                    plan_delay;
  int                    take_cycle;
  logic [SET_SEL_W-1:0]  take_tag;
  logic                  abandon_expect;
  int                    abandon_cycle;
  int                    plan_hits      [PLANS];
  int                    frame_late;
  int unsigned           abandon_state;

  function automatic int unsigned abandon_random();
    abandon_state ^= abandon_state << 13;
    abandon_state ^= abandon_state >> 17;
    abandon_state ^= abandon_state << 5;
    return abandon_state;
  endfunction

  task automatic fire(logic [SET_SEL_W-1:0] tag, logic expect_hit);
    abandon_valid <= 1'b1;
    abandon_tag   <= tag;
    plan_done = 1'b1;
    plan_hits[plan]++;
    if (expect_hit) begin
      abandon_expect = 1'b1;
      abandon_cycle  = cycle;
    end
  endtask

  always @(negedge clk) begin
    int state;
    abandon_valid <= 1'b0;
    abandon_tag   <= '0;
    state = int'(u_outer.state_q);
    if (rst_n && (plan != PLAN_NONE) && !plan_done) begin
      case (plan)
        PLAN_TAKE: if (cycle == take_cycle) fire(take_tag, 1'b1);
        PLAN_IDLE: if (cycle == take_cycle - 1) fire(take_tag, 1'b0);
        PLAN_READ, PLAN_SOLVE: begin
          if (state == ((plan == PLAN_READ) ? OD_READ : OD_SOLVE)) begin
            if (plan_delay == 0) fire(tag_now, 1'b1);
            else plan_delay--;
          end
        end
        PLAN_DECIDE: if (state == OD_DECIDE) fire(tag_now, 1'b1);
        PLAN_FRAME: begin
          if (state == OD_FRAME) begin
            if (frame_ready) frame_late++;
            fire(tag_now, !frame_ready);
          end
        end
        PLAN_OTHER: if (state == OD_READ) fire(tag_now + 1'b1, 1'b0);
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Sectors
  // ==========================================================================

  int unsigned seed;
  int          sectors;
  int          failures;
  int          count_bch [4];
  int          count_kind[KINDS];
  int          cycle;
  int          resets;
  int          abandoned;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    failures++;
    $error("seed %0d: %s", seed, message);
  endtask

  // Outcome of a directed sector from its own wrong bits, checked beside
  // the model's
  logic own_expect;
  int   own_bch;
  int   own_pos   [3];
  int   own_wrong [3];

  // Wrong bits of a placed sector, and the trial of a displaced one
  int   placed[$];
  int   trial[$];

  // LLR_MODE of the next sector, -1 for a random one
  int   llr_mode_next;

  // Sectors in which the model holds the closed form as the stand-in, and
  // those in which a trial ranked behind it then passes
  int   standin;
  int   standin_directed;
  int   standin_late;
  int   trial_over;
  int   trial_over_directed;
  int   trial_over_late;

  // Sectors in which the model applies an explained closed form while a
  // trial passes the LDPC test
  int   explained_over;
  int   explained_over_directed;

  // The wrong information bits of the sector just built, either corrected
  // or left as they are
  task automatic expect_wrong_bits(logic corrected);
    for (int i = 0; i < 3; i++) begin
      own_wrong[i] = azr_outer_wrong_info(i);
      own_pos[i]   = (corrected && (own_wrong[i] >= 0)) ? own_wrong[i] : int'(NO_POSITION);
    end
    own_bch    = !corrected ? 3 : ((own_wrong[0] < 0) ? 1 : 2);
    own_expect = 1'b1;
  endtask

  function automatic int bias_of(int index);
    return (index % 3 == 0) ? 0 : ((index % 3 == 1) ? 6 : 40);
  endfunction

  task automatic run_sector(int index);
    int bias;
    int check_limit;
    int no_ldpc;
    int kind;

    bias    = bias_of(index);
    no_ldpc = int'(index % 7 == 6);
    case (next_random() % 4)
      0: check_limit = 0;
      1: check_limit = 24;
      2: check_limit = 255;
      default: check_limit = int'(next_random() % 41);
    endcase
    kind = azr_outer_gen(int'(seed) * 100003 + index, bias, check_limit, no_ldpc);
    drive_sector(index, kind, bias, check_limit, no_ldpc, 1'b0);
  endtask

  // Weak wrong information and parity bits on a valid codeword, with no two
  // on one check when apart is set. The wrong information bits are expected
  // to be corrected.
  task automatic run_directed(int index, int info_errors, int parity_errors, logic apart, int bias,
                              int check_limit);
    if (azr_outer_directed(int'(seed) * 100003 + index, info_errors, parity_errors, int'(apart), bias,
                           check_limit) == 0) begin
      fail($sformatf("sector %0d: directed sector not built as intended", index));
    end
    expect_wrong_bits(1'b1);
    drive_sector(index, 8 + (2 - info_errors), bias, check_limit, 0, 1'b1);
  endtask

  // Two strong wrong information bits at CHECK_LIMIT 255, drawn again until
  // a trial with other positions passes behind the closed form
  task automatic run_behind(int index);
    int built;

    built = 0;
    for (int k = 0; k < 16 && built == 0; k++) begin
      built = azr_outer_strong_pair(int'(seed) * 100003 + index + 7919 * k, BIAS_RESET, 255);
    end
    if (built == 0) fail($sformatf("sector %0d: no passing trial behind the closed form", index));
    expect_wrong_bits(1'b1);
    drive_sector(index, 8, BIAS_RESET, 255, 0, 1'b1);
  endtask

  // Wrong bits at the positions in placed, at the reset values, with U and
  // the checks of each wrong information bit in U as given. The wrong
  // information bits are expected to be corrected.
  task automatic run_placed(int index, int expect_u, int expect_in_u, int llr_mode = -1);
    int u;

    azr_outer_place_clear();
    foreach (placed[i]) azr_outer_place(placed[i]);
    u = azr_outer_placed(int'(seed) * 100003 + index, BIAS_RESET, LIMIT_RESET);
    if (u != expect_u) fail($sformatf("sector %0d: placed sector has %0d checks in U, not %0d", index, u, expect_u));
    foreach (placed[i]) begin
      if ((placed[i] < K_BITS) && (azr_outer_in_u(placed[i]) != expect_in_u)) begin
        fail($sformatf("sector %0d: position %0d has %0d checks in U, not %0d", index, placed[i],
                       azr_outer_in_u(placed[i]), expect_in_u));
      end
    end
    expect_wrong_bits(1'b1);
    llr_mode_next = llr_mode;
    drive_sector(index, 11, BIAS_RESET, LIMIT_RESET, 0, 1'b1);
  endtask

  // Wrong information bits with `shared` checks each on wrong parity bits,
  // at the reset values. Either the wrong information bits are corrected
  // or the sector leaves uncorrected, as the caller gives.
  task automatic run_shared(int index, int kind, int weight, int shared, int linked, logic corrected);
    run_drawn(index, kind,
              azr_outer_shared(int'(seed) * 100003 + index, weight, shared, linked, BIAS_RESET, LIMIT_RESET),
              corrected);
  endtask

  // A drawn sector at the reset values, with its build check
  task automatic run_drawn(int index, int kind, int built, logic corrected);
    if (built == 0) fail($sformatf("sector %0d: drawn sector not built as intended", index));
    expect_wrong_bits(corrected);
    drive_sector(index, kind, BIAS_RESET, LIMIT_RESET, 0, 1'b1);
  endtask

  // Wrong bits at the positions in placed and the trial's positions right
  // at |LLR| 1. The wrong information bits are expected to be corrected.
  // At BCH_BIAS 0 the trial must rank ahead of the closed form (built 2).
  task automatic run_displaced(int index, int bias = BIAS_RESET);
    int built;
    azr_outer_place_clear();
    foreach (placed[i]) azr_outer_place(placed[i]);
    foreach (trial[i]) azr_outer_place_trial(trial[i]);
    built = azr_outer_displaced(int'(seed) * 100003 + index, bias, LIMIT_RESET);
    if (built == 0 || (bias == 0 && built != 2))
      fail($sformatf("sector %0d: displaced sector not built as intended", index));
    expect_wrong_bits(1'b1);
    drive_sector(index, 22, bias, LIMIT_RESET, 0, 1'b1);
  endtask

  // A displaced sector whose closed form leaves a check that no parity
  // position with a further left check explains on its own
  task automatic run_chained(int index, int bias = BIAS_RESET);
    int built;
    azr_outer_place_clear();
    foreach (placed[i]) azr_outer_place(placed[i]);
    foreach (trial[i]) azr_outer_place_trial(trial[i]);
    built = azr_outer_chained(int'(seed) * 100003 + index, bias, LIMIT_RESET);
    if (built == 0 || (bias == 0 && built != 2))
      fail($sformatf("sector %0d: chained sector not built as intended", index));
    expect_wrong_bits(1'b1);
    drive_sector(index, 22, bias, LIMIT_RESET, 0, 1'b1);
    if (azr_outer_lone_checks() == 0) begin
      fail($sformatf("sector %0d: every left check has a parity position with a further check left", index));
    end
  endtask

  // A chained sector at BCH_BIAS 0 and CHECK_LIMIT 255, where the trial
  // passes by the check limit and ranks ahead of the explained closed form
  task automatic run_chained_limit(int index);
    azr_outer_place_clear();
    foreach (placed[i]) azr_outer_place(placed[i]);
    foreach (trial[i]) azr_outer_place_trial(trial[i]);
    if (azr_outer_chained_limit(int'(seed) * 100003 + index, 0, 255) != 2)
      fail($sformatf("sector %0d: chained sector not built as intended", index));
    expect_wrong_bits(1'b1);
    drive_sector(index, 22, 0, 255, 0, 1'b1);
  endtask

  // Three wrong bits, of which the closed form's pair is expected instead
  task automatic run_marked(int index);
    if (azr_outer_marked(int'(seed) * 100003 + index, BIAS_RESET, LIMIT_RESET) == 0) begin
      fail($sformatf("sector %0d: marked sector not built as intended", index));
    end
    expect_wrong_bits(1'b0);
    for (int i = 0; i < 3; i++) begin
      own_pos[i] = (azr_outer_closed(i) >= 0) ? azr_outer_closed(i) : int'(NO_POSITION);
    end
    own_bch = 2;
    drive_sector(index, 19, BIAS_RESET, LIMIT_RESET, 0, 1'b1);
  endtask

  // Three wrong bits with a wrong pair ranked first, and wrong parity bits
  // apart. The right trial leaves the parity bits' checks with every
  // position supported, and it is expected when that passes, else the pair.
  task automatic run_pair_first(int index, int kind, int parity_errors);
    int left;

    if (azr_outer_pair_first(int'(seed) * 100003 + index, parity_errors, BIAS_RESET, LIMIT_RESET) == 0) begin
      fail($sformatf("sector %0d: pair-first sector not built as intended", index));
    end
    left = 4 * parity_errors;
    if ((left <= LIMIT_RESET) || (left <= SUPPORT_LIMIT)) begin
      expect_wrong_bits(1'b1);
    end else begin
      expect_wrong_bits(1'b0);
      for (int i = 0; i < 3; i++) begin
        own_pos[i] = (azr_outer_closed(i) >= 0) ? azr_outer_closed(i) : int'(NO_POSITION);
      end
      own_bch = 2;
    end
    drive_sector(index, kind, BIAS_RESET, LIMIT_RESET, 0, 1'b1);
  endtask

  // Information bits of the data area with CORR applied, against the bits
  // written. They may differ only at wrong bits left alone and at right bits
  // corrected.
  task automatic check_written(string where, logic [2:0][15:0] corr);
    int   differ;
    int   expected;
    int   stray;
    logic bit_now;
    logic wrong;
    logic corrected;
    logic in_pos;
    logic in_wrong;

    expected = 0;
    for (int i = 0; i < 3; i++) begin
      in_pos   = 1'b0;
      in_wrong = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (own_pos[k] == own_wrong[i]) in_pos = 1'b1;
        if (own_wrong[k] == own_pos[i]) in_wrong = 1'b1;
      end
      if ((own_wrong[i] >= 0) && !in_pos) expected++;
      if ((own_pos[i] != int'(NO_POSITION)) && !in_wrong) expected++;
    end

    differ = 0;
    stray  = -1;
    for (int v = 0; v < K_BITS; v++) begin
      bit_now = dat_mem[v/WORD_POS][v%WORD_POS];
      for (int i = 0; i < 3; i++) begin
        if (int'(corr[i]) == v) bit_now = !bit_now;
      end
      if (bit_now !== 1'(azr_outer_written(v))) begin
        differ++;
        wrong     = 1'b0;
        corrected = 1'b0;
        for (int i = 0; i < 3; i++) begin
          if (own_wrong[i] == v) wrong = 1'b1;
          if (own_pos[i] == v) corrected = 1'b1;
        end
        if ((wrong == corrected) && (stray < 0)) stray = v;
      end
    end
    if ((differ != expected) || (stray >= 0)) begin
      fail($sformatf("%s: %0d information bits differ from those written after CORR, expected %0d (first stray %0d)",
                     where, differ, expected, stray));
    end
  endtask

  task automatic drive_sector(int index, int kind, int bias, int check_limit, int no_ldpc, logic directed);
    int expect_bch;
    int start;
    int bad_seen;
    logic expect_llr;
    azr_frame_req_t got;
    logic [WORD_POS-1:0] expect_word;
    string where;
    logic own;

    own        = own_expect;
    own_expect = 1'b0;
    bad_seen   = bad_writes;
    count_kind[kind]++;
    for (int v = 0; v < N_BITS; v++) begin
      led_mem[v] = LE_DET_W'(azr_outer_led(v));
      lel_mem[v] = LE_LDPC_W'(azr_outer_lel(v));
    end
    for (int w = 0; w < INFO_WORDS; w++) begin
      dat_mem[w]    = 'x;
      dat_writes[w] = 0;
    end
    ready_percent = 40 + int'(next_random() % 61);

    // Hand-off two clocks on, with its tag and abandon plan chosen now
    take_tag       = SET_SEL_W'(next_random() % 5);
    take_cycle     = cycle + 2;
    abandon_expect = 1'b0;
    plan_done      = 1'b0;
    plan           = ((abandon_random() % 3) == 0) ? plan_e'(1 + abandon_random() % (PLANS - 1)) : PLAN_NONE;
    if (directed) plan = PLAN_NONE;
    plan_delay     = (plan == PLAN_READ) ? int'(abandon_random() % 600) : int'(abandon_random() % 40);
    @(negedge clk);
    @(negedge clk);
    tag_now                     = take_tag;
    cfg.bch_bias                = 8'(bias);
    cfg.check_limit             = 8'(check_limit);
    handoff                     = '0;
    handoff.tag                 = tag_now;
    handoff.status.seq          = SEQ_W'(index);
    cfg.llr_mode                = azr_llr_mode_e'(next_random() % 3);
    if (llr_mode_next >= 0) cfg.llr_mode = azr_llr_mode_e'(llr_mode_next);
    llr_mode_next               = -1;
    handoff.status.global_iters = 4'd1 + 4'(index % 5);
    handoff.end_pass            = (no_ldpc == 0);
    handoff.status.reason       = RSN_LIMIT;
    handoff.status.corr_pos     = {3{NO_POSITION}};
    handoff_valid               = 1'b1;
    start                       = cycle;
    do @(posedge clk); while (!handoff_ready);
    @(negedge clk);
    handoff_valid = 1'b0;
    handoff       = '0;

    // Frame
    do begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        $fatal(1, "FAIL seed %0d sector %0d: no frame within %0d cycles", seed, index, WATCHDOG);
      end
    end while (!(frame_valid && frame_ready));
    got = frame;
    @(negedge clk);

    if (abandon_expect && ((plan == PLAN_DECIDE) || (plan == PLAN_FRAME))) begin
      if (azr_outer_standin() != 0) standin_late++;
      if (azr_outer_trial_over_closed() != 0) trial_over_late++;
    end
    plan = PLAN_NONE;
    if (abandon_expect) begin
      abandoned++;
      if (!got.status_only || got.llr_frame || (got.status.outcome != OUT_STATUS_ONLY)
          || (got.status.reason != RSN_OVERRUN) || (got.status.bch != BCH_NOT_RUN)
          || (got.status.corr_pos != {3{NO_POSITION}}) || (got.tag != tag_now)
          || (got.status.seq != SEQ_W'(index))
          || (got.status.global_iters != 4'd1 + 4'(index % 5))) begin
        fail($sformatf("sector %0d abandoned: frame %p", index, got));
      end
      if (late_accesses != 0) begin
        fail($sformatf("sector %0d: %0d accesses after the abandon clock", index, late_accesses));
      end
      if (bad_writes != bad_seen) begin
        fail($sformatf("sector %0d: %0d accesses outside the sector", index, bad_writes - bad_seen));
      end
      if (failures > 20) $fatal(1, "FAIL seed %0d: too many mismatches", seed);
      return;
    end

    expect_bch = azr_outer_bch();
    count_bch[expect_bch]++;
    where = $sformatf(
        "sector %0d kind %0d bias %0d limit %0d U %0d s1 %h candidates %0d",
        index,
        kind,
        bias,
        check_limit,
        azr_outer_unsatisfied(),
        azr_outer_s1(),
        azr_outer_candidates()
    );
    if (int'(got.status.bch) != expect_bch) begin
      fail($sformatf("%s: BCH %0d, model %0d", where, got.status.bch, expect_bch));
    end
    if (got.status.outcome != ((expect_bch == 3) ? OUT_FAILED : OUT_CORRECTED)) begin
      fail($sformatf("%s: OUT %0d for BCH %0d", where, got.status.outcome, expect_bch));
    end
    for (int i = 0; i < 3; i++) begin
      if (int'(got.status.corr_pos[i]) != azr_outer_pos(i)) begin
        fail($sformatf(
             "%s: CORR[%0d] %h, model %h", where, i, got.status.corr_pos[i], azr_outer_pos(i)));
      end
    end
    if (azr_outer_standin() != 0) begin
      standin++;
      if (directed) standin_directed++;
    end
    if (azr_outer_trial_over_closed() != 0) begin
      trial_over++;
      if (directed) trial_over_directed++;
    end
    if (azr_outer_explained_over_trial() != 0) begin
      explained_over++;
      if (directed) explained_over_directed++;
    end
    if (own) begin
      if ((expect_bch != own_bch) || (azr_outer_pos(0) != own_pos[0]) || (azr_outer_pos(1) != own_pos[1])
          || (azr_outer_pos(2) != own_pos[2])) begin
        fail($sformatf("%s: model BCH %0d CORR %h %h %h, expected BCH %0d CORR %h %h %h from the wrong bits",
                       where, expect_bch, azr_outer_pos(0), azr_outer_pos(1), azr_outer_pos(2), own_bch,
                       own_pos[0], own_pos[1], own_pos[2]));
      end
      if ((int'(got.status.bch) != own_bch)
          || (got.status.outcome != ((own_bch == 3) ? OUT_FAILED : OUT_CORRECTED))) begin
        fail($sformatf("%s: OUT %0d BCH %0d, expected BCH %0d from the wrong bits", where, got.status.outcome,
                       got.status.bch, own_bch));
      end
      for (int i = 0; i < 3; i++) begin
        if (int'(got.status.corr_pos[i]) != own_pos[i]) begin
          fail($sformatf("%s: CORR[%0d] %h, expected %h", where, i, got.status.corr_pos[i], own_pos[i]));
        end
      end
    end
    if ((got.tag != tag_now) || got.status_only || (got.status.seq != SEQ_W'(index))) begin
      fail($sformatf(
           "%s: tag %0d seq %0d status-only %0b",
           where,
           got.tag,
           got.status.seq,
           got.status_only
           ));
    end

    expect_llr = (cfg.llr_mode == LLR_ALL) || ((cfg.llr_mode == LLR_FAILED) && (expect_bch == 3));
    if (got.llr_frame != expect_llr) begin
      fail($sformatf("%s: LLR frame %0b with LLR_MODE %0d", where, got.llr_frame, cfg.llr_mode));
    end

    // Hard decisions of the data area
    for (int w = 0; w < INFO_WORDS; w++) begin
      for (int i = 0; i < WORD_POS; i++) expect_word[i] = azr_outer_hard(w * WORD_POS + i) != 0;
      if (dat_writes[w] == 0) begin
        fail($sformatf("%s: word %0d of the data area not written", where, w));
      end else if (dat_mem[w] !== expect_word) begin
        fail($sformatf("%s: word %0d hard decisions %h, model %h", where, w, dat_mem[w], expect_word
             ));
      end
    end
    if (own) check_written(where, got.status.corr_pos);
    if (directed) begin
      $display("azr_outer_tb: sector %0d kind %0d U %0d OUT %0d BCH %0d CORR %0d %0d %0d, model %0d left",
               index, kind, azr_outer_unsatisfied(), got.status.outcome, got.status.bch, got.status.corr_pos[0],
               got.status.corr_pos[1], got.status.corr_pos[2], azr_outer_left());
    end
    if (bad_writes != bad_seen) begin
      fail($sformatf("%s: %0d accesses outside the sector", where, bad_writes - bad_seen));
    end
    if (failures > 20) $fatal(1, "FAIL seed %0d: too many mismatches", seed);
  endtask

  initial begin
    int unsigned plus_seed;
    if ($value$plusargs("seed=%d", plus_seed)) seed = plus_seed;
    else seed = 1;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 300;
    random_state  = (seed == 0) ? 32'h9e37_79b9 : seed;
    abandon_state = random_state ^ 32'h5bd1_e995;
    cycle         = 0;
    failures      = 0;
    resets        = 0;
    abandoned     = 0;
    frame_late    = 0;
    plan          = PLAN_NONE;
    plan_done     = 1'b1;
    abandon_expect = 1'b0;
    abandon_cycle = 0;
    own_expect    = 1'b0;
    llr_mode_next = -1;
    standin       = 0;
    standin_directed = 0;
    standin_late  = 0;
    trial_over    = 0;
    trial_over_directed = 0;
    trial_over_late = 0;
    explained_over = 0;
    explained_over_directed = 0;
    abandon_valid = 1'b0;
    abandon_tag   = '0;
    take_cycle    = 0;
    take_tag      = '0;
    for (int k = 0; k < PLANS; k++) plan_hits[k] = 0;
    ready_percent = 100;
    tag_now       = '0;
    cfg           = '0;
    cfg.llr_mode  = LLR_FAILED;
    // Falling edge at time 0, so a random start state is reset at once
    rst_n         = 1'b1;
    #0;
    rst_n         = 1'b0;
    syn_valid     = 1'b0;
    syn           = '0;
    handoff_valid = 1'b0;
    handoff       = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Directed sectors first, with no reset or abandon between them. The
    // wrong bits of the first six share no check, so the right correction
    // leaves the 8 checks of two wrong parity bits, above every check limit
    // used here.
    run_directed(sectors, 2, 2, 1'b1, bias_of(sectors), 4);
    for (int k = 1; k <= 3; k++) begin
      run_directed(sectors + k, 2, 2, 1'b1, bias_of(sectors + k), (k == 2) ? 0 : 7);
    end
    run_directed(sectors + 4, 1, 2, 1'b1, bias_of(sectors + 4), 4);
    run_directed(sectors + 5, 0, 2, 1'b1, bias_of(sectors + 5), 4);

    // Wrong information bits with two of their checks on wrong parity bits
    // whose other three checks touch no other wrong bit
    placed = {29748, 33108, 36265};
    run_placed(sectors + 6, 8, 2);
    placed = {3838, 23453, 33315, 35631, 35263, 36629};
    run_placed(sectors + 7, 16, 2);

    // Wrong information bits with one to four of their checks on wrong
    // parity bits. A candidate passes with three checks in U on every
    // position and at most SUPPORT_LIMIT checks left, or with a count within
    // CHECK_LIMIT. The closed form is applied when none passes.
    run_shared(sectors + 8, 12, 1, 3, 0, 1'b1);
    run_shared(sectors + 9, 13, 3, 2, 0, 1'b0);
    run_shared(sectors + 10, 14, 2, 3, 0, 1'b1);
    run_shared(sectors + 11, 15, 2, 4, 0, 1'b1);
    run_shared(sectors + 12, 16, 2, 3, 1, 1'b1);
    run_shared(sectors + 13, 17, 3, 1, 0, 1'b1);

    // One wrong bit whose shared checks lie on parity bits with further
    // wrong parity bits on their other checks
    run_drawn(sectors + 14, 18, azr_outer_cancelled(int'(seed) * 100003 + sectors + 14, BIAS_RESET, LIMIT_RESET),
              1'b1);

    // Weight three whose syndromes also give a pair in range. The right
    // trial ranks first and does not pass, so the wrong pair stands in.
    run_marked(sectors + 15);

    // Seven or eight wrong parity bits at given positions, at LLR_MODE 2:
    // weight one with the parity bits apart, weight zero, and weight two
    // with every check of both wrong bits on a wrong parity bit
    placed = {20504, 33419, 33709, 34568, 34760, 34823, 36665, 36823};
    run_placed(sectors + 16, 32, 4, int'(LLR_ALL));
    placed = {33780, 34079, 34725, 35128, 35375, 36030, 36751};
    run_placed(sectors + 17, 28, 0, int'(LLR_ALL));
    placed = {9091, 11084, 35191, 36129, 35803, 33119, 34987, 35717, 36106, 34810};
    run_placed(sectors + 18, 24, 0, int'(LLR_ALL));

    // Seven, eight and forty wrong parity bits, the forty anywhere
    run_directed(sectors + 19, 1, 8, 1'b1, BIAS_RESET, LIMIT_RESET);
    run_directed(sectors + 20, 2, 7, 1'b1, BIAS_RESET, LIMIT_RESET);
    run_directed(sectors + 21, 2, 8, 1'b1, BIAS_RESET, LIMIT_RESET);
    for (int k = 0; k < 3; k++) run_directed(sectors + 22 + k, 2 - k, 40, 1'b0, BIAS_RESET, LIMIT_RESET);

    // Weight three with a wrong pair ranked first. With two wrong parity
    // bits the right trial passes by support and replaces the pair, with
    // seven it leaves 28 checks and the pair stands in.
    run_pair_first(sectors + 25, 20, 2);
    run_pair_first(sectors + 26, 21, 7);

    // Weight two at the widest CHECK_LIMIT, where a trial ranked behind the
    // closed form passes as well and must not replace it
    run_behind(sectors + 27);

    // Two wrong information bits whose closed form leaves only the checks
    // of seven wrong parity bits, which lie on three checks of every
    // position of a weight-3 trial with the same syndromes. The trial
    // passes by support, and the explained closed form is applied.
    placed = {22825, 22999, 33106, 33375, 34034, 34437, 34971, 35237, 37070};
    trial  = {2998, 18974, 28532};
    run_displaced(sectors + 28);
    placed = {5043, 25932, 33118, 33663, 34136, 35120, 36526, 36905, 36920};
    trial  = {2541, 23093, 30294};
    run_displaced(sectors + 29);
    placed = {760, 8737, 33026, 33550, 34276, 35005, 35604, 36840, 36956};
    trial  = {4932, 21398, 25423};
    run_displaced(sectors + 30);
    placed = {2314, 3143, 33050, 33162, 33264, 33908, 34489, 35487, 35555};
    trial  = {4601, 15021, 17544};
    run_displaced(sectors + 31);

    // The first again at BCH_BIAS 0, where the trial ranks ahead of the
    // explained closed form
    placed = {22825, 22999, 33106, 33375, 34034, 34437, 34971, 35237, 37070};
    trial  = {2998, 18974, 28532};
    run_displaced(sectors + 32, 0);

    // Two wrong information bits whose wrong parity bits cancel one
    // another's checks, so that one left check lies on no parity position
    // with a further check left. The passes of the explanation still empty
    // the left set, in the first pass in 333, 336 and 337 and in the second
    // in 334 and 335, and the explained closed form is applied over the
    // supported trial. Sector 333 is the sector of the parity_chain case, and
    // 338 repeats it at BCH_BIAS 0, where the trial ranks ahead. The closed
    // form of 334 leaves 22 checks and passes by support, so 334 runs at
    // BCH_BIAS 0 too.
    placed = {17409, 19068, 33110, 34067, 34370, 34583, 34691, 35822, 36333, 36998};
    trial  = {6681, 26760, 27064};
    run_chained(sectors + 33);
    placed = {12136, 13862, 33079, 33210, 33559, 35608, 35749, 36979, 37075};
    trial  = {2726, 3970, 13075};
    run_chained(sectors + 34, 0);
    placed = {11608, 27232, 33524, 33647, 33820, 34101, 34330, 34655, 34689, 35621};
    trial  = {7168, 27053, 31438};
    run_chained(sectors + 35);
    placed = {10799, 29721, 33424, 33797, 34808, 35257, 35565, 35607, 35704, 36070, 36142};
    trial  = {17322, 20982, 28504};
    run_chained(sectors + 36);
    placed = {17850, 23242, 33248, 33728, 33919, 34230, 34442, 34699, 35955, 36110, 36363};
    trial  = {2426, 8091, 26896};
    run_chained(sectors + 37);
    placed = {17409, 19068, 33110, 34067, 34370, 34583, 34691, 35822, 36333, 36998};
    trial  = {6681, 26760, 27064};
    run_chained(sectors + 38, 0);

    // Two wrong information bits and wrong parity bits whose left set only
    // the third pass empties (339, 340 and 343), or only flips of parity
    // positions with exactly two checks in R empty (341 and 342). The last
    // flip of 343 is at column 138 of the third pass, the last step. The
    // information bits share no check with the parity bits.
    placed = {5000, 25000, 33255, 33353, 33732, 34025, 34360, 35784, 35842, 36286};
    run_placed(sectors + 39, 28, 4);
    placed = {7000, 30000, 33300, 34490, 34518, 34759, 35686, 36082, 36482, 37091};
    run_placed(sectors + 40, 28, 4);
    placed = {5000, 25000, 33866, 34717, 35039, 35084, 35412, 35552};
    run_placed(sectors + 41, 20, 4);
    placed = {7000, 30000, 33222, 34571, 35393, 36226, 36389, 36685, 37039};
    run_placed(sectors + 42, 24, 4);
    placed = {9000, 21000, 33086, 33642, 33757, 34153, 34157, 34287, 34326, 34345, 34460, 34526,
              34965, 35333, 35615, 36044, 36119, 36196, 36319, 36411, 36931, 37061};
    run_placed(sectors + 43, 58, 4);

    // Sector 333 with the wrong parity bits of 339 added, at BCH_BIAS 0 and
    // CHECK_LIMIT 255. Its left set needs the third pass, and the trial,
    // which passes by the limit, ranks ahead, so two passes apply the trial.
    placed = {17409, 19068, 33110, 33255, 33353, 33732, 34025, 34067, 34360, 34370, 34583, 34691,
              35784, 35822, 35842, 36286, 36333, 36998};
    trial  = {6681, 26760, 27064};
    run_chained_limit(sectors + 44);

    // Reset between sectors now and then, so that every kind of sector also
    // comes first after a reset
    for (int k = 0; k < sectors; k++) begin
      if ((k != 0) && (next_random() % 6 == 0)) begin
        @(negedge clk);
        rst_n = 1'b0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      run_sector(k);
    end

    $display("azr_outer_tb: seed %0d sectors %0d resets %0d BCH1 %0d BCH2 %0d BCH3 %0d", seed,
             sectors, resets, count_bch[1], count_bch[2], count_bch[3]);
    $display("azr_outer_tb: kinds %0d %0d %0d %0d %0d %0d %0d %0d, directed %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             count_kind[0], count_kind[1], count_kind[2], count_kind[3], count_kind[4], count_kind[5],
             count_kind[6], count_kind[7], count_kind[8], count_kind[9], count_kind[10], count_kind[11],
             count_kind[12], count_kind[13], count_kind[14], count_kind[15], count_kind[16], count_kind[17],
             count_kind[18], count_kind[19], count_kind[20], count_kind[21], count_kind[22]);
    $display("azr_outer_tb: c_closed_standin in %0d sectors (%0d directed) and %0d abandoned after the decision, by the model",
             standin, standin_directed, standin_late);
    $display("azr_outer_tb: c_trial_over_closed in %0d sectors (%0d directed) and %0d abandoned after the decision, by the model",
             trial_over, trial_over_directed, trial_over_late);
    $display("azr_outer_tb: explained closed form over a passing trial in %0d sectors (%0d directed), by the model",
             explained_over, explained_over_directed);
    $display("azr_outer_tb: abandoned %0d, abandons at hand-off %0d, read %0d, solve %0d, decision %0d, frame %0d (%0d taken in that clock), other set %0d, idle %0d",
             abandoned, plan_hits[PLAN_TAKE], plan_hits[PLAN_READ], plan_hits[PLAN_SOLVE],
             plan_hits[PLAN_DECIDE], plan_hits[PLAN_FRAME], frame_late, plan_hits[PLAN_OTHER],
             plan_hits[PLAN_IDLE]);
    for (int k = 1; k < PLANS; k++) begin
      if (plan_hits[k] == 0) fail($sformatf("abandon plan %0d never reached", k));
    end
    if (failures != 0) $fatal(1, "FAIL seed %0d: %0d mismatches", seed, failures);
    if ((count_bch[1] == 0) || (count_bch[2] == 0) || (count_bch[3] == 0)) begin
      $fatal(1, "FAIL seed %0d: some BCH outcome never occurred", seed);
    end
    if (standin_directed == 0) $fatal(1, "FAIL seed %0d: no closed form held as the stand-in", seed);
    if (trial_over_directed == 0) $fatal(1, "FAIL seed %0d: no trial passing behind a stand-in closed form", seed);
    if (explained_over_directed == 0) begin
      $fatal(1, "FAIL seed %0d: no explained closed form applied over a passing trial", seed);
    end
    $display("PASS azr_outer_tb seed %0d", seed);
    $finish;
  end
endmodule
