// Allocation table cover points

// The checks read only some fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module yd_alloc_table_cover
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input yd_cfg_t cfg_i,
    input yd_demand_t demand_i,
    input logic hit_i,
    input yd_state_e [YD_NUM_ENGINES-1:0] lookup_state_i,
    input yd_route_t lookup_route_i,
    input yd_eval_result_t eval_result_i,
    input yd_dead_reset_t dead_reset_i,
    input logic allocate_i,
    input logic eval_apply_i,
    input logic dead_apply_i,
    input yd_state_e [YD_NUM_ENGINES-1:0] eval_old_i,
    input yd_state_e [YD_NUM_ENGINES-1:0] eval_new_i
);

  localparam int unsigned Engines = YD_NUM_ENGINES;
  localparam int unsigned Temporal = int'(YD_ENG_TEMPORAL);

  typedef logic [Engines-1:0] engines_t;

  logic epoch;
  yd_state_e [Engines-1:0] old_state;
  yd_state_e [Engines-1:0] new_state;
  yd_verdict_e [Engines-1:0] verdict;
  engines_t promoted;
  engines_t ui_low_blocked;
  engines_t ui_mid_held;
  engines_t ia_up;
  engines_t ia5_held;
  engines_t ia_down;
  engines_t ia0_to_ui;
  engines_t ia0_to_ib0;
  engines_t ia_none_held;
  engines_t ib_counted;
  engines_t ib0_held;
  engines_t ui_to_ib0;
  engines_t revived;
  engines_t reached_ib0;
  engines_t was_ia;
  engines_t now_ia;
  engines_t qualifies;
  logic temporal_held_by_candidate;
  logic blocked_trains;

  assign epoch = eval_apply_i;
  assign old_state = eval_old_i;
  assign new_state = eval_new_i;
  assign verdict = eval_result_i.verdict;

  // Classify the step each engine takes in an epoch update
  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      was_ia[e] = state_is_ia(old_state[e]);
      now_ia[e] = state_is_ia(new_state[e]);
      qualifies[e] = old_state[e] == YD_ST_UI && verdict[e] == YD_VERDICT_HIGH;
      promoted[e] = epoch && qualifies[e] && new_state[e] == YD_ST_IA0;
      ui_low_blocked[e] = epoch && old_state[e] == YD_ST_UI && verdict[e] == YD_VERDICT_LOW
          && new_state[e] == YD_ST_IB8;
      ui_mid_held[e] = epoch && old_state[e] == YD_ST_UI && verdict[e] == YD_VERDICT_MID
          && new_state[e] == YD_ST_UI;
      ia_up[e] = epoch && was_ia[e] && verdict[e] == YD_VERDICT_HIGH && old_state[e] != YD_ST_IA5
          && state_ia_level(new_state[e]) == state_ia_level(old_state[e]) + 3'd1;
      ia5_held[e] = epoch && old_state[e] == YD_ST_IA5 && verdict[e] == YD_VERDICT_HIGH
          && new_state[e] == YD_ST_IA5;
      ia_down[e] = epoch && was_ia[e] && old_state[e] != YD_ST_IA0 && verdict[e] inside {
          YD_VERDICT_MID, YD_VERDICT_LOW} && state_ia_level(new_state[e]) + 3'd1 == state_ia_level(
          old_state[e]);
      ia0_to_ui[e] = epoch && old_state[e] == YD_ST_IA0 && verdict[e] != YD_VERDICT_HIGH
          && verdict[e] != YD_VERDICT_NONE && new_state[e] == YD_ST_UI;
      ia0_to_ib0[e] = epoch && old_state[e] == YD_ST_IA0 && verdict[e] != YD_VERDICT_HIGH
          && verdict[e] != YD_VERDICT_NONE && new_state[e] == YD_ST_IB0;
      ia_none_held[e] = epoch && was_ia[e] && verdict[e] == YD_VERDICT_NONE && new_state[e] == old_state[e];
      ib_counted[e] = epoch && state_is_ib(old_state[e]) && old_state[e] != YD_ST_IB0
          && state_ib_depth(new_state[e]) + 4'd1 == state_ib_depth(old_state[e]);
      ib0_held[e] = epoch && old_state[e] == YD_ST_IB0 && new_state[e] == YD_ST_IB0;
      ui_to_ib0[e] = epoch && old_state[e] == YD_ST_UI && new_state[e] == YD_ST_IB0;
      revived[e] = epoch && old_state[e] == YD_ST_IB0 && new_state[e] == YD_ST_UI;
      reached_ib0[e] = epoch && old_state[e] == YD_ST_IB1 && new_state[e] == YD_ST_IB0;
    end
    blocked_trains = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      blocked_trains |= state_is_ib(lookup_state_i[e]) && lookup_route_i.eng[e].train;
    end
    temporal_held_by_candidate = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      if (e != Temporal) begin
        temporal_held_by_candidate |= qualifies[e];
      end
    end
    temporal_held_by_candidate &= epoch && qualifies[Temporal] && new_state[Temporal] != YD_ST_IA0;
  end

  // Step 1
  step1_ui_low_to_ib8: cover property (@(posedge clk_i) disable iff (!rst_ni) |ui_low_blocked);
  step1_ui_mid_held: cover property (@(posedge clk_i) disable iff (!rst_ni) |ui_mid_held);

  // Step 2. Temporal held by an IA engine has no cover, because step 6 blocks
  // every UI engine whenever one is IA, so a UI temporal engine never meets an
  // IA engine in an update.
  step2_temporal_held_by_candidate:
  cover property (@(posedge clk_i) disable iff (!rst_ni) temporal_held_by_candidate);

  // Step 3, per engine
  step3_stream_promoted:
  cover property (@(posedge clk_i) disable iff (!rst_ni) promoted[YD_ENG_STREAM]);
  step3_stride_promoted:
  cover property (@(posedge clk_i) disable iff (!rst_ni) promoted[YD_ENG_STRIDE]);
  step3_spatial_promoted:
  cover property (@(posedge clk_i) disable iff (!rst_ni) promoted[YD_ENG_SPATIAL]);
  step3_temporal_promoted_alone:
  cover property (@(posedge clk_i) disable iff (!rst_ni) promoted[YD_ENG_TEMPORAL]);

  // Step 4
  step4_ia_up: cover property (@(posedge clk_i) disable iff (!rst_ni) |ia_up);
  step4_ia5_held: cover property (@(posedge clk_i) disable iff (!rst_ni) |ia5_held);
  step4_ia_down: cover property (@(posedge clk_i) disable iff (!rst_ni) |ia_down);
  step4_ia0_to_ui: cover property (@(posedge clk_i) disable iff (!rst_ni) |ia0_to_ui);
  step4_ia0_to_ib0: cover property (@(posedge clk_i) disable iff (!rst_ni) |ia0_to_ib0);
  step4_none_held: cover property (@(posedge clk_i) disable iff (!rst_ni) |ia_none_held);

  // Step 5
  step5_ib_counts_up: cover property (@(posedge clk_i) disable iff (!rst_ni) |ib_counted);
  step5_ib0_held: cover property (@(posedge clk_i) disable iff (!rst_ni) |ib0_held);

  // Steps 6 and 7
  step6_ui_to_ib0: cover property (@(posedge clk_i) disable iff (!rst_ni) |ui_to_ib0);
  step7_ib0_revived: cover property (@(posedge clk_i) disable iff (!rst_ni) |revived);
  step7_new_ib0_not_revived:
  cover property (@(posedge clk_i) disable iff (!rst_ni) |reached_ib0 && !(|now_ia));

  // Requests that meet in one cycle
  three_causes_one_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      allocate_i && eval_apply_i && dead_apply_i);
  dead_reset_mismatch_beside_epoch: cover property (@(posedge clk_i) disable iff (!rst_ni)
      dead_reset_i.valid && !dead_apply_i && epoch
      && dead_reset_i.entry == eval_result_i.entry);

  // Routing
  bypass_routes_blocked: cover property (@(posedge clk_i) disable iff (!rst_ni)
      demand_i.valid && cfg_i.bypass && hit_i && blocked_trains);
  disabled_engine_not_routed: cover property (@(posedge clk_i) disable iff (!rst_ni)
      demand_i.valid && !(&cfg_i.engine_en) && (|cfg_i.engine_en));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind yd_alloc_table yd_alloc_table_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .demand_i      (demand_i),
    .hit_i         (hit),
    .lookup_state_i(lookup_state),
    .lookup_route_i(lookup_route),
    .eval_result_i (eval_result_i),
    .dead_reset_i  (dead_reset_i),
    .allocate_i    (allocate),
    .eval_apply_i  (eval_apply),
    .dead_apply_i  (dead_apply),
    .eval_old_i    (eval_current),
    .eval_new_i    (eval_next)
);
