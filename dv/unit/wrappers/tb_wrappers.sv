// Wrapper unit test
// Plusargs: +SEED=<n> seeds the random RAM traffic (default 1).

module tb_wrappers;

  localparam int unsigned Depth = 32;
  localparam int unsigned Width = 46;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned OnePortDepth = 16;
  localparam int unsigned OnePortWidth = 8;
  localparam int unsigned RandomOps = 4000;
  localparam int unsigned PairEntryW = 23;
  localparam int unsigned PairStoredW = Width + 2;
  localparam int unsigned WideDepth = 8;
  localparam int unsigned WideAddrW = $clog2(WideDepth);
  localparam int unsigned WideWidth = 130;
  localparam int unsigned WideGroups = 3;
  localparam int unsigned WideStoredW = WideWidth + WideGroups;
  localparam int unsigned WatchdogCycles = 40000;
  localparam time HalfPeriod = 5ns;

  logic                                   clk;
  int unsigned                            errors;

  // RAM under test
  logic                                   rd_en;
  logic        [               AddrW-1:0] rd_addr;
  logic        [               Width-1:0] rd_data;
  logic                                   wr_en;
  logic        [               AddrW-1:0] wr_addr;
  logic        [               Width-1:0] wr_data;

  // RAM with parity over two 23-bit entries a word
  logic                                   pair_rd_en;
  logic        [               AddrW-1:0] pair_rd_addr;
  logic        [               Width-1:0] pair_rd_data;
  logic        [                     1:0] pair_rd_error;
  logic                                   pair_wr_en;
  logic        [               AddrW-1:0] pair_wr_addr;
  logic        [               Width-1:0] pair_wr_data;
  logic        [                     1:0] pair_wr_inject;

  // RAM with parity over one 130-bit entry, three groups a word
  logic                                   wide_rd_en;
  logic        [           WideAddrW-1:0] wide_rd_addr;
  logic        [           WideWidth-1:0] wide_rd_data;
  logic                                   wide_rd_error;
  logic                                   wide_wr_en;
  logic        [           WideAddrW-1:0] wide_wr_addr;
  logic        [           WideWidth-1:0] wide_wr_data;
  logic                                   wide_wr_inject;

  // Single-port RAM
  logic                                   sp_en;
  logic                                   sp_we;
  logic        [$clog2(OnePortDepth)-1:0] sp_addr;
  logic        [        OnePortWidth-1:0] sp_wdata;
  logic        [        OnePortWidth-1:0] sp_rdata;

  // Reset synchronizer and clock gate
  logic                                   rst_n;
  logic                                   test_en;
  logic                                   rst_sync_n;
  logic                                   rst_ready;
  logic                                   gate_en;
  logic                                   gated_clk;
  int unsigned                            gated_edges;

  // Reference contents
  logic        [               Width-1:0] ref_mem        [       Depth];
  logic        [        OnePortWidth-1:0] sp_ref_mem     [OnePortDepth];

  // Reference stored words, data below parity, with the test's own groups.
  // The 130-bit entry splits into groups of 44, 44 and 42 bits.
  logic        [         PairStoredW-1:0] pair_store     [       Depth];
  logic        [         WideStoredW-1:0] wide_store     [   WideDepth];
  int unsigned                            wide_group_lsb [  WideGroups] = '{0, 44, 88};
  int unsigned                            wide_group_msb [  WideGroups] = '{43, 87, 129};

  // Leave the error and inject ports open, as a table without parity does
  yd_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_ram (
      .clk_i    (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  yd_ram_1r1w #(
      .DEPTH      (Depth),
      .WIDTH      (Width),
      .PARITY     (1'b1),
      .ENTRY_WIDTH(PairEntryW)
  ) u_pair_ram (
      .clk_i      (clk),
      .rd_en_i    (pair_rd_en),
      .rd_addr_i  (pair_rd_addr),
      .rd_data_o  (pair_rd_data),
      .rd_error_o (pair_rd_error),
      .wr_en_i    (pair_wr_en),
      .wr_addr_i  (pair_wr_addr),
      .wr_data_i  (pair_wr_data),
      .wr_inject_i(pair_wr_inject)
  );

  yd_ram_1r1w #(
      .DEPTH (WideDepth),
      .WIDTH (WideWidth),
      .PARITY(1'b1)
  ) u_wide_ram (
      .clk_i      (clk),
      .rd_en_i    (wide_rd_en),
      .rd_addr_i  (wide_rd_addr),
      .rd_data_o  (wide_rd_data),
      .rd_error_o (wide_rd_error),
      .wr_en_i    (wide_wr_en),
      .wr_addr_i  (wide_wr_addr),
      .wr_data_i  (wide_wr_data),
      .wr_inject_i(wide_wr_inject)
  );

  yd_ram_1p #(
      .DEPTH(OnePortDepth),
      .WIDTH(OnePortWidth)
  ) u_ram_1p (
      .clk_i  (clk),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  yd_reset_sync u_reset_sync (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(test_en),
      .rst_no   (rst_sync_n),
      .ready_o  (rst_ready)
  );

  yd_clock_gate u_clock_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(test_en),
      .clk_o    (gated_clk)
  );

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Count cycles and stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_wrappers: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  initial gated_edges = 0;
  always @(posedge gated_clk) gated_edges <= gated_edges + 1;

  // Step to just after the next rising edge
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1ns;
  endtask

  task automatic check(logic condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic idle_ram();
    rd_en   = 1'b0;
    wr_en   = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
  endtask

  function automatic logic [Width-1:0] pattern(int unsigned index, int unsigned salt);
    return {14'(index * 7 + salt), 32'(32'h9E37_79B9 * (index + 1) + salt)};
  endfunction

  // Fill every word, then read each back with exact latency
  task automatic test_read_timing();
    logic [Width-1:0] previous_data;
    $display("[tb_wrappers] 1r1w read latency and hold");
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      wr_en = 1'b1;
      wr_addr = AddrW'(addr);
      wr_data = pattern(addr, 0);
      ref_mem[addr] = wr_data;
      step();
    end
    idle_ram();
    step();

    for (int unsigned addr = 0; addr < Depth; addr++) begin
      previous_data = rd_data;
      rd_en = 1'b1;
      rd_addr = AddrW'(addr);
      #1ns;
      check(rd_data === previous_data, $sformatf("read of %0d visible in its launch cycle", addr));
      step();
      check(rd_data === ref_mem[addr], $sformatf(
            "read of %0d returned %h, expected %h", addr, rd_data, ref_mem[addr]));
      rd_en = 1'b0;
    end

    // Hold through idle cycles and through writes elsewhere and to the same word
    rd_en   = 1'b1;
    rd_addr = AddrW'(5);
    step();
    rd_en = 1'b0;
    for (int unsigned gap = 0; gap < 6; gap++) begin
      wr_en = 1'b1;
      wr_addr = AddrW'(gap == 3 ? 5 : gap + 10);
      wr_data = pattern(gap, 77);
      ref_mem[wr_addr] = wr_data;
      rd_addr = AddrW'(gap);
      step();
      check(rd_data === pattern(5, 0), "read data not held while no read is launched");
    end
    idle_ram();
    step();
  endtask

  // Read and write of one word in one cycle give no defined word. The model
  // returns X, which Verilator turns into a random word, so the check is that
  // it never passes the old word off as defined, and that the write lands.
  task automatic test_read_during_write();
    logic [Width-1:0] old_word;
    $display("[tb_wrappers] 1r1w read during write");
    for (int unsigned addr = 0; addr < Depth; addr += 3) begin
      old_word = ref_mem[addr];
      rd_en    = 1'b1;
      rd_addr  = AddrW'(addr);
      wr_en    = 1'b1;
      wr_addr  = AddrW'(addr);
      wr_data  = pattern(addr, 1000);
      step();
      ref_mem[addr] = pattern(addr, 1000);
      check($isunknown(rd_data) || rd_data !== old_word, $sformatf(
            "read during write of %0d returned the old word %h", addr, rd_data));
      wr_en = 1'b0;
      step();
      check(rd_data === ref_mem[addr], $sformatf(
            "read after write of %0d returned %h", addr, rd_data));
    end
    idle_ram();
    step();
  endtask

  // Random traffic against the reference
  task automatic test_random_ram();
    logic [Width-1:0] expected;
    logic             expect_valid;
    $display("[tb_wrappers] 1r1w random traffic, %0d operations", RandomOps);
    expect_valid = 1'b0;
    expected     = '0;
    for (int unsigned op = 0; op < RandomOps; op++) begin
      rd_en   = ($urandom_range(0, 99) < 60);
      rd_addr = AddrW'($urandom_range(0, Depth - 1));
      wr_en   = ($urandom_range(0, 99) < 50);
      wr_addr = ($urandom_range(0, 3) == 0) ? rd_addr : AddrW'($urandom_range(0, Depth - 1));
      wr_data = Width'({$urandom(), $urandom()});
      // A read that meets a write of its word has no defined result
      if (rd_en) begin
        expected     = ref_mem[rd_addr];
        expect_valid = !(wr_en && wr_addr == rd_addr);
      end
      step();
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
      end
      if (expect_valid) begin
        check(rd_data === expected, $sformatf(
              "random op %0d: read %h, expected %h", op, rd_data, expected));
      end
    end
    idle_ram();
    step();
  endtask

  task automatic idle_parity();
    pair_rd_en     = 1'b0;
    pair_rd_addr   = '0;
    pair_wr_en     = 1'b0;
    pair_wr_addr   = '0;
    pair_wr_data   = '0;
    pair_wr_inject = '0;
    wide_rd_en     = 1'b0;
    wide_rd_addr   = '0;
    wide_wr_en     = 1'b0;
    wide_wr_addr   = '0;
    wide_wr_data   = '0;
    wide_wr_inject = 1'b0;
  endtask

  // Stored word of the two-entry RAM: bit 46 covers entry 0, bit 47 entry 1
  function automatic logic [PairStoredW-1:0] pair_encode(logic [Width-1:0] data,
                                                         logic [1:0] inject);
    logic [1:0] parity;
    parity[0] = (^data[PairEntryW-1:0]) ^ inject[0];
    parity[1] = (^data[Width-1:PairEntryW]) ^ inject[1];
    return {parity, data};
  endfunction

  function automatic logic [1:0] pair_flags(logic [PairStoredW-1:0] stored);
    return {
      (^stored[Width-1:PairEntryW]) ^ stored[Width+1], (^stored[PairEntryW-1:0]) ^ stored[Width]
    };
  endfunction

  // Stored word of the wide RAM, one parity bit per group above the data
  function automatic logic [WideStoredW-1:0] wide_encode(logic [WideWidth-1:0] data, logic inject);
    logic [WideStoredW-1:0] stored;
    stored = WideStoredW'(data);
    for (int unsigned group = 0; group < WideGroups; group++) begin
      for (
          int unsigned bit_index = wide_group_lsb[group];
          bit_index <= wide_group_msb[group];
          bit_index++
      ) begin
        stored[WideWidth+group] ^= data[bit_index];
      end
    end
    stored[WideWidth] ^= inject;
    return stored;
  endfunction

  function automatic logic wide_flag(logic [WideStoredW-1:0] stored);
    logic [WideGroups-1:0] syndrome;
    syndrome = '0;
    for (int unsigned group = 0; group < WideGroups; group++) begin
      syndrome[group] = stored[WideWidth+group];
      for (
          int unsigned bit_index = wide_group_lsb[group];
          bit_index <= wide_group_msb[group];
          bit_index++
      ) begin
        syndrome[group] ^= stored[bit_index];
      end
    end
    return |syndrome;
  endfunction

  function automatic logic [Width-1:0] pair_random();
    return Width'({$urandom(), $urandom()});
  endfunction

  function automatic logic [WideWidth-1:0] wide_random();
    return WideWidth'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // Write one word of each parity RAM and record what is stored
  task automatic pair_write(int unsigned addr, logic [Width-1:0] data, logic [1:0] inject);
    pair_wr_en = 1'b1;
    pair_wr_addr = AddrW'(addr);
    pair_wr_data = data;
    pair_wr_inject = inject;
    step();
    pair_store[addr] = pair_encode(data, inject);
    pair_wr_en = 1'b0;
    pair_wr_inject = '0;
  endtask

  task automatic wide_write(int unsigned addr, logic [WideWidth-1:0] data, logic inject);
    wide_wr_en = 1'b1;
    wide_wr_addr = WideAddrW'(addr);
    wide_wr_data = data;
    wide_wr_inject = inject;
    step();
    wide_store[addr] = wide_encode(data, inject);
    wide_wr_en = 1'b0;
    wide_wr_inject = 1'b0;
  endtask

  // Read one word and compare data and flags with the reference
  task automatic pair_read(int unsigned addr, string what);
    pair_rd_en   = 1'b1;
    pair_rd_addr = AddrW'(addr);
    step();
    pair_rd_en = 1'b0;
    check(pair_rd_data === pair_store[addr][Width-1:0], $sformatf(
          "%s: word %0d read %h, expected %h", what, addr, pair_rd_data, pair_store[addr][Width-1:0]
          ));
    check(pair_rd_error === pair_flags(pair_store[addr]), $sformatf(
          "%s: word %0d flags %b, expected %b",
          what,
          addr,
          pair_rd_error,
          pair_flags(
              pair_store[addr]
          )
          ));
  endtask

  task automatic wide_read(int unsigned addr, string what);
    wide_rd_en   = 1'b1;
    wide_rd_addr = WideAddrW'(addr);
    step();
    wide_rd_en = 1'b0;
    check(wide_rd_data === wide_store[addr][WideWidth-1:0], $sformatf(
          "%s: wide word %0d read %h", what, addr, wide_rd_data));
    check(wide_rd_error === wide_flag(wide_store[addr]), $sformatf(
          "%s: wide word %0d flag %b, expected %b",
          what,
          addr,
          wide_rd_error,
          wide_flag(
              wide_store[addr]
          )
          ));
  endtask

  // Flip stored bits behind the RAM's back, as an upset would
  task automatic pair_upset(int unsigned addr, int unsigned position);
    u_pair_ram.mem_q[addr][position] = ~u_pair_ram.mem_q[addr][position];
    pair_store[addr][position] = ~pair_store[addr][position];
  endtask

  task automatic wide_upset(int unsigned addr, int unsigned position);
    u_wide_ram.mem_q[addr][position] = ~u_wide_ram.mem_q[addr][position];
    wide_store[addr][position] = ~wide_store[addr][position];
  endtask

  // Clean words read back with no flag, in the cycle of their data
  task automatic test_parity_clean();
    logic [Width-1:0] previous_data;
    logic [      1:0] previous_error;
    $display("[tb_wrappers] parity generated and checked on clean words");
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      pair_write(addr, pair_random(), 2'b00);
    end
    for (int unsigned addr = 0; addr < WideDepth; addr++) begin
      wide_write(addr, wide_random(), 1'b0);
    end

    // Words of odd and even weight in each entry
    pair_write(0, '0, 2'b00);
    pair_write(1, {23'h000001, 23'h000000}, 2'b00);
    pair_write(2, {23'h000000, 23'h000001}, 2'b00);
    pair_write(3, '1, 2'b00);
    wide_write(0, '0, 1'b0);
    wide_write(1, '1, 1'b0);

    for (int unsigned addr = 0; addr < Depth; addr++) begin
      pair_read(addr, "clean");
      check(pair_rd_error === 2'b00, $sformatf("clean word %0d flagged", addr));
    end
    for (int unsigned addr = 0; addr < WideDepth; addr++) begin
      wide_read(addr, "clean");
      check(wide_rd_error === 1'b0, $sformatf("clean wide word %0d flagged", addr));
    end

    // The flag follows the read data: not in the launch cycle, held after it
    pair_upset(7, 3);
    previous_data  = pair_rd_data;
    previous_error = pair_rd_error;
    pair_rd_en     = 1'b1;
    pair_rd_addr   = AddrW'(7);
    #1ns;
    check(pair_rd_error === previous_error && pair_rd_data === previous_data,
          "flag of a read visible in its launch cycle");
    step();
    pair_rd_en = 1'b0;
    check(pair_rd_error === 2'b01, $sformatf("upset word flags %b, expected 01", pair_rd_error));
    step(3);
    check(pair_rd_error === 2'b01, "flag not held while no read is launched");
    pair_write(7, pair_store[7][Width-1:0], 2'b00);
    step();
    check(pair_rd_error === 2'b01, "flag not held across a write of its word");
    pair_read(7, "rewritten");
    check(pair_rd_error === 2'b00, "rewrite of an upset word left its flag");
    idle_parity();
    step();
  endtask

  // An injected write flags its own entry and nothing else, and a rewrite
  // clears it
  task automatic test_parity_inject();
    int unsigned flagged;
    logic [1:0] seen;
    $display("[tb_wrappers] parity injection");
    for (int unsigned entry = 0; entry < 2; entry++) begin
      for (int unsigned addr = 0; addr < Depth; addr++) begin
        pair_write(addr, pair_random(), 2'b00);
      end
      pair_write(9 + entry, pair_random(), 2'(1 << entry));
      flagged = 0;
      for (int unsigned addr = 0; addr < Depth; addr++) begin
        pair_read(addr, "inject sweep");
        if (pair_rd_error != 2'b00) begin
          flagged++;
          seen = pair_rd_error;
          check(addr == 9 + entry && seen == 2'(1 << entry), $sformatf(
                "inject into entry %0d of word %0d flagged word %0d as %b",
                entry,
                9 + entry,
                addr,
                seen
                ));
        end
      end
      check(flagged == 1, $sformatf("inject into entry %0d flagged %0d words", entry, flagged));

      // The next read flags it again, and a clean rewrite clears it
      pair_read(9 + entry, "inject reread");
      check(pair_rd_error === 2'(1 << entry), "injected word not flagged on a second read");
      pair_write(9 + entry, pair_store[9+entry][Width-1:0], 2'b00);
      pair_read(9 + entry, "inject rewrite");
      check(pair_rd_error === 2'b00, "clean rewrite of an injected word left its flag");
    end

    // Both entries at once, and the wide RAM
    pair_write(4, pair_random(), 2'b11);
    pair_read(4, "inject both");
    check(pair_rd_error === 2'b11, "inject into both entries not flagged on both");
    wide_write(5, wide_random(), 1'b1);
    wide_read(5, "wide inject");
    check(wide_rd_error === 1'b1, "inject into the wide word not flagged");
    wide_read(4, "wide neighbour");
    wide_write(5, wide_store[5][WideWidth-1:0], 1'b0);
    wide_read(5, "wide rewrite");
    check(wide_rd_error === 1'b0, "clean rewrite of the wide word left its flag");
    idle_parity();
    step();
  endtask

  // Single flips anywhere are caught, and two flips are caught only when
  // they fall in different groups. Entry and group edges are tried first.
  task automatic test_parity_groups();
    int unsigned first;
    int unsigned second;
    int unsigned edges[] = '{0, 22, 23, 45};
    int unsigned wide_edges[] = '{0, 43, 44, 87, 88, 129};
    $display("[tb_wrappers] parity group boundaries");
    for (int unsigned position = 0; position < PairStoredW; position++) begin
      pair_write(12, pair_random(), 2'b00);
      pair_upset(12, position);
      pair_read(12, $sformatf("single flip of bit %0d", position));
      check(pair_rd_error === ((position < PairEntryW || position == Width) ? 2'b01 : 2'b10),
            $sformatf("single flip of bit %0d flagged %b", position, pair_rd_error));
    end
    foreach (edges[i]) begin
      foreach (edges[j]) begin
        if (i < j) begin
          pair_write(13, pair_random(), 2'b00);
          pair_upset(13, edges[i]);
          pair_upset(13, edges[j]);
          pair_read(13, $sformatf("flips of bits %0d and %0d", edges[i], edges[j]));
        end
      end
    end
    for (int unsigned position = 0; position < WideStoredW; position++) begin
      wide_write(2, wide_random(), 1'b0);
      wide_upset(2, position);
      wide_read(2, $sformatf("single flip of wide bit %0d", position));
      check(wide_rd_error === 1'b1, $sformatf("single flip of wide bit %0d missed", position));
    end
    foreach (wide_edges[i]) begin
      foreach (wide_edges[j]) begin
        if (i < j) begin
          wide_write(3, wide_random(), 1'b0);
          wide_upset(3, wide_edges[i]);
          wide_upset(3, wide_edges[j]);
          wide_read(3, $sformatf("flips of wide bits %0d and %0d", wide_edges[i], wide_edges[j]));
        end
      end
    end
    for (int unsigned trial = 0; trial < 400; trial++) begin
      first  = $urandom_range(0, WideStoredW - 1);
      second = $urandom_range(0, WideStoredW - 2);
      second = (second >= first) ? second + 1 : second;
      wide_write(trial % WideDepth, wide_random(), 1'b0);
      wide_upset(trial % WideDepth, first);
      wide_upset(trial % WideDepth, second);
      wide_read(trial % WideDepth, $sformatf("flips of wide bits %0d and %0d", first, second));
    end
    idle_parity();
    step();
  endtask

  // Random reads, writes and injections against the reference
  task automatic test_parity_random();
    int unsigned read_addr;
    logic [PairStoredW-1:0] expected;
    logic expect_valid;
    $display("[tb_wrappers] parity random traffic, %0d operations", RandomOps);
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      pair_write(addr, pair_random(), 2'b00);
    end
    expect_valid = 1'b0;
    expected = '0;
    for (int unsigned op = 0; op < RandomOps; op++) begin
      read_addr = $urandom_range(0, Depth - 1);
      pair_rd_en = ($urandom_range(0, 99) < 60);
      pair_rd_addr = AddrW'(read_addr);
      pair_wr_en = ($urandom_range(0, 99) < 50);
      pair_wr_addr = AddrW'($urandom_range(0, Depth - 1));
      pair_wr_data = pair_random();
      pair_wr_inject = pair_wr_en && ($urandom_range(0, 9) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;
      if (pair_rd_en) begin
        expected     = pair_store[read_addr];
        expect_valid = !(pair_wr_en && pair_wr_addr == pair_rd_addr);
      end
      step();
      if (pair_wr_en) begin
        pair_store[pair_wr_addr] = pair_encode(pair_wr_data, pair_wr_inject);
      end
      if (expect_valid) begin
        check(pair_rd_data === expected[Width-1:0] && pair_rd_error === pair_flags(expected),
              $sformatf(
              "random op %0d: read %h flags %b, expected %h flags %b",
              op,
              pair_rd_data,
              pair_rd_error,
              expected[Width-1:0],
              pair_flags(
                  expected
              )
              ));
      end
    end
    idle_parity();
    step();
  endtask

  // Single-port read latency, hold and write without read
  task automatic test_one_port();
    logic [OnePortWidth-1:0] last_read;
    $display("[tb_wrappers] 1p read latency and hold");
    sp_en = 1'b1;
    sp_we = 1'b1;
    for (int unsigned addr = 0; addr < OnePortDepth; addr++) begin
      sp_addr = 4'(addr);
      sp_wdata = 8'(addr * 29 + 3);
      sp_ref_mem[addr] = sp_wdata;
      step();
    end
    sp_we = 1'b0;
    for (int unsigned addr = 0; addr < OnePortDepth; addr++) begin
      sp_addr = 4'(OnePortDepth - 1 - addr);
      step();
      check(sp_rdata === sp_ref_mem[OnePortDepth-1-addr], $sformatf(
            "1p read of %0d returned %h", OnePortDepth - 1 - addr, sp_rdata));
    end

    // Writes and idle cycles leave the last read word in place
    last_read = sp_ref_mem[0];
    sp_we    = 1'b1;
    sp_addr  = 4'd5;
    sp_wdata = 8'hA5;
    sp_ref_mem[5] = 8'hA5;
    step();
    check(sp_rdata === last_read, "1p read data not held across a write");
    sp_en = 1'b0;
    step(3);
    check(sp_rdata === last_read, "1p read data not held while idle");
    sp_en = 1'b1;
    sp_we = 1'b0;
    step();
    check(sp_rdata === 8'hA5, "1p read after write returned the old word");
    sp_addr = 4'd0;
    step();
    check(sp_rdata === last_read, "1p word next to the written one changed");
    sp_en = 1'b0;
    step();
  endtask

  // Reset synchronizer in functional and scan mode
  task automatic test_reset_sync();
    $display("[tb_wrappers] reset synchronizer");
    test_en = 1'b0;
    rst_n   = 1'b1;
    step(4);
    check(rst_sync_n === 1'b1, "synchronized reset not released before the test");

    // Assert between edges: the output follows at once
    #2ns;
    rst_n = 1'b0;
    #0.1ns;
    check(rst_sync_n === 1'b0, "reset assertion did not pass through asynchronously");
    check(rst_ready === 1'b0, "ready not dropped at once by the reset");
    step(3);
    check(rst_sync_n === 1'b0, "synchronized reset released while the input is asserted");

    // Release between edges: the output rises after the second rising edge
    #2ns;
    rst_n = 1'b1;
    #0.1ns;
    check(rst_sync_n === 1'b0, "reset released without a clock edge");
    step();
    check(rst_sync_n === 1'b0, "reset released after one edge");
    check(rst_ready === 1'b0, "ready raised after one edge");
    step();
    check(rst_sync_n === 1'b1, "reset not released after two edges");
    check(rst_ready === 1'b1, "ready not raised with the released reset");

    // A short pulse still resets the output for two edges
    #2ns;
    rst_n = 1'b0;
    #1ns;
    rst_n = 1'b1;
    #0.1ns;
    check(rst_sync_n === 1'b0, "short reset pulse lost");
    step();
    check(rst_sync_n === 1'b0, "short reset pulse released after one edge");
    step();
    check(rst_sync_n === 1'b1, "short reset pulse not released after two edges");

    // Scan mode bypasses the synchronizer in both directions
    test_en = 1'b1;
    #2ns;
    rst_n = 1'b0;
    #0.1ns;
    check(rst_sync_n === 1'b0, "scan bypass did not assert the reset");
    step(2);
    #2ns;
    rst_n = 1'b1;
    #0.1ns;
    check(rst_sync_n === 1'b1, "scan bypass did not release the reset at once");
    test_en = 1'b0;
    step(3);
    check(rst_sync_n === 1'b1, "reset not released after leaving scan mode");
  endtask

  // Clock gate passes edges only while enabled or in scan mode
  task automatic test_clock_gate();
    int unsigned start;
    $display("[tb_wrappers] clock gate");
    test_en = 1'b0;
    gate_en = 1'b0;
    step(2);
    start = gated_edges;
    step(10);
    check(gated_edges == start, "gated clock toggled while disabled");

    gate_en = 1'b1;
    start   = gated_edges;
    step(10);
    check(gated_edges == start + 10, $sformatf(
          "gated clock gave %0d edges in 10 cycles", gated_edges - start));

    // Dropping the enable while the clock is high must not cut the pulse
    @(posedge clk);
    #1ns;
    gate_en = 1'b0;
    check(gated_clk === 1'b1, "gated clock pulse cut by enable falling while high");
    start = gated_edges;
    step(10);
    check(gated_edges == start, "gated clock toggled after the enable fell");

    gate_en = 1'b0;
    test_en = 1'b1;
    start   = gated_edges;
    step(10);
    check(gated_edges == start + 10, "scan enable did not open the gate");
    test_en = 1'b0;
    step();
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("[tb_wrappers] seed %0d", seed);

    idle_ram();
    idle_parity();
    sp_en    = 1'b0;
    sp_we    = 1'b0;
    sp_addr  = '0;
    sp_wdata = '0;
    test_en  = 1'b0;
    gate_en  = 1'b0;

    // Start reset with a falling edge, which the simulated flops need to clear
    rst_n    = 1'b1;
    #1ns;
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(3);

    test_read_timing();
    test_read_during_write();
    test_random_ram();
    test_parity_clean();
    test_parity_inject();
    test_parity_groups();
    test_parity_random();
    test_one_port();
    test_reset_sync();
    test_clock_gate();

    if (errors != 0) begin
      $display("FAIL tb_wrappers: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS tb_wrappers");
    $finish;
  end

endmodule
