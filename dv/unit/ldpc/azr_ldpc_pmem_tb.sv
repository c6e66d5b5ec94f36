// ============================================================================
// azr_ldpc_pmem_tb.sv : unit testbench of the LDPC posterior memory
// ============================================================================

module azr_ldpc_pmem_tb;

  import azr_pkg::*;

  localparam int SLOTS = CIRC_PER_CLK;
  localparam int BUFFER_ENTRIES = 16;
  localparam int WORD_W = Z * POST_W;
  localparam int FILL_W = $clog2(BUFFER_ENTRIES + 1);
  localparam int CLOCKS = 20000;

  // ==========================================================================
  // Stimulus generator
  // ==========================================================================

  logic [63:0] rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return 32'(rng_state[63:32] % 32'(range));
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    logic [WORD_W-1:0] word;
    for (int i = 0; i < WORD_W / 32; i++) begin
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 7);
      rng_state = rng_state ^ (rng_state << 17);
      word[i*32+:32] = rng_state[63:32];
    end
    return word;
  endfunction

  // ==========================================================================
  // Clock, reset and the device
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  logic [SLOTS-1:0]             reserve_valid;
  logic [SLOTS-1:0][ COL_W-1:0] reserve_col;
  logic [SLOTS-1:0]             rd_valid;
  logic [SLOTS-1:0][ COL_W-1:0] rd_col;
  logic [SLOTS-1:0][WORD_W-1:0] rd_data;
  logic [SLOTS-1:0]             wr_valid;
  logic [SLOTS-1:0][ COL_W-1:0] wr_col;
  logic [SLOTS-1:0][WORD_W-1:0] wr_data;
  logic [FILL_W-1:0]            buffer_used;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  azr_ldpc_pmem #(
      .SLOTS         (SLOTS),
      .BUFFER_ENTRIES(BUFFER_ENTRIES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_col  (reserve_col),
      .rd_valid     (rd_valid),
      .rd_col       (rd_col),
      .rd_data      (rd_data),
      .wr_valid     (wr_valid),
      .wr_col       (wr_col),
      .wr_data      (wr_data),
      .buffer_used  (buffer_used)
  );

  // ==========================================================================
  // Reference memory and checks
  // ==========================================================================

  // The reference is a plain array of columns. A read returns the value before
  // the writes of its own clock.
  logic [WORD_W-1:0] expected    [BLOCK_COLS];
  logic              written     [BLOCK_COLS];
  logic [SLOTS-1:0]  check_valid;
  logic [SLOTS-1:0][WORD_W-1:0] check_data;
  logic [SLOTS-1:0][COL_W-1:0] check_col;
  int                errors;
  int                reads;
  int                merges;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (check_valid[s] && rd_data[s] != check_data[s]) begin
          $error("read of column %0d returned a stale or wrong word", check_col[s]);
          errors++;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        check_valid[s] = rd_valid[s];
        check_col[s]   = rd_col[s];
        check_data[s]  = expected[rd_col[s]];
        if (rd_valid[s]) begin
          reads++;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (wr_valid[s]) begin
          if (|(u_dut.insert_select[s] & u_dut.entry_valid)) begin
            merges++;
          end
          expected[wr_col[s]] = wr_data[s];
          written[wr_col[s]]  = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Writes favour a few recent columns and reads keep their banks reserved in
  // bursts, so columns are written again while still in the write buffer.
  logic [COL_W-1:0] recent[4];

  task automatic drive_clock();
    logic [7:0] banks_taken;
    int         room;
    reserve_valid = '0;
    rd_valid      = '0;
    wr_valid      = '0;
    banks_taken   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [COL_W-1:0] col;
      col = (rnd(4) == 0) ? recent[rnd(4)] : COL_W'(rnd(BLOCK_COLS));
      if (rnd(100) < 70 && !banks_taken[u_dut.BANK_MAP[col]]) begin
        banks_taken[u_dut.BANK_MAP[col]] = 1'b1;
        reserve_valid[s] = 1'b1;
        reserve_col[s]   = col;
        rd_col[s]        = col;
        rd_valid[s]      = written[col] && (rnd(100) < 80);
      end
    end
    room = BUFFER_ENTRIES - int'(buffer_used) - SLOTS;
    for (int s = 0; s < SLOTS; s++) begin
      logic [COL_W-1:0] col;
      logic             clash;
      col   = (rnd(3) != 0) ? recent[rnd(4)] : COL_W'(rnd(BLOCK_COLS));
      clash = 1'b0;
      for (int t = 0; t < s; t++) begin
        clash = clash || (wr_valid[t] && wr_col[t] == col);
      end
      if (room >= 0 && !clash && rnd(100) < 60) begin
        wr_valid[s] = 1'b1;
        wr_col[s]   = col;
        wr_data[s]  = random_word();
      end
    end
    if (rnd(20) == 0) begin
      recent[rnd(4)] = COL_W'(rnd(BLOCK_COLS));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    void'(rnd(2));
    $display("azr_ldpc_pmem_tb: seed %0d, %0d slots", seed, SLOTS);

    errors        = 0;
    reads         = 0;
    merges        = 0;
    check_valid   = '0;
    reserve_valid = '0;
    reserve_col   = '0;
    rd_valid      = '0;
    rd_col        = '0;
    wr_valid      = '0;
    wr_col        = '0;
    wr_data       = '0;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      written[c] = 1'b0;
    end
    for (int n = 0; n < 4; n++) begin
      recent[n] = COL_W'(rnd(BLOCK_COLS));
    end
    // Falling edge at time 0, so a random start state is reset at once
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < CLOCKS; n++) begin
      @(negedge clk);
      drive_clock();
    end
    @(negedge clk);
    reserve_valid = '0;
    rd_valid      = '0;
    wr_valid      = '0;
    repeat (4) @(posedge clk);

    $display("azr_ldpc_pmem_tb: %0d reads checked, %0d writes merged into a buffered entry", reads,
             merges);
    if (reads == 0 || merges == 0) begin
      $error("azr_ldpc_pmem_tb: reads or merges not exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "azr_ldpc_pmem_tb: FAILED with %0d errors", errors);
    end
    $display("azr_ldpc_pmem_tb: PASSED");
    $finish;
  end

endmodule
