// Register block cover points

module yd_regs_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [3:0] pstrb_i,
    input logic pready_i,
    input logic pslverr_i
);

  logic running_q;
  logic running_q2;
  logic access_q;

  // Keep the bus phase of the last edge for the reset covers. These flops
  // take no reset on purpose.
  always_ff @(posedge clk_i) begin
    running_q  <= rst_ni;
    running_q2 <= running_q;
    access_q   <= psel_i && penable_i;
  end

  // Writes and errors
  write_without_strobes: cover property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pready_i && pwrite_i && pstrb_i == '0);
  error_response: cover property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pready_i && pslverr_i);

  // Reset in the access phase, and a transfer whose access phase starts in the first cycle
  // after reset completing one cycle later
  reset_in_access_phase: cover property (@(posedge clk_i) !rst_ni && running_q && access_q);
  access_from_first_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && !running_q2 && access_q && psel_i && penable_i && pready_i);

endmodule

bind yd_regs yd_regs_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .pstrb_i  (pstrb_i),
    .pready_i (pready_o),
    .pslverr_i(pslverr_o)
);
