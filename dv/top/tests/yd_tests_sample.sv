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

`YD_TOP_TEST("top_sample_lane_stress", test_sample_lane_stress)

/* verilator lint_on WIDTHEXPAND */
