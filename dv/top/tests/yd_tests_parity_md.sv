// Top-level parity tests of the metadata cache

// Test arithmetic widens narrower fields, and some struct locals are read in part
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

function automatic int unsigned par_md_index(yd_line_t line);
  return int'(yd_model_pkg::md_fold(line)[11:0]);
endfunction

function automatic int unsigned par_md_cache_line(yd_line_t line);
  return par_md_index(line) % 64;
endfunction

function automatic int unsigned par_md_row(yd_line_t line);
  return par_md_index(line) / 64;
endfunction

// A line with an index of its own, on a given cache line or one of its own, outside a map row
function automatic yd_line_t par_md_line(int cache_line, int unsigned avoid_row);
  yd_line_t line;
  do line = tp_new_line(cache_line); while (par_md_row(line) == avoid_row);
  return line;
endfunction

// Pair word of a trigger and its successor, as the metadata format gives it
function automatic logic [63:0] par_md_pair(yd_line_t trigger, yd_line_t successor);
  return yd_model_pkg::md_slot_word(yd_model_pkg::md_tag(trigger), successor);
endfunction

// Last write of an index to the L2 from a cycle on, with its slot for a trigger
function automatic bit par_md_written(yd_line_t trigger, longint from, output logic [63:0] word);
  int unsigned slot;
  bit found;
  slot = int'(yd_model_pkg::md_fold(trigger)[14:12]);
  found = 1'b0;
  word = '0;
  foreach (u_md.accesses[i]) begin
    if (u_md.accesses[i].cycle >= from && u_md.accesses[i].req.write &&
        int'(u_md.accesses[i].req.index) == par_md_index(trigger)) begin
      found = 1'b1;
      word = u_md.accesses[i].req.wdata[slot*64+:64];
    end
  end
  return found;
endfunction

// No write to the L2 from a cycle on may carry a pair word
function automatic void par_md_never_written(yd_line_t trigger, logic [63:0] word, longint from,
                                             string what);
  int unsigned slot;
  slot = int'(yd_model_pkg::md_fold(trigger)[14:12]);
  foreach (u_md.accesses[i]) begin
    if (u_md.accesses[i].cycle >= from && u_md.accesses[i].req.write &&
        int'(u_md.accesses[i].req.index) == par_md_index(trigger) &&
        u_md.accesses[i].req.wdata[slot*64+:64] == word) begin
      fail($sformatf("%s: the write of index %0d in cycle %0d carries the pair %h", what,
                     par_md_index(trigger), u_md.accesses[i].cycle, word));
    end
  end
endfunction

function automatic int unsigned par_md_reads_of(int unsigned index, longint from);
  int unsigned count;
  count = 0;
  foreach (u_md.accesses[i]) begin
    if (u_md.accesses[i].cycle >= from && !u_md.accesses[i].req.write &&
        int'(u_md.accesses[i].req.index) == index) begin
      count++;
    end
  end
  return count;
endfunction

// Start a metadata cache test with the temporal engine alone, after the sweep
task automatic par_md_begin(yd_par_table_e table_id);
  par_begin(YD_PAR_TABLES'(1) << table_id);
  tp_begin(150_000);
  u_md.set_fixed(4);
  tp_only();
  tp_forget_lines();
  tp_wait_until(reset_end_cycle() + 70);
endtask

// Record (A, B) into A's cache line without a read, then let the evictor's
// pair (E, F) take that line, so A goes to the L2 holding B
task automatic par_md_write_back(yd_pc_t learner, yd_pc_t evictor, yd_line_t a, yd_line_t b,
                                 yd_line_t e, yd_line_t f, string what);
  longint mark;
  logic [63:0] word;
  send(learner, a, 15);
  send(learner, b, 15);
  tp_drain();
  mark = cycle;
  send(evictor, e, 15);
  send(evictor, f, 15);
  tp_drain();
  if (!par_md_written(a, mark, word)) begin
    fail($sformatf("%s: index %0d was not written back when the evictor took its line", what,
                   par_md_index(a)));
  end else if (word != par_md_pair(a, b)) begin
    fail($sformatf("%s: index %0d written back with %h, expected the pair %h", what,
                   par_md_index(a), word, par_md_pair(a, b)));
  end
endtask

// Bring A back into its line with a read, so the line is valid and clean
task automatic par_md_read_back(yd_pc_t recorder, yd_line_t a, yd_line_t b, string what);
  longint mark;
  yd_line_t expected[$];
  mark = cycle;
  send(recorder, tp_key_twin(a, 0), 15);
  tp_drain();
  if (par_md_reads_of(par_md_index(a), mark) != 1) begin
    fail($sformatf("%s: %0d reads of index %0d by the walk of A, expected 1", what,
                   par_md_reads_of(par_md_index(a), mark), par_md_index(a)));
  end
  expected = '{b};
  tp_expect_cands(mark, expected, $sformatf("%s: walk that reads A back", what));
endtask

// ---------------------------------------------------------------------------
// Written-line map (15)
// ---------------------------------------------------------------------------

// The pair (A, B) allocates A's cache line without a read, and the set of
// A's map bit takes the flip. After A is written back, a walk of A's key
// reads the failing row as zero, so A counts as never written and the walk
// ends without a read. A new pair of A recovers the row.
task automatic test_par_md_map();
  yd_pc_t learner;
  yd_pc_t evictor;
  yd_pc_t reader;
  yd_pc_t relearner;
  yd_pc_t checker_pc;
  yd_line_t a;
  yd_line_t b;
  yd_line_t e;
  yd_line_t f;
  yd_line_t g;
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned row;
  string what;
  what = "map row";
  par_md_begin(YD_PAR_MD_MAP);
  learner = pc_for_hash(10'h2c1, 6);
  evictor = pc_for_hash(10'h0c2, 6);
  reader = pc_for_hash(10'h1c3, 6);
  relearner = pc_for_hash(10'h3c4, 6);
  checker_pc = pc_for_hash(10'h2c5, 6);
  a = tp_new_line();
  row = par_md_row(a);
  b = par_md_line(-1, row);
  e = par_md_line(par_md_cache_line(a), row);
  f = par_md_line(-1, row);
  g = par_md_line(-1, row);
  note($sformatf("%s: A %h index %0d row %0d, evictor E index %0d", what, a, par_md_index(a), row,
                 par_md_index(e)));

  // Set A's map bit with the flip
  par_arm(YD_PAR_MD_MAP, armed);
  par_md_write_back(learner, evictor, a, b, e, f, what);
  par_tp_took(YD_PAR_MD_MAP, 1, $sformatf("%s: map set of the pair (A, B)", what));
  par_wait_taken(YD_PAR_MD_MAP, armed, $sformatf("%s: map set of the pair (A, B)", what), taken);
  if (par_report_log.size() != 0) fail($sformatf("%s: reported before the row was read", what));

  // A walk of A's key reads the failing row and ends without a read
  mark = cycle;
  send(reader, tp_key_twin(a, 0), 0);
  wait_sent(100);
  par_wait_report(YD_PAR_MD_MAP, mark, $sformatf("%s: walk of A's key", what), report);
  par_expect_index(report, row, what);
  tp_drain();
  expected.delete();
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key", what));
  if (par_md_reads_of(par_md_index(a), mark) != 0) begin
    fail($sformatf("%s: index %0d read after its map bit was lost", what, par_md_index(a)));
  end
  if (u_temporal_checker.model.par_rows_zeroed != 1) begin
    fail($sformatf("%s: the temporal model zeroed %0d rows, expected 1", what,
                   u_temporal_checker.model.par_rows_zeroed));
  end
  par_match_tp(YD_PAR_MD_MAP, what);
  wait_cycles(4);
  par_expect(what, YD_PAR_TABLES'(1) << YD_PAR_MD_MAP, YD_PAR_MD_MAP, row, 1);
  par_irq_and_clear(YD_PAR_MD_MAP, what);

  // Recovery: a new pair of A is allocated without a read and found by the next walk
  mark = cycle;
  send(relearner, tp_key_twin(a, 1), 15);
  send(relearner, g, 15);
  tp_drain();
  if (par_md_reads_of(par_md_index(a), mark) != 0) begin
    fail($sformatf("%s: index %0d read for the new pair, expected an allocation without a read",
                   what, par_md_index(a)));
  end
  mark = cycle;
  send(checker_pc, tp_key_twin(a, 2), 0);
  wait_sent(100);
  tp_drain();
  expected = '{g};
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key after recovery", what));
  par_match_tp(YD_PAR_MD_MAP, $sformatf("%s after recovery", what));
  par_expect($sformatf("%s after recovery", what), '0, 0, 0, 0);
  tp_end();
endtask

// ---------------------------------------------------------------------------
// Line states (13) and pairs (14)
// ---------------------------------------------------------------------------

// A is written back holding B and read back into a clean line. The
// recorder's pair (A, C) then writes the line with the flip, in its state
// (13) or in A's pair word (14). A reader's walk of A's key fails on the
// line, which is dropped without write-back, so (A, C) never reaches the L2.
// A failing state leaves the walk to read A from the L2, which gives B. A
// failing pair does not match, so that walk pushes nothing, and the next
// walk reads A from the L2.
task automatic par_md_line_drop(yd_par_table_e table_id, string what);
  yd_pc_t learner;
  yd_pc_t evictor;
  yd_pc_t recorder;
  yd_pc_t reader;
  yd_pc_t second_reader;
  yd_pc_t relearner;
  yd_pc_t checker_pc;
  yd_pc_t second_evictor;
  yd_line_t a;
  yd_line_t b;
  yd_line_t c;
  yd_line_t d;
  yd_line_t e;
  yd_line_t f;
  yd_line_t g;
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned line;
  par_md_begin(table_id);
  learner = pc_for_hash(10'h2c1, 6);
  evictor = pc_for_hash(10'h0c2, 6);
  recorder = pc_for_hash(10'h1c3, 6);
  reader = pc_for_hash(10'h3c4, 6);
  second_reader = pc_for_hash(10'h2c5, 6);
  relearner = pc_for_hash(10'h0c6, 6);
  checker_pc = pc_for_hash(10'h1c7, 6);
  second_evictor = pc_for_hash(10'h3c8, 6);
  a = tp_new_line();
  line = par_md_cache_line(a);
  b = tp_new_line();
  c = tp_new_line();
  d = tp_new_line();
  e = tp_new_line(line);
  f = tp_new_line();
  g = tp_new_line();
  note($sformatf("%s: A %h index %0d on cache line %0d, evictor E index %0d", what, a,
                 par_md_index(a), line, par_md_index(e)));

  // A goes to the L2 with B and comes back clean
  par_md_write_back(learner, evictor, a, b, e, f, what);
  par_md_read_back(recorder, a, b, what);

  // The pair (A, C) writes the clean line with the flip
  par_arm(table_id, armed);
  send(recorder, c, 15);
  wait_sent(10);
  par_tp_took(table_id, 1, $sformatf("%s: pair (A, C)", what));
  par_wait_taken(table_id, armed, $sformatf("%s: pair (A, C)", what), taken);
  tp_drain();
  if (par_report_log.size() != 0) fail($sformatf("%s: reported before the line was read", what));

  // A reader's walk of A's key fails on the line, which is dropped
  mark = cycle;
  send(reader, tp_key_twin(a, 1), 0);
  wait_sent(100);
  par_wait_report(table_id, mark, $sformatf("%s: walk of A's key", what), report);
  par_expect_index(report, line, what);
  tp_drain();
  if (table_id == YD_PAR_MD_LINES) expected = '{b};
  else expected.delete();
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key", what));
  if (table_id == YD_PAR_MD_SLOTS) begin
    mark = cycle;
    send(second_reader, tp_key_twin(a, 2), 0);
    wait_sent(100);
    tp_drain();
    expected = '{b};
    tp_expect_cands(mark, expected, $sformatf("%s: next walk of A's key", what));
  end
  if (par_md_reads_of(par_md_index(a), taken) != 1) begin
    fail($sformatf("%s: %0d reads of index %0d after the drop, expected 1", what,
                   par_md_reads_of(par_md_index(a), taken), par_md_index(a)));
  end
  if (u_temporal_checker.model.par_drops != 1) begin
    fail($sformatf("%s: the temporal model dropped %0d lines, expected 1", what,
                   u_temporal_checker.model.par_drops));
  end
  par_match_tp(table_id, what);
  wait_cycles(4);
  par_expect(what, YD_PAR_TABLES'(1) << table_id, table_id, line, 1);
  par_irq_and_clear(table_id, what);

  // Recovery: a new pair of A is recorded into the line and walked
  send(relearner, tp_key_twin(a, 3), 15);
  send(relearner, d, 15);
  tp_drain();
  mark = cycle;
  send(checker_pc, tp_key_twin(a, 4), 0);
  wait_sent(100);
  tp_drain();
  expected = '{d};
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key after recovery", what));

  // The dropped pair never reached the L2, and the line goes out with D
  mark = cycle;
  send(second_evictor, tp_key_twin(e, 1), 15);
  send(second_evictor, g, 15);
  tp_drain();
  par_md_never_written(a, par_md_pair(a, c), 0, what);
  begin
    logic [63:0] word;
    if (!par_md_written(a, mark, word)) begin
      fail($sformatf("%s: index %0d not written back after recovery", what, par_md_index(a)));
    end else if (word != par_md_pair(a, d)) begin
      fail($sformatf("%s: index %0d written back with %h after recovery, expected %h", what,
                     par_md_index(a), word, par_md_pair(a, d)));
    end
  end
  par_match_tp(table_id, $sformatf("%s after recovery", what));
  par_expect($sformatf("%s after recovery", what), '0, 0, 0, 0);
  tp_end();
endtask

task automatic test_par_md_lines();
  par_md_line_drop(YD_PAR_MD_LINES, "line state");
endtask

task automatic test_par_md_slots();
  par_md_line_drop(YD_PAR_MD_SLOTS, "pair word");
endtask

// The pair (A, B) allocates A's line without a read and takes the flip in
// A's word, so A is mapped but never written to the L2. A walk of A's key
// drops the line. The next walk of A's key must not read A, because the
// engine never reads an index it has not written since reset.
task automatic test_par_md_unwritten();
  yd_pc_t learner;
  yd_pc_t reader;
  yd_pc_t second_reader;
  yd_line_t a;
  yd_line_t b;
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  string what;
  what = "pair word of an unwritten index";
  par_md_begin(YD_PAR_MD_SLOTS);
  learner = pc_for_hash(10'h2c1, 6);
  reader = pc_for_hash(10'h0c2, 6);
  second_reader = pc_for_hash(10'h1c3, 6);
  a = tp_new_line();
  b = tp_new_line();

  // The pair (A, B) takes the flip
  send(learner, a, 15);
  wait_sent(10);
  par_arm(YD_PAR_MD_SLOTS, armed);
  send(learner, b, 15);
  wait_sent(10);
  par_tp_took(YD_PAR_MD_SLOTS, 1, $sformatf("%s: pair (A, B)", what));
  par_wait_taken(YD_PAR_MD_SLOTS, armed, $sformatf("%s: pair (A, B)", what), taken);
  tp_drain();

  // A walk of A's key drops the line
  mark = cycle;
  send(reader, tp_key_twin(a, 0), 0);
  wait_sent(100);
  par_wait_report(YD_PAR_MD_SLOTS, mark, $sformatf("%s: walk of A's key", what), report);
  par_expect_index(report, par_md_cache_line(a), what);
  tp_drain();
  expected.delete();
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key", what));
  par_match_tp(YD_PAR_MD_SLOTS, what);
  wait_cycles(4);
  par_expect(what, YD_PAR_TABLES'(1) << YD_PAR_MD_SLOTS, YD_PAR_MD_SLOTS, par_md_cache_line(a), 1);
  par_irq_and_clear(YD_PAR_MD_SLOTS, what);

  // The next walk of A's key finds A's pairs gone without reading A
  mark = cycle;
  send(second_reader, tp_key_twin(a, 1), 0);
  wait_sent(100);
  tp_drain();
  tp_expect_cands(mark, expected, $sformatf("%s: next walk of A's key", what));
  if (par_md_reads_of(par_md_index(a), 0) != 0) begin
    fail($sformatf("%s: %0d reads of index %0d, which was never written to the L2", what,
                   par_md_reads_of(par_md_index(a), 0), par_md_index(a)));
  end
  par_expect($sformatf("%s after the next walk", what), '0, 0, 0, 0);
  tp_end();
endtask

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_par_md_map", test_par_md_map)
`YD_TOP_TEST("top_par_md_lines", test_par_md_lines)
`YD_TOP_TEST("top_par_md_slots", test_par_md_slots)
`YD_TOP_TEST("top_par_md_unwritten", test_par_md_unwritten)
