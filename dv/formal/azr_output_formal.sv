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
    input  logic                            pick,
    input  logic                            dat_rd_ready,
    input  logic                            led_rd_ready,
    input  logic                            lel_rd_ready,
    input  logic           [DAT_WIDE_W-1:0] dat_rsp_data,
    input  logic           [LED_WORD_W-1:0] led_rsp_data,
    input  logic           [LEL_WORD_W-1:0] lel_rsp_data,
    input  logic                            m_axis_tready,
    output logic                            frame_started,
    output logic                            frame_ended,
    output logic                            tracked_done
);

  localparam int FRAME_IDX_W = BEAT_W;
  localparam int HELD_W = $clog2(RESULT_SETS + 1);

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
  logic           [ SEQ_W-1:0] in_seq_q;
  logic           [HELD_W-1:0] held_q;
  logic                        frame_valid;
  logic                        frame_ready;
  azr_frame_req_t              frame;
  logic                        accept;
  logic                        set_free_valid;

  always_comb begin
    frame            = req;
    frame.status.seq = in_seq_q;
    frame.llr_frame  = req.llr_frame && !req.status_only;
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
  logic                               busy;
  /* verilator lint_on UNUSEDSIGNAL */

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
  // Tracked request
  // ==========================================================================

  // One request, chosen freely among all, is followed through the framer.
  // Since any request may be the chosen one, its properties hold for all.
  logic             tracked_q;
  logic [SEQ_W-1:0] s_seq_q;
  logic             s_status_q;
  logic             s_llr_q;
  logic             s_out0_q;
  logic             s_out1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q  <= 1'b0;
      s_seq_q    <= '0;
      s_status_q <= 1'b0;
      s_llr_q    <= 1'b0;
    end else if (accept && pick && !tracked_q) begin
      tracked_q  <= 1'b1;
      s_seq_q    <= in_seq_q;
      s_status_q <= frame.status_only;
      s_llr_q    <= frame.llr_frame;
    end
  end

  // ==========================================================================
  // Stream observer
  // ==========================================================================

  logic                   take;
  logic                   start;
  logic [      SEQ_W-1:0] seq;
  logic                   first_q;
  logic [FRAME_IDX_W-1:0] beats_q;
  logic [FRAME_IDX_W-1:0] idx;
  logic                   cur_dest_q;
  logic                   cur_s_q;
  logic                   is_s;
  logic [      SEQ_W-1:0] exp0_q;
  logic                   llr_seen_q;
  logic [      SEQ_W-1:0] llr_last_q;
  logic                   stall_q;
  logic [          127:0] data_q;
  logic                   last_q;
  logic                   user_q;
  logic                   dest_q;

  assign take  = m_axis_tvalid && m_axis_tready;
  assign start = take && first_q;
  assign seq   = m_axis_tdata[SEQ_W-1:0];
  assign idx   = first_q ? '0 : beats_q;
  assign is_s  = first_q ? (tracked_q && (seq == s_seq_q)) : cur_s_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q    <= 1'b1;
      beats_q    <= '0;
      cur_dest_q <= 1'b0;
      cur_s_q    <= 1'b0;
      exp0_q     <= '0;
      llr_seen_q <= 1'b0;
      llr_last_q <= '0;
      s_out0_q   <= 1'b0;
      s_out1_q   <= 1'b0;
      stall_q    <= 1'b0;
    end else begin
      stall_q <= m_axis_tvalid && !m_axis_tready;
      if (take) begin
        first_q <= m_axis_tlast;
        beats_q <= idx + 1'b1;
      end
      if (start) begin
        cur_dest_q <= m_axis_tdest;
        cur_s_q    <= is_s;
        if (m_axis_tdest) begin
          llr_seen_q <= 1'b1;
          llr_last_q <= seq;
        end else begin
          exp0_q <= exp0_q + 1'b1;
        end
        if (is_s && !m_axis_tdest) begin
          s_out0_q <= 1'b1;
        end
        if (is_s && m_axis_tdest) begin
          s_out1_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    data_q <= m_axis_tdata;
    last_q <= m_axis_tlast;
    user_q <= m_axis_tuser;
    dest_q <= m_axis_tdest;
  end

  function automatic logic older(logic [SEQ_W-1:0] earlier, logic [SEQ_W-1:0] later);
    logic [SEQ_W-1:0] diff;
    diff = later - earlier;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  assign frame_started = start;
  assign frame_ended   = take && m_axis_tlast;
  assign tracked_done  = tracked_q && s_out0_q && (s_out1_q || !s_llr_q) && first_q;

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
  // Properties
  // ==========================================================================

  logic p_axis_hold;
  logic p_sector_seq;
  logic p_llr_order;
  logic p_llr_requested;
  logic p_llr_tracked;
  logic p_llr_no_skip;
  logic p_sector_last;
  logic p_tracked_last;
  logic p_llr_last;
  logic p_no_interleave;
  logic p_first_user;
  logic p_free_held;
  logic p_made_length;
  logic p_made_count;
  logic p_made_frame;
  logic p_desc_queue;

  assign p_axis_hold = !stall_q || (m_axis_tvalid && (m_axis_tdata == data_q)
      && (m_axis_tlast == last_q) && (m_axis_tuser == user_q) && (m_axis_tdest == dest_q));

  // Every request makes one TDEST 0 frame, so these leave as the requests came
  assign p_sector_seq = !(start && !m_axis_tdest) || ((seq == exp0_q) && (in_seq_q != exp0_q));

  assign p_llr_order = !(start && m_axis_tdest && llr_seen_q) || older(llr_last_q, seq);
  assign p_llr_requested = !(start && m_axis_tdest) || older(seq, in_seq_q);
  assign p_llr_tracked = !(start && m_axis_tdest && is_s) || (s_llr_q && s_out0_q && !s_out1_q);
  assign p_llr_no_skip = !(start && m_axis_tdest && tracked_q && s_llr_q && !s_out1_q && !is_s)
      || older(
      seq, s_seq_q
  );

  assign p_sector_last = !(take && !m_axis_tdest)
      || ((idx <= SECTOR_END) && (m_axis_tlast == (idx == SECTOR_END) || (idx == '0)));
  assign p_tracked_last = !(start && !m_axis_tdest && is_s) || (m_axis_tlast == s_status_q);
  assign p_llr_last = !(take && m_axis_tdest) || (m_axis_tlast == (idx == LLR_END));

  assign p_no_interleave = !(take && !first_q) || (m_axis_tdest == cur_dest_q);
  assign p_first_user = !(take && first_q) || m_axis_tuser;
  assign p_free_held = !set_free_valid || (held_q != '0);

  assign p_made_length = !produce || (made.dest ? (made.last == (made_q == LLR_END))
      : ((made_q <= SECTOR_END) && ((made.last == (made_q == SECTOR_END)) || (made_q == '0))));

  // Lemmas for the induction: the count agrees with the beat maker's, and a
  // frame in progress has its descriptor at the queue head.
  assign p_made_count = made_q == u_output.u_beat.beat_q;
  assign p_made_frame = (made_q == '0) || (!u_output.desc_empty
      && (((u_output.desc.kind == FRM_SECTOR) && (made_q <= SECTOR_END))
      || ((u_output.desc.kind == FRM_LLR) && (made_q <= LLR_END))));
  assign p_desc_queue = (u_output.u_desc_queue.count_q <= 2'd2) && ((u_output.u_desc_queue.count_q == 2'd1)
      == (u_output.u_desc_queue.wr_ptr != u_output.u_desc_queue.rd_ptr));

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
      a_made_length : assert (p_made_length);
      a_made_count : assert (p_made_count);
      a_made_frame : assert (p_made_frame);
      a_desc_queue : assert (p_desc_queue);
      c_made_sector : cover (produce && !made.dest && made.last && (made_q == SECTOR_END));
      c_made_status : cover (produce && !made.dest && made.last && (made_q == '0));
`else
      a_axis_hold : assert (p_axis_hold);
      a_sector_seq : assert (p_sector_seq);
      a_llr_order : assert (p_llr_order);
      a_llr_requested : assert (p_llr_requested);
      a_llr_tracked : assert (p_llr_tracked);
      a_llr_no_skip : assert (p_llr_no_skip);
      a_tracked_last : assert (p_tracked_last);
      a_no_interleave : assert (p_no_interleave);
      a_first_user : assert (p_first_user);
      a_free_held : assert (p_free_held);
      c_stall : cover (stall_q && m_axis_tvalid);
      c_tracked_status : cover (take && is_s && !m_axis_tdest && s_status_q);
      c_tracked_sector : cover (start && is_s && !m_axis_tdest && !s_status_q);
`endif
    end
  end
`else
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_axis_hold)
  else $error("azr_output_formal: stream payload changed while TREADY was low");

  a_sector_seq :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_seq)
  else $error("azr_output_formal: sector frame %0d out of order, %0d expected", seq, exp0_q);

  a_llr_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_order)
  else $error("azr_output_formal: LLR frame %0d after %0d", seq, llr_last_q);

  a_llr_requested :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_requested)
  else $error("azr_output_formal: LLR frame %0d of no request", seq);

  a_llr_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_tracked)
  else $error("azr_output_formal: LLR frame of the tracked request unasked, early or repeated");

  a_llr_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n) p_llr_no_skip)
  else $error("azr_output_formal: LLR frame %0d passed the tracked request", seq);

  a_sector_last :
  assert property (@(posedge clk) disable iff (!rst_n) p_sector_last)
  else $error("azr_output_formal: sector frame of the wrong length");

  a_tracked_last :
  assert property (@(posedge clk) disable iff (!rst_n) p_tracked_last)
  else $error("azr_output_formal: tracked TDEST 0 frame of the wrong kind");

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

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall_q && m_axis_tvalid);
  c_tracked_status :
  cover property (@(posedge clk) disable iff (!rst_n) take && is_s && !m_axis_tdest && s_status_q);
  c_tracked_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && is_s && !m_axis_tdest && !s_status_q && m_axis_tlast);
  c_tracked_llr :
  cover property (@(posedge clk) disable iff (!rst_n) take && is_s && m_axis_tdest && m_axis_tlast);
  c_llr_skip_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && m_axis_tdest && tracked_q && s_llr_q && !s_out1_q && !is_s);
`endif

endmodule
