// ============================================================================
// azr_sched_mask.sv : segment mask of a cut pass in the hand-off
// ============================================================================

module azr_sched_mask
  import azr_pkg::*;
  import azr_sched_pkg::*;
#(
    parameter  int SETS    = RESULT_SETS,
    parameter  int ARRAY_W = 2,
    localparam int TAG_W   = $clog2(SETS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input sect_t                                 entry          [SETS],
    input sect_t                                 entry_next     [SETS],
    input logic          [   SETS-1:0][SETS-1:0] older,
    input logic                                  rx_valid,
    input logic          [  TAG_W-1:0]           rx_tag,
    input logic          [   SETS-1:0][SETS-1:0] stop_hit,
    input logic          [   SETS-1:0]           stop_due,
    input logic          [   SETS-1:0]           buf_full_oh,
    input logic          [   SETS-1:0]           job_offered,
    input logic          [   SETS-1:0]           job_start,
    input logic                                  new_valid,
    input logic          [   SETS-1:0]           new_oh,
    input logic                                  done_take,
    input azr_job_done_t                         job_done,
    input logic          [   SETS-1:0]           handoff_take_oh,
    input logic                                  handoff_valid,
    input azr_handoff_t                          handoff,
    input logic          [   SETS-1:0]           park,
    input logic          [   SETS-1:0]           withdrawn,
    input logic          [ARRAY_W-1:0]           park_smp       [SETS],
    input logic                                  offer_valid,
    input azr_job_t                              offer
);

  localparam logic [SEG_W:0] JOBS_ALL = (SEG_W + 1)'(SEGMENTS);

  typedef logic [SEGMENTS-1:0] seg_mask_t;

  // ==========================================================================
  // Completions of the current pass
  // ==========================================================================

  // A pass begins when an entry enters SECT_PASS, or when a marker gives the
  // entry to a new sector while it is still in SECT_PASS for the old one.
  seg_mask_t           done_q   [SETS];
  logic      [SEG_W:0] count_q  [SETS];
  seg_mask_t           report_q;
  seg_mask_t           report   [SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        done_q[i]  <= '0;
        count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if ((entry_next[i].state == SECT_PASS)
            && ((entry[i].state != SECT_PASS) || (new_valid && new_oh[i]))) begin
          done_q[i]  <= '0;
          count_q[i] <= '0;
        end else if (done_take && (job_done.tag == SET_SEL_W'(i))) begin
          done_q[i][job_done.seg] <= 1'b1;
          count_q[i]              <= count_q[i] + 1'b1;
        end
      end
    end
  end

  // A sector that leaves on a stop time after the first completion of its
  // pass reports the segments completed, every other one all segments.
  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      if (((entry[i].reason == RSN_LATENCY) || ((entry[i].reason == RSN_BUF_FULL)
          && entry[i].overflow)) && (count_q[i] != '0) && (count_q[i] != JOBS_ALL)) begin
        report[i] = done_q[i];
      end else begin
        report[i] = '1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '1;
    end else begin
      for (int i = 0; i < SETS; i++) begin
        if (handoff_take_oh[i]) begin
          report_q <= report[i];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic            p_handoff_mask;
  logic            p_entry_mask;
  logic [SETS-1:0] entry_ok;
  logic [SETS-1:0] table_ok;
  logic            p_table;
  logic            p_order;
  logic            p_receiving;
  logic            p_park;
  logic            p_park_array;

  assign p_handoff_mask = !(handoff_valid && !handoff.status_only) || (handoff.seg_mask == report_q);

  // Lemmas for the induction: each entry agrees with the completions seen,
  // an entry holds an array while it decodes unless it is a buffer-full
  // victim whose run goes on, and the age order is strict and total over
  // the entries in use.
  always_comb begin
    entry_ok = '1;
    table_ok = '1;
    for (int i = 0; i < SETS; i++) begin
      case (entry[i].state)
        SECT_PASS: begin
          if ((entry[i].seg_done != done_q[i]) || (entry[i].jobs_done != count_q[i])
              || (entry[i].jobs_done >= JOBS_ALL) || (entry[i].seg_mask != '1)) begin
            entry_ok[i] = 1'b0;
          end
        end
        SECT_WAIT_RUN, SECT_RUN, SECT_DECIDE: begin
          if ((count_q[i] != JOBS_ALL) || (entry[i].seg_mask != '1)) begin
            entry_ok[i] = 1'b0;
          end
        end
        SECT_RETIRED: begin
          if (!entry[i].truncated && (entry[i].seg_mask != report[i])) begin
            entry_ok[i] = 1'b0;
          end
          if (entry[i].has_smp) begin
            table_ok[i] = 1'b0;
          end
        end
        SECT_FREE, SECT_OUTPUT: begin
          if (entry[i].has_smp) begin
            table_ok[i] = 1'b0;
          end
        end
        default: table_ok[i] = 1'b0;
      endcase
      if (((count_q[i] == '0) != (done_q[i] == '0)) || (count_q[i] > JOBS_ALL)) begin
        entry_ok[i] = 1'b0;
      end
      if ((entry[i].buf_full && (entry[i].has_smp || (entry[i].state == SECT_PASS)
          || (entry[i].state == SECT_WAIT_RUN) || (entry[i].state == SECT_DECIDE)))
          || (((entry[i].state == SECT_PASS)
          || (entry[i].state == SECT_WAIT_RUN) || (entry[i].state == SECT_RUN)
          || (entry[i].state == SECT_DECIDE)) && !entry[i].has_smp && !entry[i].buf_full
          && !(entry[i].overflow && ((entry[i].state == SECT_RUN)
          || (entry[i].state == SECT_DECIDE))))) begin
        table_ok[i] = 1'b0;
      end
    end
  end

  assign p_entry_mask = &entry_ok;

  // A stopped sector whose started jobs have drained, chosen as the
  // buffer-full victim in the same clock
  logic [SETS-1:0] drain_buf_full;

  always_comb begin
    for (int i = 0; i < SETS; i++) begin
      drain_buf_full[i] = buf_full_oh[i] && entry[i].stopped && (entry[i].state == SECT_PASS)
          && (entry[i].jobs_started != '0) && (entry[i].jobs_done == entry[i].jobs_started)
          && !job_offered[i] && !job_start[i];
    end
  end
  assign p_table = &table_ok;

  // The sector being received is the youngest, so no stop is computed for it.
  always_comb begin
    p_receiving = 1'b1;
    if (rx_valid) begin
      if ((int'(rx_tag) >= SETS) || (entry[rx_tag].state != SECT_PASS) || !entry[rx_tag].has_smp
          || entry[rx_tag].stopped || entry[rx_tag].truncated || entry[rx_tag].buf_full
          || entry[rx_tag].overflow
          || entry[rx_tag].ran || (entry[rx_tag].jobs_issued >= JOBS_ALL)
          || (older[rx_tag] != '0) || (stop_hit[rx_tag] != '0) || stop_due[rx_tag]) begin
        p_receiving = 1'b0;
      end
    end
    for (int i = 0; i < SETS; i++) begin
      if ((entry[i].state == SECT_FREE) && entry[i].has_smp) begin
        p_receiving = 1'b0;
      end
    end
  end

  always_comb begin
    p_order = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      for (int j = 0; j < SETS; j++) begin
        if (i != j) begin
          if (older[i][j] && older[j][i]) begin
            p_order = 1'b0;
          end
          if ((entry[i].state != SECT_FREE) && (entry[j].state != SECT_FREE)
              && !older[i][j] && !older[j][i]) begin
            p_order = 1'b0;
          end
          for (int k = 0; k < SETS; k++) begin
            if (older[i][j] && older[j][k] && (k != i) && !older[i][k]) begin
              p_order = 1'b0;
            end
          end
        end
      end
    end
  end

  // A parked later-pass job belongs to its sector's present pass, was
  // counted as offered and has not started, and is not offered meanwhile.
  // It is dropped in the clock after its sector's pass is withdrawn. An
  // offered job is a later-pass job exactly when its sector has completed an
  // end pass, a later-pass job offered has been counted, and no later pass
  // has more jobs started than offered. The parked job reads its sector's
  // array, which follows from the offer that was parked, so the induction
  // states it only with the owner lemmas of the offered job.
  always_comb begin
    p_park       = 1'b1;
    p_park_array = 1'b1;
    for (int i = 0; i < SETS; i++) begin
      if (park[i] && !withdrawn[i]
          && (!entry[i].has_smp || (park_smp[i] != ARRAY_W'(entry[i].smp)))) begin
        p_park_array = 1'b0;
      end
      if (park[i] && !withdrawn[i] && ((entry[i].state != SECT_PASS) || !entry[i].ran
          || (entry[i].jobs_started >= entry[i].jobs_issued)
          || (offer_valid && (offer.tag == SET_SEL_W'(i))))) begin
        p_park = 1'b0;
      end
      if (offer_valid && (offer.tag == SET_SEL_W'(i)) && !withdrawn[i]
          && (offer.first == entry[i].ran)) begin
        p_park = 1'b0;
      end
      if (entry[i].ran && (entry[i].state == SECT_PASS)
          && ((entry[i].jobs_started > entry[i].jobs_issued)
          || (offer_valid && (offer.tag == SET_SEL_W'(i)) && !offer.first
          && (entry[i].jobs_started >= entry[i].jobs_issued)))) begin
        p_park = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef AZR_SCHED_MASK
      a_handoff_mask : assert (p_handoff_mask);
      a_entry_mask : assert (p_entry_mask);
`endif
      a_table : assert (p_table);
      a_order : assert (p_order);
      a_receiving : assert (p_receiving);
      a_park : assert (p_park);
`ifdef AZR_OWN_JOBS
      a_park_array : assert (p_park_array);
`endif
`ifdef AZR_MASK_FAULT
      c_drain_buf_full : cover (|drain_buf_full);
`else
      c_cut_pass : cover (handoff_valid && !handoff.status_only && (handoff.seg_mask != '1));
`endif
    end
  end
`else
  a_handoff_mask :
  assert property (@(posedge clk) disable iff (!rst_n) p_handoff_mask)
  else $error("azr_sched_mask: hand-off mask %h, %h expected", handoff.seg_mask, report_q);

  a_entry_mask :
  assert property (@(posedge clk) disable iff (!rst_n) p_entry_mask)
  else $error("azr_sched_mask: entry mask apart from the completions of its pass");

  a_table :
  assert property (@(posedge clk) disable iff (!rst_n) p_table)
  else $error("azr_sched_mask: sample array held by an entry that does not decode");

  a_receiving :
  assert property (@(posedge clk) disable iff (!rst_n) p_receiving)
  else $error("azr_sched_mask: sector being received not the youngest in decoding");

  a_park :
  assert property (@(posedge clk) disable iff (!rst_n) p_park)
  else $error("azr_sched_mask: parked job apart from its sector's pass");

  a_park_array :
  assert property (@(posedge clk) disable iff (!rst_n) p_park_array)
  else $error("azr_sched_mask: parked job on an array its sector does not hold");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_order)
  else $error("azr_sched_mask: age order of the entries not strict and total");

  c_cut_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff.status_only && (handoff.seg_mask != '1));
  c_drain_buf_full :
  cover property (@(posedge clk) disable iff (!rst_n) |drain_buf_full);
`endif

endmodule

bind azr_sched azr_sched_mask #(
    .SETS   (SETS),
    .ARRAY_W(ARRAY_W)
) u_mask (
    .clk            (clk),
    .rst_n          (rst_n),
    .entry          (sect_q),
    .entry_next     (u_table.sect_d),
    .older          (older_q),
    .rx_valid       (rx_valid_q),
    .rx_tag         (rx_tag_q),
    .stop_hit       (u_stop.hit),
    .stop_due       (stop_due),
    .buf_full_oh    (buf_full_oh),
    .job_offered    (job_offered),
    .job_start      (job_start),
    .new_valid      (marker && !untracked),
    .new_oh         (new_oh),
    .done_take      (job_done_take),
    .job_done       (job_done),
    .handoff_take_oh(handoff_take_oh),
    .handoff_valid  (handoff_valid),
    .handoff        (handoff),
    .park           (u_dispatch.park_q),
    .withdrawn      (withdraw),
    .park_smp       (u_dispatch.park_smp_q),
    .offer_valid    (job_valid),
    .offer          (job)
);
