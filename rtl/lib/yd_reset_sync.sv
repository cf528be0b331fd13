// Reset synchronizer

`include "yd_assert.svh"

module yd_reset_sync (
    input  logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic test_en_i,
    output logic rst_no,
    output logic ready_o
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Pass the pin straight through in scan mode
  assign rst_no = test_en_i ? rst_ni : sync_q[1];

  // Drive the ready of a port from the flop alone. The scan multiplexer above
  // would join the reset pin to that port without a flop.
  assign ready_o = sync_q[1];

  // Reset reaches the output at once
  `YD_ASSERT(assert_passes_through, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `YD_ASSERT(release_after_two_edges, !test_en_i && rst_no |-> $past(rst_ni) && $past(rst_ni, 2),
             clk_i, 1'b1)

endmodule
