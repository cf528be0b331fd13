// Proof that blocked engines never train

module fv_alloc_route
  import yd_pkg::*;
(
    input logic                                 clk_i,
    input yd_cfg_t                              cfg_i,
    // The demand and the result a cycle before the table takes them
    input yd_demand_t                           demand_early_i,
    input yd_degree_t      [YD_NUM_ENGINES-1:0] degree_cap_i,
    input yd_degree_t                           congestion_clamp_i,
    input yd_eval_result_t                      eval_early_i,
    input yd_dead_reset_t                       dead_reset_i
);

  logic                                                  rst_ni;
  logic                                                  started_q;
  logic       [                     YD_NUM_ENGINES-1:0] lookup_train;
  yd_routed_t                                            routed;
  logic       [YD_ALLOC_ENTRIES-1:0]                     tag_valid;
  logic       [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag;

  logic       [  YD_ALLOC_SET_W-1:0]                     lookup_set;
  logic       [   YD_ALLOC_WAYS-1:0]                     way_hit;
  logic       [  YD_NUM_ENGINES-1:0]                     blocked;
  logic       [  YD_NUM_ENGINES-1:0]                     blocked_q;
  logic                                                  tags_unique;
  yd_demand_t                                            demand_i;
  yd_eval_result_t                                       eval_result_i;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // The table reads the states of a demand and of a result a cycle ahead
  always_ff @(posedge clk_i) begin
    demand_i      <= demand_early_i;
    eval_result_i <= eval_early_i;
  end

  // The demand's PC is free here, so the read-ahead takes the zero-extended
  // hash as its PC, whose fold is that hash
  yd_alloc_table u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .next_valid_i      (demand_early_i.valid),
      .next_pc_i         (yd_pc_t'(demand_early_i.pc_hash)),
      .demand_i          (demand_i),
      .degree_cap_i      (degree_cap_i),
      .congestion_clamp_i(congestion_clamp_i),
      .eval_next_valid_i (eval_early_i.valid),
      .eval_next_entry_i (eval_early_i.entry),
      .eval_result_i     (eval_result_i),
      .dead_reset_i      (dead_reset_i),
      .flush_i           (1'b0),
      .lookup_entry_o    (),
      .lookup_train_o    (lookup_train),
      .routed_o          (routed),
      .sample_demand_o   (),
      .sample_alloc_o    (),
      .tag_valid_o       (tag_valid),
      .tag_o             (tag),
      .evt_alloc_miss_o  (),
      .evt_dead_reset_o  (),
      .state_lost_o      (),
      .par_inject_i      (1'b0),
      .par_inject_taken_o(),
      .par_error_o       ()
  );

  // Find the demand's way from the published tags
  assign lookup_set = demand_i.pc_hash[YD_ALLOC_SET_W-1:0];

  always_comb begin
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      way_hit[w] = tag_valid[{lookup_set, YD_ALLOC_WAY_W'(w)}]
          && (tag[{lookup_set, YD_ALLOC_WAY_W'(w)}] == demand_i.pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W]);
    end
  end

  // Mark each engine whose state is IB in the entry the demand hits
  always_comb begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      blocked[e] = 1'b0;
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        if (way_hit[w] && u_dut.state_q[{lookup_set, YD_ALLOC_WAY_W'(w)}][e][4]) begin
          blocked[e] = demand_i.valid && !cfg_i.bypass;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    blocked_q <= rst_ni ? blocked : '0;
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

  // Check the routing at lookup and as the engines see it
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_engine
    blocked_lookup_no_train :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(blocked[e] && lookup_train[e]));
    blocked_routed_no_train :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(routed.demand.valid && blocked_q[e] && routed.route.eng[e].train));
  end

  alloc_tags_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_unique);

  // The two state copies agree on every live entry, and the lookup reads the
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) &u_dut.ages_permuted);

  read_ahead_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_dut.next_valid_q == demand_i.valid)
    && (!demand_i.valid || (u_dut.next_set_q == demand_i.pc_hash[YD_ALLOC_SET_W-1:0]))
    && (!eval_result_i.valid || u_dut.eval_next_valid_q));

  state_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.copies_agree);
  update_reads_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !eval_result_i.valid || u_dut.update_matches_view);
  lookup_reads_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !demand_i.valid || u_dut.lookup_matches_view);

  // The injection is tied off, so every word the table holds as written
  // passes parity and no parity outcome acts
  alloc_held_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &u_dut.entry_parity_ok);

  // Reach a demand of a PC with a blocked engine
  cover_blocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |blocked);

endmodule
