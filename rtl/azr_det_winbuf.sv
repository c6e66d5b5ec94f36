// ============================================================================
// azr_det_winbuf.sv : engine window buffer of samples and a priori values
// ============================================================================

module azr_det_winbuf
  import azr_pkg::*;
  import azr_det_pkg::*;
#(
    parameter int PORTS = 3
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   smp_valid,
    input  logic      [    RING_W-1:0]             smp_entry,
    input  logic                                   smp_origin,
    input  logic      [SMP_WORD_W-1:0]             smp_data,
    input  logic                                   lel_valid,
    input  logic      [    RING_W-1:0]             lel_entry,
    input  logic      [LEL_WORD_W-1:0]             lel_data,
    input  logic      [      RING-1:0]             la_zero,
    input  logic      [     PORTS-1:0][RING_W-1:0] rd_entry,
    input  logic      [     PORTS-1:0][ IDX_W-1:0] rd_index,
    output pos_t      [     PORTS-1:0]             rd_pos,
    output grad_pos_t                              rd_grad
);

  localparam int HIST = 2;
  localparam int DEPTH = WORD_POS + HIST;
  localparam int SIGN_HIST = FIR_TAPS - 1;
  localparam int SIGN_DEPTH = WORD_POS + SIGN_HIST;
  localparam int ERASED_DEPTH = WORD_POS + HIST;
  localparam int SIGN_BIT = EQ_W + 1;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Sample row element j + 2 holds lane j, and elements 0 and 1 hold the two
  // last samples of the word loaded before, which the filters of lanes 0 and
  // 1 reach back to.
  // Sign and erasure rows reach back further for the gradient port, nine
  // and two positions.
  logic [        EQ_W-1:0] sample_mem  [RING] [   DEPTH];
  logic [ERASED_DEPTH-1:0] erased_mem  [RING];
  logic [  SIGN_DEPTH-1:0] sign_mem    [RING];
  logic [   LE_LDPC_W-1:0] la_mem      [RING] [WORD_POS];
  logic [        EQ_W-1:0] tail        [HIST];
  logic [   SIGN_HIST-1:0] sign_tail;
  logic [        HIST-1:0] erased_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HIST; h++) begin
        tail[h] <= '0;
      end
      sign_tail   <= '0;
      erased_tail <= '0;
    end else if (smp_valid) begin
      for (int h = 0; h < HIST; h++) begin
        tail[h]        <= smp_data[SMP_FIELD_W*(WORD_POS-HIST+h)+:EQ_W];
        erased_tail[h] <= smp_data[SMP_FIELD_W*(WORD_POS-HIST+h)+EQ_W];
      end
      for (int h = 0; h < SIGN_HIST; h++) begin
        sign_tail[h] <= smp_data[SMP_FIELD_W*(WORD_POS-SIGN_HIST+h)+SIGN_BIT];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (smp_valid) begin
      for (int h = 0; h < HIST; h++) begin
        sample_mem[smp_entry][h] <= smp_origin ? '0 : tail[h];
        erased_mem[smp_entry][h] <= smp_origin ? 1'b0 : erased_tail[h];
      end
      for (int h = 0; h < SIGN_HIST; h++) begin
        sign_mem[smp_entry][h] <= smp_origin ? 1'b0 : sign_tail[h];
      end
      for (int j = 0; j < WORD_POS; j++) begin
        sample_mem[smp_entry][j+HIST]    <= smp_data[SMP_FIELD_W*j+:EQ_W];
        erased_mem[smp_entry][j+HIST]    <= smp_data[SMP_FIELD_W*j+EQ_W];
        sign_mem[smp_entry][j+SIGN_HIST] <= smp_data[SMP_FIELD_W*j+SIGN_BIT];
      end
    end
    if (lel_valid) begin
      for (int j = 0; j < WORD_POS; j++) begin
        la_mem[lel_entry][j] <= lel_data[LE_LDPC_W*j+:LE_LDPC_W];
      end
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================

  localparam int ROW_W = IDX_W + 1;

  always_ff @(posedge clk) begin
    for (int r = 0; r < PORTS; r++) begin
      logic [ROW_W-1:0] row;
      row = ROW_W'(rd_index[r]);
      rd_pos[r].y0     <= sample_mem[rd_entry[r]][row+ROW_W'(2)];
      rd_pos[r].y1     <= sample_mem[rd_entry[r]][row+ROW_W'(1)];
      rd_pos[r].y2     <= sample_mem[rd_entry[r]][row];
      rd_pos[r].erased <= erased_mem[rd_entry[r]][row+ROW_W'(HIST)];
      rd_pos[r].la     <= la_zero[rd_entry[r]] ? '0 : la_mem[rd_entry[r]][rd_index[r]];
    end
  end

  // Gradient port, beside the last read port
  localparam int GRAD_PORT = PORTS - 1;

  always_ff @(posedge clk) begin
    logic [  SIGN_DEPTH-1:0] sign_row;
    logic [ERASED_DEPTH-1:0] erased_row;
    sign_row   = sign_mem[rd_entry[GRAD_PORT]];
    erased_row = erased_mem[rd_entry[GRAD_PORT]];
    for (int i = 0; i < FIR_TAPS; i++) begin
      rd_grad.sign[i] <= sign_row[int'(rd_index[GRAD_PORT])+SIGN_HIST-i];
    end
    for (int i = 0; i <= HIST; i++) begin
      rd_grad.erased[i] <= erased_row[int'(rd_index[GRAD_PORT])+HIST-i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  // Reset only switches the checks off, it is not sampled as data.
  /* verilator lint_off SYNCASYNCNET */
  a_smp_entry :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> (int'(smp_entry) < RING))
  else $error("azr_det_winbuf: sample word to a missing entry");

  a_lel_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lel_valid |-> (int'(lel_entry) < RING))
  else $error("azr_det_winbuf: a priori word to a missing entry");

  // The ring has six entries on three-bit indexes, so each read is checked.
  for (genvar r = 0; r < PORTS; r++) begin : g_read_entry
    a_read_entry :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rd_entry[r]) < RING)
    else $error("azr_det_winbuf: read port %0d at a missing entry", r);
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilator coverage_on
`endif

endmodule
