// Allocation table unit testbench
// Plusargs: +SEED=<n> (default 1) seeds the random phases.

module tb_alloc_table;
  import yd_pkg::*;

  localparam int Engines = YD_NUM_ENGINES;
  localparam int Entries = YD_ALLOC_ENTRIES;
  localparam int Sets = YD_ALLOC_SETS;
  localparam int Ways = YD_ALLOC_WAYS;
  localparam int Temporal = 3;
  localparam int Lanes = 3;
  localparam int LaneAlloc = 0;
  localparam int LaneEpoch = 1;
  localparam int LaneDead = 2;
  localparam int unsigned WatchdogCycles = 300_000;

  // Reference state of one engine: IA carries its level, IB the depth k of IB -k
  typedef enum int {
    KIND_UI,
    KIND_IA,
    KIND_IB
  } kind_e;

  typedef struct {
    kind_e kind;
    int    level;
  } mstate_t;

  typedef mstate_t mstates_t[Engines];

  // has_word: the entry's states are held in the state words (an epoch
  // result wrote them since the entry's allocation). The poison bits mark a
  // word of the entry stored with flipped parity, in the lookup and the
  // update copy.
  typedef struct {
    bit       valid;
    bit [9:0] hash;
    mstates_t st;
    bit       has_word;
    bit       poison_lookup;
    bit       poison_update;
  } mentry_t;

  typedef struct {
    bit                       rst;
    // A record that is no demand (suppressed or dropped in the intake). It
    // raises the read-ahead valid with its set, and demand.valid stays low.
    bit                       record_only;
    yd_cfg_t                  cfg;
    yd_demand_t               demand;
    yd_degree_t [Engines-1:0] caps;
    yd_degree_t               congestion;
    yd_eval_result_t          eval_result;
    yd_dead_reset_t           dead_reset;
    // A parity flip is armed for the table in this cycle
    bit                       inject;
  } stim_t;

  typedef struct {
    bit                           demand_valid;
    bit                           hit;
    int                           entry;
    bit                           allocate;
    yd_route_t                    route;
    yd_routed_t                   routed;
    yd_sample_demand_t sample;
    bit                           eval_ok;
    bit                           dead_ok;
    mstates_t                     eval_next;
    yd_state_update_t [Lanes-1:0] update;
    bit                           hit_lost;
    logic [Entries-1:0]           lost;
    bit                           par_valid;
    int                           par_index;
    bit                           taken;
  } expect_t;

  typedef struct {
    string name;
    int    cycles;
    int    demand_pct;
    int    eval_pct;
    int    dead_pct;
    int    repeat_pct;
    int    hot_sets;
    int    tags_per_set;
    int    verdict_weight[4];  // NONE, HIGH, MID, LOW
    bit    random_cfg;
    int    reset_per_10k;
  } profile_t;

  // DUT ports
  logic                                                             clk = 1'b0;
  logic                                                             rst_n;
  yd_cfg_t                                                          cfg;
  yd_demand_t                                                       demand;
  yd_degree_t        [             Engines-1:0]                     caps;
  yd_degree_t                                                       congestion;
  yd_eval_result_t                                                  eval_result;
  yd_dead_reset_t                                                   dead_reset;
  logic              [                       YD_NUM_ENGINES-1:0]    lookup_train;
  yd_routed_t                                                       routed;
  yd_sample_demand_t                                                sample_demand;
  logic                                                             sample_alloc;
  logic              [             Entries-1:0]                     tag_valid;
  logic              [             Entries-1:0][YD_ALLOC_TAG_W-1:0] tag;
  yd_state_update_t  [YD_UPD_DEAD:YD_UPD_ALLOC]                     update;
  logic                                                             evt_alloc_miss;
  logic                                                             evt_dead_reset;
  logic                                                             next_valid = 1'b0;
  yd_pc_t                                                           next_pc = '0;
  logic                                                             eval_next_valid = 1'b0;
  yd_alloc_idx_t                                                    eval_next_entry = '0;
  logic                                                             flush;
  yd_alloc_idx_t                                                    lookup_entry;
  logic                                                             par_inject = 1'b0;
  logic                                                             par_inject_taken;
  yd_par_error_t                                                    par_error;
  logic              [             Entries-1:0]                     state_lost;

  yd_alloc_table u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .next_valid_i      (next_valid),
      .next_pc_i         (next_pc),
      .demand_i          (demand),
      .degree_cap_i      (caps),
      .congestion_clamp_i(congestion),
      .eval_next_valid_i (eval_next_valid),
      .eval_next_entry_i (eval_next_entry),
      .eval_result_i     (eval_result),
      .dead_reset_i      (dead_reset),
      .flush_i           (flush),
      .lookup_entry_o    (lookup_entry),
      .lookup_train_o    (lookup_train),
      .routed_o          (routed),
      .sample_demand_o   (sample_demand),
      .sample_alloc_o    (sample_alloc),
      .tag_valid_o       (tag_valid),
      .tag_o             (tag),
      .evt_alloc_miss_o  (evt_alloc_miss),
      .evt_dead_reset_o  (evt_dead_reset),
      .state_lost_o      (state_lost),
      .par_inject_i      (par_inject),
      .par_inject_taken_o(par_inject_taken),
      .par_error_o       (par_error)
  );

  // Take the state changes from the monitor bound into the table
  assign update = u_dut.u_state_monitor.update_o;

  always #5 clk = ~clk;

  int unsigned cycle_count = 0;
  expect_t     prev_expect;
  bit          prev_valid;

  // Reference model of the allocation table
  class alloc_model;
    mentry_t               table_entry    [Entries];
    int                    lru_order      [   Sets] [Ways];  // ways, most recent first
    int                    cov[string];
    string                 phase                                                        = "start";
    int unsigned           cycle;
    longint unsigned       rng_state;
    bit                    last_allocated;
    bit              [9:0] last_hash;
    // Set written by the previous cycle's epoch result. A read of that set is
    // launched in the write cycle and takes the written word, which has no
    // error.
    bit                    last_write_valid;
    int                    last_write_set;

    // Stop at the first mismatch
    function automatic void fail(string msg);
      $display("FAIL alloc_table: [%s, cycle %0d] %s", phase, cycle, msg);
      $fatal(1, "alloc_table failed");
    endfunction

    function automatic void hand_check(bit ok, string msg);
      if (!ok) fail({"hand-derived expectation: ", msg});
    endfunction

    // Random numbers from the testbench's own xorshift generator
    function automatic int unsigned rand_below(int unsigned limit);
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return (limit == 0) ? 0 : int'(rng_state % 64'(limit));
    endfunction

    function automatic void seed_rng(int unsigned seed);
      rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'd1_000_003);
      for (int i = 0; i < 8; i++) void'(rand_below(2));
    endfunction

    // ---------------------------------------------------------------------------
    // Reference model
    // ---------------------------------------------------------------------------

    function automatic mstate_t ms(kind_e kind, int level);
      mstate_t s;
      s.kind  = kind;
      s.level = level;
      return s;
    endfunction

    function automatic mstate_t ui();
      return ms(KIND_UI, 0);
    endfunction

    function automatic mstates_t all_ui();
      mstates_t s;
      foreach (s[e]) s[e] = ui();
      return s;
    endfunction

    // Encode a state as the 5-bit value documented for the state field
    function automatic yd_state_e encode(mstate_t s);
      case (s.kind)
        KIND_UI: return yd_state_e'(5'd0);
        KIND_IA: return yd_state_e'(5'd8 + 5'(s.level));
        default: return yd_state_e'(5'd16 + 5'(s.level));
      endcase
    endfunction

    function automatic mstate_t decode(logic [4:0] value);
      if (value == 5'd0) return ui();
      if (value >= 5'd8 && value <= 5'd13) return ms(KIND_IA, int'(value) - 8);
      if (value >= 5'd16 && value <= 5'd24) return ms(KIND_IB, int'(value) - 16);
      fail($sformatf("illegal state encoding %0d", value));
      return ui();
    endfunction

    function automatic logic [Engines*5-1:0] encode_all(mstates_t s);
      logic [Engines*5-1:0] packed_states;
      for (int e = 0; e < Engines; e++) packed_states[e*5+:5] = encode(s[e]);
      return packed_states;
    endfunction

    function automatic string name_of(mstate_t s);
      case (s.kind)
        KIND_UI: return "UI";
        KIND_IA: return $sformatf("IA%0d", s.level);
        default: return $sformatf("IB-%0d", s.level);
      endcase
    endfunction

    function automatic string names_of(mstates_t s);
      return $sformatf("[%s %s %s %s]", name_of(s[0]), name_of(s[1]), name_of(s[2]), name_of(s[3]));
    endfunction

    function automatic bit same_states(mstates_t a, mstates_t b);
      for (int e = 0; e < Engines; e++) begin
        if (a[e].kind != b[e].kind || a[e].level != b[e].level) return 0;
      end
      return 1;
    endfunction

    function automatic void bump(string bin);
      if (cov.exists(bin)) cov[bin] = cov[bin] + 1;
      else cov[bin] = 1;
    endfunction

    // Steps 1 to 7 of the epoch update, applied to one entry's states
    function automatic void model_transition(input mstates_t cur,
                                             input yd_verdict_e [Engines-1:0] verdict,
                                             output mstates_t next, input bit count);
      bit candidate[Engines];
      bit any_ia;
      bit other_candidate;
      bit other_aggressive;
      next = cur;

      // Step 1
      for (int e = 0; e < Engines; e++) begin
        candidate[e] = 0;
        if (cur[e].kind == KIND_UI) begin
          if (verdict[e] == YD_VERDICT_HIGH) candidate[e] = 1;
          else if (verdict[e] == YD_VERDICT_LOW) next[e] = ms(KIND_IB, 8);
        end
      end

      // Step 2
      other_candidate = candidate[0] || candidate[1] || candidate[2];
      other_aggressive = (cur[0].kind == KIND_IA) || (cur[1].kind == KIND_IA)
          || (cur[2].kind == KIND_IA);
      if (candidate[Temporal]) begin
        if (other_candidate || other_aggressive) begin
          candidate[Temporal] = 0;
          if (count)
            bump(other_candidate ? "temporal_held_by_candidate" : "temporal_held_by_aggressive");
        end else if (count) begin
          bump("temporal_promoted_alone");
        end
      end

      // Step 3
      for (int e = 0; e < Engines; e++) begin
        if (candidate[e]) next[e] = ms(KIND_IA, 0);
      end

      // Step 4
      for (int e = 0; e < Engines; e++) begin
        if (cur[e].kind == KIND_IA) begin
          case (verdict[e])
            YD_VERDICT_HIGH: next[e].level = (cur[e].level < 5) ? cur[e].level + 1 : 5;
            YD_VERDICT_MID, YD_VERDICT_LOW: begin
              if (cur[e].level == 0) next[e] = ui();
              else next[e].level = cur[e].level - 1;
            end
            default: ;
          endcase
        end
      end

      // Step 5
      for (int e = 0; e < Engines; e++) begin
        if (cur[e].kind == KIND_IB && cur[e].level > 0) next[e].level = cur[e].level - 1;
      end

      // Steps 6 and 7
      any_ia = 0;
      for (int e = 0; e < Engines; e++) if (next[e].kind == KIND_IA) any_ia = 1;
      for (int e = 0; e < Engines; e++) begin
        if (any_ia && next[e].kind == KIND_UI) next[e] = ms(KIND_IB, 0);
        if (!any_ia && cur[e].kind == KIND_IB && cur[e].level == 0) next[e] = ui();
      end

      if (!count) return;

      // Classify every engine's move for coverage
      for (int e = 0; e < Engines; e++) begin
        case (cur[e].kind)
          KIND_UI: begin
            case (verdict[e])
              YD_VERDICT_HIGH: begin
                if (next[e].kind == KIND_IA) bump("ui_high_promote");
                else
                  bump((next[e].kind == KIND_UI) ? "temporal_held_to_ui" : "temporal_held_to_ib0");
              end
              YD_VERDICT_LOW: bump("ui_low_ib8");
              YD_VERDICT_MID: bump((next[e].kind == KIND_UI) ? "ui_mid_stay" : "ui_mid_ib0");
              default: bump((next[e].kind == KIND_UI) ? "ui_none_stay" : "ui_none_ib0");
            endcase
          end
          KIND_IA: begin
            case (verdict[e])
              YD_VERDICT_HIGH:
              bump((cur[e].level < 5) ? $sformatf("ia_up_%0d", cur[e].level) : "ia5_high_hold");
              YD_VERDICT_MID, YD_VERDICT_LOW: begin
                bump((verdict[e] == YD_VERDICT_MID) ? "ia_down_mid" : "ia_down_low");
                if (cur[e].level > 0) bump($sformatf("ia_down_%0d", cur[e].level));
                else bump((next[e].kind == KIND_UI) ? "ia0_fall_ui" : "ia0_fall_ib0");
              end
              default: bump("ia_none_hold");
            endcase
          end
          default: begin
            if (cur[e].level > 0) begin
              bump($sformatf("ib_count_%0d", cur[e].level));
              if (cur[e].level == 1 && !any_ia) bump("ib1_to_ib0_no_revive");
            end else begin
              bump((next[e].kind == KIND_UI) ? "ib0_revive" : "ib0_hold");
            end
          end
        endcase
      end
    endfunction

    function automatic int clamp_degree(int degree, int cap, int congestion_limit);
      int result = degree;
      if (result > int'(YD_MAX_DEGREE)) result = YD_MAX_DEGREE;
      if (result > cap) result = cap;
      if (result > congestion_limit) result = congestion_limit;
      if (result < 1) result = 1;
      return result;
    endfunction

    // Routing identifier from the states at lookup
    function automatic yd_route_t model_route(mstates_t st, stim_t s, input bit count);
      yd_route_t route;
      route = '0;
      for (int e = 0; e < Engines; e++) begin
        int base;
        int degree;
        int level;
        if (!s.cfg.engine_en[e]) begin
          if (count) bump("route_disabled");
          continue;
        end
        if (s.cfg.bypass) begin
          base  = int'(s.cfg.cons_degree);
          level = 0;
          if (count && st[e].kind == KIND_IB) bump("route_bypass_blocked");
        end else if (st[e].kind == KIND_UI) begin
          base  = int'(s.cfg.cons_degree);
          level = 0;
        end else if (st[e].kind == KIND_IA) begin
          base  = int'(s.cfg.cons_degree) + st[e].level + 1;
          level = st[e].level + 1;
          if (count) bump("route_aggressive");
        end else begin
          if (count) bump("route_blocked");
          continue;
        end
        degree = clamp_degree(base, int'(s.caps[e]), int'(s.congestion));
        if (count) begin
          if (base > int'(YD_MAX_DEGREE) && degree == int'(YD_MAX_DEGREE)) bump("clamp_nine");
          if (int'(s.caps[e]) < base && degree == int'(s.caps[e])) bump("clamp_cap");
          if (int'(s.congestion) < base && degree == int'(s.congestion)) bump("clamp_congestion");
          if (degree == 1 && (int'(s.caps[e]) == 0 || int'(s.congestion) == 0 || base == 0))
            bump("clamp_min_one");
        end
        route.eng[e].train  = 1'b1;
        route.eng[e].degree = yd_degree_t'(degree);
        route.eng[e].level  = yd_level_t'(level);
      end
      return route;
    endfunction

    function automatic void model_reset();
      for (int i = 0; i < Entries; i++) begin
        table_entry[i].valid = 0;
        table_entry[i].hash = '0;
        table_entry[i].st = all_ui();
        table_entry[i].has_word = 0;
        table_entry[i].poison_lookup = 0;
        table_entry[i].poison_update = 0;
      end
      last_write_valid = 0;
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) lru_order[s][w] = w;
      end
      last_allocated = 0;
    endfunction

    // Find the way a demand of this hash hits or allocates
    function automatic void model_lookup(input bit [9:0] hash, output bit hit, output int entry);
      int set = int'(hash[3:0]);
      hit = 0;
      for (int w = 0; w < Ways; w++) begin
        if (table_entry[set*Ways+w].valid && table_entry[set*Ways+w].hash == hash) begin
          hit   = 1;
          entry = set * Ways + w;
          return;
        end
      end
      for (int w = 0; w < Ways; w++) begin
        if (!table_entry[set*Ways+w].valid) begin
          entry = set * Ways + w;
          return;
        end
      end
      entry = set * Ways + lru_order[set][Ways-1];
    endfunction

    function automatic void model_touch(int set, int way);
      int pos = 0;
      for (int i = 0; i < Ways; i++) if (lru_order[set][i] == way) pos = i;
      for (int i = pos; i > 0; i--) lru_order[set][i] = lru_order[set][i-1];
      lru_order[set][0] = way;
    endfunction

    function automatic bit entry_holds(int entry, bit [9:0] hash);
      return table_entry[entry].valid && (table_entry[entry].hash == hash);
    endfunction

    function automatic expect_t blank_expect();
      expect_t x;
      x.demand_valid = 0;
      x.hit = 0;
      x.entry = 0;
      x.allocate = 0;
      x.route = '0;
      x.routed = '0;
      x.sample = '0;
      x.eval_ok = 0;
      x.dead_ok = 0;
      x.eval_next = all_ui();
      x.update = '0;
      x.hit_lost = 0;
      x.lost = '0;
      x.par_valid = 0;
      x.par_index = 0;
      x.taken = 0;
      return x;
    endfunction

    // Expected outputs of one cycle, from the model state at the start of the cycle
    function automatic void model_compute(input stim_t s, output expect_t x);
      mstates_t lookup_states;
      bit dead_match;
      bit eval_match;
      int dead_entry = int'(s.dead_reset.entry);
      int eval_entry = int'(s.eval_result.entry);

      x = blank_expect();
      x.demand_valid = s.demand.valid;

      if (s.demand.valid) begin
        model_lookup(s.demand.pc_hash, x.hit, x.entry);
        // A hit whose word fails parity routes as all UI and allocates its
        // own way again
        x.hit_lost = x.hit && table_entry[x.entry].has_word && table_entry[x.entry].poison_lookup
            && !(last_write_valid && last_write_set == x.entry / Ways);
        if (x.hit_lost) bump("parity_lookup_lost");
        if (x.hit && table_entry[x.entry].poison_lookup && !x.hit_lost) begin
          bump(table_entry[x.entry].has_word ? "parity_lookup_forwarded" : "parity_lookup_no_word");
        end
        x.allocate = !x.hit || x.hit_lost;
        lookup_states = (x.hit && !x.hit_lost) ? table_entry[x.entry].st : all_ui();
        x.route = model_route(lookup_states, s, 1);
        x.routed.demand = s.demand;
        x.routed.route = x.route;
        x.routed.entry = yd_alloc_idx_t'(x.entry);
        x.sample.valid = 1'b1;
        x.sample.entry = yd_alloc_idx_t'(x.entry);
        x.sample.pc_hash = s.demand.pc_hash;
        x.sample.has_ia = 1'b0;
        for (int e = 0; e < Engines; e++)
        if (lookup_states[e].kind == KIND_IA) x.sample.has_ia = 1'b1;
        if (x.allocate) begin
          x.update[LaneAlloc].valid = 1'b1;
          x.update[LaneAlloc].cause = YD_UPD_ALLOC;
          x.update[LaneAlloc].entry = yd_alloc_idx_t'(x.entry);
          x.update[LaneAlloc].pc_hash = s.demand.pc_hash;
          // A flush leaves the states of an invalid way behind, and they
          // are reported as UI
          x.update[LaneAlloc].old_state = encode_all(
              table_entry[x.entry].valid ? table_entry[x.entry].st : all_ui());
          x.update[LaneAlloc].new_state = encode_all(all_ui());
          bump(table_entry[x.entry].valid ? "alloc_evict" : "alloc_invalid_way");
        end else begin
          bump("lookup_hit");
          if (last_allocated && last_hash == s.demand.pc_hash) bump("back_to_back_hit");
        end
      end

      // The update read fails on every way of the set that holds a word
      // stored with flipped parity, and each such way is reset to all UI
      if (s.eval_result.valid) begin
        int set = eval_entry / Ways;
        for (int w = 0; w < Ways; w++) begin
          int e = set * Ways + w;
          if (table_entry[e].valid && table_entry[e].has_word && table_entry[e].poison_update
              && !(last_write_valid && last_write_set == set)) begin
            x.lost[e] = 1'b1;
            bump((e == eval_entry) ? "parity_result_lost" : "parity_other_way_lost");
          end
        end
      end
      x.par_valid = x.hit_lost || (x.lost != '0);
      x.par_index = x.hit_lost ? x.entry / Ways : eval_entry / Ways;
      if (x.hit_lost && x.lost != '0 && x.entry / Ways != eval_entry / Ways)
        bump("parity_two_sets_one_report");

      // Updates apply only to an entry that still holds their PC hash
      dead_match = s.dead_reset.valid && entry_holds(dead_entry, s.dead_reset.pc_hash);
      eval_match = s.eval_result.valid && entry_holds(eval_entry, s.eval_result.pc_hash);
      x.dead_ok = dead_match && !(x.allocate && x.entry == dead_entry);
      x.eval_ok = eval_match && !x.lost[eval_entry] && !(x.allocate && x.entry == eval_entry)
          && !(dead_match && dead_entry == eval_entry);
      x.taken = s.inject && x.eval_ok;

      if (s.dead_reset.valid && !dead_match) bump("dead_discarded_stale");
      if (s.eval_result.valid && !eval_match) bump("eval_discarded_stale");
      if (dead_match && x.allocate && x.entry == dead_entry) bump("alloc_beats_dead");
      if (eval_match && x.allocate && x.entry == eval_entry) bump("alloc_beats_eval");
      if (eval_match && dead_match && dead_entry == eval_entry && !(x.allocate && x.entry == eval_entry))
        bump("dead_beats_eval");
      if (x.allocate && x.eval_ok && x.dead_ok) bump("three_changes_one_cycle");

      if (x.eval_ok) begin
        model_transition(table_entry[eval_entry].st, s.eval_result.verdict, x.eval_next, 1);
        x.update[LaneEpoch].valid = 1'b1;
        x.update[LaneEpoch].cause = YD_UPD_EPOCH;
        x.update[LaneEpoch].entry = s.eval_result.entry;
        x.update[LaneEpoch].pc_hash = s.eval_result.pc_hash;
        x.update[LaneEpoch].old_state = encode_all(table_entry[eval_entry].st);
        x.update[LaneEpoch].new_state = encode_all(x.eval_next);
      end
      if (x.dead_ok) begin
        x.update[LaneDead].valid = 1'b1;
        x.update[LaneDead].cause = YD_UPD_DEAD;
        x.update[LaneDead].entry = s.dead_reset.entry;
        x.update[LaneDead].pc_hash = s.dead_reset.pc_hash;
        x.update[LaneDead].old_state = encode_all(table_entry[dead_entry].st);
        x.update[LaneDead].new_state = encode_all(all_ui());
      end
    endfunction

    // Apply the cycle's changes at the clock edge
    function automatic void model_commit(stim_t s, expect_t x);
      int eval_entry = int'(s.eval_result.entry);
      last_allocated = x.allocate;
      last_hash = s.demand.pc_hash;
      // A state write puts every way of its set back with fresh parity, and
      // an armed flip rides on the result's own way in both copies
      if (x.eval_ok) begin
        for (int w = 0; w < Ways; w++) begin
          table_entry[(eval_entry/Ways)*Ways+w].poison_lookup = 0;
          table_entry[(eval_entry/Ways)*Ways+w].poison_update = 0;
        end
        table_entry[eval_entry].st = x.eval_next;
        table_entry[eval_entry].has_word = 1;
        if (x.taken) begin
          table_entry[eval_entry].poison_lookup = 1;
          table_entry[eval_entry].poison_update = 1;
          bump("parity_flip_stored");
        end
      end
      last_write_valid = x.eval_ok;
      last_write_set = eval_entry / Ways;
      for (int e = 0; e < Entries; e++) begin
        if (x.lost[e]) begin
          table_entry[e].st = all_ui();
          table_entry[e].has_word = 0;
        end
      end
      if (x.dead_ok) begin
        table_entry[int'(s.dead_reset.entry)].st = all_ui();
        table_entry[int'(s.dead_reset.entry)].has_word = 0;
      end
      if (x.demand_valid) begin
        model_touch(x.entry / Ways, x.entry % Ways);
        if (x.allocate) begin
          table_entry[x.entry].valid = 1;
          table_entry[x.entry].hash = s.demand.pc_hash;
          table_entry[x.entry].st = all_ui();
          table_entry[x.entry].has_word = 0;
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Checks
    // ---------------------------------------------------------------------------

    // Registered outputs against the previous cycle's expectation
    function automatic void check_registered(bit prev_valid, expect_t prev_expect,
                                             yd_routed_t routed, yd_sample_demand_t sample_demand,
                                             logic sample_alloc, logic evt_alloc_miss);
      if (!prev_valid || !prev_expect.demand_valid) begin
        if (routed.demand.valid !== 1'b0) fail("routed_o valid without a demand");
        if (sample_demand.valid !== 1'b0) fail("sample_demand_o valid without a demand");
        if (sample_alloc !== 1'b0) fail("sample_alloc_o set without a demand");
        if (evt_alloc_miss !== 1'b0) fail("evt_alloc_miss_o set without a demand");
        return;
      end
      if (routed !== prev_expect.routed)
        fail($sformatf("routed_o %h, expected %h", routed, prev_expect.routed));
      if (sample_demand !== prev_expect.sample)
        fail($sformatf("sample_demand_o %h, expected %h", sample_demand, prev_expect.sample));
      if (sample_alloc !== prev_expect.allocate)
        fail($sformatf("sample_alloc_o %b, expected %b", sample_alloc, prev_expect.allocate));
      if (evt_alloc_miss !== prev_expect.allocate)
        fail($sformatf("evt_alloc_miss_o %b, expected %b", evt_alloc_miss, prev_expect.allocate));
    endfunction

    function automatic void check_tags(logic [Entries-1:0] tag_valid,
                                       logic [Entries-1:0][YD_ALLOC_TAG_W-1:0] tag);
      for (int i = 0; i < Entries; i++) begin
        if (tag_valid[i] !== table_entry[i].valid)
          fail($sformatf("tag_valid_o[%0d] %b, expected %b", i, tag_valid[i], table_entry[i].valid
               ));
        if (table_entry[i].valid && tag[i] !== table_entry[i].hash[9:4])
          fail($sformatf("tag_o[%0d] %h, expected %h", i, tag[i], table_entry[i].hash[9:4]));
      end
    endfunction

    function automatic void check_comb(stim_t s, expect_t x,
                                       logic [YD_NUM_ENGINES-1:0] lookup_train,
                                       yd_state_update_t [Lanes-1:0] update,
                                       yd_par_error_t par_error, logic par_inject_taken,
                                       logic [Entries-1:0] state_lost);
      logic [YD_NUM_ENGINES-1:0] train;
      for (int e = 0; e < YD_NUM_ENGINES; e++) train[e] = x.route.eng[e].train;
      if (s.demand.valid && lookup_train !== train)
        fail($sformatf(
             "lookup_train_o %b, expected %b for hash %h", lookup_train, train, s.demand.pc_hash));
      if (par_error.valid !== x.par_valid)
        fail($sformatf("par_error_o.valid %b, expected %b", par_error.valid, x.par_valid));
      if (x.par_valid && (par_error.table_id !== YD_PAR_ALLOC_STATE
                          || par_error.index !== YD_PAR_INDEX_W'(x.par_index)))
        fail($sformatf("par_error_o names table %0d index %0d, expected table 0 index %0d",
                       par_error.table_id, par_error.index, x.par_index));
      if (par_inject_taken !== x.taken)
        fail($sformatf("par_inject_taken_o %b, expected %b", par_inject_taken, x.taken));
      if (state_lost !== x.lost)
        fail($sformatf("state_lost_o %h, expected %h", state_lost, x.lost));
      for (int l = 0; l < Lanes; l++) begin
        if (update[l].valid !== x.update[l].valid)
          fail($sformatf(
               "update_o[%0d].valid %b, expected %b", l, update[l].valid, x.update[l].valid));
        if (x.update[l].valid && update[l] !== x.update[l])
          fail($sformatf("update_o[%0d] %h, expected %h", l, update[l], x.update[l]));
      end
    endfunction

    function automatic bit [9:0] hash_of(int set, int tag_value);
      return {6'(tag_value), 4'(set)};
    endfunction

    function automatic yd_demand_t make_demand(bit [9:0] hash);
      yd_demand_t d;
      d.valid = 1'b1;
      // Give the PC a fold equal to the hash, as the intake's would be
      d.pc = yd_pc_t'({rand_below(32'h7fff), rand_below(32'hffff_ffff)});
      d.pc[YD_PC_HASH_W-1:0] = d.pc[YD_PC_HASH_W-1:0] ^ pc_fold(d.pc) ^ hash;
      d.pc_hash = hash;
      d.line = yd_line_t'({rand_below(32'h3_ffff), rand_below(32'hffff_ffff)});
      d.huge = rand_below(2) == 1;
      d.access = yd_access_e'(rand_below(4));
      d.l2_hit = rand_below(2) == 1;
      d.first_use = rand_below(2) == 1;
      return d;
    endfunction

    function automatic yd_verdict_e [Engines-1:0] verdicts(yd_verdict_e v0, yd_verdict_e v1,
                                                           yd_verdict_e v2, yd_verdict_e v3);
      yd_verdict_e [Engines-1:0] v;
      v[0] = v0;
      v[1] = v1;
      v[2] = v2;
      v[3] = v3;
      return v;
    endfunction

    function automatic mstates_t st4(mstate_t a, mstate_t b, mstate_t c, mstate_t d);
      mstates_t s;
      s[0] = a;
      s[1] = b;
      s[2] = c;
      s[3] = d;
      return s;
    endfunction

    function automatic mstate_t ia(int m);
      return ms(KIND_IA, m);
    endfunction

    function automatic mstate_t ib(int k);
      return ms(KIND_IB, k);
    endfunction

    function automatic yd_verdict_e pick_verdict(profile_t p);
      int total = p.verdict_weight[0] + p.verdict_weight[1] + p.verdict_weight[2]
          + p.verdict_weight[3];
      int r = int'(rand_below(total));
      if (r < p.verdict_weight[0]) return YD_VERDICT_NONE;
      r -= p.verdict_weight[0];
      if (r < p.verdict_weight[1]) return YD_VERDICT_HIGH;
      r -= p.verdict_weight[1];
      if (r < p.verdict_weight[2]) return YD_VERDICT_MID;
      return YD_VERDICT_LOW;
    endfunction

    // Pick an entry and hash for an update: mostly live entries, some colliding or stale
    function automatic void pick_target(
        input profile_t p, input bit allocating, input int alloc_entry, input bit have_other,
        input int other_entry, output yd_alloc_idx_t entry, output bit [9:0] hash);
      int r = int'(rand_below(100));
      int e = int'(rand_below(Entries));
      if (r < 12 && allocating && table_entry[alloc_entry].valid) e = alloc_entry;
      else if (r < 24 && have_other) e = other_entry;
      else if (r < 84) begin
        for (int tries = 0; tries < 8 && !table_entry[e].valid; tries++)
        e = int'(rand_below(Entries));
      end
      entry = yd_alloc_idx_t'(e);
      hash  = table_entry[e].valid ? table_entry[e].hash : hash_of(e / Ways, int'(rand_below(64)));
      if (r >= 84 && r < 94) hash = hash_of(e / Ways, int'(6'(hash[9:4] ^ 6'(1 + rand_below(63)))));
    endfunction

    function automatic stim_t random_cfg(stim_t s);
      s.cfg.engine_en = (rand_below(4) == 0) ? 4'(rand_below(16)) : 4'hf;
      s.cfg.bypass = rand_below(5) == 0;
      s.cfg.cons_degree = (rand_below(10) == 0) ? 4'(rand_below(16)) : 4'(1 + rand_below(9));
      for (int e = 0; e < Engines; e++) begin
        s.caps[e] = (rand_below(3) == 0) ? 4'(rand_below(16)) : 4'd9;
      end
      s.congestion = (rand_below(3) == 0) ? 4'(rand_below(11)) : 4'd9;
      return s;
    endfunction
  endclass

  alloc_model model = new();

  // Cycle watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    model.cycle = cycle_count;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL alloc_table: watchdog expired after %0d cycles in phase %s", cycle_count,
               model.phase);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic yd_cfg_t default_cfg();
    yd_cfg_t c;
    c = '0;
    c.engine_en = 4'hf;
    c.bypass = 1'b0;
    c.flush_en = 1'b1;
    c.pb = 9'd192;
    c.db = 9'd13;
    c.cons_degree = 4'd3;
    c.epoch_len = 8'd100;
    c.dead_threshold = 8'd150;
    c.congestion_clamp = {4'd3, 4'd6, 4'd9, 4'd9};
    c.llc_threshold = 2'd2;
    c.throttle_window = 8'd64;
    c.throttle_unused = 8'd64;
    return c;
  endfunction

  stim_t base_stim;

  function automatic stim_t idle();
    stim_t s = base_stim;
    s.rst = 0;
    s.record_only = 0;
    s.demand = '0;
    s.eval_result = '0;
    s.dead_reset = '0;
    s.inject = 0;
    return s;
  endfunction

  // Run one cycle. The table reads its states a cycle ahead of a demand or an
  // evaluation, so the DUT sees each stimulus one call after the model takes
  // it: the set and entry of this call's stimulus go to the ahead ports, the
  // previous call's stimulus to the other inputs, and the outputs are checked
  // against the expectation the model formed for that stimulus.
  bit                                 flush_now = 0;
  stim_t                              pend_s;
  expect_t                            pend_x;
  bit                                 pend_live = 0;
  bit                                 pend_flush = 0;
  bit                                 pend_prev_valid = 0;
  expect_t                            pend_prev_expect;
  logic    [Entries-1:0]              pend_tag_valid;
  logic    [Entries-1:0][YD_ALLOC_TAG_W-1:0] pend_tag;

  task automatic run_cycle(input stim_t s, output expect_t x);
    @(negedge clk);
    // The DUT takes the previous stimulus, and reads ahead for this one
    if (pend_live) begin
      rst_n = !pend_s.rst;
      flush = pend_flush;
      cfg = pend_s.cfg;
      demand = pend_s.demand;
      caps = pend_s.caps;
      congestion = pend_s.congestion;
      eval_result = pend_s.eval_result;
      dead_reset = pend_s.dead_reset;
      par_inject = pend_s.inject && !pend_s.rst;
    end
    next_valid = s.demand.valid || s.record_only;
    next_pc = s.demand.pc;
    eval_next_valid = s.eval_result.valid;
    eval_next_entry = s.eval_result.entry;
    #1;
    if (pend_live && !pend_s.rst) begin
      model.check_registered(pend_prev_valid, pend_prev_expect, routed, sample_demand,
                             sample_alloc, evt_alloc_miss);
      for (int i = 0; i < Entries; i++) begin
        if (tag_valid[i] !== pend_tag_valid[i])
          model.fail($sformatf("tag_valid_o[%0d] %b, expected %b", i, tag_valid[i],
                               pend_tag_valid[i]));
        if (pend_tag_valid[i] && tag[i] !== pend_tag[i])
          model.fail($sformatf("tag_o[%0d] %h, expected %h", i, tag[i], pend_tag[i]));
      end
      model.check_comb(pend_s, pend_x, lookup_train, update, par_error, par_inject_taken,
                       state_lost);
      if (evt_dead_reset !== pend_x.update[LaneDead].valid) begin
        model.fail($sformatf("evt_dead_reset_o %b, expected %b", evt_dead_reset,
                             pend_x.update[LaneDead].valid));
      end
      if (pend_s.demand.valid && (lookup_entry !== yd_alloc_idx_t'(pend_x.entry))) begin
        model.fail($sformatf("lookup_entry_o %0d, expected %0d", lookup_entry, pend_x.entry));
      end
    end
    if (pend_live && !pend_s.rst) begin
      pend_prev_expect = pend_x;
      pend_prev_valid  = 1;
    end else begin
      pend_prev_valid = 0;
    end

    // Form the model's expectation of this stimulus and commit it
    if (s.rst) begin
      model.model_reset();
      x = model.blank_expect();
    end else begin
      for (int i = 0; i < Entries; i++) begin
        pend_tag_valid[i] = model.table_entry[i].valid;
        pend_tag[i] = model.table_entry[i].hash[9:4];
      end
      model.model_compute(s, x);
      model.model_commit(s, x);
      // A flush clears every valid bit at the end of its cycle
      if (flush_now) begin
        for (int i = 0; i < Entries; i++) model.table_entry[i].valid = 0;
        model.bump("flush");
      end
    end
    pend_s = s;
    pend_x = x;
    pend_flush = flush_now;
    pend_live = 1;
    @(posedge clk);
  endtask

  task automatic step(input stim_t s);
    expect_t x;
    run_cycle(s, x);
  endtask

  task automatic reset_dut(int cycles);
    stim_t s = idle();
    s.rst = 1;
    for (int i = 0; i < cycles; i++) step(s);
    // Leave one idle cycle, because the read-ahead registers are reset and a
    // record seen in the last reset cycle is lost, as in the intake
    step(idle());
    model.bump("reset");
  endtask

  // Demand one hash and return where the model placed it
  task automatic demand_hash(input bit [9:0] hash, output int entry, output bit allocated);
    stim_t   s = idle();
    expect_t x;
    s.demand = model.make_demand(hash);
    run_cycle(s, x);
    entry = x.entry;
    allocated = x.allocate;
  endtask

  task automatic demand_expect(bit [9:0] hash, int expected_entry, bit expected_alloc);
    int entry;
    bit allocated;
    demand_hash(hash, entry, allocated);
    model.hand_check(entry == expected_entry && allocated == expected_alloc, $sformatf(
                     "hash %h placed in entry %0d alloc %b, hand value %0d alloc %b",
                     hash,
                     entry,
                     allocated,
                     expected_entry,
                     expected_alloc
                     ));
  endtask

  // Apply one evaluation to the entry holding hash and compare with a hand-derived result
  task automatic eval_expect(bit [9:0] hash, yd_verdict_e [Engines-1:0] v, mstates_t expected);
    stim_t   s = idle();
    expect_t x;
    bit      hit;
    int      entry;
    model.model_lookup(hash, hit, entry);
    if (!hit)
      model.fail($sformatf("directed evaluation of hash %h that is not in the table", hash));
    s.eval_result.valid   = 1'b1;
    s.eval_result.entry   = yd_alloc_idx_t'(entry);
    s.eval_result.pc_hash = hash;
    s.eval_result.verdict = v;
    run_cycle(s, x);
    model.hand_check(x.eval_ok, "evaluation was not applied");
    model.hand_check(model.same_states(model.table_entry[entry].st, expected), $sformatf(
                     "states %s after verdicts %p, hand value %s",
                     model.names_of(
                         model.table_entry[entry].st
                     ),
                     v,
                     model.names_of(
                         expected
                     )
                     ));
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  task automatic test_lru_and_back_to_back();
    model.phase = "lru_and_back_to_back";
    $display("phase %s", model.phase);
    reset_dut(2);
    demand_expect(model.hash_of(5, 1), 20, 1);
    demand_expect(model.hash_of(5, 1), 20, 0);
    demand_expect(model.hash_of(5, 2), 21, 1);
    demand_expect(model.hash_of(5, 3), 22, 1);
    demand_expect(model.hash_of(5, 4), 23, 1);
    demand_expect(model.hash_of(5, 1), 20, 0);
    demand_expect(model.hash_of(5, 5), 21, 1);
    demand_expect(model.hash_of(5, 2), 22, 1);
    demand_expect(model.hash_of(5, 3), 23, 1);
    demand_expect(model.hash_of(5, 6), 20, 1);
    // Repeat the pattern with a gap between the demands
    step(idle());
    demand_expect(model.hash_of(5, 6), 20, 0);
    // Back-to-back misses of two PCs of one set, then both hit
    demand_expect(model.hash_of(9, 7), 36, 1);
    demand_expect(model.hash_of(9, 8), 37, 1);
    demand_expect(model.hash_of(9, 7), 36, 0);
    demand_expect(model.hash_of(9, 8), 37, 0);
    step(idle());
  endtask

  // A flush forgets every PC: the next demand of each one allocates again
  task automatic test_flush();
    bit [9:0] p;
    stim_t    s;
    expect_t  x;
    model.phase = "flush";
    $display("phase %s", model.phase);
    reset_dut(2);
    for (int i = 0; i < 12; i++) demand_expect(model.hash_of(i % 6, i), (i % 6) * 4 + i / 6, 1);

    // Use a tag that none of the twelve PCs above holds in set 3
    p = model.hash_of(3, 40);
    demand_expect(p, 3 * 4 + 2, 1);
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE),
                model.st4(model.ia(0), model.ib(0), model.ib(0), model.ib(0)));
    flush_now = 1;
    step(idle());
    flush_now = 0;
    for (int e = 0; e < Entries; e++) begin
      model.hand_check(!model.table_entry[e].valid, $sformatf("entry %0d valid after the flush", e));
    end

    // An epoch result for a flushed entry finds no match and is discarded
    s = idle();
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = yd_alloc_idx_t'(3 * 4 + 2);
    s.eval_result.pc_hash = p;
    s.eval_result.verdict = model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_HIGH, YD_VERDICT_HIGH,
                                     YD_VERDICT_HIGH);
    run_cycle(s, x);
    model.hand_check(!x.eval_ok, "an epoch result applied to a flushed entry");

    // The same PCs allocate again from way 0, with every state UI
    demand_expect(p, 3 * 4 + 0, 1);
    model.hand_check(model.same_states(model.table_entry[3*4+0].st, model.all_ui()),
                     "states after the flush are not all UI");
    demand_expect(model.hash_of(0, 0), 0, 1);
    demand_expect(model.hash_of(0, 6), 1, 1);
    demand_expect(model.hash_of(0, 0), 0, 0);

    // Entry 14 still holds the states of the flushed PC. Its allocation must
    // report them as UI, which the per-cycle check of update_o compares.
    demand_expect(model.hash_of(3, 41), 3 * 4 + 1, 1);
    model.hand_check(!model.same_states(model.table_entry[3*4+2].st, model.all_ui()),
                     "entry 14 lost the states of the flushed PC");
    demand_expect(model.hash_of(3, 42), 3 * 4 + 2, 1);
    step(idle());
  endtask

  task automatic test_transitions();
    bit [9:0] p = model.hash_of(2, 33);
    int entry;
    bit allocated;
    model.phase = "transitions";
    $display("phase %s", model.phase);
    reset_dut(2);
    demand_hash(p, entry, allocated);

    // Temporal and stream qualify together
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_HIGH
                ), model.st4(model.ia(0), model.ib(0), model.ib(0), model.ib(0)));
    // Climb to IA 5 and hold there
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(1), model.ib(0), model.ib(0), model.ib(0)));
    for (int m = 2; m <= 5; m++) begin
      eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_HIGH, YD_VERDICT_MID, YD_VERDICT_LOW
                  ), model.st4(model.ia(m), model.ib(0), model.ib(0), model.ib(0)));
    end
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(5), model.ib(0), model.ib(0), model.ib(0)));
    // Step down on MID and LOW, hold on NONE
    eval_expect(p, model.verdicts(YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(4), model.ib(0), model.ib(0), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_LOW, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(3), model.ib(0), model.ib(0), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(3), model.ib(0), model.ib(0), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(2), model.ib(0), model.ib(0), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_LOW, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(1), model.ib(0), model.ib(0), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(0), model.ib(0), model.ib(0), model.ib(0)));
    // IA 0 falls with nothing aggressive left, so every IB 0 engine revives
    eval_expect(p, model.verdicts(YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ui(), model.ui(), model.ui(), model.ui()));
    // Temporal promoted alone
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_HIGH
                ), model.st4(model.ib(0), model.ib(0), model.ib(0), model.ia(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_LOW
                ), model.st4(model.ui(), model.ui(), model.ui(), model.ui()));
    // LOW blocks at IB -8, MID and NONE stay UI without an aggressive engine
    eval_expect(p, model.verdicts(YD_VERDICT_LOW, YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_NONE),
                model.st4(model.ib(8), model.ui(), model.ui(), model.ui()));
    // Count back up one per epoch; IB -1 reaches IB 0 and is not revived in that update
    for (int k = 7; k >= 0; k--) begin
      eval_expect(p, model.verdicts(
                  YD_VERDICT_NONE, YD_VERDICT_MID, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                  model.ib(k), model.ui(), model.ui(), model.ui()));
    end
    // Ninth epoch close after the block
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ui(), model.ui(), model.ui(), model.ui()));
    // Two engines promote, temporal is held and blocked, MID blocks
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_HIGH, YD_VERDICT_MID, YD_VERDICT_HIGH
                ), model.st4(model.ia(0), model.ia(0), model.ib(0), model.ib(0)));
    // IA 0 falls while another stays aggressive, so it blocks at IB 0
    eval_expect(p, model.verdicts(YD_VERDICT_MID, YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ib(0), model.ia(1), model.ib(0), model.ib(0)));
    // IB 0 holds while an engine is aggressive
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_LOW, YD_VERDICT_HIGH
                ), model.st4(model.ib(0), model.ia(1), model.ib(0), model.ib(0)));
    // Fall from IA 1 to IA 0, then to UI with two IB 0 engines and one at IB -3
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_LOW, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ib(0), model.ia(0), model.ib(0), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_LOW, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ui(), model.ui(), model.ui(), model.ui()));
    eval_expect(p, model.verdicts(YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_LOW, YD_VERDICT_NONE
                ), model.st4(model.ui(), model.ui(), model.ib(8), model.ui()));
    for (int k = 7; k >= 3; k--) begin
      eval_expect(p, model.verdicts(
                  YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_HIGH, YD_VERDICT_NONE), model.st4(
                  model.ui(), model.ui(), model.ib(k), model.ui()));
    end
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_HIGH
                ), model.st4(model.ia(0), model.ib(0), model.ib(2), model.ib(0)));
    eval_expect(p, model.verdicts(YD_VERDICT_LOW, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ui(), model.ui(), model.ib(1), model.ui()));
    step(idle());
  endtask

  // Give the four entries of a set states of their own, apart from each other
  task automatic spread_states(bit [9:0] h[4]);
    eval_expect(h[0], model.verdicts(
                YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                model.ia(0), model.ib(0), model.ib(0), model.ib(0)));
    step(idle());
    eval_expect(h[1], model.verdicts(
                YD_VERDICT_NONE, YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                model.ib(0), model.ia(0), model.ib(0), model.ib(0)));
    step(idle());
    eval_expect(h[2], model.verdicts(
                YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_HIGH, YD_VERDICT_NONE), model.st4(
                model.ib(0), model.ib(0), model.ia(0), model.ib(0)));
    step(idle());
    eval_expect(h[3], model.verdicts(
                YD_VERDICT_LOW, YD_VERDICT_LOW, YD_VERDICT_LOW, YD_VERDICT_LOW), model.st4(
                model.ib(8), model.ib(8), model.ib(8), model.ib(8)));
    step(idle());
  endtask

  function automatic stim_t eval_stim(bit [9:0] hash, int entry, yd_verdict_e v);
    stim_t s = idle();
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = yd_alloc_idx_t'(entry);
    s.eval_result.pc_hash = hash;
    s.eval_result.verdict = model.verdicts(v, v, v, v);
    return s;
  endfunction

  // A state read of the set written in the same cycle. The register file
  // returns no defined word for it, so the table must take the written word.
  task automatic test_state_collisions();
    bit [9:0] h[4];
    stim_t s;
    expect_t x;
    model.phase = "state_collisions";
    $display("phase %s", model.phase);
    reset_dut(2);
    for (int i = 0; i < 4; i++) h[i] = model.hash_of(11, 20 + i);
    for (int i = 0; i < 4; i++) demand_expect(h[i], 44 + i, 1);
    spread_states(h);

    // Lookup copy: an epoch write of the set while the next demand's read of
    // it is launched
    run_cycle(eval_stim(h[0], 44, YD_VERDICT_HIGH), x);
    model.hand_check(x.eval_ok, "epoch result of entry 44 not applied");
    for (int i = 1; i < 4; i++) begin
      s = idle();
      s.demand = model.make_demand(h[i]);
      run_cycle(s, x);
      model.hand_check(!x.allocate && x.entry == 44 + i, "demand beside a state write missed");
      run_cycle(eval_stim(h[0], 44, YD_VERDICT_MID), x);
    end
    step(idle());

    // Update copy: back-to-back epoch results of one set, each read launched
    // in the cycle of the write before it
    run_cycle(eval_stim(h[1], 45, YD_VERDICT_HIGH), x);
    run_cycle(eval_stim(h[2], 46, YD_VERDICT_HIGH), x);
    run_cycle(eval_stim(h[3], 47, YD_VERDICT_NONE), x);
    run_cycle(eval_stim(h[0], 44, YD_VERDICT_LOW), x);
    model.bump("state_read_collision");

    // Read every way back
    step(idle());
    for (int i = 0; i < 4; i++) begin
      s = idle();
      s.demand = model.make_demand(h[i]);
      run_cycle(s, x);
    end
    step(idle());
  endtask

  // Hold the table without records for many cycles while results change a set,
  // then demand it. The gates stay closed and no read is launched in the gap.
  task automatic test_stale_word();
    bit [9:0] h[4];
    stim_t s;
    expect_t x;
    model.phase = "stale_word";
    $display("phase %s", model.phase);
    reset_dut(2);
    for (int i = 0; i < 4; i++) h[i] = model.hash_of(6, 30 + i);
    for (int i = 0; i < 4; i++) demand_expect(h[i], 24 + i, 1);
    spread_states(h);
    for (int c = 0; c < 60; c++) begin
      if (c == 20) run_cycle(eval_stim(h[1], 25, YD_VERDICT_HIGH), x);
      else if (c == 40) run_cycle(eval_stim(h[3], 27, YD_VERDICT_HIGH), x);
      else step(idle());
    end
    for (int i = 3; i >= 0; i--) begin
      s = idle();
      s.demand = model.make_demand(h[i]);
      run_cycle(s, x);
      model.hand_check(!x.allocate && x.entry == 24 + i, "demand after the gap missed");
    end
    model.bump("stale_word_gap");
    step(idle());
  endtask

  // A flip stored with an epoch result fails the next read of its way in
  // either copy. The lookup routes the demand as all UI and allocates the way
  // again, and the update read resets every failing way to all UI.
  task automatic test_parity();
    bit [9:0] h[4];
    stim_t s;
    expect_t x;
    model.phase = "parity";
    $display("phase %s", model.phase);
    reset_dut(2);
    for (int i = 0; i < 4; i++) h[i] = model.hash_of(13, 50 + i);
    for (int i = 0; i < 4; i++) demand_expect(h[i], 52 + i, 1);
    spread_states(h);

    // Lookup copy
    s = eval_stim(h[0], 52, YD_VERDICT_HIGH);
    s.inject = 1;
    run_cycle(s, x);
    model.hand_check(x.eval_ok && x.taken, "the flip did not ride on the epoch write");
    step(idle());
    s = idle();
    s.demand = model.make_demand(h[0]);
    run_cycle(s, x);
    model.hand_check(x.hit_lost && x.allocate && x.entry == 52 && x.par_valid && x.par_index == 13,
                     "a failing hit was not allocated again and reported");
    for (int e = 0; e < Engines; e++) begin
      model.hand_check(x.route.eng[e].train && x.route.eng[e].level == 0,
                       "a failing hit does not route as UI");
    end
    // The update copy holds the flip too, but the way holds no word now
    run_cycle(eval_stim(h[0], 52, YD_VERDICT_HIGH), x);
    model.hand_check(x.eval_ok && x.lost == '0 && !x.par_valid,
                     "a word of an allocated way failed on the update read");
    step(idle());

    // Update copy, the result's own way
    s = eval_stim(h[1], 53, YD_VERDICT_HIGH);
    s.inject = 1;
    run_cycle(s, x);
    model.hand_check(x.taken, "the second flip was not taken");
    step(idle());
    run_cycle(eval_stim(h[1], 53, YD_VERDICT_HIGH), x);
    model.hand_check(!x.eval_ok && x.lost == Entries'(1) << 53 && x.par_index == 13,
                     "a result for a failing way was applied");
    s = idle();
    s.demand = model.make_demand(h[1]);
    run_cycle(s, x);
    model.hand_check(!x.allocate && model.same_states(model.table_entry[53].st, model.all_ui()),
                     "the lost way does not hit as all UI");

    // Update copy, another way of the set
    s = eval_stim(h[2], 54, YD_VERDICT_HIGH);
    s.inject = 1;
    run_cycle(s, x);
    step(idle());
    run_cycle(eval_stim(h[3], 55, YD_VERDICT_NONE), x);
    model.hand_check(x.eval_ok && x.lost == Entries'(1) << 54,
                     "a failing way beside the result was not reset");

    // A read launched in the write cycle takes the written word
    s = eval_stim(h[3], 55, YD_VERDICT_HIGH);
    s.inject = 1;
    run_cycle(s, x);
    s = idle();
    s.demand = model.make_demand(h[3]);
    run_cycle(s, x);
    model.hand_check(!x.hit_lost && !x.allocate, "a forwarded word failed");
    s = idle();
    s.demand = model.make_demand(h[3]);
    run_cycle(s, x);
    model.hand_check(x.hit_lost, "the flipped word did not fail after the forward");
    step(idle());
  endtask

  task automatic test_collisions();
    bit [9:0] h[6];
    int entry;
    bit allocated;
    stim_t s;
    expect_t x;
    model.phase = "collisions";
    $display("phase %s", model.phase);
    reset_dut(2);
    for (int i = 0; i < 6; i++) h[i] = model.hash_of(7, 10 + i);
    for (int i = 0; i < 4; i++) demand_expect(h[i], 28 + i, 1);
    eval_expect(h[0], model.verdicts(
                YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                model.ia(0), model.ib(0), model.ib(0), model.ib(0)));

    // Allocation over h[0] meets an evaluation of h[0]: allocation wins
    s = idle();
    s.demand = model.make_demand(h[4]);
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = 6'd28;
    s.eval_result.pc_hash = h[0];
    s.eval_result.verdict =
        model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE);
    run_cycle(s, x);
    model.hand_check(x.allocate && x.entry == 28 && !x.eval_ok,
                     "allocation must win over evaluation");
    model.hand_check(model.same_states(model.table_entry[28].st, model.all_ui()),
                     "allocated entry must be all UI");
    // The late evaluation of h[0] is stale now
    s = idle();
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = 6'd28;
    s.eval_result.pc_hash = h[0];
    s.eval_result.verdict =
        model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE);
    run_cycle(s, x);
    model.hand_check(!x.eval_ok, "stale evaluation must be discarded");

    // Allocation over h[1] meets a dead reset of h[1]
    eval_expect(h[1], model.verdicts(
                YD_VERDICT_NONE, YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                model.ib(0), model.ia(0), model.ib(0), model.ib(0)));
    s = idle();
    s.demand = model.make_demand(h[5]);
    s.dead_reset.valid = 1'b1;
    s.dead_reset.entry = 6'd29;
    s.dead_reset.pc_hash = h[1];
    run_cycle(s, x);
    model.hand_check(x.allocate && x.entry == 29 && !x.dead_ok,
                     "allocation must win over dead reset");

    // Dead reset and evaluation of one entry: dead reset wins
    eval_expect(h[2], model.verdicts(
                YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_HIGH, YD_VERDICT_NONE), model.st4(
                model.ib(0), model.ib(0), model.ia(0), model.ib(0)));
    s = idle();
    s.dead_reset.valid = 1'b1;
    s.dead_reset.entry = 6'd30;
    s.dead_reset.pc_hash = h[2];
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = 6'd30;
    s.eval_result.pc_hash = h[2];
    s.eval_result.verdict =
        model.verdicts(YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_HIGH, YD_VERDICT_NONE);
    run_cycle(s, x);
    model.hand_check(x.dead_ok && !x.eval_ok, "dead reset must win over evaluation");
    model.hand_check(model.same_states(model.table_entry[30].st, model.all_ui()),
                     "dead reset must leave all UI");

    // A stale dead reset leaves the evaluation of the same entry in place
    eval_expect(h[3], model.verdicts(
                YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                model.ia(0), model.ib(0), model.ib(0), model.ib(0)));
    s = idle();
    s.dead_reset.valid = 1'b1;
    s.dead_reset.entry = 6'd31;
    s.dead_reset.pc_hash = model.hash_of(7, 60);
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = 6'd31;
    s.eval_result.pc_hash = h[3];
    s.eval_result.verdict =
        model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE);
    run_cycle(s, x);
    model.hand_check(!x.dead_ok && x.eval_ok, "stale dead reset must not block the evaluation");

    // Allocation, dead reset and evaluation of three entries in one cycle
    demand_hash(model.hash_of(8, 1), entry, allocated);
    demand_hash(model.hash_of(9, 1), entry, allocated);
    s = idle();
    s.demand = model.make_demand(model.hash_of(10, 1));
    s.dead_reset.valid = 1'b1;
    s.dead_reset.entry = 6'd32;
    s.dead_reset.pc_hash = model.hash_of(8, 1);
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = 6'd36;
    s.eval_result.pc_hash = model.hash_of(9, 1);
    s.eval_result.verdict =
        model.verdicts(YD_VERDICT_LOW, YD_VERDICT_HIGH, YD_VERDICT_MID, YD_VERDICT_HIGH);
    run_cycle(s, x);
    model.hand_check(x.allocate && x.dead_ok && x.eval_ok, "three changes in one cycle");
    model.hand_check(
        model.same_states(
        model.table_entry[36].st, model.st4(model.ib(8), model.ia(0), model.ib(0), model.ib(0))),
        "evaluation beside an allocation and a dead reset");

    // Evaluation and dead reset of an invalid entry
    s = idle();
    s.eval_result.valid = 1'b1;
    s.eval_result.entry = 6'd60;
    s.eval_result.pc_hash = model.hash_of(15, 0);
    s.dead_reset.valid = 1'b1;
    s.dead_reset.entry = 6'd61;
    s.dead_reset.pc_hash = model.hash_of(15, 0);
    run_cycle(s, x);
    model.hand_check(!x.eval_ok && !x.dead_ok, "updates of invalid entries must be discarded");
    step(idle());
  endtask

  task automatic test_routing();
    bit [9:0] p = model.hash_of(4, 3);
    int entry;
    bit allocated;
    stim_t s;
    expect_t x;
    model.phase = "routing";
    $display("phase %s", model.phase);
    reset_dut(2);
    demand_hash(p, entry, allocated);

    // UI routing at the conservative degree
    s = idle();
    s.demand = model.make_demand(p);
    run_cycle(s, x);
    for (int e = 0; e < Engines; e++) begin
      model.hand_check(
          x.route.eng[e].train && x.route.eng[e].degree == 4'd3 && x.route.eng[e].level == 0,
          "UI routes at degree 3, level 0");
    end

    // IA 5 on stream, IB 0 elsewhere
    eval_expect(p, model.verdicts(YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE
                ), model.st4(model.ia(0), model.ib(0), model.ib(0), model.ib(0)));
    for (int m = 1; m <= 5; m++) begin
      eval_expect(p, model.verdicts(
                  YD_VERDICT_HIGH, YD_VERDICT_NONE, YD_VERDICT_NONE, YD_VERDICT_NONE), model.st4(
                  model.ia(m), model.ib(0), model.ib(0), model.ib(0)));
    end
    s = idle();
    s.demand = model.make_demand(p);
    run_cycle(s, x);
    model.hand_check(
        x.route.eng[0].train && x.route.eng[0].degree == 4'd9 && x.route.eng[0].level == 3'd6,
        "IA 5 at c = 3 routes at degree 9, level 6");
    for (int e = 1; e < Engines; e++)
      model.hand_check(!x.route.eng[e].train, "IB engines do not train");

    // Conservative degree 5 makes c + 6 = 11, clamped to 9
    s.cfg.cons_degree = 4'd5;
    run_cycle(s, x);
    model.hand_check(x.route.eng[0].degree == 4'd9, "clamp at 9");

    // Throttle cap and congestion clamp
    s.cfg.cons_degree = 4'd3;
    s.caps[0] = 4'd2;
    run_cycle(s, x);
    model.hand_check(x.route.eng[0].degree == 4'd2, "throttle cap 2");
    s.caps[0] = 4'd9;
    s.congestion = 4'd4;
    run_cycle(s, x);
    model.hand_check(x.route.eng[0].degree == 4'd4, "congestion clamp 4");
    s.congestion = 4'd0;
    run_cycle(s, x);
    model.hand_check(x.route.eng[0].degree == 4'd1, "degree never below 1");
    s.congestion = 4'd9;

    // Bypass trains every enabled engine at clamp(c), level 0, disabled ones never
    s.cfg.bypass = 1'b1;
    s.cfg.engine_en = 4'b1011;
    s.caps[3] = 4'd2;
    run_cycle(s, x);
    model.hand_check(
        x.route.eng[0].train && x.route.eng[0].degree == 4'd3 && x.route.eng[0].level == 0,
        "bypass on an aggressive engine");
    model.hand_check(x.route.eng[1].train && x.route.eng[1].degree == 4'd3,
                     "bypass on a blocked engine");
    model.hand_check(!x.route.eng[2].train && x.route.eng[2].degree == 0,
                     "disabled engine in bypass");
    model.hand_check(x.route.eng[3].train && x.route.eng[3].degree == 4'd2, "bypass with a cap");

    // Disabled engine outside bypass
    s.cfg.bypass = 1'b0;
    s.cfg.engine_en = 4'b1110;
    run_cycle(s, x);
    model.hand_check(!x.route.eng[0].train, "disabled aggressive engine");
    step(idle());
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------


  task automatic random_phase(profile_t p, int unsigned seed);
    bit    [9:0] last_hash = '0;
    bit          last_valid = 0;
    bit          inject_armed = 0;
    stim_t       s;
    expect_t     x;
    model.phase = p.name;
    model.seed_rng(seed);
    $display("phase %s, seed %0d, %0d cycles", p.name, seed, p.cycles);
    reset_dut(1 + model.rand_below(3));
    s = idle();
    for (int c = 0; c < p.cycles; c++) begin
      bit hit;
      int alloc_entry;
      bit allocating;
      if (p.random_cfg && model.rand_below(64) == 0) s = model.random_cfg(s);
      s.rst = 0;
      s.record_only = 0;
      s.demand = '0;
      s.eval_result = '0;
      s.dead_reset = '0;

      // Demand, often repeating the previous PC
      if (int'(model.rand_below(100)) < p.demand_pct) begin
        bit [9:0] hash;
        if (last_valid && int'(model.rand_below(100)) < p.repeat_pct) hash = last_hash;
        else
          hash = model.hash_of(
              int'(model.rand_below(p.hot_sets)), int'(model.rand_below(p.tags_per_set))
          );
        s.demand   = model.make_demand(hash);
        last_hash  = hash;
        last_valid = 1;
      end else begin
        last_valid = 0;
        // A record that the intake suppressed opens the gates of its set
        if (model.rand_below(2) == 0) begin
          s.record_only = 1;
          s.demand = model.make_demand(model.hash_of(int'(model.rand_below(p.hot_sets)),
                                                     int'(model.rand_below(p.tags_per_set))));
          s.demand.valid = 1'b0;
          model.bump("record_without_demand");
        end
      end
      allocating  = 0;
      alloc_entry = 0;
      if (s.demand.valid) begin
        model.model_lookup(s.demand.pc_hash, hit, alloc_entry);
        allocating = !hit;
      end

      // Dead reset, then evaluation
      if (int'(model.rand_below(100)) < p.dead_pct) begin
        s.dead_reset.valid = 1'b1;
        model.pick_target(p, allocating, alloc_entry, 0, 0, s.dead_reset.entry,
                          s.dead_reset.pc_hash);
      end
      if (int'(model.rand_below(100)) < p.eval_pct) begin
        s.eval_result.valid = 1'b1;
        model.pick_target(p, allocating, alloc_entry, s.dead_reset.valid, int'(s.dead_reset.entry),
                          s.eval_result.entry, s.eval_result.pc_hash);
        for (int e = 0; e < Engines; e++) s.eval_result.verdict[e] = model.pick_verdict(p);
      end

      // Arm a parity flip now and then, held until an epoch write takes it
      if (!inject_armed && model.rand_below(300) == 0) inject_armed = 1;
      s.inject = inject_armed;

      // Reset in mid-traffic
      if (int'(model.rand_below(10_000)) < p.reset_per_10k) begin
        int reset_cycles = 1 + int'(model.rand_below(3));
        s.rst = 1;
        s.inject = 0;
        model.bump("reset_mid_traffic");
        for (int i = 0; i < reset_cycles; i++) step(s);
        s.rst = 0;
        last_valid = 0;
        step(idle());
        continue;
      end
      run_cycle(s, x);
      if (x.taken) inject_armed = 0;
    end
    step(idle());
  endtask

  // ---------------------------------------------------------------------------
  // Exhaustive check of the transition function over every legal state and verdict
  // ---------------------------------------------------------------------------

  task automatic sweep_transition();
    logic [4:0] legal[16];
    int n = 0;
    longint checked = 0;
    model.phase = "transition_sweep";
    $display("phase %s", model.phase);
    legal[n++] = 5'd0;
    for (int m = 0; m <= 5; m++) legal[n++] = 5'(8 + m);
    for (int k = 0; k <= 8; k++) legal[n++] = 5'(16 + k);
    for (int code = 0; code < (1 << 16); code++) begin
      mstates_t cur;
      yd_state_e [Engines-1:0] cur_packed;
      for (int e = 0; e < Engines; e++) begin
        cur[e] = model.decode(legal[(code>>(4*e))&15]);
        cur_packed[e] = yd_state_e'(legal[(code>>(4*e))&15]);
      end
      for (int vcode = 0; vcode < 256; vcode++) begin
        yd_verdict_e [Engines-1:0] v;
        yd_state_e [Engines-1:0] got;
        mstates_t expected;
        for (int e = 0; e < Engines; e++) v[e] = yd_verdict_e'((vcode >> (2 * e)) & 3);
        got = u_dut.next_states(cur_packed, v);
        model.model_transition(cur, v, expected, 0);
        for (int e = 0; e < Engines; e++) begin
          if (got[e] !== model.encode(expected[e]))
            model.fail($sformatf(
                       "transition of %s with verdicts %p gave %h for engine %0d, expected %s",
                       model.names_of(
                           cur
                       ),
                       v,
                       got[e],
                       e,
                       model.name_of(
                           expected[e]
                       )
                       ));
        end
        checked++;
      end
    end
    $display("transition sweep: %0d state and verdict combinations checked", checked);
    model.hand_check(checked == 64'd16777216, "sweep size");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    profile_t profiles[4];
    string required[$];
    string missing;

    seed = 1;
    missing = "";
    void'($value$plusargs("SEED=%d", seed));
    $display("tb_alloc_table: seed %0d", seed);

    base_stim.rst = 0;
    base_stim.cfg = default_cfg();
    base_stim.caps = {4'd9, 4'd9, 4'd9, 4'd9};
    base_stim.congestion = 4'd9;
    base_stim.demand = '0;
    base_stim.eval_result = '0;
    base_stim.dead_reset = '0;

    // Start from random state with reset asserted
    rst_n = 1'b0;
    cfg = base_stim.cfg;
    demand = '0;
    caps = base_stim.caps;
    congestion = base_stim.congestion;
    eval_result = '0;
    dead_reset = '0;
    model.model_reset();
    prev_valid = 0;

    test_lru_and_back_to_back();
    test_flush();
    test_transitions();
    test_collisions();
    test_state_collisions();
    test_stale_word();
    test_routing();
    test_parity();

    profiles[0] = '{"random_mixed", 20000, 70, 40, 5, 15, 6, 8, '{3, 3, 2, 2}, 0, 3};
    profiles[1] = '{"random_climb", 20000, 60, 60, 2, 10, 16, 5, '{2, 6, 1, 1}, 0, 2};
    profiles[2] = '{"random_block", 15000, 60, 60, 3, 10, 16, 5, '{4, 1, 1, 4}, 0, 2};
    profiles[3] = '{"random_config", 20000, 80, 40, 8, 20, 4, 10, '{3, 3, 2, 2}, 1, 4};
    foreach (profiles[i]) random_phase(profiles[i], seed * 16 + i);

    sweep_transition();

    // Every transition and corner must have been applied through the table
    required = '{
        "ui_high_promote",
        "ui_low_ib8",
        "ui_mid_stay",
        "ui_none_stay",
        "ui_mid_ib0",
        "ui_none_ib0",
        "temporal_held_by_candidate",
        "temporal_held_to_ib0",
        "temporal_promoted_alone",
        "ia_up_0",
        "ia_up_1",
        "ia_up_2",
        "ia_up_3",
        "ia_up_4",
        "ia5_high_hold",
        "ia_down_1",
        "ia_down_2",
        "ia_down_3",
        "ia_down_4",
        "ia_down_5",
        "ia_down_mid",
        "ia_down_low",
        "ia0_fall_ui",
        "ia0_fall_ib0",
        "ia_none_hold",
        "ib_count_1",
        "ib_count_2",
        "ib_count_3",
        "ib_count_4",
        "ib_count_5",
        "ib_count_6",
        "ib_count_7",
        "ib_count_8",
        "ib0_hold",
        "ib0_revive",
        "ib1_to_ib0_no_revive",
        "alloc_evict",
        "alloc_invalid_way",
        "lookup_hit",
        "back_to_back_hit",
        "alloc_beats_eval",
        "alloc_beats_dead",
        "dead_beats_eval",
        "three_changes_one_cycle",
        "eval_discarded_stale",
        "dead_discarded_stale",
        "route_disabled",
        "route_bypass_blocked",
        "route_aggressive",
        "route_blocked",
        "clamp_nine",
        "clamp_cap",
        "clamp_congestion",
        "clamp_min_one",
        "reset_mid_traffic",
        "record_without_demand",
        "state_read_collision",
        "stale_word_gap",
        "parity_flip_stored",
        "parity_lookup_lost",
        "parity_lookup_forwarded",
        "parity_lookup_no_word",
        "parity_result_lost",
        "parity_other_way_lost"
    };
    foreach (required[i]) begin
      if (!model.cov.exists(required[i])) missing = {missing, " ", required[i]};
    end
    foreach (model.cov[bin]) $display("  cover %-28s %0d", bin, model.cov[bin]);
    if (missing != "") model.fail({"cover points never reached:", missing});

    // Check the last stimulus
    step(idle());
    step(idle());
    $display("PASS alloc_table");
    $finish;
  end

endmodule
