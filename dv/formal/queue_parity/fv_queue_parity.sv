// Proof that a failing queue word is never issued

module fv_queue_parity
  import yd_pkg::*;
(
    input logic                                  clk_i,
    input yd_cfg_t                               cfg_i,
    input logic            [YD_CONGESTION_W-1:0] congestion_i,
    input logic                                  push_valid_i,
    input yd_queue_entry_t                       push_i,
    input logic                                  pf_ready_i,
    input logic            [                1:0] inject_i
);

  localparam int unsigned Depth = 4;

  logic       rst_ni;
  logic       started_q;

  logic       pf_valid;
  yd_pf_req_t pf;
  logic       take;
  logic       stored_fails;
  logic       failed_pick;
  logic       took_failed_q;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  yd_pf_queue #(
      .DEPTH(Depth)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (1'b0),
      .cfg_i             (cfg_i),
      .congestion_i      (congestion_i),
      .push_valid_i      (push_valid_i),
      .push_i            (push_i),
      .pf_ready_i        (pf_ready_i),
      .pf_valid_o        (pf_valid),
      .pf_o              (pf),
      .unpin_valid_o     (),
      .unpin_loc_o       (),
      .failed_release_o  (),
      .invalidate_loc_o  (),
      .drop_armed_o      (),
      .issue_report_o    (),
      .evt_queue_drop_o  (),
      .evt_issued_o      (),
      .par_inject_i      (inject_i),
      .par_inject_taken_o(),
      .par_error_o       ()
  );

  // Find a pick that moves out of the queue in this cycle and is read from
  // the payload files, and check its stored words here. Even parity leaves
  // every stored word, parity bit included, with an XOR of zero.
  assign take = (!pf_valid || pf_ready_i) && u_dut.occupied_q[0];
  assign stored_fails = (^u_dut.u_payload_low.mem_q[u_dut.select_slot])
      || (^u_dut.u_payload_high.mem_q[u_dut.select_slot]);
  assign failed_pick = take && !u_dut.staged_push_q && stored_fails;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      took_failed_q <= 1'b0;
    end else begin
      took_failed_q <= failed_pick;
    end
  end

  // Check that the output register never presents a word that failed
  failed_word_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pf_valid && took_failed_q));

  // Helper for the induction
  occupancy_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_dut.occupied_q & (u_dut.occupied_q + 1'b1)) == '0);

  // Reach a failing pick, and one taken while the port accepts another
  cover_failed_pick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) took_failed_q);
  cover_failed_pick_on_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) failed_pick && pf_valid && pf_ready_i);

endmodule
