// Sandbox unit testbench
// Plusargs: +SEED=<n> reseeds the stimulus (default from +verilator+seed), +CYCLES=<n> random cycles (default 100000)

module tb_sandbox;
  import yd_pkg::*;
  import yd_sbq_model_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;

  logic                 clk_i;
  logic                 rst_ni;

  // Stimulus
  yd_demand_t           demand;
  logic                 filter_valid;
  yd_filter_req_t       filter_req;
  logic                 unpin_valid;
  yd_sb_loc_t           unpin_loc;
  logic                 drop_armed;
  logic                 invalidate_valid;
  yd_sb_loc_t           invalidate_loc;

  // Outputs
  yd_pc_engine_report_t confirm;
  yd_pc_report_t        filter_report;
  logic                 survivor_valid;
  yd_queue_entry_t      survivor;
  logic                 evt_filter_dup;
  logic                 evt_filter_pinned;

  // Parity flips armed as the register block arms them, entry 0 for the
  // ways and entry 1 for the trees
  logic                 [1:0] par_inject;
  logic                 [1:0] par_inject_taken;
  yd_par_error_t        [1:0] par_error;

  yd_sandbox u_sandbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .demand_i           (demand),
      .filter_valid_i     (filter_valid),
      .filter_i           (filter_req),
      .unpin_valid_i      (unpin_valid),
      .unpin_loc_i        (unpin_loc),
      .failed_release_i   (1'b0),
      .invalidate_loc_i   (invalidate_loc),
      .drop_armed_i       (drop_armed),
      .confirm_o          (confirm),
      .filter_report_o    (filter_report),
      .survivor_valid_o   (survivor_valid),
      .survivor_o         (survivor),
      .evt_filter_dup_o   (evt_filter_dup),
      .evt_filter_pinned_o(evt_filter_pinned),
      .par_inject_i       (par_inject),
      .par_inject_taken_o (par_inject_taken),
      .par_error_o        (par_error)
  );

  // Drop the armed entry when a survivor arrives, as the queue does
  assign invalidate_valid = drop_armed && survivor_valid;

  // Clock and watchdog
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  longint cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("FAIL sandbox: watchdog expired after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

  event_log coverage = new();
  sandbox_model sandbox = new(coverage);
  string test_name;
  int unsigned checks;

  // Pinned entries the testbench holds, as a queue would
  yd_sb_loc_t held[$];
  longint held_since[$];
  yd_pc_engine_report_t confirms[$];
  yd_line_t survivor_lines[$];
  int unsigned duplicates;
  int unsigned way_reports;
  int unsigned tree_reports;

  function automatic void fail(string reason);
    $display("FAIL sandbox: [%s] cycle %0d: %s", test_name, cycle, reason);
    $fatal(1);
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic void check_cycle();
    yd_pc_engine_report_t expect_confirm;
    bit expect_report_valid;
    yd_pc_hash_t expect_report_pc_hash;

    if (!rst_ni) begin
      sandbox.reset();
      held.delete();
      held_since.delete();
      if (survivor_valid || confirm.valid || filter_report.valid || evt_filter_dup
          || evt_filter_pinned)
        fail("an output is valid during reset");
      return;
    end

    expect_confirm = sandbox.confirm_report;
    expect_report_valid = sandbox.filter_valid;
    expect_report_pc_hash = sandbox.filter_req.pc_hash;
    sandbox.cycle = cycle;
    sandbox.inject_ways = par_inject[0];
    sandbox.inject_tree = par_inject[1];
    sandbox.filter_cycle(drop_armed, invalidate_loc);
    sandbox.confirm_cycle(unpin_valid, unpin_loc);
    if (sandbox.error != "") fail(sandbox.error);

    checks++;
    if (confirm.valid !== expect_confirm.valid) fail("confirmation valid differs from the model");
    if (confirm.valid && (confirm !== expect_confirm))
      fail($sformatf("confirmation %p, model %p", confirm, expect_confirm));
    if (filter_report.valid !== expect_report_valid) fail("filter report valid differs");
    if (filter_report.valid && (filter_report.pc_hash !== expect_report_pc_hash))
      fail("filter report PC hash differs");
    if (survivor_valid !== (sandbox.filter_result == FILTER_PASS))
      fail($sformatf("survivor valid %0b, model %s", survivor_valid, sandbox.filter_result.name()));
    if (survivor_valid && (survivor !== sandbox.survivor))
      fail($sformatf("survivor %p, model %p", survivor, sandbox.survivor));
    if (evt_filter_dup !== (sandbox.filter_result == FILTER_DUPLICATE))
      fail("duplicate event differs");
    if (evt_filter_pinned !== (sandbox.filter_result == FILTER_SET_PINNED))
      fail("pinned-set event differs");
    if (invalidate_valid !== sandbox.dropped) fail("drop differs from the model");
    if (u_sandbox.invalidate_now !== invalidate_valid) fail("sandbox takes a drop the queue does not make");

    // Parity reports, one cycle after their outcomes, and taken flips
    if (par_inject_taken !== {sandbox.taken_tree, sandbox.taken_ways})
      fail($sformatf("inject taken %b, model %b", par_inject_taken,
                     {sandbox.taken_tree, sandbox.taken_ways}));
    if (par_error[0].valid !== sandbox.ways_port_report) fail("way parity report differs");
    if (par_error[0].valid && ((par_error[0].table_id !== YD_PAR_SANDBOX_WAYS)
                               || (int'(par_error[0].index) != sandbox.ways_port_index)))
      fail($sformatf("way parity report %p, model index %0d", par_error[0],
                     sandbox.ways_port_index));
    if (par_error[1].valid !== sandbox.tree_port_report) fail("tree parity report differs");
    if (par_error[1].valid && ((par_error[1].table_id !== YD_PAR_SANDBOX_PLRU)
                               || (int'(par_error[1].index) != sandbox.tree_port_index)))
      fail($sformatf("tree parity report %p, model index %0d", par_error[1],
                     sandbox.tree_port_index));
    if (par_error[0].valid) way_reports++;
    if (par_error[1].valid) tree_reports++;

    // Remove the dropped entry before a survivor may take its way
    if (invalidate_valid) begin
      foreach (held[i]) begin
        if (held[i] == invalidate_loc) begin
          held.delete(i);
          held_since.delete(i);
          break;
        end
      end
    end

    if (survivor_valid) begin
      foreach (held[i]) if (held[i] == survivor.loc) fail("survivor replaced a pinned entry");
      held.push_back(survivor.loc);
      held_since.push_back(cycle);
      survivor_lines.push_back(survivor.line);
    end
    if (confirm.valid) confirms.push_back(confirm);
    if (evt_filter_dup) duplicates++;

    sandbox.advance(demand, filter_valid, filter_req);
  endfunction

  task automatic step();
    logic [1:0] taken;
    #1;
    taken = par_inject_taken;
    check_cycle();
    @(negedge clk_i);
    // Drop a taken flip at the edge, as the register block does
    par_inject = par_inject & ~taken;
    if (!rst_ni) par_inject = '0;
    demand.valid = 1'b0;
    filter_valid = 1'b0;
    unpin_valid = 1'b0;
    drop_armed = 1'b0;
    demand.line = yd_line_t'({$urandom, $urandom});
    filter_req.line = yd_line_t'({$urandom, $urandom});
    unpin_loc = 8'($urandom);
    invalidate_loc = 8'($urandom);
  endtask

  function automatic yd_line_t make_line(int bank, int set, longint upper);
    yd_line_t line;
    line[0] = 1'(bank);
    line[5:1] = 5'(set);
    line[49:6] = 44'(upper);
    return line;
  endfunction

  task automatic put_candidate(yd_line_t line, yd_pc_hash_t pc_hash);
    filter_valid = 1'b1;
    filter_req.line = line;
    filter_req.pc_hash = pc_hash;
    filter_req.engine = yd_engine_e'($urandom_range(3));
    filter_req.level = 3'($urandom_range(6));
  endtask

  task automatic put_demand(yd_line_t line, yd_pc_hash_t pc_hash);
    demand = yd_demand_t'({$urandom, $urandom, $urandom, $urandom});
    demand.valid = 1'b1;
    demand.line = line;
    demand.pc_hash = pc_hash;
  endtask

  // Unpin the held entry at a position, as an issue handshake does
  task automatic release_held(int index);
    unpin_valid = 1'b1;
    unpin_loc   = held[index];
    held.delete(index);
    held_since.delete(index);
  endtask

  // Name the held entry at a position as the one a survivor of this cycle
  // drops, as a full queue does
  task automatic arm_drop(int index);
    drop_armed = 1'b1;
    invalidate_loc = held[index];
  endtask

  task automatic start_test(string name);
    test_name = name;
    $display("[%0d] test %s", cycle, name);
    rst_ni = 1'b0;
    step();
    rst_ni = 1'b1;
    confirms.delete();
    survivor_lines.delete();
    duplicates = 0;
    way_reports = 0;
    tree_reports = 0;
    par_inject = '0;
  endtask

  // Unpin one cycle after the insert, with a demand meeting the unpin
  task automatic test_early_unpin();
    yd_line_t line;
    start_test("unpin right after the insert");
    line = make_line(1, 5, 64'h55);
    put_candidate(line, 10'h155);
    step();
    // The insert lands now, the demand compares in the next cycle
    put_demand(line, 10'h155);
    step();
    release_held(0);
    step();
    step();
    expect_true(confirms.size() == 1, "demand beside the unpin counts");

    line = make_line(1, 6, 64'h66);
    put_candidate(line, 10'h166);
    step();
    step();
    release_held(0);
    put_demand(line, 10'h166);
    step();
    step();
    step();
    expect_true(confirms.size() == 2, "demand after the unpin counts");

    // A demand one cycle ahead of the unpin only marks the entry used
    line = make_line(0, 7, 64'h77);
    put_candidate(line, 10'h177);
    step();
    put_demand(line, 10'h177);
    step();
    step();
    release_held(0);
    put_demand(line, 10'h177);
    step();
    step();
    step();
    expect_true(confirms.size() == 2, "demands around a later unpin count nothing");
  endtask

  // Candidates beside the drop of a held line. The drop is armed in the
  // compare cycle and the outputs are read in that cycle.
  task automatic test_drop_and_candidate();
    yd_line_t line;
    yd_line_t other;
    start_test("candidate of the line its survival drops");
    line = make_line(0, 9, 64'h99);
    put_candidate(line, 10'h099);
    step();
    step();
    put_candidate(line, 10'h099);
    step();
    arm_drop(0);
    #1;
    expect_true(survivor_valid && invalidate_valid && !evt_filter_dup,
                "candidate passes and drops the old copy");
    expect_true(survivor.loc.way == 2'd0, "the freed way is taken again");
    step();
    put_candidate(line, 10'h099);
    step();
    step();
    expect_true(duplicates == 1 && survivor_lines.size() == 2 && held.size() == 1,
                "new copy filters the next candidate");

    start_test("candidates of other lines beside an armed drop");
    line  = make_line(1, 2, 64'h12);
    other = make_line(1, 2, 64'h13);
    put_candidate(line, 10'h012);
    step();
    put_candidate(other, 10'h013);
    step();
    step();
    put_candidate(other, 10'h013);
    step();
    arm_drop(0);
    #1;
    expect_true(evt_filter_dup && !invalidate_valid, "no survivor, so no drop");
    step();
    put_candidate(make_line(1, 2, 64'h14), 10'h014);
    step();
    arm_drop(0);
    #1;
    expect_true(survivor_valid && invalidate_valid && survivor.loc.way == 2'd2,
                "another line passes beside the drop and takes a free way");
    step();
    expect_true(held.size() == 2 && duplicates == 1 && survivor_lines.size() == 3,
                "held entries after the drop");

    // Way 0 is now free below the way of the line 0x13, which is dropped
    put_candidate(other, 10'h013);
    step();
    arm_drop(0);
    #1;
    expect_true(survivor_valid && invalidate_valid && survivor.loc.way == 2'd0
                && invalidate_loc.way == 2'd1, "the lowest invalid way is taken");
    step();
  endtask

  // A demand compared in the cycle that a queue drop invalidates its line.
  // The line never left on the issue port, so nothing is confirmed.
  task automatic test_demand_meets_drop();
    yd_line_t line;
    yd_line_t other;
    start_test("demand in the drop cycle of its line");
    line  = make_line(0, 3, 64'h33);
    other = make_line(1, 4, 64'h44);
    put_candidate(line, 10'h033);
    step();
    step();
    expect_true(held.size() == 1 && held[0].set == 5'd3, "line is held");

    put_demand(line, 10'h033);
    put_candidate(other, 10'h044);
    step();
    arm_drop(0);
    #1;
    expect_true(survivor_valid && invalidate_valid,
                "other line passes and drops the line under compare");
    step();
    step();
    expect_true(confirms.size() == 0, "dropped line confirms nothing");

    // The dropped line is gone, so a candidate of it passes again
    put_candidate(line, 10'h033);
    step();
    #1;
    expect_true(survivor_valid && !evt_filter_dup, "dropped line is new again");
    step();
  endtask

  // Failing way words and trees, through flips armed for the next insert
  task automatic test_parity();
    yd_line_t line;
    yd_line_t other;
    yd_line_t fill[4];
    start_test("failing way word of a pinned and then an unpinned way");
    line  = make_line(0, 11, 64'h1b1);
    other = make_line(0, 11, 64'h1b2);
    par_inject[0] = 1'b1;
    put_candidate(line, 10'h0b1);
    step();
    step();
    expect_true(par_inject == 2'b00, "the insert took the way flip");
    put_candidate(other, 10'h0b2);
    step();
    #1;
    expect_true(evt_filter_dup && !survivor_valid,
                "a pinned failing way drops the candidate and is kept");
    step();
    #1;
    expect_true(!par_error[0].valid, "the kept way is not reported");
    release_held(0);
    step();
    put_candidate(other, 10'h0b2);
    step();
    #1;
    expect_true(evt_filter_dup && !par_error[0].valid,
                "an unpinned failing way drops the candidate");
    step();
    #1;
    expect_true(par_error[0].valid && (par_error[0].index == 8'd11),
                "the invalidated way is reported in the next cycle");
    put_candidate(line, 10'h0b1);
    step();
    #1;
    expect_true(survivor_valid && (survivor.loc.way == 2'd0),
                "the invalidated way takes the line again");
    step();
    expect_true(way_reports == 1, "one report for the failing filter copy");

    start_test("failing confirmation copy");
    line = make_line(1, 20, 64'h2c4);
    par_inject[0] = 1'b1;
    put_candidate(line, 10'h2c4);
    step();
    step();
    release_held(0);
    step();
    put_demand(line, 10'h2c4);
    step();
    #1;
    expect_true(!par_error[0].valid, "no report in the cycle of the confirmation compare");
    step();
    #1;
    expect_true(par_error[0].valid && (par_error[0].index == 8'd52),
                "the failing confirmation copy is reported after its compare");
    step();
    expect_true(confirms.size() == 0, "a failing confirmation copy confirms nothing");
    put_demand(line, 10'h2c4);
    step();
    step();
    step();
    expect_true(confirms.size() == 0 && way_reports == 1, "the used way is not reported again");

    start_test("failing tree of a full set");
    for (int w = 0; w < 4; w++) fill[w] = make_line(1, 7, 64'h300 + w);
    for (int w = 0; w < 4; w++) begin
      put_candidate(fill[w], 10'h300);
      step();
    end
    par_inject[1] = 1'b1;
    step();
    expect_true(par_inject == 2'b00, "the last insert took the tree flip");
    // Keep ways 0 and 1 pinned, so that the first unpinned way is way 2
    release_held(3);
    step();
    release_held(2);
    step();
    put_candidate(make_line(1, 7, 64'h3f0), 10'h3f0);
    step();
    #1;
    expect_true(survivor_valid && (survivor.loc.way == 2'd2) && !par_error[1].valid,
                "the first unpinned way is the victim");
    step();
    #1;
    expect_true(par_error[1].valid && (par_error[1].index == 8'd39),
                "the tree is reported in the cycle after its insert");
    put_candidate(make_line(1, 7, 64'h3f1), 10'h3f1);
    step();
    #1;
    expect_true(survivor_valid && !par_error[1].valid, "the rewritten tree passes");
    step();
    step();
    expect_true(tree_reports == 1, "one report for the failing tree");
  endtask

  yd_line_t pool[$];
  yd_pc_hash_t pc_pool[4];
  yd_line_t recent_line[4];
  yd_pc_hash_t recent_pc[4];

  task automatic test_random(int cycles);
    int bank, set, release_pct;
    yd_line_t line;
    yd_pc_hash_t pc_hash;
    start_test("random traffic");
    for (int i = 0; i < cycles; i++) begin
      if (i % 2000 == 0) begin
        pool.delete();
        repeat ($urandom_range(
            1, 12
        )) begin
          bank = $urandom_range(1);
          set  = $urandom_range(31);
          repeat ($urandom_range(2, 9)) pool.push_back(make_line(bank, set, {$urandom, $urandom}));
        end
        foreach (pc_pool[k]) pc_pool[k] = 10'($urandom);
        release_pct = $urandom_range(5, 60);
      end
      for (int d = 3; d > 0; d--) begin
        recent_line[d] = recent_line[d-1];
        recent_pc[d]   = recent_pc[d-1];
      end
      recent_line[0] = pool[$urandom_range(pool.size()-1)];
      recent_pc[0]   = pc_pool[$urandom_range(3)];
      if ($urandom_range(99) < 70) begin
        line = ($urandom_range(3) == 0) ? recent_line[$urandom_range(1, 3)] : recent_line[0];
        put_candidate(line, recent_pc[0]);
        recent_line[0] = line;
      end
      if ($urandom_range(99) < 60) begin
        pc_hash = recent_pc[$urandom_range(3)];
        put_demand(recent_line[$urandom_range(3)], pc_hash);
      end
      // Release held entries, the young ones more often, and arm drops of the
      // old ones more often
      if (held.size() > 0 && $urandom_range(99) < release_pct)
        release_held($urandom_range(3) == 0 ? held.size() - 1 : $urandom_range(held.size() - 1));
      if (held.size() > 0 && $urandom_range(99) < release_pct)
        arm_drop($urandom_range(3) == 0 ? $urandom_range(held.size() - 1) : 0);
      // Arm a flip now and then, for the next insert
      if ($urandom_range(199) == 0) par_inject[$urandom_range(1)] = 1'b1;
      if ($urandom_range(4999) == 0) begin
        coverage.hit("reset_mid_traffic");
        rst_ni = 1'b0;
        step();
        rst_ni = 1'b1;
      end
      step();
    end
  endtask

  string required[] = '{
      "duplicate_distance_1",
      "duplicate_distance_2",
      "duplicate_distance_3",
      "duplicate_of_issued",
      "filter_set_pinned",
      "insert_evicts",
      "confirm_target_evicted_same_cycle",
      "confirm_target_evicted_last_cycle",
      "confirm_meets_insert",
      "confirm_insert_distance_1",
      "confirm_insert_distance_2",
      "confirm_pinned_hit",
      "confirm_counted",
      "confirm_already_used",
      "unpin_meets_confirm",
      "invalidate_meets_confirm",
      "drop_meets_candidate",
      "drop_reuse_lower_way",
      "way_fail_pinned",
      "way_fail_invalidated",
      "confirm_fail_used",
      "tree_fail_rewritten",
      "reset_mid_traffic"
  };

  initial begin
    int seed;
    int cycles;
    rst_ni = 1'b0;
    demand = '0;
    filter_valid = 1'b0;
    filter_req = '0;
    unpin_valid = 1'b0;
    unpin_loc = '0;
    drop_armed = 1'b0;
    invalidate_loc = '0;
    par_inject = '0;
    checks = 0;
    test_name = "setup";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100000;
    @(negedge clk_i);

    test_early_unpin();
    test_drop_and_candidate();
    test_demand_meets_drop();
    test_parity();
    test_random(cycles);

    test_name = "coverage";
    foreach (coverage.count[name]) $display("  %-36s %0d", name, coverage.count[name]);
    foreach (required[i]) begin
      if (coverage.get(required[i]) == 0) fail($sformatf("event %s never reached", required[i]));
    end
    $display("%0d cycles, %0d checks", cycle, checks);
    $display("PASS sandbox");
    $finish;
  end

endmodule
