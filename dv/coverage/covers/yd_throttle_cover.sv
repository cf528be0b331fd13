// Feedback throttle cover points

// The checks read only some fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module yd_throttle_cover
  import yd_pkg::*;
#(
    parameter yd_degree_t CapMin = 1,
    parameter yd_degree_t CapMax = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input yd_cfg_t cfg_i,
    input logic fb_unused_valid_i,
    input yd_engine_e fb_unused_engine_i,
    input logic fb_late_valid_i,
    input yd_engine_e fb_late_engine_i,
    input logic [YD_NUM_ENGINES-1:0] issued_i,
    input logic [YD_NUM_ENGINES-1:0] window_end_i,
    input yd_degree_t [YD_NUM_ENGINES-1:0] cap_q_i,
    input yd_degree_t [YD_NUM_ENGINES-1:0] cap_d_i
);

  logic lowered;
  logic raised;
  logic held_at_min;
  logic held_at_max;

  // Classify the window ends
  always_comb begin
    lowered = 1'b0;
    raised = 1'b0;
    held_at_min = 1'b0;
    held_at_max = 1'b0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      lowered |= window_end_i[e] && cap_d_i[e] < cap_q_i[e];
      raised |= window_end_i[e] && cap_d_i[e] > cap_q_i[e];
      held_at_min |= window_end_i[e] && cap_q_i[e] == CapMin && cap_d_i[e] == CapMin;
      held_at_max |= window_end_i[e] && cap_q_i[e] == CapMax && cap_d_i[e] == CapMax;
    end
  end

  // Window ends
  cap_lowered: cover property (@(posedge clk_i) disable iff (!rst_ni) lowered);
  cap_raised: cover property (@(posedge clk_i) disable iff (!rst_ni) raised);
  cap_held_at_1: cover property (@(posedge clk_i) disable iff (!rst_ni) held_at_min);
  cap_held_at_9: cover property (@(posedge clk_i) disable iff (!rst_ni) held_at_max);

  // Feedback, as registered on entry
  both_ports_one_engine: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fb_unused_valid_i && fb_late_valid_i && fb_unused_engine_i == fb_late_engine_i);
  feedback_in_window_end: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (fb_unused_valid_i && window_end_i[fb_unused_engine_i])
      || (fb_late_valid_i && window_end_i[fb_late_engine_i]));
  window_of_zero: cover property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i.throttle_window == '0 && |issued_i);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind yd_throttle yd_throttle_cover #(
    .CapMin(CapMin),
    .CapMax(CapMax)
) u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .fb_unused_valid_i (fb_unused_valid_q),
    .fb_unused_engine_i(fb_unused_engine_q),
    .fb_late_valid_i   (fb_late_valid_q),
    .fb_late_engine_i  (fb_late_engine_q),
    .issued_i          (issued_i),
    .window_end_i      (window_end),
    .cap_q_i           (cap_q),
    .cap_d_i           (cap_d)
);
