// One-read one-write RAM

`include "yd_assert.svh"

module yd_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46,
    // Even parity on every stored word, with groups inside entries of
    // ENTRY_WIDTH bits, ENTRY_WIDTH dividing WIDTH
    parameter bit PARITY = 1'b0,
    parameter int unsigned ENTRY_WIDTH = WIDTH,
    localparam int unsigned Entries = WIDTH / ENTRY_WIDTH
) (
    input  logic                     clk_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    output logic [      Entries-1:0] rd_error_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic [      Entries-1:0] wr_inject_i = '0
);

  // A read and a write of one address in one cycle have no defined result in
  // the register-file views, so no unit may issue them and use the read word.
  // A unit that needs either word forwards it from its own write port.

  // Parity groups. An entry wider than 64 bits is split into groups of
  // nearly equal width, and no group crosses from one entry into the next.
  localparam int unsigned MaxGroupW = 64;
  localparam int unsigned GroupsPerEntry = (ENTRY_WIDTH + MaxGroupW - 1) / MaxGroupW;
  localparam int unsigned GroupW = (ENTRY_WIDTH + GroupsPerEntry - 1) / GroupsPerEntry;
  localparam int unsigned Groups = Entries * GroupsPerEntry;
  localparam int unsigned ParityW = PARITY ? Groups : 0;
  localparam int unsigned StoredW = WIDTH + ParityW;

  if (ENTRY_WIDTH == 0 || WIDTH % ENTRY_WIDTH != 0) begin : g_bad_entry
    $fatal(1, "yd_ram_1r1w: ENTRY_WIDTH %0d does not divide WIDTH %0d", ENTRY_WIDTH, WIDTH);
  end

  logic [StoredW-1:0] wr_word;
  logic [StoredW-1:0] rd_word;

  assign rd_data_o = rd_word[WIDTH-1:0];

  if (PARITY) begin : g_parity
    logic [Groups-1:0] wr_flip;
    logic [Groups-1:0] syndrome;

    // Fold each group of a word to its even parity bit
    function automatic logic [Groups-1:0] group_parity(logic [WIDTH-1:0] data);
      logic [Groups-1:0] parity;
      parity = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        for (int bit_index = 0; bit_index < ENTRY_WIDTH; bit_index++) begin
          parity[entry*GroupsPerEntry+bit_index/GroupW] ^= data[entry*ENTRY_WIDTH+bit_index];
        end
      end
      return parity;
    endfunction

    // Flip the first group's parity of each injected entry
    always_comb begin
      wr_flip = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        wr_flip[entry*GroupsPerEntry] = wr_inject_i[entry];
      end
    end

    assign wr_word  = {group_parity(wr_data_i) ^ wr_flip, wr_data_i};

    // Check the held read word, one flag per entry
    assign syndrome = group_parity(rd_word[WIDTH-1:0]) ^ rd_word[StoredW-1:WIDTH];

    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      assign rd_error_o[entry] = |syndrome[entry*GroupsPerEntry+:GroupsPerEntry];
    end
  end else begin : g_no_parity
    logic unused_inject;

    assign wr_word = wr_data_i;
    assign rd_error_o = '0;
    assign unused_inject = ^wr_inject_i;
  end

`ifdef SYNTHESIS

  // Pick the shallowest ASAP7 register file that holds DEPTH words, and place
  // as many side by side as the data and parity bits need. Parity takes the
  // columns above the data, so a table whose data fills its macros gets one
  // more macro. Unused rows are never addressed and unused columns are
  // written as zero.
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Tiles = (StoredW + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedW = Tiles * MacroWidth;

  if (DEPTH > 128) begin : g_too_deep
    $fatal(1, "yd_ram_1r1w: no ASAP7 register file holds %0d words", DEPTH);
  end

  logic [MacroAddrW-1:0] rd_addr_wide;
  logic [MacroAddrW-1:0] wr_addr_wide;
  logic [   PaddedW-1:0] wr_data_wide;
  logic [   PaddedW-1:0] rd_data_wide;

  assign rd_addr_wide = MacroAddrW'(rd_addr_i);
  assign wr_addr_wide = MacroAddrW'(wr_addr_i);
  assign wr_data_wide = PaddedW'(wr_word);
  assign rd_word = rd_data_wide[StoredW-1:0];

  // Map onto the register file macros. The platform's Verilog models of these
  // macros do not match their Liberty pins or the hold of read data, so the
  // instances follow the Liberty and LEF views.
  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    if (MacroDepth == 32) begin : g_macro_32x46
      fakeregfile_32x46 u_macro (
          .rdata_out(rd_data_wide[tile*MacroWidth+:MacroWidth]),
          .raddr_in (rd_addr_wide),
          .ren_in   (rd_en_i),
          .wdata_in (wr_data_wide[tile*MacroWidth+:MacroWidth]),
          .waddr_in (wr_addr_wide),
          .wen_in   (wr_en_i),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end else if (MacroDepth == 64) begin : g_macro_64x64
      fakeregfile_64x64 u_macro (
          .rdata_out(rd_data_wide[tile*MacroWidth+:MacroWidth]),
          .raddr_in (rd_addr_wide),
          .ren_in   (rd_en_i),
          .wdata_in (wr_data_wide[tile*MacroWidth+:MacroWidth]),
          .waddr_in (wr_addr_wide),
          .wen_in   (wr_en_i),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end else begin : g_macro_128x64
      fakeregfile_128x64 u_macro (
          .rdata_out(rd_data_wide[tile*MacroWidth+:MacroWidth]),
          .raddr_in (rd_addr_wide),
          .ren_in   (rd_en_i),
          .wdata_in (wr_data_wide[tile*MacroWidth+:MacroWidth]),
          .waddr_in (wr_addr_wide),
          .wen_in   (wr_en_i),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end
  end

`else

  logic [StoredW-1:0] mem_q[DEPTH];
  logic [StoredW-1:0] rd_word_q;

`ifdef VERILATOR
  // Report each collision when the plusarg ram_collisions is given. The formal
  // reader takes no plusargs, so only the simulator sees this block.
  logic report_collisions;

  initial report_collisions = $test$plusargs("ram_collisions");

  always_ff @(posedge clk_i) begin
    if (report_collisions && rd_en_i && wr_en_i && rd_addr_i == wr_addr_i) begin
      $display("%m: read of address %0d written in the same cycle at %0t", rd_addr_i, $time);
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_word;
    end
  end

  // Return X for a read of the address written in the same cycle
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (wr_en_i && rd_addr_i == wr_addr_i) begin
        rd_word_q <= 'x;
      end else begin
        rd_word_q <= mem_q[rd_addr_i];
      end
    end
  end

  assign rd_word = rd_word_q;

  // Addresses known when enabled
  `YD_ASSERT(read_addr_known, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `YD_ASSERT(write_addr_known, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `YD_ASSERT(read_addr_in_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, 1'b1)
  `YD_ASSERT(write_addr_in_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, 1'b1)

  // Injection only rides on a write of a word with parity
  `YD_ASSERT(inject_known, !$isunknown(wr_inject_i), clk_i, 1'b1)
  `YD_ASSERT(inject_with_write, wr_inject_i != '0 |-> wr_en_i && PARITY, clk_i, 1'b1)

`endif

endmodule
