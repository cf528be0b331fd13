// Top-level prefetch queue tests

/* verilator lint_off UNUSEDSIGNAL */

// Port trace for the toggle test
typedef struct {
  longint cycle;
  bit     valid;
  bit     ready;
} queue_port_sample_t;

queue_port_sample_t valid_trace[$];

always @(posedge clk) begin
  if (!in_reset && test_name == "top_queue_ready_toggle") begin
    valid_trace.push_back('{cycle: cycle, valid: pf_valid === 1'b1, ready: pf_ready === 1'b1});
  end
end

// Fill the queue with level-0 stride prefetches of a fresh PC while the issue
// port is closed. Each jump and match pair starts a burst of the conservative
// degree. Returns the number of lines waiting at the end.
task automatic queue_fill_low(yd_pc_t pc, yd_line_t base, int unsigned pairs);
  int unsigned count_start;
  yd_line_t    jump;
  count_start = cand_log.size();
  use_tokens(0);
  for (int i = 0; i < 4; i++) send(pc, line_add(base, i), 9);
  for (int k = 1; k <= int'(pairs); k++) begin
    jump = line_add(base, 1024 * k + 7 * k);
    send(pc, jump, 9);
    send(pc, line_add(jump, 1), 9);
  end
  wait_sent(30);
  if (pf_valid !== 1'b1) fail("no prefetch waits on the closed issue port");
  note($sformatf(
       "%0d level-0 candidates wait behind the closed issue port", cand_log.size() - count_start));
endtask

// Train two PCs to stride IA1 and take one step each, so that later
// triggers are in steady state
task automatic queue_train_pair(yd_pc_t pc_a, yd_pc_t pc_b, inout yd_line_t line_a,
                                inout yd_line_t line_b);
  set_epoch_len(16);
  train_to_ia(pc_a, line_a, 1, 1);
  train_to_ia(pc_b, line_b, 1, 1);
  set_epoch_len(255);
  line_a = line_add(line_a, 1);
  line_b = line_add(line_b, 1);
  send(pc_a, line_a, 9);
  send(pc_b, line_b, 9);
  wait_issue_idle();
endtask

// Issue cycles of every candidate of one trigger, in generation order
function automatic void queue_burst_cycles(yd_line_t record_line, ref longint cycles[$]);
  longint   record_cycle;
  yd_line_t line;
  record_cycle = -1;
  cycles.delete();
  foreach (obs_log[i]) if (obs_log[i].obs.line == record_line) record_cycle = obs_log[i].cycle;
  if (record_cycle < 0) return;
  foreach (cand_log[i]) begin
    if (cand_log[i].cycle > record_cycle && cand_log[i].cand.trigger == record_line) begin
      line = line_add(cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset));
      foreach (pf_first_log[j]) begin
        if (pf_first_log[j].cycle > record_cycle && pf_first_log[j].req.line == line) begin
          cycles.push_back(pf_first_log[j].cycle - record_cycle);
          break;
        end
      end
    end
  end
endfunction

// Stride latency with lower-level entries waiting in the queue and the issue
// port ready: a higher-level survivor must not pay the payload read
task automatic test_queue_latency_waiting();
  yd_pc_t   pc_a;
  yd_pc_t   pc_b;
  yd_pc_t   pc_low;
  yd_line_t line_a;
  yd_line_t line_b;
  yd_line_t jump;
  longint   burst[$];
  begin_test(80_000);
  pc_a   = pc_for_hash(10'h123, 0);
  pc_b   = pc_for_hash(10'h2c5, 0);
  line_a = 50'h10_0000;
  line_b = 50'h20_0000;
  queue_train_pair(pc_a, pc_b, line_a, line_b);

  // Isolated steady trigger over a backlog
  pc_low = pc_for_hash(10'h0e7, 1);
  queue_fill_low(pc_low, 50'h31_0000, 6);
  set_ready(100);
  line_a = line_add(line_a, 1);
  send(pc_a, line_a);
  wait_sent(12);
  if (pf_valid !== 1'b1) fail("the backlog drained before the trigger's prefetch could overtake it");
  check_latency("steady trigger over waiting level-0 entries", first_prefetch_latency(line_a));
  wait_issue_idle();

  // Burst trigger over a backlog: the first at n+6, the rest one a cycle
  pc_low = pc_for_hash(10'h0e9, 1);
  queue_fill_low(pc_low, 50'h32_0000, 6);
  set_ready(100);
  jump = line_add(line_a, 4096);
  jump[5:0] = 6'd0;
  send(pc_a, jump);
  wait_sent(20);
  check_latency("burst trigger over waiting level-0 entries", first_prefetch_latency(jump));
  queue_burst_cycles(jump, burst);
  note($sformatf("burst of %0d prefetches issued at n+%p", burst.size(), burst));
  if (burst.size() < 2) fail("the burst trigger gave fewer than two prefetches");
  foreach (burst[i]) begin
    if (burst[i] != longint'(6 + i)) begin
      fail($sformatf("burst prefetch %0d issued at n+%0d, expected n+%0d", i, burst[i], 6 + i));
    end
  end
  line_a = jump;
  wait_issue_idle();

  // Two aggressive PCs back to back over a backlog
  pc_low = pc_for_hash(10'h0eb, 1);
  queue_fill_low(pc_low, 50'h33_0000, 6);
  set_ready(100);
  line_a = line_add(line_a, 1);
  line_b = line_add(line_b, 1);
  send(pc_a, line_a);
  send(pc_b, line_b);
  wait_sent(20);
  check_latency("back to back over waiting entries, first PC", first_prefetch_latency(line_a));
  check_latency("back to back over waiting entries, second PC", first_prefetch_latency(line_b));
  wait_issue_idle();
endtask

// With a backlog and no new work, the issue port must take one prefetch in
// every cycle with ready high until the last one leaves
task automatic test_queue_ready_toggle();
  yd_pc_t   pc_a;
  yd_pc_t   pc_b;
  yd_pc_t   pc_low;
  yd_line_t line_a;
  yd_line_t line_b;
  longint   start_cycle;
  longint   last_issue;
  longint   gaps;
  longint   ready_cycles;
  int       issued_before;
  begin_test(120_000);
  pc_a   = pc_for_hash(10'h123, 0);
  pc_b   = pc_for_hash(10'h2c5, 0);
  line_a = 50'h10_0000;
  line_b = 50'h20_0000;
  queue_train_pair(pc_a, pc_b, line_a, line_b);

  for (int round = 0; round < 6; round++) begin
    // Build a backlog of mixed levels with the port closed
    pc_low = pc_for_hash(10'(10'h0e7 + 2 * round), 1);
    queue_fill_low(pc_low, line_add(50'h40_0000, 8192 * round), 5);
    for (int i = 0; i < 3; i++) begin
      line_a = line_add(line_a, 1);
      send(pc_a, line_a, 3);
    end
    wait_sent(30);

    // Toggle ready at random and watch every cycle until the queue is empty
    issued_before = pf_log.size();
    set_ready(round % 2 == 0 ? 50 : 25);
    start_cycle = cycle;
    wait_issue_idle();
    last_issue = -1;
    for (int i = issued_before; i < pf_log.size(); i++) last_issue = pf_log[i].cycle;
    if (last_issue < 0) fail("no prefetch left the queue");
    gaps = 0;
    ready_cycles = 0;
    for (int i = 0; i < valid_trace.size(); i++) begin
      if (valid_trace[i].cycle >= start_cycle && valid_trace[i].cycle < last_issue) begin
        if (!valid_trace[i].valid) gaps++;
        if (valid_trace[i].ready) ready_cycles++;
      end
    end
    note($sformatf(
         "round %0d: %0d prefetches in %0d cycles with %0d ready cycles, %0d empty cycles",
         round,
         pf_log.size() - issued_before,
         last_issue - start_cycle + 1,
         ready_cycles + 1,
         gaps
         ));
    if (gaps != 0) fail($sformatf("round %0d: the port went idle %0d times with entries waiting",
                                  round, gaps));
    if (ready_cycles + 1 != pf_log.size() - issued_before) begin
      fail($sformatf("round %0d: %0d ready cycles issued %0d prefetches", round, ready_cycles + 1,
                     pf_log.size() - issued_before));
    end
    valid_trace.delete();
  end
  set_ready(100);
endtask

/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_queue_latency_waiting", test_queue_latency_waiting)
`YD_TOP_TEST("top_queue_ready_toggle", test_queue_ready_toggle)
