// Top-level throttle, counter and clock gate tests

// The monitors keep their counts with blocking assignments in clocked processes, and
// their arithmetic widens and narrows register fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned SysRing = 64;

// Counter names for messages
string sys_counter_names[YD_COUNTER_NUM] = '{
    "RECORD",
    "DEMAND",
    "SUPPRESSED",
    "FLUSH_DROP",
    "ALLOC_MISS",
    "DEAD_RESET",
    "EPOCH_CLOSE",
    "EPOCH_POSTPONED",
    "ACTIVITY0",
    "ACTIVITY1",
    "ACTIVITY2",
    "ACTIVITY3",
    "TRAIN_DROP0",
    "TRAIN_DROP1",
    "TRAIN_DROP2",
    "TRAIN_DROP3",
    "ISSUED0",
    "ISSUED1",
    "ISSUED2",
    "ISSUED3",
    "CONFIRMED0",
    "CONFIRMED1",
    "CONFIRMED2",
    "CONFIRMED3",
    "FIFO_DROP",
    "PAGE_DROP",
    "FB_LATE",
    "FB_UNUSED",
    "FILTER_DUP",
    "FILTER_PINNED",
    "QUEUE_DROP",
    "MD_TAG_ERROR"
};

// Event counts since the last reset or clear, from the ports and the reference model
longint unsigned sys_count[YD_COUNTER_NUM];
longint unsigned sys_pending[YD_COUNTER_NUM];
longint unsigned sys_stride_reads;
longint unsigned sys_last_read[YD_COUNTER_NUM];
int unsigned sys_sb_base[string];
yd_model_pkg::yd_intake_model sys_intake;
yd_model_pkg::yd_throttle_model sys_throttle;
yd_cfg_t sys_cfg;
bit sys_in_flush;
longint sys_fb_unused_cycles[$];
longint sys_model_cycle;

// Feedback registered on entry, so an event taken in cycle t counts in t+1
yd_feedback_t sys_fb_unused_q;
yd_feedback_t sys_fb_late_q;

// Throttle state at the end of each recent cycle, in THROTTLE_STATE layout
logic [31:0] sys_throttle_ring[SysRing][YD_NUM_ENGINES];

// Stride probe: lookahead of issued stride lines past the probe PC's latest demand
yd_pc_t sys_probe_pc;
yd_line_t sys_probe_last;
yd_line_t sys_probe_last_sent;
int sys_probe_stride;
bit sys_probe_measure;
int sys_probe_limit;
int sys_lookahead_max;
int sys_lookahead_over;
longint unsigned sys_fill_llc;
longint unsigned sys_fill_l2;

// Feedback echo: answer every stride issue with an unused or a late event
bit sys_echo_unused;
bit sys_echo_late;

initial begin
  sys_probe_pc = '0;
  sys_probe_last = '0;
  sys_probe_stride = 1;
  sys_probe_measure = 1'b0;
  sys_probe_limit = 9;
  sys_lookahead_max = -1000;
  sys_lookahead_over = 0;
  sys_fill_llc = 0;
  sys_fill_l2 = 0;
  sys_echo_unused = 1'b0;
  sys_echo_late = 1'b0;
end

function automatic void sys_snapshot_scoreboard();
  sys_sb_base.delete();
  foreach (u_scoreboard.events[name]) sys_sb_base[name] = u_scoreboard.events[name];
endfunction

function automatic longint unsigned sys_sb(string name);
  longint unsigned now_value;
  longint unsigned base_value;
  now_value  = u_scoreboard.events.exists(name) ? u_scoreboard.events[name] : 0;
  base_value = sys_sb_base.exists(name) ? sys_sb_base[name] : 0;
  return now_value - base_value;
endfunction

function automatic string sys_engine_name(int engine);
  yd_engine_e value;
  value = yd_engine_e'(engine);
  return value.name();
endfunction

function automatic void sys_clear_counts();
  foreach (sys_count[k]) begin
    sys_count[k] = 0;
    sys_last_read[k] = 0;
  end
  sys_stride_reads = 0;
  sys_snapshot_scoreboard();
endfunction

// Count the events of each cycle in the cycle the counters count them
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    if (sys_intake == null) sys_intake = new();
    if (sys_throttle == null) sys_throttle = new();
    sys_intake.reset();
    sys_throttle.reset();
    sys_cfg = yd_model_pkg::cfg_reset_value();
    sys_in_flush = 1'b0;
    sys_model_cycle = -1;
    sys_fb_unused_cycles.delete();
    sys_fb_unused_q = '0;
    sys_fb_late_q = '0;
    foreach (sys_pending[k]) sys_pending[k] = 0;
    sys_clear_counts();
    for (int i = 0; i < SysRing; i++) begin
      for (int e = 0; e < YD_NUM_ENGINES; e++) sys_throttle_ring[i][e] = 32'h0900_0000;
    end
  end else if (!in_reset) begin
    bit issue;

    // Clear in its access cycle drops everything counted for earlier cycles
    if (u_apb.first_access() && pwrite && {paddr[11:2], 2'b00} == YD_REG_COUNTER_CTRL &&
        pstrb[0] && pwdata[0]) begin
      sys_clear_counts();
    end

    // Records taken last cycle count in this one
    for (int k = YD_CNT_RECORD; k <= YD_CNT_FLUSH_DROP; k++) begin
      sys_count[k] += sys_pending[k];
      sys_pending[k] = 0;
    end
    if (obs.valid === 1'b1) begin
      yd_demand_t demand;
      yd_model_pkg::yd_intake_kind_e kind;
      kind = sys_intake.record(obs, sys_cfg, sys_in_flush, demand);
      sys_pending[YD_CNT_RECORD] = 1;
      case (kind)
        yd_model_pkg::INTAKE_DEMAND: sys_pending[YD_CNT_DEMAND] = 1;
        yd_model_pkg::INTAKE_SUPPRESSED: sys_pending[YD_CNT_SUPPRESSED] = 1;
        default: begin
          sys_pending[YD_CNT_FLUSH_DROP] = 1;
          sys_in_flush = 1'b1;
        end
      endcase
      if (obs.pc == sys_probe_pc) sys_probe_last = obs.line;
    end

    // Issue handshakes and feedback
    issue = pf_valid === 1'b1 && pf_ready === 1'b1;
    if (issue) begin
      sys_count[YD_CNT_ISSUED+int'(pf.engine)]++;
      if (pf.engine == YD_ENG_STRIDE) sys_issue_probe();
    end
    if (sys_fb_unused_q.valid === 1'b1) begin
      sys_count[YD_CNT_FB_UNUSED]++;
      sys_fb_unused_cycles.push_back(cycle);
    end
    if (sys_fb_late_q.valid === 1'b1) sys_count[YD_CNT_FB_LATE]++;

    // Throttle, then the state that a read in the next cycle returns
    sys_throttle.step(sys_cfg, issue, issue ? pf.engine : YD_ENG_STREAM, sys_fb_unused_q,
                      sys_fb_late_q);
    sys_fb_unused_q = fb_unused;
    sys_fb_late_q = fb_late;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      sys_throttle_ring[cycle%SysRing][e] = {
        4'd0,
        4'(sys_throttle.cap[e]),
        8'(sys_throttle.late[e]),
        8'(sys_throttle.unused[e]),
        8'(sys_throttle.issued[e])
      };
    end

    // Register writes apply from the next cycle
    if (u_apb.first_access() && pwrite) begin
      sys_cfg = yd_model_pkg::cfg_write(sys_cfg, paddr, pwdata, pstrb);
    end
  end
end

// Stride issue against the probe, and the echo of feedback
function automatic void sys_issue_probe();
  longint distance;
  int lookahead;
  if (sys_echo_unused) u_l2.inject_unused(YD_ENG_STRIDE, pf.line);
  if (sys_echo_late) u_l2.inject_late(YD_ENG_STRIDE, pf.line);
  if (!sys_probe_measure) return;
  distance  = longint'(pf.line) - longint'(sys_probe_last);
  lookahead = int'(distance / sys_probe_stride);
  if (lookahead > sys_lookahead_max) sys_lookahead_max = lookahead;
  if (lookahead > sys_probe_limit) sys_lookahead_over++;
  if (pf.fill == YD_FILL_LLC) sys_fill_llc++;
  else sys_fill_l2++;
endfunction

// Reference model events, read once per model step after the scoreboard has stepped
always @(negedge clk) begin
  if (rst_n === 1'b1 && u_scoreboard.active && u_scoreboard.enabled &&
      u_scoreboard.model.cycle != sys_model_cycle) begin
    sys_model_cycle = u_scoreboard.model.cycle;
    if (u_scoreboard.model.lookup_q.valid) begin
      if (u_scoreboard.model.lookup_q.allocated) sys_count[YD_CNT_ALLOC_MISS]++;
      if (u_scoreboard.model.lookup_q.route.eng[YD_ENG_STRIDE].train) sys_stride_reads++;
    end
    if (u_scoreboard.model.confirm_q.valid) begin
      sys_count[YD_CNT_CONFIRMED+int'(u_scoreboard.model.confirm_q.engine)]++;
    end
  end
end

// Counter register addresses
function automatic yd_reg_addr_t sys_lo_addr(int unsigned k);
  return YD_REG_COUNTER_FIRST + yd_reg_addr_t'(YD_COUNTER_STRIDE * k);
endfunction

function automatic yd_reg_addr_t sys_hi_addr(int unsigned k);
  return sys_lo_addr(k) + yd_reg_addr_t'(YD_COUNTER_HI_OFFSET);
endfunction

// Read one counter low half first; the value must never fall between clears
task automatic sys_read_counter(int unsigned k, output longint unsigned value,
                                output longint lo_cycle);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(sys_lo_addr(k), low);
  lo_cycle = apb_done_cycle;
  reg_read(sys_hi_addr(k), high);
  if (high[31:16] != 0) fail($sformatf("COUNTER_HI%0d has unused bits set: %h", k, high));
  value = {high[15:0], low};
  if (value < sys_last_read[k]) begin
    fail($sformatf(
         "%s read %0d after an earlier read of %0d", sys_counter_names[k], value, sys_last_read[k]
         ));
  end
  sys_last_read[k] = value;
endtask

task automatic sys_read_all(output longint unsigned values[YD_COUNTER_NUM]);
  longint lo_cycle;
  for (int k = 0; k < YD_COUNTER_NUM; k++) sys_read_counter(k, values[k], lo_cycle);
endtask

function automatic void sys_expect_equal(int unsigned k, longint unsigned seen,
                                         longint unsigned expected, string source);
  if (seen != expected) begin
    fail($sformatf("%s reads %0d, expected %0d (%s)", sys_counter_names[k], seen, expected, source
         ));
  end
  note($sformatf("%-15s %8d  matches %s", sys_counter_names[k], seen, source));
endfunction

// Write CTRL with the given engines and flags
task automatic sys_ctrl(logic [3:0] engines, bit bypass, bit clock_force = 1'b0);
  reg_write(YD_REG_CTRL, {25'd0, clock_force, 1'b1, bypass, engines});
endtask

// Change the ASID with two more records inside the flush, and wait for the flush to end
task automatic sys_flush_round(logic [YD_ASID_W-1:0] next_asid);
  logic [31:0] status;
  int unsigned polls;
  u_obs.push(make_obs(pc_for_hash(10'h2a1, 0), line_add(50'h7_0000, 3), next_asid), 0);
  u_obs.push(make_obs(pc_for_hash(10'h2a1, 0), line_add(50'h7_0000, 4), next_asid + 1), 0);
  u_obs.push(make_obs(pc_for_hash(10'h2a1, 0), line_add(50'h7_0000, 5), next_asid), 0);
  wait_sent(2);
  polls = 0;
  do begin
    reg_read(YD_REG_STATUS, status);
    polls++;
    if (polls > 2000) fail("ASID flush did not end within 2000 status reads");
  end while (status[1] == 1'b1);
  sys_intake.flush();
  sys_in_flush = 1'b0;
  asid_now = next_asid;
  note($sformatf("flush to ASID %h ended after %0d status reads", next_asid, polls));
endtask

// Inject unexpected metadata responses while no access is outstanding
task automatic sys_inject_tag_errors(int unsigned count, output int unsigned injected);
  longint unsigned earlier;
  injected = 0;
  for (int i = 0; i < count; i++) begin
    int unsigned waited;
    waited = 0;
    while (u_md.outstanding_count() != 0 || u_md.pending_count() != 0 || md_req_valid) begin
      wait_cycles(1);
      if (++waited > 5000) fail("metadata port never went quiet");
    end
    earlier = u_md.injected_responses;
    if (u_md.inject_unexpected(0) < 0) fail("no free tag to inject");
    wait_cycles(8);
    if (u_md.injected_responses != earlier + 1) fail("injected metadata response not taken");
    injected++;
  end
endtask

// Walk a list of random lines with one PC several times
task automatic sys_chase(int unsigned length, int unsigned passes);
  yd_line_t list[$];
  yd_pc_t   pc;
  pc = pc_for_hash(10'h3c9, 7);
  for (int i = 0; i < length; i++) list.push_back(yd_line_t'({$urandom, $urandom}));
  for (int pass = 0; pass < passes; pass++) begin
    foreach (list[i]) send(pc, list[i], $urandom % 2);
    wait_sent(0);
  end
endtask

// Scoreboard event count, zero when the event never came
function automatic longint unsigned sys_sb_now(string name);
  return u_scoreboard.events.exists(name) ? u_scoreboard.events[name] : 0;
endfunction

// Fire the dead reset of an IA PC in the cycle in which a new PC of its set allocates.
// The new PC never takes the dead PC's way, because that way was just made the youngest,
// so this is as close as the ports get to an allocation that discards a dead reset.
task automatic sys_dead_beside_alloc();
  localparam int unsigned DeadThreshold = 8;
  yd_pc_hash_t hash;
  yd_pc_t pc;
  yd_line_t line;
  longint unsigned met_before;
  longint unsigned lost_before;
  int unsigned attempts;
  logic [31:0] ctrl;
  hash = 10'h1d7;
  pc = pc_for_hash(hash, 11);
  line = 50'h31_0000;
  reg_write(YD_REG_EPOCH, 16);

  // Train with the stride engine alone. The stream engine pushes the same lines, and when
  // the merge's round robin favours it the stream qualifies and the stride is left IB 0.
  reg_read(YD_REG_CTRL, ctrl);
  reg_write(YD_REG_CTRL, {ctrl[31:YD_NUM_ENGINES], YD_NUM_ENGINES'(1 << YD_ENG_STRIDE)});
  train_to_ia(pc, line, 1, 0);
  reg_write(YD_REG_CTRL, ctrl);

  // Keep the epoch open and bring the dead counter up with lines that give no candidate
  reg_write(YD_REG_EPOCH, 255);
  reg_write(YD_REG_DEAD, DeadThreshold);
  met_before = sys_sb_now("dead reset beside an allocation in its set");
  lost_before = sys_sb_now("dead reset lost to an allocation");
  attempts = 0;
  while (sys_sb_now("dead reset beside an allocation in its set") == met_before) begin
    int entry;
    entry = u_scoreboard.model.alloc.find(hash);
    if (entry < 0) fail("the dead PC lost its allocation entry");
    if (!u_scoreboard.model.alloc.has_ia(entry)) fail("the dead PC lost its IA state");
    if (attempts++ > 200) fail("no dead reset met an allocation of its set in 200 demands");
    send(pc, yd_line_t'({$urandom, $urandom}), 0);
    if (u_scoreboard.model.sample.dead_count[entry] + 1 >= DeadThreshold &&
        !u_scoreboard.model.sample.filter_flag[entry]) begin
      send(pc_for_hash(yd_pc_hash_t'({6'(32 + attempts % 32), 4'h7}), 12),
           yd_line_t'({$urandom, $urandom}), 0);
    end
    wait_sent(20);
  end
  note($sformatf("dead reset beside an allocation of its set after %0d demands, %0d lost to one",
                 attempts, sys_sb_now("dead reset lost to an allocation") - lost_before));
  reg_write(YD_REG_DEAD, 60);
  reg_write(YD_REG_EPOCH, 32);
endtask

// Random traffic, three ASID flushes and unexpected responses; every counter is read
// against its independent count
task automatic test_sys_counters();
  yd_gen_cfg_t gen;
  longint unsigned values[YD_COUNTER_NUM];
  longint unsigned expected;
  longint unsigned temporal_drops_base;
  int unsigned tag_errors;
  bit done;
  begin_test(2_000_000);
  temporal_drops_base = u_temporal_checker.drops;
  reg_write(YD_REG_EPOCH, 32);
  reg_write(YD_REG_DEAD, 60);
  reg_write(YD_REG_THROTTLE, {16'd0, 8'd40, 8'd16});
  u_md.set_latency(2, 60);

  for (int round = 0; round < 3; round++) begin
    gen = gen_cfg_default();
    gen.streams = 20;
    gen.idle_pct = 15 + 10 * round;
    gen.repeat_pct = 8;
    gen.jump_pct = 3;
    gen.huge_pct = 10;
    u_congestion.start_random(50, 800);
    u_obs.start_random(gen, 12_000, asid_now);
    done = 1'b0;
    fork
      begin
        wait_sent(0);
        done = 1'b1;
      end
      begin
        while (!done) begin
          set_ready(($urandom % 3 == 0) ? 100 : 10 + $urandom % 80);
          wait_cycles(100 + $urandom % 1200);
        end
      end
      begin
        // Counters read during traffic must never fall
        while (!done) begin
          longint unsigned value;
          longint lo_cycle;
          sys_read_counter($urandom % YD_COUNTER_NUM, value, lo_cycle);
          wait_cycles($urandom % 40);
        end
      end
    join
    set_ready(100);
    u_congestion.set_level(0);
    wait_cycles(1500);
    sys_flush_round(asid_now + 16'h0010);
    note($sformatf("round %0d: %0d records so far", round, sys_count[YD_CNT_RECORD]));
  end

  // A dead reset and an allocation of its set in one cycle
  sys_dead_beside_alloc();

  // Many PCs in lockstep close their epochs in consecutive cycles, so the
  // evaluation queue fills and closes are postponed
  reg_write(YD_REG_EPOCH, 16);
  for (int round = 0; round < 40; round++) begin
    for (int p = 0; p < 40; p++) begin
      send(pc_for_hash(10'(37 * p + 5), 3), line_add(50'h20_0000, 4096 * p + 2 * round), 0);
    end
  end
  wait_sent(1500);

  // A pointer chase longer than the L2 trains the temporal engine
  sys_chase(12_000, 3);
  wait_cycles(3000);

  // Quiet ports, then unexpected metadata responses
  wait_cycles(3000);
  sys_inject_tag_errors(3, tag_errors);
  wait_cycles(200);

  // Every counter against its count
  sys_read_all(values);
  sys_expect_equal(YD_CNT_RECORD, values[YD_CNT_RECORD], sys_count[YD_CNT_RECORD],
                   "records on obs_i");
  sys_expect_equal(YD_CNT_DEMAND, values[YD_CNT_DEMAND], sys_count[YD_CNT_DEMAND], "intake model");
  sys_expect_equal(YD_CNT_SUPPRESSED, values[YD_CNT_SUPPRESSED], sys_count[YD_CNT_SUPPRESSED],
                   "intake model");
  sys_expect_equal(YD_CNT_FLUSH_DROP, values[YD_CNT_FLUSH_DROP], sys_count[YD_CNT_FLUSH_DROP],
                   "intake model");
  sys_expect_equal(YD_CNT_RECORD, values[YD_CNT_RECORD],
                   values[YD_CNT_DEMAND] + values[YD_CNT_SUPPRESSED] + values[YD_CNT_FLUSH_DROP],
                   "DEMAND + SUPPRESSED + FLUSH_DROP");
  if (values[YD_CNT_FLUSH_DROP] != 9) fail("three flushes should drop exactly nine records");
  sys_expect_equal(YD_CNT_ALLOC_MISS, values[YD_CNT_ALLOC_MISS], sys_count[YD_CNT_ALLOC_MISS],
                   "allocation model");

  // Dead resets that apply, and epoch closes and postponed closes, from the model
  sys_expect_equal(YD_CNT_DEAD_RESET, values[YD_CNT_DEAD_RESET], sys_sb("dead reset applied"),
                   "sample model, applied dead resets");
  sys_expect_equal(YD_CNT_EPOCH_CLOSE, values[YD_CNT_EPOCH_CLOSE], sys_sb("epoch close"),
                   "sample model");
  sys_expect_equal(YD_CNT_EPOCH_POSTPONED, values[YD_CNT_EPOCH_POSTPONED], sys_sb(
                   "epoch postponed"), "sample model");
  if (values[YD_CNT_EPOCH_CLOSE] == 0) fail("no epoch closed in the whole run");
  if (values[YD_CNT_EPOCH_POSTPONED] == 0) fail("40 closes in 40 cycles postponed none");
  if (values[YD_CNT_DEAD_RESET] == 0) fail("no dead reset in the whole run");
  note($sformatf(
       "dead resets: %0d beside an allocation of their set, %0d lost to an allocation of their entry",
       sys_sb("dead reset beside an allocation in its set"),
       sys_sb("dead reset lost to an allocation")
       ));

  // Table activity. The temporal count is the sum of the engine's activity_o, because its
  // timing follows the metadata port, which no model here predicts.
  sys_expect_equal(YD_CNT_ACTIVITY + 0, values[YD_CNT_ACTIVITY+0],
                   u_scoreboard.activity_expected[YD_ENG_STREAM], "stream model");
  sys_expect_equal(YD_CNT_ACTIVITY + 1, values[YD_CNT_ACTIVITY+1],
                   sys_stride_reads + sys_sb("stride table write"), "stride model, reads and writes");
  sys_expect_equal(YD_CNT_ACTIVITY + 2, values[YD_CNT_ACTIVITY+2],
                   u_scoreboard.activity_expected[YD_ENG_SPATIAL], "spatial model");
  sys_expect_equal(YD_CNT_ACTIVITY + 3, values[YD_CNT_ACTIVITY+3],
                   u_scoreboard.activity_seen[YD_ENG_TEMPORAL], "sum of temporal activity_o");
  if (values[YD_CNT_ACTIVITY+3] == 0) fail("temporal engine shows no table activity");

  // Training drops. The spatial count adds pattern-history update drops, taken from
  // the design's strobe because the scoreboard checks each one against its model.
  sys_expect_equal(YD_CNT_TRAIN_DROP + 0, values[YD_CNT_TRAIN_DROP+0], sys_sb(
                   "YD_ENG_STREAM training drop predicted"), "stream model");
  sys_expect_equal(YD_CNT_TRAIN_DROP + 1, values[YD_CNT_TRAIN_DROP+1], sys_sb(
                   "training drop predicted") + sys_sb("stride job dropped for its parity"),
                   "stride model, trainings and failing waiting jobs");
  sys_expect_equal(YD_CNT_TRAIN_DROP + 2, values[YD_CNT_TRAIN_DROP+2], sys_sb(
                   "YD_ENG_SPATIAL training drop predicted") + sys_sb("spatial update drop seen"),
                   "spatial model and checked update drops");
  sys_expect_equal(YD_CNT_TRAIN_DROP + 3, values[YD_CNT_TRAIN_DROP+3],
                   u_temporal_checker.drops - temporal_drops_base,
                   "temporal drop strobes, each judged by the temporal checker");

  // Issue port, confirmations and feedback
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    sys_expect_equal(YD_CNT_ISSUED + e, values[YD_CNT_ISSUED+e], sys_count[YD_CNT_ISSUED+e],
                     "handshakes on the issue port");
    sys_expect_equal(YD_CNT_CONFIRMED + e, values[YD_CNT_CONFIRMED+e],
                     sys_count[YD_CNT_CONFIRMED+e], "sandbox model");
  end
  sys_expect_equal(YD_CNT_FB_LATE, values[YD_CNT_FB_LATE], sys_count[YD_CNT_FB_LATE],
                   "events on fb_late_i");
  sys_expect_equal(YD_CNT_FB_UNUSED, values[YD_CNT_FB_UNUSED], sys_count[YD_CNT_FB_UNUSED],
                   "events on fb_unused_i");

  // Merge, filter and queue drops, summed over the engines
  expected = 0;
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    expected += sys_sb({"merge MERGE_FIFO_DROP ", sys_engine_name(e)});
  end
  sys_expect_equal(YD_CNT_FIFO_DROP, values[YD_CNT_FIFO_DROP], expected, "merge model");
  sys_expect_equal(YD_CNT_PAGE_DROP, values[YD_CNT_PAGE_DROP], sys_sb("page cut lines"),
                   "stream and stride models, page cuts");
  note($sformatf("page cut lines: stream %0d, stride %0d", sys_sb("page cut lines YD_ENG_STREAM"),
                 sys_sb("page cut lines YD_ENG_STRIDE")));
  if (sys_sb("page cut lines YD_ENG_STREAM") == 0 || sys_sb("page cut lines YD_ENG_STRIDE") == 0) begin
    fail("traffic left the stream or the stride page cut at zero");
  end
  sys_expect_equal(YD_CNT_FILTER_DUP, values[YD_CNT_FILTER_DUP], sys_sb("filter FILTER_DUP"),
                   "sandbox model");
  sys_expect_equal(YD_CNT_FILTER_PINNED, values[YD_CNT_FILTER_PINNED], sys_sb("filter FILTER_PINNED"
                   ), "sandbox model");
  sys_expect_equal(YD_CNT_QUEUE_DROP, values[YD_CNT_QUEUE_DROP], sys_sb("queue drop"),
                   "queue model");
  sys_expect_equal(YD_CNT_MD_TAG_ERROR, values[YD_CNT_MD_TAG_ERROR], tag_errors,
                   "injected responses");
  if (values[YD_CNT_QUEUE_DROP] == 0 || values[YD_CNT_FILTER_DUP] == 0 ||
      values[YD_CNT_SUPPRESSED] == 0 || values[YD_CNT_FB_UNUSED] == 0) begin
    fail("traffic left a dropped, duplicate, suppressed or unused count at zero");
  end

  // Nothing moves while the ports are quiet
  wait_cycles(500);
  for (int k = 0; k < YD_COUNTER_NUM; k++) begin
    longint unsigned value;
    longint lo_cycle;
    sys_read_counter(k, value, lo_cycle);
    if (value != values[k]) fail($sformatf("%s moved on quiet ports", sys_counter_names[k]));
  end

  // A clear empties every counter
  reg_write(YD_REG_COUNTER_CTRL, 32'h1);
  for (int k = 0; k < YD_COUNTER_NUM; k++) begin
    longint unsigned value;
    longint lo_cycle;
    sys_read_counter(k, value, lo_cycle);
    if (value != 0) fail($sformatf("%s reads %0d after a clear", sys_counter_names[k], value));
  end
  note($sformatf(
       "scoreboard: %0d checks, counts exact %0d", u_scoreboard.checks, u_scoreboard.counts_exact));
endtask

// Records in every cycle: reads land on the count of events up to the cycle before the
// access phase, a high read follows its low read, and a clear keeps the events of its own
// cycle
function automatic longint unsigned sys_records_between(longint first_event, longint last_event);
  longint unsigned count;
  count = 0;
  foreach (obs_log[i]) begin
    if (obs_log[i].cycle + 1 >= first_event && obs_log[i].cycle + 1 <= last_event) count++;
  end
  return count;
endfunction

task automatic sys_send_dense(int unsigned records, yd_line_t base);
  for (int i = 0; i < records; i++) begin
    send(pc_for_hash(10'h133, i % 4), line_add(base, 37 * i), 0);
  end
endtask

task automatic test_sys_counter_timing();
  longint unsigned value;
  longint lo_cycle;
  longint clear_cycle;
  logic [31:0] low;
  logic [31:0] high;
  begin_test(100_000);

  // Reads while RECORD counts every cycle
  sys_send_dense(600, 50'h10_0000);
  wait_cycles(20);
  for (int i = 0; i < 12; i++) begin
    sys_read_counter(YD_CNT_RECORD, value, lo_cycle);
    if (value != sys_records_between(0, lo_cycle - 1)) begin
      fail($sformatf(
           "RECORD read in cycle %0d is %0d, expected %0d events up to cycle %0d",
           lo_cycle,
           value,
           sys_records_between(
               0, lo_cycle - 1
           ),
           lo_cycle - 1
           ));
    end
    wait_cycles($urandom % 5);
  end
  note("RECORD reads under traffic match the count up to the cycle before the access");

  // A high read of another counter between low and high takes the current bits
  reg_read(sys_lo_addr(YD_CNT_RECORD), low);
  reg_read(sys_lo_addr(YD_CNT_DEMAND), low);
  reg_read(sys_hi_addr(YD_CNT_RECORD), high);
  if (high != 0) fail($sformatf("COUNTER_HI0 reads %h below 2^32 events", high));

  // Clear while counting: events of the clear cycle and later stay
  reg_write(YD_REG_COUNTER_CTRL, 32'h1);
  clear_cycle = apb_done_cycle;
  for (int i = 0; i < 6; i++) begin
    sys_read_counter(YD_CNT_RECORD, value, lo_cycle);
    if (value != sys_records_between(clear_cycle, lo_cycle - 1)) begin
      fail($sformatf(
           "RECORD read in cycle %0d after a clear in cycle %0d is %0d, expected %0d",
           lo_cycle,
           clear_cycle,
           value,
           sys_records_between(
               clear_cycle, lo_cycle - 1
           )
           ));
    end
  end
  note($sformatf("clear in cycle %0d kept exactly the events of its cycle and later", clear_cycle));

  // A clear with PSTRB[0] low changes nothing
  sys_read_counter(YD_CNT_RECORD, value, lo_cycle);
  reg_write(YD_REG_COUNTER_CTRL, 32'h1, 4'b1110);
  sys_read_counter(YD_CNT_RECORD, value, lo_cycle);
  if (value != sys_records_between(clear_cycle, lo_cycle - 1)) begin
    fail("a COUNTER_CTRL write without PSTRB[0] cleared the counters");
  end
  wait_sent(20);

  // Issue handshakes and feedback follow the same rule
  sys_ctrl(4'b0010, 1'b1);
  reg_write(YD_REG_DEGREE, 9);
  sys_probe_start(2, 1);
  for (int i = 0; i < 200; i++) begin
    sys_probe_last_sent = line_add(sys_probe_last_sent, sys_probe_stride);
    send(sys_probe_pc, sys_probe_last_sent, 0, 1'b1);
  end
  for (int i = 0; i < 300; i++) u_l2.inject_unused(YD_ENG_STREAM, line_add(50'h9_0000, i));
  wait_cycles(40);
  for (int i = 0; i < 10; i++) begin
    longint unsigned expected;
    sys_read_counter(YD_CNT_ISSUED + YD_ENG_STRIDE, value, lo_cycle);
    expected = 0;
    foreach (pf_log[j]) begin
      if (pf_log[j].cycle >= clear_cycle && pf_log[j].cycle <= lo_cycle - 1 &&
          pf_log[j].req.engine == YD_ENG_STRIDE) begin
        expected++;
      end
    end
    if (value != expected) begin
      fail($sformatf(
           "ISSUED1 read in cycle %0d is %0d, expected %0d handshakes up to cycle %0d",
           lo_cycle,
           value,
           expected,
           lo_cycle - 1
           ));
    end
    sys_read_counter(YD_CNT_FB_UNUSED, value, lo_cycle);
    expected = 0;
    foreach (sys_fb_unused_cycles[j]) begin
      if (sys_fb_unused_cycles[j] >= clear_cycle && sys_fb_unused_cycles[j] <= lo_cycle - 1) begin
        expected++;
      end
    end
    if (value != expected) begin
      fail($sformatf(
           "FB_UNUSED read in cycle %0d is %0d, expected %0d events up to cycle %0d",
           lo_cycle,
           value,
           expected,
           lo_cycle - 1
           ));
    end
  end
  note("ISSUED1 and FB_UNUSED reads under traffic match the count up to the cycle before the access");
  wait_sent(400);

  // The model counts since the clear agree at rest
  sys_read_counter(YD_CNT_RECORD, value, lo_cycle);
  sys_expect_equal(YD_CNT_RECORD, value, sys_count[YD_CNT_RECORD], "records on obs_i");
  sys_read_counter(YD_CNT_DEMAND, value, lo_cycle);
  sys_expect_equal(YD_CNT_DEMAND, value, sys_count[YD_CNT_DEMAND], "intake model");
endtask

// Reset in mid-traffic, then every port used in the first cycle after reset
task automatic test_sys_reset_first_cycle();
  yd_gen_cfg_t gen;
  longint unsigned values[YD_COUNTER_NUM];
  longint r;
  logic [31:0] rdata;
  logic [31:0] data;
  logic err;
  bit completed;
  longint apb_cycle;
  begin_test(200_000);

  for (int round = 0; round < 3; round++) begin
    gen = gen_cfg_default();
    gen.streams = 10;
    gen.idle_pct = 5;
    u_obs.start_random(gen, 100_000, asid_now);
    set_ready(round == 1 ? 30 : 100);
    sys_echo_unused = 1'b1;
    wait_cycles(2000 + $urandom % 1000);
    if (round == 1) begin
      do @(negedge clk); while (!(pf_valid && !pf_ready));
      note($sformatf("reset with line %h presented and not accepted", pf.line));
    end
    rst_n = 1'b0;
    sys_echo_unused = 1'b0;
    wait_cycles(3);
    u_obs.clear();
    u_l2.clear();
    set_ready(100);
    clear_logs();
    clear_entry_states();
    llc_changes.delete();
    asid_now = 16'h0001;

    // Release at a falling edge; a record valid at E1 is ignored
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    r = cycle + 2;
    u_obs.push(make_obs(pc_for_hash(10'h044, round), 50'h3_0000, asid_now), 0);
    fork
      begin
        apb_transfer(1'b0, sys_lo_addr(round == 2 ? YD_CNT_FB_UNUSED : YD_CNT_RECORD), '0, 4'h0,
                     rdata, err, completed);
        apb_cycle = apb_done_cycle;
      end
      begin
        @(negedge clk);
        for (int i = 0; i < 40; i++) begin
          send(pc_for_hash(10'h045, round), line_add(50'h3_1000, 2 * i), 0);
        end
        u_l2.inject_unused(YD_ENG_STRIDE, 50'h3_2000);
        u_l2.inject_late(YD_ENG_STRIDE, 50'h3_2001);
        u_l2.inject_unused(YD_ENG_STREAM, 50'h3_2002);
        if (u_md.inject_unexpected(0) < 0) fail("no free tag to inject");
        u_congestion.set_level(3);
        wait_cycles(2);
        u_congestion.set_level(0);
      end
    join
    if (!completed || err || apb_cycle != r) begin
      fail($sformatf("round %0d: counter read in R did not complete cleanly in R", round));
    end
    if (rdata != 0) fail($sformatf("round %0d: counter read in R returned %0d", round, rdata));

    // The events of R count
    wait_cycles(4);
    if (md_rsp_taken.size() == 0 || md_rsp_taken[0] != r) begin
      fail($sformatf(
           "round %0d: metadata response of R taken in cycle R + %0d (%0d taken)",
           round,
           md_rsp_taken.size() == 0 ? 0 : md_rsp_taken[0] - r,
           md_rsp_taken.size()
           ));
    end
    reg_read(YD_REG_THROTTLE_STATE1, data);
    if (data != sys_throttle_ring[(apb_done_cycle-1)%SysRing][YD_ENG_STRIDE]) begin
      fail($sformatf(
           "round %0d: THROTTLE_STATE1 %h, model %h",
           round,
           data,
           sys_throttle_ring[(apb_done_cycle-1)%SysRing][YD_ENG_STRIDE]
           ));
    end
    if (data[15:8] == 0 || data[23:16] == 0) begin
      fail($sformatf("round %0d: feedback of cycle R missing from THROTTLE_STATE1 %h", round, data
           ));
    end
    wait_sent(200);
    sys_read_all(values);
    sys_expect_equal(YD_CNT_RECORD, values[YD_CNT_RECORD], sys_count[YD_CNT_RECORD],
                     "records on obs_i from R");
    if (values[YD_CNT_RECORD] != 40) fail("records from R miscounted");
    sys_expect_equal(YD_CNT_DEMAND, values[YD_CNT_DEMAND], sys_count[YD_CNT_DEMAND],
                     "intake model");
    sys_expect_equal(YD_CNT_FB_UNUSED, values[YD_CNT_FB_UNUSED], sys_count[YD_CNT_FB_UNUSED],
                     "events on fb_unused_i");
    sys_expect_equal(YD_CNT_FB_LATE, values[YD_CNT_FB_LATE], sys_count[YD_CNT_FB_LATE],
                     "events on fb_late_i");
    sys_expect_equal(YD_CNT_MD_TAG_ERROR, values[YD_CNT_MD_TAG_ERROR], 1,
                     "response in R with no tag outstanding");
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      sys_expect_equal(YD_CNT_ISSUED + e, values[YD_CNT_ISSUED+e], sys_count[YD_CNT_ISSUED+e],
                       "handshakes since reset");
    end
    note($sformatf("round %0d: counters restart at the reset and count the events of R", round));
  end
endtask

// Send demands of the probe PC, spaced so each one's prefetches issue before the next
task automatic sys_probe_run(int unsigned demands, int unsigned settle, int limit,
                             output int lookahead_max);
  sys_probe_measure  = 1'b0;
  sys_lookahead_over = 0;
  for (int i = 0; i < demands; i++) begin
    if (i == settle) begin
      wait_sent(0);
      sys_lookahead_max = -1000;
      sys_lookahead_over = 0;
      sys_probe_limit = limit;
      sys_fill_llc = 0;
      sys_fill_l2 = 0;
      sys_probe_measure = 1'b1;
    end
    sys_probe_last_sent = line_add(sys_probe_last_sent, sys_probe_stride);
    send(sys_probe_pc, sys_probe_last_sent, 9, 1'b1);
  end
  wait_sent(20);
  sys_probe_measure = 1'b0;
  if (sys_lookahead_over != 0) begin
    fail($sformatf(
         "%0d stride prefetches more than %0d strides ahead of their demand",
         sys_lookahead_over,
         limit
         ));
  end
  lookahead_max = sys_lookahead_max;
endtask

task automatic sys_probe_start(int unsigned variant, int stride);
  sys_probe_pc = pc_for_hash(10'h1e5, variant);
  sys_probe_stride = stride;
  sys_probe_last_sent = line_add(50'h40_0000, 40_000 * variant);
endtask

// Poll THROTTLE_STATE of every engine against the model while a phase runs
bit sys_poll_on;
bit [15:0] sys_caps_seen;
int sys_cap_last;

task automatic sys_poll_throttle();
  int e;
  e = 0;
  sys_cap_last = -1;
  while (sys_poll_on) begin
    logic [31:0] data;
    logic [31:0] expected;
    reg_read(YD_REG_THROTTLE_STATE0 + yd_reg_addr_t'(4 * e), data);
    expected = sys_throttle_ring[(apb_done_cycle-1)%SysRing][e];
    if (data != expected) begin
      fail($sformatf(
           "THROTTLE_STATE%0d read in cycle %0d is %h, model %h", e, apb_done_cycle, data, expected
           ));
    end
    if (e == YD_ENG_STRIDE) begin
      sys_caps_seen[data[27:24]] = 1'b1;
      sys_cap_last = data[27:24];
    end
    e = (e + 1) % YD_NUM_ENGINES;
  end
endtask

// Run the probe until the model's stride cap reaches a value, polling the registers
task automatic sys_cap_phase(string what, int unsigned target, int unsigned max_demands);
  int lookahead;
  int unsigned sent;
  sys_caps_seen = '0;
  sys_poll_on = 1'b1;
  sent = 0;
  fork
    sys_poll_throttle();
    begin
      while (sys_throttle.cap[YD_ENG_STRIDE] != target && sent < max_demands) begin
        sys_probe_run(4, 4, 9, lookahead);
        sent += 4;
      end
      sys_poll_on = 1'b0;
    end
  join
  if (sys_throttle.cap[YD_ENG_STRIDE] != target) begin
    fail($sformatf(
         "%s: stride cap %0d after %0d demands, feedback should bring it to %0d",
         what,
         sys_throttle.cap[YD_ENG_STRIDE],
         sent,
         target
         ));
  end
  note($sformatf(
       "%s: cap %0d after %0d demands, register caps seen %b", what, target, sent, sys_caps_seen));
endtask

// Feedback moves the stride cap down and up one step per window, and the cap limits
// the lookahead of a stride PC
task automatic test_sys_throttle();
  int lookahead;
  logic [31:0] data;
  begin_test(600_000);
  sys_ctrl(4'b0010, 1'b1);
  reg_write(YD_REG_DEGREE, 9);
  reg_write(YD_REG_THROTTLE, {16'd0, 8'd64, 8'd8});
  sys_probe_start(0, 2);

  // Full degree before any feedback
  sys_probe_run(30, 12, 9, lookahead);
  if (lookahead != 9) fail($sformatf("lookahead %0d at cap 9, expected 9", lookahead));

  // Every stride issue answered by an unused event: the cap falls to 1
  sys_echo_unused = 1'b1;
  sys_cap_phase("unused feedback", 1, 400);
  sys_echo_unused = 1'b0;
  for (int c = 1; c <= 8; c++) begin
    if (!sys_caps_seen[c]) fail($sformatf("cap %0d never read while the cap fell", c));
  end

  // Hold the cap with a long window, then measure its effect
  reg_write(YD_REG_THROTTLE, {16'd0, 8'd64, 8'd255});
  sys_probe_run(40, 12, 1, lookahead);
  if (lookahead != 1) fail($sformatf("lookahead %0d at cap 1, expected 1", lookahead));
  reg_read(YD_REG_THROTTLE_STATE1, data);
  if (data[27:24] != 1) fail($sformatf("THROTTLE_STATE1 cap %0d while held", data[27:24]));

  // No unused feedback, late feedback on every issue: the cap climbs back to 9
  reg_write(YD_REG_THROTTLE, {16'd0, 8'd64, 8'd8});
  sys_echo_late = 1'b1;
  sys_cap_phase("late feedback only", 9, 600);
  sys_echo_late = 1'b0;
  for (int c = 2; c <= 9; c++) begin
    if (!sys_caps_seen[c]) fail($sformatf("cap %0d never read while the cap rose", c));
  end
  sys_probe_run(30, 14, 9, lookahead);
  if (lookahead != 9) fail($sformatf("lookahead %0d after the cap rose to 9", lookahead));

  // A window of zero holds every count at zero and every cap at 9
  sys_echo_unused = 1'b1;
  sys_cap_phase("unused feedback again", 4, 400);
  sys_echo_unused = 1'b0;
  wait_cycles(60);
  reg_write(YD_REG_THROTTLE, {16'd0, 8'd64, 8'd0});
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    reg_read(YD_REG_THROTTLE_STATE0 + yd_reg_addr_t'(4 * e), data);
    if (data != 32'h0900_0000) fail($sformatf("THROTTLE_STATE%0d %h with WINDOW 0", e, data));
  end
  sys_echo_unused = 1'b1;
  sys_probe_run(30, 12, 9, lookahead);
  sys_echo_unused = 1'b0;
  if (lookahead != 9) fail($sformatf("lookahead %0d with the throttle off", lookahead));
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    reg_read(YD_REG_THROTTLE_STATE0 + yd_reg_addr_t'(4 * e), data);
    if (data != 32'h0900_0000) fail($sformatf("THROTTLE_STATE%0d %h with WINDOW 0", e, data));
  end

  // Feedback counts of an engine that issues nothing saturate at 255
  reg_write(YD_REG_THROTTLE, {16'd0, 8'd64, 8'd255});
  for (int i = 0; i < 300; i++) begin
    u_l2.inject_unused(YD_ENG_SPATIAL, line_add(50'h5_0000, i));
    u_l2.inject_late(YD_ENG_SPATIAL, line_add(50'h6_0000, i));
  end
  wait_cycles(320);
  reg_read(YD_REG_THROTTLE_STATE2, data);
  if (data != sys_throttle_ring[(apb_done_cycle-1)%SysRing][YD_ENG_SPATIAL] ||
      data != 32'h09FF_FF00) begin
    fail($sformatf(
         "THROTTLE_STATE2 %h after 300 unused and late events, model %h",
         data,
         sys_throttle_ring[(apb_done_cycle-1)%SysRing][YD_ENG_SPATIAL]
         ));
  end
  note("unused and late counts saturate at 255");
endtask

// Congestion clamps the routed degree per level, and the fill level follows the
// congestion and LLC_THRESHOLD
task automatic sys_congestion_phase(int unsigned level, int limit, bit expect_llc);
  int lookahead;
  u_congestion.set_level(level);
  sys_probe_run(30, 12, limit, lookahead);
  if (lookahead != limit) begin
    fail($sformatf("lookahead %0d at congestion level %0d, clamp %0d", lookahead, level, limit));
  end
  if (sys_fill_llc + sys_fill_l2 == 0) fail("no stride prefetch measured");
  if (expect_llc ? sys_fill_l2 != 0 : sys_fill_llc != 0) begin
    fail($sformatf(
         "level %0d: %0d LLC and %0d L2 fills, expected all %s",
         level,
         sys_fill_llc,
         sys_fill_l2,
         expect_llc ? "LLC" : "L2"
         ));
  end
  note($sformatf(
       "level %0d: lookahead %0d, %0d LLC and %0d L2 fills",
       level,
       lookahead,
       sys_fill_llc,
       sys_fill_l2
       ));
endtask

task automatic test_sys_congestion();
  int unsigned levels[8] = '{0, 1, 2, 3, 2, 1, 0, 3};
  int clamps[4] = '{9, 5, 2, 7};
  begin_test(400_000);
  sys_ctrl(4'b0010, 1'b1);
  reg_write(YD_REG_DEGREE, 9);
  reg_write(YD_REG_THROTTLE, 32'h0000_4000);
  reg_write(YD_REG_CONGESTION, 32'h0002_7259);
  sys_probe_start(1, 3);
  foreach (levels[i]) sys_congestion_phase(levels[i], clamps[levels[i]], levels[i] >= 2);

  // Other LLC thresholds
  reg_write(YD_REG_CONGESTION, 32'h0001_7259);
  sys_congestion_phase(1, 5, 1'b1);
  sys_congestion_phase(0, 9, 1'b0);
  reg_write(YD_REG_CONGESTION, 32'h0003_7259);
  sys_congestion_phase(2, 2, 1'b0);
  sys_congestion_phase(3, 7, 1'b1);
  reg_write(YD_REG_CONGESTION, 32'h0000_7259);
  sys_congestion_phase(0, 9, 1'b1);

  // Fast changes: every request's fill is checked by the testbench, the routing by the
  // scoreboard
  reg_write(YD_REG_CONGESTION, 32'h0002_7259);
  u_congestion.start_random(3, 30);
  for (int i = 0; i < 300; i++) begin
    sys_probe_last_sent = line_add(sys_probe_last_sent, sys_probe_stride);
    send(sys_probe_pc, sys_probe_last_sent, $urandom % 10, 1'b1);
  end
  wait_sent(40);
  u_congestion.set_level(0);
  note($sformatf("%0d congestion changes under traffic", u_congestion.changes));
  if (u_congestion.changes < 20) fail("congestion hardly changed");
endtask

// Engine table activity stops while an engine has nothing to do
task automatic sys_read_activity(output longint unsigned activity[YD_NUM_ENGINES]);
  longint lo_cycle;
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    sys_read_counter(YD_CNT_ACTIVITY + e, activity[e], lo_cycle);
  end
endtask

task automatic sys_idle_interval(string what);
  longint unsigned earlier[YD_NUM_ENGINES];
  longint unsigned later  [YD_NUM_ENGINES];
  sys_read_activity(earlier);
  wait_cycles(1500);
  sys_read_activity(later);
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    if (later[e] != earlier[e]) begin
      fail($sformatf(
           "%s: ACTIVITY%0d moved from %0d to %0d over an idle interval",
           what,
           e,
           earlier[e],
           later[e]
           ));
    end
  end
  note($sformatf("%s: no table activity over 1500 idle cycles", what));
endtask

task automatic test_sys_clock_gate();
  yd_gen_cfg_t gen;
  longint unsigned earlier[YD_NUM_ENGINES];
  longint unsigned later[YD_NUM_ENGINES];
  begin_test(800_000);
  gen = gen_cfg_default();
  gen.streams = 16;
  gen.idle_pct = 20;

  // Traffic, then a quiet interval with the gates free to close
  u_obs.start_random(gen, 6000, asid_now);
  wait_sent(3000);
  sys_read_activity(earlier);
  for (int e = 0; e < YD_NUM_ENGINES; e++) begin
    if (earlier[e] == 0) fail($sformatf("ACTIVITY%0d is zero after random traffic", e));
  end
  sys_idle_interval("all engines idle");

  // One engine disabled under traffic: it drains, then shows no table access
  for (int off = 0; off < YD_NUM_ENGINES; off++) begin
    logic [3:0] engines;
    string how;
    engines = 4'hf;
    engines[off] = 1'b0;
    sys_ctrl(engines, 1'b0, off == 3);
    u_obs.start_random(gen, 8000, asid_now);
    wait_cycles(1500);
    sys_read_activity(earlier);
    wait_sent(0);
    sys_read_activity(later);
    if (later[off] != earlier[off]) begin
      fail($sformatf(
           "disabled engine %0d: ACTIVITY%0d moved from %0d to %0d under traffic",
           off,
           off,
           earlier[off],
           later[off]
           ));
    end
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (e != off && e != YD_ENG_TEMPORAL && later[e] == earlier[e]) begin
        fail($sformatf("enabled engine %0d showed no activity under traffic", e));
      end
    end
    how = off == 3 ? "CLOCK_FORCE set" : "CLOCK_FORCE clear";
    note($sformatf(
         "engine %0d disabled, %s: no table activity over the rest of the traffic", off, how));
    wait_cycles(2000);
  end

  // Every engine enabled again, then idle with the gates forced open and closed
  sys_ctrl(4'hf, 1'b0, 1'b1);
  wait_cycles(100);
  sys_idle_interval("CLOCK_FORCE set");
  sys_ctrl(4'hf, 1'b0, 1'b0);
  u_obs.start_random(gen, 3000, asid_now);
  wait_sent(3000);
  sys_idle_interval("after traffic with CLOCK_FORCE clear");
endtask

`YD_TOP_TEST("top_sys_counters", test_sys_counters)
`YD_TOP_TEST("top_sys_counter_timing", test_sys_counter_timing)
`YD_TOP_TEST("top_sys_reset_first_cycle", test_sys_reset_first_cycle)
`YD_TOP_TEST("top_sys_throttle", test_sys_throttle)
`YD_TOP_TEST("top_sys_congestion", test_sys_congestion)
`YD_TOP_TEST("top_sys_clock_gate", test_sys_clock_gate)

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */
