// ============================================================================
// azr_output_formal.sv : output framer order, completeness and stream rules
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

  localparam int FRAME_IDX_W = BEAT_W;
  localparam int HELD_W = $clog2(RESULT_SETS + 1);
  localparam int MARK_W = 2;

  localparam logic [FRAME_IDX_W-1:0] SECTOR_END = FRAME_IDX_W'(SECTOR_BEATS - 1);
  localparam logic [FRAME_IDX_W-1:0] LLR_END = FRAME_IDX_W'(LLR_BEATS);
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(RESULT_SETS);

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Requests carry consecutive sequence numbers from 0 after reset. A request
  // other than a status-only one holds a result set until the framer frees
  // it, and the scheduler has RESULT_SETS of them. Status-only frames never
  // ask for an LLR frame.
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
  // Outputs outside the properties
  /* verilator lint_off UNUSEDSIGNAL */
  azr_set_wide_addr_t                 dat_rd;
  azr_set_addr_t                      led_rd;
  azr_set_addr_t                      lel_rd;
  logic               [SET_SEL_W-1:0] set_free_tag;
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
      .set_free_valid(set_free_valid),
      .set_free_tag  (set_free_tag),
      .events        (events),
      .busy          (busy)
  );

  // ==========================================================================
  // Tracked pair
  // ==========================================================================

  // Two requests, chosen freely in request order, are followed through the
  // framer. Since any pair may be chosen, their properties hold for all.
  typedef struct packed {
    logic             chosen;
    logic             status_only;
    logic             llr;
    logic             sector_out;
    logic             llr_out;
    logic [SEQ_W-1:0] seq;
  } tracked_t;

  tracked_t first_q;
  tracked_t second_q;
  logic     first_done;
  logic     second_done;
  logic     pair_done;
  logic     release_pair;

  assign first_chosen  = first_q.chosen;
  assign second_chosen = second_q.chosen;
  assign first_done    = first_q.sector_out && (first_q.llr_out || !first_q.llr);
  assign second_done   = second_q.sector_out && (second_q.llr_out || !second_q.llr);
  assign pair_done     = first_q.chosen && second_q.chosen && first_done && second_done;
  assign release_pair  = rearm && pair_done;

  // ==========================================================================
  // Stream observer
  // ==========================================================================

  logic                    take;
  logic                    start;
  logic  [      SEQ_W-1:0] seq;
  mark_e                   out_mark;
  logic                    new_frame_q;
  logic  [FRAME_IDX_W-1:0] beats_q;
  logic  [FRAME_IDX_W-1:0] idx;
  logic                    cur_dest_q;
  logic                    stall_q;
  logic  [          127:0] data_q;
  logic                    last_q;
  logic                    user_q;
  logic                    dest_q;

  assign take  = m_axis_tvalid && m_axis_tready;
  assign start = take && new_frame_q;
  assign seq   = m_axis_tdata[SEQ_W-1:0];
  assign idx   = new_frame_q ? '0 : beats_q;

`ifdef FORMAL
  assign out_mark = (seq[MARK_W-1:0] == MARK_FIRST) ? MARK_FIRST
      : (seq[MARK_W-1:0] == MARK_SECOND) ? MARK_SECOND : MARK_NONE;
`else
  assign out_mark = (first_q.chosen && (seq == first_q.seq)) ? MARK_FIRST
      : (second_q.chosen && (seq == second_q.seq)) ? MARK_SECOND : MARK_NONE;
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_frame_q <= 1'b1;
      beats_q    <= '0;
      cur_dest_q <= 1'b0;
      stall_q    <= 1'b0;
    end else begin
      stall_q <= m_axis_tvalid && !m_axis_tready;
      if (take) begin
        new_frame_q <= m_axis_tlast;
        beats_q <= idx + 1'b1;
      end
      if (start) begin
        cur_dest_q <= m_axis_tdest;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
    end else if (release_pair) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      if (accept && (in_mark == MARK_FIRST)) begin
        first_q.chosen      <= 1'b1;
        first_q.status_only <= frame.status_only;
        first_q.llr         <= frame.llr_frame;
        first_q.sector_out  <= 1'b0;
        first_q.llr_out     <= 1'b0;
        first_q.seq         <= in_seq_q;
      end else if (start && (out_mark == MARK_FIRST)) begin
        first_q.sector_out <= first_q.sector_out || !m_axis_tdest;
        first_q.llr_out    <= first_q.llr_out || m_axis_tdest;
      end
      if (accept && (in_mark == MARK_SECOND)) begin
        second_q.chosen      <= 1'b1;
        second_q.status_only <= frame.status_only;
        second_q.llr         <= frame.llr_frame;
        second_q.sector_out  <= 1'b0;
        second_q.llr_out     <= 1'b0;
        second_q.seq         <= in_seq_q;
      end else if (start && (out_mark == MARK_SECOND)) begin
        second_q.sector_out <= second_q.sector_out || !m_axis_tdest;
        second_q.llr_out    <= second_q.llr_out || m_axis_tdest;
      end
    end
  end

  always_ff @(posedge clk) begin
    data_q <= m_axis_tdata;
    last_q <= m_axis_tlast;
    user_q <= m_axis_tuser;
    dest_q <= m_axis_tdest;
  end

  assign frame_started = start;
  assign frame_ended   = take && m_axis_tlast;
  assign pair_released = release_pair;

  // ==========================================================================
  // Beat maker
  // ==========================================================================

  // Frame lengths are counted where the beats are made. The stream queue
  // behind is an azr_fifo, whose order is proved on its own.
  logic                    produce;
  // Only the flags of a made beat count
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                   made;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [FRAME_IDX_W-1:0] made_q;

  assign produce = u_output.produce;
  assign made    = u_output.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_q <= '0;
    end else if (produce) begin
      made_q <= made.last ? '0 : made_q + 1'b1;
    end
  end

  // ==========================================================================
  // Frames in flight
  // ==========================================================================

  // Each frame not yet started on the stream sits in one slot. Slots are
  // numbered in the order they leave: stream queue, descriptor queue, LLR
  // queue, request queue. A request slot holds its TDEST 0 frame and, when
  // asked for, its LLR frame. The induction needs this map, since the frame
  // counters take thousands of clocks to wrap.
  localparam int OUT_SLOTS = 2;
  localparam int DESC_SLOTS = 2;
  localparam int LLR_SLOTS = RESULT_SETS;
  localparam int REQ_SLOTS = 2;
  localparam int DESC_BASE = OUT_SLOTS;
  localparam int LLR_BASE = DESC_BASE + DESC_SLOTS;
  localparam int REQ_BASE = LLR_BASE + LLR_SLOTS;
  localparam int SLOTS = REQ_BASE + REQ_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS + 1);
  localparam int LLR_PTR_W = $clog2(LLR_SLOTS);

  typedef struct packed {
    logic  valid;
    logic  sector;
    logic  llr;
    mark_e mark;
    logic  status_only;
    logic  asks_llr;
    logic  holds_set;
  } slot_t;

  function automatic mark_e mark_of(logic [SEQ_W-1:0] value);
`ifdef FORMAL
    return (value[MARK_W-1:0] == MARK_FIRST) ? MARK_FIRST
        : (value[MARK_W-1:0] == MARK_SECOND) ? MARK_SECOND : MARK_NONE;
`else
    return (first_q.chosen && (value == first_q.seq)) ? MARK_FIRST
        : (second_q.chosen && (value == second_q.seq)) ? MARK_SECOND : MARK_NONE;
`endif
  endfunction

  slot_t                          slot        [     SLOTS];
  beat_t                          out_beat    [ OUT_SLOTS];
  logic                           out_first   [ OUT_SLOTS];
  frame_desc_t                    desc_entry  [DESC_SLOTS];
  azr_frame_req_t                 req_entry   [ REQ_SLOTS];
  logic           [          1:0] out_count;
  logic           [          1:0] desc_count;
  logic           [          1:0] req_count;
  logic           [          2:0] llr_count;
  logic           [LLR_PTR_W-1:0] llr_rd;
  logic                           next_first;
  logic                           newest_dest;
  logic           [   SLOT_W-1:0] held_slots;

  assign out_count  = u_output.u_out_queue.count_q;
  assign desc_count = u_output.u_desc_queue.count_q;
  assign req_count  = u_output.u_req_queue.count_q;
  assign llr_count  = u_output.u_llr_queue.count_q;
  assign llr_rd     = u_output.u_llr_queue.rd_ptr;

  always_comb begin
    out_beat[0]   = u_output.u_out_queue.mem[u_output.u_out_queue.rd_ptr];
    out_beat[1]   = u_output.u_out_queue.mem[!u_output.u_out_queue.rd_ptr];
    desc_entry[0] = u_output.u_desc_queue.mem[u_output.u_desc_queue.rd_ptr];
    desc_entry[1] = u_output.u_desc_queue.mem[!u_output.u_desc_queue.rd_ptr];
    req_entry[0]  = u_output.u_req_queue.mem[u_output.u_req_queue.rd_ptr];
    req_entry[1]  = u_output.u_req_queue.mem[!u_output.u_req_queue.rd_ptr];
    out_first[0]  = new_frame_q;
    out_first[1]  = out_beat[0].last;

    // Stream queue
    for (int k = 0; k < OUT_SLOTS; k++) begin
      slot[k]             = '0;
      slot[k].valid       = (out_count > 2'(k)) && out_first[k];
      slot[k].sector      = !out_beat[k].dest;
      slot[k].llr         = out_beat[k].dest;
      slot[k].mark        = mark_of(out_beat[k].data[SEQ_W-1:0]);
      slot[k].status_only = out_beat[k].last && !out_beat[k].dest;
    end

    // Descriptor queue, the head only until its first beat is made
    for (int k = 0; k < DESC_SLOTS; k++) begin
      slot[DESC_BASE+k] = '0;
      slot[DESC_BASE+k].valid       = (desc_count > 2'(k)) && ((k != 0) || (u_output.u_beat.beat_q == '0));
      slot[DESC_BASE+k].sector = desc_entry[k].kind != FRM_LLR;
      slot[DESC_BASE+k].llr = desc_entry[k].kind == FRM_LLR;
      slot[DESC_BASE+k].mark = mark_of(desc_entry[k].status.seq);
      slot[DESC_BASE+k].status_only = desc_entry[k].kind == FRM_STATUS;
    end

    // LLR queue
    for (int k = 0; k < LLR_SLOTS; k++) begin
      logic [  LLR_PTR_W:0] sum;
      logic [LLR_PTR_W-1:0] index;
      sum = (LLR_PTR_W + 1)'(llr_rd) + (LLR_PTR_W + 1)'(k);
      index                        = (sum >= (LLR_PTR_W + 1)'(LLR_SLOTS))
          ? LLR_PTR_W'(sum - (LLR_PTR_W + 1)'(LLR_SLOTS)) : LLR_PTR_W'(sum);
      slot[LLR_BASE+k] = '0;
      slot[LLR_BASE+k].valid = llr_count > 3'(k);
      slot[LLR_BASE+k].llr = 1'b1;
      slot[LLR_BASE+k].mark = mark_of(u_output.u_llr_queue.mem[index].seq);
      slot[LLR_BASE+k].holds_set = 1'b1;
    end

    // Request queue
    for (int k = 0; k < REQ_SLOTS; k++) begin
      slot[REQ_BASE+k]             = '0;
      slot[REQ_BASE+k].valid       = req_count > 2'(k);
      slot[REQ_BASE+k].sector      = 1'b1;
      slot[REQ_BASE+k].llr         = req_entry[k].llr_frame;
      slot[REQ_BASE+k].mark        = mark_of(req_entry[k].status.seq);
      slot[REQ_BASE+k].status_only = req_entry[k].status_only;
      slot[REQ_BASE+k].asks_llr    = req_entry[k].llr_frame;
      slot[REQ_BASE+k].holds_set   = !req_entry[k].status_only;
    end
  end

  // Next beat made starts a frame
  always_comb begin
    if (out_count == 2'd2) begin
      next_first  = out_beat[1].last;
      newest_dest = out_beat[1].dest;
    end else if (out_count == 2'd1) begin
      next_first  = out_beat[0].last;
      newest_dest = out_beat[0].dest;
    end else begin
      next_first  = new_frame_q;
      newest_dest = cur_dest_q;
    end
  end

  // Result sets held: requests, LLR jobs, descriptors and beats that free one
  always_comb begin
    held_slots = SLOT_W'(u_output.free_valid_q);
    for (int k = 0; k < REQ_SLOTS; k++) begin
      held_slots = held_slots + SLOT_W'(slot[REQ_BASE+k].valid && slot[REQ_BASE+k].holds_set);
    end
    for (int k = 0; k < LLR_SLOTS; k++) begin
      held_slots = held_slots + SLOT_W'(slot[LLR_BASE+k].valid);
    end
    for (int k = 0; k < DESC_SLOTS; k++) begin
      held_slots = held_slots + SLOT_W'((desc_count > 2'(k)) && desc_entry[k].free_at_end);
    end
    for (int k = 0; k < OUT_SLOTS; k++) begin
      held_slots = held_slots + SLOT_W'((out_count > 2'(k)) && out_beat[k].free);
    end
  end

  // Where the frames of each tracked request are
  tracked_t              tracked   [3];
  logic     [SLOT_W-1:0] sector_n  [3];
  logic     [SLOT_W-1:0] llr_n     [3];
  logic     [SLOT_W-1:0] sector_pos[3];
  logic     [SLOT_W-1:0] llr_pos   [3];
  logic                  kind_ok   [3];

  always_comb begin
    tracked[0] = '0;
    tracked[1] = first_q;
    tracked[2] = second_q;
    for (int m = 1; m < 3; m++) begin
      sector_n[m]   = '0;
      llr_n[m]      = '0;
      sector_pos[m] = SLOT_W'(SLOTS);
      llr_pos[m]    = SLOT_W'(SLOTS);
      kind_ok[m]    = 1'b1;
      for (int k = SLOTS - 1; k >= 0; k--) begin
        if (slot[k].valid && (slot[k].mark == mark_e'(m))) begin
          if (slot[k].sector) begin
            sector_n[m]   = sector_n[m] + 1'b1;
            sector_pos[m] = SLOT_W'(k);
            if (slot[k].status_only != tracked[m].status_only) begin
              kind_ok[m] = 1'b0;
            end
          end
          if (slot[k].llr) begin
            llr_n[m]   = llr_n[m] + 1'b1;
            llr_pos[m] = SLOT_W'(k);
          end
          if ((k >= REQ_BASE) && (slot[k].asks_llr != tracked[m].llr)) begin
            kind_ok[m] = 1'b0;
          end
        end
      end
    end
    sector_n[0]   = '0;
    llr_n[0]      = '0;
    sector_pos[0] = '0;
    llr_pos[0]    = '0;
    kind_ok[0]    = 1'b1;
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
  logic p_no_interleave;
  logic p_first_user;
  logic p_free_held;
  logic p_made_length;
  logic p_made_count;
  logic p_made_frame;
  logic p_desc_queue;
  logic p_out_queue;
  logic p_slots;
  logic p_slot_order;
  logic p_stream_map;
  logic p_queues;

  assign p_axis_hold = !stall_q || (m_axis_tvalid && (m_axis_tdata == data_q)
      && (m_axis_tlast == last_q) && (m_axis_tuser == user_q) && (m_axis_tdest == dest_q));

  // Order, once each and nothing left behind
  assign p_sector_first = !(start && !m_axis_tdest && (out_mark == MARK_FIRST))
      || (first_q.chosen && !first_q.sector_out);
  assign p_sector_second = !(start && !m_axis_tdest && (out_mark == MARK_SECOND))
      || (second_q.chosen && !second_q.sector_out && first_q.sector_out);
  assign p_llr_first = !(start && m_axis_tdest && (out_mark == MARK_FIRST))
      || (first_q.llr && first_q.sector_out && !first_q.llr_out);
  assign p_llr_second = !(start && m_axis_tdest && (out_mark == MARK_SECOND))
      || (second_q.llr && second_q.sector_out && !second_q.llr_out
      && (first_q.llr_out || !first_q.llr));
  assign p_kind = !(start && !m_axis_tdest && (out_mark != MARK_NONE))
      || (m_axis_tlast == ((out_mark == MARK_FIRST) ? first_q.status_only : second_q.status_only));
  assign p_drained = busy || ((!first_q.chosen || first_done) && (!second_q.chosen || second_done));

  // Frame shape
  assign p_sector_last = !(take && !m_axis_tdest)
      || ((idx <= SECTOR_END) && (m_axis_tlast == (idx == SECTOR_END) || (idx == '0)));
  assign p_llr_last = !(take && m_axis_tdest) || (m_axis_tlast == (idx == LLR_END));
  assign p_no_interleave = !(take && !new_frame_q) || (m_axis_tdest == cur_dest_q);
  assign p_first_user = !(take && new_frame_q) || m_axis_tuser;
  assign p_free_held = !set_free_valid || (held_q != '0);

  assign p_made_length = !produce || (made.dest ? (made.last == (made_q == LLR_END))
      : ((made_q <= SECTOR_END) && ((made.last == (made_q == SECTOR_END)) || (made_q == '0))));

  // Lemmas for the induction: the count agrees with the beat maker's, a
  // frame in progress has its descriptor at the queue head, and the counts
  // of the two-entry queues agree with their pointers.
  assign p_made_count = made_q == u_output.u_beat.beat_q;
  assign p_made_frame = (made_q == '0) || (!u_output.desc_empty
      && (((u_output.desc.kind == FRM_SECTOR) && (made_q <= SECTOR_END))
      || ((u_output.desc.kind == FRM_LLR) && (made_q <= LLR_END))));
  assign p_desc_queue = (u_output.u_desc_queue.count_q <= 2'd2) && ((u_output.u_desc_queue.count_q == 2'd1)
      == (u_output.u_desc_queue.wr_ptr != u_output.u_desc_queue.rd_ptr));
  assign p_out_queue = (u_output.u_out_queue.count_q <= 2'd2) && ((u_output.u_out_queue.count_q == 2'd1)
      == (u_output.u_out_queue.wr_ptr != u_output.u_out_queue.rd_ptr));

  // Lemmas for the order induction
  always_comb begin
    p_slots = 1'b1;
    for (int m = 1; m < 3; m++) begin
      if ((sector_n[m] != SLOT_W'(tracked[m].chosen && !tracked[m].sector_out))
          || (llr_n[m] != SLOT_W'(tracked[m].chosen && tracked[m].llr && !tracked[m].llr_out))
          || !kind_ok[m] || (tracked[m].status_only && tracked[m].llr)
          || (!tracked[m].chosen && (tracked[m].sector_out || tracked[m].llr_out))
          || (tracked[m].llr_out && !(tracked[m].llr && tracked[m].sector_out))) begin
        p_slots = 1'b0;
      end
      if ((llr_n[m] != '0) && !tracked[m].sector_out && !((sector_n[m] != '0)
          && ((sector_pos[m] < llr_pos[m]) || ((sector_pos[m] == llr_pos[m])
          && (llr_pos[m] >= SLOT_W'(REQ_BASE)))))) begin
        p_slots = 1'b0;
      end
    end
  end

  assign p_slot_order = (!second_q.chosen || first_q.chosen)
      && (!second_q.sector_out || first_q.sector_out)
      && (!(second_q.llr_out && first_q.llr) || first_q.llr_out)
      && ((sector_n[1] == '0) || (sector_n[2] == '0) || (sector_pos[1] < sector_pos[2]))
      && ((llr_n[1] == '0) || (llr_n[2] == '0) || (llr_pos[1] < llr_pos[2]));

  always_comb begin
    p_stream_map = ((u_output.u_beat.beat_q == '0) == next_first) && (SLOT_W'(held_q) == held_slots) && (held_q <= HELD_MAX);
    if (u_output.u_beat.beat_q != '0) begin
      if ((desc_count == '0) || (desc_entry[0].kind == FRM_STATUS)
          || ((desc_entry[0].kind == FRM_LLR) != newest_dest)
          || ((desc_entry[0].kind == FRM_SECTOR) && (u_output.u_beat.beat_q > SECTOR_END))
          || ((desc_entry[0].kind == FRM_LLR) && (u_output.u_beat.beat_q > LLR_END))) begin
        p_stream_map = 1'b0;
      end
    end
    for (int k = 0; k < OUT_SLOTS; k++) begin
      if (out_count > 2'(k)) begin
        if (out_first[k] ? !out_beat[k].user
            : (out_beat[k].dest != ((k == 0) ? cur_dest_q : out_beat[0].dest))) begin
          p_stream_map = 1'b0;
        end
      end
    end
    for (int k = 0; k < DESC_SLOTS; k++) begin
      if ((desc_count > 2'(k)) && ((desc_entry[k].kind == frame_kind_e'(2'd3))
          || ((desc_entry[k].kind == FRM_STATUS) && desc_entry[k].free_at_end)
          || ((desc_entry[k].kind == FRM_LLR) && !desc_entry[k].free_at_end))) begin
        p_stream_map = 1'b0;
      end
    end
    for (int k = 0; k < REQ_SLOTS; k++) begin
      if ((req_count > 2'(k)) && req_entry[k].status_only && req_entry[k].llr_frame) begin
        p_stream_map = 1'b0;
      end
    end
  end

  assign p_queues = p_desc_queue && p_out_queue
      && (req_count <= 2'd2)
      && ((req_count == 2'd1) == (u_output.u_req_queue.wr_ptr != u_output.u_req_queue.rd_ptr))
      && (llr_count <= 3'(LLR_SLOTS)) && (llr_rd < LLR_PTR_W'(LLR_SLOTS))
      && (u_output.u_llr_queue.wr_ptr < LLR_PTR_W'(LLR_SLOTS))
      && (((LLR_PTR_W + 1)'(llr_rd) + (LLR_PTR_W + 1)'(llr_count % 3'(LLR_SLOTS))
      == (LLR_PTR_W + 1)'(u_output.u_llr_queue.wr_ptr))
      || ((LLR_PTR_W + 1)'(llr_rd) + (LLR_PTR_W + 1)'(llr_count % 3'(LLR_SLOTS))
      == (LLR_PTR_W + 1)'(u_output.u_llr_queue.wr_ptr) + (LLR_PTR_W + 1)'(LLR_SLOTS)));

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
      a_made_length : assert (p_made_length);
      a_made_count : assert (p_made_count);
      a_made_frame : assert (p_made_frame);
      a_desc_queue : assert (p_desc_queue);
      a_out_queue : assert (p_out_queue);
      c_made_sector : cover (produce && !made.dest && made.last && (made_q == SECTOR_END));
      c_made_status : cover (produce && !made.dest && made.last && (made_q == '0));
`else
      a_sector_first : assert (p_sector_first);
      a_sector_second : assert (p_sector_second);
      a_llr_first : assert (p_llr_first);
      a_llr_second : assert (p_llr_second);
      a_kind : assert (p_kind);
      a_drained : assert (p_drained);
      a_no_interleave : assert (p_no_interleave);
      a_first_user : assert (p_first_user);
      a_free_held : assert (p_free_held);
      a_slots : assert (p_slots);
      a_slot_order : assert (p_slot_order);
      a_stream_map : assert (p_stream_map);
      a_queues : assert (p_queues);
      c_stall : cover (stall_q && m_axis_tvalid);
      c_first_status : cover (start && (out_mark == MARK_FIRST) && !m_axis_tdest && m_axis_tlast);
      c_second_sector :
      cover (start && (out_mark == MARK_SECOND) && !m_axis_tdest && !m_axis_tlast);
`endif
    end
  end
`else
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_axis_hold)
  else $error("azr_output_formal: stream payload changed while TREADY was low");

  a_sector_first :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_first)
  else $error("azr_output_formal: TDEST 0 frame %0d of the first request unasked or repeated", seq);

  a_sector_second :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_second)
  else $error("azr_output_formal: TDEST 0 frame %0d of the second request early or repeated", seq);

  a_llr_first :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_first)
  else
    $error("azr_output_formal: LLR frame %0d of the first request unasked, early or repeated", seq);

  a_llr_second :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_second)
  else $error("azr_output_formal: LLR frame %0d of the second request early or repeated", seq);

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n) p_kind)
  else $error("azr_output_formal: tracked TDEST 0 frame %0d of the wrong kind", seq);

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) p_drained)
  else $error("azr_output_formal: framer idle with a tracked frame not sent");

  a_sector_last :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_last)
  else $error("azr_output_formal: sector frame of the wrong length");

  a_llr_last :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_last)
  else $error("azr_output_formal: LLR frame of the wrong length");

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) p_no_interleave)
  else $error("azr_output_formal: frames interleaved");

  a_first_user :
  assert property (@(posedge clk) disable iff (!rst_n) p_first_user)
  else $error("azr_output_formal: frame begins without TUSER");

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_free_held)
  else $error("azr_output_formal: result set freed twice");

  a_made_length :
  assert property (@(posedge clk) disable iff (!rst_n) p_made_length)
  else $error("azr_output_formal: frame of the wrong length made");

  a_made_count :
  assert property (@(posedge clk) disable iff (!rst_n) p_made_count)
  else $error("azr_output_formal: beat count apart from the beat maker's");

  a_made_frame :
  assert property (@(posedge clk) disable iff (!rst_n) p_made_frame)
  else $error("azr_output_formal: frame in progress without its descriptor");

  a_desc_queue :
  assert property (@(posedge clk) disable iff (!rst_n) p_desc_queue)
  else $error("azr_output_formal: descriptor queue count apart from its pointers");

  a_out_queue :
  assert property (@(posedge clk) disable iff (!rst_n) p_out_queue)
  else $error("azr_output_formal: stream queue count apart from its pointers");

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) p_slots)
  else $error("azr_output_formal: tracked frame missing, repeated or of the wrong kind");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_slot_order)
  else $error("azr_output_formal: tracked frames queued out of order");

  a_stream_map :
  assert property (@(posedge clk) disable iff (!rst_n) p_stream_map)
  else $error("azr_output_formal: stream queue apart from the beat maker");

  a_queues :
  assert property (@(posedge clk) disable iff (!rst_n) p_queues)
  else $error("azr_output_formal: queue count apart from its pointers");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall_q && m_axis_tvalid);
  c_first_status :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && (out_mark == MARK_FIRST) && !m_axis_tdest && m_axis_tlast);
  c_second_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && (out_mark == MARK_SECOND) && !m_axis_tdest && !m_axis_tlast);
  c_second_llr :
  cover property (@(posedge clk) disable iff (!rst_n) start && (out_mark == MARK_SECOND) && m_axis_tdest);
  c_pair_released :
  cover property (@(posedge clk) disable iff (!rst_n) release_pair);
`endif

endmodule
