// ============================================================================
// azr_outer_select.sv : candidate scores, LDPC confirmation and choice
// ============================================================================

module azr_outer_select
  import azr_pkg::*;
  import azr_outer_pkg::*;
#(
    parameter type set_addr_t = azr_set_addr_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         abort,
    input  logic        [ SET_SEL_W-1:0] tag,
    input  logic                         no_ldpc,
    input  logic        [           7:0] bias,
    input  logic        [           7:0] check_limit,
    input  logic        [      GF_M-1:0] s1,
    input  logic        [      GF_M-1:0] s3,
    input  check_set_t                   u_set,
    input  logic        [ U_COUNT_W-1:0] u_count,
    input  logic                         cand_valid,
    input  cand_t                        cand,
    // Paired reads
    output logic                         req_valid,
    input  logic                         req_ready,
    output set_addr_t                    req,
    output fetch_side_t                  req_side,
    input  logic                         rsp_valid,
    output logic                         rsp_ready,
    input  logic        [LED_WORD_W-1:0] rsp_led,
    input  logic        [LEL_WORD_W-1:0] rsp_lel,
    input  fetch_side_t                  rsp_side,
    // Decision
    output logic                         idle,
    output logic                         done,
    output logic                         found,
    output logic                         found_empty,
    output pos_t        [           2:0] corr
);

  localparam int SLOTS = 3;
  localparam int CIRCS = 4;
  localparam int CAND_CHECKS = SLOTS * CIRCS;
  localparam int SUPPORT_CHECKS = 3;
  localparam int SUPPORT_LIMIT = 24;
  localparam int DELTA_W = $clog2(CAND_CHECKS + 1);
  localparam int LANE_W = $clog2(WORD_POS);
  localparam int ROOT_REQS = 2 * CANDS;
  localparam int REQ_W = $clog2(ROOT_REQS + 1);
  localparam int KEY_W = SCORE_W + CAND_W;

  typedef enum logic [2:0] {
    SEL_IDLE,
    SEL_COLLECT,
    SEL_SCORE,
    SEL_CONFIRM,
    SEL_DONE
  } sel_e;

  sel_e               state_q;
  logic               aborted_q;

  // ==========================================================================
  // Candidate table
  // ==========================================================================

  cand_t              table_q     [CANDS];
  mag_t  [       1:0] root_mag_q  [CANDS];
  logic  [CAND_W-1:0] collected_q;
  logic  [ CANDS-1:0] live;

  always_ff @(posedge clk) begin
    if (cand_valid && (state_q == SEL_COLLECT)) begin
      table_q[cand.index] <= cand;
    end
  end

  // A closed form with no trials removes every trial
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      live[k] = table_q[k].valid && ((k == 0) || !table_q[0].no_trials);
    end
  end

  // ==========================================================================
  // Parity explanation of the closed form
  // ==========================================================================

  // The scan starts when the closed form is collected and is ready long
  // before the root reads end.
  logic       closed_valid;
  logic [1:0] closed_on;
  logic       explain_ready;
  logic       explained;

  assign closed_valid = cand_valid && (state_q == SEL_COLLECT) && (cand.index == '0) && !abort && !aborted_q;
  assign closed_on[0] = cand.valid && (cand.roots != 2'd0);
  assign closed_on[1] = cand.valid && (cand.roots == 2'd2);

  azr_outer_explain u_explain (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .abort       (abort),
      .u_set       (u_set),
      .closed_valid(closed_valid),
      .closed_on   (closed_on),
      .closed_pos  (cand.root_pos),
      .ready       (explain_ready),
      .explained   (explained)
  );

  // ==========================================================================
  // Check set lookups
  // ==========================================================================

  // Every position of every candidate is looked up in the check set while
  // the root reads run, one position (four checks) per clock.
  logic   [CAND_W-1:0] lookup_cand_q;
  logic   [CAND_W-1:0] lookup_index;
  logic   [       1:0] lookup_slot_q;
  logic                lookup_feed;
  logic                lookup_end;
  pos_t                lookup_pos;
  logic                l1_valid_q;
  logic   [CAND_W-1:0] l1_cand_q;
  logic   [       1:0] l1_slot_q;
  check_t [ CIRCS-1:0] l1_check_q;
  logic   [ CIRCS-1:0] member_q      [CANDS][SLOTS];

  assign lookup_feed = (state_q == SEL_SCORE) && (int'(lookup_cand_q) < CANDS);
  assign lookup_end = (int'(lookup_cand_q) == CANDS) && !l1_valid_q;
  assign lookup_index = lookup_feed ? lookup_cand_q : '0;
  assign lookup_pos  = (lookup_slot_q == 2'd0) ? table_q[lookup_index].entry_pos
      : table_q[lookup_index].root_pos[lookup_slot_q == 2'd2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_cand_q <= '0;
      lookup_slot_q <= '0;
      l1_valid_q    <= 1'b0;
    end else if (start) begin
      lookup_cand_q <= '0;
      lookup_slot_q <= '0;
      l1_valid_q    <= 1'b0;
    end else begin
      if (lookup_feed) begin
        lookup_slot_q <= (int'(lookup_slot_q) == SLOTS - 1) ? 2'd0 : lookup_slot_q + 1'b1;
        if (int'(lookup_slot_q) == SLOTS - 1) lookup_cand_q <= lookup_cand_q + 1'b1;
      end
      l1_valid_q <= lookup_feed;
    end
  end

  always_ff @(posedge clk) begin
    logic [COL_W-1:0] col;
    col = COL_W'(lookup_pos >> 8);
    l1_cand_q <= lookup_cand_q;
    l1_slot_q <= lookup_slot_q;
    for (int t = 0; t < CIRCS; t++) begin
      l1_check_q[t] <= {circ_row(col, 2'(t)), lookup_pos[7:0] - circ_shift(col, 2'(t))};
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid_q) begin
      for (int t = 0; t < CIRCS; t++) begin
        member_q[l1_cand_q][l1_slot_q][t] <= u_set[l1_check_q[t][CHECK_W-1-:ROW_W]][l1_check_q[t][7:0]];
      end
    end
  end

  // ==========================================================================
  // Reliability reads at the roots
  // ==========================================================================

  logic [ REQ_W-1:0] req_slot_q;
  logic [ REQ_W-1:0] outstanding_q;
  logic [CAND_W-1:0] req_cand;
  logic              req_root;
  logic              req_needed;
  pos_t              req_pos;
  logic              req_fire;
  logic              rsp_fire;
  logic              score_end;

  assign req_cand = CAND_W'(req_slot_q >> 1);
  assign req_root = req_slot_q[0];
  assign req_needed = (state_q == SEL_SCORE) && (int'(req_slot_q) < ROOT_REQS) && live[req_cand]
      && (int'(table_q[req_cand].roots) > int'(req_root));
  assign req_pos = table_q[req_cand].root_pos[req_root];
  assign req_valid = req_needed;
  assign req.sel = tag;
  assign req.col = COL_W'(req_pos >> 8);
  assign req.sb = req_pos[7:LANE_W];
  assign req_side = {req_cand, req_root, req_pos[LANE_W-1:0]};
  assign req_fire = req_valid && req_ready;
  assign rsp_ready = 1'b1;
  assign rsp_fire = rsp_valid;
  assign score_end = (int'(req_slot_q) == ROOT_REQS) && (outstanding_q == '0) && lookup_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_slot_q    <= '0;
      outstanding_q <= '0;
    end else if (start) begin
      req_slot_q    <= '0;
      outstanding_q <= '0;
    end else begin
      if ((state_q == SEL_SCORE) && (int'(req_slot_q) < ROOT_REQS) && (!req_needed || req_ready)) begin
        req_slot_q <= req_slot_q + 1'b1;
      end
      outstanding_q <= outstanding_q + REQ_W'(req_fire) - REQ_W'(rsp_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_fire) begin
      logic        [ CAND_W-1:0] index;
      logic                      root;
      logic        [ LANE_W-1:0] lane;
      logic signed [LE_LDPC_W:0] sum;
      {index, root, lane} = rsp_side;
      sum = (LE_LDPC_W + 1)'($signed(rsp_led[int'(lane)*LE_DET_W+:LE_DET_W]));
      if (!no_ldpc) begin
        sum = sum + (LE_LDPC_W + 1)'($signed(rsp_lel[int'(lane)*LE_LDPC_W+:LE_LDPC_W]));
      end
      root_mag_q[index][root] <= llr_magnitude(sum);
    end
  end

  // ==========================================================================
  // Confirmation pipeline
  // ==========================================================================

  logic [CAND_W-1:0] conf_index_q;
  logic              conf_feed;

  assign conf_feed = (state_q == SEL_CONFIRM) && (int'(conf_index_q) < CANDS);

  // Positions, checks and score
  logic                     k1_valid_q;
  logic                     k1_live_q;
  logic                     k1_syn_ok_q;
  logic                     k1_empty_q;
  logic                     k1_closed_q;
  logic   [      KEY_W-1:0] k1_key_q;
  logic   [      SLOTS-1:0] k1_present_q;
  pos_t   [      SLOTS-1:0] k1_pos_q;
  check_t [CAND_CHECKS-1:0] k1_check_q;
  logic   [CAND_CHECKS-1:0] k1_check_on_q;
  logic   [CAND_CHECKS-1:0] k1_member_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_valid_q <= 1'b0;
    end else begin
      k1_valid_q <= conf_feed;
    end
  end

  cand_t entry;

  assign entry = table_q[conf_index_q];

  always_ff @(posedge clk) begin
    logic [  SLOTS-1:0] present;
    pos_t [  SLOTS-1:0] pos;
    logic [SCORE_W-1:0] score;
    present[0] = entry.has_entry;
    present[1] = (entry.roots != 2'd0);
    present[2] = (entry.roots == 2'd2);
    pos[0]     = entry.entry_pos;
    pos[1]     = entry.root_pos[0];
    pos[2]     = entry.root_pos[1];
    score      = '0;
    if (present[0]) score = score + SCORE_W'(entry.entry_mag);
    if (present[1]) score = score + SCORE_W'(root_mag_q[conf_index_q][0]);
    if (present[2]) score = score + SCORE_W'(root_mag_q[conf_index_q][1]);
    if (&present) score = score + SCORE_W'(bias);
    for (int q = 0; q < SLOTS; q++) begin
      logic [COL_W-1:0] col;
      col = COL_W'(pos[q] >> 8);
      for (int t = 0; t < CIRCS; t++) begin
        k1_check_q[CIRCS*q+t] <= {circ_row(col, 2'(t)), pos[q][7:0] - circ_shift(col, 2'(t))};
        k1_check_on_q[CIRCS*q+t] <= present[q];
        k1_member_q[CIRCS*q+t] <= member_q[conf_index_q][q][t];
      end
    end
    k1_live_q    <= live[conf_index_q];
    k1_syn_ok_q  <= (entry.sum1 == s1) && (entry.sum3 == s3);
    k1_empty_q   <= entry.empty;
    k1_closed_q  <= (conf_index_q == '0);
    k1_key_q     <= {score, conf_index_q};
    k1_present_q <= present;
    k1_pos_q     <= pos;
  end

  // Checks left odd after cancelling in pairs, each against the check set
  logic                   k2_valid_q;
  logic                   k2_live_q;
  logic                   k2_syn_ok_q;
  logic                   k2_empty_q;
  logic                   k2_closed_q;
  logic                   k2_supported_q;
  logic [      KEY_W-1:0] k2_key_q;
  logic [      SLOTS-1:0] k2_present_q;
  pos_t [      SLOTS-1:0] k2_pos_q;
  logic [CAND_CHECKS-1:0] k2_added_q;
  logic [CAND_CHECKS-1:0] k2_removed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k2_valid_q <= 1'b0;
    end else begin
      k2_valid_q <= k1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < CAND_CHECKS; e++) begin
      logic others;
      logic earlier;
      logic odd_first;
      others  = 1'b0;
      earlier = 1'b0;
      for (int f = 0; f < CAND_CHECKS; f++) begin
        if ((f != e) && k1_check_on_q[f] && (k1_check_q[f] == k1_check_q[e])) begin
          others = !others;
          if (f < e) earlier = 1'b1;
        end
      end
      odd_first = k1_check_on_q[e] && !others && !earlier;
      k2_added_q[e]   <= odd_first && !k1_member_q[e];
      k2_removed_q[e] <= odd_first && k1_member_q[e];
    end
    k2_live_q    <= k1_live_q;
    k2_syn_ok_q  <= k1_syn_ok_q;
    k2_empty_q   <= k1_empty_q;
    k2_closed_q  <= k1_closed_q;
    k2_key_q     <= k1_key_q;
    k2_present_q <= k1_present_q;
    k2_pos_q     <= k1_pos_q;
  end

  // Every present position with three of its four checks in U
  always_ff @(posedge clk) begin
    logic supported;
    supported = 1'b1;
    for (int q = 0; q < SLOTS; q++) begin
      if (k1_present_q[q] && ($countones(k1_member_q[CIRCS*q+:CIRCS]) < SUPPORT_CHECKS)) begin
        supported = 1'b0;
      end
    end
    k2_supported_q <= supported;
  end

  // Count within the limit, or support of every position
  logic               k3_valid_q;
  logic               k3_live_q;
  logic               k3_syn_ok_q;
  logic               k3_empty_q;
  logic               k3_closed_q;
  logic               k3_supported_q;
  logic [  KEY_W-1:0] k3_key_q;
  logic [  SLOTS-1:0] k3_present_q;
  pos_t [  SLOTS-1:0] k3_pos_q;
  logic [DELTA_W-1:0] k3_added_q;
  logic [DELTA_W-1:0] k3_removed_q;
  logic [U_COUNT_W:0] k3_count;
  logic [U_COUNT_W:0] k3_allowed;
  logic [U_COUNT_W:0] k3_support_allowed;
  logic               k3_in_limit;
  logic               k3_in_support;
  logic               k3_explained;
  logic               k3_checked;
  logic               k3_standin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k3_valid_q <= 1'b0;
    end else begin
      k3_valid_q <= k2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    k3_added_q     <= DELTA_W'($countones(k2_added_q));
    k3_removed_q   <= DELTA_W'($countones(k2_removed_q));
    k3_live_q      <= k2_live_q;
    k3_syn_ok_q    <= k2_syn_ok_q;
    k3_empty_q     <= k2_empty_q;
    k3_closed_q    <= k2_closed_q;
    k3_supported_q <= k2_supported_q;
    k3_key_q       <= k2_key_q;
    k3_present_q   <= k2_present_q;
    k3_pos_q       <= k2_pos_q;
  end

  // Removed checks are members of U, so the count never goes below zero
  assign k3_count = (U_COUNT_W + 1)'(u_count) + (U_COUNT_W + 1)'(k3_added_q);
  assign k3_allowed = (U_COUNT_W + 1)'(check_limit) + (U_COUNT_W + 1)'(k3_removed_q);
  assign k3_support_allowed = (U_COUNT_W + 1)'(SUPPORT_LIMIT) + (U_COUNT_W + 1)'(k3_removed_q);
  assign k3_in_limit = k3_count <= k3_allowed;
  assign k3_in_support = k3_supported_q && (k3_count <= k3_support_allowed);
  assign k3_explained = k3_closed_q && explained;
  assign k3_checked = k3_valid_q && k3_live_q && k3_syn_ok_q && (k3_in_limit || k3_in_support || k3_explained);

  // Wrong parity bits can leave the right closed form past both limits, so
  // it is held as the choice until a candidate passes the LDPC test. The
  // closed form retires first.
  assign k3_standin = k3_valid_q && k3_live_q && k3_syn_ok_q && k3_closed_q && !k3_checked;

  // Least key among the checked candidates, else the closed form. An
  // explained closed form settles the choice, and no trial replaces it.
  logic              best_found_q;
  logic              best_settled_q;
  logic              best_standin_q;
  logic              best_empty_q;
  logic [ KEY_W-1:0] best_key_q;
  logic [ SLOTS-1:0] best_present_q;
  pos_t [ SLOTS-1:0] best_pos_q;
  logic [CAND_W-1:0] retired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found_q   <= 1'b0;
      best_settled_q <= 1'b0;
      best_standin_q <= 1'b0;
      best_empty_q   <= 1'b0;
      best_key_q     <= '0;
      best_present_q <= '0;
      best_pos_q     <= '0;
      retired_q      <= '0;
    end else if (start) begin
      best_found_q   <= 1'b0;
      best_settled_q <= 1'b0;
      best_standin_q <= 1'b0;
      best_empty_q   <= 1'b0;
      retired_q      <= '0;
    end else if (k3_valid_q) begin
      retired_q <= retired_q + 1'b1;
      if (!best_settled_q
          && ((k3_checked && (!best_found_q || best_standin_q || (k3_key_q < best_key_q)))
          || (k3_standin && !best_found_q))) begin
        best_found_q   <= 1'b1;
        best_settled_q <= k3_checked && k3_explained;
        best_standin_q <= k3_standin;
        best_empty_q   <= k3_empty_q;
        best_key_q     <= k3_key_q;
        best_present_q <= k3_present_q;
        best_pos_q     <= k3_pos_q;
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  // An abort ends the search without a decision. Candidates still coming
  // from the solver are collected, and no read follows them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (start) begin
      aborted_q <= 1'b0;
    end else if (abort) begin
      aborted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SEL_IDLE;
      collected_q  <= '0;
      conf_index_q <= '0;
    end else if (start) begin
      state_q      <= SEL_COLLECT;
      collected_q  <= '0;
      conf_index_q <= '0;
    end else begin
      case (state_q)
        SEL_COLLECT: begin
          if (cand_valid) begin
            collected_q <= collected_q + 1'b1;
            if (int'(collected_q) == CANDS - 1) begin
              state_q <= (abort || aborted_q) ? SEL_IDLE : SEL_SCORE;
            end
          end
        end
        SEL_SCORE: begin
          if (abort) state_q <= SEL_IDLE;
          else if (score_end && explain_ready) state_q <= SEL_CONFIRM;
        end
        SEL_CONFIRM: begin
          if (conf_feed) conf_index_q <= conf_index_q + 1'b1;
          if (abort) state_q <= SEL_IDLE;
          else if (k3_valid_q && (int'(retired_q) == CANDS - 1)) state_q <= SEL_DONE;
        end
        SEL_DONE: begin
          state_q <= SEL_IDLE;
        end
        default: begin
        end
      endcase
    end
  end

  assign idle        = (state_q == SEL_IDLE);
  assign done        = (state_q == SEL_DONE);
  assign found       = best_found_q;
  assign found_empty = best_empty_q;

  // Corrected positions in ascending order, unused ones last
  always_comb begin
    pos_t [SLOTS-1:0] sorted;
    pos_t             swap;
    swap = '0;
    for (int q = 0; q < SLOTS; q++) begin
      sorted[q] = best_present_q[q] ? best_pos_q[q] : NO_POSITION;
    end
    if (sorted[1] < sorted[0]) begin
      swap = sorted[0];
      sorted[0] = sorted[1];
      sorted[1] = swap;
    end
    if (sorted[2] < sorted[1]) begin
      swap = sorted[1];
      sorted[1] = sorted[2];
      sorted[2] = swap;
    end
    if (sorted[1] < sorted[0]) begin
      swap = sorted[0];
      sorted[0] = sorted[1];
      sorted[1] = swap;
    end
    corr = sorted;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Syndromes of the chosen positions, from the positions themselves
  function automatic logic [GF_M-1:0] alpha_power(int exponent);
    logic [GF_M-1:0] result;
    logic [GF_M-1:0] base;
    result = GF_M'(1);
    base   = GF_M'(2);
    for (int b = 0; b < GF_M; b++) begin
      if (exponent[b]) result = azr_gf_pkg::gf_mul(result, base);
      base = azr_gf_pkg::gf_mul(base, base);
    end
    return result;
  endfunction

  logic [GF_M-1:0] corr_s1;
  logic [GF_M-1:0] corr_s3;

  always_comb begin
    corr_s1 = '0;
    corr_s3 = '0;
    for (int q = 0; q < SLOTS; q++) begin
      if (corr[q] != NO_POSITION) begin
        corr_s1 = corr_s1 ^ alpha_power(LAST_POS - int'(corr[q]));
        corr_s3 = corr_s3 ^ alpha_power((3 * (LAST_POS - int'(corr[q]))) % 65535);
      end
    end
  end

  // A correction must leave both syndromes zero
  a_found_zeroes_syndromes :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && found |-> (corr_s1 == s1) && (corr_s3 == s3))
  else $error("azr_outer_select: correction leaves a nonzero syndrome");

  a_corr_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && found |-> (corr[0] < corr[1] || corr[1] == NO_POSITION)
      && (corr[1] < corr[2] || corr[2] == NO_POSITION))
  else $error("azr_outer_select: corrected positions not ascending");

  a_corr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && found |-> (corr[0] <= pos_t'(LAST_POS) || found_empty))
  else $error("azr_outer_select: corrected position out of range");

  // Candidate indexes run to 31 and the rows to 16. Reads past row 16 are
  // made only in clocks whose value is dropped.
  a_candidate_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(cand_valid && (state_q == SEL_COLLECT)) || (int'(cand.index) < CANDS))
      && (!((state_q == SEL_SCORE) && (int'(req_slot_q) < ROOT_REQS)) || (int'(req_cand) < CANDS))
      && (!l1_valid_q || (int'(l1_cand_q) < CANDS))
      && (!rsp_fire || (int'(rsp_side[SIDE_W-1-:CAND_W]) < CANDS))
      && (!conf_feed || (int'(conf_index_q) < CANDS)))
  else $error("azr_outer_select: candidate row past the end of the table");

  // The code tables of circ_row and circ_shift have BLOCK_COLS columns, fewer
  // than a column field can name.
  a_code_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      conf_feed && live[conf_index_q] |-> (!entry.has_entry || (int'(entry.entry_pos) < BLOCK_COLS * Z))
      && ((entry.roots == 2'd0) || (int'(entry.root_pos[0]) < BLOCK_COLS * Z))
      && ((entry.roots != 2'd2) || (int'(entry.root_pos[1]) < BLOCK_COLS * Z)))
  else $error("azr_outer_select: candidate position beyond the code's columns");

  a_table_index :
  assert property (@(posedge clk) disable iff (!rst_n) conf_feed |-> entry.index == conf_index_q)
  else $error("azr_outer_select: candidate table entry in the wrong row");

  a_live_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      conf_feed && live[conf_index_q] |-> entry.valid)
  else $error("azr_outer_select: invalid candidate taken as live");

  a_settle_closed_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      conf_feed && entry.no_trials |-> !entry.has_entry)
  else $error("azr_outer_select: a trial claims to settle the sector");

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> state_q == SEL_SCORE)
  else $error("azr_outer_select: read response outside the score phase");

  a_collect_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> (state_q == SEL_COLLECT) && (cand.index == collected_q))
  else $error("azr_outer_select: candidate record out of order");

  // The empty candidate comes from the closed form and has no position
  a_empty_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      k3_valid_q && k3_live_q && k3_empty_q |-> k3_closed_q && (k3_present_q == '0))
  else $error("azr_outer_select: empty candidate outside the closed form");

  // Only the closed form stands in
  a_standin_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && found && best_standin_q |-> best_key_q[CAND_W-1:0] == '0)
  else $error("azr_outer_select: a trial applied without passing the LDPC test");

  // The closed form held past both limits, and a checked trial taking over
  // from it at a greater score
  c_closed_standin :
  cover property (@(posedge clk) disable iff (!rst_n) k3_standin && !aborted_q);

  c_trial_over_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      k3_checked && best_standin_q && (k3_key_q > best_key_q) && !aborted_q);

  // The explanation scan ends inside the score phase, so it never holds up
  // the confirmation
  a_explain_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SEL_SCORE) && score_end |-> explain_ready)
  else $error("azr_outer_select: explanation scan still running at the end of the score phase");

  a_explain_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (conf_feed || k3_valid_q) && !aborted_q |-> explain_ready)
  else $error("azr_outer_select: confirmation without the explanation result");

  a_settled_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      best_settled_q |-> best_found_q && !best_standin_q && (best_key_q[CAND_W-1:0] == '0))
  else $error("azr_outer_select: the choice settled on other than the closed form");

  a_settled_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      best_settled_q && !start |=> best_settled_q && $stable(
      best_key_q
  ) && $stable(
      best_pos_q
  ) && $stable(
      best_present_q
  ))
  else $error("azr_outer_select: a trial replaced the explained closed form");

  // An explained closed form that settles the choice while a trial passes
  // the count or support test, one that passes neither of those tests, and
  // a closed form with trials behind it that is not explained
  c_settled_over_trial :
  cover property (@(posedge clk) disable iff (!rst_n)
      k3_checked && !k3_closed_q && best_settled_q && !aborted_q);

  c_explained_past_limits :
  cover property (@(posedge clk) disable iff (!rst_n)
      k3_valid_q && k3_live_q && k3_syn_ok_q && k3_explained && !k3_in_limit && !k3_in_support
      && !aborted_q);

  c_closed_not_explained :
  cover property (@(posedge clk) disable iff (!rst_n)
      k3_valid_q && k3_live_q && k3_syn_ok_q && k3_closed_q && !explained && !table_q[0].no_trials
      && !aborted_q);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !abort |=> req_valid && $stable(
      req
  ) && $stable(
      req_side
  ))
  else $error("azr_outer_select: read request changed while waiting");
  // verilator coverage_on
`endif

endmodule
