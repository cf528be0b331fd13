// ASID flush controller

`include "yd_assert.svh"

// PLACEHOLDER: port list only, to be replaced by the controller
module yd_flush_ctrl
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      flush_req_i,
    input logic [YD_NUM_ENGINES-1:0] engine_busy_i,
    input logic                      eval_busy_i,

    output logic flush_active_o,
    output logic flush_clear_o
);
  assign flush_active_o = 1'b0;
  assign flush_clear_o = 1'b0;
endmodule
