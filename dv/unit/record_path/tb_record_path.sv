// Record path testbench: allocation table, sample table and epoch evaluator
// Plusargs: +SEED=<n> seeds the random phases (default 1).

module tb_record_path;
  import yd_pkg::*;

  localparam int unsigned MaxCycles = 1_500_000;
  localparam int unsigned Entries = YD_ALLOC_ENTRIES;
  localparam int unsigned Sets = YD_ALLOC_SETS;
  localparam int unsigned Ways = YD_ALLOC_WAYS;
  localparam int unsigned Engines = YD_NUM_ENGINES;
  localparam int unsigned QueueDepth = YD_EVAL_QUEUE_DEPTH;
  localparam int unsigned MaxEvalLatency = 16;
  localparam int Temporal = int'(YD_ENG_TEMPORAL);
  localparam int Stride = int'(YD_ENG_STRIDE);
  localparam int Stream = int'(YD_ENG_STREAM);
  localparam int Spatial = int'(YD_ENG_SPATIAL);

  typedef yd_state_e [Engines-1:0] states_t;
  typedef yd_verdict_e [Engines-1:0] verdicts_t;
  typedef int counts_t[Engines];

  // Transitions the run must show at least once
  typedef enum int {
    TR_UI_HIGH_PROMOTE,
    TR_UI_LOW_BLOCK,
    TR_UI_MID_STAY,
    TR_UI_NONE_STAY,
    TR_UI_TO_IB0,
    TR_TEMPORAL_HELD,
    TR_TEMPORAL_PROMOTE,
    TR_IA_HIGH_UP,
    TR_IA5_HIGH_HOLD,
    TR_IA_MID_DOWN,
    TR_IA_LOW_DOWN,
    TR_IA0_TO_UI,
    TR_IA0_TO_IB0,
    TR_IA_NONE_HOLD,
    TR_IB_COUNT_UP,
    TR_IB0_HOLD,
    TR_IB0_REVIVE,
    TR_DEAD_RESET,
    TR_COUNT
  } transition_e;

  // Allocation table entry of the model
  typedef struct {
    bit                        valid;
    logic [YD_ALLOC_TAG_W-1:0] tag;
    states_t                   state;
  } alloc_entry_t;

  // Sample table entry of the model
  typedef struct {
    int issued[Engines];
    int confirmed[Engines];
    int demand_count;
    int dead_count;
    bit flag;
  } sample_entry_t;

  // Evaluation in flight, with the model's verdicts
  typedef struct {
    yd_epoch_snap_t snap;
    verdicts_t      verdict;
    longint         pop_cycle;
  } eval_t;

  // Sample demand and routed demand the model expects one cycle later
  typedef struct {
    bit         valid;
    yd_demand_t demand;
    yd_route_t  route;
    int         entry;
    bit         has_ia;
    bit         alloc;
  } lookup_t;

  // Report waiting for its port
  typedef struct {
    yd_pc_hash_t hash;
    int          engine;
    longint      due;
  } report_t;

  // Traffic profile of one PC
  typedef struct {
    yd_pc_hash_t hash;
    int          issue_rate[Engines];
    int          accuracy[Engines];
    int          filter_rate;
  } profile_t;

  logic clk_i;
  logic rst_ni;
  yd_cfg_t cfg_i;
  yd_demand_t demand_i;
  yd_degree_t [Engines-1:0] degree_cap_i;
  yd_degree_t congestion_clamp_i;
  yd_pc_engine_report_t confirm_i;
  yd_pc_report_t filter_report_i;
  yd_pc_engine_report_t issue_report_i;

  // The allocation table reads a demand's set a cycle ahead, so the stimulus is
  // prepared one cycle before the units see it
  yd_demand_t demand_early;
  yd_pc_engine_report_t confirm_early;
  yd_pc_report_t filter_report_early;
  yd_pc_engine_report_t issue_report_early;
  logic eval_next_valid;
  yd_alloc_idx_t eval_next_entry;

  always @(posedge clk_i) begin
    demand_i <= demand_early;
    confirm_i <= confirm_early;
    filter_report_i <= filter_report_early;
    issue_report_i <= issue_report_early;
  end

  logic [YD_NUM_ENGINES-1:0] lookup_train;
  yd_routed_t routed;
  yd_sample_demand_t sample_demand;
  yd_alloc_idx_t lookup_entry;
  logic sample_alloc;
  logic [Entries-1:0] tag_valid;
  logic [Entries-1:0][YD_ALLOC_TAG_W-1:0] tag;
  yd_state_update_t [YD_UPD_DEAD:YD_UPD_ALLOC] update;
  logic evt_alloc_miss;
  logic snap_valid;
  logic snap_ready;
  yd_epoch_snap_t snap;
  yd_dead_reset_t dead_reset;
  logic evt_epoch_postponed;
  logic evt_dead_reset;
  logic evt_dead_applied;
  yd_eval_result_t eval_result;

  // Entries whose states failed parity, cleared in the sample table
  logic [YD_ALLOC_ENTRIES-1:0] state_lost;

  yd_alloc_table u_alloc_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .next_valid_i      (demand_early.valid),
      .next_pc_i         (demand_early.pc),
      .demand_i          (demand_i),
      .degree_cap_i      (degree_cap_i),
      .congestion_clamp_i(congestion_clamp_i),
      .eval_next_valid_i (eval_next_valid),
      .eval_next_entry_i (eval_next_entry),
      .eval_result_i     (eval_result),
      .dead_reset_i      (dead_reset),
      .flush_i           (1'b0),
      .lookup_entry_o    (lookup_entry),
      .lookup_train_o    (lookup_train),
      .routed_o          (routed),
      .sample_demand_o   (sample_demand),
      .sample_alloc_o    (sample_alloc),
      .tag_valid_o       (tag_valid),
      .tag_o             (tag),
      .evt_alloc_miss_o  (evt_alloc_miss),
      .evt_dead_reset_o  (evt_dead_applied),
      .state_lost_o      (state_lost),
      .par_inject_i      (1'b0),
      .par_inject_taken_o(),
      .par_error_o       ()
  );

  // Take the state changes from the monitor bound into the table
  assign update = u_alloc_table.u_state_monitor.update_o;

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
      .evt_epoch_postponed_o(evt_epoch_postponed),
      .evt_dead_reset_o     (evt_dead_reset),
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

  // Reference model state
  alloc_entry_t alloc_m[Entries];
  int lru_m[Sets][Ways];  // ways of each set, most recent first
  sample_entry_t sample_m[Entries];
  yd_epoch_snap_t queue_m[$];
  eval_t evals_m[$];
  lookup_t lookup_q;

  // Stimulus
  yd_demand_t next_demand;
  yd_pc_engine_report_t next_confirm;
  yd_pc_report_t next_filter;
  yd_pc_engine_report_t next_issue;
  report_t issue_fifo[$];
  report_t confirm_fifo[$];
  report_t filter_fifo[$];

  // Observations for the scenarios
  longint cycle;
  longint transitions[TR_COUNT];
  bit last_dead;
  yd_pc_hash_t last_dead_hash;
  bit last_epoch_applied;
  yd_pc_hash_t last_epoch_hash;
  bit dead_with_full_queue;
  int applied_by_hash[yd_pc_hash_t];
  int pushed_by_hash[yd_pc_hash_t];
  int postponed_by_hash[yd_pc_hash_t];
  int postpone_streak[yd_pc_hash_t];
  int max_postpone_streak;
  int dead_by_hash[yd_pc_hash_t];
  yd_epoch_snap_t last_snap_by_hash[yd_pc_hash_t];
  longint total_demands;
  longint total_allocs;
  longint total_alloc_events;
  longint total_pushes;
  longint total_postponed;
  longint total_dead;
  longint total_applied;
  longint total_discarded;
  longint total_killed;
  longint total_routes;

  // Free-running clock
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Cycle watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle++;
      if (cycle > MaxCycles) begin
        fail($sformatf("watchdog expired after %0d cycles", cycle));
      end
    end
  end

  task automatic fail(string reason);
    $display("FAIL record_path: %s (cycle %0d)", reason, cycle);
    $fatal(1, "record_path failed");
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      fail(what);
    end
  endtask

  // Reference model

  function automatic bit is_ia(yd_state_e state);
    return state >= YD_ST_IA0 && state <= YD_ST_IA5;
  endfunction

  function automatic bit is_ib(yd_state_e state);
    return state >= YD_ST_IB0 && state <= YD_ST_IB8;
  endfunction

  function automatic int ia_level(yd_state_e state);
    return int'(state) - int'(YD_ST_IA0);
  endfunction

  function automatic int ib_depth(yd_state_e state);
    return int'(state) - int'(YD_ST_IB0);
  endfunction

  function automatic yd_state_e ia_state(int level);
    return yd_state_e'(int'(YD_ST_IA0) + level);
  endfunction

  function automatic yd_state_e ib_state(int depth);
    return yd_state_e'(int'(YD_ST_IB0) + depth);
  endfunction

  function automatic states_t all_ui();
    states_t states;
    for (int engine = 0; engine < Engines; engine++) begin
      states[engine] = YD_ST_UI;
    end
    return states;
  endfunction

  function automatic string states_text(states_t states);
    return $sformatf(
        "stream %s stride %s spatial %s temporal %s",
        states[Stream].name(),
        states[Stride].name(),
        states[Spatial].name(),
        states[Temporal].name()
    );
  endfunction

  // Fail with the states seen beside the states expected
  task automatic fail_states(string what, states_t seen, states_t expected);
    string seen_text;
    string expected_text;
    seen_text = states_text(seen);
    expected_text = states_text(expected);
    fail($sformatf("%s: %s, expected %s", what, seen_text, expected_text));
  endtask

  // Degree after the throttle cap and the congestion clamp
  function automatic int clamp_degree(int degree, int engine);
    int limit;
    limit = degree;
    if (limit > 9) limit = 9;
    if (limit > int'(degree_cap_i[engine])) limit = int'(degree_cap_i[engine]);
    if (limit > int'(congestion_clamp_i)) limit = int'(congestion_clamp_i);
    if (limit < 1) limit = 1;
    return limit;
  endfunction

  // Routing identifier from the states at lookup
  function automatic yd_route_t model_route(states_t states);
    yd_route_t route;
    int base;
    route = '0;
    base  = int'(cfg_i.cons_degree);
    for (int engine = 0; engine < Engines; engine++) begin
      if (!cfg_i.engine_en[engine]) begin
        continue;
      end
      if (cfg_i.bypass || states[engine] == YD_ST_UI) begin
        route.eng[engine].train  = 1'b1;
        route.eng[engine].degree = yd_degree_t'(clamp_degree(base, engine));
      end else if (is_ia(states[engine])) begin
        route.eng[engine].train = 1'b1;
        route.eng[engine].degree =
            yd_degree_t'(clamp_degree(base + ia_level(states[engine]) + 1, engine));
        route.eng[engine].level = yd_level_t'(ia_level(states[engine]) + 1);
      end
    end
    return route;
  endfunction

  // Exact comparison of confirmed/issued against threshold/256
  function automatic bit ratio_at_least(int confirmed, int issued, int threshold);
    return longint'(confirmed) * 256 >= longint'(threshold) * longint'(issued);
  endfunction

  function automatic yd_verdict_e model_verdict(int issued, int confirmed);
    if (issued == 0) return YD_VERDICT_NONE;
    if (ratio_at_least(confirmed, issued, int'(cfg_i.pb))) return YD_VERDICT_HIGH;
    if (!ratio_at_least(confirmed, issued, int'(cfg_i.db))) return YD_VERDICT_LOW;
    return YD_VERDICT_MID;
  endfunction

  // Count one of two transitions
  function automatic void note(bit first, transition_e if_first, transition_e otherwise);
    transition_e kind;
    kind = first ? if_first : otherwise;
    transitions[kind]++;
  endfunction

  // State update of one epoch, steps 1 to 7, counting each transition seen
  function automatic states_t model_epoch(states_t current, verdicts_t verdict, bit count);
    states_t next;
    bit candidate[Engines];
    bit other_active;
    bit any_ia;
    next = current;

    // UI engines: promotion candidates and blocks
    for (int engine = 0; engine < Engines; engine++) begin
      candidate[engine] = 0;
      if (current[engine] == YD_ST_UI) begin
        if (verdict[engine] == YD_VERDICT_HIGH) begin
          candidate[engine] = 1;
        end else if (verdict[engine] == YD_VERDICT_LOW) begin
          next[engine] = YD_ST_IB8;
          if (count) transitions[TR_UI_LOW_BLOCK]++;
        end else if (count) begin
          note(verdict[engine] == YD_VERDICT_MID, TR_UI_MID_STAY, TR_UI_NONE_STAY);
        end
      end
    end

    // Temporal gives way to any other candidate or aggressive engine
    other_active = 0;
    for (int engine = 0; engine < Engines; engine++) begin
      if (engine != Temporal && (candidate[engine] || is_ia(current[engine]))) begin
        other_active = 1;
      end
    end
    if (candidate[Temporal] && other_active) begin
      candidate[Temporal] = 0;
      if (count) transitions[TR_TEMPORAL_HELD]++;
    end else if (candidate[Temporal] && count) begin
      transitions[TR_TEMPORAL_PROMOTE]++;
    end

    for (int engine = 0; engine < Engines; engine++) begin
      if (candidate[engine]) begin
        next[engine] = YD_ST_IA0;
        if (count) transitions[TR_UI_HIGH_PROMOTE]++;
      end
    end

    // Aggressive engines move by one level
    for (int engine = 0; engine < Engines; engine++) begin
      if (is_ia(current[engine])) begin
        case (verdict[engine])
          YD_VERDICT_HIGH: begin
            if (ia_level(current[engine]) < 5) begin
              next[engine] = ia_state(ia_level(current[engine]) + 1);
              if (count) transitions[TR_IA_HIGH_UP]++;
            end else if (count) begin
              transitions[TR_IA5_HIGH_HOLD]++;
            end
          end
          YD_VERDICT_MID, YD_VERDICT_LOW: begin
            if (ia_level(current[engine]) == 0) begin
              next[engine] = YD_ST_UI;
            end else begin
              next[engine] = ia_state(ia_level(current[engine]) - 1);
              if (count) begin
                note(verdict[engine] == YD_VERDICT_MID, TR_IA_MID_DOWN, TR_IA_LOW_DOWN);
              end
            end
          end
          default: begin
            if (count) transitions[TR_IA_NONE_HOLD]++;
          end
        endcase
      end
    end

    // Blocked engines count back toward IB 0
    for (int engine = 0; engine < Engines; engine++) begin
      if (is_ib(current[engine]) && ib_depth(current[engine]) > 0) begin
        next[engine] = ib_state(ib_depth(current[engine]) - 1);
        if (count) transitions[TR_IB_COUNT_UP]++;
      end
    end

    // Block the UI engines beside an aggressive one, or revive IB 0
    any_ia = 0;
    for (int engine = 0; engine < Engines; engine++) begin
      any_ia |= is_ia(next[engine]);
    end
    for (int engine = 0; engine < Engines; engine++) begin
      if (any_ia && next[engine] == YD_ST_UI) begin
        next[engine] = YD_ST_IB0;
        if (count) begin
          note(is_ia(current[engine]), TR_IA0_TO_IB0, TR_UI_TO_IB0);
        end
      end else if (!any_ia && current[engine] == YD_ST_IB0) begin
        next[engine] = YD_ST_UI;
        if (count) transitions[TR_IB0_REVIVE]++;
      end else if (any_ia && current[engine] == YD_ST_IB0 && count) begin
        transitions[TR_IB0_HOLD]++;
      end else if (is_ia(current[engine]) && next[engine] == YD_ST_UI && count) begin
        transitions[TR_IA0_TO_UI]++;
      end
    end
    return next;
  endfunction

  function automatic int set_of(yd_pc_hash_t hash);
    return int'(hash[YD_ALLOC_SET_W-1:0]);
  endfunction

  function automatic logic [YD_ALLOC_TAG_W-1:0] tag_of(yd_pc_hash_t hash);
    return hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W];
  endfunction

  // Entry of the model that holds a PC hash, or -1
  function automatic int model_find(yd_pc_hash_t hash);
    for (int way = 0; way < Ways; way++) begin
      int entry;
      entry = set_of(hash) * Ways + way;
      if (alloc_m[entry].valid && alloc_m[entry].tag == tag_of(hash)) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // Lowest invalid way, else the least recent
  function automatic int model_victim(yd_pc_hash_t hash);
    int set;
    set = set_of(hash);
    for (int way = 0; way < Ways; way++) begin
      if (!alloc_m[set*Ways+way].valid) begin
        return set * Ways + way;
      end
    end
    return set * Ways + lru_m[set][Ways-1];
  endfunction

  // Make a way the most recent of its set
  task automatic model_touch(int entry);
    int set;
    int way;
    int pos;
    set = entry / Ways;
    way = entry % Ways;
    pos = 0;
    while (lru_m[set][pos] != way) pos++;
    for (int idx = pos; idx > 0; idx--) begin
      lru_m[set][idx] = lru_m[set][idx-1];
    end
    lru_m[set][0] = way;
  endtask

  task automatic model_reset();
    for (int entry = 0; entry < Entries; entry++) begin
      alloc_m[entry].valid = 0;
      alloc_m[entry].tag = '0;
      alloc_m[entry].state = all_ui();
      sample_m[entry].demand_count = 0;
      sample_m[entry].dead_count = 0;
      sample_m[entry].flag = 0;
      for (int engine = 0; engine < Engines; engine++) begin
        sample_m[entry].issued[engine] = 0;
        sample_m[entry].confirmed[engine] = 0;
      end
    end
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        lru_m[set][way] = way;
      end
    end
    queue_m.delete();
    evals_m.delete();
    lookup_q = '{valid: 0, demand: '0, route: '0, entry: 0, has_ia: 0, alloc: 0};
    issue_fifo.delete();
    confirm_fifo.delete();
    filter_fifo.delete();
  endtask

  task automatic clear_sample(int entry);
    for (int engine = 0; engine < Engines; engine++) begin
      sample_m[entry].issued[engine] = 0;
      sample_m[entry].confirmed[engine] = 0;
    end
  endtask

  // One increment pair, halving both counters first when either would overflow
  task automatic model_count(int entry, int engine, bit inc_issued, bit inc_confirmed);
    if ((inc_issued && sample_m[entry].issued[engine] == 255) ||
        (inc_confirmed && sample_m[entry].confirmed[engine] == 255)) begin
      sample_m[entry].issued[engine] /= 2;
      sample_m[entry].confirmed[engine] /= 2;
    end
    sample_m[entry].issued[engine] += int'(inc_issued);
    sample_m[entry].confirmed[engine] += int'(inc_confirmed);
  endtask

  // Per-cycle check

  task automatic check_cycle();
    string message;
    lookup_t now;
    int demand_entry;
    int confirm_entry;
    int filter_entry;
    int issue_entry;
    bit flag_seen;
    int dead_next;
    int count_next;
    bit expect_dead;
    bit close_due;
    bit expect_push;
    bit expect_postpone;
    bit queue_full;
    int dead_entry;
    bit result_now;
    eval_t result_eval;
    bit alloc_now;
    int alloc_entry;
    bit dead_apply;
    bit eval_apply;
    int eval_entry;
    states_t eval_next;
    yd_route_t route;

    last_dead = 0;
    last_epoch_applied = 0;

    if (!rst_ni) begin
      if (routed.demand.valid !== 1'b0 || sample_demand.valid !== 1'b0 || snap_valid !== 1'b0 ||
          eval_result.valid !== 1'b0 || tag_valid !== '0) begin
        fail("an output is active during reset");
      end
      model_reset();
      return;
    end

    // Routed demand and sample demand of the previous lookup
    if (routed.demand.valid !== lookup_q.valid || sample_demand.valid !== lookup_q.valid) begin
      fail($sformatf(
           "routed valid %b sample valid %b, expected %b",
           routed.demand.valid,
           sample_demand.valid,
           lookup_q.valid
           ));
    end
    if (lookup_q.valid) begin
      if (routed.demand !== lookup_q.demand || routed.route !== lookup_q.route ||
          routed.entry !== yd_alloc_idx_t'(lookup_q.entry)) begin
        fail($sformatf(
             "routed_o entry %0d route %h, expected entry %0d route %h",
             routed.entry,
             routed.route,
             lookup_q.entry,
             lookup_q.route
             ));
      end
      if (sample_demand.entry !== yd_alloc_idx_t'(lookup_q.entry) ||
          sample_demand.pc_hash !== lookup_q.demand.pc_hash ||
          sample_demand.has_ia !== lookup_q.has_ia || sample_alloc !== lookup_q.alloc) begin
        fail($sformatf(
             "sample demand entry %0d has_ia %b alloc %b, expected %0d %b %b",
             sample_demand.entry,
             sample_demand.has_ia,
             sample_alloc,
             lookup_q.entry,
             lookup_q.has_ia,
             lookup_q.alloc
             ));
      end
    end else if (sample_alloc !== 1'b0) begin
      fail("sample_alloc_o without a sample demand");
    end

    // Tags as the sample table sees them
    for (int entry = 0; entry < Entries; entry++) begin
      if (tag_valid[entry] !== alloc_m[entry].valid ||
          (alloc_m[entry].valid && tag[entry] !== alloc_m[entry].tag)) begin
        fail($sformatf(
             "tag of entry %0d is %b/%h, expected %b/%h",
             entry,
             tag_valid[entry],
             tag[entry],
             alloc_m[entry].valid,
             alloc_m[entry].tag
             ));
      end
    end

    // Lookup of this cycle's demand
    now = '{valid: 0, demand: '0, route: '0, entry: 0, has_ia: 0, alloc: 0};
    alloc_now = 0;
    alloc_entry = -1;
    if (demand_i.valid) begin
      now.valid  = 1;
      now.demand = demand_i;
      now.entry  = model_find(demand_i.pc_hash);
      if (now.entry < 0) begin
        now.entry   = model_victim(demand_i.pc_hash);
        now.alloc   = 1;
        alloc_now   = 1;
        alloc_entry = now.entry;
        now.route   = model_route(all_ui());
      end else begin
        now.route = model_route(alloc_m[now.entry].state);
        for (int engine = 0; engine < Engines; engine++) begin
          now.has_ia |= is_ia(alloc_m[now.entry].state[engine]);
        end
      end
      for (int engine = 0; engine < Engines; engine++) begin
        if (lookup_train[engine] !== now.route.eng[engine].train) begin
          string held;
          held = now.alloc ? "allocation" : states_text(alloc_m[now.entry].state);
          fail($sformatf(
               "lookup train bit %b of engine %0d for hash %h, expected %b (%s)",
               lookup_train[engine],
               engine,
               demand_i.pc_hash,
               now.route.eng[engine].train,
               held
               ));
        end
      end
      total_routes++;
    end

    // Sample table: the lookups see the tags at the start of the cycle
    demand_entry  = lookup_q.valid ? lookup_q.entry : -1;
    confirm_entry = confirm_i.valid ? model_find(confirm_i.pc_hash) : -1;
    filter_entry  = filter_report_i.valid ? model_find(filter_report_i.pc_hash) : -1;
    issue_entry   = issue_report_i.valid ? model_find(issue_report_i.pc_hash) : -1;

    if (snap_valid !== (queue_m.size() > 0)) begin
      fail($sformatf("snap_valid %b with %0d snapshots queued", snap_valid, queue_m.size()));
    end
    if (queue_m.size() > 0 && snap !== queue_m[0]) begin
      fail($sformatf(
           "queue head entry %0d hash %h I %h C %h, expected entry %0d hash %h I %h C %h",
           snap.entry,
           snap.pc_hash,
           snap.issued,
           snap.confirmed,
           queue_m[0].entry,
           queue_m[0].pc_hash,
           queue_m[0].issued,
           queue_m[0].confirmed
           ));
    end
    queue_full = queue_m.size() == QueueDepth;

    expect_dead = 0;
    expect_push = 0;
    expect_postpone = 0;
    dead_next = 0;
    count_next = 0;
    if (demand_entry >= 0) begin
      if (lookup_q.alloc) begin
        sample_m[demand_entry].demand_count = 0;
        sample_m[demand_entry].dead_count = 0;
        sample_m[demand_entry].flag = 0;
        clear_sample(demand_entry);
      end
      flag_seen = sample_m[demand_entry].flag || filter_entry == demand_entry;
      dead_next = sample_m[demand_entry].dead_count;
      if (lookup_q.has_ia) begin
        dead_next   = flag_seen ? 0 : dead_next + 1;
        expect_dead = dead_next >= int'(cfg_i.dead_threshold);
      end
      count_next = sample_m[demand_entry].demand_count + 1;
      close_due = count_next >= int'(cfg_i.epoch_len);
      expect_push = close_due && !expect_dead && !queue_full;
      expect_postpone = close_due && !expect_dead && queue_full;
    end
    if (dead_reset.valid !== expect_dead || evt_dead_reset !== expect_dead) begin
      fail($sformatf("dead reset %b, expected %b", dead_reset.valid, expect_dead));
    end
    if (expect_dead && (dead_reset.entry !== yd_alloc_idx_t'(demand_entry) ||
                        dead_reset.pc_hash !== lookup_q.demand.pc_hash)) begin
      fail("dead reset names the wrong entry");
    end
    if (evt_epoch_postponed !== expect_postpone) begin
      fail($sformatf("epoch postponed %b, expected %b", evt_epoch_postponed, expect_postpone));
    end

    // Snapshot handed to the evaluator
    if (snap_valid && snap_ready) begin
      eval_t eval;
      eval.snap = queue_m.pop_front();
      last_snap_by_hash[eval.snap.pc_hash] = eval.snap;
      eval.pop_cycle = cycle;
      for (int engine = 0; engine < Engines; engine++) begin
        eval.verdict[engine] = model_verdict(eval.snap.issued[engine], eval.snap.confirmed[engine]);
      end
      evals_m.push_back(eval);
    end

    // Evaluation result of this cycle
    result_now = 0;
    if (eval_result.valid) begin
      if (evals_m.size() == 0) begin
        fail($sformatf("evaluation result for entry %0d with none in flight", eval_result.entry));
      end
      result_eval = evals_m.pop_front();
      result_now  = 1;
      if (eval_result.entry !== result_eval.snap.entry ||
          eval_result.pc_hash !== result_eval.snap.pc_hash ||
          eval_result.verdict !== result_eval.verdict) begin
        fail($sformatf(
             "evaluation of entry %0d hash %h verdicts %h, expected %0d %h %h",
             eval_result.entry,
             eval_result.pc_hash,
             eval_result.verdict,
             result_eval.snap.entry,
             result_eval.snap.pc_hash,
             result_eval.verdict
             ));
      end
    end
    if (evals_m.size() > 0 && cycle - evals_m[0].pop_cycle > MaxEvalLatency) begin
      fail($sformatf(
           "no evaluation result for entry %0d within %0d cycles",
           evals_m[0].snap.entry,
           MaxEvalLatency
           ));
    end

    // Dead reset: discard queued snapshots and kill evaluations in flight
    dead_entry = expect_dead ? demand_entry : -1;
    if (expect_dead) begin
      if (queue_full) begin
        for (int idx = 0; idx < queue_m.size(); idx++) begin
          if (int'(queue_m[idx].entry) == dead_entry) begin
            dead_with_full_queue = 1;
          end
        end
      end
      for (int idx = queue_m.size() - 1; idx >= 0; idx--) begin
        if (int'(queue_m[idx].entry) == dead_entry) begin
          queue_m.delete(idx);
          total_discarded++;
        end
      end
      for (int idx = evals_m.size() - 1; idx >= 0; idx--) begin
        if (int'(evals_m[idx].snap.entry) == dead_entry) begin
          evals_m.delete(idx);
          total_killed++;
        end
      end
    end

    // Sample counters
    if (demand_entry >= 0) begin
      yd_pc_hash_t hash;
      hash = lookup_q.demand.pc_hash;
      if (expect_dead) begin
        sample_m[demand_entry].demand_count = 0;
        sample_m[demand_entry].dead_count   = 0;
        clear_sample(demand_entry);
      end else begin
        sample_m[demand_entry].dead_count = dead_next;
        if (expect_push) begin
          yd_epoch_snap_t new_snap;
          new_snap.entry   = yd_alloc_idx_t'(demand_entry);
          new_snap.pc_hash = hash;
          for (int engine = 0; engine < Engines; engine++) begin
            new_snap.issued[engine] = yd_count_t'(sample_m[demand_entry].issued[engine]);
            new_snap.confirmed[engine] = yd_count_t'(sample_m[demand_entry].confirmed[engine]);
          end
          queue_m.push_back(new_snap);
          sample_m[demand_entry].demand_count = 0;
          clear_sample(demand_entry);
          total_pushes++;
          pushed_by_hash[hash]++;
          postpone_streak[hash] = 0;
        end else if (expect_postpone) begin
          sample_m[demand_entry].demand_count = int'(cfg_i.epoch_len);
          total_postponed++;
          postponed_by_hash[hash]++;
          postpone_streak[hash]++;
          if (postpone_streak[hash] > max_postpone_streak) begin
            max_postpone_streak = postpone_streak[hash];
          end
        end else begin
          sample_m[demand_entry].demand_count = count_next;
        end
      end
      sample_m[demand_entry].flag = 0;
    end
    if (filter_entry >= 0 && filter_entry != demand_entry) begin
      sample_m[filter_entry].flag = 1;
    end
    if (issue_entry >= 0 && confirm_entry == issue_entry &&
        confirm_i.engine == issue_report_i.engine) begin
      model_count(issue_entry, int'(issue_report_i.engine), 1, 1);
    end else begin
      if (issue_entry >= 0) model_count(issue_entry, int'(issue_report_i.engine), 1, 0);
      if (confirm_entry >= 0) model_count(confirm_entry, int'(confirm_i.engine), 0, 1);
    end

    // Allocation table updates of this clock edge
    dead_apply = expect_dead && alloc_m[dead_entry].valid && alloc_m[dead_entry].tag ==
        tag_of(lookup_q.demand.pc_hash) && !(alloc_now && alloc_entry == dead_entry);
    eval_entry = result_now ? int'(result_eval.snap.entry) : -1;
    eval_apply = result_now && alloc_m[eval_entry].valid && set_of(result_eval.snap.pc_hash) ==
        eval_entry / Ways && alloc_m[eval_entry].tag == tag_of(result_eval.snap.pc_hash) &&
        !(alloc_now && alloc_entry == eval_entry) && !(dead_apply && dead_entry == eval_entry);

    if (update[YD_UPD_ALLOC].valid !== alloc_now) begin
      fail($sformatf("allocation update %b, expected %b", update[YD_UPD_ALLOC].valid, alloc_now));
    end
    if (alloc_now && (update[YD_UPD_ALLOC].entry !== yd_alloc_idx_t'(alloc_entry) ||
                      update[YD_UPD_ALLOC].pc_hash !== demand_i.pc_hash ||
                      update[YD_UPD_ALLOC].old_state !== alloc_m[alloc_entry].state ||
                      update[YD_UPD_ALLOC].new_state !== all_ui())) begin
      message = $sformatf(
          "allocation update of entry %0d, expected entry %0d",
          update[YD_UPD_ALLOC].entry,
          alloc_entry
      );
      fail_states(message, update[YD_UPD_ALLOC].old_state, alloc_m[alloc_entry].state);
    end
    if (update[YD_UPD_DEAD].valid !== dead_apply) begin
      fail($sformatf("dead reset update %b, expected %b", update[YD_UPD_DEAD].valid, dead_apply));
    end
    if (evt_dead_applied !== dead_apply) begin
      fail($sformatf("dead reset event %b, expected %b", evt_dead_applied, dead_apply));
    end
    if (dead_apply && (update[YD_UPD_DEAD].entry !== yd_alloc_idx_t'(dead_entry) ||
                       update[YD_UPD_DEAD].old_state !== alloc_m[dead_entry].state ||
                       update[YD_UPD_DEAD].new_state !== all_ui())) begin
      fail("dead reset update carries the wrong entry or states");
    end
    if (update[YD_UPD_EPOCH].valid !== eval_apply) begin
      fail($sformatf(
           "epoch update %b, expected %b (result %b)",
           update[YD_UPD_EPOCH].valid,
           eval_apply,
           result_now
           ));
    end
    if (eval_apply) begin
      eval_next = model_epoch(alloc_m[eval_entry].state, result_eval.verdict, 1);
      if (update[YD_UPD_EPOCH].entry !== yd_alloc_idx_t'(eval_entry) ||
          update[YD_UPD_EPOCH].pc_hash !== result_eval.snap.pc_hash ||
          update[YD_UPD_EPOCH].old_state !== alloc_m[eval_entry].state ||
          update[YD_UPD_EPOCH].new_state !== eval_next) begin
        $display("epoch update of entry %0d (expected %0d) with verdicts %h",
                 update[YD_UPD_EPOCH].entry, eval_entry, result_eval.verdict);
        $display("  old %s", states_text(update[YD_UPD_EPOCH].old_state));
        $display("  new %s", states_text(update[YD_UPD_EPOCH].new_state));
        fail_states("epoch update, expected the old states", update[YD_UPD_EPOCH].old_state,
                    alloc_m[eval_entry].state);
        fail_states("epoch update", update[YD_UPD_EPOCH].new_state, eval_next);
      end
      alloc_m[eval_entry].state = eval_next;
      applied_by_hash[result_eval.snap.pc_hash]++;
      total_applied++;
      last_epoch_applied = 1;
      last_epoch_hash = result_eval.snap.pc_hash;
    end
    if (dead_apply) begin
      alloc_m[dead_entry].state = all_ui();
      transitions[TR_DEAD_RESET]++;
      dead_by_hash[lookup_q.demand.pc_hash]++;
      total_dead++;
      last_dead = 1;
      last_dead_hash = lookup_q.demand.pc_hash;
    end
    if (alloc_now) begin
      alloc_m[alloc_entry].valid = 1;
      alloc_m[alloc_entry].tag   = tag_of(demand_i.pc_hash);
      alloc_m[alloc_entry].state = all_ui();
      total_allocs++;
    end
    if (now.valid) begin
      model_touch(now.entry);
      total_demands++;
    end
    total_alloc_events += longint'(evt_alloc_miss === 1'b1);

    lookup_q = now;
  endtask

  // Stimulus

  // PC whose fold gives the wanted hash
  function automatic yd_pc_t pc_for(yd_pc_hash_t hash);
    yd_pc_t pc;
    pc = {$urandom, $urandom};
    pc[YD_PC_HASH_W-1:0] = pc[YD_PC_HASH_W-1:0] ^ pc_fold(pc) ^ hash;
    return pc;
  endfunction

  function automatic yd_demand_t make_demand(yd_pc_hash_t hash);
    yd_demand_t demand;
    demand.valid = 1'b1;
    demand.pc = pc_for(hash);
    demand.pc_hash = hash;
    demand.line = {$urandom, $urandom};
    demand.huge = 1'($urandom);
    demand.access = yd_access_e'($urandom_range(3));
    demand.l2_hit = 1'($urandom);
    demand.first_use = 1'($urandom);
    return demand;
  endfunction

  // Take the reports that are due, one per port
  task automatic pull_reports();
    if (!next_issue.valid && issue_fifo.size() > 0 && issue_fifo[0].due <= cycle) begin
      report_t report;
      report = issue_fifo.pop_front();
      next_issue = '{valid: 1'b1, pc_hash: report.hash, engine: yd_engine_e'(report.engine)};
    end
    if (!next_confirm.valid && confirm_fifo.size() > 0 && confirm_fifo[0].due <= cycle) begin
      report_t report;
      report = confirm_fifo.pop_front();
      next_confirm = '{valid: 1'b1, pc_hash: report.hash, engine: yd_engine_e'(report.engine)};
    end
    if (!next_filter.valid && filter_fifo.size() > 0 && filter_fifo[0].due <= cycle) begin
      report_t report;
      report = filter_fifo.pop_front();
      next_filter = '{valid: 1'b1, pc_hash: report.hash};
    end
  endtask

  // Check every cycle in the middle of the clock period, from the first edge on
  always @(negedge clk_i) begin
    if (cycle > 0) begin
      check_cycle();
    end
  end

  // Advance one clock with the prepared inputs, then clear them
  task automatic step();
    pull_reports();
    demand_early = next_demand;
    confirm_early = next_confirm;
    filter_report_early = next_filter;
    issue_report_early = next_issue;
    @(posedge clk_i);
    #1;
    next_demand  = '0;
    next_confirm = '0;
    next_filter  = '0;
    next_issue   = '0;
  endtask

  task automatic demand_of(yd_pc_hash_t hash);
    next_demand = make_demand(hash);
    step();
  endtask

  // Let every queued report, snapshot and evaluation finish
  task automatic drain();
    int cycles;
    cycles = 0;
    while (cycles < 8 || queue_m.size() > 0 || evals_m.size() > 0 || lookup_q.valid ||
           issue_fifo.size() > 0 || confirm_fifo.size() > 0 || filter_fifo.size() > 0) begin
      step();
      cycles++;
      if (cycles > 2000) begin
        fail("the record path did not drain");
      end
    end
    if (total_alloc_events != total_allocs) begin
      fail($sformatf("%0d allocation events for %0d allocations", total_alloc_events, total_allocs
           ));
    end
  endtask

  // Reset in the middle of traffic; the allocation table resets with the rest
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    demand_early = '0;
    confirm_early = '0;
    filter_report_early = '0;
    issue_report_early = '0;
    repeat (cycles) begin
      @(posedge clk_i);
      #1;
    end
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    total_allocs = 0;
    total_alloc_events = 0;
  endtask

  // Model states of a PC, which the checks above keep equal to the table's
  function automatic states_t states_of(yd_pc_hash_t hash);
    int entry;
    entry = model_find(hash);
    if (entry < 0) begin
      return all_ui();
    end
    return alloc_m[entry].state;
  endfunction

  function automatic bit is_all_ui(yd_pc_hash_t hash);
    return states_of(hash) == all_ui();
  endfunction

  function automatic bit stride_is_ia(yd_pc_hash_t hash);
    states_t states;
    states = states_of(hash);
    return is_ia(states[Stride]);
  endfunction

  task automatic expect_states(yd_pc_hash_t hash, states_t expected, string what);
    int entry;
    entry = model_find(hash);
    if (entry < 0) begin
      fail($sformatf("%s: PC hash %h holds no entry", what, hash));
    end
    if (alloc_m[entry].state !== expected) begin
      fail_states(what, alloc_m[entry].state, expected);
    end
  endtask

  function automatic states_t make_states(yd_state_e stream, yd_state_e stride, yd_state_e spatial,
                                          yd_state_e temporal);
    states_t states;
    states[Stream]   = stream;
    states[Stride]   = stride;
    states[Spatial]  = spatial;
    states[Temporal] = temporal;
    return states;
  endfunction

  // Run one epoch of a PC with exact issued and confirmed counts. The reports
  // arrive before the demands, and a filter report comes with every
  // filter_every-th demand (0 for none).
  task automatic directed_epoch(yd_pc_hash_t hash, counts_t issued, counts_t confirmed,
                                int filter_every);
    int remaining[Engines];
    int remaining_confirmed[Engines];
    int demands;
    int entry;
    bit busy;

    for (int engine = 0; engine < Engines; engine++) begin
      remaining[engine] = issued[engine];
      remaining_confirmed[engine] = confirmed[engine];
    end
    do begin
      busy = 0;
      for (int engine = 0; engine < Engines; engine++) begin
        if (remaining[engine] > 0 && !next_issue.valid) begin
          next_issue = '{valid: 1'b1, pc_hash: hash, engine: yd_engine_e'(engine)};
          remaining[engine]--;
        end
        if (remaining_confirmed[engine] > 0 && !next_confirm.valid) begin
          next_confirm = '{valid: 1'b1, pc_hash: hash, engine: yd_engine_e'(engine)};
          remaining_confirmed[engine]--;
        end
        busy |= remaining[engine] > 0 || remaining_confirmed[engine] > 0;
      end
      if (next_issue.valid || next_confirm.valid) begin
        step();
      end
    end while (busy);

    entry = model_find(hash);
    expect_true(entry >= 0, "a directed epoch ran on a PC without an entry");
    demands = int'(cfg_i.epoch_len) - sample_m[entry].demand_count;
    for (int idx = 0; idx < demands; idx++) begin
      if (filter_every > 0 && idx % filter_every == 0) begin
        next_filter = '{valid: 1'b1, pc_hash: hash};
      end
      demand_of(hash);
    end
    drain();
  endtask

  function automatic counts_t counts(int stream, int stride, int spatial, int temporal);
    counts_t values;
    values[Stream]   = stream;
    values[Stride]   = stride;
    values[Spatial]  = spatial;
    values[Temporal] = temporal;
    return values;
  endfunction

  // Allocate a fresh PC with one demand and let it settle
  task automatic fresh_pc(yd_pc_hash_t hash);
    expect_true(model_find(hash) < 0, "a fresh PC hash is already held");
    demand_of(hash);
    drain();
  endtask

  // Default configuration
  task automatic default_config();
    cfg_i = '0;
    cfg_i.engine_en = 4'hf;
    cfg_i.flush_en = 1'b1;
    cfg_i.pb = 9'd192;
    cfg_i.db = 9'd13;
    cfg_i.cons_degree = 4'd3;
    cfg_i.epoch_len = 8'd100;
    cfg_i.dead_threshold = 8'd150;
    degree_cap_i = {4{4'd9}};
    congestion_clamp_i = 4'd9;
  endtask

  // Directed scenarios

  // Climb, hold and fall through the IA levels, with blocking and revival
  task automatic scenario_ladder();
    yd_pc_hash_t pc;
    $display("scenario: IA ladder, step 6 blocking and revival");
    pc = 10'h0a1;
    cfg_i.epoch_len = 8'd16;
    fresh_pc(pc);

    // Stride and spatial qualify, stream and temporal are blocked at IB 0
    directed_epoch(pc, counts(0, 20, 8, 0), counts(0, 20, 6, 0), 1);
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IA0, YD_ST_IA0, YD_ST_IB0), "first promotion");

    // Stride climbs to IA5 and holds; spatial holds on NONE then falls
    for (int level = 1; level <= 5; level++) begin
      directed_epoch(pc, counts(0, 30, 0, 0), counts(0, 30, 0, 0), 1);
      expect_states(pc, make_states(YD_ST_IB0, ia_state(level), YD_ST_IA0, YD_ST_IB0),
                    "stride climbing");
    end
    directed_epoch(pc, counts(0, 30, 0, 0), counts(0, 29, 0, 0), 1);
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IA5, YD_ST_IA0, YD_ST_IB0), "IA5 holds");
    directed_epoch(pc, counts(0, 100, 100, 0), counts(0, 40, 40, 0), 1);
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IA4, YD_ST_IB0, YD_ST_IB0),
                  "MID lowers stride, spatial falls from IA0 to IB0");
    for (int level = 3; level >= 0; level--) begin
      directed_epoch(pc, counts(0, 100, 0, 0), counts(0, 1, 0, 0), 1);
      expect_states(pc, make_states(YD_ST_IB0, ia_state(level), YD_ST_IB0, YD_ST_IB0),
                    "LOW lowers stride");
    end

    // Stride leaves IA0 on LOW; nothing is aggressive, so IB 0 revives
    directed_epoch(pc, counts(0, 100, 0, 0), counts(0, 1, 0, 0), 1);
    expect_states(pc, all_ui(), "revival after the last IA engine falls");

    // MID and NONE keep UI engines UI while nothing is aggressive
    directed_epoch(pc, counts(50, 50, 0, 0), counts(20, 20, 0, 0), 1);
    expect_states(pc, all_ui(), "MID keeps UI");
  endtask

  // Temporal gives way to another engine that qualifies or is aggressive
  task automatic scenario_temporal();
    yd_pc_hash_t pc;
    $display("scenario: temporal priority");
    cfg_i.epoch_len = 8'd16;

    pc = 10'h1b2;
    fresh_pc(pc);
    directed_epoch(pc, counts(0, 20, 0, 20), counts(0, 20, 0, 20), 1);
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IA0, YD_ST_IB0, YD_ST_IB0),
                  "temporal and stride qualify together");

    pc = 10'h2c3;
    fresh_pc(pc);
    directed_epoch(pc, counts(10, 0, 0, 0), counts(10, 0, 0, 0), 1);
    directed_epoch(pc, counts(10, 0, 0, 40), counts(10, 0, 0, 40), 1);
    expect_states(pc, make_states(YD_ST_IA1, YD_ST_IB0, YD_ST_IB0, YD_ST_IB0),
                  "temporal qualifies beside an aggressive stream");

    pc = 10'h3d4;
    fresh_pc(pc);
    directed_epoch(pc, counts(0, 0, 0, 40), counts(0, 0, 0, 40), 1);
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IB0, YD_ST_IB0, YD_ST_IA0),
                  "temporal qualifies alone");
  endtask

  // A blocked engine on a PC without an IA engine is UI at its ninth close
  task automatic scenario_blocked_nine();
    yd_pc_hash_t pc;
    string message;
    $display("scenario: blocked engine returns to UI at its ninth epoch close");
    cfg_i.epoch_len = 8'd100;
    cfg_i.dead_threshold = 8'd150;
    pc = 10'h0e5;
    fresh_pc(pc);
    directed_epoch(pc, counts(0, 100, 0, 0), counts(0, 0, 0, 0), 0);
    expect_states(pc, make_states(YD_ST_UI, YD_ST_IB8, YD_ST_UI, YD_ST_UI), "LOW blocks stride");
    for (int close = 1; close <= 9; close++) begin
      directed_epoch(pc, counts(0, 0, 0, 0), counts(0, 0, 0, 0), 0);
      expect_true(dead_by_hash.exists(pc) == 0, "a dead reset hit a PC with no IA engine");
      if (close < 9) begin
        message = $sformatf("blocked stride after close %0d", close);
        expect_states(pc, make_states(YD_ST_UI, ib_state(8 - close), YD_ST_UI, YD_ST_UI), message);
      end else begin
        expect_states(pc, all_ui(), "stride after its ninth close");
      end
    end
  endtask

  // A PC whose engines stop producing is all UI within the dead threshold
  task automatic scenario_silent();
    yd_pc_hash_t pc;
    int demands;
    bit done;
    $display("scenario: silent PC returns to all UI within the dead threshold");
    cfg_i.epoch_len = 8'd100;
    cfg_i.dead_threshold = 8'd150;
    pc = 10'h1f6;
    fresh_pc(pc);
    directed_epoch(pc, counts(0, 30, 0, 0), counts(0, 30, 0, 0), 1);
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IA0, YD_ST_IB0, YD_ST_IB0), "promotion");

    // Each demand reaches the units a cycle after it is prepared and the
    // sample table a cycle after its lookup, whose check is at the falling edge
    demands = 0;
    done = is_all_ui(pc);
    while (!done) begin
      demand_of(pc);
      step();
      @(negedge clk_i);
      #1;
      demands++;
      expect_true(demands <= 150, "the silent PC is not UI within the dead threshold");
      done = is_all_ui(pc);
    end
    drain();
    expect_true(dead_by_hash.exists(pc) && dead_by_hash[pc] == 1,
                "the silent PC did not return through one dead reset");
    $display("  all UI after %0d silent demands", demands);
  endtask

  // Column walk: one demand in four reaches the filter, IA holds 20 epochs
  task automatic scenario_column_walk();
    yd_pc_hash_t pc;
    $display("scenario: column walk holds IA for 20 epochs");
    cfg_i.epoch_len = 8'd100;
    cfg_i.dead_threshold = 8'd150;
    pc = 10'h2a7;
    fresh_pc(pc);
    directed_epoch(pc, counts(0, 25, 0, 0), counts(0, 25, 0, 0), 4);
    for (int epoch = 0; epoch < 20; epoch++) begin
      directed_epoch(pc, counts(0, 25, 0, 0), counts(0, 24, 0, 0), 4);
      expect_true(stride_is_ia(pc), "the column-walk PC lost its IA state");
    end
    expect_true(!dead_by_hash.exists(pc), "the column-walk PC took a dead reset");
    expect_states(pc, make_states(YD_ST_IB0, YD_ST_IA5, YD_ST_IB0, YD_ST_IB0), "after 20 epochs");
  endtask

  // Saturation of issued and confirmed inside one epoch
  task automatic scenario_saturation();
    yd_pc_hash_t pc;
    $display("scenario: counter saturation mid-epoch");
    cfg_i.epoch_len = 8'd100;
    pc = 10'h3b8;
    fresh_pc(pc);
    // 600 issued and 460 confirmed, one of each a cycle, end the epoch at 216 and 102 (MID)
    directed_epoch(pc, counts(0, 600, 0, 0), counts(0, 460, 0, 0), 1);
    expect_true(
        last_snap_by_hash[pc].issued[Stride] == 8'd216 &&
                last_snap_by_hash[pc].confirmed[Stride] == 8'd102,
        "the saturated epoch did not end at 216 issued and 102 confirmed");
    expect_states(pc, all_ui(), "the halved ratio is MID");
    directed_epoch(pc, counts(700, 0, 0, 0), counts(700, 0, 0, 0), 1);
    expect_states(pc, make_states(YD_ST_IA0, YD_ST_IB0, YD_ST_IB0, YD_ST_IB0),
                  "the halved ratio is HIGH");
  endtask

  // Epoch length lowered below a PC's current count
  task automatic scenario_epoch_reprogram();
    yd_pc_hash_t pc;
    longint pushes_start;
    $display("scenario: epoch length reprogrammed below the current count");
    cfg_i.epoch_len = 8'd100;
    pc = 10'h0c9;
    fresh_pc(pc);
    repeat (59) demand_of(pc);
    drain();
    pushes_start = total_pushes;
    cfg_i.epoch_len = 8'd30;
    demand_of(pc);
    drain();
    expect_true(total_pushes == pushes_start + 1, "the lowered epoch length did not close at once");
    cfg_i.epoch_len = 8'd100;
  endtask

  // Dead reset while the queue is full and holds the entry's snapshot
  task automatic scenario_dead_full_queue();
    yd_pc_hash_t pc;
    yd_pc_hash_t others[12];
    int evaluations;
    $display("scenario: dead reset with a full evaluation queue");
    cfg_i.epoch_len = 8'd16;
    cfg_i.dead_threshold = 8'd150;
    pc = 10'h1da;
    fresh_pc(pc);
    directed_epoch(pc, counts(0, 20, 0, 0), counts(0, 20, 0, 0), 1);
    expect_true(stride_is_ia(pc), "setup did not promote stride");

    foreach (others[idx]) begin
      others[idx] = yd_pc_hash_t'(10'h300 + idx * 17);
      repeat (15) demand_of(others[idx]);
    end
    repeat (15) demand_of(pc);
    drain();
    cfg_i.dead_threshold = 8'd17;

    // Closes of four PCs, the PC's own close, the rest, then its dead reset
    dead_with_full_queue = 0;
    for (int idx = 0; idx < 4; idx++) demand_of(others[idx]);
    demand_of(pc);
    evaluations = applied_by_hash.exists(pc) ? applied_by_hash[pc] : 0;
    for (int idx = 4; idx < 12; idx++) demand_of(others[idx]);
    demand_of(pc);
    drain();
    expect_true(dead_with_full_queue, "the dead reset did not meet a full queue with its snapshot");
    expect_true(applied_by_hash[pc] == evaluations, "a discarded snapshot was evaluated");
    expect_states(pc, all_ui(), "after the dead reset");
    cfg_i.dead_threshold = 8'd150;
  endtask

  // Dead reset while the entry's evaluation is in flight
  task automatic scenario_dead_in_flight();
    yd_pc_hash_t pc;
    int entry;
    int to_close;
    longint killed_start;
    $display("scenario: dead reset with the evaluation in flight");
    cfg_i.epoch_len = 8'd16;
    cfg_i.dead_threshold = 8'd150;
    killed_start = total_killed;
    for (int gap = 0; gap < 8; gap++) begin
      pc = yd_pc_hash_t'(10'h0e9 + gap * 10'h040);
      if (model_find(pc) < 0) begin
        fresh_pc(pc);
      end
      directed_epoch(pc, counts(0, 20, 0, 0), counts(0, 20, 0, 0), 1);
      expect_true(stride_is_ia(pc), "setup did not promote stride");

      // Close the epoch, then reach the dead threshold gap cycles later
      entry = model_find(pc);
      to_close = int'(cfg_i.epoch_len) - sample_m[entry].demand_count;
      cfg_i.dead_threshold = 8'(sample_m[entry].dead_count + to_close + 1);
      repeat (to_close) demand_of(pc);
      repeat (gap) step();
      demand_of(pc);
      drain();
      expect_states(pc, all_ui(), "after the dead reset");
      expect_true(dead_by_hash.exists(pc), "no dead reset");
      cfg_i.dead_threshold = 8'd150;
    end
    $display("  %0d evaluations killed in flight", total_killed - killed_start);
    expect_true(total_killed - killed_start >= 4, "too few evaluations were killed in flight");
  endtask

  // Traffic

  // Schedule the reports a routed demand produces under its profile
  task automatic produce(profile_t profile, yd_route_t route);
    bit produced;
    produced = 0;
    for (int engine = 0; engine < Engines; engine++) begin
      if (route.eng[engine].train && $urandom_range(99) < profile.issue_rate[engine]) begin
        issue_fifo.push_back('{profile.hash, engine, cycle + $urandom_range(3, 12)});
        produced = 1;
        if ($urandom_range(99) < profile.accuracy[engine]) begin
          confirm_fifo.push_back('{profile.hash, engine, cycle + $urandom_range(12, 40)});
        end
      end
    end
    if (produced || $urandom_range(99) < profile.filter_rate) begin
      if ($urandom_range(99) < profile.filter_rate) begin
        filter_fifo.push_back('{profile.hash, 0, cycle + $urandom_range(2, 6)});
      end
    end
  endtask

  function automatic profile_t random_profile(yd_pc_hash_t hash);
    profile_t profile;
    profile.hash = hash;
    for (int engine = 0; engine < Engines; engine++) begin
      int pick;
      pick = $urandom_range(4);
      case (pick)
        0: profile.issue_rate[engine] = 0;
        1: profile.issue_rate[engine] = 5;
        default: profile.issue_rate[engine] = $urandom_range(10, 90);
      endcase
      pick = $urandom_range(3);
      case (pick)
        0: profile.accuracy[engine] = $urandom_range(0, 4);
        1: profile.accuracy[engine] = $urandom_range(5, 70);
        default: profile.accuracy[engine] = $urandom_range(75, 100);
      endcase
    end
    profile.filter_rate = $urandom_range(3) == 0 ? $urandom_range(0, 10) : $urandom_range(20, 100);
    return profile;
  endfunction

  // Closed-loop traffic: demands of a PC pool, reports from each PC's profile
  task automatic random_traffic(int cycles, int pool_size, bit with_reset, bit vary_config);
    profile_t  pool  [$];
    yd_route_t route;
    $display("random: %0d cycles over %0d PCs%s%s", cycles, pool_size,
             with_reset ? ", resets in mid-traffic" : "", vary_config ? ", varied routing" : "");
    for (int idx = 0; idx < pool_size; idx++) begin
      pool.push_back(random_profile(yd_pc_hash_t'({$urandom_range(63), 4'($urandom_range(5))})));
    end
    for (int idx = 0; idx < cycles; idx++) begin
      if (vary_config && $urandom_range(299) == 0) begin
        cfg_i.engine_en = 4'($urandom_range(3) == 0 ? $urandom : 4'hf);
        cfg_i.bypass = $urandom_range(7) == 0;
        cfg_i.cons_degree = 4'($urandom_range(1, 9));
        foreach (degree_cap_i[engine]) degree_cap_i[engine] = 4'($urandom_range(15));
        congestion_clamp_i = 4'($urandom_range(1, 9));
      end
      if ($urandom_range(399) == 0) begin
        cfg_i.epoch_len = 8'($urandom_range(16, 60));
      end
      if ($urandom_range(399) == 0) begin
        cfg_i.dead_threshold = 8'($urandom_range(3) == 0 ? $urandom_range(5, 30) : 150);
      end
      if ($urandom_range(9) < 7) begin
        profile_t profile;
        profile = pool[$urandom_range(pool.size()-1)];
        next_demand = make_demand(profile.hash);
        // The engines see the route the model predicts for this lookup
        if (model_find(profile.hash) >= 0) begin
          route = model_route(alloc_m[model_find(profile.hash)].state);
        end else begin
          route = model_route(all_ui());
        end
        produce(profile, route);
      end
      if ($urandom_range(49) == 0) begin
        next_issue = '{
            valid: 1'b1,
            pc_hash: yd_pc_hash_t'($urandom),
            engine: yd_engine_e'($urandom_range(3))
        };
      end
      step();
      if (with_reset && $urandom_range(4999) == 0) begin
        apply_reset($urandom_range(1, 3));
      end
    end
    drain();
  endtask

  // Minimum epochs over many PCs in round robin
  task automatic stress_minimum_epoch(int rounds);
    yd_pc_hash_t pcs[64];
    profile_t profiles[64];
    int demands_each;
    longint pushes_before;
    longint postponed_before;
    $display("stress: epoch length 16, 64 PCs round robin, %0d rounds", rounds);
    cfg_i.epoch_len = 8'd16;
    cfg_i.dead_threshold = 8'd255;
    foreach (pcs[idx]) begin
      pcs[idx] = yd_pc_hash_t'({6'(idx / Sets + 40), 4'(idx % Sets)});
      profiles[idx] = random_profile(pcs[idx]);
      profiles[idx].filter_rate = 100;
      pushed_by_hash.delete(pcs[idx]);
      applied_by_hash.delete(pcs[idx]);
      postponed_by_hash.delete(pcs[idx]);
    end
    pushes_before = total_pushes;
    postponed_before = total_postponed;
    max_postpone_streak = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int idx = 0; idx < 64; idx++) begin
        yd_route_t route;
        next_demand = make_demand(pcs[idx]);
        if (model_find(pcs[idx]) >= 0) begin
          route = model_route(alloc_m[model_find(pcs[idx])].state);
        end else begin
          route = model_route(all_ui());
        end
        produce(profiles[idx], route);
        step();
      end
    end
    drain();
    demands_each = rounds;
    expect_true(total_postponed > postponed_before, "the stress postponed no close");
    foreach (pcs[idx]) begin
      int pushed;
      int applied;
      pushed  = pushed_by_hash.exists(pcs[idx]) ? pushed_by_hash[pcs[idx]] : 0;
      applied = applied_by_hash.exists(pcs[idx]) ? applied_by_hash[pcs[idx]] : 0;
      if (applied != pushed || pushed < demands_each / 16 - 2) begin
        fail($sformatf(
             "PC %h closed %0d epochs and had %0d evaluated over %0d demands",
             pcs[idx],
             pushed,
             applied,
             demands_each
             ));
      end
    end
    $display("  %0d closes, %0d postponements, longest postponement run %0d demands",
             total_pushes - pushes_before, total_postponed - postponed_before, max_postpone_streak);
    cfg_i.dead_threshold = 8'd150;
  endtask

  // Main sequence

  initial begin
    int seed;
    string missing;
    transition_e kind;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("record_path: seed %0d", seed);

    foreach (transitions[idx]) transitions[idx] = 0;
    total_demands = 0;
    total_allocs = 0;
    total_alloc_events = 0;
    total_pushes = 0;
    total_postponed = 0;
    total_dead = 0;
    total_applied = 0;
    total_discarded = 0;
    total_killed = 0;
    total_routes = 0;
    max_postpone_streak = 0;
    default_config();
    next_demand = '0;
    next_confirm = '0;
    next_filter = '0;
    next_issue = '0;
    demand_early = '0;
    confirm_early = '0;
    filter_report_early = '0;
    issue_report_early = '0;
    rst_ni = 1'b0;
    model_reset();
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    $display("reset: demand in the first cycle after reset");
    demand_of(10'h155);
    demand_of(10'h155);
    drain();

    scenario_ladder();
    scenario_temporal();
    scenario_saturation();
    scenario_epoch_reprogram();
    scenario_blocked_nine();
    scenario_silent();
    scenario_column_walk();
    scenario_dead_full_queue();
    scenario_dead_in_flight();
    stress_minimum_epoch(400);

    default_config();
    cfg_i.epoch_len = 8'd24;
    random_traffic(40_000, 40, 0, 0);
    random_traffic(40_000, 24, 0, 1);
    default_config();
    cfg_i.epoch_len = 8'd20;
    random_traffic(60_000, 40, 1, 1);

    // Every transition must have been seen
    missing = "";
    for (int idx = 0; idx < TR_COUNT; idx++) begin
      kind = transition_e'(idx);
      if (transitions[idx] == 0) begin
        missing = {missing, " ", kind.name()};
      end
    end
    $display("demands %0d, routes checked %0d, allocations %0d", total_demands, total_routes,
             total_allocs);
    $display("closes %0d, postponed %0d, evaluations applied %0d, dead resets %0d", total_pushes,
             total_postponed, total_applied, total_dead);
    $display("snapshots discarded %0d, evaluations killed %0d", total_discarded, total_killed);
    for (int idx = 0; idx < TR_COUNT; idx++) begin
      kind = transition_e'(idx);
      $display("  transition %-22s %0d", kind.name(), transitions[idx]);
    end
    expect_true(missing == "", {"transitions never seen:", missing});
    $display("PASS record_path");
    $finish;
  end

endmodule
