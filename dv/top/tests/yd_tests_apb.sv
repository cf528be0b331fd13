// Register port timing, metadata rate and stride timing tests

// The count ring is written with blocking assignments in a clocked process, and test
// arithmetic widens narrower fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned BusRing = 512;
localparam int unsigned BusCopySteps = 5000;
localparam int unsigned BusCopyDegree = 9;
localparam int unsigned BusIdleDegree = 5;

// Event counts through each recent cycle, from the counting process of the system tests
longint unsigned bus_count_ring[BusRing][YD_COUNTER_NUM];
longint bus_ring_cycle[BusRing];

initial begin
  foreach (bus_ring_cycle[i]) bus_ring_cycle[i] = -1;
end

// At the falling edge of cycle c + 1 the counting process has taken in every event of cycle c
always @(negedge clk) begin
  if (rst_n === 1'b1 && !in_reset) begin
    bus_ring_cycle[(cycle-1)%BusRing] = cycle - 1;
    for (int k = 0; k < YD_COUNTER_NUM; k++) bus_count_ring[(cycle-1)%BusRing][k] = sys_count[k];
  end
end

// Counters whose count the ports give cycle by cycle
function automatic bit bus_exact(int unsigned k);
  return k <= YD_CNT_FLUSH_DROP || (k >= YD_CNT_ISSUED && k < YD_CNT_ISSUED + YD_NUM_ENGINES) ||
      k == YD_CNT_FB_LATE || k == YD_CNT_FB_UNUSED;
endfunction

// Count of counter k over the events of cycle last_event and earlier
function automatic longint unsigned bus_count_through(int unsigned k, longint last_event);
  if (bus_ring_cycle[last_event%BusRing] != last_event) begin
    fail($sformatf("no count kept for cycle %0d", last_event));
  end
  return bus_count_ring[last_event%BusRing][k];
endfunction

// One transfer of a burst and what came back
typedef struct {
  bit           write;
  yd_reg_addr_t addr;
  logic [31:0]  wdata;
  logic [3:0]   strb;
} bus_op_t;

typedef struct {
  logic [31:0] rdata;
  logic        err;
  bit          completed;
  longint      access;
  longint      ready;
  int unsigned waits;
} bus_result_t;

function automatic bus_op_t bus_read_op(yd_reg_addr_t addr);
  return '{write: 1'b0, addr: addr, wdata: '0, strb: 4'h0};
endfunction

function automatic bus_op_t bus_write_op(yd_reg_addr_t addr, logic [31:0] wdata,
                                         logic [3:0] strb = 4'hf);
  return '{write: 1'b1, addr: addr, wdata: wdata, strb: strb};
endfunction

// Wait states from the register port timing: two for a counter read, one otherwise
function automatic int unsigned bus_waits(bus_op_t op);
  yd_reg_addr_t word;
  word = {op.addr[11:2], 2'b00};
  if (!op.write && word >= YD_REG_COUNTER_FIRST && word <= YD_REG_COUNTER_LAST) return 2;
  return 1;
endfunction

// Run transfers back to back, each setup phase in the cycle after the previous PREADY. The
// master is driven from this process alone, so the testbench's server must be idle.
task automatic bus_burst(bus_op_t ops[$], output bus_result_t results[$]);
  results.delete();
  wait (!apb_busy);
  @(posedge clk);
  foreach (ops[i]) begin
    bus_result_t result;
    u_apb.transfer(ops[i].write, ops[i].addr, ops[i].wdata, ops[i].strb, result.rdata, result.err,
                   result.completed, 1'b0, i + 1 < ops.size());
    result.access = u_apb.access_cycle;
    result.ready = u_apb.ready_cycle;
    result.waits = u_apb.wait_cycles;
    results.push_back(result);
    if (!result.completed) fail($sformatf("transfer %0d of a burst did not complete", i));
  end
  @(negedge clk);

  // Check the wait states and the spacing of every transfer
  foreach (ops[i]) begin
    if (results[i].waits != bus_waits(ops[i])) begin
      fail($sformatf("%s of %h had %0d wait states, expected %0d", ops[i].write ? "write" : "read",
                     ops[i].addr, results[i].waits, bus_waits(ops[i])));
    end
    if (i > 0 && results[i].access != results[i-1].ready + 2) begin
      fail($sformatf("transfer %0d began its access phase in cycle %0d, %0d after PREADY", i,
                     results[i].access, results[i].access - results[i-1].ready));
    end
  end
endtask

// Value of a register that holds no event count, as it stood in cycle at
function automatic logic [31:0] bus_plain_value(yd_reg_addr_t addr, logic [31:0] image[SpecRegs],
                                                longint at);
  yd_reg_addr_t word;
  word = {addr[11:2], 2'b00};
  if (word >= YD_REG_THROTTLE_STATE0 && word <= YD_REG_THROTTLE_STATE3) begin
    return sys_throttle_ring[(at-1)%SysRing][(word-YD_REG_THROTTLE_STATE0)/4];
  end
  foreach (SpecRegAddr[r]) if (SpecRegAddr[r] == word) return image[r];
  return '0;
endfunction

// Check the reads of a burst against the register image, the throttle model and the event
// counts; the last low read of each counter decides what its high read returns
function automatic void bus_check_reads(string what, bus_op_t ops[$], bus_result_t results[$],
                                        logic [31:0] image[SpecRegs], ref int last_low,
                                        ref longint unsigned latched);
  foreach (ops[i]) begin
    yd_reg_addr_t word;
    logic [31:0] expected;
    longint a;
    if (ops[i].write) begin
      if ({ops[i].addr[11:2], 2'b00} == YD_REG_COUNTER_CTRL && ops[i].strb[0] && ops[i].wdata[0]) begin
        last_low = -1;
      end
      continue;
    end
    word = {ops[i].addr[11:2], 2'b00};
    a = results[i].access;
    if (word >= YD_REG_COUNTER_FIRST && word <= YD_REG_COUNTER_LAST) begin
      int unsigned k;
      bit high;
      longint unsigned count;
      k = (word - YD_REG_COUNTER_FIRST) / YD_COUNTER_STRIDE;
      high = word[2];
      if (!bus_exact(k)) fail($sformatf("%s: test error, counter %0d has no exact count", what, k));
      count = bus_count_through(k, a - 1);
      if (!high) begin
        expected = count[31:0];
        last_low = int'(k);
        latched = count;
      end else if (last_low == int'(k)) begin
        expected = {16'd0, latched[47:32]};
      end else begin
        expected = {16'd0, count[47:32]};
      end
    end else begin
      expected = bus_plain_value(word, image, a);
    end
    if (results[i].err || results[i].rdata != expected) begin
      fail($sformatf("%s: read %0d of %h from cycle %0d returned %h (error %b), expected %h",
                     what, i, ops[i].addr, a, results[i].rdata, results[i].err, expected));
    end
  end
endfunction

function automatic logic [31:0] bus_image_of(yd_reg_addr_t addr, logic [31:0] image[SpecRegs]);
  foreach (SpecRegAddr[r]) if (SpecRegAddr[r] == {addr[11:2], 2'b00}) return image[r];
  return '0;
endfunction

// Records of one PC a cycle on a unit stride, every one a demand
task automatic bus_dense_traffic(int unsigned records, yd_line_t base);
  for (int i = 0; i < records; i++) send(pc_for_hash(10'h2e1, 5), line_add(base, i), 0);
endtask

// Reads back to back over the plain registers and the counters while events fire
task automatic test_apb_back_to_back();
  logic [31:0] image[SpecRegs];
  bus_op_t ops[$];
  bus_result_t results[$];
  int last_low;
  longint unsigned latched;
  begin_test(60_000);
  foreach (image[r]) image[r] = reg_reset_value(SpecRegAddr[r]);
  last_low = -1;
  latched = 0;

  // Every plain register, twice over, and at byte addresses inside the word
  for (int pass = 0; pass < 2; pass++) begin
    ops.delete();
    foreach (SpecRegAddr[r]) ops.push_back(bus_read_op(SpecRegAddr[r] | 12'(pass * r % 4)));
    bus_burst(ops, results);
    bus_check_reads("idle registers", ops, results, image, last_low, latched);
  end
  note("plain registers read back to back with one wait state each");

  // Counters and throttle state while records, issues and feedback come every cycle
  bus_dense_traffic(3000, 50'h52_0000);
  wait_cycles(60);
  for (int round = 0; round < 30; round++) begin
    int unsigned counters[$];
    counters = '{YD_CNT_RECORD, YD_CNT_DEMAND, YD_CNT_ISSUED + YD_ENG_STRIDE,
                 YD_CNT_ISSUED + YD_ENG_STREAM, YD_CNT_FB_UNUSED, YD_CNT_FB_LATE, YD_CNT_SUPPRESSED};
    for (int i = 0; i < 6; i++) begin
      u_l2.inject_unused(yd_engine_e'($urandom % YD_NUM_ENGINES), line_add(50'h7_0000, round * 8 + i));
      if (i % 2 == 0) u_l2.inject_late(YD_ENG_STRIDE, line_add(50'h7_8000, round * 8 + i));
    end
    ops.delete();
    for (int i = 0; i < 8; i++) begin
      int unsigned k;
      k = counters[$urandom%counters.size()];
      case ($urandom % 4)
        0: ops.push_back(bus_read_op(sys_hi_addr(k)));
        1: ops.push_back(bus_read_op(SpecRegAddr[$urandom%SpecRegs]));
        default: begin
          ops.push_back(bus_read_op(sys_lo_addr(k)));
          if ($urandom % 2 == 0) ops.push_back(bus_read_op(sys_hi_addr(k)));
        end
      endcase
    end
    bus_burst(ops, results);
    bus_check_reads($sformatf("round %0d", round), ops, results, image, last_low, latched);
    wait_cycles($urandom % 4);
  end
  wait_sent(40);
  if (sys_count[YD_CNT_ISSUED+YD_ENG_STRIDE] == 0 || sys_count[YD_CNT_FB_UNUSED] == 0) begin
    fail("traffic gave no stride issue or no unused feedback to count");
  end
  note($sformatf("30 bursts of counter and register reads under traffic matched the model (%0d records)",
                 sys_count[YD_CNT_RECORD]));
endtask

// A read in the cycle after a write of the same register, and error responses
task automatic test_apb_write_read();
  logic [31:0] image[SpecRegs];
  bus_op_t ops[$];
  bus_result_t results[$];
  int last_low;
  longint unsigned latched;
  logic [31:0] data;
  begin_test(60_000);
  foreach (image[r]) image[r] = reg_reset_value(SpecRegAddr[r]);
  last_low = -1;
  latched = 0;

  // Write then read, over the read-write registers and strobe patterns
  for (int i = 0; i < 120; i++) begin
    int r;
    logic [31:0] wdata;
    logic [3:0] strb;
    yd_reg_addr_t addr;
    r = FirstWritable + i % (LastWritable - FirstWritable + 1);
    wdata = (i % 5 == 0) ? 32'hFFFF_FFFF : $urandom;
    strb = 4'(i / (LastWritable - FirstWritable + 1));
    addr = SpecRegAddr[r] | 12'($urandom % 4);

    // Keep FLUSH_EN and every engine enabled, as the scoreboard follows the writes
    if (SpecRegAddr[r] == YD_REG_CTRL) wdata = (wdata & 32'hFFFF_FF80) | 32'h0000_002F | 32'(wdata[6]) << 6;
    ops = '{bus_write_op(addr, wdata, strb), bus_read_op(SpecRegAddr[r])};
    bus_burst(ops, results);
    if (results[0].err) fail($sformatf("write of %h to %h returned PSLVERR", wdata, addr));
    image[r] = reg_after_write(SpecRegAddr[r], image[r], wdata, strb);
    if (results[1].err || results[1].rdata != image[r]) begin
      fail($sformatf("read of %h right after writing %h with strobes %b returned %h, expected %h",
                     SpecRegAddr[r], wdata, strb, results[1].rdata, image[r]));
    end
  end
  note("120 writes each read back in the next transfer");

  // STATUS: set by an unexpected response, then a W1C read back at once
  for (int i = 0; i < 3; i++) begin
    logic [3:0] strb;
    if (u_md.inject_unexpected(0) < 0) fail("no free tag to inject");
    wait_cycles(4);
    strb = i == 0 ? 4'b1110 : 4'b0001;
    ops = '{bus_write_op(YD_REG_STATUS, 32'h1, strb), bus_read_op(YD_REG_STATUS)};
    bus_burst(ops, results);
    if (results[0].err) fail("W1C write of STATUS returned PSLVERR");
    if (results[1].rdata != (i == 0 ? 32'h1 : 32'h0)) begin
      fail($sformatf("STATUS read right after a write with strobes %b is %h", strb,
                     results[1].rdata));
    end
    if (i == 0) begin
      reg_write(YD_REG_STATUS, 32'h1);
    end
  end
  note("STATUS read right after its W1C write");

  // Errors: read-only, counter and unmapped words, each followed by a read of the same word
  begin
    yd_reg_addr_t targets[$];
    targets = '{YD_REG_ID, YD_REG_THROTTLE_STATE0, YD_REG_THROTTLE_STATE3, 12'h104, 12'h1E8,
                12'h038, 12'h03C, 12'h050, 12'h0FC, 12'h200, 12'hFFC};
    foreach (targets[t]) begin
      yd_reg_addr_t word;
      bit mapped;
      bit counter;
      word = targets[t];
      mapped = reg_mapped(word);
      counter = word >= YD_REG_COUNTER_FIRST && word <= YD_REG_COUNTER_LAST;
      ops = '{bus_write_op(word | 12'(t % 4), $urandom, 4'($urandom) | 4'h1), bus_read_op(word)};
      bus_burst(ops, results);
      if (!results[0].err) fail($sformatf("write to %h did not return PSLVERR", word));
      if (mapped && !counter) begin
        bus_check_reads("read after an erroneous write", ops, results, image, last_low, latched);
      end else if (counter) begin
        if (results[1].err || results[1].rdata != 0) begin
          fail($sformatf("counter word %h reads %h (error %b) with no events", word,
                         results[1].rdata, results[1].err));
        end
      end else if (!results[1].err || results[1].rdata != 0) begin
        fail($sformatf("read of unmapped %h returned %h (error %b)", word, results[1].rdata,
                       results[1].err));
      end
    end
  end
  foreach (SpecRegAddr[r]) begin
    reg_read(SpecRegAddr[r], data);
    if (data != bus_plain_value(SpecRegAddr[r], image, apb_done_cycle)) begin
      fail($sformatf("register %h reads %h after the erroneous writes", SpecRegAddr[r], data));
    end
  end
  note("erroneous writes changed nothing and their words read back at once");

  // Registers back at their reset values before traffic
  for (int r = FirstWritable; r <= LastWritable; r++) begin
    image[r] = reg_reset_value(SpecRegAddr[r]);
    reg_write(SpecRegAddr[r], image[r]);
  end

  // COUNTER_CTRL, a write-only register, then a counter read at once while records come
  bus_dense_traffic(600, 50'h53_0000);
  wait_cycles(50);
  for (int i = 0; i < 6; i++) begin
    ops = '{bus_write_op(YD_REG_COUNTER_CTRL, 32'h1), bus_read_op(YD_REG_COUNTER_CTRL),
            bus_write_op(YD_REG_COUNTER_CTRL, 32'h1), bus_read_op(sys_lo_addr(YD_CNT_RECORD)),
            bus_read_op(sys_hi_addr(YD_CNT_RECORD))};
    bus_burst(ops, results);
    if (results[0].err || results[2].err) fail("write of COUNTER_CTRL returned PSLVERR");
    if (results[1].err || results[1].rdata != 0) begin
      fail($sformatf("COUNTER_CTRL read right after its write is %h (error %b)", results[1].rdata,
                     results[1].err));
    end
    bus_check_reads("counter read right after a clear", ops, results, image, last_low, latched);
    if (results[3].rdata != sys_records_between(results[2].access, results[3].access - 1)) begin
      fail($sformatf("RECORD read from cycle %0d after a clear in cycle %0d is %0d, %0d records",
                     results[3].access, results[2].access, results[3].rdata,
                     sys_records_between(results[2].access, results[3].access - 1)));
    end
  end
  wait_sent(40);
  note("counter reads right after a clear keep exactly the events from the clear's cycle");
endtask

// A counter read, low then high, while its event fires every cycle
task automatic test_apb_counter_live();
  bus_op_t ops[$];
  bus_result_t results[$];
  longint unsigned previous[YD_COUNTER_NUM];
  int last_low;
  longint unsigned latched;
  logic [31:0] image[SpecRegs];
  begin_test(60_000);
  foreach (image[r]) image[r] = reg_reset_value(SpecRegAddr[r]);
  foreach (previous[k]) previous[k] = 0;
  last_low = -1;
  latched = 0;
  bus_dense_traffic(4000, 50'h54_0000);
  wait_cycles(30);
  for (int i = 0; i < 40; i++) begin
    int unsigned k;
    longint unsigned low_count;
    k = i % 2 == 0 ? YD_CNT_RECORD : YD_CNT_DEMAND;
    ops = '{bus_read_op(sys_lo_addr(k)), bus_read_op(sys_hi_addr(k))};
    bus_burst(ops, results);
    bus_check_reads($sformatf("live read %0d", i), ops, results, image, last_low, latched);

    // The record count comes from the port alone, one record in every cycle
    low_count = sys_records_between(0, results[0].access - 1);
    if (results[0].rdata != low_count) begin
      fail($sformatf("%s low read from cycle %0d is %0d, %0d records up to cycle %0d",
                     sys_counter_names[k], results[0].access, results[0].rdata, low_count,
                     results[0].access - 1));
    end
    if (bus_count_through(k, results[0].access - 1) == bus_count_through(k, results[0].access - 2)) begin
      fail("the event did not fire in the cycle before the access phase");
    end
    if (results[0].rdata <= previous[k]) fail($sformatf("%s did not move between reads",
                                                        sys_counter_names[k]));
    previous[k] = results[0].rdata;
    wait_cycles($urandom % 3);
  end
  if (u_obs.is_idle()) fail("traffic ended before the last read");
  note("40 low and high reads of RECORD and DEMAND under a record every cycle matched the model");
  wait_sent(40);
endtask

// Metadata responses in consecutive cycles with eight accesses outstanding. A record whose pair
// line is reserved for another index waits until that allocation completes, which never happens
// while responses are held. Each round therefore goes on through the list where the round before
// stopped, so that its triggers and the lines still pending lie on distinct cache lines, and
// bypass keeps every record a trigger whatever the epoch verdicts.
task automatic test_md_rsp_every_cycle();
  yd_line_t lines[$];
  yd_pc_t pc;
  int unsigned bursts;
  int unsigned next;
  tp_begin(600_000);
  reg_write(YD_REG_CTRL, 32'h0000_0038);
  pc = pc_for_hash(10'h16b, 7);
  tp_period_lines(512, 16, 1200, lines);
  u_md.set_fixed(1);
  tp_lap(pc, lines, 2);
  bursts = 0;
  next = 0;
  for (int round = 0; round < 12; round++) begin
    int first;
    longint held_from;

    // Hold the responses until eight accesses are outstanding
    u_md.hold_responses = 1'b1;
    held_from = cycle;
    for (int i = 0; i < 200; i++) send(pc, lines[(next + i) % lines.size()], 0);
    next += 200;
    tp_wait_outstanding(8, 3000);
    note($sformatf("round %0d: eight accesses outstanding %0d cycles after the hold", round,
                   cycle - held_from));
    first = md_rsp_taken.size();

    // Release them at the responder's minimum latency while the records keep coming
    u_md.hold_responses = 1'b0;
    wait_cycles(12);
    if (md_rsp_taken.size() < first + 8) fail("fewer than eight responses after the release");
    for (int i = 1; i < 8; i++) begin
      if (md_rsp_taken[first+i] != md_rsp_taken[first] + i) begin
        fail($sformatf("round %0d: response %0d taken in cycle %0d, not right after the one before",
                       round, i, md_rsp_taken[first+i]));
      end
    end
    bursts++;
    wait_sent(8);
  end
  note($sformatf("%0d bursts of eight responses in consecutive cycles, peak %0d outstanding", bursts,
                 u_md.peak_outstanding));
  tp_lap(pc, lines, 0);
  tp_end();
endtask

// Reset with metadata outstanding, then a response and an APB access in cycle R
task automatic test_md_reset_midtraffic();
  yd_line_t lines[$];
  yd_pc_t pc;
  logic [31:0] data;
  longint unsigned value;
  longint lo_cycle;
  tp_begin(600_000);
  pc = pc_for_hash(10'h1a7, 6);
  tp_spread_lines(512, 16, 1500, lines);
  for (int round = 0; round < 3; round++) begin
    longint r;
    longint unsigned lost_before;
    logic [31:0] rdata;
    logic err;
    bit completed;
    longint apb_cycle;
    yd_line_t held[$];
    int unsigned ready;
    tp_only();
    u_md.set_fixed(4);
    tp_lap(pc, lines, 2);

    // Fill every tracker slot with a held write-back. Each walk of a primed index evicts a dirty
    // line on a cache line of its own, and one record every 15 cycles keeps every walker record
    // a trigger. Records sent back to back would leave the taken triggers to the engine's
    // timing, and a record whose pair line waits on another index's held access stops the
    // training short of eight.
    tp_drain();
    reg_write(YD_REG_CTRL, 32'h0000_0038);
    ready = u_md.req_ready_pct;
    u_md.req_ready_pct = 100;
    tp_forget_lines();
    tp_avoid_lines(lines);
    tp_prime(10, pc_for_hash(10'h1b6, 6), pc_for_hash(10'h2c7, 6), held);
    u_md.hold_responses = 1'b1;
    for (int k = 0; k < 10; k++) send(pc_for_hash(10'h3d8, 6), tp_key_twin(held[k]), 15);
    tp_wait_outstanding(8, 3000);
    u_md.req_ready_pct = ready;

    // Keep records arriving into the reset
    for (int i = 0; i < 200; i++) send(pc, lines[i], 0);
    wait_cycles(10);
    lost_before = u_md.lost_at_reset;
    note($sformatf("round %0d: reset with %0d accesses outstanding", round, u_md.outstanding_count()));

    // Reset in mid-traffic; the responder drops what it holds, as the shared reset asks
    reset_assert(3);
    u_obs.clear();
    clear_logs();
    clear_entry_states();
    llc_changes.delete();
    u_md.hold_responses = 1'b0;
    if (u_md.lost_at_reset == lost_before) fail("no response was outstanding at the reset");

    // Release at a falling edge with a response and an APB setup phase queued for R
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    r = cycle + 2;
    if (u_md.inject_tag(round, 0) < 0) fail("tag could not be injected");
    case (round)
      0: apb_transfer(1'b0, YD_REG_STATUS, '0, 4'h0, rdata, err, completed);
      1: apb_transfer(1'b0, sys_lo_addr(YD_CNT_MD_TAG_ERROR), '0, 4'h0, rdata, err, completed);
      default: apb_transfer(1'b1, YD_REG_STATUS, 32'h1, 4'hf, rdata, err, completed);
    endcase
    apb_cycle = apb_done_cycle;
    if (!completed || err || apb_cycle != r) begin
      fail($sformatf("round %0d: APB access from R completed %b error %b, access phase from R+%0d",
                     round, completed, err, apb_cycle - r));
    end
    if (u_apb.wait_cycles != (round == 1 ? 2 : 1)) begin
      fail($sformatf("round %0d: APB access from R had %0d wait states", round, u_apb.wait_cycles));
    end
    if (round < 2 && rdata != 0) begin
      fail($sformatf("round %0d: read from R returned %h before the response of R counted", round,
                     rdata));
    end
    wait_cycles(2);
    if (md_rsp_taken.size() == 0 || md_rsp_taken[0] != r) fail("response of cycle R not taken in R");

    // No response from before the reset arrives, and the unexpected one counts once
    fork
      expect_no_md_response(3000);
      begin
        tp_lap(pc, lines, 3);
      end
    join
    reg_read(YD_REG_STATUS, data);
    if (data[0] != 1'b1) fail($sformatf("round %0d: STATUS.MD_TAG_ERROR clear after the response of R",
                                        round));
    sys_read_counter(YD_CNT_MD_TAG_ERROR, value, lo_cycle);
    if (value != 1) fail($sformatf("round %0d: MD_TAG_ERROR reads %0d, expected 1", round, value));
    reg_write(YD_REG_STATUS, 32'h1);
    reg_write(YD_REG_EPOCH, 16);
    note($sformatf("round %0d: response and APB access in R as specified", round));
  end
  tp_end();
endtask

// Two PCs alternating every cycle over a unit-stride copy in 4 KB pages, both at degree 9. Each
// page start asks for nine lines of both PCs at once, which the generation buffer cannot hold.
task automatic test_stride_two_pc();
  yd_pc_t pcs[2];
  yd_line_t lines[2];
  yd_stride_ref refs[2];
  yd_stride_ref ideal[2];
  yd_line_t expected[2][$];
  bit ideal_lines[2][yd_line_t];
  bit dropped_lines[2][yd_line_t];
  bit pushed_lines[2][yd_line_t];
  longint start;
  int start_cand;
  int start_pf;
  int start_routed;
  int seen[2];
  int copy_drops;
  int made_up;
  int lost[2];
  longint owed;
  int next_cand;
  longint unsigned counted;
  begin_test(200_000);
  pcs[0] = pc_for_hash(10'h0e3, 9);
  pcs[1] = pc_for_hash(10'h3a6, 9);
  lines[0] = 50'h1_0000_0000;
  lines[1] = 50'h2_0000_0000;

  // Stride alone in allocation bypass with the throttle off, so every demand trains at DEGREE.
  // Generation falls behind the copy at page starts and many prefetches issue after their
  // demand, which would move both PCs out of IA through their epoch verdicts.
  reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b1, 4'b0010});
  reg_write(YD_REG_THROTTLE, 32'h0000_4000);
  reg_write(YD_REG_DEGREE, BusCopyDegree);

  // Train both PCs on their stride with spaced steps
  for (int step = 0; step < 4; step++) begin
    for (int p = 0; p < 2; p++) begin
      lines[p] = line_add(lines[p], 1);
      send(pcs[p], lines[p], 14);
    end
  end
  wait_sent(40);
  wait_issue_idle();

  // Run the copy at one record a cycle with no backpressure
  start = cycle;
  start_cand = cand_log.size();
  start_pf = pf_log.size();
  start_routed = routed_log.size();
  for (int step = 0; step < BusCopySteps; step++) begin
    for (int p = 0; p < 2; p++) begin
      lines[p] = line_add(lines[p], 1);
      send(pcs[p], lines[p], 0);
    end
  end
  wait_sent(60);
  wait_issue_idle();
  note($sformatf("copy of %0d lines per PC in %0d cycles, %s", BusCopySteps, cycle - start,
                 drops_text()));

  // Check the routing: every copy demand trains the stride engine at degree 9
  for (int i = start_routed; i < routed_log.size(); i++) begin
    yd_route_t route;
    route = routed_log[i].routed.route;
    if (!route.eng[YD_ENG_STRIDE].train || route.eng[YD_ENG_STRIDE].degree != BusCopyDegree ||
        route.eng[YD_ENG_STRIDE].level != 0) begin
      fail($sformatf("demand of line %h in cycle %0d routed to stride with train %b degree %0d",
                     routed_log[i].routed.demand.line, routed_log[i].cycle,
                     route.eng[YD_ENG_STRIDE].train, route.eng[YD_ENG_STRIDE].degree));
    end
  end
  if (routed_log.size() - start_routed != 2 * BusCopySteps) begin
    fail($sformatf("%0d demands routed, expected %0d", routed_log.size() - start_routed,
                   2 * BusCopySteps));
  end

  // Replay every demand of the test through the training rules with the drops the engine
  // signalled, beside a copy of each PC that never drops
  void'(check_stride_replay("two PCs at full rate"));
  copy_drops = 0;
  next_cand = 0;
  owed = 0;
  foreach (routed_log[i]) begin
    yd_routed_t routed;
    longint offsets[$];
    int p;
    routed = routed_log[i].routed;
    if (!routed.route.eng[YD_ENG_STRIDE].train) continue;
    p = routed.demand.pc_hash == pc_fold(pcs[0]) ? 0 : 1;
    if (routed.demand.pc_hash != pc_fold(pcs[p])) fail("demand of an unknown PC");
    if (refs[p] == null) refs[p] = new();

    // Count the candidates still owed by earlier jobs at the start of this cycle
    while (next_cand < cand_log.size() && cand_log[next_cand].cycle < routed_log[i].cycle) begin
      next_cand++;
      owed--;
    end

    if (i >= start_routed) begin
      if (ideal[p] == null) begin
        ideal[p] = new();
        ideal[p].copy_from(refs[p]);
      end
      ideal[p].train(routed.demand.pc, routed.demand.line, routed.demand.huge,
                     routed.route.eng[YD_ENG_STRIDE].degree, offsets);
      foreach (offsets[j]) ideal_lines[p][line_add(routed.demand.line, offsets[j])] = 1'b1;
    end

    // A dropped job: the lines it would have held, and the backlog that allows the drop
    if (routed_log[i].train_drop) begin
      yd_stride_ref probe;
      probe = new();
      probe.copy_from(refs[p]);
      probe.train(routed.demand.pc, routed.demand.line, routed.demand.huge,
                  routed.route.eng[YD_ENG_STRIDE].degree, offsets);
      if (offsets.size() == 0) begin
        fail($sformatf("job of the demand of line %h dropped in cycle %0d, which generates no line",
                       routed.demand.line, routed_log[i].cycle));
      end

      // Seven waiting jobs of one line or more and two candidates left in the job being pushed
      if (owed < 9) begin
        fail($sformatf("job dropped in cycle %0d with %0d candidates owed by earlier jobs",
                       routed_log[i].cycle, owed));
      end
      foreach (offsets[j]) dropped_lines[p][line_add(routed.demand.line, offsets[j])] = 1'b1;
      if (i >= start_routed) copy_drops++;
    end

    refs[p].train(routed.demand.pc, routed.demand.line, routed.demand.huge,
                  routed.route.eng[YD_ENG_STRIDE].degree, offsets, routed_log[i].train_drop);
    owed += offsets.size();
    if (i >= start_routed) begin
      foreach (offsets[j]) expected[p].push_back(line_add(routed.demand.line, offsets[j]));
      if (refs[p].stride != 1 || refs[p].conf != 3) begin
        fail($sformatf("PC %0d left stride 1 confidence 3 in the training rules at line %h", p,
                       routed.demand.line));
      end
    end
  end

  // Check the stride candidates against the replay, PC by PC, in order and each line once
  seen = '{0, 0};
  for (int i = start_cand; i < cand_log.size(); i++) begin
    int p;
    yd_line_t line;
    p = cand_log[i].cand.pc_hash == pc_fold(pcs[0]) ? 0 : 1;
    line = line_add(cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset));
    if (cand_log[i].cand.pc_hash != pc_fold(pcs[p])) fail("candidate of an unknown PC");
    if (seen[p] >= expected[p].size() || line != expected[p][seen[p]]) begin
      fail($sformatf("PC %0d candidate %0d in cycle %0d is trigger %h offset %0d, expected line %h",
                     p, seen[p], cand_log[i].cycle, cand_log[i].cand.trigger,
                     int'(cand_log[i].cand.offset),
                     seen[p] < expected[p].size() ? expected[p][seen[p]] : '0));
    end
    if (pushed_lines[p].exists(line)) begin
      fail($sformatf("PC %0d line %h pushed twice, again in cycle %0d", p, line, cand_log[i].cycle));
    end
    pushed_lines[p][line] = 1'b1;
    seen[p]++;
  end
  for (int p = 0; p < 2; p++) begin
    if (seen[p] != expected[p].size()) begin
      fail($sformatf("PC %0d pushed %0d candidates, the training rules give %0d", p, seen[p],
                     expected[p].size()));
    end
  end

  // Check that a line the copy never generated belongs to a dropped job
  made_up = 0;
  for (int p = 0; p < 2; p++) begin
    lost[p] = 0;
    foreach (ideal_lines[p][line]) begin
      if (pushed_lines[p].exists(line)) begin
        if (dropped_lines[p].exists(line)) made_up++;
        continue;
      end
      if (!dropped_lines[p].exists(line)) begin
        fail($sformatf("PC %0d line %h was never generated and belongs to no dropped job", p, line));
      end
      lost[p]++;
    end
    foreach (pushed_lines[p][line]) begin
      if (!ideal_lines[p].exists(line)) begin
        fail($sformatf("PC %0d line %h pushed, which the copy without drops never generates", p,
                       line));
      end
    end
  end
  if (copy_drops == 0) fail("the copy never met the drop rule of the generation buffer");
  note($sformatf("%0d jobs dropped in the copy, %0d of their lines made up, %0d and %0d lost",
                 copy_drops, made_up, lost[0], lost[1]));

  // Check that each PC's lines issue in order
  seen = '{0, 0};
  for (int i = start_pf; i < pf_log.size(); i++) begin
    int p;
    p = pf_log[i].req.line[49:32] == 18'h1 ? 0 : 1;
    if (seen[p] >= expected[p].size() || pf_log[i].req.line != expected[p][seen[p]]) begin
      fail($sformatf("PC %0d prefetch %0d in cycle %0d is line %h, expected %h", p, seen[p],
                     pf_log[i].cycle, pf_log[i].req.line,
                     seen[p] < expected[p].size() ? expected[p][seen[p]] : '0));
    end
    seen[p]++;
  end
  for (int p = 0; p < 2; p++) begin
    if (seen[p] != expected[p].size()) begin
      fail($sformatf("PC %0d issued %0d lines, expected %0d", p, seen[p], expected[p].size()));
    end
  end

  // Check the drop and duplicate counters
  read_event_counter(YD_CNT_TRAIN_DROP + YD_ENG_STRIDE, counted);
  if (counted != longint'(train_drop_log.size())) begin
    fail($sformatf("TRAIN_DROP1 reads %0d, the engine signalled %0d drops", counted,
                   train_drop_log.size()));
  end
  read_event_counter(YD_CNT_FILTER_DUP, counted);
  if (counted != 0) fail($sformatf("FILTER_DUP reads %0d, a line was sent again", counted));
  note($sformatf("both PCs kept stride 1 and confidence 3, %0d and %0d lines issued in order",
                 expected[0].size(), expected[1].size()));
endtask

// The first prefetch of an aggressive PC after the stride engine has idled for long
task automatic test_latency_idle();
  yd_pc_t pc;
  yd_line_t line;
  int unsigned idles[$];
  begin_test(60_000);
  pc = pc_for_hash(10'h1c4, 2);
  line = 50'h33_0000;
  reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b0, 4'b0010});
  set_epoch_len(16);
  train_to_ia(pc, line, 1, 1);
  set_epoch_len(255);
  line = line_add(line, 1);
  send(pc, line, 9);
  wait_sent(20);

  // IA1 at the conservative degree 3 trains at degree 5, so a steady step adds line + 5
  idles = '{200, 500, 1000, 2000};
  foreach (idles[i]) begin
    int latency;
    wait_issue_idle();
    wait_cycles(idles[i]);
    if (u_dut.u_stride_engine.busy_o !== 1'b0) fail("stride engine busy after the idle period");
    line = line_add(line, 1);
    send(pc, line);
    wait_sent(20);
    latency = first_prefetch_latency(line);
    check_latency($sformatf("trigger after %0d idle cycles", idles[i]), latency);
    if (pf_first_log.size() == 0 || pf_first_log[$].req.line != line_add(line, BusIdleDegree)) begin
      fail($sformatf("after %0d idle cycles the prefetch is line %h, expected %h", idles[i],
                     pf_first_log.size() == 0 ? '0 : pf_first_log[$].req.line,
                     line_add(line, BusIdleDegree)));
    end
  end
endtask

`YD_TOP_TEST("top_apb_back_to_back", test_apb_back_to_back)
`YD_TOP_TEST("top_apb_write_read", test_apb_write_read)
`YD_TOP_TEST("top_apb_counter_live", test_apb_counter_live)
`YD_TOP_TEST("top_md_rsp_every_cycle", test_md_rsp_every_cycle)
`YD_TOP_TEST("top_md_reset_midtraffic", test_md_reset_midtraffic)
`YD_TOP_TEST("top_stride_two_pc", test_stride_two_pc)
`YD_TOP_TEST("top_latency_idle", test_latency_idle)

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */
