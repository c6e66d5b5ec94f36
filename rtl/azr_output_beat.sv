// ============================================================================
// azr_output_beat.sv : beats of sector and LLR frames
// ============================================================================

module azr_output_beat
  import azr_pkg::*;
  import azr_output_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         desc_valid,
    output logic                         desc_pop,
    // The framer reads the queue fields of the descriptor, LLR job and drop
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_desc_t                  desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         dat_valid,
    output logic                         dat_pop,
    input  logic        [DAT_WIDE_W-1:0] dat_head,
    input  logic                         llr_valid,
    output logic                         llr_pop,
    input  logic        [LED_WORD_W-1:0] led_head,
    input  logic        [LEL_WORD_W-1:0] lel_head,
    output logic                         at_header,
    output logic                         beat_offer,
    output logic                         beat_valid,
    input  logic                         beat_ready,
    output beat_t                        beat
);

  localparam int BEAT_BITS_W = $clog2(AXIS_W);

  // ==========================================================================
  // Beat counter
  // ==========================================================================

  logic [BEAT_W-1:0] beat_q;
  logic [       1:0] part_q;
  logic              header;
  logic              schedule;
  logic              data_ok;
  logic              last;
  logic              produce;

  assign header   = (beat_q == '0);
  assign schedule = (desc.kind == FRM_SECTOR) && (beat_q == SCHEDULE_BEAT);

  always_comb begin
    case (desc.kind)
      FRM_SECTOR: begin
        data_ok = header || schedule || dat_valid;
        last    = (beat_q == SECTOR_LAST);
      end
      FRM_LLR: begin
        data_ok = header || llr_valid;
        last    = (beat_q == LLR_LAST);
      end
      default: begin
        data_ok = 1'b1;
        last    = 1'b1;
      end
    endcase
  end

  assign at_header  = header;
  assign beat_offer = desc_valid && data_ok;
  assign produce    = beat_offer && beat_ready;
  assign beat_valid = produce;
  assign desc_pop = produce && last;
  assign dat_pop  = produce && (desc.kind == FRM_SECTOR) && !header && !schedule && part_q[0];
  assign llr_pop  = produce && (desc.kind == FRM_LLR) && !header && (part_q == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      part_q <= '0;
    end else if (produce) begin
      if (last) begin
        beat_q <= '0;
        part_q <= '0;
      end else begin
        beat_q <= beat_q + 1'b1;
        part_q <= (header || schedule) ? 2'd0 : part_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Beat contents
  // ==========================================================================

  // Reported LLRs of sixteen positions
  logic [ LLR_PER_BEAT*LE_DET_W-1:0] led_part;
  logic [LLR_PER_BEAT*LE_LDPC_W-1:0] lel_part;
  logic [                AXIS_W-1:0] llr_data;

  assign led_part = led_head[int'(part_q)*LLR_PER_BEAT*LE_DET_W+:LLR_PER_BEAT*LE_DET_W];
  assign lel_part = lel_head[int'(part_q)*LLR_PER_BEAT*LE_LDPC_W+:LLR_PER_BEAT*LE_LDPC_W];

  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      logic signed [ LE_DET_W-1:0] det;
      logic signed [LE_LDPC_W-1:0] ldpc;
      logic signed [  LE_LDPC_W:0] sum;
      det  = $signed(led_part[i*LE_DET_W+:LE_DET_W]);
      ldpc = desc.no_ldpc ? '0 : $signed(lel_part[i*LE_LDPC_W+:LE_LDPC_W]);
      sum  = (LE_LDPC_W + 1)'(det) + (LE_LDPC_W + 1)'(ldpc);
      if (sum > (LE_LDPC_W + 1)'(LE_LDPC_MAX)) begin
        llr_data[i*LLR_W+:LLR_W] = LLR_W'(LE_LDPC_MAX);
      end else if (sum < -(LE_LDPC_W + 1)'(LE_LDPC_MAX)) begin
        llr_data[i*LLR_W+:LLR_W] = LLR_W'(-LE_LDPC_MAX);
      end else begin
        llr_data[i*LLR_W+:LLR_W] = sum[LLR_W-1:0];
      end
    end
  end

  // Corrected positions of the sector frame, applied as the beats are made
  logic [AXIS_W-1:0] flip;

  always_comb begin
    flip = '0;
    for (int q = 0; q < 3; q++) begin
      logic [15:0] pos;
      pos = desc.status.corr_pos[q];
      if ((desc.status.outcome == OUT_CORRECTED) && (pos != NO_POSITION)
          && (BEAT_W'(pos >> BEAT_BITS_W) == beat_q - DATA_FIRST)) begin
        flip[pos[BEAT_BITS_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    beat          = '0;
    beat.last     = last;
    beat.user     = header || schedule;
    beat.dest     = (desc.kind == FRM_LLR);
    beat.free     = last && desc.free_at_end;
    beat.free_tag = desc.tag;
    beat.present  = header && (desc.kind == FRM_SECTOR);
    if (header && (desc.kind == FRM_LLR)) begin
      beat.data[SEQ_W-1:0] = desc.status.seq;
    end else if (header) begin
      beat.data              = desc.status;
      beat.events.sector_out = 1'b1;
      beat.events.clean      = (desc.status.outcome == OUT_CLEAN);
      beat.events.corrected  = (desc.status.outcome == OUT_CORRECTED);
      beat.events.failed     = (desc.status.outcome == OUT_FAILED);
      beat.events.truncated  = (desc.status.reason == RSN_TRUNCATED);
      beat.events.overrun    = (desc.status.reason == RSN_OVERRUN);
    end else if (schedule) begin
      beat.data[$bits(azr_sched_beat_t)-1:0] = {desc.stamps, desc.seg_mask};
    end else if (desc.kind == FRM_LLR) begin
      beat.data = llr_data;
    end else begin
      beat.data = (part_q[0] ? dat_head[DAT_WIDE_W-1:AXIS_W] : dat_head[AXIS_W-1:0]) ^ flip;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_corr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      produce && header && (desc.kind == FRM_SECTOR) && (desc.status.outcome == OUT_CORRECTED)
      |-> (int'(desc.status.corr_pos[0]) < K_BITS) || (desc.status.bch == BCH_ZERO))
  else $error("azr_output_beat: corrected position outside the information word");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dat_pop -> dat_valid) && (llr_pop -> llr_valid) && (desc_pop -> desc_valid))
  else $error("azr_output_beat: pop of an empty queue");

  a_status_only_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      produce && (desc.kind == FRM_STATUS) |-> beat.user && beat.last)
  else $error("azr_output_beat: status-only frame without TUSER and TLAST");
  // verilator coverage_on
`endif

endmodule
