// Allocation table

`include "yd_assert.svh"

module yd_alloc_table
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset for their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Scan mode opens the clock gates. It reads low where it is not connected.
    input logic test_en_i = 1'b0,

    // Only the enables, bypass and conservative degree are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_cfg_t                              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Valid and PC of next cycle's demand, from the observation port in cycle n
    input logic                                 next_valid_i,
    input yd_pc_t                               next_pc_i,
    input yd_demand_t                           demand_i,
    input yd_degree_t      [YD_NUM_ENGINES-1:0] degree_cap_i,
    input yd_degree_t                           congestion_clamp_i,
    // Entry of next cycle's evaluation result, from the evaluator's last stage
    input logic                                 eval_next_valid_i,
    input yd_alloc_idx_t                        eval_next_entry_i,
    input yd_eval_result_t                      eval_result_i,
    input yd_dead_reset_t                       dead_reset_i,
    input logic                                 flush_i,

    output logic              [      YD_NUM_ENGINES-1:0]                     lookup_train_o,
    output yd_alloc_idx_t                                                    lookup_entry_o,
    output yd_routed_t                                                       routed_o,
    output yd_sample_demand_t                                                sample_demand_o,
    output logic                                                             sample_alloc_o,
    output logic              [    YD_ALLOC_ENTRIES-1:0]                     tag_valid_o,
    output logic              [    YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag_o,
    output logic                                                             evt_alloc_miss_o,
    output logic                                                             evt_dead_reset_o,

    // Entries whose states failed parity on the update read. Each is reset to
    // all UI here, and the sample table clears it as after an allocation.
    output logic              [    YD_ALLOC_ENTRIES-1:0]                     state_lost_o,

    // Parity of the state words
    input  logic                                                             par_inject_i,
    output logic                                                             par_inject_taken_o,
    output yd_par_error_t                                                    par_error_o
);

  localparam int unsigned AgeW = 2;
  localparam int unsigned RouteLevels = YD_MAX_IA_LEVEL + 2;
  localparam int unsigned SumW = YD_DEGREE_W + 1;

  typedef yd_state_e [YD_NUM_ENGINES-1:0] engine_states_t;
  typedef yd_verdict_e [YD_NUM_ENGINES-1:0] engine_verdicts_t;
  typedef logic [YD_ALLOC_WAYS-1:0][AgeW-1:0] set_ages_t;

  // Apply one epoch's verdicts to the four states of an entry
  function automatic engine_states_t next_states(engine_states_t current,
                                                 engine_verdicts_t verdict);
    logic           [YD_NUM_ENGINES-1:0] promote;
    logic           [YD_NUM_ENGINES-1:0] was_ia;
    logic           [YD_NUM_ENGINES-1:0] was_ib0;
    logic           [YD_NUM_ENGINES-1:0] now_ia;
    logic                                other_qualifies;
    logic           [               2:0] level;
    logic           [               3:0] depth;
    engine_states_t                      next;

    // Find promotion candidates among UI engines
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      was_ia[e]  = state_is_ia(current[e]);
      was_ib0[e] = (current[e] == YD_ST_IB0);
      promote[e] = (current[e] == YD_ST_UI) && (verdict[e] == YD_VERDICT_HIGH);
    end

    // Hold temporal back when another engine qualifies or is aggressive
    other_qualifies = 1'b0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (e != int'(YD_ENG_TEMPORAL)) begin
        other_qualifies |= promote[e] || was_ia[e];
      end
    end
    if (other_qualifies) begin
      promote[YD_ENG_TEMPORAL] = 1'b0;
    end

    // Move each engine on its own verdict
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      level   = state_ia_level(current[e]);
      depth   = state_ib_depth(current[e]);
      next[e] = current[e];
      if (state_is_ib(current[e])) begin
        if (depth != 4'd0) begin
          next[e] = yd_state_e'({1'b1, depth - 4'd1});
        end
      end else if (was_ia[e]) begin
        unique case (verdict[e])
          YD_VERDICT_HIGH: begin
            if (level < 3'(YD_MAX_IA_LEVEL)) begin
              next[e] = yd_state_e'({2'b01, level + 3'd1});
            end
          end
          YD_VERDICT_MID, YD_VERDICT_LOW: begin
            next[e] = (level == 3'd0) ? YD_ST_UI : yd_state_e'({2'b01, level - 3'd1});
          end
          default: ;
        endcase
      end else if (promote[e]) begin
        next[e] = YD_ST_IA0;
      end else if (verdict[e] == YD_VERDICT_LOW) begin
        next[e] = YD_ST_IB8;
      end
    end

    // Block engines left UI, or revive IB 0 when nothing is aggressive
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      now_ia[e] = state_is_ia(next[e]);
    end
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (|now_ia) begin
        if (next[e] == YD_ST_UI) begin
          next[e] = YD_ST_IB0;
        end
      end else if (was_ib0[e]) begin
        next[e] = YD_ST_UI;
      end
    end
    return next;
  endfunction

  function automatic logic state_is_legal(yd_state_e state);
    return (state == YD_ST_UI) ||
        (state_is_ia(state) && (state_ia_level(state) <= 3'(YD_MAX_IA_LEVEL))) ||
        (state_is_ib(state) && (state_ib_depth(state) <= 4'(YD_MAX_IB_DEPTH)));
  endfunction

  localparam int unsigned StatesW = $bits(engine_states_t);
  localparam int unsigned WordW = YD_ALLOC_WAYS * StatesW;

  typedef engine_states_t [YD_ALLOC_WAYS-1:0] set_word_t;
  typedef logic [YD_ALLOC_SET_W-1:0] set_idx_t;
  typedef logic [YD_ALLOC_WAY_W-1:0] way_idx_t;

  // The proofs run on one clock, so they read each clock gate as an enable of
  // the flops behind it. The simulation and synthesis builds gate the clock.
`ifdef YD_ONE_CLOCK
  localparam bit GateByEnable = 1'b1;
`else
  localparam bit GateByEnable = 1'b0;
`endif

  // Tags, valid bits and ages stay in flops. The engine states of a set sit in
  // one register file word, in two copies written together: the lookup copy is
  // read by the set of next cycle's demand, the update copy by the set of next
  // cycle's evaluation result. A set ui bit makes an entry read as all UI, so
  // an allocation and a dead reset write no word.
  logic              [YD_ALLOC_ENTRIES-1:0]                     valid_q;
  logic              [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag_q;
  set_ages_t         [   YD_ALLOC_SETS-1:0]                     age_q;
  logic              [YD_ALLOC_ENTRIES-1:0]                     ui_q;
  logic              [YD_ALLOC_ENTRIES-1:0]                     ui_d;

  // State words and the forward of last cycle's write
  logic                                                         state_we;
  set_idx_t                                                     state_wr_set;
  set_word_t                                                    state_wr_word;
  logic              [           WordW-1:0]                     lookup_rd_word;
  logic              [           WordW-1:0]                     update_rd_word;
  logic              [   YD_ALLOC_WAYS-1:0]                     lookup_rd_error;
  logic              [   YD_ALLOC_WAYS-1:0]                     update_rd_error;
  logic              [   YD_ALLOC_WAYS-1:0]                     state_inject;
  logic                                                         lookup_forwarded;
  logic                                                         update_forwarded;
  set_word_t                                                    lookup_word;
  set_word_t                                                    update_word;
  logic                                                         fwd_valid_q;
  set_idx_t                                                     fwd_set_q;
  set_word_t                                                    fwd_word_q;

  // Set of the record on the observation port, and its valid and set
  // registered for the gate enables. The tag bits of the fold are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  yd_pc_hash_t                                                  next_hash;
  /* verilator lint_on UNUSEDSIGNAL */
  set_idx_t                                                     next_set;
  logic                                                         next_valid_q;
  set_idx_t                                                     next_set_q;
  logic              [   YD_ALLOC_SETS-1:0]                     record_set;
  logic                                                         eval_next_valid_q;

  // Clock gates and their enables
  logic              [YD_ALLOC_ENTRIES-1:0]                     tag_en;
  logic              [YD_ALLOC_ENTRIES-1:0]                     tag_clk;
  logic              [   YD_ALLOC_SETS-1:0]                     age_en;
  logic              [   YD_ALLOC_SETS-1:0]                     age_clk;
  logic              [   YD_ALLOC_SETS-1:0]                     valid_en;
  logic              [   YD_ALLOC_SETS-1:0]                     valid_clk;
  logic              [   YD_ALLOC_SETS-1:0][ YD_ALLOC_WAYS-1:0] set_victim;
  logic                                                         fwd_clk;
  logic                                                         gate_open;
  logic                                                         routed_clk;

  // Lookup
  set_idx_t                                                     lookup_set;
  logic              [  YD_ALLOC_TAG_W-1:0]                     lookup_tag;
  logic              [   YD_ALLOC_WAYS-1:0]                     way_valid;
  logic              [   YD_ALLOC_WAYS-1:0]                     way_hit;
  logic              [   YD_ALLOC_WAYS-1:0]                     way_ui;
  logic              [   YD_ALLOC_WAYS-1:0][  YD_ALLOC_TAG_W-1:0] way_tag;
  engine_states_t    [   YD_ALLOC_WAYS-1:0]                     way_state;
  set_ages_t                                                    set_ages;
  set_ages_t                                                    set_ages_next;
  logic                                                         hit;
  way_idx_t                                                     hit_way;
  way_idx_t                                                     free_way;
  way_idx_t                                                     lru_way;
  way_idx_t                                                     victim_way;
  way_idx_t                                                     lookup_way;
  logic              [   YD_ALLOC_WAYS-1:0]                     install;
  logic              [  YD_ALLOC_TAG_W-1:0]                     tag_load;
  yd_alloc_idx_t                                                lookup_entry;
  engine_states_t                                               lookup_state;
  logic                                                         lookup_has_ia;
  logic                                                         hit_lost;
  logic                                                         allocate;

  // Routing
  logic              [            SumW-1:0]                     degree_limit;
  yd_degree_t        [  YD_NUM_ENGINES-1:0][   RouteLevels-1:0] degree_table;
  yd_route_t                                                    lookup_route;

  // Updates
  set_idx_t                                                     eval_set;
  way_idx_t                                                     eval_way;
  engine_states_t                                               eval_current;
  engine_states_t                                               eval_next;
  logic                                                         eval_match;
  logic                                                         dead_match;
  logic              [   YD_ALLOC_WAYS-1:0]                     update_lost;
  logic                                                         eval_lost;
  logic                                                         eval_apply;
  logic                                                         dead_apply;

  // Registered outputs. The valid bits inside the payload copies are unused
  // because the reset valid registers carry them.
  logic                                                         routed_valid_q;
  logic                                                         sample_alloc_q;
  /* verilator lint_off UNUSEDSIGNAL */
  yd_routed_t                                                   routed_q;
  yd_sample_demand_t                                            sample_demand_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold the PC of the record on the observation port into its set
  assign next_hash = pc_fold(next_pc_i);
  assign next_set  = next_hash[YD_ALLOC_SET_W-1:0];

  // Read both state copies a cycle ahead of their use. Each way's states
  // carry their own parity bit.
  yd_ram_1r1w #(
      .DEPTH      (YD_ALLOC_SETS),
      .WIDTH      (WordW),
      .PARITY     (1'b1),
      .ENTRY_WIDTH(StatesW)
  ) u_state_lookup (
      .clk_i      (clk_i),
      .rd_en_i    (next_valid_i),
      .rd_addr_i  (next_set),
      .rd_data_o  (lookup_rd_word),
      .rd_error_o (lookup_rd_error),
      .wr_en_i    (state_we),
      .wr_addr_i  (state_wr_set),
      .wr_data_i  (state_wr_word),
      .wr_inject_i(state_inject)
  );

  yd_ram_1r1w #(
      .DEPTH      (YD_ALLOC_SETS),
      .WIDTH      (WordW),
      .PARITY     (1'b1),
      .ENTRY_WIDTH(StatesW)
  ) u_state_update (
      .clk_i      (clk_i),
      .rd_en_i    (eval_next_valid_i),
      .rd_addr_i  (eval_next_entry_i[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W]),
      .rd_data_o  (update_rd_word),
      .rd_error_o (update_rd_error),
      .wr_en_i    (state_we),
      .wr_addr_i  (state_wr_set),
      .wr_data_i  (state_wr_word),
      .wr_inject_i(state_inject)
  );

  // A read of the set written in the same cycle returns no defined word, so
  // the whole written word is forwarded from the write port instead
  assign lookup_forwarded = fwd_valid_q && (fwd_set_q == lookup_set);
  assign update_forwarded = fwd_valid_q && (fwd_set_q == eval_set);

  always_comb begin
    lookup_word = set_word_t'(lookup_rd_word);
    if (lookup_forwarded) begin
      lookup_word = fwd_word_q;
    end
    update_word = set_word_t'(update_rd_word);
    if (update_forwarded) begin
      update_word = fwd_word_q;
    end
  end

  // Register the record valid and set for the gate enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      eval_next_valid_q <= 1'b0;
    end else begin
      next_valid_q <= next_valid_i;
      eval_next_valid_q <= eval_next_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    next_set_q <= next_set;
  end

  always_comb begin
    for (int s = 0; s < YD_ALLOC_SETS; s++) begin
      record_set[s] = next_valid_q && (next_set_q == set_idx_t'(s));
    end
  end

  // Read the four ways of the demand's set
  assign lookup_set = demand_i.pc_hash[YD_ALLOC_SET_W-1:0];
  assign lookup_tag = demand_i.pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W];
  // Select the set's flops with a one-hot AND-OR, which maps to fewer cells
  // than a multiplexer tree on these libraries
  always_comb begin
    set_ages  = '0;
    way_valid = '0;
    way_ui    = '0;
    way_tag   = '0;
    for (int s = 0; s < YD_ALLOC_SETS; s++) begin
      logic selected;
      selected = lookup_set == set_idx_t'(s);
      set_ages |= {$bits(set_ages_t){selected}} & age_q[s];
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        way_valid[w] |= selected && valid_q[s*YD_ALLOC_WAYS+w];
        way_ui[w]    |= selected && ui_q[s*YD_ALLOC_WAYS+w];
        way_tag[w]   |= {YD_ALLOC_TAG_W{selected}} & tag_q[s*YD_ALLOC_WAYS+w];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      way_state[w] = way_ui[w] ? '{default: YD_ST_UI} : lookup_word[w];
      way_hit[w]   = way_valid[w] && (way_tag[w] == lookup_tag);
    end
  end

  // Pick the hit way, else the lowest invalid way, else the least recent way
  always_comb begin
    hit = |way_hit;
    hit_way = '0;
    lru_way = '0;
    free_way = '0;
    for (int w = YD_ALLOC_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_way = way_idx_t'(w);
      end
      if (set_ages[w] == AgeW'(YD_ALLOC_WAYS - 1)) begin
        lru_way = way_idx_t'(w);
      end
      if (!way_valid[w]) begin
        free_way = way_idx_t'(w);
      end
    end
    victim_way = (&way_valid) ? lru_way : free_way;
    lookup_way = hit ? hit_way : victim_way;
  end

  // A hit whose states fail parity is taken as a miss of its own way: it
  // routes as all UI and allocates the way again. The flag counts only for a
  // way that holds a written word, and a forwarded word has none.
  assign hit_lost = demand_i.valid && !lookup_forwarded
      && |(way_hit & ~way_ui & lookup_rd_error);
  assign allocate = demand_i.valid && (!hit || hit_lost);

  // Mark the way that an allocation installs
  always_comb begin
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      install[w] = allocate && (lookup_way == way_idx_t'(w));
    end
  end
  assign lookup_entry = {lookup_set, lookup_way};
  assign lookup_entry_o = lookup_entry;

  // Take the states of the hit way. A miss reads as all UI, which is what the
  // allocation writes.
  always_comb begin
    lookup_state = '{default: YD_ST_UI};
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      if (way_hit[w] && !hit_lost) begin
        lookup_state = way_state[w];
      end
    end
  end

  always_comb begin
    lookup_has_ia = 1'b0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      lookup_has_ia |= state_is_ia(lookup_state[e]);
    end
  end

  // Age the set around the touched way. The age gate opens for every record
  // of the set, so a record that touches nothing writes the ages back.
  always_comb begin
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      if (!demand_i.valid || flush_i) begin
        set_ages_next[w] = set_ages[w];
      end else if (way_idx_t'(w) == lookup_way) begin
        set_ages_next[w] = '0;
      end else if (set_ages[w] < set_ages[lookup_way]) begin
        set_ages_next[w] = set_ages[w] + 1'b1;
      end else begin
        set_ages_next[w] = set_ages[w];
      end
    end
  end

  // Precompute the clamped degree of every level. It depends on configuration
  // and clamps only, which keeps the clamp off the tag compare path.
  always_comb begin
    degree_limit = SumW'(YD_MAX_DEGREE);
    if (SumW'(congestion_clamp_i) < degree_limit) begin
      degree_limit = SumW'(congestion_clamp_i);
    end
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      for (int l = 0; l < RouteLevels; l++) begin
        logic [SumW-1:0] degree;
        degree = SumW'(cfg_i.cons_degree) + SumW'(l);
        if (degree > degree_limit) begin
          degree = degree_limit;
        end
        if (degree > SumW'(degree_cap_i[e])) begin
          degree = SumW'(degree_cap_i[e]);
        end
        if (degree == '0) begin
          degree = SumW'(1);
        end
        degree_table[e][l] = YD_DEGREE_W'(degree);
      end
    end
  end

  // Route each engine from its state at lookup
  always_comb begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      yd_level_t level;
      level = '0;
      if (!cfg_i.bypass && state_is_ia(lookup_state[e])) begin
        level = state_ia_level(lookup_state[e]) + 1'b1;
      end
      lookup_route.eng[e].train = cfg_i.engine_en[e] &&
          (cfg_i.bypass || !state_is_ib(lookup_state[e]));
      lookup_route.eng[e].degree = lookup_route.eng[e].train ? degree_table[e][level] : '0;
      lookup_route.eng[e].level = lookup_route.eng[e].train ? level : '0;
    end
  end

  // Give the engines only the train bits of the lookup. Degree and level
  // reach them with the routed demand.
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_lookup_train
    assign lookup_train_o[e] = lookup_route.eng[e].train;
  end

  // Check the evaluation result and the dead reset against the stored PC hash
  assign eval_set = eval_result_i.entry[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W];
  assign eval_way = eval_result_i.entry[YD_ALLOC_WAY_W-1:0];
  assign eval_current = ui_q[eval_result_i.entry] ? '{default: YD_ST_UI} : update_word[eval_way];

  assign eval_match = eval_result_i.valid && valid_q[eval_result_i.entry]
      && (tag_q[eval_result_i.entry] == eval_result_i.pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W])
      && (eval_set == eval_result_i.pc_hash[YD_ALLOC_SET_W-1:0]);

  assign dead_match = dead_reset_i.valid && valid_q[dead_reset_i.entry]
      && (tag_q[dead_reset_i.entry] == dead_reset_i.pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W])
      && (dead_reset_i.entry[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W]
          == dead_reset_i.pc_hash[YD_ALLOC_SET_W-1:0]);

  // Check every way of the update read, because the write puts the other
  // ways back as read. A failing way that holds a written word is reset to
  // all UI, and a result for it is dropped.
  always_comb begin
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      update_lost[w] = eval_result_i.valid && !update_forwarded && update_rd_error[w]
          && valid_q[{eval_set, way_idx_t'(w)}] && !ui_q[{eval_set, way_idx_t'(w)}];
    end
  end

  assign eval_lost = update_lost[eval_way];

  always_comb begin
    for (int i = 0; i < YD_ALLOC_ENTRIES; i++) begin
      state_lost_o[i] = (eval_set == set_idx_t'(i / YD_ALLOC_WAYS))
          && update_lost[i%YD_ALLOC_WAYS];
    end
  end

  // Allocation wins over both updates, and a dead reset over an evaluation
  assign dead_apply = dead_match && !(allocate && (lookup_entry == dead_reset_i.entry));
  assign eval_apply = eval_match && !eval_lost && !(allocate && (lookup_entry == eval_result_i.entry))
      && !(dead_match && (dead_reset_i.entry == eval_result_i.entry));

  // Report one failing word a cycle, the lookup copy's first. Both copies
  // share the table number, and the index is the set.
  always_comb begin
    par_error_o = '0;
    par_error_o.table_id = YD_PAR_ALLOC_STATE;
    par_error_o.valid = hit_lost || (|update_lost);
    par_error_o.index = YD_PAR_INDEX_W'(hit_lost ? lookup_set : eval_set);
  end

  assign eval_next = next_states(eval_current, eval_result_i.verdict);

  // Count the dead resets that reach their entry
  assign evt_dead_reset_o = dead_apply;

  // Only an evaluation writes a state word. The other ways of its set are
  // written back as read.
  always_comb begin
    state_we = eval_apply;
    state_wr_set = eval_set;
    state_wr_word = update_word;
    state_wr_word[eval_way] = eval_next;
  end

  // Flip the parity of the changed way in both copies while a flip is armed
  always_comb begin
    state_inject = '0;
    state_inject[eval_way] = par_inject_i && state_we;
  end

  assign par_inject_taken_o = par_inject_i && state_we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= state_we;
    end
  end

  // The forward gate opens for every evaluation result, and fwd_valid_q
  // qualifies the word
  always_ff @(posedge fwd_clk) begin
    if (!GateByEnable || eval_next_valid_q) begin
      fwd_set_q  <= state_wr_set;
      fwd_word_q <= state_wr_word;
    end
  end

  // An allocation, an applied dead reset or a lost word makes its entry all
  // UI, and an applied evaluation makes it read its word again. The two never
  // meet on one entry.
  always_comb begin
    ui_d = ui_q | state_lost_o;
    if (eval_apply) begin
      ui_d[eval_result_i.entry] = 1'b0;
    end
    if (dead_apply) begin
      ui_d[dead_reset_i.entry] = 1'b1;
    end
    if (allocate) begin
      ui_d[lookup_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ui_q <= '1;
    end else begin
      ui_q <= ui_d;
    end
  end

  // Open every gate in reset, so the reset flops behind them see clock edges
  // while reset is held even when its assertion made no edge
  assign gate_open = test_en_i || !rst_ni;

  // Find the way a miss in each set would take, from that set's own flops
  always_comb begin
    for (int s = 0; s < YD_ALLOC_SETS; s++) begin
      logic [YD_ALLOC_WAYS-1:0] free;
      logic [YD_ALLOC_WAYS-1:0] oldest;
      logic [YD_ALLOC_WAYS-1:0] below_valid;
      below_valid = '1;
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        free[w] = below_valid[w] && !valid_q[s*YD_ALLOC_WAYS+w];
        oldest[w] = age_q[s][w] == AgeW'(YD_ALLOC_WAYS - 1);
        if (w + 1 < YD_ALLOC_WAYS) begin
          below_valid[w+1] = below_valid[w] && valid_q[s*YD_ALLOC_WAYS+w];
        end
      end
      set_victim[s] = (&valid_q[s*YD_ALLOC_WAYS+:YD_ALLOC_WAYS]) ? oldest : free;
    end
  end

  // Open the gates of a set for every record of that set. The enables come
  // from flops, so they never wait for the tag compare. Only the victim's tag
  // gate opens, and it loads the new tag on a miss or its own tag otherwise.
  // A flush clears the valid bits and blocks the rest.
  always_comb begin
    for (int s = 0; s < YD_ALLOC_SETS; s++) begin
      age_en[s] = record_set[s];
      valid_en[s] = flush_i || record_set[s];
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        tag_en[s*YD_ALLOC_WAYS+w] = record_set[s] && set_victim[s][w];
      end
    end
  end

  // A lost hit allocates its own way, which keeps its tag, so only a miss
  // loads the demand's tag into the victim
  assign tag_load = (demand_i.valid && !hit && !flush_i) ? lookup_tag : way_tag[victim_way];

  for (genvar s = 0; s < YD_ALLOC_SETS; s++) begin : g_set
    set_ages_t                ages_q;
    logic [YD_ALLOC_WAYS-1:0] valids_q;

    if (GateByEnable) begin : g_enable
      assign age_clk[s]   = clk_i;
      assign valid_clk[s] = clk_i;
    end else begin : g_gate
      yd_clock_gate u_age_gate (
          .clk_i    (clk_i),
          .en_i     (age_en[s]),
          .test_en_i(gate_open),
          .clk_o    (age_clk[s])
      );
      yd_clock_gate u_valid_gate (
          .clk_i    (clk_i),
          .en_i     (valid_en[s]),
          .test_en_i(gate_open),
          .clk_o    (valid_clk[s])
      );
    end

    always_ff @(posedge age_clk[s] or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
          ages_q[w] <= AgeW'(w);
        end
      end else if (!GateByEnable || age_en[s]) begin
        ages_q <= set_ages_next;
      end
    end

    always_ff @(posedge valid_clk[s] or negedge rst_ni) begin
      if (!rst_ni) begin
        valids_q <= '0;
      end else if (!GateByEnable || valid_en[s]) begin
        for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
          valids_q[w] <= !flush_i && (valids_q[w] || install[w]);
        end
      end
    end

    assign age_q[s] = ages_q;
    assign valid_q[s*YD_ALLOC_WAYS+:YD_ALLOC_WAYS] = valids_q;

`ifndef SYNTHESIS
    // Closed gates hold their flops
    logic      age_en_q;
    logic      valid_en_q;
    set_ages_t ages_seen_q;
    logic [YD_ALLOC_WAYS-1:0] valids_seen_q;

    always_ff @(posedge clk_i) begin
      age_en_q      <= age_en[s] || gate_open;
      valid_en_q    <= valid_en[s] || gate_open;
      ages_seen_q   <= ages_q;
      valids_seen_q <= valids_q;
    end

    `YD_ASSERT(ages_hold, !age_en_q |-> ages_q == ages_seen_q)
    `YD_ASSERT(valids_hold, !valid_en_q |-> valids_q == valids_seen_q)
`endif
  end

  // The tags have no reset: a tag is read only behind its valid bit
  for (genvar i = 0; i < YD_ALLOC_ENTRIES; i++) begin : g_tag
    logic [YD_ALLOC_TAG_W-1:0] entry_tag_q;

    if (GateByEnable) begin : g_enable
      assign tag_clk[i] = clk_i;
    end else begin : g_gate
      yd_clock_gate u_tag_gate (
          .clk_i    (clk_i),
          .en_i     (tag_en[i]),
          .test_en_i(gate_open),
          .clk_o    (tag_clk[i])
      );
    end

    always_ff @(posedge tag_clk[i]) begin
      if (!GateByEnable || tag_en[i]) begin
        entry_tag_q <= tag_load;
      end
    end

    assign tag_q[i] = entry_tag_q;

`ifndef SYNTHESIS
    logic                      tag_en_q;
    logic [YD_ALLOC_TAG_W-1:0] tag_seen_q;

    always_ff @(posedge clk_i) begin
      tag_en_q   <= tag_en[i] || gate_open;
      tag_seen_q <= entry_tag_q;
    end

    `YD_ASSERT(tag_holds, !tag_en_q |-> entry_tag_q == tag_seen_q)
`endif
  end

  if (GateByEnable) begin : g_enable
    assign fwd_clk = clk_i;
    assign routed_clk = clk_i;
  end else begin : g_gate
    yd_clock_gate u_fwd_gate (
        .clk_i    (clk_i),
        .en_i     (eval_next_valid_q),
        .test_en_i(gate_open),
        .clk_o    (fwd_clk)
    );
    yd_clock_gate u_routed_gate (
        .clk_i    (clk_i),
        .en_i     (next_valid_q),
        .test_en_i(gate_open),
        .clk_o    (routed_clk)
    );
  end

  // Register the routed demand for cycle n+2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routed_valid_q <= 1'b0;
      sample_alloc_q <= 1'b0;
    end else begin
      routed_valid_q <= demand_i.valid;
      sample_alloc_q <= allocate;
    end
  end

  // Load the payload with each record. The valid flops qualify it.
  always_ff @(posedge routed_clk) begin
    if (!GateByEnable || next_valid_q) begin
      routed_q.demand <= demand_i;
      routed_q.route <= lookup_route;
      routed_q.entry <= lookup_entry;
      sample_demand_q.valid <= 1'b1;
      sample_demand_q.entry <= lookup_entry;
      sample_demand_q.pc_hash <= demand_i.pc_hash;
      sample_demand_q.has_ia <= lookup_has_ia;
    end
  end

  always_comb begin
    routed_o = routed_q;
    routed_o.demand.valid = routed_valid_q;
    sample_demand_o = sample_demand_q;
    sample_demand_o.valid = routed_valid_q;
  end

  assign sample_alloc_o = sample_alloc_q;
  assign evt_alloc_miss_o = sample_alloc_q;
  assign tag_valid_o = valid_q;
  assign tag_o = tag_q;

`ifndef SYNTHESIS
  // The states of every entry as they stand, from the lookup copy and the ui
  // bits, for the checks below, the proofs and the top-level properties
  engine_states_t [YD_ALLOC_ENTRIES-1:0] state_q;

  for (genvar i = 0; i < YD_ALLOC_ENTRIES; i++) begin : g_state_view
    assign state_q[i] = ui_q[i] ? '{default: YD_ST_UI} :
        u_state_lookup.mem_q[i/YD_ALLOC_WAYS][(i%YD_ALLOC_WAYS)*StatesW+:StatesW];
  end

`endif

`ifndef SYNTHESIS
  logic [YD_ALLOC_SETS-1:0] ages_permuted;
  logic                     states_legal;
  logic                     copies_agree;
  logic                     lookup_matches_view;
  logic                     update_matches_view;
  yd_alloc_idx_t            eval_next_entry_q;

  always_comb begin
    for (int s = 0; s < YD_ALLOC_SETS; s++) begin
      logic [YD_ALLOC_WAYS-1:0] seen;
      seen = '0;
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        seen[age_q[s][w]] = 1'b1;
      end
      ages_permuted[s] = &seen;
    end
  end

  always_comb begin
    states_legal = 1'b1;
    for (int i = 0; i < YD_ALLOC_ENTRIES; i++) begin
      for (int e = 0; e < YD_NUM_ENGINES; e++) begin
        states_legal &= state_is_legal(state_q[i][e]);
      end
    end
    copies_agree = 1'b1;
    for (int i = 0; i < YD_ALLOC_ENTRIES; i++) begin
      copies_agree &= ui_q[i] || (state_q[i] ==
          u_state_update.mem_q[i/YD_ALLOC_WAYS][(i%YD_ALLOC_WAYS)*StatesW+:StatesW]);
    end
    lookup_matches_view = 1'b1;
    update_matches_view = 1'b1;
    for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
      lookup_matches_view &= way_state[w] == state_q[{lookup_set, way_idx_t'(w)}];
      update_matches_view &= ui_q[{eval_set, way_idx_t'(w)}] ||
          (update_word[w] == state_q[{eval_set, way_idx_t'(w)}]);
    end
  end

  // Follow the ahead read of the update copy to the cycle that uses it
  always_ff @(posedge clk_i) begin
    eval_next_entry_q <= eval_next_entry_i;
  end

  // Table invariants
  `YD_ASSERT(lru_permutation, &ages_permuted)
  `YD_ASSERT(states_are_legal, states_legal)
  `YD_ASSERT(state_copies_agree, copies_agree)
  `YD_ASSERT(forward_matches_word,
             fwd_valid_q |-> u_state_lookup.mem_q[fwd_set_q][WordW-1:0] == fwd_word_q)
  `YD_ASSERT_ONEHOT0(single_hit, way_hit)
  `YD_ASSERT(alloc_installs, allocate && !flush_i |=> tag_valid_o[$past(lookup_entry)] && (tag_o[$past
                             (lookup_entry)] == $past(lookup_tag)))
  `YD_ASSERT(
      one_change_per_entry,
      (!allocate || !eval_apply || (lookup_entry != eval_result_i.entry)) && (!allocate || !dead_apply || (lookup_entry != dead_reset_i.entry)) && (!dead_apply || !eval_apply || (dead_reset_i.entry != eval_result_i.entry)))

  // The gate enables come from the registered record, which must name the
  // demand's set, and they open every group that a demand or a result writes
  `YD_ASSERT(record_set_is_lookup_set, next_valid_q |-> next_set_q == lookup_set)
  `YD_ASSERT(alloc_tag_gate_open, allocate && !hit && !flush_i |-> tag_en[lookup_entry])
  `YD_ASSERT(alloc_valid_gate_open, allocate |-> valid_en[lookup_set])
  `YD_ASSERT(demand_age_gate_open, demand_i.valid |-> age_en[lookup_set])
  `YD_ASSERT(routed_gate_open, demand_i.valid |-> next_valid_q)
  `YD_ASSERT(forward_gate_open, state_we |-> eval_next_valid_q)

  // Closed gates hold the forward word and the routed payload
  logic              forward_open_q;
  logic              routed_open_q;
  set_word_t         fwd_word_seen_q;
  yd_routed_t        routed_seen_q;
  yd_sample_demand_t sample_seen_q;

  always_ff @(posedge clk_i) begin
    forward_open_q  <= eval_next_valid_q || gate_open;
    routed_open_q   <= next_valid_q || gate_open;
    fwd_word_seen_q <= fwd_word_q;
    routed_seen_q   <= routed_q;
    sample_seen_q   <= sample_demand_q;
  end

  `YD_ASSERT(forward_holds, !forward_open_q |-> fwd_word_q == fwd_word_seen_q)
  `YD_ASSERT(routed_holds,
             !routed_open_q |-> routed_q == routed_seen_q && sample_demand_q == sample_seen_q)

  // The reads launched a cycle ahead name the set that is used
  `YD_ASSERT(lookup_read_ahead, demand_i.valid |-> next_valid_q && (next_set_q == lookup_set))
  `YD_ASSERT(eval_read_ahead,
             eval_result_i.valid |-> eval_next_valid_q && (eval_next_entry_q == eval_result_i.entry))
  `YD_ASSERT(lookup_states_as_stored, demand_i.valid |-> lookup_matches_view)
  `YD_ASSERT(eval_states_as_stored,
             eval_result_i.valid |-> eval_current == state_q[eval_result_i.entry])
  `YD_ASSERT(eval_set_as_stored, eval_result_i.valid |-> update_matches_view)

  // Routing rules per engine
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : gen_route_checks
    `YD_ASSERT_NEVER(blocked_trains, demand_i.valid && !cfg_i.bypass && state_is_ib(lookup_state[e]
                     ) && lookup_route.eng[e].train)
    `YD_ASSERT_NEVER(disabled_trains, !cfg_i.engine_en[e] && lookup_route.eng[e].train)
    // Without a demand the lookup copy's word belongs to no set in use
    `YD_ASSERT(degree_in_range,
               demand_i.valid |-> (lookup_route.eng[e].train
               ? (lookup_route.eng[e].degree >= YD_DEGREE_W'(1))
                 && (lookup_route.eng[e].degree <= YD_DEGREE_W'(YD_MAX_DEGREE))
                 && (lookup_route.eng[e].level <= YD_LEVEL_W'(YD_MAX_IA_LEVEL + 1))
               : (lookup_route.eng[e].degree == '0) && (lookup_route.eng[e].level == '0)))
    `YD_ASSERT(routed_degree_in_range,
               routed_o.demand.valid && routed_o.route.eng[e].train
               |-> (routed_o.route.eng[e].degree >= YD_DEGREE_W'(1))
                   && (routed_o.route.eng[e].degree <= YD_DEGREE_W'(YD_MAX_DEGREE)))
  end

  // Update inputs name an entry of their own set
  `YD_ASSERT(
      eval_entry_in_set,
      eval_result_i.valid |-> eval_result_i.entry[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W] == eval_result_i.pc_hash[YD_ALLOC_SET_W-1:0])
  `YD_ASSERT(
      dead_entry_in_set,
      dead_reset_i.valid |-> dead_reset_i.entry[YD_ALLOC_IDX_W-1:YD_ALLOC_WAY_W] == dead_reset_i.pc_hash[YD_ALLOC_SET_W-1:0])

  // Outputs are known
  `YD_ASSERT_KNOWN(routed_valid_known, routed_o.demand.valid)
  `YD_ASSERT_KNOWN(sample_valid_known, sample_demand_o.valid)
  `YD_ASSERT_KNOWN(sample_alloc_known, sample_alloc_o)
  `YD_ASSERT_KNOWN(tag_valid_known, tag_valid_o)
  `YD_ASSERT_KNOWN(dead_event_known, evt_dead_reset_o)
  for (genvar i = 0; i < YD_ALLOC_ENTRIES; i++) begin : gen_tag_checks
    `YD_ASSERT(tag_known, tag_valid_o[i] |-> !$isunknown(tag_o[i]))
  end
  `YD_ASSERT_KNOWN(update_valid_known, {allocate, eval_apply, dead_apply})
  `YD_ASSERT(lookup_train_known, demand_i.valid |-> !$isunknown(lookup_train_o))
  `YD_ASSERT(routed_known, routed_o.demand.valid |-> !$isunknown(routed_o))
  `YD_ASSERT(sample_demand_known, sample_demand_o.valid |-> !$isunknown(sample_demand_o))
  `YD_ASSERT(sample_alloc_with_demand, sample_alloc_o |-> sample_demand_o.valid)

  // Every way that holds a written word passes parity in both copies while
  // no flip is injected and no stored bit is upset. The proofs, which tie
  // the injection off, hold this as an invariant.
  // Read by the formal wrappers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [YD_ALLOC_ENTRIES-1:0] entry_parity_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < YD_ALLOC_ENTRIES; i++) begin
      logic [StatesW:0] lookup_entry_bits;
      logic [StatesW:0] update_entry_bits;
      lookup_entry_bits = {
        u_state_lookup.mem_q[i/YD_ALLOC_WAYS][WordW+(i%YD_ALLOC_WAYS)],
        u_state_lookup.mem_q[i/YD_ALLOC_WAYS][(i%YD_ALLOC_WAYS)*StatesW+:StatesW]
      };
      update_entry_bits = {
        u_state_update.mem_q[i/YD_ALLOC_WAYS][WordW+(i%YD_ALLOC_WAYS)],
        u_state_update.mem_q[i/YD_ALLOC_WAYS][(i%YD_ALLOC_WAYS)*StatesW+:StatesW]
      };
      entry_parity_ok[i] = !valid_q[i] || ui_q[i]
          || (!(^lookup_entry_bits) && !(^update_entry_bits));
    end
  end

  // Parity outcomes. A lost hit routes as all UI and allocates its own way,
  // a lost update word resets its ways and drops their result, and no lost
  // word is written back.
  engine_states_t all_ui_states;
  assign all_ui_states = '{default: YD_ST_UI};

  `YD_ASSERT(lost_hit_allocates,
             hit_lost |-> allocate && (lookup_way == hit_way) && (lookup_state == all_ui_states))
  `YD_ASSERT(lost_result_dropped, eval_lost |-> !eval_apply && !state_we)
  `YD_ASSERT(lost_entries_become_ui, |state_lost_o |=> (($past(state_lost_o) & ~ui_q) == '0))
  `YD_ASSERT(lost_hit_becomes_ui, hit_lost |=> ui_q[$past(lookup_entry)])
  `YD_ASSERT(report_with_loss, par_error_o.valid == (hit_lost || (|update_lost)))
  `YD_ASSERT(report_names_table, par_error_o.table_id == YD_PAR_ALLOC_STATE)
  `YD_ASSERT(taken_with_write, par_inject_taken_o |-> state_we && par_inject_i)
  `YD_ASSERT_KNOWN(parity_known, {par_error_o.valid, par_inject_taken_o, state_lost_o})

  // Corner cases
  `YD_COVER(cover_lookup_lost, hit_lost)
  `YD_COVER(cover_result_lost, eval_lost)
  `YD_COVER(cover_other_way_lost, |(update_lost & ~(YD_ALLOC_WAYS'(1) << eval_way)))
  `YD_COVER(cover_alloc_eval_same_entry,
            allocate && eval_match && (lookup_entry == eval_result_i.entry))
  `YD_COVER(cover_alloc_dead_same_entry,
            allocate && dead_match && (lookup_entry == dead_reset_i.entry))
  `YD_COVER(cover_dead_eval_same_entry,
            dead_match && eval_match && (dead_reset_i.entry == eval_result_i.entry))
  `YD_COVER(cover_hit_after_alloc, allocate ##1 demand_i.valid && hit && (lookup_entry == $past
                                   (lookup_entry)))
  `YD_COVER(cover_evict_valid, allocate && !hit && (&way_valid))
  `YD_COVER(cover_lookup_forwarded, demand_i.valid && fwd_valid_q && (fwd_set_q == lookup_set))
  `YD_COVER(cover_eval_forwarded, eval_apply && fwd_valid_q && (fwd_set_q == eval_set))
`endif

endmodule
