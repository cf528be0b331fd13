// Single-port RAM

`include "yd_assert.svh"

module yd_ram_1p #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS
  // Limit flop arrays, since no single-port macro is provided
  localparam int unsigned MaxFlopBits = 4096;

  if (DEPTH * WIDTH > MaxFlopBits) begin : g_too_large
    $fatal(
        1, "yd_ram_1p: %0d x %0d exceeds the %0d-bit flop array limit", DEPTH, WIDTH, MaxFlopBits
    );
  end
`endif

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Write leaves the read data unchanged
  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Address known when enabled
  `YD_ASSERT(addr_known, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `YD_ASSERT(addr_in_range, en_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
