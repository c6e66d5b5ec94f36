// ============================================================================
// azr_sched_stop_formal.sv : stop-time unit in a free table environment
// ============================================================================

module azr_sched_stop_formal
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SETS  = RESULT_SETS,
    localparam int TAG_W = $clog2(SETS),

    localparam type set_mask_t = logic [SETS-1:0]
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  azr_cfg_t                   cfg,
    input  set_mask_t [      SETS-1:0] older,
    input  logic      [     SEQ_W-1:0] entry_seq [SETS],
    input  set_mask_t                  candidate,
    input  set_mask_t                  decoding,
    input  set_mask_t                  fresh,
    input  logic                       rx_valid,
    input  logic      [     TAG_W-1:0] rx_tag,
    input  logic      [WORD_IDX_W-1:0] words,
    input  logic                       words_done,
    output set_mask_t                  stop_due,
    output set_mask_t                  stop_near
);

  azr_sched_stop #(
      .SETS(SETS)
  ) u_stop (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .older     (older),
      .entry_seq (entry_seq),
      .candidate (candidate),
      .decoding  (decoding),
      .fresh     (fresh),
      .rx_valid  (rx_valid),
      .rx_tag    (rx_tag),
      .words     (words),
      .words_done(words_done),
      .stop_due  (stop_due),
      .stop_near (stop_near)
  );

`ifdef FORMAL
  logic                       started = 1'b0;
  logic      [           1:0] quiet_q;
  logic      [          15:0] allow_q;
  logic      [WORD_IDX_W-1:0] words_q;
  logic                       rx_valid_q;
  logic                       done_q;
  logic      [     TAG_W-1:0] rx_tag_q;
  logic      [     SEQ_W-1:0] seq_q          [SETS];
  set_mask_t [      SETS-1:0] older_q;
  set_mask_t                  fresh_q;
  logic      [           1:0] gap_q;
  set_mask_t                  cand_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q    <= '0;
      allow_q    <= '0;
      words_q    <= '0;
      rx_valid_q <= 1'b0;
      done_q     <= 1'b0;
      rx_tag_q   <= '0;
      older_q    <= '0;
      fresh_q    <= '0;
      gap_q      <= '0;
      cand_q     <= '0;
      for (int i = 0; i < SETS; i++) begin
        seq_q[i] <= '0;
      end
    end else begin
      if (quiet_q != 2'd3) begin
        quiet_q <= quiet_q + 1'b1;
      end
      allow_q    <= cfg.latency_allow;
      words_q    <= words;
      rx_valid_q <= rx_valid;
      done_q     <= words_done;
      rx_tag_q   <= rx_tag;
      older_q    <= older;
      fresh_q    <= fresh;
      gap_q      <= (fresh != '0) ? 2'd3 : ((gap_q != '0) ? gap_q - 1'b1 : gap_q);
      cand_q     <= candidate;
      for (int i = 0; i < SETS; i++) begin
        seq_q[i] <= entry_seq[i];
      end
    end
  end

  // The environment follows the sector table and the intake. Right after
  // reset the table is empty and no marker, sector or word arrives. Markers come one at a time and
  // at least four clocks apart, since a sector of fewer beats is truncated
  // and is never a candidate. The allowance holds, a
  // sequence number changes only with a marker for its entry, a new entry
  // is older than none and is the only one others become older than, an
  // entry stops being older than another only when it is given away, and
  // the word count rises one word at a time or restarts at 0, where a new
  // sector begins. A sector is received from the clock after its marker
  // until the clock after its last word is stored.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (int'(rx_tag) < SETS);
    assume (int'(words) <= SECTOR_WORDS);
    if (rst_n) begin
      assume ((fresh & (fresh - 1'b1)) == '0);
      // Lemma for the induction: the unit's marker stage is the one seen here
      l_fresh : assert (u_stop.fresh_1_q == fresh_q);
      if (gap_q != '0) begin
        assume (fresh == '0);
      end
      if (quiet_q != 2'd0) begin
        assume (cfg.latency_allow == allow_q);
        for (int i = 0; i < SETS; i++) begin
          if (!fresh_q[i]) begin
            assume (entry_seq[i] == seq_q[i]);
          end else begin
            assume (older[i] == '0);
          end
          for (int j = 0; j < SETS; j++) begin
            if (older[i][j] && !older_q[i][j]) begin
              assume (fresh_q[j]);
            end
            if (!older[i][j] && older_q[i][j]) begin
              assume (fresh_q[i]);
            end
          end
          // A sector truncated within three beats of its marker is never a
          // candidate, and any other new sector stays one through its
          // first pass.
          if ((u_stop.fresh_2_q[i] || u_stop.fresh_3_q[i]) && cand_q[i] && !fresh[i]) begin
            assume (candidate[i]);
          end
        end
      end
      if (quiet_q != 2'd3) begin
        assume (!rx_valid && (fresh == '0) && (words == '0) && !words_done && (candidate == '0)
                && (decoding == '0));
      end else begin
        assume ((words == '0) || (words == words_q) || (words == words_q + 1'b1));
        if (rx_valid && (!rx_valid_q || (rx_tag != rx_tag_q))) begin
          assume ((words == '0) && fresh_q[rx_tag]);
        end
        if (fresh_q != '0) begin
          assume (words == '0);
        end
        if (done_q && rx_valid) begin
          assume (rx_tag != rx_tag_q);
        end
      end
    end
  end
`endif

endmodule
