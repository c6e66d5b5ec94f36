// ============================================================================
// azr_output.sv : AXI4-Stream framer for sector and LLR frames
// ============================================================================

module azr_output
  import azr_pkg::*;
  import azr_output_pkg::*;
#(
    parameter type frame_t         = azr_frame_req_t,
    parameter type set_addr_t      = azr_set_addr_t,
    parameter type set_wide_addr_t = azr_set_wide_addr_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Every unit takes the whole configuration, the framer reads none of it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            frame_valid,
    output logic                            frame_ready,
    input  frame_t                          frame,
    output logic                            dat_rd_valid,
    input  logic                            dat_rd_ready,
    output set_wide_addr_t                  dat_rd,
    input  logic                            dat_rsp_valid,
    input  logic           [DAT_WIDE_W-1:0] dat_rsp_data,
    output logic                            led_rd_valid,
    input  logic                            led_rd_ready,
    output set_addr_t                       led_rd,
    input  logic                            led_rsp_valid,
    input  logic           [LED_WORD_W-1:0] led_rsp_data,
    output logic                            lel_rd_valid,
    input  logic                            lel_rd_ready,
    output set_addr_t                       lel_rd,
    input  logic                            lel_rsp_valid,
    input  logic           [LEL_WORD_W-1:0] lel_rsp_data,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic           [         127:0] m_axis_tdata,
    output logic                            m_axis_tlast,
    output logic                            m_axis_tuser,
    output logic                            m_axis_tdest,
    output logic                            set_free_valid,
    output logic           [ SET_SEL_W-1:0] set_free_tag,
    output azr_events_t                     events,
    output logic                            busy
);

  localparam int RSP_DEPTH = 4;
  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int WORD_W = COL_W + SB_W;
  localparam int INFO_WORDS = INFO_COLS * SUBBANKS;

  localparam logic [COL_W-1:0] COL_LAST = COL_W'(INFO_COLS - 1);
  localparam logic [WORD_W-1:0] WORD_LAST = WORD_W'(INFO_WORDS - 1);
  localparam logic [RSP_CNT_W-1:0] RSP_FULL = RSP_CNT_W'(RSP_DEPTH);

  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic [SET_SEL_W-1:0] tag;
    logic                 no_ldpc;
  } llr_job_t;

  typedef logic [DAT_WIDE_W-1:0] dat_word_t;
  typedef logic [LED_WORD_W-1:0] led_word_t;
  typedef logic [LEL_WORD_W-1:0] lel_word_t;

  // ==========================================================================
  // Frame queues
  // ==========================================================================

  // Sector frames wait in request order. An LLR frame is queued when its
  // sector frame is selected, so it always follows that frame.
  logic     req_pop;
  frame_t   req_head;
  logic     req_empty;
  logic     req_full;
  logic     llr_push;
  llr_job_t llr_push_data;
  logic     llr_pop;
  llr_job_t llr_head;
  logic     llr_empty;
  logic     llr_full;

  azr_fifo #(
      .T    (frame_t),
      .DEPTH(2)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frame_valid && frame_ready),
      .push_data(frame),
      .pop      (req_pop),
      .head     (req_head),
      .empty    (req_empty),
      .full     (req_full)
  );

  assign frame_ready = !req_full;

  azr_fifo #(
      .T    (llr_job_t),
      .DEPTH(RESULT_SETS)
  ) u_llr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (llr_push),
      .push_data(llr_push_data),
      .pop      (llr_pop),
      .head     (llr_head),
      .empty    (llr_empty),
      .full     (llr_full)
  );

  // ==========================================================================
  // Frame selection
  // ==========================================================================

  // A frame is selected once every read of the previous one is issued, so the
  // reads of the next frame overlap the last beats of the current one.
  logic                        iss_active_q;
  frame_kind_e                 iss_kind_q;
  logic        [SET_SEL_W-1:0] iss_tag_q;
  logic                        desc_push;
  frame_desc_t                 desc_push_data;
  logic                        desc_pop;
  frame_desc_t                 desc;
  logic                        desc_empty;
  logic                        desc_full;
  logic                        select;

  assign select = !iss_active_q && !desc_full && (!req_empty || !llr_empty);
  assign req_pop = select && !req_empty;
  assign llr_pop = select && req_empty;
  assign llr_push = req_pop && req_head.llr_frame;
  assign desc_push = select;

  always_comb begin
    llr_push_data.seq     = req_head.status.seq;
    llr_push_data.tag     = req_head.tag;
    llr_push_data.no_ldpc = !req_head.end_pass;

    desc_push_data        = '0;
    if (!req_empty) begin
      desc_push_data.kind        = req_head.status_only ? FRM_STATUS : FRM_SECTOR;
      desc_push_data.status      = req_head.status;
      desc_push_data.stamps      = req_head.stamps;
      desc_push_data.seg_mask    = req_head.seg_mask;
      desc_push_data.tag         = req_head.tag;
      desc_push_data.free_at_end = !req_head.status_only && !req_head.llr_frame;
    end else begin
      desc_push_data.kind        = FRM_LLR;
      desc_push_data.status.seq  = llr_head.seq;
      desc_push_data.tag         = llr_head.tag;
      desc_push_data.free_at_end = 1'b1;
      desc_push_data.no_ldpc     = llr_head.no_ldpc;
    end
  end

  azr_fifo #(
      .T    (frame_desc_t),
      .DEPTH(2)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_push_data),
      .pop      (desc_pop),
      .head     (desc),
      .empty    (desc_empty),
      .full     (desc_full)
  );

  // ==========================================================================
  // Read issue
  // ==========================================================================

  // Each response FIFO has a credit count of reads in flight plus words
  // held, because responses cannot be stalled.
  logic [    COL_W-1:0] dat_col_q;
  logic                 dat_left_q;
  logic [   WORD_W-1:0] led_word_q;
  logic                 led_left_q;
  logic [   WORD_W-1:0] lel_word_q;
  logic                 lel_left_q;
  logic [RSP_CNT_W-1:0] dat_used_q;
  logic [RSP_CNT_W-1:0] led_used_q;
  logic [RSP_CNT_W-1:0] lel_used_q;
  logic                 dat_take;
  logic                 led_take;
  logic                 lel_take;
  logic                 dat_pop;
  logic                 led_pop;
  logic                 lel_pop;
  logic                 dat_left_d;
  logic                 led_left_d;
  logic                 lel_left_d;

  assign dat_rd_valid = iss_active_q && (iss_kind_q == FRM_SECTOR) && dat_left_q && (dat_used_q != RSP_FULL);
  assign led_rd_valid = iss_active_q && (iss_kind_q == FRM_LLR) && led_left_q && (led_used_q != RSP_FULL);
  assign lel_rd_valid = iss_active_q && (iss_kind_q == FRM_LLR) && lel_left_q && (lel_used_q != RSP_FULL);

  assign dat_rd.sel = iss_tag_q;
  assign dat_rd.col = dat_col_q;
  assign led_rd.sel = iss_tag_q;
  assign led_rd.col = led_word_q[WORD_W-1:SB_W];
  assign led_rd.sb = led_word_q[SB_W-1:0];
  assign lel_rd.sel = iss_tag_q;
  assign lel_rd.col = lel_word_q[WORD_W-1:SB_W];
  assign lel_rd.sb = lel_word_q[SB_W-1:0];

  assign dat_take = dat_rd_valid && dat_rd_ready;
  assign led_take = led_rd_valid && led_rd_ready;
  assign lel_take = lel_rd_valid && lel_rd_ready;

  assign dat_left_d = dat_left_q && !(dat_take && (dat_col_q == COL_LAST));
  assign led_left_d = led_left_q && !(led_take && (led_word_q == WORD_LAST));
  assign lel_left_d = lel_left_q && !(lel_take && (lel_word_q == WORD_LAST));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active_q <= 1'b0;
      iss_kind_q   <= FRM_STATUS;
      iss_tag_q    <= '0;
      dat_col_q    <= '0;
      dat_left_q   <= 1'b0;
      led_word_q   <= '0;
      led_left_q   <= 1'b0;
      lel_word_q   <= '0;
      lel_left_q   <= 1'b0;
    end else if (select) begin
      iss_active_q <= (desc_push_data.kind != FRM_STATUS);
      iss_kind_q   <= desc_push_data.kind;
      iss_tag_q    <= desc_push_data.tag;
      dat_col_q    <= '0;
      dat_left_q   <= (desc_push_data.kind == FRM_SECTOR);
      led_word_q   <= '0;
      led_left_q   <= (desc_push_data.kind == FRM_LLR);
      lel_word_q   <= '0;
      lel_left_q   <= (desc_push_data.kind == FRM_LLR);
    end else begin
      iss_active_q <= dat_left_d || led_left_d || lel_left_d;
      dat_left_q   <= dat_left_d;
      led_left_q   <= led_left_d;
      lel_left_q   <= lel_left_d;
      if (dat_take) begin
        dat_col_q <= dat_col_q + 1'b1;
      end
      if (led_take) begin
        led_word_q <= led_word_q + 1'b1;
      end
      if (lel_take) begin
        lel_word_q <= lel_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_used_q <= '0;
      led_used_q <= '0;
      lel_used_q <= '0;
    end else begin
      dat_used_q <= dat_used_q + RSP_CNT_W'(dat_take) - RSP_CNT_W'(dat_pop);
      led_used_q <= led_used_q + RSP_CNT_W'(led_take) - RSP_CNT_W'(led_pop);
      lel_used_q <= lel_used_q + RSP_CNT_W'(lel_take) - RSP_CNT_W'(lel_pop);
    end
  end

  // ==========================================================================
  // Response FIFOs
  // ==========================================================================

  dat_word_t dat_head;
  led_word_t led_head;
  lel_word_t lel_head;
  logic      dat_empty;
  logic      led_empty;
  logic      lel_empty;

  // Read credits bound the response FIFOs, so their full flags stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  azr_fifo #(
      .T    (dat_word_t),
      .DEPTH(RSP_DEPTH)
  ) u_dat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dat_rsp_valid),
      .push_data(dat_rsp_data),
      .pop      (dat_pop),
      .head     (dat_head),
      .empty    (dat_empty),
      .full     ()
  );

  azr_fifo #(
      .T    (led_word_t),
      .DEPTH(RSP_DEPTH)
  ) u_led_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (led_rsp_valid),
      .push_data(led_rsp_data),
      .pop      (led_pop),
      .head     (led_head),
      .empty    (led_empty),
      .full     ()
  );

  azr_fifo #(
      .T    (lel_word_t),
      .DEPTH(RSP_DEPTH)
  ) u_lel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lel_rsp_valid),
      .push_data(lel_rsp_data),
      .pop      (lel_pop),
      .head     (lel_head),
      .empty    (lel_empty),
      .full     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Beats
  // ==========================================================================

  logic  produce;
  logic  out_full;
  beat_t beat;

  azr_output_beat u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(!desc_empty),
      .desc_pop  (desc_pop),
      .desc      (desc),
      .dat_valid (!dat_empty),
      .dat_pop   (dat_pop),
      .dat_head  (dat_head),
      .llr_valid (!led_empty && !lel_empty),
      .llr_pop   (led_pop),
      .led_head  (led_head),
      .lel_head  (lel_head),
      .beat_valid(produce),
      .beat_ready(!out_full),
      .beat      (beat)
  );

  assign lel_pop = led_pop;

  // ==========================================================================
  // Stream
  // ==========================================================================

  // Two-entry skid queue: a beat is made every clock while TREADY is high,
  // and the payload holds from the queue head while it is low.
  beat_t                       out_head;
  logic                        out_empty;
  logic                        out_take;
  logic                        free_valid_q;
  logic        [SET_SEL_W-1:0] free_tag_q;
  azr_events_t                 events_q;

  azr_fifo #(
      .T    (beat_t),
      .DEPTH(2)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (produce),
      .push_data(beat),
      .pop      (out_take),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full)
  );

  assign m_axis_tvalid = !out_empty;
  assign m_axis_tdata  = out_head.data;
  assign m_axis_tlast  = out_head.last;
  assign m_axis_tuser  = out_head.user;
  assign m_axis_tdest  = out_head.dest;
  assign out_take      = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_tag_q   <= '0;
      events_q     <= '0;
    end else begin
      free_valid_q <= out_take && out_head.free;
      free_tag_q   <= out_head.free_tag;
      events_q     <= out_take ? out_head.events : '0;
    end
  end

  assign set_free_valid = free_valid_q;
  assign set_free_tag = free_tag_q;
  assign events = events_q;
  assign busy           = !req_empty || !llr_empty || iss_active_q || !desc_empty || !out_empty
      || free_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  logic              sector_seen;
  logic [ SEQ_W-1:0] sector_last_seq;
  logic              llr_seen;
  logic [ SEQ_W-1:0] llr_last_seq;
  logic              first_beat_q;
  logic [BEAT_W-1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
      taken_q      <= '0;
    end else if (out_take) begin
      first_beat_q <= m_axis_tlast;
      taken_q      <= m_axis_tlast ? '0 : taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_seen     <= 1'b0;
      sector_last_seq <= '0;
      llr_seen        <= 1'b0;
      llr_last_seq    <= '0;
    end else if (out_take && first_beat_q) begin
      if (m_axis_tdest) begin
        llr_seen     <= 1'b1;
        llr_last_seq <= m_axis_tdata[SEQ_W-1:0];
      end else begin
        sector_seen     <= 1'b1;
        sector_last_seq <= m_axis_tdata[SEQ_W-1:0];
      end
    end
  end

  function automatic logic seq_after(logic [SEQ_W-1:0] earlier, logic [SEQ_W-1:0] later);
    logic [SEQ_W-1:0] diff;
    diff = later - earlier;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
      && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tdest
  ))
  else $error("azr_output: stream payload changed while TREADY was low");

  a_sector_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && first_beat_q && !m_axis_tdest && sector_seen
      |-> seq_after(
      sector_last_seq, m_axis_tdata[SEQ_W-1:0]
  ))
  else $error("azr_output: sector frames out of sequence");

  a_llr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && first_beat_q && m_axis_tdest && llr_seen
      |-> seq_after(
      llr_last_seq, m_axis_tdata[SEQ_W-1:0]
  ))
  else $error("azr_output: LLR frames out of sequence");

  a_first_beat_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && first_beat_q |-> m_axis_tuser)
  else $error("azr_output: frame begins without TUSER");

  a_sector_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tdest && !first_beat_q
      |-> m_axis_tuser == (taken_q == BEAT_W'(1)))
  else $error("azr_output: TUSER of a sector frame beyond the schedule beat");

  a_schedule_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tdest && (taken_q == BEAT_W'(1))
      |-> m_axis_tdata[AXIS_W-1:SEGMENTS] == '0)
  else $error("azr_output: schedule beat carries bits above SEGMASK");

  a_sector_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tdest && m_axis_tlast && !first_beat_q |-> taken_q == SECTOR_LAST)
  else $error("azr_output: sector frame of the wrong length");

  a_llr_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tdest && m_axis_tlast |-> taken_q == LLR_LAST)
  else $error("azr_output: LLR frame of the wrong length");

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_used_q <= RSP_FULL)
  else $error("azr_output: data reads beyond the response FIFO");

  a_led_credit :
  assert property (@(posedge clk) disable iff (!rst_n) led_used_q <= RSP_FULL)
  else $error("azr_output: Le_det reads beyond the response FIFO");

  a_lel_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lel_used_q <= RSP_FULL)
  else $error("azr_output: Le_ldpc reads beyond the response FIFO");

  a_llr_queue :
  assert property (@(posedge clk) disable iff (!rst_n) llr_push |-> !llr_full)
  else $error("azr_output: LLR queue overflow");

  a_dat_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_rd_valid && !dat_rd_ready |=> dat_rd_valid && $stable(
      dat_rd
  ))
  else $error("azr_output: data read changed while waiting");

  a_led_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      led_rd_valid && !led_rd_ready |=> led_rd_valid && $stable(
      led_rd
  ))
  else $error("azr_output: Le_det read changed while waiting");

  a_lel_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lel_rd_valid && !lel_rd_ready |=> lel_rd_valid && $stable(
      lel_rd
  ))
  else $error("azr_output: Le_ldpc read changed while waiting");
  // verilator coverage_on
`endif

endmodule
