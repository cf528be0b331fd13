// Allocation state transition monitor

`include "yd_assert.svh"

module yd_alloc_state_monitor
  import yd_pkg::*;
#(
    parameter int unsigned WordW = YD_ALLOC_WAYS * YD_NUM_ENGINES * $bits(yd_state_e)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests and the decisions the unit takes on them
    input yd_demand_t      demand_i,
    input logic            allocate_i,
    input yd_alloc_idx_t   lookup_entry_i,
    input logic            flush_i,
    input yd_eval_result_t eval_result_i,
    input yd_dead_reset_t  dead_reset_i,
    input logic            dead_apply_i,

    // What the unit stores: the valid bits, the UI bits and the write port of
    // both state copies
    input logic [YD_ALLOC_ENTRIES-1:0] tag_valid_i,
    input logic [YD_ALLOC_ENTRIES-1:0] ui_i,
    input logic                        state_we_i,
    input logic [  YD_ALLOC_SET_W-1:0] state_wr_set_i,
    input logic [           WordW-1:0] state_wr_word_i,

    output yd_state_update_t [YD_UPD_DEAD:YD_UPD_ALLOC] update_o
);

  typedef yd_state_e [YD_NUM_ENGINES-1:0] engine_states_t;
  typedef engine_states_t [YD_ALLOC_WAYS-1:0] set_word_t;

  localparam engine_states_t AllUi = '{default: YD_ST_UI};

  // Mirror every word written to the state copies
  set_word_t mirror_q[YD_ALLOC_SETS];

  always_ff @(posedge clk_i) begin
    if (state_we_i) begin
      mirror_q[state_wr_set_i] <= set_word_t'(state_wr_word_i);
    end
  end

  // Read an entry's states as they stand before this cycle's edge
  function automatic engine_states_t stored(yd_alloc_idx_t entry);
    set_word_t word;
    if (ui_i[entry]) begin
      return AllUi;
    end
    word = mirror_q[entry[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W]];
    return word[entry[YD_ALLOC_WAY_W-1:0]];
  endfunction

  yd_alloc_idx_t  eval_entry;
  set_word_t      written_word;
  engine_states_t written_states;

  assign eval_entry = eval_result_i.entry;
  assign written_word = set_word_t'(state_wr_word_i);
  assign written_states = written_word[eval_entry[YD_ALLOC_WAY_W-1:0]];

  // Rebuild each change in the cycle whose edge applies it
  always_comb begin
    update_o = '0;

    update_o[YD_UPD_ALLOC].valid = allocate_i;
    update_o[YD_UPD_ALLOC].cause = YD_UPD_ALLOC;
    update_o[YD_UPD_ALLOC].entry = lookup_entry_i;
    update_o[YD_UPD_ALLOC].pc_hash = demand_i.pc_hash;
    update_o[YD_UPD_ALLOC].old_state = tag_valid_i[lookup_entry_i] ? stored(lookup_entry_i) : AllUi;
    update_o[YD_UPD_ALLOC].new_state = AllUi;

    update_o[YD_UPD_EPOCH].valid = state_we_i;
    update_o[YD_UPD_EPOCH].cause = YD_UPD_EPOCH;
    update_o[YD_UPD_EPOCH].entry = eval_entry;
    update_o[YD_UPD_EPOCH].pc_hash = eval_result_i.pc_hash;
    update_o[YD_UPD_EPOCH].old_state = stored(eval_entry);
    update_o[YD_UPD_EPOCH].new_state = written_states;

    update_o[YD_UPD_DEAD].valid = dead_apply_i;
    update_o[YD_UPD_DEAD].cause = YD_UPD_DEAD;
    update_o[YD_UPD_DEAD].entry = dead_reset_i.entry;
    update_o[YD_UPD_DEAD].pc_hash = dead_reset_i.pc_hash;
    update_o[YD_UPD_DEAD].old_state = stored(dead_reset_i.entry);
    update_o[YD_UPD_DEAD].new_state = AllUi;
  end

  // Check that each change lands as rebuilt. A state write names the result's
  // own set and leaves the other ways that are not UI as stored, an applied
  // result clears the UI bit, and an allocation or a dead reset sets it.
  logic other_ways_kept;

  always_comb begin
    other_ways_kept = 1'b1;
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      if (YD_ALLOC_WAY_W'(w) != eval_entry[YD_ALLOC_WAY_W-1:0]) begin
        other_ways_kept &= ui_i[{state_wr_set_i, YD_ALLOC_WAY_W'(w)}] ||
            written_word[w] == stored({state_wr_set_i, YD_ALLOC_WAY_W'(w)});
      end
    end
  end

  `YD_ASSERT(write_names_result_set,
             state_we_i |-> eval_result_i.valid
                 && state_wr_set_i == eval_entry[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W])
  `YD_ASSERT(write_keeps_other_ways, state_we_i |-> other_ways_kept)
  `YD_ASSERT(epoch_clears_ui, state_we_i |=> !ui_i[$past(eval_entry)])
  `YD_ASSERT(alloc_sets_ui, allocate_i |=> ui_i[$past(lookup_entry_i)])
  `YD_ASSERT(alloc_sets_valid, allocate_i && !flush_i |=> tag_valid_i[$past(lookup_entry_i)])
  `YD_ASSERT(dead_sets_ui, dead_apply_i |=> ui_i[$past(dead_reset_i.entry)])

endmodule

bind yd_alloc_table yd_alloc_state_monitor u_state_monitor (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .demand_i       (demand_i),
    .allocate_i     (allocate),
    .lookup_entry_i (lookup_entry),
    .flush_i        (flush_i),
    .eval_result_i  (eval_result_i),
    .dead_reset_i   (dead_reset_i),
    .dead_apply_i   (evt_dead_reset_o),
    .tag_valid_i    (tag_valid_o),
    .ui_i           (ui_q),
    .state_we_i     (state_we),
    .state_wr_set_i (state_wr_set),
    .state_wr_word_i(state_wr_word),
    .update_o       ()
);
