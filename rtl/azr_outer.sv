// ============================================================================
// azr_outer.sv : outer decoder control and sector decision
// ============================================================================

module azr_outer
  import azr_pkg::*;
  import azr_outer_pkg::*;
#(
    parameter type syndrome_t = azr_syndrome_t,
    parameter type handoff_t  = azr_handoff_t,
    parameter type frame_t    = azr_frame_req_t,
    parameter type set_addr_t = azr_set_addr_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Every unit takes the whole configuration and reads its own fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  azr_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       syn_valid,
    input  syndrome_t                  syn,
    input  logic                       handoff_valid,
    output logic                       handoff_ready,
    input  handoff_t                   handoff,
    input  logic                       abandon_valid,
    input  logic      [ SET_SEL_W-1:0] abandon_tag,
    output logic                       frame_valid,
    input  logic                       frame_ready,
    output frame_t                     frame,
    output logic                       led_rd_valid,
    input  logic                       led_rd_ready,
    output set_addr_t                  led_rd,
    input  logic                       led_rsp_valid,
    input  logic      [LED_WORD_W-1:0] led_rsp_data,
    output logic                       lel_rd_valid,
    input  logic                       lel_rd_ready,
    output set_addr_t                  lel_rd,
    input  logic                       lel_rsp_valid,
    input  logic      [LEL_WORD_W-1:0] lel_rsp_data,
    output logic                       dat_wr_valid,
    input  logic                       dat_wr_ready,
    output set_addr_t                  dat_wr,
    output logic      [  WORD_POS-1:0] dat_wr_data
);

  localparam int SETS = RESULT_SETS;

  typedef enum logic [2:0] {
    OD_IDLE,
    OD_READ,
    OD_SOLVE,
    OD_DECIDE,
    OD_FRAME,
    OD_DRAIN
  } od_e;

  // ==========================================================================
  // Syndrome store
  // ==========================================================================

  logic [SETS-1:0] syn_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_zero_q <= '0;
    end else if (syn_valid) begin
      syn_zero_q[syn.tag] <= (syn.s1 == '0) && (syn.s3 == '0);
    end
  end

  // ==========================================================================
  // Sector in hand
  // ==========================================================================

  od_e               state_q;
  handoff_t          sector_q;
  azr_status_t       status_q;
  logic              no_ldpc_q;
  logic              abandoned_q;
  logic              read_start;
  logic              read_done;
  logic              lrp_done;
  logic              solve_start;
  logic              select_done;
  logic              found;
  logic              found_empty;
  pos_t        [2:0] corr;
  logic              take_hit;
  logic              held_hit;
  logic              pass_hit;
  logic              fetch_idle;
  logic              writes_idle;
  logic              select_idle;

  // An abandon reaches the sector in hand from its hand-off to its frame
  // request, also in the clock of either. Reads and writes of the set stop
  // from the next clock, and the words in flight are dropped. The decision
  // waits until the candidates still coming from the solver are collected.
  assign take_hit = (state_q == OD_IDLE) && handoff_valid && abandon_valid && !handoff.status_only
      && (handoff.tag == abandon_tag);
  assign held_hit = (state_q != OD_IDLE) && abandon_valid && !sector_q.status_only && !abandoned_q
      && (sector_q.tag == abandon_tag);
  assign pass_hit = held_hit && ((state_q == OD_READ) || (state_q == OD_SOLVE));

  assign handoff_ready = (state_q == OD_IDLE);
  assign read_start    = (state_q == OD_IDLE) && handoff_valid && !handoff.status_only
      && !handoff.converged && !take_hit;
  assign solve_start = (state_q == OD_READ) && read_done && lrp_done && !held_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= OD_IDLE;
      sector_q    <= '0;
      no_ldpc_q   <= 1'b0;
      abandoned_q <= 1'b0;
    end else begin
      if (held_hit || take_hit) begin
        abandoned_q <= 1'b1;
      end
      case (state_q)
        OD_IDLE: begin
          if (handoff_valid) begin
            sector_q    <= handoff;
            no_ldpc_q   <= !handoff.end_pass;
            abandoned_q <= take_hit;
            state_q     <= read_start ? OD_READ : OD_DECIDE;
          end
        end
        OD_READ: begin
          if (pass_hit) state_q <= OD_DRAIN;
          else if (solve_start) state_q <= OD_SOLVE;
        end
        OD_SOLVE: begin
          if (pass_hit) state_q <= OD_DRAIN;
          else if (select_done) state_q <= OD_DECIDE;
        end
        OD_DRAIN: begin
          if (fetch_idle && writes_idle && select_idle) state_q <= OD_DECIDE;
        end
        OD_DECIDE: begin
          state_q <= OD_FRAME;
        end
        default: begin
          if (frame_ready) state_q <= OD_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if ((state_q == OD_FRAME) && held_hit && !frame_ready) begin
      status_q.outcome  <= OUT_STATUS_ONLY;
      status_q.reason   <= RSN_OVERRUN;
      status_q.bch      <= BCH_NOT_RUN;
      status_q.corr_pos <= {3{NO_POSITION}};
    end else if (state_q == OD_DECIDE) begin
      status_q          <= sector_q.status;
      status_q.corr_pos <= {3{NO_POSITION}};
      if (abandoned_q || held_hit) begin
        status_q.outcome <= OUT_STATUS_ONLY;
        status_q.reason  <= RSN_OVERRUN;
        status_q.bch     <= BCH_NOT_RUN;
      end else if (sector_q.status_only) begin
        status_q.outcome <= OUT_STATUS_ONLY;
        status_q.bch     <= BCH_NOT_RUN;
      end else if (sector_q.converged && syn_zero_q[sector_q.tag]) begin
        status_q.outcome <= OUT_CLEAN;
        status_q.reason  <= RSN_NONE;
        status_q.bch     <= BCH_ZERO;
      end else if (sector_q.converged) begin
        status_q.outcome <= OUT_FAILED;
        status_q.reason  <= RSN_WRONG_CW;
        status_q.bch     <= BCH_NOT_RUN;
      end else if (found) begin
        status_q.outcome  <= OUT_CORRECTED;
        status_q.bch      <= found_empty ? BCH_ZERO : BCH_CORRECTED;
        status_q.corr_pos <= corr;
      end else begin
        status_q.outcome <= OUT_FAILED;
        status_q.bch     <= BCH_UNCORR;
      end
    end
  end

  // ==========================================================================
  // Frame request
  // ==========================================================================

  logic llr_frame;

  always_comb begin
    case (cfg.llr_mode)
      LLR_FAILED: llr_frame = (status_q.outcome == OUT_FAILED);
      LLR_ALL:    llr_frame = 1'b1;
      default:    llr_frame = 1'b0;
    endcase
    if (sector_q.status_only || abandoned_q) begin
      llr_frame = 1'b0;
    end
  end

  assign frame_valid       = (state_q == OD_FRAME);
  assign frame.status      = status_q;
  assign frame.stamps      = sector_q.stamps;
  assign frame.seg_mask    = sector_q.seg_mask;
  assign frame.end_pass    = sector_q.end_pass;
  assign frame.tag         = sector_q.tag;
  assign frame.status_only = sector_q.status_only || abandoned_q;
  assign frame.llr_frame   = llr_frame;

  // ==========================================================================
  // Paired reads, shared by the read pass and the root reads
  // ==========================================================================

  logic                         fetch_req_valid;
  logic                         fetch_req_ready;
  set_addr_t                    fetch_req;
  fetch_side_t                  fetch_req_side;
  logic                         fetch_rsp_valid;
  logic                         fetch_rsp_ready;
  logic        [LED_WORD_W-1:0] fetch_rsp_led;
  logic        [LEL_WORD_W-1:0] fetch_rsp_lel;
  fetch_side_t                  fetch_rsp_side;
  logic                         read_req_valid;
  set_addr_t                    read_req;
  fetch_side_t                  read_req_side;
  logic                         read_rsp_ready;
  logic                         select_req_valid;
  set_addr_t                    select_req;
  fetch_side_t                  select_req_side;
  logic                         select_rsp_ready;
  logic                         in_read;

  assign in_read         = (state_q == OD_READ);
  assign fetch_req_valid = in_read ? read_req_valid : select_req_valid;
  assign fetch_req       = in_read ? read_req : select_req;
  assign fetch_req_side  = in_read ? read_req_side : select_req_side;
  assign fetch_rsp_ready = in_read ? read_rsp_ready : select_rsp_ready;

  azr_outer_fetch #(
      .side_t    (fetch_side_t),
      .set_addr_t(set_addr_t)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (pass_hit),
      .idle         (fetch_idle),
      .req_valid    (fetch_req_valid),
      .req_ready    (fetch_req_ready),
      .req          (fetch_req),
      .req_side     (fetch_req_side),
      .rsp_valid    (fetch_rsp_valid),
      .rsp_ready    (fetch_rsp_ready),
      .rsp_led      (fetch_rsp_led),
      .rsp_lel      (fetch_rsp_lel),
      .rsp_side     (fetch_rsp_side),
      .led_rd_valid (led_rd_valid),
      .led_rd_ready (led_rd_ready),
      .led_rd       (led_rd),
      .led_rsp_valid(led_rsp_valid),
      .led_rsp_data (led_rsp_data),
      .lel_rd_valid (lel_rd_valid),
      .lel_rd_ready (lel_rd_ready),
      .lel_rd       (lel_rd),
      .lel_rsp_valid(lel_rsp_valid),
      .lel_rsp_data (lel_rsp_data)
  );

  // ==========================================================================
  // Read pass and least-reliable list
  // ==========================================================================

  logic                       word_valid;
  pos_t                       word_base;
  mag_t       [ WORD_POS-1:0] word_mag;
  logic                       word_last;
  logic       [     GF_M-1:0] s1;
  logic       [     GF_M-1:0] s3;
  check_set_t                 u_set;
  logic       [U_COUNT_W-1:0] u_count;
  pos_t       [ LIST_LEN-1:0] list_pos;
  mag_t       [ LIST_LEN-1:0] list_mag;

  azr_outer_read #(
      .set_addr_t(set_addr_t)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (read_start),
      .abort       (pass_hit && (state_q == OD_READ)),
      .writes_idle (writes_idle),
      .tag         (sector_q.tag),
      .no_ldpc     (no_ldpc_q),
      .req_valid   (read_req_valid),
      .req_ready   (in_read && fetch_req_ready),
      .req         (read_req),
      .req_side    (read_req_side),
      .rsp_valid   (in_read && fetch_rsp_valid),
      .rsp_ready   (read_rsp_ready),
      .rsp_led     (fetch_rsp_led),
      .rsp_lel     (fetch_rsp_lel),
      .rsp_side    (fetch_rsp_side),
      .dat_wr_valid(dat_wr_valid),
      .dat_wr_ready(dat_wr_ready),
      .dat_wr      (dat_wr),
      .dat_wr_data (dat_wr_data),
      .word_valid  (word_valid),
      .word_base   (word_base),
      .word_mag    (word_mag),
      .word_last   (word_last),
      .done        (read_done),
      .s1          (s1),
      .s3          (s3),
      .u_set       (u_set),
      .u_count     (u_count)
  );

  azr_outer_lrp u_lrp (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (read_start),
      .in_valid(word_valid),
      .in_base (word_base),
      .in_mag  (word_mag),
      .in_last (word_last),
      .done    (lrp_done),
      .list_pos(list_pos),
      .list_mag(list_mag)
  );

  // ==========================================================================
  // Candidates and choice
  // ==========================================================================

  logic  cand_valid;
  cand_t cand;

  azr_outer_solve u_solve (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (solve_start),
      .s1        (s1),
      .s3        (s3),
      .list_pos  (list_pos),
      .list_mag  (list_mag),
      .cand_valid(cand_valid),
      .cand      (cand)
  );

  azr_outer_select #(
      .set_addr_t(set_addr_t)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (solve_start),
      .abort      (pass_hit && (state_q == OD_SOLVE)),
      .tag        (sector_q.tag),
      .no_ldpc    (no_ldpc_q),
      .bias       (cfg.bch_bias),
      .check_limit(cfg.check_limit),
      .s1         (s1),
      .s3         (s3),
      .u_set      (u_set),
      .u_count    (u_count),
      .cand_valid (cand_valid),
      .cand       (cand),
      .req_valid  (select_req_valid),
      .req_ready  (!in_read && fetch_req_ready),
      .req        (select_req),
      .req_side   (select_req_side),
      .rsp_valid  (!in_read && fetch_rsp_valid),
      .rsp_ready  (select_rsp_ready),
      .rsp_led    (fetch_rsp_led),
      .rsp_lel    (fetch_rsp_lel),
      .rsp_side   (fetch_rsp_side),
      .idle       (select_idle),
      .done       (select_done),
      .found      (found),
      .found_empty(found_empty),
      .corr       (corr)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  a_syn_tag :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> syn.tag < SET_SEL_W'(SETS))
  else $error("azr_outer: syndrome for a result set that does not exist");

  a_handoff_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff.status_only |-> handoff.tag < SET_SEL_W'(SETS))
  else $error("azr_outer: hand-off of a result set that does not exist");

  a_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && !frame_ready && !held_hit |=> frame_valid && $stable(
      frame
  ))
  else $error("azr_outer: frame request changed while waiting");

  a_abandon_no_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      abandoned_q |-> !led_rd_valid && !lel_rd_valid && !dat_wr_valid)
  else $error("azr_outer: access to an abandoned set after the abandon clock");

  a_abandon_status_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && abandoned_q |-> frame.status_only && !frame.llr_frame
      && (frame.status.outcome == OUT_STATUS_ONLY) && (frame.status.reason == RSN_OVERRUN)
      && (frame.status.bch == BCH_NOT_RUN) && (frame.status.corr_pos == {3{NO_POSITION}}))
  else $error("azr_outer: abandoned sector leaves other than status only");

  a_handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff
  ))
  else $error("azr_outer: hand-off changed while waiting");

  a_correct_unconverged_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && (frame.status.outcome == OUT_CORRECTED) |-> !sector_q.converged)
  else $error("azr_outer: correction of a converged sector");

  a_corr_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && (frame.status.outcome != OUT_CORRECTED) |-> frame.status.corr_pos == {
      3 {NO_POSITION}
  })
  else $error("azr_outer: corrected positions on a sector without correction");

  a_no_fetch_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == OD_IDLE) || (state_q == OD_FRAME) |-> !fetch_rsp_valid)
  else $error("azr_outer: read response with no pass running");
  // verilator coverage_on
`endif

endmodule
