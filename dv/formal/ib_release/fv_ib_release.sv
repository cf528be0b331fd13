// Proof of the blocked engine release

module fv_ib_release
  import yd_pkg::*;
(
    input logic                                      clk_i,
    input yd_cfg_t                                   cfg_i,
    // The demand a cycle before the table takes it
    input yd_demand_t                                demand_early_i,
    input yd_degree_t           [YD_NUM_ENGINES-1:0] degree_cap_i,
    input yd_degree_t                                congestion_clamp_i,
    input yd_pc_engine_report_t                      confirm_i,
    input yd_pc_report_t                             filter_report_i,
    input yd_pc_engine_report_t                      issue_report_i
);

  localparam int unsigned Latency = 6;
  localparam int unsigned Releases = YD_MAX_IB_DEPTH + 1;

  typedef yd_state_e [YD_NUM_ENGINES-1:0] engine_states_t;

  logic                                                         rst_ni;
  logic                                                         started_q;
  yd_pc_hash_t                                                  pc_q;
  yd_engine_e                                                   engine_q;

  yd_sample_demand_t                                            sample_demand;
  yd_alloc_idx_t                                                lookup_entry;
  logic                                                         sample_alloc;
  logic              [YD_ALLOC_ENTRIES-1:0]                     tag_valid;
  logic              [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag;
  yd_dead_reset_t                                               dead_reset;
  logic                                                         snap_valid;
  logic                                                         snap_ready;
  yd_epoch_snap_t                                               snap;
  yd_eval_result_t                                              eval_result;
  logic                                                         eval_next_valid;
  yd_alloc_idx_t                                                eval_next_entry;
  yd_demand_t                                                   demand_i;

  logic              [  YD_ALLOC_SET_W-1:0]                     pc_set;
  logic                                                         present;
  yd_alloc_idx_t                                                entry;
  engine_states_t                                               states;
  logic                                                         any_ia;
  logic                                                         blocked;
  logic                                                         handoff;
  logic              [           Latency:0]                     handoff_q;
  logic              [                 3:0]                     evaluated_q;
  logic                                                         tags_unique;
  logic                                                         stages_match;
  logic                                                         states_legal;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Choose the PC and the engine once, as free constants
  always_ff @(posedge clk_i) begin
    pc_q     <= pc_q;
    engine_q <= engine_q;
  end

  // The table reads the states of a demand a cycle ahead
  always_ff @(posedge clk_i) begin
    demand_i <= demand_early_i;
  end

  // Entries whose states failed parity, cleared in the sample table
  logic [YD_ALLOC_ENTRIES-1:0] state_lost;

  // The demand's PC is free here, so the read-ahead takes the zero-extended
  // hash as its PC, whose fold is that hash
  yd_alloc_table u_alloc_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .next_valid_i      (demand_early_i.valid),
      .next_pc_i         (yd_pc_t'(demand_early_i.pc_hash)),
      .demand_i          (demand_i),
      .degree_cap_i      (degree_cap_i),
      .congestion_clamp_i(congestion_clamp_i),
      .eval_next_valid_i (eval_next_valid),
      .eval_next_entry_i (eval_next_entry),
      .eval_result_i     (eval_result),
      .dead_reset_i      (dead_reset),
      .flush_i           (1'b0),
      .lookup_entry_o    (lookup_entry),
      .lookup_train_o    (),
      .routed_o          (),
      .sample_demand_o   (sample_demand),
      .sample_alloc_o    (sample_alloc),
      .tag_valid_o       (tag_valid),
      .tag_o             (tag),
      .evt_alloc_miss_o  (),
      .evt_dead_reset_o  (),
      .state_lost_o      (state_lost),
      .par_inject_i      (1'b0),
      .par_inject_taken_o(),
      .par_error_o       ()
  );

  yd_sample_table u_sample_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .demand_i             (sample_demand),
      .alloc_i              (sample_alloc),
      .confirm_i            (confirm_i),
      .filter_report_i      (filter_report_i),
      .issue_report_i       (issue_report_i),
      .flush_i              (1'b0),
      .lookup_valid_i       (demand_i.valid),
      .lookup_entry_i       (lookup_entry),
      .tag_valid_i          (tag_valid),
      .tag_i                (tag),
      .snap_ready_i         (snap_ready),
      .snap_valid_o         (snap_valid),
      .snap_o               (snap),
      .dead_reset_o         (dead_reset),
      .evt_epoch_close_o    (),
      .evt_epoch_postponed_o(),
      .evt_dead_reset_o     (),
      .state_lost_i         (state_lost),
      .par_inject_i         ('0),
      .par_inject_taken_o   (),
      .par_error_o          ()
  );

  yd_epoch_eval u_epoch_eval (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .snap_valid_i(snap_valid),
      .snap_i      (snap),
      .kill_i      (dead_reset),
      .snap_ready_o(snap_ready),
      .result_next_valid_o(eval_next_valid),
      .result_next_entry_o(eval_next_entry),
      .result_o    (eval_result)
  );

  // Locate the PC in the table and read its states
  assign pc_set = pc_q[YD_ALLOC_SET_W-1:0];

  always_comb begin
    present = 1'b0;
    entry   = {pc_set, YD_ALLOC_WAY_W'(0)};
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      if (tag_valid[{pc_set, YD_ALLOC_WAY_W'(w)}]
          && (tag[{pc_set, YD_ALLOC_WAY_W'(w)}] == pc_q[YD_PC_HASH_W-1:YD_ALLOC_SET_W])) begin
        present = 1'b1;
        entry   = {pc_set, YD_ALLOC_WAY_W'(w)};
      end
    end
  end

  assign states = u_alloc_table.state_q[entry];

  always_comb begin
    any_ia = 1'b0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (states[e][4:3] == 2'b01) begin
        any_ia = 1'b1;
      end
    end
  end

  // The engine is blocked on a PC with no IA engine. A dead reset of the entry
  // ends the run, because it sets every state UI.
  assign blocked = present && states[engine_q][4] && !any_ia
      && !(dead_reset.valid && (dead_reset.entry == entry));

  // Check that every state of the entry has a defined encoding
  always_comb begin
    states_legal = 1'b1;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (!((states[e] == YD_ST_UI) || ((states[e][4:3] == 2'b01) && (states[e][2:0] <= 3'd5))
            || (states[e][4] && (states[e][3:0] <= 4'd8)))) begin
        states_legal = 1'b0;
      end
    end
  end

  // Count the PC's snapshots handed to the evaluator while blocked, and those
  // whose result has had time to apply
  assign handoff = blocked && snap_valid && snap_ready && (snap.entry == entry)
      && (snap.pc_hash == pc_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !blocked) begin
      handoff_q   <= '0;
      evaluated_q <= '0;
    end else begin
      handoff_q <= {handoff_q[Latency-1:0], handoff};
      if (handoff_q[Latency-1] && (evaluated_q != 4'hf)) begin
        evaluated_q <= evaluated_q + 4'd1;
      end
    end
  end

  // Check that no set holds a valid tag twice
  always_comb begin
    tags_unique = 1'b1;
    for (int s = 0; s < YD_ALLOC_SETS; s++) begin
      for (int a = 0; a < YD_ALLOC_WAYS; a++) begin
        for (int b = a + 1; b < YD_ALLOC_WAYS; b++) begin
          if (tag_valid[s*YD_ALLOC_WAYS+a] && tag_valid[s*YD_ALLOC_WAYS+b]
              && (tag[s*YD_ALLOC_WAYS+a] == tag[s*YD_ALLOC_WAYS+b])) begin
            tags_unique = 1'b0;
          end
        end
      end
    end
  end

  // Place each snapshot in flight at its evaluator stage. A snapshot handed
  // over a cycles ago issues engine a-1 for a = 1 to 4, compares engine a-2 for
  // a = 2 to 5, and is on the result port at a = 6.
  always_comb begin
    stages_match = 1'b1;
    for (int a = 1; a <= Latency; a++) begin
      if (handoff_q[a-1]) begin
        if ((a <= 4) && (!u_epoch_eval.busy_q || (u_epoch_eval.engine_q != 2'(a - 1))
                         || (u_epoch_eval.snap_q.entry != entry)
                         || (u_epoch_eval.snap_q.pc_hash != pc_q))) begin
          stages_match = 1'b0;
        end
        if ((a >= 2) && (a <= 5) && (!u_epoch_eval.product_valid_q
                                     || (u_epoch_eval.product_q.engine != 2'(a - 2))
                                     || (u_epoch_eval.product_q.entry != entry)
                                     || (u_epoch_eval.product_q.pc_hash != pc_q))) begin
          stages_match = 1'b0;
        end
        if ((a == Latency) && (!eval_result.valid || (eval_result.entry != entry)
                               || (eval_result.pc_hash != pc_q))) begin
          stages_match = 1'b0;
        end
      end
    end
  end

  // Check that nine evaluated snapshots never leave the engine blocked
  released_in_nine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(blocked && (evaluated_q >= 4'(Releases))));

  // Helpers for the induction: each evaluation lowers the IB depth by one
  depth_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !blocked || (5'(states[engine_q][3:0]) + 5'(evaluated_q) <= 5'(YD_MAX_IB_DEPTH)));
  stages_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !blocked || stages_match);
  alloc_tags_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_unique);
  entry_states_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !present || states_legal);

  // The two state copies agree on every live entry, and both reads return the
  // states the table holds
  // The table's registered read-ahead holds the demand of this cycle, and the
  // record register in front of the table is reset, so no demand comes from
  // the reset cycle
  always_comb begin
    if (!rst_ni) begin
      assume (!demand_early_i.valid);
    end
  end

  // Every set's ages stay a permutation of its ways, so a set has one oldest
  // way, which is the only one whose tag gate opens
  alloc_ages_permuted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &u_alloc_table.ages_permuted);

  read_ahead_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_alloc_table.next_valid_q == demand_i.valid)
    && (!demand_i.valid || (u_alloc_table.next_set_q == demand_i.pc_hash[YD_ALLOC_SET_W-1:0]))
    && (!eval_result.valid || u_alloc_table.eval_next_valid_q));

  state_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_alloc_table.copies_agree);
  lookup_reads_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !demand_i.valid || u_alloc_table.lookup_matches_view);
  update_reads_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !eval_result.valid || u_alloc_table.update_matches_view);

  // Reach three evaluations of a blocked engine, each lowering its depth
  cover_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    blocked && (evaluated_q == 4'd3) && (states[engine_q] == YD_ST_IB5));

  // The injection is tied off, so the words the tables hold as written in
  // the PC's set pass parity and no parity outcome acts on the PC. Outcomes
  // in other sets do not reach the property.
  held_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &u_alloc_table.entry_parity_ok[pc_set*YD_ALLOC_WAYS+:YD_ALLOC_WAYS]
    && &u_sample_table.u_epoch.state_parity_ok[pc_set*YD_ALLOC_WAYS+:YD_ALLOC_WAYS]);

endmodule
