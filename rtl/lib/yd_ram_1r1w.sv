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

  // A read and a write of one address in one cycle return the old word. Designs
  // must not rely on this and forward the written data themselves instead.

`ifdef SYNTHESIS

  // Map onto the ASAP7 register-file macros. The platform's Verilog models of
  // these macros do not match their Liberty pins or the hold of read data, so
  // the instances follow the Liberty and LEF views.
  if (DEPTH == 32 && WIDTH == 46) begin : g_macro_32x46
    fakeregfile_32x46 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .wdata_in (wr_data_i),
        .waddr_in (wr_addr_i),
        .wen_in   (wr_en_i),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (clk_i),
        .wclk     (clk_i)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_macro_128x64
    fakeregfile_128x64 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .wdata_in (wr_data_i),
        .waddr_in (wr_addr_i),
        .wen_in   (wr_en_i),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (clk_i),
        .wclk     (clk_i)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_macro_64x64
    fakeregfile_64x64 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .wdata_in (wr_data_i),
        .waddr_in (wr_addr_i),
        .wen_in   (wr_en_i),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (clk_i),
        .wclk     (clk_i)
    );
  end else begin : g_no_macro
    $fatal(1, "yd_ram_1r1w: no ASAP7 macro of %0d x %0d", DEPTH, WIDTH);
  end

`else

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

  // Addresses known when enabled
  `YD_ASSERT(read_addr_known, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `YD_ASSERT(write_addr_known, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `YD_ASSERT(read_addr_in_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, 1'b1)
  `YD_ASSERT(write_addr_in_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, 1'b1)

`endif

endmodule
