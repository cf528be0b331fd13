// Stream engine

`include "yd_assert.svh"

// PLACEHOLDER: port list only, to be replaced by the engine
module yd_stream_engine
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input yd_demand_t demand_i,
    input logic       lookup_train_i,
    input yd_routed_t routed_i,
    input logic       flush_i,

    output logic         cand_valid_o,
    output yd_cand_t     cand_o,
    output logic         train_drop_o,
    output yd_activity_t activity_o,
    output logic         busy_o
);
  assign cand_valid_o = 1'b0;
  assign cand_o = '0;
  assign train_drop_o = 1'b0;
  assign activity_o = '0;
  assign busy_o = 1'b0;
endmodule
