// ============================================================================
// azr_outer_lrp.sv : least-reliable positions by rank-based merge
// ============================================================================

module azr_outer_lrp
  import azr_pkg::*;
  import azr_outer_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic                in_valid,
    input  pos_t                in_base,
    input  mag_t [WORD_POS-1:0] in_mag,
    input  logic                in_last,
    output logic                done,
    output pos_t [LIST_LEN-1:0] list_pos,
    output mag_t [LIST_LEN-1:0] list_mag
);

  // Words arrive in ascending position order, so a listed entry wins every
  // tie against a new one. Lane j beats lane i of the same word when its
  // magnitude is smaller, or equal at a lower lane.
  localparam int LANE_W = $clog2(WORD_POS);
  localparam int GROUPS = 4;
  localparam int GROUP_LANES = WORD_POS / GROUPS;
  localparam int PART_W = $clog2(GROUP_LANES + 1);
  localparam int RANK_W = LANE_W;
  localparam int KEY_W = MAG_W + 1;  // empty slots hold 128
  localparam logic [KEY_W-1:0] KEY_EMPTY = KEY_W'(1 << MAG_W);

  typedef logic [KEY_W-1:0] key_t;

  // ==========================================================================
  // Ranks within the word
  // ==========================================================================

  logic                                        r1_valid_q;
  logic                                        r1_last_q;
  pos_t                                        r1_base_q;
  mag_t [WORD_POS-1:0]                         r1_mag_q;
  logic [WORD_POS-1:0][GROUPS-1:0][PART_W-1:0] r1_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_last_q  <= 1'b0;
    end else begin
      r1_valid_q <= in_valid && !start;
      r1_last_q  <= in_valid && in_last && !start;
    end
  end

  always_ff @(posedge clk) begin
    r1_base_q <= in_base;
    r1_mag_q  <= in_mag;
    for (int i = 0; i < WORD_POS; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [GROUP_LANES-1:0] beats;
        for (int j = 0; j < GROUP_LANES; j++) begin
          int lane;
          lane     = g * GROUP_LANES + j;
          beats[j] = (in_mag[lane] < in_mag[i]) || ((in_mag[lane] == in_mag[i]) && (lane < i));
        end
        r1_part_q[i][g] <= PART_W'($countones(beats));
      end
    end
  end

  logic                            r2_valid_q;
  logic                            r2_last_q;
  pos_t                            r2_base_q;
  mag_t [WORD_POS-1:0]             r2_mag_q;
  logic [WORD_POS-1:0][RANK_W-1:0] r2_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
      r2_last_q  <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q && !start;
      r2_last_q  <= r1_last_q && !start;
    end
  end

  always_ff @(posedge clk) begin
    r2_base_q <= r1_base_q;
    r2_mag_q  <= r1_mag_q;
    for (int i = 0; i < WORD_POS; i++) begin
      logic [RANK_W-1:0] rank;
      rank = '0;
      for (int g = 0; g < GROUPS; g++) begin
        rank = rank + RANK_W'(r1_part_q[i][g]);
      end
      r2_rank_q[i] <= rank;
    end
  end

  // ==========================================================================
  // Sixteen least of the word, sorted
  // ==========================================================================

  logic                r3_valid_q;
  logic                r3_last_q;
  key_t [LIST_LEN-1:0] r3_key_q;
  pos_t [LIST_LEN-1:0] r3_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid_q <= 1'b0;
      r3_last_q  <= 1'b0;
    end else begin
      r3_valid_q <= r2_valid_q && !start;
      r3_last_q  <= r2_last_q && !start;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < LIST_LEN; s++) begin
      key_t key;
      pos_t pos;
      key = '0;
      pos = '0;
      for (int i = 0; i < WORD_POS; i++) begin
        if (int'(r2_rank_q[i]) == s) begin
          key = key | key_t'(r2_mag_q[i]);
          pos = pos | (r2_base_q | pos_t'(i));
        end
      end
      r3_key_q[s] <= key;
      r3_pos_q[s] <= pos;
    end
  end

  // ==========================================================================
  // Merge into the list
  // ==========================================================================

  // Old entry a lands at a plus the new entries below it, new entry b at b
  // plus the old entries at or below it. Both lists are sorted, so the
  // landing slots are distinct.
  key_t [LIST_LEN-1:0] key_q;
  pos_t [LIST_LEN-1:0] pos_q;
  logic                done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q  <= {LIST_LEN{KEY_EMPTY}};
      pos_q  <= '0;
      done_q <= 1'b0;
    end else if (start) begin
      key_q  <= {LIST_LEN{KEY_EMPTY}};
      pos_q  <= '0;
      done_q <= 1'b0;
    end else if (r3_valid_q) begin
      logic [LIST_LEN-1:0][LIST_LEN-1:0] new_below;  // [old][new]
      logic [LIST_LEN-1:0][LIST_LEN-1:0] old_at;     // [new][old]
      logic [LIST_LEN-1:0][  LIST_W:0] old_slot;
      logic [LIST_LEN-1:0][  LIST_W:0] new_slot;
      for (int a = 0; a < LIST_LEN; a++) begin
        for (int b = 0; b < LIST_LEN; b++) begin
          new_below[a][b] = r3_key_q[b] < key_q[a];
          old_at[b][a]    = !new_below[a][b];
        end
      end
      for (int a = 0; a < LIST_LEN; a++) begin
        old_slot[a] = (LIST_W + 1)'(a) + (LIST_W + 1)'($countones(new_below[a]));
        new_slot[a] = (LIST_W + 1)'(a) + (LIST_W + 1)'($countones(old_at[a]));
      end
      for (int s = 0; s < LIST_LEN; s++) begin
        key_t key;
        pos_t pos;
        key = '0;
        pos = '0;
        for (int a = 0; a < LIST_LEN; a++) begin
          if (int'(old_slot[a]) == s) begin
            key = key | key_q[a];
            pos = pos | pos_q[a];
          end
          if (int'(new_slot[a]) == s) begin
            key = key | r3_key_q[a];
            pos = pos | r3_pos_q[a];
          end
        end
        key_q[s] <= key;
        pos_q[s] <= pos;
      end
      done_q <= r3_last_q;
    end
  end

  assign done = done_q;

  always_comb begin
    for (int s = 0; s < LIST_LEN; s++) begin
      list_pos[s] = pos_q[s];
      list_mag[s] = key_q[s][MAG_W-1:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  logic list_sorted;

  always_comb begin
    list_sorted = 1'b1;
    for (int s = 1; s < LIST_LEN; s++) begin
      if ((key_q[s] < key_q[s-1])
          || ((key_q[s] == key_q[s-1]) && (key_q[s] != KEY_EMPTY) && (pos_q[s] <= pos_q[s-1]))) begin
        list_sorted = 1'b0;
      end
    end
  end

  a_list_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) list_sorted)
  else $error("azr_outer_lrp: list not ordered by reliability and position");

  a_done_full :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> key_q[LIST_LEN-1] != KEY_EMPTY)
  else $error("azr_outer_lrp: list not full at the end of the pass");

  a_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_base[LANE_W-1:0] == '0)
  else $error("azr_outer_lrp: word base not on a word boundary");
  // verilator coverage_on
`endif

endmodule
