// Intake unit testbench
// Plusargs: +SEED=<n> (default 1) seeds the random phases.

module tb_intake;
  import yd_pkg::*;

  localparam int HistoryDepth = 16;
  localparam int unsigned WatchdogCycles = 200_000;

  typedef struct {
    bit                   demand;
    bit                   suppressed;
    bit                   flush_drop;
    bit                   flush_req;
    logic [YD_ASID_W-1:0] flush_asid;
    yd_demand_t           fields;
  } expect_t;

  typedef struct {
    int demands;
    int suppressed;
    int flush_drops;
    int flush_reqs;
  } tally_t;

  // Reference model of the intake
  class intake_model;
    yd_line_t                        history     [$];  // oldest first, at most 16 lines
    bit                              asid_known;
    logic            [YD_ASID_W-1:0] asid;
    int                              cov[string];
    string                           phase                                               = "start";
    int unsigned                     cycle;
    longint unsigned                 rng_state;

    function automatic void fail(string msg);
      $display("FAIL intake: [%s, cycle %0d] %s", phase, cycle, msg);
      $fatal(1, "intake failed");
    endfunction

    function automatic void bump(string bin);
      if (cov.exists(bin)) cov[bin] = cov[bin] + 1;
      else cov[bin] = 1;
    endfunction

    function automatic int unsigned rand_below(int unsigned limit);
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return (limit == 0) ? 0 : int'(rng_state % 64'(limit));
    endfunction

    function automatic void seed_rng(int unsigned seed);
      rng_state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'd7_919);
      for (int i = 0; i < 8; i++) void'(rand_below(2));
    endfunction

    function automatic void clear();
      history.delete();
      asid_known = 0;
      asid = '0;
    endfunction

    // Bit k of PC[47:1] folds into hash bit k mod 10
    function automatic yd_pc_hash_t fold(yd_pc_t pc);
      yd_pc_hash_t hash = '0;
      for (int k = 0; k < YD_PC_W; k++) hash[k%10] ^= pc[k];
      return hash;
    endfunction

    // Outcome of one registered record in cycle n+1
    function automatic expect_t process(yd_obs_t record, bit flush_active, bit flush_en);
      expect_t x;
      bit      changed = 0;
      int      position = -1;
      x.demand = 0;
      x.suppressed = 0;
      x.flush_drop = 0;
      x.flush_req = 0;
      x.flush_asid = record.asid;
      x.fields = '0;

      if (flush_active) begin
        x.flush_drop = 1;
        bump("dropped_while_flush_active");
        return x;
      end

      if (!asid_known) begin
        asid_known = 1;
        asid = record.asid;
        bump("asid_adopted");
      end else if (record.asid != asid) begin
        changed = 1;
        asid = record.asid;
      end
      if (changed && flush_en) begin
        x.flush_drop = 1;
        x.flush_req  = 1;
        bump("asid_change_flush");
        return x;
      end
      if (changed) bump("asid_change_no_flush");

      for (int i = 0; i < history.size(); i++) begin
        if (history[i] == record.line) position = i;
      end
      if (position >= 0) begin
        x.suppressed = 1;
        bump("suppressed");
        if (history.size() == HistoryDepth && position == 0) bump("suppressed_at_depth_16");
      end else begin
        x.demand = 1;
        x.fields.valid = 1'b1;
        x.fields.pc = record.pc;
        x.fields.pc_hash = fold(record.pc);
        x.fields.line = record.line;
        x.fields.huge = record.huge;
        x.fields.access = record.access;
        x.fields.l2_hit = record.l2_hit;
        x.fields.first_use = record.first_use;
        bump("demand");
      end
      history.push_back(record.line);
      if (history.size() > HistoryDepth) void'(history.pop_front());
      return x;
    endfunction

    // Compare the outputs of one cycle with the expectation
    function automatic void check(bit pending, expect_t x, yd_demand_t demand, logic flush_req,
                                  logic [YD_ASID_W-1:0] flush_asid, logic suppressed,
                                  logic flush_drop);
      if (!pending) begin
        if (demand.valid !== 1'b0 || flush_req !== 1'b0 || suppressed !== 1'b0
            || flush_drop !== 1'b0)
          fail($sformatf(
               "output without a record: demand %b req %b suppressed %b drop %b",
               demand.valid,
               flush_req,
               suppressed,
               flush_drop
               ));
        return;
      end
      if (demand.valid !== x.demand)
        fail($sformatf("demand_o.valid %b, expected %b", demand.valid, x.demand));
      if (suppressed !== x.suppressed)
        fail($sformatf("evt_suppressed_o %b, expected %b", suppressed, x.suppressed));
      if (flush_drop !== x.flush_drop)
        fail($sformatf("evt_flush_drop_o %b, expected %b", flush_drop, x.flush_drop));
      if (flush_req !== x.flush_req)
        fail($sformatf("flush_req_o %b, expected %b", flush_req, x.flush_req));
      if (x.flush_req && flush_asid !== x.flush_asid)
        fail($sformatf("flush_asid_o %h, expected %h", flush_asid, x.flush_asid));
      if (x.demand && demand !== x.fields)
        fail($sformatf("demand_o %h, expected %h", demand, x.fields));
    endfunction
  endclass

  intake_model                 model = new();

  // DUT ports
  logic                        clk = 1'b0;
  logic                        rst_n;
  yd_obs_t                     obs;
  yd_cfg_t                     cfg;
  logic                        flush_active;
  logic                        flush_clear;
  logic                        record_valid;
  yd_demand_t                  demand;
  logic                        flush_req;
  logic        [YD_ASID_W-1:0] flush_asid;
  logic                        evt_suppressed;
  logic                        evt_flush_drop;

  yd_intake u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .obs_i           (obs),
      .cfg_i           (cfg),
      .flush_active_i  (flush_active),
      .flush_clear_i   (flush_clear),
      .test_en_i       (1'b0),
      .record_valid_o  (record_valid),
      .demand_o        (demand),
      .flush_req_o     (flush_req),
      .flush_asid_o    (flush_asid),
      .evt_suppressed_o(evt_suppressed),
      .evt_flush_drop_o(evt_flush_drop)
  );

  always #5 clk = ~clk;

  int unsigned cycle_count = 0;
  yd_obs_t     pending;
  bit          pending_valid;
  tally_t      tally;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    model.cycle = cycle_count;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL intake: watchdog expired after %0d cycles in phase %s", cycle_count,
               model.phase);
      $fatal(1, "watchdog");
    end
  end

  // Drive one record in cycle n. Its flush state (active and enable) is applied
  // in cycle n+1, where the intake classifies it.
  bit next_active;
  bit next_flush_en = 1;
  bit clear_next = 0;

  task automatic drive(yd_obs_t record, bit active, bit flush_en, bit reset);
    expect_t x;
    @(negedge clk);
    rst_n = !reset;
    obs = record;
    flush_active = next_active;
    cfg.flush_en = next_flush_en;
    flush_clear = clear_next;
    clear_next = 0;
    if (reset) begin
      model.clear();
      pending_valid = 0;
    end
    #1;
    if (pending_valid) x = model.process(pending, flush_active, cfg.flush_en);
    // A clear empties the history after the record of its cycle
    if (flush_clear && !reset) model.history.delete();
    model.check(pending_valid, x, demand, flush_req, flush_asid, evt_suppressed, evt_flush_drop);
    // Check the registered valid, which every record raises whatever its outcome
    if (!reset && record_valid !== pending_valid)
      model.fail($sformatf("record_valid_o %b, expected %b", record_valid, pending_valid));
    if (pending_valid) begin
      tally.demands += x.demand;
      tally.suppressed += x.suppressed;
      tally.flush_drops += x.flush_drop;
      tally.flush_reqs += x.flush_req;
    end
    @(posedge clk);
    pending = record;
    pending_valid = record.valid && !reset;
    next_active = active;
    next_flush_en = flush_en;
  endtask

  function automatic yd_obs_t make_record(yd_line_t line, yd_pc_t pc, logic [YD_ASID_W-1:0] asid);
    yd_obs_t r;
    r.valid = 1'b1;
    r.pc = pc;
    r.line = line;
    r.huge = model.rand_below(2) == 1;
    r.access = yd_access_e'(model.rand_below(4));
    r.l2_hit = model.rand_below(2) == 1;
    r.first_use = model.rand_below(2) == 1;
    r.asid = asid;
    return r;
  endfunction

  function automatic yd_obs_t idle_record();
    yd_obs_t r = make_record(
        yd_line_t'(model.rand_below(
            32'hffff_ffff
        )),
        yd_pc_t'(model.rand_below(
            32'hffff_ffff
        )),
        16'(model.rand_below(
            65536))
    );
    r.valid = 1'b0;
    return r;
  endfunction

  task automatic reset_dut(int cycles);
    for (int i = 0; i < cycles; i++) drive(idle_record(), 0, 1, 1);
  endtask

  task automatic start_phase(string name);
    model.phase = name;
    tally = '{default: 0};
    $display("phase %s", name);
  endtask

  // Compare a directed phase's totals with hand-derived counts
  task automatic expect_tally(int demands, int suppressed, int flush_drops, int flush_reqs);
    drive(idle_record(), 0, next_flush_en, 0);
    if (tally.demands != demands || tally.suppressed != suppressed
        || tally.flush_drops != flush_drops || tally.flush_reqs != flush_reqs)
      model.fail($sformatf(
                 "hand-derived totals: demands %0d/%0d suppressed %0d/%0d drops %0d/%0d requests %0d/%0d",
                 tally.demands,
                 demands,
                 tally.suppressed,
                 suppressed,
                 tally.flush_drops,
                 flush_drops,
                 tally.flush_reqs,
                 flush_reqs
                 ));
  endtask

  localparam logic [YD_ASID_W-1:0] AsidA = 16'h1234;
  localparam logic [YD_ASID_W-1:0] AsidB = 16'h00b7;
  localparam logic [YD_ASID_W-1:0] AsidC = 16'hbeef;
  localparam yd_pc_t PcLoad = 47'h0000_4000_1000;
  localparam yd_pc_t PcStore = 47'h0000_4000_1004;

  function automatic yd_line_t line_at(int i);
    return yd_line_t'(50'h3_0000_0000_0000 + 50'(i));
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  task automatic test_history_depth();
    start_phase("history_depth");
    reset_dut(2);
    for (int i = 0; i < 16; i++) drive(make_record(line_at(i), PcLoad, AsidA), 0, 1, 0);
    // Sixteen records back is still in the history
    drive(make_record(line_at(0), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(16), PcLoad, AsidA), 0, 1, 0);
    // Seventeen records back has left it
    drive(make_record(line_at(1), PcLoad, AsidA), 0, 1, 0);
    expect_tally(18, 1, 0, 0);
  endtask

  // The flush clears the history: lines seen before it are demands again
  task automatic test_flush_clear();
    start_phase("flush_clear_while_active");
    reset_dut(1);
    for (int i = 0; i < 8; i++) drive(make_record(line_at(200 + i), PcLoad, AsidA), 0, 1, 0);
    drive(idle_record(), 1, 1, 0);
    clear_next = 1;
    drive(idle_record(), 1, 1, 0);
    drive(idle_record(), 0, 1, 0);
    for (int i = 0; i < 8; i++) drive(make_record(line_at(200 + i), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(200), PcLoad, AsidA), 0, 1, 0);
    expect_tally(16, 1, 0, 0);

    start_phase("flush_clear_with_record");
    reset_dut(1);
    for (int i = 0; i < 4; i++) drive(make_record(line_at(300 + i), PcLoad, AsidA), 0, 1, 0);
    // The record taken in the clear cycle is not kept in the history either
    drive(make_record(line_at(310), PcLoad, AsidA), 0, 1, 0);
    clear_next = 1;
    drive(make_record(line_at(300), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(310), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(301), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(300), PcLoad, AsidA), 0, 1, 0);
    expect_tally(8, 1, 0, 0);
  endtask

  task automatic test_suppressed_enter_history();
    start_phase("suppressed_enter_history");
    reset_dut(1);
    drive(make_record(line_at(100), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(100), PcLoad, AsidA), 0, 1, 0);
    for (int i = 1; i <= 15; i++) drive(make_record(line_at(100 + i), PcLoad, AsidA), 0, 1, 0);
    // Found only through the suppressed copy, sixteen records back
    drive(make_record(line_at(100), PcLoad, AsidA), 0, 1, 0);
    expect_tally(16, 2, 0, 0);
  endtask

  task automatic test_upper_bits();
    start_phase("upper_line_bits");
    reset_dut(1);
    // Lines equal in their low 40 bits are distinct
    drive(make_record(50'h0_0000_0000_0040, PcLoad, AsidA), 0, 1, 0);
    drive(make_record(50'h2_0000_0000_0040, PcLoad, AsidA), 0, 1, 0);
    drive(make_record(50'h0_0100_0000_0040, PcLoad, AsidA), 0, 1, 0);
    drive(make_record(50'h0_0000_0000_0040, PcStore, AsidA), 0, 1, 0);
    expect_tally(3, 1, 0, 0);
  endtask

  task automatic test_copy_loop();
    start_phase("copy_loop");
    reset_dut(1);
    for (int i = 0; i < 64; i++) begin
      drive(make_record(yd_line_t'(50'h10000 + 50'(i)), PcLoad, AsidA), 0, 1, 0);
      drive(make_record(yd_line_t'(50'h20000 + 50'(i)), PcStore, AsidA), 0, 1, 0);
    end
    expect_tally(128, 0, 0, 0);
    // Back to back without idle cycles, then with a bubble between pairs
    start_phase("copy_loop_bubbles");
    for (int i = 64; i < 96; i++) begin
      drive(make_record(yd_line_t'(50'h10000 + 50'(i)), PcLoad, AsidA), 0, 1, 0);
      drive(make_record(yd_line_t'(50'h20000 + 50'(i)), PcStore, AsidA), 0, 1, 0);
      drive(idle_record(), 0, 1, 0);
    end
    expect_tally(64, 0, 0, 0);
  endtask

  task automatic test_asid();
    start_phase("asid_first_record");
    reset_dut(1);
    // The first cycle after reset carries a record, whose ASID is adopted
    drive(make_record(line_at(200), PcLoad, AsidB), 0, 1, 0);
    drive(make_record(line_at(201), PcLoad, AsidB), 0, 1, 0);
    expect_tally(2, 0, 0, 0);

    start_phase("asid_change_no_flush");
    drive(make_record(line_at(202), PcLoad, AsidC), 0, 0, 0);
    drive(make_record(line_at(203), PcLoad, AsidC), 0, 0, 0);
    drive(make_record(line_at(202), PcLoad, AsidB), 0, 0, 0);
    expect_tally(2, 1, 0, 0);

    start_phase("asid_change_flush");
    // Dropped records stay out of the history
    drive(make_record(line_at(210), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(210), PcLoad, AsidA), 0, 1, 0);
    drive(make_record(line_at(211), PcLoad, AsidA), 0, 1, 0);
    // A duplicate line with a new ASID counts as a flush drop only
    drive(make_record(line_at(211), PcLoad, AsidC), 0, 1, 0);
    drive(make_record(line_at(212), PcLoad, AsidC), 0, 1, 0);
    expect_tally(3, 0, 2, 2);

    start_phase("flush_active");
    for (int i = 0; i < 6; i++) begin
      drive(make_record(line_at(220 + i), PcLoad, (i % 2 == 0) ? AsidA : AsidC), 1, 1, 0);
    end
    // The ASID is still the one from before the flush, and the dropped lines are new
    drive(make_record(line_at(220), PcLoad, AsidC), 0, 1, 0);
    drive(make_record(line_at(221), PcLoad, AsidC), 0, 1, 0);
    expect_tally(2, 0, 6, 0);

    start_phase("flush_active_after_reset");
    reset_dut(1);
    drive(make_record(line_at(230), PcLoad, AsidA), 1, 1, 0);
    drive(make_record(line_at(231), PcLoad, AsidB), 0, 1, 0);
    drive(make_record(line_at(230), PcLoad, AsidB), 0, 1, 0);
    drive(make_record(line_at(232), PcLoad, AsidA), 0, 1, 0);
    expect_tally(2, 0, 2, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  task automatic random_phase(string name, int cycles, int unsigned seed, int valid_pct,
                              int reuse_pct, int asid_change_per_1k, int flush_active_per_1k,
                              int reset_per_10k);
    yd_line_t                 pool            [24];
    logic     [YD_ASID_W-1:0] asid_pool       [ 3];
    logic     [YD_ASID_W-1:0] asid = 16'h0001;
    bit                       flush_en = 1;
    int                       flush_left = 0;
    model.seed_rng(seed);
    model.phase = name;
    $display("phase %s, seed %0d, %0d cycles", name, seed, cycles);
    foreach (pool[i])
      pool[i] = yd_line_t'({model.rand_below(32'h3_ffff), model.rand_below(32'hffff_ffff)});
    // Some pool lines differ from others only in their upper bits
    for (int i = 16; i < 24; i++) pool[i] = pool[i-16] ^ (50'd1 << (16 + model.rand_below(34)));
    asid_pool = '{16'h0001, 16'h0002, 16'h8001};
    reset_dut(1 + model.rand_below(2));
    for (int c = 0; c < cycles; c++) begin
      yd_obs_t  r;
      yd_line_t line;
      if (flush_left > 0) flush_left--;
      else if (int'(model.rand_below(1000)) < flush_active_per_1k)
        flush_left = 1 + model.rand_below(12);
      if (model.rand_below(200) == 0) flush_en = !flush_en;
      if (int'(model.rand_below(1000)) < asid_change_per_1k) asid = asid_pool[model.rand_below(3)];
      if (int'(model.rand_below(100)) < reuse_pct) line = pool[model.rand_below(24)];
      else line = yd_line_t'({model.rand_below(32'h3_ffff), model.rand_below(32'hffff_ffff)});
      r = make_record(line, yd_pc_t'({model.rand_below(32'h7fff), model.rand_below(32'hffff_ffff)}),
                      asid);
      r.valid = int'(model.rand_below(100)) < valid_pct;
      if (int'(model.rand_below(10_000)) < reset_per_10k) begin
        int reset_cycles = 1 + int'(model.rand_below(3));
        model.bump("reset_mid_traffic");
        for (int i = 0; i < reset_cycles; i++) drive(r, flush_left > 0, flush_en, 1);
        continue;
      end
      drive(r, flush_left > 0, flush_en, 0);
    end
    drive(idle_record(), 0, flush_en, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    string required[$];
    string missing;

    seed = 1;
    missing = "";
    void'($value$plusargs("SEED=%d", seed));
    $display("tb_intake: seed %0d", seed);
    model.seed_rng(seed);

    // Start from random state with reset asserted
    cfg = '0;
    cfg.engine_en = 4'hf;
    cfg.flush_en = 1'b1;
    rst_n = 1'b0;
    obs = idle_record();
    flush_active = 1'b0;
    pending_valid = 0;
    model.clear();

    test_history_depth();
    test_suppressed_enter_history();
    test_flush_clear();
    test_upper_bits();
    test_copy_loop();
    test_asid();

    random_phase("random_dense", 20000, seed * 16 + 0, 95, 40, 4, 3, 3);
    random_phase("random_sparse", 10000, seed * 16 + 1, 40, 60, 10, 6, 5);
    random_phase("random_duplicates", 10000, seed * 16 + 2, 90, 85, 2, 2, 3);

    required = '{
        "demand",
        "suppressed",
        "suppressed_at_depth_16",
        "asid_adopted",
        "asid_change_no_flush",
        "asid_change_flush",
        "dropped_while_flush_active",
        "reset_mid_traffic"
    };
    foreach (required[i]) if (!model.cov.exists(required[i])) missing = {missing, " ", required[i]};
    foreach (model.cov[bin]) $display("  cover %-28s %0d", bin, model.cov[bin]);
    if (missing != "") model.fail({"cover points never reached:", missing});

    $display("PASS intake");
    $finish;
  end

endmodule
