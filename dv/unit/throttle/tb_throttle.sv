// Feedback throttle unit test

module tb_throttle;

  import yd_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam time HalfPeriod = 5ns;
  localparam int NumEngines = 4;
  localparam int MaxCap = 9;
  localparam int ResetWindow = 64;
  localparam int ResetUnused = 64;

  logic                                      clk;
  logic                                      rst_n;
  yd_cfg_t                                   cfg;
  logic                [YD_CONGESTION_W-1:0] congestion;
  yd_feedback_t                              fb_unused;
  yd_feedback_t                              fb_late;
  logic                [ YD_NUM_ENGINES-1:0] issued;
  logic                [YD_CONGESTION_W-1:0] congestion_level;
  yd_degree_t                                congestion_clamp;
  yd_degree_t          [ YD_NUM_ENGINES-1:0] degree_cap;
  yd_throttle_status_t                       status;
  logic                [ YD_NUM_ENGINES-1:0] evt_fb_unused;
  logic                [ YD_NUM_ENGINES-1:0] evt_fb_late;

  int unsigned                               errors;
  int unsigned                               checked_cycles;
  int unsigned                               window_ends;
  int unsigned                               cap_lowered;
  int unsigned                               cap_raised;
  int unsigned                               held_at_one;
  int unsigned                               held_at_nine;
  int unsigned                               both_ports_same_engine;

  // Reference state per engine, from the throttle rules
  int                                        model_cap              [NumEngines];
  int                                        model_issued           [NumEngines];
  int                                        model_unused           [NumEngines];
  int                                        model_late             [NumEngines];
  int                                        model_window;
  int                                        model_threshold;

  // Entry registers: the ports as the throttle sees them one cycle later
  yd_feedback_t                              model_fb_unused_q;
  yd_feedback_t                              model_fb_late_q;
  int                                        model_congestion_q;
  int unsigned                               congestion_checks;

  yd_throttle u_throttle (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .congestion_i      (congestion),
      .fb_unused_i       (fb_unused),
      .fb_late_i         (fb_late),
      .issued_i          (issued),
      .congestion_o      (congestion_level),
      .congestion_clamp_o(congestion_clamp),
      .degree_cap_o      (degree_cap),
      .status_o          (status),
      .evt_fb_unused_o   (evt_fb_unused),
      .evt_fb_late_o     (evt_fb_late)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_throttle: watchdog expired after %0d cycles", WatchdogCycles);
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
    for (int e = 0; e < NumEngines; e++) begin
      model_cap[e]    = MaxCap;
      model_issued[e] = 0;
      model_unused[e] = 0;
      model_late[e]   = 0;
    end
    model_window       = ResetWindow;
    model_threshold    = ResetUnused;
    model_fb_unused_q  = '0;
    model_fb_late_q    = '0;
    model_congestion_q = 0;
  endfunction

  function automatic int saturate(int value);
    return value > 255 ? 255 : value;
  endfunction

  // Advance the model over one cycle. Window and threshold are the values
  // driven in the cycle, the feedback is that of the ports one cycle before,
  // and the unused share is compared as a real number against
  // THRESHOLD / 256.
  function automatic void model_cycle();
    real          share;
    real          limit;
    yd_feedback_t seen_unused;
    yd_feedback_t seen_late;
    seen_unused     = model_fb_unused_q;
    seen_late       = model_fb_late_q;
    model_window    = int'(cfg.throttle_window);
    model_threshold = int'(cfg.throttle_unused);
    for (int e = 0; e < NumEngines; e++) begin
      if (model_window == 0) begin
        model_cap[e]    = MaxCap;
        model_issued[e] = 0;
        model_unused[e] = 0;
        model_late[e]   = 0;
        continue;
      end
      if (seen_unused.valid && int'(seen_unused.engine) == e) begin
        model_unused[e] = saturate(model_unused[e] + 1);
      end
      if (seen_late.valid && int'(seen_late.engine) == e) begin
        model_late[e] = saturate(model_late[e] + 1);
      end
      if (seen_unused.valid && seen_late.valid && seen_unused.engine == seen_late.engine &&
          int'(seen_late.engine) == e) begin
        both_ports_same_engine++;
      end
      if (issued[e]) begin
        model_issued[e] = saturate(model_issued[e] + 1);
        if (model_issued[e] >= model_window) begin
          window_ends++;
          share = real'(model_unused[e]) / real'(model_window);
          limit = real'(model_threshold) / 256.0;
          if (share > limit) begin
            if (model_cap[e] > 1) begin
              model_cap[e]--;
              cap_lowered++;
            end else begin
              held_at_one++;
            end
          end else if (share < limit / 2.0) begin
            if (model_cap[e] < MaxCap) begin
              model_cap[e]++;
              cap_raised++;
            end else begin
              held_at_nine++;
            end
          end
          model_issued[e] = 0;
          model_unused[e] = 0;
          model_late[e]   = 0;
        end
      end
    end
  endfunction

  // Compare with the model after every edge, then advance it before the next
  localparam realtime SampleOffset = 2 * HalfPeriod - 100ps;

  initial begin
    forever begin
      @(posedge clk);
      #(SampleOffset);
      if (!rst_n) begin
        model_reset();
        continue;
      end
      checked_cycles++;
      for (int e = 0; e < NumEngines; e++) begin
        check(int'(degree_cap[e]) == model_cap[e], $sformatf(
              "engine %0d cap %0d, expected %0d", e, degree_cap[e], model_cap[e]));
        check(status.cap[e] == degree_cap[e], $sformatf("engine %0d status cap differs", e));
        check(int'(status.window_issued[e]) == model_issued[e], $sformatf(
              "engine %0d window issued %0d, expected %0d",
              e,
              status.window_issued[e],
              model_issued[e]
              ));
        check(int'(status.window_unused[e]) == model_unused[e], $sformatf(
              "engine %0d window unused %0d, expected %0d",
              e,
              status.window_unused[e],
              model_unused[e]
              ));
        check(int'(status.window_late[e]) == model_late[e], $sformatf(
              "engine %0d window late %0d, expected %0d", e, status.window_late[e], model_late[e]));
        check(evt_fb_unused[e] === (model_fb_unused_q.valid && int'(model_fb_unused_q.engine) == e),
              $sformatf("engine %0d unused feedback event %b", e, evt_fb_unused[e]));
        check(evt_fb_late[e] === (model_fb_late_q.valid && int'(model_fb_late_q.engine) == e),
              $sformatf("engine %0d late feedback event %b", e, evt_fb_late[e]));
      end
      check(int'(congestion_level) == model_congestion_q, $sformatf(
            "congestion level %0d, expected %0d", congestion_level, model_congestion_q));
      check(congestion_clamp === cfg.congestion_clamp[model_congestion_q], $sformatf(
            "congestion clamp %0d, expected %0d of level %0d",
            congestion_clamp,
            cfg.congestion_clamp[model_congestion_q],
            model_congestion_q
            ));
      congestion_checks++;
      model_cycle();
      model_fb_unused_q  = fb_unused;
      model_fb_late_q    = fb_late;
      model_congestion_q = int'(congestion);
    end
  end

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1ns;
  endtask

  task automatic set_window(int window, int threshold);
    cfg.throttle_window = 8'(window);
    cfg.throttle_unused = 8'(threshold);
  endtask

  task automatic idle_inputs();
    fb_unused = '0;
    fb_late   = '0;
    issued    = '0;
  endtask

  // Set the four clamps at random, 1 to 9 as the register block keeps them
  task automatic random_clamps();
    for (int level = 0; level < YD_CONGESTION_LEVELS; level++) begin
      cfg.congestion_clamp[level] = yd_degree_t'($urandom_range(1, 9));
    end
  endtask

  // Drive one cycle of random traffic
  task automatic random_cycle(int issue_percent, int unused_percent, int late_percent);
    fb_unused        = '0;
    fb_late          = '0;
    fb_unused.valid  = $urandom_range(0, 99) < unused_percent;
    fb_unused.engine = yd_engine_e'($urandom_range(0, 3));
    fb_unused.line   = yd_line_t'({$urandom(), $urandom()});
    fb_late.valid    = $urandom_range(0, 99) < late_percent;
    fb_late.engine   = yd_engine_e'($urandom_range(0, 3));
    fb_late.line     = yd_line_t'({$urandom(), $urandom()});
    issued           = '0;
    if ($urandom_range(0, 99) < issue_percent) begin
      issued[$urandom_range(0, NumEngines-1)] = 1'b1;
    end
    congestion = YD_CONGESTION_W'($urandom_range(0, YD_CONGESTION_LEVELS - 1));
    step();
  endtask

  // Every unused line of engine 1 drives its cap down to 1, then none drive it back
  task automatic test_cap_limits();
    $display("[tb_throttle] cap down to 1 and back up to 9");
    set_window(8, 64);
    step(2);
    for (int i = 0; i < 8 * 12; i++) begin
      idle_inputs();
      issued[1] = 1'b1;
      fb_unused.valid = 1'b1;
      fb_unused.engine = YD_ENG_STRIDE;
      step();
    end
    idle_inputs();
    step();
    check(degree_cap[1] == 4'd1, $sformatf(
          "engine 1 cap %0d after a stream of unused lines", degree_cap[1]));
    check(degree_cap[0] == 4'd9 && degree_cap[2] == 4'd9 && degree_cap[3] == 4'd9,
          "an engine without feedback lost its cap");
    for (int i = 0; i < 8 * 12; i++) begin
      idle_inputs();
      issued[1] = 1'b1;
      fb_late.valid = 1'b1;
      fb_late.engine = YD_ENG_STRIDE;
      step();
    end
    idle_inputs();
    step();
    check(degree_cap[1] == 4'd9, $sformatf("engine 1 cap %0d after clean windows", degree_cap[1]));
  endtask

  // Shares exactly at the threshold and at half of it hold the cap
  task automatic test_boundaries();
    $display("[tb_throttle] shares at the threshold and at half of it");
    set_window(16, 64);
    step(2);
    // Lower the cap once: 5 of 16 unused is above 64/256
    for (int i = 0; i < 16; i++) begin
      idle_inputs();
      issued[2] = 1'b1;
      fb_unused.valid = i < 5;
      fb_unused.engine = YD_ENG_SPATIAL;
      step();
    end
    idle_inputs();
    step();
    check(degree_cap[2] == 4'd8, $sformatf("engine 2 cap %0d, expected 8", degree_cap[2]));
    // 4 of 16 is exactly 64/256 and 2 of 16 exactly half of it: both hold
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 16; i++) begin
        idle_inputs();
        issued[2] = 1'b1;
        fb_unused.valid = i < (round == 0 ? 4 : 2);
        fb_unused.engine = YD_ENG_SPATIAL;
        step();
      end
      idle_inputs();
      step();
      check(degree_cap[2] == 4'd8, $sformatf(
            "engine 2 cap %0d moved at a boundary share", degree_cap[2]));
    end
  endtask

  // Feedback that reaches the counts in the cycle of the issue that ends the
  // window counts in that window, and feedback of another engine does not.
  // The throttle registers the feedback ports, so each event is driven one
  // cycle ahead of the issue it must meet.
  task automatic test_same_cycle();
    int other_unused;
    $display("[tb_throttle] feedback and issue in the window-end cycle");
    set_window(16, 64);
    step(2);

    // Four unused lines before the end, the fifth on the ending issue: 5 of 16 lowers
    for (int i = 0; i < 16; i++) begin
      idle_inputs();
      issued[0] = 1'b1;
      fb_unused.valid = (i < 4) || (i == 14);
      fb_unused.engine = YD_ENG_STREAM;
      fb_late.valid = (i == 14);
      fb_late.engine = YD_ENG_STREAM;
      step();
    end
    idle_inputs();
    step();
    check(
        degree_cap[0] == 4'd8, $sformatf(
        "engine 0 cap %0d, expected 8 with the fifth unused line on the ending issue", degree_cap[0]
        ));
    check(
        status.window_unused[0] == 8'd0 && status.window_late[0] == 8'd0 &&
              status.window_issued[0] == 8'd0,
        "window-end feedback leaked into the next window");

    // Four before the end plus one of another engine on the ending issue: 4 of 16 holds
    other_unused = int'(status.window_unused[3]);
    for (int i = 0; i < 16; i++) begin
      idle_inputs();
      issued[0] = 1'b1;
      fb_unused.valid = (i < 4) || (i == 14);
      fb_unused.engine = (i == 14) ? YD_ENG_TEMPORAL : YD_ENG_STREAM;
      step();
    end
    idle_inputs();
    step();
    check(degree_cap[0] == 4'd8, $sformatf("engine 0 cap %0d, expected 8 held", degree_cap[0]));
    check(int'(status.window_unused[3]) == other_unused + 1,
          "the other engine's unused line was not counted");

    // One unused line before the end, late only on the ending issue: 1 of 16 raises
    for (int i = 0; i < 16; i++) begin
      idle_inputs();
      issued[0] = 1'b1;
      fb_unused.valid = (i == 3);
      fb_unused.engine = YD_ENG_STREAM;
      fb_late.valid = (i == 14);
      fb_late.engine = YD_ENG_STREAM;
      step();
    end
    idle_inputs();
    step();
    check(degree_cap[0] == 4'd9, $sformatf("engine 0 cap %0d, expected 9", degree_cap[0]));

    // Feedback counted in the cycle after the window end opens the next
    // window. It is on the port in the cycle of the ending issue.
    for (int i = 0; i < 16; i++) begin
      idle_inputs();
      issued[0] = 1'b1;
      fb_unused.valid = (i == 15);
      fb_unused.engine = YD_ENG_STREAM;
      step();
    end
    idle_inputs();
    step();
    check(status.window_unused[0] == 8'd1 && status.window_issued[0] == 8'd0,
          "feedback after the window end was not counted in the next window");
    set_window(64, 64);
    step();
  endtask

  // A window of 0 turns the throttle off and returns every cap to 9
  task automatic test_window_zero();
    $display("[tb_throttle] window of 0");
    set_window(4, 1);
    step(2);
    for (int i = 0; i < 80; i++) begin
      idle_inputs();
      issued[i%4] = 1'b1;
      fb_unused.valid = 1'b1;
      fb_unused.engine = yd_engine_e'(i % 4);
      step();
    end
    check(degree_cap != {4{4'd9}}, "caps did not move before the window of 0");
    set_window(0, 1);
    step(3);
    check(degree_cap == {4{4'd9}}, "a window of 0 left a cap below 9");
    for (int i = 0; i < 50; i++) begin
      random_cycle(80, 80, 50);
    end
    check(degree_cap == {4{4'd9}} && status.window_issued == '0, "a window of 0 counted");
  endtask

  task automatic test_random(int unsigned cycles);
    $display("[tb_throttle] random traffic, %0d cycles", cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      if (i % 2000 == 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: set_window($urandom_range(1, 4), $urandom_range(0, 255));
          1: set_window($urandom_range(200, 255), $urandom_range(0, 255));
          2: set_window(0, $urandom_range(0, 255));
          3: set_window($urandom_range(1, 255), 255);
          4: set_window($urandom_range(1, 255), 0);
          default: set_window($urandom_range(1, 64), $urandom_range(1, 128));
        endcase
        random_clamps();
      end
      if (i % 20000 == 10000) begin
        // Reset in mid-traffic, released away from the clock edge
        #2ns;
        rst_n = 1'b0;
        step($urandom_range(1, 3));
        #2ns;
        rst_n = 1'b1;
      end
      random_cycle($urandom_range(0, 100), $urandom_range(0, 100), $urandom_range(0, 100));
      if (i % 25000 == 24999) begin
        $display("[tb_throttle]   %0d cycles, %0d window ends", i + 1, window_ends);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    checked_cycles = 0;
    window_ends = 0;
    cap_lowered = 0;
    cap_raised = 0;
    held_at_one = 0;
    held_at_nine = 0;
    both_ports_same_engine = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("[tb_throttle] seed %0d", seed);
    cfg = '0;
    cfg.congestion_clamp = {4'd3, 4'd6, 4'd9, 4'd9};
    set_window(ResetWindow, ResetUnused);
    congestion = '0;
    congestion_checks = 0;
    idle_inputs();
    model_reset();

    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    step(3);
    #2ns;
    rst_n = 1'b1;

    // Feedback on the ports in the first cycle after reset is counted
    fb_unused.valid = 1'b1;
    fb_unused.engine = YD_ENG_TEMPORAL;
    fb_late.valid = 1'b1;
    fb_late.engine = YD_ENG_TEMPORAL;
    step();
    idle_inputs();
    step();
    check(status.window_unused[3] == 8'd1 && status.window_late[3] == 8'd1,
          "feedback in the first cycle after reset was lost");

    test_cap_limits();
    test_boundaries();
    test_same_cycle();
    test_window_zero();
    test_random(100_000);

    $display("[tb_throttle] %0d cycles checked, %0d window ends, %0d lowered, %0d raised",
             checked_cycles, window_ends, cap_lowered, cap_raised);
    $display("[tb_throttle] %0d held at 1, %0d held at 9, %0d cycles with both ports on one engine",
             held_at_one, held_at_nine, both_ports_same_engine);
    check(
        window_ends > 1000 && cap_lowered > 50 && cap_raised > 50 && held_at_one > 5 &&
              held_at_nine > 5 && both_ports_same_engine > 100 && congestion_checks > 1000,
        "too little traffic reached the cases");
    if (errors != 0) begin
      $display("FAIL tb_throttle: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS tb_throttle");
    $finish;
  end

endmodule
