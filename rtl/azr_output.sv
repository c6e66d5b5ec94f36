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
    input  logic                            abandon_valid,
    input  logic           [ SET_SEL_W-1:0] abandon_tag,
    input  logic                            present_hold,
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
    output logic                            present_valid,
    output logic           [ SET_SEL_W-1:0] present_tag,
    output logic                            set_free_valid,
    output logic           [ SET_SEL_W-1:0] set_free_tag,
    output azr_events_t                     events,
    output logic                            busy
);

  localparam int QUEUE_DEPTH = 2;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [COL_W-1:0] COL_LAST = COL_W'(INFO_COLS - 1);
  localparam logic [RSP_CNT_W-1:0] RSP_FULL = RSP_CNT_W'(RSP_DEPTH);
  localparam logic [COUNT_W-1:0] QUEUE_FULL = COUNT_W'(QUEUE_DEPTH);

  typedef logic [DAT_WIDE_W-1:0] dat_word_t;

  // Status-only frame of an abandoned request
  function automatic frame_t abandon_request(frame_t request);
    frame_t result;
    result                 = request;
    result.status.outcome  = OUT_STATUS_ONLY;
    result.status.reason   = RSN_OVERRUN;
    result.status.bch      = BCH_NOT_RUN;
    result.status.corr_pos = {3{NO_POSITION}};
    result.status_only     = 1'b1;
    result.llr_frame       = 1'b0;
    return result;
  endfunction

  function automatic frame_desc_t abandon_desc(frame_desc_t desc, logic [RSP_CNT_W-1:0] drop);
    frame_desc_t result;
    result                 = desc;
    result.kind            = FRM_STATUS;
    result.status.outcome  = OUT_STATUS_ONLY;
    result.status.reason   = RSN_OVERRUN;
    result.status.bch      = BCH_NOT_RUN;
    result.status.corr_pos = {3{NO_POSITION}};
    result.free_at_end     = 1'b0;
    result.llr             = 1'b0;
    result.drop            = drop;
    return result;
  endfunction

  // ==========================================================================
  // Request queue
  // ==========================================================================

  // Sector frames wait in request order. An abandon turns a waiting request
  // that holds its set into a status-only one in place.
  frame_t                   req_q       [QUEUE_DEPTH];
  frame_t                   req_entry   [QUEUE_DEPTH];
  frame_t                   req_in;
  logic   [    COUNT_W-1:0] req_count_q;
  logic   [QUEUE_DEPTH-1:0] req_hit;
  logic                     req_in_hit;
  logic                     req_push;
  logic                     req_pop;

  assign frame_ready = (req_count_q != QUEUE_FULL);
  assign req_push    = frame_valid && frame_ready;
  assign req_in_hit  = abandon_valid && !frame.status_only && (frame.tag == abandon_tag);
  assign req_in      = req_in_hit ? abandon_request(frame) : frame;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      req_hit[k] = abandon_valid && (req_count_q > COUNT_W'(k)) && !req_q[k].status_only
          && (req_q[k].tag == abandon_tag);
      req_entry[k] = req_hit[k] ? abandon_request(req_q[k]) : req_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_count_q <= '0;
    end else begin
      req_count_q <= req_count_q + COUNT_W'(req_push) - COUNT_W'(req_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      req_q[0] <= (req_count_q == QUEUE_FULL) ? req_entry[1] : req_in;
      req_q[1] <= req_in;
    end else begin
      req_q[0] <= (req_count_q == '0) ? req_in : req_entry[0];
      req_q[1] <= (req_count_q == COUNT_W'(1)) ? req_in : req_entry[1];
    end
  end

  // ==========================================================================
  // Sector frame selection
  // ==========================================================================

  // A frame is selected once every read of the previous one is issued, so
  // the reads of the next frame overlap the last beats of the current one.
  frame_t                        req_head;
  frame_desc_t                   sel_desc;
  frame_desc_t                   desc_q        [QUEUE_DEPTH];
  frame_desc_t                   desc_entry    [QUEUE_DEPTH];
  logic        [    COUNT_W-1:0] desc_count_q;
  logic        [QUEUE_DEPTH-1:0] desc_hit;
  logic                          desc_pop;
  logic                          select;
  logic                          iss_active_q;
  logic        [  SET_SEL_W-1:0] iss_tag_q;
  logic        [      COL_W-1:0] dat_col_q;
  logic                          dat_take;
  logic                          sec_at_header;
  logic        [  RSP_CNT_W-1:0] drop_now;

  assign req_head = req_entry[0];
  assign select   = !iss_active_q && (desc_count_q != QUEUE_FULL) && (req_count_q != '0);
  assign req_pop  = select;

  always_comb begin
    sel_desc             = '0;
    sel_desc.kind        = req_head.status_only ? FRM_STATUS : FRM_SECTOR;
    sel_desc.status      = req_head.status;
    sel_desc.stamps      = req_head.stamps;
    sel_desc.seg_mask    = req_head.seg_mask;
    sel_desc.tag         = req_head.tag;
    sel_desc.free_at_end = !req_head.status_only && !req_head.llr_frame;
    sel_desc.no_ldpc     = !req_head.end_pass;
    sel_desc.llr         = !req_head.status_only && req_head.llr_frame;
  end

  // A sector frame can be abandoned until its status beat is made. Only the
  // frame whose reads are being issued can be in that state, because the
  // read credits keep the reads within RSP_DEPTH words of the beats. Its
  // words already read are dropped when it leaves the queue.
  assign drop_now = RSP_CNT_W'(dat_col_q) + RSP_CNT_W'(dat_take);

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      desc_hit[k] = abandon_valid && (desc_count_q > COUNT_W'(k)) && (desc_q[k].kind == FRM_SECTOR)
          && (desc_q[k].tag == abandon_tag) && ((k != 0) || sec_at_header);
      desc_entry[k] = desc_hit[k] ? abandon_desc(desc_q[k], drop_now) : desc_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_count_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + COUNT_W'(select) - COUNT_W'(desc_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_pop) begin
      desc_q[0] <= (desc_count_q == QUEUE_FULL) ? desc_entry[1] : sel_desc;
      desc_q[1] <= sel_desc;
    end else begin
      desc_q[0] <= (desc_count_q == '0) ? sel_desc : desc_entry[0];
      desc_q[1] <= (desc_count_q == COUNT_W'(1)) ? sel_desc : desc_entry[1];
    end
  end

  // ==========================================================================
  // Data area reads
  // ==========================================================================

  // The response FIFO has a credit count of reads in flight plus words held,
  // because responses cannot be stalled.
  logic [RSP_CNT_W-1:0] dat_used_q;
  logic [RSP_CNT_W-1:0] drop_q;
  logic                 dat_pop;
  logic                 beat_dat_pop;
  logic                 drop_pop;
  logic                 iss_hit;

  assign dat_rd_valid = iss_active_q && (dat_used_q != RSP_FULL);
  assign dat_rd.sel   = iss_tag_q;
  assign dat_rd.col   = dat_col_q;
  assign dat_take     = dat_rd_valid && dat_rd_ready;
  assign iss_hit      = |desc_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active_q <= 1'b0;
      iss_tag_q    <= '0;
      dat_col_q    <= '0;
    end else if (select) begin
      iss_active_q <= (sel_desc.kind == FRM_SECTOR);
      iss_tag_q    <= sel_desc.tag;
      dat_col_q    <= '0;
    end else begin
      iss_active_q <= iss_active_q && !iss_hit && !(dat_take && (dat_col_q == COL_LAST));
      if (dat_take) begin
        dat_col_q <= dat_col_q + 1'b1;
      end
    end
  end

  // Words of abandoned frames
  logic                 desc_drop;
  logic [RSP_CNT_W-1:0] desc_drop_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_used_q <= '0;
      drop_q     <= '0;
    end else begin
      dat_used_q <= dat_used_q + RSP_CNT_W'(dat_take) - RSP_CNT_W'(dat_pop);
      drop_q     <= drop_q - RSP_CNT_W'(drop_pop) + (desc_drop ? desc_drop_words : '0);
    end
  end

  dat_word_t dat_head;
  logic      dat_empty;

  // Read credits bound the response FIFO, so its full flag stays open.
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
  /* verilator lint_on PINCONNECTEMPTY */

  assign drop_pop = (drop_q != '0) && !dat_empty;
  assign dat_pop  = beat_dat_pop || drop_pop;

  // ==========================================================================
  // Sector beats
  // ==========================================================================

  logic  sec_offer;
  logic  sec_ok;
  logic  sec_ready;
  logic  sec_produce;
  beat_t sec_beat;
  logic  out_load;

  /* verilator lint_off PINCONNECTEMPTY */
  azr_output_beat u_sector_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(desc_count_q != '0),
      .desc_pop  (desc_pop),
      .desc      (desc_entry[0]),
      .dat_valid (!dat_empty && (drop_q == '0)),
      .dat_pop   (beat_dat_pop),
      .dat_head  (dat_head),
      .llr_valid (1'b0),
      .llr_pop   (),
      .led_head  ('0),
      .lel_head  ('0),
      .at_header (sec_at_header),
      .beat_offer(sec_offer),
      .beat_valid(sec_produce),
      .beat_ready(sec_ready),
      .beat      (sec_beat)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign desc_drop       = desc_pop && (desc_entry[0].kind == FRM_STATUS);
  assign desc_drop_words = desc_entry[0].drop;

  // While the scheduler holds presentation, no status beat of a frame that
  // holds a set goes out.
  assign sec_ok          = sec_offer && !(present_hold && sec_beat.present);
  assign sec_ready       = out_load && !(present_hold && sec_beat.present);

  // ==========================================================================
  // LLR frames
  // ==========================================================================

  // An LLR frame is queued with the last beat of its sector frame, so it
  // always follows that frame.
  logic     llr_job_push;
  llr_job_t llr_job;
  logic     llr_offer;
  logic     llr_ready;
  logic     llr_produce;
  beat_t    llr_beat;
  logic     llr_busy;

  assign llr_job_push    = sec_produce && sec_beat.last && desc_entry[0].llr;
  assign llr_job.seq     = desc_entry[0].status.seq;
  assign llr_job.tag     = desc_entry[0].tag;
  assign llr_job.no_ldpc = desc_entry[0].no_ldpc;

  azr_output_llr #(
      .set_addr_t(set_addr_t)
  ) u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_push     (llr_job_push),
      .job          (llr_job),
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
      .beat_offer   (llr_offer),
      .beat_ready   (llr_ready),
      .beat_valid   (llr_produce),
      .beat         (llr_beat),
      .busy         (llr_busy)
  );

  // ==========================================================================
  // Stream
  // ==========================================================================

  // One output register. At every beat boundary a sector beat that is ready
  // goes first, and an LLR beat takes the boundary otherwise.
  logic                        out_valid_q;
  beat_t                       out_q;
  logic                        out_take;
  logic                        present_valid_q;
  logic        [SET_SEL_W-1:0] present_tag_q;
  logic                        free_valid_q;
  logic        [SET_SEL_W-1:0] free_tag_q;
  azr_events_t                 events_q;

  assign out_load  = !out_valid_q || m_axis_tready;
  assign llr_ready = out_load && !sec_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= sec_produce || llr_produce;
    end
  end

  always_ff @(posedge clk) begin
    if (sec_produce) begin
      out_q <= sec_beat;
    end else if (llr_produce) begin
      out_q <= llr_beat;
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_q.data;
  assign m_axis_tlast  = out_q.last;
  assign m_axis_tuser  = out_q.user;
  assign m_axis_tdest  = out_q.dest;
  assign out_take      = out_valid_q && m_axis_tready;

  // Presentation is reported in the first clock its beat is on the bus.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_valid_q <= 1'b0;
      present_tag_q   <= '0;
      free_valid_q    <= 1'b0;
      free_tag_q      <= '0;
      events_q        <= '0;
    end else begin
      present_valid_q <= sec_produce && sec_beat.present;
      if (sec_produce && sec_beat.present) begin
        present_tag_q <= sec_beat.free_tag;
      end
      free_valid_q <= out_take && out_q.free;
      free_tag_q   <= out_q.free_tag;
      events_q     <= out_take ? out_q.events : '0;
    end
  end

  assign present_valid = present_valid_q;
  assign present_tag = present_tag_q;
  assign set_free_valid = free_valid_q;
  assign set_free_tag = free_tag_q;
  assign events = events_q;
  assign busy           = (req_count_q != '0) || (desc_count_q != '0) || iss_active_q
      || (dat_used_q != '0) || out_valid_q || free_valid_q || llr_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  logic [             1:0]             first_beat_q;
  logic [             1:0][BEAT_W-1:0] taken_q;
  logic [             1:0]             seen_q;
  logic [             1:0][ SEQ_W-1:0] last_seq_q;
  logic                                in_first;
  logic [      BEAT_W-1:0]             in_taken;
  // Every tag value has a mark, so a tag beyond the sets reads a known one
  logic [2**SET_SEL_W-1:0]             abandoned_q;
  logic [2**SET_SEL_W-1:0]             abandon_mark;

  assign in_first = first_beat_q[m_axis_tdest];
  assign in_taken = taken_q[m_axis_tdest];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= '1;
      taken_q      <= '0;
      seen_q       <= '0;
      last_seq_q   <= '0;
    end else if (out_take) begin
      first_beat_q[m_axis_tdest] <= m_axis_tlast;
      taken_q[m_axis_tdest]      <= m_axis_tlast ? '0 : in_taken + 1'b1;
      if (in_first) begin
        seen_q[m_axis_tdest]     <= 1'b1;
        last_seq_q[m_axis_tdest] <= m_axis_tdata[SEQ_W-1:0];
      end
    end
  end

  // Sets abandoned while the framer held their request, until a new request
  // for the set arrives
  always_comb begin
    abandon_mark = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (req_hit[k]) abandon_mark[req_q[k].tag] = 1'b1;
      if (desc_hit[k]) abandon_mark[desc_q[k].tag] = 1'b1;
    end
    if (req_push && req_in_hit) abandon_mark[frame.tag] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q <= '0;
    end else begin
      for (int s = 0; s < 2 ** SET_SEL_W; s++) begin
        if (abandon_mark[s]) begin
          abandoned_q[s] <= 1'b1;
        end else if (req_push && !frame.status_only && (int'(frame.tag) == s)) begin
          abandoned_q[s] <= 1'b0;
        end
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

  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && in_first && seen_q[m_axis_tdest]
      |-> seq_after(
      last_seq_q[m_axis_tdest], m_axis_tdata[SEQ_W-1:0]
  ))
  else $error("azr_output: frames of TDEST %0d out of sequence", m_axis_tdest);

  a_first_beat_user :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && in_first |-> m_axis_tuser)
  else $error("azr_output: frame begins without TUSER");

  a_sector_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tdest && !in_first |-> m_axis_tuser == (in_taken == BEAT_W'(1)))
  else $error("azr_output: TUSER of a sector frame beyond the schedule beat");

  a_sector_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tdest && m_axis_tlast && !in_first |-> in_taken == SECTOR_LAST)
  else $error("azr_output: sector frame of the wrong length");

  a_llr_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tdest |-> m_axis_tlast == (in_taken == LLR_LAST))
  else $error("azr_output: LLR frame of the wrong length");

  // A ready sector beat waits for the beat in flight only
  a_sector_first :
  assert property (@(posedge clk) disable iff (!rst_n) out_load && sec_ok |-> sec_produce)
  else $error("azr_output: ready sector beat held behind an LLR beat");

  a_llr_continues :
  assert property (@(posedge clk) disable iff (!rst_n) out_load && !sec_ok && llr_offer |-> llr_produce)
  else $error("azr_output: ready LLR beat held with no sector beat waiting");

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_used_q <= RSP_FULL)
  else $error("azr_output: data reads beyond the response FIFO");

  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) drop_q <= dat_used_q)
  else $error("azr_output: more words to drop than read");

  a_abandon_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_hit[0] || desc_hit[1] |-> iss_active_q && (desc_hit[0] ? (desc_count_q == COUNT_W'(1))
      : (desc_count_q == QUEUE_FULL)) && (dat_col_q <= COL_W'(RSP_DEPTH)))
  else $error("azr_output: abandoned frame is not the frame being read");

  a_abandon_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!dat_rd_valid || !abandoned_q[dat_rd.sel]) && (!led_rd_valid || !abandoned_q[led_rd.sel])
      && (!lel_rd_valid || !abandoned_q[lel_rd.sel]))
  else $error("azr_output: read of an abandoned set after the abandon clock");

  a_abandon_no_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_free_valid |-> !abandoned_q[set_free_tag])
  else $error("azr_output: abandoned set %0d freed", set_free_tag);

  a_abandon_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tdest && !in_first |-> !abandoned_q[out_q.free_tag])
  else $error("azr_output: abandoned frame of set %0d sent beyond its status beat", out_q.free_tag);

  a_present_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      present_valid |-> m_axis_tvalid && !m_axis_tdest && in_first && !m_axis_tlast
      && (out_q.free_tag == present_tag) && !$past(
      m_axis_tvalid && !m_axis_tready
  ))
  else $error("azr_output: presentation reported apart from the status beat");

  a_present_reported :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && out_q.present && !$past(
      m_axis_tvalid && !m_axis_tready
  ) |-> present_valid)
  else $error("azr_output: status beat presented without its report");

  a_present_hold :
  assert property (@(posedge clk) disable iff (!rst_n) present_hold |=> !present_valid)
  else $error("azr_output: status beat presented while presentation was held");
  // verilator coverage_on
`endif

endmodule
