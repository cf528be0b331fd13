// Wrapper unit test
// Plusargs: +SEED=<n> seeds the random RAM traffic (default 1).

module tb_wrappers;

  localparam int unsigned Depth = 32;
  localparam int unsigned Width = 46;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned OnePortDepth = 16;
  localparam int unsigned OnePortWidth = 8;
  localparam int unsigned RandomOps = 4000;
  localparam int unsigned WatchdogCycles = 20000;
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
  logic        [               Width-1:0] ref_mem     [       Depth];
  logic        [        OnePortWidth-1:0] sp_ref_mem  [OnePortDepth];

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
