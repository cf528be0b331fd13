// Temporal correlation engine

`include "yd_assert.svh"

// PLACEHOLDER: port list only, to be replaced by the engine
module yd_temporal_engine
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input yd_routed_t routed_i,
    input logic       flush_active_i,
    input logic       flush_i,

    output logic         cand_valid_o,
    output yd_cand_t     cand_o,
    output logic         train_drop_o,
    output yd_activity_t activity_o,
    output logic         busy_o,

    output logic       md_req_valid_o,
    input  logic       md_req_ready_i,
    output yd_md_req_t md_req_o,
    input  logic       md_rsp_valid_i,
    input  yd_md_rsp_t md_rsp_i,
    output logic       md_tag_error_o
);
  assign cand_valid_o = 1'b0;
  assign cand_o = '0;
  assign train_drop_o = 1'b0;
  assign activity_o = '0;
  assign busy_o = 1'b0;
  assign md_req_valid_o = 1'b0;
  assign md_req_o = '0;
  assign md_tag_error_o = md_rsp_valid_i;
endmodule
