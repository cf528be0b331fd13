// Top-level parity tests of the remaining tables

// Test arithmetic widens narrower fields, and some struct locals are read in part
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

function automatic longint unsigned par_event(string name);
  return u_scoreboard.events.exists(name) ? longint'(u_scoreboard.events[name]) : 0;
endfunction

// Expected report index, checked against the one the test worked out
function automatic void par_expect_index(par_event_t report, int unsigned expected, string what);
  if (report.index != expected) begin
    fail($sformatf("%s: report index %0d in cycle %0d, expected %0d", what, report.index,
                   report.cycle, expected));
  end
  note($sformatf("%s: %s reported index %0d in cycle %0d", what,
                 par_table_name(report.table_id), report.index, report.cycle));
endfunction

// Engine candidates whose trigger is a line, from a cycle on
function automatic int par_engine_cands(yd_engine_e engine, yd_line_t trigger,
                                        longint from_cycle = 0);
  int count;
  count = 0;
  foreach (engine_cand_log[engine][i]) begin
    if (engine_cand_log[engine][i].cycle >= from_cycle &&
        engine_cand_log[engine][i].cand.trigger == trigger) begin
      count++;
    end
  end
  return count;
endfunction

// ---------------------------------------------------------------------------
// Queue release locations (17)
// ---------------------------------------------------------------------------

// Read PARITY_INJECT and compare it with a value worked out by the test
task automatic par_inject_reads(logic [31:0] expected, string what);
  logic [31:0] data;
  par_read(YD_REG_PARITY_INJECT, data);
  if (data != expected) fail($sformatf("%s: PARITY_INJECT %h, expected %h", what, data, expected));
endtask

// The release copy is held in flops, so a flip armed for it is never taken
// and stays armed under queue traffic until it is cancelled. The inject
// register then serves another table.
task automatic test_par_queue_release();
  yd_line_t walk;
  longint armed;
  longint taken;
  par_event_t report;
  longint unsigned drops_before;
  longint unsigned issues_before;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_EVENT_COUNTERS);
  begin_test(200_000);
  reg_write(YD_REG_EPOCH, 32'd255);
  reg_write(YD_REG_DEGREE, 32'd1);
  par_pc = pc_for_hash(10'h0d3, 0);
  walk = 50'h62_0000;

  // Arm the release copy with every interrupt enable set
  par_arm(YD_PAR_QUEUE_RELEASE, armed);
  par_inject_reads(32'h8000_0000 | 32'(YD_PAR_QUEUE_RELEASE), "armed");

  // Pushes, issues under backpressure, and overflow drops behind a closed port
  drops_before = par_event("queue drop");
  issues_before = par_event("prefetch issued");
  for (int round = 0; round < 3; round++) begin
    set_ready(round == 1 ? 100 : 35);
    par_queue_walk(walk, 20);
    wait_issue_idle();
    use_tokens(0);
    par_queue_walk(walk, YD_QUEUE_DEPTH + 6);
    set_ready(50);
    wait_issue_idle();
    par_inject_reads(32'h8000_0000 | 32'(YD_PAR_QUEUE_RELEASE),
                     $sformatf("after traffic round %0d", round));
  end
  note($sformatf("release copy armed through %0d issues and %0d queue drops",
                 par_event("prefetch issued") - issues_before,
                 par_event("queue drop") - drops_before));
  if (par_event("queue drop") == drops_before) fail("the queue dropped no entry");
  if (par_event("prefetch issued") == issues_before) fail("the queue issued no entry");
  if (par_take_log.size() != 0) fail("a flip armed for the release copy was taken");
  if (par_report_log.size() != 0) fail("a parity error was reported with the release copy armed");
  par_expect("release copy armed", '0, 0, 0, 0);
  if (err_irq !== 1'b0) fail($sformatf("err_irq_o %b with no status bit set", err_irq));

  // Cancel: ARMED clears and TABLE stays
  reg_write(YD_REG_PARITY_INJECT, 32'(YD_PAR_QUEUE_RELEASE));
  par_inject_reads(32'(YD_PAR_QUEUE_RELEASE), "cancelled");
  wait_cycles(50);
  par_inject_reads(32'(YD_PAR_QUEUE_RELEASE), "cancelled, 50 cycles on");

  // Recovery: a flip of the event counters is taken and reported
  par_arm(YD_PAR_EVENT_COUNTERS, armed);
  par_wait_taken(YD_PAR_EVENT_COUNTERS, armed, "counter flip after the cancel", taken);
  par_wait_report(YD_PAR_EVENT_COUNTERS, taken, "counter flip after the cancel", report);
  par_inject_reads(32'(YD_PAR_EVENT_COUNTERS), "counter flip taken");
  wait_cycles(2);
  par_expect("counter flip after the cancel", YD_PAR_TABLES'(1) << YD_PAR_EVENT_COUNTERS,
             YD_PAR_EVENT_COUNTERS, report.index, 1);
  par_irq_and_clear(YD_PAR_EVENT_COUNTERS, "counter flip after the cancel");
  set_ready(100);
  wait_issue_idle();
endtask

// ---------------------------------------------------------------------------
// Stream tracker words (8)
// ---------------------------------------------------------------------------

// A training write of a generating tracker takes the flip. The next demand
// of the region finds the word failing, allocates the same tracker again and
// generates nothing, and the tracker trains again from there.
task automatic test_par_stream_words();
  yd_pc_t pc;
  yd_line_t base;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_STREAM_WORDS);
  begin_test(100_000);
  set_engines(4'b0001);
  reg_write(YD_REG_EPOCH, 32'd255);
  pc = pc_for_hash(10'h2c5, 0);
  base = 50'h5a_1000;

  // Train tracker 0 on lines 10 to 13, five cycles apart so no word is forwarded
  for (int p = 10; p <= 13; p++) send(pc, line_add(base, p), 5);
  wait_sent(20);
  if (par_engine_cands(YD_ENG_STREAM, line_add(base, 13)) != 1) begin
    fail("the trained tracker did not generate one line from line 13");
  end

  // The move to line 14 writes the flipped word
  par_arm(YD_PAR_STREAM_WORDS, armed);
  send(pc, line_add(base, 14), 5);
  wait_sent(20);
  par_model_took(YD_PAR_STREAM_WORDS, 1, "training write of line 14");
  par_wait_taken(YD_PAR_STREAM_WORDS, armed, "training write of line 14", taken);
  if (par_engine_cands(YD_ENG_STREAM, line_add(base, 14)) != 1) begin
    fail("the flipped training of line 14 did not generate its one line");
  end

  // Line 15 reads the failing word: no candidate, and tracker 0 is rewritten
  mark = cycle;
  send(pc, line_add(base, 15), 5);
  wait_sent(20);
  par_wait_report(YD_PAR_STREAM_WORDS, mark, "demand of line 15", report);
  par_expect_index(report, 0, "stream words");
  if (par_engine_cands(YD_ENG_STREAM, line_add(base, 15)) != 0) begin
    fail("a candidate came from the failing tracker word");
  end
  if (u_scoreboard.model.stream.par_rewrites != 1) fail("the model rewrote no failing tracker");
  par_match_model(YD_PAR_STREAM_WORDS, "stream words");
  wait_cycles(4);
  par_expect("stream words", YD_PAR_TABLES'(1) << YD_PAR_STREAM_WORDS, YD_PAR_STREAM_WORDS, 0, 1);
  par_irq_and_clear(YD_PAR_STREAM_WORDS, "stream words");

  // Recovery: one move gives run 1, the next trains and pushes lines 18 to 20
  mark = cycle;
  send(pc, line_add(base, 16), 5);
  send(pc, line_add(base, 17), 5);
  wait_sent(20);
  if (par_engine_cands(YD_ENG_STREAM, line_add(base, 16), mark) != 0 ||
      par_engine_cands(YD_ENG_STREAM, line_add(base, 17), mark) != 3) begin
    fail($sformatf("after the rewrite lines 16 and 17 gave %0d and %0d candidates, expected 0 and 3",
                   par_engine_cands(YD_ENG_STREAM, line_add(base, 16), mark),
                   par_engine_cands(YD_ENG_STREAM, line_add(base, 17), mark)));
  end
  par_match_model(YD_PAR_STREAM_WORDS, "stream words after recovery");
  par_expect("stream words after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Sandbox ways and trees of queued lines under backpressure (4, 5)
// ---------------------------------------------------------------------------

// Two records of the stride PC back to back, so the demand of the target is
// compared on the confirmation port before the target's insert
task automatic par_quick_shot(yd_line_t target);
  send(par_pc, line_add(target, -1), 9);
  send(par_pc, target, 0);
  wait_sent(30);
endtask

// A set whose four lines wait in the queue takes a tree flip: a fifth line
// finds every way pinned and is dropped, leaving the tree failing. A queued
// line of a second set takes a way flip, and a line of that set is dropped
// as a hit. No demand reads the second set. Once the port drains under
// random backpressure, the next insert of each set reads the failing word.
task automatic test_par_sandbox_backpressure();
  yd_line_t tree_line[7];
  yd_line_t way_line[4];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned tree_index;
  int unsigned way_index;
  longint unsigned dup_before;
  longint unsigned pinned_before;
  longint unsigned dup_counter;
  longint unsigned pinned_counter;
  logic [31:0] data;
  par_begin((YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_WAYS) | (YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_PLRU));
  begin_test(200_000);
  par_stride_setup(50'h40_0000);
  foreach (tree_line[i]) tree_line[i] = line_add(50'h41_0010, 64 * i);
  foreach (way_line[i]) way_line[i] = line_add(50'h45_0028, 64 * i);
  tree_index = par_sb_index(tree_line[0]);
  way_index = par_sb_index(way_line[0]);
  dup_before = par_event("filter FILTER_DUP");
  pinned_before = par_event("filter FILTER_PINNED");
  reg_write(YD_REG_COUNTER_CTRL, 32'd1);

  // Four lines of the tree's set queue behind the closed port; the fourth writes the flipped tree
  use_tokens(0);
  wait_cycles(4);
  for (int i = 0; i < 3; i++) par_shot(tree_line[i]);
  par_arm(YD_PAR_SANDBOX_PLRU, armed);
  par_shot(tree_line[3]);
  par_model_took(YD_PAR_SANDBOX_PLRU, 1, "fourth insert into the set");
  par_wait_taken(YD_PAR_SANDBOX_PLRU, armed, "fourth insert into the set", taken);

  // A fifth line finds every way pinned and is dropped without a report
  par_shot(tree_line[4]);
  if (u_scoreboard.model.sandbox.tree_pinned_drops != 1) begin
    fail("the model did not drop the fifth line at the failing tree of a pinned set");
  end

  // A queued line of the second set takes the way flip
  par_arm(YD_PAR_SANDBOX_WAYS, armed);
  par_quick_shot(way_line[0]);
  par_model_took(YD_PAR_SANDBOX_WAYS, 1, "insert of the queued line");
  par_wait_taken(YD_PAR_SANDBOX_WAYS, armed, "insert of the queued line", taken);

  // Another line of that set, made by a demand outside it, is dropped as a hit
  par_shot(line_add(way_line[1], -1));
  wait_cycles(20);
  if (par_report_log.size() != 0) fail("a failing word of a pinned set was reported");

  // Drain under random backpressure
  set_ready(30);
  wait_issue_idle();
  wait_cycles(40);
  wait_issue_idle();
  for (int i = 0; i < 4; i++) begin
    if (par_issues_of(tree_line[i]) != 1) begin
      fail($sformatf("queued line %0d of the tree's set issued %0d times, expected once", i,
                     par_issues_of(tree_line[i])));
    end
  end
  if (par_issues_of(tree_line[4]) != 0) fail("the line dropped at the pinned set was issued");
  if (par_issues_of(way_line[0]) != 1) begin
    fail($sformatf("the line of the failing way issued %0d times, expected once",
                   par_issues_of(way_line[0])));
  end
  if (par_issues_of(way_line[1]) != 0) fail("the line dropped as a hit was issued");
  if (par_report_log.size() != 0) fail("a failing word was reported before its set was read");

  // The next insert of the tree's set reads the failing tree and takes the first unpinned way
  mark = cycle;
  par_shot(tree_line[5]);
  par_wait_report(YD_PAR_SANDBOX_PLRU, mark, "insert into the drained set", report);
  par_expect_index(report, tree_index, "replacement tree");
  if (u_scoreboard.model.sandbox.tree_rule_way != 0) begin
    fail($sformatf("the model gave way %0d to the failing tree, expected the first unpinned way 0",
                   u_scoreboard.model.sandbox.tree_rule_way));
  end

  // A line of the second set meets the unpinned failing way and is dropped as a hit
  mark = cycle;
  par_shot(line_add(way_line[2], -1));
  par_wait_report(YD_PAR_SANDBOX_WAYS, mark, "line of the set with the failing way", report);
  par_expect_index(report, way_index, "sandbox ways");
  wait_issue_idle();
  if (par_issues_of(tree_line[5]) != 1) fail("the line inserted at the failing tree did not issue");
  if (par_issues_of(way_line[2]) != 0) fail("the line dropped at the failing way was issued");
  par_match_model(YD_PAR_SANDBOX_PLRU, "replacement tree");
  par_match_model(YD_PAR_SANDBOX_WAYS, "sandbox ways");

  // Filter counters follow the model
  read_event_counter(YD_CNT_FILTER_DUP, dup_counter);
  read_event_counter(YD_CNT_FILTER_PINNED, pinned_counter);
  if (dup_counter != par_event("filter FILTER_DUP") - dup_before ||
      pinned_counter != par_event("filter FILTER_PINNED") - pinned_before) begin
    fail($sformatf("FILTER_DUP %0d and FILTER_PINNED %0d, the model counts %0d and %0d",
                   dup_counter, pinned_counter, par_event("filter FILTER_DUP") - dup_before,
                   par_event("filter FILTER_PINNED") - pinned_before));
  end
  if (pinned_counter < 2 || dup_counter < 2) begin
    fail($sformatf("FILTER_PINNED %0d and FILTER_DUP %0d, expected at least two of each",
                   pinned_counter, dup_counter));
  end

  // Status, first error, count and interrupt of the two tables
  wait_cycles(4);
  par_expect("ways and tree", (YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_WAYS) |
             (YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_PLRU), YD_PAR_SANDBOX_PLRU, tree_index, 2);
  if (err_irq !== 1'b1) fail($sformatf("err_irq_o %b with two enabled status bits", err_irq));
  reg_write(YD_REG_PARITY_IRQ_EN, 32'(YD_RST_PARITY_IRQ_EN) & ~(32'd1 << YD_PAR_SANDBOX_PLRU));
  wait_cycles(2);
  if (err_irq !== 1'b1) fail("err_irq_o fell with the ways' enable still set");
  reg_write(YD_REG_PARITY_IRQ_EN, 32'(YD_RST_PARITY_IRQ_EN) &
            ~((32'd1 << YD_PAR_SANDBOX_PLRU) | (32'd1 << YD_PAR_SANDBOX_WAYS)));
  wait_cycles(2);
  if (err_irq !== 1'b0) fail("err_irq_o high with both enables clear");
  reg_write(YD_REG_PARITY_IRQ_EN, 32'(YD_RST_PARITY_IRQ_EN));
  reg_write(YD_REG_PARITY_STATUS, 32'd1 << YD_PAR_SANDBOX_WAYS);
  wait_cycles(2);
  par_expect("ways cleared", YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_PLRU, YD_PAR_SANDBOX_PLRU,
             tree_index, 2);
  par_irq_and_clear(YD_PAR_SANDBOX_PLRU, "replacement tree");

  // Recovery: both sets take and issue new lines
  mark = cycle;
  par_shot(tree_line[6]);
  par_shot(line_add(way_line[3], -1));
  wait_issue_idle();
  if (par_issues_of(tree_line[6], mark) != 1 || par_issues_of(way_line[3], mark) != 1) begin
    fail("a set with a failing word did not take a new line after its rewrite");
  end
  par_match_model(YD_PAR_SANDBOX_PLRU, "replacement tree after recovery");
  par_match_model(YD_PAR_SANDBOX_WAYS, "sandbox ways after recovery");
  par_expect("ways and tree after recovery", '0, 0, 0, 0);
  par_read(YD_REG_PARITY_INJECT, data);
endtask

// ---------------------------------------------------------------------------
// Queue payload read for issue while the queue drops entries (16)
// ---------------------------------------------------------------------------

// The failing payload ages to the head of a full queue through overflow
// drops, one take then loads it, and it is dropped, counted and reported
// while the pushes behind it go on dropping the oldest entries
task automatic test_par_queue_drops();
  yd_line_t walk;
  yd_line_t bad_line;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  longint unsigned drops_base;
  longint unsigned parity_drops_base;
  longint unsigned drops_before_report;
  longint unsigned drops_after_report;
  longint unsigned drop_counter;
  int pushes;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_QUEUE_PAYLOAD);
  begin_test(200_000);
  reg_write(YD_REG_EPOCH, 32'd255);
  reg_write(YD_REG_DEGREE, 32'd1);
  par_pc = pc_for_hash(10'h0d3, 0);
  walk = 50'h64_0000;
  reg_write(YD_REG_COUNTER_CTRL, 32'd1);
  drops_base = par_event("queue drop");
  parity_drops_base = par_event("queue drop for a failing payload");

  // Fill the queue behind the closed port, then push the flipped payload
  use_tokens(0);
  par_queue_walk(walk, YD_QUEUE_DEPTH + 8);
  par_arm(YD_PAR_QUEUE_PAYLOAD, armed);
  par_queue_walk(walk, 2);
  par_model_took(YD_PAR_QUEUE_PAYLOAD, 1, "push into the full queue");
  par_wait_taken(YD_PAR_QUEUE_PAYLOAD, armed, "push into the full queue", taken);

  // The model marks the pushed entry that took the flip
  bad_line = '0;
  foreach (u_scoreboard.model.queue.bad[i]) begin
    if (u_scoreboard.model.queue.bad[i]) bad_line = u_scoreboard.model.queue.entries[i].line;
  end
  if (bad_line == '0) fail("no queued entry holds the flipped payload in the model");

  // Age it to the head through overflow drops
  pushes = 0;
  while (u_scoreboard.model.queue.entries.size() != 0 &&
         u_scoreboard.model.queue.entries[0].line != bad_line) begin
    par_queue_walk(walk, 1);
    pushes++;
    if (pushes > YD_QUEUE_DEPTH + 8) fail("the flipped payload never reached the head of the queue");
  end
  note($sformatf("flipped payload of line %h at the head after %0d pushes", bad_line, pushes));
  if (par_report_log.size() != 0) fail("a payload was reported before it was read");
  drops_before_report = par_event("queue drop");

  // One take loads it, and the pushes behind it go on dropping the oldest entries
  mark = cycle;
  use_tokens(1);
  par_queue_walk(walk, 12);
  par_wait_report(YD_PAR_QUEUE_PAYLOAD, mark, "load of the failing payload", report);
  drops_after_report = par_event("queue drop") - drops_before_report;
  if (par_event("queue drop for a failing payload") != parity_drops_base + 1) begin
    fail("the model saw no drop of the failing payload");
  end
  if (drops_after_report < 4) begin
    fail($sformatf("only %0d overflow drops after the failing load, expected at least 4",
                   drops_after_report));
  end
  note($sformatf("%0d overflow drops while the payload aged, %0d after its load",
                 drops_before_report - drops_base, drops_after_report));
  par_match_model(YD_PAR_QUEUE_PAYLOAD, "queue payload among drops");
  wait_cycles(4);
  par_expect("queue payload among drops", YD_PAR_TABLES'(1) << YD_PAR_QUEUE_PAYLOAD,
             YD_PAR_QUEUE_PAYLOAD, u_scoreboard.model.parity.reports[0].index, 1);

  // QUEUE_DROP counts the overflow drops and the failing payload
  read_event_counter(YD_CNT_QUEUE_DROP, drop_counter);
  if (drop_counter != (par_event("queue drop") - drops_base) +
      (par_event("queue drop for a failing payload") - parity_drops_base)) begin
    fail($sformatf("QUEUE_DROP %0d, the model counts %0d overflow drops and %0d failing payloads",
                   drop_counter, par_event("queue drop") - drops_base,
                   par_event("queue drop for a failing payload") - parity_drops_base));
  end
  par_irq_and_clear(YD_PAR_QUEUE_PAYLOAD, "queue payload among drops");

  // Drain: the failing line was never issued, and its way is free for a new candidate
  set_ready(100);
  wait_issue_idle();
  if (par_issues_of(bad_line) != 0) fail($sformatf("failing payload of line %h was issued", bad_line));
  mark = cycle;
  par_flush_history();
  send(par_pc, line_add(bad_line, -8), 5);
  send(par_pc, line_add(bad_line, -4), 5);
  wait_sent(30);
  wait_issue_idle();
  if (par_issues_of(bad_line, mark) != 1) begin
    fail($sformatf("line %h of the failing payload was not taken again", bad_line));
  end
  par_match_model(YD_PAR_QUEUE_PAYLOAD, "queue payload after recovery");
  par_expect("queue payload after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Demand and dead counters (2)
// ---------------------------------------------------------------------------

// Closes of one PC hash handed to the evaluator
function automatic int par_snaps_of(yd_pc_hash_t pc_hash);
  int count;
  count = 0;
  foreach (snap_log[i]) if (snap_log[i].snap.pc_hash == pc_hash) count++;
  return count;
endfunction

// Send demands of a stride PC, far apart
task automatic par_demands(yd_pc_t pc, inout yd_line_t line, input int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    line = line_add(line, 1);
    send(pc, line, 6);
  end
  wait_sent(20);
endtask

// The sixth demand of a PC writes its state word with the flip. The seventh
// reads both counters as zero and counts as the first of a new epoch, so the
// epoch of 16 closes at the 22nd demand instead of the 16th.
task automatic test_par_demand_state();
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t line;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned entry;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_DEMAND_STATE);
  begin_test(100_000);
  set_epoch_len(16);
  pc = pc_for_hash(10'h1b6, 0);
  pc_hash = pc_fold(pc);
  entry = 32'(pc_hash[YD_ALLOC_SET_W-1:0]) * YD_ALLOC_WAYS;
  line = 50'h72_0000;

  // Five demands, then the sixth writes the flipped word
  par_demands(pc, line, 5);
  par_arm(YD_PAR_DEMAND_STATE, armed);
  par_demands(pc, line, 1);
  par_model_took(YD_PAR_DEMAND_STATE, 1, "demand write of the sixth demand");
  par_wait_taken(YD_PAR_DEMAND_STATE, armed, "demand write of the sixth demand", taken);

  // The seventh reads it
  mark = cycle;
  par_demands(pc, line, 1);
  par_wait_report(YD_PAR_DEMAND_STATE, mark, "seventh demand", report);
  par_expect_index(report, entry, "demand state");
  par_match_model(YD_PAR_DEMAND_STATE, "demand state");
  wait_cycles(4);
  par_expect("demand state", YD_PAR_TABLES'(1) << YD_PAR_DEMAND_STATE, YD_PAR_DEMAND_STATE, entry,
             1);
  par_irq_and_clear(YD_PAR_DEMAND_STATE, "demand state");

  // The epoch restarted at the seventh demand
  par_demands(pc, line, 14);
  wait_cycles(20);
  if (par_snaps_of(pc_hash) != 0) begin
    fail($sformatf("%0d closes by the 21st demand, expected none after the restart",
                   par_snaps_of(pc_hash)));
  end
  par_demands(pc, line, 1);
  wait_cycles(20);
  if (par_snaps_of(pc_hash) != 1) begin
    fail($sformatf("%0d closes at the 22nd demand, expected one", par_snaps_of(pc_hash)));
  end

  // Recovery: the next epoch is 16 demands long again
  par_demands(pc, line, 15);
  wait_cycles(20);
  if (par_snaps_of(pc_hash) != 1) fail("the next epoch closed early");
  par_demands(pc, line, 1);
  wait_cycles(20);
  if (par_snaps_of(pc_hash) != 2) fail("the next epoch did not close at its 16th demand");
  par_match_model(YD_PAR_DEMAND_STATE, "demand state after recovery");
  par_expect("demand state after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Spatial training words (6)
// ---------------------------------------------------------------------------

// The allocation of a region takes the flip, and its next hit reads the
// failing word and allocates the entry again in place. A second flip is
// taken by the allocation of another region, whose eviction then sends no
// pattern update.
task automatic test_par_spatial_words();
  yd_pc_t pc;
  yd_line_t region;
  yd_line_t victim_region;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned footprint[$];
  int unsigned victim_entry;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_SPATIAL_WORDS);
  begin_test(100_000);
  set_engines(4'b0100);
  reg_write(YD_REG_EPOCH, 32'd255);
  pc = pc_for_hash(10'h0e9, 2);
  region = 50'h88_0000;

  // Entry 0 is allocated with the flip, and a hit of the region reads it
  par_arm(YD_PAR_SPATIAL_WORDS, armed);
  send(pc, line_add(region, 4), 6);
  wait_sent(20);
  par_model_took(YD_PAR_SPATIAL_WORDS, 1, "allocation of the first region");
  par_wait_taken(YD_PAR_SPATIAL_WORDS, armed, "allocation of the first region", taken);
  mark = cycle;
  send(pc, line_add(region, 6), 6);
  wait_sent(20);
  par_wait_report(YD_PAR_SPATIAL_WORDS, mark, "hit of the first region", report);
  par_expect_index(report, 0, "spatial word of a hit");
  if (u_scoreboard.model.spatial.par_hits != 1) fail("the model allocated no failing hit again");
  par_match_model(YD_PAR_SPATIAL_WORDS, "spatial word of a hit");
  wait_cycles(4);
  par_expect("spatial word of a hit", YD_PAR_TABLES'(1) << YD_PAR_SPATIAL_WORDS,
             YD_PAR_SPATIAL_WORDS, 0, 1);
  par_irq_and_clear(YD_PAR_SPATIAL_WORDS, "spatial word of a hit");

  // More hits of the rewritten entry are used again
  send(pc, line_add(region, 9), 6);
  send(pc, line_add(region, 12), 6);
  wait_sent(20);

  // The second region's allocation takes the next flip, and 32 more regions evict it
  victim_region = line_add(region, 32 * 7);
  par_arm(YD_PAR_SPATIAL_WORDS, armed);
  send(pc, line_add(victim_region, 4), 6);
  wait_sent(20);
  par_model_took(YD_PAR_SPATIAL_WORDS, 2, "allocation of the second region");
  par_wait_taken(YD_PAR_SPATIAL_WORDS, armed, "allocation of the second region", taken);
  victim_entry = 1;
  footprint = '{4, 6};
  mark = cycle;
  for (int r = 0; r < 32; r++) open_region(pc, line_add(region, 32 * (20 + 3 * r)), 4, footprint, 6);
  wait_sent(40);
  par_wait_report(YD_PAR_SPATIAL_WORDS, mark, "eviction of the second region", report);
  par_expect_index(report, victim_entry, "spatial word of a victim");
  if (u_scoreboard.model.spatial.par_victims != 1) begin
    fail("the model sent a pattern update for the failing victim");
  end
  par_match_model(YD_PAR_SPATIAL_WORDS, "spatial word of a victim");
  wait_cycles(4);
  par_expect("spatial word of a victim", YD_PAR_TABLES'(1) << YD_PAR_SPATIAL_WORDS,
             YD_PAR_SPATIAL_WORDS, victim_entry, 1);
  par_irq_and_clear(YD_PAR_SPATIAL_WORDS, "spatial word of a victim");

  // Recovery: the regions train and evict with no further report
  for (int r = 0; r < 8; r++) open_region(pc, line_add(region, 32 * (200 + 3 * r)), 4, footprint, 6);
  wait_sent(40);
  par_match_model(YD_PAR_SPATIAL_WORDS, "spatial words after recovery");
  par_expect("spatial words after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Spatial pattern history rows (7)
// ---------------------------------------------------------------------------

// Row address of a PC hash and trigger offset, P[8:2] of the pattern index
function automatic int unsigned par_pattern_address(yd_pc_hash_t pc_hash, int unsigned offset);
  logic [8:0] index;
  index = pc_hash[8:0] ^ {pc_hash[9], 3'b000, 5'(offset)};
  return 32'(index[8:2]);
endfunction

// Regions of one PC at trigger offset 4 train a row over two evictions. The
// third eviction writes it with the flip. The next allocation's prediction
// reads it as zero and makes no job, and the eviction behind it reads it as
// zero, reports it and writes it from zero counters.
task automatic test_par_spatial_pattern();
  yd_pc_t pc;
  int unsigned footprint[$];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned address;
  yd_line_t trigger_line;
  int unsigned degree;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_SPATIAL_PATTERN);
  begin_test(150_000);
  set_engines(4'b0100);
  reg_write(YD_REG_EPOCH, 32'd255);
  pc = pc_for_hash(10'h155, 2);
  footprint = '{4, 6, 9, 12, 20};
  address = par_pattern_address(pc_fold(pc), 4);

  // Two evictions train the row
  for (int r = 0; r < 34; r++) open_region(pc, line_add(50'h80_0000, 32 * (3 * r)), 4, footprint, 3);
  wait_sent(40);

  // The third eviction's update write takes the flip
  par_arm(YD_PAR_SPATIAL_PATTERN, armed);
  open_region(pc, line_add(50'h80_0000, 32 * (3 * 34)), 4, footprint, 3);
  wait_sent(40);
  par_model_took(YD_PAR_SPATIAL_PATTERN, 1, "third update of the row");
  par_wait_taken(YD_PAR_SPATIAL_PATTERN, armed, "third update of the row", taken);
  if (par_report_log.size() != 0) fail("a pattern row was reported before its failing read");

  // The next allocation predicts nothing from the failing row, and its eviction reports it
  mark = cycle;
  trigger_line = line_add(50'h80_0000, 32 * (3 * 35) + 4);
  open_region(pc, line_add(50'h80_0000, 32 * (3 * 35)), 4, footprint, 3);
  wait_sent(40);
  par_wait_report(YD_PAR_SPATIAL_PATTERN, mark, "update read of the failing row", report);
  par_expect_index(report, address, "pattern row");
  if (par_engine_cands(YD_ENG_SPATIAL, trigger_line) != 0) begin
    fail($sformatf("%0d candidates from the prediction of the failing row",
                   par_engine_cands(YD_ENG_SPATIAL, trigger_line)));
  end
  if (u_scoreboard.model.spatial.par_zero_predictions == 0 ||
      u_scoreboard.model.spatial.par_zero_updates != 1) begin
    fail($sformatf("the model read the failing row as zero in %0d predictions and %0d updates",
                   u_scoreboard.model.spatial.par_zero_predictions,
                   u_scoreboard.model.spatial.par_zero_updates));
  end
  par_match_model(YD_PAR_SPATIAL_PATTERN, "pattern row");
  wait_cycles(4);
  par_expect("pattern row", YD_PAR_TABLES'(1) << YD_PAR_SPATIAL_PATTERN, YD_PAR_SPATIAL_PATTERN,
             address, 1);
  par_irq_and_clear(YD_PAR_SPATIAL_PATTERN, "pattern row");

  // Recovery: rewritten from zero, the row predicts again after one more update
  open_region(pc, line_add(50'h80_0000, 32 * (3 * 36)), 4, footprint, 3);
  wait_sent(40);
  trigger_line = line_add(50'h80_0000, 32 * (3 * 37) + 4);
  open_region(pc, line_add(50'h80_0000, 32 * (3 * 37)), 4, footprint, 3);
  wait_sent(40);
  degree = spatial_degree_of(trigger_line);
  if (par_engine_cands(YD_ENG_SPATIAL, trigger_line) != int'(degree < 4 ? degree : 4)) begin
    fail($sformatf("the rewritten row gave %0d candidates at degree %0d, expected %0d",
                   par_engine_cands(YD_ENG_SPATIAL, trigger_line), degree,
                   degree < 4 ? degree : 4));
  end
  par_match_model(YD_PAR_SPATIAL_PATTERN, "pattern row after recovery");
  par_expect("pattern row after recovery", '0, 0, 0, 0);
endtask

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_par_queue_release", test_par_queue_release)
`YD_TOP_TEST("top_par_stream_words", test_par_stream_words)
`YD_TOP_TEST("top_par_sandbox_backpressure", test_par_sandbox_backpressure)
`YD_TOP_TEST("top_par_queue_drops", test_par_queue_drops)
`YD_TOP_TEST("top_par_demand_state", test_par_demand_state)
`YD_TOP_TEST("top_par_spatial_words", test_par_spatial_words)
`YD_TOP_TEST("top_par_spatial_pattern", test_par_spatial_pattern)
