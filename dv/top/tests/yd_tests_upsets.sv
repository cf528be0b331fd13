// Top-level register-file upset tests

// The bookkeeping is written with blocking assignments in clocked processes,
// and test arithmetic widens narrower fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned UpsRecoveryRecords = 64;
localparam int unsigned UpsRecoveryIssues = 16;

// Run state
bit ups_active;
bit ups_tell_model;
int unsigned ups_report_next;
longint ups_clear_cycle;

// Totals per table
int unsigned ups_struck[YD_PAR_TABLES];
int unsigned ups_reported[YD_PAR_TABLES];
int unsigned ups_asked;
int unsigned ups_declined;

initial begin
  ups_active = 1'b0;
  ups_tell_model = 1'b0;
  ups_report_next = 0;
  ups_clear_cycle = 0;
end

// List number of each bound file
int unsigned ups_list_of[int unsigned];

// Name the table and part of every bound file, and fail on a file that is
// not listed or a listed path that holds no file
function automatic void ups_list_files();
  int found;
  int unsigned count;
  count = 0;
  ups_list_of.delete();
`define YD_UPSET_FILE(INDEX, PATH, TABLE, PART) \
  found = yd_upset_pkg::list_file({"tb_top.", `"PATH`", ".u_upset"}, TABLE, PART); \
  if (found < 0) fail({"no bound upset module at ", `"PATH`"}); \
  ups_list_of[found] = INDEX; \
  count++;
`include "yd_upset_files.svh"
`undef YD_UPSET_FILE
  foreach (yd_upset_pkg::files[f]) begin
    if (!yd_upset_pkg::files[f].listed) fail($sformatf("register file %s is not listed",
                                                       yd_upset_pkg::files[f].path));
  end
  if (count != yd_upset_pkg::files.size()) fail("a register file is listed twice");
endfunction

// Stored word of a listed file, parity bits included
function automatic yd_upset_pkg::yd_upset_word_t ups_word(int unsigned list, int unsigned address);
  case (list)
`define YD_UPSET_FILE(INDEX, PATH, TABLE, PART) \
    INDEX: return yd_upset_pkg::UpsetWordW'(PATH.mem_q[address]);
  `include "yd_upset_files.svh"
`undef YD_UPSET_FILE
    default: return '0;
  endcase
endfunction

// Invert one stored bit of a listed file
function automatic void ups_invert(int unsigned list, int unsigned address, int unsigned bit_index);
  case (list)
`define YD_UPSET_FILE(INDEX, PATH, TABLE, PART) \
    INDEX: PATH.mem_q[address][bit_index] = !PATH.mem_q[address][bit_index];
  `include "yd_upset_files.svh"
`undef YD_UPSET_FILE
    default: ;
  endcase
endfunction

// Sum of the power-on contents of every register file
yd_upset_pkg::yd_upset_word_t ups_power_on;

initial begin
  #1;
  ups_power_on = '0;
`define YD_UPSET_FILE(INDEX, PATH, TABLE, PART) \
  foreach (PATH.mem_q[a]) begin \
    ups_power_on = {ups_power_on[yd_upset_pkg::UpsetWordW-2:0], \
                    ups_power_on[yd_upset_pkg::UpsetWordW-1]} ^ \
        yd_upset_pkg::UpsetWordW'(PATH.mem_q[a]); \
  end
`include "yd_upset_files.svh"
`undef YD_UPSET_FILE
end

// Files that a test may flip. The model follows the stride entries, both
// copies of the sandbox ways, the trees and the queue payload. The event
// counters are outside the model and outside every scoreboard check. The
// allocation states are never flipped, because the system properties of
// yd_pf_props take the stored states of the lookup copy as the PC's states,
// and every held way holds an IA or IB state.
function automatic bit ups_flippable(int unsigned file, bit followed_only);
  case (yd_upset_pkg::files[file].table_id)
    YD_PAR_ALLOC_STATE: return 1'b0;
    YD_PAR_STRIDE_TABLE, YD_PAR_SANDBOX_WAYS, YD_PAR_SANDBOX_PLRU, YD_PAR_QUEUE_PAYLOAD,
        YD_PAR_EVENT_COUNTERS:
    return 1'b1;
    default: return !followed_only;
  endcase
endfunction

// Check that the bound modules found every register file of the block
function automatic void ups_check_files();
  int unsigned expected[YD_PAR_TABLES];
  ups_list_files();
  expected = '{2, 6, 1, 1, 8, 1, 1, 4, 1, 1, 1, 1, 1, 1, 8, 1, 2, 0, 1};
  if (yd_upset_pkg::files.size() != yd_upset_pkg::UpsetFiles) begin
    fail($sformatf("%0d register files with parity found, expected %0d",
                   yd_upset_pkg::files.size(), yd_upset_pkg::UpsetFiles));
  end
  for (int t = 0; t < YD_PAR_TABLES; t++) begin
    if (yd_upset_pkg::files_of(yd_par_table_e'(t)) != expected[t]) begin
      fail($sformatf("%0d register files of %s, expected %0d",
                     yd_upset_pkg::files_of(yd_par_table_e'(t)), par_table_name(t), expected[t]));
    end
  end
endfunction

// Match every parity report with the open flip of its table and address
always @(negedge clk) begin
  if (ups_active) begin
    while (ups_report_next < par_report_log.size()) begin
      par_event_t report;
      int found;
      report = par_report_log[ups_report_next];
      ups_report_next++;
      found = yd_upset_pkg::find_flip(report.table_id, report.index, report.cycle);
      if (found < 0) begin
        fail($sformatf(
             "report of %s index %0d in cycle %0d names no failing word that the testbench flipped and has not seen reported",
             par_table_name(report.table_id), report.index, report.cycle));
      end
      yd_upset_pkg::struck[found].reported = 1'b1;
      yd_upset_pkg::struck[found].report_cycle = report.cycle;
      ups_reported[report.table_id]++;
    end
  end
end

// Line and PC hash held in a payload slot before its flip. The model marks
// the entry that holds them, and a flip whose entry the model keeps in
// another slot is counted.
int unsigned ups_slot_mismatches;
localparam int unsigned UpsPayloadW = $bits(yd_line_t) + $bits(yd_pc_hash_t);

localparam int unsigned UpsLowW = YD_SB_DATA_W - 1;
localparam int unsigned UpsHighW = UpsPayloadW - UpsLowW;

logic [UpsPayloadW-1:0] ups_payload_of[int unsigned];

function automatic logic [UpsPayloadW-1:0] ups_payload(yd_upset_pkg::yd_upset_t upset);
  logic [UpsPayloadW-1:0] payload;
  payload = {
    u_dut.u_pf_queue.u_payload_high.mem_q[upset.address][UpsHighW-1:0],
    u_dut.u_pf_queue.u_payload_low.mem_q[upset.address][UpsLowW-1:0]
  };
  if (upset.part == 0 && upset.bit_index < UpsLowW) payload[upset.bit_index] ^= 1'b1;
  if (upset.part == 1 && upset.bit_index < UpsHighW) payload[UpsLowW+upset.bit_index] ^= 1'b1;
  return payload;
endfunction

// Close the flips whose words were rewritten, half a cycle after the write
int unsigned ups_open[$];

always @(negedge clk) begin
  #1ns;
  for (int k = ups_open.size() - 1; k >= 0; k--) begin
    yd_upset_pkg::yd_upset_t upset;
    upset = yd_upset_pkg::struck[ups_open[k]];
    if (ups_word(ups_list_of[upset.file], upset.address) != upset.word) begin
      yd_upset_pkg::close(ups_open[k], cycle);
      ups_open.delete(k);
      note($sformatf("upset closed: %s part %0d word %0d rewritten", par_table_name(upset.table_id),
                     upset.part, upset.address));
    end
  end
end

// Forget the open flips at a reset, as the bound modules do
always @(negedge rst_n) ups_open.delete();

// Ask one register file for a flip and tell the model where it landed
task automatic ups_strike(int unsigned file);
  yd_upset_pkg::yd_upset_t upset;
  int unsigned index;
  ups_asked++;
  yd_upset_pkg::ask(file, $urandom, $urandom);
  #2ns;
  if (yd_upset_pkg::state != yd_upset_pkg::UPSET_CHOSEN) begin
    if (yd_upset_pkg::state == yd_upset_pkg::UPSET_ASKED) begin
      fail($sformatf("register file %s did not answer its upset request",
                     yd_upset_pkg::files[file].path));
    end
    ups_declined++;
    yd_upset_pkg::state = yd_upset_pkg::UPSET_IDLE;
    return;
  end
  yd_upset_pkg::state = yd_upset_pkg::UPSET_IDLE;

  // Invert the bit and keep the word as it was left
  upset.cycle = cycle;
  upset.file = file;
  upset.table_id = yd_upset_pkg::files[file].table_id;
  upset.part = yd_upset_pkg::files[file].part;
  upset.address = yd_upset_pkg::chosen_address;
  upset.bit_index = yd_upset_pkg::chosen_bit;
  upset.entry = yd_upset_pkg::entry_of(file, upset.bit_index);
  ups_invert(ups_list_of[file], upset.address, upset.bit_index);
  upset.word = ups_word(ups_list_of[file], upset.address);
  upset.reported = 1'b0;
  upset.report_cycle = -1;
  upset.close_cycle = -1;
  index = yd_upset_pkg::struck.size();
  yd_upset_pkg::add(upset);
  ups_open.push_back(index);
  ups_struck[upset.table_id]++;

  if (upset.table_id == YD_PAR_QUEUE_PAYLOAD) begin
    ups_payload_of[index] = ups_payload(upset);
  end
  if (ups_tell_model && upset.table_id == YD_PAR_QUEUE_PAYLOAD) begin
    int model_slot;
    model_slot = u_scoreboard.model.upset_payload(upset.address, ups_payload_of[index]);
    if (model_slot >= 0 && model_slot != int'(upset.address)) begin
      ups_slot_mismatches++;
      if (ups_slot_mismatches <= 5) begin
        note($sformatf("payload flip in slot %0d: the model holds its entry in slot %0d",
                       upset.address, model_slot));
      end
    end
  end else if (ups_tell_model && upset.table_id != YD_PAR_EVENT_COUNTERS) begin
    if (!u_scoreboard.model.upset(upset.table_id, upset.address, upset.part)) begin
      fail($sformatf("the model does not follow %s", par_table_name(upset.table_id)));
    end
  end
  note($sformatf("upset: %s part %0d word %0d bit %0d (entry %0d)",
                 par_table_name(upset.table_id), upset.part, upset.address, upset.bit_index,
                 upset.entry));
endtask

// Flip a word about once in interval cycles, in files that pass the filter
task automatic ups_strike_loop(ref bit done, input int unsigned interval, input bit followed_only);
  int unsigned choices[$];
  foreach (yd_upset_pkg::files[f]) begin
    if (ups_flippable(f, followed_only)) choices.push_back(f);
  end
  while (!done) begin
    @(negedge clk);
    if ($urandom % interval == 0) ups_strike(choices[$urandom%choices.size()]);
  end
endtask

// Start matching reports; the model hears of each flip when asked to
function automatic void ups_begin(bit tell_model);
  ups_check_files();
  foreach (ups_struck[t]) begin
    ups_struck[t] = 0;
    ups_reported[t] = 0;
  end
  ups_asked = 0;
  ups_declined = 0;
  ups_slot_mismatches = 0;
  ups_payload_of.delete();
  ups_report_next = 0;
  ups_tell_model = tell_model;
  ups_active = 1'b1;
  ups_clear_cycle = cycle;
endfunction

// Read the parity registers against the register model, check the count
// against the reports since the status was last cleared, then clear it. A
// register image holds the state before the reports of its own cycle.
task automatic ups_registers(string what, bit clear);
  logic [31:0] status;
  logic [31:0] error;
  int unsigned reports;
  par_read(YD_REG_PARITY_ERROR, error);
  reports = 0;
  foreach (par_report_log[i]) begin
    if (par_report_log[i].cycle >= ups_clear_cycle && par_report_log[i].cycle < apb_done_cycle) begin
      reports++;
    end
  end
  if (int'(error[31:16]) != (reports > 65_535 ? 65_535 : int'(reports))) begin
    fail($sformatf("%s: PARITY_ERROR.COUNT %0d in cycle %0d, but %0d reports since cycle %0d",
                   what, error[31:16], apb_done_cycle, reports, ups_clear_cycle));
  end
  par_read(YD_REG_PARITY_STATUS, status);
  if (clear) begin
    reg_write(YD_REG_PARITY_STATUS, 32'(YD_PAR_TABLES'('1)));
    ups_clear_cycle = apb_done_cycle;
  end
endtask

// Print the outcome of the flips per table
function automatic void ups_summary();
  for (int t = 0; t < YD_PAR_TABLES; t++) begin
    if (ups_struck[t] != 0 || ups_reported[t] != 0) begin
      note($sformatf("upsets of %-24s %4d flipped, %4d reported", par_table_name(t), ups_struck[t],
                     ups_reported[t]));
    end
  end
  note($sformatf("upsets: %0d requests, %0d declined, %0d words rewritten, %0d still open",
                 ups_asked, ups_declined, yd_upset_pkg::rewritten, yd_upset_pkg::open_count()));
  note($sformatf("payload flips in a slot other than the model's: %0d", ups_slot_mismatches));
endfunction

// Switch the design's assertions off. Several of them compare a registered
// copy of a read word with the stored word, or check a field of a read word
// without its parity flag, so they fail on an upset that the design handles
// by its rule. Verilator switches assertions off only all at once.
task automatic ups_assertions_off();
  $assertoff;
  note("design assertions off for the upsets");
endtask

// Random traffic under backpressure while words are flipped
task automatic ups_traffic(int unsigned records, int unsigned interval, bit followed_only);
  yd_gen_cfg_t gen;
  bit done;
  gen = gen_cfg_default();
  gen.streams = 16;
  gen.idle_pct = 20;
  gen.repeat_pct = 6;
  gen.huge_pct = 10;
  u_obs.start_random(gen, records, asid_now);
  done = 1'b0;
  fork
    begin
      wait_sent(0);
      done = 1'b1;
    end
    ups_strike_loop(done, interval, followed_only);
    begin
      while (!done) begin
        set_ready(($urandom % 3 == 0) ? 100 : $urandom % 100);
        wait_cycles(50 + $urandom % 1500);
      end
    end
    begin
      while (!done) begin
        wait_cycles(2000 + $urandom % 3000);
        if (!done) ups_registers("during traffic", $urandom % 2 == 0);
      end
    end
  join
  set_ready(100);
  wait_cycles(400);
endtask

// The model drops an entry whose payload fails by its content, so the lines
// of its drops must be the lines of the reported payload flips, in order
function automatic void ups_match_payload_drops();
  yd_line_t reported[$];
  yd_line_t dropped[$];
  foreach (par_report_log[i]) begin
    if (par_report_log[i].table_id == YD_PAR_QUEUE_PAYLOAD) begin
      foreach (yd_upset_pkg::struck[k]) begin
        if (yd_upset_pkg::struck[k].table_id == YD_PAR_QUEUE_PAYLOAD &&
            yd_upset_pkg::struck[k].reported &&
            yd_upset_pkg::struck[k].report_cycle == par_report_log[i].cycle) begin
          reported.push_back(yd_line_t'(ups_payload_of[k] >> $bits(yd_pc_hash_t)));
        end
      end
    end
  end
  dropped = u_scoreboard.model.queue.par_dropped_lines;
  if (reported != dropped) begin
    fail($sformatf("payload flips reported for lines %p, the model dropped lines %p", reported,
                   dropped));
  end
  note($sformatf("%0d failing payloads dropped, as the model dropped them", dropped.size()));
endfunction

// After the flips: a new stride run must still issue, and the status clears
task automatic ups_recovery(string what);
  yd_pc_t pc;
  yd_line_t base;
  int issued;
  longint mark;
  ups_registers($sformatf("%s, after traffic", what), 1'b1);
  mark = cycle;
  pc = pc_for_hash(10'h35c, 3);
  base = 50'h2a_0000_0000;
  for (int i = 0; i < int'(UpsRecoveryRecords); i++) send(pc, line_add(base, i), 3);
  wait_sent(200);
  issued = 0;
  foreach (pf_log[i]) begin
    if (pf_log[i].cycle >= mark && pf_log[i].req.line >= base &&
        pf_log[i].req.line < line_add(base, UpsRecoveryRecords + 64)) begin
      issued++;
    end
  end
  note($sformatf("%s: %0d prefetches of the recovery run", what, issued));
  if (issued < int'(UpsRecoveryIssues)) begin
    fail($sformatf("%s: only %0d prefetches of the recovery run, expected at least %0d", what,
                   issued, UpsRecoveryIssues));
  end
  ups_registers($sformatf("%s, after recovery", what), 1'b1);
  if (err_irq !== 1'b0) fail($sformatf("%s: err_irq_o %b after the final clear", what, err_irq));
endtask

// Flips in the tables the model follows, under the scoreboard with every
// check on. The design's reports of each followed table must match the
// model's, in order and index.
task automatic test_par_upsets();
  int unsigned total;
  par_begin('1);
  begin_test(900_000);
  ups_assertions_off();
  ups_begin(1'b1);
  ups_traffic(60_000, 40, 1'b1);
  ups_summary();
  total = 0;
  foreach (ups_reported[t]) total += ups_reported[t];
  if (total == 0) fail("no flipped word was reported");
  par_match_model(YD_PAR_STRIDE_TABLE, "upsets");
  par_match_model(YD_PAR_SANDBOX_WAYS, "upsets");
  par_match_model(YD_PAR_SANDBOX_PLRU, "upsets");
  ups_match_payload_drops();
  ups_recovery("upsets");
  ups_active = 1'b0;

  // Check the slot of every payload flip last, so that the other checks run
  if (ups_slot_mismatches != 0) begin
    fail($sformatf("%0d payload flips landed in a slot other than the model's slot of the entry",
                   ups_slot_mismatches));
  end
endtask

// Flips in every table with the scoreboard and the temporal checker's model
// checks off, because the model follows only some of the outcomes. Every
// report must name a flipped word, the count must match the reports, and the
// block must keep prefetching.
task automatic test_par_upsets_all();
  int unsigned total;
  par_begin('1);
  begin_test(900_000);
  ups_assertions_off();
  u_scoreboard.enable(1'b0);
  u_temporal_checker.check_cands = 1'b0;
  u_temporal_checker.check_drops = 1'b0;
  u_temporal_checker.check_writes = 1'b0;
  u_temporal_checker.check_flush = 1'b0;
  ups_begin(1'b0);
  ups_traffic(60_000, 25, 1'b0);
  ups_summary();
  total = 0;
  foreach (ups_reported[t]) total += ups_reported[t];
  if (total == 0) fail("no flipped word was reported");
  ups_recovery("upsets in every table");
  ups_active = 1'b0;
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_par_upsets", test_par_upsets)
`YD_TOP_TEST("top_par_upsets_all", test_par_upsets_all)
