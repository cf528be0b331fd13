// Top-level parity tests of the sample and temporal tables

// Test arithmetic widens narrower fields, and some struct locals are read in part
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

// Send demands of a PC until its closes reach a count, checking that none comes early
task automatic par_expect_close_at(yd_pc_t pc, inout yd_line_t line, input int unsigned demands,
                                   input int unsigned closes, input string what);
  yd_pc_hash_t pc_hash;
  pc_hash = pc_fold(pc);
  par_demands(pc, line, demands);
  wait_cycles(20);
  if (par_snaps_of(pc_hash) != int'(closes) - 1) begin
    fail($sformatf("%s: %0d closes after %0d more demands, expected %0d", what,
                   par_snaps_of(pc_hash), demands, closes - 1));
  end
  par_demands(pc, line, 1);
  wait_cycles(20);
  if (par_snaps_of(pc_hash) != int'(closes)) begin
    fail($sformatf("%s: %0d closes after %0d more demands, expected %0d", what,
                   par_snaps_of(pc_hash), demands + 1, closes));
  end
endtask

// ---------------------------------------------------------------------------
// Sample counts (1)
// ---------------------------------------------------------------------------

// A confirmation behind a closed port writes the count word with the flip.
// In round 1 the issue report of the queued candidate reads it on its lane:
// the counts restart from that issue and the epoch restarts, so the next
// close comes 16 demands later. In round 2 the next demand reads it for its
// snapshot, counts as the first demand of a new epoch and takes no close.
task automatic test_par_sample_counts();
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t line;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned entry;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_SAMPLE_COUNTS);
  begin_test(150_000);
  set_epoch_len(16);
  reg_write(YD_REG_DEGREE, 32'd1);
  pc = pc_for_hash(10'h1c9, 0);
  pc_hash = pc_fold(pc);
  entry = 32'(pc_hash[YD_ALLOC_SET_W-1:0]) * YD_ALLOC_WAYS;
  line = 50'h74_0000;

  // Six demands train the stride, and their candidates issue
  par_demands(pc, line, 6);
  wait_issue_idle();
  if (par_issues_of(line_add(line, 1)) != 1) begin
    fail($sformatf("line %h after the sixth demand issued %0d times, expected once",
                   line_add(line, 1), par_issues_of(line_add(line, 1))));
  end

  // Round 1: the seventh demand's confirmation takes the flip behind a closed port
  use_tokens(0);
  wait_cycles(4);
  par_arm(YD_PAR_SAMPLE_COUNTS, armed);
  par_demands(pc, line, 1);
  par_model_took(YD_PAR_SAMPLE_COUNTS, 1, "confirmation of the seventh demand");
  par_wait_taken(YD_PAR_SAMPLE_COUNTS, armed, "confirmation of the seventh demand", taken);
  wait_cycles(10);
  if (par_report_log.size() != 0) fail("a count word was reported before its lane read");

  // The issue of the queued candidate reads the failing word on its lane
  mark = cycle;
  set_ready(100);
  par_wait_report(YD_PAR_SAMPLE_COUNTS, mark, "issue report of the queued candidate", report);
  par_expect_index(report, entry, "count word of a lane");
  wait_issue_idle();
  if (u_scoreboard.model.sample.par_lane_restarts != 1) begin
    fail($sformatf("the model restarted %0d count words on a lane, expected 1",
                   u_scoreboard.model.sample.par_lane_restarts));
  end
  par_match_model(YD_PAR_SAMPLE_COUNTS, "count word of a lane");
  wait_cycles(4);
  par_expect("count word of a lane", YD_PAR_TABLES'(1) << YD_PAR_SAMPLE_COUNTS,
             YD_PAR_SAMPLE_COUNTS, entry, 1);
  par_irq_and_clear(YD_PAR_SAMPLE_COUNTS, "count word of a lane");

  // The epoch restarted with the lane write: no close before 16 more demands
  par_expect_close_at(pc, line, 15, 1, "epoch after the lane restart");
  wait_issue_idle();

  // Round 2: a confirmation behind a closed port takes the flip again
  use_tokens(0);
  wait_cycles(4);
  par_arm(YD_PAR_SAMPLE_COUNTS, armed);
  par_demands(pc, line, 1);
  par_model_took(YD_PAR_SAMPLE_COUNTS, 2, "confirmation of the first demand of the epoch");
  par_wait_taken(YD_PAR_SAMPLE_COUNTS, armed, "confirmation of the first demand of the epoch",
                 taken);

  // The next demand reads the failing word for its snapshot
  mark = cycle;
  par_demands(pc, line, 1);
  par_wait_report(YD_PAR_SAMPLE_COUNTS, mark, "snapshot of the next demand", report);
  par_expect_index(report, entry, "count word of a snapshot");
  if (u_scoreboard.model.sample.par_snapshot_restarts != 1) begin
    fail($sformatf("the model restarted %0d epochs from a snapshot, expected 1",
                   u_scoreboard.model.sample.par_snapshot_restarts));
  end
  par_match_model(YD_PAR_SAMPLE_COUNTS, "count word of a snapshot");
  wait_cycles(4);
  par_expect("count word of a snapshot", YD_PAR_TABLES'(1) << YD_PAR_SAMPLE_COUNTS,
             YD_PAR_SAMPLE_COUNTS, entry, 1);
  par_irq_and_clear(YD_PAR_SAMPLE_COUNTS, "count word of a snapshot");
  set_ready(100);
  wait_issue_idle();

  // That demand counted as the first of a new epoch, and the next epoch is 16 long again
  par_expect_close_at(pc, line, 14, 2, "epoch after the snapshot restart");
  par_expect_close_at(pc, line, 15, 3, "epoch after recovery");
  wait_issue_idle();
  par_match_model(YD_PAR_SAMPLE_COUNTS, "sample counts after recovery");
  par_expect("sample counts after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Counts waiting for evaluation (3)
// ---------------------------------------------------------------------------

// Line of demand k of a PC whose strides never repeat, so no engine generates
function automatic yd_line_t par_scatter_line(yd_line_t base, int unsigned k);
  return line_add(base, 4096 * (k * k + 3 * k) + 17 * k);
endfunction

// Eight PCs close their epochs in eight cycles in a row, and the evaluator
// takes one snapshot every four cycles, so the queue stays occupied for about
// 30 cycles. The flip is armed meanwhile, and the close of a ninth PC writes
// its row. That snapshot waits behind the others, so its row is read, and it
// leaves the queue unoffered. Two demands of the PC between its close and
// the drop are undone by the restart of its epoch.
task automatic test_par_sample_queue();
  yd_pc_t pcs[8];
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t bases[8];
  yd_line_t base;
  longint armed;
  longint taken;
  longint mark;
  longint last_demand;
  par_event_t report;
  int unsigned slot;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_SAMPLE_QUEUE);
  begin_test(150_000);
  set_epoch_len(16);
  foreach (pcs[i]) begin
    pcs[i] = pc_for_hash(10'(10'h100 + 10'h040 * (i % 4) + 10'h010 * (i / 4) + i), 0);
    bases[i] = line_add(50'h10_0000_0000, 64'h1_0000_0000 * i);
  end
  pc = pc_for_hash(10'h0ac, 0);
  pc_hash = pc_fold(pc);
  base = 50'h30_0000_0000;
  for (int i = 0; i < 8; i++) begin
    for (int j = i + 1; j < 8; j++) begin
      if (pc_fold(pcs[i])[3:0] == pc_fold(pcs[j])[3:0]) fail("two burst PCs share an allocation set");
    end
    if (pc_fold(pcs[i])[3:0] == pc_hash[3:0]) fail("a burst PC shares the set of the flipped PC");
  end

  // Fifteen demands of every PC, far apart
  for (int k = 0; k < 15; k++) begin
    foreach (pcs[i]) send(pcs[i], par_scatter_line(bases[i], k), 3);
    send(pc, par_scatter_line(base, k), 3);
  end
  wait_sent(30);
  if (snap_log.size() != 0) fail("a PC closed an epoch before its 16th demand");

  // The burst: the 16th demands of the eight PCs in eight cycles
  foreach (pcs[i]) send(pcs[i], par_scatter_line(bases[i], 15), 0);
  wait_sent(0);

  // Arm while the queue waits on the evaluator, then close the ninth PC's epoch
  par_arm(YD_PAR_SAMPLE_QUEUE, armed);
  mark = cycle;
  send(pc, par_scatter_line(base, 15), 1);
  send(pc, par_scatter_line(base, 16), 1);
  send(pc, par_scatter_line(base, 17), 1);
  wait_sent(0);
  last_demand = par_record_cycle(par_scatter_line(base, 17));
  par_model_took(YD_PAR_SAMPLE_QUEUE, 1, "push of the ninth PC's close");
  par_wait_taken(YD_PAR_SAMPLE_QUEUE, armed, "push of the ninth PC's close", taken);

  // The snapshot reaches the head, fails and leaves without a verdict
  par_wait_report(YD_PAR_SAMPLE_QUEUE, taken, "head read of the flipped row", report);
  if (report.cycle <= last_demand + 2) begin
    fail($sformatf("the row failed in cycle %0d, before the PC's last demand reached the table in %0d",
                   report.cycle, last_demand + 2));
  end
  if (report.index >= YD_EVAL_QUEUE_DEPTH) begin
    fail($sformatf("report index %0d is not a queue slot", report.index));
  end
  if (u_scoreboard.model.parity.reports.size() != 1) begin
    fail($sformatf("the model made %0d reports, expected 1",
                   u_scoreboard.model.parity.reports.size()));
  end
  slot = u_scoreboard.model.parity.reports.size() != 0 ?
      u_scoreboard.model.parity.reports[0].index : 0;
  par_expect_index(report, slot, "queued counts");
  wait_cycles(40);
  if (snap_log.size() != 8) begin
    fail($sformatf("%0d snapshots handed over, expected the eight of the burst", snap_log.size()));
  end
  if (par_snaps_of(pc_hash) != 0) fail("the snapshot of the failing row was handed over");
  if (u_scoreboard.model.sample.par_heads_dropped != 1) fail("the model dropped no queued head");
  par_match_model(YD_PAR_SAMPLE_QUEUE, "queued counts");
  par_expect("queued counts", YD_PAR_TABLES'(1) << YD_PAR_SAMPLE_QUEUE, YD_PAR_SAMPLE_QUEUE, slot,
             1);
  par_irq_and_clear(YD_PAR_SAMPLE_QUEUE, "queued counts");

  // The epoch restarted at the drop, so demands 17 and 18 no longer count
  for (int k = 18; k < 33; k++) send(pc, par_scatter_line(base, k), 5);
  wait_sent(20);
  if (par_snaps_of(pc_hash) != 0) begin
    fail($sformatf("%0d closes by the 33rd demand, expected none after the restart",
                   par_snaps_of(pc_hash)));
  end
  send(pc, par_scatter_line(base, 33), 5);
  wait_sent(20);
  if (par_snaps_of(pc_hash) != 1) begin
    fail($sformatf("%0d closes at the 34th demand, expected one", par_snaps_of(pc_hash)));
  end

  // Recovery: the next epoch is 16 demands long and handed over
  for (int k = 34; k < 49; k++) send(pc, par_scatter_line(base, k), 5);
  wait_sent(20);
  if (par_snaps_of(pc_hash) != 1) fail("the next epoch closed early");
  send(pc, par_scatter_line(base, 49), 5);
  wait_sent(20);
  if (par_snaps_of(pc_hash) != 2) fail("the next epoch did not close at its 16th demand");
  par_match_model(YD_PAR_SAMPLE_QUEUE, "queued counts after recovery");
  par_expect("queued counts after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Temporal training words (11, 12)
// ---------------------------------------------------------------------------

// Compare the design's reports of a table with those of the temporal checker's model
function automatic void par_match_tp(yd_par_table_e table_id, string what);
  int unsigned model_indices[$];
  int unsigned seen_indices[$];
  foreach (u_temporal_checker.parity.reports[i]) begin
    if (u_temporal_checker.parity.reports[i].table_id == table_id) begin
      model_indices.push_back(u_temporal_checker.parity.reports[i].index);
    end
  end
  foreach (par_report_log[i]) begin
    if (par_report_log[i].table_id == table_id) seen_indices.push_back(par_report_log[i].index);
  end
  if (model_indices != seen_indices) begin
    fail($sformatf("%s: reports of %s at indices %p, the temporal model gives %p", what,
                   par_table_name(table_id), seen_indices, model_indices));
  end
endfunction

function automatic void par_tp_took(yd_par_table_e table_id, int unsigned expected, string what);
  if (u_temporal_checker.parity.taken[table_id] != expected) begin
    fail($sformatf("%s: the temporal model took %0d flips of %s, expected %0d", what,
                   u_temporal_checker.parity.taken[table_id], par_table_name(table_id), expected));
  end
endfunction

// The first trigger of a PC misses its training entry and writes both words,
// and the armed table's word takes the flip. The PC's second trigger finds
// the entry valid with a failing word, so it counts as a miss: it records no
// pair from the first trigger and rewrites both words. The third trigger
// hits again and records its pair, so a walk from the first line finds
// nothing and a walk from the second finds the chain after it.
task automatic par_tp_words(yd_par_table_e table_id, string what);
  yd_pc_t pc;
  yd_line_t lines[4];
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned entry;
  par_begin(YD_PAR_TABLES'(1) << table_id);
  tp_begin(100_000);
  u_md.set_fixed(4);
  tp_only();
  tp_forget_lines();
  tp_wait_until(reset_end_cycle() + 70);
  pc = pc_for_hash(10'h2d3, 6);
  entry = 32'(pc_fold(pc)[5:0]);
  foreach (lines[i]) lines[i] = tp_new_line();

  // The first trigger writes the flipped word
  par_arm(table_id, armed);
  send(pc, lines[0], 15);
  wait_sent(10);
  par_tp_took(table_id, 1, $sformatf("%s: first trigger of the PC", what));
  par_wait_taken(table_id, armed, $sformatf("%s: first trigger of the PC", what), taken);
  if (par_report_log.size() != 0) fail($sformatf("%s: reported before the entry was read", what));

  // The second trigger reads it and counts as a miss
  mark = cycle;
  send(pc, lines[1], 15);
  wait_sent(10);
  par_wait_report(table_id, mark, $sformatf("%s: second trigger of the PC", what), report);
  par_expect_index(report, entry, what);
  if (u_temporal_checker.model.par_misses != 1) begin
    fail($sformatf("%s: the temporal model took %0d triggers as failing misses, expected 1", what,
                   u_temporal_checker.model.par_misses));
  end
  par_match_tp(table_id, what);
  wait_cycles(4);
  par_expect(what, YD_PAR_TABLES'(1) << table_id, table_id, entry, 1);
  par_irq_and_clear(table_id, what);

  // Recovery: the next triggers hit and record their pairs
  send(pc, lines[2], 15);
  send(pc, lines[3], 15);
  tp_drain();

  // No pair was recorded from the first line, and the second walks on to the others
  mark = cycle;
  send(pc_for_hash(10'h0e4, 6), tp_key_twin(lines[0]), 0);
  wait_sent(100);
  expected.delete();
  tp_expect_cands(mark, expected, $sformatf("%s: walk of the first line's key", what));
  mark = cycle;
  send(pc_for_hash(10'h1a5, 6), tp_key_twin(lines[1]), 0);
  wait_sent(100);
  expected = '{lines[2], lines[3]};
  tp_expect_cands(mark, expected, $sformatf("%s: walk of the second line's key", what));
  par_match_tp(table_id, $sformatf("%s after recovery", what));
  par_expect($sformatf("%s after recovery", what), '0, 0, 0, 0);
  tp_end();
endtask

task automatic test_par_tp_prev();
  par_tp_words(YD_PAR_TEMPORAL_PREV, "prev word");
endtask

task automatic test_par_tp_walk();
  par_tp_words(YD_PAR_TEMPORAL_WALK, "walk word");
endtask

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_par_sample_counts", test_par_sample_counts)
`YD_TOP_TEST("top_par_sample_queue", test_par_sample_queue)
`YD_TOP_TEST("top_par_tp_prev", test_par_tp_prev)
`YD_TOP_TEST("top_par_tp_walk", test_par_tp_walk)
