// Proof that no line issues twice

module fv_issue_once
  import yd_pkg::*;
(
    input logic                              clk_i,
    input yd_cfg_t                           cfg_i,
    input logic        [YD_CONGESTION_W-1:0] congestion_i,
    input logic                              filter_valid_i,
    input logic                              filter_bank_i,
    input logic        [                2:0] filter_set_i,
    input logic        [                2:0] filter_tag_i,
    input yd_engine_e                        filter_engine_i,
    input yd_pc_hash_t                       filter_pc_hash_i,
    input yd_level_t                         filter_level_i,
    input logic                              pf_ready_i,
    // Parity flips armed freely, so that failing words are among the runs
    input logic        [                1:0] sandbox_inject_i,
    input logic        [                1:0] queue_inject_i
);

  // Prove the queue at 8 entries. FV_QUEUE_DEPTH sets the size of the prove32
  // task, whose induction at 32 entries does not finish in a few minutes.
`ifdef FV_QUEUE_DEPTH
  localparam int unsigned Depth = `FV_QUEUE_DEPTH;
`else
  localparam int unsigned Depth = 8;
`endif
  localparam int unsigned TagLsb = YD_SB_SET_W + 1;
  localparam int unsigned WordTagLsb = YD_PC_HASH_W + YD_ENGINE_W;

  // Candidate lines span 2 banks, 8 of the 32 sets and 8 tags
  function automatic yd_line_t small_line(logic bank, logic [2:0] set, logic [2:0] tag);
    yd_line_t line;
    line = '0;
    line[0] = bank;
    line[3:1] = set;
    line[TagLsb+2:TagLsb] = tag;
    return line;
  endfunction

  logic                                                               rst_ni;
  logic                                                               started_q;

  yd_filter_req_t                                                     filter;
  logic                                                               survivor_valid;
  yd_queue_entry_t                                                    survivor;
  logic                                                               pf_valid;
  yd_pf_req_t                                                         pf;
  logic                                                               unpin_valid;
  yd_sb_loc_t                                                         unpin_loc;
  logic                                                               invalidate_valid;
  logic                                                               failed_release;
  yd_sb_loc_t                                                         invalidate_loc;
  logic                                                               drop_armed;

  // Tracked line and the life of its sandbox entry
  logic                                                               line_bank_q;
  logic            [            2:0]                                  line_set_q;
  logic            [            2:0]                                  line_tag_q;
  yd_line_t                                                           line;
  logic                                                               insert;
  logic                                                               issue;
  logic                                                               entry_ends;
  logic                                                               entry_dropped;
  logic                                                               entry_scrubbed;
  logic                                                               live_q;
  yd_sb_loc_t                                                         loc_q;
  logic                                                               issued_q;

  // Entry state seen by the helpers
  logic            [YD_SB_BANKS-1:0][YD_SB_WAYS-1:0][YD_SB_TAG_W-1:0] stored_tag;
  logic            [            5:0]                                  held;
  logic                                                               held_at_loc;
  logic                                                               other_at_loc;
  logic                                                               entry_holds_line;
  logic                                                               held_once;
  yd_sb_loc_t      [      Depth+1:0]                                  held_loc;
  logic            [      Depth+1:0]                                  held_valid;
  logic                                                               held_pinned;
  logic                                                               held_locs_distinct;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Build the candidate from the small line space
  always_comb begin
    filter         = '0;
    filter.line    = small_line(filter_bank_i, filter_set_i, filter_tag_i);
    filter.engine  = filter_engine_i;
    filter.pc_hash = filter_pc_hash_i;
    filter.level   = filter_level_i;
  end

  // The confirmation port only marks ways used, which neither the filter nor
  // the victim choice reads, so it is left idle
  yd_sandbox u_sandbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .demand_i           ('0),
      .filter_valid_i     (filter_valid_i),
      .filter_i           (filter),
      .unpin_valid_i      (unpin_valid),
      .unpin_loc_i        (unpin_loc),
      .failed_release_i   (failed_release),
      .invalidate_loc_i   (invalidate_loc),
      .drop_armed_i       (drop_armed),
      .confirm_o          (),
      .filter_report_o    (),
      .survivor_valid_o   (survivor_valid),
      .survivor_o         (survivor),
      .evt_filter_dup_o   (),
      .evt_filter_pinned_o(),
      .par_inject_i       (sandbox_inject_i),
      .par_inject_taken_o (),
      .par_error_o        ()
  );

  yd_pf_queue #(
      .DEPTH(Depth)
  ) u_pf_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (1'b0),
      .cfg_i             (cfg_i),
      .congestion_i      (congestion_i),
      .push_valid_i      (survivor_valid),
      .push_i            (survivor),
      .pf_ready_i        (pf_ready_i),
      .pf_valid_o        (pf_valid),
      .pf_o              (pf),
      .unpin_valid_o     (unpin_valid),
      .unpin_loc_o       (unpin_loc),
      .failed_release_o  (failed_release),
      .invalidate_loc_o  (invalidate_loc),
      .drop_armed_o      (drop_armed),
      .issue_report_o    (),
      .evt_queue_drop_o  (),
      .evt_issued_o      (),
      .par_inject_i      (queue_inject_i),
      .par_inject_taken_o(),
      .par_error_o       ()
  );

  // The queue's invalidate is a signal of its checks, not a port
  assign invalidate_valid = u_pf_queue.invalidate_valid;

  // Choose the tracked line once, as a free constant
  always_ff @(posedge clk_i) begin
    line_bank_q <= line_bank_q;
    line_set_q  <= line_set_q;
    line_tag_q  <= line_tag_q;
  end

  assign line = small_line(line_bank_q, line_set_q, line_tag_q);

  // Follow the line's entry from its insert to its replacement or
  // invalidation. A queue drop ends the entry ahead of the insert of its
  // cycle, so a candidate of the dropped line starts a new entry there. The
  // queue also invalidates an entry whose payload failed, and the sandbox
  // invalidates an unpinned way whose word fails.
  assign insert = survivor_valid && (survivor.line == line);
  assign issue = pf_valid && pf_ready_i && (pf.line == line);
  assign entry_dropped = invalidate_valid && (invalidate_loc == loc_q);
  assign entry_scrubbed = u_sandbox.filter_scrub[loc_q.way]
      && (u_sandbox.filter_bank == loc_q.bank) && (u_sandbox.filter_set == loc_q.set);
  assign entry_ends = (survivor_valid && (survivor.loc == loc_q)) || entry_dropped
      || entry_scrubbed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      issued_q <= 1'b0;
    end else if (insert && (!live_q || entry_dropped)) begin
      live_q   <= 1'b1;
      loc_q    <= survivor.loc;
      issued_q <= issue;
    end else if (live_q) begin
      live_q   <= !entry_ends;
      issued_q <= issued_q || issue;
    end
  end

  // Read the stored tags of the entry's set in both banks
  for (genvar bank = 0; bank < YD_SB_BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < YD_SB_WAYS; way++) begin : g_way
      assign stored_tag[bank][way] =
          u_sandbox.g_way[way].u_filter_ram.mem_q[{1'(bank), loc_q.set}][YD_SB_DATA_W-1:WordTagLsb];
    end
  end

  // Count the copies of the line held in the queue and the output register
  always_comb begin
    held         = '0;
    held_at_loc  = 1'b1;
    other_at_loc = 1'b0;
    for (int slot = 0; slot < Depth; slot++) begin
      if (u_pf_queue.occupied_q[slot]) begin
        if (u_pf_queue.entry_q[slot].line == line) begin
          held = held + 6'd1;
          if (u_pf_queue.entry_q[slot].loc != loc_q) begin
            held_at_loc = 1'b0;
          end
        end else if (u_pf_queue.entry_q[slot].loc == loc_q) begin
          other_at_loc = 1'b1;
        end
      end
    end
    if (pf_valid) begin
      if (pf.line == line) begin
        held = held + 6'd1;
        if (unpin_loc != loc_q) begin
          held_at_loc = 1'b0;
        end
      end else if (unpin_loc == loc_q) begin
        other_at_loc = 1'b1;
      end
    end
  end

  // Gather the location of every entry held in the queue and the output
  // register, and of a failed entry in the cycle of its release
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      held_valid[slot] = u_pf_queue.occupied_q[slot];
      held_loc[slot]   = u_pf_queue.entry_q[slot].loc;
    end
    held_valid[Depth]   = pf_valid;
    held_loc[Depth]     = unpin_loc;
    held_valid[Depth+1] = failed_release;
    held_loc[Depth+1]   = invalidate_loc;
  end

  // Check that every held entry keeps its own pinned way
  always_comb begin
    held_pinned        = 1'b1;
    held_locs_distinct = 1'b1;
    for (int a = 0; a <= Depth + 1; a++) begin
      if (held_valid[a]) begin
        if (!u_sandbox.way_pinned[held_loc[a].bank][held_loc[a].set][held_loc[a].way]) begin
          held_pinned = 1'b0;
        end
        for (int b = a + 1; b <= Depth + 1; b++) begin
          if (held_valid[b] && (held_loc[a] == held_loc[b])) begin
            held_locs_distinct = 1'b0;
          end
        end
      end
    end
  end

  assign entry_holds_line = u_sandbox.valid_q[loc_q.bank][loc_q.set][loc_q.way]
      && (stored_tag[loc_q.bank][loc_q.way] == sb_tag_fold(
      line
  )) && (loc_q.bank == line[0]) && (loc_q.set == line[YD_SB_SET_W:1]);

  assign held_once = (held == 6'd0) || ((held == 6'd1) && live_q && !issued_q && held_at_loc
                                        && !other_at_loc
                                        && u_sandbox.way_pinned[loc_q.bank][loc_q.set][loc_q.way]);

  // Check that the line issues once at most while its entry lives, and is not inserted again
  issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(live_q && issued_q && issue));
  insert_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(live_q && insert && !entry_dropped));

  // The sandbox takes every drop and failed release in the cycle of the queue's invalidate
  invalidate_taken_locally :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sandbox.invalidate_now == invalidate_valid);

  // Helpers for the induction
  entry_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_q || entry_holds_line);
  queue_holds_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_once);
  queue_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_pinned);
  queue_locs_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_locs_distinct);
  occupancy_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_pf_queue.occupied_q & (u_pf_queue.occupied_q + 1'b1)) == '0);

  // Reach an issue, a duplicate after the issue, and a new entry for the line
  cover_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) live_q && issue);
  cover_dup_after_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && issued_q && u_sandbox.filter_valid_q && (u_sandbox.filter_q.line == line)
    && u_sandbox.filter_hit);
  cover_reinsert :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && issued_q && entry_ends && !invalidate_valid);
  cover_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalidate_valid && (invalidate_loc == loc_q) && live_q);
  cover_reinsert_on_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) live_q && entry_dropped && insert);

endmodule
