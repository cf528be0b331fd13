// Sample table unit testbench
// Plusargs: +SEED=<n> seeds the random phases (default 1).

module tb_sample_table;
  import yd_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned Entries = YD_ALLOC_ENTRIES;
  localparam int unsigned Engines = YD_NUM_ENGINES;
  localparam int unsigned QueueDepth = YD_EVAL_QUEUE_DEPTH;

  // Parity tables of the unit, in the order of their table numbers
  localparam int unsigned ParTables = 3;
  localparam int unsigned ParCounts = 0;
  localparam int unsigned ParDemand = 1;
  localparam int unsigned ParQueue = 2;

  // counts_poison is the cycle whose reports were stored with flipped parity
  // (the lane writes them in the next cycle), state_poison the cycle of a
  // demand write stored with flipped parity, -1 for none
  typedef struct {
    int issued[Engines];
    int confirmed[Engines];
    int demand_count;
    int dead_count;
    bit flag;
    int counts_poison;
    int state_poison;
  } model_entry_t;

  // A queued snapshot, the slot it was written to, whether its row holds a
  // flipped parity bit and whether its entry still holds its PC
  typedef struct {
    yd_epoch_snap_t snap;
    int             slot;
    bit             poison;
    bit             owned;
  } queued_t;

  // Stimulus of one cycle
  typedef struct {
    bit          demand;
    yd_pc_hash_t demand_hash;
    bit          has_ia;
    bit          confirm;
    yd_pc_hash_t confirm_hash;
    int          confirm_engine;
    bit          filter;
    yd_pc_hash_t filter_hash;
    bit          issue;
    yd_pc_hash_t issue_hash;
    int          issue_engine;
    bit          ready;
    bit          flush;
    logic [YD_ALLOC_ENTRIES-1:0] state_lost;
  } stimulus_t;

  logic clk_i;
  logic rst_ni;
  yd_cfg_t cfg_i;
  yd_cfg_t cfg_next;
  logic lookup_valid_i;
  logic flush_i;
  yd_alloc_idx_t lookup_entry_i;
  yd_sample_demand_t demand_i;
  logic alloc_i;
  yd_pc_engine_report_t confirm_i;
  yd_pc_report_t filter_report_i;
  yd_pc_engine_report_t issue_report_i;
  logic [Entries-1:0] tag_valid_i;
  logic [Entries-1:0][YD_ALLOC_TAG_W-1:0] tag_i;
  logic snap_ready_i;
  logic snap_valid_o;
  yd_epoch_snap_t snap_o;
  yd_dead_reset_t dead_reset_o;
  logic evt_epoch_postponed_o;
  logic evt_dead_reset_o;
  logic [Entries-1:0] state_lost_i;
  logic [ParTables-1:0] par_inject_i;
  logic [ParTables-1:0] par_inject_taken_o;
  yd_par_error_t [ParTables-1:0] par_error_o;

  yd_sample_table u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .demand_i             (demand_i),
      .alloc_i              (alloc_i),
      .confirm_i            (confirm_i),
      .filter_report_i      (filter_report_i),
      .issue_report_i       (issue_report_i),
      .flush_i              (flush_i),
      .lookup_valid_i       (lookup_valid_i),
      .lookup_entry_i       (lookup_entry_i),
      .tag_valid_i          (tag_valid_i),
      .tag_i                (tag_i),
      .snap_ready_i         (snap_ready_i),
      .snap_valid_o         (snap_valid_o),
      .snap_o               (snap_o),
      .dead_reset_o         (dead_reset_o),
      .evt_epoch_close_o    (),
      .evt_epoch_postponed_o(evt_epoch_postponed_o),
      .evt_dead_reset_o     (evt_dead_reset_o),
      .state_lost_i         (state_lost_i),
      .par_inject_i         (par_inject_i),
      .par_inject_taken_o   (par_inject_taken_o),
      .par_error_o          (par_error_o)
  );

  // Reference model state
  model_entry_t model[Entries];
  queued_t model_queue[$];

  // Parity bookkeeping: the flips armed as the register block would hold
  // them, the lane entries of the last cycle's reports (written in this
  // cycle), the lane error the unit reports in this cycle, and whether the
  // head was pushed into an emptied queue in the last cycle
  logic [ParTables-1:0] inject_armed;
  int prev_issue_entry;
  int prev_confirm_entry;
  int lane_report_entry;
  bit head_from_push;
  longint total_flips[ParTables];
  longint total_lane_lost;
  longint total_snap_lost;
  longint total_state_lost;
  longint total_head_lost;
  longint total_head_unowned;
  longint total_lost_states;

  // Results of the last checked cycle, for the directed scenarios
  bit last_dead_reset;
  bit last_postponed;
  bit last_pushed;
  bit last_popped;
  yd_epoch_snap_t last_pop_snap;
  yd_epoch_snap_t popped[$];

  // Scoreboard totals
  longint cycle;
  longint total_pushes;
  longint total_pops;
  longint total_postponed;
  longint total_dead_resets;
  longint total_discarded;
  longint total_halvings;
  longint total_unheld_reports;
  longint total_joint_halvings;
  longint total_flushes;

  // Clears that meet report traffic on their entry, by kind (allocation, dead
  // reset, close) and by how many cycles the report came before the clear
  localparam int unsigned ClearKinds = 3;
  localparam int unsigned ReportAges = 3;
  longint clear_meets_report[ClearKinds][ReportAges];
  longint reports_same_pair_back_to_back;
  longint reports_same_entry_back_to_back;
  longint reports_one_pair_one_cycle;
  int report_entry_history[ReportAges][2];
  int report_engine_history[ReportAges][2];

  stimulus_t stim;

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
    $display("FAIL sample_table: %s (cycle %0d)", reason, cycle);
    $fatal(1, "sample_table failed");
  endtask

  // Allocation table stand-in: set and tag of a PC hash
  function automatic int set_of(yd_pc_hash_t hash);
    return int'(hash[YD_ALLOC_SET_W-1:0]);
  endfunction

  function automatic logic [YD_ALLOC_TAG_W-1:0] tag_of(yd_pc_hash_t hash);
    return hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W];
  endfunction

  // Entry holding a PC hash, or -1
  function automatic int find(yd_pc_hash_t hash);
    for (int way = 0; way < YD_ALLOC_WAYS; way++) begin
      int entry;
      entry = set_of(hash) * YD_ALLOC_WAYS + way;
      if (tag_valid_i[entry] && tag_i[entry] == tag_of(hash)) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // Pick the way a missing PC hash takes: the lowest invalid way, else a random one
  function automatic int choose_victim(yd_pc_hash_t hash);
    for (int way = 0; way < YD_ALLOC_WAYS; way++) begin
      if (!tag_valid_i[set_of(hash)*YD_ALLOC_WAYS+way]) begin
        return set_of(hash) * YD_ALLOC_WAYS + way;
      end
    end
    return set_of(hash) * YD_ALLOC_WAYS + int'($urandom_range(YD_ALLOC_WAYS - 1));
  endfunction

  // Drive one cycle of stimulus onto the ports. The demand's entry was looked
  // up a cycle earlier, and an allocation installs its tag now, as the
  // allocation table does at the end of its lookup cycle.
  task automatic drive(stimulus_t s, int entry, bit alloc);
    demand_i = '0;
    alloc_i  = 1'b0;
    if (s.demand) begin
      if (alloc) begin
        tag_valid_i[entry] = 1'b1;
        tag_i[entry] = tag_of(s.demand_hash);
        alloc_i = 1'b1;
      end
      demand_i.valid   = 1'b1;
      demand_i.entry   = yd_alloc_idx_t'(entry);
      demand_i.pc_hash = s.demand_hash;
      demand_i.has_ia  = s.has_ia;
    end
    confirm_i = '{
        valid: s.confirm,
        pc_hash: s.confirm_hash,
        engine: yd_engine_e'(s.confirm_engine)
    };
    filter_report_i = '{valid: s.filter, pc_hash: s.filter_hash};
    issue_report_i = '{
        valid: s.issue,
        pc_hash: s.issue_hash,
        engine: yd_engine_e'(s.issue_engine)
    };
    snap_ready_i = s.ready;
    flush_i = s.flush;
    state_lost_i = s.state_lost;
    par_inject_i = inject_armed;
  endtask

  // Clear the model, as a reset of the table and of the allocation table does
  task automatic model_reset();
    foreach (model[entry]) begin
      model[entry].demand_count = 0;
      model[entry].dead_count = 0;
      model[entry].flag = 0;
      model[entry].counts_poison = -1;
      model[entry].state_poison = -1;
      for (int engine = 0; engine < Engines; engine++) begin
        model[entry].issued[engine] = 0;
        model[entry].confirmed[engine] = 0;
      end
    end
    model_queue.delete();
    prev_issue_entry = -1;
    prev_confirm_entry = -1;
    lane_report_entry = -1;
    head_from_push = 0;
    inject_armed = '0;
  endtask

  // Clear an entry's counts, as a pending clear does
  task automatic clear_counts(int entry);
    for (int engine = 0; engine < Engines; engine++) begin
      model[entry].issued[engine] = 0;
      model[entry].confirmed[engine] = 0;
    end
    model[entry].counts_poison = -1;
  endtask

  // Check one parity report of the unit
  task automatic check_report(int table_slot, int entry_index, string what);
    bit expected_valid;
    expected_valid = entry_index >= 0;
    if (par_error_o[table_slot].valid !== expected_valid) begin
      fail($sformatf("%s report valid %b, expected %b", what, par_error_o[table_slot].valid,
                     expected_valid));
    end
    if (expected_valid && (par_error_o[table_slot].table_id !==
                           yd_par_table_e'(int'(YD_PAR_SAMPLE_COUNTS) + table_slot) ||
                           par_error_o[table_slot].index !== YD_PAR_INDEX_W'(entry_index))) begin
      fail($sformatf("%s report names table %0d index %0d, expected index %0d", what,
                     par_error_o[table_slot].table_id, par_error_o[table_slot].index,
                     entry_index));
    end
  endtask

  // Apply one increment pair to an entry's engine, halving both first on overflow
  task automatic model_count(int entry, int engine, bit inc_issued, bit inc_confirmed);
    if ((inc_issued && model[entry].issued[engine] == 255) ||
        (inc_confirmed && model[entry].confirmed[engine] == 255)) begin
      model[entry].issued[engine] = model[entry].issued[engine] / 2;
      model[entry].confirmed[engine] = model[entry].confirmed[engine] / 2;
      total_halvings++;
      if (inc_issued && inc_confirmed) begin
        total_joint_halvings++;
      end
    end
    model[entry].issued[engine] += int'(inc_issued);
    model[entry].confirmed[engine] += int'(inc_confirmed);
  endtask

  function automatic yd_epoch_snap_t model_snapshot(int entry, yd_pc_hash_t hash);
    yd_epoch_snap_t snap;
    snap.entry   = yd_alloc_idx_t'(entry);
    snap.pc_hash = hash;
    for (int engine = 0; engine < Engines; engine++) begin
      snap.issued[engine] = yd_count_t'(model[entry].issued[engine]);
      snap.confirmed[engine] = yd_count_t'(model[entry].confirmed[engine]);
    end
    return snap;
  endfunction

  // Check the cycle's outputs against the model, then advance the model
  task automatic check_cycle();
    string message;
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
    yd_epoch_snap_t head;
    logic [ParTables-1:0] expect_taken;
    int count_flip_entry;
    bit head_lost;
    int head_slot;
    int restart_entry;
    logic [QueueDepth-1:0] slots_used;
    bit snap_lost;
    bit state_lost;
    bit lane_writes_demand;
    bit [Entries-1:0] cleared_now;
    int lane_entry[2];
    int next_lane_report;
    int free_slot;

    last_dead_reset = 0;
    last_postponed = 0;
    last_pushed = 0;
    last_popped = 0;

    if (!rst_ni) begin
      if (snap_valid_o !== 1'b0 || dead_reset_o.valid !== 1'b0 ||
          evt_epoch_postponed_o !== 1'b0 || par_inject_taken_o !== '0) begin
        fail("outputs active during reset");
      end
      model_reset();
      return;
    end
    cleared_now = '0;

    // Flips that this cycle's writes take: a lane write carries the reports
    // of the last cycle, the issue lane's when both write
    expect_taken = '0;
    count_flip_entry = -1;
    if (inject_armed[ParCounts] && (prev_issue_entry >= 0 || prev_confirm_entry >= 0)) begin
      expect_taken[ParCounts] = 1'b1;
      count_flip_entry = prev_issue_entry >= 0 ? prev_issue_entry : prev_confirm_entry;
    end
    expect_taken[ParDemand] = inject_armed[ParDemand] && demand_i.valid;

    // Find every port's entry through the tags as they stand this cycle
    demand_entry  = demand_i.valid ? int'(demand_i.entry) : -1;
    confirm_entry = confirm_i.valid ? find(confirm_i.pc_hash) : -1;
    filter_entry  = filter_report_i.valid ? find(filter_report_i.pc_hash) : -1;
    issue_entry   = issue_report_i.valid ? find(issue_report_i.pc_hash) : -1;
    total_unheld_reports += int'(confirm_i.valid && confirm_entry < 0) +
        int'(filter_report_i.valid && filter_entry < 0) +
        int'(issue_report_i.valid && issue_entry < 0);

    // Queue output is the oldest snapshot. A head read from a row with a
    // flipped parity bit is not offered and leaves the queue, unless it was
    // pushed into an emptied queue in the last cycle, when its counts come
    // from the push register.
    slots_used = '0;
    foreach (model_queue[idx]) slots_used[model_queue[idx].slot] = 1'b1;
    head_lost = model_queue.size() > 0 && model_queue[0].poison && !head_from_push;
    head_slot = model_queue.size() > 0 ? model_queue[0].slot : -1;
    if (snap_valid_o !== (model_queue.size() > 0 && !head_lost)) begin
      fail($sformatf("snap_valid_o %b with %0d snapshots queued, head lost %b", snap_valid_o,
                     model_queue.size(), head_lost));
    end
    if (model_queue.size() > 0 && !head_lost) begin
      head = model_queue[0].snap;
      if (snap_o !== head) begin
        fail($sformatf(
             "snapshot entry %0d hash %0h I %p C %p, expected entry %0d hash %0h I %p C %p",
             snap_o.entry,
             snap_o.pc_hash,
             snap_o.issued,
             snap_o.confirmed,
             head.entry,
             head.pc_hash,
             head.issued,
             head.confirmed
             ));
      end
    end
    queue_full = model_queue.size() == QueueDepth;

    // Demand: clears, dead counter and epoch close. Without an allocation the
    // demand reads its counters from the register file (written two cycles
    // ago or earlier) and its snapshot's counts too (read a cycle ahead, from
    // a word written two cycles ago or earlier), unless a lane writes the
    // entry now. A word that fails reads as zero and closes no epoch.
    expect_dead = 0;
    expect_push = 0;
    expect_postpone = 0;
    snap_lost = 0;
    state_lost = 0;
    if (demand_entry >= 0) begin
      if (!alloc_i) begin
        lane_writes_demand = prev_issue_entry == demand_entry || prev_confirm_entry == demand_entry;
        snap_lost = !lane_writes_demand && model[demand_entry].counts_poison >= 0 &&
            int'(cycle) >= model[demand_entry].counts_poison + 3;
        state_lost = model[demand_entry].state_poison >= 0 &&
            int'(cycle) >= model[demand_entry].state_poison + 2;
      end
      if (alloc_i) begin
        model[demand_entry].demand_count = 0;
        model[demand_entry].dead_count = 0;
        model[demand_entry].flag = 0;
        clear_counts(demand_entry);
        cleared_now[demand_entry] = 1'b1;
      end
      if (state_lost) begin
        model[demand_entry].demand_count = 0;
        model[demand_entry].dead_count = 0;
        total_state_lost++;
      end
      if (snap_lost) begin
        model[demand_entry].demand_count = 0;
        total_snap_lost++;
      end
      model[demand_entry].state_poison = -1;
      flag_seen = model[demand_entry].flag || filter_entry == demand_entry;
      dead_next = model[demand_entry].dead_count;
      if (demand_i.has_ia) begin
        dead_next   = flag_seen ? 0 : dead_next + 1;
        expect_dead = dead_next >= int'(cfg_i.dead_threshold);
      end
      count_next = model[demand_entry].demand_count + 1;
      close_due = !snap_lost && !state_lost && count_next >= int'(cfg_i.epoch_len);
      expect_push = close_due && !expect_dead && !queue_full;
      expect_postpone = close_due && !expect_dead && queue_full;
    end

    if (dead_reset_o.valid !== expect_dead || evt_dead_reset_o !== expect_dead) begin
      message = $sformatf("dead reset %b, expected %b", dead_reset_o.valid, expect_dead);
      fail({message, $sformatf(" (event %b)", evt_dead_reset_o)});
    end
    if (expect_dead && (dead_reset_o.entry !== demand_i.entry ||
                        dead_reset_o.pc_hash !== demand_i.pc_hash)) begin
      fail("dead reset names the wrong entry");
    end
    if (evt_epoch_postponed_o !== expect_postpone) begin
      fail($sformatf("epoch postponed %b, expected %b", evt_epoch_postponed_o, expect_postpone));
    end

    // Hand over the head first, so a discard cannot reach it. A lost head
    // leaves, and its entry restarts if it still holds the snapshot's PC.
    restart_entry = -1;
    if (head_lost) begin
      if (model_queue[0].owned) begin
        restart_entry = int'(model_queue[0].snap.entry);
      end else begin
        total_head_unowned++;
      end
      void'(model_queue.pop_front());
      total_head_lost++;
    end else if (snap_ready_i && model_queue.size() > 0) begin
      queued_t leaving;
      leaving = model_queue.pop_front();
      last_pop_snap = leaving.snap;
      popped.push_back(last_pop_snap);
      last_popped = 1;
      total_pops++;
    end

    if (demand_entry >= 0) begin
      if (expect_dead) begin
        for (int idx = model_queue.size() - 1; idx >= 0; idx--) begin
          if (model_queue[idx].snap.entry == demand_i.entry) begin
            model_queue.delete(idx);
            total_discarded++;
          end
        end
        model[demand_entry].demand_count = 0;
        model[demand_entry].dead_count   = 0;
        clear_counts(demand_entry);
        cleared_now[demand_entry] = 1'b1;
        total_dead_resets++;
      end else begin
        model[demand_entry].dead_count = dead_next;
        if (snap_lost || state_lost) begin
          clear_counts(demand_entry);
          cleared_now[demand_entry] = 1'b1;
        end
        if (expect_push) begin
          queued_t pushed;
          free_slot = 0;
          while (slots_used[free_slot]) free_slot++;
          pushed.snap = model_snapshot(demand_entry, demand_i.pc_hash);
          pushed.slot = free_slot;
          pushed.poison = inject_armed[ParQueue];
          pushed.owned = 1;
          expect_taken[ParQueue] = inject_armed[ParQueue];
          head_from_push = model_queue.size() == 0;
          model_queue.push_back(pushed);
          model[demand_entry].demand_count = 0;
          clear_counts(demand_entry);
          cleared_now[demand_entry] = 1'b1;
          total_pushes++;
        end else if (expect_postpone) begin
          model[demand_entry].demand_count = int'(cfg_i.epoch_len);
          total_postponed++;
        end else begin
          model[demand_entry].demand_count = count_next;
        end
      end
      model[demand_entry].flag = 0;
    end
    if (!expect_push) begin
      head_from_push = 0;
    end
    if (filter_entry >= 0 && filter_entry != demand_entry) begin
      model[filter_entry].flag = 1;
    end

    // An allocation of another PC takes the entry from its queued snapshots
    if (demand_entry >= 0 && alloc_i) begin
      foreach (model_queue[idx]) begin
        if (model_queue[idx].snap.entry == demand_i.entry &&
            model_queue[idx].snap.pc_hash != demand_i.pc_hash) begin
          model_queue[idx].owned = 0;
        end
      end
    end

    // Restart the lost head's entry, after the demand of the cycle
    if (restart_entry >= 0) begin
      clear_counts(restart_entry);
      model[restart_entry].demand_count = 0;
      cleared_now[restart_entry] = 1'b1;
    end

    // Entries whose allocation states were lost clear as by an allocation
    for (int entry = 0; entry < Entries; entry++) begin
      if (state_lost_i[entry]) begin
        clear_counts(entry);
        model[entry].demand_count = 0;
        model[entry].dead_count = 0;
        model[entry].flag = 0;
        model[entry].state_poison = -1;
        cleared_now[entry] = 1'b1;
        total_lost_states++;
      end
    end

    // The lane write of this cycle stores its flip unless a clear of the
    // entry in the same cycle wins over the write
    if (count_flip_entry >= 0 && !cleared_now[count_flip_entry]) begin
      model[count_flip_entry].counts_poison = int'(cycle) - 1;
    end
    if (expect_taken[ParCounts]) total_flips[ParCounts]++;

    // Each report's lane reads its entry now and uses it in the next cycle.
    // A word written two cycles before the read or earlier comes from the
    // register file, and one that fails restarts the counts from the lane's
    // own increments and restarts the epoch.
    lane_entry[0] = issue_entry;
    lane_entry[1] = (confirm_entry >= 0 && confirm_entry != issue_entry) ? confirm_entry : -1;
    next_lane_report = -1;
    for (int l = 0; l < 2; l++) begin
      if (lane_entry[l] >= 0) begin
        if (model[lane_entry[l]].counts_poison >= 0 &&
            int'(cycle) >= model[lane_entry[l]].counts_poison + 2) begin
          clear_counts(lane_entry[l]);
          model[lane_entry[l]].demand_count = 0;
          if (next_lane_report < 0) next_lane_report = lane_entry[l];
          total_lane_lost++;
        end
        model[lane_entry[l]].counts_poison = -1;
      end
    end

    // Increments land on the counters as cleared above
    if (issue_entry >= 0 && confirm_entry == issue_entry &&
        confirm_i.engine == issue_report_i.engine) begin
      model_count(issue_entry, int'(issue_report_i.engine), 1, 1);
    end else begin
      if (issue_entry >= 0) begin
        model_count(issue_entry, int'(issue_report_i.engine), 1, 0);
      end
      if (confirm_entry >= 0) begin
        model_count(confirm_entry, int'(confirm_i.engine), 0, 1);
      end
    end

    last_dead_reset = expect_dead;
    last_postponed = expect_postpone;
    last_pushed = expect_push;
    count_hazards(demand_entry, expect_dead, expect_push, issue_entry, confirm_entry);

    // The demand write of this cycle stores its flip unless a clear of the
    // entry wins
    if (expect_taken[ParDemand] && !flush_i && !state_lost_i[demand_entry]) begin
      model[demand_entry].state_poison = int'(cycle);
    end
    if (expect_taken[ParDemand]) total_flips[ParDemand]++;
    if (expect_taken[ParQueue]) total_flips[ParQueue]++;

    // A flush clears every demand counter, dead counter and flag after the
    // cycle's own decisions, and leaves the counts and the queue alone
    if (flush_i) begin
      foreach (model[entry]) begin
        model[entry].demand_count = 0;
        model[entry].dead_count = 0;
        model[entry].flag = 0;
        model[entry].state_poison = -1;
      end
      total_flushes++;
    end

    // Parity reports and takes of the cycle. The lanes' errors come first.
    check_report(ParCounts, lane_report_entry >= 0 ? lane_report_entry :
                 snap_lost ? demand_entry : -1, "sample counts");
    check_report(ParDemand, state_lost ? demand_entry : -1, "demand state");
    check_report(ParQueue, head_lost ? head_slot : -1, "queued counts");
    if (par_inject_taken_o !== expect_taken) begin
      fail($sformatf("par_inject_taken_o %b, expected %b", par_inject_taken_o, expect_taken));
    end
    inject_armed &= ~expect_taken;
    lane_report_entry = next_lane_report;
    prev_issue_entry = lane_entry[0];
    prev_confirm_entry = lane_entry[1];
  endtask

  // Count the read-after-write hazards the cycle exercised
  task automatic count_hazards(int demand_entry, bit dead, bit push, int issue_entry,
                               int confirm_entry);
    int kind;
    int engines[2];
    int entries[2];
    entries = '{issue_entry, confirm_entry};
    engines = '{int'(issue_report_i.engine), int'(confirm_i.engine)};
    for (int age = ReportAges - 1; age > 0; age--) begin
      report_entry_history[age]  = report_entry_history[age-1];
      report_engine_history[age] = report_engine_history[age-1];
    end
    report_entry_history[0] = entries;
    report_engine_history[0] = engines;

    kind = alloc_i ? 0 : dead ? 1 : push ? 2 : -1;
    if (demand_entry >= 0 && kind >= 0) begin
      for (int age = 0; age < ReportAges; age++) begin
        if (report_entry_history[age][0] == demand_entry ||
            report_entry_history[age][1] == demand_entry) begin
          clear_meets_report[kind][age]++;
        end
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (entries[port] >= 0) begin
        for (int other = 0; other < 2; other++) begin
          if (report_entry_history[1][other] == entries[port]) begin
            if (report_engine_history[1][other] == engines[port]) begin
              reports_same_pair_back_to_back++;
            end else begin
              reports_same_entry_back_to_back++;
            end
          end
        end
      end
    end
    if (issue_entry >= 0 && issue_entry == confirm_entry && engines[0] == engines[1]) begin
      reports_one_pair_one_cycle++;
    end
  endtask

  // Check every cycle in the middle of the clock period, from the first edge on
  always @(negedge clk_i) begin
    if (cycle > 0) begin
      check_cycle();
    end
  end

  // Advance one clock with the given stimulus. The lookup goes out in the
  // cycle before, after that cycle has been checked, and the step returns once
  // its own cycle has been checked. Configuration changes take effect with the
  // ports, never between a check and the clock edge.
  task automatic step(stimulus_t s);
    int entry;
    bit alloc;
    entry = -1;
    alloc = 0;
    if (s.demand) begin
      entry = find(s.demand_hash);
      if (entry < 0) begin
        entry = choose_victim(s.demand_hash);
        alloc = 1;
      end
    end
    lookup_valid_i = s.demand;
    lookup_entry_i = s.demand ? yd_alloc_idx_t'(entry) : yd_alloc_idx_t'($urandom);
    @(posedge clk_i);
    #1;
    cfg_i = cfg_next;
    drive(s, entry, alloc);
    lookup_valid_i = 1'b0;
    lookup_entry_i = yd_alloc_idx_t'($urandom);
    @(negedge clk_i);
    #1;
  endtask

  function automatic stimulus_t idle();
    stimulus_t s;
    s = '{default: 0};
    s.ready = 1'b1;
    return s;
  endfunction

  // One demand of a PC hash with nothing else in the cycle
  task automatic demand(yd_pc_hash_t hash, bit has_ia, bit ready);
    stimulus_t s;
    s = idle();
    s.demand = 1;
    s.demand_hash = hash;
    s.has_ia = has_ia;
    s.ready = ready;
    step(s);
  endtask

  task automatic issue(yd_pc_hash_t hash, int engine, bit ready);
    stimulus_t s;
    s = idle();
    s.issue = 1;
    s.issue_hash = hash;
    s.issue_engine = engine;
    s.ready = ready;
    step(s);
  endtask

  task automatic confirm(yd_pc_hash_t hash, int engine, bit ready);
    stimulus_t s;
    s = idle();
    s.confirm = 1;
    s.confirm_hash = hash;
    s.confirm_engine = engine;
    s.ready = ready;
    step(s);
  endtask

  // Drain the queue with the ready input held high
  task automatic settle();
    int cycles;
    cycles = 0;
    while (cycles < 4 || model_queue.size() > 0) begin
      step(idle());
      cycles++;
      if (cycles > 4 * QueueDepth) begin
        fail("the queue did not drain");
      end
    end
    popped.delete();
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      fail(what);
    end
  endtask

  // Reset the table and the tag stand-in together
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    tag_valid_i = '0;
    repeat (cycles) step(idle());
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
  endtask

  // Directed: halving with issued and confirmed increments in one cycle
  task automatic directed_halving();
    string message;
    stimulus_t s;
    yd_pc_hash_t pc;
    $display("directed: halving with two increments in one cycle");
    pc = 10'h021;
    cfg_next.epoch_len = 8'd20;
    demand(pc, 0, 1);
    repeat (255) issue(pc, 1, 1);
    repeat (10) confirm(pc, 1, 1);
    s = idle();
    s.issue = 1;
    s.issue_hash = pc;
    s.issue_engine = 1;
    s.confirm = 1;
    s.confirm_hash = pc;
    s.confirm_engine = 1;
    step(s);

    // Both at 255, both increments at once
    repeat (255) issue(pc, 2, 1);
    repeat (255) confirm(pc, 2, 1);
    s.issue_engine   = 2;
    s.confirm_engine = 2;
    step(s);

    // Confirmed overflows alone while issued is below its limit
    repeat (255) confirm(pc, 3, 1);
    repeat (7) issue(pc, 3, 1);
    confirm(pc, 3, 1);

    repeat (18) demand(pc, 0, 1);
    demand(pc, 0, 0);
    expect_true(last_pushed, "the epoch did not close at its length");
    step(idle());
    expect_true(last_popped && last_pop_snap.entry == yd_alloc_idx_t'(find(pc)),
                "the halving snapshot did not close");
    message = $sformatf(
        "engine 1 after the joint halving: %0d/%0d, expected 128/6",
        last_pop_snap.issued[1],
        last_pop_snap.confirmed[1]
    );
    expect_true(last_pop_snap.issued[1] == 8'd128 && last_pop_snap.confirmed[1] == 8'd6, message);
    expect_true(last_pop_snap.issued[2] == 8'd128 && last_pop_snap.confirmed[2] == 8'd128,
                "engine 2 after both counters overflowed is not 128/128");
    expect_true(last_pop_snap.issued[3] == 8'd3 && last_pop_snap.confirmed[3] == 8'd128,
                "engine 3 after a confirmed overflow is not 3/128");
  endtask

  // Directed: counters saturating in the middle of an epoch
  task automatic directed_saturation();
    stimulus_t   s;
    yd_pc_hash_t pc;
    $display("directed: counter saturation mid-epoch");
    pc = 10'h132;
    cfg_next.epoch_len = 8'd16;
    for (int idx = 0; idx < 700; idx++) begin
      s = idle();
      s.issue = 1;
      s.issue_hash = pc;
      s.issue_engine = 0;
      s.confirm = idx % 3 != 0;
      s.confirm_hash = pc;
      s.confirm_engine = 0;
      s.demand = idx % 40 == 0;
      s.demand_hash = pc;
      step(s);
    end
    settle();
  endtask

  // Directed: epoch length lowered below the current count
  task automatic directed_epoch_reprogram();
    yd_pc_hash_t pc;
    $display("directed: epoch length reprogrammed below the current count");
    pc = 10'h243;
    cfg_next.epoch_len = 8'd100;
    repeat (50) begin
      demand(pc, 0, 1);
      expect_true(!last_pushed, "an epoch closed before reaching its length");
    end
    cfg_next.epoch_len = 8'd20;
    demand(pc, 0, 1);
    expect_true(last_pushed, "the lowered epoch length did not close at the next demand");
    repeat (19) begin
      demand(pc, 0, 1);
      expect_true(!last_pushed, "the new epoch closed early");
    end
    demand(pc, 0, 1);
    expect_true(last_pushed, "the new epoch did not close at its length");
    settle();
  endtask

  // Directed: closes postponed while the queue is full
  task automatic directed_postpone();
    yd_pc_hash_t pc;
    $display("directed: postponement when the queue is full");
    cfg_next.epoch_len = 8'd16;
    for (int idx = 0; idx < QueueDepth + 1; idx++) begin
      pc = yd_pc_hash_t'(10'h300 + idx);
      repeat (16) demand(pc, 0, 0);
      if (idx < QueueDepth) begin
        expect_true(last_pushed, "a close into a queue with room was not taken");
      end else begin
        expect_true(last_postponed, "a close into a full queue was not postponed");
      end
    end

    // The postponed PC keeps retrying at each demand while the queue is full
    repeat (3) begin
      demand(10'h308, 0, 0);
      expect_true(last_postponed, "a retried close was not postponed");
    end

    // Free one slot, then the retry succeeds
    step(idle());
    expect_true(last_popped, "the queue did not hand over its head");
    demand(10'h308, 0, 0);
    expect_true(last_pushed, "the retried close did not enter the freed slot");
    settle();
  endtask

  // Directed: dead reset while the queue is full of snapshots
  task automatic directed_dead_full_queue();
    yd_pc_hash_t dead_pc;
    yd_pc_hash_t other_pc;
    stimulus_t s;
    int dead_entry;
    $display("directed: dead reset with a full evaluation queue");
    cfg_next.epoch_len = 8'd16;
    cfg_next.dead_threshold = 8'd150;
    dead_pc = 10'h055;
    for (int idx = 0; idx < QueueDepth; idx++) begin
      other_pc = yd_pc_hash_t'(10'h1a0 + idx);
      if (idx % 2 == 0) begin
        repeat (16) demand(dead_pc, 1, 0);
      end else begin
        repeat (16) demand(other_pc, 0, 0);
      end
    end
    expect_true(model_queue.size() == QueueDepth, "the queue did not fill");
    dead_entry = find(dead_pc);

    // Run the dead counter to its threshold while closes keep being postponed
    cfg_next.dead_threshold = 8'd80;
    while (!last_dead_reset) begin
      demand(dead_pc, 1, 0);
    end
    expect_true(model_queue.size() == QueueDepth / 2,
                "the dead entry's snapshots were not all discarded");
    for (int idx = 0; idx < model_queue.size(); idx++) begin
      expect_true(model_queue[idx].snap.entry != yd_alloc_idx_t'(dead_entry),
                  "a snapshot of the dead entry is still queued");
    end

    // A filter report in the demand cycle holds the dead counter at zero
    $display("directed: filter report and demand in the same cycle");
    cfg_next.dead_threshold = 8'd3;
    cfg_next.epoch_len = 8'd200;
    repeat (2) demand(dead_pc, 1, 1);
    s = idle();
    s.demand = 1;
    s.demand_hash = dead_pc;
    s.has_ia = 1;
    s.filter = 1;
    s.filter_hash = dead_pc;
    step(s);
    expect_true(!last_dead_reset, "a same-cycle filter report did not clear the dead counter");
    repeat (2) begin
      demand(dead_pc, 1, 1);
      expect_true(!last_dead_reset, "the dead counter fired early");
    end
    demand(dead_pc, 1, 1);
    expect_true(last_dead_reset, "the dead counter did not fire at its threshold");

    // A filter report between demands clears it as well
    repeat (2) demand(dead_pc, 1, 1);
    s = idle();
    s.filter = 1;
    s.filter_hash = dead_pc;
    step(s);
    demand(dead_pc, 1, 1);
    expect_true(!last_dead_reset, "a filter report between demands did not clear the counter");

    // The counter holds while the PC has no IA engine
    repeat (2) demand(dead_pc, 1, 1);
    repeat (10) begin
      demand(dead_pc, 0, 1);
      expect_true(!last_dead_reset, "the dead counter moved without an IA engine");
    end
    demand(dead_pc, 1, 1);
    expect_true(last_dead_reset, "the held dead counter did not resume");

    // A dead reset in the cycle of an epoch close discards the close
    cfg_next.epoch_len = 8'd3;
    demand(dead_pc, 1, 1);
    demand(dead_pc, 1, 1);
    demand(dead_pc, 1, 1);
    expect_true(last_dead_reset && !last_pushed, "a close met a dead reset and was kept");
    settle();
  endtask

  // Directed: reports for PC hashes that no entry holds
  task automatic directed_unheld();
    stimulus_t   s;
    yd_pc_hash_t pc;
    $display("directed: updates for a PC hash that no entry holds");
    pc = 10'h0e7;
    cfg_next.epoch_len = 8'd16;
    cfg_next.dead_threshold = 8'd2;
    demand(pc, 1, 1);
    for (int idx = 0; idx < 40; idx++) begin
      s = idle();
      // Same set, other tags; and another set with the same tag
      s.issue = 1;
      s.issue_hash = pc ^ 10'h040;
      s.issue_engine = idx % 4;
      s.confirm = 1;
      s.confirm_hash = pc ^ 10'h001;
      s.confirm_engine = idx % 4;
      s.filter = 1;
      s.filter_hash = pc ^ 10'h200;
      step(s);
    end
    demand(pc, 1, 1);
    expect_true(last_dead_reset, "a filter report for another PC hash cleared the dead counter");
    cfg_next.dead_threshold = 8'd150;
    repeat (16) demand(pc, 0, 1);
    step(idle());
    expect_true(last_popped, "the epoch did not close");
    for (int engine = 0; engine < Engines; engine++) begin
      expect_true(last_pop_snap.issued[engine] == 0 && last_pop_snap.confirmed[engine] == 0,
                  "a report for another PC hash changed the counters");
    end
    settle();
  endtask

  // Directed: a flipped parity bit in each table, and its outcome
  task automatic directed_parity();
    yd_pc_hash_t pc;
    yd_pc_hash_t other;
    yd_pc_hash_t filler;
    stimulus_t s;
    longint seen;
    int entry;
    $display("directed: parity flips in the counts, the counters and the queue");
    cfg_next.epoch_len = 8'd8;
    cfg_next.dead_threshold = 8'd150;
    pc = 10'h1c5;
    demand(pc, 0, 1);

    // A lane write stores the flip, and the entry's next report two cycles
    // later fails, restarts the counts from its own increment and the epoch
    repeat (3) issue(pc, 0, 1);
    demand(pc, 0, 1);
    inject_armed[ParCounts] = 1'b1;
    issue(pc, 0, 1);
    step(idle());
    expect_true(!inject_armed[ParCounts], "the lane write did not take the flip");
    seen = total_lane_lost;
    issue(pc, 1, 1);
    step(idle());
    expect_true(total_lane_lost == seen + 1, "a report of a flipped count word did not fail");
    repeat (7) demand(pc, 0, 1);
    expect_true(!last_pushed, "the epoch did not restart with the lost counts");
    demand(pc, 0, 1);
    expect_true(last_pushed, "the restarted epoch did not close at its length");

    // A report in the cycle after the flipped write takes the forwarded word
    inject_armed[ParCounts] = 1'b1;
    issue(pc, 2, 1);
    seen = total_lane_lost;
    issue(pc, 2, 1);
    step(idle());
    step(idle());
    expect_true(total_lane_lost == seen, "a forwarded count word failed");

    // The demand's snapshot read fails, so the demand closes no epoch
    inject_armed[ParCounts] = 1'b1;
    issue(pc, 3, 1);
    repeat (3) step(idle());
    seen = total_snap_lost;
    demand(pc, 0, 1);
    expect_true(total_snap_lost == seen + 1, "a snapshot of a flipped count word did not fail");
    settle();

    // The demand and dead counters
    inject_armed[ParDemand] = 1'b1;
    demand(pc, 1, 1);
    expect_true(!inject_armed[ParDemand], "the demand write did not take the flip");
    step(idle());
    seen = total_state_lost;
    demand(pc, 1, 1);
    expect_true(total_state_lost == seen + 1, "a flipped counter word did not fail");
    inject_armed[ParDemand] = 1'b1;
    demand(pc, 1, 1);
    demand(pc, 1, 1);
    step(idle());
    demand(pc, 1, 1);
    expect_true(total_state_lost == seen + 1, "a forwarded counter word failed");
    settle();

    // A queued snapshot whose row holds the flip is lost when the head is
    // read from its row, and its entry restarts
    cfg_next.epoch_len = 8'd16;
    other = 10'h2d6;
    repeat (16) demand(other, 0, 0);
    inject_armed[ParQueue] = 1'b1;
    repeat (16) demand(pc, 0, 0);
    expect_true(!inject_armed[ParQueue], "the push did not take the flip");
    seen = total_head_lost;
    repeat (3) step(idle());
    expect_true(total_head_lost == seen + 1, "a flipped queued snapshot was offered");
    settle();

    // The same, after another PC took the entry, which is then left alone
    entry = find(pc);
    repeat (16) demand(other, 0, 0);
    inject_armed[ParQueue] = 1'b1;
    repeat (16) demand(pc, 0, 0);
    filler = pc;
    while (find(pc) == entry) begin
      filler = yd_pc_hash_t'({6'(filler[9:4] + 1), pc[3:0]});
      demand(filler, 0, 0);
    end
    seen = total_head_unowned;
    repeat (3) step(idle());
    expect_true(total_head_unowned == seen + 1, "the lost snapshot's entry was not left alone");
    settle();

    // Allocation states lost in the allocation table clear their entries
    demand(pc, 1, 1);
    repeat (4) issue(pc, 0, 1);
    s = idle();
    s.state_lost[find(pc)] = 1'b1;
    step(s);
    cfg_next.epoch_len = 8'd4;
    repeat (4) demand(pc, 1, 1);
    expect_true(last_pushed, "the entry cleared by a lost state did not close its epoch");
    settle();
    cfg_next.epoch_len = 8'd100;
  endtask

  // Arm a parity flip of each table now and then, and lose an allocation
  // state rarely
  task automatic arm_random_flips(ref stimulus_t s);
    for (int t = 0; t < ParTables; t++) begin
      if (!inject_armed[t] && $urandom_range(299) == 0) begin
        inject_armed[t] = 1'b1;
      end
    end
    if ($urandom_range(999) == 0) begin
      s.state_lost[$urandom_range(Entries - 1)] = 1'b1;
    end
  endtask

  // Random traffic over a pool of PCs that share a few sets
  // With saturate set, a few PCs take heavy report traffic over long epochs.
  task automatic random_traffic(int cycles, bit with_reset, bit saturate);
    yd_pc_hash_t pool[24];
    bit ia[yd_pc_hash_t];
    stimulus_t s;
    int hold_ready;
    int pool_size;
    $display("random: %0d cycles%s%s", cycles, with_reset ? " with resets in mid-traffic" : "",
             saturate ? ", long epochs and heavy reports" : "");
    foreach (pool[idx]) begin
      pool[idx] = yd_pc_hash_t'({$urandom_range(63), 4'(idx % 5)});
    end
    pool_size  = saturate ? 4 : 24;
    hold_ready = 0;
    if (saturate) begin
      cfg_next.epoch_len = 8'd255;
      cfg_next.dead_threshold = 8'd255;
    end
    for (int idx = 0; idx < cycles; idx++) begin
      if (!saturate && $urandom_range(499) == 0) begin
        cfg_next.epoch_len = 8'($urandom_range(1, 40));
      end
      if (!saturate && $urandom_range(499) == 0) begin
        cfg_next.dead_threshold = 8'($urandom_range(4) == 0 ? 255 : $urandom_range(1, 40));
      end
      s = idle();
      s.demand = saturate ? $urandom_range(9) < 2 : $urandom_range(9) < 7;
      s.demand_hash = pool[$urandom_range(pool_size-1)];
      if (!ia.exists(s.demand_hash) || $urandom_range(63) == 0) begin
        ia[s.demand_hash] = $urandom_range(2) != 0;
      end
      s.has_ia = ia[s.demand_hash];
      s.flush = $urandom_range(999) == 0;
      s.filter = $urandom_range(9) < 2;
      s.filter_hash = $urandom_range(9) == 0 ? yd_pc_hash_t'($urandom) :
          pool[$urandom_range(pool_size-1)];
      s.issue = saturate ? $urandom_range(9) < 9 : $urandom_range(9) < 5;
      s.issue_hash = $urandom_range(9) == 0 ? yd_pc_hash_t'($urandom) :
          pool[$urandom_range(pool_size-1)];
      s.issue_engine = $urandom_range(3);
      s.confirm = saturate ? $urandom_range(9) < 7 : $urandom_range(9) < 4;
      s.confirm_hash = $urandom_range(4) == 0 ? s.issue_hash : pool[$urandom_range(pool_size-1)];
      s.confirm_engine = $urandom_range(1) ? s.issue_engine : $urandom_range(3);
      if (hold_ready > 0) begin
        hold_ready--;
        s.ready = 0;
      end else begin
        s.ready = $urandom_range(3) != 0;
        if ($urandom_range(199) == 0) begin
          hold_ready = $urandom_range(20, 200);
        end
      end
      arm_random_flips(s);
      step(s);
      if (with_reset && $urandom_range(2999) == 0) begin
        apply_reset($urandom_range(1, 3));
      end
    end
    settle();
  endtask

  // Stress: issue and confirmation reports every cycle on a few hot entries,
  // with allocations, dead resets and epoch closes landing on the same entries
  task automatic lane_stress(int cycles);
    yd_pc_hash_t pool[8];
    yd_pc_hash_t last_issue_hash;
    yd_pc_hash_t last_demand_hash;
    int last_issue_engine;
    bit ia[8];
    stimulus_t s;
    int pick;
    int hold_ready;
    bit long_phase;
    longint clears_before[ClearKinds][ReportAges];
    longint halvings_before;
    string summary;
    $display("stress: reports on both lanes every cycle for %0d cycles", cycles);

    // Six PCs share one set of four ways, so demands keep reallocating entries
    // that still take reports. Two more live in another set.
    foreach (pool[idx]) begin
      pool[idx] = idx < 6 ? yd_pc_hash_t'({6'(idx * 7 + 3), 4'h9}) : yd_pc_hash_t'({6'(idx), 4'h2});
      ia[idx] = idx % 2 == 0;
    end
    clears_before = clear_meets_report;
    halvings_before = total_halvings;
    last_issue_hash = pool[0];
    last_demand_hash = pool[0];
    last_issue_engine = 0;
    hold_ready = 0;
    long_phase = 0;

    for (int idx = 0; idx < cycles; idx++) begin
      // Alternate short epochs and low dead thresholds with long phases that
      // let pairs saturate and halve
      if (idx % 1000 == 0) begin
        long_phase = idx % 3000 == 2000;
        last_demand_hash = long_phase ? pool[0] : last_demand_hash;
        last_issue_hash = long_phase ? pool[0] : last_issue_hash;
        cfg_next.epoch_len = long_phase ? 8'd255 : 8'($urandom_range(2, 12));
        cfg_next.dead_threshold = long_phase ? 8'd255 : 8'($urandom_range(2, 8));
      end

      s = idle();
      pick = long_phase ? 0 : $urandom_range(7);
      s.demand = long_phase ? $urandom_range(19) == 0 : $urandom_range(9) < 6;
      s.demand_hash = $urandom_range(2) == 0 || long_phase ? last_demand_hash : pool[pick];
      if ($urandom_range(31) == 0) begin
        ia[pick] = !ia[pick];
      end
      s.has_ia = ia[pick];

      // Issue on the same pair as last cycle, on the demanded PC, or anywhere.
      // A long phase keeps most reports on one pair.
      s.issue  = 1;
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3, 4: s.issue_hash = last_issue_hash;
        5, 6, 7: s.issue_hash = last_demand_hash;
        default: s.issue_hash = pool[long_phase?$urandom_range(1) : $urandom_range(7)];
      endcase
      if (long_phase) begin
        s.issue_engine = $urandom_range(4) != 0 ? 0 : $urandom_range(3);
      end else begin
        s.issue_engine = $urandom_range(2) != 0 ? last_issue_engine : $urandom_range(3);
      end

      // Confirm on the issue pair, on the issue entry, or elsewhere
      s.confirm = 1;
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin
          s.confirm_hash   = s.issue_hash;
          s.confirm_engine = s.issue_engine;
        end
        4, 5, 6: begin
          s.confirm_hash   = s.issue_hash;
          s.confirm_engine = $urandom_range(3);
        end
        default: begin
          s.confirm_hash   = pool[$urandom_range(7)];
          s.confirm_engine = $urandom_range(3);
        end
      endcase

      s.flush = $urandom_range(1999) == 0;
      s.filter = $urandom_range(7) == 0;
      s.filter_hash = pool[$urandom_range(7)];
      if (hold_ready > 0) begin
        hold_ready--;
        s.ready = 0;
      end else begin
        s.ready = $urandom_range(7) != 0;
        if ($urandom_range(499) == 0) begin
          hold_ready = $urandom_range(20, 60);
        end
      end

      arm_random_flips(s);
      step(s);
      last_issue_hash   = s.issue_hash;
      last_issue_engine = s.issue_engine;
      if (s.demand) begin
        last_demand_hash = s.demand_hash;
      end
    end

    // Report and require every hazard class
    for (int kind = 0; kind < ClearKinds; kind++) begin
      summary = $sformatf(
          "stress: %s with a report on its entry",
          kind == 0 ? "allocations" : kind == 1 ? "dead resets" : "closes"
      );
      for (int age = 0; age < ReportAges; age++) begin
        summary = {
          summary,
          $sformatf(
              " %0d cycle(s) before: %0d",
              age,
              clear_meets_report[kind][age] - clears_before[kind][age]
          )
        };
        expect_true(clear_meets_report[kind][age] > clears_before[kind][age], $sformatf(
                    "stress: no clear of kind %0d met a report %0d cycle(s) before", kind, age));
      end
      $display("%s", summary);
    end
    $display("stress: halvings %0d", total_halvings - halvings_before);
    expect_true(total_halvings > halvings_before, "stress: no pair halved");
    cfg_next.epoch_len = 8'd100;
    cfg_next.dead_threshold = 8'd150;
    settle();
  endtask

  // Main sequence
  initial begin
    int seed;
    stimulus_t s;
    bit all_seen;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("sample_table: seed %0d", seed);

    total_pushes = 0;
    total_pops = 0;
    total_postponed = 0;
    total_dead_resets = 0;
    total_discarded = 0;
    total_halvings = 0;
    total_joint_halvings = 0;
    total_flushes = 0;
    total_unheld_reports = 0;
    total_lane_lost = 0;
    total_snap_lost = 0;
    total_state_lost = 0;
    total_head_lost = 0;
    total_head_unowned = 0;
    total_lost_states = 0;
    foreach (total_flips[t]) total_flips[t] = 0;
    inject_armed = '0;
    cfg_next = '0;
    cfg_next.epoch_len = 8'd100;
    cfg_next.dead_threshold = 8'd150;
    cfg_next.pb = 9'd192;
    cfg_next.db = 9'd13;
    cfg_i = cfg_next;
    lookup_valid_i = 1'b0;
    lookup_entry_i = '0;
    tag_valid_i = '0;
    tag_i = '0;
    rst_ni = 1'b0;
    drive(idle(), -1, 0);
    model_reset();
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    // A demand in the first cycle after reset
    $display("reset: demand in the first cycle after reset");
    s = idle();
    s.demand = 1;
    s.demand_hash = 10'h3ff;
    s.has_ia = 1;
    s.issue = 1;
    s.issue_hash = 10'h3ff;
    step(s);

    directed_halving();
    directed_saturation();
    directed_epoch_reprogram();
    directed_postpone();
    directed_dead_full_queue();
    directed_unheld();
    directed_parity();

    // Reset in the middle of a full queue, then demand at once
    $display("reset: in mid-traffic with a full queue");
    cfg_next.epoch_len = 8'd16;
    for (int idx = 0; idx < QueueDepth; idx++) begin
      repeat (16) demand(yd_pc_hash_t'(10'h010 + idx), 0, 0);
    end
    apply_reset(2);
    s = idle();
    s.demand = 1;
    s.demand_hash = 10'h010;
    step(s);
    expect_true(!snap_valid_o, "the queue kept a snapshot across reset");
    settle();

    reports_same_pair_back_to_back = 0;
    reports_same_entry_back_to_back = 0;
    reports_one_pair_one_cycle = 0;
    foreach (clear_meets_report[kind, age]) clear_meets_report[kind][age] = 0;
    foreach (report_entry_history[age, port]) report_entry_history[age][port] = -1;
    lane_stress(10_000);
    $display(
        "stress: back-to-back reports on one pair %0d, on one entry %0d, one pair in one cycle %0d",
        reports_same_pair_back_to_back, reports_same_entry_back_to_back,
        reports_one_pair_one_cycle);
    expect_true(
        reports_same_pair_back_to_back > 0 && reports_same_entry_back_to_back > 0 &&
                reports_one_pair_one_cycle > 0,
        "stress: a back-to-back report case did not occur");

    random_traffic(60_000, 0, 0);
    random_traffic(40_000, 0, 1);
    random_traffic(120_000, 1, 0);

    $display("pushes %0d pops %0d postponed %0d dead resets %0d discarded %0d", total_pushes,
             total_pops, total_postponed, total_dead_resets, total_discarded);
    $display("halvings %0d (with both increments %0d), reports for unheld hashes %0d",
             total_halvings, total_joint_halvings, total_unheld_reports);
    $display("flushes %0d", total_flushes);
    $display("parity flips %0d counts, %0d counters, %0d queue", total_flips[ParCounts],
             total_flips[ParDemand], total_flips[ParQueue]);
    $display("parity errors: lanes %0d, snapshots %0d, counters %0d, queue heads %0d (%0d left alone), lost states %0d",
             total_lane_lost, total_snap_lost, total_state_lost, total_head_lost,
             total_head_unowned, total_lost_states);
    all_seen = total_postponed > 0 && total_discarded > 0 && total_joint_halvings > 0 &&
        total_unheld_reports > 0 && total_flushes > 0 && total_lane_lost > 0 &&
        total_snap_lost > 0 && total_state_lost > 0 && total_head_lost > 0 &&
        total_head_unowned > 0 && total_lost_states > 0;
    expect_true(all_seen, "a scenario did not occur");
    $display("PASS sample_table");
    $finish;
  end

endmodule
