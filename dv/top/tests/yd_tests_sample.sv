// Top-level sample table tests

// Test arithmetic widens narrower fields
/* verilator lint_off WIDTHEXPAND */

// Sample table port activity seen during a test, for its coverage figures
int sample_reports_both;
int sample_reports_issue;
int sample_reports_confirm;
int sample_clears_met[3][3];
bit sample_probe_on;

// Count, at the sample table ports, cycles with both reports and clears
// (allocation, dead reset, close) whose PC had a report 0, 1 or 2 cycles before
task automatic probe_sample_ports();
  yd_pc_hash_t report_hash[3][2];
  bit report_valid[3][2];
  yd_sample_demand_t demand;
  int kind;
  report_valid = '{default: 0};
  forever begin
    @(negedge clk);
    if (!sample_probe_on) continue;
    for (int age = 2; age > 0; age--) begin
      report_hash[age]  = report_hash[age-1];
      report_valid[age] = report_valid[age-1];
    end
    report_valid[0][0] = u_dut.u_sample_table.issue_report_i.valid;
    report_hash[0][0]  = u_dut.u_sample_table.issue_report_i.pc_hash;
    report_valid[0][1] = u_dut.u_sample_table.confirm_i.valid;
    report_hash[0][1]  = u_dut.u_sample_table.confirm_i.pc_hash;
    if (report_valid[0][0]) sample_reports_issue++;
    if (report_valid[0][1]) sample_reports_confirm++;
    if (report_valid[0][0] && report_valid[0][1]) sample_reports_both++;

    demand = u_dut.u_sample_table.demand_i;
    kind = -1;
    if (demand.valid && u_dut.u_sample_table.alloc_i) kind = 0;
    else if (u_dut.u_sample_table.evt_dead_reset_o) kind = 1;
    else if (u_dut.u_sample_table.evt_epoch_close_o) kind = 2;
    if (kind < 0) continue;
    for (int age = 0; age < 3; age++) begin
      if ((report_valid[age][0] && report_hash[age][0] == demand.pc_hash) ||
          (report_valid[age][1] && report_hash[age][1] == demand.pc_hash)) begin
        sample_clears_met[kind][age]++;
      end
    end
  end
endtask

// Issue and confirmation reports every cycle on stride PCs of one allocation
// set, with epoch closes, dead resets and allocations landing on the entries
// that take the reports. The scoreboard checks every snapshot.
task automatic test_sample_lane_stress();
  localparam int unsigned Records = 10_000;
  localparam int unsigned SteadyRecords = 7_500;
  localparam int unsigned ThrashPcs = 8;
  yd_pc_t hot[2];
  yd_pc_t filler[4];
  yd_pc_t thrash[ThrashPcs];
  yd_line_t line[2];
  yd_line_t filler_line[4];
  yd_line_t thrash_line[ThrashPcs];
  int unsigned checks_before;
  int unsigned skips_before;
  int unsigned snap_checks;
  int unsigned snap_skips;
  int unsigned dead_left;
  int dead_pc;
  string kind_name[3];
  begin_test(400_000);
  kind_name = '{"allocations", "dead resets", "closes"};
  for (int k = 0; k < 2; k++) begin
    hot[k]  = pc_for_hash(yd_pc_hash_t'({6'(5 + 9 * k), 4'h6}), 0);
    line[k] = yd_line_t'(50'h20_0000 + 50'h1_0000 * k);
  end
  for (int f = 0; f < 4; f++) begin
    filler[f] = pc_for_hash(yd_pc_hash_t'({6'(40 + f), 4'h6}), 0);
    filler_line[f] = yd_line_t'(50'h70_0000 + 50'h1_0000 * f);
  end
  for (int t = 0; t < ThrashPcs; t++) begin
    thrash[t] = pc_for_hash(yd_pc_hash_t'({6'(16 + t), 4'h6}), 0);
    thrash_line[t] = yd_line_t'(50'h90_0000 + 50'h1_0000 * t);
  end
  set_epoch_len(16);
  reg_write(YD_REG_DEAD, 6);

  // Train both PCs to stride IA
  $display("sample stress: training two PCs of set 6 to stride IA");
  for (int k = 0; k < 2; k++) train_to_ia(hot[k], line[k], 1, 0);

  // Keep the strides prefetching and let the dead counter fire often. With DB
  // at zero no verdict is LOW, so no engine is blocked. At a page end a stride
  // PC is confirmed but generates nothing, so a threshold of 2 fires there.
  reg_write(YD_REG_THRESH, {7'd0, 9'd0, 7'd0, 9'd192});
  reg_write(YD_REG_DEAD, 2);

  // Run one record a cycle, mostly the two strides in random order, with dead
  // runs of far lines and fillers that reallocate ways of the same set
  $display("sample stress: %0d records, one a cycle", Records);
  sample_reports_both = 0;
  sample_reports_issue = 0;
  sample_reports_confirm = 0;
  sample_clears_met = '{default: 0};
  checks_before = u_scoreboard.kind_count(u_scoreboard.checks_by_kind, "SNAP_COUNTS");
  skips_before = u_scoreboard.kind_count(u_scoreboard.skipped_by_kind, "SNAP_COUNTS");
  sample_probe_on = 1'b1;
  fork
    probe_sample_ports();
  join_none
  dead_left = 0;
  dead_pc = 0;
  for (int r = 0; r < SteadyRecords; r++) begin
    int k;
    k = $urandom_range(1);
    if (dead_left == 0 && $urandom_range(299) == 0) begin
      dead_left = 16;
      dead_pc = k;
    end
    if (dead_left > 0 && k == dead_pc) begin
      dead_left--;
      send(hot[k], yd_line_t'({$urandom, $urandom}), 0);
    end else if ($urandom_range(39) == 0) begin
      int f;
      f = $urandom_range(3);
      filler_line[f] = line_add(filler_line[f], 3);
      send(filler[f], filler_line[f], 0);
    end else begin
      line[k] = line_add(line[k], 1);
      send(hot[k], line[k], 0);
    end
    if (r % 2000 == 1999) $display("sample stress: %0d records queued", r + 1);
  end

  // Thrash one set with eight stride PCs in random order, so most demands
  // allocate an entry while the PC's own prefetches are still being reported
  $display("sample stress: %0d records over %0d PCs of one set", Records - SteadyRecords,
           ThrashPcs);
  for (int r = SteadyRecords; r < Records; r++) begin
    int t;
    t = $urandom_range(ThrashPcs - 1);
    thrash_line[t] = line_add(thrash_line[t], 1);
    send(thrash[t], thrash_line[t], 0);
    if (r % 2000 == 1999) $display("sample stress: %0d records queued", r + 1);
  end
  wait_sent(60);
  sample_probe_on = 1'b0;

  // Report what the run reached and require each case
  snap_checks = u_scoreboard.kind_count(u_scoreboard.checks_by_kind, "SNAP_COUNTS") -
      checks_before;
  snap_skips = u_scoreboard.kind_count(u_scoreboard.skipped_by_kind, "SNAP_COUNTS") - skips_before;
  $display("sample stress: %0d snapshot counts checked, %0d not predicted", snap_checks,
           snap_skips);
  $display("sample stress: %0d cycles with issue reports, %0d with confirmations, %0d with both",
           sample_reports_issue, sample_reports_confirm, sample_reports_both);
  for (int kind = 0; kind < 3; kind++) begin
    $display("sample stress: %s met by a report 0/1/2 cycles before: %0d/%0d/%0d",
             kind_name[kind], sample_clears_met[kind][0], sample_clears_met[kind][1],
             sample_clears_met[kind][2]);
  end
  if (snap_checks == 0 || snap_skips != 0) fail("snapshot counts were not all checked");
  if (sample_reports_both < Records / 2) fail("too few cycles with both reports");
  for (int kind = 0; kind < 3; kind++) begin
    for (int age = 0; age < 3; age++) begin
      if (sample_clears_met[kind][age] == 0) begin
        fail($sformatf("no %s met a report %0d cycles before", kind_name[kind], age));
      end
    end
  end
endtask

// Both report lanes busy in most cycles: six stride PCs on 2 MB pages in round robin at
// degree 9, so each demand yields one new line that issues long before its own demand.
// Random idle cycles leave the candidate path room to keep up.
task automatic test_sample_lane_ahead();
  localparam int unsigned Pcs = 6;
  localparam int unsigned Window = 10_000;
  localparam int unsigned WarmRecords = 1_200;
  localparam int unsigned Records = 11_000;
  yd_pc_t pc[Pcs];
  yd_line_t line[Pcs];
  int unsigned checks_before;
  int unsigned skips_before;
  int unsigned snap_checks;
  int unsigned snap_skips;
  int unsigned records_sent;
  string kind_name[3];
  begin_test(400_000);
  kind_name = '{"allocations", "dead resets", "closes"};

  // Stride engine alone at degree 9 with the throttle off, three PCs in each of two sets.
  // The PCs start ten lines apart, so their lines ahead never crowd one sandbox set.
  reg_write(YD_REG_CTRL, 32'h0000_0022);
  reg_write(YD_REG_DEGREE, 9);
  reg_write(YD_REG_THROTTLE, 32'h0000_4000);
  set_epoch_len(16);
  for (int k = 0; k < Pcs; k++) begin
    pc[k] = pc_for_hash(yd_pc_hash_t'({6'(3 + 7 * k), k < Pcs / 2 ? 4'h6 : 4'h9}), 0);
    line[k] = yd_line_t'(50'h100_0000 + 50'h8000 * k + 10 * k);
  end

  // Warm up at one record in three cycles, so the first bursts of each PC drain
  $display("sample ahead: %0d warm-up records over %0d PCs", WarmRecords, Pcs);
  for (int r = 0; r < WarmRecords; r++) begin
    line[r%Pcs] = line_add(line[r%Pcs], 1);
    send(pc[r%Pcs], line[r%Pcs], 2, 1'b1);
  end
  wait_sent(40);

  // Queue the steady stream with one idle cycle before about one record in ten
  for (int r = 0; r < Records; r++) begin
    line[r%Pcs] = line_add(line[r%Pcs], 1);
    send(pc[r%Pcs], line[r%Pcs], ($urandom_range(9) == 0) ? 1 : 0, 1'b1);
  end

  // Measure a window of 10,000 cycles inside the stream
  sample_reports_both = 0;
  sample_reports_issue = 0;
  sample_reports_confirm = 0;
  sample_clears_met = '{default: 0};
  checks_before = u_scoreboard.kind_count(u_scoreboard.checks_by_kind, "SNAP_COUNTS");
  skips_before = u_scoreboard.kind_count(u_scoreboard.skipped_by_kind, "SNAP_COUNTS");
  fork
    probe_sample_ports();
  join_none
  wait_cycles(200);
  records_sent = obs_log.size();
  sample_probe_on = 1'b1;
  for (int c = 0; c < Window; c++) begin
    @(negedge clk);
    if (u_obs.is_idle()) fail("the record stream ended inside the measured window");
    if (c % 2000 == 1999) $display("sample ahead: %0d cycles measured", c + 1);
  end
  sample_probe_on = 1'b0;
  records_sent = obs_log.size() - records_sent;
  wait_sent(60);

  snap_checks = u_scoreboard.kind_count(u_scoreboard.checks_by_kind, "SNAP_COUNTS") -
      checks_before;
  snap_skips = u_scoreboard.kind_count(u_scoreboard.skipped_by_kind, "SNAP_COUNTS") - skips_before;
  $display("sample ahead: %0d records in the window, %0d snapshot counts checked, %0d not predicted",
           records_sent, snap_checks, snap_skips);
  $display("sample ahead: of %0d cycles, %0d with issue reports, %0d with confirmations, %0d with both (%0.1f%%)",
           Window, sample_reports_issue, sample_reports_confirm, sample_reports_both,
           100.0 * real'(sample_reports_both) / real'(Window));
  for (int kind = 0; kind < 3; kind++) begin
    $display("sample ahead: %s met by a report 0/1/2 cycles before: %0d/%0d/%0d", kind_name[kind],
             sample_clears_met[kind][0], sample_clears_met[kind][1], sample_clears_met[kind][2]);
  end
  if (snap_checks == 0 || snap_skips != 0) fail("snapshot counts were not all checked");
  if (sample_reports_both < Window / 2) fail("both reports in fewer than half of the cycles");
endtask

// THRESH writes in the cycles around the evaluation of a snapshot, access phases logged
typedef struct {
  longint      cycle;
  logic [31:0] value;
} thresh_write_t;

thresh_write_t thresh_writes[$];

always @(posedge clk) begin
  if (u_apb.first_access() && pwrite && {paddr[11:2], 2'b00} == YD_REG_THRESH) begin
    thresh_writes.push_back('{cycle: cycle, value: pwdata});
  end
end

// THRESH as it stood in a cycle: a write takes effect at the end of its access phase
function automatic logic [31:0] thresh_in(longint at);
  logic [31:0] value;
  value = 32'h000D_00C0;
  foreach (thresh_writes[i]) if (thresh_writes[i].cycle < at) value = thresh_writes[i].value;
  return value;
endfunction

function automatic yd_model_pkg::yd_verdicts_t thresh_verdicts(yd_epoch_snap_t snap,
                                                               logic [31:0] thresh);
  yd_model_pkg::yd_model_snap_t model_snap;
  yd_cfg_t cfg;
  cfg = yd_model_pkg::cfg_reset_value();
  cfg.pb = thresh[8:0];
  cfg.db = thresh[24:16];
  model_snap.entry = 32'(snap.entry);
  model_snap.pc_hash = snap.pc_hash;
  model_snap.exact = 1'b1;
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    model_snap.issued[e] = 32'(snap.issued[e]);
    model_snap.confirmed[e] = 32'(snap.confirmed[e]);
  end
  return yd_model_pkg::evaluate(model_snap, cfg);
endfunction

// A THRESH write in every cycle from the one before a snapshot's handover to its result.
// The snapshot must be judged with the value of its handover cycle in every engine.
task automatic test_eval_thresh_stage();
  localparam logic [31:0] ThreshLoose = 32'h0000_0000;
  localparam logic [31:0] ThreshStrict = 32'h0000_0100;
  localparam int FirstOffset = -1;
  localparam int Offsets = 8;
  localparam int unsigned Rounds = 4;
  yd_pc_t pc;
  yd_pc_hash_t hash;
  yd_line_t line;
  logic [31:0] thresh_now;
  int cases[Offsets];
  int telling[Offsets];
  int spread[Offsets];
  int wrong[Offsets];
  int visible[Offsets][YD_NUM_ENGINES];
  int unsigned mismatches;
  begin_test(400_000);

  // Every engine in bypass, so the traffic and the counts stay alike from epoch to epoch
  // while the states move. PB 0 makes every engine with an issue HIGH, PB 256 makes one
  // with fewer confirmations than issues MID, and DB 0 never gives LOW.
  reg_write(YD_REG_CTRL, 32'h0000_003F);
  set_epoch_len(16);
  reg_write(YD_REG_DEAD, 255);
  hash = 10'h0b5;
  pc = pc_for_hash(hash, 2);
  line = 50'h5_1000;
  cases = '{default: 0};
  telling = '{default: 0};
  spread = '{default: 0};
  wrong = '{default: 0};
  visible = '{default: '{default: 0}};
  mismatches = 0;

  for (int epoch = 0; epoch < Offsets * int'(Rounds); epoch++) begin
    logic [31:0] wanted;
    int target;
    int offset;
    yd_line_t closing;
    longint handover;
    longint written;
    int update_index;
    logic [31:0] thresh_used;
    logic [31:0] thresh_other;
    yd_epoch_snap_t snap;
    yd_model_pkg::yd_verdicts_t verdicts;
    yd_model_pkg::yd_verdicts_t verdicts_other;
    yd_model_pkg::yd_states_t old_states;
    yd_model_pkg::yd_states_t expected;
    yd_model_pkg::yd_states_t other;
    yd_model_pkg::yd_states_t seen;
    int engines_differ;

    // The settings alternate from one snapshot to the next, so the engines keep moving
    // between UI and IA 0 and no verdict hides behind a blocked state. Each round shifts
    // the offsets by one, so every offset meets both settings.
    wanted = epoch % 2 == 0 ? ThreshLoose : ThreshStrict;
    target = FirstOffset + (epoch + epoch / Offsets) % Offsets;
    thresh_now = target < 0 ? (wanted == ThreshLoose ? ThreshStrict : ThreshLoose) : wanted;
    reg_write(YD_REG_THRESH, thresh_now);

    // Sixteen demands on two new pages: a unit stride for the stride engine, then steps of
    // one and two lines, which a stream follows but a stride never confirms
    for (int d = 0; d < 16; d++) begin
      if (d % 8 == 0) line = yd_line_t'({$urandom, 6'd0});
      else if (d < 8) line = line_add(line, 1);
      else line = line_add(line, d % 2 == 1 ? 1 : 2);
      send(pc, line, 3);
    end
    closing = line;

    // Time the write from the closing record: the snapshot is handed over in n+3
    while (!(obs.valid === 1'b1 && obs.line == closing)) @(negedge clk);
    wait_cycles(target + 1);
    thresh_now = thresh_now == ThreshLoose ? ThreshStrict : ThreshLoose;
    reg_write(YD_REG_THRESH, thresh_now);
    wait_sent(12);

    // Find the handover, the write next to it and the result
    if (snap_log.size() == 0) fail("no snapshot handed to the evaluator");
    handover = snap_log[$].cycle;
    snap = snap_log[$].snap;
    if (snap.pc_hash != hash) fail($sformatf("snapshot of PC hash %h, expected %h", snap.pc_hash, hash));
    written = thresh_writes[$].cycle;
    offset = int'(written - handover);
    update_index = -1;
    foreach (update_log[i]) begin
      if (update_log[i].cycle > handover && update_log[i].cycle <= handover + 6 &&
          update_log[i].update.cause == YD_UPD_EPOCH && update_log[i].update.pc_hash == hash) begin
        update_index = i;
      end
    end
    if (update_index < 0) fail($sformatf("no epoch result for the snapshot of cycle %0d", handover));

    // Expected states from the value THRESH held at the handover
    thresh_used = thresh_in(handover);
    thresh_other = thresh_used == ThreshLoose ? ThreshStrict : ThreshLoose;
    verdicts = thresh_verdicts(snap, thresh_used);
    verdicts_other = thresh_verdicts(snap, thresh_other);
    old_states = yd_model_pkg::unpack_states(update_log[update_index].update.old_state);
    seen = yd_model_pkg::unpack_states(update_log[update_index].update.new_state);
    expected = yd_model_pkg::next_states(old_states, verdicts);
    other = yd_model_pkg::next_states(old_states, verdicts_other);
    engines_differ = 0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) engines_differ += verdicts[e] != verdicts_other[e];

    // An engine's setting shows when its verdict alone, taken from the other value, changes
    // the states
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      yd_model_pkg::yd_verdicts_t mixed;
      mixed = verdicts;
      mixed[e] = verdicts_other[e];
      if (offset >= FirstOffset && offset < FirstOffset + Offsets &&
          !yd_model_pkg::same_states(yd_model_pkg::next_states(old_states, mixed), expected)) begin
        visible[offset-FirstOffset][e]++;
      end
    end
    note($sformatf(
         "handover %0d, THRESH written at offset %0d, PB %0d: i %0d/%0d/%0d/%0d k %0d/%0d/%0d/%0d, %s -> %s, expected %s",
         handover, offset, thresh_used[8:0], snap.issued[0], snap.issued[1], snap.issued[2],
         snap.issued[3], snap.confirmed[0], snap.confirmed[1], snap.confirmed[2],
         snap.confirmed[3], yd_model_pkg::states_text(old_states),
         yd_model_pkg::states_text(seen), yd_model_pkg::states_text(expected)));
    if (!yd_model_pkg::same_states(seen, expected)) begin
      mismatches++;
      $display("THRESH written at offset %0d from the handover in cycle %0d: states %s, PB %0d gives %s, PB %0d gives %s",
               offset, handover, yd_model_pkg::states_text(seen), thresh_used[8:0],
               yd_model_pkg::states_text(expected), thresh_other[8:0],
               yd_model_pkg::states_text(other));
    end
    if (offset >= FirstOffset && offset < FirstOffset + Offsets) begin
      cases[offset-FirstOffset]++;
      if (!yd_model_pkg::same_states(seen, expected)) wrong[offset-FirstOffset]++;
      if (!yd_model_pkg::same_states(expected, other)) telling[offset-FirstOffset]++;
      if (engines_differ >= 2) spread[offset-FirstOffset]++;
    end
    wait_cycles(4);
  end

  // Every offset must have a case that the other setting would have changed
  for (int o = 0; o < Offsets; o++) begin
    note($sformatf("write at offset %0d: %0d snapshots, %0d whose states the other THRESH changes, %0d with two or more engines affected, %0d wrong, setting visible per engine %0d/%0d/%0d/%0d",
                   o + FirstOffset, cases[o], telling[o], spread[o], wrong[o], visible[o][0],
                   visible[o][1], visible[o][2], visible[o][3]));
    if (telling[o] == 0) begin
      fail($sformatf("no snapshot with a THRESH write at offset %0d that the setting decides",
                     o + FirstOffset));
    end
  end
  if (mismatches != 0) fail($sformatf("%0d results did not follow THRESH of their handover cycle",
                                      mismatches));
endtask

`YD_TOP_TEST("top_sample_lane_stress", test_sample_lane_stress)
`YD_TOP_TEST("top_sample_lane_ahead", test_sample_lane_ahead)
`YD_TOP_TEST("top_eval_thresh_stage", test_eval_thresh_stage)

/* verilator lint_on WIDTHEXPAND */
