// Feedback throttle

`include "yd_assert.svh"

// PLACEHOLDER: port list only, to be replaced by the throttle
module yd_throttle
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input yd_cfg_t                   cfg_i,
    input yd_feedback_t              fb_unused_i,
    input yd_feedback_t              fb_late_i,
    input logic [YD_NUM_ENGINES-1:0] issued_i,

    output yd_degree_t          [YD_NUM_ENGINES-1:0] degree_cap_o,
    output yd_throttle_status_t                      status_o
);
  assign degree_cap_o = {YD_NUM_ENGINES{YD_DEGREE_W'(YD_MAX_DEGREE)}};
  assign status_o = '0;
endmodule
