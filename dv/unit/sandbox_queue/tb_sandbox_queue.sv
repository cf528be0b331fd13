// Sandbox and prefetch queue unit testbench
// Plusargs: +SEED=<n> reseeds the stimulus (default from +verilator+seed), +PHASES=<n> random phases (default 40)

`include "yd_assert.svh"

module tb_sandbox_queue;
  import yd_pkg::*;
  import yd_sbq_model_pkg::*;

  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned DrainLimit = 400;
  localparam int unsigned PhaseCycles = 2500;

  logic                                       clk_i;
  logic                                       rst_ni;

  // Stimulus
  yd_demand_t                                 demand;
  logic                                       filter_valid;
  yd_filter_req_t                             filter_req;
  logic                                       pf_ready;
  logic                 [YD_CONGESTION_W-1:0] congestion;
  yd_cfg_t                                    cfg;

  // Sandbox outputs
  yd_pc_engine_report_t                       confirm;
  yd_pc_report_t                              filter_report;
  logic                                       survivor_valid;
  yd_queue_entry_t                            survivor;
  logic                                       evt_filter_dup;
  logic                                       evt_filter_pinned;

  // Queue outputs
  logic                                       pf_valid;
  yd_pf_req_t                                 pf;
  logic                                       unpin_valid;
  yd_sb_loc_t                                 unpin_loc;
  logic                                       invalidate_valid;
  logic                                       failed_release;
  yd_sb_loc_t                                 invalidate_loc;
  logic                                       drop_armed;
  yd_pc_engine_report_t                       issue_report;
  logic                 [ YD_NUM_ENGINES-1:0] evt_queue_drop;
  logic                 [ YD_NUM_ENGINES-1:0] evt_issued;

  // Parity flips armed as the register block arms them, and the reports
  logic                 [                1:0] sandbox_inject;
  logic                 [                1:0] sandbox_inject_taken;
  yd_par_error_t        [                1:0] sandbox_par_error;
  logic                 [                1:0] queue_inject;
  logic                 [                1:0] queue_inject_taken;
  yd_par_error_t        [                1:0] queue_par_error;

  yd_sandbox u_sandbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .demand_i           (demand),
      .filter_valid_i     (filter_valid),
      .filter_i           (filter_req),
      .unpin_valid_i      (unpin_valid),
      .unpin_loc_i        (unpin_loc),
      .failed_release_i   (failed_release),
      .invalidate_loc_i   (invalidate_loc),
      .drop_armed_i       (drop_armed),
      .confirm_o          (confirm),
      .filter_report_o    (filter_report),
      .survivor_valid_o   (survivor_valid),
      .survivor_o         (survivor),
      .evt_filter_dup_o   (evt_filter_dup),
      .evt_filter_pinned_o(evt_filter_pinned),
      .par_inject_i       (sandbox_inject),
      .par_inject_taken_o (sandbox_inject_taken),
      .par_error_o        (sandbox_par_error)
  );

  yd_pf_queue u_pf_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (1'b0),
      .cfg_i             (cfg),
      .congestion_i      (congestion),
      .push_valid_i      (survivor_valid),
      .push_i            (survivor),
      .pf_ready_i        (pf_ready),
      .pf_valid_o        (pf_valid),
      .pf_o              (pf),
      .unpin_valid_o     (unpin_valid),
      .unpin_loc_o       (unpin_loc),
      .failed_release_o  (failed_release),
      .invalidate_loc_o  (invalidate_loc),
      .drop_armed_o      (drop_armed),
      .issue_report_o    (issue_report),
      .evt_queue_drop_o  (evt_queue_drop),
      .evt_issued_o      (evt_issued),
      .par_inject_i      (queue_inject),
      .par_inject_taken_o(queue_inject_taken),
      .par_error_o       (queue_par_error)
  );

  // The queue's invalidate is a signal of its checks, not a port
  assign invalidate_valid = u_pf_queue.invalidate_valid;

  // Every pinned sandbox entry belongs to exactly one queued or issuing line,
  // or to a failed entry that the queue releases in this cycle
  `YD_ASSERT(pinned_count_matches, $countones(u_sandbox.way_pinned) == $countones
             (u_pf_queue.occupied_q) + 32'(u_pf_queue.out_valid_q) + 32'(u_pf_queue.failed_q))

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
        $display("FAIL sandbox_queue: watchdog expired after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

  // Reference model and logs
  event_log coverage = new();
  sandbox_model sandbox = new(coverage);
  queue_model queue = new(coverage);

  string test_name;
  int unsigned checks;

  // Observed outputs, cleared per test
  yd_line_t survivor_lines[$];
  yd_pf_req_t issued[$];
  yd_pc_engine_report_t issue_reports[$];
  yd_pc_engine_report_t confirms[$];
  yd_queue_entry_t dropped[$];
  longint drop_cycles[$];
  longint issue_cycles[$];
  int unsigned duplicates;
  int unsigned set_pinned_drops;

  // Scoreboard state, indexed by sandbox location
  bit queued_valid[256];
  yd_line_t queued_line[256];
  bit live_valid[256];
  yd_line_t live_line[256];
  int live_slot[yd_line_t];

  function automatic void fail(string reason);
    $display("FAIL sandbox_queue: [%s] cycle %0d: %s", test_name, cycle, reason);
    $fatal(1);
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic void clear_logs();
    survivor_lines.delete();
    issued.delete();
    issue_reports.delete();
    confirms.delete();
    dropped.delete();
    drop_cycles.delete();
    issue_cycles.delete();
    duplicates = 0;
    set_pinned_drops = 0;
  endfunction

  function automatic int slot_of(yd_sb_loc_t loc);
    return int'({loc.bank, loc.set, loc.way});
  endfunction

  function automatic void clear_scoreboard();
    foreach (queued_valid[i]) begin
      queued_valid[i] = 0;
      live_valid[i]   = 0;
    end
    live_slot.delete();
  endfunction

  // The entry at this slot is gone, so its line may issue again
  function automatic void end_life(int slot);
    if (live_valid[slot]) begin
      live_slot.delete(live_line[slot]);
      live_valid[slot] = 0;
    end
  endfunction

  // Check the DUT ports against the contract's invariants
  function automatic void scoreboard();
    int slot;
    if (invalidate_valid) begin
      slot = slot_of(invalidate_loc);
      if (!queued_valid[slot]) fail("queue dropped an entry it never received");
      queued_valid[slot] = 0;
      end_life(slot);
    end
    if (unpin_valid) begin
      slot = slot_of(unpin_loc);
      if (!queued_valid[slot] || queued_line[slot] != pf.line)
        fail($sformatf("issued line %h does not match its queued location", pf.line));
      queued_valid[slot] = 0;
      if (live_slot.exists(pf.line))
        fail($sformatf("line %h issued twice while its sandbox entry lives", pf.line));
      live_slot[pf.line] = slot;
      live_valid[slot] = 1;
      live_line[slot] = pf.line;
    end
    if (survivor_valid) begin
      slot = slot_of(survivor.loc);
      if (queued_valid[slot]) fail("survivor replaced the entry of a queued line");
      end_life(slot);
      queued_valid[slot] = 1;
      queued_line[slot]  = survivor.line;
    end
  endfunction

  function automatic int count_queued();
    int n = 0;
    foreach (queued_valid[i]) if (queued_valid[i]) n++;
    return n;
  endfunction

  // Compare one cycle of DUT outputs with the model, then advance the model
  function automatic void check_cycle();
    yd_pc_engine_report_t expect_confirm;
    bit expect_report_valid;
    yd_pc_hash_t expect_report_pc_hash;
    bit expect_pf_valid;
    yd_queue_entry_t expect_out;
    yd_fill_e expect_fill;
    bit expect_pass;
    bit expect_armed;
    yd_sb_loc_t oldest;
    bit expect_issue;
    yd_sb_loc_t issue_loc;
    bit failed_release;
    yd_sb_loc_t failed_loc;

    if (!rst_ni) begin
      sandbox.reset();
      queue.reset();
      clear_scoreboard();
      if (pf_valid || survivor_valid || confirm.valid || filter_report.valid || unpin_valid
          || invalidate_valid || issue_report.valid || evt_filter_dup || evt_filter_pinned
          || (evt_queue_drop != '0) || (evt_issued != '0))
        fail("an output is valid during reset");
      return;
    end

    // Registered outputs
    expect_confirm = sandbox.confirm_report;
    expect_report_valid = sandbox.filter_valid;
    expect_report_pc_hash = sandbox.filter_req.pc_hash;
    expect_pf_valid = queue.out_valid;
    expect_out = queue.out_entry;
    expect_fill = queue.out_fill;

    // Compares of this cycle, with the queue's drop and issue as they meet them
    expect_armed = queue.drop_armed(pf_ready);
    oldest = queue.oldest_loc();
    expect_issue = queue.out_valid && pf_ready;
    issue_loc = queue.out_entry.loc;
    failed_release = queue.failed;
    failed_loc = queue.failed_entry.loc;
    sandbox.cycle = cycle;
    sandbox.inject_ways = sandbox_inject[0];
    sandbox.inject_tree = sandbox_inject[1];
    sandbox.filter_cycle(expect_armed, oldest);
    // The release of a failed queue entry lands after the filter compare
    // and ahead of the confirmation
    if (failed_release) sandbox.drop_entry(failed_loc);
    sandbox.confirm_cycle(expect_issue, issue_loc);
    expect_pass = (sandbox.filter_result == FILTER_PASS);
    queue.cycle(pf_ready, congestion, cfg.llc_threshold, expect_pass, sandbox.survivor,
                queue_inject[0]);
    if ((sandbox.dropped !== queue.dropped) || (queue.dropped && (sandbox.dropped_loc
                                                                 !== queue.dropped_entry.loc)))
      fail("model sandbox and model queue disagree on the drop");
    if (sandbox.error != "") fail(sandbox.error);

    checks++;
    if (confirm.valid !== expect_confirm.valid) fail("confirmation valid differs from the model");
    if (confirm.valid && (confirm !== expect_confirm))
      fail($sformatf("confirmation %p, model %p", confirm, expect_confirm));
    if (filter_report.valid !== expect_report_valid) fail("filter report valid differs");
    if (filter_report.valid && (filter_report.pc_hash !== expect_report_pc_hash))
      fail("filter report PC hash differs");
    if (survivor_valid !== expect_pass)
      fail($sformatf(
           "survivor valid %0b, model result %s", survivor_valid, sandbox.filter_result.name()));
    if (survivor_valid && (survivor !== sandbox.survivor))
      fail($sformatf("survivor %p, model %p", survivor, sandbox.survivor));
    if (evt_filter_dup !== (sandbox.filter_result == FILTER_DUPLICATE))
      fail("duplicate event differs");
    if (evt_filter_pinned !== (sandbox.filter_result == FILTER_SET_PINNED))
      fail("pinned-set event differs");
    if (drop_armed !== expect_armed) fail("armed drop differs from the model");
    if (pf_valid !== expect_pf_valid) fail("pf_valid differs from the model");
    if (pf_valid && ((pf.line !== expect_out.line) || (pf.engine !== expect_out.engine)
                     || (pf.fill !== expect_fill)))
      fail($sformatf("prefetch %p, model line %h fill %s", pf, expect_out.line, expect_fill.name()
           ));
    if (unpin_valid !== queue.issued) fail("unpin differs from the model");
    if (unpin_valid && (unpin_loc !== queue.issued_entry.loc)) fail("unpin location differs");
    if (issue_report.valid !== queue.issued) fail("issue report valid differs");
    if (issue_report.valid && ((issue_report.pc_hash !== queue.issued_entry.pc_hash)
                               || (issue_report.engine !== queue.issued_entry.engine)))
      fail("issue report payload differs");
    if (evt_issued !== (queue.issued ? 4'(1 << queue.issued_entry.engine) : 4'd0))
      fail("issued event differs");
    if (invalidate_valid !== queue.dropped) fail("invalidate differs from the model");
    if (u_sandbox.invalidate_now !== invalidate_valid) fail("sandbox drop differs from the queue's");
    if (invalidate_valid && (invalidate_loc !== queue.dropped_entry.loc))
      fail("invalidate location differs");
    if (evt_queue_drop !== (queue.dropped ? 4'(1 << queue.dropped_entry.engine) : 4'd0))
      fail("queue drop event differs");

    // Parity flips and reports of both units
    if (sandbox_inject_taken !== {sandbox.taken_tree, sandbox.taken_ways})
      fail("sandbox inject taken differs");
    if (queue_inject_taken !== {1'b0, queue.inject_taken}) fail("queue inject taken differs");
    // The sandbox registers its reports, so they follow their outcomes by a cycle
    if ((sandbox_par_error[0].valid !== sandbox.ways_port_report) || (sandbox_par_error[0].valid
        && (int'(sandbox_par_error[0].index) != sandbox.ways_port_index)))
      fail("way parity report differs");
    if ((sandbox_par_error[1].valid !== sandbox.tree_port_report) || (sandbox_par_error[1].valid
        && (int'(sandbox_par_error[1].index) != sandbox.tree_port_index)))
      fail("tree parity report differs");
    if ((queue_par_error[0].valid !== queue.payload_report) || (queue_par_error[0].valid
        && (int'(queue_par_error[0].index) != queue.payload_report_index)))
      fail("payload parity report differs");
    if (queue_par_error[1].valid !== 1'b0) fail("the release copy reported an error");

    if (sandbox.pinned_count() != queue.occupancy()) fail("model pinned count differs");

    scoreboard();

    // Logs for the directed tests
    if (survivor_valid) survivor_lines.push_back(survivor.line);
    if (evt_filter_dup) duplicates++;
    if (evt_filter_pinned) set_pinned_drops++;
    if (confirm.valid) confirms.push_back(confirm);
    if (unpin_valid) begin
      issued.push_back(pf);
      issue_reports.push_back(issue_report);
      issue_cycles.push_back(cycle);
    end
    if (invalidate_valid) begin
      dropped.push_back(queue.dropped_entry);
      drop_cycles.push_back(cycle);
    end

    sandbox.advance(demand, filter_valid, filter_req);
  endfunction

  // Stimulus helpers
  function automatic yd_line_t make_line(int bank, int set, longint upper);
    yd_line_t line;
    line[0] = 1'(bank);
    line[5:1] = 5'(set);
    line[49:6] = 44'(upper);
    return line;
  endfunction

  // Another line with the same bank, set and folded tag
  function automatic yd_line_t alias_of(yd_line_t line, logic [9:0] mask);
    yd_line_t other;
    other = line;
    other[49:40] ^= mask;
    other[15:6] ^= mask;
    return other;
  endfunction

  task automatic put_candidate(yd_line_t line, yd_pc_hash_t pc_hash, yd_engine_e engine,
                               yd_level_t level);
    filter_valid = 1'b1;
    filter_req.line = line;
    filter_req.pc_hash = pc_hash;
    filter_req.engine = engine;
    filter_req.level = level;
  endtask

  task automatic put_demand(yd_line_t line, yd_pc_hash_t pc_hash);
    demand.valid = 1'b1;
    demand.pc = yd_pc_t'({$urandom, $urandom});
    demand.pc_hash = pc_hash;
    demand.line = line;
    demand.huge = 1'($urandom);
    demand.access = yd_access_e'($urandom);
    demand.l2_hit = 1'($urandom);
    demand.first_use = 1'($urandom);
  endtask

  // Run one cycle: settle, check, then wait for the next falling edge
  task automatic step();
    logic [1:0] sandbox_taken;
    logic [1:0] queue_taken;
    #1;
    sandbox_taken = sandbox_inject_taken;
    queue_taken = queue_inject_taken;
    check_cycle();
    @(negedge clk_i);
    // Drop a taken flip at the edge, as the register block does
    sandbox_inject = sandbox_inject & ~sandbox_taken;
    queue_inject = queue_inject & ~queue_taken;
    if (!rst_ni) begin
      sandbox_inject = '0;
      queue_inject = '0;
    end
    demand.valid = 1'b0;
    filter_valid = 1'b0;
    // Leave junk on idle payloads
    demand.line = yd_line_t'({$urandom, $urandom});
    filter_req.line = yd_line_t'({$urandom, $urandom});
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    repeat (cycles) step();
    rst_ni = 1'b1;
  endtask

  task automatic drain();
    int waited = 0;
    pf_ready = 1'b1;
    while (queue.out_valid || (queue.slots.size() != 0) || sandbox.filter_valid) begin
      step();
      waited++;
      if (waited > DrainLimit) fail("queue did not drain");
    end
    step();
    if (count_queued() != 0) fail("a queued candidate was neither issued nor dropped");
  endtask

  task automatic start_test(string name);
    test_name = name;
    $display("[%0d] test %s", cycle, name);
    pf_ready = 1'b1;
    congestion = '0;
    cfg.llc_threshold = 2'd2;
    apply_reset(2);
    clear_logs();
  endtask

  function automatic int count_line(yd_line_t line);
    int n = 0;
    foreach (issued[i]) if (issued[i].line == line) n++;
    return n;
  endfunction

  // Candidate and demand on one line, the demand d cycles after the candidate
  task automatic test_confirm_meets_insert();
    yd_line_t line;
    for (int distance = 0; distance <= 3; distance++) begin
      start_test($sformatf("confirmation %0d cycles after the insert", distance));
      line = make_line(1, 9, 64'h1234_5678 + distance);
      for (int t = 0; t <= distance; t++) begin
        if (t == 0) put_candidate(line, 10'h155, YD_ENG_STRIDE, 3'd1);
        if (t == distance) put_demand(line, 10'h155);
        step();
      end
      idle(8);
      expect_true(issued.size() == 1 && issued[0].line == line, "line issued once");
      // Before the issue handshake the entry is pinned, so the hit only marks it
      // used. A compare in the handshake cycle itself sees the unpin.
      put_demand(line, 10'h155);
      step();
      idle(4);
      if (distance <= 1) begin
        expect_true(confirms.size() == 0, "pinned hit counted nothing, later demand saw used");
      end else begin
        expect_true(confirms.size() == 1, "unpinned hit counted once");
        expect_true(confirms[0].pc_hash == 10'h155 && confirms[0].engine == YD_ENG_STRIDE,
                    "confirmation payload");
      end
    end

    // A same-cycle demand with another PC hash leaves the entry unused
    start_test("same-cycle demand of another PC");
    line = make_line(0, 4, 64'h777);
    put_candidate(line, 10'h0A1, YD_ENG_SPATIAL, 3'd0);
    put_demand(line, 10'h0A2);
    step();
    idle(8);
    put_demand(line, 10'h0A1);
    step();
    idle(4);
    expect_true(confirms.size() == 1 && confirms[0].engine == YD_ENG_SPATIAL,
                "the owner's later demand counts");
  endtask

  // An insert that replaces the way a confirmation would hit
  task automatic test_confirm_of_evicted();
    yd_line_t ways[4];
    yd_line_t newcomer;
    for (int distance = -1; distance <= 2; distance++) begin
      start_test($sformatf("confirmation of an entry evicted %0d cycles after the read", distance));
      for (int w = 0; w < 4; w++) begin
        ways[w] = make_line(0, 7, 64'h40 + w);
        put_candidate(ways[w], 10'h200 + w, YD_ENG_STREAM, 3'd0);
        step();
      end
      drain();
      expect_true(issued.size() == 4, "four lines issued");
      // The tree now points at way 0, filled first
      newcomer = make_line(0, 7, 64'h99);
      for (int t = -1; t <= 2; t++) begin
        if (t == 0) put_candidate(newcomer, 10'h300, YD_ENG_STRIDE, 3'd0);
        if (t == distance) put_demand(ways[0], 10'h200);
        step();
      end
      idle(6);
      if (distance < 0) begin
        expect_true(confirms.size() == 1 && confirms[0].pc_hash == 10'h200,
                    "confirmation ahead of the insert counts");
      end else begin
        expect_true(confirms.size() == 0, "evicted entry not confirmed");
      end
      expect_true(issued[$].line == newcomer, "newcomer issued");
    end
  endtask

  // A demand compared one cycle before, in or one cycle after the issue
  // handshake of its line, after the prefetch has waited on the issue port
  task automatic test_confirm_on_handshake();
    yd_line_t line;
    longint handshake_cycle;
    for (int stall = 0; stall <= 9; stall += 3) begin
      for (int offset = -1; offset <= 1; offset++) begin
        start_test($sformatf("confirmation %0d cycles from the handshake, %0d stalled cycles",
                             offset, stall));
        pf_ready = 1'b0;
        line = make_line(1, 13, 64'h5150 + 4 * stall + offset);
        put_candidate(line, 10'h2C3, YD_ENG_TEMPORAL, 3'd2);
        step();
        idle(3 + stall);
        expect_true(pf_valid && !pf_ready, "prefetch waits on the issue port");
        for (int t = -2; t <= 2; t++) begin
          pf_ready = (t == 0);
          if (t == 0) handshake_cycle = cycle;
          if (t == offset - 1) put_demand(line, 10'h2C3);
          step();
        end
        idle(3);
        expect_true(issued.size() == 1 && issue_cycles[0] == handshake_cycle,
                    "one issue in the chosen cycle");
        if (offset < 0) begin
          expect_true(confirms.size() == 0, "pinned hit before the handshake counts nothing");
        end else begin
          expect_true(confirms.size() == 1 && confirms[0].pc_hash == 10'h2C3
                      && confirms[0].engine == YD_ENG_TEMPORAL, "confirmation counted once");
        end
        // The entry is used either way, so a later demand counts nothing more
        put_demand(line, 10'h2C3);
        step();
        idle(3);
        expect_true(confirms.size() == ((offset < 0) ? 0 : 1), "later demand sees the entry used");
      end
    end

    // Another PC's demand in the handshake cycle leaves the entry unused
    start_test("demand of another PC in the handshake cycle");
    pf_ready = 1'b0;
    line = make_line(0, 14, 64'h6160);
    put_candidate(line, 10'h0C4, YD_ENG_STREAM, 3'd0);
    step();
    idle(5);
    put_demand(line, 10'h0C5);
    step();
    pf_ready = 1'b1;
    step();
    idle(3);
    expect_true(issued.size() == 1 && confirms.size() == 0, "other PC counts nothing");
    put_demand(line, 10'h0C4);
    step();
    idle(3);
    expect_true(confirms.size() == 1 && confirms[0].engine == YD_ENG_STREAM,
                "the owner's later demand counts");
  endtask

  // Count the survivors of one line
  function automatic int count_survivor(yd_line_t line);
    int n = 0;
    foreach (survivor_lines[i]) if (survivor_lines[i] == line) n++;
    return n;
  endfunction

  // A candidate of the queue's oldest line in the cycle its own survival drops
  // that line
  task automatic test_drop_meets_candidate();
    yd_line_t oldest;
    yd_line_t first_queued;
    yd_line_t others[3];
    yd_line_t newcomer;
    longint meet_cycle;

    // The oldest line is alone in its set and comes back into its own way
    for (int ready = 0; ready <= 1; ready++) begin
      start_test($sformatf("candidate of the oldest queued line, ready %0d", ready));
      pf_ready = 1'b0;
      fill_queue(33, 64'hF00);
      idle(3);
      oldest = make_line(1, 0, 64'hF01);
      expect_true(dropped.size() == 0 && u_pf_queue.occupied_q[YD_QUEUE_DEPTH-1],
                  "queue full, nothing dropped yet");
      put_candidate(oldest, 10'h1F1, YD_ENG_SPATIAL, 3'd3);
      step();
      pf_ready = 1'(ready);
      meet_cycle = cycle;
      step();
      pf_ready = 1'b0;
      idle(2);
      if (ready == 0) begin
        expect_true(duplicates == 0 && count_survivor(oldest) == 2, "candidate passes as new");
        expect_true(dropped.size() == 1 && dropped[0].line == oldest
                    && drop_cycles[0] == meet_cycle, "its own survival drops the old copy");
        expect_true(u_sandbox.valid_q[1][0] == 4'b0001, "the freed way is taken again");
      end else begin
        expect_true(duplicates == 1 && dropped.size() == 0, "no drop armed, so a duplicate");
      end
      drain();
      expect_true(count_line(oldest) == 1, "line issued once");
    end

    // A lower way is free, and a demand of the line compares in the same cycle
    start_test("candidate of the oldest line with a lower way free");
    pf_ready = 1'b0;
    first_queued = make_line(0, 9, 64'h1000);
    oldest = make_line(0, 9, 64'h1001);
    put_candidate(make_line(1, 31, 64'h1002), 10'h001, YD_ENG_STRIDE, 3'd0);
    step();
    put_candidate(first_queued, 10'h002, YD_ENG_STRIDE, 3'd0);
    step();
    put_candidate(oldest, 10'h003, YD_ENG_STRIDE, 3'd0);
    step();
    for (int i = 0; i < 31; i++) begin
      put_candidate(make_line(1, i, 64'h1100 + i), 10'h004, YD_ENG_STREAM, 3'd0);
      step();
    end
    idle(2);
    expect_true(dropped.size() == 1 && dropped[0].line == first_queued,
                "first queued line dropped");
    put_candidate(oldest, 10'h003, YD_ENG_STRIDE, 3'd0);
    put_demand(oldest, 10'h003);
    step();
    meet_cycle = cycle;
    step();
    idle(2);
    expect_true(duplicates == 0 && count_survivor(oldest) == 2, "candidate passes as new");
    expect_true(dropped.size() == 2 && dropped[1].line == oldest && drop_cycles[1] == meet_cycle,
                "old copy dropped in the compare cycle");
    expect_true(u_sandbox.valid_q[0][9] == 4'b0001, "new copy in the lowest invalid way");
    drain();
    expect_true(count_line(oldest) == 1 && confirms.size() == 0,
                "line issued once, the same-cycle demand counted nothing");
    put_demand(oldest, 10'h003);
    step();
    idle(3);
    expect_true(confirms.size() == 0, "the same-cycle demand used the new entry");

    // A fully pinned set: another line of the set is refused, the oldest line passes
    start_test("candidates of a fully pinned set with the oldest line");
    pf_ready = 1'b0;
    oldest = make_line(1, 20, 64'h2000);
    foreach (others[i]) others[i] = make_line(1, 20, 64'h2001 + i);
    newcomer = make_line(1, 20, 64'h2010);
    put_candidate(make_line(0, 31, 64'h2100), 10'h010, YD_ENG_STREAM, 3'd1);
    step();
    put_candidate(oldest, 10'h011, YD_ENG_STREAM, 3'd1);
    step();
    foreach (others[i]) begin
      put_candidate(others[i], 10'h012, YD_ENG_STREAM, 3'd1);
      step();
    end
    for (int i = 0; i < 28; i++) begin
      put_candidate(make_line(0, i, 64'h2200 + i), 10'h013, YD_ENG_STREAM, 3'd1);
      step();
    end
    idle(2);
    expect_true(dropped.size() == 0 && u_sandbox.way_pinned[1][20] == 4'b1111,
                "queue full and the set pinned");
    put_candidate(newcomer, 10'h014, YD_ENG_STREAM, 3'd1);
    step();
    put_candidate(oldest, 10'h011, YD_ENG_STREAM, 3'd1);
    step();
    idle(2);
    expect_true(set_pinned_drops == 1 && count_survivor(newcomer) == 0,
                "another line of the set is refused");
    expect_true(duplicates == 0 && count_survivor(oldest) == 2 && dropped.size() == 1
                && dropped[0].line == oldest, "the oldest line passes and drops its old copy");
    drain();
    expect_true(count_line(oldest) == 1 && count_line(newcomer) == 0, "issue counts");
  endtask

  // Two candidates of one line d cycles apart
  task automatic test_back_to_back();
    yd_line_t line;
    for (int ready = 0; ready <= 1; ready++) begin
      for (int distance = 1; distance <= 3; distance++) begin
        start_test($sformatf("candidates of one line %0d apart, ready %0d", distance, ready));
        pf_ready = 1'(ready);
        line = make_line(1, 30, 64'hABC + distance);
        for (int t = 0; t <= distance; t++) begin
          if (t == 0) put_candidate(line, 10'h011, YD_ENG_STREAM, 3'd0);
          if (t == distance) put_candidate(line, 10'h022, YD_ENG_SPATIAL, 3'd2);
          step();
        end
        idle(2);
        drain();
        expect_true(survivor_lines.size() == 1, "only the first candidate passes");
        expect_true(duplicates == 1, "second candidate dropped as duplicate");
        expect_true(count_line(line) == 1, "line issued once");
      end
    end

    start_test("candidate of an aliasing line");
    line = make_line(0, 12, 64'h5_0000_1111);
    put_candidate(line, 10'h011, YD_ENG_STREAM, 3'd0);
    step();
    put_candidate(alias_of(line, 10'h2B5), 10'h011, YD_ENG_STREAM, 3'd0);
    step();
    drain();
    expect_true(survivor_lines.size() == 1 && duplicates == 1, "aliasing line dropped");
  endtask

  // Four pinned ways leave no victim
  task automatic test_full_set();
    yd_line_t line;
    start_test("fully pinned set");
    pf_ready = 1'b0;
    for (int w = 0; w < 5; w++) begin
      put_candidate(make_line(1, 3, 64'h70 + w), 10'h100, YD_ENG_STRIDE, 3'd1);
      step();
    end
    idle(3);
    expect_true(survivor_lines.size() == 4 && set_pinned_drops == 1, "fifth candidate dropped");
    drain();
    expect_true(issued.size() == 4 && count_line(make_line(1, 3, 64'h74)) == 0,
                "four lines issued");
    put_candidate(make_line(1, 3, 64'h74), 10'h100, YD_ENG_STRIDE, 3'd1);
    step();
    drain();
    expect_true(count_line(make_line(1, 3, 64'h74)) == 1, "fifth line passes once unpinned");
  endtask

  // Reports carry the candidate's PC hash whatever the sample table holds
  task automatic test_pc_hash_carried();
    yd_line_t line;
    start_test("PC hash carried for an evicted sample entry");
    line = make_line(0, 21, 64'h3_3333);
    put_candidate(line, 10'h3C1, YD_ENG_SPATIAL, 3'd4);
    step();
    idle(6);
    expect_true(
        issue_reports.size() == 1 && issue_reports[0].pc_hash == 10'h3C1
                && issue_reports[0].engine == YD_ENG_SPATIAL,
        "issue report payload");
    put_demand(line, 10'h3C1);
    step();
    idle(3);
    expect_true(
        confirms.size() == 1 && confirms[0].pc_hash == 10'h3C1
                && confirms[0].engine == YD_ENG_SPATIAL,
        "confirmation payload");
  endtask

  // The output register, 32 queued lines, then one more
  task automatic fill_queue(int count, longint base);
    for (int i = 0; i < count; i++) begin
      put_candidate(make_line(i % 2, (i / 2) % 32, base + i), 10'(i), yd_engine_e'(i % 4), 3'd0);
      step();
    end
  endtask

  task automatic test_queue_overflow();
    yd_line_t first_dropped;
    yd_line_t second_dropped;
    start_test("queue overflow");
    pf_ready = 1'b0;
    fill_queue(34, 64'h900);
    idle(3);
    first_dropped  = make_line(1, 0, 64'h901);
    second_dropped = make_line(0, 1, 64'h902);
    expect_true(dropped.size() == 1 && dropped[0].line == first_dropped, "oldest queued dropped");

    // The dropped line is gone from the sandbox
    put_demand(first_dropped, 10'd1);
    step();
    idle(3);
    expect_true(confirms.size() == 0, "dropped line not confirmed");
    put_candidate(first_dropped, 10'd1, YD_ENG_STRIDE, 3'd0);
    step();
    idle(2);
    expect_true(survivor_lines[$] == first_dropped, "candidate of the dropped line passes");
    expect_true(dropped.size() == 2 && dropped[1].line == second_dropped, "next oldest dropped");
    drain();
    expect_true(count_line(first_dropped) == 1 && count_line(second_dropped) == 0,
                "issue counts after the drops");
    expect_true(issued.size() == 33, "every kept line issued");
    put_demand(second_dropped, 10'd2);
    step();
    put_demand(first_dropped, 10'd1);
    step();
    idle(3);
    expect_true(confirms.size() == 1 && confirms[0].pc_hash == 10'd1,
                "only the reissued line confirms");
  endtask

  // A push into a full queue in the cycle of an issue
  task automatic test_issue_with_full_push();
    longint push_cycle;
    start_test("issue and push at a full queue in one cycle");
    pf_ready = 1'b0;
    fill_queue(33, 64'hA00);
    idle(3);
    expect_true(dropped.size() == 0 && issued.size() == 0, "queue full, nothing left yet");
    put_candidate(make_line(1, 31, 64'hB00), 10'h3FF, YD_ENG_TEMPORAL, 3'd0);
    step();
    // The survivor arrives now, beside the handshake
    pf_ready   = 1'b1;
    push_cycle = cycle;
    put_candidate(make_line(0, 31, 64'hB01), 10'h3FE, YD_ENG_TEMPORAL, 3'd0);
    step();
    pf_ready = 1'b0;
    step();
    idle(2);
    expect_true(issued.size() == 1 && issue_cycles[0] == push_cycle, "one issue in that cycle");
    expect_true(dropped.size() == 1 && drop_cycles[0] == push_cycle + 1,
                "no drop beside the issue, one drop on the next push");
    drain();
    expect_true(issued.size() == 34, "every kept line issued");
  endtask

  // An issued line confirms once however often it is demanded
  task automatic test_confirm_once();
    yd_line_t line;
    start_test("issued line confirms once");
    line = make_line(1, 17, 64'h1717);
    put_candidate(line, 10'h017, YD_ENG_STREAM, 3'd0);
    step();
    idle(6);
    for (int i = 0; i < 3; i++) begin
      put_demand(line, 10'h017);
      step();
    end
    idle(5);
    put_demand(line, 10'h017);
    step();
    idle(3);
    expect_true(confirms.size() == 1, "one confirmation");
  endtask

  // Highest level first, oldest first within a level
  task automatic test_level_order();
    int levels[12] = '{1, 0, 3, 1, 3, 0, 6, 2, 6, 1, 0, 5};
    yd_line_t expected[$];
    start_test("level and age order");
    pf_ready = 1'b0;
    foreach (levels[i]) begin
      put_candidate(make_line(0, i, 64'hC00 + i), 10'(i), YD_ENG_STRIDE, 3'(levels[i]));
      step();
    end
    idle(3);
    // The first candidate found the output register empty
    expected.push_back(make_line(0, 0, 64'hC00));
    for (int level = 7; level >= 0; level--) begin
      for (int i = 1; i < 12; i++)
      if (levels[i] == level) expected.push_back(make_line(0, i, 64'hC00 + i));
    end
    drain();
    expect_true(issued.size() == 12, "all issued");
    foreach (expected[i])
      expect_true(issued[i].line == expected[i], $sformatf("issue order at %0d", i));
  endtask

  // Fill level fixed when the output register loads
  task automatic test_llc_fill();
    yd_line_t line;
    start_test("LLC fill level");
    for (int threshold = 0; threshold < 4; threshold++) begin
      for (int level = 0; level < 4; level++) begin
        cfg.llc_threshold = 2'(threshold);
        congestion = 2'(level);
        line = make_line(threshold % 2, 4 * threshold + level, 64'hD00);
        put_candidate(line, 10'h0D0, YD_ENG_STREAM, 3'd0);
        step();
        idle(5);
        expect_true(issued[$].line == line, "line issued");
        expect_true(issued[$].fill == ((level >= threshold) ? YD_FILL_LLC : YD_FILL_L2), $sformatf(
                    "fill at congestion %0d, threshold %0d", level, threshold));
      end
    end

    cfg.llc_threshold = 2'd2;
    congestion = 2'd3;
    pf_ready = 1'b0;
    put_candidate(make_line(1, 1, 64'hE00), 10'h0E0, YD_ENG_STREAM, 3'd0);
    step();
    idle(4);
    congestion = 2'd1;
    put_candidate(make_line(1, 2, 64'hE01), 10'h0E0, YD_ENG_STREAM, 3'd0);
    step();
    idle(3);
    drain();
    expect_true(issued[$-1].fill == YD_FILL_LLC && issued[$].fill == YD_FILL_L2,
                "fill taken at the load, not at the issue");
  endtask

  // Random traffic
  yd_line_t pool[$];
  yd_pc_hash_t pc_pool[4];
  yd_line_t recent_line[4];
  yd_pc_hash_t recent_pc[4];
  bit recent_valid[4];

  function automatic void build_pool(int sets, int tags_per_set);
    int bank, set;
    pool.delete();
    for (int s = 0; s < sets; s++) begin
      bank = $urandom_range(1);
      set  = $urandom_range(31);
      for (int t = 0; t < tags_per_set; t++) begin
        pool.push_back(make_line(bank, set, {$urandom, $urandom}));
        if ($urandom_range(7) == 0) pool.push_back(alias_of(pool[$], 10'($urandom)));
      end
    end
    foreach (pc_pool[i]) pc_pool[i] = 10'($urandom);
  endfunction

  // One cycle of random candidates, demands and backpressure
  bit parity_flips;

  task automatic random_cycle(int candidate_pct, int demand_pct, int ready_pct);
    yd_line_t line;
    yd_pc_hash_t pc_hash;
    int pick;
    for (int d = 3; d > 0; d--) begin
      recent_line[d] = recent_line[d-1];
      recent_pc[d] = recent_pc[d-1];
      recent_valid[d] = recent_valid[d-1];
    end
    recent_valid[0] = 0;

    if ($urandom_range(99) < candidate_pct) begin
      pick = $urandom_range(1, 3);
      if ($urandom_range(99) < 25 && recent_valid[pick]) line = recent_line[pick];
      else line = pool[$urandom_range(pool.size()-1)];
      pc_hash = pc_pool[$urandom_range(3)];
      put_candidate(line, pc_hash, yd_engine_e'($urandom_range(3)), 3'($urandom_range(6)));
      recent_line[0] = line;
      recent_pc[0] = pc_hash;
      recent_valid[0] = 1;
    end

    if ($urandom_range(99) < demand_pct) begin
      pick = $urandom_range(3);
      if ($urandom_range(99) < 50 && recent_valid[pick]) begin
        line = recent_line[pick];
        pc_hash = ($urandom_range(9) < 8) ? recent_pc[pick] : pc_pool[$urandom_range(3)];
      end else begin
        line = pool[$urandom_range(pool.size()-1)];
        pc_hash = pc_pool[$urandom_range(3)];
      end
      put_demand(line, pc_hash);
    end

    pf_ready = ($urandom_range(99) < ready_pct);
    if ($urandom_range(99) < 3) congestion = 2'($urandom);
    // Arm a way, tree or payload flip now and then in the random phases
    if (parity_flips && ($urandom_range(99) == 0)) begin
      case ($urandom_range(2))
        0: sandbox_inject[0] = 1'b1;
        1: sandbox_inject[1] = 1'b1;
        default: queue_inject[0] = 1'b1;
      endcase
    end
    step();
  endtask

  task automatic test_long_backpressure();
    int unsigned drops_before;
    int unsigned pinned_before;
    start_test("long backpressure");
    drops_before  = coverage.get("queue_drop");
    pinned_before = coverage.get("filter_set_pinned");
    build_pool(24, 6);
    for (int i = 0; i < 600; i++) random_cycle(90, 50, 0);
    for (int i = 0; i < 300; i++) random_cycle(90, 50, 3);
    drain();
    expect_true(coverage.get("queue_drop") > drops_before && coverage.get("filter_set_pinned"
                ) > pinned_before, "backpressure filled the queue and pinned whole sets");
  endtask

  task automatic test_reset_mid_traffic();
    start_test("reset in mid-traffic");
    build_pool(4, 6);
    for (int round = 0; round < 6; round++) begin
      repeat ($urandom_range(40, 300)) random_cycle(80, 60, 40);
      coverage.hit("reset_mid_traffic");
      rst_ni = 1'b0;
      repeat ($urandom_range(1, 3)) random_cycle(80, 60, 40);
      rst_ni = 1'b1;
    end
    drain();
  endtask

  task automatic test_random(int phases);
    int candidate_pct, demand_pct, ready_pct;
    parity_flips = 1'b1;
    for (int phase = 0; phase < phases; phase++) begin
      start_test($sformatf("random phase %0d", phase));
      if (phase % 2 == 0) build_pool($urandom_range(1, 8), $urandom_range(3, 12));
      else build_pool($urandom_range(9, 48), $urandom_range(2, 8));
      candidate_pct = $urandom_range(30, 100);
      demand_pct = $urandom_range(20, 100);
      cfg.llc_threshold = 2'($urandom);
      for (int i = 0; i < PhaseCycles; i++) begin
        // Change the backpressure pattern every few hundred cycles
        if (i % 250 == 0) begin
          case ($urandom_range(
              3
          ))
            0: ready_pct = 100;
            1: ready_pct = 50;
            2: ready_pct = 10;
            default: ready_pct = 0;
          endcase
        end
        if ($urandom_range(PhaseCycles - 1) == 0) begin
          coverage.hit("reset_mid_traffic");
          rst_ni = 1'b0;
          random_cycle(candidate_pct, demand_pct, ready_pct);
          rst_ni = 1'b1;
        end
        random_cycle(candidate_pct, demand_pct, ready_pct);
      end
      drain();
    end
  endtask

  // Events every run must reach
  string required[] = '{
      "way_fail_pinned",
      "way_fail_invalidated",
      "confirm_fail_used",
      "tree_fail_rewritten",
      "queue_payload_fail",
      "queue_failed_release",
      "filter_duplicate",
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
      "drop_meets_candidate",
      "drop_reuse_lower_way",
      "queue_overtake",
      "queue_full_push_on_issue",
      "queue_full_backpressure",
      "queue_drop",
      "fill_llc",
      "fill_l2",
      "issued",
      "reset_mid_traffic"
  };

  initial begin
    int seed;
    int phases;
    rst_ni = 1'b0;
    demand = '0;
    filter_valid = 1'b0;
    filter_req = '0;
    pf_ready = 1'b1;
    congestion = '0;
    cfg = '0;
    cfg.llc_threshold = 2'd2;
    sandbox_inject = '0;
    queue_inject = '0;
    parity_flips = 1'b0;
    checks = 0;
    test_name = "setup";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("PHASES=%d", phases)) phases = 40;
    clear_scoreboard();
    @(negedge clk_i);

    test_confirm_meets_insert();
    test_confirm_of_evicted();
    test_confirm_on_handshake();
    test_drop_meets_candidate();
    test_back_to_back();
    test_full_set();
    test_pc_hash_carried();
    test_queue_overflow();
    test_issue_with_full_push();
    test_confirm_once();
    test_level_order();
    test_llc_fill();
    test_long_backpressure();
    test_reset_mid_traffic();
    test_random(phases);

    test_name = "coverage";
    foreach (coverage.count[name]) $display("  %-36s %0d", name, coverage.count[name]);
    foreach (required[i]) begin
      if (coverage.get(required[i]) == 0) fail($sformatf("event %s never reached", required[i]));
    end
    $display("%0d cycles, %0d checks", cycle, checks);
    $display("PASS sandbox_queue");
    $finish;
  end

endmodule
