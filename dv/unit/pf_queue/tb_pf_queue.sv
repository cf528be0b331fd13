// Prefetch queue unit testbench
// Plusargs: +SEED=<n> reseeds the stimulus (default from +verilator+seed), +CYCLES=<n> random cycles (default 100000)

module tb_pf_queue;
  import yd_pkg::*;
  import yd_sbq_model_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned DrainLimit = 200;

  logic                                       clk_i;
  logic                                       rst_ni;

  // Stimulus
  yd_cfg_t                                    cfg;
  logic                 [YD_CONGESTION_W-1:0] congestion;
  logic                                       push_valid;
  yd_queue_entry_t                            push;
  logic                                       pf_ready;

  // Outputs
  logic                                       pf_valid;
  yd_pf_req_t                                 pf;
  logic                                       unpin_valid;
  yd_sb_loc_t                                 unpin_loc;
  logic                                       invalidate_valid;
  yd_sb_loc_t                                 invalidate_loc;
  logic                                       drop_armed;
  yd_pc_engine_report_t                       issue_report;
  logic                 [ YD_NUM_ENGINES-1:0] evt_queue_drop;
  logic                 [ YD_NUM_ENGINES-1:0] evt_issued;

  // Payload flips armed as the register block arms them, entry 0 for the
  // payload and entry 1 for the release copy
  logic                 [                1:0] par_inject;
  logic                 [                1:0] par_inject_taken;
  yd_par_error_t        [                1:0] par_error;

  yd_pf_queue u_pf_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (1'b0),
      .cfg_i             (cfg),
      .congestion_i      (congestion),
      .push_valid_i      (push_valid),
      .push_i            (push),
      .pf_ready_i        (pf_ready),
      .pf_valid_o        (pf_valid),
      .pf_o              (pf),
      .unpin_valid_o     (unpin_valid),
      .unpin_loc_o       (unpin_loc),
      .failed_release_o  (),
      .invalidate_loc_o  (invalidate_loc),
      .drop_armed_o      (drop_armed),
      .issue_report_o    (issue_report),
      .evt_queue_drop_o  (evt_queue_drop),
      .evt_issued_o      (evt_issued),
      .par_inject_i      (par_inject),
      .par_inject_taken_o(par_inject_taken),
      .par_error_o       (par_error)
  );

  // The queue's invalidate is a signal of its checks, not a port
  assign invalidate_valid = u_pf_queue.invalidate_valid;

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
        $display("FAIL pf_queue: watchdog expired after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

  event_log coverage = new();
  queue_model queue = new(coverage);

  // Count three queue states from the design's own signals, so that a queue
  // that never reaches them fails the coverage check at the end
  logic backlog_stalled_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_pf_queue.push_next && u_pf_queue.next_valid) coverage.hit("push_outranks_waiting");
      if (u_pf_queue.drop && u_pf_queue.select[0]) coverage.hit("drop_of_pick");
      if (backlog_stalled_q && u_pf_queue.handshake && u_pf_queue.take)
        coverage.hit("ready_toggle_backlog");
    end
    backlog_stalled_q <= rst_ni && pf_valid && !pf_ready && u_pf_queue.occupied_q[0];
  end
  string test_name;
  int unsigned checks;

  // Every pushed entry carries a serial number in its line and leaves once
  longint next_serial;
  bit outstanding[longint];
  yd_line_t issued_lines[$];
  int unsigned drops;
  int unsigned payload_reports;

  function automatic void fail(string reason);
    $display("FAIL pf_queue: [%s] cycle %0d: %s", test_name, cycle, reason);
    $fatal(1);
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic void check_cycle();
    bit expect_valid;
    yd_queue_entry_t expect_out;
    yd_fill_e expect_fill;
    bit expect_armed;
    yd_sb_loc_t expect_oldest;

    if (!rst_ni) begin
      queue.reset();
      outstanding.delete();
      if (pf_valid || unpin_valid || invalidate_valid || issue_report.valid
          || (evt_issued != '0) || (evt_queue_drop != '0))
        fail("an output is valid during reset");
      return;
    end

    expect_valid = queue.out_valid;
    expect_out   = queue.out_entry;
    expect_fill  = queue.out_fill;
    expect_armed = queue.drop_armed(pf_ready);
    expect_oldest = queue.oldest_loc();
    queue.cycle(pf_ready, congestion, cfg.llc_threshold, push_valid, push, par_inject[0]);

    checks++;
    if (pf_valid !== expect_valid) fail("pf_valid differs from the model");
    if (pf_valid && ((pf.line !== expect_out.line) || (pf.engine !== expect_out.engine)
                     || (pf.fill !== expect_fill)))
      fail($sformatf("prefetch %p, model line %h", pf, expect_out.line));
    if (unpin_valid !== queue.issued) fail("unpin differs");
    if (unpin_valid && (unpin_loc !== queue.issued_entry.loc)) fail("unpin location differs");
    if (issue_report.valid !== queue.issued) fail("issue report differs");
    if (issue_report.valid && ((issue_report.pc_hash !== queue.issued_entry.pc_hash)
                               || (issue_report.engine !== queue.issued_entry.engine)))
      fail("issue report payload differs");
    if (evt_issued !== (queue.issued ? 4'(1 << queue.issued_entry.engine) : 4'd0))
      fail("issued event differs");
    if (drop_armed !== expect_armed) fail("armed drop differs");
    if (drop_armed && (invalidate_loc !== expect_oldest)) fail("armed drop location differs");
    if (drop_armed) coverage.hit("drop_armed");
    if (invalidate_valid !== queue.dropped) fail("invalidate differs");
    if (invalidate_valid && (invalidate_loc !== queue.dropped_entry.loc))
      fail("invalidate location differs");
    if (evt_queue_drop !== (queue.dropped ? 4'(1 << queue.dropped_entry.engine) : 4'd0))
      fail("drop event differs");

    // Payload flips and reports. The release copy has no register file, so
    // its flip is never taken and it never reports.
    if (par_inject_taken !== {1'b0, queue.inject_taken}) fail("inject taken differs");
    if (par_error[0].valid !== queue.payload_report) fail("payload parity report differs");
    if (par_error[0].valid && ((par_error[0].table_id !== YD_PAR_QUEUE_PAYLOAD)
                               || (int'(par_error[0].index) != queue.payload_report_index)))
      fail($sformatf("payload parity report %p, model slot %0d", par_error[0],
                     queue.payload_report_index));
    if (par_error[1].valid !== 1'b0) fail("the release copy reported an error");
    if (par_error[0].valid) payload_reports++;

    // Nothing is lost or duplicated except by a counted drop
    if (unpin_valid) begin
      if (!outstanding.exists(longint'(pf.line))) fail("issued an entry twice or never pushed");
      outstanding.delete(longint'(pf.line));
      issued_lines.push_back(pf.line);
    end
    if (invalidate_valid) begin
      if (!outstanding.exists(longint'(queue.dropped_entry.line))) fail("dropped an unknown entry");
      outstanding.delete(longint'(queue.dropped_entry.line));
      drops++;
    end
    if (push_valid) outstanding[longint'(push.line)] = 1;
    if (queue.occupancy() > YD_QUEUE_DEPTH + 1) fail("occupancy above the depth");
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
    push_valid = 1'b0;
    push = yd_queue_entry_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic put(int level, yd_engine_e engine);
    push_valid = 1'b1;
    push.line = yd_line_t'(next_serial);
    push.engine = engine;
    push.pc_hash = 10'($urandom);
    push.level = 3'(level);
    push.loc = 8'(next_serial);
    next_serial++;
  endtask

  task automatic drain();
    int waited = 0;
    pf_ready = 1'b1;
    while (queue.out_valid || queue.slots.size() != 0) begin
      step();
      if (++waited > DrainLimit) fail("queue did not drain");
    end
    step();
    expect_true(outstanding.size() == 0, "every entry issued or dropped");
  endtask

  task automatic start_test(string name);
    test_name = name;
    $display("[%0d] test %s", cycle, name);
    rst_ni = 1'b0;
    step();
    rst_ni = 1'b1;
    pf_ready = 1'b1;
    congestion = '0;
    cfg.llc_threshold = 2'd2;
    issued_lines.delete();
    drops = 0;
    payload_reports = 0;
    par_inject = '0;
  endtask

  // Push on every cycle into a full queue while the port accepts now and then
  task automatic test_full_queue();
    start_test("full queue with occasional accepts");
    pf_ready = 1'b0;
    for (int i = 0; i < 33; i++) begin
      put(i % 7, yd_engine_e'(i % 4));
      step();
    end
    expect_true(drops == 0, "33 entries fit with the output register");
    for (int i = 0; i < 40; i++) begin
      pf_ready = (i % 3 == 0);
      put($urandom_range(6), yd_engine_e'($urandom_range(3)));
      step();
    end
    expect_true(drops == 40 - 14, "one drop for every push without an accept");
    drain();
  endtask

  // Equal levels leave in arrival order
  task automatic test_age_order();
    longint first_serial;
    start_test("age order within a level");
    first_serial = next_serial;
    pf_ready = 1'b0;
    for (int i = 0; i < 20; i++) begin
      put(3, YD_ENG_STREAM);
      step();
    end
    drain();
    expect_true(issued_lines.size() == 20, "all issued");
    foreach (issued_lines[i]) begin
      expect_true(issued_lines[i] == yd_line_t'(first_serial + i), "arrival order");
    end
  endtask


  // Wait for the output register to hold a given line, counting cycles from now
  task automatic expect_issue_in(yd_line_t line, int unsigned cycles, string what);
    for (int unsigned i = 1; i <= cycles; i++) begin
      step();
      if (i == cycles) begin
        expect_true(pf_valid && (pf.line == line), $sformatf(
                    "%s: line %h not on the port %0d cycles after its push (valid %b line %h)",
                    what, line, cycles, pf_valid, pf.line));
      end
    end
  endtask

  // A push that outranks every waiting entry is on the port two cycles after
  // its push cycle, the same as into an empty queue
  task automatic test_outrank_waiting();
    yd_line_t line;
    start_test("push outranks waiting lower-level entries");
    pf_ready = 1'b0;
    for (int i = 0; i < 24; i++) begin
      put(i % 2, yd_engine_e'(i % 4));
      step();
    end
    pf_ready = 1'b1;
    for (int level = 2; level < 8; level++) begin
      line = yd_line_t'(next_serial);
      put(level, YD_ENG_STRIDE);
      expect_issue_in(line, 2, $sformatf("level %0d over waiting entries", level));
    end

    // Push at the level of the waiting entries: the older one goes first
    line = yd_line_t'(next_serial);
    put(1, YD_ENG_STRIDE);
    step();
    step();
    expect_true(pf_valid && (pf.line != line), "an equal level does not overtake");

    // Push while the output register waits: it goes out the cycle after the accept
    pf_ready = 1'b0;
    step();
    line = yd_line_t'(next_serial);
    put(7, YD_ENG_STREAM);
    step();
    step();
    pf_ready = 1'b1;
    step();
    expect_true(pf_valid && (pf.line == line), "staged push follows the accept");
    drain();
  endtask

  // With a backlog, every cycle with ready high issues one prefetch
  task automatic test_ready_toggle();
    int unsigned ready_cycles;
    int unsigned issues;
    start_test("one issue per ready cycle with a backlog");
    pf_ready = 1'b0;
    for (int i = 0; i < 32; i++) begin
      put($urandom_range(6), yd_engine_e'($urandom_range(3)));
      step();
    end
    ready_cycles = 0;
    issues = 0;
    for (int i = 0; i < 40; i++) begin
      pf_ready = (i % 2 == 0) || ($urandom_range(3) == 0);
      if (i % 3 == 0) put($urandom_range(7), yd_engine_e'($urandom_range(3)));
      #1;
      expect_true(pf_valid, "the port stays valid while entries wait");
      if (pf_ready) ready_cycles++;
      if (pf_valid && pf_ready) issues++;
      step();
    end
    expect_true(issues == ready_cycles, $sformatf(
                "%0d issues in %0d ready cycles", issues, ready_cycles));
    drain();
  endtask

  // A full queue of one level drops its oldest entry, which is also the next pick
  task automatic test_drop_of_pick();
    yd_line_t second;
    start_test("drop of the entry that is also the pick");
    pf_ready = 1'b0;
    for (int i = 0; i < 33; i++) begin
      if (i == 2) second = yd_line_t'(next_serial);
      put(4, YD_ENG_SPATIAL);
      step();
    end
    put(4, YD_ENG_SPATIAL);
    step();
    expect_true(drops == 1, "the push into the full queue dropped one entry");
    pf_ready = 1'b1;
    step();
    expect_true(pf_valid && (pf.line == second), "the entry after the dropped one issues next");
    drain();
  endtask

  // A failing payload word is never issued. Its entry is dropped, counted
  // for its engine and its location is invalidated in the next cycle.
  task automatic test_parity();
    yd_line_t staged;
    yd_line_t stalled;
    yd_line_t waiting;
    start_test("failing payload words");
    pf_ready = 1'b0;

    // A push into an empty queue is staged and forwarded, so it issues
    staged = yd_line_t'(next_serial);
    par_inject = 2'b11;
    put(3, YD_ENG_STREAM);
    step();
    expect_true(par_inject == 2'b10, "the push took the payload flip and not the release flip");
    par_inject = 2'b00;
    step();
    expect_true(pf_valid && (pf.line == staged), "the forwarded push is on the port");

    // A push behind a stalled port is read back from the files and fails
    stalled = yd_line_t'(next_serial);
    par_inject[0] = 1'b1;
    put(5, YD_ENG_STRIDE);
    step();
    waiting = yd_line_t'(next_serial);
    put(2, YD_ENG_SPATIAL);
    step();
    step();
    pf_ready = 1'b1;
    step();
    expect_true(payload_reports == 1 && !pf_valid, "the failing pick leaves without an issue");
    step();
    expect_true(drops == 1, "the failing entry is dropped and counted");
    expect_true(pf_valid && (pf.line == waiting), "the next entry issues after the bubble");
    drain();
    expect_true(issued_lines.size() == 2 && issued_lines[0] == staged
                && issued_lines[1] == waiting, "only the passing entries issued");
  endtask

  task automatic test_random(int cycles);
    int push_pct, ready_pct;
    start_test("random traffic");
    for (int i = 0; i < cycles; i++) begin
      if (i % 500 == 0) begin
        push_pct = $urandom_range(100);
        ready_pct = $urandom_range(3) * 33 + 1;
        cfg.llc_threshold = 2'($urandom);
      end
      if ($urandom_range(99) < push_pct) put($urandom_range(7), yd_engine_e'($urandom_range(3)));
      pf_ready = ($urandom_range(99) < ready_pct);
      if ($urandom_range(9) == 0) congestion = 2'($urandom);
      if ($urandom_range(99) == 0) par_inject[$urandom_range(1)] = 1'b1;
      if ($urandom_range(4999) == 0) begin
        coverage.hit("reset_mid_traffic");
        rst_ni = 1'b0;
        step();
        rst_ni = 1'b1;
      end
      step();
    end
    drain();
  endtask

  string required[] = '{
      "queue_overtake",
      "queue_full_push_on_issue",
      "queue_full_backpressure",
      "queue_drop",
      "fill_llc",
      "fill_l2",
      "issued",
      "reset_mid_traffic",
      "push_outranks_waiting",
      "ready_toggle_backlog",
      "drop_of_pick",
      "drop_armed",
      "queue_payload_fail",
      "queue_payload_fail_on_issue",
      "queue_bad_word_forwarded",
      "queue_failed_release"
  };

  initial begin
    int seed;
    int cycles;
    rst_ni = 1'b0;
    cfg = '0;
    congestion = '0;
    push_valid = 1'b0;
    push = '0;
    pf_ready = 1'b0;
    par_inject = '0;
    next_serial = 1;
    checks = 0;
    test_name = "setup";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100000;
    @(negedge clk_i);

    test_full_queue();
    test_age_order();
    test_outrank_waiting();
    test_ready_toggle();
    test_drop_of_pick();
    test_parity();
    test_random(cycles);

    test_name = "coverage";
    foreach (coverage.count[name]) $display("  %-28s %0d", name, coverage.count[name]);
    foreach (required[i]) begin
      if (coverage.get(required[i]) == 0) fail($sformatf("event %s never reached", required[i]));
    end
    if (coverage.get("queue_drop_meets_failed_release") != 0)
      fail("a drop met the release of a failed entry");
    $display("%0d cycles, %0d checks", cycle, checks);
    $display("PASS pf_queue");
    $finish;
  end

endmodule
