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

// The pair (A, B) allocates A's cache line without a read, which leaves A's
// map bit clear. The evictor's pair then takes the line, and the mark of A's
// write-back sets A's map bit with the flip. After A is written back, a walk
// of A's key reads the failing row as zero, so A counts as never written and
// the walk ends without a read. A new pair of A recovers the row.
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

  // The mark of A's write-back sets A's map bit with the flip
  par_arm(YD_PAR_MD_MAP, armed);
  par_md_write_back(learner, evictor, a, b, e, f, what);
  par_tp_took(YD_PAR_MD_MAP, 1, $sformatf("%s: mark of A's write-back", what));
  par_wait_taken(YD_PAR_MD_MAP, armed, $sformatf("%s: mark of A's write-back", what), taken);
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
// A's word, so A is never written to the L2 and its map bit stays clear. A
// walk of A's key drops the line. The next walk of A's key must not read A,
// because the engine never reads an index it has not written since reset.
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

// ---------------------------------------------------------------------------
// Flip ledger of the line states (13) and pairs (14)
// ---------------------------------------------------------------------------

localparam int unsigned ParMdLines = 64;
localparam int unsigned ParMdSlots = 8;

// A word of the line states or the pairs holds a flip from the write that
// took it to its next write. A line-state read of a flipped word in a cycle
// that does not write the line fails, and a line-state report must name a
// line that failed so and come in the cycle after a write of its state. A
// pair report must name a line that held a flipped pair word not yet
// reported at the end of the cycle before. The engine registers its reports,
// so the ledger keeps the register-file ports of each cycle and applies them
// in the next one, after the report of that cycle. The ledger does not
// require a report for every failing read, because a read whose reader is
// ended before its use may go unchecked.
bit pml_on;
bit pml_state_flipped[ParMdLines];
bit pml_state_failed[ParMdLines];
bit pml_slot_flipped[ParMdSlots][ParMdLines];
bit pml_slot_reported[ParMdSlots][ParMdLines];
int unsigned pml_takes[YD_PAR_TABLES];
int unsigned pml_reports[YD_PAR_TABLES];
int unsigned pml_failing_reads;

// Register-file ports of the last cycle, applied in this one
typedef struct {
  bit          valid;
  longint      cycle;
  bit          read;
  int unsigned read_line;
  bit          write;
  int unsigned write_line;
  bit          taken;
  int unsigned taken_table;
  bit          slot_written[ParMdSlots];
  int unsigned slot_line[ParMdSlots];
  bit          any_slot;
} pml_ports_t;
pml_ports_t pml_last;

// Plusarg +PML_TRACE=<from>:<to> prints the ledger's inputs per cycle
longint pml_trace_from = -1;
longint pml_trace_to = -1;

initial begin
  string text;
  pml_on = 1'b0;
  pml_last.valid = 1'b0;
  if ($value$plusargs("PML_TRACE=%s", text)) void'($sscanf(text, "%d:%d", pml_trace_from, pml_trace_to));
end

function automatic void pml_start();
  foreach (pml_state_flipped[l]) begin
    pml_state_flipped[l] = 1'b0;
    pml_state_failed[l] = 1'b0;
  end
  foreach (pml_slot_flipped[k, l]) begin
    pml_slot_flipped[k][l] = 1'b0;
    pml_slot_reported[k][l] = 1'b0;
  end
  foreach (pml_takes[t]) begin
    pml_takes[t] = 0;
    pml_reports[t] = 0;
  end
  pml_failing_reads = 0;
  pml_last.valid = 1'b0;
  pml_on = 1'b1;
endfunction

// Write port of one pair slot file
function automatic bit pml_slot_write(int unsigned k, output int unsigned address);
  logic enable;
  case (k)
    0: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[0].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[0].u_slot.wr_addr_i; end
    1: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[1].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[1].u_slot.wr_addr_i; end
    2: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[2].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[2].u_slot.wr_addr_i; end
    3: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[3].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[3].u_slot.wr_addr_i; end
    4: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[4].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[4].u_slot.wr_addr_i; end
    5: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[5].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[5].u_slot.wr_addr_i; end
    6: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[6].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[6].u_slot.wr_addr_i; end
    default: begin enable = u_dut.u_temporal_engine.u_cache.g_slot[7].u_slot.wr_en_i;
       address = u_dut.u_temporal_engine.u_cache.g_slot[7].u_slot.wr_addr_i; end
  endcase
  return enable === 1'b1;
endfunction

// Check the reports of this cycle against the ports of the last one, then
// apply that cycle's reads, writes and take
function automatic void pml_apply(pml_ports_t ports, yd_par_error_t line_report,
                                  yd_par_error_t slot_report);
  // Line-state report: a line that failed a read, after a write of its state
  if (line_report.valid === 1'b1) begin
    pml_reports[YD_PAR_MD_LINES]++;
    if (!pml_state_failed[line_report.index]) begin
      fail($sformatf("line state of line %0d reported in cycle %0d, but the line failed no state read",
                     line_report.index, cycle));
    end
    if (!(ports.write && ports.write_line == int'(line_report.index))) begin
      fail($sformatf("line state of line %0d reported in cycle %0d without a write of its state in the cycle before",
                     line_report.index, cycle));
    end
    pml_state_failed[line_report.index] = 1'b0;
  end

  // Pair report: a line holding a flipped pair word not reported yet
  if (slot_report.valid === 1'b1) begin
    bit found;
    pml_reports[YD_PAR_MD_SLOTS]++;
    found = 1'b0;
    for (int k = 0; k < ParMdSlots; k++) begin
      if (pml_slot_flipped[k][slot_report.index] && !pml_slot_reported[k][slot_report.index]) begin
        found = 1'b1;
        pml_slot_reported[k][slot_report.index] = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("pair of line %0d reported in cycle %0d, but no word of the line holds an unreported flip",
                     slot_report.index, cycle));
    end
  end

  // Line-state read of a flipped word
  if (ports.read && !(ports.write && ports.write_line == ports.read_line) &&
      pml_state_flipped[ports.read_line]) begin
    pml_failing_reads++;
    pml_state_failed[ports.read_line] = 1'b1;
    note($sformatf("ledger: flipped state of line %0d read in cycle %0d", ports.read_line,
                   ports.cycle));
  end

  // Writes, and the take of an armed flip
  if (ports.write) begin
    pml_state_flipped[ports.write_line] = ports.taken && ports.taken_table == YD_PAR_MD_LINES;
  end
  for (int k = 0; k < ParMdSlots; k++) begin
    if (ports.slot_written[k]) begin
      pml_slot_flipped[k][ports.slot_line[k]] = ports.taken && ports.taken_table == YD_PAR_MD_SLOTS;
      pml_slot_reported[k][ports.slot_line[k]] = 1'b0;
    end
  end
  if (ports.taken) begin
    pml_takes[ports.taken_table]++;
    if (ports.taken_table == YD_PAR_MD_LINES && !ports.write) begin
      fail($sformatf("line-state flip taken in cycle %0d without a line-state write", ports.cycle));
    end
    if (ports.taken_table == YD_PAR_MD_SLOTS && !ports.any_slot) begin
      fail($sformatf("pair flip taken in cycle %0d without a pair write", ports.cycle));
    end
  end
endfunction

always @(posedge clk) begin
  if (!pml_on || in_reset) begin
    pml_last.valid = 1'b0;
  end else begin
    pml_ports_t now;
    yd_par_error_t line_report;
    yd_par_error_t slot_report;

    // Sample the ports of this cycle and the reports on the engine's port
    now.valid = 1'b1;
    now.cycle = cycle;
    now.read = u_dut.u_temporal_engine.u_cache.u_lines.rd_en_i === 1'b1;
    now.read_line = u_dut.u_temporal_engine.u_cache.u_lines.rd_addr_i;
    now.write = u_dut.u_temporal_engine.u_cache.u_lines.wr_en_i === 1'b1;
    now.write_line = u_dut.u_temporal_engine.u_cache.u_lines.wr_addr_i;
    now.taken = par_arm_table < YD_PAR_TABLES && par_taken_now(par_arm_table) === 1'b1;
    now.taken_table = par_arm_table;
    now.any_slot = 1'b0;
    for (int k = 0; k < ParMdSlots; k++) begin
      now.slot_written[k] = pml_slot_write(k, now.slot_line[k]);
      now.any_slot |= now.slot_written[k];
    end
    line_report = u_dut.u_temporal_engine.par_error_o[yd_temporal_pkg::YD_TP_PAR_LINES];
    slot_report = u_dut.u_temporal_engine.par_error_o[yd_temporal_pkg::YD_TP_PAR_SLOTS];
    if (cycle >= pml_trace_from && cycle <= pml_trace_to) begin
      string slots;
      slots = "";
      for (int k = 0; k < ParMdSlots; k++) begin
        if (now.slot_written[k]) slots = {slots, $sformatf(" %0d@%0d", k, now.slot_line[k])};
      end
      $display("[%0d] ledger rd %b %0d wr %b %0d | slots%s | take %b | reports %b %0d, %b %0d",
               cycle, now.read, now.read_line, now.write, now.write_line, slots, now.taken,
               line_report.valid, line_report.index, slot_report.valid, slot_report.index);
    end

    // Apply the last cycle, whose reports show in this one
    if (pml_last.valid) begin
      pml_apply(pml_last, line_report, slot_report);
    end else if (line_report.valid === 1'b1 || slot_report.valid === 1'b1) begin
      fail($sformatf("metadata report in cycle %0d before the ledger saw a cycle", cycle));
    end
    pml_last = now;
  end
end

// The ledger's totals
function automatic void pml_finish(string what);
  note($sformatf("%s: ledger takes %0d line states, %0d pairs; reports %0d line states, %0d pairs; %0d reads of a flipped line state",
                 what, pml_takes[YD_PAR_MD_LINES], pml_takes[YD_PAR_MD_SLOTS],
                 pml_reports[YD_PAR_MD_LINES], pml_reports[YD_PAR_MD_SLOTS], pml_failing_reads));
  pml_on = 1'b0;
endfunction

// Every read of an index must follow a write of it since reset
function automatic void par_md_check_reads(string what);
  bit written[int unsigned];
  foreach (u_md.accesses[i]) begin
    int unsigned index;
    index = int'(u_md.accesses[i].req.index);
    if (u_md.accesses[i].req.write) begin
      written[index] = 1'b1;
    end else if (!written.exists(index)) begin
      fail($sformatf("%s: read of index %0d in cycle %0d, never written since reset", what, index,
                     u_md.accesses[i].cycle));
    end
  end
endfunction

// Whole line of the last write of an index from a cycle on
function automatic bit par_md_line_written(int unsigned index, longint from,
                                           output logic [YD_MD_DATA_W-1:0] data);
  bit found;
  found = 1'b0;
  data = '0;
  foreach (u_md.accesses[i]) begin
    if (u_md.accesses[i].cycle >= from && u_md.accesses[i].req.write &&
        int'(u_md.accesses[i].req.index) == index) begin
      found = 1'b1;
      data = u_md.accesses[i].req.wdata;
    end
  end
  return found;
endfunction

// The evictor's pair (E, F) fills E's cache line empty, and the learner's
// pair (A, B) on the same line then takes it, so E is written back while the
// write's response is held. The flip armed meanwhile rides on the fill of
// A's line, whose index was never written. A walk of A's key fails on the
// state and drops the line, so A's pairs are gone. Neither that walk nor the
// next pair of A may read A, because A was never written to the L2.
task automatic test_par_md_lines_unwritten();
  yd_pc_t evictor;
  yd_pc_t learner;
  yd_pc_t reader;
  yd_pc_t relearner;
  yd_pc_t checker_pc;
  yd_pc_t second_evictor;
  yd_line_t a;
  yd_line_t b;
  yd_line_t d;
  yd_line_t e;
  yd_line_t f;
  yd_line_t g;
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  logic [63:0] word;
  par_event_t report;
  int unsigned line;
  string what;
  what = "line state of an unwritten index";
  par_md_begin(YD_PAR_MD_LINES);
  pml_start();
  evictor = pc_for_hash(10'h2c1, 6);
  learner = pc_for_hash(10'h0c2, 6);
  reader = pc_for_hash(10'h1c3, 6);
  relearner = pc_for_hash(10'h3c4, 6);
  checker_pc = pc_for_hash(10'h2c5, 6);
  second_evictor = pc_for_hash(10'h0c6, 6);
  e = tp_new_line();
  line = par_md_cache_line(e);
  a = tp_new_line(line);
  b = tp_new_line();
  d = tp_new_line();
  f = tp_new_line();
  g = tp_new_line();
  note($sformatf("%s: A %h index %0d on cache line %0d, E index %0d", what, a, par_md_index(a),
                 line, par_md_index(e)));

  // The pair (E, F) fills E's line empty
  send(evictor, e, 15);
  send(evictor, f, 15);
  tp_drain();
  if (u_md.requests != 0) fail($sformatf("%s: %0d metadata requests before A", what, u_md.requests));

  // The pair (A, B) takes the line, and E's write-back waits for its response
  u_md.hold_responses = 1'b1;
  mark = cycle;
  send(learner, a, 15);
  send(learner, b, 15);
  tp_wait_outstanding(1, 200);
  wait_sent(20);
  if (u_md.requests != 1 || u_md.writes != 1) begin
    fail($sformatf("%s: %0d requests (%0d writes) with the write-back held, expected one write",
                   what, u_md.requests, u_md.writes));
  end

  // The flip armed now rides on the fill of A's line
  par_arm(YD_PAR_MD_LINES, armed);
  wait_cycles(10);
  if (par_take_log.size() != 0) fail($sformatf("%s: flip taken before the fill of A's line", what));
  u_md.hold_responses = 1'b0;
  par_wait_taken(YD_PAR_MD_LINES, armed, $sformatf("%s: fill of A's line", what), taken);
  u_temporal_checker.model.fill_flip(par_md_index(a));
  par_tp_took(YD_PAR_MD_LINES, 1, $sformatf("%s: fill of A's line", what));
  tp_drain();
  if (!par_md_written(e, mark, word)) begin
    fail($sformatf("%s: index %0d was not written back", what, par_md_index(e)));
  end else if (word != par_md_pair(e, f)) begin
    fail($sformatf("%s: index %0d written back with %h, expected the pair %h", what,
                   par_md_index(e), word, par_md_pair(e, f)));
  end
  if (par_report_log.size() != 0) fail($sformatf("%s: reported before the line was read", what));

  // A walk of A's key fails on the state and drops the line
  mark = cycle;
  send(reader, tp_key_twin(a, 0), 0);
  wait_sent(100);
  par_wait_report(YD_PAR_MD_LINES, mark, $sformatf("%s: walk of A's key", what), report);
  par_expect_index(report, line, what);
  tp_drain();
  expected.delete();
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key", what));
  par_md_check_reads($sformatf("%s: walk of A's key", what));
  if (u_temporal_checker.model.par_drops != 1) begin
    fail($sformatf("%s: the temporal model dropped %0d lines, expected 1", what,
                   u_temporal_checker.model.par_drops));
  end
  par_match_tp(YD_PAR_MD_LINES, what);
  wait_cycles(4);
  par_expect(what, YD_PAR_TABLES'(1) << YD_PAR_MD_LINES, YD_PAR_MD_LINES, line, 1);
  par_irq_and_clear(YD_PAR_MD_LINES, what);

  // A new pair of A is recorded without a read of A and walked
  send(relearner, tp_key_twin(a, 1), 15);
  send(relearner, d, 15);
  tp_drain();
  par_md_check_reads($sformatf("%s: new pair (A, D)", what));
  mark = cycle;
  send(checker_pc, tp_key_twin(a, 2), 0);
  wait_sent(100);
  tp_drain();
  expected = '{d};
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key after the new pair", what));

  // The line goes out holding D
  mark = cycle;
  send(second_evictor, tp_key_twin(e, 1), 15);
  send(second_evictor, g, 15);
  tp_drain();
  if (!par_md_written(a, mark, word)) begin
    fail($sformatf("%s: index %0d not written back after the new pair", what, par_md_index(a)));
  end else if (word != par_md_pair(a, d)) begin
    fail($sformatf("%s: index %0d written back with %h, expected %h", what, par_md_index(a), word,
                   par_md_pair(a, d)));
  end
  par_md_check_reads(what);
  par_match_tp(YD_PAR_MD_LINES, $sformatf("%s after the new pair", what));
  par_expect($sformatf("%s after the new pair", what), '0, 0, 0, 0);
  pml_finish(what);
  tp_end();
endtask

// A is written back holding B, and E holds A's line. With read responses
// held, a walk of A's key allocates the line, and the allocation's state
// write takes the flip. A second walk of A's key reads the line while its
// read is outstanding, so the rebuilt state is pending and the line keeps
// its reservation. The rewrite of the pending state carries the report, and
// once the read returns the second walk pushes B.
task automatic test_par_md_lines_pending();
  yd_pc_t learner;
  yd_pc_t evictor;
  yd_pc_t first_reader;
  yd_pc_t second_reader;
  yd_pc_t third_reader;
  yd_line_t a;
  yd_line_t b;
  yd_line_t e;
  yd_line_t f;
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned line;
  string what;
  what = "line state of a pending line";
  par_md_begin(YD_PAR_MD_LINES);
  pml_start();
  learner = pc_for_hash(10'h2c1, 6);
  evictor = pc_for_hash(10'h0c2, 6);
  first_reader = pc_for_hash(10'h1c3, 6);
  second_reader = pc_for_hash(10'h3c4, 6);
  third_reader = pc_for_hash(10'h2c5, 6);
  a = tp_new_line();
  line = par_md_cache_line(a);
  b = tp_new_line();
  e = tp_new_line(line);
  f = tp_new_line();
  note($sformatf("%s: A %h index %0d on cache line %0d, E index %0d", what, a, par_md_index(a),
                 line, par_md_index(e)));
  par_md_write_back(learner, evictor, a, b, e, f, what);

  // The first walk allocates A's line with the flip and waits on the held read
  u_md.hold_reads = 1'b1;
  par_arm(YD_PAR_MD_LINES, armed);
  mark = cycle;
  send(first_reader, tp_key_twin(a, 0), 0);
  par_wait_taken(YD_PAR_MD_LINES, armed, $sformatf("%s: allocation of A's line", what), taken);
  tp_wait_reads(1, 200);
  wait_cycles(4);
  if (par_md_reads_of(par_md_index(a), mark) != 1) begin
    fail($sformatf("%s: %0d reads of index %0d by the first walk, expected 1", what,
                   par_md_reads_of(par_md_index(a), mark), par_md_index(a)));
  end
  u_temporal_checker.model.pending_flip(par_md_index(a));
  par_tp_took(YD_PAR_MD_LINES, 1, $sformatf("%s: allocation of A's line", what));
  if (par_report_log.size() != 0) fail($sformatf("%s: reported before the line was read", what));

  // The second walk reads the pending line, which is rewritten while its read is held
  mark = cycle;
  send(second_reader, tp_key_twin(a, 1), 0);
  par_wait_report(YD_PAR_MD_LINES, mark, $sformatf("%s: second walk of A's key", what), report);
  par_expect_index(report, line, what);
  if (u_md.reads_outstanding() != 1) begin
    fail($sformatf("%s: %0d reads outstanding at the report in cycle %0d, expected A's read", what,
                   u_md.reads_outstanding(), report.cycle));
  end
  wait_cycles(20);
  if (par_reports_of(YD_PAR_MD_LINES) != 1) begin
    fail($sformatf("%s: %0d reports of the line before the read returned, expected 1", what,
                   par_reports_of(YD_PAR_MD_LINES)));
  end

  // The read fills the line and the second walk pushes B
  u_md.hold_reads = 1'b0;
  tp_drain();
  expected = '{b};
  tp_expect_cands(mark, expected, $sformatf("%s: second walk of A's key", what));
  if (par_md_reads_of(par_md_index(a), armed) != 1) begin
    fail($sformatf("%s: %0d reads of index %0d after the flip, expected 1", what,
                   par_md_reads_of(par_md_index(a), armed), par_md_index(a)));
  end
  if (u_temporal_checker.model.par_drops != 0) begin
    fail($sformatf("%s: the temporal model dropped %0d lines, expected none", what,
                   u_temporal_checker.model.par_drops));
  end
  par_match_tp(YD_PAR_MD_LINES, what);
  par_expect(what, YD_PAR_TABLES'(1) << YD_PAR_MD_LINES, YD_PAR_MD_LINES, line, 1);
  par_irq_and_clear(YD_PAR_MD_LINES, what);

  // The filled line is found without a read
  mark = cycle;
  send(third_reader, tp_key_twin(a, 2), 0);
  wait_sent(100);
  tp_drain();
  tp_expect_cands(mark, expected, $sformatf("%s: third walk of A's key", what));
  if (par_md_reads_of(par_md_index(a), mark) != 0) begin
    fail($sformatf("%s: index %0d read again by the third walk", what, par_md_index(a)));
  end
  par_md_check_reads(what);
  par_expect($sformatf("%s after the fill", what), '0, 0, 0, 0);
  pml_finish(what);
  tp_end();
endtask

// The pair (A, B) is recorded into a line allocated without a read and takes
// the flip of its pair word. The evictor's pair on A's cache line then makes
// A the victim, its write-back read fails, and A is written as an empty
// line. A walk of A's key may now read A, which holds no pair.
task automatic test_par_md_writeback_empty();
  yd_pc_t learner;
  yd_pc_t evictor;
  yd_pc_t reader;
  yd_pc_t relearner;
  yd_pc_t checker_pc;
  yd_line_t a;
  yd_line_t b;
  yd_line_t d;
  yd_line_t e;
  yd_line_t f;
  yd_line_t expected[$];
  longint armed;
  longint taken;
  longint mark;
  logic [YD_MD_DATA_W-1:0] data;
  par_event_t report;
  int unsigned line;
  string what;
  what = "write-back of a failing pair";
  par_md_begin(YD_PAR_MD_SLOTS);
  pml_start();
  learner = pc_for_hash(10'h2c1, 6);
  evictor = pc_for_hash(10'h0c2, 6);
  reader = pc_for_hash(10'h1c3, 6);
  relearner = pc_for_hash(10'h3c4, 6);
  checker_pc = pc_for_hash(10'h2c5, 6);
  a = tp_new_line();
  line = par_md_cache_line(a);
  b = tp_new_line();
  d = tp_new_line();
  e = tp_new_line(line);
  f = tp_new_line();

  // The pair (A, B) takes the flip
  send(learner, a, 15);
  wait_sent(10);
  par_arm(YD_PAR_MD_SLOTS, armed);
  send(learner, b, 15);
  wait_sent(10);
  par_tp_took(YD_PAR_MD_SLOTS, 1, $sformatf("%s: pair (A, B)", what));
  par_wait_taken(YD_PAR_MD_SLOTS, armed, $sformatf("%s: pair (A, B)", what), taken);
  tp_drain();

  // The evictor's pair makes A the victim, and A goes out empty
  mark = cycle;
  send(evictor, e, 15);
  send(evictor, f, 15);
  wait_sent(10);
  par_wait_report(YD_PAR_MD_SLOTS, mark, $sformatf("%s: eviction of A", what), report);
  par_expect_index(report, line, what);
  tp_drain();
  if (!par_md_line_written(par_md_index(a), mark, data)) begin
    fail($sformatf("%s: index %0d was not written when E took its line", what, par_md_index(a)));
  end else if (data != '0) begin
    fail($sformatf("%s: index %0d written as %h, expected an empty line", what, par_md_index(a),
                   data));
  end
  if (u_temporal_checker.model.par_empty_writes != 1) begin
    fail($sformatf("%s: the temporal model sent %0d empty lines, expected 1", what,
                   u_temporal_checker.model.par_empty_writes));
  end
  par_match_tp(YD_PAR_MD_SLOTS, what);
  wait_cycles(4);
  par_expect(what, YD_PAR_TABLES'(1) << YD_PAR_MD_SLOTS, YD_PAR_MD_SLOTS, line, 1);
  par_irq_and_clear(YD_PAR_MD_SLOTS, what);

  // A walk of A's key reads the empty line and pushes nothing
  mark = cycle;
  send(reader, tp_key_twin(a, 0), 0);
  wait_sent(100);
  tp_drain();
  expected.delete();
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key", what));
  if (par_md_reads_of(par_md_index(a), mark) != 1) begin
    fail($sformatf("%s: %0d reads of index %0d by the walk, expected 1", what,
                   par_md_reads_of(par_md_index(a), mark), par_md_index(a)));
  end
  par_md_check_reads(what);

  // A new pair of A is walked
  send(relearner, tp_key_twin(a, 1), 15);
  send(relearner, d, 15);
  tp_drain();
  mark = cycle;
  send(checker_pc, tp_key_twin(a, 2), 0);
  wait_sent(100);
  tp_drain();
  expected = '{d};
  tp_expect_cands(mark, expected, $sformatf("%s: walk of A's key after the new pair", what));
  par_md_check_reads(what);
  par_match_tp(YD_PAR_MD_SLOTS, $sformatf("%s after the new pair", what));
  par_expect($sformatf("%s after the new pair", what), '0, 0, 0, 0);
  pml_finish(what);
  tp_end();
endtask

// Keep a flip of one table armed: arm it again whenever a write took it
task automatic par_md_rearm(yd_par_table_e table_id, ref bit done, ref int unsigned arms);
  longint armed;
  while (!done) begin
    if (!par_armed) begin
      par_arm(table_id, armed);
      arms++;
    end
    wait_cycles(1 + $urandom % 16);
  end
endtask

// Five PCs chase lines that miss the L2, with the temporal engine alone and
// metadata responses after 2 to 40 cycles, while a flip of one table is
// armed again after every take. The design's assertions stay on. The
// checker's model does not follow flips taken under running traffic, so it
// is detached from them and its candidate and line checks are off. The
// ledger checks every report, and the port must never read an index that
// was not written since reset.
task automatic par_md_chase(yd_par_table_e table_id, longint min_cycles, string what);
  yd_line_t lines[5][$];
  yd_pc_t pcs[5];
  bit done;
  longint start;
  int unsigned arms;
  int unsigned lap;
  par_begin(YD_PAR_TABLES'(1) << table_id);
  tp_begin(400_000);
  tp_only();
  u_md.set_latency(2, 40);
  u_temporal_checker.model.parity = null;
  u_temporal_checker.check_cands = 1'b0;
  u_temporal_checker.check_writes = 1'b0;
  tp_wait_until(reset_end_cycle() + 70);
  pml_start();
  for (int p = 0; p < 5; p++) begin
    pcs[p] = pc_for_hash(10'(10'h051 + p * 7), 5);
    tp_chase_lines(80, 8, 100 + 16 * p, lines[p]);
  end
  start = cycle;
  arms = 0;
  lap = 0;
  done = 1'b0;
  fork
    begin
      while (cycle - start < min_cycles) begin
        for (int i = 0; i < 80; i++) begin
          for (int p = 0; p < 5; p++) send(pcs[p], lines[p][i], $urandom % 7);
        end
        wait_sent(8);
        par_md_check_reads($sformatf("%s, lap %0d", what, lap));
        note($sformatf("%s: lap %0d, %0d flips armed, %0d reports, %0d reads, %0d writes", what,
                       lap, arms, par_report_log.size(), u_md.reads, u_md.writes));
        lap++;
      end
      done = 1'b1;
    end
    par_md_rearm(table_id, done, arms);
  join

  // Cancel the last flip and let the engine drain
  reg_write(YD_REG_PARITY_INJECT, {1'b0, 26'd0, 5'(table_id)});
  tp_drain();
  par_md_check_reads(what);
  pml_finish(what);
  if (pml_takes[table_id] == 0) fail($sformatf("%s: no flip was taken", what));
  if (pml_reports[table_id] == 0) fail($sformatf("%s: no flip was reported", what));
  if (par_reports_of(table_id) != int'(pml_reports[table_id])) begin
    fail($sformatf("%s: %0d reports at the register block, the ledger saw %0d", what,
                   par_reports_of(table_id), pml_reports[table_id]));
  end
  if (u_md.reads == 0 || u_md.writes == 0) fail($sformatf("%s: no metadata read or write", what));
  par_expect(what, YD_PAR_TABLES'(1) << table_id, table_id, -1,
             pml_reports[table_id] > 65_535 ? 65_535 : pml_reports[table_id]);
  tp_end();
endtask

task automatic test_par_md_chase_lines();
  par_md_chase(YD_PAR_MD_LINES, 12_000, "chase with line-state flips");
endtask

task automatic test_par_md_chase_slots();
  par_md_chase(YD_PAR_MD_SLOTS, 12_000, "chase with pair flips");
endtask

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_par_md_map", test_par_md_map)
`YD_TOP_TEST("top_par_md_lines", test_par_md_lines)
`YD_TOP_TEST("top_par_md_slots", test_par_md_slots)
`YD_TOP_TEST("top_par_md_unwritten", test_par_md_unwritten)
`YD_TOP_TEST("top_par_md_lines_unwritten", test_par_md_lines_unwritten)
`YD_TOP_TEST("top_par_md_lines_pending", test_par_md_lines_pending)
`YD_TOP_TEST("top_par_md_writeback_empty", test_par_md_writeback_empty)
`YD_TOP_TEST("top_par_md_chase_lines", test_par_md_chase_lines)
`YD_TOP_TEST("top_par_md_chase_slots", test_par_md_chase_slots)
