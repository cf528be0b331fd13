// Stream engine unit testbench

module tb_stream_engine;
  import yd_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned Trackers = 32;
  localparam int unsigned BufferJobs = 4;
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

  typedef struct {
    bit          valid;
    bit          huge;
    logic [15:0] tag;
    int          last;
    int          run;
    bit          down;
    int          ahead;
    longint      used;
    // The last word write carried a parity flip, and the cycle of the
    // training that wrote it tells whether a later hit reads the macro
    bit          corrupt;
    longint      trained;
  } model_tracker_t;

  logic         clk_i;
  logic         gate_en;
  logic         force_clock;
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
  logic         par_inject_i;
  logic         par_inject_taken_o;
  yd_par_error_t par_error_o;

  // Drive the engine clock enable the way the top does
  assign gate_en = (demand_i.valid && lookup_train_i) ||
      (routed_i.demand.valid && routed_i.route.eng[YD_ENG_STREAM].train) || busy_o || flush_i ||
      force_clock || !rst_ni;

  yd_stream_engine u_dut (
      .clk_i         (clk_i),
      .clk_en_i      (gate_en),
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
  model_tracker_t model_trk[Trackers];
  longint use_count;
  yd_cand_t expect_queue[$];
  int job_left[$];
  bit expect_write;
  int expect_write_tracker;
  bit expect_report;
  int expect_cut;
  stim_t routed_stim;

  // A parity flip armed as the register block arms it, held until taken
  bit inject_armed;
  int parity_rate;
  longint flips_taken;
  longint reports_seen;

  // Scoreboard and statistics
  longint cycle;
  int errors;
  longint cands_seen;
  longint drops_seen;
  longint demands_sent;
  longint gated_cycles;
  longint cut_seen;
  longint cut_triggers;
  int cand_count[yd_line_t];
  int target_count[yd_line_t];
  longint first_cycle[yd_line_t];
  longint demand_cycle[yd_line_t];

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
        $display("FAIL stream_engine: watchdog expired after %0d cycles", cycle);
        $fatal(1, "stream_engine watchdog");
      end
    end
  end

  task automatic error(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("FAIL stream_engine: %0d errors, first shown above", errors);
      $fatal(1, "stream_engine failed");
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

  function automatic stim_t demand(yd_line_t line, bit huge, int degree, int level = 1,
                                   bit train = 1'b1, yd_pc_t pc = 47'h1234_5678);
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

  // Route the demand to the stream engine, with other engines' bits random
  function automatic yd_routed_t to_routed(stim_t s);
    yd_routed_t r;
    r = '0;
    r.demand = to_demand(s);
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      r.route.eng[e] = yd_eng_route_t'($urandom());
    end
    r.route.eng[YD_ENG_STREAM].train = s.valid && s.train;
    r.route.eng[YD_ENG_STREAM].degree = s.degree;
    r.route.eng[YD_ENG_STREAM].level = s.level;
    r.entry = yd_alloc_idx_t'($urandom());
    return r;
  endfunction

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------

  function automatic logic [15:0] model_tag(yd_line_t line, bit huge);
    logic [47:0] region;
    region = huge ? 48'(line >> 15) : 48'(line >> 6);
    return region[15:0] ^ region[31:16] ^ region[47:32];
  endfunction

  function automatic int model_pos(yd_line_t line, bit huge);
    return huge ? int'(line % (1 << 15)) : int'(line % (1 << 6));
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < Trackers; i++) begin
      model_trk[i].valid = 1'b0;
      model_trk[i].used = -1 - longint'(i);
      model_trk[i].corrupt = 1'b0;
      model_trk[i].trained = -10;
    end
    use_count = 0;
    expect_queue.delete();
    job_left.delete();
    expect_write = 1'b0;
    expect_write_tracker = 0;
    expect_report = 1'b0;
    expect_cut = 0;
    routed_stim = no_stim();
    inject_armed = 1'b0;
  endfunction

  function automatic void model_flush();
    for (int i = 0; i < Trackers; i++) model_trk[i].valid = 1'b0;
  endfunction

  // Train one routed demand and return its drop decision. A hit whose word
  // is read from the macro with a parity flip allocates its tracker again.
  function automatic bit model_train(stim_t s, output bit write, output int cut,
                                     output int sel, output bit fails);
    logic [15:0] tag;
    int p;
    int hit;
    int victim;
    model_tracker_t t;
    yd_cand_t cands[$];
    write = 1'b0;
    cut = 0;
    sel = 0;
    fails = 1'b0;
    if (!(s.valid && s.train)) return 1'b0;
    tag = model_tag(s.line, s.huge);
    p   = model_pos(s.line, s.huge);
    hit = -1;
    for (int i = 0; i < Trackers; i++) begin
      if (model_trk[i].valid && model_trk[i].huge == s.huge && model_trk[i].tag == tag) begin
        if (hit >= 0) begin
          errors++;
          $display("[%0d] ERROR model: trackers %0d and %0d both hit", cycle, hit, i);
        end
        hit = i;
      end
    end
    // The trackers trained in the last two cycles come from the write registers
    if (hit >= 0 && model_trk[hit].corrupt && model_trk[hit].trained < cycle - 2) begin
      fails = 1'b1;
      sel = hit;
      t = model_trk[hit];
      t.last = p;
      t.run = 0;
      t.down = 1'b0;
      t.ahead = 0;
      write = 1'b1;
    end else if (hit < 0) begin
      victim = -1;
      for (int i = Trackers - 1; i >= 0; i--) if (!model_trk[i].valid) victim = i;
      if (victim < 0) begin
        victim = 0;
        for (int i = 1; i < Trackers; i++) begin
          if (model_trk[i].used < model_trk[victim].used) victim = i;
        end
      end
      sel = victim;
      t.valid = 1'b1;
      t.huge = s.huge;
      t.tag = tag;
      t.last = p;
      t.run = 0;
      t.down = 1'b0;
      t.ahead = 0;
      write = 1'b1;
    end else begin
      int d;
      int mag;
      bit dn;
      bit cont;
      int base;
      sel = hit;
      t   = model_trk[hit];
      d   = p - t.last;
      if (d != 0) begin
        dn   = d < 0;
        mag  = dn ? -d : d;
        cont = t.run == 2 && t.down == dn;
        if (t.run == 0) t.run = 1;
        else if (t.down == dn) t.run = (t.run == 2) ? 2 : t.run + 1;
        else t.run = 1;
        t.down = dn;
        t.last = p;
        base   = (cont && t.ahead > mag) ? t.ahead - mag : 0;
        if (t.run == 2) begin
          int room;
          int far_end;
          room = dn ? p : (s.huge ? 32767 : 63) - p;
          far_end = (int'(s.degree) < room) ? int'(s.degree) : room;
          // Cut the lines past the page edge above the base
          cut = int'(s.degree) - ((base > room) ? base : room);
          if (cut < 0) cut = 0;
          for (int j = base + 1; j <= far_end; j++) begin
            yd_cand_t c;
            c.trigger = s.line;
            c.offset = yd_offset_t'(dn ? -j : j);
            c.huge = s.huge;
            c.engine = YD_ENG_STREAM;
            c.pc_hash = pc_fold(s.pc);
            c.level = s.level;
            cands.push_back(c);
          end
          t.ahead = (far_end > base) ? far_end : base;
        end else begin
          t.ahead = 0;
        end
        write = 1'b1;
      end
    end
    if (cands.size() != 0 && job_left.size() == BufferJobs && job_left[0] >= 2) begin
      write = 1'b0;
      cut = 0;
      return 1'b1;
    end
    t.used = use_count++;
    if (write) begin
      t.corrupt = 1'b0;
      t.trained = cycle;
    end
    model_trk[sel] = t;
    if (cands.size() != 0) begin
      job_left.push_back(cands.size());
      foreach (cands[i]) expect_queue.push_back(cands[i]);
    end
    return 1'b0;
  endfunction

  function automatic string describe(yd_cand_t c);
    return $sformatf(
        "trigger %h offset %0d huge %0b engine %0d hash %h level %0d",
        c.trigger,
        int'($signed(
            c.offset
        )),
        c.huge,
        c.engine,
        c.pc_hash,
        c.level
    );
  endfunction

  // Run one clock cycle: drive, check, and advance the model
  task automatic step(stim_t s);
    bit drop;
    bit write;
    int cut;
    int sel;
    bit fails;
    bit expect_valid;
    int expect_activity;
    yd_cand_t expect_cand;
    @(negedge clk_i);
    demand_i = to_demand(s);
    lookup_train_i = s.valid && s.train;
    routed_i = to_routed(routed_stim);
    flush_i = s.flush;
    force_clock = ($urandom_range(0, 7) == 0);
    par_inject_i = inject_armed;
    #1;
    if (!gate_en) gated_cycles++;

    // Check the candidate of this cycle
    expect_valid = expect_queue.size() != 0;
    if (expect_valid) expect_cand = expect_queue[0];
    if (cand_valid_o !== expect_valid) begin
      error($sformatf("cand_valid_o %b, expected %b", cand_valid_o, expect_valid));
    end else if (expect_valid && cand_o !== expect_cand) begin
      error($sformatf("cand_o %s, expected %s", describe(cand_o), describe(expect_cand)));
    end
    if (cand_valid_o === 1'b1) begin
      cands_seen++;
      if (cand_count.exists(cand_o.trigger)) cand_count[cand_o.trigger]++;
      else cand_count[cand_o.trigger] = 1;
      if (!first_cycle.exists(cand_o.trigger)) first_cycle[cand_o.trigger] = cycle;
      begin
        yd_line_t target;
        target = cand_o.trigger + yd_line_t'($signed(cand_o.offset));
        if (target_count.exists(target)) target_count[target]++;
        else target_count[target] = 1;
      end
    end

    // Check the lookup of n+1 and the write of the demand trained last cycle
    expect_activity = int'(s.valid && s.train) + int'(expect_write);
    if (activity_o !== yd_activity_t'(expect_activity)) begin
      error($sformatf("activity_o %0d, expected %0d", activity_o, expect_activity));
    end

    // An armed flip rides on the word write of this cycle, and a tracker
    // that failed last cycle reports with its rewrite
    if (par_inject_taken_o !== (inject_armed && expect_write)) begin
      error($sformatf("flip taken %b, expected %b", par_inject_taken_o,
                      inject_armed && expect_write));
    end
    if (inject_armed && expect_write) begin
      model_trk[expect_write_tracker].corrupt = 1'b1;
      inject_armed = 1'b0;
      flips_taken++;
    end
    if (par_error_o.valid !== expect_report) begin
      error($sformatf("parity report %b, expected %b", par_error_o.valid, expect_report));
    end else if (expect_report) begin
      reports_seen++;
      if (par_error_o.table_id !== YD_PAR_STREAM_WORDS ||
          par_error_o.index !== YD_PAR_INDEX_W'(expect_write_tracker)) begin
        error($sformatf("parity report names table %0d tracker %0d, expected tracker %0d",
                        par_error_o.table_id, par_error_o.index, expect_write_tracker));
      end
    end

    // Check the page cut of the demand trained last cycle
    if (page_cut_o !== yd_degree_t'(expect_cut)) begin
      error($sformatf("page_cut_o %0d, expected %0d", page_cut_o, expect_cut));
    end
    if (expect_cut != 0) begin
      cut_seen += longint'(expect_cut);
      cut_triggers++;
    end

    // Train the routed demand and compare the drop decision
    drop = model_train(routed_stim, write, cut, sel, fails);
    if (train_drop_o !== drop) begin
      error($sformatf("train_drop_o %b, expected %b", train_drop_o, drop));
    end
    if (drop) drops_seen++;
    if (expect_valid) begin
      void'(expect_queue.pop_front());
      job_left[0]--;
      if (job_left[0] == 0) void'(job_left.pop_front());
    end
    if (s.flush) model_flush();

    // Check the gate never hides work
    if (!gate_en && (cand_valid_o !== 1'b0 || activity_o !== '0 || train_drop_o !== 1'b0 ||
                     page_cut_o !== '0)) begin
      error("output active with the engine clock stopped");
    end
    if (expect_queue.size() != 0 && busy_o !== 1'b1 && !(routed_stim.valid && routed_stim.train))
    begin
      error("busy_o low with candidates still to push");
    end

    expect_write = write;
    expect_write_tracker = sel;
    expect_report = fails;
    expect_cut = cut;

    // Arm a random flip now and then
    if (parity_rate != 0 && !inject_armed && $urandom_range(0, parity_rate - 1) == 0) begin
      inject_armed = 1'b1;
    end
    if (s.valid) begin
      demands_sent++;
      demand_cycle[s.line] = cycle;
    end
    routed_stim = s;
  endtask

  task automatic idle(int n);
    repeat (n) step(no_stim());
  endtask

  task automatic flush_step();
    stim_t s;
    s = no_stim();
    s.flush = 1'b1;
    step(s);
  endtask

  // Let every job drain and check that the engine goes idle
  task automatic drain();
    int guard;
    guard = 0;
    idle(2);
    while ((expect_queue.size() != 0 || busy_o) && guard < 200) begin
      idle(1);
      guard++;
    end
    idle(1);
    if (busy_o) error("engine still busy after draining");
  endtask

  task automatic clear_stats();
    cand_count.delete();
    target_count.delete();
    first_cycle.delete();
    demand_cycle.delete();
  endtask

  function automatic int count_of(yd_line_t trigger);
    return cand_count.exists(trigger) ? cand_count[trigger] : 0;
  endfunction

  task automatic expect_count(yd_line_t trigger, int want, string what);
    if (count_of(trigger) != want) begin
      error($sformatf(
            "%s: %0d candidates from %h, expected %0d", what, count_of(trigger), trigger, want));
    end
  endtask

  // Assert reset for a few cycles in the middle of a cycle
  task automatic reset_mid(int cycles);
    @(posedge clk_i);
    #2;
    rst_ni = 1'b0;
    demand_i = '0;
    lookup_train_i = 1'b0;
    routed_i = '0;
    flush_i = 1'b0;
    par_inject_i = 1'b0;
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

  // Start of a 4 KB or 2 MB page
  function automatic yd_line_t page_base(int index, bit huge);
    return huge ? yd_line_t'(50'h2_0000_0000 + 50'(index) * 50'h8000) :
        yd_line_t'(50'h1_0000_0000 + 50'(index) * 50'h40);
  endfunction

  //--------------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------------

  task automatic test_first_timing();
    yd_line_t base;
    $display("[%0d] first candidate timing, training on the third access", cycle);
    clear_stats();
    base = page_base(1, 0) + 50'd16;
    step(demand(base, 0, 4));
    idle(3);
    step(demand(base + 1, 0, 4));
    idle(3);
    step(demand(base + 2, 0, 4));
    idle(6);
    step(demand(base + 3, 0, 4));
    idle(6);
    expect_count(base, 0, "allocation");
    expect_count(base + 1, 0, "second access");
    expect_count(base + 2, 4, "training access at degree 4");
    expect_count(base + 3, 1, "steady access");
    foreach (first_cycle[t]) begin
      // demand_i is cycle n+1, so the first candidate is on cand_valid_o two cycles later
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

  task automatic test_steady_streams();
    $display("[%0d] steady up and down streams on 4 KB and 2 MB pages", cycle);
    for (int pass = 0; pass < 4; pass++) begin
      bit huge;
      bit down;
      yd_line_t start;
      int accesses;
      int edge_dist;
      clear_stats();
      huge = pass >= 2;
      down = pass % 2 == 1;
      accesses = huge ? 300 : 60;
      start = down ? page_base(10 + pass, huge) + (huge ? 50'd32767 : 50'd63) - 50'd2 :
          page_base(10 + pass, huge) + 50'd2;
      for (int k = 0; k < accesses; k++) begin
        step(demand(down ? start - yd_line_t'(k) : start + yd_line_t'(k), huge, 9, 5));
        idle(3);
      end
      drain();
      for (int k = 2; k < accesses; k++) begin
        yd_line_t l;
        int want;
        l = down ? start - yd_line_t'(k) : start + yd_line_t'(k);
        edge_dist = (huge ? 32767 : 63) - 2 - k;
        if (k == 2) want = 9;
        else if (edge_dist >= 9) want = 1;
        else want = 0;
        expect_count(l, want, $sformatf("pass %0d access %0d", pass, k));
      end
      $display("[%0d]   huge %0d down %0d: %0d accesses checked", cycle, huge, down, accesses);
    end
    // Back to back, drops may delay lines but every line is generated exactly once
    for (int pass = 0; pass < 2; pass++) begin
      yd_line_t page;
      clear_stats();
      page = page_base(20 + pass, 0);
      for (int k = 2; k < 64; k++) begin
        step(demand(pass == 0 ? page + yd_line_t'(k) : page + 50'd63 - yd_line_t'(k), 0, 9, 5));
      end
      drain();
      for (int k = 5; k < 64; k++) begin
        yd_line_t l;
        l = pass == 0 ? page + yd_line_t'(k) : page + 50'd63 - yd_line_t'(k);
        if (!target_count.exists(l) || target_count[l] != 1) begin
          error($sformatf(
                "back-to-back stream: line %h generated %0d times",
                l,
                target_count.exists(
                    l
                ) ? target_count[l] : 0
                ));
        end
      end
      if (target_count.size() != 59) begin
        error($sformatf("back-to-back stream: %0d lines generated, expected 59", target_count.size()
              ));
      end
      $display("[%0d]   back to back down %0d: 59 lines once each, drops so far %0d", cycle, pass,
               drops_seen);
    end
  endtask

  // Check the page cut against counts worked out by hand
  task automatic expect_cut_total(longint start_cut, int expected, string what);
    if (cut_seen - start_cut != expected) begin
      error($sformatf("%s: page cut %0d, expected %0d", what, cut_seen - start_cut, expected));
    end
  endtask

  task automatic test_region_edge();
    yd_line_t base;
    longint start_cut;
    $display("[%0d] region edge stops the frontier", cycle);
    clear_stats();
    start_cut = cut_seen;
    // Train three lines below the top of a 4 KB page at degree 9
    base = page_base(30, 0);
    step(demand(base + 58, 0, 9));
    step(demand(base + 59, 0, 9));
    step(demand(base + 60, 0, 9));
    step(demand(base + 61, 0, 9));
    step(demand(base + 63, 0, 9));
    drain();
    expect_count(base + 60, 3, "training near the top edge");
    expect_count(base + 61, 0, "frontier already at the edge");
    expect_count(base + 63, 0, "access at the edge");
    // Cuts of 6 at 60, 7 at 61 and 9 at 63
    expect_cut_total(start_cut, 22, "top of a 4 KB page");
    // Train downwards to line 0 of a 2 MB page
    clear_stats();
    start_cut = cut_seen;
    base = page_base(31, 1);
    step(demand(base + 5, 1, 6));
    step(demand(base + 4, 1, 6));
    step(demand(base + 3, 1, 6));
    step(demand(base + 1, 1, 6));
    drain();
    expect_count(base + 3, 3, "training near the bottom edge");
    expect_count(base + 1, 0, "bottom edge already reached");
    // Cuts of 3 at 3 and 5 at 1
    expect_cut_total(start_cut, 8, "bottom of a 2 MB page");
    // Walk up to the last line of a 2 MB page at degree 9, one line a demand
    clear_stats();
    start_cut = cut_seen;
    base = page_base(29, 1);
    for (int k = 0; k < 8; k++) begin
      step(demand(base + yd_line_t'(32760 + k), 1, 9));
    end
    drain();
    expect_count(base + 32762, 5, "training five lines below the top of a 2 MB page");
    // Cuts of 4 to 9 from 32,762 to 32,767
    expect_cut_total(start_cut, 39, "top of a 2 MB page");
  endtask

  task automatic test_reversal();
    yd_line_t base;
    $display("[%0d] reversal retrains in the new direction", cycle);
    clear_stats();
    base = page_base(40, 0) + 50'd20;
    step(demand(base, 0, 4));
    step(demand(base + 1, 0, 4));
    step(demand(base + 2, 0, 4));
    step(demand(base + 1, 0, 4));
    step(demand(base, 0, 4));
    step(demand(base - 2, 0, 4));
    drain();
    expect_count(base + 2, 4, "rising training");
    expect_count(base + 1, 0, "reversal");
    expect_count(base, 4, "falling training");
    // The falling frontier is base - 4, so a two-line move pushes two lines
    expect_count(base - 2, 2, "falling continuation");
    // A zero move and a jump inside the region
    clear_stats();
    step(demand(base - 2, 0, 4));
    step(demand(base - 12, 0, 4));
    drain();
    expect_count(base - 12, 4, "jump past the frontier");
  endtask

  task automatic test_degree_changes();
    yd_line_t base;
    $display("[%0d] degree raised and lowered between demands", cycle);
    clear_stats();
    base = page_base(50, 1) + 50'd100;
    step(demand(base, 1, 3));
    step(demand(base + 1, 1, 3));
    step(demand(base + 2, 1, 3));
    step(demand(base + 3, 1, 9));
    for (int k = 4; k < 16; k++) step(demand(base + yd_line_t'(k), 1, 2));
    drain();
    expect_count(base + 2, 3, "training at degree 3");
    expect_count(base + 3, 7, "degree raised to 9");
    for (int k = 4; k < 11; k++)
      expect_count(base + yd_line_t'(k), 0, "degree below the lines ahead");
    for (int k = 11; k < 16; k++) expect_count(base + yd_line_t'(k), 1, "degree 2 reached");
  endtask

  task automatic test_thrash();
    $display("[%0d] 33 streams thrash the 32 trackers, then 32 streams fit", cycle);
    clear_stats();
    for (int round = 0; round < 6; round++) begin
      for (int r = 0; r < 33; r++) begin
        step(demand(page_base(100 + r, bit'(r % 2)) + yd_line_t'(50'(10 + round)), bit'(r % 2), 5));
      end
    end
    drain();
    if (cand_count.size() != 0)
      error($sformatf("%0d triggers generated while thrashing", cand_count.size()));
    clear_stats();
    for (int round = 0; round < 4; round++) begin
      for (int r = 0; r < 32; r++) begin
        step(demand(page_base(200 + r, bit'(r % 2)) + yd_line_t'(50'(10 + round)), bit'(r % 2), 5));
        idle(5);
      end
      drain();
    end
    for (int r = 0; r < 32; r++) begin
      expect_count(page_base(200 + r, bit'(r % 2)) + 50'd12, 5, "third round");
      expect_count(page_base(200 + r, bit'(r % 2)) + 50'd13, 1, "fourth round");
    end
  endtask

  task automatic test_lru_order();
    $display("[%0d] least recently used tracker is the victim", cycle);
    clear_stats();
    // Fill every tracker, then touch the oldest region again
    for (int r = 0; r < 32; r++) step(demand(page_base(700 + r, 0) + 50'd10, 0, 4));
    step(demand(page_base(700, 0) + 50'd11, 0, 4));
    idle(2);
    // A new region now evicts the second oldest
    step(demand(page_base(732, 0) + 50'd10, 0, 4));
    idle(2);
    step(demand(page_base(700, 0) + 50'd12, 0, 4));
    step(demand(page_base(701, 0) + 50'd11, 0, 4));
    step(demand(page_base(701, 0) + 50'd12, 0, 4));
    step(demand(page_base(702, 0) + 50'd11, 0, 4));
    step(demand(page_base(702, 0) + 50'd12, 0, 4));
    drain();
    expect_count(page_base(700, 0) + 50'd12, 4, "touched region kept");
    expect_count(page_base(701, 0) + 50'd12, 0, "evicted region allocated again");
    expect_count(page_base(702, 0) + 50'd12, 0, "region evicted by the reallocation");
  endtask

  task automatic test_back_to_back();
    yd_line_t a;
    yd_line_t b;
    $display("[%0d] back-to-back demands of one tracker and of two", cycle);
    clear_stats();
    // A new region trained in three consecutive cycles
    a = page_base(300, 0) + 50'd8;
    step(demand(a, 0, 6));
    step(demand(a + 1, 0, 6));
    step(demand(a + 2, 0, 6));
    step(demand(a + 3, 0, 6));
    step(demand(a + 5, 0, 6));
    drain();
    expect_count(a + 2, 6, "third consecutive access");
    expect_count(a + 3, 1, "fourth consecutive access");
    expect_count(a + 5, 2, "two-line move");
    // Two regions interleaved every cycle
    clear_stats();
    a = page_base(310, 1) + 50'd4000;
    b = page_base(311, 0) + 50'd40;
    for (int k = 0; k < 20; k++) begin
      step(demand(a + yd_line_t'(k), 1, 3));
      step(demand(b - yd_line_t'(k), 0, 3));
    end
    drain();
    // Fill the table, then evict the LRU tracker and touch its old region next cycle
    clear_stats();
    for (int r = 0; r < 32; r++) step(demand(page_base(400 + r, 0), 0, 5));
    step(demand(page_base(432, 0), 0, 5));
    step(demand(page_base(400, 0) + 50'd1, 0, 5));
    step(demand(page_base(401, 0) + 50'd1, 0, 5));
    step(demand(page_base(402, 0) + 50'd1, 0, 5));
    drain();
  endtask

  task automatic test_drop_rule();
    longint drops_before;
    yd_line_t start[8];
    $display("[%0d] generation buffer full", cycle);
    // The last three trainings lie near their page ends and would cut four
    // lines each, so their drops must report no cut
    for (int r = 0; r < 8; r++) begin
      start[r] = page_base(500 + r, 0) + ((r >= 5) ? 50'd56 : 50'd20);
      step(demand(start[r], 0, 9));
      step(demand(start[r] + 50'd1, 0, 9));
    end
    drain();
    drops_before = drops_seen;
    // Eight trainings of nine lines back to back overflow four jobs
    for (int r = 0; r < 8; r++) step(demand(start[r] + 50'd2, 0, 9));
    // A demand that generates nothing is taken even now
    step(demand(page_base(520, 0), 0, 9));
    drain();
    if (drops_seen == drops_before) error("no training dropped with the buffer full");
    $display("[%0d]   %0d of 8 trainings dropped", cycle, drops_seen - drops_before);
    // A dropped training left its tracker untouched, so it trains again now
    for (int r = 0; r < 8; r++) step(demand(start[r] + 50'd3, 0, 9));
    drain();
  endtask

  task automatic test_flush();
    yd_line_t a;
    $display("[%0d] flush while idle and under way", cycle);
    clear_stats();
    a = page_base(600, 0) + 50'd10;
    for (int k = 0; k < 4; k++) step(demand(a + yd_line_t'(k), 0, 4));
    drain();
    flush_step();
    for (int k = 4; k < 8; k++) step(demand(a + yd_line_t'(k), 0, 4));
    drain();
    expect_count(a + 2, 4, "before the flush");
    expect_count(a + 4, 0, "first access after the flush allocates");
    expect_count(a + 6, 4, "retrained after the flush");
    // Flush in the lookup cycle of one demand and the training cycle of another
    for (int k = 8; k < 12; k++) step(demand(a + yd_line_t'(k), 0, 4));
    begin
      stim_t s;
      s = demand(a + 12, 0, 9);
      s.flush = 1'b1;
      step(s);
    end
    step(demand(a + 13, 0, 9));
    step(demand(a + 14, 0, 9));
    flush_step();
    step(demand(a + 15, 0, 9));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Parity
  //--------------------------------------------------------------------------

  // Arm a flip and wait until a word write takes it
  task automatic flip_next_write(string what);
    int guard;
    inject_armed = 1'b1;
    guard = 0;
    while (inject_armed && guard < 20) begin
      idle(1);
      guard++;
    end
    if (inject_armed) error($sformatf("%s: the armed flip was never taken", what));
  endtask

  task automatic expect_reports(longint reports_before, int want, string what);
    if (reports_seen - reports_before != longint'(want)) begin
      error($sformatf("%s: %0d parity reports, expected %0d", what, reports_seen - reports_before, want));
    end
  endtask

  task automatic test_parity();
    yd_line_t a;
    longint reports_before;
    $display("[%0d] parity of the tracker words", cycle);
    clear_stats();
    a = page_base(800, 0) + 50'd10;

    // Train a stream, then flip the word its next access writes
    for (int k = 0; k < 4; k++) begin
      step(demand(a + yd_line_t'(k), 0, 4));
      idle(3);
    end
    reports_before = reports_seen;
    step(demand(a + 50'd4, 0, 4));
    flip_next_write("trained tracker");
    idle(3);

    // The next access allocates the tracker again without a candidate, and
    // the stream trains anew from there
    for (int k = 5; k < 9; k++) begin
      step(demand(a + yd_line_t'(k), 0, 4));
      idle(3);
    end
    drain();
    expect_reports(reports_before, 1, "failing tracker");
    expect_count(a + 50'd3, 1, "trained stream before the flip");
    expect_count(a + 50'd5, 0, "failing tracker");
    expect_count(a + 50'd6, 0, "second access after the failure");
    expect_count(a + 50'd7, 4, "stream trained again");

    // Read back through the write registers the flipped word does not fail.
    // A repeat of the line leaves it in the macro, and it fails later.
    reports_before = reports_seen;
    step(demand(a + 50'd9, 0, 4));
    inject_armed = 1'b1;
    step(demand(a + 50'd9, 0, 4));
    step(demand(a + 50'd9, 0, 4));
    idle(3);
    if (inject_armed) error("forwarded tracker: the armed flip was never taken");
    expect_reports(reports_before, 0, "forwarded tracker");
    step(demand(a + 50'd10, 0, 4));
    drain();
    expect_reports(reports_before, 1, "flipped tracker kept across repeats");
    expect_count(a + 50'd10, 0, "flipped tracker kept across repeats");

    // A flush leaves the flipped word invalid, so it never fails
    reports_before = reports_seen;
    step(demand(a + 50'd11, 0, 4));
    flip_next_write("tracker before a flush");
    flush_step();
    step(demand(a + 50'd12, 0, 4));
    drain();
    expect_reports(reports_before, 0, "flipped tracker after a flush");
  endtask

  //--------------------------------------------------------------------------
  // Random traffic
  //--------------------------------------------------------------------------

  task automatic test_random(int seed, int cycles, int streams, bit with_reset);
    yd_line_t lines[64];
    bit huges[64];
    int steps[64];
    int degrees[64];
    int levels[64];
    yd_pc_t pcs[64];
    int busy_rate;
    void'($urandom(seed));
    $display("[%0d] random traffic, seed %0d, %0d cycles, %0d streams, resets %0d", cycle, seed,
             cycles, streams, with_reset);
    for (int i = 0; i < streams; i++) begin
      huges[i] = $urandom_range(0, 3) == 0;
      lines[i] = yd_line_t'({$urandom(), $urandom()});
      steps[i] = $urandom_range(1, 3) * ($urandom_range(0, 1) != 0 ? 1 : -1);
      degrees[i] = $urandom_range(1, 9);
      levels[i] = $urandom_range(0, 7);
      pcs[i] = 47'({$urandom(), $urandom()});
    end
    busy_rate = $urandom_range(30, 100);
    for (int c = 0; c < cycles; c++) begin
      stim_t s;
      int i;
      s = no_stim();
      if ($urandom_range(0, 99) < busy_rate) begin
        // Favour a few streams so one tracker often sees back-to-back demands
        i = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2) : $urandom_range(0, streams - 1);
        case ($urandom_range(
            0, 39
        ))
          0: steps[i] = -steps[i];
          1: lines[i] = lines[i] + yd_line_t'($urandom_range(0, 400));
          2, 3: degrees[i] = $urandom_range(1, 9);
          4: levels[i] = $urandom_range(0, 7);
          5: huges[i] = !huges[i];
          6: steps[i] = $urandom_range(1, 12) * ($urandom_range(0, 1) != 0 ? 1 : -1);
          7: ;
          default: lines[i] = lines[i] + yd_line_t'(longint'(steps[i]));
        endcase
        s = demand(lines[i], huges[i], degrees[i], levels[i], $urandom_range(0, 15) != 0, pcs[i]);
      end
      if ($urandom_range(0, 2999) == 0) s.flush = 1'b1;
      step(s);
      if (c % 10000 == 9999) busy_rate = $urandom_range(30, 100);
      if (with_reset && (c % 7000 == 3500)) begin
        $display("[%0d]   reset in mid traffic", cycle);
        reset_mid($urandom_range(1, 4));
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
    demands_sent = 0;
    gated_cycles = 0;
    cut_seen = 0;
    cut_triggers = 0;
    parity_rate = 0;
    flips_taken = 0;
    reports_seen = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_stream_engine: seed %0d", seed);

    rst_ni = 1'b0;
    demand_i = '0;
    lookup_train_i = 1'b0;
    routed_i = '0;
    flush_i = 1'b0;
    force_clock = 1'b0;
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    test_first_timing();
    test_steady_streams();
    test_region_edge();
    test_reversal();
    test_degree_changes();
    test_thrash();
    test_lru_order();
    test_back_to_back();
    test_drop_rule();
    test_flush();
    test_parity();
    reset_mid(2);
    test_first_timing();
    test_random(seed * 1000 + 0, 40000, 8, 1'b0);
    test_random(seed * 1000 + 1, 40000, 40, 1'b0);
    test_random(seed * 1000 + 2, 40000, 33, 1'b1);
    test_random(seed * 1000 + 3, 40000, 64, 1'b1);

    // Flip words at random under traffic of few streams, which hit often
    parity_rate = 30;
    test_random(seed * 1000 + 4, 20000, 8, 1'b1);
    parity_rate = 0;
    inject_armed = 1'b0;

    if (drops_seen == 0) error("no training was dropped in the whole run");
    if (reports_seen == 0) error("no tracker word failed its parity check");
    $display("tb_stream_engine: %0d parity flips taken, %0d reports", flips_taken, reports_seen);
    if (gated_cycles == 0) error("the engine clock was never stopped");
    $display("tb_stream_engine: page cut %0d lines over %0d triggers", cut_seen, cut_triggers);
    if (errors != 0) begin
      $display("FAIL stream_engine: %0d errors", errors);
      $fatal(1, "stream_engine failed");
    end
    $display("tb_stream_engine: %0d demands, %0d candidates, %0d drops, %0d gated of %0d cycles",
             demands_sent, cands_seen, drops_seen, gated_cycles, cycle);
    $display("PASS stream_engine");
    $finish;
  end

endmodule
