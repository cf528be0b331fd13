// Top-level parity tests

// The register model is written with blocking assignments in a clocked process, and
// test arithmetic widens narrower fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

localparam int unsigned ParRing = 1024;
localparam longint ParTakeLimit = 200;
localparam longint ParReportLimit = 400;

typedef struct {
  longint        cycle;
  yd_par_table_e table_id;
  int unsigned   index;
} par_event_t;

typedef struct {
  longint      cycle;
  logic [31:0] status;
  logic [31:0] error;
  logic [31:0] irq_en;
  logic [31:0] inject;
} par_image_t;

// Parity registers as the interface specification gives them, stepped from
// the reports and takes at the unit ports and the APB writes
logic [YD_PAR_TABLES-1:0] par_status;
logic [YD_PAR_TABLES-1:0] par_irq_en;
logic [YD_PAR_TABLE_W-1:0] par_first_table;
logic [YD_PAR_INDEX_W-1:0] par_first_index;
int unsigned par_count;
bit par_armed;
logic [YD_PAR_TABLE_W-1:0] par_arm_table;
logic [YD_PAR_TABLES-1:0] par_allowed;
par_event_t par_report_log[$];
par_event_t par_take_log[$];
par_image_t par_images[ParRing];

function automatic void par_reset_registers();
  par_status = '0;
  par_irq_en = YD_RST_PARITY_IRQ_EN;
  par_first_table = '0;
  par_first_index = '0;
  par_count = 0;
  par_armed = 1'b0;
  par_arm_table = '0;
endfunction

initial begin
  par_reset_registers();
  par_allowed = '0;
  foreach (par_images[i]) par_images[i].cycle = -1;
end

function automatic logic [31:0] par_error_word();
  if (par_status == '0) return '0;
  return {16'(par_count), 3'd0, par_first_table, par_first_index};
endfunction

function automatic string par_table_name(int unsigned table_id);
  yd_par_table_e value;
  value = yd_par_table_e'(table_id);
  return table_id < YD_PAR_TABLES ? value.name() : $sformatf("table %0d", table_id);
endfunction

// Report and take of one table at its unit port; the counters' own entries are formed in yd_regs
function automatic yd_par_error_t par_report_now(int unsigned table_id);
  if (table_id == YD_PAR_EVENT_COUNTERS) return u_dut.u_regs.u_counters.par_error_o;
  return u_dut.u_regs.par_error_i[table_id];
endfunction

function automatic logic par_taken_now(int unsigned table_id);
  if (table_id == YD_PAR_EVENT_COUNTERS) return u_dut.u_regs.u_counters.par_inject_taken_o;
  return u_dut.u_regs.par_inject_taken_i[table_id];
endfunction

// Step the register model once a cycle and check err_irq_o and the inject request
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    par_reset_registers();
  end else if (in_reset) begin
    par_reset_registers();
  end else if (par_watch) begin
    logic [YD_PAR_TABLES-1:0] set_bits;
    logic [YD_PAR_TABLES-1:0] clear_bits;
    logic [YD_PAR_TABLES-1:0] request;
    logic [YD_PAR_TABLES-1:0] kept;
    logic [31:0] merged;
    int unsigned reports;
    int first;
    int unsigned first_index;
    bit taken;

    // State held in this cycle, for the register reads
    par_images[cycle%ParRing] = '{
        cycle: cycle,
        status: 32'(par_status),
        error: par_error_word(),
        irq_en: 32'(par_irq_en),
        inject: {par_armed, 26'd0, par_arm_table}
    };

    // Interrupt and inject request of the cycle
    if (err_irq !== |(par_status & par_irq_en)) begin
      port_error($sformatf("parity: err_irq_o %b, expected %b (status %h, enables %h)", err_irq,
                           |(par_status & par_irq_en), par_status, par_irq_en));
    end
    request = (par_armed && par_arm_table < YD_PAR_TABLES) ? YD_PAR_TABLES'(1) << par_arm_table : '0;
    if (u_dut.u_regs.par_inject_o !== request) begin
      port_error($sformatf("parity: inject request %h, expected %h", u_dut.u_regs.par_inject_o,
                           request));
    end

    // Reports and takes of the cycle
    set_bits = '0;
    reports = 0;
    first = -1;
    first_index = 0;
    taken = 1'b0;
    for (int t = 0; t < YD_PAR_TABLES; t++) begin
      yd_par_error_t entry;
      logic take;
      entry = par_report_now(t);
      if ($isunknown(entry.valid)) begin
        port_error($sformatf("parity: report valid of %s unknown", par_table_name(t)));
      end else if (entry.valid) begin
        if (int'(entry.table_id) != t) begin
          port_error($sformatf("parity: report in slot %0d names table %0d", t, entry.table_id));
        end
        if (!par_allowed[t]) begin
          port_error($sformatf("parity: unexpected report of %s index %0d", par_table_name(t),
                               entry.index));
        end
        note($sformatf("parity report: %s index %0d", par_table_name(t), entry.index));
        par_report_log.push_back('{cycle: cycle, table_id: yd_par_table_e'(t), index: entry.index});
        set_bits[t] = 1'b1;
        reports++;
        if (first < 0) begin
          first = t;
          first_index = entry.index;
        end
      end
      take = par_taken_now(t);
      if (take === 1'b1) begin
        if (!request[t]) port_error($sformatf("parity: take of %s without a request", par_table_name(t)));
        note($sformatf("parity flip taken by %s", par_table_name(t)));
        par_take_log.push_back('{cycle: cycle, table_id: yd_par_table_e'(t), index: 0});
        taken = 1'b1;
      end else if (take !== 1'b0) begin
        port_error($sformatf("parity: take of %s unknown", par_table_name(t)));
      end
    end

    // Register writes whose access phase begins in this cycle
    clear_bits = '0;
    if (taken) par_armed = 1'b0;
    if (u_apb.first_access() && pwrite) begin
      case ({paddr[11:2], 2'b00})
        YD_REG_PARITY_STATUS: begin
          for (int b = 0; b < YD_PAR_TABLES; b++) clear_bits[b] = pstrb[b/8] && pwdata[b];
        end
        YD_REG_PARITY_IRQ_EN: begin
          merged = 32'(par_irq_en);
          for (int b = 0; b < 4; b++) if (pstrb[b]) merged[8*b+:8] = pwdata[8*b+:8];
          par_irq_en = merged[YD_PAR_TABLES-1:0];
        end
        YD_REG_PARITY_INJECT: begin
          if (pstrb[0]) par_arm_table = pwdata[YD_PAR_TABLE_W-1:0];
          if (pstrb[3]) par_armed = pwdata[YD_PARITY_INJECT_ARMED_BIT];
        end
        default: ;
      endcase
    end

    // Status, first error and count at the end of the cycle
    kept = par_status & ~clear_bits;
    if (kept == '0 && set_bits != '0) begin
      par_first_table = YD_PAR_TABLE_W'(first);
      par_first_index = YD_PAR_INDEX_W'(first_index);
      par_count = reports;
    end else if (set_bits != '0) begin
      par_count = par_count + reports > 65_535 ? 65_535 : par_count + reports;
    end
    par_status = kept | set_bits;
  end
end

// Register image held in cycle c, from the register model
function automatic logic [31:0] par_image(yd_reg_addr_t addr, longint at);
  par_image_t image;
  image = par_images[at%ParRing];
  if (image.cycle != at) fail($sformatf("no parity register image kept for cycle %0d", at));
  case (addr)
    YD_REG_PARITY_STATUS: return image.status;
    YD_REG_PARITY_ERROR: return image.error;
    YD_REG_PARITY_IRQ_EN: return image.irq_en;
    default: return image.inject;
  endcase
endfunction

// Read a parity register and compare it with the register model at its first access cycle
task automatic par_read(yd_reg_addr_t addr, output logic [31:0] data);
  logic [31:0] expected;
  logic [31:0] mask;
  reg_read(addr, data);
  expected = par_image(addr, apb_done_cycle);
  mask = 32'hFFFF_FFFF;
  if (addr == YD_REG_PARITY_INJECT && expected[4:0] >= YD_PAR_TABLES) mask[31] = 1'b0;
  if ((data & mask) !== (expected & mask)) begin
    fail($sformatf("read of %h in cycle %0d returned %h, the register model holds %h", addr,
                   apb_done_cycle, data, expected));
  end
endtask

// Expected state of the registers from the test's own count of the errors it caused
task automatic par_expect(string what, logic [YD_PAR_TABLES-1:0] status, int first_table,
                          int first_index, int unsigned count);
  logic [31:0] data;
  par_read(YD_REG_PARITY_STATUS, data);
  if (data != 32'(status)) begin
    fail($sformatf("%s: PARITY_STATUS %h, expected %h", what, data, status));
  end
  par_read(YD_REG_PARITY_ERROR, data);
  if (status == '0) begin
    if (data != '0) fail($sformatf("%s: PARITY_ERROR %h with the status clear", what, data));
  end else begin
    if (int'(data[12:8]) != first_table || (first_index >= 0 && int'(data[7:0]) != first_index) ||
        int'(data[31:16]) != int'(count)) begin
      fail($sformatf(
           "%s: PARITY_ERROR table %0d index %0d count %0d, expected table %0d index %0d count %0d",
           what, data[12:8], data[7:0], data[31:16], first_table, first_index, count));
    end
  end
endtask

// Start watching: reports of the given tables are allowed
function automatic void par_begin(logic [YD_PAR_TABLES-1:0] allowed);
  par_watch = 1'b1;
  par_allowed = allowed;
  par_report_log.delete();
  par_take_log.delete();
endfunction

function automatic int par_reports_of(yd_par_table_e table_id, longint from_cycle = 0);
  int count;
  count = 0;
  foreach (par_report_log[i]) begin
    if (par_report_log[i].table_id == table_id && par_report_log[i].cycle >= from_cycle) count++;
  end
  return count;
endfunction

// Arm a flip; returns the first access cycle of the write
task automatic par_arm(yd_par_table_e table_id, output longint armed_cycle);
  reg_write(YD_REG_PARITY_INJECT, {1'b1, 26'd0, 5'(table_id)});
  armed_cycle = apb_done_cycle;
endtask

// Wait for the take of an armed flip, failing with the stimulus that should have written the table
task automatic par_wait_taken(yd_par_table_e table_id, longint from_cycle, string stimulus,
                              output longint taken_cycle);
  taken_cycle = -1;
  while (taken_cycle < 0) begin
    foreach (par_take_log[i]) begin
      if (par_take_log[i].table_id == table_id && par_take_log[i].cycle >= from_cycle) begin
        taken_cycle = par_take_log[i].cycle;
      end
    end
    if (taken_cycle >= 0) break;
    if (cycle > from_cycle + ParTakeLimit) begin
      logic [31:0] data;
      reg_read(YD_REG_PARITY_INJECT, data);
      fail($sformatf(
           "%s: flip of %s armed in cycle %0d not taken within %0d cycles (PARITY_INJECT reads %h), expected a take at the write of %s",
           stimulus, par_table_name(table_id), from_cycle, ParTakeLimit, data,
           par_table_name(table_id)));
    end
    @(negedge clk);
  end
  note($sformatf("%s: flip of %s taken in cycle %0d", stimulus, par_table_name(table_id),
                 taken_cycle));
endtask

// Wait for the first report of a table from a cycle on
task automatic par_wait_report(yd_par_table_e table_id, longint from_cycle, string stimulus,
                               output par_event_t report);
  report.cycle = -1;
  while (report.cycle < 0) begin
    foreach (par_report_log[i]) begin
      if (report.cycle < 0 && par_report_log[i].table_id == table_id &&
          par_report_log[i].cycle >= from_cycle) begin
        report = par_report_log[i];
      end
    end
    if (report.cycle >= 0) break;
    if (cycle > from_cycle + ParReportLimit) begin
      fail($sformatf("%s: no report of %s within %0d cycles of cycle %0d, expected one",
                     stimulus, par_table_name(table_id), ParReportLimit, from_cycle));
    end
    @(negedge clk);
  end
endtask

// Compare the design's reports of a table with the reports that the model's outcomes made
function automatic void par_match_model(yd_par_table_e table_id, string what);
  int unsigned model_indices[$];
  int unsigned seen_indices[$];
  foreach (u_scoreboard.model.parity.reports[i]) begin
    if (u_scoreboard.model.parity.reports[i].table_id == table_id) begin
      model_indices.push_back(u_scoreboard.model.parity.reports[i].index);
    end
  end
  foreach (par_report_log[i]) begin
    if (par_report_log[i].table_id == table_id) seen_indices.push_back(par_report_log[i].index);
  end
  if (model_indices != seen_indices) begin
    fail($sformatf("%s: reports of %s at indices %p, the model's outcomes give %p", what,
                   par_table_name(table_id), seen_indices, model_indices));
  end
endfunction

// The model must have taken the flip at a write of the same table
function automatic void par_model_took(yd_par_table_e table_id, int unsigned expected, string what);
  if (u_scoreboard.model.parity.taken[table_id] != expected) begin
    fail($sformatf("%s: the model took %0d flips of %s, expected %0d (its write was not seen)",
                   what, u_scoreboard.model.parity.taken[table_id], par_table_name(table_id),
                   expected));
  end
endfunction

// Interrupt check after a table's first error, with its enable on or off, then W1C
task automatic par_irq_and_clear(yd_par_table_e table_id, string what);
  logic [31:0] data;
  if (err_irq !== 1'b1) fail($sformatf("%s: err_irq_o %b with %s set and enabled", what, err_irq,
                                       par_table_name(table_id)));
  reg_write(YD_REG_PARITY_IRQ_EN, 32'(YD_RST_PARITY_IRQ_EN) & ~(32'd1 << table_id));
  wait_cycles(2);
  if (err_irq !== 1'b0) fail($sformatf("%s: err_irq_o %b with the enable of %s off", what,
                                       err_irq, par_table_name(table_id)));
  reg_write(YD_REG_PARITY_IRQ_EN, 32'(YD_RST_PARITY_IRQ_EN));
  wait_cycles(2);
  if (err_irq !== 1'b1) fail($sformatf("%s: err_irq_o %b after the enable of %s came back", what,
                                       err_irq, par_table_name(table_id)));

  // A write of zero, and a write of one without its byte strobe, keep the bit
  reg_write(YD_REG_PARITY_STATUS, 32'd0);
  reg_write(YD_REG_PARITY_STATUS, 32'd1 << table_id, ~(4'd1 << (table_id / 8)));
  par_read(YD_REG_PARITY_STATUS, data);
  if (!data[table_id]) fail($sformatf("%s: status bit of %s cleared without a W1C", what,
                                      par_table_name(table_id)));
  reg_write(YD_REG_PARITY_STATUS, 32'd1 << table_id);
  wait_cycles(2);
  par_read(YD_REG_PARITY_STATUS, data);
  if (data != '0) fail($sformatf("%s: PARITY_STATUS %h after its W1C", what, data));
  if (err_irq !== 1'b0) fail($sformatf("%s: err_irq_o %b after the W1C", what, err_irq));
endtask

// ---------------------------------------------------------------------------
// Event counters
// ---------------------------------------------------------------------------

typedef struct {
  int unsigned k;
  longint      access;
  logic [31:0] data;
  logic        err;
} par_counter_read_t;

// Bounds on a restarted counter: counts through two cycles, taken when the restart is seen
longint unsigned par_base_low[YD_COUNTER_NUM];
longint unsigned par_base_high[YD_COUNTER_NUM];

// Check one counter read outside its failing window
function automatic void par_check_count(par_counter_read_t read, string what);
  longint unsigned now_count;
  if (read.err) begin
    fail($sformatf("%s: read of counter %0d in cycle %0d answered PSLVERR, expected data", what,
                   read.k, read.access));
  end
  if (!bus_exact(read.k)) return;
  now_count = bus_count_through(read.k, read.access - 1);
  if (32'(now_count - par_base_high[read.k]) <= read.data &&
      read.data <= 32'(now_count - par_base_low[read.k])) begin
    return;
  end
  fail($sformatf("%s: counter %0d read %0d in cycle %0d, expected %0d to %0d", what, read.k,
                 read.data, read.access, 32'(now_count - par_base_high[read.k]),
                 32'(now_count - par_base_low[read.k])));
endfunction

// One round: arm the counter flip, read a run of counters while the failing
// word waits for the sweep, then check every read against the restart
task automatic par_counter_round(int unsigned round, bit clear_first, bit irq_on, bit clear_counters,
                                 inout int unsigned errors_since_clear, inout int first_index,
                                 inout int unsigned hits);
  longint armed;
  longint taken;
  par_event_t report;
  par_counter_read_t reads[$];
  int unsigned start;
  string what;
  what = $sformatf("counter round %0d", round);

  if (clear_first) begin
    reg_write(YD_REG_PARITY_STATUS, 32'(1) << YD_PAR_EVENT_COUNTERS);
    errors_since_clear = 0;
    first_index = -1;
  end
  reg_write(YD_REG_PARITY_IRQ_EN, irq_on ? 32'(YD_RST_PARITY_IRQ_EN) :
                                           32'(YD_RST_PARITY_IRQ_EN) & ~(32'd1 << YD_PAR_EVENT_COUNTERS));

  // Arm and read a run of counters from a rotating start
  par_arm(YD_PAR_EVENT_COUNTERS, armed);
  par_wait_taken(YD_PAR_EVENT_COUNTERS, armed, what, taken);
  if (clear_counters) begin
    reg_write(YD_REG_COUNTER_CTRL, 32'd1);
    foreach (par_base_low[k]) begin
      par_base_low[k]  = 0;
      par_base_high[k] = 0;
    end
  end
  start = (round * 11) % YD_COUNTER_NUM;
  for (int i = 0; i < 10; i++) begin
    par_counter_read_t read;
    read.k = (start + i) % YD_COUNTER_NUM;
    apb_read(sys_lo_addr(read.k), read.data, read.err);
    read.access = apb_done_cycle;
    reads.push_back(read);
    @(negedge clk);
  end

  // A clear before the restart leaves a word never written, which reports nothing
  if (clear_counters) begin
    wait_cycles(150);
    if (par_reports_of(YD_PAR_EVENT_COUNTERS, taken) != 0) begin
      fail($sformatf("%s: a counter word cleared before its restart reported an error", what));
    end
    foreach (reads[i]) par_check_count(reads[i], what);
    return;
  end

  par_wait_report(YD_PAR_EVENT_COUNTERS, taken, what, report);
  if (report.cycle > taken + 65) begin
    fail($sformatf("%s: restart in cycle %0d, %0d cycles after the take, expected at most 65",
                   what, report.cycle, report.cycle - taken));
  end
  if (report.index >= YD_COUNTER_NUM) fail($sformatf("%s: report index %0d", what, report.index));

  // Failing reads lie between the take and the restart
  foreach (reads[i]) begin
    bit failing;
    failing = reads[i].k == report.index && reads[i].access > taken &&
        reads[i].access < report.cycle;
    if (failing) begin
      hits++;
      if (!reads[i].err || reads[i].data != '0) begin
        fail($sformatf(
             "%s: read of failing counter %0d in cycle %0d (take %0d, restart %0d) answered err %b data %h, expected PSLVERR with zero data",
             what, reads[i].k, reads[i].access, taken, report.cycle, reads[i].err, reads[i].data));
      end
      note($sformatf("%s: counter %0d failed its read in cycle %0d as expected", what, reads[i].k,
                     reads[i].access));
    end else begin
      if (reads[i].k == report.index && reads[i].access > report.cycle) begin
        par_base_low[reads[i].k]  = bus_count_through(reads[i].k, taken - 4);
        par_base_high[reads[i].k] = bus_count_through(reads[i].k, taken + 1);
      end
      par_check_count(reads[i], what);
    end
  end
  par_base_low[report.index]  = bus_count_through(report.index, taken - 4);
  par_base_high[report.index] = bus_count_through(report.index, taken + 1);

  // Status, first error and count from the rounds since the last clear
  errors_since_clear++;
  if (first_index < 0) first_index = report.index;
  wait_cycles(2);
  if (err_irq !== irq_on) fail($sformatf("%s: err_irq_o %b, expected %b", what, err_irq, irq_on));
  par_expect(what, YD_PAR_TABLES'(1) << YD_PAR_EVENT_COUNTERS, YD_PAR_EVENT_COUNTERS, first_index,
             errors_since_clear);
endtask

// The counters under traffic: each flip restarts one counter, a read of it
// before the restart answers PSLVERR, and the status, first error, count and
// interrupt follow the rounds
task automatic test_par_counters();
  yd_gen_cfg_t gen;
  int unsigned errors_since_clear;
  int first_index;
  int unsigned hits;
  int unsigned round;
  logic [31:0] data;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_EVENT_COUNTERS);
  begin_test(200_000);
  foreach (par_base_low[k]) begin
    par_base_low[k]  = 0;
    par_base_high[k] = 0;
  end
  par_expect("after reset", '0, 0, 0, 0);
  par_read(YD_REG_PARITY_INJECT, data);
  par_read(YD_REG_PARITY_IRQ_EN, data);
  if (data != 32'(YD_RST_PARITY_IRQ_EN)) fail($sformatf("PARITY_IRQ_EN reset value %h", data));

  // A record in most cycles, so that the record counter shows a restart
  gen = gen_cfg_default();
  gen.idle_pct = 5;
  u_obs.start_random(gen, 40_000, asid_now);

  errors_since_clear = 0;
  first_index = -1;
  hits = 0;
  round = 0;
  while (round < 40 && (round < 12 || hits < 4)) begin
    par_counter_round(round, round % 3 == 0, round % 2 == 0, round == 7, errors_since_clear,
                      first_index, hits);
    round++;
  end
  note($sformatf("%0d rounds, %0d reads met a failing counter word", round, hits));
  if (hits < 4) fail($sformatf("only %0d of %0d rounds read the failing word before its restart",
                               hits, round));

  // Interrupt enable and W1C on a set bit
  if (errors_since_clear == 0) begin
    longint armed;
    longint taken;
    par_event_t report;
    par_arm(YD_PAR_EVENT_COUNTERS, armed);
    par_wait_taken(YD_PAR_EVENT_COUNTERS, armed, "interrupt round", taken);
    par_wait_report(YD_PAR_EVENT_COUNTERS, taken, "interrupt round", report);
    wait_cycles(2);
  end
  reg_write(YD_REG_PARITY_IRQ_EN, 32'(YD_RST_PARITY_IRQ_EN));
  par_irq_and_clear(YD_PAR_EVENT_COUNTERS, "counters");

  // A table value of 19 or above arms nothing
  begin
    int unsigned takes;
    takes = par_take_log.size();
    reg_write(YD_REG_PARITY_INJECT, {1'b1, 26'd0, 5'd25});
    wait_cycles(200);
    if (par_take_log.size() != takes) fail("a flip armed for table 25 was taken");
    reg_write(YD_REG_PARITY_INJECT, 32'd0);
  end

  // Recovery: no error and no PSLVERR on any counter with no flip armed
  wait_sent(200);
  for (int k = 0; k < YD_COUNTER_NUM; k++) begin
    par_counter_read_t read;
    read.k = k;
    apb_read(sys_lo_addr(k), read.data, read.err);
    read.access = apb_done_cycle;
    par_check_count(read, "recovery");
    @(negedge clk);
  end
  par_expect("recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// No injection from random initial state
// ---------------------------------------------------------------------------

// Random traffic across resets, starting from the random register-file
// contents, must never report a parity error or answer PSLVERR on a counter
task automatic test_par_clean();
  yd_gen_cfg_t gen;
  bit done;
  logic [31:0] data;
  logic err;
  par_begin('0);
  begin_test(400_000);
  note($sformatf("register-file power-on signature %h", ups_power_on));
  for (int pass = 0; pass < 3; pass++) begin
    par_expect($sformatf("pass %0d after reset", pass), '0, 0, 0, 0);
    gen = gen_cfg_default();
    gen.streams = 16;
    gen.idle_pct = 20;
    gen.huge_pct = 10;
    gen.asid_permille = 1;
    gen.asids = 2;
    u_obs.start_random(gen, 15_000, asid_now);
    done = 1'b0;
    fork
      begin
        wait_sent(0);
        done = 1'b1;
      end
      begin
        while (!done) begin
          set_ready(($urandom % 3 == 0) ? 100 : $urandom % 100);
          wait_cycles(50 + $urandom % 800);
        end
      end
      begin
        while (!done) begin
          int unsigned k;
          k = $urandom % YD_COUNTER_NUM;
          apb_read(sys_lo_addr(k), data, err);
          if (err) fail($sformatf("pass %0d: read of counter %0d answered PSLVERR", pass, k));
          wait_cycles(20 + $urandom % 200);
        end
      end
    join
    set_ready(100);
    wait_cycles(300);
    for (int k = 0; k < YD_COUNTER_NUM; k++) begin
      apb_read(sys_lo_addr(k), data, err);
      if (err) fail($sformatf("pass %0d: read of counter %0d answered PSLVERR", pass, k));
      @(negedge clk);
    end
    par_expect($sformatf("pass %0d", pass), '0, 0, 0, 0);
    if (err_irq !== 1'b0) fail($sformatf("pass %0d: err_irq_o %b", pass, err_irq));
    note($sformatf("pass %0d: %0d records, %0d prefetches, no parity report", pass,
                   obs_log.size(), pf_log.size()));
    if (pass < 2) begin
      u_obs.clear();
      reset_block();
      u_scoreboard.set_no_backpressure(1'b1);
    end
  end
  if (par_report_log.size() != 0) fail($sformatf("%0d parity reports", par_report_log.size()));
endtask

// ---------------------------------------------------------------------------
// Stimulus with the stride engine alone
// ---------------------------------------------------------------------------

// A stride-1 PC at full confidence and a degree of 1, and a filler PC
yd_pc_t par_pc;
yd_pc_t par_filler_pc;
yd_line_t par_filler_line;

task automatic par_stride_setup(yd_line_t base);
  reg_write(YD_REG_EPOCH, 32'd255);
  reg_write(YD_REG_DEGREE, 32'd1);
  par_pc = pc_for_hash(10'h155, 0);
  par_filler_pc = pc_for_hash(10'h2aa, 1);
  par_filler_line = 50'h3_0000_0000;
  for (int i = 0; i < 4; i++) send(par_pc, line_add(base, i), 9);
  wait_sent(30);
endtask

// Push the shot's lines out of the intake history with 16 records of a PC
// whose strides are too long to generate
task automatic par_flush_history();
  for (int i = 0; i < 16; i++) begin
    par_filler_line = line_add(par_filler_line, 4096 + 64 * i);
    send(par_filler_pc, par_filler_line, 3);
  end
  wait_sent(20);
endtask

// Two records of the stride PC whose first candidate is target: the jump to
// target - 1 generates target, and the match after it generates target + 1
task automatic par_shot(yd_line_t target);
  send(par_pc, line_add(target, -1), 9);
  send(par_pc, target, 9);
  wait_sent(30);
endtask

function automatic int par_issues_of(yd_line_t line, longint from_cycle = 0);
  int count;
  count = 0;
  foreach (pf_log[i]) if (pf_log[i].req.line == line && pf_log[i].cycle >= from_cycle) count++;
  return count;
endfunction

function automatic int par_cands_of(yd_line_t line, longint from_cycle = 0);
  int count;
  count = 0;
  foreach (cand_log[i]) begin
    if (yd_model_pkg::cand_line(cand_log[i].cand) == line && cand_log[i].cycle >= from_cycle) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int unsigned par_sb_index(yd_line_t line);
  return 32'(line[0]) * YD_SB_SETS + 32'(line[5:1]);
endfunction

// ---------------------------------------------------------------------------
// Sandbox ways (P2)
// ---------------------------------------------------------------------------

// Cycle of the latest record of a line, or -1
function automatic longint par_record_cycle(yd_line_t line);
  for (int i = obs_log.size() - 1; i >= 0; i--) begin
    if (obs_log[i].obs.line == line) return obs_log[i].cycle;
  end
  return -1;
endfunction

// A queued line's way fails under backpressure. The demand of the line meets
// the failing confirmation copy while the way is pinned, which is a miss and
// reports in the next cycle. Every candidate of the set is then dropped as a
// hit while the way is pinned, the line issues once, and after its issue the
// next filter read of the set invalidates the way and reports the filter copy.
task automatic test_par_sandbox_ways();
  yd_line_t target;
  longint armed;
  longint taken;
  longint mark;
  longint demand_cycle;
  par_event_t report;
  int unsigned index;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_WAYS);
  begin_test(150_000);
  par_stride_setup(50'h40_0000);
  target = 50'h41_0020;
  index = par_sb_index(target);

  // Write the target's way with a flipped parity bit, pinned behind a closed port
  use_tokens(0);
  wait_cycles(4);
  par_arm(YD_PAR_SANDBOX_WAYS, armed);
  par_shot(target);
  par_model_took(YD_PAR_SANDBOX_WAYS, 1, "insert of the target");
  par_wait_taken(YD_PAR_SANDBOX_WAYS, armed, "insert of the target under backpressure", taken);

  // The shot's demand of the target finds the failing confirmation copy of the pinned way
  par_wait_report(YD_PAR_SANDBOX_WAYS, taken, "demand of the target while its way is pinned",
                  report);
  demand_cycle = par_record_cycle(target);
  if (demand_cycle < taken) fail("no record of the target after the take");
  // The sandbox registers its reports, so the compare of n+2 reports in n+3
  if (report.cycle != demand_cycle + 3) begin
    fail($sformatf("confirmation report in cycle %0d, expected the cycle after the compare of the demand, %0d",
                   report.cycle, demand_cycle + 3));
  end
  if (report.index != index) begin
    fail($sformatf("confirmation report index %0d, expected bank and set %0d", report.index,
                   index));
  end
  if (!u_scoreboard.model.sandbox.resident_pinned(target)) begin
    fail("the model does not hold the target's way valid and pinned after the confirmation report");
  end
  if (par_issues_of(target) != 0) fail("the target issued behind the closed port");
  par_match_model(YD_PAR_SANDBOX_WAYS, "confirmation copy of the pinned way");
  wait_cycles(4);
  par_expect("confirmation copy of the pinned way", YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_WAYS,
             YD_PAR_SANDBOX_WAYS, index, 1);
  if (err_irq !== 1'b1) fail($sformatf("err_irq_o %b after the confirmation report", err_irq));

  // The same line and another line of its set are dropped while the way is
  // pinned, and their demands find the way used, so nothing more is reported
  par_flush_history();
  mark = cycle;
  par_shot(target);
  par_shot(line_add(target, 64));
  if (par_reports_of(YD_PAR_SANDBOX_WAYS, mark) != 0) begin
    fail("the pinned failing way was reported again before its issue");
  end

  // Open the port: the target issues once, and the next read of its set reports the filter copy
  set_ready(100);
  wait_issue_idle();
  if (par_issues_of(target) != 1) begin
    fail($sformatf("target %h issued %0d times, expected once", target, par_issues_of(target)));
  end
  if (par_issues_of(line_add(target, 64)) != 0) begin
    fail($sformatf("line %h of the failing way's set was issued, expected a drop as a hit",
                   line_add(target, 64)));
  end
  if (par_reports_of(YD_PAR_SANDBOX_WAYS) != 1) begin
    fail($sformatf("%0d reports before the set was read again, expected the confirmation only",
                   par_reports_of(YD_PAR_SANDBOX_WAYS)));
  end
  mark = cycle;
  par_flush_history();
  par_shot(line_add(target, 128));
  par_wait_report(YD_PAR_SANDBOX_WAYS, mark, "filter read of the set after the target's issue",
                  report);
  if (report.index != index) begin
    fail($sformatf("filter report index %0d, expected bank and set %0d", report.index, index));
  end
  if (u_scoreboard.model.sandbox.resident(target)) begin
    fail("the model still holds the failing way valid after the filter report");
  end
  par_match_model(YD_PAR_SANDBOX_WAYS, "sandbox ways");
  wait_cycles(4);
  par_expect("sandbox ways", YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_WAYS, YD_PAR_SANDBOX_WAYS, index,
             2);
  par_irq_and_clear(YD_PAR_SANDBOX_WAYS, "sandbox ways");

  // Recovery: the set takes new lines again
  mark = cycle;
  par_flush_history();
  par_shot(line_add(target, 192));
  par_shot(line_add(target, 256));
  wait_issue_idle();
  if (par_issues_of(line_add(target, 192), mark) != 1 || par_issues_of(line_add(target, 256), mark) != 1) begin
    fail("the set of the failing way did not take new lines after its invalidation");
  end
  par_match_model(YD_PAR_SANDBOX_WAYS, "sandbox ways after recovery");
  par_expect("sandbox ways after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Replacement trees (P2)
// ---------------------------------------------------------------------------

// A tree write flipped while its set is full: the next victim is the first
// unpinned way, not the tree's choice, and the tree is rewritten
task automatic test_par_sandbox_tree();
  yd_line_t set_line[6];
  int unsigned recovery_order[4] = '{2, 3, 1, 0};
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_PLRU);
  begin_test(150_000);
  par_stride_setup(50'h50_0000);
  foreach (set_line[i]) set_line[i] = line_add(50'h51_0010, 64 * i);

  // Fill the four ways of the set and issue them
  for (int i = 0; i < 4; i++) par_shot(set_line[i]);
  wait_issue_idle();

  // With the port closed, the fifth line takes the tree's victim and writes the flipped tree
  use_tokens(0);
  wait_cycles(4);
  par_flush_history();
  par_arm(YD_PAR_SANDBOX_PLRU, armed);
  par_shot(set_line[4]);
  par_model_took(YD_PAR_SANDBOX_PLRU, 1, "insert into the full set");
  par_wait_taken(YD_PAR_SANDBOX_PLRU, armed, "insert into the full set", taken);

  // The sixth line reads the failing tree
  mark = cycle;
  par_shot(set_line[5]);
  par_wait_report(YD_PAR_SANDBOX_PLRU, mark, "candidate into the set with the failing tree", report);
  if (report.index != par_sb_index(set_line[0])) begin
    fail($sformatf("report index %0d, expected bank and set %0d", report.index,
                   par_sb_index(set_line[0])));
  end
  note($sformatf("failing tree: first unpinned way %0d, the tree would pick way %0d",
                 u_scoreboard.model.sandbox.tree_rule_way,
                 u_scoreboard.model.sandbox.tree_choice_way));
  par_match_model(YD_PAR_SANDBOX_PLRU, "replacement tree");
  wait_cycles(4);
  par_expect("replacement tree", YD_PAR_TABLES'(1) << YD_PAR_SANDBOX_PLRU, YD_PAR_SANDBOX_PLRU,
             par_sb_index(set_line[0]), 1);
  par_irq_and_clear(YD_PAR_SANDBOX_PLRU, "replacement tree");

  // Recovery. The fifth line took the tree's victim, way 0, and the failing
  // tree gave the sixth line the first unpinned way, 1, where the tree would
  // have given way 2. Lines 2 and 3 are therefore still resident and lines 0
  // and 1 are not. Candidates of lines 2 and 3 go first, because a duplicate
  // moves neither the ways nor the tree, and each must be dropped. Lines 1
  // and 0 then pass whichever ways their inserts take.
  set_ready(100);
  wait_issue_idle();
  for (int i = 0; i < 4; i++) begin
    if (u_scoreboard.model.sandbox.resident(set_line[i]) != (i >= 2)) begin
      fail($sformatf("line %0d of the set is %0s in the model after the failing tree", i,
                     i >= 2 ? "not resident" : "resident"));
    end
  end
  mark = cycle;
  par_flush_history();
  foreach (recovery_order[k]) par_shot(set_line[recovery_order[k]]);
  wait_issue_idle();
  foreach (recovery_order[k]) begin
    int i;
    i = recovery_order[k];
    if (par_cands_of(set_line[i], mark) != 1) begin
      fail($sformatf("line %0d of the set was a candidate %0d times after the failing tree",
                     i, par_cands_of(set_line[i], mark)));
    end
    if (par_issues_of(set_line[i], mark) != (i < 2 ? 1 : 0)) begin
      fail($sformatf("line %0d of the set issued %0d times after the failing tree, expected %0d",
                     i, par_issues_of(set_line[i], mark), i < 2 ? 1 : 0));
    end
  end
  par_match_model(YD_PAR_SANDBOX_PLRU, "replacement tree after recovery");
  par_expect("replacement tree after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Queue payload (P3)
// ---------------------------------------------------------------------------

// Walk a stride-4 run of records whose candidates each land one slot of the queue
task automatic par_queue_walk(inout yd_line_t line, input int unsigned records);
  for (int i = 0; i < int'(records); i++) begin
    line = line_add(line, 4);
    send(par_pc, line, 5);
  end
  wait_sent(30);
endtask

// A failing payload dropped by overflow frees its way unread, and a failing
// payload read for issue is dropped, counted and reported. Both lines are
// taken again afterwards.
task automatic test_par_queue_payload();
  yd_line_t walk;
  yd_line_t bad_line;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned drops_before;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_QUEUE_PAYLOAD);
  begin_test(200_000);
  reg_write(YD_REG_EPOCH, 32'd255);
  reg_write(YD_REG_DEGREE, 32'd1);
  par_pc = pc_for_hash(10'h0d3, 0);
  par_filler_pc = pc_for_hash(10'h2aa, 1);
  par_filler_line = 50'h3_0000_0000;
  walk = 50'h60_0000;

  // Fill the queue behind the closed port
  use_tokens(0);
  par_queue_walk(walk, 40);
  if (u_scoreboard.model.queue.entries.size() != YD_QUEUE_DEPTH) begin
    fail($sformatf("queue holds %0d entries in the model, expected %0d",
                   u_scoreboard.model.queue.entries.size(), YD_QUEUE_DEPTH));
  end

  // Round 1: the failing payload ages out through overflow drops
  par_arm(YD_PAR_QUEUE_PAYLOAD, armed);
  par_queue_walk(walk, 1);
  bad_line = line_add(walk, 4);
  par_model_took(YD_PAR_QUEUE_PAYLOAD, 1, "push into the full queue");
  par_wait_taken(YD_PAR_QUEUE_PAYLOAD, armed, "push into the full queue", taken);
  par_queue_walk(walk, YD_QUEUE_DEPTH + 8);
  if (par_reports_of(YD_PAR_QUEUE_PAYLOAD) != 0) fail("a payload dropped unread was reported");
  set_ready(100);
  wait_issue_idle();
  if (par_issues_of(bad_line) != 0) fail($sformatf("dropped line %h was issued", bad_line));

  // Its way was released, so its line is taken again
  mark = cycle;
  par_flush_history();
  send(par_pc, line_add(bad_line, -8), 5);
  send(par_pc, line_add(bad_line, -4), 5);
  wait_sent(30);
  wait_issue_idle();
  if (par_issues_of(bad_line, mark) != 1) begin
    fail($sformatf("line %h of the payload dropped by overflow was not taken again", bad_line));
  end

  // Round 2: the failing payload is read for issue
  use_tokens(0);
  walk = line_add(walk, 4096);
  par_flush_history();
  par_queue_walk(walk, 12);
  par_arm(YD_PAR_QUEUE_PAYLOAD, armed);
  par_queue_walk(walk, 1);
  bad_line = line_add(walk, 4);
  par_model_took(YD_PAR_QUEUE_PAYLOAD, 2, "push behind a closed port");
  par_wait_taken(YD_PAR_QUEUE_PAYLOAD, armed, "push behind a closed port", taken);
  par_queue_walk(walk, 4);
  drops_before = u_scoreboard.events["queue drop for a failing payload"];
  mark = cycle;
  set_ready(100);
  par_wait_report(YD_PAR_QUEUE_PAYLOAD, mark, "issue of the failing payload", report);
  wait_issue_idle();
  if (par_issues_of(bad_line) != 0) fail($sformatf("failing payload of line %h was issued", bad_line));
  if (u_scoreboard.events["queue drop for a failing payload"] != drops_before + 1) begin
    fail("the model saw no drop of the failing payload");
  end
  par_match_model(YD_PAR_QUEUE_PAYLOAD, "queue payload");
  par_expect("queue payload", YD_PAR_TABLES'(1) << YD_PAR_QUEUE_PAYLOAD, YD_PAR_QUEUE_PAYLOAD,
             u_scoreboard.model.parity.reports[0].index, 1);
  par_irq_and_clear(YD_PAR_QUEUE_PAYLOAD, "queue payload");

  // Recovery: the dropped line's way is free and its line issues
  mark = cycle;
  par_flush_history();
  send(par_pc, line_add(bad_line, -8), 5);
  send(par_pc, line_add(bad_line, -4), 5);
  wait_sent(30);
  wait_issue_idle();
  if (par_issues_of(bad_line, mark) != 1) begin
    fail($sformatf("line %h of the failing payload was not taken again", bad_line));
  end
  par_expect("queue payload after recovery", '0, 0, 0, 0);
endtask

// ---------------------------------------------------------------------------
// Allocation states, stride table and stride jobs
// ---------------------------------------------------------------------------

// An epoch result that makes the PC IA is written with a flipped bit: the next
// demand of the PC is routed as a miss allocation, and the PC trains again
task automatic test_par_alloc_state();
  yd_pc_t pc;
  yd_line_t line;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int allocs;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_ALLOC_STATE);
  begin_test(200_000);
  pc = pc_for_hash(10'h1a7, 0);
  line = 50'h70_0000;
  set_epoch_len(16);
  par_arm(YD_PAR_ALLOC_STATE, armed);
  train_to_ia(pc, line, 1, 0);
  par_model_took(YD_PAR_ALLOC_STATE, 1, "epoch result of the training PC");
  par_wait_taken(YD_PAR_ALLOC_STATE, armed, "epoch result of the training PC", taken);

  // The next demand reads the failing entry
  mark = cycle;
  allocs = count_updates(pc_fold(pc), YD_UPD_ALLOC);
  line = line_add(line, 1);
  send(pc, line, 9);
  wait_sent(20);
  par_wait_report(YD_PAR_ALLOC_STATE, mark, "demand of the IA PC", report);
  if (report.index != 32'(pc_fold(pc)[YD_ALLOC_SET_W-1:0])) begin
    fail($sformatf("report index %0d, expected set %0d", report.index,
                   pc_fold(pc)[YD_ALLOC_SET_W-1:0]));
  end
  if (count_updates(pc_fold(pc), YD_UPD_ALLOC) != allocs + 1) begin
    fail("the demand of the failing entry was not routed as a miss allocation");
  end
  if (state_of(pc_fold(pc), YD_ENG_STRIDE) != YD_ST_UI) fail("the failing entry kept its IA state");
  par_match_model(YD_PAR_ALLOC_STATE, "allocation states");
  par_expect("allocation states", YD_PAR_TABLES'(1) << YD_PAR_ALLOC_STATE, YD_PAR_ALLOC_STATE,
             report.index, 1);
  par_irq_and_clear(YD_PAR_ALLOC_STATE, "allocation states");

  // Recovery: the miss allocation restarted the PC's counts, so each batch of
  // 16 demands closes one epoch, and the PC qualifies again as the model says
  train_to_ia(pc, line, 1, 0);
  begin
    int entry;
    yd_state_e model_state;
    entry = u_scoreboard.model.alloc.find(pc_fold(pc));
    if (entry < 0) fail("the model holds no entry for the PC after recovery");
    model_state = u_scoreboard.model.alloc.state[entry][YD_ENG_STRIDE];
    if (model_state != state_of(pc_fold(pc), YD_ENG_STRIDE)) begin
      fail($sformatf("stride state %s after recovery, the model holds %s",
                     state_text(state_of(pc_fold(pc), YD_ENG_STRIDE)), state_text(model_state)));
    end
  end
  par_match_model(YD_PAR_ALLOC_STATE, "allocation states after recovery");
  par_expect("allocation states after recovery", '0, 0, 0, 0);
endtask

// A training write of a confident entry takes the flip: the next demand finds
// the entry invalid and claims it, with no candidate, and confidence builds again
task automatic test_par_stride_table();
  yd_line_t line;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  int unsigned cands_before;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_STRIDE_TABLE);
  begin_test(100_000);
  par_stride_setup(50'h80_0000);
  line = line_add(50'h80_0000, 3);
  par_arm(YD_PAR_STRIDE_TABLE, armed);
  line = line_add(line, 1);
  send(par_pc, line, 9);
  wait_sent(20);
  par_model_took(YD_PAR_STRIDE_TABLE, 1, "training write of the confident entry");
  par_wait_taken(YD_PAR_STRIDE_TABLE, armed, "training write of the confident entry", taken);

  mark = cycle;
  cands_before = cand_log.size();
  line = line_add(line, 1);
  send(par_pc, line, 9);
  wait_sent(20);
  par_wait_report(YD_PAR_STRIDE_TABLE, mark, "demand of the failing entry", report);
  if (report.index != 32'(pc_fold(par_pc)[6:0])) begin
    fail($sformatf("report index %0d, expected entry %0d", report.index, pc_fold(par_pc)[6:0]));
  end
  if (cand_log.size() != cands_before) fail("a candidate came from the failing entry");
  par_match_model(YD_PAR_STRIDE_TABLE, "stride table");
  par_expect("stride table", YD_PAR_TABLES'(1) << YD_PAR_STRIDE_TABLE, YD_PAR_STRIDE_TABLE,
             report.index, 1);
  par_irq_and_clear(YD_PAR_STRIDE_TABLE, "stride table");

  // Recovery: two more matches bring candidates back
  cands_before = cand_log.size();
  for (int i = 0; i < 4; i++) begin
    line = line_add(line, 1);
    send(par_pc, line, 9);
  end
  wait_sent(20);
  if (cand_log.size() == cands_before) fail("the claimed entry gave no candidate after recovery");
  par_expect("stride table after recovery", '0, 0, 0, 0);
endtask

function automatic int unsigned par_stride_cands_of(yd_line_t trigger, longint from_cycle);
  int unsigned count;
  count = 0;
  foreach (cand_log[i]) begin
    if (cand_log[i].cand.trigger == trigger && cand_log[i].cycle >= from_cycle) count++;
  end
  return count;
endfunction

function automatic int unsigned par_train_drops_from(longint from_cycle);
  int unsigned count;
  count = 0;
  foreach (train_drop_log[i]) if (train_drop_log[i] >= from_cycle) count++;
  return count;
endfunction

// A job that finds the engine idle goes straight to the output and leaves the
// flip armed. A job pushed one candidate before the end of the running job
// takes the flip but starts from the bypass register, so it is not checked.
// A job that waits longer takes the next flip, and is dropped with a report
// and a training drop pulse when it comes to the head.
task automatic test_par_stride_wait();
  yd_line_t line;
  yd_line_t lost;
  longint armed;
  longint taken;
  longint mark;
  par_event_t report;
  logic [31:0] data;
  longint unsigned drops_before;
  longint unsigned drops_after;
  par_begin(YD_PAR_TABLES'(1) << YD_PAR_STRIDE_WAIT);
  begin_test(100_000);
  par_stride_setup(50'h90_0000);
  reg_write(YD_REG_DEGREE, 32'd9);
  line = line_add(50'h90_0000, 3);

  // Run a job of nine candidates, then arm the flip
  line = line_add(line, 1);
  send(par_pc, line, 0);
  wait_sent(0);
  wait_cycles(1);
  par_arm(YD_PAR_STRIDE_WAIT, armed);

  // Send a demand once the engine is idle. Its job of one candidate goes
  // straight to the output, so nothing is written into the wait file.
  mark = cycle;
  line = line_add(line, 1);
  send(par_pc, line, 20);
  wait_sent(40);
  note("idle engine: checking that the flip stays armed");
  if (par_take_log.size() != 0) begin
    fail($sformatf("a job loaded straight into the idle output took the flip in cycle %0d",
                   par_take_log[0].cycle));
  end
  par_model_took(YD_PAR_STRIDE_WAIT, 0, "job loaded straight into the idle output");
  par_read(YD_REG_PARITY_INJECT, data);
  if (data != {1'b1, 26'd0, 5'(YD_PAR_STRIDE_WAIT)}) begin
    fail($sformatf("PARITY_INJECT reads %h after a job that bypassed the wait file", data));
  end
  if (par_stride_cands_of(line, mark) != 1 || par_issues_of(line_add(line, 9), mark) != 1) begin
    fail($sformatf("job of %h pushed %0d candidates and issued line %h %0d times, expected 1 and 1",
                   line, par_stride_cands_of(line, mark), line_add(line, 9),
                   par_issues_of(line_add(line, 9), mark)));
  end
  if (par_report_log.size() != 0) fail("a report came from a job that bypassed the wait file");

  // Jump to the next page, which keeps the stride and starts a job of nine
  // candidates. The next line comes eight cycles later, while the eighth
  // candidate is on the output, so its job is written into the wait file and
  // popped in the next cycle from the bypass register.
  mark = cycle;
  line = 50'h90_0040;
  send(par_pc, line, 0);
  line = line_add(line, 1);
  send(par_pc, line, 7);
  wait_sent(40);
  note("bypass register: checking the take and the unchecked job");
  par_model_took(YD_PAR_STRIDE_WAIT, 1, "job written into the wait file behind a running job");
  par_wait_taken(YD_PAR_STRIDE_WAIT, armed, "job written into the wait file behind a running job",
                 taken);
  if (par_stride_cands_of(line, mark) != 1 || par_issues_of(line_add(line, 9), mark) != 1) begin
    fail($sformatf("bypass job of %h pushed %0d candidates and issued line %h %0d times, expected 1 and 1",
                   line, par_stride_cands_of(line, mark), line_add(line, 9),
                   par_issues_of(line_add(line, 9), mark)));
  end
  if (par_report_log.size() != 0) fail("a report came from a job taken from the bypass register");
  if (par_train_drops_from(mark) != 0) fail("a training drop pulse came from the bypass register");
  par_expect("bypass register", '0, 0, 0, 0);

  // Jump to the next page again and send the next line at once, so its job
  // of one candidate (line + 9) waits behind the job of nine
  read_event_counter(YD_CNT_TRAIN_DROP + YD_ENG_STRIDE, drops_before);
  par_arm(YD_PAR_STRIDE_WAIT, armed);
  mark = cycle;
  line = 50'h90_0080;
  send(par_pc, line, 0);
  line = line_add(line, 1);
  lost = line_add(line, 9);
  send(par_pc, line, 0);
  wait_sent(40);
  note("waiting job: checking the take, the drop and its report");
  par_model_took(YD_PAR_STRIDE_WAIT, 2, "job waiting behind a running job");
  par_wait_taken(YD_PAR_STRIDE_WAIT, armed, "job waiting behind a running job", taken);
  par_wait_report(YD_PAR_STRIDE_WAIT, taken, "head read of the waiting job", report);
  if (u_scoreboard.model.stride.par_jobs_dropped != 1) begin
    fail($sformatf("the model dropped %0d waiting jobs, expected 1",
                   u_scoreboard.model.stride.par_jobs_dropped));
  end

  // The second write into the wait file since reset goes to slot 1
  if (report.index != 1) fail($sformatf("report index %0d, expected slot 1", report.index));
  if (par_stride_cands_of(line_add(line, -1), mark) != 9) begin
    fail($sformatf("the running job pushed %0d candidates, expected 9",
                   par_stride_cands_of(line_add(line, -1), mark)));
  end
  if (par_stride_cands_of(line, mark) != 0 || par_issues_of(lost, mark) != 0) begin
    fail($sformatf("the failing job pushed %0d candidates and line %h issued %0d times",
                   par_stride_cands_of(line, mark), lost, par_issues_of(lost, mark)));
  end
  if (par_train_drops_from(mark) != 1 || train_drop_log[$] != report.cycle) begin
    fail($sformatf("%0d training drop pulses from cycle %0d, expected one in cycle %0d",
                   par_train_drops_from(mark), mark, report.cycle));
  end
  read_event_counter(YD_CNT_TRAIN_DROP + YD_ENG_STRIDE, drops_after);
  if (drops_after != drops_before + 1) begin
    fail($sformatf("TRAIN_DROP1 went from %0d to %0d, expected one count for the dropped job",
                   drops_before, drops_after));
  end
  par_match_model(YD_PAR_STRIDE_WAIT, "stride jobs");
  par_expect("stride jobs", YD_PAR_TABLES'(1) << YD_PAR_STRIDE_WAIT, YD_PAR_STRIDE_WAIT,
             report.index, 1);
  par_irq_and_clear(YD_PAR_STRIDE_WAIT, "stride jobs");

  // Recovery: the next demands each push their candidate
  mark = cycle;
  for (int i = 0; i < 4; i++) begin
    line = line_add(line, 1);
    send(par_pc, line, 12);
  end
  wait_sent(40);
  note("recovery: checking the candidates of the next demands");
  if (cand_log.size() == 0 || cand_log[$].cycle < mark) fail("no candidate after recovery");
  if (par_issues_of(line_add(line, 9), mark) != 1) begin
    fail($sformatf("line %h of the last demand issued %0d times, expected once", line_add(line, 9),
                   par_issues_of(line_add(line, 9), mark)));
  end
  par_match_model(YD_PAR_STRIDE_WAIT, "stride jobs after recovery");
  par_expect("stride jobs after recovery", '0, 0, 0, 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

`YD_TOP_TEST("top_par_counters", test_par_counters)
`YD_TOP_TEST("top_par_clean", test_par_clean)
`YD_TOP_TEST("top_par_sandbox_ways", test_par_sandbox_ways)
`YD_TOP_TEST("top_par_sandbox_tree", test_par_sandbox_tree)
`YD_TOP_TEST("top_par_queue_payload", test_par_queue_payload)
`YD_TOP_TEST("top_par_alloc_state", test_par_alloc_state)
`YD_TOP_TEST("top_par_stride_table", test_par_stride_table)
`YD_TOP_TEST("top_par_stride_wait", test_par_stride_wait)
