// Integrated clock gate

`include "yd_assert.svh"

module yd_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  logic enable_latch;

  // Hold the enable while the clock is high
  always_latch begin
    if (!clk_i) begin
      enable_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latch;

  // Enables known at the clock edge
  `YD_ASSERT_KNOWN(enable_known, {en_i, test_en_i}, clk_i, 1'b1)

`endif

endmodule
