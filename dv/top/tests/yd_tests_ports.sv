// Port, register, reset and timing tests of the top

// Test arithmetic widens narrower fields, and some locals are read in part
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// Register values and write rules of the register map
function automatic logic [31:0] reg_reset_value(yd_reg_addr_t addr);
  case ({
    addr[11:2], 2'b00
  })
    12'h000: return 32'h5944_0100;
    12'h004: return 32'h0000_002F;
    12'h008: return 32'h000D_00C0;
    12'h00C: return 32'h0000_0003;
    12'h010: return 32'h0000_0064;
    12'h014: return 32'h0000_0096;
    12'h018: return 32'h0002_3699;
    12'h01C: return 32'h0000_4040;
    12'h040, 12'h044, 12'h048, 12'h04C: return 32'h0900_0000;
    12'h030: return 32'h0007_FFFF;
    default: return 32'h0000_0000;
  endcase
endfunction

// Named registers of the map, and the read-write ones among them
localparam int unsigned SpecRegs = 18;
localparam yd_reg_addr_t SpecRegAddr[SpecRegs] = '{
    12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
    12'h040, 12'h044, 12'h048, 12'h04C, 12'h028, 12'h02C, 12'h030, 12'h034
};
localparam int unsigned FirstWritable = 1;
localparam int unsigned LastWritable = 7;

function automatic bit reg_mapped(yd_reg_addr_t addr);
  yd_reg_addr_t word;
  word = {addr[11:2], 2'b00};
  foreach (SpecRegAddr[r]) if (SpecRegAddr[r] == word) return 1'b1;
  return word >= 12'h100 && word <= 12'h1FC;
endfunction

function automatic logic [8:0] at_most_256(logic [8:0] value);
  return value > 9'd256 ? 9'd256 : value;
endfunction

function automatic logic [3:0] clamp_1_9(logic [3:0] value);
  if (value == 0) return 4'd1;
  if (value > 9) return 4'd9;
  return value;
endfunction

function automatic logic [31:0] reg_after_write(yd_reg_addr_t addr, logic [31:0] old,
                                                logic [31:0] wdata, logic [3:0] strb);
  logic [31:0] merged;
  logic [31:0] result;
  merged = old;
  for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = wdata[8*b+:8];
  result = old;
  case ({
    addr[11:2], 2'b00
  })
    12'h004: result = merged & 32'h0000_007F;
    12'h008: result = {7'd0, at_most_256(merged[24:16]), 7'd0, at_most_256(merged[8:0])};
    12'h00C: result = {28'd0, clamp_1_9(merged[3:0])};
    12'h010: result = {24'd0, merged[7:0] < 8'd16 ? 8'd16 : merged[7:0]};
    12'h014: result = {24'd0, merged[7:0] == 8'd0 ? 8'd1 : merged[7:0]};
    12'h018: begin
      result = {14'd0, merged[17:16], 16'd0};
      for (int l = 0; l < 4; l++) result[4*l+:4] = clamp_1_9(merged[4*l+:4]);
    end
    12'h01C: result = merged & 32'h0000_FFFF;
    12'h020: result = old & ~{31'd0, strb[0] & wdata[0]};
    12'h028: begin
      for (int b = 0; b < 19; b++) if (strb[b/8] && wdata[b]) result[b] = 1'b0;
    end
    12'h030: result = merged & 32'h0007_FFFF;
    default: result = old;
  endcase
  return result;
endfunction

// Smoke: the ID register, a short trace and the prefetches it leads to
task automatic test_smoke();
  logic [31:0] data;
  int records;
  int expected;
  begin_test(20_000);
  reg_read(YD_REG_ID, data);
  if (data != 32'h5944_0100) fail($sformatf("ID reads %h", data));
  records = u_obs.load_trace("dv/tests/cases/top_smoke.trc");
  if (records <= 0) fail("cannot read dv/tests/cases/top_smoke.trc");
  note($sformatf("trace of %0d records queued", records));
  wait_sent(60);

  // One record of the trace repeats a recent line
  if (obs_log.size() != records) begin
    fail($sformatf("%0d records taken, trace has %0d", obs_log.size(), records));
  end
  if (routed_log.size() != records - 1) begin
    fail($sformatf("%0d demands, expected %0d (one repeated line)", routed_log.size(), records - 1
         ));
  end
  expected = check_stride_replay("smoke");
  check_issued_from_candidates("smoke");

  // Every distinct candidate line of this short trace is issued exactly once, whichever
  // engine pushed it first
  begin
    bit lines[yd_line_t];
    bit issued[yd_line_t];
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      foreach (engine_cand_log[e][i]) begin
        yd_cand_t cand;
        cand = engine_cand_log[e][i].cand;
        lines[line_add(cand.trigger, longint'(cand.offset))] = 1'b1;
      end
    end
    foreach (pf_log[i]) begin
      if (issued.exists(pf_log[i].req.line)) begin
        fail($sformatf("line %h issued twice", pf_log[i].req.line));
      end
      issued[pf_log[i].req.line] = 1'b1;
    end
    if (expected < 20 || pf_log.size() != lines.num()) begin
      fail($sformatf("%0d prefetches issued for %0d distinct candidate lines (%0d from stride)",
                     pf_log.size(), lines.num(), expected));
    end
  end
  note($sformatf(
       "%0d demands, %0d candidates, %0d prefetches",
       routed_log.size(),
       cand_log.size(),
       pf_log.size()
       ));
endtask

// Draw a register write for the random test
task automatic random_reg_write();
  logic [31:0] data;
  case ($urandom % 7)
    0: begin
      data = $urandom & 32'h7F;
      if ($urandom % 10 != 0) data[1] = 1'b1;
      if ($urandom % 8 != 0) data[4] = 1'b0;
      reg_write(YD_REG_CTRL, data);
    end
    1: reg_write(YD_REG_DEGREE, $urandom % 16);
    2: reg_write(YD_REG_EPOCH, $urandom % 256);
    3: reg_write(YD_REG_DEAD, $urandom % 256);
    4: reg_write(YD_REG_CONGESTION, $urandom, 4'($urandom));
    5: reg_write(YD_REG_THRESH, {7'd0, 9'($urandom % 300), 7'd0, 9'($urandom % 300)});
    default: reg_write(YD_REG_THROTTLE, $urandom);
  endcase
endtask

// Random traffic with backpressure, congestion and register changes under the scoreboard
task automatic test_random();
  yd_gen_cfg_t gen;
  bit done;
  int candidates;
  begin_test(600_000);
  gen = gen_cfg_default();
  gen.streams = 16;
  gen.idle_pct = 25;
  gen.repeat_pct = 6;
  gen.jump_pct = 2;
  gen.huge_pct = 10;
  gen.asid_permille = 2;
  gen.asids = 3;
  u_congestion.start_random(50, 2000);
  u_obs.start_random(gen, 60_000, asid_now);
  done = 1'b0;
  fork
    begin
      wait_sent(0);
      done = 1'b1;
    end
    begin
      while (!done) begin
        wait_cycles(300 + $urandom % 3000);
        if (!done) random_reg_write();
      end
    end
    begin
      while (!done) begin
        set_ready(($urandom % 4 == 0) ? 100 : $urandom % 100);
        wait_cycles(50 + $urandom % 1500);
      end
    end
  join
  set_ready(100);
  u_congestion.set_level(0);
  wait_cycles(400);

  candidates = check_stride_replay("random");
  check_issued_from_candidates("random");
  note($sformatf(
       {
         "%0d records, %0d demands, %0d candidates, %0d prefetches, %0d state ",
         "changes, %0d snapshots, %0d congestion changes, scoreboard %0d checks"
       },
       obs_log.size(),
       routed_log.size(),
       candidates,
       pf_log.size(),
       update_log.size(),
       snap_log.size(),
       u_congestion.changes,
       u_scoreboard.checks
       ));
  note($sformatf(
       {
         "L2 model: %0d hits, %0d misses, %0d first uses, %0d fills, %0d unused and ",
         "%0d late events sent"
       },
       u_l2.demand_hits,
       u_l2.demand_misses,
       u_l2.first_uses,
       u_l2.fills,
       u_l2.unused_events,
       u_l2.late_events
       ));
  if (pf_log.size() < 1000 || snap_log.size() < 20) begin
    fail("random traffic produced too little work to check");
  end
endtask

// Stimulus replayed after every reset of the reset test
function automatic void send_reference_traffic();
  for (int i = 0; i < 40; i++) begin
    send(pc_for_hash(10'h055, 0), line_add(50'h4_0000, i), 2);
    send(pc_for_hash(10'h0a3, 1), line_add(50'h8_0040, -2 * i), 1);
    if (i % 3 == 0) send(pc_for_hash(10'h1c7, 2), line_add(50'hc_0000, 5 * i), 0);
  end
endfunction

// Prefetches of the reference traffic, with cycles counted from R
task automatic run_reference(output yd_pf_log_t result[$]);
  result.delete();
  set_ready(100);
  u_congestion.set_level(0);
  u_l2.clear();
  send_reference_traffic();
  wait_sent(80);
  foreach (pf_first_log[i]) begin
    result.push_back('{cycle: pf_first_log[i].cycle - reset_end_cycle(), req: pf_first_log[i].req
                     });
  end
endtask

function automatic void compare_reference(yd_pf_log_t reference[$], yd_pf_log_t again[$],
                                          string what);
  if (again.size() != reference.size()) begin
    fail($sformatf(
         "%s: %0d prefetches after reset, %0d from power-on reset",
         what,
         again.size(),
         reference.size()
         ));
  end
  foreach (reference[i]) begin
    if (again[i] != reference[i]) begin
      fail($sformatf(
           {
             "%s: prefetch %0d is line %h in cycle R+%0d after reset, ",
             "line %h in cycle R+%0d from power-on reset"
           },
           what,
           i,
           again[i].req.line,
           again[i].cycle,
           reference[i].req.line,
           reference[i].cycle
           ));
    end
  end
endfunction

// Registers that traffic rounds change, back at their reset values except one written
// by an access held through reset
task automatic check_reset_registers(string what, logic [31:0] epoch = 32'h64);
  logic [31:0] data;
  logic [31:0] expected;
  for (int unsigned addr = 0; addr <= 12'h020; addr += 4) begin
    reg_read(yd_reg_addr_t'(addr), data);
    expected = addr == YD_REG_EPOCH ? epoch : reg_reset_value(yd_reg_addr_t'(addr));
    if (data != expected) begin
      fail($sformatf("%s: register %h reads %h after reset, expected %h", what, addr, data,
                     expected));
    end
  end
endtask

// Watch that every metadata response answers a request made after the reset
task automatic expect_no_md_response(int unsigned cycles);
  bit outstanding[int unsigned];
  int unsigned answered;
  answered = 0;
  repeat (cycles) begin
    @(negedge clk);
    if (md_rsp_valid && md_rsp_ready) begin
      if (!outstanding.exists(md_rsp.tag)) begin
        fail($sformatf("a metadata response with tag %0d from before the reset arrived after it",
                       md_rsp.tag));
      end
      outstanding.delete(md_rsp.tag);
      answered++;
    end
    if (md_req_valid && md_req_ready) outstanding[md_req.tag] = 1'b1;
  end
  note($sformatf("%0d metadata responses after the reset, each to a request made after it",
                 answered));
endtask

bit held_done;

// Reset in mid-traffic: with a prefetch presented and not accepted, with metadata
// responses pending, and with an APB write in its access phase, dropped or held
task automatic test_reset_midtraffic();
  yd_pf_log_t reference[$];
  yd_pf_log_t again[$];
  yd_gen_cfg_t gen;
  logic [31:0] data;
  begin_test(300_000);
  run_reference(reference);
  if (reference.size() < 30) fail($sformatf("reference run gave %0d prefetches", reference.size()));
  note($sformatf("reference run: %0d prefetches", reference.size()));

  for (int round = 0; round < 4; round++) begin
    gen = gen_cfg_default();
    gen.streams = 10;
    gen.idle_pct = 10;
    u_obs.start_random(gen, 100_000, asid_now);
    u_congestion.start_random(20, 200);
    set_ready(round >= 2 ? 100 : 25);
    reg_write(YD_REG_EPOCH, 20);
    reg_write(YD_REG_DEGREE, 7);
    reg_write(YD_REG_CONGESTION, 32'h0001_2345);
    for (int i = 0; i < 3; i++) begin
      if (u_md.inject_unexpected(i == 0 ? 10 : 4000 + 100 * i) < 0) fail("no free tag to inject");
    end
    wait_cycles(1500 + $urandom % 500);
    reg_read(YD_REG_STATUS, data);
    if (data[0] != 1'b1) fail("STATUS.MD_TAG_ERROR not set by an unexpected response");
    if (u_md.pending_count() == 0) fail("no metadata response pending before the reset");

    if (round >= 2) begin
      // Reset in the access phase of a write to EPOCH, before its completing edge. Round 2
      // drops the transfer, round 3 holds it through reset, so its access phase counts from R.
      u_apb.hold_in_reset = round == 3;
      held_done = 1'b0;
      fork
        begin
          logic [31:0] unused;
          logic err;
          bit completed;
          apb_transfer(1'b1, YD_REG_EPOCH, 32'h0000_0055, 4'hf, unused, err, completed);
          if (round == 2 && completed)
            fail("APB write completed although reset hit its access phase");
          if (round == 3 && !(completed && !err && apb_done_cycle == reset_end_cycle())) begin
            fail("APB write held through reset did not take R as its first access cycle");
          end
          held_done = 1'b1;
        end
      join_none
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      if (!(psel && penable)) fail("APB write not in its access phase");
      rst_n = 1'b0;
    end else begin
      // Reset in the middle of a cycle with a prefetch valid and ready low
      do @(negedge clk); while (!(pf_valid && !pf_ready));
      note($sformatf("reset with line %h presented and not accepted", pf.line));
      rst_n = 1'b0;
    end
    #1;
    if (pf_valid !== 1'b0 || pready !== 1'b0) fail("outputs not in reset at once");

    // Records keep coming for a few cycles of reset
    wait_cycles(3);
    u_obs.clear();
    u_congestion.set_level(0);
    if (u_md.pending_count() != 0) fail("metadata responder kept responses across reset");
    wait_cycles(2);
    clear_logs();
    clear_entry_states();
    llc_changes.delete();
    reset_release();
    @(negedge clk);

    // The same traffic as after power-on reset gives the same prefetches, and no stale
    // metadata response arrives
    fork
      expect_no_md_response(4500);
      run_reference(again);
    join
    compare_reference(reference, again, $sformatf("round %0d", round));
    if (round >= 2 && !held_done) fail("APB transfer still open after the reset round");
    u_apb.hold_in_reset = 1'b0;
    check_reset_registers($sformatf("round %0d", round), round == 3 ? 32'h55 : 32'h64);
    note($sformatf("round %0d: behaviour after reset matches power-on reset", round));
  end
endtask

// One reset with work on every port in cycle R
task automatic first_cycle_round(int unsigned round);
  yd_pc_t pc_p;
  yd_pc_t pc_q;
  yd_pc_t pc_x;
  yd_line_t base;
  longint r;
  longint apb_cycle;
  logic [31:0] rdata;
  logic err;
  bit completed;
  logic [31:0] data;
  longint injected_before;
  injected_before = u_md.injected_responses;
  pc_p = pc_for_hash(10'h0b1, round);
  pc_q = pc_for_hash(10'h0c2, round);
  pc_x = pc_for_hash(10'h0d3, round);
  base = line_add(50'h2_0000, 256 * round);
  u_obs.clear();
  set_ready(100);
  reset_assert(4);
  clear_logs();
  clear_entry_states();
  llc_changes.delete();

  // Release at a falling edge; a record valid at E1 must be ignored
  rst_n = 1'b1;
  reset_release_cycle = cycle;
  r = cycle + 2;
  u_obs.push(make_obs(pc_x, line_add(base, 64), 16'h00ee), 0);
  fork
    begin
      case (round)
        0: apb_transfer(1'b0, YD_REG_STATUS, '0, 4'h0, rdata, err, completed);
        1: apb_transfer(1'b1, YD_REG_STATUS, 32'h1, 4'hf, rdata, err, completed);
        2: apb_transfer(1'b1, YD_REG_EPOCH, 32'h20, 4'hf, rdata, err, completed);
        default: begin
          repeat (2) @(posedge clk);
          apb_transfer(1'b1, YD_REG_DEAD, 32'h33, 4'hf, rdata, err, completed, 1'b0);
        end
      endcase
      apb_cycle = apb_done_cycle;
    end
    begin
      @(negedge clk);
      u_obs.push(make_obs(pc_p, base, 16'h0001), 0);
      u_obs.push(make_obs(pc_p, line_add(base, 1), 16'h0001), 0);
      u_obs.push(make_obs(pc_p, line_add(base, 2), 16'h0001), 0);
      u_obs.push(make_obs(pc_q, line_add(base, 4096), 16'h0002), 0);
      u_l2.inject_unused(YD_ENG_STRIDE, line_add(base, 7));
      u_l2.inject_late(YD_ENG_STRIDE, line_add(base, 8));
      if (u_md.inject_unexpected(0) < 0) fail("no free tag to inject");
      u_congestion.set_level(3);
      @(negedge clk);
      if (cycle != r) fail("cycle R miscounted");
      u_congestion.set_level(0);
    end
  join

  // Wait past the temporal clear after reset, which the ASID flush of the
  // second PC waits for
  wait_cycles(100);

  // APB: access phase from R (R+1 in round 3) with one wait state
  if (!completed || err) fail($sformatf("round %0d: APB transfer did not complete cleanly", round));
  if (apb_cycle != (round == 3 ? r + 1 : r) || u_apb.wait_cycles != 1) begin
    fail($sformatf(
         "round %0d: APB access phase began in cycle R+%0d and had %0d wait states",
         round,
         apb_cycle - r,
         u_apb.wait_cycles
         ));
  end
  if (round == 0 && rdata != 32'h0) fail("STATUS read from R returned the bit set by the response of R");
  reg_read(YD_REG_STATUS, data);
  if (data != 32'h1)
    fail($sformatf("round %0d: STATUS reads %h after a response in R", round, data));
  if (round == 2) begin
    reg_read(YD_REG_EPOCH, data);
    if (data != 32'h20) fail($sformatf("EPOCH write in R reads back %h", data));
  end
  if (round == 3) begin
    reg_read(YD_REG_DEAD, data);
    if (data != 32'h33) fail($sformatf("DEAD write in R+1 reads back %h", data));
  end
  if (u_md.injected_responses != injected_before + 1)
    fail("metadata response of cycle R not taken");
  if (md_rsp_taken.size() == 0 || md_rsp_taken[0] != r) begin
    fail($sformatf(
         "metadata response valid in R taken in cycle R+%0d",
         md_rsp_taken.size() == 0 ? -1 : md_rsp_taken[0] - r
         ));
  end

  // Records: taken from R, the one at E1 ignored, the new ASID dropped with a flush request
  if (routed_log.size() != 3) begin
    fail($sformatf("round %0d: %0d demands, expected 3", round, routed_log.size()));
  end
  if (flush_req_log.size() != 1 || flush_req_log[0] != r + 4) begin
    fail($sformatf("round %0d: %0d flush requests, expected one in R+4", round,
                   flush_req_log.size()));
  end
  for (int i = 0; i < 3; i++) begin
    if (routed_log[i].cycle != r + 2 + i || routed_log[i].routed.demand.line != line_add(
            base, i
        ) || routed_log[i].routed.demand.pc != pc_p) begin
      fail($sformatf(
           "round %0d: demand %0d is line %h in cycle R+%0d",
           round,
           i,
           routed_log[i].routed.demand.line,
           routed_log[i].cycle - r
           ));
    end
  end

  // First prefetch in R+8
  if (pf_first_log.size() == 0) fail($sformatf("round %0d: no prefetch", round));
  if (pf_first_log[0].cycle != r + 8 || pf_first_log[0].req.line != line_add(base, 3)) begin
    fail($sformatf(
         "round %0d: first prefetch is line %h in cycle R+%0d, expected line %h in R+8",
         round,
         pf_first_log[0].req.line,
         pf_first_log[0].cycle - r,
         line_add(
             base, 3
         )
         ));
  end

  // After the flush the new ASID is current, so its next record is a demand
  while (u_dut.u_intake.flush_active_i === 1'b1) @(negedge clk);
  u_obs.push(make_obs(pc_q, line_add(base, 8192), 16'h0002), 0);
  wait_cycles(10);
  if (routed_log.size() != 4 || routed_log[3].routed.demand.line != line_add(base, 8192)) begin
    fail($sformatf("round %0d: record with the new ASID after the flush is not a demand", round));
  end
  note($sformatf("round %0d: every port used in cycle R behaved as specified", round));
endtask

task automatic test_first_cycle();
  begin_test(20_000);
  for (int round = 0; round < 4; round++) first_cycle_round(round);
endtask

// Registers: reset values, writes with strobes and clamps, errors, first cycle, reset
task automatic test_regs();
  logic [31:0] image[SpecRegs];
  logic [31:0] data;
  logic err;
  bit completed;
  yd_reg_addr_t addr;
  begin_test(100_000);

  // Reset values, also at the byte addresses inside each word
  for (int r = 0; r < SpecRegs; r++) begin
    for (int b = 0; b < 4; b++) begin
      apb_read(SpecRegAddr[r] | 12'(b), data, err);
      if (err || data != reg_reset_value(SpecRegAddr[r])) begin
        fail($sformatf("register %h reads %h (error %b), reset value %h", SpecRegAddr[r] | 12'(b),
                       data, err, reg_reset_value(SpecRegAddr[r])));
      end
    end
    image[r] = reg_reset_value(SpecRegAddr[r]);
  end

  // Every event counter is zero with no traffic since reset
  for (int unsigned addr = 12'h100; addr <= 12'h1FC; addr += 4) begin
    apb_read(yd_reg_addr_t'(addr), data, err);
    if (err || data != 0) fail($sformatf("counter word %h reads %h (error %b)", addr, data, err));
  end
  note("reset values read back");

  // Random writes with strobes, each read back
  for (int i = 0; i < 400; i++) begin
    int r;
    logic [31:0] wdata;
    logic [3:0] strb;
    r = FirstWritable + $urandom % (LastWritable - FirstWritable + 1);
    case ($urandom % 4)
      0: wdata = $urandom;
      1: wdata = $urandom & 32'h0101_0F0F;
      2: wdata = 32'h0;
      default: wdata = 32'hFFFF_FFFF;
    endcase
    strb = ($urandom % 3 == 0) ? 4'hf : 4'($urandom);
    addr = SpecRegAddr[r] | 12'($urandom % 4);
    apb_write(addr, wdata, err, strb);
    if (err) fail($sformatf("write of %h to %h returned PSLVERR", wdata, addr));
    image[r] = reg_after_write(SpecRegAddr[r], image[r], wdata, strb);
    apb_read(SpecRegAddr[r], data, err);
    if (err || data != image[r]) begin
      fail($sformatf(
           "register %h reads %h after writing %h with strobes %b, expected %h",
           SpecRegAddr[r],
           data,
           wdata,
           strb,
           image[r]
           ));
    end
  end

  // Every strobe pattern on every writable register
  for (int r = FirstWritable; r <= LastWritable; r++) begin
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] wdata;
      wdata = $urandom;
      apb_write(SpecRegAddr[r], wdata, err, 4'(strb));
      if (err) fail($sformatf("write to %h with strobes %b returned PSLVERR", SpecRegAddr[r], strb));
      image[r] = reg_after_write(SpecRegAddr[r], image[r], wdata, 4'(strb));
      apb_read(SpecRegAddr[r], data, err);
      if (err || data != image[r]) begin
        fail($sformatf(
             "register %h reads %h after strobes %b, expected %h",
             SpecRegAddr[r],
             data,
             strb,
             image[r]
             ));
      end
    end
  end

  // Clamps at their edges
  begin
    logic [31:0] cases[$][3];
    cases = '{
        '{YD_REG_THRESH, 32'h01FF_01FF, 32'h0100_0100},
        '{YD_REG_THRESH, 32'h0101_0100, 32'h0100_0100},
        '{YD_REG_THRESH, 32'h00FF_0000, 32'h00FF_0000},
        '{YD_REG_DEGREE, 32'h0, 32'h1},
        '{YD_REG_DEGREE, 32'hA, 32'h9},
        '{YD_REG_DEGREE, 32'h9, 32'h9},
        '{YD_REG_EPOCH, 32'hF, 32'h10},
        '{YD_REG_EPOCH, 32'h0, 32'h10},
        '{YD_REG_EPOCH, 32'hFFFF_FF10, 32'h10},
        '{YD_REG_DEAD, 32'h0, 32'h1},
        '{YD_REG_DEAD, 32'hFF, 32'hFF},
        '{YD_REG_CONGESTION, 32'h0000_0000, 32'h0000_1111},
        '{YD_REG_CONGESTION, 32'hFFFF_FFFF, 32'h0003_9999},
        '{YD_REG_CONGESTION, 32'h0002_A0B9, 32'h0002_9199},
        '{YD_REG_CTRL, 32'hFFFF_FFFF, 32'h0000_007F},
        '{YD_REG_THROTTLE, 32'hFFFF_FFFF, 32'h0000_FFFF}
    };
    foreach (cases[i]) begin
      reg_write(12'(cases[i][0]), cases[i][1]);
      reg_read(12'(cases[i][0]), data);
      if (data != cases[i][2]) begin
        fail($sformatf(
             "write of %h to %h reads %h, expected %h", cases[i][1], cases[i][0], data, cases[i][2]
             ));
      end
    end
  end

  // Clamp after the strobe merge: PB at 256, then its low byte written alone
  reg_write(YD_REG_THRESH, 32'h0000_0100);
  reg_write(YD_REG_THRESH, 32'h0000_00FF, 4'b0001);
  reg_read(YD_REG_THRESH, data);
  if (data != 32'h0000_0100) fail($sformatf("THRESH merge then clamp reads %h", data));
  for (int r = 0; r < SpecRegs; r++) begin
    apb_read(SpecRegAddr[r], image[r], err);
  end

  // Errors: writes to read-only registers, and every unmapped word, whose reads return zero
  foreach (SpecRegAddr[r]) begin
    if (SpecRegAddr[r] == YD_REG_ID || SpecRegAddr[r] == YD_REG_PARITY_ERROR ||
        (SpecRegAddr[r] >= 12'h040 && SpecRegAddr[r] <= 12'h04C)) begin
      apb_write(SpecRegAddr[r], 32'h1234_5678, err);
      if (!err) fail($sformatf("write to read-only %h did not return PSLVERR", SpecRegAddr[r]));
    end
  end
  for (int i = 0; i < 8; i++) begin
    addr = 12'h100 + 12'($urandom % 256);
    apb_write(addr, $urandom, err, 4'hf);
    if (!err) fail($sformatf("write to counter word %h did not return PSLVERR", addr));
  end
  for (int i = 0; i < 200; i++) begin
    if (i < 2) addr = 12'h038 + 12'(4 * i);
    else if (i < 46) addr = 12'h050 + 12'(4 * (i - 2));
    else addr = 12'h200 + 12'($urandom % 12'hE00);
    if (i % 7 == 0) addr[1:0] = 2'($urandom);
    if (reg_mapped(addr)) fail($sformatf("test error: %h is mapped", addr));
    apb_read(addr, data, err);
    if (!err || data != 0)
      fail($sformatf("read of unmapped %h: data %h error %b", addr, data, err));
    apb_write(addr, $urandom, err, 4'($urandom));
    if (!err) fail($sformatf("write to unmapped %h did not return PSLVERR", addr));
  end
  for (int r = 0; r < SpecRegs; r++) begin
    apb_read(SpecRegAddr[r], data, err);
    if (data != image[r]) begin
      fail($sformatf("register %h changed to %h by an erroneous write", SpecRegAddr[r], data));
    end
  end

  // The write-only COUNTER_CTRL takes a write and reads zero, both without error
  apb_write(YD_REG_COUNTER_CTRL, 32'h1, err);
  if (err) fail("write to COUNTER_CTRL returned PSLVERR");
  apb_read(YD_REG_COUNTER_CTRL, data, err);
  if (err || data != 0) fail($sformatf("COUNTER_CTRL reads %h (error %b)", data, err));
  note("error responses checked");

  // Write then read in the next transfer
  reg_write(YD_REG_DEAD, 32'h5A);
  reg_read(YD_REG_DEAD, data);
  if (data != 32'h5A) fail("read after write returned the old value");

  // A transfer tried during reset never completes
  reset_assert(2);
  apb_transfer(1'b1, YD_REG_EPOCH, 32'h77, 4'hf, data, err, completed);
  if (completed) fail("APB transfer completed during reset");
  wait_cycles(2);

  // Write with its setup phase at E1 and its access phase in R
  rst_n = 1'b1;
  reset_release_cycle = cycle;
  apb_transfer(1'b1, YD_REG_EPOCH, 32'h0000_0042, 4'hf, data, err, completed);
  if (!completed || err || apb_done_cycle != reset_end_cycle() || u_apb.wait_cycles != 1) begin
    fail($sformatf(
         "write in cycle R: completed %b error %b in cycle R+%0d",
         completed,
         err,
         apb_done_cycle - reset_end_cycle()
         ));
  end
  reg_read(YD_REG_EPOCH, data);
  if (data != 32'h42) fail($sformatf("EPOCH written in R reads %h", data));

  // Reset in the setup phase and in the access phase: the write is lost
  for (int phase = 0; phase < 2; phase++) begin
    fork
      begin
        apb_transfer(1'b1, YD_REG_DEGREE, 32'h7, 4'hf, data, err, completed);
        if (completed) fail("write completed although reset hit it");
      end
      begin
        @(posedge clk);
        if (phase == 1) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join
    wait_cycles(3);
    reset_release();
    @(negedge clk);
    reg_read(YD_REG_DEGREE, data);
    if (data != 32'h3) fail($sformatf("DEGREE reads %h after reset in mid-access", data));
    reg_read(YD_REG_EPOCH, data);
    if (data != 32'h64) fail($sformatf("EPOCH reads %h after reset", data));
  end
  // An access phase held through reset takes R as its first access cycle, and a write takes
  // effect at the end of R
  for (int kind = 0; kind < 2; kind++) begin
    u_apb.hold_in_reset = 1'b1;
    reset_assert(2);
    fork
      apb_transfer(kind == 0, YD_REG_EPOCH, 32'h0000_0033, 4'hf, data, err, completed);
      begin
        wait_cycles(5);
        rst_n = 1'b1;
        reset_release_cycle = cycle;
      end
    join
    u_apb.hold_in_reset = 1'b0;
    if (!completed || err || apb_done_cycle != reset_end_cycle()) begin
      fail($sformatf(
           "access held through reset: completed %b error %b in cycle R+%0d",
           completed,
           err,
           apb_done_cycle - reset_end_cycle()
           ));
    end
    if (kind == 1 && data != 32'h64) fail($sformatf("read held through reset returned %h", data));
    @(negedge clk);
    reg_read(YD_REG_EPOCH, data);
    if (data != (kind == 0 ? 32'h33 : 32'h64))
      fail($sformatf("EPOCH reads %h after an access held through reset", data));
  end
  note("first-cycle access, access held through reset and reset in mid-access checked");
endtask

longint u_apb_access_cycle;

// Unexpected metadata tags: accepted, dropped, STATUS.MD_TAG_ERROR sticky and W1C
task automatic test_md_unexpected_tag();
  logic [31:0] data;
  yd_pf_log_t quiet[$];
  yd_pf_log_t noisy[$];
  longint taken;
  begin_test(100_000);
  reg_read(YD_REG_STATUS, data);
  if (data != 0) fail("STATUS set after reset");

  // One response, every tag value over the run
  for (int i = 0; i < 20; i++) begin
    taken = u_md.injected_responses;
    if (u_md.inject_unexpected(0) < 0) fail("no free tag to inject");
    wait_cycles(3);
    if (u_md.injected_responses != taken + 1) fail("response not accepted");
    reg_read(YD_REG_STATUS, data);
    if (data != 32'h1) fail($sformatf("STATUS reads %h after an unexpected tag", data));

    // Writing zero, or one without its byte strobe, leaves the bit set
    reg_write(YD_REG_STATUS, 32'h0);
    reg_write(YD_REG_STATUS, 32'h1, 4'b1110);
    reg_read(YD_REG_STATUS, data);
    if (data != 32'h1) fail("STATUS cleared by a write without a one in bit 0");
    case (i % 3)
      0: reg_write(YD_REG_STATUS, 32'h1, 4'b0001);
      1: reg_write(YD_REG_STATUS, 32'h1);
      default: reg_write(YD_REG_STATUS, 32'hFFFF_FFFF);
    endcase
    reg_read(YD_REG_STATUS, data);
    if (data != 32'h0) fail($sformatf("STATUS reads %h after writing one to it", data));
  end

  // Set and clear in one cycle: the bit ends set. A response taken in cycle t sets the bit as
  // an event of t+1, so it is taken one cycle before the access phase of the write.
  md_rsp_taken.delete();
  @(negedge clk);
  fork
    begin
      logic err;
      apb_write(YD_REG_STATUS, 32'h1, err);
      if (err) fail("W1C write of STATUS returned PSLVERR");
      u_apb_access_cycle = apb_done_cycle;
    end
    begin
      if (u_md.inject_unexpected(0) < 0) fail("no free tag to inject");
    end
  join
  @(negedge clk);
  if (md_rsp_taken.size() != 1 || md_rsp_taken[0] + 1 != u_apb_access_cycle) begin
    fail($sformatf(
         "response taken in cycle %0d, W1C write access phase from cycle %0d",
         md_rsp_taken.size() == 0 ? -1 : md_rsp_taken[0],
         u_apb_access_cycle
         ));
  end
  reg_read(YD_REG_STATUS, data);
  if (data != 32'h1) fail("set and clear in one cycle left STATUS clear");
  reg_write(YD_REG_STATUS, 32'h1);

  // Dropped: traffic with a stream of unexpected responses prefetches exactly as without
  reset_block();
  run_reference(quiet);
  reset_block();
  fork
    run_reference(noisy);
    begin
      for (int i = 0; i < 150; i++) begin
        if (u_md.inject_unexpected($urandom % 3) < 0) fail("no free tag to inject");
        wait_cycles(1 + $urandom % 3);
      end
    end
  join
  compare_reference(quiet, noisy, "unexpected responses during traffic");
  reg_read(YD_REG_STATUS, data);
  if (data != 32'h1) fail("STATUS clear after a stream of unexpected responses");
  note($sformatf("%0d unexpected responses taken", u_md.injected_responses));
endtask

// One record every cycle: every record that is not a repeat becomes a demand
task automatic test_throughput();
  yd_gen_cfg_t gen;
  yd_line_t history[$];
  yd_obs_log_t expected[$];
  int suppressed;
  begin_test(150_000);
  gen = gen_cfg_default();
  gen.streams = 24;
  gen.idle_pct = 0;
  gen.repeat_pct = 8;
  gen.jump_pct = 3;
  gen.huge_pct = 10;
  u_obs.start_random(gen, 100_000, asid_now);
  wait_sent(40);
  if (obs_log.size() != 100_000) fail($sformatf("%0d records taken", obs_log.size()));
  if (obs_log[obs_log.size()-1].cycle - obs_log[0].cycle != 99_999) begin
    fail("records were not sent back to back");
  end

  // Suppression by the last 16 lines taken
  suppressed = 0;
  foreach (obs_log[i]) begin
    bit repeat_line;
    repeat_line = 1'b0;
    foreach (history[h]) if (history[h] == obs_log[i].obs.line) repeat_line = 1'b1;
    if (repeat_line) suppressed++;
    else expected.push_back(obs_log[i]);
    history.push_back(obs_log[i].obs.line);
    if (history.size() > YD_HISTORY_DEPTH) void'(history.pop_front());
  end

  // Every other record is a demand two cycles later, in order
  if (routed_log.size() != expected.size()) begin
    fail($sformatf(
         "%0d demands for %0d records that are not repeats", routed_log.size(), expected.size()));
  end
  foreach (expected[i]) begin
    if (routed_log[i].cycle != expected[i].cycle + 2 ||
          routed_log[i].routed.demand.line != expected[i].obs.line ||
          routed_log[i].routed.demand.pc != expected[i].obs.pc) begin
      fail($sformatf(
           "demand %0d: line %h in cycle %0d, expected line %h in cycle %0d",
           i,
           routed_log[i].routed.demand.line,
           routed_log[i].cycle,
           expected[i].obs.line,
           expected[i].cycle + 2
           ));
    end
  end
  note($sformatf(
       {
         "%0d records in %0d cycles: %0d demands, %0d repeats suppressed, ",
         "%0d stride trainings dropped, %0d prefetches"
       },
       obs_log.size(),
       obs_log.size(),
       routed_log.size(),
       suppressed,
       train_drop_log.size(),
       pf_log.size()
       ));
  note($sformatf("%0d records, %s", obs_log.size(), drops_text()));
  void'(check_stride_replay("throughput"));
endtask

// Cycles from a record to the first prefetch of the first candidate its training pushed,
// or -1 when it pushed none or the line was never issued
function automatic int first_prefetch_latency(yd_line_t record_line);
  longint record_cycle;
  yd_line_t first_line;
  bit found;
  record_cycle = -1;
  foreach (obs_log[i]) if (obs_log[i].obs.line == record_line) record_cycle = obs_log[i].cycle;
  if (record_cycle < 0) return -1;
  found = 1'b0;
  foreach (cand_log[i]) begin
    if (!found && cand_log[i].cycle > record_cycle && cand_log[i].cand.trigger == record_line) begin
      first_line = line_add(cand_log[i].cand.trigger, longint'(cand_log[i].cand.offset));
      found = 1'b1;
    end
  end
  if (!found) return -1;
  foreach (pf_first_log[i]) begin
    if (pf_first_log[i].cycle > record_cycle && pf_first_log[i].req.line == first_line) begin
      return int'(pf_first_log[i].cycle - record_cycle);
    end
  end
  return -1;
endfunction

function automatic void check_latency(string what, int latency);
  note($sformatf("%s: first prefetch in cycle n+%0d", what, latency));
  if (latency < 0) begin
    foreach (cand_log[i]) begin
      if (cand_log[i].cycle > cycle - 120) begin
        $display("  candidate cycle %0d trigger %h offset %0d hash %h", cand_log[i].cycle,
                 cand_log[i].cand.trigger, int'(cand_log[i].cand.offset), cand_log[i].cand.pc_hash);
      end
    end
    foreach (obs_log[i]) begin
      if (obs_log[i].cycle > cycle - 120) begin
        $display("  record cycle %0d pc %h line %h", obs_log[i].cycle, obs_log[i].obs.pc,
                 obs_log[i].obs.line);
      end
    end
    fail($sformatf("%s: no prefetch from the trigger", what));
  end
  if (latency > 6)
    fail($sformatf("%s: first prefetch in cycle n+%0d, later than n+6", what, latency));
endfunction

// Wait until nothing waits on the issue port
task automatic wait_issue_idle();
  int idle;
  idle = 0;
  while (idle < 30) begin
    @(negedge clk);
    idle = pf_valid ? 0 : idle + 1;
  end
endtask

// First prefetch by n+6 for PCs that are IA on the stride engine
task automatic test_latency();
  yd_pc_t   pc_a;
  yd_pc_t   pc_b;
  yd_line_t line_a;
  yd_line_t line_b;
  yd_line_t jump;
  begin_test(60_000);
  pc_a   = pc_for_hash(10'h123, 0);
  pc_b   = pc_for_hash(10'h2c5, 0);
  line_a = 50'h10_0000;
  line_b = 50'h20_0000;

  // The target is stated for the stride engine alone. Another engine would push the same
  // lines as older or equal-level candidates, which the measurement rule excludes.
  reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b0, 4'b0010});
  set_epoch_len(16);
  train_to_ia(pc_a, line_a, 1, 1);
  train_to_ia(pc_b, line_b, 1, 1);
  set_epoch_len(255);

  // One step each at the new level, so the next steps are in steady state
  line_a = line_add(line_a, 1);
  line_b = line_add(line_b, 1);
  send(pc_a, line_a, 9);
  send(pc_b, line_b, 9);

  // Isolated steady-state trigger
  wait_issue_idle();
  line_a = line_add(line_a, 1);
  send(pc_a, line_a);
  wait_sent(20);
  check_latency("isolated steady trigger", first_prefetch_latency(line_a));

  // Isolated trigger that starts a burst (stride kept, generated count cleared)
  wait_issue_idle();
  jump = line_add(line_a, 4096);
  jump[5:0] = 6'd0;
  send(pc_a, jump);
  wait_sent(30);
  check_latency("isolated burst trigger", first_prefetch_latency(jump));

  // Steady state, one trigger every cycle
  wait_issue_idle();
  line_a = jump;
  for (int i = 0; i < 24; i++) begin
    line_a = line_add(line_a, 1);
    send(pc_a, line_a);
  end
  wait_sent(20);
  for (int i = 1; i <= 24; i++) begin
    check_latency($sformatf("steady stream trigger %0d", i), first_prefetch_latency(
                  line_add(jump, i)));
  end

  // Two aggressive PCs back to back
  wait_issue_idle();
  line_a = line_add(line_a, 1);
  line_b = line_add(line_b, 1);
  send(pc_a, line_a);
  send(pc_b, line_b);
  wait_sent(20);
  check_latency("back to back, first PC", first_prefetch_latency(line_a));
  check_latency("back to back, second PC", first_prefetch_latency(line_b));
endtask

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
