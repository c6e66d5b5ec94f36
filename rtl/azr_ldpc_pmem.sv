// ============================================================================
// azr_ldpc_pmem.sv : banked posterior memory with write buffer
// ============================================================================

module azr_ldpc_pmem
  import azr_pkg::*;
#(
    parameter  int SLOTS  = 2,
    parameter  int BUFFER_ENTRIES    = 16,
    localparam int BANKS  = 4 * SLOTS,
    localparam int BANK_W = $clog2(BANKS),
    localparam int WORD_W = Z * POST_W,
    localparam int FILL_W   = $clog2(BUFFER_ENTRIES + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Columns that may be read this clock, banks kept free of writes
    input  logic [ SLOTS-1:0]             reserve_valid,
    input  logic [ SLOTS-1:0][ COL_W-1:0] reserve_col,
    // Reads, data one clock later
    input  logic [ SLOTS-1:0]             rd_valid,
    input  logic [ SLOTS-1:0][ COL_W-1:0] rd_col,
    output logic [ SLOTS-1:0][WORD_W-1:0] rd_data,
    // Updates
    input  logic [ SLOTS-1:0]             wr_valid,
    input  logic [ SLOTS-1:0][ COL_W-1:0] wr_col,
    input  logic [ SLOTS-1:0][WORD_W-1:0] wr_data,
    output logic [FILL_W-1:0]             buffer_used
);

  localparam int NUM_COLS = BLOCK_COLS;
  localparam int COL_RANGE = 1 << COL_W;
  localparam int NUM_CIRC = azr_ldpc_code_pkg::NUM_CIRC;

  // ==========================================================================
  // Bank map
  // ==========================================================================

  // The columns read together in one clock are coloured into different banks,
  // greedily, with the least loaded allowed bank taken. Every column meets at
  // most four partners, so BANKS >= 5 always succeeds and four banks suffice
  // for one read per clock.

  // The maps cover every value of a column index, zero past the last column,
  // so a lookup with an idle or stale column stays inside the table.
  typedef logic [COL_RANGE-1:0][BANK_W-1:0] bank_map_t;
  typedef logic [COL_RANGE-1:0][7:0] addr_map_t;

  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic bank_map_t build_bank_map();
    bank_map_t map;
    int        partner [NUM_COLS*4];
    int        partners[  NUM_COLS];
    int        count   [     BANKS];
    for (int c = 0; c < NUM_COLS; c++) begin
      partners[c] = 0;
    end
    for (int b = 0; b < BANKS; b++) begin
      count[b] = 0;
    end
    if (SLOTS > 1) begin
      for (int g = 0; g < NUM_CIRC; g += 2) begin
        int c0;
        int c1;
        c0 = azr_ldpc_code_pkg::CIRC_COL[g];
        c1 = azr_ldpc_code_pkg::CIRC_COL[g+1];
        partner[c0*4+partners[c0]] = c1;
        partner[c1*4+partners[c1]] = c0;
        partners[c0]++;
        partners[c1]++;
      end
    end
    map = '0;
    for (int c = 0; c < NUM_COLS; c++) begin
      logic [BANKS-1:0] forbid;
      int               best;
      forbid = '0;
      for (int n = 0; n < partners[c]; n++) begin
        if (partner[c*4+n] < c) begin
          forbid[map[partner[c*4+n]]] = 1'b1;
        end
      end
      best = -1;
      for (int b = 0; b < BANKS; b++) begin
        if (!forbid[b] && ((best < 0) || (count[b] < count[best]))) begin
          best = b;
        end
      end
      map[c] = BANK_W'(unsigned'(best));
      count[best]++;
    end
    return map;
  endfunction
  // verilator coverage_on

  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic addr_map_t build_addr_map(bank_map_t map);
    addr_map_t addr;
    int        count[BANKS];
    addr = '0;
    for (int b = 0; b < BANKS; b++) begin
      count[b] = 0;
    end
    for (int c = 0; c < NUM_COLS; c++) begin
      addr[c] = 8'(unsigned'(count[map[c]]));
      count[map[c]]++;
    end
    return addr;
  endfunction
  // verilator coverage_on

  // Elaboration-time table, no logic of its own
  // verilator coverage_off
  function automatic int map_depth(bank_map_t map);
    int count [BANKS];
    int depth;
    depth = 0;
    for (int b = 0; b < BANKS; b++) begin
      count[b] = 0;
    end
    for (int c = 0; c < NUM_COLS; c++) begin
      count[map[c]]++;
      if (count[map[c]] > depth) begin
        depth = count[map[c]];
      end
    end
    return depth;
  endfunction
  // verilator coverage_on

  localparam bank_map_t BANK_MAP = build_bank_map();
  localparam addr_map_t ADDR_MAP = build_addr_map(BANK_MAP);
  // The bank RAMs span the whole address range, of which the map uses the
  // first DEPTH words, so no read passes their end.
  localparam int DEPTH = map_depth(BANK_MAP);
  localparam int ADDR_W = $clog2(DEPTH);

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  logic [BUFFER_ENTRIES-1:0]                     entry_valid;
  logic [BUFFER_ENTRIES-1:0][         COL_W-1:0] entry_col;
  logic [BUFFER_ENTRIES-1:0][        BANK_W-1:0] entry_bank;
  logic [BUFFER_ENTRIES-1:0][        WORD_W-1:0] entry_data;
  logic [         BANKS-1:0]                     reserved;
  logic [         BANKS-1:0][BUFFER_ENTRIES-1:0] retire_sel;
  logic [BUFFER_ENTRIES-1:0]                     retire;

  always_comb begin
    reserved = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (reserve_valid[s]) begin
        reserved[BANK_MAP[reserve_col[s]]] = 1'b1;
      end
    end
  end

  // Head of each bank, lowest index first. It depends on registers alone,
  // so the reservation only gates the write and never steers the data.
  logic [BANKS-1:0][BUFFER_ENTRIES-1:0] bank_match;
  logic [BANKS-1:0][BUFFER_ENTRIES-1:0] head_sel;
  logic [BANKS-1:0]                     bank_pending;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < BUFFER_ENTRIES; e++) begin
        bank_match[b][e] = entry_valid[e] && (int'(entry_bank[e]) == b);
      end
      for (int e = 0; e < BUFFER_ENTRIES; e++) begin
        logic [BUFFER_ENTRIES-1:0] lower;
        lower = (BUFFER_ENTRIES'(1) << e) - BUFFER_ENTRIES'(1);
        head_sel[b][e] = bank_match[b][e] && !(|(bank_match[b] & lower));
      end
      bank_pending[b] = |bank_match[b];
    end
  end

  // Retire into every free bank
  always_comb begin
    retire = '0;
    for (int b = 0; b < BANKS; b++) begin
      retire_sel[b] = reserved[b] ? '0 : head_sel[b];
      retire = retire | retire_sel[b];
    end
  end

  // Insert, merging into an entry of the same column
  logic [SLOTS-1:0][BUFFER_ENTRIES-1:0] insert_select;

  always_comb begin
    logic [BUFFER_ENTRIES-1:0] free;
    free = ~entry_valid;
    for (int s = 0; s < SLOTS; s++) begin
      logic [BUFFER_ENTRIES-1:0] same;
      insert_select[s] = '0;
      same = '0;
      for (int e = 0; e < BUFFER_ENTRIES; e++) begin
        same[e] = entry_valid[e] && (entry_col[e] == wr_col[s]);
      end
      if (wr_valid[s]) begin
        if (|same) begin
          insert_select[s] = same;
        end else begin
          for (int e = 0; e < BUFFER_ENTRIES; e++) begin
            if (free[e] && (insert_select[s] == '0)) begin
              insert_select[s][e] = 1'b1;
            end
          end
          free = free & ~insert_select[s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      logic [BUFFER_ENTRIES-1:0] inserted;
      inserted = '0;
      for (int s = 0; s < SLOTS; s++) begin
        inserted = inserted | insert_select[s];
      end
      entry_valid <= (entry_valid & ~retire) | inserted;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int e = 0; e < BUFFER_ENTRIES; e++) begin
        if (insert_select[s][e]) begin
          entry_col[e]  <= wr_col[s];
          entry_bank[e] <= BANK_MAP[wr_col[s]];
          entry_data[e] <= wr_data[s];
        end
      end
    end
  end

  always_comb begin
    buffer_used = '0;
    for (int e = 0; e < BUFFER_ENTRIES; e++) begin
      buffer_used = buffer_used + FILL_W'(entry_valid[e]);
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic              ram_re;
    logic              ram_we;
    logic [ADDR_W-1:0] ram_addr;
    logic [WORD_W-1:0] ram_wdata;

    // The head is one-hot, so its data and address are an AND-OR of the
    // entries. They reach the RAM even when the bank is reserved, where the
    // write enable is low or the read address takes over.
    always_comb begin
      ram_re    = 1'b0;
      ram_we    = bank_pending[b] && !reserved[b];
      ram_addr  = '0;
      ram_wdata = '0;
      for (int e = 0; e < BUFFER_ENTRIES; e++) begin
        ram_addr  = ram_addr | ({ADDR_W{head_sel[b][e]}} & ADDR_W'(ADDR_MAP[entry_col[e]]));
        ram_wdata = ram_wdata | ({WORD_W{head_sel[b][e]}} & entry_data[e]);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (rd_valid[s] && (int'(BANK_MAP[rd_col[s]]) == b)) begin
          ram_re   = 1'b1;
          ram_addr = ADDR_W'(ADDR_MAP[rd_col[s]]);
        end
      end
    end

    azr_ram_sp #(
        .DEPTH(1 << ADDR_W),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_re || ram_we),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Read data and bypass
  // ==========================================================================

  logic [SLOTS-1:0][BUFFER_ENTRIES-1:0] bypass_sel;
  logic [SLOTS-1:0][        WORD_W-1:0] bypass_data;
  logic [SLOTS-1:0][        BANK_W-1:0] rd_bank_q;
  logic [SLOTS-1:0]                     bypass_q;
  logic [SLOTS-1:0][        WORD_W-1:0] bypass_data_q;

  // A column sits in at most one entry, so the hit is one-hot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bypass_data[s] = '0;
      for (int e = 0; e < BUFFER_ENTRIES; e++) begin
        bypass_sel[s][e] = rd_valid[s] && entry_valid[e] && (entry_col[e] == rd_col[s]);
        bypass_data[s]   = bypass_data[s] | ({WORD_W{bypass_sel[s][e]}} & entry_data[e]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
      bypass_q  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (rd_valid[s]) begin
          rd_bank_q[s] <= BANK_MAP[rd_col[s]];
          bypass_q[s]  <= |bypass_sel[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (|bypass_sel[s]) begin
        bypass_data_q[s] <= bypass_data[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rd_data[s] = bypass_q[s] ? bypass_data_q[s] : bank_rdata[rd_bank_q[s]];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Kept out of coverage, because these are checks and not design
  // verilator coverage_off
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_read_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[s] |-> reserved[BANK_MAP[rd_col[s]]])
    else $error("azr_ldpc_pmem: read of column %0d on a bank not reserved", rd_col[s]);

    a_insert_room :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[s] |-> (|insert_select[s]))
    else $error("azr_ldpc_pmem: write buffer overflow, column %0d", wr_col[s]);

    a_rd_col_range :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[s] |-> (int'(rd_col[s]) < NUM_COLS))
    else $error("azr_ldpc_pmem: read column out of range");

    a_bypass_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bypass_sel[s]))
    else $error("azr_ldpc_pmem: column %0d held in two entries", rd_col[s]);

    a_wr_col_range :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[s] |-> (int'(wr_col[s]) < NUM_COLS))
    else $error("azr_ldpc_pmem: write column out of range");
  end

  if (SLOTS > 1) begin : g_pair_checks
    a_read_banks_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
        (&rd_valid) |-> (BANK_MAP[rd_col[0]] != BANK_MAP[rd_col[1]]))
    else $error("azr_ldpc_pmem: two reads of bank %0d in one clock", BANK_MAP[rd_col[0]]);

    a_write_cols_differ :
    assert property (@(posedge clk) disable iff (!rst_n) (&wr_valid) |-> (wr_col[0] != wr_col[1]))
    else $error("azr_ldpc_pmem: one column written twice in one clock");
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_one_access_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !(g_bank[b].ram_re && g_bank[b].ram_we))
    else $error("azr_ldpc_pmem: bank %0d read and written in one clock", b);
  end
  // verilator coverage_on
`endif

endmodule
