// One-read one-write RAM

`include "yd_assert.svh"

module yd_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46
) (
    input  logic                     clk_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  // A read and a write of one address in one cycle have no defined result in
  // the register-file views, so no unit may issue them and use the read word.
  // A unit that needs either word forwards it from its own write port.

`ifdef SYNTHESIS

  // Pick the shallowest ASAP7 register file that holds DEPTH words, and place
  // as many side by side as WIDTH needs. Unused rows are never addressed and
  // unused columns are written as zero.
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Tiles = (WIDTH + MacroWidth - 1) / MacroWidth;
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
  assign wr_data_wide = PaddedW'(wr_data_i);
  assign rd_data_o = rd_data_wide[WIDTH-1:0];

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

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Return X for a read of the address written in the same cycle
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (wr_en_i && rd_addr_i == wr_addr_i) begin
        rd_data_q <= 'x;
      end else begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end
  end

  assign rd_data_o = rd_data_q;

`ifdef VERILATOR
  // Report each collision when the plusarg ram_collisions is given. The formal
  // reader takes no plusargs, so only the simulator sees this block.
  logic report_collisions;

  initial begin
    report_collisions = $test$plusargs("ram_collisions");
  end

  always_ff @(posedge clk_i) begin
    if (report_collisions && rd_en_i && wr_en_i && rd_addr_i == wr_addr_i) begin
      $display("%m: read of address %0d written in the same cycle at %0t", rd_addr_i, $time);
    end
  end
`endif

  // Addresses known when enabled
  `YD_ASSERT(read_addr_known, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `YD_ASSERT(write_addr_known, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `YD_ASSERT(read_addr_in_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, 1'b1)
  `YD_ASSERT(write_addr_in_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, 1'b1)

`endif

endmodule
