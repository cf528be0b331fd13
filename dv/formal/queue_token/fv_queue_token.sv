// Proof of queue conservation

module fv_queue_token
  import yd_pkg::*;
(
    input logic                                  clk_i,
    input yd_cfg_t                               cfg_i,
    input logic            [YD_CONGESTION_W-1:0] congestion_i,
    input logic                                  push_valid_i,
    input yd_queue_entry_t                       push_i,
    input logic                                  pf_ready_i,
    // Payload flips armed freely, so that failing words are among the runs
    input logic            [                1:0] inject_i
);

  // Prove the queue at 8 entries. FV_QUEUE_DEPTH sets the size of the prove32
  // task, whose induction at 32 entries does not finish in a few minutes.
`ifdef FV_QUEUE_DEPTH
  localparam int unsigned Depth = `FV_QUEUE_DEPTH;
`else
  localparam int unsigned Depth = 8;
`endif
  localparam int unsigned CountW = $clog2(Depth + 2);

  logic                               rst_ni;
  logic                               started_q;

  logic                               pf_valid;
  yd_pf_req_t                         pf;
  yd_sb_loc_t                         unpin_loc;
  logic                               invalidate_valid;
  logic                               failed_release;
  yd_sb_loc_t                         invalidate_loc;
  logic          [YD_NUM_ENGINES-1:0] evt_queue_drop;
  yd_par_error_t [               1:0] par_error;

  // Entry whose payload failed, from its take to its release
  logic                               failed_pending_q;
  yd_engine_e                         failed_engine_q;
  yd_sb_loc_t                         failed_loc_q;
  yd_engine_e                         taken_engine;
  yd_sb_loc_t                         taken_loc;

  // Token pushed once, with a line and a location of its own
  yd_line_t                           token_line_q;
  yd_sb_loc_t                         token_loc_q;
  logic                               token_push;
  logic                               token_pushed_q;
  yd_engine_e                         token_engine_q;
  logic                               token_issue;
  logic                               token_drop;
  logic          [               1:0] token_issued_q;
  logic          [               1:0] token_dropped_q;
  logic          [        CountW-1:0] token_inside;
  logic                               token_tagged;

  // Shadow occupancy
  logic                               handshake;
  logic          [        CountW-1:0] shadow_q;
  logic          [        CountW-1:0] held;
  logic                               drop_reported;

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
      .unpin_loc_o       (unpin_loc),
      .failed_release_o  (failed_release),
      .invalidate_loc_o  (invalidate_loc),
      .drop_armed_o      (),
      .issue_report_o    (),
      .evt_queue_drop_o  (evt_queue_drop),
      .evt_issued_o      (),
      .par_inject_i      (inject_i),
      .par_inject_taken_o(),
      .par_error_o       (par_error)
  );

  // The queue's invalidate is a signal of its checks, not a port
  assign invalidate_valid = u_dut.invalidate_valid;

  // Pick the token's line and location once, as free constants
  always_ff @(posedge clk_i) begin
    token_line_q <= token_line_q;
    token_loc_q  <= token_loc_q;
  end

  // Push the token at most once, and no other entry with its location
  assign token_push = push_valid_i && (push_i.line == token_line_q);

  always_comb begin
    if (rst_ni) begin
      assume (!(token_pushed_q && token_push));
      assume (!(push_valid_i && !token_push && (push_i.loc == token_loc_q)));
      assume (!(token_push && (push_i.loc != token_loc_q)));
    end
  end

  // Find the engine and location of the entry that leaves by a take
  always_comb begin
    taken_engine = u_dut.entry_q[0].engine;
    taken_loc    = u_dut.entry_q[0].loc;
    for (int position = 0; position < Depth; position++) begin
      if (u_dut.select[position]) begin
        taken_engine = u_dut.entry_q[position].engine;
        taken_loc    = u_dut.entry_q[position].loc;
      end
    end
  end

  // Hold a failed entry until the cycle of its release
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed_pending_q <= 1'b0;
    end else begin
      failed_pending_q <= par_error[0].valid;
    end
    if (par_error[0].valid) begin
      failed_engine_q <= taken_engine;
      failed_loc_q    <= taken_loc;
    end
  end

  // Follow the token out of the queue
  assign handshake   = pf_valid && pf_ready_i;
  assign token_issue = handshake && (pf.line == token_line_q);
  assign token_drop  = invalidate_valid && (invalidate_loc == token_loc_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      token_pushed_q  <= 1'b0;
      token_issued_q  <= '0;
      token_dropped_q <= '0;
    end else begin
      if (token_push) begin
        token_pushed_q <= 1'b1;
        token_engine_q <= push_i.engine;
      end
      if (token_issue && (token_issued_q != 2'd3)) begin
        token_issued_q <= token_issued_q + 2'd1;
      end
      if (token_drop && (token_dropped_q != 2'd3)) begin
        token_dropped_q <= token_dropped_q + 2'd1;
      end
    end
  end

  // Count the token's copies inside the queue and the output register
  always_comb begin
    token_inside = '0;
    token_tagged = 1'b1;
    for (int slot = 0; slot < Depth; slot++) begin
      if (u_dut.occupied_q[slot]) begin
        if (u_dut.entry_q[slot].line == token_line_q) begin
          token_inside = token_inside + 1'b1;
          if (u_dut.entry_q[slot].engine != token_engine_q) begin
            token_tagged = 1'b0;
          end
        end
        if ((u_dut.entry_q[slot].line == token_line_q)
            != (u_dut.entry_q[slot].loc == token_loc_q)) begin
          token_tagged = 1'b0;
        end
      end
    end
    if (pf_valid && (pf.line == token_line_q)) begin
      token_inside = token_inside + 1'b1;
      if ((pf.engine != token_engine_q) || (unpin_loc != token_loc_q)) begin
        token_tagged = 1'b0;
      end
    end
    // An entry whose payload failed is held until its release, by location
    if (failed_pending_q && (failed_loc_q == token_loc_q)) begin
      token_inside = token_inside + 1'b1;
      if (failed_engine_q != token_engine_q) begin
        token_tagged = 1'b0;
      end
    end
  end

  // Keep a shadow count of the entries held
  always_comb begin
    held = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      held = held + CountW'(u_dut.occupied_q[slot]);
    end
    held = held + CountW'(pf_valid) + CountW'(failed_pending_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      shadow_q <= shadow_q + CountW'(push_valid_i) - CountW'(handshake) - CountW'(invalidate_valid);
    end
  end

  // Count each drop once, for the engine of the entry dropped or released
  assign drop_reported = invalidate_valid ? (evt_queue_drop == (YD_NUM_ENGINES'(1) << (
      failed_pending_q ? failed_engine_q : u_dut.entry_q[0].engine))) : (evt_queue_drop == '0);

  // Check that the token's pushes equal its copies held, issued and dropped
  token_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (CountW + 1)'(token_pushed_q)
    == (CountW + 1)'(token_inside) + (CountW + 1)'(token_issued_q) + (CountW + 1)'(token_dropped_q));
  token_drop_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !token_drop || evt_queue_drop[token_engine_q]);

  // Check that the entries held equal those pushed less those issued or dropped
  count_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held == shadow_q);
  drop_count_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_reported);

  // Check that a failed entry is released in the cycle after its take, at
  // its own location
  failed_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (failed_release == failed_pending_q)
    && (!failed_pending_q || (invalidate_valid && (invalidate_loc == failed_loc_q))));

  // Helpers for the induction
  token_fields_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_tagged);
  occupancy_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_dut.occupied_q & (u_dut.occupied_q + 1'b1)) == '0);

  // Reach a drop and an issue of the token
  cover_token_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_drop);
  cover_token_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_issue);

endmodule
