// Candidate merge cover points

// The checks read only some fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module yd_cand_merge_cover
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [YD_NUM_ENGINES-1:0] cand_valid_i,
    input yd_cand_t [YD_NUM_ENGINES-1:0] cand_i,
    input logic [YD_NUM_ENGINES-1:0] full_i,
    input logic [YD_NUM_ENGINES-1:0] pop_i,
    input logic [YD_NUM_ENGINES-1:0] fifo_drop_i,
    input yd_degree_t stream_page_cut_i,
    input yd_degree_t stride_page_cut_i
);

  // Candidate of every engine at its push
  stream_candidate_pushed:
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_i[YD_ENG_STREAM]);
  stride_candidate_pushed:
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_i[YD_ENG_STRIDE]);
  spatial_candidate_pushed:
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_i[YD_ENG_SPATIAL]);
  temporal_candidate_pushed:
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_i[YD_ENG_TEMPORAL]);
  every_engine_pushes: cover property (@(posedge clk_i) disable iff (!rst_ni) &cand_valid_i);

  // Full FIFO of every engine dropping an arrival
  stream_fifo_drop: cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_drop_i[YD_ENG_STREAM]);
  stride_fifo_drop: cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_drop_i[YD_ENG_STRIDE]);
  spatial_fifo_drop:
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_drop_i[YD_ENG_SPATIAL]);
  temporal_fifo_drop:
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_drop_i[YD_ENG_TEMPORAL]);
  full_fifo_arrival_on_pop:
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(cand_valid_i & full_i & pop_i));

  // Lines cut at the page edge by each clamping engine
  stream_page_cut: cover property (@(posedge clk_i) disable iff (!rst_ni) stream_page_cut_i != '0);
  stride_page_cut: cover property (@(posedge clk_i) disable iff (!rst_ni) stride_page_cut_i != '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind yd_cand_merge yd_cand_merge_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cand_valid_i(cand_valid_i),
    .cand_i      (cand_i),
    .full_i      (full),
    .pop_i       (pop),
    .fifo_drop_i (fifo_drop),
    .stream_page_cut_i(stream_page_cut_i),
    .stride_page_cut_i(stride_page_cut_i)
);
