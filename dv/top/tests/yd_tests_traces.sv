// Top-level trace-driven tests

// The mixed trace set: every kernel trace back to back, in this order, under one
// ASID, with an idle gap after each so that its prefetches drain
localparam int TraceKernels = 5;
localparam int TraceGap = 500;
string trace_names[TraceKernels] = '{"copy", "column", "gather", "list", "mixed"};

// Figures of one pass over the mixed set
typedef struct {
  longint records;
  longint activity;
  longint kernel_records[TraceKernels];
  longint kernel_activity[TraceKernels];
  longint engine_activity[YD_NUM_ENGINES];
  longint train_drops[YD_NUM_ENGINES];
  longint issued;
  longint confirmed;
  longint demand_misses;
  longint covered_count;
} yd_trace_stats_t;

bit trace_counting = 1'b0;
int trace_kernel_now;
longint trace_bounds[TraceKernels];
yd_trace_stats_t trace_stats;
bit trace_covered[$];
longint trace_late_seen;

// Count the events of every cycle of a pass from the design's own strobes, and
// classify each record with what the L2 model saw: a record is covered when it
// hits a line filled by a prefetch (first use) or meets a prefetch in flight
always @(posedge clk) begin
  if (trace_counting && rst_n === 1'b1) begin
    longint record_index;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      trace_stats.engine_activity[e] += u_dut.u_regs.events.activity[e];
      trace_stats.activity += u_dut.u_regs.events.activity[e];
      trace_stats.kernel_activity[trace_kernel_now] += u_dut.u_regs.events.activity[e];
      trace_stats.train_drops[e] += u_dut.u_regs.events.train_drop[e];
    end
    trace_stats.issued += $countones(u_dut.u_regs.events.issued);
    trace_stats.confirmed += $countones(u_dut.u_regs.events.confirmed);
    if (u_dut.u_regs.events.record === 1'b1) begin
      trace_stats.records++;
      trace_stats.kernel_records[trace_kernel_now]++;
    end
    if (obs.valid === 1'b1) begin
      bit covered;
      record_index = trace_covered.size();
      while (trace_kernel_now + 1 < TraceKernels &&
             record_index >= trace_bounds[trace_kernel_now]) begin
        trace_kernel_now++;
      end
      covered = obs.first_use === 1'b1 || u_l2.late_events != trace_late_seen;
      if (obs.l2_hit !== 1'b1 || obs.first_use === 1'b1) trace_stats.demand_misses++;
      if (covered) trace_stats.covered_count++;
      trace_covered.push_back(covered);
    end
    trace_late_seen = u_l2.late_events;
  end
end

// Run the mixed set once from reset, with or without allocation
task automatic trace_pass(bit bypass, output yd_trace_stats_t stats, output bit covered[$]);
  logic [31:0] ctrl;
  longint total;
  begin_test(3_000_000);
  reg_read(YD_REG_CTRL, ctrl);
  ctrl[4] = bypass;
  reg_write(YD_REG_CTRL, ctrl);

  // Load every trace of the set
  total = 0;
  for (int k = 0; k < TraceKernels; k++) begin
    int count;
    count = u_obs.load_trace($sformatf("dv/tests/cases/traces/%s.trc", trace_names[k]));
    if (count <= 0) fail($sformatf("trace %s did not load", trace_names[k]));
    u_obs.push_idle(TraceGap);
    total += count;
    trace_bounds[k] = total;
  end
  note($sformatf("%s pass: %0d records loaded", bypass ? "bypass" : "allocation", total));

  // Count until the set has drained
  trace_stats = '{default: 0};
  trace_covered.delete();
  trace_kernel_now = 0;
  trace_late_seen = u_l2.late_events;
  trace_counting = 1'b1;
  wait_sent(TraceGap);
  trace_counting = 1'b0;
  if (trace_stats.records != total) begin
    fail($sformatf("%0d records taken of %0d sent", trace_stats.records, total));
  end
  stats = trace_stats;
  covered = trace_covered;
endtask

// Table reads plus writes per 1,000 records
function automatic real per_thousand(longint count, longint records);
  return records == 0 ? 0.0 : 1000.0 * real'(count) / real'(records);
endfunction

function automatic void trace_print(string name, yd_trace_stats_t stats);
  note($sformatf("%s: %0d records, %0d table accesses, %.1f per 1,000 records", name,
                 stats.records, stats.activity, per_thousand(stats.activity, stats.records)));
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    note($sformatf("%s: engine %0d, %0d table accesses, %0d training drops", name, e,
                   stats.engine_activity[e], stats.train_drops[e]));
  end
  note($sformatf("%s: %0d issued, %0d confirmed, %0d L2 demand misses, %0d covered", name,
                 stats.issued, stats.confirmed, stats.demand_misses, stats.covered_count));
endfunction

// Table activity with allocation at least 35% below bypass
task automatic test_trace_activity();
  yd_trace_stats_t bypass;
  yd_trace_stats_t allocated;
  bit bypass_covered[$];
  bit allocated_covered[$];
  real ratio;
  trace_pass(1'b1, bypass, bypass_covered);
  trace_pass(1'b0, allocated, allocated_covered);
  trace_print("bypass", bypass);
  trace_print("allocation", allocated);

  // Report each kernel of the set
  for (int k = 0; k < TraceKernels; k++) begin
    real kernel_bypass;
    real kernel_allocated;
    kernel_bypass = per_thousand(bypass.kernel_activity[k], bypass.kernel_records[k]);
    kernel_allocated = per_thousand(allocated.kernel_activity[k], allocated.kernel_records[k]);
    note($sformatf("kernel %s: %.1f per 1,000 records with allocation, %.1f in bypass, %.1f%% lower",
                   trace_names[k], kernel_allocated, kernel_bypass,
                   kernel_bypass == 0.0 ? 0.0 : 100.0 * (1.0 - kernel_allocated / kernel_bypass)));
  end

  if (bypass.activity == 0) fail("no table activity counted in bypass");
  ratio = per_thousand(allocated.activity, allocated.records) /
      per_thousand(bypass.activity, bypass.records);
  note($sformatf("table activity: %.1f%% lower with allocation, target at least 35%%",
                 100.0 * (1.0 - ratio)));
  if (ratio > 0.65) fail($sformatf("table activity only %.1f%% below bypass", 100.0 * (1.0 - ratio)));
endtask

// Confirmed over issued of at least 0.55, and at least 90% of what bypass covers
task automatic test_trace_quality();
  yd_trace_stats_t bypass;
  yd_trace_stats_t allocated;
  bit bypass_covered[$];
  bit allocated_covered[$];
  longint both;
  longint bypass_only;
  real accuracy;
  real kept;
  trace_pass(1'b1, bypass, bypass_covered);
  trace_pass(1'b0, allocated, allocated_covered);
  trace_print("bypass", bypass);
  trace_print("allocation", allocated);
  if (bypass_covered.size() != allocated_covered.size()) fail("the passes saw different records");

  // Compare coverage record by record
  both = 0;
  bypass_only = 0;
  foreach (bypass_covered[i]) begin
    if (bypass_covered[i] && allocated_covered[i]) both++;
    if (bypass_covered[i] && !allocated_covered[i]) bypass_only++;
  end
  if (allocated.issued == 0) fail("no prefetch issued with allocation");
  if (both + bypass_only == 0) fail("bypass covered no miss");
  accuracy = real'(allocated.confirmed) / real'(allocated.issued);
  kept = real'(both) / real'(both + bypass_only);
  note($sformatf("bypass: confirmed over issued %.3f", real'(bypass.confirmed) /
                 (bypass.issued == 0 ? 1.0 : real'(bypass.issued))));
  note($sformatf("allocation: confirmed over issued %.3f, target at least 0.55", accuracy));
  note($sformatf("allocation covers %0d of the %0d misses that bypass covers (%.1f%%), target at least 90%%",
                 both, both + bypass_only, 100.0 * kept));
  if (accuracy < 0.55 || kept < 0.90) begin
    fail($sformatf("confirmed over issued %.3f, coverage kept %.1f%%", accuracy, 100.0 * kept));
  end
endtask

`YD_TOP_TEST("top_trace_activity", test_trace_activity)
`YD_TOP_TEST("top_trace_quality", test_trace_quality)
