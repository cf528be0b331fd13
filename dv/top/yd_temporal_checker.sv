// Temporal engine checker

module yd_temporal_checker
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // Placeholder until the temporal model lands
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = clk_i ^ rst_ni;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
