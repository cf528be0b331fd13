// Top-level cover points

// The checks read only some fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module yd_pf_cover
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input yd_cfg_t cfg_i,
    input logic [YD_CONGESTION_W-1:0] congestion_i,
    input logic obs_valid_i,
    input logic psel_i,
    input logic md_rsp_valid_i,
    input logic md_req_valid_i,
    input logic md_req_ready_i,
    input logic md_tag_error_i,
    input logic fb_unused_valid_i,
    input logic fb_late_valid_i,
    input logic flush_req_i,
    input logic flush_clear_i,
    input logic [7:0] slot_busy_i,
    input yd_routed_t routed_i,
    input logic pf_valid_i,
    input logic pf_ready_i,
    input yd_pf_req_t pf_i,
    input logic invalidate_valid_i,
    input logic filter_pinned_i,
    input logic epoch_postponed_i
);

  logic running_q;
  logic running_q2;
  logic outstanding_q;
  logic first_cycle;
  logic second_cycle;
  logic every_engine_trains;

  // Keep the state of the last edge for the reset covers. These flops take
  // no reset on purpose.
  always_ff @(posedge clk_i) begin
    running_q     <= rst_ni;
    running_q2    <= running_q;
    outstanding_q <= |slot_busy_i;
  end

  assign first_cycle  = rst_ni && !running_q;
  assign second_cycle = rst_ni && running_q && !running_q2;

  always_comb begin
    every_engine_trains = routed_i.demand.valid;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      every_engine_trains &= routed_i.route.eng[e].train;
    end
  end

  // Corner cases of the requirements
  asid_switch_with_reads_in_flight: cover property (@(posedge clk_i) disable iff (!rst_ni)
      flush_req_i && |slot_busy_i);

  // Review findings
  temporal_disabled_eight_outstanding: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !cfg_i.engine_en[YD_ENG_TEMPORAL] && &slot_busy_i);
  reset_with_accesses_outstanding:
  cover property (@(posedge clk_i) !rst_ni && running_q && outstanding_q);
  queue_drop_invalidates:
  cover property (@(posedge clk_i) disable iff (!rst_ni) invalidate_valid_i);
  pinned_set_drops_candidate:
  cover property (@(posedge clk_i) disable iff (!rst_ni) filter_pinned_i);
  close_postponed: cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_postponed_i);
  // A response taken in the first cycle after reset raises its tag error one cycle later
  tag_error_first_cycle:
  cover property (@(posedge clk_i) disable iff (!rst_ni) second_cycle && md_tag_error_i);

  // Ports in the first cycle after reset
  first_cycle_every_port: cover property (@(posedge clk_i) disable iff (!rst_ni)
      first_cycle && obs_valid_i && psel_i && md_rsp_valid_i && (fb_unused_valid_i
      || fb_late_valid_i));

  // Traffic shapes
  bypass_every_engine_trains: cover property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i.bypass && every_engine_trains);
  metadata_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      md_req_valid_i && !md_req_ready_i);
  issue_backpressure:
  cover property (@(posedge clk_i) disable iff (!rst_ni) pf_valid_i && !pf_ready_i);
  fill_llc_under_congestion: cover property (@(posedge clk_i) disable iff (!rst_ni)
      pf_valid_i && pf_ready_i && pf_i.fill == YD_FILL_LLC && congestion_i >= 2'd2);
  flush_clear: cover property (@(posedge clk_i) disable iff (!rst_ni) flush_clear_i);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind yd_pf yd_pf_cover u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .congestion_i      (congestion_i),
    .obs_valid_i       (obs_i.valid),
    .psel_i            (psel_i),
    .md_rsp_valid_i    (md_rsp_valid_i),
    .md_req_valid_i    (md_req_valid_o),
    .md_req_ready_i    (md_req_ready_i),
    .md_tag_error_i    (md_tag_error),
    .fb_unused_valid_i (fb_unused_i.valid),
    .fb_late_valid_i   (fb_late_i.valid),
    .flush_req_i       (flush_req),
    .flush_clear_i     (flush_clear),
    .slot_busy_i       (u_temporal_engine.u_tracker.slot_busy_o),
    .routed_i          (routed),
    .pf_valid_i        (pf_valid_o),
    .pf_ready_i        (pf_ready_i),
    .pf_i              (pf_o),
    .invalidate_valid_i(u_pf_queue.invalidate_valid),
    .filter_pinned_i   (evt_filter_pinned),
    .epoch_postponed_i (evt_epoch_postponed)
);
