// Allocation, sandbox, queue and epoch policy tests of the top

// Test arithmetic widens narrower fields, and some locals are read in part
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// Demand of one PC as seen on routed_o, with its record cycle
function automatic longint record_cycle_of(int routed_index);
  return routed_log[routed_index].cycle - 2;
endfunction

// Cycle of the last acceptance of a line at or before a cycle, or -1
function automatic longint accepted_by(yd_line_t line, longint last_cycle);
  longint found;
  found = -1;
  foreach (pf_log[i]) begin
    if (pf_log[i].req.line == line && pf_log[i].cycle <= last_cycle) found = pf_log[i].cycle;
  end
  return found;
endfunction

// Confirmations a PC's demands count, in sample-table cycles (n+3). A demand hits a line
// whose candidate was inserted by its compare in n+2 (a single engine picks every candidate
// on arrival, so the insert is one cycle after the candidate) and marks it used; the hit
// counts if the prefetch was accepted in n+2 or earlier, because the unpin of a handshake
// comes before the compare of its cycle. Valid for stimulus in which no entry of a demanded
// line is replaced in the sandbox before its demand.
function automatic void predict_confirms(yd_pc_hash_t pc_hash, ref longint confirm_cycles[$],
                                         input yd_line_t used_lines[$]);
  bit used[yd_line_t];
  longint inserted[yd_line_t];
  foreach (used_lines[i]) used[used_lines[i]] = 1'b1;
  foreach (cand_log[i]) begin
    yd_line_t line;
    line = line_add(cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset));
    if (!inserted.exists(line)) inserted[line] = cand_log[i].cycle + 1;
  end
  confirm_cycles.delete();
  foreach (routed_log[i]) begin
    yd_line_t line;
    longint   n;
    if (routed_log[i].routed.demand.pc_hash != pc_hash) continue;
    line = routed_log[i].routed.demand.line;
    n = record_cycle_of(i);
    if (used.exists(line) || !inserted.exists(line) || inserted[line] > n + 2) continue;
    used[line] = 1'b1;
    if (accepted_by(line, n + 2) >= 0) confirm_cycles.push_back(n + 3);
  end
endfunction

// Issued and confirmed counts of one engine from report cycles, with the halving rule;
// returns the counts at the start of a cycle and how many halvings happened since a cycle
int unsigned halvings_with_both;

function automatic void predict_counts(
    longint issue_cycles[$], longint confirm_cycles[$], longint from_cycle, longint until_cycle,
    output int unsigned issued, output int unsigned confirmed, output int unsigned halvings);
  longint cycles[$];
  issued = 0;
  confirmed = 0;
  halvings = 0;
  foreach (issue_cycles[i]) cycles.push_back(issue_cycles[i]);
  foreach (confirm_cycles[i]) cycles.push_back(confirm_cycles[i]);
  cycles.sort();
  cycles = cycles.unique();
  foreach (cycles[c]) begin
    int unsigned add_issued;
    int unsigned add_confirmed;
    if (cycles[c] < from_cycle || cycles[c] >= until_cycle) continue;
    add_issued = 0;
    add_confirmed = 0;
    foreach (issue_cycles[i]) if (issue_cycles[i] == cycles[c]) add_issued++;
    foreach (confirm_cycles[i]) if (confirm_cycles[i] == cycles[c]) add_confirmed++;
    if (issued + add_issued > 255 || confirmed + add_confirmed > 255) begin
      issued >>= 1;
      confirmed >>= 1;
      halvings++;
      if (add_issued != 0 && add_confirmed != 0) halvings_with_both++;
    end
    issued += add_issued;
    confirmed += add_confirmed;
  end
endfunction

// Issue report cycles of stride prefetches, the handshake cycle t
function automatic void issue_report_cycles(ref longint cycles[$]);
  cycles.delete();
  foreach (pf_log[i]) if (pf_log[i].req.engine == YD_ENG_STRIDE) cycles.push_back(pf_log[i].cycle);
endfunction

// Snapshots of one PC hash in hand-over order
function automatic void snaps_of(yd_pc_hash_t pc_hash, ref snap_log_t result[$]);
  result.delete();
  foreach (snap_log[i]) if (snap_log[i].snap.pc_hash == pc_hash) result.push_back(snap_log[i]);
endfunction

// Routed demands of one PC hash
function automatic void demands_of(yd_pc_hash_t pc_hash, ref routed_log_t result[$]);
  result.delete();
  foreach (routed_log[i]) begin
    if (routed_log[i].routed.demand.pc_hash == pc_hash) result.push_back(routed_log[i]);
  end
endfunction

// EPOCH_LEN as written through reg_write, by the cycle of the decision
typedef struct {
  longint cycle;
  int unsigned value;
} epoch_change_t;
epoch_change_t epoch_changes[$];

task automatic set_epoch_len(int unsigned value);
  reg_write(YD_REG_EPOCH, value);
  epoch_changes.push_back('{cycle: cycle, value: value < 16 ? 16 : value});
endtask

function automatic int unsigned epoch_len_at(longint decision_cycle);
  int unsigned value;
  value = 100;
  foreach (epoch_changes[i])
  if (epoch_changes[i].cycle < decision_cycle) value = epoch_changes[i].value;
  return value;
endfunction

// Evaluation queue replayed from the logs: demand counters, closes, postponements, hand-overs
// and dead-reset discards. The postponements it predicts must match the strobes and the
// snapshots must leave in its order. Occupancy is reported at the start of each cycle.
typedef struct {
  longint cycle;
  int     entry;
} queue_push_t;

int model_occupancy[longint];
queue_push_t model_pushes[$];
int model_postponed[YD_ALLOC_ENTRIES];
int model_longest_wait[YD_ALLOC_ENTRIES];
int model_closes[YD_ALLOC_ENTRIES];
int model_discarded[YD_ALLOC_ENTRIES];

function automatic void replay_epoch_queue(string what);
  int counter[YD_ALLOC_ENTRIES];
  int waiting[YD_ALLOC_ENTRIES];
  int queue[$];
  longint first;
  longint last;
  int demand_at[longint];
  int alloc_at[longint];
  int dead_at[longint];
  int pop_at[longint];
  bit postponed_at[longint];
  model_occupancy.delete();
  model_pushes.delete();
  for (int e = 0; e < YD_ALLOC_ENTRIES; e++) begin
    counter[e] = 0;
    waiting[e] = 0;
    model_postponed[e] = 0;
    model_longest_wait[e] = 0;
    model_closes[e] = 0;
    model_discarded[e] = 0;
  end
  foreach (routed_log[i]) demand_at[routed_log[i].cycle] = routed_log[i].routed.entry;
  foreach (update_log[i]) begin
    if (update_log[i].update.cause == YD_UPD_ALLOC)
      alloc_at[update_log[i].cycle] = update_log[i].update.entry;
    if (update_log[i].update.cause == YD_UPD_DEAD)
      dead_at[update_log[i].cycle] = update_log[i].update.entry;
  end
  foreach (snap_log[i]) pop_at[snap_log[i].cycle] = snap_log[i].snap.entry;
  foreach (postponed_log[i]) postponed_at[postponed_log[i]] = 1'b1;
  if (routed_log.size() == 0) return;
  first = routed_log[0].cycle;
  last  = cycle;
  for (longint c = first; c < last; c++) begin
    int start;
    bit push;
    bit postpone;
    int entry;
    start = queue.size();
    model_occupancy[c] = start;
    push = 1'b0;
    postpone = 1'b0;
    entry = -1;

    // Demand of the cycle on its entry
    if (demand_at.exists(c)) begin
      entry = demand_at[c];
      if (alloc_at.exists(c - 1) && alloc_at[c-1] == entry) begin
        counter[entry] = 0;
        waiting[entry] = 0;
      end
      if (dead_at.exists(c) && dead_at[c] == entry) begin
        counter[entry] = 0;
        waiting[entry] = 0;
      end else begin
        counter[entry]++;
        if (counter[entry] >= int'(epoch_len_at(c))) begin
          if (start < YD_EVAL_QUEUE_DEPTH) begin
            push = 1'b1;
            counter[entry] = 0;
            waiting[entry] = 0;
            model_closes[entry]++;
          end else begin
            postpone = 1'b1;
            counter[entry] = epoch_len_at(c);
            waiting[entry]++;
            model_postponed[entry]++;
            if (waiting[entry] > model_longest_wait[entry])
              model_longest_wait[entry] = waiting[entry];
          end
        end
      end
    end
    if (postpone != postponed_at.exists(c)) begin
      fail($sformatf(
           "%s: cycle %0d: postponement strobe %b, queue replay expects %b (%0d queued)",
           what,
           c,
           postponed_at.exists(
               c
           ),
           postpone,
           start
           ));
    end

    // Hand-over from the front of the queue
    if (pop_at.exists(c)) begin
      if (queue.size() == 0)
        fail($sformatf("%s: cycle %0d: snapshot handed over from an empty queue", what, c));
      if (queue[0] != pop_at[c]) begin
        fail($sformatf(
             "%s: cycle %0d: snapshot of entry %0d handed over, queue replay expects entry %0d",
             what,
             c,
             pop_at[c],
             queue[0]
             ));
      end
      void'(queue.pop_front());
    end

    // Push at the end of the cycle, then dead-reset discards
    if (push) begin
      queue.push_back(entry);
      model_pushes.push_back('{cycle: c, entry: entry});
    end
    if (dead_at.exists(c)) begin
      for (int q = queue.size() - 1; q >= 0; q--) begin
        if (queue[q] == dead_at[c]) begin
          queue.delete(q);
          model_discarded[dead_at[c]]++;
        end
      end
    end
  end
endfunction

// Every snapshot handed over gives one EPOCH change of its entry within six cycles
function automatic void check_snapshots_evaluated(string what);
  bit taken[int];
  foreach (snap_log[i]) begin
    bit found;
    found = 1'b0;
    foreach (update_log[u]) begin
      if (!taken.exists(
              u
          ) && update_log[u].update.cause == YD_UPD_EPOCH && update_log[u].update.entry ==
              snap_log[i].snap.entry && update_log[u].cycle >= snap_log[i].cycle &&
              update_log[u].cycle <= snap_log[i].cycle + 6) begin
        taken[u] = 1'b1;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf(
           "%s: snapshot of entry %0d handed over in cycle %0d gave no EPOCH change",
           what,
           snap_log[i].snap.entry,
           snap_log[i].cycle
           ));
    end
  end
endfunction

// Steady-state stride trigger: exactly one candidate, at degree x stride
task automatic test_o1_stride_steady();
  yd_pc_t pc;
  yd_pc_t pc_huge;
  yd_line_t line;
  yd_line_t line_huge;
  yd_stride_ref stride_table[128];
  int checked;
  begin_test(80_000);
  pc = pc_for_hash(10'h1a4, 0);
  pc_huge = pc_for_hash(10'h0b7, 3);
  line = 50'h3_0000;
  line_huge = 50'h7_8000;

  // UI walk, then IA walk, then a walk on a 2 MB page
  set_epoch_len(255);
  for (int i = 0; i < 48; i++) begin
    line = line_add(line, 2);
    send(pc, line, 7);
  end
  wait_sent(20);
  set_epoch_len(16);
  train_to_ia(pc, line, 2, 2);
  set_epoch_len(255);
  for (int i = 0; i < 48; i++) begin
    line = line_add(line, 2);
    send(pc, line, 7);
  end
  for (int i = 0; i < 48; i++) begin
    line_huge = line_add(line_huge, 5);
    send(pc_huge, line_huge, 7, 1'b1);
  end
  wait_sent(30);
  void'(check_stride_replay("stride walks"));

  // Classify triggers with the training rules; a steady one must push exactly one candidate
  checked = 0;
  foreach (routed_log[i]) begin
    yd_routed_t routed;
    int unsigned index;
    int unsigned degree;
    longint offsets[$];
    bit steady;
    int seen;
    routed = routed_log[i].routed;
    if (!routed.route.eng[YD_ENG_STRIDE].train) continue;
    index  = routed.demand.pc_hash[6:0];
    degree = routed.route.eng[YD_ENG_STRIDE].degree;
    if (stride_table[index] == null) stride_table[index] = new();
    steady = stride_table[index].valid && stride_table[index].tag == routed.demand.pc[31:0] &&
          stride_table[index].conf == 3 && stride_table[index].generated == int'(degree) &&
          int'($signed(
        16'(routed.demand.line[15:0] - stride_table[index].last)
    )) == stride_table[index].stride && same_page(
        routed.demand.line,
        line_add(
            routed.demand.line, longint'(degree) * stride_table[index].stride
        ),
        routed.demand.huge
    );
    stride_table[index].train(routed.demand.pc, routed.demand.line, routed.demand.huge, degree,
                              offsets, routed_log[i].train_drop);
    if (!steady || routed_log[i].train_drop) continue;
    seen = 0;
    foreach (cand_log[c]) begin
      if (cand_log[c].cand.trigger == routed.demand.line &&
            cand_log[c].cand.pc_hash == routed.demand.pc_hash) begin
        seen++;
        if (cand_log[c].cycle != routed_log[i].cycle + 1) begin
          fail($sformatf(
               "steady trigger %h: candidate in cycle n+%0d, expected n+3",
               routed.demand.line,
               cand_log[c].cycle - routed_log[i].cycle + 2
               ));
        end
        if (longint'(cand_log[c].cand.offset) != longint'(degree) * stride_table[index].stride) begin
          fail($sformatf(
               "steady trigger %h pushed offset %0d, expected %0d",
               routed.demand.line,
               cand_log[c].cand.offset,
               longint'(degree) * stride_table[index].stride
               ));
        end
      end
    end
    if (seen != 1) begin
      fail($sformatf(
           "steady trigger %h (degree %0d) pushed %0d candidates", routed.demand.line, degree, seen
           ));
    end
    checked++;
  end
  note($sformatf("%0d steady-state triggers pushed exactly one candidate each, in n+3", checked));
  if (checked < 100) fail($sformatf("only %0d steady-state triggers were checked", checked));
endtask

// Column walk, 16-line stride on 4 KB pages: IA held for 20 epochs, no dead reset
task automatic test_o2_column_walk();
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t line;
  longint ia_cycle;
  int epochs;
  begin_test(80_000);
  pc = pc_for_hash(10'h2f0, 0);
  pc_hash = pc_fold(pc);
  line = line_add(50'h5_0000, -16);
  set_epoch_len(16);

  // DEAD_THRESHOLD 4 is one above the dead counter's peak of 3 on this walk, so a
  // miscount shows as a dead reset
  reg_write(YD_REG_DEAD, 4);
  train_to_ia(pc, line, 16, 0, 10);
  ia_cycle = cycle;
  for (int i = 0; i < 20 * 16; i++) begin
    line = line_add(line, 16);
    send(pc, line, 9);
  end
  wait_sent(30);

  if (count_updates(pc_hash, YD_UPD_DEAD) != 0) fail("dead reset on the column walk");
  epochs = 0;
  foreach (update_log[i]) begin
    if (update_log[i].cycle < ia_cycle || update_log[i].update.pc_hash != pc_hash) continue;
    if (update_log[i].update.cause != YD_UPD_EPOCH) fail("state change other than an epoch result");
    if (!state_is_ia(update_log[i].update.new_state[YD_ENG_STRIDE])) begin
      fail($sformatf(
           "stride left IA at epoch %0d: %s",
           epochs + 1,
           state_text(
               update_log[i].update.new_state[YD_ENG_STRIDE]
           )
           ));
    end
    epochs++;
  end
  note($sformatf(
       "stride held IA over %0d epochs, final %s",
       epochs,
       state_text(
           state_of(pc_hash, YD_ENG_STRIDE)
       )
       ));
  if (epochs < 20) fail($sformatf("only %0d epochs closed after IA", epochs));
  void'(check_stride_replay("column walk"));
endtask

// Accept a prefetch only once its line has been demanded, so no confirmation can count
bit token_feeder_stop;
task automatic feed_tokens_after_demand();
  longint seen[yd_line_t];
  int next;
  next = 0;
  token_feeder_stop = 1'b0;
  while (!token_feeder_stop) begin
    @(negedge clk);
    while (next < obs_log.size()) begin
      seen[obs_log[next].obs.line] = obs_log[next].cycle;
      next++;
    end
    if (pf_valid && u_sink.tokens == 0 && seen.exists(pf.line) && cycle - seen[pf.line] >= 3) begin
      u_sink.add_tokens(1);
    end
  end
endtask

// A blocked engine on a PC with no IA engine stays blocked for exactly nine epoch closes
task automatic test_o3_blocked_nine();
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t line;
  longint block_cycle;
  yd_state_e expected;
  int closes;
  begin_test(80_000);
  pc = pc_for_hash(10'h0e7, 0);
  pc_hash = pc_fold(pc);
  line = 50'h6_0000;
  set_epoch_len(16);
  use_tokens(0);
  fork
    feed_tokens_after_demand();
    begin
      // Walk until the stride engine is blocked
      block_cycle = -1;
      for (int group = 0; group < 4 && block_cycle < 0; group++) begin
        for (int i = 0; i < 16; i++) begin
          line = line_add(line, 1);
          send(pc, line, 7);
        end
        wait_sent(16);
        foreach (update_log[u]) begin
          if (update_log[u].update.pc_hash == pc_hash && update_log[u].update.cause == YD_UPD_EPOCH &&
                update_log[u].update.new_state[YD_ENG_STRIDE] == YD_ST_IB8) begin
            if (update_log[u].update.old_state[YD_ENG_STRIDE] != YD_ST_UI)
              fail("IB-8 not reached from UI");
            block_cycle = update_log[u].cycle;
          end
        end
      end
      if (block_cycle < 0) fail("stride engine never blocked");

      // Ten more epochs of demands
      for (int i = 0; i < 10 * 16; i++) begin
        line = line_add(line, 1);
        send(pc, line, 7);
      end
      wait_sent(16);
      token_feeder_stop = 1'b1;
    end
  join

  // IB-8 then seven, six, ..., zero, then UI at the ninth close; never an IA engine
  closes = 0;
  foreach (update_log[u]) begin
    if (update_log[u].update.pc_hash != pc_hash) continue;
    for (int g = 0; g < YD_NUM_ENGINES; g++) begin
      if (state_is_ia(
              update_log[u].update.old_state[g]
          ) || state_is_ia(
              update_log[u].update.new_state[g]
          )) begin
        fail("an engine of the PC became IA");
      end
    end
    if (update_log[u].cycle <= block_cycle || closes >= 9) continue;
    if (update_log[u].update.cause != YD_UPD_EPOCH) fail("state change other than an epoch result");
    closes++;
    expected = closes < 9 ? yd_state_e'(5'h10 | 5'(8 - closes)) : YD_ST_UI;
    if (update_log[u].update.new_state[YD_ENG_STRIDE] != expected) begin
      fail($sformatf(
           "close %0d after blocking: stride %s, expected %s",
           closes,
           state_text(
               update_log[u].update.new_state[YD_ENG_STRIDE]
           ),
           state_text(
               expected
           )
           ));
    end
  end
  if (closes != 9) fail($sformatf("only %0d closes after blocking", closes));
  note("stride blocked from IB-8 for nine closes, UI at the ninth");
endtask

// Queue overflow: the dropped line is neither confirmed nor filtered afterwards
task automatic test_o5_queue_overflow();
  yd_pc_t pc;
  yd_pc_t pc_b;
  yd_pc_t pc_c;
  yd_pc_hash_t pc_hash;
  yd_line_t base;
  yd_line_t pair[9];
  yd_line_t survivors[$];
  yd_line_t dropped[$];
  yd_line_t issued_expected[$];
  yd_line_t confirm_lines[$];
  snap_log_t snaps[$];
  int invalidates;
  int issued_before;
  bit stop;
  begin_test(60_000);
  pc = pc_for_hash(10'h311, 0);
  pc_b = pc_for_hash(10'h3a2, 0);
  pc_c = pc_for_hash(10'h3b3, 0);
  pc_hash = pc_fold(pc);
  base = 50'h7_0000;
  for (int k = 1; k <= 8; k++) pair[k] = line_add(base, 1024 * k + 7 * k);
  set_epoch_len(255);
  use_tokens(0);
  invalidates = 0;
  stop = 1'b0;
  fork
    while (!stop) begin
      @(posedge clk);
      if (!in_reset && u_dut.u_pf_queue.invalidate_valid === 1'b1) invalidates++;
    end
    begin
      // Warm-up and eight jump/match pairs: 36 survivors with the issue port closed
      for (int i = 0; i < 4; i++) send(pc, line_add(base, i), 9);
      for (int k = 1; k <= 8; k++) begin
        send(pc, pair[k], 9);
        send(pc, line_add(pair[k], 1), 9);
      end
      wait_sent(30);
      stop = 1'b1;
    end
  join
  for (int i = 3; i <= 6; i++) survivors.push_back(line_add(base, i));
  for (int k = 1; k <= 8; k++)
    for (int i = 1; i <= 4; i++) survivors.push_back(line_add(pair[k], i));
  if (cand_log.size() != survivors.size())
    fail($sformatf("%0d candidates, expected 36", cand_log.size()));
  foreach (cand_log[i]) begin
    if (line_add(cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset)) != survivors[i]) begin
      fail($sformatf("candidate %0d is not line %h", i, survivors[i]));
    end
  end
  if (pf_log.size() != 0) fail("a prefetch was accepted with ready low");

  // The output register keeps the first, the queue 32; three pushes drop the oldest three
  for (int i = 1; i <= 3; i++) dropped.push_back(survivors[i]);
  issued_expected.push_back(survivors[0]);
  for (int i = 4; i < survivors.size(); i++) issued_expected.push_back(survivors[i]);
  if (invalidates != 3) fail($sformatf("%0d queue drops, expected 3", invalidates));
  set_ready(100);
  wait_cycles(60);
  if (pf_log.size() != issued_expected.size()) begin
    fail($sformatf("%0d prefetches drained, expected %0d", pf_log.size(), issued_expected.size()));
  end
  foreach (issued_expected[i]) begin
    if (pf_log[i].req.line != issued_expected[i]) begin
      fail($sformatf(
           "prefetch %0d is line %h, expected %h", i, pf_log[i].req.line, issued_expected[i]));
    end
  end

  // Demands of the dropped lines and of issued controls, with the stride engine off
  reg_write(YD_REG_CTRL, 32'h2D);
  confirm_lines = '{
      dropped[0],
      line_add(pair[1], 2),
      dropped[1],
      line_add(pair[2], 2),
      dropped[2],
      line_add(pair[3], 3)
  };
  foreach (confirm_lines[i]) send(pc, confirm_lines[i], 9);
  wait_sent(10);
  set_epoch_len(16);
  send(pc, 50'h7_F000, 9);
  wait_sent(20);
  snaps_of(pc_hash, snaps);
  if (snaps.size() != 1) fail($sformatf("%0d snapshots of the PC, expected 1", snaps.size()));
  if (snaps[0].snap.issued[YD_ENG_STRIDE] != 33 || snaps[0].snap.confirmed[YD_ENG_STRIDE] != 3) begin
    fail($sformatf(
         "snapshot issued %0d confirmed %0d, expected 33 and 3 (dropped lines confirmed?)",
         snaps[0].snap.issued[YD_ENG_STRIDE],
         snaps[0].snap.confirmed[YD_ENG_STRIDE]
         ));
  end

  // New candidates: the dropped lines pass the filter, the issued lines do not
  reg_write(YD_REG_CTRL, 32'h2F);
  issued_before = pf_log.size();
  for (int i = 1; i <= 3; i++) send(pc_b, line_add(base, i), 9);
  wait_sent(30);
  for (int d = 0; d < 3; d++) begin
    bit found;
    found = 1'b0;
    for (int i = issued_before; i < pf_log.size(); i++)
    if (pf_log[i].req.line == dropped[d]) found = 1'b1;
    if (!found) fail($sformatf("dropped line %h filtered by a stale entry", dropped[d]));
  end
  issued_before = pf_log.size();
  send(pc_c, line_add(pair[1], -1), 9);
  send(pc_c, pair[1], 9);
  send(pc_c, line_add(pair[1], 1), 9);
  wait_sent(30);
  for (int i = issued_before; i < pf_log.size(); i++) begin
    for (int j = 2; j <= 4; j++) begin
      if (pf_log[i].req.line == line_add(pair[1], j)) begin
        fail($sformatf("line %h issued again while its sandbox entry lives", pf_log[i].req.line));
      end
    end
  end
  note("dropped lines neither confirmed nor filtered; live lines filtered");
endtask

// Stride walks of several PCs over shared lines
function automatic void send_overlapping_walks(int unsigned records, int unsigned idle_max,
                                               yd_line_t region, int unsigned span);
  yd_pc_t pcs[6];
  int strides[6];
  yd_line_t position[6];
  strides = '{1, 2, 3, -1, -2, 5};
  for (int p = 0; p < 6; p++) begin
    pcs[p] = pc_for_hash(10'(10'h150 + 17 * p), p);
    position[p] = line_add(region, $urandom % span);
  end
  for (int i = 0; i < int'(records); i++) begin
    int p;
    p = $urandom % 6;
    position[p] = line_add(position[p], strides[p]);
    if (position[p] < region || position[p] >= line_add(region, span)) begin
      position[p] = line_add(region, $urandom % span);
    end
    send(pcs[p], position[p], $urandom % (idle_max + 1));
  end
endfunction

// A line issued twice must have had its entry replaced in between: a candidate of another
// line of its sandbox set and a new candidate of the line itself after the first issue
function automatic void check_reissues(string what);
  longint last_issue[yd_line_t];
  int reissues;
  reissues = 0;
  foreach (pf_log[i]) begin
    yd_line_t line;
    line = pf_log[i].req.line;
    if (last_issue.exists(line)) begin
      bit other;
      bit again;
      other = 1'b0;
      again = 1'b0;
      foreach (cand_log[c]) begin
        yd_line_t cand_line;
        if (cand_log[c].cycle < last_issue[line] - 8 || cand_log[c].cycle > pf_log[i].cycle)
          continue;
        cand_line = line_add(cand_log[c].cand.trigger, longint'(cand_log[c].cand.offset));
        if (cand_line == line) again = 1'b1;
        else if (cand_line[5:0] == line[5:0]) other = 1'b1;
      end
      if (!other || !again) begin
        fail($sformatf(
             "%s: line %h issued in cycles %0d and %0d while its sandbox entry lived",
             what,
             line,
             last_issue[line],
             pf_log[i].cycle
             ));
      end
      reissues++;
    end
    last_issue[line] = pf_log[i].cycle;
  end
  note($sformatf("%s: %0d prefetches, %0d legal re-issues", what, pf_log.size(), reissues));
endfunction

// Long backpressure: the drained queue holds no line twice, and no line is issued twice
// while its sandbox entry lives
task automatic test_l3_pinning_backpressure();
  begin_test(200_000);

  // Bypass keeps every PC training: without it the PCs are blocked once their
  // prefetches, all demanded while still queued, earn no confirmations
  reg_write(YD_REG_CTRL, 32'h3F);
  for (int round = 0; round < 4; round++) begin
    int first;
    int idle;
    bit lines [yd_line_t];
    set_ready(0);
    send_overlapping_walks(2500, 2, line_add(50'h9_0000, 4096 * round), 256);
    wait_sent(40);
    first = pf_log.size();
    set_ready(100);
    idle = 0;
    while (idle < 20) begin
      @(negedge clk);
      idle = pf_valid ? 0 : idle + 1;
    end
    for (int i = first; i < pf_log.size(); i++) begin
      if (lines.exists(pf_log[i].req.line))
        fail($sformatf("line %h drained twice", pf_log[i].req.line));
      lines[pf_log[i].req.line] = 1'b1;
    end
    note($sformatf(
         "round %0d: %0d distinct lines drained after backpressure, %0d candidates so far",
         round,
         pf_log.size() - first,
         cand_log.size()
         ));
    if (pf_log.size() - first < 30) fail("queue was not filled by the backpressure round");
  end

  // Run the stride engine alone, so only its lines compete for the two sets
  reg_write(YD_REG_CTRL, 32'h32);

  // Stride 32 walks on 2 MB pages put every line into two sandbox sets, which fill with
  // pinned entries
  begin
    int first;
    int idle;
    int pinned_drops;
    bit stop;
    bit lines[yd_line_t];
    set_ready(0);
    pinned_drops = 0;
    stop = 1'b0;
    fork
      while (!stop) begin
        @(posedge clk);
        if (!in_reset && u_dut.u_sandbox.evt_filter_pinned_o === 1'b1) pinned_drops++;
      end
      begin
        for (int i = 0; i < 30; i++) begin
          for (int p = 0; p < 4; p++) begin
            send(pc_for_hash(10'(10'h260 + 9 * p), 0), line_add(50'h80_0005 + 50'h8000 * p, 32 * i),
                 1, 1'b1);
          end
        end
        wait_sent(40);
        stop = 1'b1;
      end
    join
    first = pf_log.size();
    set_ready(100);
    idle = 0;
    while (idle < 20) begin
      @(negedge clk);
      idle = pf_valid ? 0 : idle + 1;
    end
    for (int i = first; i < pf_log.size(); i++) begin
      if (lines.exists(pf_log[i].req.line))
        fail($sformatf("line %h drained twice", pf_log[i].req.line));
      lines[pf_log[i].req.line] = 1'b1;
    end
    note($sformatf(
         "pinned sets: %0d candidates dropped on fully pinned sets, %0d lines drained",
         pinned_drops,
         pf_log.size() - first
         ));
    if (pinned_drops == 0) fail("no set was ever fully pinned");
    if (pf_log.size() - first > 2 * YD_SB_WAYS) fail("more lines queued than two sets can pin");
  end

  // Partial backpressure with traffic running
  set_ready(15);
  send_overlapping_walks(8000, 1, 50'h9_8000, 512);
  wait_sent(40);
  set_ready(100);
  wait_cycles(100);
  check_reissues("pinning");
  void'(check_stride_replay("pinning"));
endtask

// Epoch length 16 with 64 PCs: every close is evaluated and none starves
task automatic test_l4_min_epoch();
  yd_pc_t pcs[64];
  yd_line_t lines[64];
  int demands[YD_ALLOC_ENTRIES];
  int worst_wait;
  int postponed;
  begin_test(120_000);
  for (int k = 0; k < 64; k++) begin
    pcs[k]   = pc_for_hash(10'(k), 0);
    lines[k] = line_add(50'h50_0000, 4096 * k);
  end
  set_epoch_len(16);

  // Lockstep round robin, then random order; even PCs walk a stride, odd ones jump
  for (int round = 0; round < 16 * 6; round++) begin
    for (int k = 0; k < 64; k++) begin
      lines[k] = line_add(lines[k], k % 2 == 0 ? 1 : 97);
      send(pcs[k], lines[k], 0);
    end
  end
  for (int i = 0; i < 6000; i++) begin
    int k;
    k = $urandom % 64;
    lines[k] = line_add(lines[k], k % 2 == 0 ? 1 : 97);
    send(pcs[k], lines[k], $urandom % 2);
  end
  wait_sent(60);

  replay_epoch_queue("min epoch");
  check_snapshots_evaluated("min epoch");
  if (model_pushes.size() != snap_log.size()) begin
    fail($sformatf("%0d closes queued, %0d handed over", model_pushes.size(), snap_log.size()));
  end
  foreach (demands[e]) demands[e] = 0;
  foreach (routed_log[i]) demands[routed_log[i].routed.entry]++;
  worst_wait = 0;
  postponed  = 0;
  for (int e = 0; e < YD_ALLOC_ENTRIES; e++) begin
    postponed += model_postponed[e];
    if (model_longest_wait[e] > worst_wait) worst_wait = model_longest_wait[e];
    if (demands[e] >= 32 && model_closes[e] < demands[e] / 32) begin
      fail($sformatf("entry %0d: %0d closes for %0d demands", e, model_closes[e], demands[e]));
    end
    if (model_longest_wait[e] > 16) begin
      fail($sformatf("entry %0d waited %0d demands for a close", e, model_longest_wait[e]));
    end
  end
  note($sformatf(
       {
         "%0d closes evaluated, %0d postponements, longest wait %0d demands, ", "%0d entries"
       },
       snap_log.size(),
       postponed,
       worst_wait,
       YD_ALLOC_ENTRIES
       ));
  if (postponed == 0) fail("the evaluation queue never filled");
endtask

// Dead reset while the evaluation queue is full: the PC's queued snapshot is discarded
task automatic test_b5_dead_full_queue();
  yd_pc_t pc_x;
  yd_pc_hash_t hash_x;
  yd_pc_t fillers[15];
  yd_line_t line_x;
  yd_line_t filler_line[15];
  int entry_x;
  longint dead_cycle;
  bit queued;
  begin_test(60_000);
  pc_x   = pc_for_hash(10'h045, 0);
  hash_x = pc_fold(pc_x);
  line_x = 50'hA_0000;
  for (int f = 0; f < 15; f++) begin
    int set;
    set = f < 5 ? f : f + 1;
    fillers[f] = pc_for_hash(10'(set), 1);
    filler_line[f] = line_add(50'hB_0000, 100_000 * f);
  end

  // The PC reaches IA through epochs of 16
  set_epoch_len(16);
  train_to_ia(pc_x, line_x, 1, 0);
  entry_x = entry_of(hash_x);

  // Counters set up without closes: fillers at 20 demands, the PC at 21 with dead counter 20
  set_epoch_len(255);
  reg_write(YD_REG_DEAD, 255);
  for (int k = 1; k <= 21; k++) send(pc_x, {line_x[49:16] + 34'(k), line_x[15:0]}, 9);
  for (int i = 0; i < 20; i++) begin
    for (int f = 0; f < 15; f++) begin
      filler_line[f] = line_add(filler_line[f], 97);
      send(fillers[f], filler_line[f], 0);
    end
  end
  wait_sent(20);

  // Burst: closes fill the queue, the PC's close is queued, its third demand fires the reset
  set_epoch_len(16);
  reg_write(YD_REG_DEAD, 23);
  wait_cycles(4);
  for (int f = 0; f < 6; f++) send(fillers[f], line_add(filler_line[f], 97), 0);
  send(pc_x, {line_x[49:16] + 34'd101, line_x[15:0]}, 0);
  for (int f = 6; f < 13; f++) send(fillers[f], line_add(filler_line[f], 97), 0);
  send(pc_x, {line_x[49:16] + 34'd102, line_x[15:0]}, 0);
  send(fillers[13], line_add(filler_line[13], 97), 0);
  send(pc_x, {line_x[49:16] + 34'd103, line_x[15:0]}, 0);
  wait_sent(60);

  // The queue replay must agree with the design before it can say the queue was full
  replay_epoch_queue("dead reset");
  dead_cycle = -1;
  foreach (update_log[u]) begin
    if (update_log[u].update.cause == YD_UPD_DEAD && update_log[u].update.pc_hash == hash_x) begin
      dead_cycle = update_log[u].cycle;
    end
  end
  if (dead_cycle < 0) fail("no dead reset of the PC");
  if (!model_occupancy.exists(
          dead_cycle
      ) || model_occupancy[dead_cycle] != YD_EVAL_QUEUE_DEPTH) begin
    fail($sformatf(
         "evaluation queue held %0d snapshots at the dead reset, not full",
         model_occupancy.exists(
             dead_cycle
         ) ? model_occupancy[dead_cycle] : -1
         ));
  end
  queued = 1'b0;
  foreach (model_pushes[p])
    if (model_pushes[p].entry == entry_x && model_pushes[p].cycle > dead_cycle - 12) queued = 1'b1;
  if (!queued || model_discarded[entry_x] != 1)
    fail("the PC's snapshot was not queued at the dead reset");
  foreach (snap_log[i]) begin
    if (snap_log[i].cycle >= dead_cycle - 12 && snap_log[i].snap.entry == entry_x) begin
      fail($sformatf("snapshot of the dead-reset entry handed over in cycle %0d", snap_log[i].cycle
           ));
    end
  end
  foreach (update_log[u]) begin
    if (update_log[u].cycle > dead_cycle - 12 && update_log[u].update.cause == YD_UPD_EPOCH &&
          update_log[u].update.entry == entry_x) begin
      fail($sformatf("epoch result of the dead-reset entry in cycle %0d", update_log[u].cycle));
    end
  end
  check_snapshots_evaluated("dead reset");
  note($sformatf(
       "dead reset in cycle %0d with 8 snapshots queued; the PC's snapshot discarded", dead_cycle));
endtask

// The first candidate of a trigger, pushed in n+3 of the trigger record, and a record two
// cycles after the trigger: the record's confirmation compare meets the candidate's insert
function automatic void check_meets_insert(longint trigger_cycle, longint record_cycle,
                                           yd_line_t line, string what);
  bit pushed;
  pushed = 1'b0;
  foreach (cand_log[i]) begin
    if (cand_log[i].cycle == trigger_cycle + 3 && line_add(
            cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset)
        ) == line) begin
      pushed = 1'b1;
    end
  end
  if (record_cycle != trigger_cycle + 2)
    fail($sformatf("%s: record not two cycles after the trigger", what));
  if (!pushed)
    fail($sformatf("%s: first candidate not pushed in n+3, so its insert is not in n+4", what));
endfunction

// A demand meeting the insert of its own candidate: used, no confirmation counted. A demand
// of another PC meeting an insert misses and leaves the entry unused.
task automatic test_confirm_on_insert();
  yd_pc_t pc;
  yd_pc_t pc_other;
  yd_pc_t pc_fill;
  yd_pc_hash_t pc_hash;
  yd_line_t w;
  yd_line_t jump;
  routed_log_t demands[$];
  longint confirm_cycles[$];
  longint issue_cycles[$];
  snap_log_t snaps[$];
  yd_line_t none[$];
  int unsigned issued;
  int unsigned confirmed;
  int unsigned halvings;
  longint other_cycle;
  begin_test(40_000);
  pc = pc_for_hash(10'h1f1, 0);
  pc_other = pc_for_hash(10'h0e3, 0);
  pc_fill = pc_for_hash(10'h2e2, 0);
  pc_hash = pc_fold(pc);
  w = 50'h9_0008;
  jump = 50'h9_4008;
  set_epoch_len(32);

  // Same PC: trigger in cycle n, demand of the first candidate's line in n+2
  send(pc, w, 0);
  send(pc, line_add(w, 1), 9);
  send(pc, line_add(w, 2), 9);
  send(pc, line_add(w, 3), 1);

  // Controls that count
  send(pc, line_add(w, 4), 19);
  send(pc, line_add(w, 5), 9);
  send(pc, line_add(w, 6), 9);

  // Other PC: a jump starts a burst in n, the other PC demands its first line in n+2
  send(pc, jump, 9);
  send(pc_other, line_add(jump, 1), 1);

  // Once the intake history has moved on, both lines again from the PC: the first was
  // used in its insert cycle, the second is still unused
  for (int i = 0; i < 16; i++) send(pc_fill, line_add(50'hA_0000, 977 * i), 0);
  send(pc, line_add(w, 3), 5);
  send(pc, line_add(jump, 1), 9);
  for (int i = 1; i <= 22; i++) send(pc, line_add(50'hB_0000, 1000 * i), 9);
  wait_sent(30);

  demands_of(pc_hash, demands);
  if (demands.size() != 32) fail($sformatf("%0d demands of the PC", demands.size()));
  check_meets_insert(demands[2].cycle - 2, demands[3].cycle - 2, line_add(w, 3), "same PC");
  other_cycle = -1;
  foreach (routed_log[i]) begin
    if (routed_log[i].routed.demand.pc_hash == pc_fold(pc_other))
      other_cycle = routed_log[i].cycle - 2;
  end
  check_meets_insert(demands[7].cycle - 2, other_cycle, line_add(jump, 1), "other PC");
  if (accepted_by(
          line_add(w, 3), demands[8].cycle - 1
      ) < 0 || accepted_by(
          line_add(jump, 1), demands[9].cycle - 1
      ) < 0) begin
    fail("lines not issued before their second demand, so the check could not fail");
  end

  // Expected counts: the controls and the line the other PC met; not the same-PC line
  predict_confirms(pc_hash, confirm_cycles, none);
  issue_report_cycles(issue_cycles);
  predict_counts(issue_cycles, confirm_cycles, 0, demands[31].cycle, issued, confirmed, halvings);
  snaps_of(pc_hash, snaps);
  if (snaps.size() != 1) fail($sformatf("%0d snapshots of the PC", snaps.size()));
  note($sformatf(
       "snapshot issued %0d confirmed %0d, expected %0d and %0d",
       snaps[0].snap.issued[YD_ENG_STRIDE],
       snaps[0].snap.confirmed[YD_ENG_STRIDE],
       issued,
       confirmed
       ));
  if (confirmed != 4) fail($sformatf("%0d confirmations expected, stimulus is off", confirmed));
  if (snaps[0].snap.confirmed[YD_ENG_STRIDE] != confirmed || snaps[0].snap.issued[YD_ENG_STRIDE] != issued) begin
    fail("confirmed or issued count differs from the insert-before-confirmation rule");
  end
endtask

// A sample entry evicted while its prefetches wait: their reports are not charged to the
// PC that took the entry
task automatic test_sample_evicted();
  yd_pc_t pc_a;
  yd_pc_t others[4];
  yd_pc_hash_t hash_a;
  yd_pc_hash_t hash_n;
  yd_line_t w;
  int entry_a;
  snap_log_t snaps[$];
  bit taken;
  begin_test(40_000);
  pc_a = pc_for_hash(10'h007, 0);
  for (int i = 0; i < 4; i++) others[i] = pc_for_hash(10'(10'h017 + 16 * i), 0);
  hash_a = pc_fold(pc_a);
  hash_n = pc_fold(others[3]);
  w = 50'hC_0000;
  set_epoch_len(16);

  // Four prefetches of the PC wait with the issue port closed
  use_tokens(0);
  for (int i = 0; i < 4; i++) send(pc_a, line_add(w, i), 9);
  wait_sent(20);
  entry_a = entry_of(hash_a);
  if (entry_a < 0) fail("PC not allocated");

  // Three more PCs fill the set, the fourth takes the PC's entry. One waiting prefetch is
  // accepted in n+2 of that demand, the cycle in which the sample entry changes hands.
  for (int i = 0; i < 4; i++) send(others[i], line_add(50'hD_0000, 5000 * i), 9);
  while (!(obs.valid && obs.pc == others[3])) @(negedge clk);
  @(negedge clk);
  u_sink.add_tokens(1);
  wait_sent(10);
  if (pf_log.size() != 1 || pf_log[0].cycle != routed_log[routed_log.size()-1].cycle) begin
    fail("prefetch not accepted in the cycle the sample entry changed hands");
  end
  taken = 1'b0;
  foreach (update_log[u]) begin
    if (update_log[u].update.cause == YD_UPD_ALLOC && update_log[u].update.pc_hash == hash_n &&
          update_log[u].update.entry == entry_a) begin
      taken = 1'b1;
    end
  end
  if (!taken) fail("the new PC did not take the evicted entry");

  // The other prefetches issue now; their reports find no entry either
  set_ready(100);
  wait_cycles(30);
  if (pf_log.size() != 4) fail($sformatf("%0d prefetches issued, expected 4", pf_log.size()));

  // The new PC demands the issued lines and closes its epoch
  use_tokens(0);
  for (int i = 4; i <= 6; i++) send(others[3], line_add(w, i), 9);
  for (int i = 1; i <= 12; i++) send(others[3], line_add(50'hE_0000, 3000 * i), 9);
  wait_sent(20);
  snaps_of(hash_n, snaps);
  if (snaps.size() != 1 || snaps[0].snap.entry != entry_a) fail("no snapshot of the new PC");
  for (int g = 0; g < YD_NUM_ENGINES; g++) begin
    if (snaps[0].snap.issued[g] != 0 || snaps[0].snap.confirmed[g] != 0) begin
      fail($sformatf(
           "new PC charged: engine %0d issued %0d confirmed %0d",
           g,
           snaps[0].snap.issued[g],
           snaps[0].snap.confirmed[g]
           ));
    end
  end

  // The old PC comes back once the lines have left the intake history: only its own new
  // confirmations count
  for (int i = 0; i < YD_HISTORY_DEPTH; i++)
    send(pc_for_hash(10'h3f0, 0), line_add(50'h3_F000, 977 * i), 0);
  for (int i = 4; i <= 6; i++) send(pc_a, line_add(w, i), 9);
  for (int i = 1; i <= 13; i++) send(pc_a, line_add(50'hF_0000, 3000 * i), 9);
  wait_sent(20);
  snaps_of(hash_a, snaps);
  if (snaps.size() != 1) fail($sformatf("%0d snapshots of the returning PC", snaps.size()));
  if (snaps[0].snap.issued[YD_ENG_STRIDE] != 0 || snaps[0].snap.confirmed[YD_ENG_STRIDE] != 3) begin
    fail($sformatf(
         "returning PC: issued %0d confirmed %0d, expected 0 and 3",
         snaps[0].snap.issued[YD_ENG_STRIDE],
         snaps[0].snap.confirmed[YD_ENG_STRIDE]
         ));
  end
  note("reports of the evicted PC were not charged to the new PC");
endtask

// Counts the PC's engine holds now, from the logs since a cycle
function automatic void counts_now(yd_pc_hash_t pc_hash, longint from_cycle,
                                   output int unsigned issued, output int unsigned confirmed,
                                   output int unsigned halvings);
  longint confirm_cycles[$];
  longint issue_cycles[$];
  yd_line_t none[$];
  predict_confirms(pc_hash, confirm_cycles, none);
  issue_report_cycles(issue_cycles);
  predict_counts(issue_cycles, confirm_cycles, from_cycle, cycle + 1, issued, confirmed, halvings);
endfunction

// Counters halve mid-epoch and the verdict is still exact. Jump and match pairs give nine
// prefetches and then one, the match confirming one. Where the next halving falls on one of
// a burst's issues, the match is timed so that its confirmation lands in that cycle.
task automatic test_counter_saturation();
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t w;
  int demand;
  int pair;
  longint epoch_start;
  yd_state_e expected_state[2];
  int unsigned both_total;
  begin_test(100_000);
  pc = pc_for_hash(10'h14c, 0);
  pc_hash = pc_fold(pc);
  w = 50'h10_0000;
  reg_write(YD_REG_DEGREE, 9);
  set_epoch_len(100);
  expected_state = '{YD_ST_IA0, YD_ST_UI};
  epoch_start = 0;
  both_total = 0;

  // Warm-up: a stride of one reaches confidence 3
  for (int i = 0; i < 4; i++) send(pc, line_add(w, i), 19);
  demand = 4;
  pair   = 0;
  wait_sent(40);
  for (int epoch = 0; epoch < 2; epoch++) begin
    int unsigned issued;
    int unsigned confirmed;
    int unsigned halvings;
    int unsigned pb;
    snap_log_t snaps[$];
    routed_log_t demands[$];

    // Pairs up to the jump before the closing demand
    while (demand < 100 * epoch + 99) begin
      int unsigned next_halving;
      int unsigned match_idle;
      pair++;
      counts_now(pc_hash, epoch_start, issued, confirmed, halvings);
      next_halving = 256 - issued;
      match_idle   = next_halving >= 3 && next_halving <= 9 ? 1 + next_halving : 19;
      send(pc, line_add(w, 64 * pair), 0);
      demand++;
      if (demand == 100 * epoch + 99) break;
      send(pc, line_add(w, 64 * pair + 1), match_idle);
      demand++;
      wait_sent(40);
    end
    wait_sent(60);

    // Counts predicted from the issue handshakes and the confirming demands
    halvings_with_both = 0;
    counts_now(pc_hash, epoch_start, issued, confirmed, halvings);
    both_total += halvings_with_both;
    if (halvings == 0) fail($sformatf("epoch %0d: counters never halved", epoch));
    pb = (256 * confirmed) / issued + epoch;
    reg_write(YD_REG_THRESH, {7'd0, 9'd13, 7'd0, 9'(pb)});
    wait_cycles(4);

    // The closing demand, the match of the last jump
    send(pc, line_add(w, 64 * pair + 1), 0);
    demand++;
    wait_sent(20);
    demands_of(pc_hash, demands);
    snaps_of(pc_hash, snaps);
    if (snaps.size() != epoch + 1) fail($sformatf("epoch %0d: %0d snapshots", epoch, snaps.size()));
    note($sformatf(
         {
           "epoch %0d: snapshot issued %0d confirmed %0d, predicted %0d and %0d after ",
           "%0d halvings, PB %0d"
         },
         epoch,
         snaps[epoch].snap.issued[YD_ENG_STRIDE],
         snaps[epoch].snap.confirmed[YD_ENG_STRIDE],
         issued,
         confirmed,
         halvings,
         pb
         ));
    if (snaps[epoch].snap.issued[YD_ENG_STRIDE] != issued ||
          snaps[epoch].snap.confirmed[YD_ENG_STRIDE] != confirmed) begin
      fail($sformatf("epoch %0d: counts differ from the halving rule", epoch));
    end
    if (state_of(pc_hash, YD_ENG_STRIDE) != expected_state[epoch]) begin
      fail($sformatf(
           "epoch %0d: stride %s, expected %s",
           epoch,
           state_text(
               state_of(pc_hash, YD_ENG_STRIDE)
           ),
           state_text(
               expected_state[epoch]
           )
           ));
    end
    epoch_start = demands[demands.size()-1].cycle;
  end

  // At least one halving met an issued and a confirmed increment in one cycle
  note($sformatf(
       "%0d halvings with an issued and a confirmed increment in the same cycle", both_total));
  if (both_total == 0) fail("no halving met an issued and a confirmed increment in one cycle");
endtask

// Lines issued per page of a walk, counted from the page of its first demand
function automatic void count_per_page(int start_pf, yd_line_t first_page, int pages, int direction,
                                       int unsigned page_bits, ref int per_page[$]);
  per_page.delete();
  for (int p = 0; p < pages; p++) per_page.push_back(0);
  for (int i = start_pf; i < pf_log.size(); i++) begin
    longint p;
    p = direction * ((longint'(pf_log[i].req.line >> page_bits)) - longint'(first_page >> page_bits));
    if (p >= 0 && p < pages) per_page[p]++;
  end
endfunction

// No candidate leaves its trigger's page
function automatic void check_candidates_in_page(string what);
  foreach (cand_log[i]) begin
    if (!same_page(
            cand_log[i].cand.trigger,
            line_add(
                cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset)
            ),
            cand_log[i].cand.huge
        )) begin
      fail($sformatf("%s: candidate of trigger %h outside its page", what, cand_log[i].cand.trigger
           ));
    end
  end
endfunction

// Read one event counter, low half first
task automatic read_event_counter(int unsigned k, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(YD_REG_COUNTER_FIRST + yd_reg_addr_t'(YD_COUNTER_STRIDE * k), low);
  reg_read(YD_REG_COUNTER_FIRST + yd_reg_addr_t'(YD_COUNTER_STRIDE * k + YD_COUNTER_HI_OFFSET),
           high);
  value = {high[15:0], low};
endtask

// Page cut lines the reference model has predicted so far, in total or for one engine
function automatic longint unsigned model_page_cut(string engine = "");
  string name;
  name = engine == "" ? "page cut lines" : {"page cut lines ", engine};
  return u_scoreboard.events.exists(name) ? u_scoreboard.events[name] : 0;
endfunction

// Page cut on the merge's count in n+3 of each routed demand from an index on
function automatic void page_cuts_from(int start_routed, ref int unsigned cuts[$]);
  int unsigned by_cycle[longint];
  cuts.delete();
  foreach (page_cut_log[i]) by_cycle[page_cut_log[i].cycle] = page_cut_log[i].lines;
  for (int i = start_routed; i < routed_log.size(); i++) begin
    longint cut_cycle;
    cut_cycle = routed_log[i].cycle + 1;
    cuts.push_back(by_cycle.exists(cut_cycle) ? by_cycle[cut_cycle] : 0);
  end
endfunction

// PAGE_DROP over a stretch of traffic must match the model, the merge's count and,
// when given, a count worked out by hand
task automatic expect_page_drop(string what, longint unsigned counter_before,
                                longint unsigned model_before, longint unsigned seen_before,
                                longint hand = -1);
  longint unsigned counter_now;
  longint unsigned counted;
  longint unsigned predicted;
  longint unsigned seen;
  read_event_counter(YD_CNT_PAGE_DROP, counter_now);
  counted = counter_now - counter_before;
  predicted = model_page_cut() - model_before;
  seen = page_drops - seen_before;
  note($sformatf("%s: PAGE_DROP grew by %0d, model %0d, merge count %0d%s", what, counted,
                 predicted, seen, hand >= 0 ? $sformatf(", by hand %0d", hand) : ""));
  if (counted != predicted || seen != predicted) begin
    fail($sformatf("%s: PAGE_DROP grew by %0d and the merge counted %0d, model %0d", what, counted,
                   seen, predicted));
  end
  if (hand >= 0 && counted != longint'(hand)) begin
    fail($sformatf("%s: PAGE_DROP grew by %0d, expected %0d", what, counted, hand));
  end
endtask

// Stride 8 walks at IA 4 and degree 8: a demand at position p of its page reaches
// (63 - p) / 8 lines up or p / 8 lines down, so it cuts 8 minus that
function automatic void check_stride8_cuts(string what, int start_routed, int direction);
  int unsigned cuts[$];
  int unsigned total;
  page_cuts_from(start_routed, cuts);
  total = 0;
  foreach (cuts[i]) begin
    yd_routed_t routed;
    int unsigned position;
    int unsigned expected;
    routed = routed_log[start_routed+i].routed;
    if (routed.route.eng[YD_ENG_STRIDE].degree != 8) begin
      fail($sformatf("%s: demand of line %h routed at stride degree %0d, not 8", what,
                     routed.demand.line, routed.route.eng[YD_ENG_STRIDE].degree));
    end
    if (routed.route.eng[YD_ENG_STREAM].train) begin
      fail($sformatf("%s: demand of line %h trains the stream engine, so the stride count is not alone",
                     what, routed.demand.line));
    end
    position = 32'(routed.demand.line[5:0]);
    expected = 8 - (direction > 0 ? (63 - position) / 8 : position / 8);
    if (cuts[i] != expected) begin
      fail($sformatf("%s: demand of line %h (position %0d) cuts %0d, expected %0d", what,
                     routed.demand.line, position, cuts[i], expected));
    end
    total += cuts[i];
  end
  note($sformatf("%s: %0d demands cut %0d lines, each as worked out", what, cuts.size(), total));
endfunction

// Stride -8 on 4 KB pages at IA 4: seven lines in every page going down
task automatic check_page_walk_down();
  yd_pc_t pc;
  yd_line_t line;
  yd_line_t first_page;
  int start_pf;
  int start_routed;
  int per_page[$];
  longint unsigned counter_before;
  longint unsigned model_before;
  longint unsigned seen_before;
  pc   = pc_for_hash(10'h2a9, 0);
  line = line_add(50'h24_0000, 64);
  set_epoch_len(16);
  train_to_ia(pc, line, -8, 4);
  set_epoch_len(255);
  start_pf   = pf_log.size();
  start_routed = routed_log.size();
  first_page = line_add(line, -8);
  if (first_page[5:0] != 56) fail("downward walk not at a page top");
  read_event_counter(YD_CNT_PAGE_DROP, counter_before);
  model_before = model_page_cut();
  seen_before = page_drops;
  for (int i = 0; i < 8 * 20; i++) begin
    line = line_add(line, -8);
    send(pc, line, 7);
  end
  wait_sent(40);
  void'(check_stride_replay("page edge, downward"));
  count_per_page(start_pf, first_page, 20, -1, 6, per_page);
  foreach (per_page[p]) begin
    if (per_page[p] != 7)
      fail($sformatf("downward page %0d: %0d lines issued, expected 7", p, per_page[p]));
  end
  note("20 pages crossed downward, 7 lines issued in each");
  check_stride8_cuts("page edge, downward", start_routed, -1);
  expect_page_drop("page edge, downward", counter_before, model_before, seen_before, 36 * 20);
endtask

// Stride 32 across the upper edge and stride -32 across the lower edge of 2 MB pages
task automatic check_huge_edges();
  yd_pc_t pc_up;
  yd_pc_t pc_down;
  yd_line_t line;
  int start_pf;
  int per_page[$];
  longint unsigned counter_before;
  longint unsigned model_before;
  longint unsigned seen_before;
  pc_up = pc_for_hash(10'h1b5, 0);
  pc_down = pc_for_hash(10'h1c6, 0);
  read_event_counter(YD_CNT_PAGE_DROP, counter_before);
  model_before = model_page_cut();
  seen_before = page_drops;
  start_pf = pf_log.size();
  line = line_add(50'h40_0000, -32 * 16);
  for (int i = 0; i < 32; i++) begin
    send(pc_up, line, 7, 1'b1);
    line = line_add(line, 32);
  end
  wait_sent(40);
  count_per_page(start_pf, 50'h3F_8000, 2, 1, 15, per_page);
  note($sformatf("2 MB upward: %0d lines below the edge, %0d above", per_page[0], per_page[1]));
  if (per_page[0] == 0 || per_page[1] == 0)
    fail("2 MB upward walk did not issue on both sides of the edge");
  start_pf = pf_log.size();
  line = line_add(50'h48_0000, 32 * 15);
  for (int i = 0; i < 32; i++) begin
    send(pc_down, line, 7, 1'b1);
    line = line_add(line, -32);
  end
  wait_sent(40);
  count_per_page(start_pf, 50'h48_0000, 2, -1, 15, per_page);
  note($sformatf("2 MB downward: %0d lines above the edge, %0d below", per_page[0], per_page[1]));
  if (per_page[0] == 0 || per_page[1] == 0)
    fail("2 MB downward walk did not issue on both sides of the edge");
  void'(check_stride_replay("page edge, 2 MB"));
  check_candidates_in_page("page edge");
  expect_page_drop("page edge, 2 MB", counter_before, model_before, seen_before);
  if (model_page_cut() == model_before) fail("2 MB walks cut no line at the page edges");
endtask

// Stride 8 on 4 KB pages at IA 4: seven lines issue in every page and the page cuts
// are counted, going up and down; stride 32 and -32 across 2 MB page edges
task automatic test_page_edge();
  yd_pc_t pc;
  yd_line_t line;
  yd_line_t first_page;
  int start_routed;
  int start_pf;
  int pages;
  int per_page[longint];
  longint unsigned counter_before;
  longint unsigned model_before;
  longint unsigned seen_before;
  begin_test(60_000);
  pc = pc_for_hash(10'h333, 0);
  line = line_add(50'h20_0000, -8);
  set_epoch_len(16);
  train_to_ia(pc, line, 8, 4);
  set_epoch_len(255);
  start_routed = routed_log.size();
  start_pf = pf_log.size();
  first_page = line_add(line, 8);
  if (first_page[5:0] != 0) fail("walk not at a page start");
  read_event_counter(YD_CNT_PAGE_DROP, counter_before);
  model_before = model_page_cut();
  seen_before = page_drops;

  // Twenty pages at eight demands each
  pages = 20;
  for (int i = 0; i < 8 * pages; i++) begin
    line = line_add(line, 8);
    send(pc, line, 7);
  end
  wait_sent(40);

  for (int i = start_routed; i < routed_log.size(); i++) begin
    if (routed_log[i].routed.route.eng[YD_ENG_STRIDE].degree != 8 ||
          routed_log[i].routed.route.eng[YD_ENG_STRIDE].level != 5) begin
      fail("demand not routed at IA 4 with degree 8");
    end
  end
  void'(check_stride_replay("page edge"));

  // Seven lines per page, the 64/8 - 1 lines past each page's first demand
  for (int p = 0; p < pages; p++) per_page[p] = 0;
  for (int i = start_pf; i < pf_log.size(); i++) begin
    longint p;
    p = longint'((pf_log[i].req.line - first_page) >> 6);
    if (p >= 0 && p < pages) per_page[p]++;
  end
  for (int p = 0; p < pages; p++) begin
    if (per_page[p] != 7) fail($sformatf("page %0d: %0d lines issued, expected 7", p, per_page[p]));
  end
  if (pf_log.size() - start_pf != 7 * pages) begin
    fail($sformatf(
         "%0d lines issued over %0d pages, expected %0d", pf_log.size() - start_pf, pages, 7 * pages
         ));
  end
  note($sformatf("%0d pages crossed upward, 7 lines issued in each", pages));

  // Each page's eight demands cut 1 to 8 lines, 36 in all
  check_stride8_cuts("page edge, upward", start_routed, 1);
  expect_page_drop("page edge, upward", counter_before, model_before, seen_before, 36 * pages);
  check_page_walk_down();
  check_huge_edges();
endtask

// Send one walk of a PC and compare the page cut of each demand with a list worked out
// by hand. The first huge_records records are marked as on a 2 MB page.
task automatic page_cut_walk(string what, yd_pc_t pc, yd_line_t first, int step,
                             int unsigned huge_records, int unsigned expected[$]);
  int start_routed;
  int unsigned cuts[$];
  longint unsigned counter_before;
  longint unsigned model_before;
  longint unsigned seen_before;
  longint total;
  read_event_counter(YD_CNT_PAGE_DROP, counter_before);
  model_before = model_page_cut();
  seen_before = page_drops;
  start_routed = routed_log.size();
  foreach (expected[i]) begin
    send(pc, line_add(first, longint'(i) * step), 11, i < int'(huge_records));
  end
  wait_sent(40);

  // Every record is a demand trained by both engines at degree 9
  if (routed_log.size() - start_routed != expected.size()) begin
    fail($sformatf("%s: %0d demands routed, expected %0d", what, routed_log.size() - start_routed,
                   expected.size()));
  end
  for (int i = start_routed; i < routed_log.size(); i++) begin
    yd_route_t route;
    route = routed_log[i].routed.route;
    if (!route.eng[YD_ENG_STREAM].train || !route.eng[YD_ENG_STRIDE].train ||
        route.eng[YD_ENG_STREAM].degree != 9 || route.eng[YD_ENG_STRIDE].degree != 9) begin
      fail($sformatf("%s: demand of line %h not routed to stream and stride at degree 9", what,
                     routed_log[i].routed.demand.line));
    end
  end

  // Cut of each demand on the merge's count in its n+3
  page_cuts_from(start_routed, cuts);
  total = 0;
  foreach (expected[i]) begin
    if (cuts[i] != expected[i]) begin
      fail($sformatf("%s: demand %0d (line %h) cuts %0d, expected %0d", what, i,
                     routed_log[start_routed+i].routed.demand.line, cuts[i], expected[i]));
    end
    total += expected[i];
  end
  note($sformatf("%s: %0d demands cut %0d lines, each as worked out", what, expected.size(),
                 total));
  expect_page_drop(what, counter_before, model_before, seen_before, total);
endtask

// Queue interleaved walks of random PCs that end within two strides of a page edge,
// some crossing it, on 4 KB and 2 MB pages
function automatic void send_edge_walks(int unsigned walks, int unsigned idle_max);
  yd_pc_t pc[$];
  yd_line_t next[$];
  int step[$];
  int unsigned left[$];
  logic huge[$];
  int unsigned active;
  for (int w = 0; w < int'(walks); w++) begin
    logic huge_page;
    int magnitude;
    int direction;
    int unsigned length;
    int past;
    int jitter;
    yd_line_t page;
    yd_line_t last;
    huge_page = $urandom % 3 == 0;
    magnitude = huge_page ? 1 + int'($urandom % 32) : 1 + int'($urandom % 8);
    direction = $urandom % 2 == 0 ? 1 : -1;
    length = 6 + $urandom % 10;
    past = int'($urandom % 4) - 2;
    jitter = int'($urandom % magnitude);
    page = yd_line_t'($urandom) << (huge_page ? 15 : 6);

    // Last record a few strides from the edge in the walk's direction
    if (direction > 0) begin
      last = line_add(page, (huge_page ? 32768 : 64) - 1 - jitter + past * magnitude);
    end else begin
      last = line_add(page, jitter - past * magnitude);
    end
    pc.push_back(pc_for_hash(yd_pc_hash_t'($urandom), $urandom % 64));
    next.push_back(line_add(last, -longint'(direction * magnitude) * (longint'(length) - 1)));
    step.push_back(direction * magnitude);
    left.push_back(length);
    huge.push_back(huge_page);
  end

  // Round robin over the walks that have records left
  active = walks;
  while (active != 0) begin
    foreach (pc[w]) begin
      if (left[w] == 0) continue;
      send(pc[w], next[w], idle_max == 0 ? 0 : $urandom % (idle_max + 1), huge[w]);
      next[w] = line_add(next[w], step[w]);
      left[w]--;
      if (left[w] == 0) active--;
    end
  end
endfunction

// Stream and stride triggers near 4 KB and 2 MB page ends: PAGE_DROP counts the lines
// the page cuts from each trigger's degree, worked out by hand and from the model
task automatic test_page_cut();
  longint unsigned counter_before;
  longint unsigned model_before;
  longint unsigned seen_before;
  longint unsigned stream_before;
  longint unsigned stride_before;
  int unsigned hand[$];
  begin_test(400_000);

  // Stream and stride alone in bypass at degree 9
  reg_write(YD_REG_DEGREE, 9);
  reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b1, 4'b0011});

  // Stride 1 up to the top of a 4 KB page: from position 55 each engine cuts one
  // more line per demand, 9 each at position 63
  hand = '{0, 0, 0, 0, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18};
  page_cut_walk("4 KB up, stride 1", pc_for_hash(10'h101, 1), line_add(50'h61_2340, 50), 1, 0,
                hand);

  // Stride -1 down to position 0, the mirror image
  hand = '{0, 0, 0, 0, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18};
  page_cut_walk("4 KB down, stride -1", pc_for_hash(10'h182, 1), line_add(50'h61_5680, 13), -1, 0,
                hand);

  // Stride 4 from position 32,728 of a 2 MB page. The stride engine reaches 7 lines at
  // the first generating demand and one less at each next one. The stream engine pushes
  // 9 lines ahead and is cut at 32,760 (room 7) and 32,764 (room 3).
  hand = '{0, 0, 2, 3, 4, 5, 6, 7, 10, 15};
  page_cut_walk("2 MB up, stride 4", pc_for_hash(10'h203, 1), line_add(50'h3a_8000, 32728), 4,
                10, hand);

  // Stride -3 from position 30 of a 2 MB page down to 0
  hand = '{0, 0, 1, 2, 3, 4, 5, 6, 10, 14, 18};
  page_cut_walk("2 MB down, stride -3", pc_for_hash(10'h284, 1), line_add(50'h5c_0000, 30), -3,
                11, hand);

  // Stride 1 whose PC moves from a 2 MB to a 4 KB page at position 59. The stride entry
  // keeps its base of 8 lines, which is above the new reach of 4, so it generates
  // nothing and cuts 1, then 2 to 5. The stream engine opens a tracker for the 4 KB
  // region and is cut 7, 8 and 9 from its first generating demand on. At the next page
  // the stride engine generates again from its base and cuts nothing.
  hand = '{0, 0, 0, 0, 0, 0, 0, 1, 2, 10, 12, 14, 0, 0};
  page_cut_walk("2 MB to 4 KB, stride 1", pc_for_hash(10'h305, 1), line_add(50'h55_0100, 52), 1,
                7, hand);

  // Random walks near page edges, in bypass at random degrees and with allocation and
  // every engine, some at one record a cycle
  reg_write(YD_REG_EPOCH, 16);
  read_event_counter(YD_CNT_PAGE_DROP, counter_before);
  model_before = model_page_cut();
  seen_before = page_drops;
  stream_before = model_page_cut("YD_ENG_STREAM");
  stride_before = model_page_cut("YD_ENG_STRIDE");
  for (int round = 0; round < 24; round++) begin
    bit bypass;
    bypass = round % 3 != 2;
    if (bypass) begin
      reg_write(YD_REG_DEGREE, 1 + $urandom % 9);
      reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b1, 4'b0011});
    end else begin
      reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b0, 4'b1111});
    end
    send_edge_walks(8, round % 4 == 3 ? 0 : 4);
    wait_sent(80);
    note($sformatf("round %0d (%s): %0d page cut lines so far", round,
                   bypass ? "bypass" : "allocation", model_page_cut() - model_before));
  end
  expect_page_drop("random walks", counter_before, model_before, seen_before);
  note($sformatf("random walks: stream cut %0d lines, stride %0d; %s",
                 model_page_cut("YD_ENG_STREAM") - stream_before,
                 model_page_cut("YD_ENG_STRIDE") - stride_before, drops_text()));
  if (model_page_cut("YD_ENG_STREAM") == stream_before ||
      model_page_cut("YD_ENG_STRIDE") == stride_before) begin
    fail("random walks left the stream or the stride page cut at zero");
  end
endtask

// Candidates on one demand in 32 keep an IA PC from a dead reset
task automatic test_dead_bursty();
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  yd_line_t line;
  longint bursty_start;
  routed_log_t demands[$];
  int fired;
  begin_test(80_000);
  pc = pc_for_hash(10'h0c9, 0);
  pc_hash = pc_fold(pc);
  line = line_add(50'h30_0000, -1);
  set_epoch_len(16);
  train_to_ia(pc, line, 1, 0);

  // DEAD_THRESHOLD 32 is one above the counter's peak of 31 on this traffic. The walk
  // goes on from the trained line, so every epoch confirms about what it issues.
  set_epoch_len(255);
  reg_write(YD_REG_DEAD, 32);
  bursty_start = cycle;
  for (int round = 0; round < 20; round++) begin
    line = line_add(line, 1);
    send(pc, line, 9);
    for (int k = 1; k <= 31; k++) send(pc, {line[49:16] + 34'(k), line[15:0]}, 9);
  end
  wait_sent(20);
  foreach (update_log[u]) begin
    if (update_log[u].cycle >= bursty_start && update_log[u].update.pc_hash == pc_hash &&
          update_log[u].update.cause == YD_UPD_EPOCH && !state_is_ia(
            update_log[u].update.new_state[YD_ENG_STRIDE]
        )) begin
      fail($sformatf(
           "stride left IA in cycle %0d, so the PC no longer tests the claim", update_log[u].cycle
           ));
    end
  end
  demands_of(pc_hash, demands);
  foreach (update_log[u]) begin
    if (update_log[u].cycle >= bursty_start && update_log[u].update.cause == YD_UPD_DEAD &&
          update_log[u].update.pc_hash == pc_hash) begin
      int position;
      position = -1;
      foreach (demands[d]) if (demands[d].cycle == update_log[u].cycle) position = d;
      foreach (demands[d]) begin
        if (d >= position - 36 && d <= position) begin
          $display("  demand %0d cycle %0d line %h degree %0d", d, demands[d].cycle,
                   demands[d].routed.demand.line,
                   demands[d].routed.route.eng[YD_ENG_STRIDE].degree);
        end
      end
      foreach (cand_log[c]) begin
        if (cand_log[c].cycle > demands[position-36].cycle && cand_log[c].cycle <= update_log[u].cycle) begin
          $display("  candidate cycle %0d trigger %h offset %0d", cand_log[c].cycle,
                   cand_log[c].cand.trigger, int'(cand_log[c].cand.offset));
        end
      end
      foreach (filter_report_log[f]) begin
        if (filter_report_log[f].cycle > demands[position-36].cycle && filter_report_log[f].cycle <= update_log[u].cycle) begin
          $display("  filter report cycle %0d hash %h", filter_report_log[f].cycle,
                   filter_report_log[f].pc_hash);
        end
      end
      foreach (update_log[x]) begin
        if (update_log[x].update.pc_hash == pc_hash && update_log[x].cycle > demands[position-36].cycle) begin
          $display("  update cycle %0d cause %s stride %s", update_log[x].cycle,
                   update_log[x].update.cause.name(), state_text(
                   update_log[x].update.new_state[YD_ENG_STRIDE]));
        end
      end
      fail($sformatf(
           "dead reset in cycle %0d with one candidate demand in 32 (demand %0d of the PC)",
           update_log[u].cycle,
           position
           ));
    end
  end
  foreach (update_log[u]) begin
    if (update_log[u].cycle >= bursty_start && update_log[u].update.pc_hash == pc_hash &&
          !state_is_ia(
            update_log[u].update.new_state[YD_ENG_STRIDE]
        )) begin
      fail("stride left IA during the bursty traffic");
    end
  end
  if (!state_is_ia(state_of(pc_hash, YD_ENG_STRIDE))) fail("PC lost its IA engine");

  // Control: after the last candidate demand, the 33rd quiet demand fires the reset
  line = line_add(line, 1);
  send(pc, line, 9);
  for (int k = 1; k <= 40; k++) send(pc, {line[49:16] + 34'(k), line[15:0]}, 9);
  wait_sent(20);
  demands_of(pc_hash, demands);
  fired = 0;
  foreach (update_log[u]) begin
    if (update_log[u].update.cause == YD_UPD_DEAD && update_log[u].update.pc_hash == pc_hash) begin
      for (int g = 0; g < YD_NUM_ENGINES; g++) begin
        if (update_log[u].update.new_state[g] != YD_ST_UI) fail("dead reset left an engine off UI");
      end
      if (update_log[u].cycle != demands[demands.size()-41+33].cycle) begin
        fail($sformatf(
             "control dead reset in cycle %0d, expected with the 33rd quiet demand in %0d",
             update_log[u].cycle,
             demands[demands.size()-41+33].cycle
             ));
      end
      fired++;
    end
  end
  if (fired != 1) fail($sformatf("%0d dead resets in the control, expected 1", fired));
  note("no dead reset on bursty candidates; reset at exactly the threshold without them");
endtask

int used_again;

// Issue port accepting one prefetch per ten demands: pinned confirmations do not count, and
// neither do later demands of the lines they marked used
task automatic test_late_confirm();
  yd_pc_t pc;
  yd_pc_t pc_control;
  yd_pc_hash_t pc_hash;
  yd_line_t line;
  yd_line_t line_control;
  longint confirm_cycles[$];
  longint issue_cycles[$];
  yd_line_t none[$];
  snap_log_t snaps[$];
  routed_log_t demands[$];
  int pinned_hits;
  begin_test(80_000);
  pc = pc_for_hash(10'h2a6, 0);
  pc_control = pc_for_hash(10'h3a7, 0);
  pc_hash = pc_fold(pc);
  line = 50'h40_0000;
  set_epoch_len(32);
  use_tokens(0);
  token_feeder_stop = 1'b0;
  fork
    begin
      // One token per ten records of the PC
      int granted;
      granted = 0;
      while (!token_feeder_stop) begin
        @(negedge clk);
        if (obs_log.size() / 10 > granted) begin
          granted++;
          u_sink.add_tokens(1);
        end
      end
    end
    begin
      yd_line_t again[$];
      for (int i = 0; i < 4 * 32 - 8; i++) begin
        line = line_add(line, 1);
        send(pc, line, 7);
      end
      wait_sent(30);

      // Demand again lines whose first demand met them pinned and that were accepted since
      foreach (obs_log[i]) begin
        longint accepted;
        accepted = accepted_by(obs_log[i].obs.line, cycle);
        if (again.size() < 8 && i < obs_log.size() - 20 && accepted > obs_log[i].cycle + 2) begin
          again.push_back(obs_log[i].obs.line);
        end
      end
      if (again.size() < 3) fail($sformatf("only %0d used lines to demand again", again.size()));
      foreach (again[i]) send(pc, again[i], 7);
      for (int i = again.size(); i < 8; i++) begin
        line = line_add(line, 1);
        send(pc, line, 7);
      end
      wait_sent(30);
      token_feeder_stop = 1'b1;
      used_again = again.size();
    end
  join

  // Per epoch, counts predicted from the accepted lines
  predict_confirms(pc_hash, confirm_cycles, none);
  issue_report_cycles(issue_cycles);
  demands_of(pc_hash, demands);
  snaps_of(pc_hash, snaps);
  if (snaps.size() != 4) fail($sformatf("%0d snapshots, expected 4", snaps.size()));
  for (int e = 0; e < 4; e++) begin
    int unsigned issued;
    int unsigned confirmed;
    int unsigned halvings;
    longint from;
    from = e == 0 ? 0 : demands[32*e-1].cycle;
    predict_counts(issue_cycles, confirm_cycles, from, demands[32*e+31].cycle, issued, confirmed,
                   halvings);
    if (snaps[e].snap.issued[YD_ENG_STRIDE] != issued || snaps[e].snap.confirmed[YD_ENG_STRIDE] != confirmed) begin
      fail($sformatf(
           "epoch %0d: issued %0d confirmed %0d, expected %0d and %0d",
           e,
           snaps[e].snap.issued[YD_ENG_STRIDE],
           snaps[e].snap.confirmed[YD_ENG_STRIDE],
           issued,
           confirmed
           ));
    end
  end
  foreach (update_log[u]) begin
    if (update_log[u].update.pc_hash == pc_hash && state_is_ia(
            update_log[u].update.new_state[YD_ENG_STRIDE]
        )) begin
      fail("stride promoted on confirmations of queued prefetches");
    end
  end

  // Lines the PC demanded while their prefetch was still queued
  pinned_hits = 0;
  foreach (demands[i]) begin
    longint accepted;
    accepted = -1;
    foreach (pf_log[p])
    if (pf_log[p].req.line == demands[i].routed.demand.line) accepted = pf_log[p].cycle;
    if (accepted > demands[i].cycle) pinned_hits++;
  end
  note($sformatf(
       "%0d demands met their prefetch still queued, %0d hit used entries; stride ends %s",
       pinned_hits,
       used_again,
       state_text(
           state_of(pc_hash, YD_ENG_STRIDE)
       )
       ));
  if (pinned_hits < 5) fail("too few demands met a queued prefetch to test the claim");

  // Control: the same walk with the port always ready is promoted
  set_ready(100);
  set_epoch_len(16);
  line_control = 50'h48_0000;
  train_to_ia(pc_control, line_control, 1, 0, 8, 4);
endtask

// One copy loop: load PC on 0x10000 + i, store PC on 0x20000 + i, alternating
task automatic run_copy_loop(int unsigned iterations, int unsigned gap, bit check_quarters,
                             yd_line_t destination = 50'h2_0000);
  yd_pc_t pc_load;
  yd_pc_t pc_store;
  int records;
  int load_cands;
  int store_cands;
  int load_pf;
  int store_pf;
  pc_load  = pc_for_hash(10'h200, 0);
  pc_store = pc_for_hash(10'h202, 0);
  records  = 0;
  for (int i = 0; i < int'(iterations); i++) begin
    send(pc_load, line_add(50'h1_0000, i), gap);
    u_obs.push(make_obs(pc_store, line_add(destination, i), asid_now, 1'b0, YD_ACC_STORE), 0);
    records += 2;
  end
  wait_sent(40);

  // Same low 16 bits on both streams, yet no record is a repeat
  if (obs_log.size() != records) fail($sformatf("%0d records taken", obs_log.size()));
  if (routed_log.size() != records) begin
    fail($sformatf("%0d demands for %0d records: records suppressed", routed_log.size(), records));
  end

  // Both PCs train and generate by the stride rules
  void'(check_stride_replay("copy loop"));
  load_cands  = 0;
  store_cands = 0;
  foreach (cand_log[i]) begin
    if (cand_log[i].cand.pc_hash == pc_fold(pc_load)) load_cands++;
    if (cand_log[i].cand.pc_hash == pc_fold(pc_store)) store_cands++;
  end
  load_pf  = 0;
  store_pf = 0;
  foreach (pf_log[i]) begin
    if (pf_log[i].req.line[49:12] == 38'h10) load_pf++;
    if (pf_log[i].req.line[49:12] == destination[49:12]) store_pf++;
  end
  note($sformatf(
       {
         "gap %0d: %0d records, all demands; candidates %0d load, %0d store; ",
         "prefetches %0d and %0d; %0d trainings dropped; stride ends %s and %s"
       },
       gap,
       records,
       load_cands,
       store_cands,
       load_pf,
       store_pf,
       train_drop_log.size(),
       state_text(
           state_of(pc_fold(pc_load), YD_ENG_STRIDE)
       ),
       state_text(
           state_of(pc_fold(pc_store), YD_ENG_STRIDE)
       )
       ));
  if (load_cands == 0 || store_cands == 0) fail("stride confidence did not build on both PCs");
  if (load_pf == 0 || store_pf == 0) fail("prefetches missing for one of the streams");

  // With room between iterations the prefetches are confirmed and both PCs keep training
  if (check_quarters) begin
    for (int quarter = 0; quarter < 4; quarter++) begin
      int load_seen;
      int store_seen;
      longint from;
      longint last_cycle;
      from = obs_log[quarter*records/4].cycle;
      last_cycle = obs_log[(quarter+1)*records/4-1].cycle + 8;
      load_seen = 0;
      store_seen = 0;
      foreach (cand_log[i]) begin
        if (cand_log[i].cycle < from || cand_log[i].cycle > last_cycle) continue;
        if (cand_log[i].cand.pc_hash == pc_fold(pc_load)) load_seen++;
        if (cand_log[i].cand.pc_hash == pc_fold(pc_store)) store_seen++;
      end
      if (load_seen == 0 || store_seen == 0) begin
        fail($sformatf(
             "quarter %0d: %0d load and %0d store candidates", quarter, load_seen, store_seen));
      end
    end
  end
endtask

// Copy loop: no record suppressed, stride confidence builds on both PCs. At one record a
// cycle every prefetch comes after its demand, so both PCs end up blocked; with three idle
// cycles per iteration they keep training. The last loop copies between lines that differ
// only above bit 39.
task automatic test_copy_loop();
  begin_test(40_000);
  run_copy_loop(500, 0, 1'b0);
  reset_block();
  run_copy_loop(500, 3, 1'b1);

  // Destination lines equal to the source lines below bit 40
  reset_block();
  run_copy_loop(500, 3, 1'b1, 50'h100_0001_0000);
endtask

// Epoch close in the cycle of an issued and of a confirmed increment of its own entry: the
// snapshot holds the counts from the start of the cycle, the increments go to the new epoch
task automatic check_close_snapshots(yd_pc_hash_t pc_hash, string what);
  longint confirm_cycles[$];
  longint issue_cycles[$];
  yd_line_t none[$];
  routed_log_t demands[$];
  snap_log_t snaps[$];
  predict_confirms(pc_hash, confirm_cycles, none);
  issue_report_cycles(issue_cycles);
  demands_of(pc_hash, demands);
  snaps_of(pc_hash, snaps);
  if (snaps.size() != 2) fail($sformatf("%s: %0d snapshots, expected 2", what, snaps.size()));
  for (int e = 0; e < 2; e++) begin
    int unsigned issued;
    int unsigned confirmed;
    int unsigned halvings;
    predict_counts(issue_cycles, confirm_cycles, e == 0 ? 0 : demands[15].cycle,
                   demands[16*e+15].cycle, issued, confirmed, halvings);
    note($sformatf(
         "%s, epoch %0d: issued %0d confirmed %0d, expected %0d and %0d",
         what,
         e,
         snaps[e].snap.issued[YD_ENG_STRIDE],
         snaps[e].snap.confirmed[YD_ENG_STRIDE],
         issued,
         confirmed
         ));
    if (snaps[e].snap.issued[YD_ENG_STRIDE] != issued ||
          snaps[e].snap.confirmed[YD_ENG_STRIDE] != confirmed) begin
      fail($sformatf(
           "%s, epoch %0d: snapshot issued %0d confirmed %0d, expected %0d and %0d",
           what,
           e,
           snaps[e].snap.issued[YD_ENG_STRIDE],
           snaps[e].snap.confirmed[YD_ENG_STRIDE],
           issued,
           confirmed
           ));
    end
  end
endtask

task automatic test_close_same_cycle();
  yd_pc_t pc_issue;
  yd_pc_t pc_confirm;
  yd_line_t line;
  longint confirm_cycles[$];
  yd_line_t none[$];
  routed_log_t demands[$];
  bit met;
  begin_test(40_000);
  pc_issue   = pc_for_hash(10'h1d1, 0);
  pc_confirm = pc_for_hash(10'h2d2, 0);
  set_epoch_len(16);

  // Issued: a waiting prefetch accepted, and reported, in n+2 of the closing demand
  use_tokens(0);
  line = 50'h6_4000;
  for (int i = 0; i < 32; i++) send(pc_issue, line_add(line, i), 9);
  while (!(obs.valid && obs.line == line_add(line, 15))) @(negedge clk);
  @(negedge clk);
  u_sink.add_tokens(1);
  wait_sent(30);
  demands_of(pc_fold(pc_issue), demands);
  if (pf_log.size() != 1 || pf_log[0].cycle != demands[15].cycle) begin
    fail("issue report not in the close cycle");
  end
  check_close_snapshots(pc_fold(pc_issue), "issued increment at the close");

  // Confirmed: the 15th demand confirms an issued line one cycle before the 16th closes
  reset_block();
  set_ready(100);
  set_epoch_len(16);
  line = 50'h6_8000;
  for (int i = 0; i < 14; i++) send(pc_confirm, line_add(line, i), 9);
  send(pc_confirm, line_add(line, 14), 9);
  send(pc_confirm, line_add(line, 15), 0);
  for (int i = 16; i < 32; i++) send(pc_confirm, line_add(line, i), 9);
  wait_sent(30);
  demands_of(pc_fold(pc_confirm), demands);
  predict_confirms(pc_fold(pc_confirm), confirm_cycles, none);
  met = 1'b0;
  foreach (confirm_cycles[i]) if (confirm_cycles[i] == demands[15].cycle) met = 1'b1;
  if (!met) fail("no confirmation in the close cycle");
  check_close_snapshots(pc_fold(pc_confirm), "confirmed increment at the close");
endtask

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
