// ============================================================================
// azr_output_formal.sv : output framer order, lengths and stream rules
// ============================================================================

module azr_output_formal
  import azr_pkg::*;
  import azr_output_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  azr_cfg_t                        cfg,
    input  logic                            req_valid,
    input  azr_frame_req_t                  req,
    input  logic                            pick_first,
    input  logic                            pick_second,
    input  logic                            rearm,
    input  logic                            hold,
    input  logic                            dat_rd_ready,
    input  logic                            led_rd_ready,
    input  logic                            lel_rd_ready,
    input  logic           [DAT_WIDE_W-1:0] dat_rsp_data,
    input  logic           [LED_WORD_W-1:0] led_rsp_data,
    input  logic           [LEL_WORD_W-1:0] lel_rsp_data,
    input  logic                            m_axis_tready,
    output logic                            frame_started,
    output logic                            frame_ended,
    output logic                            pair_released
);

  localparam int HELD_W = $clog2(RESULT_SETS + 1);
  localparam int MARK_W = 2;
  localparam int JOBS = RESULT_SETS;
  localparam int JOB_PTR_W = $clog2(JOBS);
  localparam int SLOT_W = 4;

  localparam logic [BEAT_W-1:0] SECTOR_END = BEAT_W'(SECTOR_BEATS - 1);
  localparam logic [BEAT_W-1:0] LLR_END = BEAT_W'(LLR_BEATS);
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(RESULT_SETS);

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Requests carry consecutive sequence numbers from 0 after reset. A request
  // other than a status-only one holds a result set until the framer frees
  // it, and the scheduler has RESULT_SETS of them. Status-only frames never
  // ask for an LLR frame. No request is abandoned, and presentation is held
  // by a free input.
  typedef enum logic [MARK_W-1:0] {
    MARK_NONE,
    MARK_FIRST,
    MARK_SECOND
  } mark_e;

  logic           [ SEQ_W-1:0] in_seq_q;
  logic           [HELD_W-1:0] held_q;
  logic                        frame_valid;
  logic                        frame_ready;
  azr_frame_req_t              frame;
  logic                        accept;
  logic                        set_free_valid;
  logic                        first_chosen;
  logic                        second_chosen;
  mark_e                       in_mark;

  assign in_mark = (pick_first && !first_chosen) ? MARK_FIRST
      : (pick_second && first_chosen && !second_chosen) ? MARK_SECOND : MARK_NONE;

  // The proofs number requests by their mark alone. The framer copies the
  // sequence number and never compares it, so ordering two marked requests
  // among unmarked ones orders every pair.
  always_comb begin
    frame = req;
`ifdef FORMAL
    frame.status.seq = SEQ_W'(in_mark);
`else
    frame.status.seq = in_seq_q;
`endif
    frame.llr_frame = req.llr_frame && !req.status_only;
  end

  assign frame_valid = req_valid && (req.status_only || (held_q != HELD_MAX));
  assign accept      = frame_valid && frame_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq_q <= '0;
      held_q   <= '0;
    end else begin
      if (accept) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      held_q <= held_q + HELD_W'(accept && !frame.status_only) - HELD_W'(set_free_valid);
    end
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================

  // The sector buffer answers every read 2 clocks after it is taken, with
  // data left free.
  logic                  dat_rd_valid;
  logic                  led_rd_valid;
  logic                  lel_rd_valid;
  logic [BUF_RD_LAT-1:0] dat_pipe_q;
  logic [BUF_RD_LAT-1:0] led_pipe_q;
  logic [BUF_RD_LAT-1:0] lel_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_pipe_q <= '0;
      led_pipe_q <= '0;
      lel_pipe_q <= '0;
    end else begin
      dat_pipe_q <= {dat_pipe_q[BUF_RD_LAT-2:0], dat_rd_valid && dat_rd_ready};
      led_pipe_q <= {led_pipe_q[BUF_RD_LAT-2:0], led_rd_valid && led_rd_ready};
      lel_pipe_q <= {lel_pipe_q[BUF_RD_LAT-2:0], lel_rd_valid && lel_rd_ready};
    end
  end

  // ==========================================================================
  // Framer
  // ==========================================================================

  logic                               m_axis_tvalid;
  logic               [        127:0] m_axis_tdata;
  logic                               m_axis_tlast;
  logic                               m_axis_tuser;
  logic                               m_axis_tdest;
  logic                               present_valid;
  // Outputs outside the properties
  /* verilator lint_off UNUSEDSIGNAL */
  azr_set_wide_addr_t                 dat_rd;
  azr_set_addr_t                      led_rd;
  azr_set_addr_t                      lel_rd;
  logic               [SET_SEL_W-1:0] set_free_tag;
  logic               [SET_SEL_W-1:0] present_tag;
  azr_events_t                        events;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               busy;

  azr_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .frame_valid   (frame_valid),
      .frame_ready   (frame_ready),
      .frame         (frame),
      .abandon_valid (1'b0),
      .abandon_tag   ('0),
      .present_hold  (hold),
      .dat_rd_valid  (dat_rd_valid),
      .dat_rd_ready  (dat_rd_ready),
      .dat_rd        (dat_rd),
      .dat_rsp_valid (dat_pipe_q[BUF_RD_LAT-1]),
      .dat_rsp_data  (dat_rsp_data),
      .led_rd_valid  (led_rd_valid),
      .led_rd_ready  (led_rd_ready),
      .led_rd        (led_rd),
      .led_rsp_valid (led_pipe_q[BUF_RD_LAT-1]),
      .led_rsp_data  (led_rsp_data),
      .lel_rd_valid  (lel_rd_valid),
      .lel_rd_ready  (lel_rd_ready),
      .lel_rd        (lel_rd),
      .lel_rsp_valid (lel_pipe_q[BUF_RD_LAT-1]),
      .lel_rsp_data  (lel_rsp_data),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tdest  (m_axis_tdest),
      .present_valid (present_valid),
      .present_tag   (present_tag),
      .set_free_valid(set_free_valid),
      .set_free_tag  (set_free_tag),
      .events        (events),
      .busy          (busy)
  );

  // ==========================================================================
  // Stream observer
  // ==========================================================================

  // Each TDEST counts the beats taken of its frame in progress and keeps
  // that frame's mark.
  function automatic mark_e mark_of(logic [SEQ_W-1:0] value);
`ifdef FORMAL
    return (value[MARK_W-1:0] == MARK_FIRST) ? MARK_FIRST
        : (value[MARK_W-1:0] == MARK_SECOND) ? MARK_SECOND : MARK_NONE;
`else
    return (first_q.chosen && (value == first_q.seq)) ? MARK_FIRST
        : (second_q.chosen && (value == second_q.seq)) ? MARK_SECOND : MARK_NONE;
`endif
  endfunction

  logic                           take;
  logic                           start;
  logic                           dest;
  mark_e                          out_mark;
  mark_e                          frame_mark;
  logic  [       1:0][BEAT_W-1:0] count_q;
  mark_e [       1:0]             cur_mark_q;
  logic  [BEAT_W-1:0]             idx;
  logic                           stall_q;
  logic  [     127:0]             data_q;
  logic                           last_q;
  logic                           user_q;
  logic                           dest_q;
  logic                           hold_q;
  logic                           sector_due_q;
  logic                           llr_due_q;

  assign take       = m_axis_tvalid && m_axis_tready;
  assign dest       = m_axis_tdest;
  assign idx        = count_q[dest];
  assign start      = take && (idx == '0);
  assign out_mark   = mark_of(m_axis_tdata[SEQ_W-1:0]);
  assign frame_mark = (idx == '0) ? out_mark : cur_mark_q[dest];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      cur_mark_q   <= {MARK_NONE, MARK_NONE};
      stall_q      <= 1'b0;
      hold_q       <= 1'b0;
      sector_due_q <= 1'b0;
      llr_due_q    <= 1'b0;
    end else begin
      stall_q      <= m_axis_tvalid && !m_axis_tready;
      hold_q       <= hold;
      sector_due_q <= u_output.out_load && u_output.sec_ok;
      llr_due_q    <= u_output.out_load && !u_output.sec_ok && u_output.llr_offer;
      if (take) begin
        count_q[dest] <= m_axis_tlast ? '0 : idx + 1'b1;
      end
      if (start) begin
        cur_mark_q[dest] <= out_mark;
      end
    end
  end

  always_ff @(posedge clk) begin
    data_q <= m_axis_tdata;
    last_q <= m_axis_tlast;
    user_q <= m_axis_tuser;
    dest_q <= m_axis_tdest;
  end

  // ==========================================================================
  // Tracked pair
  // ==========================================================================

  // Two requests, chosen freely in request order, are followed through the
  // framer. Since any pair may be chosen, their properties hold for all.
  typedef struct packed {
    logic             chosen;
    logic             status_only;
    logic             llr;
    logic             sector_out;   // first TDEST 0 beat taken
    logic             sector_end;   // last TDEST 0 beat taken
    logic             llr_out;      // LLR header taken
    logic [SEQ_W-1:0] seq;
  } tracked_t;

  tracked_t first_q;
  tracked_t second_q;
  logic     first_done;
  logic     second_done;
  logic     release_pair;

  assign first_chosen  = first_q.chosen;
  assign second_chosen = second_q.chosen;
  assign first_done    = first_q.sector_end && (first_q.llr_out || !first_q.llr);
  assign second_done   = second_q.sector_end && (second_q.llr_out || !second_q.llr);
  assign release_pair  = rearm && first_q.chosen && second_q.chosen && first_done && second_done;

  function automatic tracked_t track(tracked_t t, mark_e m);
    tracked_t result;
    result = t;
    if (take && !dest && (frame_mark == m)) begin
      result.sector_out = 1'b1;
      result.sector_end = t.sector_end || m_axis_tlast;
    end
    if (start && dest && (out_mark == m)) begin
      result.llr_out = 1'b1;
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
    end else if (release_pair) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      if (accept && (in_mark == MARK_FIRST)) begin
        first_q             <= '0;
        first_q.chosen      <= 1'b1;
        first_q.status_only <= frame.status_only;
        first_q.llr         <= frame.llr_frame;
        first_q.seq         <= in_seq_q;
      end else begin
        first_q <= track(first_q, MARK_FIRST);
      end
      if (accept && (in_mark == MARK_SECOND)) begin
        second_q             <= '0;
        second_q.chosen      <= 1'b1;
        second_q.status_only <= frame.status_only;
        second_q.llr         <= frame.llr_frame;
        second_q.seq         <= in_seq_q;
      end else begin
        second_q <= track(second_q, MARK_SECOND);
      end
    end
  end

  assign frame_started = start;
  assign frame_ended   = take && m_axis_tlast;
  assign pair_released = release_pair;

  // ==========================================================================
  // Frames in flight
  // ==========================================================================

  // Each frame not yet started on the stream sits in one slot. The slots of
  // sector frames, in the order they leave, are the output register, the
  // two descriptors and the two requests. Those of LLR frames are the output
  // register, the two LLR descriptors and the five LLR jobs. A descriptor
  // whose status beat has been made is in no slot. The induction needs this
  // map, since the frame counters take thousands of clocks to wrap.
  localparam int SEC_SLOTS = 5;
  localparam int LLR_SLOTS = 3 + JOBS;

  typedef struct packed {
    logic  valid;
    mark_e mark;
    logic  status_only;
    logic  llr;
  } slot_t;

  slot_t                          sec_slot    [SEC_SLOTS];
  slot_t                          llr_slot    [LLR_SLOTS];
  // Only the flags and the sequence number of the beat in the register count
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                          out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           out_valid;
  logic           [   BEAT_W-1:0] sec_made;
  logic           [   BEAT_W-1:0] llr_made;
  logic           [          1:0] desc_count;
  logic           [          1:0] req_count;
  frame_desc_t                    desc_entry  [        2];
  azr_frame_req_t                 req_entry   [        2];
  logic           [          1:0] ldesc_count;
  logic                           ldesc_rd;
  frame_desc_t                    ldesc_entry [        2];
  logic           [          2:0] job_count;
  logic           [JOB_PTR_W-1:0] job_rd;
  llr_job_t                       job_entry   [     JOBS];
  logic                           out_sector;
  logic                           out_llr;
  mark_e                          made_mark;
  logic           [   HELD_W+1:0] held_slots;

  assign out_beat    = u_output.out_q;
  assign out_valid   = u_output.out_valid_q;
  assign sec_made    = u_output.u_sector_beat.beat_q;
  assign llr_made    = u_output.u_llr.u_beat.beat_q;
  assign desc_count  = u_output.desc_count_q;
  assign req_count   = u_output.req_count_q;
  assign ldesc_count = u_output.u_llr.u_desc_queue.count_q;
  assign ldesc_rd    = u_output.u_llr.u_desc_queue.rd_ptr;
  assign job_count   = u_output.u_llr.u_job_queue.count_q;
  assign job_rd      = u_output.u_llr.u_job_queue.rd_ptr;
  assign out_sector  = out_valid && !out_beat.dest;
  assign out_llr     = out_valid && out_beat.dest;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      desc_entry[k]  = u_output.desc_q[k];
      req_entry[k]   = u_output.req_q[k];
      ldesc_entry[k] = u_output.u_llr.u_desc_queue.mem[1'(ldesc_rd+1'(k))];
    end
    for (int k = 0; k < JOBS; k++) begin
      logic [JOB_PTR_W:0] sum;
      sum = (JOB_PTR_W + 1)'(job_rd) + (JOB_PTR_W + 1)'(k);
      job_entry[k] = u_output.u_llr.u_job_queue.mem[(sum >= (JOB_PTR_W + 1)'(JOBS))
          ? JOB_PTR_W'(sum - (JOB_PTR_W + 1)'(JOBS)) : JOB_PTR_W'(sum)];
    end
  end

  // Mark of the sector frame whose status beat the maker has made
  assign made_mark = (out_sector && (count_q[0] == '0)) ? mark_of(
      out_beat.data[SEQ_W-1:0]
  ) : cur_mark_q[0];

  always_comb begin
    sec_slot[0].valid       = out_sector && (count_q[0] == '0);
    sec_slot[0].mark        = mark_of(out_beat.data[SEQ_W-1:0]);
    sec_slot[0].status_only = out_beat.last;
    sec_slot[0].llr         = 1'b0;
    for (int k = 0; k < 2; k++) begin
      sec_slot[1+k].valid       = (desc_count > 2'(k)) && ((k != 0) || (sec_made == '0));
      sec_slot[1+k].mark        = mark_of(desc_entry[k].status.seq);
      sec_slot[1+k].status_only = (desc_entry[k].kind == FRM_STATUS);
      sec_slot[1+k].llr         = desc_entry[k].llr;
      sec_slot[3+k].valid       = req_count > 2'(k);
      sec_slot[3+k].mark        = mark_of(req_entry[k].status.seq);
      sec_slot[3+k].status_only = req_entry[k].status_only;
      sec_slot[3+k].llr         = req_entry[k].llr_frame;
    end
    llr_slot[0]       = '0;
    llr_slot[0].valid = out_llr && (count_q[1] == '0);
    llr_slot[0].mark  = mark_of(out_beat.data[SEQ_W-1:0]);
    for (int k = 0; k < 2; k++) begin
      llr_slot[1+k]       = '0;
      llr_slot[1+k].valid = (ldesc_count > 2'(k)) && ((k != 0) || (llr_made == '0));
      llr_slot[1+k].mark  = mark_of(ldesc_entry[k].status.seq);
    end
    for (int k = 0; k < JOBS; k++) begin
      llr_slot[3+k]       = '0;
      llr_slot[3+k].valid = job_count > 3'(k);
      llr_slot[3+k].mark  = mark_of(job_entry[k].seq);
    end
  end

  // Result sets held by requests, descriptors, LLR jobs, the output register
  // and the free event
  always_comb begin
    held_slots = (HELD_W + 2)'(u_output.free_valid_q) + (HELD_W + 2)'(out_valid && out_beat.free);
    for (int k = 0; k < 2; k++) begin
      held_slots = held_slots + (HELD_W + 2)'((req_count > 2'(k)) && !req_entry[k].status_only);
      held_slots = held_slots + (HELD_W + 2)'((desc_count > 2'(k))
          && (desc_entry[k].kind == FRM_SECTOR));
      held_slots = held_slots + (HELD_W + 2)'(ldesc_count > 2'(k));
    end
    held_slots = held_slots + (HELD_W + 2)'(job_count);
  end

  // Where the frames of each tracked request are
  tracked_t              tracked   [3];
  logic     [SLOT_W-1:0] sector_n  [3];
  logic     [SLOT_W-1:0] llr_n     [3];
  logic     [SLOT_W-1:0] sector_pos[3];
  logic     [SLOT_W-1:0] llr_pos   [3];
  logic                  kind_ok   [3];
  logic                  made_end  [3];

  always_comb begin
    tracked[0] = '0;
    tracked[1] = first_q;
    tracked[2] = second_q;
    for (int m = 0; m < 3; m++) begin
      sector_n[m] = '0;
      llr_n[m] = '0;
      sector_pos[m] = SLOT_W'(SEC_SLOTS);
      llr_pos[m] = SLOT_W'(LLR_SLOTS);
      kind_ok[m] = 1'b1;
      // The last sector beat is made once taken or while in the register
      made_end[m]   = tracked[m].sector_end || (out_sector && out_beat.last
          && (((count_q[0] == '0) ? mark_of(out_beat.data[SEQ_W-1:0]) : cur_mark_q[0]) ==
          mark_e'(m)));
      for (int k = SEC_SLOTS - 1; k >= 0; k--) begin
        if (sec_slot[k].valid && (sec_slot[k].mark == mark_e'(m))) begin
          sector_n[m]   = sector_n[m] + 1'b1;
          sector_pos[m] = SLOT_W'(k);
          if ((sec_slot[k].status_only != tracked[m].status_only)
              || ((k != 0) && (sec_slot[k].llr != tracked[m].llr))) begin
            kind_ok[m] = 1'b0;
          end
        end
      end
      for (int k = LLR_SLOTS - 1; k >= 0; k--) begin
        if (llr_slot[k].valid && (llr_slot[k].mark == mark_e'(m))) begin
          llr_n[m]   = llr_n[m] + 1'b1;
          llr_pos[m] = SLOT_W'(k);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic p_axis_hold;
  logic p_sector_first;
  logic p_sector_second;
  logic p_llr_first;
  logic p_llr_second;
  logic p_kind;
  logic p_drained;
  logic p_sector_last;
  logic p_llr_last;
  logic p_first_user;
  logic p_free_held;
  logic p_sector_priority;
  logic p_llr_continues;
  logic p_present_hold;
  logic p_sector_map;
  logic p_llr_map;
  logic p_queues;
  logic p_held;
  logic p_slots;
  logic p_slot_order;

  assign p_axis_hold = !stall_q || (m_axis_tvalid && (m_axis_tdata == data_q)
      && (m_axis_tlast == last_q) && (m_axis_tuser == user_q) && (m_axis_tdest == dest_q));

  // Order per TDEST, once each and nothing left behind
  assign p_sector_first = !(start && !dest && (out_mark == MARK_FIRST))
      || (first_q.chosen && !first_q.sector_out);
  assign p_sector_second = !(start && !dest && (out_mark == MARK_SECOND))
      || (second_q.chosen && !second_q.sector_out && first_q.sector_out);
  assign p_llr_first = !(start && dest && (out_mark == MARK_FIRST))
      || (first_q.llr && first_q.sector_end && !first_q.llr_out);
  assign p_llr_second = !(start && dest && (out_mark == MARK_SECOND))
      || (second_q.llr && second_q.sector_end && !second_q.llr_out
      && (first_q.llr_out || !first_q.llr));
  assign p_kind = !(start && !dest && (out_mark != MARK_NONE))
      || (m_axis_tlast == ((out_mark == MARK_FIRST) ? first_q.status_only : second_q.status_only));
  assign p_drained = busy || ((!first_q.chosen || first_done) && (!second_q.chosen || second_done));

  // Lengths per TDEST
  assign p_sector_last = !(take && !dest)
      || ((idx <= SECTOR_END) && ((m_axis_tlast == (idx == SECTOR_END)) || (idx == '0)));
  assign p_llr_last = !(take && dest) || (m_axis_tlast == (idx == LLR_END));
  assign p_first_user = !(m_axis_tvalid && (idx == '0)) || m_axis_tuser;
  assign p_free_held = !set_free_valid || (held_q != '0);

  // A ready sector beat takes the next boundary, and an LLR beat takes a
  // boundary that no sector beat waits for. No status beat of a frame that
  // holds its set goes out in the clock after a hold.
  assign p_sector_priority = !sector_due_q || (m_axis_tvalid && !m_axis_tdest && !stall_q);
  assign p_llr_continues = !llr_due_q || (m_axis_tvalid && m_axis_tdest && !stall_q);
  assign p_present_hold = !(hold_q && present_valid);

  // Lemmas: each beat maker's count against the beats taken and the beat in
  // the output register, and a frame in progress with its descriptor at the
  // head of its queue
  always_comb begin
    p_sector_map = 1'b1;
    if (out_sector) begin
      if ((sec_made != (out_beat.last ? '0 : count_q[0] + 1'b1))
          || (out_beat.last && (count_q[0] != SECTOR_END) && (count_q[0] != '0))
          || (!out_beat.last && (count_q[0] >= SECTOR_END))
          || (out_beat.user != (count_q[0] <= BEAT_W'(1)))
          || (out_beat.present != ((count_q[0] == '0) && !out_beat.last))
          || (out_beat.free && (!out_beat.last || (count_q[0] == '0)))) begin
        p_sector_map = 1'b0;
      end
    end else if (sec_made != count_q[0]) begin
      p_sector_map = 1'b0;
    end
    if ((sec_made != '0) && ((desc_count == '0) || (desc_entry[0].kind != FRM_SECTOR)
        || (sec_made > SECTOR_END))) begin
      p_sector_map = 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      if ((desc_count > 2'(k)) && (((desc_entry[k].kind != FRM_SECTOR)
          && (desc_entry[k].kind != FRM_STATUS)) || (desc_entry[k].free_at_end
          != ((desc_entry[k].kind == FRM_SECTOR) && !desc_entry[k].llr))
          || ((desc_entry[k].kind == FRM_STATUS) && desc_entry[k].llr))) begin
        p_sector_map = 1'b0;
      end
      if ((req_count > 2'(k)) && req_entry[k].status_only && req_entry[k].llr_frame) begin
        p_sector_map = 1'b0;
      end
    end
  end

  always_comb begin
    p_llr_map = 1'b1;
    if (out_llr) begin
      if ((llr_made != (out_beat.last ? '0 : count_q[1] + 1'b1))
          || (out_beat.last != (count_q[1] == LLR_END)) || (count_q[1] > LLR_END)
          || (out_beat.user != (count_q[1] == '0)) || out_beat.present
          || (out_beat.free != out_beat.last)) begin
        p_llr_map = 1'b0;
      end
    end else if (llr_made != count_q[1]) begin
      p_llr_map = 1'b0;
    end
    if ((llr_made != '0) && ((ldesc_count == '0) || (llr_made > LLR_END))) begin
      p_llr_map = 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      if ((ldesc_count > 2'(k)) && ((ldesc_entry[k].kind != FRM_LLR)
          || !ldesc_entry[k].free_at_end)) begin
        p_llr_map = 1'b0;
      end
    end
  end

  assign p_queues = (desc_count <= 2'd2) && (req_count <= 2'd2) && (ldesc_count <= 2'd2)
      && ((ldesc_count == 2'd1) == (u_output.u_llr.u_desc_queue.wr_ptr != ldesc_rd))
      && (job_count <= 3'(JOBS)) && (job_rd < JOB_PTR_W'(JOBS))
      && (u_output.u_llr.u_job_queue.wr_ptr < JOB_PTR_W'(JOBS))
      && (((JOB_PTR_W + 1)'(job_rd) + (JOB_PTR_W + 1)'(job_count % 3'(JOBS))
      == (JOB_PTR_W + 1)'(u_output.u_llr.u_job_queue.wr_ptr))
      || ((JOB_PTR_W + 1)'(job_rd) + (JOB_PTR_W + 1)'(job_count % 3'(JOBS))
      == (JOB_PTR_W + 1)'(u_output.u_llr.u_job_queue.wr_ptr) + (JOB_PTR_W + 1)'(JOBS)));

  assign p_held = ((HELD_W + 2)'(held_q) == held_slots) && (held_q <= HELD_MAX);

  // Lemmas for the order: each frame of a tracked request not yet started
  // sits in exactly one slot with its kind, an LLR frame exists once the
  // last beat of its sector frame is made, and the first request's slots
  // come before the second's.
  always_comb begin
    p_slots = (cur_mark_q[0] != mark_e'(2'd3)) && (cur_mark_q[1] != mark_e'(2'd3));
    for (int m = 1; m < 3; m++) begin
      if ((sector_n[m] != SLOT_W'(tracked[m].chosen && !tracked[m].sector_out))
          || (llr_n[m] != SLOT_W'(tracked[m].chosen && tracked[m].llr && made_end[m]
          && !tracked[m].llr_out))
          || !kind_ok[m] || (tracked[m].status_only && tracked[m].llr)
          || (!tracked[m].chosen && (tracked[m].sector_out || tracked[m].llr_out))
          || (tracked[m].sector_end && !tracked[m].sector_out)
          || (tracked[m].llr_out && !(tracked[m].llr && tracked[m].sector_end))
          || (tracked[m].sector_out && !tracked[m].sector_end
          && ((cur_mark_q[0] != mark_e'(m)) || (count_q[0] == '0)))
          || ((cur_mark_q[0] == mark_e'(m)) && (count_q[0] != '0)
          && !(tracked[m].sector_out && !tracked[m].sector_end))) begin
        p_slots = 1'b0;
      end
    end
    // The descriptor being made and the last beat in the register belong to
    // the frame in progress and carry its LLR request
    if ((sec_made != '0) && (desc_count != '0) && ((mark_of(
            desc_entry[0].status.seq
        ) != made_mark) ||
            ((made_mark != MARK_NONE) && (desc_entry[0].llr != tracked[made_mark].llr)))) begin
      p_slots = 1'b0;
    end
    if (out_sector && out_beat.last && (count_q[0] != '0) && (cur_mark_q[0] != MARK_NONE)
        && (out_beat.free == tracked[cur_mark_q[0]].llr)) begin
      p_slots = 1'b0;
    end
  end

  assign p_slot_order = (!second_q.chosen || first_q.chosen)
      && (!second_q.sector_out || first_q.sector_out)
      && (!second_q.sector_end || first_q.sector_end)
      && (!(second_q.llr_out && first_q.llr) || first_q.llr_out)
      && ((sector_n[1] == '0) || (sector_n[2] == '0) || (sector_pos[1] < sector_pos[2]))
      && ((llr_n[1] == '0) || (llr_n[2] == '0) || (llr_pos[1] < llr_pos[2]))
      && ((llr_n[2] == '0) || !first_q.llr || first_q.llr_out || (llr_n[1] != '0));

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
`ifdef AZR_OUTPUT_LENGTH
      a_axis_hold : assert (p_axis_hold);
      a_sector_last : assert (p_sector_last);
      a_llr_last : assert (p_llr_last);
      a_first_user : assert (p_first_user);
      a_sector_priority : assert (p_sector_priority);
      a_llr_continues : assert (p_llr_continues);
      a_present_hold : assert (p_present_hold);
      a_sector_map : assert (p_sector_map);
      a_llr_map : assert (p_llr_map);
      a_queues : assert (p_queues);
      a_held : assert (p_held);
`else
      a_sector_first : assert (p_sector_first);
      a_sector_second : assert (p_sector_second);
      a_llr_first : assert (p_llr_first);
      a_llr_second : assert (p_llr_second);
      a_kind : assert (p_kind);
      a_drained : assert (p_drained);
      a_free_held : assert (p_free_held);
      a_sector_map : assert (p_sector_map);
      a_llr_map : assert (p_llr_map);
      a_queues : assert (p_queues);
      a_held : assert (p_held);
      a_slots : assert (p_slots);
      a_slot_order : assert (p_slot_order);
      c_stall : cover (stall_q && m_axis_tvalid);
      c_first_status : cover (start && (out_mark == MARK_FIRST) && !dest && m_axis_tlast);
      c_second_sector : cover (start && (out_mark == MARK_SECOND) && !dest && !m_axis_tlast);
      c_present : cover (present_valid);
`endif
    end
  end
`else
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_axis_hold)
  else $error("azr_output_formal: stream payload changed while TREADY was low");

  a_sector_first :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_first)
  else
    $error(
        "azr_output_formal: TDEST 0 frame %0d of the first request unasked or repeated",
        m_axis_tdata[SEQ_W-1:0]
    );

  a_sector_second :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_second)
  else
    $error(
        "azr_output_formal: TDEST 0 frame %0d of the second request early or repeated",
        m_axis_tdata[SEQ_W-1:0]
    );

  a_llr_first :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_first)
  else
    $error(
        "azr_output_formal: LLR frame %0d of the first request unasked, early or repeated",
        m_axis_tdata[SEQ_W-1:0]
    );

  a_llr_second :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_second)
  else
    $error(
        "azr_output_formal: LLR frame %0d of the second request early or repeated",
        m_axis_tdata[SEQ_W-1:0]
    );

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n) p_kind)
  else $error("azr_output_formal: tracked TDEST 0 frame of the wrong kind");

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) p_drained)
  else $error("azr_output_formal: framer idle with a tracked frame not sent");

  a_sector_last :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_last)
  else $error("azr_output_formal: sector frame of the wrong length");

  a_llr_last :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_last)
  else $error("azr_output_formal: LLR frame of the wrong length");

  a_first_user :
  assert property (@(posedge clk) disable iff (!rst_n) p_first_user)
  else $error("azr_output_formal: frame begins without TUSER");

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_free_held)
  else $error("azr_output_formal: result set freed twice");

  a_sector_priority :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_priority)
  else $error("azr_output_formal: ready sector beat held behind an LLR beat");

  a_llr_continues :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_continues)
  else $error("azr_output_formal: ready LLR beat held with no sector beat waiting");

  a_present_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_present_hold)
  else $error("azr_output_formal: status beat presented while presentation was held");

  a_sector_map :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_map)
  else $error("azr_output_formal: sector beat maker apart from the stream");

  a_llr_map :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_map)
  else $error("azr_output_formal: LLR beat maker apart from the stream");

  a_queues :
  assert property (@(posedge clk) disable iff (!rst_n) p_queues)
  else $error("azr_output_formal: queue count apart from its pointers or held sets");

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held)
  else $error("azr_output_formal: held result sets apart from the frames in flight");

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) p_slots)
  else $error("azr_output_formal: tracked frame missing, repeated or of the wrong kind");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_slot_order)
  else $error("azr_output_formal: tracked frames queued out of order");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall_q && m_axis_tvalid);
  c_first_status :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && (out_mark == MARK_FIRST) && !dest && m_axis_tlast);
  c_second_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && (out_mark == MARK_SECOND) && !dest && !m_axis_tlast);
  c_second_llr :
  cover property (@(posedge clk) disable iff (!rst_n) start && (out_mark == MARK_SECOND) && dest);
  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) take && !dest && (count_q[1] != '0));
  c_pair_released :
  cover property (@(posedge clk) disable iff (!rst_n) release_pair);
`endif

endmodule
