// Register block unit test
// Plusargs: +SEED=<n> seeds the random traffic (default 1), +TRANSFERS=<n> sets its length (default 20000).

module tb_regs;

  import yd_pkg::*;

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned MaxWaits = 8;
  localparam time HalfPeriod = 5ns;

  // Register table, kept apart from the design's package
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrThresh = 12'h008;
  localparam logic [11:0] AddrDegree = 12'h00C;
  localparam logic [11:0] AddrEpoch = 12'h010;
  localparam logic [11:0] AddrDead = 12'h014;
  localparam logic [11:0] AddrCongestion = 12'h018;
  localparam logic [11:0] AddrThrottle = 12'h01C;
  localparam logic [11:0] AddrStatus = 12'h020;
  localparam logic [11:0] AddrCounterCtrl = 12'h024;
  localparam logic [11:0] AddrParStatus = 12'h028;
  localparam logic [11:0] AddrParError = 12'h02C;
  localparam logic [11:0] AddrParIrqEn = 12'h030;
  localparam logic [11:0] AddrParInject = 12'h034;
  localparam logic [11:0] AddrThrottleState0 = 12'h040;
  localparam logic [11:0] AddrThrottleState3 = 12'h04C;
  localparam logic [11:0] AddrCounterFirst = 12'h100;
  localparam logic [11:0] AddrCounterLast = 12'h1FC;
  localparam logic [31:0] IdValue = {16'h5944, 16'h0100};

  localparam int NumMapped = 18;
  localparam logic [11:0] MappedAddr[NumMapped] = '{
      AddrId,
      AddrCtrl,
      AddrThresh,
      AddrDegree,
      AddrEpoch,
      AddrDead,
      AddrCongestion,
      AddrThrottle,
      AddrStatus,
      AddrCounterCtrl,
      AddrParStatus,
      AddrParError,
      AddrParIrqEn,
      AddrParInject,
      12'h040,
      12'h044,
      12'h048,
      12'h04C
  };

  // Event counters as the register map lists them
  localparam int NumCounters = 32;
  localparam int CounterBits = 48;
  localparam int CntActivity = 8;
  localparam int CntTrainDrop = 12;
  localparam int CntIssued = 16;
  localparam int CntConfirmed = 20;
  // Parity tables as the register map lists them
  localparam int NumTables = 19;
  localparam int TableCounters = 18;
  localparam logic [31:0] TablesMask = 32'h0007_FFFF;
  localparam logic [31:0] InjectArm = 32'h8000_0000;
  localparam int NumWritable = 8;
  localparam logic [11:0] WritableAddr[NumWritable] = '{
      AddrCounterCtrl,
      AddrCtrl,
      AddrThresh,
      AddrDegree,
      AddrEpoch,
      AddrDead,
      AddrCongestion,
      AddrThrottle
  };

  logic                       clk;
  logic                       rst_n;
  logic                       test_en;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic                [11:0] paddr;
  logic                [31:0] pwdata;
  logic                [ 3:0] pstrb;
  logic                [ 2:0] pprot;
  logic                       pready;
  logic                [31:0] prdata;
  logic                       pslverr;
  logic                       md_tag_error;
  yd_cfg_t                    cfg;
  logic                       flush_active;
  yd_event_strobes_t          strobes;
  yd_throttle_status_t        throttle_status;
  int unsigned                event_mode;
  yd_par_errors_t             par_error;
  yd_par_inject_t             par_taken;
  yd_par_inject_t             par_inject;
  logic                       err_irq;
  int unsigned                par_mode;

  // Parity model: status, first error, count, enables, injection, and the
  // counter words stored with a flipped parity bit
  logic                [18:0] model_par_status;
  logic                [ 4:0] model_par_table;
  logic                [ 7:0] model_par_index;
  logic                [15:0] model_par_count;
  logic                [18:0] model_irq_en;
  logic                       model_irq;
  logic                [ 4:0] model_inject_table;
  logic                       model_inject_armed;
  logic                [18:0] model_par_clear;
  logic                       model_inject_write;
  logic                [31:0] model_inject_wdata;
  logic                [ 3:0] model_inject_strb;
  logic                [31:0] model_inject_merged;
  logic                       model_fail            [NumCounters];
  longint unsigned            model_word            [NumCounters];
  int unsigned                checked_par_cycles;
  int unsigned                par_reports;
  int unsigned                counter_restarts;
  int unsigned                failing_reads_checked;
  int unsigned                held_error_writes;

  // Counter model: counts up to two cycles back, and the steps of last cycle
  longint unsigned            model_count           [NumCounters];
  longint unsigned            model_pending         [NumCounters];
  logic                       model_clear;
  logic                       model_latch_valid;
  int unsigned                model_latch_index;
  logic                [15:0] model_latch_hi;
  int unsigned                checked_counter_reads;
  int unsigned                scan_cycles;
  int unsigned                held_write_reads;

  int unsigned                errors;
  int unsigned                checked_reads;
  int unsigned                checked_writes;
  int unsigned                checked_errors;
  int unsigned                checked_reset_cycles;
  int unsigned                aborted_transfers;
  logic                       monitor_on;
  realtime                    reset_fall_time;
  realtime                    last_sample_time;
  longint unsigned            cycle;
  longint unsigned            access_cycle;

  // Transfer seen by the monitor, from its first access cycle to PREADY
  logic                       mon_busy;
  int unsigned                mon_age;
  int unsigned                mon_waits;
  logic                       mon_error;
  logic                [31:0] mon_data;
  int unsigned                checked_wait_states;

  // Bus of the previous cycle, which the scan enable loads into every word
  logic                [11:0] prev_paddr;
  logic                [31:0] prev_pwdata;
  logic                [ 3:0] prev_pstrb;

  // Model images
  logic                [31:0] model_ctrl;
  logic                [31:0] model_thresh;
  logic                [31:0] model_degree;
  logic                [31:0] model_epoch;
  logic                [31:0] model_dead;
  logic                [31:0] model_congestion;
  logic                [31:0] model_throttle;
  logic                [31:0] model_status;

  yd_regs u_regs (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .test_en_i         (test_en),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .pready_o          (pready),
      .prdata_o          (prdata),
      .pslverr_o         (pslverr),
      .md_tag_error_i    (md_tag_error),
      .flush_active_i    (flush_active),
      .strobes_i         (strobes),
      .throttle_i        (throttle_status),
      .par_error_i       (par_error[YD_PAR_UNIT_TABLES-1:0]),
      .par_inject_taken_i(par_taken[YD_PAR_UNIT_TABLES-1:0]),
      .par_inject_o      (par_inject),
      .err_irq_o         (err_irq),
      .cfg_o             (cfg)
  );

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Drive event strobes, throttle state and the flush flag after each edge
  initial begin
    forever begin
      @(posedge clk);
      #1ns;
      case (event_mode)
        0: strobes = '0;
        1:
        strobes = yd_event_strobes_t'({$urandom(), $urandom(), $urandom()} &
                                      {$urandom(), $urandom(), $urandom()} &
                                      {$urandom(), $urandom(), $urandom()});
        2: strobes = '1;
        default: strobes = yd_event_strobes_t'({$urandom(), $urandom(), $urandom()});
      endcase
      // Keep the page cut within the two engines' largest sum
      if (strobes.page_drop > yd_page_cut_t'(YD_PAGE_CUT_MAX)) begin
        strobes.page_drop = yd_page_cut_t'(YD_PAGE_CUT_MAX);
      end
      if (event_mode >= 3) begin
        throttle_status = yd_throttle_status_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        flush_active = 1'($urandom_range(0, 1));
      end
      if (par_mode != 0) begin
        drive_parity();
      end
    end
  end

  // Drive the reports and takes of the units outside the block. A report in
  // slot t names table t, and a take only answers a request. The event
  // counters' slot carries noise, which the block must ignore.
  function automatic void drive_parity();
    for (int t = 0; t < NumTables; t++) begin
      par_error[t] = yd_par_error_t'($urandom());
      case (par_mode)
        1: par_error[t].valid = $urandom_range(0, 199) == 0;
        2: par_error[t].valid = 1'b1;
        default: par_error[t].valid = 1'b0;
      endcase
      if (t != TableCounters) begin
        par_error[t].table_id = yd_par_table_e'(t);
      end
      par_taken[t] = par_inject[t] && $urandom_range(0, 3) == 0;
    end
  endfunction

  // Count the cycles
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  // Stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_regs: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  task automatic check(logic condition, string what);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: %s", $time, what);
      end
    end
  endtask

  // Reference model of the register map

  function automatic logic [31:0] clamp_range(logic [31:0] value, int unsigned low,
                                              int unsigned high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic void model_reset();
    model_ctrl       = (32'd1 << 5) | 32'hF;
    model_thresh     = (32'd13 << 16) | 32'd192;
    model_degree     = 32'd3;
    model_epoch      = 32'd100;
    model_dead       = 32'd150;
    model_congestion = (32'd2 << 16) | (32'd3 << 12) | (32'd6 << 8) | (32'd9 << 4) | 32'd9;
    model_throttle   = (32'd64 << 8) | 32'd64;
    model_status     = 32'd0;
    foreach (model_count[k]) begin
      model_count[k]   = 0;
      model_pending[k] = 0;
    end
    model_clear        = 1'b0;
    model_latch_valid  = 1'b0;
    model_par_status   = '0;
    model_par_table    = '0;
    model_par_index    = '0;
    model_par_count    = '0;
    model_irq_en       = 19'h7_FFFF;
    model_irq          = 1'b0;
    model_inject_table = '0;
    model_inject_armed = 1'b0;
    model_par_clear    = '0;
    model_inject_write = 1'b0;
    foreach (model_fail[k]) model_fail[k] = 1'b0;
    foreach (model_word[k]) model_word[k] = 0;
  endfunction

  // Fold one cycle of unit strobes into per-counter steps, as the event table
  // lists them. A record is any of a demand, a suppression and a flush drop,
  // the spatial engine's training drops add its pattern update drops, a
  // confirmation counts for its engine, and the tag error is the port's.
  function automatic void event_steps(yd_event_strobes_t ev, logic tag_error,
                                      output longint unsigned steps[NumCounters]);
    foreach (steps[k]) steps[k] = 0;
    steps[0] = 64'(ev.demand || ev.suppressed || ev.flush_drop);
    steps[1] = 64'(ev.demand);
    steps[2] = 64'(ev.suppressed);
    steps[3] = 64'(ev.flush_drop);
    steps[4] = 64'(ev.alloc_miss);
    steps[5] = 64'(ev.dead_reset);
    steps[6] = 64'(ev.epoch_close);
    steps[7] = 64'(ev.epoch_postponed);
    for (int e = 0; e < 4; e++) begin
      steps[CntActivity+e] = 64'(ev.activity[e]);
      steps[CntTrainDrop+e] = 64'(ev.train_drop[e]) + ((e == 2) ? 64'(ev.update_drop) : 64'd0);
      steps[CntIssued+e] = 64'(ev.issued[e]);
      steps[CntConfirmed+e] = 64'(ev.confirm.valid && int'(ev.confirm.engine) == e);
      steps[24] += 64'(ev.fifo_drop[e]);
      steps[26] += 64'(ev.fb_late[e]);
      steps[27] += 64'(ev.fb_unused[e]);
      steps[30] += 64'(ev.queue_drop[e]);
    end
    steps[25] = 64'(ev.page_drop);
    steps[28] = 64'(ev.filter_dup);
    steps[29] = 64'(ev.filter_pinned);
    steps[31] = 64'(tag_error);
  endfunction

  function automatic logic model_counter_space(logic [11:0] addr);
    return addr >= AddrCounterFirst && addr <= (AddrCounterLast | 12'h003);
  endfunction

  // Count of the events up to the cycle before the sample
  function automatic longint unsigned model_counter_value(int unsigned index);
    return (model_count[index] + model_pending[index]) & ((64'd1 << CounterBits) - 1);
  endfunction

  function automatic logic [31:0] model_counter_image(logic [11:0] addr);
    int unsigned     index = int'(addr[7:3]);
    longint unsigned value = model_counter_value(index);
    if (!addr[2]) begin
      return value[31:0];
    end
    if (model_latch_valid && model_latch_index == index) begin
      return {16'd0, model_latch_hi};
    end
    return {16'd0, value[47:32]};
  endfunction

  function automatic logic [31:0] model_throttle_image(int unsigned engine);
    return {
      4'd0,
      throttle_status.cap[engine],
      throttle_status.window_late[engine],
      throttle_status.window_unused[engine],
      throttle_status.window_issued[engine]
    };
  endfunction

  // Move the counter model on by one cycle
  function automatic void model_count_cycle();
    longint unsigned steps[NumCounters];
    event_steps(strobes, md_tag_error, steps);
    foreach (model_count[k]) begin
      if (model_clear) begin
        model_count[k] = 0;
      end else begin
        model_count[k] += model_pending[k];
      end
      model_pending[k] = steps[k];
    end
    if (model_clear) begin
      model_latch_valid = 1'b0;
    end
    model_clear = 1'b0;
  endfunction

  function automatic logic model_mapped(logic [11:0] addr);
    logic [11:0] word = addr & ~12'h003;
    if (model_counter_space(addr)) begin
      return 1'b1;
    end
    foreach (MappedAddr[i]) begin
      if (MappedAddr[i] == word) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_image(logic [11:0] addr);
    case (addr & ~12'h003)
      AddrId: return IdValue;
      AddrCtrl: return model_ctrl;
      AddrThresh: return model_thresh;
      AddrDegree: return model_degree;
      AddrEpoch: return model_epoch;
      AddrDead: return model_dead;
      AddrCongestion: return model_congestion;
      AddrThrottle: return model_throttle;
      AddrStatus: return model_status | (32'(flush_active) << 1);
      AddrCounterCtrl: return 32'd0;
      AddrParStatus: return 32'(model_par_status);
      AddrParError: return {model_par_count, 3'd0, model_par_table, model_par_index};
      AddrParIrqEn: return 32'(model_irq_en);
      AddrParInject: return {model_inject_armed, 26'd0, model_inject_table};
      12'h040: return model_throttle_image(0);
      12'h044: return model_throttle_image(1);
      12'h048: return model_throttle_image(2);
      12'h04C: return model_throttle_image(3);
      default: return model_counter_space(addr) ? model_counter_image(addr) : 32'd0;
    endcase
  endfunction

  function automatic logic model_error(logic write, logic [11:0] addr);
    if (!model_mapped(addr)) begin
      return 1'b1;
    end
    return write && ((addr & ~12'h003) == AddrId || (addr & ~12'h003) == AddrParError ||
        model_counter_space(
        addr
    ) || ((addr & ~12'h003) >= AddrThrottleState0 && (addr & ~12'h003) <= AddrThrottleState3));
  endfunction

  // Merge write data into the image of a register; the counter window has none
  function automatic logic [31:0] model_merge(logic [11:0] addr, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] lanes;
    logic [31:0] image;
    for (int lane = 0; lane < 4; lane++) begin
      lanes[8*lane+:8] = {8{strb[lane]}};
    end
    image = model_counter_space(addr) ? 32'd0 : model_image(addr);
    return (image & ~lanes) | (data & lanes);
  endfunction

  // Apply a completed write; STATUS set by the error pulse is applied afterwards
  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    model_store(addr, model_merge(addr, data, strb), data, strb);
  endfunction

  function automatic void model_store(logic [11:0] addr, logic [31:0] merged, logic [31:0] data,
                                      logic [3:0] strb);
    logic [31:0] field[4];
    case (addr & ~12'h003)
      AddrCtrl: model_ctrl = merged & 32'h7F;
      AddrThresh: begin
        field[0] = clamp_range(32'(merged[8:0]), 0, 256);
        field[1] = clamp_range(32'(merged[24:16]), 0, 256);
        model_thresh = (field[1] << 16) | field[0];
      end
      AddrDegree: model_degree = clamp_range(32'(merged[3:0]), 1, 9);
      AddrEpoch: model_epoch = clamp_range(32'(merged[7:0]), 16, 255);
      AddrDead: model_dead = clamp_range(32'(merged[7:0]), 1, 255);
      AddrCongestion: begin
        for (int level = 0; level < 4; level++) begin
          field[level] = clamp_range(32'(merged[4*level+:4]), 1, 9);
        end
        model_congestion = (32'(merged[17:16]) << 16) | (field[3] << 12) | (field[2] << 8) |
                           (field[1] << 4) | field[0];
      end
      AddrThrottle: model_throttle = merged & 32'hFFFF;
      AddrStatus: begin
        if (strb[0] && data[0]) begin
          model_status = 32'd0;
        end
      end
      AddrCounterCtrl: begin
        if (strb[0] && data[0]) begin
          model_clear = 1'b1;
        end
      end
      AddrParStatus: begin
        for (int b = 0; b < NumTables; b++) begin
          model_par_clear[b] = strb[b/8] && data[b];
        end
      end
      AddrParIrqEn: model_irq_en = merged[18:0];
      AddrParInject: begin
        model_inject_write  = 1'b1;
        model_inject_wdata  = data;
        model_inject_strb   = strb;
        model_inject_merged = merged;
      end
      default: begin
      end
    endcase
  endfunction

  function automatic yd_cfg_t model_cfg();
    yd_cfg_t expected;
    expected.engine_en      = model_ctrl[3:0];
    expected.bypass         = model_ctrl[4];
    expected.flush_en       = model_ctrl[5];
    expected.clock_force    = model_ctrl[6];
    expected.pb             = model_thresh[8:0];
    expected.db             = model_thresh[24:16];
    expected.cons_degree    = model_degree[3:0];
    expected.epoch_len      = model_epoch[7:0];
    expected.dead_threshold = model_dead[7:0];
    for (int level = 0; level < 4; level++) begin
      expected.congestion_clamp[level] = model_congestion[4*level+:4];
    end
    expected.llc_threshold   = model_congestion[17:16];
    expected.throttle_window = model_throttle[7:0];
    expected.throttle_unused = model_throttle[15:8];
    return expected;
  endfunction

  // Bus monitor

  // Inputs change just after the rising edge and the monitor samples just before the
  // next one, so it sees what the edge will take, including a reset asserted mid-cycle.
  localparam realtime SampleOffset = 2 * HalfPeriod - 100ps;

  always @(negedge rst_n) begin
    reset_fall_time <= $realtime;
  end

  initial begin
    forever begin
      @(posedge clk);
      #SampleOffset;
      monitor_sample();
    end
  end

  task automatic monitor_sample();
    logic [31:0] merged;
    if (!monitor_on || !rst_n || reset_fall_time > last_sample_time) begin
      model_reset();
      mon_busy = 1'b0;
    end
    last_sample_time = $realtime;
    if (!monitor_on) begin
      save_bus();
      return;
    end
    if (!rst_n) begin
      checked_reset_cycles++;
      check(pready === 1'b0, "PREADY high during reset");
      check(pslverr === 1'b0, "PSLVERR high during reset");
      check(prdata === 32'd0, "PRDATA not zero during reset");
      check(cfg === model_cfg(), "configuration not at reset values during reset");
      check(err_irq === 1'b0 && par_inject === '0, "parity outputs not low during reset");
      save_bus();
      return;
    end
    check(cfg === model_cfg(), $sformatf("configuration %h, expected %h", cfg, model_cfg()));

    // Take a new transfer in its first access cycle: the write lands at the end
    // of it, and a read takes its value from it
    if (!mon_busy && psel && penable) begin
      mon_busy = 1'b1;
      mon_age = 0;
      mon_error = model_error(pwrite, paddr) ||
          (!pwrite && model_counter_space(paddr) && model_fail[paddr[7:3]]);
      mon_data = 32'd0;
      mon_waits = (!pwrite && model_counter_space(paddr)) ? 2 : 1;
      if (pwrite) begin
        checked_writes++;
        if (!mon_error) begin
          model_write(paddr, pwdata, pstrb);
        end
      end else begin
        checked_reads++;
        if (!mon_error) begin
          mon_data = model_image(paddr);
        end
        if (model_counter_space(paddr)) begin
          checked_counter_reads++;
          if (model_fail[paddr[7:3]]) begin
            failing_reads_checked++;
          end
          if (!paddr[2] && mon_error) begin
            model_latch_valid = 1'b0;
          end else if (!paddr[2]) begin
            model_latch_valid = 1'b1;
            model_latch_index = int'(paddr[7:3]);
            model_latch_hi    = 16'(model_counter_value(int'(paddr[7:3])) >> 32);
          end
        end
      end
      if (mon_error) begin
        checked_errors++;
      end
    end else if (mon_busy) begin
      mon_age++;
    end

    // Check the response, which only the last wait cycle carries
    if (mon_busy && mon_age == mon_waits) begin
      checked_wait_states++;
      check(psel === 1'b1 && penable === 1'b1, "master left the access phase before PREADY");
      check(pready === 1'b1, $sformatf(
            "no PREADY %0d cycles into the %s of %h", mon_waits, pwrite ? "write" : "read", paddr));
      check(pslverr === mon_error, $sformatf(
            "PSLVERR %b for %s of %h, expected %b",
            pslverr,
            pwrite ? "write" : "read",
            paddr,
            mon_error
            ));
      check(prdata === mon_data, $sformatf(
            "%s of %h returned %h, expected %h", pwrite ? "write" : "read", paddr, prdata, mon_data
            ));
      mon_busy = 1'b0;
    end else begin
      check(pready === 1'b0, $sformatf(
            "PREADY high outside a response (%s of %h)", pwrite ? "write" : "read", paddr));
      check(pslverr === 1'b0, "PSLVERR high outside a response");
      check(prdata === 32'd0, $sformatf("PRDATA %h outside a response", prdata));
    end

    if (u_regs.u_counters.read_q && u_regs.u_counters.sweep_write) begin
      held_write_reads++;
    end
    if (u_regs.u_counters.read_q && u_regs.u_counters.par_error_o.valid) begin
      held_error_writes++;
    end
    if (md_tag_error) begin
      model_status = 32'd1;
    end

    // Load every configuration word from the bus of the last cycle while the
    // scan enable holds the gates open
    if (test_en) begin
      scan_cycles++;
      merged = model_merge(prev_paddr, prev_pwdata, prev_pstrb);
      foreach (WritableAddr[i]) begin
        if (WritableAddr[i] != AddrCounterCtrl) begin
          model_store(WritableAddr[i], merged, prev_pwdata, 4'h0);
        end
      end
    end
    save_bus();
    model_parity_cycle();
    model_count_cycle();
  endtask

  // Move the parity model on by one cycle. The counter words are watched at
  // the register file's write port. A write stores the count up to two
  // cycles back, which the model keeps as the word. A write with the flip
  // marks its word as failing, and the next write of that word restarts it
  // with the events not yet in the word and carries the counters' report.
  task automatic model_parity_cycle();
    logic          [18:0] hits;
    logic          [18:0] kept;
    logic          [18:0] request;
    yd_par_error_t        reports        [NumTables];
    logic                 taken;
    logic                 counter_inject;
    int unsigned          word;
    int unsigned          hit_count;
    int                   first;

    checked_par_cycles++;
    request = model_inject_armed ? 19'(1) << model_inject_table : '0;
    check(err_irq === model_irq, $sformatf("err_irq_o %b, expected %b", err_irq, model_irq));
    check(par_inject === request, $sformatf("inject requests %h, expected %h", par_inject, request
          ));

    // Reports of the units outside the block
    hits = '0;
    for (int t = 0; t < NumTables; t++) begin
      reports[t] = par_error[t];
      hits[t] = t != TableCounters && par_error[t].valid === 1'b1;
    end

    // Counter words at the write port
    counter_inject = request[TableCounters] && u_regs.u_counters.u_counter_ram.wr_en_i === 1'b1;
    check(u_regs.u_counters.u_counter_ram.wr_inject_i === counter_inject, $sformatf(
          "counter write flip %b, expected %b",
          u_regs.u_counters.u_counter_ram.wr_inject_i,
          counter_inject
          ));
    if (u_regs.u_counters.u_counter_ram.wr_en_i === 1'b1) begin
      word = int'(u_regs.u_counters.u_counter_ram.wr_addr_i);
      if (word < NumCounters && model_fail[word]) begin
        hits[TableCounters] = 1'b1;
        reports[TableCounters] = '{
            valid: 1'b1,
            table_id: yd_par_table_e'(TableCounters),
            index: 8'(word)
        };
        model_count[word] -= model_word[word];
        model_fail[word] = 1'b0;
        counter_restarts++;
      end
      if (word < NumCounters) begin
        model_word[word] = model_count[word];
        model_fail[word] = counter_inject;
      end
    end
    if (model_clear) begin
      foreach (model_fail[k]) model_fail[k] = 1'b0;
      foreach (model_word[k]) model_word[k] = 0;
    end

    // Status, first error and count
    kept = model_par_status & ~model_par_clear;
    first = -1;
    hit_count = 0;
    for (int t = NumTables - 1; t >= 0; t--) begin
      if (hits[t]) begin
        first = t;
        hit_count++;
      end
    end
    par_reports += hit_count;
    if (kept == '0) begin
      model_par_table = first >= 0 ? 5'(first) : 5'd0;
      model_par_index = first >= 0 ? reports[first].index : 8'd0;
      model_par_count = '0;
    end
    model_par_count  = (32'(model_par_count) + hit_count > 32'hFFFF) ? 16'hFFFF :
        model_par_count + 16'(hit_count);
    model_par_status = kept | hits;
    model_irq = |(model_par_status & model_irq_en);

    // Injection request, taken by a unit or by the counters' write
    taken = counter_inject;
    for (int t = 0; t < NumTables; t++) begin
      if (t != TableCounters && request[t] && par_taken[t] === 1'b1) begin
        taken = 1'b1;
      end
    end
    model_inject_armed = model_inject_armed && !taken;
    if (model_inject_write) begin
      model_inject_table = model_inject_merged[4:0];
      if (model_inject_strb[3]) begin
        model_inject_armed = model_inject_wdata[31];
      end
      model_inject_armed = model_inject_armed && model_inject_table < 5'(NumTables);
    end
    model_par_clear    = '0;
    model_inject_write = 1'b0;
  endtask

  function automatic void save_bus();
    prev_paddr  = paddr & ~12'h003;
    prev_pwdata = pwdata;
    prev_pstrb  = pstrb;
  endfunction

  // APB master

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1ns;
  endtask

  task automatic bus_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask

  // Drive a setup phase and move into the access phase
  task automatic begin_transfer(logic write, logic [11:0] addr, logic [31:0] wdata,
                                logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : $urandom();
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom_range(0, 7));
    step();
    penable = 1'b1;
    access_cycle = cycle;
  endtask

  // Hold the access phase until PREADY, sampling just before each edge, and
  // count the wait states. A transfer that meets the block reset is abandoned.
  task automatic finish_transfer(output logic [31:0] rdata, output logic err, output logic aborted,
                                 output int unsigned waits);
    rdata   = '0;
    err     = 1'b0;
    aborted = 1'b0;
    waits   = 0;
    forever begin
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      #(2 * HalfPeriod - 1.1ns);
      if (!rst_n) begin
        aborted = 1'b1;
        step();
        break;
      end
      if (pready === 1'b1) begin
        rdata = prdata;
        err   = pslverr;
        step();
        break;
      end
      waits++;
      if (waits > MaxWaits) begin
        check(1'b0, $sformatf("no PREADY after %0d wait states", waits));
        step();
        break;
      end
      step();
    end
    bus_idle();
    if (aborted) begin
      aborted_transfers++;
      while (!rst_n) begin
        step();
      end
    end
  endtask

  // Run one transfer and check its wait states against the register group
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                              output logic aborted);
    int unsigned waits;
    int unsigned expected;
    expected = (!write && model_counter_space(addr)) ? 2 : 1;
    begin_transfer(write, addr, wdata, strb);
    finish_transfer(rdata, err, aborted, waits);
    if (!aborted) begin
      check(waits == expected, $sformatf(
            "%s of %h took %0d wait states, expected %0d",
            write ? "write" : "read",
            addr,
            waits,
            expected
            ));
    end
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           logic expect_err = 1'b0);
    logic [31:0] unused_data;
    logic        err;
    logic        aborted;
    apb_transfer(1'b1, addr, data, strb, unused_data, err, aborted);
    check(!aborted, $sformatf("write of %h aborted", addr));
    check(err === expect_err, $sformatf(
          "write of %h: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic err);
    logic aborted;
    apb_transfer(1'b0, addr, 32'd0, 4'h0, data, err, aborted);
    check(!aborted, $sformatf("read of %h aborted", addr));
  endtask

  // Read with the monitor as the only check
  task automatic apb_read_any(logic [11:0] addr);
    logic [31:0] unused_data;
    logic        unused_err;
    apb_read(addr, unused_data, unused_err);
  endtask

  // Read and compare with a value taken from the register table
  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, logic expect_err = 1'b0);
    logic [31:0] data;
    logic        err;
    apb_read(addr, data, err);
    check(data === expected, $sformatf("read of %h returned %h, expected %h", addr, data, expected
          ));
    check(err === expect_err, $sformatf("read of %h: PSLVERR %b, expected %b", addr, err, expect_err
          ));
  endtask

  task automatic apply_reset(int unsigned cycles = 3);
    #2ns;
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  // Directed tests

  task automatic test_reset_values();
    $display("[tb_regs] reset values");
    expect_read(AddrId, 32'h5944_0100);
    expect_read(AddrCtrl, 32'h0000_002F);
    expect_read(AddrThresh, 32'h000D_00C0);
    expect_read(AddrDegree, 32'h0000_0003);
    expect_read(AddrEpoch, 32'h0000_0064);
    expect_read(AddrDead, 32'h0000_0096);
    expect_read(AddrCongestion, 32'h0002_3699);
    expect_read(AddrThrottle, 32'h0000_4040);
    expect_read(AddrStatus, 32'h0000_0000);
    expect_read(AddrCounterCtrl, 32'h0000_0000);
    expect_read(AddrParStatus, 32'h0000_0000);
    expect_read(AddrParError, 32'h0000_0000);
    expect_read(AddrParIrqEn, 32'h0007_FFFF);
    expect_read(AddrParInject, 32'h0000_0000);
    check(err_irq === 1'b0 && par_inject === '0, "parity outputs not low after reset");
    for (int e = 0; e < 4; e++) begin
      expect_read(AddrThrottleState0 + 12'(4 * e), 32'h0900_0000);
    end
    for (int k = 0; k < NumCounters; k++) begin
      expect_read(AddrCounterFirst + 12'(8 * k), 32'd0);
      expect_read(AddrCounterFirst + 12'(8 * k + 4), 32'd0);
    end
    check(cfg.engine_en == 4'hF && !cfg.bypass && cfg.flush_en && !cfg.clock_force,
          "CTRL fields not at reset values");
    check(cfg.pb == 9'd192 && cfg.db == 9'd13, "THRESH fields not at reset values");
    check(cfg.cons_degree == 4'd3 && cfg.epoch_len == 8'd100 && cfg.dead_threshold == 8'd150,
          "DEGREE, EPOCH or DEAD not at reset values");
    check(
        cfg.congestion_clamp[0] == 4'd9 && cfg.congestion_clamp[1] == 4'd9 &&
          cfg.congestion_clamp[2] == 4'd6 && cfg.congestion_clamp[3] == 4'd3 &&
          cfg.llc_threshold == 2'd2,
        "CONGESTION fields not at reset values");
    check(cfg.throttle_window == 8'd64 && cfg.throttle_unused == 8'd64,
          "THROTTLE fields not at reset values");
  endtask

  // Walk ones and zeros through every bit of every writable register
  task automatic test_fields();
    $display("[tb_regs] every field, walking ones and zeros");
    foreach (WritableAddr[i]) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        apb_write(WritableAddr[i], 32'd1 << bit_index);
        apb_read_any(WritableAddr[i]);
        apb_write(WritableAddr[i], ~(32'd1 << bit_index));
        apb_read_any(WritableAddr[i]);
      end
      apb_write(WritableAddr[i], 32'hFFFF_FFFF);
      apb_read_any(WritableAddr[i]);
      apb_write(WritableAddr[i], 32'h0000_0000);
      apb_read_any(WritableAddr[i]);
    end

    // Check single fields by value
    apb_write(AddrCtrl, 32'hFFFF_FF80);
    expect_read(AddrCtrl, 32'h0000_0000);
    check(cfg.engine_en == 4'h0 && !cfg.bypass && !cfg.flush_en && !cfg.clock_force,
          "CTRL not cleared");
    apb_write(AddrCtrl, 32'h0000_0055);
    expect_read(AddrCtrl, 32'h0000_0055);
    check(cfg.engine_en == 4'h5 && cfg.bypass && !cfg.flush_en && cfg.clock_force,
          "CTRL fields do not follow 0x55");
    apb_write(AddrThrottle, 32'hABCD_1234);
    expect_read(AddrThrottle, 32'h0000_1234);
    check(cfg.throttle_window == 8'h34 && cfg.throttle_unused == 8'h12,
          "THROTTLE fields do not follow 0x1234");
    apb_write(AddrCongestion, 32'hFFFE_1357);
    expect_read(AddrCongestion, 32'h0002_1357);
    check(
        cfg.congestion_clamp[0] == 4'd7 && cfg.congestion_clamp[1] == 4'd5 &&
          cfg.congestion_clamp[2] == 4'd3 && cfg.congestion_clamp[3] == 4'd1 &&
          cfg.llc_threshold == 2'd2,
        "CONGESTION fields do not follow 0x21357");
    apb_write(AddrThresh, 32'h0042_0081);
    expect_read(AddrThresh, 32'h0042_0081);
    check(cfg.pb == 9'h081 && cfg.db == 9'h042, "THRESH fields do not follow");
  endtask

  // Byte lanes: every strobe pattern on every writable register
  task automatic test_strobes();
    $display("[tb_regs] byte lanes");
    foreach (WritableAddr[i]) begin
      for (int strb = 0; strb < 16; strb++) begin
        apb_write(WritableAddr[i], $urandom(), 4'(strb));
        apb_read_any(WritableAddr[i]);
      end
    end

    // Check lanes by value
    apb_write(AddrThrottle, 32'h0000_4040);
    apb_write(AddrThrottle, 32'h0000_AB12, 4'b0010);
    expect_read(AddrThrottle, 32'h0000_AB40);
    apb_write(AddrThrottle, 32'h0000_00CD, 4'b0001);
    expect_read(AddrThrottle, 32'h0000_ABCD);
    apb_write(AddrThrottle, 32'h0000_0000, 4'b0000);
    expect_read(AddrThrottle, 32'h0000_ABCD);
    apb_write(AddrThrottle, 32'hFFFF_0000, 4'b1100);
    expect_read(AddrThrottle, 32'h0000_ABCD);
    apb_write(AddrCongestion, 32'h0002_1357);
    apb_write(AddrCongestion, 32'h0001_0000, 4'b0100);
    expect_read(AddrCongestion, 32'h0001_1357);
  endtask

  // Clamping after lane merging
  task automatic test_clamping();
    $display("[tb_regs] clamping");
    for (int value = 0; value < 16; value++) begin
      apb_write(AddrEpoch, 32'(value));
      expect_read(AddrEpoch, 32'd16);
    end
    apb_write(AddrEpoch, 32'd17);
    expect_read(AddrEpoch, 32'd17);
    apb_write(AddrEpoch, 32'd255);
    expect_read(AddrEpoch, 32'd255);
    apb_write(AddrEpoch, 32'hFFFF_FF05);
    expect_read(AddrEpoch, 32'd16);
    apb_write(AddrEpoch, 32'd100);
    apb_write(AddrEpoch, 32'h0000_0005, 4'b0001);
    expect_read(AddrEpoch, 32'd16);
    apb_write(AddrEpoch, 32'h0000_0005, 4'b0010);
    expect_read(AddrEpoch, 32'd16);
    check(cfg.epoch_len == 8'd16, "epoch length below 16 not stored as 16");

    apb_write(AddrDead, 32'd0);
    expect_read(AddrDead, 32'd1);
    apb_write(AddrDead, 32'd1);
    expect_read(AddrDead, 32'd1);
    apb_write(AddrDead, 32'h0000_0100);
    expect_read(AddrDead, 32'd1);
    apb_write(AddrDead, 32'd255);
    expect_read(AddrDead, 32'd255);

    for (int value = 0; value < 16; value++) begin
      apb_write(AddrDegree, 32'(value));
      expect_read(AddrDegree, value == 0 ? 32'd1 : (value > 9 ? 32'd9 : 32'(value)));
    end
    apb_write(AddrDegree, 32'hFFFF_FFF3);
    expect_read(AddrDegree, 32'd3);

    apb_write(AddrThresh, {7'd0, 9'd257, 7'd0, 9'd511});
    expect_read(AddrThresh, {7'd0, 9'd256, 7'd0, 9'd256});
    apb_write(AddrThresh, {7'd0, 9'd255, 7'd0, 9'd256});
    expect_read(AddrThresh, {7'd0, 9'd255, 7'd0, 9'd256});
    apb_write(AddrThresh, 32'd0);
    expect_read(AddrThresh, 32'd0);
    apb_write(AddrThresh, 32'h0000_0100, 4'b0010);
    expect_read(AddrThresh, 32'h0000_0100);
    apb_write(AddrThresh, 32'h0000_00FF, 4'b0001);
    expect_read(AddrThresh, 32'h0000_0100);
    apb_write(AddrThresh, 32'h0000_00FF, 4'b0001);
    expect_read(AddrThresh, 32'h0000_0100);
    apb_write(AddrThresh, 32'h0000_0000, 4'b0010);
    expect_read(AddrThresh, 32'h0000_0000);
    apb_write(AddrThresh, 32'h0001_0000, 4'b1000);
    expect_read(AddrThresh, 32'h0000_0000);
    apb_write(AddrThresh, 32'h0100_0000, 4'b1000);
    expect_read(AddrThresh, 32'h0100_0000);
    apb_write(AddrThresh, 32'h0001_0000, 4'b0100);
    expect_read(AddrThresh, 32'h0100_0000);

    apb_write(AddrCongestion, 32'h0003_0000);
    expect_read(AddrCongestion, 32'h0003_1111);
    apb_write(AddrCongestion, 32'h0000_FA9A);
    expect_read(AddrCongestion, 32'h0000_9999);
    apb_write(AddrCongestion, 32'h0001_5F0B);
    expect_read(AddrCongestion, 32'h0001_5919);
    apb_write(AddrCongestion, 32'h0000_00F0, 4'b0001);
    expect_read(AddrCongestion, 32'h0001_5991);
  endtask

  // Error responses and their lack of side effects
  task automatic test_errors();
    logic [11:0] bad_addr[] = '{
        12'h03C,
        12'h038,
        12'h0C0,
        12'h0FC,
        12'h200,
        12'h204,
        12'h7FC,
        12'hFFC,
        12'hFFF,
        12'h050,
        12'h0FE
    };
    logic [31:0] saved[NumMapped];
    logic [31:0] data;
    logic err;
    $display("[tb_regs] error responses");
    foreach (MappedAddr[i]) begin
      apb_read(MappedAddr[i], saved[i], err);
    end

    foreach (bad_addr[i]) begin
      expect_read(bad_addr[i], 32'd0, 1'b1);
      apb_write(bad_addr[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    for (int addr = int'(AddrCounterFirst); addr <= int'(AddrCounterLast); addr += 4) begin
      apb_write(12'(addr), 32'hFFFF_FFFF, 4'hF, 1'b1);
      apb_write(12'(addr + 1), 32'h0, 4'h1, 1'b1);
      apb_read_any(12'(addr));
    end
    for (int e = 0; e < 4; e++) begin
      apb_write(AddrThrottleState0 + 12'(4 * e), 32'h0, 4'hF, 1'b1);
    end
    apb_write(AddrId, 32'd0, 4'hF, 1'b1);
    apb_write(AddrId, 32'hFFFF_FFFF, 4'h0, 1'b1);
    expect_read(AddrId, 32'h5944_0100);

    foreach (MappedAddr[i]) begin
      apb_read(MappedAddr[i], data, err);
      check(data === saved[i] && !err, $sformatf(
            "register %h changed by a refused write", MappedAddr[i]));
    end

    // Byte offset inside the word is ignored
    apb_write(AddrEpoch + 12'd1, 32'd77);
    expect_read(AddrEpoch + 12'd3, 32'd77);
    expect_read(AddrId + 12'd2, 32'h5944_0100);
    apb_write(AddrId + 12'd3, 32'd0, 4'hF, 1'b1);
  endtask

  // Pulse the metadata tag error for a number of cycles
  task automatic pulse_tag_error(int unsigned cycles);
    md_tag_error = 1'b1;
    step(cycles);
    md_tag_error = 1'b0;
  endtask

  task automatic test_status();
    logic        [31:0] data;
    logic               err;
    logic               aborted;
    int unsigned        waits;
    $display("[tb_regs] STATUS write-one-to-clear");
    apb_write(AddrStatus, 32'h1);
    expect_read(AddrStatus, 32'h0);
    pulse_tag_error(1);
    expect_read(AddrStatus, 32'h1);
    apb_write(AddrStatus, 32'h0);
    expect_read(AddrStatus, 32'h1);
    apb_write(AddrStatus, 32'hFFFF_FFFE);
    expect_read(AddrStatus, 32'h1);
    apb_write(AddrStatus, 32'h1, 4'b1110);
    expect_read(AddrStatus, 32'h1);
    apb_write(AddrStatus, 32'h1, 4'b0001);
    expect_read(AddrStatus, 32'h0);
    check(u_regs.md_tag_error_q === 1'b0, "STATUS flop not cleared");

    // Held error keeps the bit set through a clear
    pulse_tag_error(5);
    apb_write(AddrStatus, 32'h1);
    expect_read(AddrStatus, 32'h0);
    md_tag_error = 1'b1;
    apb_write(AddrStatus, 32'h1);
    md_tag_error = 1'b0;
    expect_read(AddrStatus, 32'h1);

    // An error in the first access cycle of the clear wins
    apb_write(AddrStatus, 32'h1);
    expect_read(AddrStatus, 32'h0);
    begin_transfer(1'b1, AddrStatus, 32'h1, 4'hF);
    md_tag_error = 1'b1;
    step();
    md_tag_error = 1'b0;
    finish_transfer(data, err, aborted, waits);
    check(!err && !aborted, "clear of STATUS refused");
    expect_read(AddrStatus, 32'h1);

    // An error in the wait cycle of a clear is kept
    begin_transfer(1'b1, AddrStatus, 32'h1, 4'hF);
    step();
    md_tag_error = 1'b1;
    finish_transfer(data, err, aborted, waits);
    md_tag_error = 1'b0;
    expect_read(AddrStatus, 32'h1);

    // An error in the first access cycle of a read is seen by the next read
    apb_write(AddrStatus, 32'h1);
    begin_transfer(1'b0, AddrStatus, 32'h0, 4'h0);
    md_tag_error = 1'b1;
    step();
    md_tag_error = 1'b0;
    finish_transfer(data, err, aborted, waits);
    check(data === 32'h0, "STATUS read saw the error of its first access cycle");
    expect_read(AddrStatus, 32'h1);
    apb_write(AddrStatus, 32'h1, 4'h1);

    // An error in the setup cycle of a read is seen by that read
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AddrStatus;
    md_tag_error = 1'b1;
    step();
    md_tag_error = 1'b0;
    penable = 1'b1;
    finish_transfer(data, err, aborted, waits);
    check(data === 32'h1, "STATUS read missed the error of its setup cycle");
    apb_write(AddrStatus, 32'h1, 4'h1);
  endtask

  // Transfers next to the end of reset
  task automatic test_after_reset();
    $display("[tb_regs] access in the first cycle after reset");

    // Setup phase in the first cycle after reset
    apb_write(AddrEpoch, 32'd40);
    apply_reset();
    check(pready === 1'b0, "PREADY high in the first cycle after reset with the bus idle");
    apb_write(AddrEpoch, 32'd55);
    expect_read(AddrEpoch, 32'd55);

    // Read in the first cycle after reset
    apb_write(AddrDead, 32'd20);
    apply_reset();
    expect_read(AddrDead, 32'd150);

    // Setup phase in the last cycle of reset, access phase in the first after it
    apb_write(AddrDead, 32'd21);
    #2ns;
    rst_n = 1'b0;
    step(2);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AddrDead;
    pwdata  = 32'd44;
    pstrb   = 4'hF;
    step();
    rst_n   = 1'b1;
    penable = 1'b1;
    #1ns;
    check(pready === 1'b0, "PREADY high in the first access cycle after reset");
    step();
    check(pready === 1'b1 && pslverr === 1'b0, "write started at reset not answered");
    check(cfg.dead_threshold == 8'd44, "write did not land at the end of the first cycle");
    step();
    bus_idle();
    expect_read(AddrDead, 32'd44);

    // Access phase waits through reset, lands at the end of the first cycle
    // after it and is answered in the second
    apb_write(AddrDegree, 32'd7);
    #2ns;
    rst_n = 1'b0;
    step();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AddrDegree;
    pwdata  = 32'd5;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    for (int wait_cycle = 0; wait_cycle < 3; wait_cycle++) begin
      #1ns;
      check(pready === 1'b0 && pslverr === 1'b0, "transfer accepted during reset");
      step();
    end
    check(cfg.cons_degree == 4'd3, "write landed during reset");
    rst_n = 1'b1;
    #1ns;
    check(pready === 1'b0, "held transfer answered in the first cycle after reset");
    step();
    check(pready === 1'b1 && pslverr === 1'b0, "held transfer not answered after reset");
    check(cfg.cons_degree == 4'd5, "held write did not land at the end of the first cycle");
    step();
    bus_idle();
    expect_read(AddrDegree, 32'd5);

    // Read held through reset
    #2ns;
    rst_n = 1'b0;
    step();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AddrDegree;
    step();
    penable = 1'b1;
    step(2);
    rst_n = 1'b1;
    #1ns;
    check(pready === 1'b0, "held read answered in the first cycle after reset");
    step();
    check(pready === 1'b1 && prdata === 32'd3, $sformatf(
          "held read returned %h with PREADY %b", prdata, pready));
    step();
    bus_idle();
  endtask

  // Scan enable with the bus idle. Every gate is forced open, so every
  // configuration word takes the bus data at each edge, and holds again once
  // the scan enable falls.
  task automatic test_scan_enable();
    $display("[tb_regs] scan enable forces every gate open");
    bus_idle();
    paddr   = AddrCtrl;
    pstrb   = 4'hF;
    pwdata  = 32'h0015_A5C3;
    test_en = 1'b1;
    step(4);
    pwdata = 32'h3C0F_0F7E;
    step(4);
    test_en = 1'b0;
    pwdata  = 32'hFFFF_FFFF;
    step(8);
    check(scan_cycles == 8, $sformatf("%0d cycles seen with the scan enable high", scan_cycles));
    check(cfg.throttle_window == 8'h7E && cfg.throttle_unused == 8'h0F,
          "THROTTLE did not take the bus data under the scan enable");
    bus_idle();

    // Clear the latched high half through a reset, since the scan enable also
    // reloaded it, and check that the words take their reset values again
    apply_reset();
    expect_read(AddrCtrl, 32'h0000_002F);
    expect_read(AddrThresh, 32'h000D_00C0);
    expect_read(AddrDegree, 32'h0000_0003);
    expect_read(AddrEpoch, 32'h0000_0064);
    expect_read(AddrDead, 32'h0000_0096);
    expect_read(AddrCongestion, 32'h0002_3699);
    expect_read(AddrThrottle, 32'h0000_4040);
  endtask

  // Reset asserted in the middle of transfers
  task automatic test_reset_in_access();
    logic [31:0] unused_data;
    logic        err;
    logic        aborted;
    $display("[tb_regs] reset in the middle of an access");

    // Reset during the access phase of a write
    apb_write(AddrThrottle, 32'h0000_1111);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AddrThrottle;
    pwdata  = 32'h0000_2222;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    #2ns;
    rst_n = 1'b0;
    #0.5ns;
    check(pready === 1'b0, "PREADY not low at once in reset");
    check(pslverr === 1'b0, "PSLVERR high in reset");
    step();
    bus_idle();
    step(2);
    rst_n = 1'b1;
    expect_read(AddrThrottle, 32'h0000_4040);

    // Reset during the setup phase of a write
    apb_write(AddrCtrl, 32'h0000_0001);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AddrCtrl;
    pwdata  = 32'h0000_0050;
    pstrb   = 4'hF;
    #2ns;
    rst_n = 1'b0;
    step();
    bus_idle();
    step();
    rst_n = 1'b1;
    expect_read(AddrCtrl, 32'h0000_002F);

    // Reset in the response cycle of a write, after the write has landed
    apb_write(AddrDead, 32'd66);
    begin_transfer(1'b1, AddrDead, 32'd77, 4'hF);
    step();
    check(pready === 1'b1 && cfg.dead_threshold == 8'd77, "write not answered");
    #2ns;
    rst_n = 1'b0;
    #0.5ns;
    check(pready === 1'b0 && cfg.dead_threshold == 8'd150, "reset did not end the response");
    step();
    bus_idle();
    step(2);
    rst_n = 1'b1;
    expect_read(AddrDead, 32'd150);

    // Reset in the wait cycle of a counter read
    begin_transfer(1'b0, AddrCounterFirst, 32'd0, 4'h0);
    step();
    #2ns;
    rst_n = 1'b0;
    #0.5ns;
    check(pready === 1'b0 && prdata === 32'd0, "counter read answered in reset");
    step();
    bus_idle();
    step(2);
    rst_n = 1'b1;
    apb_read_any(AddrCounterFirst);

    // Reset during the access phase of a read, with the master abandoning it
    apb_write(AddrEpoch, 32'd99);
    fork
      begin
        step();
        #2ns;
        rst_n = 1'b0;
        step(2);
        rst_n = 1'b1;
      end
    join_none
    apb_transfer(1'b0, AddrEpoch, 32'd0, 4'h0, unused_data, err, aborted);
    check(aborted, "read was not refused in reset");
    check(err === 1'b0, "PSLVERR for a read cut off by reset");
    expect_read(AddrEpoch, 32'd100);
  endtask

  // Event counters

  task automatic read_counter(int unsigned index, logic high, output logic [31:0] data);
    logic err;
    apb_read(AddrCounterFirst + 12'(8 * index + (high ? 4 : 0)), data, err);
    check(!err, $sformatf("counter %0d read returned PSLVERR", index));
  endtask

  task automatic read_all_counters();
    logic [31:0] data;
    for (int k = 0; k < NumCounters; k++) begin
      read_counter(k, 1'b0, data);
      read_counter(k, 1'b1, data);
    end
  endtask

  // Let every pre-counter drain into the register file
  task automatic drain_counters();
    int unsigned saved_mode = event_mode;
    event_mode = 0;
    step(3 * NumCounters);
    event_mode = saved_mode;
  endtask

  // Put a value into a counter's stored word. The counter must have been
  // drained and must not be in the sweep's write stage at the deposit.
  task automatic deposit_counter(int unsigned index, longint unsigned value);
    while (u_regs.u_counters.sweep_pending_q && u_regs.u_counters.sweep_slot_q == 5'(index)) begin
      step();
    end
    check(!u_regs.u_counters.zero_q[index] && u_regs.u_counters.g_pre_count[0].pre_q == 0,
          "counter not drained before a deposit");
    u_regs.u_counters.u_counter_ram.mem_q[index] <= {^48'(value), 48'(value)};
    model_count[index] = value;
    model_word[index]  = value;
  endtask

  task automatic test_counter_every_event();
    $display("[tb_regs] every counter against its own count");
    event_mode = 3;
    step(500);
    read_all_counters();
    event_mode = 1;
    step(300);
    read_all_counters();
    event_mode = 2;
    step(350);
    pulse_tag_error(5);
    step(345);
    read_all_counters();
    drain_counters();
    read_all_counters();
    for (int k = 0; k < NumCounters; k++) begin
      check(model_count[k] > 0, $sformatf("counter %0d never counted in the test", k));
    end
  endtask

  task automatic test_counter_clear();
    logic [31:0] data;
    $display("[tb_regs] clear while counting");
    event_mode = 2;
    step(100);
    apb_write(AddrCounterCtrl, 32'h1);
    for (int k = 0; k < NumCounters; k++) begin
      read_counter(k, 1'b0, data);
    end
    event_mode = 3;
    step(37);
    apb_write(AddrCounterCtrl, 32'h1, 4'h2);
    read_all_counters();
    event_mode = 0;
    step(2);
    apb_write(AddrCounterCtrl, 32'h1);
    for (int k = 0; k < NumCounters; k++) begin
      read_counter(k, 1'b0, data);
      check(data == 0, $sformatf("counter %0d reads %0d after a clear with no events", k, data));
      read_counter(k, 1'b1, data);
      check(data == 0, $sformatf("counter %0d high half %0d after a clear", k, data));
    end
  endtask

  // Carry past 2^32 from a stored word just below it, then read low and high
  // while the counter keeps moving
  task automatic test_counter_carry();
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned value;
    longint unsigned previous;
    $display("[tb_regs] carry past 2^32, low then high while counting");
    event_mode = 2;
    step(80);
    drain_counters();
    event_mode = 0;
    deposit_counter(CntActivity, 64'hFFFF_FF00);
    deposit_counter(0, 64'h1_FFFF_FFF0);
    deposit_counter(CntIssued, 64'hFFFF_FFFF_FFF0);

    // A high read after the low read of another counter gives its own high half
    read_counter(CntIssued, 1'b0, low);
    read_counter(0, 1'b1, high);
    check(high == 32'd1, $sformatf("record counter high half %h after a low read of another", high
          ));
    read_counter(CntIssued, 1'b1, high);
    check(high == 32'h0000_FFFF, $sformatf("issued counter high half %h", high));
    event_mode = 2;
    previous   = 0;
    for (int i = 0; i < 40; i++) begin
      read_counter(CntActivity, 1'b0, low);
      read_counter(CntActivity, 1'b1, high);
      value = 64'({high[15:0], low});
      check(value >= previous, $sformatf(
            "activity counter stepped back from %h to %h", previous, value));
      previous = value;
    end
    check(previous > 64'hFFFF_FFFF, "activity counter did not pass 2^32");
    for (int i = 0; i < 10; i++) begin
      read_counter(0, 1'b0, low);
      step(i);
      read_counter(0, 1'b1, high);
    end
    check(high[15:0] == 16'd2, "record counter did not carry into its high half");
    read_counter(CntIssued, 1'b0, low);
    read_counter(CntIssued, 1'b1, high);
    step(40);
    read_counter(CntIssued, 1'b0, low);
    read_counter(CntIssued, 1'b1, high);
    check(64'({high[15:0], low}) < 64'h1000, "issued counter did not wrap at 2^48");
  endtask

  // Back-to-back reads of one counter while its event fires every cycle
  task automatic test_counter_race();
    logic [31:0] low;
    logic [31:0] previous;
    int unsigned held_write_start;
    $display("[tb_regs] reads racing the sweep");
    held_write_start = held_write_reads;
    event_mode = 2;
    for (int k = 0; k < NumCounters; k++) begin
      previous = 0;
      for (int i = 0; i < 70; i++) begin
        read_counter(k, 1'b0, low);
        check(low >= previous, $sformatf(
              "counter %0d stepped back from %0d to %0d", k, previous, low));
        previous = low;
        if (i % 3 == 2) begin
          step(1);
        end
      end
    end
    $display("[tb_regs]   %0d reads met the sweep's write of their word",
             held_write_reads - held_write_start);
    check(held_write_reads > held_write_start, "no read met the sweep's write of its word");
  endtask

  // Counter reads in the first cycles after reset
  task automatic test_counter_after_reset();
    logic        [31:0] data;
    logic               err;
    logic               aborted;
    int unsigned        waits;
    $display("[tb_regs] counter reads in the first cycle after reset");
    event_mode = 2;
    step(100);

    // Setup in the last cycle of reset: the first access cycle R counts nothing
    #2ns;
    rst_n = 1'b0;
    step(2);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AddrCounterFirst;
    step();
    rst_n   = 1'b1;
    penable = 1'b1;
    finish_transfer(data, err, aborted, waits);
    check(!aborted && waits == 2, $sformatf("counter read at reset took %0d wait states", waits));
    check(data == 32'd0, $sformatf("record counter read %0d with its access in R", data));

    // Setup in R: the read counts the events of R
    apply_reset();
    read_counter(0, 1'b0, data);
    check(data == 32'd1, $sformatf("record counter read %0d with its setup in R", data));
    read_counter(CntActivity, 1'b0, data);
    check(data == 32'd75, $sformatf("activity counter read %0d in R+5", data));

    // Access phase held through reset into the first cycle
    step(50);
    #2ns;
    rst_n = 1'b0;
    step();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AddrCounterFirst + 12'(8 * CntIssued);
    step();
    penable = 1'b1;
    step(2);
    rst_n = 1'b1;
    finish_transfer(data, err, aborted, waits);
    check(!aborted && waits == 2, $sformatf("held counter read took %0d wait states", waits));
    check(data === 32'd0, $sformatf("held counter read returned %h after reset", data));
    read_counter(CntIssued, 1'b1, data);
    check(data == 32'd0, "held low read left a stale high half");
    read_all_counters();
  endtask

  // Wait states of every register group, and transfers back to back
  task automatic test_wait_states();
    logic        [31:0] data;
    logic               err;
    logic               aborted;
    int unsigned        waits;
    $display("[tb_regs] wait states per register group, back to back");
    event_mode = 1;

    // One wait state for every write and for reads outside the counter window
    expect_read(AddrId, IdValue);
    apb_write(AddrEpoch, 32'd33);
    expect_read(AddrEpoch, 32'd33);
    apb_write(AddrEpoch, 32'd34);
    apb_write(AddrEpoch, 32'd35);
    expect_read(AddrEpoch, 32'd35);
    expect_read(AddrEpoch, 32'd35);
    expect_read(AddrThrottleState0 + 12'h008, model_throttle_image(2));
    apb_read_any(AddrStatus);
    apb_write(AddrCounterCtrl, 32'd0);
    apb_write(AddrStatus, 32'd0);

    // Errors keep the wait states of their kind
    expect_read(12'h038, 32'd0, 1'b1);
    apb_write(12'h038, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(AddrParError, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(AddrCounterFirst, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(AddrId, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(AddrThrottleState0, 32'hFFFF_FFFF, 4'hF, 1'b1);

    // Two wait states for counter reads, mixed with other transfers
    for (int k = 0; k < NumCounters; k += 5) begin
      apb_read_any(AddrCounterFirst + 12'(8 * k));
      apb_read_any(AddrCounterFirst + 12'(8 * k + 4));
      apb_read_any(AddrCtrl);
      apb_read_any(AddrCounterFirst + 12'(8 * k + 4));
      apb_write(AddrDegree, 32'(k % 9 + 1));
      apb_read_any(AddrCounterFirst + 12'(8 * k));
      expect_read(AddrDegree, 32'(k % 9 + 1));
    end

    // PREADY, PSLVERR and PRDATA stay low in the wait cycles of a read
    begin_transfer(1'b0, AddrCounterFirst + 12'h010, 32'd0, 4'h0);
    for (int wait_cycle = 0; wait_cycle < 2; wait_cycle++) begin
      #1ns;
      check(pready === 1'b0 && pslverr === 1'b0 && prdata === 32'd0, "counter read answered early");
      step();
    end
    finish_transfer(data, err, aborted, waits);
    check(waits == 0 && !err && !aborted, "counter read not answered in its third cycle");
    event_mode = 0;
  endtask

  // Counter reads against a count kept by the cycle number. With every event
  // raised in every cycle, RECORD after a clear in access cycle w, read with
  // its first access cycle in a, counts the cycles w to a-1.
  task automatic test_counter_timing();
    logic            [31:0] low;
    logic            [31:0] high;
    longint unsigned        clear_cycle;
    longint unsigned        expected;
    $display("[tb_regs] counter reads against the cycle count");
    event_mode = 2;
    step(3);
    for (int gap = 0; gap < 80; gap++) begin
      apb_write(AddrCounterCtrl, 32'h1);
      clear_cycle = access_cycle;
      step(gap % 7 == 6 ? gap : gap % 7);
      read_counter(0, 1'b0, low);
      expected = access_cycle - clear_cycle;
      check(64'(low) == expected, $sformatf(
            "RECORD read %0d cycles after a clear returned %0d", expected, low));
      read_counter(CntActivity + gap % 4, 1'b0, low);
      expected = 64'd15 * (access_cycle - clear_cycle);
      check(64'(low) == expected, $sformatf("ACTIVITY read %0d, expected %0d", low, expected));
      read_counter(CntActivity + gap % 4, 1'b1, high);
      check(high == 32'd0, $sformatf("ACTIVITY high half %h after a clear", high));
    end
    event_mode = 0;
  endtask


  // Parity reporting

  // Raise one report of a unit outside the block for one cycle
  task automatic pulse_par_error(int unsigned table_index, logic [7:0] index);
    par_error[table_index] = '{
        valid: 1'b1,
        table_id: yd_par_table_e'(table_index),
        index: index
    };
    step();
    par_error[table_index] = '0;
  endtask

  function automatic logic [31:0] error_word(int unsigned count, int unsigned table_index,
                                             logic [7:0] index);
    return {16'(count), 3'd0, 5'(table_index), index};
  endfunction

  task automatic test_parity_status();
    logic        [31:0] data;
    logic               err;
    logic               aborted;
    int unsigned        waits;
    $display("[tb_regs] parity status, first error, count and interrupt");
    par_mode  = 0;
    par_error = '0;
    par_taken = '0;
    expect_read(AddrParStatus, 32'd0);
    expect_read(AddrParError, 32'd0);

    // One error sets its bit and the record, and raises the interrupt
    pulse_par_error(3, 8'h5A);
    expect_read(AddrParStatus, 32'd1 << 3);
    expect_read(AddrParError, error_word(1, 3, 8'h5A));
    check(err_irq === 1'b1, "err_irq_o low with an enabled status bit set");

    // A later error of another table keeps the first record
    pulse_par_error(7, 8'h11);
    pulse_par_error(3, 8'h01);
    expect_read(AddrParStatus, (32'd1 << 3) | (32'd1 << 7));
    expect_read(AddrParError, error_word(3, 3, 8'h5A));

    // Clearing every bit empties the record
    apb_write(AddrParStatus, TablesMask);
    expect_read(AddrParStatus, 32'd0);
    expect_read(AddrParError, 32'd0);
    check(err_irq === 1'b0, "err_irq_o high with the status clear");

    // Errors of one cycle: every bit, the count of all, the lowest table first
    par_error[12] = '{valid: 1'b1, table_id: yd_par_table_e'(12), index: 8'h33};
    par_error[1]  = '{valid: 1'b1, table_id: yd_par_table_e'(1), index: 8'h44};
    par_error[17] = '{valid: 1'b1, table_id: yd_par_table_e'(17), index: 8'h55};
    step();
    par_error = '0;
    expect_read(AddrParStatus, (32'd1 << 12) | (32'd1 << 1) | (32'd1 << 17));
    expect_read(AddrParError, error_word(3, 1, 8'h44));

    // Write one to clear, by byte lane
    apb_write(AddrParStatus, 32'd1 << 12);
    expect_read(AddrParStatus, (32'd1 << 1) | (32'd1 << 17));
    apb_write(AddrParStatus, 32'd1 << 17, 4'b1011);
    expect_read(AddrParStatus, (32'd1 << 1) | (32'd1 << 17));
    apb_write(AddrParStatus, 32'd1 << 17, 4'b0100);
    expect_read(AddrParStatus, 32'd1 << 1);
    expect_read(AddrParError, error_word(3, 1, 8'h44));
    apb_write(AddrParStatus, 32'h0);
    apb_write(AddrParStatus, 32'd1 << 1, 4'b0001);
    expect_read(AddrParError, 32'd0);

    // An error in the cycle that clears the last bit starts a new record
    pulse_par_error(9, 8'h09);
    begin_transfer(1'b1, AddrParStatus, 32'd1 << 9, 4'hF);
    par_error[14] = '{valid: 1'b1, table_id: yd_par_table_e'(14), index: 8'hE0};
    step();
    par_error = '0;
    finish_transfer(data, err, aborted, waits);
    expect_read(AddrParStatus, 32'd1 << 14);
    expect_read(AddrParError, error_word(1, 14, 8'hE0));

    // A set and a clear of one bit in one cycle leave it set
    begin_transfer(1'b1, AddrParStatus, 32'd1 << 14, 4'hF);
    par_error[14] = '{valid: 1'b1, table_id: yd_par_table_e'(14), index: 8'hE1};
    step();
    par_error = '0;
    finish_transfer(data, err, aborted, waits);
    expect_read(AddrParStatus, 32'd1 << 14);
    expect_read(AddrParError, error_word(1, 14, 8'hE1));

    // Interrupt enables
    apb_write(AddrParIrqEn, 32'hFFFF_FFFF & ~(32'd1 << 14));
    expect_read(AddrParIrqEn, TablesMask & ~(32'd1 << 14));
    check(err_irq === 1'b0, "err_irq_o high with its status bit disabled");
    apb_write(AddrParIrqEn, 32'd1 << 14, 4'b0010);
    check(err_irq === 1'b1, "err_irq_o low after its enable was set");
    apb_write(AddrParIrqEn, 32'd0);
    apb_write(AddrParStatus, TablesMask);

    // The interrupt rises at the edge that sets the status bit
    par_error[6] = '{valid: 1'b1, table_id: yd_par_table_e'(6), index: 8'h06};
    #1ns;
    check(err_irq === 1'b0, "err_irq_o rose before the edge");
    step();
    par_error = '0;
    check(err_irq === 1'b0, "err_irq_o high with every enable clear");
    apb_write(AddrParIrqEn, 32'd1 << 6);
    check(err_irq === 1'b1, "err_irq_o low with an enabled status bit");
    apb_write(AddrParStatus, TablesMask);
    check(err_irq === 1'b0, "err_irq_o high after the clear");
    par_error[6] = '{valid: 1'b1, table_id: yd_par_table_e'(6), index: 8'h07};
    #1ns;
    check(err_irq === 1'b0, "err_irq_o follows the report without a flop");
    step();
    par_error = '0;
    check(err_irq === 1'b1, "err_irq_o did not rise at the edge of the report");
    apb_write(AddrParIrqEn, TablesMask);
    apb_write(AddrParStatus, TablesMask);

    // The count saturates at 65535
    par_mode = 2;
    step(65535 / (NumTables - 1) + 20);
    par_mode  = 0;
    par_error = '0;
    step();
    apb_read(AddrParError, data, err);
    check(data[31:16] == 16'hFFFF && !err, $sformatf(
          "count %0d after %0d errors", data[31:16], (65535 / (NumTables - 1) + 20) * 18));
    expect_read(AddrParStatus, TablesMask & ~(32'd1 << TableCounters));
    apb_write(AddrParStatus, TablesMask);
    expect_read(AddrParError, 32'd0);
  endtask

  task automatic test_parity_inject();
    logic        [31:0] data;
    logic               err;
    logic               aborted;
    int unsigned        waits;
    $display("[tb_regs] parity inject register");
    par_mode  = 0;
    par_error = '0;
    par_taken = '0;
    expect_read(AddrParInject, 32'd0);

    // Arm a table and hold the request until its unit takes it
    apb_write(AddrParInject, InjectArm | 32'd5);
    expect_read(AddrParInject, InjectArm | 32'd5);
    step(10);
    check(par_inject === 19'(1) << 5, "request of table 5 not held");
    par_taken[5] = 1'b1;
    step();
    par_taken[5] = 1'b0;
    check(par_inject === '0, "request not withdrawn after the take");
    expect_read(AddrParInject, 32'd5);

    // A table number outside the list arms nothing
    apb_write(AddrParInject, InjectArm | 32'd25);
    expect_read(AddrParInject, 32'd25);
    check(par_inject === '0, "request for a table that does not exist");

    // A write with ARMED clear cancels, and ARMED follows its own byte lane
    apb_write(AddrParInject, InjectArm | 32'd2);
    apb_write(AddrParInject, 32'd2);
    expect_read(AddrParInject, 32'd2);
    apb_write(AddrParInject, InjectArm, 4'b1000);
    expect_read(AddrParInject, InjectArm | 32'd2);
    apb_write(AddrParInject, 32'd7, 4'b0001);
    expect_read(AddrParInject, InjectArm | 32'd7);
    check(par_inject === 19'(1) << 7, "request did not move with the table");

    // A take in the cycle of a write that arms again leaves the new arm
    begin_transfer(1'b1, AddrParInject, InjectArm | 32'd7, 4'hF);
    par_taken[7] = 1'b1;
    step();
    par_taken[7] = 1'b0;
    finish_transfer(data, err, aborted, waits);
    check(!err && !aborted, "arming write refused");
    expect_read(AddrParInject, InjectArm | 32'd7);
    par_taken[7] = 1'b1;
    step();
    par_taken[7] = 1'b0;
    expect_read(AddrParInject, 32'd7);
  endtask

  // Wait for the flip of an armed counter injection and return its word
  task automatic wait_counter_flip(output int word);
    word = -1;
    for (int i = 0; i < 20 && word < 0; i++) begin
      step();
      foreach (model_fail[k]) begin
        if (model_fail[k]) word = k;
      end
    end
    check(word >= 0, "armed counter flip was not written");
  endtask

  task automatic test_counter_parity();
    logic        [31:0] data;
    logic               err;
    int                 word;
    int unsigned        failing_reads;
    int unsigned        held_start;
    $display("[tb_regs] counter parity errors through injection");
    par_mode   = 0;
    event_mode = 2;
    step(120);
    event_mode = 0;
    drain_counters();
    apb_write(AddrParStatus, TablesMask);

    // The flip lands on the next sweep write, and the word then fails
    apb_write(AddrParInject, InjectArm | 32'(TableCounters));
    wait_counter_flip(word);
    if (word < 0) return;
    $display("[tb_regs]   flip written to counter %0d", word);
    expect_read(AddrParInject, 32'(TableCounters));
    apb_read(AddrCounterFirst + 12'(8 * word), data, err);
    check(err && data == 0, $sformatf(
          "failing counter %0d low read: PSLVERR %b data %h", word, err, data));
    apb_read(AddrCounterFirst + 12'(8 * word + 4), data, err);
    check(err && data == 0, $sformatf(
          "failing counter %0d high read: PSLVERR %b data %h", word, err, data));
    expect_read(AddrParStatus, 32'd0);

    // The sweep restarts it at zero and reports it once
    step(3 * NumCounters);
    expect_read(AddrParStatus, 32'd1 << TableCounters);
    expect_read(AddrParError, error_word(1, TableCounters, 8'(word)));
    check(err_irq === 1'b1, "err_irq_o low after a counter parity error");
    read_counter(word, 1'b0, data);
    check(data == 0, $sformatf("restarted counter %0d reads %0d", word, data));
    read_all_counters();
    apb_write(AddrParStatus, TablesMask);

    // Reads back to back until the restart, which may meet a read, give one
    // report. Shift the reads by a cycle per attempt until a restart meets one.
    held_start = held_error_writes;
    for (int attempt = 0; attempt < 16 && held_error_writes == held_start; attempt++) begin
      apb_write(AddrParInject, InjectArm | 32'(TableCounters));
      wait_counter_flip(word);
      if (word < 0) return;
      step(attempt % 8);
      failing_reads = 0;
      for (int i = 0; i < 40; i++) begin
        apb_read(AddrCounterFirst + 12'(8 * word), data, err);
        failing_reads += err;
      end
      $display("[tb_regs]   counter %0d failed %0d reads before its restart", word,
               failing_reads);
      check(failing_reads > 0, "no read saw the failing word");
      expect_read(AddrParError, error_word(1, TableCounters, 8'(word)));
      apb_write(AddrParStatus, TablesMask);
    end
    $display("[tb_regs]   %0d restarts met a read of their word",
             held_error_writes - held_start);
    check(held_error_writes > held_start, "no restart met a read of its word");

    // With every event firing, a failing read still returns zero, and the
    // restart keeps the events not yet in the word
    event_mode = 2;
    apb_write(AddrParInject, InjectArm | 32'(TableCounters));
    wait_counter_flip(word);
    if (word < 0) return;
    apb_read(AddrCounterFirst + 12'(8 * word), data, err);
    check(err && data == 0, $sformatf(
          "failing counter %0d read under events: PSLVERR %b data %h", word, err, data));
    step(3 * NumCounters);
    read_all_counters();
    event_mode = 0;
    expect_read(AddrParError, error_word(1, TableCounters, 8'(word)));
    apb_write(AddrParStatus, TablesMask);

    // A clear before the restart leaves the word unheld, so it never reports
    event_mode = 2;
    step(50);
    event_mode = 0;
    drain_counters();
    apb_write(AddrParInject, InjectArm | 32'(TableCounters));
    wait_counter_flip(word);
    if (word < 0) return;
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(word, 1'b0, data);
    check(data == 0, $sformatf("counter %0d reads %0d after a clear", word, data));
    step(3 * NumCounters);
    read_all_counters();
    expect_read(AddrParStatus, 32'd0);
    check(err_irq === 1'b0, "err_irq_o high for a flipped word cleared before its restart");
  endtask

  // Random traffic

  function automatic logic [11:0] random_addr();
    int unsigned choice = $urandom_range(0, 99);
    if (choice < 70) begin
      return MappedAddr[$urandom_range(0, NumMapped-1)] |
          12'($urandom_range(0, 3) == 0 ? $urandom_range(0, 3) : 0);
    end
    if (choice < 80) begin
      return 12'($urandom_range(AddrCounterFirst, AddrCounterLast));
    end
    return 12'($urandom_range(0, 4095));
  endfunction

  function automatic logic [31:0] random_data();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'd0;
      1: return 32'hFFFF_FFFF;
      2: return 32'($urandom_range(0, 20));
      3: return {7'd0, 9'($urandom_range(250, 511)), 7'd0, 9'($urandom_range(250, 511))};
      4:
      return {
        16'($urandom_range(0, 65535)),
        4'($urandom_range(0, 15)),
        4'($urandom_range(0, 15)),
        4'($urandom_range(0, 15)),
        4'($urandom_range(0, 15))
      };
      default: return $urandom();
    endcase
  endfunction

  task automatic test_random(int unsigned transfers);
    logic        [31:0] unused_data;
    logic               unused_err;
    logic               unused_aborted;
    int unsigned        resets = 0;
    logic        [ 3:0] strobe;
    logic        [11:0] addr;
    logic        [31:0] data;
    logic               write;
    $display("[tb_regs] random traffic, %0d transfers", transfers);
    for (int unsigned index = 0; index < transfers; index++) begin
      // Raise a tag error now and then, sometimes across a transfer
      if ($urandom_range(0, 99) < 4) begin
        fork
          begin
            md_tag_error = 1'b1;
            step($urandom_range(1, 3));
            md_tag_error = 1'b0;
          end
        join_none
      end

      // Reset the block at a random point of a transfer now and then. The
      // reset lasts two edges at least, as the synchronizer of the block
      // gives, so the master has left the bus before the first cycle after it.
      if ($urandom_range(0, 999) < 2 && rst_n) begin
        resets++;
        fork
          begin
            step($urandom_range(0, 2));
            repeat ($urandom_range(1, 8)) #1ns;
            rst_n = 1'b0;
            step($urandom_range(2, 5));
            rst_n = 1'b1;
          end
        join_none
      end

      strobe = 4'($urandom_range(0, 15));
      addr   = random_addr();
      data   = random_data();
      write  = $urandom_range(0, 1) == 1;

      // Arm a counter flip now and then, so that failing words meet the
      // traffic
      if ($urandom_range(0, 99) == 0) begin
        write  = 1'b1;
        addr   = AddrParInject;
        data   = InjectArm | 32'(TableCounters);
        strobe = 4'hF;
      end
      apb_transfer(write, addr, data, strobe, unused_data, unused_err, unused_aborted);
      if ($urandom_range(0, 3) == 0) begin
        step($urandom_range(1, 3));
      end

      if (index % 5000 == 4999) begin
        $display("[tb_regs]   %0d transfers, %0d resets", index + 1, resets);
      end
    end
    md_tag_error = 1'b0;
    step(8);
    check(rst_n === 1'b1, "reset still asserted after random traffic");
  endtask

  initial begin
    int unsigned seed;
    int unsigned transfers;
    errors               = 0;
    checked_reads        = 0;
    checked_writes       = 0;
    checked_errors       = 0;
    checked_reset_cycles = 0;
    aborted_transfers    = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("TRANSFERS=%d", transfers)) begin
      transfers = 20000;
    end
    void'($urandom(seed));
    $display("[tb_regs] seed %0d", seed);

    monitor_on = 1'b0;
    reset_fall_time = 0;
    last_sample_time = 0;
    model_reset();
    bus_idle();
    md_tag_error = 1'b0;
    event_mode = 0;
    strobes = '0;
    flush_active = 1'b0;
    checked_counter_reads = 0;
    held_write_reads = 0;
    scan_cycles = 0;
    test_en = 1'b0;
    par_mode = 0;
    par_error = '0;
    par_taken = '0;
    checked_par_cycles = 0;
    par_reports = 0;
    counter_restarts = 0;
    failing_reads_checked = 0;
    held_error_writes = 0;
    throttle_status = '0;
    for (int e = 0; e < 4; e++) begin
      throttle_status.cap[e] = 4'd9;
    end

    // Start reset with a falling edge, which the simulated flops need to clear
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    step();
    monitor_on = 1'b1;
    step(2);
    rst_n = 1'b1;

    test_reset_values();
    test_fields();
    test_strobes();
    test_clamping();
    test_errors();
    test_status();
    test_after_reset();
    test_reset_in_access();
    test_wait_states();
    test_counter_every_event();
    test_counter_timing();
    test_counter_clear();
    test_counter_carry();
    test_counter_race();
    test_counter_after_reset();
    test_scan_enable();
    test_parity_status();
    test_parity_inject();
    test_counter_parity();
    event_mode = 3;
    par_mode   = 1;
    test_random(transfers);
    event_mode = 0;
    par_mode   = 0;
    par_error  = '0;
    par_taken  = '0;

    $display("[tb_regs] checked %0d reads, %0d writes, %0d error responses, %0d reset cycles",
             checked_reads, checked_writes, checked_errors, checked_reset_cycles);
    $display("[tb_regs] %0d transfers abandoned at a reset, %0d responses checked for timing",
             aborted_transfers, checked_wait_states);
    $display("[tb_regs] %0d counter reads checked, %0d of them met the sweep write of their word",
             checked_counter_reads, held_write_reads);
    $display("[tb_regs] parity model checked in %0d cycles, %0d reports, %0d counter restarts",
             checked_par_cycles, par_reports, counter_restarts);
    $display("[tb_regs] %0d counter reads of a failing word checked", failing_reads_checked);
    check(par_reports > 1000 && counter_restarts >= 20, "too few parity reports reached the model");
    check(
        checked_reads > 1000 && checked_writes > 1000 && checked_errors > 100 &&
          checked_reset_cycles > 10,
        "too few transfers reached the monitor");
    if (errors != 0) begin
      $display("FAIL tb_regs: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS tb_regs");
    $finish;
  end

endmodule
