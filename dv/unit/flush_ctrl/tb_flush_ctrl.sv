// ASID flush controller unit test

module tb_flush_ctrl;

  import yd_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam time HalfPeriod = 5ns;
  localparam int QuietCycles = 4;

  logic                             clk;
  logic                             rst_n;
  logic                             flush_req;
  logic        [YD_NUM_ENGINES-1:0] engine_busy;
  logic                             snap_valid;
  logic                             snap_ready;
  logic                             flush_active;
  logic                             flush_clear;

  // Engine enable inputs and outputs
  yd_cfg_t                          cfg;
  yd_routed_t                       routed;
  logic                             record_valid;
  logic        [YD_NUM_ENGINES-1:0] engine_clk_en;
  int unsigned                      checked_enables;
  int unsigned                      disabled_closed;
  int unsigned                      enabled_by_record;

  int unsigned                      errors;
  int unsigned                      checked_cycles;
  int unsigned                      flushes_started;
  int unsigned                      flushes_cleared;
  int unsigned                      flushes_reset;
  int unsigned                      quiet_restarts;
  int unsigned                      longest_flush;

  // Reference state: whether a flush runs, and the idle flags of its cycles
  logic                             model_active;
  logic                             model_after_reset;
  logic                             model_clear_next;
  int                               model_idle_run;
  int                               model_length;
  logic                             last_idle;

  // Flush sequence seen from the intake: record outcomes and ASID changes
  typedef enum int {
    OutcomeNone,
    OutcomeDemand,
    OutcomeSuppressed,
    OutcomeFlushDrop
  } outcome_e;

  yd_obs_t                          seq_obs;
  yd_cfg_t                          seq_cfg;
  logic        [YD_NUM_ENGINES-1:0] seq_busy;
  yd_demand_t                       seq_demand;
  logic                             seq_flush_req;
  logic        [     YD_ASID_W-1:0] seq_flush_asid;
  logic                             seq_suppressed;
  logic                             seq_flush_drop;
  logic                             seq_active;
  logic                             seq_clear;
  logic        [YD_NUM_ENGINES-1:0] seq_clk_en;
  int unsigned                      seq_requests;
  int unsigned                      seq_clears;

  yd_intake u_seq_intake (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (1'b0),
      .obs_i           (seq_obs),
      .cfg_i           (seq_cfg),
      .flush_active_i  (seq_active),
      .flush_clear_i   (seq_clear),
      .demand_o        (seq_demand),
      .flush_req_o     (seq_flush_req),
      .flush_asid_o    (seq_flush_asid),
      .evt_suppressed_o(seq_suppressed),
      .evt_flush_drop_o(seq_flush_drop)
  );

  yd_flush_ctrl u_seq_flush_ctrl (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (seq_cfg),
      .routed_i       ('0),
      .record_valid_i (1'b0),
      .flush_req_i    (seq_flush_req),
      .engine_busy_i  (seq_busy),
      .snap_valid_i   (1'b0),
      .snap_ready_i   (1'b1),
      .flush_active_o (seq_active),
      .flush_clear_o  (seq_clear),
      .engine_clk_en_o(seq_clk_en)
  );

  // Count requests and clears of the sequence pair
  always @(posedge clk) begin
    if (rst_n && seq_flush_req) begin
      seq_requests++;
    end
    if (rst_n && seq_clear) begin
      seq_clears++;
    end
  end

  yd_flush_ctrl u_flush_ctrl (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .routed_i       (routed),
      .record_valid_i (record_valid),
      .flush_req_i    (flush_req),
      .engine_busy_i  (engine_busy),
      .snap_valid_i   (snap_valid),
      .snap_ready_i   (snap_ready),
      .flush_active_o (flush_active),
      .flush_clear_o  (flush_clear),
      .engine_clk_en_o(engine_clk_en)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_flush_ctrl: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  task automatic check(logic condition, string what);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: %s", $time, what);
      end
    end
  endtask

  function automatic void model_reset();
    if (model_active) begin
      flushes_reset++;
    end
    model_active     = 1'b0;
    model_clear_next = 1'b0;
    model_idle_run   = 0;
    model_length     = 0;
  endfunction

  // Expected engine enables. An engine is enabled for its routed training,
  // its busy input, a running flush, CLOCK_FORCE, reset and the first cycle
  // after it, and the stream, stride and spatial engines also for a record
  // while CTRL.ENGINE_EN enables them.
  function automatic logic [YD_NUM_ENGINES-1:0] model_enables(logic in_reset);
    logic [YD_NUM_ENGINES-1:0] enables;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      enables[e] = in_reset || model_active || cfg.clock_force || engine_busy[e] ||
          (routed.demand.valid && routed.route.eng[e].train) ||
          (e != int'(YD_ENG_TEMPORAL) && record_valid && cfg.engine_en[e]);
    end
    return enables;
  endfunction

  // Mark reset and the first cycle after it, in which the gates stay open
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_after_reset <= 1'b1;
    end else begin
      model_after_reset <= 1'b0;
    end
  end

  // Check the outputs of the cycle, then step the model over its edge. The
  // clear comes in the first cycle of a flush that follows QuietCycles cycles
  // of the flush with every busy input low, and the flush ends after it.
  localparam realtime SampleOffset = 2 * HalfPeriod - 100ps;

  initial begin
    model_active = 1'b0;
    forever begin
      @(posedge clk);
      #(SampleOffset);
      if (!rst_n) begin
        model_reset();
        check(!flush_active && !flush_clear, "flush outputs high in reset");
        check(engine_clk_en === '1, $sformatf("engine enables %b in reset", engine_clk_en));
        continue;
      end
      checked_cycles++;
      check(flush_active === model_active, $sformatf(
            "flush_active %b, expected %b", flush_active, model_active));
      check(flush_clear === model_clear_next, $sformatf(
            "flush_clear %b, expected %b", flush_clear, model_clear_next));
      check(engine_clk_en === model_enables(model_after_reset), $sformatf(
            "engine enables %b, expected %b", engine_clk_en, model_enables(model_after_reset)));
      checked_enables++;
      for (int e = 0; e < YD_NUM_ENGINES; e++) begin
        if (e != int'(YD_ENG_TEMPORAL) && record_valid && !cfg.engine_en[e] &&
            !engine_clk_en[e]) begin
          disabled_closed++;
        end
        if (record_valid && cfg.engine_en[e] && engine_clk_en[e] && !model_active &&
            !cfg.clock_force && !engine_busy[e] &&
            !(routed.demand.valid && routed.route.eng[e].train)) begin
          enabled_by_record++;
        end
      end
      last_idle = (engine_busy == '0) && !snap_valid && snap_ready;
      if (model_clear_next) begin
        flushes_cleared++;
        if (model_length > longest_flush) begin
          longest_flush = model_length;
        end
        model_active     = 1'b0;
        model_clear_next = 1'b0;
        model_idle_run   = 0;
        model_length     = 0;
      end else if (model_active) begin
        model_length++;
        if (!last_idle && model_idle_run > 0) begin
          quiet_restarts++;
        end
        model_idle_run   = last_idle ? model_idle_run + 1 : 0;
        model_clear_next = model_idle_run >= QuietCycles;
      end else if (flush_req) begin
        flushes_started++;
        model_active = 1'b1;
        model_length = 1;
      end
    end
  end

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1ns;
  endtask

  // Show the evaluator idle, or busy with a waiting snapshot or one inside it
  task automatic set_eval_busy(logic busy);
    snap_valid = 1'b0;
    snap_ready = 1'b1;
    if (busy) begin
      if ($urandom_range(0, 1) == 0) begin
        snap_valid = 1'b1;
        snap_ready = 1'($urandom_range(0, 1));
      end else begin
        snap_ready = 1'b0;
      end
    end
  endtask

  // Drive busy inputs: each high with the given percentage, in runs
  task automatic drive_busy(int busy_percent);
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      engine_busy[e] = $urandom_range(0, 99) < busy_percent;
    end
    set_eval_busy($urandom_range(0, 99) < busy_percent);
  endtask

  // Drive the inputs that only the engine enables read
  task automatic drive_enable_inputs();
    record_valid = $urandom_range(0, 1) == 1;
    routed = '0;
    routed.demand.valid = $urandom_range(0, 3) == 0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      routed.route.eng[e].train = $urandom_range(0, 1) == 1;
    end
    cfg.engine_en   = YD_NUM_ENGINES'($urandom_range(0, 15));
    cfg.clock_force = $urandom_range(0, 19) == 0;
  endtask

  // Request a flush the way the intake does, never while one runs
  task automatic request_flush();
    while (flush_active) begin
      step();
    end
    flush_req = 1'b1;
    step();
    flush_req = 1'b0;
  endtask

  task automatic wait_released(int unsigned limit);
    int unsigned cycles = 0;
    while (flush_active && cycles < limit) begin
      step();
      cycles++;
    end
    check(!flush_active, "flush did not end");
  endtask

  task automatic test_idle_flush();
    int unsigned cycles;
    $display("[tb_flush_ctrl] flush with every unit idle");
    engine_busy = '0;
    set_eval_busy(1'b0);
    request_flush();
    check(flush_active, "flush_active not high in the cycle after the request");
    cycles = 0;
    while (!flush_clear) begin
      step();
      cycles++;
    end
    check(cycles == QuietCycles, $sformatf(
          "clear %0d cycles into the flush, expected %0d", cycles + 1, QuietCycles + 1));
    step();
    check(!flush_active && !flush_clear, "flush not released after the clear");
  endtask

  // Each busy input alone holds the flush, and a busy cycle restarts the wait
  task automatic test_each_busy();
    $display("[tb_flush_ctrl] each busy input holds the flush");
    for (int source = 0; source <= YD_NUM_ENGINES + 1; source++) begin
      engine_busy = '0;
      set_eval_busy(1'b0);
      request_flush();
      if (source < YD_NUM_ENGINES) begin
        engine_busy[source] = 1'b1;
      end else if (source == YD_NUM_ENGINES) begin
        snap_valid = 1'b1;
      end else begin
        snap_ready = 1'b0;
      end
      step(50);
      check(flush_active && !flush_clear, $sformatf("busy source %0d did not hold the flush", source
            ));
      engine_busy = '0;
      set_eval_busy(1'b0);
      step(QuietCycles - 1);
      engine_busy[source%YD_NUM_ENGINES] = 1'b1;
      step();
      engine_busy = '0;
      step(QuietCycles - 1);
      check(flush_active && !flush_clear, "one busy cycle did not restart the quiet period");
      wait_released(10);
    end
  endtask

  // Back-to-back flushes: a request in the first cycle after a release
  task automatic test_back_to_back();
    $display("[tb_flush_ctrl] back-to-back flushes");
    engine_busy = '0;
    set_eval_busy(1'b0);
    for (int i = 0; i < 5; i++) begin
      request_flush();
      while (!flush_clear) begin
        step();
      end
      step();
      flush_req = 1'b1;
      step();
      flush_req = 1'b0;
      check(flush_active, "request right after a release was not taken");
      wait_released(20);
    end
  endtask

  // Reset in the middle of a flush ends it, and the first cycle after reset
  // takes a new request
  task automatic test_reset_in_flush();
    $display("[tb_flush_ctrl] reset during a flush");
    for (int round = 0; round < 6; round++) begin
      engine_busy = 4'b0010;
      set_eval_busy(1'b0);
      request_flush();
      step(round);
      #2ns;
      rst_n = 1'b0;
      #1ns;
      check(!flush_active && !flush_clear, "reset did not end the flush at once");
      step(2);
      #2ns;
      rst_n = 1'b1;
      engine_busy = '0;
      #1ns;
      check(!flush_active, "flush active after reset");
      if (round % 2 == 0) begin
        flush_req = 1'b1;
        step();
        flush_req = 1'b0;
        check(flush_active, "request in the first cycle after reset was not taken");
      end
      wait_released(20);
    end
  endtask

  // Send one record and return its outcome in its n+1
  task automatic send_record(logic [YD_ASID_W-1:0] asid, yd_line_t line, output outcome_e outcome,
                             output logic requested);
    seq_obs       = '0;
    seq_obs.valid = 1'b1;
    seq_obs.pc    = yd_pc_t'(47'h1000);
    seq_obs.line  = line;
    seq_obs.asid  = asid;
    step();
    seq_obs.valid = 1'b0;
    requested = seq_flush_req;
    if (seq_demand.valid) begin
      outcome = OutcomeDemand;
    end else if (seq_suppressed) begin
      outcome = OutcomeSuppressed;
    end else if (seq_flush_drop) begin
      outcome = OutcomeFlushDrop;
    end else begin
      outcome = OutcomeNone;
    end
  endtask

  task automatic expect_record(logic [YD_ASID_W-1:0] asid, yd_line_t line, outcome_e expected,
                               logic expect_request, string what);
    outcome_e outcome;
    logic     requested;
    send_record(asid, line, outcome, requested);
    check(outcome == expected, $sformatf(
          "%s: outcome %s, expected %s", what, outcome.name(), expected.name()));
    check(requested === expect_request, $sformatf(
          "%s: flush request %b, expected %b", what, requested, expect_request));
  endtask

  // Wait for the end of a flush requested in the current cycle
  task automatic wait_seq_released(int unsigned limit);
    int unsigned cycles = 0;
    step();
    check(seq_active, "sequence flush not active after its request");
    while (seq_active && cycles < limit) begin
      step();
      cycles++;
    end
    check(!seq_active, "sequence flush did not end");
  endtask

  task automatic seq_reset();
    #2ns;
    rst_n = 1'b0;
    step(2);
    #2ns;
    rst_n = 1'b1;
  endtask

  // A second ASID change during a flush is dropped and requests nothing; the
  // first record after the flush with yet another ASID flushes again
  task automatic test_second_change();
    int unsigned clears;
    $display("[tb_flush_ctrl] second ASID change during a flush");
    seq_reset();
    seq_cfg.flush_en = 1'b1;
    seq_busy = '0;
    expect_record(16'hA, 50'h100, OutcomeDemand, 1'b0, "first record after reset");
    expect_record(16'hA, 50'h101, OutcomeDemand, 1'b0, "record of the current ASID");
    expect_record(16'hA, 50'h100, OutcomeSuppressed, 1'b0, "repeated line");
    seq_busy[2] = 1'b1;
    clears = seq_clears;
    expect_record(16'hB, 50'h102, OutcomeFlushDrop, 1'b1, "change to B");
    step();
    check(seq_active, "flush not active in n+2 of the change");
    expect_record(16'hC, 50'h103, OutcomeFlushDrop, 1'b0, "change to C during the flush");
    expect_record(16'hA, 50'h104, OutcomeFlushDrop, 1'b0, "old ASID during the flush");
    expect_record(16'hB, 50'h105, OutcomeFlushDrop, 1'b0, "adopted ASID during the flush");
    check(seq_active && !seq_clear, "flush ended while an engine was busy");
    seq_busy = '0;
    wait_seq_released(20);
    check(seq_clears == clears + 1, "the flush did not clear exactly once");

    // The history was cleared, so the old line is a demand again
    expect_record(16'hB, 50'h100, OutcomeDemand, 1'b0, "old line of B after the flush");
    expect_record(16'hB, 50'h100, OutcomeSuppressed, 1'b0, "repeated line after the flush");
    expect_record(16'hC, 50'h106, OutcomeFlushDrop, 1'b1, "C after the flush");
    wait_seq_released(20);
    expect_record(16'hC, 50'h107, OutcomeDemand, 1'b0, "C after its own flush");
  endtask

  // With every engine idle the clear comes five cycles after the request, and
  // a record whose n+1 meets it is still dropped
  task automatic test_clear_cycle();
    outcome_e outcome;
    logic     requested;
    $display("[tb_flush_ctrl] record in the clear cycle");
    seq_busy = '0;
    expect_record(16'hD, 50'h200, OutcomeFlushDrop, 1'b1, "change to D");
    step(QuietCycles);
    send_record(16'hD, 50'h201, outcome, requested);
    check(seq_clear, "record did not meet the clear cycle");
    check(outcome == OutcomeFlushDrop && !requested, "record in the clear cycle was not dropped");
    step();
    expect_record(16'hD, 50'h202, OutcomeDemand, 1'b0, "record after the clear cycle");
  endtask

  // Reset during a flush ends it, and the first record after reset flushes nothing
  task automatic test_reset_during_flush();
    $display("[tb_flush_ctrl] reset during a flush with the intake");
    seq_busy = 4'b1000;
    expect_record(16'hE, 50'h300, OutcomeFlushDrop, 1'b1, "change to E");
    step(3);
    check(seq_active, "flush not held by the busy engine");
    #2ns;
    rst_n = 1'b0;
    #1ns;
    check(!seq_active && !seq_clear, "reset did not end the flush at once");
    step(2);
    #2ns;
    rst_n = 1'b1;
    seq_busy = '0;
    check(!seq_active, "flush active in the first cycle after reset");
    expect_record(16'h7, 50'h300, OutcomeDemand, 1'b0, "first record after reset");
    expect_record(16'h7, 50'h301, OutcomeDemand, 1'b0, "same ASID after reset");
    expect_record(16'h8, 50'h302, OutcomeFlushDrop, 1'b1, "new ASID after reset");
    wait_seq_released(20);
  endtask

  // Clearing FLUSH_EN during a flush lets it complete, then ASID changes pass
  task automatic test_enable_cleared();
    int unsigned clears;
    $display("[tb_flush_ctrl] flush enable cleared during a flush");
    seq_cfg.flush_en = 1'b1;
    seq_busy = 4'b0001;
    clears = seq_clears;
    expect_record(16'h9, 50'h400, OutcomeFlushDrop, 1'b1, "change to 9");
    step();
    seq_cfg.flush_en = 1'b0;
    expect_record(16'h9, 50'h401, OutcomeFlushDrop, 1'b0, "record after the enable cleared");
    expect_record(16'h5, 50'h402, OutcomeFlushDrop, 1'b0, "new ASID after the enable cleared");
    check(seq_active, "clearing the enable ended the flush");
    seq_busy = '0;
    wait_seq_released(20);
    check(seq_clears == clears + 1, "the flush did not complete with its clear");
    expect_record(16'h5, 50'h403, OutcomeDemand, 1'b0, "new ASID with the enable clear");
    expect_record(16'h6, 50'h404, OutcomeDemand, 1'b0, "another ASID with the enable clear");
    step();
    seq_cfg.flush_en = 1'b1;
    expect_record(16'h6, 50'h405, OutcomeDemand, 1'b0, "ASID adopted while the enable was clear");
    expect_record(16'h5, 50'h406, OutcomeFlushDrop, 1'b1, "earlier ASID with the enable set");
    wait_seq_released(20);
  endtask

  task automatic test_random(int unsigned cycles);
    int unsigned busy_percent;
    $display("[tb_flush_ctrl] random traffic, %0d cycles", cycles);
    busy_percent = 30;
    for (int unsigned i = 0; i < cycles; i++) begin
      if (i % 500 == 0) begin
        busy_percent = $urandom_range(0, 60);
      end
      drive_busy(busy_percent);
      drive_enable_inputs();
      flush_req = !flush_active && ($urandom_range(0, 99) < 10);
      if ($urandom_range(0, 9999) < 5) begin
        #2ns;
        rst_n = 1'b0;
        step($urandom_range(1, 3));
        #2ns;
        rst_n = 1'b1;
        flush_req = 1'b0;
      end
      step();
      if (i % 50000 == 49999) begin
        $display("[tb_flush_ctrl]   %0d cycles, %0d flushes cleared", i + 1, flushes_cleared);
      end
    end
    flush_req = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    checked_cycles = 0;
    flushes_started = 0;
    flushes_cleared = 0;
    flushes_reset = 0;
    quiet_restarts = 0;
    longest_flush = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("[tb_flush_ctrl] seed %0d", seed);
    flush_req = 1'b0;
    engine_busy = '0;
    snap_valid = 1'b0;
    snap_ready = 1'b1;
    cfg = '0;
    routed = '0;
    record_valid = 1'b0;
    checked_enables = 0;
    disabled_closed = 0;
    enabled_by_record = 0;
    seq_obs = '0;
    seq_cfg = '0;
    seq_cfg.flush_en = 1'b1;
    seq_busy = '0;
    seq_requests = 0;
    seq_clears = 0;

    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    step(3);
    #2ns;
    rst_n = 1'b1;

    test_idle_flush();
    test_each_busy();
    test_back_to_back();
    test_reset_in_flush();
    test_second_change();
    test_clear_cycle();
    test_reset_during_flush();
    test_enable_cleared();
    test_random(200_000);

    $display("[tb_flush_ctrl] %0d cycles checked, %0d flushes, %0d cleared, %0d ended by reset",
             checked_cycles, flushes_started, flushes_cleared, flushes_reset);
    $display("[tb_flush_ctrl] %0d quiet periods restarted, longest flush %0d cycles",
             quiet_restarts, longest_flush);
    $display("[tb_flush_ctrl] intake pair: %0d flush requests, %0d clears", seq_requests,
             seq_clears);
    $display("[tb_flush_ctrl] enables checked in %0d cycles, %0d closed on a disabled record",
             checked_enables, disabled_closed);
    $display("[tb_flush_ctrl] %0d enables opened by a record alone", enabled_by_record);
    check(
        flushes_cleared > 1000 && flushes_reset > 5 && quiet_restarts > 1000 &&
          disabled_closed > 1000 && enabled_by_record > 1000,
        "too little traffic reached the cases");
    if (errors != 0) begin
      $display("FAIL tb_flush_ctrl: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS tb_flush_ctrl");
    $finish;
  end

endmodule
