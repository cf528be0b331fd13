// Register file test models against the RAM wrapper's simulation model

`timescale 1ns / 10ps

module tb_regfile_models;

  localparam int Cycles = 20000;

  logic clk;
  int cycle;
  int compares;
  int collisions;

  // Reset and report count that the macro models read. Verilator holds no X,
  // so tb_regfile_unknown checks the models' rule for unknown inputs.
  logic rst_ni = 1'b1;
  int regfile_errors = 0;

  // Fail when a read word equals the old or the new word of its collision
  task automatic check_collision(input string macro, input logic [63:0] macro_data,
                                 input logic [63:0] ram_data, input logic [63:0] old_word,
                                 input logic [63:0] new_word);
    collision_checks++;
    if (macro_data === old_word || macro_data === new_word) begin
      fail($sformatf("%s returned a defined word %h for a colliding read", macro, macro_data));
    end
    if (ram_data === old_word || ram_data === new_word) begin
      fail($sformatf("wrapper of %s returned a defined word %h for a colliding read", macro, ram_data));
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One wrapper model and one macro model per macro size
  logic rd_en_32, wr_en_32;
  logic [4:0] rd_addr_32, wr_addr_32;
  logic [45:0] wr_data_32, ram_data_32, macro_data_32;
  logic rd_en_64, wr_en_64;
  logic [5:0] rd_addr_64, wr_addr_64;
  logic [63:0] wr_data_64, ram_data_64, macro_data_64;
  logic rd_en_128, wr_en_128;
  logic [6:0] rd_addr_128, wr_addr_128;
  logic [63:0] wr_data_128, ram_data_128, macro_data_128;

  yd_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_ram_32 (
      .clk_i(clk),
      .rd_en_i(rd_en_32),
      .rd_addr_i(rd_addr_32),
      .rd_data_o(ram_data_32),
      .wr_en_i(wr_en_32),
      .wr_addr_i(wr_addr_32),
      .wr_data_i(wr_data_32)
  );

  fakeregfile_32x46 u_macro_32 (
      .rdata_out(macro_data_32),
      .raddr_in(rd_addr_32),
      .ren_in(rd_en_32),
      .wdata_in(wr_data_32),
      .waddr_in(wr_addr_32),
      .wen_in(wr_en_32),
      .wmask_in({46{1'b1}}),
      .rclk(clk),
      .wclk(clk)
  );

  yd_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram_64 (
      .clk_i(clk),
      .rd_en_i(rd_en_64),
      .rd_addr_i(rd_addr_64),
      .rd_data_o(ram_data_64),
      .wr_en_i(wr_en_64),
      .wr_addr_i(wr_addr_64),
      .wr_data_i(wr_data_64)
  );

  fakeregfile_64x64 u_macro_64 (
      .rdata_out(macro_data_64),
      .raddr_in(rd_addr_64),
      .ren_in(rd_en_64),
      .wdata_in(wr_data_64),
      .waddr_in(wr_addr_64),
      .wen_in(wr_en_64),
      .wmask_in({64{1'b1}}),
      .rclk(clk),
      .wclk(clk)
  );

  yd_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_ram_128 (
      .clk_i(clk),
      .rd_en_i(rd_en_128),
      .rd_addr_i(rd_addr_128),
      .rd_data_o(ram_data_128),
      .wr_en_i(wr_en_128),
      .wr_addr_i(wr_addr_128),
      .wr_data_i(wr_data_128)
  );

  fakeregfile_128x64 u_macro_128 (
      .rdata_out(macro_data_128),
      .raddr_in(rd_addr_128),
      .ren_in(rd_en_128),
      .wdata_in(wr_data_128),
      .waddr_in(wr_addr_128),
      .wen_in(wr_en_128),
      .wmask_in({64{1'b1}}),
      .rclk(clk),
      .wclk(clk)
  );

  // Words written so far, and whether the held read data is of a written word
  bit written_32[32];
  bit written_64[64];
  bit written_128[128];
  bit held_32, held_64, held_128;

  // Reference words, and the old and new word of a colliding read of a written word
  logic [45:0] word_32[32];
  logic [63:0] word_64[64];
  logic [63:0] word_128[128];
  bit collided_32, collided_64, collided_128;
  logic [45:0] old_32, new_32;
  logic [63:0] old_64, new_64;
  logic [63:0] old_128, new_128;
  int collision_checks;

  // Xorshift generator, so that every simulator draws the same traffic
  logic [31:0] random_state;

  function automatic logic [31:0] random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  task automatic fail(input string what);
    $display("FAIL regfile_models: %s (cycle %0d)", what, cycle);
    $fatal(1);
  endtask

  // Drive random traffic at the falling edge, with many same-address pairs
  initial begin
    random_state = 32'h1234_5678;
    cycle = 0;
    compares = 0;
    collisions = 0;
    collision_checks = 0;
    collided_32 = 1'b0;
    collided_64 = 1'b0;
    collided_128 = 1'b0;
    held_32 = 1'b0;
    held_64 = 1'b0;
    held_128 = 1'b0;
    foreach (written_32[i]) written_32[i] = 1'b0;
    foreach (written_64[i]) written_64[i] = 1'b0;
    foreach (written_128[i]) written_128[i] = 1'b0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Compare the data registered at the last edge
      if (held_32) begin
        compares++;
        if (macro_data_32 !== ram_data_32) fail($sformatf("32x46 read %h, wrapper %h", macro_data_32, ram_data_32));
      end
      if (held_64) begin
        compares++;
        if (macro_data_64 !== ram_data_64) fail($sformatf("64x64 read %h, wrapper %h", macro_data_64, ram_data_64));
      end
      if (held_128) begin
        compares++;
        if (macro_data_128 !== ram_data_128) fail($sformatf("128x64 read %h, wrapper %h", macro_data_128, ram_data_128));
      end

      // Check the data of a colliding read registered at the last edge
      if (collided_32) check_collision("32x46", 64'(macro_data_32), 64'(ram_data_32), 64'(old_32), 64'(new_32));
      if (collided_64) check_collision("64x64", macro_data_64, ram_data_64, old_64, new_64);
      if (collided_128) check_collision("128x64", macro_data_128, ram_data_128, old_128, new_128);

      // Pick the next cycle's accesses
      rd_en_32 = 1'(random() % 3 != 0);
      wr_en_32 = 1'(random() % 2);
      rd_addr_32 = 5'(random() % 8);
      wr_addr_32 = (random() % 4 == 0) ? rd_addr_32 : 5'(random() % 8);
      wr_data_32 = {14'(random()), random()};
      rd_en_64 = 1'(random() % 3 != 0);
      wr_en_64 = 1'(random() % 2);
      rd_addr_64 = 6'(random() % 12);
      wr_addr_64 = (random() % 4 == 0) ? rd_addr_64 : 6'(random() % 12);
      wr_data_64 = {random(), random()};
      rd_en_128 = 1'(random() % 3 != 0);
      wr_en_128 = 1'(random() % 2);
      rd_addr_128 = 7'(random() % 16);
      wr_addr_128 = (random() % 4 == 0) ? rd_addr_128 : 7'(random() % 16);
      wr_data_128 = {random(), random()};

      // Check a read only if its word was written before. A read of the address
      // written in the same cycle has no defined result, so it is never compared.
      if (rd_en_32) held_32 = written_32[rd_addr_32] && !(wr_en_32 && wr_addr_32 == rd_addr_32);
      if (rd_en_64) held_64 = written_64[rd_addr_64] && !(wr_en_64 && wr_addr_64 == rd_addr_64);
      if (rd_en_128) held_128 = written_128[rd_addr_128] && !(wr_en_128 && wr_addr_128 == rd_addr_128);

      // Count the colliding reads and keep the two words of those of a written word
      collided_32 = rd_en_32 && wr_en_32 && wr_addr_32 == rd_addr_32;
      collided_64 = rd_en_64 && wr_en_64 && wr_addr_64 == rd_addr_64;
      collided_128 = rd_en_128 && wr_en_128 && wr_addr_128 == rd_addr_128;
      collisions += int'(collided_32) + int'(collided_64) + int'(collided_128);
      collided_32 = collided_32 && written_32[rd_addr_32];
      collided_64 = collided_64 && written_64[rd_addr_64];
      collided_128 = collided_128 && written_128[rd_addr_128];
      old_32 = word_32[rd_addr_32];
      new_32 = wr_data_32;
      old_64 = word_64[rd_addr_64];
      new_64 = wr_data_64;
      old_128 = word_128[rd_addr_128];
      new_128 = wr_data_128;
      if (wr_en_32) begin
        written_32[wr_addr_32] = 1'b1;
        word_32[wr_addr_32] = wr_data_32;
      end
      if (wr_en_64) begin
        written_64[wr_addr_64] = 1'b1;
        word_64[wr_addr_64] = wr_data_64;
      end
      if (wr_en_128) begin
        written_128[wr_addr_128] = 1'b1;
        word_128[wr_addr_128] = wr_data_128;
      end
    end
    if (compares < Cycles) fail($sformatf("only %0d compares", compares));
    if (collisions < Cycles / 4) fail($sformatf("only %0d colliding reads", collisions));
    if (collision_checks < Cycles / 8) fail($sformatf("only %0d colliding reads checked", collision_checks));
    $display("regfile_models: %0d read data compares and %0d colliding reads, %0d of them checked, over %0d cycles",
             compares, collisions, collision_checks, Cycles);
    $display("PASS regfile_models");
    $finish;
  end

endmodule

// Unknown inputs of the register file test models around reset release. It
// runs in Icarus Verilog, because Verilator holds no X.

module tb_regfile_unknown;

  localparam int Macros = 3;
  localparam logic [63:0] FirstWord = 64'h0123_4567_89ab_cdef;
  localparam logic [63:0] SecondWord = 64'hfedc_ba98_7654_3210;
  localparam int UnknownBit = 5;

  logic clk;
  logic rst_ni;
  int regfile_errors = 0;
  int reports;
  int steps;

  // Shared inputs, cut to the width of each macro
  logic rd_en, wr_en;
  logic [6:0] rd_addr, wr_addr;
  logic [63:0] wr_data;
  logic [45:0] data_32;
  logic [63:0] data_64, data_128;

  fakeregfile_32x46 u_macro_32 (
      .rdata_out(data_32),
      .raddr_in(rd_addr[4:0]),
      .ren_in(rd_en),
      .wdata_in(wr_data[45:0]),
      .waddr_in(wr_addr[4:0]),
      .wen_in(wr_en),
      .wmask_in({46{1'b1}}),
      .rclk(clk),
      .wclk(clk)
  );

  fakeregfile_64x64 u_macro_64 (
      .rdata_out(data_64),
      .raddr_in(rd_addr[5:0]),
      .ren_in(rd_en),
      .wdata_in(wr_data),
      .waddr_in(wr_addr[5:0]),
      .wen_in(wr_en),
      .wmask_in({64{1'b1}}),
      .rclk(clk),
      .wclk(clk)
  );

  fakeregfile_128x64 u_macro_128 (
      .rdata_out(data_128),
      .raddr_in(rd_addr),
      .ren_in(rd_en),
      .wdata_in(wr_data),
      .waddr_in(wr_addr),
      .wen_in(wr_en),
      .wmask_in({64{1'b1}}),
      .rclk(clk),
      .wclk(clk)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string what);
    $display("FAIL regfile_unknown: %s", what);
    $fatal(1);
  endtask

  // Run one cycle of a write and a read, then check the reports it raised
  task automatic access(input logic write, input logic [6:0] write_addr, input logic [63:0] data,
                        input logic read, input logic [6:0] read_addr, input int expected);
    int start_count;
    @(negedge clk);
    wr_en = write;
    wr_addr = write_addr;
    wr_data = data;
    rd_en = read;
    rd_addr = read_addr;
    start_count = regfile_errors;
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (regfile_errors - start_count != expected) begin
      fail($sformatf("%0d reports for wen %b waddr %b ren %b raddr %b, expected %0d",
                     regfile_errors - start_count, write, write_addr, read, read_addr, expected));
    end
    reports += expected;
    steps++;
  endtask

  // Check the read data of every macro against one 64-bit word
  task automatic check_read(input string what, input logic [63:0] expected);
    if (data_32 !== expected[45:0] || data_64 !== expected || data_128 !== expected) begin
      fail($sformatf("%s: read %h %h %h, expected %h", what, data_32, data_64, data_128, expected));
    end
  endtask

  // Require known read data from every macro
  task automatic check_known(input string what);
    if ($isunknown(data_32) || $isunknown(data_64) || $isunknown(data_128)) begin
      fail($sformatf("%s: read %h %h %h, expected known data", what, data_32, data_64, data_128));
    end
  endtask

  // Write the two test words to addresses 1 and 2
  task automatic write_words();
    access(1'b1, 7'd1, FirstWord, 1'b0, 7'd0, 0);
    access(1'b1, 7'd2, SecondWord, 1'b0, 7'd0, 0);
  endtask

  initial begin
    logic [63:0] partly_unknown;
    reports = 0;
    steps = 0;
    rst_ni = 1'b1;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    partly_unknown = SecondWord;
    partly_unknown[UnknownBit] = 1'bx;

    // Before the first reset, unknown inputs give random data and no report
    $display("regfile_unknown: unknown inputs before reset");
    write_words();
    access(1'bx, 7'd1, FirstWord, 1'b0, 7'd0, 0);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_known("word after an unknown enable before reset");
    access(1'b1, 7'bx, FirstWord, 1'b0, 7'd0, 0);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_known("word after an unknown address before reset");
    access(1'b1, 7'd2, partly_unknown, 1'b0, 7'd0, 0);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_known("word with an unknown bit before reset");
    access(1'b0, 7'd0, '0, 1'bx, 7'd2, 0);
    check_known("read with an unknown enable before reset");
    access(1'b0, 7'd0, '0, 1'b1, 7'bx, 0);
    check_known("read with an unknown address before reset");

    // Hold reset for two cycles and release it
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    $display("regfile_unknown: reset released");

    // Read back known words
    write_words();
    access(1'b0, 7'd0, '0, 1'b1, 7'd1, 0);
    check_read("first word", FirstWord);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_read("second word", SecondWord);

    // Report an unknown write enable or address, and leave every word at X
    $display("regfile_unknown: unknown inputs after reset release, a report from each model expected");
    access(1'bx, 7'd1, FirstWord, 1'b0, 7'd0, Macros);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_read("word after an unknown write enable", 'x);
    write_words();
    access(1'b1, {6'd0, 1'bx}, FirstWord, 1'b0, 7'd0, Macros);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_read("word after an unknown write address", 'x);

    // Store an unknown data bit as X without a report
    write_words();
    access(1'b1, 7'd2, partly_unknown, 1'b0, 7'd0, 0);
    access(1'b0, 7'd0, '0, 1'b1, 7'd2, 0);
    check_read("word with an unknown bit", partly_unknown);
    access(1'b0, 7'd0, '0, 1'b1, 7'd1, 0);
    check_read("word next to the unknown bit", FirstWord);

    // Report an unknown read enable or address, and read X
    access(1'b0, 7'd0, '0, 1'bx, 7'd1, Macros);
    check_read("read with an unknown enable", 'x);
    access(1'b0, 7'd0, '0, 1'b1, 7'd1, 0);
    check_read("first word after an unknown read enable", FirstWord);
    access(1'b0, 7'd0, '0, 1'b1, {6'd0, 1'bx}, Macros);
    check_read("read with an unknown address", 'x);

    if (reports != 4 * Macros || regfile_errors != reports) begin
      fail($sformatf("%0d reports, expected %0d", regfile_errors, 4 * Macros));
    end
    $display("regfile_unknown: %0d accesses, %0d reports of unknown inputs after reset release", steps,
             regfile_errors);
    $display("PASS regfile_unknown");
    $finish;
  end

endmodule
