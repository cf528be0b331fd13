// Proof of the dead reset

module fv_dead_reset
  import yd_pkg::*;
(
    input logic                                      clk_i,
    input yd_cfg_t                                   cfg_i,
    // The demand and the result a cycle before the table takes them
    input yd_demand_t                                demand_early_i,
    input yd_degree_t           [YD_NUM_ENGINES-1:0] degree_cap_i,
    input yd_degree_t                                congestion_clamp_i,
    input yd_eval_result_t                           eval_early_i,
    input yd_pc_engine_report_t                      confirm_i,
    input yd_pc_report_t                             filter_report_i,
    input yd_pc_engine_report_t                      issue_report_i,
    input logic                                      snap_ready_i
);

  typedef yd_state_e [YD_NUM_ENGINES-1:0] engine_states_t;

  logic                                                         rst_ni;
  logic                                                         started_q;
  yd_cfg_t                                                      cfg;
  logic              [       YD_DEAD_W-1:0]                     threshold_q;
  yd_pc_hash_t                                                  pc_q;

  yd_sample_demand_t                                            sample_demand;
  yd_alloc_idx_t                                                lookup_entry;
  logic                                                         sample_alloc;
  logic              [YD_ALLOC_ENTRIES-1:0]                     tag_valid;
  logic              [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag;
  yd_dead_reset_t                                               dead_reset;

  logic              [  YD_ALLOC_SET_W-1:0]                     pc_set;
  logic              [   YD_ALLOC_WAYS-1:0]                     way_hit;
  logic                                                         present;
  yd_alloc_idx_t                                                entry;
  engine_states_t                                               states;
  logic                                                         has_ia;
  logic                                                         lookup;
  logic                                                         sample_q;
  logic                                                         sample_has_ia_q;
  logic                                                         sample_alloc_q;
  logic              [       YD_DEAD_W-1:0]                     count_q;
  logic                                                         expect_ui_q;
  yd_alloc_idx_t                                                expect_entry_q;
  logic                                                         tags_unique;
  logic                                                         counters_follow;
  logic              [       YD_DEAD_W-1:0]                     dead_count;
  logic                                                         sample_follows;
  yd_demand_t                                                   demand_i;
  yd_eval_result_t                                              eval_result_i;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Choose the PC and the dead threshold once, as free constants
  always_ff @(posedge clk_i) begin
    pc_q        <= pc_q;
    threshold_q <= threshold_q;
  end

  always_comb begin
    cfg                = cfg_i;
    cfg.dead_threshold = threshold_q;
  end

  // Assume a nonzero threshold, as the register block stores, and no filter report for the PC
  always_comb begin
    if (rst_ni) begin
      assume (threshold_q != '0);
      assume (!(filter_report_i.valid && (filter_report_i.pc_hash == pc_q)));
    end
  end

  // The table reads the states of a demand and of a result a cycle ahead
  always_ff @(posedge clk_i) begin
    demand_i      <= demand_early_i;
    eval_result_i <= eval_early_i;
  end

  // Entries whose states failed parity, cleared in the sample table
  logic [YD_ALLOC_ENTRIES-1:0] state_lost;

  // The demand's PC is free here, so the read-ahead takes the zero-extended
  // hash as its PC, whose fold is that hash
  yd_alloc_table u_alloc_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .next_valid_i      (demand_early_i.valid),
      .next_pc_i         (yd_pc_t'(demand_early_i.pc_hash)),
      .demand_i          (demand_i),
      .degree_cap_i      (degree_cap_i),
      .congestion_clamp_i(congestion_clamp_i),
      .eval_next_valid_i (eval_early_i.valid),
      .eval_next_entry_i (eval_early_i.entry),
      .eval_result_i     (eval_result_i),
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
      .cfg_i                (cfg),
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
      .snap_ready_i         (snap_ready_i),
      .snap_valid_o         (),
      .snap_o               (),
      .dead_reset_o         (dead_reset),
      .evt_epoch_close_o    (),
      .evt_epoch_postponed_o(),
      .evt_dead_reset_o     (),
      .state_lost_i         (state_lost),
      .par_inject_i         ('0),
      .par_inject_taken_o   (),
      .par_error_o          ()
  );

  // Locate the PC in the table and read its states
  assign pc_set = pc_q[YD_ALLOC_SET_W-1:0];

  always_comb begin
    present = 1'b0;
    entry   = {pc_set, YD_ALLOC_WAY_W'(0)};
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      way_hit[w] = tag_valid[{pc_set, YD_ALLOC_WAY_W'(w)}]
          && (tag[{pc_set, YD_ALLOC_WAY_W'(w)}] == pc_q[YD_PC_HASH_W-1:YD_ALLOC_SET_W]);
      if (way_hit[w]) begin
        present = 1'b1;
        entry   = {pc_set, YD_ALLOC_WAY_W'(w)};
      end
    end
  end

  assign states = u_alloc_table.state_q[entry];

  always_comb begin
    has_ia = 1'b0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (states[e][4:3] == 2'b01) begin
        has_ia = present;
      end
    end
  end

  // Follow each demand of the PC from its lookup to the sample table
  assign lookup = demand_i.valid && (demand_i.pc_hash == pc_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_q <= 1'b0;
    end else begin
      sample_q <= lookup;
    end
    sample_has_ia_q <= has_ia;
    sample_alloc_q  <= !present;
  end

  // Count the demands that saw an IA engine since the PC was allocated or reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q     <= '0;
      expect_ui_q <= 1'b0;
    end else begin
      expect_ui_q <= 1'b0;
      if (sample_q) begin
        if (sample_alloc_q) begin
          count_q <= '0;
        end else if (sample_has_ia_q) begin
          if (count_q + 1'b1 >= threshold_q) begin
            count_q     <= '0;
            expect_ui_q <= 1'b1;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
      end
    end
    expect_entry_q <= entry;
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

  // Read the entry's dead counter as the sample table sees it: zero while its
  // clear is pending, else last cycle's write, else the register file word
  always_comb begin
    if (u_sample_table.u_epoch.state_clear_q[entry]) begin
      dead_count = '0;
    end else if (u_sample_table.u_epoch.state_forward_valid_q
                 && (u_sample_table.u_epoch.state_forward_entry_q == entry)) begin
      dead_count = u_sample_table.u_epoch.state_forward_q.dead_count;
    end else begin
      dead_count = u_sample_table.u_epoch.u_demand_state.mem_q[entry][YD_DEAD_W-1:0];
    end
  end

  // Relate the count to the sample table, except while the entry still holds
  // the previous PC's counters
  assign counters_follow = !present || (sample_q && sample_alloc_q)
      || ((dead_count == count_q) && !u_sample_table.u_epoch.filter_flag_q[entry]
          && (count_q < threshold_q));

  assign sample_follows = ((sample_demand.valid && (sample_demand.pc_hash == pc_q)) == sample_q)
      && (!sample_q || (present && (sample_demand.entry == entry)
                        && (sample_demand.has_ia == sample_has_ia_q)
                        && (sample_alloc == sample_alloc_q)));

  // Check that the demand reaching the threshold leaves the entry all UI
  returns_to_ui :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !expect_ui_q || (u_alloc_table.state_q[expect_entry_q] == {YD_NUM_ENGINES{YD_ST_UI}}));

  // Helpers for the induction
  alloc_tags_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_unique);
  dead_count_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counters_follow);
  sample_demand_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_follows);

  // The two state copies agree on every live entry, and both reads return the
  // states the table holds
  // The table's registered read-ahead holds the demand of this cycle, and the
  // record register in front of the table is reset, so no demand comes from
  // the reset cycle. Nor does an evaluation result.
  always_comb begin
    if (!rst_ni) begin
      assume (!demand_early_i.valid);
      assume (!eval_early_i.valid);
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
    && (!eval_result_i.valid || u_alloc_table.eval_next_valid_q));

  state_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_alloc_table.copies_agree);
  lookup_reads_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !demand_i.valid || u_alloc_table.lookup_matches_view);
  update_reads_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_alloc_table.eval_result_i.valid || u_alloc_table.update_matches_view);

  // Reach a dead reset of the PC from an IA state
  cover_return :
  cover property (@(posedge clk_i) disable iff (!rst_ni) expect_ui_q && (threshold_q == 8'd4));

  // The injection is tied off, so the words the tables hold as written in
  // the PC's set pass parity and no parity outcome acts on the PC. Outcomes
  // in other sets do not reach the property.
  held_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &u_alloc_table.entry_parity_ok[pc_set*YD_ALLOC_WAYS+:YD_ALLOC_WAYS]
    && &u_sample_table.u_epoch.state_parity_ok[pc_set*YD_ALLOC_WAYS+:YD_ALLOC_WAYS]);

endmodule
