// Top-level temporal engine and flush tests
// Plusargs: +TP_TRACE=<from>:<to> prints the temporal ports and the flush signals per cycle

longint tp_engine_edges = 0;
longint tp_flush_drops = 0;
longint tp_flush_expected = 0;
bit tp_obs_q = 1'b0;
longint tp_clock_gaps = 0;

// Flush as the temporal engine sees it
function automatic bit tp_flushing();
  return u_dut.u_temporal_engine.flush_active_i === 1'b1;
endfunction

// Count the temporal engine's gated edges and the intake flush drops. The engine takes the free
// clock, so an edge counts when yd_pf's engine enable was high in the cycle it ends.
always @(posedge clk) if (u_dut.engine_clk_en[YD_ENG_TEMPORAL] === 1'b1) tp_engine_edges++;

always @(posedge clk) begin
  if (!in_reset) begin
    if (u_dut.u_intake.evt_flush_drop_o === 1'b1) tp_flush_drops++;

    // A record whose next cycle sees the flush active is dropped
    if (tp_obs_q && u_dut.u_intake.flush_active_i === 1'b1) tp_flush_expected++;
  end
  tp_obs_q = !in_reset && obs.valid === 1'b1;
end

// Metadata latency from request transfer to response transfer, per tag
longint tp_req_cycle[16];
bit tp_req_read[16];
longint tp_latency_sum = 0;
longint tp_latency_count = 0;
longint tp_latency_min = -1;
longint tp_latency_max = -1;

always @(posedge clk) begin
  if (!in_reset) begin
    if (md_rsp_valid === 1'b1 && md_rsp_ready === 1'b1 && tp_req_cycle[md_rsp.tag] >= 0) begin
      longint latency;
      latency = cycle - tp_req_cycle[md_rsp.tag];
      tp_latency_sum += latency;
      tp_latency_count++;
      if (tp_latency_min < 0 || latency < tp_latency_min) tp_latency_min = latency;
      if (latency > tp_latency_max) tp_latency_max = latency;
      tp_req_cycle[md_rsp.tag] = -1;
    end
    if (md_req_valid === 1'b1 && md_req_ready === 1'b1) begin
      tp_req_cycle[md_req.tag] = cycle;
      tp_req_read[md_req.tag] = !md_req.write;
    end
  end else begin
    foreach (tp_req_cycle[t]) tp_req_cycle[t] = -1;
  end
end

// Trace window
longint tp_trace_from = -1;
longint tp_trace_to = -1;

initial begin
  string text;
  if ($value$plusargs("TP_TRACE=%s", text)) void'($sscanf(text, "%d:%d", tp_trace_from, tp_trace_to));
end

always @(posedge clk) begin
  if (cycle >= tp_trace_from && cycle <= tp_trace_to) begin
    yd_routed_t routed;
    routed = u_dut.u_alloc_table.routed_o;
    $display("%s", $sformatf({"[%0d] trace obs %b pc %h line %h asid %h acc %0d hit %b fu %b | ",
              "intake fa %b temporal fa %b flush %b | routed %b pc %h line %h tp %b/%0d/%0d ",
              "hit %b fu %b drop %b | cand %b %h | req %b/%b tag %0d w %b idx %0d | rsp %b/%b tag %0d ",
              "| tag error %b busy %b"},
             cycle, obs.valid, obs.pc, obs.line, obs.asid, obs.access, obs.l2_hit, obs.first_use,
             u_dut.u_intake.flush_active_i, u_dut.u_temporal_engine.flush_active_i,
             u_dut.u_temporal_engine.flush_i, routed.demand.valid, routed.demand.pc,
             routed.demand.line, routed.route.eng[YD_ENG_TEMPORAL].train,
             routed.route.eng[YD_ENG_TEMPORAL].degree, routed.route.eng[YD_ENG_TEMPORAL].level,
             routed.demand.l2_hit, routed.demand.first_use, u_dut.u_temporal_engine.train_drop_o,
             u_dut.u_temporal_engine.cand_valid_o, u_dut.u_temporal_engine.cand_o.trigger,
             md_req_valid, md_req_ready, md_req.tag, md_req.write, md_req.index, md_rsp_valid,
             md_rsp_ready, md_rsp.tag, u_dut.u_temporal_engine.md_tag_error_o,
             u_dut.u_temporal_engine.busy_o));
  end
end

// The engine enable must be high in every cycle in which the engine has work
always @(negedge clk) begin
  if (!in_reset && (u_dut.u_temporal_engine.busy_o === 1'b1 || u_md.outstanding_count() != 0) &&
      u_dut.engine_clk_en[YD_ENG_TEMPORAL] !== 1'b1) begin
    tp_clock_gaps++;
  end
end

// Start a test with the responder and the checker at their defaults
task automatic tp_begin(longint budget);
  begin_test(budget);
  u_md.set_defaults();
  u_md.clear_stats();
  u_temporal_checker.check_cands = 1'b1;
  u_temporal_checker.check_drops = 1'b1;
  u_temporal_checker.check_port = 1'b1;
  u_temporal_checker.check_writes = 1'b1;
  u_temporal_checker.check_flush = 1'b1;
  u_temporal_checker.check_complete = 1'b0;
  u_temporal_checker.clear_counts();
  tp_clock_gaps = 0;
  tp_flush_drops = 0;
  tp_flush_expected = 0;
  reg_write(YD_REG_EPOCH, 16);
endtask

// Lines that all miss: count lines over a few L2 sets, more lines per set than data ways
function automatic void tp_chase_lines(int unsigned count, int unsigned sets, int unsigned first_set,
                                       ref yd_line_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    yd_line_t line;
    line = yd_line_t'({$urandom, $urandom});
    line[10:0] = 11'(first_set + (i % sets) * 67);
    lines.push_back(line);
  end
  lines.shuffle();
endfunction

// Lines as above, each on a metadata cache line that none of the 15 lines before it uses, in
// the order of a lap and across the end of one lap into the next. With read responses held the
// record stage then never waits on another index's pending line, but only while no trigger is
// dropped, because the triggers taken after a drop can lie further apart in the list.
function automatic void tp_spread_lines(int unsigned count, int unsigned sets, int unsigned first_set,
                                        ref yd_line_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    yd_line_t line;
    bit clash;
    do begin
      line = yd_line_t'({$urandom, $urandom});
      line[10:0] = 11'(first_set + (i % sets) * 67);
      clash = 1'b0;
      for (int back = 1; back <= 15 && back <= i; back++) begin
        if (yd_model_pkg::md_fold(lines[i-back])[5:0] == yd_model_pkg::md_fold(line)[5:0]) clash = 1'b1;
      end

      // The list is replayed lap after lap, so its end must also keep clear of its start
      for (int first = 0; first <= 15 - int'(count) + i; first++) begin
        if (yd_model_pkg::md_fold(lines[first])[5:0] == yd_model_pkg::md_fold(line)[5:0]) clash = 1'b1;
      end
    end while (clash);
    lines.push_back(line);
  end
endfunction

// Lines as above whose metadata cache lines repeat in one random order every 64 lines, so that
// any 64 lines in a row, across the end of the list too, lie on 64 distinct cache lines. The
// count must be a multiple of 64.
function automatic void tp_period_lines(int unsigned count, int unsigned sets, int unsigned first_set,
                                        ref yd_line_t lines[$]);
  int unsigned order[$];
  if (count % 64 != 0) fail($sformatf("%0d period lines, not a multiple of 64", count));
  for (int k = 0; k < 64; k++) order.push_back(k);
  order.shuffle();
  lines.delete();
  for (int i = 0; i < count; i++) begin
    yd_line_t line;
    line = yd_line_t'({$urandom, $urandom});
    line[10:0] = 11'(first_set + (i % sets) * 67);

    // Steer the cache line through bits 20:15, which leave the L2 set alone
    line[20:15] = line[20:15] ^ yd_model_pkg::md_fold(line)[5:0] ^ 6'(order[i%64]);
    lines.push_back(line);
  end
endfunction

// Train the temporal engine alone, with FLUSH_EN set
task automatic tp_only();
  reg_write(YD_REG_CTRL, 32'h0000_0028);
endtask

// Wait until a number of accesses are outstanding at the responder
task automatic tp_wait_outstanding(int unsigned count, int unsigned limit);
  int unsigned waited;
  waited = 0;
  while (u_md.outstanding_count() < count && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (u_md.outstanding_count() < count) begin
    fail($sformatf("%0d accesses outstanding after %0d cycles, expected %0d",
                   u_md.outstanding_count(), limit, count));
  end
endtask

// Wait until a number of reads are outstanding at the responder
task automatic tp_wait_reads(int unsigned count, int unsigned limit);
  int unsigned waited;
  waited = 0;
  while (u_md.reads_outstanding() < count && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (u_md.reads_outstanding() < count) begin
    fail($sformatf("%0d reads outstanding after %0d cycles, expected %0d", u_md.reads_outstanding(),
                   limit, count));
  end
endtask

task automatic tp_lap(yd_pc_t pc, yd_line_t lines[$], int unsigned spacing, bit wait_done = 1'b1);
  foreach (lines[i]) send(pc, lines[i], spacing);
  if (wait_done) wait_sent(8);
endtask

// Wait for the engine and the port to go quiet
task automatic tp_drain(int unsigned limit = 20_000);
  int unsigned waited;
  waited = 0;
  wait_sent(4);
  while ((u_md.outstanding_count() != 0 || u_dut.u_temporal_engine.busy_o === 1'b1 ||
          tp_flushing()) && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= limit) begin
    fail($sformatf("engine not idle after %0d cycles: %0d accesses outstanding, busy %b", limit,
                   u_md.outstanding_count(), u_dut.u_temporal_engine.busy_o));
  end
endtask

// Close a test: the checker, the responder and the clock rule must be clean
task automatic tp_end();
  tp_drain();
  wait_cycles(20);
  u_temporal_checker.report();
  note($sformatf("responder: %0d requests (%0d reads, %0d writes), %0d responses, peak %0d outstanding",
                 u_md.requests, u_md.reads, u_md.writes, u_md.responses, u_md.peak_outstanding));
  if (u_md.responses + u_md.lost_at_reset != u_md.requests + u_md.injected_responses) begin
    fail($sformatf("%0d requests and %0d injected responses, but %0d responses taken and %0d lost at reset",
                   u_md.requests, u_md.injected_responses, u_md.responses, u_md.lost_at_reset));
  end
  if (tp_clock_gaps != 0) fail($sformatf("temporal engine enable low in %0d cycles with work pending",
                                         tp_clock_gaps));
  if (u_temporal_checker.errors != 0) begin
    fail($sformatf("temporal checker reported %0d errors", u_temporal_checker.errors));
  end
endtask

// Read a 48-bit event counter, low half first; sets built to 0 when the range answers PSLVERR
task automatic tp_counter(int unsigned index, output longint unsigned value, output bit built);
  logic [31:0] low;
  logic [31:0] high;
  logic err_low;
  logic err_high;
  apb_read(yd_reg_addr_t'(YD_REG_COUNTER_FIRST + YD_COUNTER_STRIDE * index), low, err_low);
  apb_read(yd_reg_addr_t'(YD_REG_COUNTER_FIRST + YD_COUNTER_STRIDE * index + YD_COUNTER_HI_OFFSET),
           high, err_high);
  @(negedge clk);
  built = !err_low && !err_high;
  value = {high[15:0], low};
  if (!built) note($sformatf("event counter %0d answers PSLVERR", index));
endtask

// Compare an event counter with a count seen at the ports
task automatic tp_check_counter(int unsigned index, longint unsigned expected, string what);
  longint unsigned value;
  bit built;
  tp_counter(index, value, built);
  if (!built) fail($sformatf("event counter %0d (%s) answers PSLVERR", index, what));
  note($sformatf("event counter %0d (%s) reads %0d, %0d seen", index, what, value, expected));
  if (value != expected) fail($sformatf("event counter %0d (%s) reads %0d, %0d seen", index, what,
                                        value, expected));
endtask

function automatic int unsigned tp_temporal_issued();
  int unsigned total;
  total = 0;
  foreach (pf_log[i]) if (pf_log[i].req.engine == YD_ENG_TEMPORAL) total++;
  return total;
endfunction

// A line with the key of another. Flipping bits 11, 24, 26 and 39, or that pattern moved up by
// which, keeps both line hashes, so the engine takes the new line as the same trigger while the
// L2 and the intake history see a line they have not seen.
function automatic yd_line_t tp_key_twin(yd_line_t line, int unsigned which = 0);
  yd_line_t twin;
  twin = line ^ (yd_line_t'(50'h0_1000_a001) << (11 + which % 11));
  if (yd_model_pkg::md_key(twin) != yd_model_pkg::md_key(line)) begin
    fail($sformatf("twin %h of line %h has another key", twin, line));
  end
  return twin;
endfunction

// Metadata indexes and cache lines already given out by tp_new_line
bit tp_index_used[int unsigned];
bit tp_cache_line_used[int unsigned];

function automatic void tp_forget_lines();
  tp_index_used.delete();
  tp_cache_line_used.delete();
endfunction

// Keep the indexes of a list away from tp_new_line
function automatic void tp_avoid_lines(yd_line_t lines[$]);
  foreach (lines[i]) tp_index_used[int'(yd_model_pkg::md_fold(lines[i])[11:0])] = 1'b1;
endfunction

// A random line with an index of its own, on cache line cache_line, or on a cache line of its
// own when cache_line is negative
function automatic yd_line_t tp_new_line(int cache_line = -1);
  yd_line_t line;
  logic [14:0] fold;
  if (cache_line < 0 && tp_cache_line_used.size() >= 64) fail("no metadata cache line left");
  forever begin
    line = yd_line_t'({$urandom, $urandom});
    if (cache_line >= 0) begin
      fold = yd_model_pkg::md_fold(line);
      line[5:0] = line[5:0] ^ fold[5:0] ^ 6'(cache_line);
    end
    fold = yd_model_pkg::md_fold(line);
    if (tp_index_used.exists(int'(fold[11:0]))) continue;
    if (cache_line < 0 && tp_cache_line_used.exists(int'(fold[5:0]))) continue;
    tp_index_used[int'(fold[11:0])] = 1'b1;
    tp_cache_line_used[int'(fold[5:0])] = 1'b1;
    return line;
  end
endfunction

// Wait for the falling edge inside a cycle
task automatic tp_wait_until(longint target);
  while (cycle < target) @(negedge clk);
endtask

// Reset the block with its logs and return at the falling edge in the last cycle before R
task automatic tp_reset();
  reset_assert(3);
  u_obs.clear();
  clear_logs();
  clear_entry_states();
  llc_changes.delete();
  reset_release();
endtask

// Queue a record for cycle at, behind every record queued before it; call at a falling edge
longint tp_queued_to = 0;

function automatic void tp_send_at(yd_pc_t pc, yd_line_t line, longint at);
  longint from;
  from = u_obs.is_idle() ? cycle + 1 : tp_queued_to;
  if (at < from) fail($sformatf("record for cycle %0d queued too late, in cycle %0d", at, cycle));
  u_obs.push(make_obs(pc, line, asid_now), int'(at - from));
  tp_queued_to = at + 1;
endfunction

// A line must have been taken on the observation port in the cycle planned for it
function automatic void tp_check_taken(yd_line_t line, longint at);
  foreach (obs_log[i]) begin
    if (obs_log[i].obs.line == line) begin
      if (obs_log[i].cycle != at) begin
        fail($sformatf("record of line %h taken in cycle %0d, planned for %0d", line,
                       obs_log[i].cycle, at));
      end
      return;
    end
  end
  fail($sformatf("record of line %h, planned for cycle %0d, never taken", line, at));
endfunction

// Temporal candidates pushed from a cycle on, in order
function automatic void tp_cands_since(longint from, ref yd_line_t lines[$]);
  lines.delete();
  foreach (engine_cand_log[YD_ENG_TEMPORAL][i]) begin
    if (engine_cand_log[YD_ENG_TEMPORAL][i].cycle >= from) begin
      lines.push_back(engine_cand_log[YD_ENG_TEMPORAL][i].cand.trigger);
    end
  end
endfunction

// Compare the temporal candidates from a cycle on with a list
function automatic void tp_expect_cands(longint from, yd_line_t expected[$], string what);
  yd_line_t seen[$];
  tp_cands_since(from, seen);
  note($sformatf("%s: candidates %p, expected %p", what, seen, expected));
  if (seen != expected) fail($sformatf("%s: temporal candidates %p, expected %p", what, seen,
                                       expected));
endfunction

// Cycles in which the temporal engine dropped a routed demand
function automatic void tp_drop_cycles(ref longint cycles[$]);
  cycles.delete();
  foreach (routed_log[i]) begin
    if (routed_log[i].drops[YD_ENG_TEMPORAL]) cycles.push_back(routed_log[i].cycle);
  end
endfunction

// busy_o of the temporal engine must be high from first to last, and low in the cycle after
// when low_after is set
task automatic tp_check_busy(longint first, longint last, bit low_after);
  tp_wait_until(first);
  while (cycle <= last + 1) begin
    if (cycle <= last && u_dut.u_temporal_engine.busy_o !== 1'b1) begin
      fail($sformatf("temporal busy_o low in cycle R+%0d of the clear", cycle - reset_end_cycle()));
    end
    if (cycle == last + 1 && low_after && u_dut.u_temporal_engine.busy_o !== 1'b0) begin
      fail($sformatf("temporal busy_o still high in cycle R+%0d with no work",
                     cycle - reset_end_cycle()));
    end
    @(negedge clk);
  end
endtask

// Metadata requests transferred from a cycle on
function automatic int unsigned tp_requests_since(longint from);
  int unsigned count;
  count = 0;
  foreach (u_md.accesses[i]) if (u_md.accesses[i].cycle >= from) count++;
  return count;
endfunction

// Map trigger indexes and evict them again. A learner PC records held[k] -> held[k+1], which
// allocates the cache line of each held[k] without a read, and an evicting PC then records
// pairs of other indexes on the same cache lines, so held[0] to held[count-1] are written back
// and must be read when a walk looks them up. Both PCs must be new to the training table.
task automatic tp_prime(int unsigned count, yd_pc_t learner, yd_pc_t evictor,
                        output yd_line_t held[$]);
  yd_line_t evict[$];

  // A pair recorded in the clear after reset waits for its end, and would drop the next trigger
  tp_wait_until(reset_end_cycle() + 70);
  held.delete();
  tp_cache_line_used.delete();
  for (int k = 0; k <= count; k++) held.push_back(tp_new_line());
  foreach (held[k]) evict.push_back(tp_new_line(int'(yd_model_pkg::md_fold(held[k])[5:0])));
  foreach (held[k]) send(learner, held[k], 15);
  foreach (evict[k]) send(evictor, evict[k], 15);
  tp_drain();
  note($sformatf("primed %0d indexes: %0d writes so far", count, u_md.writes));
endtask

// Walk ten primed indexes from a new PC with read responses held: the first eight walks each
// leave a read outstanding, the ninth finds no tracker slot and ends, and the tenth pair waits
// for a slot. Exactly eight reads must be outstanding and no further request made.
task automatic tp_hold_eight(yd_pc_t pc, yd_line_t held[$]);
  longint unsigned requests_before;
  u_md.hold_reads = 1'b1;
  for (int k = 0; k < 10; k++) send(pc, tp_key_twin(held[k]), 15);
  wait_sent(40);
  requests_before = u_md.requests;
  wait_cycles(50);
  note($sformatf("held: %0d reads and %0d accesses outstanding", u_md.reads_outstanding(),
                 u_md.outstanding_count()));
  if (u_md.reads_outstanding() != 8 || u_md.outstanding_count() != 8) begin
    fail($sformatf("%0d reads and %0d accesses outstanding, expected 8 reads and nothing else",
                   u_md.reads_outstanding(), u_md.outstanding_count()));
  end
  if (u_md.requests != requests_before) fail("a request was made with eight reads outstanding");
endtask

// Repeated pointer chase: temporal reaches IA and its prefetches lead the demands
task automatic test_tp_chase();
  yd_line_t lines[$];
  yd_pc_t pc;
  yd_state_e state;
  int unsigned covered;
  int unsigned demanded;
  longint lap_start;
  tp_begin(400_000);
  u_md.set_fixed(6);
  u_temporal_checker.check_complete = 1'b1;
  pc = pc_for_hash(10'h123, 1);
  tp_chase_lines(128, 8, 100, lines);
  for (int lap = 0; lap < 8; lap++) begin
    lap_start = cycle;
    tp_lap(pc, lines, 40);
    note($sformatf("lap %0d: temporal %s, %0d temporal prefetches so far", lap,
                   state_text(state_of(pc_fold(pc), YD_ENG_TEMPORAL)), tp_temporal_issued()));
  end

  // Prefetches of the last lap must have issued before their demands
  covered = 0;
  demanded = 0;
  foreach (obs_log[i]) begin
    if (obs_log[i].cycle < lap_start) continue;
    demanded++;
    foreach (pf_log[j]) begin
      if (pf_log[j].req.line == obs_log[i].obs.line && pf_log[j].cycle < obs_log[i].cycle &&
          pf_log[j].cycle >= lap_start - 40 * 128) begin
        covered++;
        break;
      end
    end
  end
  note($sformatf("last lap: %0d of %0d demands prefetched ahead", covered, demanded));
  state = state_of(pc_fold(pc), YD_ENG_TEMPORAL);
  if (!state_is_ia(state)) fail($sformatf("temporal is %s after 8 laps, not IA", state_text(state)));
  if (covered * 10 < demanded * 9) fail("fewer than 90% of the last lap's demands prefetched ahead");
  tp_end();
endtask

// Out-of-order responses, random latency and request backpressure, four chasing PCs
task automatic test_tp_ooo();
  yd_line_t lines[4][$];
  yd_pc_t pcs[4];
  tp_begin(400_000);
  tp_only();
  u_md.set_latency(1, 60);
  u_md.req_ready_pct = 40;
  for (int p = 0; p < 4; p++) begin
    pcs[p] = pc_for_hash(10'(10'h040 + p * 5), 2);
    tp_chase_lines(80, 8, 200 + 16 * p, lines[p]);
  end
  for (int lap = 0; lap < 6; lap++) begin
    for (int i = 0; i < 80; i++) begin
      for (int p = 0; p < 4; p++) send(pcs[p], lines[p][i], $urandom % 7);
    end
    wait_sent(8);
    note($sformatf("lap %0d: %0d candidates, %0d reads, %0d writes, peak %0d outstanding", lap,
                   u_temporal_checker.candidates, u_md.reads, u_md.writes, u_md.peak_outstanding));
  end
  if (u_md.reads == 0 || u_md.writes == 0) fail("no metadata read or write in the run");
  if (u_md.ready_low_cycles == 0) fail("no request met backpressure");
  tp_end();
endtask

// Eight accesses outstanding while training goes on, then the sustained rate
task automatic test_tp_full();
  yd_line_t lines[$];
  yd_line_t held[$];
  yd_pc_t pc;
  longint unsigned qualified_before;
  longint unsigned taken_before;
  longint unsigned drops_before;
  longint unsigned requests_before;
  longint start;
  real rate;
  real stated;
  real measured_latency;
  int unsigned latency;
  tp_begin(600_000);

  // Route every demand to the temporal engine alone, so that an epoch verdict never stops the
  // supply of triggers that the rate is measured on
  reg_write(YD_REG_CTRL, 32'h0000_0038);
  pc = pc_for_hash(10'h2a5, 3);
  tp_forget_lines();
  tp_spread_lines(1024, 16, 300, lines);
  tp_avoid_lines(lines);
  u_md.set_fixed(4);
  tp_lap(pc, lines, 2);
  note($sformatf("warm lap: %0d writes", u_md.writes));

  // Hold read responses until eight reads are outstanding, and keep training
  tp_drain();
  tp_prime(10, pc_for_hash(10'h1b6, 3), pc_for_hash(10'h2c7, 3), held);
  tp_hold_eight(pc_for_hash(10'h3d8, 3), held);
  drops_before = u_temporal_checker.drops;
  requests_before = u_md.requests;
  for (int i = 0; i < 400; i++) send(pc, lines[i], 0);
  wait_sent(50);
  note($sformatf("held: %0d reads outstanding, %0d drops and %0d requests while full",
                 u_md.reads_outstanding(), u_temporal_checker.drops - drops_before,
                 u_md.requests - requests_before));
  if (u_md.outstanding_count() != 8) fail($sformatf("%0d accesses outstanding, expected 8",
                                                    u_md.outstanding_count()));
  if (u_md.requests != requests_before) fail("a request was made with eight accesses outstanding");
  if (u_temporal_checker.drops == drops_before) fail("no training drop while the port was full");
  u_md.hold_reads = 1'b0;
  tp_drain();

  // Measure triggers taken per cycle at a record every cycle, fixed latency
  latency = 20;
  u_md.set_fixed(latency);
  qualified_before = u_temporal_checker.qualified;
  taken_before = u_temporal_checker.taken;
  drops_before = u_temporal_checker.drops;
  tp_latency_sum = 0;
  tp_latency_count = 0;
  start = cycle;
  for (int i = 400; i < 1024; i++) send(pc, lines[i], 0);
  wait_sent(0);
  rate = real'(u_temporal_checker.taken - taken_before) / real'(cycle - start);
  measured_latency = real'(tp_latency_sum) / real'(tp_latency_count);
  stated = 8.0 / (2.0 * measured_latency + 4.0);
  if (stated > 0.25) stated = 0.25;
  $display("B3 rate at latency %0.1f: %0.4f triggers a cycle taken (%0d qualified, %0d taken, %0d dropped in %0d cycles)",
           measured_latency, rate, u_temporal_checker.qualified - qualified_before,
           u_temporal_checker.taken - taken_before, u_temporal_checker.drops - drops_before,
           cycle - start);
  $display("B3 rate stated: min(1/4, 8/(2M+4)) = %0.4f, measured/stated %0.2f", stated,
           rate / stated);
  if (u_temporal_checker.qualified - qualified_before !=
      (u_temporal_checker.taken - taken_before) + (u_temporal_checker.drops - drops_before)) begin
    fail("qualified demands are not all taken or counted as dropped");
  end
  if (u_temporal_checker.drops == drops_before) fail("no training drop at a record every cycle");
  if (rate < 0.75 * stated) fail("sustained training rate below 75% of the stated rate");
  tp_drain();
  tp_check_counter(YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL, u_temporal_checker.drops,
                   "temporal training drops");
  tp_end();
endtask

// Dirty lines written back before reuse, and found again after
task automatic test_tp_writeback();
  yd_line_t lines[$];
  yd_pc_t pc;
  longint unsigned candidates_before;
  tp_begin(400_000);
  u_md.set_fixed(8);
  u_temporal_checker.check_complete = 1'b1;
  tp_only();
  pc = pc_for_hash(10'h311, 4);
  tp_chase_lines(300, 16, 500, lines);
  tp_lap(pc, lines, 12);
  tp_lap(pc, lines, 12);
  note($sformatf("two laps: %0d writes, %0d checked by content", u_md.writes,
                 u_temporal_checker.writes_checked));
  if (u_md.writes == 0) fail("no dirty line was written back");
  candidates_before = u_temporal_checker.candidates;
  tp_lap(pc, lines, 30);
  note($sformatf("third lap: %0d reads, %0d candidates", u_md.reads,
                 u_temporal_checker.candidates - candidates_before));
  if (u_md.reads == 0) fail("no written line was read back");
  if (u_temporal_checker.candidates == candidates_before) fail("no successor found after reuse");
  tp_end();
endtask

// Reset with accesses outstanding, then an unexpected tag in the first cycle after it
task automatic test_tp_reset_outstanding();
  yd_line_t lines[$];
  yd_pc_t pc;
  logic [31:0] data;
  tp_begin(400_000);
  tp_only();
  pc = pc_for_hash(10'h155, 5);

  // Spread lines keep the record stage off another index's pending line, so every tracker
  // slot fills while the responses are held
  tp_spread_lines(512, 16, 700, lines);
  u_md.set_fixed(4);
  tp_lap(pc, lines, 2);
  u_md.hold_responses = 1'b1;
  for (int i = 0; i < 200; i++) send(pc, lines[i], 0);
  tp_wait_outstanding(8, 2000);
  note($sformatf("reset with %0d accesses outstanding", u_md.outstanding_count()));
  reset_assert(3);
  u_obs.clear();
  clear_logs();
  u_md.hold_responses = 1'b0;
  rst_n = 1'b1;
  reset_release_cycle = cycle;
  if (u_md.inject_tag(0, 0) < 0) fail("tag 0 could not be injected");
  wait_cycles(4);
  if (md_rsp_taken.size() != 1 || md_rsp_taken[0] != reset_end_cycle()) begin
    fail("response of cycle R not taken in R");
  end
  reg_read(YD_REG_STATUS, data);
  if (data[0] != 1'b1) fail("STATUS.MD_TAG_ERROR not set by the response in R");
  reg_write(YD_REG_STATUS, 32'h1);
  reg_write(YD_REG_EPOCH, 16);
  tp_only();

  // The engine starts again from empty metadata
  tp_lap(pc, lines, 2);
  tp_lap(pc, lines, 6);
  tp_end();
endtask

// Unexpected tags among real traffic
task automatic test_tp_unexpected();
  yd_line_t lines[$];
  yd_pc_t pc;
  logic [31:0] data;
  int unsigned injected;
  tp_begin(400_000);
  tp_only();
  pc = pc_for_hash(10'h0f7, 6);
  tp_chase_lines(400, 16, 900, lines);
  u_md.set_latency(4, 40);
  tp_lap(pc, lines, 2);
  injected = 0;
  fork
    tp_lap(pc, lines, 3);
    for (int i = 0; i < 60; i++) begin
      wait_cycles(10 + $urandom % 20);
      if (u_md.inject_tag(($urandom % 2) != 0 ? 8 + $urandom % 8 : $urandom % 8, $urandom % 3) >= 0) begin
        injected++;
      end
    end
  join
  tp_drain();
  note($sformatf("%0d unexpected responses sent, %0d flagged by the engine", injected,
                 u_temporal_checker.tag_errors));
  if (u_temporal_checker.tag_errors != u_md.injected_responses) fail("tag errors and injections differ");
  if (u_md.injected_responses == 0) fail("no unexpected response was sent");
  reg_read(YD_REG_STATUS, data);
  if (data[0] != 1'b1) fail("STATUS.MD_TAG_ERROR not set");
  tp_check_counter(YD_CNT_MD_TAG_ERROR, u_md.injected_responses, "metadata tag errors");

  // The bit clears by W1C and stays clear while every tag is expected
  reg_write(YD_REG_STATUS, 32'h1);
  tp_lap(pc, lines, 3);
  reg_read(YD_REG_STATUS, data);
  if (data[0] != 1'b0) fail("STATUS.MD_TAG_ERROR set again with no unexpected tag");
  tp_end();
endtask

// Temporal and stride qualify in one epoch: stride is promoted, temporal blocked
task automatic test_tp_priority();
  yd_line_t lines[$];
  yd_pc_t learner;
  yd_pc_t pc;
  yd_pc_hash_t pc_hash;
  bit seen;
  tp_begin(400_000);
  reg_write(YD_REG_EPOCH, 64);
  u_md.set_fixed(6);
  for (int run = 0; run < 16; run++) begin
    yd_line_t base;
    base = yd_line_t'({$urandom, $urandom});
    base[10:0] = 11'h100;
    for (int i = 0; i < 16; i++) lines.push_back(line_add(base, i));
  end

  // Learn the pairs with the temporal engine alone, under another PC
  learner = pc_for_hash(10'h1c3, 7);
  reg_write(YD_REG_CTRL, 32'h0000_0028);
  tp_lap(learner, lines, 30);
  reg_write(YD_REG_CTRL, 32'h0000_002A);
  pc = pc_for_hash(10'h2d4, 7);
  pc_hash = pc_fold(pc);
  seen = 1'b0;
  for (int lap = 0; lap < 4 && !seen; lap++) begin
    tp_lap(pc, lines, 30);
    foreach (update_log[i]) begin
      yd_state_update_t update;
      update = update_log[i].update;
      if (update.pc_hash != pc_hash || update.cause != YD_UPD_EPOCH) continue;
      if (update.old_state[YD_ENG_STRIDE] == YD_ST_UI && state_is_ia(update.new_state[YD_ENG_STRIDE])) begin
        int snap;
        snap = -1;
        foreach (snap_log[s]) if (snap_log[s].snap.pc_hash == pc_hash && snap_log[s].cycle < update_log[i].cycle) snap = s;
        note($sformatf("stride promoted in cycle %0d: temporal %s -> %s", update_log[i].cycle,
                       state_text(update.old_state[YD_ENG_TEMPORAL]),
                       state_text(update.new_state[YD_ENG_TEMPORAL])));
        if (snap < 0) fail("no snapshot before the promotion");
        note($sformatf("snapshot: stride %0d/%0d, temporal %0d/%0d (confirmed/issued)",
                       snap_log[snap].snap.confirmed[YD_ENG_STRIDE], snap_log[snap].snap.issued[YD_ENG_STRIDE],
                       snap_log[snap].snap.confirmed[YD_ENG_TEMPORAL], snap_log[snap].snap.issued[YD_ENG_TEMPORAL]));
        if (!(snap_log[snap].snap.issued[YD_ENG_TEMPORAL] != 0 && 256 * snap_log[snap].snap.confirmed[YD_ENG_TEMPORAL] >=
              192 * snap_log[snap].snap.issued[YD_ENG_TEMPORAL])) begin
          fail("temporal did not qualify in the epoch that promoted stride");
        end
        if (update.old_state[YD_ENG_TEMPORAL] != YD_ST_UI || update.new_state[YD_ENG_TEMPORAL] != YD_ST_IB0) begin
          fail("temporal was not held back and blocked at IB 0");
        end
        seen = 1'b1;
        break;
      end
    end
  end
  if (!seen) fail("stride was never promoted on the shared PC");
  tp_end();
endtask

// ASID switch with metadata reads in flight
task automatic test_tp_flush_inflight();
  yd_line_t lines[$];
  yd_line_t held[$];
  yd_pc_t pc;
  longint unsigned writes_before;
  longint unsigned cand_before;
  longint drops_before;
  longint expected_before;
  int unsigned sent_during;
  tp_begin(400_000);
  tp_only();
  pc = pc_for_hash(10'h0aa, 8);
  tp_spread_lines(400, 16, 1100, lines);
  u_md.set_fixed(4);
  tp_lap(pc, lines, 2);
  u_md.set_latency(60, 120);
  for (int i = 0; i < 200; i++) send(pc, lines[i], 1);
  tp_wait_outstanding(3, 2000);
  u_obs.clear();
  note($sformatf("ASID switch with %0d accesses outstanding", u_md.outstanding_count()));
  drops_before = tp_flush_drops;
  expected_before = tp_flush_expected;
  asid_now = 16'h0002;
  send(pc, lines[300], 0);
  wait_cycles(3);
  sent_during = 0;
  while (tp_flushing()) begin
    send(pc, lines[301 + sent_during % 90], 0);
    sent_during++;
    @(negedge clk);
  end
  wait_sent(4);
  note($sformatf("flush over after %0d records sent during it, %0d flush drops", sent_during,
                 tp_flush_drops - drops_before));
  if (u_temporal_checker.flushes == 0) fail("no flush ran");
  if (tp_flush_drops - drops_before != tp_flush_expected - expected_before + 1) begin
    fail($sformatf("%0d flush drops, expected the ASID record and %0d records taken during the flush",
                   tp_flush_drops - drops_before, tp_flush_expected - expected_before));
  end
  tp_check_counter(YD_CNT_FLUSH_DROP, tp_flush_drops, "flush drops");

  // Pairs from before the switch are found, and dirty lines still go out
  writes_before = u_md.writes;
  cand_before = u_temporal_checker.candidates;
  tp_lap(pc, lines, 3);
  tp_lap(pc, lines, 3);
  note($sformatf("after the flush: %0d candidates, %0d writes", u_temporal_checker.candidates - cand_before,
                 u_md.writes - writes_before));
  if (u_temporal_checker.candidates == cand_before) fail("no successor found after the flush");
  if (u_md.writes == writes_before) fail("no write-back after the flush");

  // Every tracker slot is free again: eight reads can be outstanding. Walk primed indexes on
  // distinct cache lines one record every 15 cycles, so that no trigger is dropped and each walk
  // needs a read of its own. Records sent back to back leave the taken triggers to the engine's
  // timing, and a record whose pair line waits on another index's held read stops the training.
  // Bypass keeps every record a trigger, and a short latency without pushback lets the eighth
  // write-back finish well inside tp_hold_eight's wait.
  tp_drain();
  reg_write(YD_REG_CTRL, 32'h0000_0038);
  u_md.set_fixed(4);
  u_md.req_ready_pct = 100;
  tp_forget_lines();
  tp_avoid_lines(lines);
  tp_prime(10, pc_for_hash(10'h1b6, 8), pc_for_hash(10'h2c7, 8), held);
  tp_hold_eight(pc_for_hash(10'h3d8, 8), held);
  note("after the flush: eight reads outstanding with read responses held");
  u_md.hold_reads = 1'b0;
  tp_end();
endtask

// Cycles since the latest metadata read still outstanding was requested
function automatic longint tp_read_age();
  longint age;
  age = 1_000_000;
  foreach (tp_req_cycle[t]) begin
    if (tp_req_cycle[t] >= 0 && tp_req_read[t] && cycle - tp_req_cycle[t] < age) begin
      age = cycle - tp_req_cycle[t];
    end
  end
  return age;
endfunction

// Temporal work in flight at each flush start, for top_tp_flush_random
longint tp_cand_last = -1000;
int unsigned tp_flush_starts = 0;
longint tp_flush_start_cycles[$];
int unsigned tp_flush_reads[$];
longint tp_flush_cand_age[$];
bit tp_flush_active_q = 1'b0;

always @(posedge clk) begin
  if (!in_reset) begin
    if (tp_flushing() && !tp_flush_active_q) begin
      tp_flush_starts++;
      tp_flush_start_cycles.push_back(cycle);
      tp_flush_reads.push_back(u_md.reads_outstanding());
      tp_flush_cand_age.push_back(cycle - tp_cand_last);
    end
    if (u_dut.u_temporal_engine.cand_valid_o === 1'b1) tp_cand_last = cycle;
  end
  tp_flush_active_q = !in_reset && tp_flushing();
end

// Flushes under random traffic on every port. Four of the random streams replay chains
// that miss in the L2, and each ASID change is timed while a temporal walk pushes and a
// metadata read is outstanding.
task automatic test_tp_flush_random();
  localparam int unsigned Flushes = 8;
  localparam longint CandWindow = 16;
  yd_gen_cfg_t gen;
  yd_line_t lines[$];
  yd_pc_t pc;
  logic [YD_ASID_W-1:0] asid;
  int unsigned switches;
  int unsigned first_flush;
  tp_begin(800_000);
  u_md.set_latency(40, 80);
  u_md.req_ready_pct = 60;
  set_ready(60);
  u_congestion.start_random(20, 200);
  pc = pc_for_hash(10'h3e1, 9);
  tp_chase_lines(300, 16, 1300, lines);
  tp_lap(pc, lines, 1);
  gen = gen_cfg_default();
  gen.streams = 8;
  gen.jump_pct = 20;
  gen.chains = 4;
  gen.chain_len = 32;
  u_obs.start_random(gen, 40_000, asid_now);
  first_flush = tp_flush_starts;
  switches = 0;
  asid = asid_now;
  fork
    begin
      for (int i = 0; i < 20; i++) begin
        logic [31:0] data;
        wait_cycles(500 + $urandom % 500);
        reg_read(YD_REG_STATUS, data);
      end
    end
    begin
      wait_cycles(3000);
      while (switches < Flushes && !u_obs.is_idle()) begin
        @(negedge clk);
        if (tp_read_age() <= 8 && cycle - tp_cand_last <= 1 && !tp_flushing()) begin
          asid = 16'(1 + (asid % 3));
          u_obs.set_asid(asid);
          switches++;
          while (!tp_flushing()) @(negedge clk);
          while (tp_flushing()) @(negedge clk);
          wait_cycles(1000 + $urandom % 1500);
        end
      end
    end
  join
  wait_sent(8);
  asid_now = asid;
  note($sformatf("%0d flushes, %0d flush cycles, %0d temporal candidates, %0d metadata reads",
                 u_temporal_checker.flushes, u_temporal_checker.flush_cycles,
                 u_temporal_checker.candidates, u_temporal_checker.md_reads));
  for (int i = first_flush; i < tp_flush_starts; i++) begin
    note($sformatf("flush %0d: %0d reads outstanding, last temporal candidate %0d cycles before",
                   i - first_flush, tp_flush_reads[i], tp_flush_cand_age[i]));
    if (tp_flush_reads[i] == 0) fail($sformatf("flush %0d started with no metadata read outstanding",
                                               i - first_flush));
    if (tp_flush_cand_age[i] > CandWindow) begin
      fail($sformatf("flush %0d started %0d cycles after the last temporal candidate",
                     i - first_flush, tp_flush_cand_age[i]));
    end
  end
  if (tp_flush_starts - first_flush < Flushes) begin
    fail($sformatf("%0d flushes in the run, expected %0d", tp_flush_starts - first_flush, Flushes));
  end
  set_ready(100);
  tp_end();
endtask

// A second ASID change and a reset during a flush, and FLUSH_EN cleared during one
task automatic test_tp_flush_outcomes();
  yd_line_t lines[$];
  yd_pc_t pc;
  logic [31:0] data;
  longint unsigned flushes;
  int unsigned waited;
  tp_begin(400_000);
  tp_only();
  pc = pc_for_hash(10'h2b2, 10);
  tp_chase_lines(300, 16, 1500, lines);
  u_md.set_fixed(4);
  tp_lap(pc, lines, 2);

  // Second change during the flush: dropped, adopts nothing, requests nothing
  u_md.set_latency(80, 80);
  for (int i = 0; i < 100; i++) send(pc, lines[i], 1);
  tp_wait_outstanding(2, 2000);
  u_obs.clear();
  flushes = u_temporal_checker.flushes;
  u_obs.push(make_obs(pc, lines[200], 16'h0002), 0);
  u_obs.push(make_obs(pc, lines[201], 16'h0003), 2);
  wait_sent(2);
  if (!tp_flushing()) fail("flush not active when the second change came");
  tp_drain();
  u_obs.push(make_obs(pc, lines[202], 16'h0002), 0);
  wait_sent(20);
  if (u_temporal_checker.flushes != flushes + 1) fail("a record of the flushing ASID flushed again");
  u_obs.push(make_obs(pc, lines[203], 16'h0003), 0);
  wait_sent(20);
  tp_drain();
  if (u_temporal_checker.flushes != flushes + 2) fail("the second ASID did not flush after the first");
  asid_now = 16'h0003;

  // Reset during a flush: no flush after it, and the first record adopts its ASID
  u_md.hold_responses = 1'b1;
  for (int i = 0; i < 100; i++) send(pc, lines[i], 0);
  tp_wait_outstanding(2, 2000);
  u_obs.clear();
  u_obs.push(make_obs(pc, lines[210], 16'h0004), 0);
  wait_sent(3);
  if (!tp_flushing()) fail("flush not waiting on held responses");
  reset_assert(3);
  u_md.hold_responses = 1'b0;
  clear_logs();
  reset_release();
  @(negedge clk);
  if (tp_flushing()) fail("flush still active after reset");
  reg_write(YD_REG_EPOCH, 16);
  tp_only();
  flushes = u_temporal_checker.flushes;
  asid_now = 16'h0005;
  tp_lap(pc, lines, 2);
  if (u_temporal_checker.flushes != flushes) fail("the first record after reset flushed");
  if (routed_log.size() == 0) fail("no demand after the reset");

  // FLUSH_EN cleared during a flush: the flush completes and training resumes
  u_md.set_latency(80, 80);
  for (int i = 0; i < 100; i++) send(pc, lines[i], 1);
  tp_wait_outstanding(2, 2000);
  u_obs.clear();
  u_obs.push(make_obs(pc, lines[220], 16'h0006), 0);
  wait_sent(3);
  if (!tp_flushing()) fail("third flush not active");
  reg_write(YD_REG_CTRL, 32'h0000_0008);
  waited = 0;
  while (tp_flushing() && waited < 5000) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 5000) fail("flush with FLUSH_EN cleared did not complete");
  flushes = u_temporal_checker.flushes;

  // With FLUSH_EN clear a new ASID is taken without a flush
  asid_now = 16'h0007;
  u_md.set_fixed(4);
  tp_lap(pc, lines, 2);
  if (u_temporal_checker.flushes != flushes) fail("an ASID change flushed with FLUSH_EN clear");
  reg_read(YD_REG_STATUS, data);
  if (data[0] != 1'b0) fail("STATUS.MD_TAG_ERROR set with no unexpected tag");
  tp_end();
endtask

// R2 and R5: random L2 contents never become candidates, and pairs survive an ASID switch
task automatic test_tp_r2_r5();
  yd_line_t lines[$];
  yd_pc_t pc;
  longint unsigned writes_before;
  longint unsigned cand_before;
  tp_begin(400_000);
  u_md.fill_random();
  tp_only();
  pc = pc_for_hash(10'h1a9, 11);
  tp_chase_lines(300, 16, 1700, lines);
  u_md.set_fixed(5);
  tp_lap(pc, lines, 4);
  tp_lap(pc, lines, 4);

  // Reset: the lines written before stay in the L2 but must not be read
  reset_block();
  reg_write(YD_REG_EPOCH, 16);
  tp_only();
  tp_lap(pc, lines, 4);
  tp_lap(pc, lines, 4);

  // ASID switch, then the same chase from a new process
  tp_drain();
  asid_now = 16'h0009;
  send(pc, lines[0], 0);
  tp_drain();
  writes_before = u_md.writes;
  cand_before = u_temporal_checker.candidates;
  for (int i = 1; i < 20; i++) send(pc, lines[i], 40);
  wait_sent(40);
  note($sformatf("first 19 demands after the switch: %0d candidates", u_temporal_checker.candidates - cand_before));
  if (u_temporal_checker.candidates == cand_before) fail("no pair from before the switch was found");
  tp_lap(pc, lines, 4);
  if (u_md.writes == writes_before) fail("no write-back after the switch");
  tp_end();
endtask

// L1: temporal disabled with eight reads outstanding, then an ASID flush and re-enable
task automatic test_tp_l1_disable();
  yd_line_t lines[$];
  yd_line_t held[$];
  yd_pc_t pc;
  longint edges;
  longint unsigned requests_before;
  int unsigned waited;
  tp_begin(400_000);
  tp_only();
  tp_forget_lines();
  pc = pc_for_hash(10'h0c5, 12);
  tp_spread_lines(1024, 16, 1900, lines);
  tp_avoid_lines(lines);
  u_md.set_fixed(4);
  tp_lap(pc, lines, 2);
  tp_drain();

  // Eight reads in flight, each for a trigger of its own cache line
  tp_prime(10, pc_for_hash(10'h1d1, 12), pc_for_hash(10'h2e2, 12), held);
  tp_hold_eight(pc_for_hash(10'h3f3, 12), held);
  reg_write(YD_REG_CTRL, 32'h0000_0020);
  note($sformatf("temporal disabled with %0d reads outstanding", u_md.reads_outstanding()));
  edges = tp_engine_edges;
  wait_cycles(100);
  if (tp_engine_edges == edges) fail("temporal clock stopped with accesses outstanding");
  u_md.hold_reads = 1'b0;
  tp_drain();
  if (u_md.responses + u_md.lost_at_reset != u_md.requests + u_md.injected_responses) begin
    fail("a response was not taken");
  end
  wait_cycles(20);
  edges = tp_engine_edges;
  wait_cycles(50);
  note($sformatf("idle and disabled: %0d engine clock edges in 50 cycles", tp_engine_edges - edges));
  if (tp_engine_edges != edges) fail("temporal clock still running when idle and disabled");

  // The next flush completes
  asid_now = 16'h0011;
  send(pc, lines[500], 0);
  wait_sent(2);
  waited = 0;
  while (tp_flushing() && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  if (u_temporal_checker.flushes == 0 || waited >= 2000) fail("the ASID flush did not complete");

  // Re-enabled, the engine trains again and every tracker slot is free
  reg_write(YD_REG_CTRL, 32'h0000_0028);
  requests_before = u_md.requests;
  tp_lap(pc, lines, 2);
  if (u_md.requests == requests_before) fail("no metadata access after re-enable");
  tp_drain();
  tp_prime(10, pc_for_hash(10'h144, 12), pc_for_hash(10'h255, 12), held);
  tp_hold_eight(pc_for_hash(10'h366, 12), held);
  note("eight reads outstanding again after re-enable");
  u_md.hold_reads = 1'b0;
  tp_end();
endtask

// Demands in the clear after reset. D1 records a pair, which waits for the end of the clear,
// so every temporal demand routed behind it in the clear is dropped and counted.
task automatic test_tp_clear_drops();
  localparam int unsigned Behind = 19;
  yd_line_t lines[$];
  yd_line_t expected[$];
  longint drops[$];
  longint expected_drops[$];
  yd_pc_t pc;
  longint r;
  longint from;
  tp_begin(100_000);
  u_md.set_fixed(4);
  tp_forget_lines();
  pc = pc_for_hash(10'h2c9, 13);
  for (int i = 0; i < Behind + 3; i++) lines.push_back(tp_new_line());

  // D0 and D1, then D2 to D20 behind the waiting pair, then D21 well after the clear
  tp_reset();
  r = reset_end_cycle();
  tp_send_at(pc, lines[0], r + 1);
  tp_send_at(pc, lines[1], r + 3);
  for (int i = 0; i < Behind; i++) begin
    tp_send_at(pc, lines[2+i], r + 5 + 2 * i);
    expected_drops.push_back(r + 7 + 2 * i);
  end
  tp_send_at(pc, lines[Behind+2], r + 90);
  tp_check_busy(r, r + 63, 1'b0);
  wait_sent(60);
  tp_check_taken(lines[1], r + 3);
  tp_check_taken(lines[Behind+2], r + 90);

  // Exactly the demands behind D1 are dropped, each in its n+2
  tp_drop_cycles(drops);
  note($sformatf("temporal drops in cycles %p after R = %0d", drops, r));
  if (drops != expected_drops) fail($sformatf("temporal drops in cycles %p, expected %p", drops,
                                              expected_drops));
  tp_check_counter(YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL, Behind, "temporal training drops");
  tp_expect_cands(r, expected, "walks in and after the clear");

  // D0's key walks to D1 and then D21: the pair waited for the clear, and the drops left the
  // training entry as D1 had left it
  from = cycle;
  send(pc, tp_key_twin(lines[0]), 0);
  wait_sent(100);
  expected = '{lines[1], lines[Behind+2]};
  tp_expect_cands(from, expected, "walk of D0's key");
  tp_end();
endtask

// A walk in the clear and a demand in the first cycle after it. Before the reset, cache line 63
// holds the pair D0 -> X, and the clear removes that line only in its last cycle.
task automatic test_tp_clear_first();
  yd_line_t d0;
  yd_line_t x;
  yd_line_t a1;
  yd_line_t expected[$];
  yd_pc_t pc;
  longint r;
  longint from;
  bit routed;
  tp_begin(100_000);
  u_md.set_fixed(4);
  tp_forget_lines();
  d0 = tp_new_line(63);
  x = tp_new_line();
  a1 = tp_new_line();
  pc = pc_for_hash(10'h1e8, 14);
  send(pc_for_hash(10'h0b7, 14), d0, 0);
  send(pc_for_hash(10'h0b7, 14), x, 15);
  tp_drain();

  // D0's key walks from R+60, while line 63 still holds the old pair, and A1 is routed in R+64
  tp_reset();
  r = reset_end_cycle();
  tp_send_at(pc, tp_key_twin(d0), r + 58);
  tp_send_at(pc, a1, r + 62);
  tp_check_busy(r, r + 63, 1'b0);
  wait_sent(60);
  tp_check_taken(a1, r + 62);
  routed = 1'b0;
  foreach (routed_log[i]) begin
    if (routed_log[i].routed.demand.line == a1) begin
      routed = routed_log[i].cycle == r + 64 && routed_log[i].routed.route.eng[YD_ENG_TEMPORAL].train;
    end
  end
  if (!routed) fail("A1 was not routed to the temporal engine in R+64");
  tp_check_counter(YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL, 0, "temporal training drops");
  tp_expect_cands(r, expected, "walks in and after the clear");

  // D0's key now walks to A1 alone
  from = cycle;
  send(pc, tp_key_twin(d0, 1), 0);
  wait_sent(100);
  expected = '{a1};
  tp_expect_cands(from, expected, "walk of D0's key");
  tp_end();
endtask

// Reset again in the middle of the clear, with a pair waiting: the clear starts over and runs
// its full 64 cycles, and the waiting pair is lost
task automatic test_tp_clear_reset();
  yd_line_t lines[$];
  yd_line_t chase[$];
  yd_line_t expected[$];
  yd_pc_t pc;
  longint r;
  longint from;
  longint unsigned cand_before;
  tp_begin(200_000);
  u_md.set_fixed(4);
  tp_forget_lines();
  pc = pc_for_hash(10'h35a, 15);
  for (int i = 0; i < 8; i++) lines.push_back(tp_new_line());

  // D1 records a pair that waits, D2 to D7 are dropped behind it
  tp_reset();
  r = reset_end_cycle();
  for (int i = 0; i < 8; i++) tp_send_at(pc, lines[i], r + 1 + 2 * i);
  tp_wait_until(r + 29);
  if (engine_drops[YD_ENG_TEMPORAL] != 6) begin
    fail($sformatf("%0d temporal drops before the second reset, expected 6",
                   engine_drops[YD_ENG_TEMPORAL]));
  end
  note("reset in cycle R+30 of the clear, with a pair waiting");

  // No work: busy_o covers the clear, which counts no table activity
  tp_reset();
  r = reset_end_cycle();
  if (md_req_valid !== 1'b0) fail("metadata request valid in R");
  tp_check_busy(r, r + 63, 1'b1);
  tp_wait_until(r + 70);
  tp_check_counter(YD_CNT_ACTIVITY + YD_ENG_TEMPORAL, 0, "temporal table activity, which leaves the clear out");
  tp_check_counter(YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL, 0, "temporal training drops");

  // The pair that waited is gone
  from = cycle;
  send(pc, tp_key_twin(lines[0]), 0);
  wait_sent(60);
  tp_expect_cands(from, expected, "walk of D0's key");
  if (tp_requests_since(r) != 0) fail("metadata request after the reset");

  // Training starts again from empty metadata
  tp_chase_lines(200, 16, 2300, chase);
  tp_lap(pc_for_hash(10'h0d6, 15), chase, 8);
  cand_before = u_temporal_checker.candidates;
  tp_lap(pc_for_hash(10'h0d6, 15), chase, 8);
  note($sformatf("second lap after the reset: %0d candidates",
                 u_temporal_checker.candidates - cand_before));
  if (u_temporal_checker.candidates == cand_before) fail("no successor found after the reset");
  tp_end();
endtask

// An ASID flush requested in the clear waits for its end. The pair that waits for the clear
// meets the flush and is not recorded.
task automatic test_tp_clear_flush();
  localparam int unsigned During = 9;
  int offsets[During] = '{10, 20, 30, 40, 50, 60, 66, 67, 68};
  yd_line_t lines[$];
  yd_line_t expected[$];
  yd_pc_t pc;
  longint r;
  longint from;
  longint flush_start;
  tp_begin(100_000);
  u_md.set_fixed(4);
  tp_forget_lines();
  pc = pc_for_hash(10'h26b, 16);
  for (int i = 0; i < During + 6; i++) lines.push_back(tp_new_line());

  // D0 to D2 with the first ASID, the new ASID in R+8, records through the flush, E0 and E1
  tp_reset();
  r = reset_end_cycle();
  asid_now = 16'h0001;
  tp_send_at(pc, lines[0], r + 1);
  tp_send_at(pc, lines[1], r + 3);
  tp_send_at(pc, lines[2], r + 5);
  asid_now = 16'h0002;
  tp_send_at(pc, lines[3], r + 8);
  for (int i = 0; i < During; i++) tp_send_at(pc, lines[4+i], r + offsets[i]);
  tp_send_at(pc, lines[During+4], r + 69);
  tp_send_at(pc, lines[During+5], r + 71);
  tp_check_busy(r, r + 63, 1'b0);
  wait_sent(40);
  tp_check_taken(lines[3], r + 8);
  tp_check_taken(lines[During+4], r + 69);

  // The flush starts in n+2 of the ASID record and clears five cycles after the last busy
  // cycle, R+64, which carries the activity count of the last clear cycle
  flush_start = tp_flush_start_cycles.size() != 0 ? tp_flush_start_cycles[$] : -1;
  note($sformatf("flush from R+%0d, clear in %p, R = %0d", flush_start - r, flush_clear_log, r));
  if (flush_start != r + 10) fail($sformatf("flush started in R+%0d, expected R+10", flush_start - r));
  if (flush_clear_log.size() != 1 || flush_clear_log[0] != r + 69) begin
    fail($sformatf("flush clear in cycles %p, expected R+69 = %0d", flush_clear_log, r + 69));
  end
  tp_check_counter(YD_CNT_RECORD, During + 6, "records");
  tp_check_counter(YD_CNT_FLUSH_DROP, During + 1, "flush drops");
  tp_check_counter(YD_CNT_DEMAND, 5, "demands");
  tp_check_counter(YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL, 1, "temporal training drops");

  // D0's key finds nothing, while E0's key finds E1 and then D0's line, the pair just recorded
  from = cycle;
  send(pc, tp_key_twin(lines[0]), 0);
  wait_sent(60);
  tp_expect_cands(from, expected, "walk of D0's key");
  from = cycle;
  send(pc, tp_key_twin(lines[During+4]), 0);
  wait_sent(100);
  expected = '{lines[During+5], tp_key_twin(lines[0])};
  tp_expect_cands(from, expected, "walk of E0's key");
  tp_end();
endtask

// ASID flush while a walk waits on its metadata read. The flush waits for the response, the
// walk pushes the pair it read and then ends without allocating, and the line it allocated
// before the flush stays cached.
task automatic test_tp_flush_walk_wait();
  yd_line_t held[$];
  yd_line_t expected[$];
  yd_pc_t pc;
  longint from;
  longint unsigned requests_before;
  int unsigned waited;
  int held_index;
  tp_begin(100_000);
  tp_only();
  u_md.set_fixed(4);
  tp_forget_lines();
  tp_prime(4, pc_for_hash(10'h1a4, 17), pc_for_hash(10'h2b5, 17), held);
  pc = pc_for_hash(10'h3c6, 17);

  // The walk of held[0] writes its victim back and waits on the read
  u_md.hold_reads = 1'b1;
  send(pc, tp_key_twin(held[0]), 0);
  tp_wait_reads(1, 200);
  waited = 0;
  while (u_md.outstanding_count() != 1 && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  wait_cycles(10);
  if (u_md.outstanding_count() != 1) fail("the walk's read is not alone on the port");
  requests_before = u_md.requests;
  from = cycle;
  asid_now = 16'h0002;
  send(pc, tp_new_line(), 0);
  wait_sent(3);
  if (!tp_flushing()) fail("no flush after the ASID change");
  note("flush with the walk waiting on its read");
  wait_cycles(100);
  if (!tp_flushing()) fail("flush ended with a read outstanding");
  tp_expect_cands(from, expected, "walk while the read is held");

  // The response lets the walk push held[1]; its next lookup misses and ends the walk
  u_md.hold_reads = 1'b0;
  waited = 0;
  while (tp_flushing() && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 2000) fail("flush did not end after the response");
  if (md_rsp_taken.size() == 0 || flush_clear_log.size() == 0 ||
      flush_clear_log[$] <= md_rsp_taken[$]) begin
    fail("flush cleared before the response was taken");
  end
  if (u_md.requests != requests_before) fail("metadata request during the flush");
  expected = '{held[1]};
  tp_expect_cands(from, expected, "walk across the flush");
  tp_check_counter(YD_CNT_FLUSH_DROP, 1, "flush drops");

  // held[0] is found in the cache without a read, its successors are read
  from = cycle;
  send(pc, tp_key_twin(held[0], 1), 0);
  wait_sent(100);
  tp_drain();
  expected = '{held[1], held[2], held[3]};
  tp_expect_cands(from, expected, "walk of held[0] after the flush");
  held_index = int'(yd_model_pkg::md_fold(held[0])[11:0]);
  foreach (u_md.accesses[i]) begin
    if (u_md.accesses[i].cycle >= from && !u_md.accesses[i].req.write &&
        int'(u_md.accesses[i].req.index) == held_index) begin
      fail($sformatf("index %0d read again after the flush", held_index));
    end
  end
  tp_end();
endtask

// Reset around the cycle in which the record stage maps a line, at each of four cycles, for a
// pair line that is filled empty and for one whose victim is written back before a read
task automatic test_tp_reset_record_map();
  yd_line_t held[$];
  yd_line_t chase[$];
  yd_line_t expected[$];
  yd_line_t first;
  yd_line_t probe;
  yd_pc_t pc;
  longint r;
  longint at;
  longint from;
  longint unsigned cand_before;
  tp_begin(400_000);
  u_md.set_fixed(4);
  tp_forget_lines();
  pc = pc_for_hash(10'h18d, 18);
  for (int variant = 0; variant < 2; variant++) begin
    for (int offset = 1; offset <= 4; offset++) begin
      tp_reset();
      r = reset_end_cycle();
      tp_wait_until(r + 70);

      // A trigger P, then A, whose pair line is checked in A's n+3 and mapped in its n+4
      if (variant == 0) begin
        first = tp_new_line();
        probe = tp_key_twin(first);
        at = cycle + 13;
        tp_send_at(pc, first, cycle + 1);
      end else begin
        tp_prime(1, pc_for_hash(10'h2ee, 18), pc_for_hash(10'h3ff, 18), held);
        probe = tp_key_twin(held[0], 1);
        at = cycle + 2;
        tp_send_at(pc, tp_key_twin(held[0]), cycle + 1);
      end
      tp_send_at(pc, tp_new_line(), at);
      tp_wait_until(at + 2 + offset - 1);
      note($sformatf("%s pair line: reset in n+%0d of the pair's trigger",
                     variant == 0 ? "empty" : "written-back", 2 + offset));
      tp_reset();
      r = reset_end_cycle();
      if (md_req_valid !== 1'b0) fail("metadata request valid in R");
      tp_check_busy(r, r + 63, 1'b1);
      tp_wait_until(r + 70);
      tp_check_counter(YD_CNT_ACTIVITY + YD_ENG_TEMPORAL, 0, "temporal table activity, which leaves the clear out");

      // The pair and its map bit are gone, and nothing is read
      from = cycle;
      send(pc, probe, 0);
      wait_sent(60);
      tp_expect_cands(r, expected, "walk of P's key after the reset");
      if (tp_requests_since(r) != 0) fail("metadata request after the reset");
      tp_check_counter(YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL, 0, "temporal training drops");
    end
  end

  // Training starts again from empty metadata
  tp_chase_lines(200, 16, 2500, chase);
  tp_lap(pc_for_hash(10'h0e7, 18), chase, 8);
  cand_before = u_temporal_checker.candidates;
  tp_lap(pc_for_hash(10'h0e7, 18), chase, 8);
  note($sformatf("second lap after the resets: %0d candidates",
                 u_temporal_checker.candidates - cand_before));
  if (u_temporal_checker.candidates == cand_before) fail("no successor found after the resets");
  tp_end();
endtask

// Accesses outstanding at the responder while read responses are held: the first cycle
// with eight reads outstanding, and the cycles from then on with fewer than eight accesses
// or any of them not a read
bit md_watch_on = 1'b0;
longint md_watch_first = -1;
longint md_watch_cycles = 0;
longint md_watch_short = 0;

always @(negedge clk) begin
  if (md_watch_on && !in_reset) begin
    if (md_watch_first < 0 && u_md.reads_outstanding() == 8) md_watch_first = cycle;
    if (md_watch_first >= 0) begin
      md_watch_cycles++;
      if (u_md.outstanding_count() != 8 || u_md.reads_outstanding() != 8) md_watch_short++;
    end
  end
end

// Walk primed triggers from a new PC with read responses held, one record every spacing
// cycles. Eight reads must become outstanding and stay so, with no request made, until the
// release. The eight responses then come at the responder's latency of one cycle, in eight
// cycles in a row. Returns the first request index after the release.
task automatic md_hold_walks(string what, yd_pc_t walker, yd_line_t held[$], int unsigned triggers,
                             int unsigned spacing, output int after_release,
                             output longint unsigned drops_while_full);
  longint unsigned drops_before;
  longint drop_cycles[$];
  longint released;
  longint last_record;
  int responses_before;
  u_md.set_fixed(1);
  u_md.hold_reads = 1'b1;
  md_watch_first = -1;
  md_watch_cycles = 0;
  md_watch_short = 0;
  md_watch_on = 1'b1;
  drops_before = u_temporal_checker.drops;
  for (int k = 0; k < int'(triggers); k++) send(walker, tp_key_twin(held[k]), spacing);
  wait_sent(100);
  last_record = obs_log[obs_log.size()-1].cycle;
  md_watch_on = 1'b0;

  // Eight reads from the first cycle on, and none of the later walks got a request out
  note($sformatf(
       "%s: eight reads outstanding from cycle %0d, last record in %0d, %0d cycles watched, %0d short, peak %0d accesses",
       what, md_watch_first, last_record, md_watch_cycles, md_watch_short, u_md.peak_outstanding));
  if (md_watch_first < 0) begin
    fail($sformatf("%s: %0d reads and %0d accesses outstanding at most %0d, never eight reads",
                   what, u_md.reads_outstanding(), u_md.outstanding_count(),
                   u_md.peak_outstanding));
  end
  if (md_watch_short != 0) begin
    fail($sformatf("%s: fewer than eight reads outstanding in %0d of %0d cycles after the first",
                   what, md_watch_short, md_watch_cycles));
  end
  if (tp_requests_since(md_watch_first) != 0) begin
    fail($sformatf("%s: %0d requests made with eight reads outstanding", what,
                   tp_requests_since(md_watch_first)));
  end
  if (last_record <= md_watch_first) fail($sformatf("%s: no record came after eight were outstanding",
                                                   what));
  tp_drop_cycles(drop_cycles);
  drops_while_full = 0;
  foreach (drop_cycles[i]) if (drop_cycles[i] > md_watch_first) drops_while_full++;
  note($sformatf("%s: %0d temporal training drops, %0d of them with eight reads outstanding", what,
                 u_temporal_checker.drops - drops_before, drops_while_full));

  // Release at the minimum latency
  responses_before = md_rsp_taken.size();
  after_release = u_md.accesses.size();
  released = cycle;
  u_md.hold_reads = 1'b0;
  wait_cycles(20);
  if (md_rsp_taken.size() < responses_before + 8) begin
    fail($sformatf("%s: %0d responses in the 20 cycles after the release", what,
                   md_rsp_taken.size() - responses_before));
  end
  for (int i = 0; i < 8; i++) begin
    if (md_rsp_taken[responses_before+i] != released + 1 + i) begin
      fail($sformatf("%s: held response %0d taken in cycle %0d, expected %0d", what, i,
                     md_rsp_taken[responses_before+i], released + 1 + i));
    end
  end
endtask

// Eight metadata reads in flight: primed triggers on distinct metadata lines walked with read
// responses held, first one record every 16 cycles, then one every cycle
task automatic test_md_eight_in_flight();
  yd_line_t held[$];
  int after_release;
  longint unsigned drops_while_full;
  logic [14:0] fold;
  bit written_back;
  bit read_back;
  tp_begin(600_000);

  // Temporal alone in allocation bypass, so that no verdict stops the training
  reg_write(YD_REG_CTRL, 32'h0000_0038);
  u_md.set_fixed(1);
  tp_forget_lines();
  tp_prime(12, pc_for_hash(10'h1b6, 3), pc_for_hash(10'h2c7, 3), held);

  // Twelve walks: the first eight leave a read each, the ninth finds no slot and ends, the
  // tenth trigger's pair waits for a slot, and the last two are dropped behind it
  md_hold_walks("spaced", pc_for_hash(10'h3d8, 3), held, 12, 15, after_release, drops_while_full);
  if (drops_while_full != 2) begin
    fail($sformatf("spaced: %0d training drops with eight reads outstanding, expected 2",
                   drops_while_full));
  end

  // The waiting pair then takes the first free slot: its line's victim is written back and
  // the line of the ninth trigger is read
  fold = yd_model_pkg::md_fold(held[8]);
  written_back = 1'b0;
  read_back = 1'b0;
  for (int i = after_release; i < u_md.accesses.size(); i++) begin
    yd_md_req_t req;
    req = u_md.accesses[i].req;
    if (req.write && req.index[5:0] == fold[5:0] && req.index != fold[11:0]) written_back = 1'b1;
    if (!req.write && req.index == fold[11:0] && written_back) read_back = 1'b1;
  end
  if (!read_back) fail("spaced: the waiting pair's line was not written back and read after the release");
  note("spaced: the waiting pair's line was written back and read after the release");
  tp_drain();

  // One record a cycle over 60 primed triggers
  tp_reset();
  reg_write(YD_REG_CTRL, 32'h0000_0038);
  reg_write(YD_REG_EPOCH, 16);
  tp_forget_lines();
  tp_prime(60, pc_for_hash(10'h1b9, 4), pc_for_hash(10'h2ca, 4), held);
  md_hold_walks("dense", pc_for_hash(10'h3db, 4), held, 60, 0, after_release, drops_while_full);
  if (drops_while_full == 0) fail("dense: no training drop with eight reads outstanding");
  tp_end();
endtask

// Sustained training rate with dirty victims. Each latency starts from reset, one PC sends a
// record every 4 cycles, and every record is a miss on a fresh line with a metadata index of its
// own. The rate of min(1/4, 8/(2M+7)) is an approximate figure, so 0.9 of it passes.
localparam int unsigned TpRateWarm = 200;
localparam int unsigned TpRateMeasured = 500;
localparam int unsigned TpRateSpacing = 4;
localparam real TpRateTolerance = 0.9;

// Lines for one latency, each on an index of its own. The cache lines repeat one random order
// every 64 lines, so from the 65th pair on every pair line evicts the dirty line of the pair
// recorded 64 triggers before, which has long been filled.
function automatic void tp_rate_lines(int unsigned count, ref yd_line_t lines[$]);
  int unsigned order[$];
  bit used[int unsigned];
  for (int k = 0; k < 64; k++) order.push_back(k);
  order.shuffle();
  lines.delete();
  for (int i = 0; i < count; i++) begin
    yd_line_t line;
    logic [14:0] fold;
    do begin
      line = yd_line_t'({$urandom, $urandom});
      line[20:15] = line[20:15] ^ yd_model_pkg::md_fold(line)[5:0] ^ 6'(order[i%64]);
      fold = yd_model_pkg::md_fold(line);
    end while (used.exists(int'(fold[11:0])));
    used[int'(fold[11:0])] = 1'b1;
    lines.push_back(line);
  end
endfunction

// Read TRAIN_DROP3 with the low half's access phase in cycle at, so that it counts the drops up
// to at - 1. Call it at a falling edge two or more cycles before.
task automatic tp_rate_drops(longint at, output longint unsigned value);
  yd_reg_addr_t address;
  logic [31:0] low;
  logic [31:0] high;
  logic err;
  longint access;
  address = yd_reg_addr_t'(YD_REG_COUNTER_FIRST +
                           YD_COUNTER_STRIDE * (YD_CNT_TRAIN_DROP + YD_ENG_TEMPORAL));
  tp_wait_until(at - 2);
  apb_read(address, low, err);
  access = apb_done_cycle;
  if (err) fail("TRAIN_DROP3 low half answers PSLVERR");
  apb_read(yd_reg_addr_t'(address + YD_COUNTER_HI_OFFSET), high, err);
  if (err) fail("TRAIN_DROP3 high half answers PSLVERR");
  @(negedge clk);
  if (access != at) fail($sformatf("TRAIN_DROP3 read in cycle %0d, planned for %0d", access, at));
  value = {high[15:0], low};
endtask

// Drops seen at the port up to a cycle
function automatic longint unsigned tp_rate_port_drops(longint last);
  longint unsigned count;
  count = 0;
  foreach (routed_log[i]) begin
    if (routed_log[i].cycle <= last && routed_log[i].drops[YD_ENG_TEMPORAL]) count++;
  end
  return count;
endfunction

// Taken rate per latency
task automatic tp_rate_dirty(int unsigned latencies[$]);
  yd_pc_t pc;
  string below;
  below = "";
  tp_begin(longint'(latencies.size()) * 5_000 + 2_000);
  pc = pc_for_hash(10'h0d3, 5);
  foreach (latencies[l]) begin
    yd_line_t lines[$];
    int unsigned latency;
    int unsigned records;
    longint start;
    longint unsigned warm_drops;
    longint unsigned all_drops;
    longint unsigned drops;
    longint unsigned taken;
    longint unsigned writes_before;
    longint unsigned reads_before;
    real rate;
    real bound;
    real ratio;
    string verdict;

    // Restart at an exact latency
    latency = latencies[l];
    records = TpRateWarm + TpRateMeasured;
    reset_block();
    tp_only();
    u_md.set_exact(latency);
    tp_latency_min = -1;
    tp_latency_max = -1;
    writes_before = u_md.writes;
    reads_before = u_md.reads;
    tp_rate_lines(records, lines);

    // Queue the records after the clear
    tp_wait_until(reset_end_cycle() + 70);
    start = cycle + 4;
    for (int i = 0; i < int'(records); i++) tp_send_at(pc, lines[i], start + TpRateSpacing * i);

    // A record routed in n+2 is taken or dropped there, so each read falls between the routing
    // of the last record it counts and the next one
    tp_rate_drops(start + TpRateSpacing * TpRateWarm + 1, warm_drops);
    tp_rate_drops(start + TpRateSpacing * records + 1, all_drops);
    tp_drain();

    // Check the stimulus as planned
    if (obs_log.size() != records || routed_log.size() != records) begin
      fail($sformatf("latency %0d: %0d records and %0d demands, expected %0d", latency,
                     obs_log.size(), routed_log.size(), records));
    end
    foreach (routed_log[i]) begin
      if (obs_log[i].cycle != start + TpRateSpacing * i) begin
        fail($sformatf("latency %0d: record %0d taken in cycle %0d, planned for %0d", latency, i,
                       obs_log[i].cycle, start + TpRateSpacing * i));
      end
      if (routed_log[i].cycle != obs_log[i].cycle + 2 ||
          !routed_log[i].routed.route.eng[YD_ENG_TEMPORAL].train ||
          routed_log[i].routed.demand.l2_hit || routed_log[i].routed.demand.first_use) begin
        fail($sformatf("latency %0d: record %0d routed in cycle %0d without a temporal miss training",
                       latency, i, routed_log[i].cycle));
      end
    end
    if (tp_latency_count == 0 || tp_latency_min != latency || tp_latency_max != latency) begin
      fail($sformatf("latency %0d: metadata latency from %0d to %0d cycles", latency,
                     tp_latency_min, tp_latency_max));
    end

    // Compare the counter with the port
    if (warm_drops != tp_rate_port_drops(start + TpRateSpacing * TpRateWarm) ||
        all_drops != tp_rate_port_drops(start + TpRateSpacing * records)) begin
      fail($sformatf("latency %0d: TRAIN_DROP3 reads %0d and %0d, %0d and %0d seen", latency,
                     warm_drops, all_drops, tp_rate_port_drops(start + TpRateSpacing * TpRateWarm),
                     tp_rate_port_drops(start + TpRateSpacing * records)));
    end

    // Rate against the bound
    drops = all_drops - warm_drops;
    taken = TpRateMeasured - drops;
    rate = real'(taken) / real'(TpRateMeasured * TpRateSpacing);
    bound = 8.0 / (2.0 * real'(latency) + 7.0);
    if (bound > 0.25) bound = 0.25;
    ratio = rate / bound;
    if (ratio < TpRateTolerance) verdict = "below 0.9";
    else verdict = "passes";
    note($sformatf({"rate at latency %0d: %0d taken, %0d dropped of %0d (%0d dropped in warm-up), ",
                    "%0.4f triggers a cycle, bound %0.4f, ratio %0.3f, %s; %0d writes, %0d reads"},
                   latency, taken, drops, TpRateMeasured, warm_drops, rate, bound, ratio, verdict,
                   u_md.writes - writes_before, u_md.reads - reads_before));
    if (ratio < TpRateTolerance) begin
      below = {below, $sformatf(" M=%0d (ratio %0.3f)", latency, ratio)};
    end
  end
  if (below != "") fail($sformatf("taken rate below 0.9 of min(1/4, 8/(2M+7)) at%s", below));
  tp_end();
endtask

task automatic test_tp_rate_dirty();
  int unsigned latencies[$];
  latencies = {1, 4, 5, 8};
  tp_rate_dirty(latencies);
endtask

task automatic test_tp_rate_dirty_sweep();
  int unsigned latencies[$];
  latencies = {1, 2, 3, 4, 5, 6, 8, 10, 14, 20};
  tp_rate_dirty(latencies);
endtask

`YD_TOP_TEST("top_tp_chase", test_tp_chase)
`YD_TOP_TEST("top_tp_ooo", test_tp_ooo)
`YD_TOP_TEST("top_tp_full", test_tp_full)
`YD_TOP_TEST("top_tp_writeback", test_tp_writeback)
`YD_TOP_TEST("top_tp_reset_outstanding", test_tp_reset_outstanding)
`YD_TOP_TEST("top_tp_unexpected", test_tp_unexpected)
`YD_TOP_TEST("top_tp_priority", test_tp_priority)
`YD_TOP_TEST("top_tp_flush_inflight", test_tp_flush_inflight)
`YD_TOP_TEST("top_tp_flush_random", test_tp_flush_random)
`YD_TOP_TEST("top_tp_flush_outcomes", test_tp_flush_outcomes)
`YD_TOP_TEST("top_tp_r2_r5", test_tp_r2_r5)
`YD_TOP_TEST("top_tp_l1_disable", test_tp_l1_disable)
`YD_TOP_TEST("top_tp_clear_drops", test_tp_clear_drops)
`YD_TOP_TEST("top_tp_clear_first", test_tp_clear_first)
`YD_TOP_TEST("top_tp_clear_reset", test_tp_clear_reset)
`YD_TOP_TEST("top_tp_clear_flush", test_tp_clear_flush)
`YD_TOP_TEST("top_tp_flush_walk_wait", test_tp_flush_walk_wait)
`YD_TOP_TEST("top_tp_reset_record_map", test_tp_reset_record_map)
`YD_TOP_TEST("top_md_eight_in_flight", test_md_eight_in_flight)
`YD_TOP_TEST("top_tp_rate_dirty", test_tp_rate_dirty)
`YD_TOP_TEST("top_tp_rate_dirty_sweep", test_tp_rate_dirty_sweep)
