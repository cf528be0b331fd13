// Yardarm-PF system properties for simulation

`include "yd_assert.svh"

// The checks read only some fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module yd_pf_props
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input yd_cfg_t cfg_i,

    // Allocation table
    input yd_demand_t demand_i,
    input logic [YD_NUM_ENGINES-1:0] lookup_train_i,
    input yd_routed_t routed_i,
    input yd_sample_demand_t sample_demand_i,
    input logic sample_alloc_i,
    input logic [YD_ALLOC_ENTRIES-1:0] tag_valid_i,
    input logic [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag_i,
    input yd_state_e [YD_ALLOC_ENTRIES-1:0][YD_NUM_ENGINES-1:0] state_i,

    // Sample table and evaluator
    input yd_pc_report_t filter_report_i,
    input yd_dead_reset_t dead_reset_i,
    input logic snap_valid_i,
    input logic snap_ready_i,
    input yd_epoch_snap_t snap_i,
    input yd_eval_result_t eval_result_i,

    // Sandbox and queue
    input logic survivor_valid_i,
    input yd_queue_entry_t survivor_i,
    input logic pf_valid_i,
    input logic pf_ready_i,
    input yd_pf_req_t pf_i,
    input yd_sb_loc_t unpin_loc_i,
    input logic invalidate_valid_i,
    // Queue drop or failed release as the sandbox takes it, from its own inputs
    input logic sandbox_invalidate_i,
    input yd_sb_loc_t invalidate_loc_i,
    input logic [YD_NUM_ENGINES-1:0] evt_queue_drop_i,
    input logic [YD_QUEUE_DEPTH-1:0] queue_occupied_i,
    input yd_engine_e queue_head_engine_i,
    // Entry whose payload failed, waiting one cycle for its release
    input logic queue_failed_i,
    input yd_engine_e queue_failed_engine_i,
    // Ways of the filter's set that the sandbox invalidates for parity
    input logic [YD_SB_WAYS-1:0] sandbox_scrub_i,
    input logic sandbox_scrub_bank_i,
    input logic [YD_SB_SET_W-1:0] sandbox_scrub_set_i
);

  localparam int unsigned Entries = YD_ALLOC_ENTRIES;
  localparam int unsigned Engines = YD_NUM_ENGINES;
  localparam int unsigned EvalLatency = 6;
  localparam int unsigned Releases = YD_MAX_IB_DEPTH + 1;
  localparam int unsigned Locs = YD_SB_BANKS * YD_SB_SETS * YD_SB_WAYS;
  localparam int unsigned HeldW = $clog2(YD_QUEUE_DEPTH + 2);

  typedef logic [$clog2(Locs)-1:0] loc_idx_t;

  // Find the entry of a PC hash through the allocation tags
  function automatic logic [YD_ALLOC_IDX_W:0] find_entry(
      yd_pc_hash_t hash, logic [Entries-1:0] tag_valid,
      logic [Entries-1:0][YD_ALLOC_TAG_W-1:0] tags);
    logic [YD_ALLOC_IDX_W:0] found;
    found = '0;
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      if (tag_valid[{hash[YD_ALLOC_SET_W-1:0], YD_ALLOC_WAY_W'(w)}]
          && (tags[{hash[YD_ALLOC_SET_W-1:0], YD_ALLOC_WAY_W'(w)}]
              == hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W])) begin
        found = {1'b1, hash[YD_ALLOC_SET_W-1:0], YD_ALLOC_WAY_W'(w)};
      end
    end
    return found;
  endfunction

  // Compare 256 k with PB i and DB i as plain integers
  function automatic yd_verdict_e exact_verdict(int unsigned issued, int unsigned confirmed,
                                                int unsigned pb, int unsigned db);
    if (issued == 0) begin
      return YD_VERDICT_NONE;
    end
    if (256 * confirmed >= pb * issued) begin
      return YD_VERDICT_HIGH;
    end
    if (256 * confirmed < db * issued) begin
      return YD_VERDICT_LOW;
    end
    return YD_VERDICT_MID;
  endfunction

  function automatic logic is_ia(yd_state_e state);
    return state[4:3] == 2'b01;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Flatten a sandbox location
  function automatic loc_idx_t loc_index(yd_sb_loc_t loc);
    return {loc.bank, loc.set, loc.way};
  endfunction

  // Check that blocked engines never train

  logic [YD_ALLOC_IDX_W:0] lookup_found;
  logic [Engines-1:0] lookup_blocked;
  logic [Engines-1:0] routed_blocked_q;

  assign lookup_found = find_entry(demand_i.pc_hash, tag_valid_i, tag_i);

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      lookup_blocked[e] = demand_i.valid && !cfg_i.bypass && lookup_found[YD_ALLOC_IDX_W]
          && state_i[lookup_found[YD_ALLOC_IDX_W-1:0]][e][4];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routed_blocked_q <= '0;
    end else begin
      routed_blocked_q <= lookup_blocked;
    end
  end

  for (genvar e = 0; e < Engines; e++) begin : g_route
    `YD_ASSERT_NEVER(blocked_lookup_trains, lookup_blocked[e] && lookup_train_i[e])
    `YD_ASSERT_NEVER(blocked_routed_trains,
                     routed_i.demand.valid && routed_blocked_q[e] && routed_i.route.eng[e].train)
  end

  // Check the evaluator verdicts against the exact comparison

  typedef struct packed {
    logic valid;
    logic exact;
    logic [2:0] age;
    yd_alloc_idx_t entry;
    yd_pc_hash_t pc_hash;
    yd_verdict_e [Engines-1:0] verdict;
  } eval_pending_t;

  eval_pending_t [1:0] eval_pending_q;
  eval_pending_t [1:0] eval_pending_d;
  eval_pending_t eval_incoming;
  logic [YD_THRESH_W-1:0] pb_q;
  logic [YD_THRESH_W-1:0] db_q;
  logic thresh_stable;
  logic eval_checked;
  logic eval_match;
  logic eval_late;
  logic eval_overflow;

  // Skip the verdict check of a snapshot evaluated while THRESH changes
  always_ff @(posedge clk_i) begin
    pb_q <= cfg_i.pb;
    db_q <= cfg_i.db;
  end

  assign thresh_stable = (pb_q == cfg_i.pb) && (db_q == cfg_i.db);

  always_comb begin
    eval_incoming = '0;
    eval_incoming.valid = snap_valid_i && snap_ready_i
        && !(dead_reset_i.valid && (dead_reset_i.entry == snap_i.entry));
    eval_incoming.exact = 1'b1;
    eval_incoming.age = 3'd1;
    eval_incoming.entry = snap_i.entry;
    eval_incoming.pc_hash = snap_i.pc_hash;
    for (int e = 0; e < Engines; e++) begin
      eval_incoming.verdict[e] = exact_verdict(int'(snap_i.issued[e]), int'(snap_i.confirmed[e]),
                                               int'(cfg_i.pb), int'(cfg_i.db));
    end
  end

  // Match a result with the oldest live snapshot, then age and kill the rest
  always_comb begin
    eval_pending_t [1:0] kept;
    kept = eval_pending_q;
    eval_checked = 1'b0;
    eval_match = 1'b1;
    if (eval_result_i.valid) begin
      eval_checked = kept[0].valid;
      eval_match = kept[0].valid && (eval_result_i.entry == kept[0].entry)
          && (eval_result_i.pc_hash == kept[0].pc_hash);
      kept[0].valid = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      if (kept[p].age != 3'd7) begin
        kept[p].age = kept[p].age + 3'd1;
      end
      if (dead_reset_i.valid && (dead_reset_i.entry == kept[p].entry)) begin
        kept[p].valid = 1'b0;
      end
    end

    eval_pending_d = '0;
    eval_overflow  = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (kept[p].valid) begin
        if (!eval_pending_d[0].valid) begin
          eval_pending_d[0] = kept[p];
        end else begin
          eval_pending_d[1] = kept[p];
        end
      end
    end
    if (eval_incoming.valid) begin
      if (!eval_pending_d[0].valid) begin
        eval_pending_d[0] = eval_incoming;
      end else if (!eval_pending_d[1].valid) begin
        eval_pending_d[1] = eval_incoming;
      end else begin
        eval_overflow = 1'b1;
      end
    end
  end

  // Forget the expected verdicts of a snapshot that meets a THRESH change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_pending_q <= '0;
    end else begin
      eval_pending_q <= eval_pending_d;
      if (!thresh_stable) begin
        for (int p = 0; p < 2; p++) begin
          eval_pending_q[p].exact <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    eval_late = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (eval_pending_q[p].valid && (eval_pending_q[p].age > 3'(EvalLatency))) begin
        eval_late = 1'b1;
      end
    end
  end

  `YD_ASSERT(eval_result_expected, !eval_result_i.valid || (eval_checked && eval_match))
  `YD_ASSERT(
      eval_verdict_exact,
      !eval_checked || !eval_pending_q[0].exact || (eval_result_i.verdict == eval_pending_q[0].verdict))
  `YD_ASSERT_NEVER(eval_result_late, eval_late)
  `YD_ASSERT_NEVER(eval_too_many, eval_overflow)

  // Check that the evaluator is ready exactly when no evaluation is in progress

  logic [1:0] ready_wait_q;
  yd_alloc_idx_t ready_entry_q;
  logic ready_take;
  logic ready_cancel;

  assign ready_take = snap_valid_i && snap_ready_i
      && !(dead_reset_i.valid && (dead_reset_i.entry == snap_i.entry));
  assign ready_cancel = dead_reset_i.valid && (dead_reset_i.entry == ready_entry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q  <= '0;
      ready_entry_q <= '0;
    end else if (ready_take) begin
      ready_wait_q  <= 2'd3;
      ready_entry_q <= snap_i.entry;
    end else if ((ready_wait_q != '0) && !ready_cancel) begin
      ready_wait_q <= ready_wait_q - 2'd1;
    end else begin
      ready_wait_q <= '0;
    end
  end

  `YD_ASSERT(ready_low_while_busy, (ready_wait_q == '0) || !snap_ready_i)
  `YD_ASSERT(ready_high_when_free, (ready_wait_q != '0) || snap_ready_i)

  // Check that a PC whose engines produce nothing returns to all UI

  logic [Entries-1:0][YD_DEAD_W-1:0] dead_count_q;
  logic [Entries-1:0] dead_flag_q;
  logic [YD_ALLOC_IDX_W:0] filter_found;
  logic sample_has_ia_q;
  logic dead_due;
  logic dead_due_q;
  yd_alloc_idx_t dead_entry_q;
  logic [YD_DEAD_W:0] dead_next;

  // Work out whether the demand saw an IA engine at its lookup
  always_ff @(posedge clk_i) begin
    sample_has_ia_q <= 1'b0;
    for (int e = 0; e < Engines; e++) begin
      if (lookup_found[YD_ALLOC_IDX_W] && is_ia(state_i[lookup_found[YD_ALLOC_IDX_W-1:0]][e])) begin
        sample_has_ia_q <= 1'b1;
      end
    end
  end

  assign filter_found = filter_report_i.valid ? find_entry(
      filter_report_i.pc_hash, tag_valid_i, tag_i
  ) : '0;

  // Count the demands with an IA engine and no candidate since the previous one
  always_comb begin
    logic flag;
    flag = (!sample_alloc_i && dead_flag_q[sample_demand_i.entry])
        || (filter_found[YD_ALLOC_IDX_W]
            && (filter_found[YD_ALLOC_IDX_W-1:0] == sample_demand_i.entry));
    dead_next = flag ? '0
        : {1'b0, sample_alloc_i ? YD_DEAD_W'(0) : dead_count_q[sample_demand_i.entry]} + 1'b1;
    dead_due = sample_demand_i.valid && sample_has_ia_q
        && (dead_next >= {1'b0, cfg_i.dead_threshold});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_count_q <= '0;
      dead_flag_q  <= '0;
      dead_due_q   <= 1'b0;
      dead_entry_q <= '0;
    end else begin
      if (filter_found[YD_ALLOC_IDX_W]) begin
        dead_flag_q[filter_found[YD_ALLOC_IDX_W-1:0]] <= 1'b1;
      end
      if (sample_demand_i.valid) begin
        dead_flag_q[sample_demand_i.entry] <= 1'b0;
        if (dead_due) begin
          dead_count_q[sample_demand_i.entry] <= '0;
        end else if (sample_has_ia_q) begin
          dead_count_q[sample_demand_i.entry] <= dead_next[YD_DEAD_W-1:0];
        end else if (sample_alloc_i) begin
          dead_count_q[sample_demand_i.entry] <= '0;
        end
      end
      dead_due_q   <= dead_due;
      dead_entry_q <= sample_demand_i.entry;
    end
  end

  `YD_ASSERT(dead_returns_to_ui, !dead_due_q || (state_i[dead_entry_q] == {Engines{YD_ST_UI}}))

  // Check that an engine blocked on a PC with no IA engine is released in nine epochs

  typedef struct packed {
    yd_alloc_idx_t entry;
    logic [Engines-1:0] engines;
  } handoff_t;

  logic [Entries-1:0][Engines-1:0] blocked;
  handoff_t [EvalLatency-1:0] handoff_q;
  handoff_t handoff;
  logic [Entries-1:0][Engines-1:0][3:0] evaluated_q;
  logic [YD_ALLOC_IDX_W:0] snap_found;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic any_ia;
      any_ia = 1'b0;
      for (int e = 0; e < Engines; e++) begin
        any_ia |= is_ia(state_i[i][e]);
      end
      for (int e = 0; e < Engines; e++) begin
        blocked[i][e] = tag_valid_i[i] && state_i[i][e][4] && !any_ia
            && !(dead_reset_i.valid && (dead_reset_i.entry == yd_alloc_idx_t'(i)));
      end
    end
  end

  assign snap_found = find_entry(snap_i.pc_hash, tag_valid_i, tag_i);

  always_comb begin
    handoff = '0;
    handoff.entry = snap_i.entry;
    if (snap_valid_i && snap_ready_i && snap_found[YD_ALLOC_IDX_W]
        && (snap_found[YD_ALLOC_IDX_W-1:0] == snap_i.entry)) begin
      handoff.engines = blocked[snap_i.entry];
    end
  end

  // Drop an engine from a snapshot in flight once its run ends, and count the
  // snapshot for each engine still blocked when its result has applied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_q   <= '0;
      evaluated_q <= '0;
    end else begin
      handoff_q[0] <= handoff;
      for (int a = 1; a < EvalLatency; a++) begin
        handoff_q[a] <= handoff_q[a-1];
        handoff_q[a].engines <= handoff_q[a-1].engines & blocked[handoff_q[a-1].entry];
      end
      for (int i = 0; i < Entries; i++) begin
        for (int e = 0; e < Engines; e++) begin
          if (!blocked[i][e]) begin
            evaluated_q[i][e] <= '0;
          end else if ((handoff_q[EvalLatency-1].entry == yd_alloc_idx_t'(i))
                       && handoff_q[EvalLatency-1].engines[e] && (evaluated_q[i][e] != 4'hf)) begin
            evaluated_q[i][e] <= evaluated_q[i][e] + 4'd1;
          end
        end
      end
    end
  end

  logic ib_overdue;

  always_comb begin
    ib_overdue = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      for (int e = 0; e < Engines; e++) begin
        if (blocked[i][e] && (evaluated_q[i][e] >= 4'(Releases))) begin
          ib_overdue = 1'b1;
        end
      end
    end
  end

  `YD_ASSERT_NEVER(blocked_after_nine, ib_overdue)

  // Check that no line issues twice while its sandbox entry lives. A queue
  // drop ends an entry ahead of the insert of its cycle, and a parity
  // invalidate of the sandbox ends it as well.

  logic [Locs-1:0] entry_live_q;
  logic [Locs-1:0] entry_issued_q;
  logic [Locs-1:0][YD_SB_TAG_W-1:0] entry_tag_q;
  logic handshake;
  logic [YD_SB_WAYS-1:0] insert_match;
  logic [YD_SB_WAYS-1:0] issue_match;
  logic insert_again;
  logic issue_again;

  assign handshake = pf_valid_i && pf_ready_i;

  // Look for a live entry of the same line in the line's set
  always_comb begin
    for (int w = 0; w < YD_SB_WAYS; w++) begin
      loc_idx_t insert_loc;
      loc_idx_t issue_loc;
      insert_loc = {survivor_i.line[0], survivor_i.line[YD_SB_SET_W:1], YD_SB_WAY_W'(w)};
      issue_loc = {pf_i.line[0], pf_i.line[YD_SB_SET_W:1], YD_SB_WAY_W'(w)};
      insert_match[w] = survivor_valid_i && entry_live_q[insert_loc]
          && (entry_tag_q[insert_loc] == sb_tag_fold(survivor_i.line))
          && !(invalidate_valid_i && (loc_index(invalidate_loc_i) == insert_loc));
      issue_match[w] = handshake && entry_live_q[issue_loc]
          && (entry_tag_q[issue_loc] == sb_tag_fold(pf_i.line));
    end
    insert_again = |insert_match;
    issue_again  = 1'b0;
    for (int w = 0; w < YD_SB_WAYS; w++) begin
      if (issue_match[w]
          && entry_issued_q[{pf_i.line[0], pf_i.line[YD_SB_SET_W:1], YD_SB_WAY_W'(w)}]) begin
        issue_again = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_live_q   <= '0;
      entry_issued_q <= '0;
    end else begin
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (issue_match[w]) begin
          entry_issued_q[{pf_i.line[0], pf_i.line[YD_SB_SET_W:1], YD_SB_WAY_W'(w)}] <= 1'b1;
        end
      end
      if (invalidate_valid_i) begin
        entry_live_q[loc_index(invalidate_loc_i)] <= 1'b0;
      end
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (sandbox_scrub_i[w]) begin
          entry_live_q[{sandbox_scrub_bank_i, sandbox_scrub_set_i, YD_SB_WAY_W'(w)}] <= 1'b0;
        end
      end
      if (survivor_valid_i) begin
        entry_live_q[loc_index(survivor_i.loc)] <= 1'b1;
        entry_issued_q[loc_index(survivor_i.loc)] <= 1'b0;
        entry_tag_q[loc_index(survivor_i.loc)] <= sb_tag_fold(survivor_i.line);
      end
    end
  end

  `YD_ASSERT_NEVER(line_issued_twice, issue_again)
  `YD_ASSERT_NEVER(line_inserted_twice, insert_again)

  // Check that the queue loses and duplicates nothing except by a counted drop

  logic [Locs-1:0] queued_q;
  logic [HeldW-1:0] held;
  logic [HeldW-1:0] shadow_q;
  logic push_known;
  logic issue_known;
  logic drop_known;

  always_comb begin
    held = HeldW'(pf_valid_i) + HeldW'(queue_failed_i);
    for (int slot = 0; slot < YD_QUEUE_DEPTH; slot++) begin
      held = held + HeldW'(queue_occupied_i[slot]);
    end
  end

  // A survivor may reuse the location that its own push drops in that cycle
  assign push_known  = !survivor_valid_i || !queued_q[loc_index(survivor_i.loc)]
      || (invalidate_valid_i && (invalidate_loc_i == survivor_i.loc));
  assign issue_known = !handshake || queued_q[loc_index(unpin_loc_i)];
  assign drop_known  = !invalidate_valid_i || queued_q[loc_index(invalidate_loc_i)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      shadow_q <= '0;
    end else begin
      shadow_q <= shadow_q + HeldW'(survivor_valid_i) - HeldW'(handshake)
          - HeldW'(invalidate_valid_i);
      if (handshake) begin
        queued_q[loc_index(unpin_loc_i)] <= 1'b0;
      end
      if (invalidate_valid_i) begin
        queued_q[loc_index(invalidate_loc_i)] <= 1'b0;
      end
      if (survivor_valid_i) begin
        queued_q[loc_index(survivor_i.loc)] <= 1'b1;
      end
    end
  end

  `YD_ASSERT(queue_count_conserved, held == shadow_q)
  `YD_ASSERT(queue_push_new, push_known)
  `YD_ASSERT(queue_issue_queued, issue_known)
  `YD_ASSERT(queue_drop_queued, drop_known)
  // The sandbox takes every queue drop and failed release in the cycle in
  // which the queue invalidates the entry
  `YD_ASSERT(invalidate_taken_locally, sandbox_invalidate_i == invalidate_valid_i)
  `YD_ASSERT(
      queue_drop_counted,
      invalidate_valid_i ? (evt_queue_drop_i == (Engines'(1) << (queue_failed_i ?
          queue_failed_engine_i : queue_head_engine_i))) : (evt_queue_drop_i == '0))

endmodule

// Attach the checks to the units of the top level
bind yd_pf yd_pf_props u_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .demand_i           (demand),
    .lookup_train_i     (lookup_train),
    .routed_i           (routed),
    .sample_demand_i    (sample_demand),
    .sample_alloc_i     (sample_alloc),
    .tag_valid_i        (alloc_tag_valid),
    .tag_i              (alloc_tag),
    .state_i            (u_alloc_table.state_q),
    .filter_report_i    (filter_report),
    .dead_reset_i       (dead_reset),
    .snap_valid_i       (snap_valid),
    .snap_ready_i       (snap_ready),
    .snap_i             (snap),
    .eval_result_i      (eval_result),
    .survivor_valid_i   (survivor_valid),
    .survivor_i         (survivor),
    .pf_valid_i         (pf_valid_o),
    .pf_ready_i         (pf_ready_i),
    .pf_i               (pf_o),
    .unpin_loc_i        (unpin_loc),
    .invalidate_valid_i (u_pf_queue.invalidate_valid),
    .sandbox_invalidate_i(u_sandbox.invalidate_now),
    .invalidate_loc_i   (invalidate_loc),
    .evt_queue_drop_i   (evt_queue_drop),
    .queue_occupied_i   (u_pf_queue.occupied_q),
    .queue_head_engine_i(u_pf_queue.entry_q[0].engine),
    .queue_failed_i       (u_pf_queue.failed_q),
    .queue_failed_engine_i(u_pf_queue.failed_view_q.engine),
    .sandbox_scrub_i      (u_sandbox.filter_scrub),
    .sandbox_scrub_bank_i (u_sandbox.filter_bank),
    .sandbox_scrub_set_i  (u_sandbox.filter_set)
);
