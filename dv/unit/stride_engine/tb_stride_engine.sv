// Stride engine unit testbench
// Plusargs: +SEED=<n> seeds the random phases (default 1).
// +ram_collisions makes the register-file models print each read of an
// address written in the same cycle.

module tb_stride_engine;
  import yd_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned Entries = 128;
  localparam int unsigned BufferJobs = 8;
  localparam int unsigned MaxErrors = 10;

  // One cycle of stimulus: a demand in n+1 and an optional flush
  typedef struct {
    bit         valid;
    bit         train;
    yd_pc_t     pc;
    yd_line_t   line;
    bit         huge;
    yd_degree_t degree;
    yd_level_t  level;
    bit         flush;
  } stim_t;

  // An entry whose last write carried a parity flip is corrupt. The cycle
  // of the training that wrote it tells whether a later training reads it
  // from the macro or from the engine's two write registers.
  typedef struct {
    bit          valid;
    logic [31:0] tag;
    logic [15:0] last;
    int          stride;
    int          conf;
    int          generated;
    bit          corrupt;
    longint      trained;
  } model_entry_t;

  // A job left to push: candidates still to come, whether one is out yet,
  // and for a job that went into the waiting file its push cycle, slot and
  // parity flip
  typedef struct {
    int     left;
    bit     started;
    bit     waits;
    longint pushed;
    int     slot;
    bit     corrupt;
  } model_job_t;

  logic         clk_i;
  logic         clk_en_i;
  logic         rst_ni;
  yd_demand_t   demand_i;
  logic         lookup_train_i;
  yd_routed_t   routed_i;
  logic         flush_i;
  logic         cand_valid_o;
  yd_cand_t     cand_o;
  logic         train_drop_o;
  yd_degree_t   page_cut_o;
  yd_activity_t activity_o;
  logic         busy_o;
  logic          [1:0] par_inject_i;
  logic          [1:0] par_inject_taken_o;
  yd_par_error_t [1:0] par_error_o;

  yd_stride_engine u_dut (
      .clk_i         (clk_i),
      .clk_en_i      (clk_en_i),
      .rst_ni        (rst_ni),
      .test_en_i     (1'b0),
      .demand_i      (demand_i),
      .lookup_train_i(lookup_train_i),
      .routed_i      (routed_i),
      .flush_i       (flush_i),
      .cand_valid_o  (cand_valid_o),
      .cand_o        (cand_o),
      .train_drop_o  (train_drop_o),
      .page_cut_o    (page_cut_o),
      .activity_o        (activity_o),
      .busy_o            (busy_o),
      .par_inject_i      (par_inject_i),
      .par_inject_taken_o(par_inject_taken_o),
      .par_error_o       (par_error_o)
  );

  // Reference model state
  model_entry_t model_table[Entries];
  yd_cand_t expect_queue[$];
  model_job_t job_left[$];
  bit expect_valid;
  yd_cand_t expect_cand;
  bit expect_write;
  int expect_write_index;
  bit expect_report;
  int expect_cut;
  stim_t routed_stim;
  int wait_pushes;

  // Parity flips armed as the register block arms them, held until taken,
  // for the training entries [0] and the waiting jobs [1]
  bit inject_armed[2];
  int parity_rate;
  longint flips_taken[2];
  longint reports_seen[2];

  // Scoreboard and statistics
  longint cycle;
  int errors;
  longint cands_seen;
  longint drops_seen;
  longint demands_sent;
  longint cut_seen;
  longint cut_triggers;
  longint gated_cycles;
  longint enabled_cycles;
  int cand_count[yd_line_t];
  typedef struct {
    yd_pc_t   pc;
    yd_line_t line;
  } drop_record_t;
  drop_record_t drop_log[$];
  yd_cand_t cand_log[$];

  // Table writes of the PCs under watch, decoded from the entry layout
  localparam int unsigned WatchMax = 4;
  int watch_count;
  yd_pc_t watch_pc[WatchMax];
  yd_line_t watch_start[WatchMax];
  int watch_writes[WatchMax];
  int interleaved_runs;
  longint first_cycle[yd_line_t];
  longint demand_cycle[yd_line_t];

  // Engine enable: forced high, or opened as yd_pf opens it, for a valid
  // record in n+1, a routed stride demand in n+2, busy_o, a flush or reset,
  // and now and then for nothing (another engine's record or CLOCK_FORCE).
  // With record_opens clear, a record opens the gate only with its lookup
  // train bit, as for a disabled engine.
  bit clock_gated;
  bit record_opens;
  int spurious_rate;
  longint record_closed_cycles;

  // Free-running clock
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Cycle watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle++;
      if (cycle > longint'(MaxCycles)) begin
        $display("FAIL stride_engine: watchdog expired after %0d cycles", cycle);
        $fatal(1, "stride_engine watchdog");
      end
    end
  end

  task automatic error(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("FAIL stride_engine: %0d errors, first shown above", errors);
      $fatal(1, "stride_engine failed");
    end
  endtask

  function automatic stim_t no_stim();
    stim_t s;
    s.valid = 1'b0;
    s.train = 1'b0;
    s.pc = '0;
    s.line = '0;
    s.huge = 1'b0;
    s.degree = '0;
    s.level = '0;
    s.flush = 1'b0;
    return s;
  endfunction

  function automatic stim_t demand(yd_pc_t pc, yd_line_t line, bit huge, int degree, int level,
                                   bit train = 1'b1);
    stim_t s;
    s = no_stim();
    s.valid = 1'b1;
    s.train = train;
    s.pc = pc;
    s.line = line;
    s.huge = huge;
    s.degree = yd_degree_t'(degree);
    s.level = yd_level_t'(level);
    return s;
  endfunction

  function automatic yd_demand_t to_demand(stim_t s);
    yd_demand_t d;
    d = '0;
    d.valid = s.valid;
    d.pc = s.pc;
    d.pc_hash = pc_fold(s.pc);
    d.line = s.line;
    d.huge = s.huge;
    d.access = YD_ACC_LOAD;
    return d;
  endfunction

  function automatic yd_routed_t to_routed(stim_t s);
    yd_routed_t r;
    r = '0;
    r.demand = to_demand(s);
    r.route.eng[YD_ENG_STRIDE].train = s.valid && s.train;
    r.route.eng[YD_ENG_STRIDE].degree = s.degree;
    r.route.eng[YD_ENG_STRIDE].level = s.level;
    return r;
  endfunction

  function automatic bit same_page(yd_line_t a, yd_line_t b, bit huge);
    if (huge) return a[YD_LINE_W-1:YD_PAGE_2M_LINE_BITS] == b[YD_LINE_W-1:YD_PAGE_2M_LINE_BITS];
    return a[YD_LINE_W-1:YD_PAGE_4K_LINE_BITS] == b[YD_LINE_W-1:YD_PAGE_4K_LINE_BITS];
  endfunction

  // Clear the model as a reset does
  function automatic void model_reset();
    for (int i = 0; i < Entries; i++) begin
      model_table[i].valid = 1'b0;
      model_table[i].corrupt = 1'b0;
      model_table[i].trained = -10;
    end
    expect_queue.delete();
    job_left.delete();
    expect_valid = 1'b0;
    expect_write = 1'b0;
    expect_write_index = 0;
    expect_report = 1'b0;
    expect_cut = 0;
    routed_stim = no_stim();
    wait_pushes = 0;
    inject_armed = '{1'b0, 1'b0};
  endfunction

  // Train one routed demand and return its drop decision. A valid entry
  // that is read from the macro with a parity flip trains as a miss, which
  // rewrites it. A job goes into the waiting file when any job is left to
  // push at the start of the cycle (queued).
  function automatic bit model_train(stim_t s, bit queued, output bit write, output int cut,
                                     output bit fails, output bit pushed);
    int index;
    model_entry_t e;
    yd_cand_t cands[$];
    logic [15:0] delta16;
    int delta;
    bit drop;
    int reach;
    int floor;
    write = 1'b0;
    cut = 0;
    fails = 1'b0;
    pushed = 1'b0;
    if (!(s.valid && s.train)) return 1'b0;
    index = int'(pc_fold(s.pc)) % Entries;
    e = model_table[index];
    // The entries trained in the last two cycles come from the write registers
    if (e.valid && e.corrupt && e.trained < cycle - 2) begin
      fails = 1'b1;
      e.valid = 1'b0;
    end
    if (!e.valid || e.tag != s.pc[31:0]) begin
      e.valid = 1'b1;
      e.tag = s.pc[31:0];
      e.last = s.line[15:0];
      e.stride = 0;
      e.conf = 0;
      e.generated = 0;
      write = 1'b1;
    end else begin
      delta16 = s.line[15:0] - e.last;
      delta   = int'($signed(delta16));
      if (delta != 0) begin
        write = 1'b1;
        if (delta == e.stride) begin
          e.conf = (e.conf == 3) ? 3 : e.conf + 1;
          e.generated = (e.generated == 0) ? 0 : e.generated - 1;
        end else begin
          e.generated = 0;
          if (e.conf >= 2) begin
            e.conf = e.conf - 1;
          end else if (delta >= -32 && delta <= 32) begin
            e.stride = delta;
            e.conf   = 1;
          end else begin
            e.stride = 0;
            e.conf   = 0;
          end
        end
        e.last = s.line[15:0];
        if (e.conf >= 2 && e.stride != 0) begin
          // Cut the j beyond the last one inside the page
          reach = 0;
          for (int j = 1; j <= int'(s.degree); j++) begin
            if (!same_page(s.line + yd_line_t'(longint'(j * e.stride)), s.line, s.huge)) break;
            reach = j;
          end
          floor = (e.generated > reach) ? e.generated : reach;
          cut   = (int'(s.degree) > floor) ? int'(s.degree) - floor : 0;
          for (int j = e.generated + 1; j <= int'(s.degree); j++) begin
            yd_line_t target;
            yd_cand_t c;
            target = s.line + yd_line_t'(longint'(j * e.stride));
            if (!same_page(target, s.line, s.huge)) break;
            c.trigger = s.line;
            c.offset = yd_offset_t'(j * e.stride);
            c.huge = s.huge;
            c.engine = YD_ENG_STRIDE;
            c.pc_hash = pc_fold(s.pc);
            c.level = s.level;
            cands.push_back(c);
          end
          e.generated = e.generated + cands.size();
        end
      end
    end
    // A dropped job still trains the entry, which keeps its generated count
    drop = (cands.size() != 0) && (job_left.size() == BufferJobs) && (job_left[0].left > 1);
    if (drop) begin
      e.generated = e.generated - cands.size();
      cands.delete();
      cut = 0;
    end
    if (write) begin
      e.corrupt = 1'b0;
      e.trained = cycle;
    end
    model_table[index] = e;
    if (cands.size() != 0) begin
      model_job_t j;
      j.left = cands.size();
      j.started = 1'b0;
      j.waits = queued;
      j.pushed = cycle;
      j.slot = wait_pushes % 8;
      j.corrupt = 1'b0;
      if (queued) begin
        wait_pushes++;
        pushed = 1'b1;
      end
      job_left.push_back(j);
      foreach (cands[i]) expect_queue.push_back(cands[i]);
    end
    return drop;
  endfunction

  function automatic string describe_mismatch(yd_cand_t got, yd_cand_t want);
    int got_offset;
    int want_offset;
    got_offset  = int'($signed(got.offset));
    want_offset = int'($signed(want.offset));
    return $sformatf(
        "cand_o %h %0d %0d %h, expected %h %0d %0d %h (trigger offset level hash)",
        got.trigger,
        got_offset,
        got.level,
        got.pc_hash,
        want.trigger,
        want_offset,
        want.level,
        want.pc_hash
    );
  endfunction

  // Run one clock cycle: drive, check, and advance the model
  task automatic step(stim_t s);
    bit drop;
    bit write;
    int cut;
    bit fails;
    bit pushed;
    bit queued;
    bit wait_drop;
    int wait_slot;
    @(negedge clk_i);
    demand_i = to_demand(s);
    lookup_train_i = s.valid && s.train;
    routed_i = to_routed(routed_stim);
    flush_i = s.flush;
    par_inject_i = {inject_armed[1], inject_armed[0]};
    clk_en_i = !clock_gated || (s.valid && (record_opens || s.train)) ||
        (routed_stim.valid && routed_stim.train) || busy_o === 1'b1 || s.flush || !rst_ni ||
        ($urandom_range(0, 99) < spurious_rate);
    if (clk_en_i) enabled_cycles++;
    else gated_cycles++;
    if (!clk_en_i && s.valid) record_closed_cycles++;
    #1;

    // Check the registered outputs against last cycle's prediction
    if (cand_valid_o !== expect_valid) begin
      error($sformatf("cand_valid_o %b, expected %b", cand_valid_o, expect_valid));
    end else if (expect_valid && (cand_o !== expect_cand)) begin
      error(describe_mismatch(cand_o, expect_cand));
    end
    if (page_cut_o !== yd_degree_t'(expect_cut)) begin
      error($sformatf("page_cut_o %0d, expected %0d", page_cut_o, expect_cut));
    end
    if (expect_cut != 0) begin
      cut_seen += longint'(expect_cut);
      cut_triggers++;
    end
    // The activity counts the lookup read and the table write, which the
    // table's own write port shows apart
    if (activity_o !== yd_activity_t'(expect_write) + yd_activity_t'(s.valid && s.train)) begin
      error($sformatf("activity_o %0d, expected a write %b and a read %b", activity_o,
                      expect_write, s.valid && s.train));
    end
    if (u_dut.u_table.wr_en_i !== expect_write) begin
      error($sformatf("table write %b, expected %b", u_dut.u_table.wr_en_i, expect_write));
    end
    if (u_dut.u_table.wr_en_i === 1'b1) watch_write();

    // An armed flip rides on the table write of this cycle, and the entry
    // trained last cycle reports with its rewrite
    if (par_inject_taken_o[0] !== (inject_armed[0] && expect_write)) begin
      error($sformatf("table flip taken %b, expected %b", par_inject_taken_o[0],
                      inject_armed[0] && expect_write));
    end
    if (inject_armed[0] && expect_write) begin
      model_table[expect_write_index].corrupt = 1'b1;
      inject_armed[0] = 1'b0;
      flips_taken[0]++;
    end
    if (par_error_o[0].valid !== expect_report) begin
      error($sformatf("table parity report %b, expected %b", par_error_o[0].valid, expect_report));
    end else if (expect_report) begin
      reports_seen[0]++;
      if (par_error_o[0].table_id !== YD_PAR_STRIDE_TABLE ||
          par_error_o[0].index !== YD_PAR_INDEX_W'(expect_write_index)) begin
        error($sformatf("table parity report names table %0d entry %0d, expected entry %0d",
                        par_error_o[0].table_id, par_error_o[0].index, expect_write_index));
      end
    end

    // A job that starts from the waiting file this cycle is read from the
    // file unless it was pushed in the cycle reports_before, and a flipped one is
    // dropped without a candidate
    queued = job_left.size() != 0;
    wait_drop = 1'b0;
    wait_slot = 0;
    if (queued && !job_left[0].started && job_left[0].waits && job_left[0].corrupt &&
        job_left[0].pushed < cycle - 1) begin
      wait_drop = 1'b1;
      wait_slot = job_left[0].slot;
      repeat (job_left[0].left) void'(expect_queue.pop_front());
      void'(job_left.pop_front());
    end
    if (par_error_o[1].valid !== wait_drop) begin
      error($sformatf("waiting job parity report %b, expected %b", par_error_o[1].valid,
                      wait_drop));
    end else if (wait_drop) begin
      reports_seen[1]++;
      if (par_error_o[1].table_id !== YD_PAR_STRIDE_WAIT ||
          par_error_o[1].index !== YD_PAR_INDEX_W'(wait_slot)) begin
        error($sformatf("waiting job parity report names table %0d slot %0d, expected slot %0d",
                        par_error_o[1].table_id, par_error_o[1].index, wait_slot));
      end
    end
    if (cand_valid_o === 1'b1) begin
      cands_seen++;
      cand_log.push_back(cand_o);
      if (cand_count.exists(cand_o.trigger)) cand_count[cand_o.trigger]++;
      else cand_count[cand_o.trigger] = 1;
      if (!first_cycle.exists(cand_o.trigger)) first_cycle[cand_o.trigger] = cycle;
    end

    // Train the routed demand and compare the drop decision
    drop = model_train(routed_stim, queued, write, cut, fails, pushed);
    if (train_drop_o !== (drop || wait_drop)) begin
      error($sformatf("train_drop_o %b, expected a training drop %b and a waiting job drop %b",
                      train_drop_o, drop, wait_drop));
    end
    if (par_inject_taken_o[1] !== (inject_armed[1] && pushed)) begin
      error($sformatf("waiting job flip taken %b, expected %b", par_inject_taken_o[1],
                      inject_armed[1] && pushed));
    end
    if (inject_armed[1] && pushed) begin
      job_left[job_left.size()-1].corrupt = 1'b1;
      inject_armed[1] = 1'b0;
      flips_taken[1]++;
    end
    if (drop) begin
      drops_seen++;
      drop_log.push_back('{pc: routed_stim.pc, line: routed_stim.line});
    end
    if (s.flush) begin
      for (int i = 0; i < Entries; i++) model_table[i].valid = 1'b0;
    end

    // Register this cycle's candidate and write. A dropped waiting job
    // leaves the output empty for a cycle.
    expect_write = write;
    expect_write_index = int'(pc_fold(routed_stim.pc)) % Entries;
    expect_report = fails;
    expect_cut = cut;
    expect_valid = 1'b0;
    if (expect_queue.size() != 0 && !wait_drop) begin
      expect_valid = 1'b1;
      expect_cand = expect_queue.pop_front();
      job_left[0].left--;
      job_left[0].started = 1'b1;
      if (job_left[0].left == 0) void'(job_left.pop_front());
    end

    // Arm a random flip now and then
    if (parity_rate != 0 && !inject_armed[0] && !inject_armed[1] &&
        $urandom_range(0, parity_rate - 1) == 0) begin
      inject_armed[$urandom_range(0, 1)] = 1'b1;
    end

    if (s.valid) begin
      demands_sent++;
      demand_cycle[s.line] = cycle;
    end
    routed_stim = s;
  endtask

  // Check a table write of a watched PC. Its k-th demand walks one line up
  // from its start, so the k-th write holds that line, stride 1 and the
  // confidence of k matches.
  task automatic watch_write();
    logic [60:0] word;
    logic [31:0] tag;
    logic [15:0] last;
    int stride;
    int conf;
    int generated;
    int k;
    int want_stride;
    int want_conf;
    word = u_dut.u_table.wr_data_i;
    tag = word[60:29];
    last = word[28:13];
    stride = int'($signed(word[12:6]));
    conf = int'(word[5:4]);
    generated = int'(word[3:0]);
    for (int w = 0; w < watch_count; w++) begin
      if (tag != watch_pc[w][31:0]) continue;
      k = watch_writes[w];
      watch_writes[w]++;
      want_stride = (k == 0) ? 0 : 1;
      want_conf = (k < 3) ? k : 3;
      if (last != 16'(watch_start[w] + yd_line_t'(k)) || stride != want_stride ||
          conf != want_conf || generated > 9) begin
        error($sformatf(
              "PC %0d write %0d: last %h stride %0d conf %0d generated %0d, expected last %h stride %0d conf %0d",
              w,
              k,
              last,
              stride,
              conf,
              generated,
              16'(watch_start[w] + yd_line_t'(k)),
              want_stride,
              want_conf
              ));
      end
    end
  endtask

  task automatic idle(int n);
    repeat (n) step(no_stim());
  endtask

  // Let every job drain
  task automatic drain();
    int guard;
    guard = 0;
    idle(2);
    while ((expect_queue.size() != 0 || busy_o) && guard < 200) begin
      idle(1);
      guard++;
    end
    if (busy_o) error("engine still busy after draining");
  endtask

  task automatic clear_stats();
    cand_count.delete();
    first_cycle.delete();
    demand_cycle.delete();
    drop_log.delete();
    cand_log.delete();
  endtask

  function automatic int count_of(yd_line_t trigger);
    return cand_count.exists(trigger) ? cand_count[trigger] : 0;
  endfunction

  // Assert reset for a few cycles in the middle of a cycle
  task automatic reset_mid(int cycles);
    @(posedge clk_i);
    #2;
    rst_ni = 1'b0;
    demand_i = '0;
    lookup_train_i = 1'b0;
    routed_i = '0;
    flush_i = 1'b0;
    clk_en_i = 1'b1;
    par_inject_i = '0;
    model_reset();
    #1;
    if (cand_valid_o !== 1'b0) error("cand_valid_o high during reset");
    repeat (cycles) begin
      @(negedge clk_i);
      if (cand_valid_o !== 1'b0 || busy_o !== 1'b0) error("outputs active during reset");
    end
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Make a PC of the same hash: kind 0 and 1 change the tag in its lowest or
  // highest bit, kind 2 changes only bits above the tag
  function automatic yd_pc_t alias_pc(yd_pc_t pc, int kind = 0);
    case (kind)
      0: return pc ^ 47'h401;
      1: return pc ^ (47'd1 << 31) ^ (47'd1 << 41);
      default: return pc ^ (47'd1 << 32) ^ (47'd1 << 42);
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------------

  task automatic test_first_timing();
    yd_pc_t   pc;
    yd_line_t base;
    $display("[%0d] first candidate timing", cycle);
    clear_stats();
    pc   = 47'h1000_2040;
    base = 50'h12_3400_0010;
    step(demand(pc, base, 0, 4, 2));
    idle(5);
    step(demand(pc, base + 3, 0, 4, 2));
    idle(5);
    step(demand(pc, base + 6, 0, 4, 2));
    idle(8);
    step(demand(pc, base + 9, 0, 4, 2));
    idle(8);

    // Come back after the engine enable has been low for a long time
    idle(60);
    step(demand(pc, base + 12, 0, 4, 2));
    idle(8);
    if (count_of(base + 12) != 1)
      error($sformatf("demand after idling gave %0d candidates, expected 1", count_of(base + 12)));
    if (count_of(base) != 0 || count_of(base + 3) != 0) error("untrained demand generated");
    if (count_of(base + 6) != 4)
      error($sformatf("training demand gave %0d candidates, expected 4", count_of(base + 6)));
    if (count_of(base + 9) != 1)
      error($sformatf("steady demand gave %0d candidates, expected 1", count_of(base + 9)));
    foreach (first_cycle[t]) begin
      // demand_i is cycle n+1, so the first candidate must be valid two cycles later
      if (first_cycle[t] != demand_cycle[t] + 2) begin
        error($sformatf(
              "first candidate of %h at cycle %0d, demand in n+1 at %0d",
              t,
              first_cycle[t],
              demand_cycle[t]
              ));
      end
    end
    drain();
  endtask

  task automatic test_steady_state();
    yd_pc_t pc;
    yd_line_t base;
    int gap;
    $display("[%0d] steady state, one candidate per demand", cycle);
    for (int pass = 0; pass < 3; pass++) begin
      clear_stats();
      gap  = (pass == 0) ? 3 : (pass == 1) ? 0 : 1;
      pc   = 47'h2000_0100 + 47'(pass * 8);
      base = 50'h3_0000_8000 + 50'(pass) * 50'h10_0000;
      for (int k = 0; k < 200; k++) begin
        step(demand(pc, base + yd_line_t'(k), 1, 9, 6));
        if (gap != 0) idle(gap);
      end
      drain();
      if (count_of(base + 2) != 9)
        error($sformatf("warm-up gave %0d candidates, expected 9", count_of(base + 2)));
      for (int k = 3; k < 200; k++) begin
        if (count_of(base + yd_line_t'(k)) != 1) begin
          error($sformatf(
                "gap %0d demand %0d gave %0d candidates, expected exactly 1",
                gap,
                k,
                count_of(
                    base + yd_line_t'(k)
                )
                ));
        end
      end
      $display("[%0d]   gap %0d: 197 steady demands, one candidate each, drops so far %0d", cycle,
               gap, drops_seen);
    end
    if (drops_seen != 0) error("steady state dropped a demand");
  endtask

  task automatic test_page_limit();
    yd_pc_t pc;
    yd_line_t page;
    int stride;
    int gap;
    $display("[%0d] page limit, stride 8 lines on 4 KB pages at degree 8", cycle);
    for (int pass = 0; pass < 4; pass++) begin
      clear_stats();
      stride = (pass < 2) ? 8 : -8;
      gap = (pass % 2 == 0) ? 0 : 2;
      pc = 47'h3000_0200 + 47'(pass * 16);
      page = 50'h4_0000_0000 + 50'(pass) * 50'h1000;
      for (int k = 0; k < 32; k++) begin
        yd_line_t l;
        l = (stride > 0) ? page + yd_line_t'(8 * k) : page + 50'd255 - yd_line_t'(8 * k);
        step(demand(pc, l, 0, 8, 3));
        if (gap != 0) idle(gap);
      end
      drain();
      // Every line of the walk after the training demand is generated exactly once
      for (int k = 0; k < 32; k++) begin
        yd_line_t l;
        int expected;
        int pos;
        l   = (stride > 0) ? page + yd_line_t'(8 * k) : page + 50'd255 - yd_line_t'(8 * k);
        pos = k % 8;
        if (k < 2) expected = 0;
        else if (k == 2) expected = 5;
        else if (pos == 0) expected = 7;
        else expected = 0;
        if (count_of(l) != expected) begin
          error($sformatf(
                "stride %0d demand %0d (page slot %0d) gave %0d candidates, expected %0d",
                stride,
                k,
                pos,
                count_of(
                    l
                ),
                expected
                ));
        end
      end
    end
  endtask

  // Check the page cut against counts worked out by hand
  task automatic expect_cut_total(longint start_cut, int expected, string what);
    if (cut_seen - start_cut != expected) begin
      error($sformatf("%s: page cut %0d, expected %0d", what, cut_seen - start_cut, expected));
    end
  endtask

  task automatic test_page_cut();
    yd_pc_t   pc;
    yd_line_t page;
    longint   start_cut;
    $display("[%0d] page cut near the end of a 4 KB and a 2 MB page", cycle);
    clear_stats();

    // Stride +8 at degree 8 up to the end of a 4 KB page: the demand at 40
    // generates 48 and 56 and cuts 6, the one at 48 cuts 7 and the one at 56
    // cuts 8
    pc = 47'h0a00_0700;
    page = 50'h2_4680_1000;
    start_cut = cut_seen;
    for (int k = 0; k < 5; k++) begin
      step(demand(pc, page + yd_line_t'(24 + 8 * k), 0, 8, 2));
      idle(1);
    end
    drain();
    expect_cut_total(start_cut, 21, "4 KB page end, stride +8");
    if (count_of(page + 50'd40) != 2 || count_of(page + 50'd48) != 0 ||
        count_of(page + 50'd56) != 0) begin
      error("4 KB page end: wrong candidates before the edge");
    end

    // Stride -32 at degree 9 down to the start of a 2 MB page: cuts of 5, 6,
    // 7, 8 and 9 from positions 136, 104, 72, 40 and 8
    pc = 47'h0a00_0904;
    page = 50'h3_0000_8000;
    start_cut = cut_seen;
    for (int k = 0; k < 7; k++) begin
      step(demand(pc, page + yd_line_t'(200 - 32 * k), 1, 9, 5));
    end
    drain();
    expect_cut_total(start_cut, 35, "2 MB page start, stride -32");
    if (count_of(page + 50'd136) != 4) begin
      error($sformatf("2 MB page start: %0d candidates from 136, expected 4",
                      count_of(page + 50'd136)));
    end

    // Stride +32 at degree 9 up to the end of a 2 MB page: the demand at
    // 32,575 generates 6 and cuts 3, and the five after it cut 4 to 8
    pc = 47'h0a00_0b08;
    page = 50'h3_0001_0000;
    start_cut = cut_seen;
    for (int k = 0; k < 8; k++) begin
      step(demand(pc, page + yd_line_t'(32511 + 32 * k), 1, 9, 5));
    end
    drain();
    expect_cut_total(start_cut, 33, "2 MB page end, stride +32");
    if (count_of(page + 50'd32575) != 6) begin
      error($sformatf("2 MB page end: %0d candidates from 32,575, expected 6",
                      count_of(page + 50'd32575)));
    end

    // A huge page does not cut at a 4 KB boundary inside it
    pc = 47'h0a00_0d0c;
    page = 50'h3_0002_0000;
    start_cut = cut_seen;
    for (int k = 0; k < 6; k++) begin
      step(demand(pc, page + yd_line_t'(50 + 4 * k), 1, 4, 1));
    end
    drain();
    expect_cut_total(start_cut, 0, "huge page across a 4 KB boundary");
  endtask

  task automatic test_negative_and_changes();
    yd_pc_t pc;
    yd_line_t l;
    int strides[6] = '{-1, -5, -32, 32, 33, -33};
    $display("[%0d] negative strides and stride changes", cycle);
    pc = 47'h4000_0300;
    l  = 50'h5_0000_4000;
    foreach (strides[i]) begin
      for (int k = 0; k < 12; k++) begin
        l = l + yd_line_t'(longint'(strides[i]));
        step(demand(pc, l, (i % 2) == 1, 9, 1));
        idle(k % 3);
      end
    end
    // Alternate two strides so confidence rises and falls
    for (int k = 0; k < 40; k++) begin
      l = l + ((k % 5 == 4) ? 50'd3 : 50'd2);
      step(demand(pc, l, 1, 5, 2));
    end
    // Repeat a line, then jump far away and come back
    step(demand(pc, l, 1, 5, 2));
    step(demand(pc, l + 50'd1000, 1, 5, 2));
    step(demand(pc, l + 50'd1002, 1, 5, 2));
    step(demand(pc, l + 50'd1004, 1, 5, 2));
    step(demand(pc, l + 50'd1006, 1, 5, 2));
    // Lower the degree below the count already generated
    for (int k = 0; k < 12; k++) begin
      step(demand(pc, l + 50'd1008 + yd_line_t'(2 * k), 1, (k < 2) ? 9 : 3, 2));
    end
    drain();
  endtask

  task automatic test_back_to_back();
    yd_pc_t   a;
    yd_pc_t   b;
    yd_pc_t   c;
    yd_line_t la;
    yd_line_t lb;
    $display("[%0d] back-to-back demands of one PC and of two PCs", cycle);
    a  = 47'h5000_0400;
    b  = 47'h5000_0800;
    c  = alias_pc(a);
    la = 50'h6_0000_1000;
    lb = 50'h6_0040_2000;
    // Two PCs with different indices, interleaved every cycle
    for (int k = 0; k < 30; k++) begin
      step(demand(a, la + yd_line_t'(k), 1, 5, 1));
      step(demand(b, lb - yd_line_t'(2 * k), 1, 4, 2));
    end
    drain();
    // Two PCs of one index, interleaved with gaps of zero, one and two cycles
    for (int gap = 0; gap < 3; gap++) begin
      for (int k = 0; k < 10; k++) begin
        step(demand(a, la + 50'd100 + yd_line_t'(k), 1, 5, 1));
        idle(gap);
        step(demand(c, lb + yd_line_t'(3 * k), 1, 5, 1));
        idle(gap);
      end
    end
    drain();
    // One PC with mixed gaps, then an alias in between two of its demands
    for (int k = 0; k < 30; k++) begin
      step(demand(a, la + 50'd200 + yd_line_t'(2 * k), 1, 7, 4));
      idle(k % 3);
    end
    step(demand(c, lb, 1, 7, 4));
    step(demand(a, la + 50'd262, 1, 7, 4));
    step(demand(alias_pc(a, 1), lb + 50'd40, 1, 7, 4));
    step(demand(a, la + 50'd264, 1, 7, 4));
    step(demand(alias_pc(a, 2), la + 50'd266, 1, 7, 4));
    step(demand(a, la + 50'd264, 1, 7, 4));
    step(demand(a, la + 50'd266, 1, 7, 4));
    step(demand(a, la + 50'd268, 1, 7, 4));
    drain();
  endtask

  task automatic test_huge_pages();
    yd_pc_t   pc;
    yd_line_t edge_line;
    $display("[%0d] huge pages", cycle);
    pc = 47'h6000_0500;
    // Walk up to the end of a 2 MB page at stride 32, and across it
    edge_line = 50'h7_0000_8000;
    for (int k = -12; k < 6; k++) begin
      step(demand(pc, edge_line + yd_line_t'(longint'(32 * k)), 1, 9, 5));
    end
    drain();
    // Walk down from the start of a 2 MB page at stride -32
    for (int k = 12; k > -6; k--) begin
      step(demand(pc, edge_line + yd_line_t'(longint'(32 * k)), 1, 9, 5));
    end
    drain();
    // Cross a 4 KB boundary inside a huge page, then the same lines as 4 KB pages
    for (int k = 0; k < 20; k++) begin
      step(demand(pc + 1, 50'h7_1234_0030 + yd_line_t'(k), 1, 9, 5));
    end
    drain();
    for (int k = 0; k < 20; k++) begin
      step(demand(pc + 2, 50'h7_1234_2030 + yd_line_t'(k), 0, 9, 5));
    end
    drain();
  endtask

  task automatic test_drop_rule();
    yd_pc_t pcs[10];
    yd_line_t base[10];
    longint drops_before;
    $display("[%0d] generation buffer full", cycle);
    for (int i = 0; i < 10; i++) begin
      pcs[i]  = 47'h7000_0000 + 47'(i * 47'h1_0000) + 47'(i);
      base[i] = 50'h8_0000_0000 + 50'(i) * 50'h10_0000;
    end
    // The tenth burst would reach five lines and cut four at the end of its
    // 2 MB page, and its drop must report no cut
    base[9] = base[9] + 50'd32739;
    // Bring ten PCs to one confirmation short of generating
    for (int i = 0; i < 10; i++) begin
      step(demand(pcs[i], base[i], 1, 9, 3));
      idle(2);
      step(demand(pcs[i], base[i] + 50'd4, 1, 9, 3));
      idle(2);
    end
    drain();
    // Ten bursts of nine back to back: the tenth finds eight jobs ahead of it
    drops_before = drops_seen;
    for (int i = 0; i < 10; i++) begin
      step(demand(pcs[i], base[i] + 50'd8, 1, 9, 3));
    end
    // A demand that generates nothing is taken even now
    step(demand(47'h7fff_0000, 50'h9_0000_0000, 1, 9, 3));
    drain();
    if (drops_seen - drops_before != 1) begin
      error($sformatf("%0d drops, expected exactly the tenth burst", drops_seen - drops_before));
    end
    // The dropped demand still trained, so the next one confirms the stride
    // and makes up four of the five dropped lines. The fifth is its own line.
    step(demand(pcs[9], base[9] + 50'd12, 1, 9, 3));
    step(demand(pcs[9], base[9] + 50'd16, 1, 9, 3));
    drain();
    if (count_of(base[9] + 50'd12) != 4 || count_of(base[9] + 50'd16) != 0) begin
      error($sformatf(
            "after the drop: %0d and %0d candidates, expected 4 and 0",
            count_of(
                base[9] + 50'd12
            ),
            count_of(
                base[9] + 50'd16
            )
            ));
    end
  endtask

  // Several PCs alternate every cycle over unit-stride streams at degree 9.
  // Every demand must train, so the stride and confidence never move, and
  // each PC gets every line its demands reach, in order and once, except a
  // line that only a dropped job could reach.
  task automatic test_interleaved(int pcs_count, int demands_per_pc);
    yd_pc_t pcs[WatchMax];
    yd_line_t start[WatchMax];
    bit hashes[int];
    longint drops_before;
    int gaps;
    $display("[%0d] %0d PCs alternating every cycle, unit stride, degree 9", cycle, pcs_count);
    clear_stats();
    drops_before = drops_seen;
    // Take fresh PCs and pages on every run
    for (int k = 0; k < pcs_count; k++) begin
      int n;
      n = interleaved_runs * WatchMax + k;
      pcs[k] = 47'h0b00_1000 + 47'(n * 47'h0404) + 47'(n * 47'h1_0000_0000);
      start[k] = 50'h0c_0000_0000 + 50'(n) * 50'h100_0000 + 50'(17 * n + 5);
      if (hashes.exists(int'(pc_fold(pcs[k]) % Entries))) error("interleaved PCs share an entry");
      hashes[int'(pc_fold(pcs[k]) % Entries)] = 1'b1;
      watch_pc[k] = pcs[k];
      watch_start[k] = start[k];
      watch_writes[k] = 0;
    end
    watch_count = pcs_count;
    interleaved_runs++;

    // Send one demand a cycle, round robin
    for (int i = 0; i < demands_per_pc; i++) begin
      for (int k = 0; k < pcs_count; k++) begin
        step(demand(pcs[k], start[k] + yd_line_t'(i), 0, 9, 4 + k));
      end
    end
    drain();
    watch_count = 0;

    // Compare each PC's candidate lines with the lines its demands reach
    gaps = 0;
    for (int k = 0; k < pcs_count; k++) begin
      bit reached[yd_line_t];
      bit dropped[yd_line_t];
      yd_line_t previous;
      bit have_previous;
      int seen;
      int missing;
      if (watch_writes[k] != demands_per_pc) begin
        error($sformatf("PC %0d: %0d table writes for %0d demands", k, watch_writes[k],
                        demands_per_pc));
      end

      // The third demand is the first with confidence two
      for (int i = 2; i < demands_per_pc; i++) begin
        yd_line_t trigger;
        trigger = start[k] + yd_line_t'(i);
        for (int j = 1; j <= 9; j++) begin
          if (same_page(trigger + yd_line_t'(j), trigger, 1'b0)) reached[trigger+yd_line_t'(j)] = 1'b1;
        end
      end
      foreach (drop_log[d]) begin
        if (drop_log[d].pc != pcs[k]) continue;
        for (int j = 1; j <= 9; j++) begin
          yd_line_t target;
          target = drop_log[d].line + yd_line_t'(j);
          if (same_page(target, drop_log[d].line, 1'b0)) dropped[target] = 1'b1;
        end
      end

      // Lines in order, once, and only lines the demands reach
      have_previous = 1'b0;
      seen = 0;
      foreach (cand_log[c]) begin
        yd_line_t target;
        if (cand_log[c].pc_hash != pc_fold(pcs[k])) continue;
        target = cand_log[c].trigger + yd_line_t'(longint'($signed(cand_log[c].offset)));
        seen++;
        if (have_previous && target <= previous) begin
          error($sformatf("PC %0d: line %h after %h", k, target, previous));
        end
        if (!reached.exists(target)) error($sformatf("PC %0d: line %h not reached", k, target));
        else reached.delete(target);
        previous = target;
        have_previous = 1'b1;
      end

      // A line left out must lie in the reach of a dropped job
      missing = 0;
      foreach (reached[line]) begin
        missing++;
        if (!dropped.exists(line)) begin
          error($sformatf("PC %0d: line %h skipped without a drop", k, line));
        end
      end
      gaps += missing;
      $display("[%0d]   PC %0d: %0d lines, %0d left out by drops", cycle, k, seen, missing);
    end
    $display("[%0d]   %0d demands, %0d drops", cycle, pcs_count * demands_per_pc,
             drops_seen - drops_before);
  endtask

  task automatic test_flush();
    yd_pc_t pc;
    $display("[%0d] flush clears the table", cycle);
    pc = 47'h0800_0600;
    for (int k = 0; k < 6; k++) step(demand(pc, 50'h9_1000_0000 + yd_line_t'(k), 1, 4, 0));
    drain();
    begin
      stim_t s;
      s = no_stim();
      s.flush = 1'b1;
      step(s);
    end
    for (int k = 6; k < 12; k++) step(demand(pc, 50'h9_1000_0000 + yd_line_t'(k), 1, 4, 0));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Parity
  //--------------------------------------------------------------------------

  // Wait until the armed flip has been taken
  task automatic flip_taken(int table_id, string what);
    int guard;
    guard = 0;
    while (inject_armed[table_id] && guard < 20) begin
      idle(1);
      guard++;
    end
    if (inject_armed[table_id]) error($sformatf("%s: the armed flip was never taken", what));
  endtask

  task automatic expect_reports(longint reports_before, int table_id, int want, string what);
    if (reports_seen[table_id] - reports_before != longint'(want)) begin
      error($sformatf("%s: %0d parity reports, expected %0d", what,
                      reports_seen[table_id] - reports_before, want));
    end
  endtask

  task automatic test_parity_table();
    yd_pc_t pc;
    yd_line_t base;
    longint reports_before;
    $display("[%0d] parity of the training entries", cycle);
    clear_stats();
    pc = 47'h0d00_1200;
    base = 50'h0a_0000_1000;

    // Train a stride of 2, then flip the entry's next write
    for (int k = 0; k < 4; k++) begin
      step(demand(pc, base + yd_line_t'(2 * k), 0, 4, 3));
      idle(3);
    end
    reports_before = reports_seen[0];
    inject_armed[0] = 1'b1;
    step(demand(pc, base + 50'd8, 0, 4, 3));
    flip_taken(0, "trained entry");
    idle(3);

    // The next demand finds the entry failing, makes no candidate and
    // rewrites it, and the PC trains again from a miss
    step(demand(pc, base + 50'd10, 0, 4, 3));
    idle(3);
    expect_reports(reports_before, 0, 1, "failing trained entry");
    if (count_of(base + 50'd10) != 0) error("a failing entry made candidates");
    for (int k = 6; k < 9; k++) begin
      step(demand(pc, base + yd_line_t'(2 * k), 0, 4, 3));
      idle(3);
    end
    expect_reports(reports_before, 0, 1, "rewritten entry");
    if (count_of(base + 50'd12) != 0 || count_of(base + 50'd14) == 0) begin
      error("the rewritten entry did not train again from a miss");
    end
    drain();

    // A flipped entry read back through the write registers does not fail,
    // and a repeat of its line leaves the flipped word in the macro
    reports_before = reports_seen[0];
    inject_armed[0] = 1'b1;
    step(demand(pc, base + 50'd18, 0, 4, 3));
    step(demand(pc, base + 50'd18, 0, 4, 3));
    step(demand(pc, base + 50'd18, 0, 4, 3));
    idle(3);
    expect_reports(reports_before, 0, 0, "forwarded entry");
    step(demand(pc, base + 50'd20, 0, 4, 3));
    idle(3);
    expect_reports(reports_before, 0, 1, "flipped entry kept across repeats");
    drain();

    // A flush leaves the flipped word invalid, so it never fails
    reports_before = reports_seen[0];
    inject_armed[0] = 1'b1;
    step(demand(pc, base + 50'd22, 0, 4, 3));
    flip_taken(0, "entry before a flush");
    idle(3);
    begin
      stim_t f;
      f = no_stim();
      f.flush = 1'b1;
      step(f);
    end
    step(demand(pc, base + 50'd24, 0, 4, 3));
    idle(3);
    expect_reports(reports_before, 0, 0, "flipped entry after a flush");
    drain();
  endtask

  task automatic test_parity_wait();
    yd_pc_t pcs[10];
    yd_line_t base[10];
    longint reports_before;
    longint drops_before;
    $display("[%0d] parity of the waiting jobs", cycle);
    clear_stats();
    for (int i = 0; i < 10; i++) begin
      pcs[i]  = 47'h0e00_0000 + 47'(i * 47'h1_0000) + 47'(i);
      base[i] = 50'h0b_0000_0000 + 50'(i) * 50'h10_0000;
    end
    for (int i = 0; i < 10; i++) begin
      step(demand(pcs[i], base[i], 1, 9, 3));
      idle(2);
      step(demand(pcs[i], base[i] + 50'd4, 1, 9, 3));
      idle(2);
    end
    drain();

    // Ten bursts of nine back to back with a flip on the first job that
    // waits. That job is dropped when it would start, which leaves room for
    // the tenth burst in the same cycle.
    reports_before = reports_seen[1];
    drops_before = drops_seen;
    inject_armed[1] = 1'b1;
    for (int i = 0; i < 10; i++) begin
      step(demand(pcs[i], base[i] + 50'd8, 1, 9, 3));
    end
    drain();
    expect_reports(reports_before, 1, 1, "flipped waiting job");
    if (count_of(base[1] + 50'd8) != 0) error("a failing waiting job pushed candidates");
    if (count_of(base[0] + 50'd8) != 9 || count_of(base[2] + 50'd8) != 9 ||
        count_of(base[9] + 50'd8) != 9) begin
      error("the jobs around a failing waiting job lost candidates");
    end
    if (drops_seen != drops_before) begin
      error($sformatf("%0d trainings dropped, expected none", drops_seen - drops_before));
    end

    // A job that starts in the cycle after its push comes from the bypass
    // register, so a flip of its word is never read
    clear_stats();
    pcs[0] = 47'h0e80_0000;
    pcs[1] = 47'h0e90_0011;
    if (pc_fold(pcs[0]) % Entries == pc_fold(pcs[1]) % Entries) error("bypass PCs share an entry");
    for (int i = 0; i < 2; i++) begin
      step(demand(pcs[i], base[i] + 50'd100, 1, 2, 3));
      idle(2);
      step(demand(pcs[i], base[i] + 50'd104, 1, 2, 3));
      idle(2);
    end
    drain();
    reports_before = reports_seen[1];
    step(demand(pcs[0], base[0] + 50'd108, 1, 2, 3));
    inject_armed[1] = 1'b1;
    step(demand(pcs[1], base[1] + 50'd108, 1, 2, 3));
    flip_taken(1, "bypassed job");
    drain();
    expect_reports(reports_before, 1, 0, "bypassed job");
    if (count_of(base[1] + 50'd108) != 2) error("a bypassed job lost its candidates");
  endtask

  //--------------------------------------------------------------------------
  // Random traffic
  //--------------------------------------------------------------------------

  task automatic test_random(int seed, int cycles, bit with_reset, bit stress);
    yd_pc_t pcs[16];
    yd_line_t lines[16];
    int strides[16];
    bit huges[16];
    int degrees[16];
    int levels[16];
    int busy_rate;
    void'($urandom(seed));
    $display("[%0d] random traffic, seed %0d, %0d cycles, resets %0d, stress %0d", cycle, seed,
             cycles, with_reset, stress);
    for (int i = 0; i < 16; i++) begin
      pcs[i] = (i >= 12) ? alias_pc(pcs[i-12], i % 3) : 47'({$urandom(), $urandom()});
      huges[i] = stress || $urandom_range(0, 3) == 0;
      lines[i] = yd_line_t'({$urandom(), $urandom()});
      strides[i] = stress ? $urandom_range(1, 4) : $urandom_range(0, 64) - 32;
      degrees[i] = stress ? 9 : $urandom_range(1, 9);
      levels[i] = $urandom_range(0, 6);
    end
    // Stress runs a demand every cycle and breaks strides often, so bursts pile up
    busy_rate = stress ? 100 : $urandom_range(30, 100);
    for (int c = 0; c < cycles; c++) begin
      stim_t s;
      int i;
      s = no_stim();
      if ($urandom_range(0, 99) < busy_rate) begin
        i = $urandom_range(0, 15);
        case (stress ? 1 + 4 * int'($urandom_range(
            0, 4
        ) != 0) : $urandom_range(
            0, 19
        ))
          0: strides[i] = $urandom_range(0, 80) - 40;
          1: lines[i] = lines[i] + yd_line_t'($urandom_range(0, 200));
          2: degrees[i] = stress ? 9 : $urandom_range(1, 9);
          3: levels[i] = $urandom_range(0, 6);
          4: huges[i] = !huges[i];
          default: lines[i] = lines[i] + yd_line_t'(longint'(strides[i]));
        endcase
        s = demand(pcs[i], lines[i], huges[i], degrees[i], levels[i], $urandom_range(0, 9) != 0);
      end
      step(s);
      if (c % 20000 == 19999 && !stress) busy_rate = $urandom_range(30, 100);
      if (c % 3000 == 2999) record_opens = !record_opens;
      if (with_reset && (c % 5000 == 2500)) begin
        $display("[%0d]   reset in mid traffic", cycle);
        reset_mid($urandom_range(1, 4));
      end
      if (c % 7000 == 6999 && !busy_o && !routed_stim.valid && !s.valid) begin
        stim_t f;
        f = no_stim();
        f.flush = 1'b1;
        step(f);
      end
    end
    drain();
    $display("[%0d]   %0d demands, %0d candidates, %0d drops so far", cycle, demands_sent,
             cands_seen, drops_seen);
  endtask

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------

  initial begin
    int seed;
    errors = 0;
    cands_seen = 0;
    drops_seen = 0;
    cut_seen = 0;
    cut_triggers = 0;
    demands_sent = 0;
    gated_cycles = 0;
    enabled_cycles = 0;
    watch_count = 0;
    interleaved_runs = 0;
    clock_gated = 1'b1;
    record_opens = 1'b1;
    record_closed_cycles = 0;
    spurious_rate = 5;
    parity_rate = 0;
    flips_taken = '{0, 0};
    reports_seen = '{0, 0};
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_stride_engine: seed %0d", seed);

    rst_ni = 1'b0;
    demand_i = '0;
    lookup_train_i = 1'b0;
    routed_i = '0;
    flush_i = 1'b0;
    clk_en_i = 1'b1;
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    test_first_timing();
    test_steady_state();
    test_page_limit();
    test_page_cut();
    test_negative_and_changes();
    test_back_to_back();
    test_huge_pages();
    test_drop_rule();
    test_flush();
    test_parity_table();
    test_parity_wait();
    test_interleaved(2, 1500);
    test_interleaved(3, 1500);
    reset_mid(2);
    test_first_timing();

    // Alternate a forced and a gated engine enable over the random runs
    for (int r = 0; r < 4; r++) begin
      clock_gated = (r % 2) == 1;
      $display("[%0d] engine enable %s", cycle, clock_gated ? "gated" : "forced");
      test_random(seed * 1000 + r, 40000, r >= 2, 1'b0);
    end
    clock_gated = 1'b1;
    test_random(seed * 1000 + 4, 20000, 1'b1, 1'b1);

    // Flip words at random under the stress traffic
    parity_rate = 40;
    test_random(seed * 1000 + 5, 20000, 1'b1, 1'b1);
    parity_rate = 0;
    inject_armed = '{1'b0, 1'b0};
    clock_gated = 1'b0;
    record_opens = 1'b1;
    test_interleaved(2, 500);

    if (drops_seen == 0) error("no demand was dropped in the whole run");
    if (reports_seen[0] == 0 || reports_seen[1] == 0) error("a parity table never failed");
    $display("tb_stride_engine: parity flips taken %0d and %0d, reports %0d and %0d",
             flips_taken[0], flips_taken[1], reports_seen[0], reports_seen[1]);
    if (gated_cycles == 0) error("the engine enable was never low");
    if (record_closed_cycles == 0) error("no record met a closed engine enable");
    $display("tb_stride_engine: engine enable low in %0d cycles, high in %0d", gated_cycles,
             enabled_cycles);
    $display("tb_stride_engine: %0d records met a closed engine enable", record_closed_cycles);
    $display("tb_stride_engine: page cut %0d lines over %0d triggers", cut_seen, cut_triggers);
    if (errors != 0) begin
      $display("FAIL stride_engine: %0d errors", errors);
      $fatal(1, "stride_engine failed");
    end
    $display("tb_stride_engine: %0d demands, %0d candidates, %0d drops, %0d cycles", demands_sent,
             cands_seen, drops_seen, cycle);
    $display("PASS stride_engine");
    $finish;
  end

endmodule
