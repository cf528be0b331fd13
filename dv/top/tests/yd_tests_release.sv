// Top-level tests of disabled engine gates and same-cycle metadata responses

// The monitors keep their counts with blocking assignments in clocked processes, and
// their arithmetic widens and narrows port fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned GateDrainLimit = 2000;
localparam int unsigned GateFlushLimit = 2000;

// Engine ports by engine ID
function automatic bit gate_enable(int engine);
  case (engine)
    YD_ENG_STREAM: return u_dut.u_stream_engine.clk_en_i !== 1'b0;
    YD_ENG_STRIDE: return u_dut.u_stride_engine.clk_en_i !== 1'b0;
    YD_ENG_SPATIAL: return u_dut.u_spatial_engine.clk_en_i !== 1'b0;
    default: return u_dut.u_temporal_engine.clk_en_i !== 1'b0;
  endcase
endfunction

function automatic bit gate_busy(int engine);
  case (engine)
    YD_ENG_STREAM: return u_dut.u_stream_engine.busy_o !== 1'b0;
    YD_ENG_STRIDE: return u_dut.u_stride_engine.busy_o !== 1'b0;
    YD_ENG_SPATIAL: return u_dut.u_spatial_engine.busy_o !== 1'b0;
    default: return u_dut.u_temporal_engine.busy_o !== 1'b0;
  endcase
endfunction

// Table accesses of the cycle; an unknown count reads as one
function automatic int unsigned gate_activity(int engine);
  case (engine)
    YD_ENG_STREAM: begin
      if ($isunknown(u_dut.u_stream_engine.activity_o)) return 1;
      return int'(u_dut.u_stream_engine.activity_o);
    end
    YD_ENG_STRIDE: begin
      if ($isunknown(u_dut.u_stride_engine.activity_o)) return 1;
      return int'(u_dut.u_stride_engine.activity_o);
    end
    YD_ENG_SPATIAL: begin
      if ($isunknown(u_dut.u_spatial_engine.activity_o)) return 1;
      return int'(u_dut.u_spatial_engine.activity_o);
    end
    default: begin
      if ($isunknown(u_dut.u_temporal_engine.activity_o)) return 1;
      return int'(u_dut.u_temporal_engine.activity_o);
    end
  endcase
endfunction

// The flush terms of the engine enables: a flush active or clearing
function automatic bit gate_flushing();
  return u_dut.u_flush_ctrl.flush_active_o !== 1'b0 || u_dut.u_flush_ctrl.flush_clear_o !== 1'b0;
endfunction

function automatic bit gate_routed_training(int engine);
  yd_routed_t routed;
  routed = u_dut.u_alloc_table.routed_o;
  return routed.demand.valid === 1'b1 && routed.route.eng[engine].train === 1'b1;
endfunction

// Gate watch of one disabled engine, from the cycle its work has drained to the access cycle
// of the CTRL write that enables it again
int gate_watch_engine = -1;
longint gate_watch_from = 0;
longint gate_watch_last = 0;
longint unsigned gate_watch_cycles;
longint unsigned gate_watch_records;
longint unsigned gate_watch_intake;
longint unsigned gate_watch_flush;
longint unsigned gate_open_cycles;
longint unsigned gate_busy_cycles;
longint unsigned gate_active_cycles;
longint unsigned gate_routed_cycles;
longint gate_first_open;
string gate_first_open_text;
longint gate_first_busy;
longint gate_first_active;

// Failures of the gate rule, kept so that every engine is tried before the test fails
string gate_failures[$];

function automatic void gate_watch_start(int engine, longint from);
  gate_watch_from = from;
  gate_watch_last = -1;
  gate_watch_cycles = 0;
  gate_watch_records = 0;
  gate_watch_intake = 0;
  gate_watch_flush = 0;
  gate_open_cycles = 0;
  gate_busy_cycles = 0;
  gate_active_cycles = 0;
  gate_routed_cycles = 0;
  gate_first_open = -1;
  gate_first_open_text = "";
  gate_first_busy = -1;
  gate_first_active = -1;
  gate_watch_engine = engine;
endfunction

always @(posedge clk) begin
  if (gate_watch_engine >= 0 && !in_reset && cycle >= gate_watch_from) begin
    int engine;
    bit flushing;
    bit intake;
    engine = gate_watch_engine;
    flushing = gate_flushing();
    intake = u_dut.u_intake.record_valid_o === 1'b1;
    gate_watch_cycles++;
    gate_watch_last = cycle;
    if (obs.valid === 1'b1) gate_watch_records++;
    if (intake) gate_watch_intake++;
    if (flushing) gate_watch_flush++;
    if (gate_routed_training(engine)) gate_routed_cycles++;

    // Only the flush terms may open the gate of a drained, disabled engine
    if (gate_enable(engine) && !flushing) begin
      if (gate_open_cycles == 0) begin
        gate_first_open = cycle;
        gate_first_open_text = $sformatf(
            "record_valid_o %b, busy_o %b, routed training %b, flush %b",
            intake,
            gate_busy(engine),
            gate_routed_training(engine),
            flushing
        );
      end
      gate_open_cycles++;
    end
    if (gate_busy(engine) && !flushing) begin
      if (gate_busy_cycles == 0) gate_first_busy = cycle;
      gate_busy_cycles++;
    end
    if (gate_activity(engine) != 0) begin
      if (gate_active_cycles == 0) gate_first_active = cycle;
      gate_active_cycles++;
    end

    // The CTRL write that sets the engine's enable bit ends the watch with its access cycle
    if (u_apb.first_access() && pwrite && {paddr[11:2], 2'b00} == YD_REG_CTRL && pstrb[0] &&
        pwdata[engine]) begin
      gate_watch_engine = -1;
    end
  end
end

// An engine with work must have its gate open: busy_o, and for temporal an access outstanding
bit gate_closed_watch = 1'b0;
longint unsigned gate_closed_busy[YD_NUM_ENGINES];
longint gate_closed_first[YD_NUM_ENGINES];

function automatic void gate_closed_clear();
  gate_closed_watch = 1'b1;
  foreach (gate_closed_busy[e]) begin
    gate_closed_busy[e] = 0;
    gate_closed_first[e] = -1;
  end
endfunction

always @(posedge clk) begin
  if (gate_closed_watch && !in_reset) begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if ((gate_busy(e) || (e == YD_ENG_TEMPORAL && u_md.outstanding_count() != 0)) &&
          !gate_enable(e)) begin
        if (gate_closed_busy[e] == 0) gate_closed_first[e] = cycle;
        gate_closed_busy[e]++;
      end
    end
  end
end

// Errors of the shared checkers, for a test that fails on its own rule before its end
function automatic string release_checker_errors();
  return $sformatf("scoreboard %0d, temporal checker %0d, responder %0d, port rules %0d",
                   u_scoreboard.error_count(), u_temporal_checker.errors, u_md.errors,
                   port_errors);
endfunction

// Record a failure of the gate rule and go on
function automatic void gate_failure(string text);
  gate_failures.push_back(text);
  $display("[%0d] gate rule: %s", cycle, text);
endfunction

// CTRL with FLUSH_EN set, allocation bypass and CLOCK_FORCE clear. Bypass routes every demand
// to every enabled engine, so each engine trains again as soon as it is enabled.
task automatic gate_ctrl(logic [3:0] engines, output longint access_cycle);
  reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b1, engines});
  access_cycle = apb_done_cycle;
endtask

// Wait until the engine has drained: no training can still reach it, busy_o is low, no flush
// is active or clearing and, for temporal, no metadata access is outstanding. Returns the
// first such cycle, or -1 when the bound runs out.
task automatic gate_wait_drain(int engine, longint earliest, longint bound_from,
                               output longint drained);
  while (cycle < earliest || gate_busy(engine) || gate_flushing() ||
         (engine == YD_ENG_TEMPORAL && u_md.outstanding_count() != 0)) begin
    if (cycle > bound_from + GateDrainLimit) begin
      drained = -1;
      return;
    end
    @(negedge clk);
  end
  drained = cycle;
endtask

// Routed trainings of an engine after a cycle
function automatic int unsigned gate_trainings_since(int engine, longint from);
  int unsigned count;
  count = 0;
  foreach (routed_log[i]) begin
    if (routed_log[i].cycle > from && routed_log[i].routed.route.eng[engine].train) count++;
  end
  return count;
endfunction

function automatic int unsigned gate_cands_since(int engine, longint from);
  int unsigned count;
  count = 0;
  foreach (engine_cand_log[engine][i]) if (engine_cand_log[engine][i].cycle > from) count++;
  return count;
endfunction

// Watch a disabled engine from its drain for a number of cycles under traffic, then enable
// every engine again and check that the engine trains and pushes as before. The drain bound
// counts from bound_from.
task automatic gate_disabled_period(int engine, longint disable_cycle, longint bound_from,
                                    int unsigned watch, string what);
  longint drained;
  longint enable_cycle;
  longint lo_cycle;
  longint unsigned counter_at_drain;
  longint unsigned counter_at_end;
  longint unsigned counter_after;
  longint unsigned seen_at_drain;
  longint unsigned seen_at_end;
  longint unsigned taken_before;
  longint unsigned requests_before;
  string name;
  name = sys_engine_name(engine);

  // A record routed in the cycle of the write still trains the engine two cycles later
  gate_wait_drain(engine, disable_cycle + 2, bound_from, drained);
  if (drained < 0) begin
    gate_failure($sformatf({"%s: %s disabled in cycle %0d did not drain within %0d cycles ",
                            "(busy_o %b, flush %b, %0d accesses outstanding)"},
                           what, name, disable_cycle, GateDrainLimit, gate_busy(engine),
                           gate_flushing(), u_md.outstanding_count()));
  end else begin
    note($sformatf("%s: %s disabled in cycle %0d, drained in cycle %0d", what, name,
                   disable_cycle, drained));
    gate_watch_start(engine, drained);
    seen_at_drain = u_scoreboard.activity_seen[engine];
    sys_read_counter(YD_CNT_ACTIVITY + engine, counter_at_drain, lo_cycle);
    wait_cycles(watch);
    sys_read_counter(YD_CNT_ACTIVITY + engine, counter_at_end, lo_cycle);
    seen_at_end = u_scoreboard.activity_seen[engine];
  end

  // Enable every engine again; the write's access cycle ends the watch
  taken_before = u_temporal_checker.taken;
  requests_before = u_md.requests;
  gate_ctrl(4'hf, enable_cycle);
  if (drained >= 0) begin
    if (gate_watch_engine >= 0 || gate_watch_last != enable_cycle) begin
      gate_failure($sformatf("%s: watch of %s ended in cycle %0d, expected the access cycle %0d",
                             what, name, gate_watch_last, enable_cycle));
    end
    note($sformatf({"%s: %s watched in cycles %0d to %0d: %0d records, intake valid in %0d, ",
                    "flush in %0d, gate open in %0d, busy in %0d, activity in %0d, ",
                    "routed trainings %0d; ACTIVITY%0d %0d to %0d"},
                   what, name, gate_watch_from, gate_watch_last, gate_watch_records,
                   gate_watch_intake, gate_watch_flush, gate_open_cycles, gate_busy_cycles,
                   gate_active_cycles, gate_routed_cycles, engine, counter_at_drain,
                   counter_at_end));
    if (gate_watch_intake < watch / 4) begin
      fail($sformatf("%s: only %0d cycles with a registered record while %s was disabled",
                     what, gate_watch_intake, name));
    end
    if (gate_open_cycles != 0) begin
      gate_failure($sformatf({"%s: %s gate enable high in %0d of %0d cycles after its drain in ",
                              "cycle %0d, first in cycle %0d (%s)"},
                             what, name, gate_open_cycles, gate_watch_cycles, drained,
                             gate_first_open, gate_first_open_text));
    end
    if (gate_busy_cycles != 0) begin
      gate_failure($sformatf("%s: %s busy_o high in %0d cycles while disabled, first in cycle %0d",
                             what, name, gate_busy_cycles, gate_first_busy));
    end
    if (gate_active_cycles != 0 || gate_routed_cycles != 0) begin
      gate_failure($sformatf({"%s: %s shows table activity in %0d cycles (first %0d) and %0d ",
                              "routed trainings while disabled"},
                             what, name, gate_active_cycles, gate_first_active,
                             gate_routed_cycles));
    end
    if (counter_at_end != counter_at_drain || seen_at_end != seen_at_drain) begin
      gate_failure($sformatf({"%s: ACTIVITY%0d moved from %0d to %0d (table activity %0d to %0d) ",
                              "while %s was disabled"},
                             what, engine, counter_at_drain, counter_at_end, seen_at_drain,
                             seen_at_end, name));
    end
  end

  // Enabled again, the engine trains and pushes, checked by the scoreboard or the checker
  wait_cycles(watch);
  sys_read_counter(YD_CNT_ACTIVITY + engine, counter_after, lo_cycle);
  note($sformatf({"%s: %s enabled in cycle %0d: %0d routed trainings, %0d candidates, ",
                  "ACTIVITY%0d now %0d"},
                 what, name, enable_cycle, gate_trainings_since(engine, enable_cycle + 1),
                 gate_cands_since(engine, enable_cycle), engine, counter_after));
  if (gate_trainings_since(engine, enable_cycle + 1) == 0) begin
    fail($sformatf("%s: %s got no routed training after it was enabled again", what, name));
  end
  if (drained >= 0 && counter_after <= counter_at_end) begin
    fail($sformatf("%s: ACTIVITY%0d did not move after %s was enabled again", what, engine, name));
  end
  if (engine == YD_ENG_TEMPORAL) begin
    if (u_temporal_checker.taken == taken_before) begin
      fail($sformatf("%s: temporal took no trigger after it was enabled again", what));
    end
    if (u_md.requests == requests_before) begin
      fail($sformatf("%s: no metadata access after temporal was enabled again", what));
    end
  end else if (gate_cands_since(engine, enable_cycle) == 0) begin
    fail($sformatf("%s: %s pushed no candidate after it was enabled again", what, name));
  end
endtask

// Each engine disabled in turn under random traffic that trains all four, then temporal
// disabled with metadata reads in flight and an ASID switch
task automatic test_engine_disable_gate();
  yd_gen_cfg_t gen;
  longint disable_cycle;
  longint release_cycle;
  longint unsigned activity[YD_NUM_ENGINES];
  longint lo_cycle;
  int unsigned waited;
  int unsigned gaps;
  begin_test(600_000);
  u_md.set_defaults();
  u_md.clear_stats();
  gate_failures.delete();
  gate_watch_engine = -1;
  gate_closed_clear();

  // Random traffic, four streams replaying chains that miss in the L2
  gate_ctrl(4'hf, disable_cycle);
  gen = gen_cfg_default();
  gen.streams = 16;
  gen.idle_pct = 20;
  gen.chains = 4;
  gen.chain_len = 48;
  u_obs.start_random(gen, 1_000_000, asid_now);

  // Train every engine
  wait_cycles(8000);
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    sys_read_counter(YD_CNT_ACTIVITY + e, activity[e], lo_cycle);
    note($sformatf("%s: %0d routed trainings, %0d candidates, ACTIVITY%0d %0d",
                   sys_engine_name(e), gate_trainings_since(e, 0), engine_cand_log[e].size(), e,
                   activity[e]));
    if (gate_trainings_since(e, 0) == 0 || engine_cand_log[e].size() == 0 || activity[e] == 0) begin
      fail($sformatf("%s did not train and push under the random traffic", sys_engine_name(e)));
    end
  end

  // One engine at a time, disabled in mid-traffic
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    logic [3:0] engines;
    engines = 4'hf;
    engines[e] = 1'b0;
    gate_ctrl(engines, disable_cycle);
    gate_disabled_period(e, disable_cycle, disable_cycle, 3000, "random traffic");
  end

  // Temporal disabled with reads held, then a new ASID while they are outstanding. A walk or
  // a record that waits on a held read stops the engine's requests, so one read is enough.
  u_md.set_latency(20, 60);
  u_md.hold_reads = 1'b1;
  tp_wait_reads(1, 20_000);
  wait_cycles(500);
  gate_ctrl(4'b0111, disable_cycle);
  note($sformatf("temporal disabled in cycle %0d with %0d reads outstanding", disable_cycle,
                 u_md.reads_outstanding()));
  if (u_md.reads_outstanding() == 0) fail("no read outstanding when temporal was disabled");
  gaps = 0;
  for (int i = 0; i < 200; i++) begin
    if (u_md.outstanding_count() != 0 && !gate_enable(YD_ENG_TEMPORAL)) gaps++;
    @(negedge clk);
  end
  if (gaps != 0) begin
    gate_failure($sformatf("temporal gate enable low in %0d cycles with metadata reads outstanding",
                           gaps));
  end
  asid_now = 16'h0002;
  u_obs.set_asid(asid_now);
  waited = 0;
  while (!gate_flushing()) begin
    if (++waited > 1000) fail("no ASID flush within 1000 cycles of the new ASID");
    @(negedge clk);
  end
  note($sformatf("flush started in cycle %0d with %0d reads outstanding", cycle,
                 u_md.reads_outstanding()));
  wait_cycles(100);
  if (!gate_flushing()) fail("the flush ended with metadata reads outstanding");
  u_md.hold_reads = 1'b0;
  release_cycle = cycle;
  waited = 0;
  while (gate_flushing()) begin
    if (++waited > GateFlushLimit) begin
      fail($sformatf("the flush did not complete within %0d cycles of the read release",
                     GateFlushLimit));
    end
    @(negedge clk);
  end
  note($sformatf("flush complete in cycle %0d, %0d cycles after the read release", cycle,
                 cycle - release_cycle));
  gate_disabled_period(YD_ENG_TEMPORAL, disable_cycle, release_cycle, 2000, "reads in flight");

  // Stop the traffic and let every engine settle
  u_obs.clear();
  u_md.set_defaults();
  tp_drain();
  if (u_md.responses + u_md.lost_at_reset != u_md.requests + u_md.injected_responses) begin
    fail("a metadata response was not taken");
  end
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    if (gate_closed_busy[e] != 0) begin
      gate_failure($sformatf("%s gate enable low with work pending in %0d cycles, first %0d",
                             sys_engine_name(e), gate_closed_busy[e], gate_closed_first[e]));
    end
  end
  if (gate_failures.size() != 0) begin
    fail($sformatf("%0d gate rule failures, first: %s (other errors: %s)", gate_failures.size(),
                   gate_failures[0], release_checker_errors()));
  end
endtask

// Responses taken, with their tags
typedef struct {
  longint cycle;
  int unsigned tag;
} md_rsp_seen_t;

md_rsp_seen_t md_rsp_seen[$];
bit md_rsp_watch = 1'b0;

always @(posedge clk) begin
  if (md_rsp_watch && !in_reset && md_rsp_valid === 1'b1 && md_rsp_ready === 1'b1) begin
    md_rsp_seen.push_back('{cycle: cycle, tag: int'(md_rsp.tag)});
  end
end

// The first response with a tag after a cycle, or -1
function automatic longint md_rsp_after(int unsigned tag, longint after);
  foreach (md_rsp_seen[i]) begin
    if (md_rsp_seen[i].cycle > after && md_rsp_seen[i].tag == tag) return md_rsp_seen[i].cycle;
  end
  return -1;
endfunction

// Failures of the same-cycle rule, kept so that every response is tried before the test fails
string md_same_failures[$];

function automatic void md_same_failure(string text);
  md_same_failures.push_back(text);
  $display("[%0d] same-cycle rule: %s", cycle, text);
endfunction

// One response in the transfer cycle of its request's tag, with the checks on both responses.
// The tag error counter must count it before the request's own response comes, and the sticky
// bit, cleared after it, must stay clear when the own response is taken.
task automatic md_same_cycle_one(int unsigned kind, inout longint unsigned errors_expected);
  int unsigned logged;
  int unsigned waited;
  longint taken;
  longint own;
  longint lo_cycle;
  longint clear_cycle;
  int unsigned tag;
  longint unsigned count;
  logic [31:0] status;
  string access;
  logged = u_md.same_cycle_log.size();
  u_md.same_cycle_kind = kind;
  u_md.same_cycle_others = 1;
  u_md.same_cycle_left = 1;
  waited = 0;
  while (u_md.same_cycle_log.size() == logged) begin
    if (++waited > 20_000) begin
      fail("no request of the asked kind waited with another access outstanding in 20000 cycles");
    end
    @(negedge clk);
  end
  taken = u_md.same_cycle_log[logged].cycle;
  tag = int'(u_md.same_cycle_log[logged].req.tag);
  if (u_md.same_cycle_log[logged].req.write) access = "write";
  else access = "read";

  // The response is unexpected: one tag error, counted as an event of the next cycle
  sys_read_counter(YD_CNT_MD_TAG_ERROR, count, lo_cycle);
  own = md_rsp_after(tag, taken);
  if (own >= 0 && own + 1 < lo_cycle) begin
    fail("the request's own response came before the counter read");
  end
  if (count != errors_expected + 1) begin
    md_same_failure($sformatf({"%s with tag %0d taken in cycle %0d with a response of its tag: ",
                               "MD_TAG_ERROR reads %0d in cycle %0d, expected %0d"},
                              access, tag, taken, count, lo_cycle, errors_expected + 1));
  end
  reg_read(YD_REG_STATUS, status);
  if (status[0] != 1'b1) begin
    md_same_failure($sformatf("STATUS.MD_TAG_ERROR clear after the same-cycle response of %0d",
                              taken));
  end
  reg_write(YD_REG_STATUS, 32'h1);
  clear_cycle = apb_done_cycle;

  // The request's own response is its answer and no tag error
  waited = 0;
  while (md_rsp_after(tag, taken) < 0) begin
    if (++waited > 5000) fail($sformatf("no response for tag %0d within 5000 cycles", tag));
    @(negedge clk);
  end
  own = md_rsp_after(tag, taken);
  if (own + 1 < clear_cycle) fail("the request's own response came before the STATUS clear");
  wait_cycles(4);
  errors_expected = count;
  sys_read_counter(YD_CNT_MD_TAG_ERROR, count, lo_cycle);
  reg_read(YD_REG_STATUS, status);
  note($sformatf({"tag %0d: same-cycle response in cycle %0d with %0d others outstanding, own ",
                  "response in cycle %0d; MD_TAG_ERROR %0d, STATUS %h"},
                 tag, taken, u_md.same_cycle_log[logged].others, own, count, status));
  if (count != errors_expected || status[0] != 1'b0) begin
    md_same_failure($sformatf({"own response of tag %0d in cycle %0d counted as a tag error: ",
                               "MD_TAG_ERROR %0d, expected %0d, STATUS %h"},
                              tag, own, count, errors_expected, status));
  end
  errors_expected = count;
endtask

// Responses in the transfer cycle of a request with the same tag, among other accesses
task automatic test_md_rsp_same_cycle();
  yd_line_t lines[4][$];
  yd_line_t used[$];
  yd_line_t held[$];
  yd_pc_t pcs[4];
  bit done;
  bit tags[int unsigned];
  int unsigned reads;
  int unsigned writes;
  longint unsigned errors_expected;
  longint unsigned count;
  longint lo_cycle;
  localparam int unsigned Responses = 12;
  tp_begin(800_000);
  tp_only();
  md_same_failures.delete();
  md_rsp_seen.delete();
  md_rsp_watch = 1'b1;
  u_md.set_latency(24, 60);
  u_md.req_ready_pct = 50;
  for (int p = 0; p < 4; p++) begin
    pcs[p] = pc_for_hash(10'(10'h051 + p * 7), 3);
    tp_chase_lines(80, 8, 300 + 16 * p, lines[p]);
    foreach (lines[p][i]) used.push_back(lines[p][i]);
  end

  // Two laps record the pairs and write metadata lines back
  for (int lap = 0; lap < 2; lap++) begin
    for (int i = 0; i < 80; i++) begin
      for (int p = 0; p < 4; p++) send(pcs[p], lines[p][i], $urandom % 7);
    end
    wait_sent(8);
    note($sformatf("lap %0d: %0d reads, %0d writes, %0d candidates", lap, u_md.reads, u_md.writes,
                   u_temporal_checker.candidates));
  end
  sys_read_counter(YD_CNT_MD_TAG_ERROR, errors_expected, lo_cycle);
  if (errors_expected != 0) fail($sformatf("MD_TAG_ERROR reads %0d before any same-cycle response",
                                           errors_expected));

  // Same-cycle responses under traffic, one at a time, two reads for every write
  done = 1'b0;
  fork
    begin
      while (!done) begin
        for (int i = 0; i < 80; i++) begin
          for (int p = 0; p < 4; p++) send(pcs[p], lines[p][i], $urandom % 7);
        end
        wait_sent(8);
      end
    end
    begin
      for (int k = 0; k < Responses; k++) md_same_cycle_one(k % 3 == 2 ? 2 : 1, errors_expected);
      done = 1'b1;
    end
  join
  tp_drain();

  // Totals over the run
  reads = 0;
  writes = 0;
  foreach (u_md.same_cycle_log[i]) begin
    tags[int'(u_md.same_cycle_log[i].req.tag)] = 1'b1;
    if (u_md.same_cycle_log[i].req.write) writes++;
    else reads++;
  end
  sys_read_counter(YD_CNT_MD_TAG_ERROR, count, lo_cycle);
  note($sformatf({"%0d same-cycle responses (%0d reads, %0d writes) on %0d tags; ",
                  "MD_TAG_ERROR %0d, tag errors %0d, unexpected responses %0d"},
                 u_md.same_cycle_log.size(), reads, writes, tags.num(), count,
                 u_temporal_checker.tag_errors, u_temporal_checker.unexpected_taken));
  if (u_md.same_cycle_log.size() != Responses || reads == 0 || writes == 0 || tags.num() < 4) begin
    fail("the same-cycle responses did not cover reads, writes and four tags");
  end
  if (md_same_failures.size() != 0) begin
    fail($sformatf("%0d same-cycle rule failures, first: %s (other errors: %s)",
                   md_same_failures.size(), md_same_failures[0], release_checker_errors()));
  end
  if (count != Responses) fail($sformatf("MD_TAG_ERROR reads %0d after %0d same-cycle responses",
                                         count, Responses));
  if (u_temporal_checker.unexpected_taken != Responses) begin
    fail($sformatf("the checker took %0d responses as unexpected",
                   u_temporal_checker.unexpected_taken));
  end

  // Eight accesses outstanding still work
  u_md.set_fixed(4);
  tp_forget_lines();
  tp_avoid_lines(used);
  tp_prime(10, pc_for_hash(10'h1c4, 3), pc_for_hash(10'h2e9, 3), held);
  tp_hold_eight(pc_for_hash(10'h3b6, 3), held);
  note("eight reads outstanding after the same-cycle responses");
  u_md.hold_reads = 1'b0;
  tp_end();
endtask

`YD_TOP_TEST("top_engine_disable_gate", test_engine_disable_gate)
`YD_TOP_TEST("top_md_rsp_same_cycle", test_md_rsp_same_cycle)

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */
