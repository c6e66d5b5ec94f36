// ============================================================================
// azr_m35_view.sv : candidate selection as the outer decoder reads it
// ============================================================================

module azr_m35_view
  import azr_pkg::*;
  import azr_outer_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         abort,
    input  logic        [ SET_SEL_W-1:0] tag,
    input  logic                         no_ldpc,
    input  logic        [           7:0] bias,
    input  logic        [           7:0] check_limit,
    input  logic        [      GF_M-1:0] s1,
    input  logic        [      GF_M-1:0] s3,
    input  check_set_t                   u_set,
    input  logic        [ U_COUNT_W-1:0] u_count,
    input  logic                         cand_valid,
    input  cand_t                        cand,
    input  logic                         req_ready,
    input  logic                         rsp_valid,
    input  logic        [LED_WORD_W-1:0] rsp_led,
    input  logic        [LEL_WORD_W-1:0] rsp_lel,
    input  fetch_side_t                  rsp_side,
    output logic                         found,
    output logic                         found_empty_read
);

  // Outputs other than found_empty, which the faulty register does not reach
  logic                req_valid;
  azr_set_addr_t       req;
  fetch_side_t         req_side;
  logic                rsp_ready;
  logic                idle;
  logic                done;
  pos_t          [2:0] corr;
  logic                found_empty;

  azr_outer_select u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .abort      (abort),
      .tag        (tag),
      .no_ldpc    (no_ldpc),
      .bias       (bias),
      .check_limit(check_limit),
      .s1         (s1),
      .s3         (s3),
      .u_set      (u_set),
      .u_count    (u_count),
      .cand_valid (cand_valid),
      .cand       (cand),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .req_side   (req_side),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp_led    (rsp_led),
      .rsp_lel    (rsp_lel),
      .rsp_side   (rsp_side),
      .idle       (idle),
      .done       (done),
      .found      (found),
      .found_empty(found_empty),
      .corr       (corr)
  );

  // The decision of azr_outer reads found_empty only while found is set
  assign found_empty_read = found && found_empty;

endmodule
