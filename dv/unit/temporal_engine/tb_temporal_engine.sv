// Temporal engine unit testbench
// Plusargs: +SEED=<n> seeds the random phases (default 1).
// The engine clock enable follows the terms that yd_pf gives it.

module tb_temporal_engine;
  import yd_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned Indexes = 4096;
  localparam int unsigned Entries = 64;
  localparam int unsigned MaxOutstanding = 8;
  localparam int RateLatencies[4] = '{1, 4, 5, 8};

  typedef logic [27:0] key_t;
  typedef logic [YD_MD_DATA_W-1:0] md_line_t;

  typedef struct {
    int unsigned tag;
    bit write;
    int unsigned index;
    longint due;
  } access_t;

  typedef struct {
    bit valid;
    logic [35:0] pc_tag;
    key_t prev;
    bit walk_valid;
    bit pred_valid;
    key_t pred;
    key_t end_key;
    int ahead;
  } model_entry_t;

  logic         clk_i;
  logic         clk_en_i;
  logic         rst_ni;
  yd_routed_t   routed_i;
  logic         flush_active_i;
  logic         flush_i;
  logic         cand_valid_o;
  yd_cand_t     cand_o;
  logic         train_drop_o;
  yd_activity_t activity_o;
  logic         busy_o;
  logic         md_req_valid_o;
  logic         md_req_ready_i;
  yd_md_req_t   md_req_o;
  logic         md_rsp_valid_i;
  yd_md_rsp_t   md_rsp_i;
  logic         md_tag_error_o;
  yd_temporal_pkg::yd_tp_par_inject_t par_inject_i;
  yd_temporal_pkg::yd_tp_par_inject_t par_inject_taken_o;
  yd_temporal_pkg::yd_tp_par_errors_t par_error_o;

  yd_temporal_engine u_dut (
      .clk_i             (clk_i),
      .clk_en_i          (clk_en_i),
      .rst_ni            (rst_ni),
      .test_en_i         (1'b0),
      .routed_i          (routed_i),
      .flush_active_i    (flush_active_i),
      .flush_i           (flush_i),
      .cand_valid_o      (cand_valid_o),
      .cand_o            (cand_o),
      .train_drop_o      (train_drop_o),
      .activity_o        (activity_o),
      .busy_o            (busy_o),
      .md_req_valid_o    (md_req_valid_o),
      .md_req_ready_i    (md_req_ready_i),
      .md_req_o          (md_req_o),
      .md_rsp_valid_i    (md_rsp_valid_i),
      .md_rsp_i          (md_rsp_i),
      .md_tag_error_o    (md_tag_error_o),
      .par_inject_i      (par_inject_i),
      .par_inject_taken_o(par_inject_taken_o),
      .par_error_o       (par_error_o)
  );

  // L2 model of the reserved ways
  md_line_t l2_data[Indexes];
  bit l2_written[Indexes];
  access_t outstanding[$];
  int unsigned max_latency;
  int unsigned min_latency;
  int unsigned ready_percent;
  bit inject_bad_tag;
  bit bad_tag_sent;
  bit hold_reads;
  int forced_tag;
  bit rsp_sent_q;
  bit rsp_bad;
  bit rsp_bad_q;
  longint rsp_cycles[$];

  // Responses sent in the transfer cycle of the request with their tag
  bit inject_with_request;
  bit inject_need_others;
  int unsigned inject_percent;
  bit awaiting_real[MaxOutstanding];
  bit rsp_inject;
  bit rsp_inject_q;
  bit rsp_real;
  bit rsp_real_q;
  longint injected_total;
  longint injected_writes;
  longint injected_with_others;
  longint real_taken;
  bit [MaxOutstanding-1:0] injected_tags;

  // Parity flips and reports. A report outside a parity test is an error.
  typedef struct {
    int     table_index;
    int     index;
    longint cycle;
  } par_report_t;
  localparam int unsigned ParTables = yd_temporal_pkg::YD_TP_PAR_TABLES;
  localparam int ParPrev = yd_temporal_pkg::YD_TP_PAR_PREV;
  localparam int ParWalk = yd_temporal_pkg::YD_TP_PAR_WALK;
  localparam int ParLines = yd_temporal_pkg::YD_TP_PAR_LINES;
  localparam int ParSlots = yd_temporal_pkg::YD_TP_PAR_SLOTS;
  localparam int ParMap = yd_temporal_pkg::YD_TP_PAR_MAP;
  par_report_t par_reports[$];
  int par_taken_count[ParTables];
  longint par_taken_cycle[ParTables];
  bit parity_window;
  int arm_read_index;
  int reads_of[int];

  // Engine clock enable
  bit clock_force;
  longint gated_cycles;
  longint clocked_cycles;

  // Scoreboard state
  longint cycle;
  int errors;
  bit trained[yd_line_t];
  yd_pc_hash_t owner_pc_hash;
  yd_level_t owner_level;
  bit walk_seen[yd_line_t];
  yd_line_t cand_log[$];
  longint cand_cycle_log[$];
  longint take_cycle;
  longint cands_total;
  longint drops_total;
  longint takes_total;
  longint tag_errors_seen;
  longint requests_total;
  longint writes_total;
  longint cut_walks;
  bit last_take;
  bit last_idle;
  bit hold_valid;
  yd_md_req_t hold_req;
  int capture_index;
  md_line_t captured_line;
  int captures;

  // Reference model of the engine tables, and the walk of the latest trigger
  model_entry_t model_table[Entries];
  bit plan_walks;
  bit plan_conflict;
  int plan_entry;
  bit plan_resume;
  key_t plan_start_end;
  int plan_start_ahead;
  bit plan_pred_valid;
  key_t plan_pred;
  logic [63:0] model_meta[int unsigned][8];
  bit model_written[int unsigned];

  // Free-running clock
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Open the engine clock as yd_pf does: a routed temporal demand in n+2,
  // busy, a flush, the clock-force bit and reset
  assign clk_en_i = clock_force || !rst_ni || flush_active_i || flush_i || busy_o ||
      (routed_i.demand.valid && routed_i.route.eng[YD_ENG_TEMPORAL].train);

  always @(posedge clk_i) begin
    if (clk_en_i) clocked_cycles++;
    else gated_cycles++;
  end

  // Cycle watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle++;
      if (cycle > longint'(MaxCycles)) begin
        $display("FAIL temporal_engine: watchdog expired after %0d cycles", cycle);
        $fatal(1, "temporal_engine watchdog");
      end
    end
  end

  task automatic error(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("FAIL temporal_engine: %0d errors, first shown above", errors);
      $fatal(1, "temporal_engine failed");
    end
  endtask

  // Line hashes of the metadata format
  function automatic logic [14:0] fold15(yd_line_t x);
    return x[14:0] ^ x[29:15] ^ x[44:30] ^ {10'd0, x[49:45]};
  endfunction

  function automatic logic [12:0] tag13(yd_line_t x);
    return x[12:0] ^ x[25:13] ^ x[38:26] ^ {2'd0, x[49:39]};
  endfunction

  function automatic key_t key_of(yd_line_t x);
    return {tag13(x), fold15(x)};
  endfunction

  // Check every request against the L2 model and keep written lines
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (hold_valid) begin
        if (!md_req_valid_o || md_req_o !== hold_req) begin
          error("request payload changed before its transfer");
        end
      end
      hold_valid <= md_req_valid_o && !md_req_ready_i;
      hold_req   <= md_req_o;
      if (md_req_valid_o && md_req_ready_i) begin
        access_t acc;
        requests_total++;
        if (md_req_o.tag >= MaxOutstanding) begin
          error($sformatf("request tag %0d out of range", md_req_o.tag));
        end
        foreach (outstanding[i]) begin
          if (outstanding[i].tag == md_req_o.tag) begin
            error($sformatf("tag %0d reused while outstanding", md_req_o.tag));
          end
          if (outstanding[i].index == md_req_o.index) begin
            error($sformatf("index %0d accessed twice at once", md_req_o.index));
          end
        end
        if (outstanding.size() >= MaxOutstanding) begin
          error("more than eight accesses outstanding");
        end
        if (md_req_o.write) begin
          writes_total++;
          for (int k = 0; k < 8; k++) begin
            logic [63:0] pair;
            pair = md_req_o.wdata[k*64+:64];
            if (pair != '0 && !pair[63]) begin
              error($sformatf(
                    "slot %0d of write to %0d is neither empty nor valid", k, md_req_o.index));
            end
            if (pair[63] && !trained.exists(pair[49:0])) begin
              error($sformatf("written successor %h was never trained", pair[49:0]));
            end
          end
          l2_data[md_req_o.index] = md_req_o.wdata;
          l2_written[md_req_o.index] = 1'b1;
          if (int'(md_req_o.index) == capture_index) begin
            captured_line = md_req_o.wdata;
            captures++;
          end
        end else if (!l2_written[md_req_o.index]) begin
          error($sformatf("read of never-written index %0d", md_req_o.index));
        end else if (md_req_o.wdata != '0) begin
          error("read request carries write data");
        end
        if (!md_req_o.write && l2_written[md_req_o.index]) begin
          reads_of[md_req_o.index]++;
        end
        acc.tag   = md_req_o.tag;
        acc.write = md_req_o.write;
        acc.index = md_req_o.index;
        acc.due   = cycle + longint'($urandom_range(max_latency, min_latency));
        outstanding.push_back(acc);
      end
    end else begin
      hold_valid <= 1'b0;
    end
  end

  // Tell whether an access with the tag is outstanding at the start of the
  // cycle. A request transferred at the end of the cycle is not yet.
  function automatic bit tag_outstanding(int unsigned tag);
    foreach (outstanding[i]) begin
      if (outstanding[i].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Answer due accesses in random order and push back requests at random
  always @(negedge clk_i) begin
    md_rsp_valid_i <= 1'b0;
    md_rsp_i <= '0;
    rsp_bad <= 1'b0;
    rsp_inject <= 1'b0;
    rsp_real <= 1'b0;
    md_req_ready_i <= ($urandom_range(99) < ready_percent);
    if (forced_tag >= 0) begin
      md_rsp_valid_i <= 1'b1;
      md_rsp_i.tag   <= 4'(forced_tag);
      md_rsp_i.rdata <= {16{$urandom()}};
      rsp_bad        <= !tag_outstanding(forced_tag);
      forced_tag     <= -1;
    end else if (rst_ni) begin
      int due[$];
      due.delete();
      foreach (outstanding[i]) begin
        if (outstanding[i].due <= cycle && !(hold_reads && !outstanding[i].write)) begin
          due.push_back(i);
        end
      end
      if (inject_bad_tag && !bad_tag_sent) begin
        int unsigned bad;
        bad = 8 + $urandom_range(7);
        foreach (outstanding[i]) begin
          if ($urandom_range(1) == 0) begin
            bad = outstanding[i].tag ^ 4'h8;
          end
        end
        md_rsp_valid_i <= 1'b1;
        md_rsp_i.tag   <= 4'(bad);
        md_rsp_i.rdata <= {16{$urandom()}};
        rsp_bad        <= !tag_outstanding(bad);
        bad_tag_sent   <= 1'b1;
      end else if (inject_with_request && md_req_valid_o && md_req_o.tag < MaxOutstanding &&
                   !awaiting_real[md_req_o.tag] && $urandom_range(99) < inject_percent &&
                   (outstanding.size() != 0 || !inject_need_others)) begin
        // Take the presented request and send a response with its tag in
        // the same cycle, carrying data that must never reach the cache
        md_req_ready_i <= 1'b1;
        md_rsp_valid_i <= 1'b1;
        md_rsp_i.tag   <= md_req_o.tag;
        md_rsp_i.rdata <= {16{$urandom()}};
        rsp_bad        <= !tag_outstanding(md_req_o.tag);
        rsp_inject     <= 1'b1;
        awaiting_real[md_req_o.tag] = 1'b1;
        injected_total++;
        injected_tags[md_req_o.tag] = 1'b1;
        if (md_req_o.write) injected_writes++;
        if (outstanding.size() != 0) injected_with_others++;
        if (injected_total <= 12) begin
          $display("[%0d] response with tag %0d sent with its %s request, %0d others outstanding",
                   cycle, md_req_o.tag, md_req_o.write ? "write" : "read", outstanding.size());
        end
      end else if (due.size() != 0) begin
        int pick;
        access_t acc;
        pick = due[$urandom_range(due.size()-1)];
        acc  = outstanding[pick];
        md_rsp_valid_i <= 1'b1;
        md_rsp_i.tag   <= 4'(acc.tag);
        md_rsp_i.rdata <= acc.write ? {16{$urandom()}} : l2_data[acc.index];
        rsp_bad        <= !tag_outstanding(acc.tag);
        rsp_real       <= awaiting_real[acc.tag];
        // Arm the pair table with the read response of one index, so that
        // the fill of its line takes the flip
        if (!acc.write && int'(acc.index) == arm_read_index) begin
          par_inject_i[ParSlots] = 1'b1;
          arm_read_index = -1;
        end
        awaiting_real[acc.tag] = 1'b0;
        outstanding.delete(pick);
      end
    end
  end

  // Check drops, candidates, activity and tag errors
  always @(posedge clk_i) begin
    if (rst_ni) begin
      bit qualify;
      bit used;
      qualify = routed_i.demand.valid && routed_i.route.eng[YD_ENG_TEMPORAL].train &&
          (!routed_i.demand.l2_hit || routed_i.demand.first_use);
      if (train_drop_o && !qualify) begin
        error("training drop without a qualifying demand");
      end
      if ($isunknown(activity_o) || $isunknown(busy_o) || $isunknown(cand_valid_o)) begin
        error("unknown activity, busy or candidate valid");
      end
      // A response is registered on entry, so its tag error follows one
      // cycle later
      if (md_tag_error_o) begin
        tag_errors_seen++;
        $display("[%0d] tag error on the response of the cycle before", cycle);
      end
      if (md_tag_error_o != rsp_bad_q) begin
        error($sformatf("md_tag_error_o %0b one cycle after a response %s", md_tag_error_o,
                        rsp_bad_q ? "with an unexpected tag" : "that was expected or none"));
      end

      // Use exactly the responses whose tag was outstanding when they came
      used = u_dut.rsp_fill || u_dut.u_tracker.rsp_ack;
      if (used != (rsp_sent_q && !rsp_bad_q)) begin
        string outcome;
        string sent;
        outcome = "used";
        if (!used) outcome = "not used";
        sent = "an expected";
        if (!rsp_sent_q) sent = "no";
        else if (rsp_bad_q) sent = "an unexpected";
        error($sformatf("response %s one cycle after %s response", outcome, sent));
      end
      if (rsp_inject_q && (used || !md_tag_error_o)) begin
        error("a response sent with its own request was used as the request's answer");
      end
      if (rsp_real_q && used) begin
        real_taken++;
      end
      if (cand_valid_o) begin
        cands_total++;
        if (cand_o.offset != '0 || cand_o.huge || cand_o.engine != YD_ENG_TEMPORAL) begin
          error("candidate is not a temporal trigger with offset 0");
        end
        if (!trained.exists(cand_o.trigger)) begin
          error($sformatf("candidate %h is not a recorded line", cand_o.trigger));
        end
        if (cand_o.pc_hash != owner_pc_hash || cand_o.level != owner_level) begin
          error("candidate carries another demand's PC hash or level");
        end
        if (walk_seen.exists(cand_o.trigger)) begin
          error($sformatf("candidate %h repeated within one walk", cand_o.trigger));
        end
        walk_seen[cand_o.trigger] = 1'b1;
        cand_log.push_back(cand_o.trigger);
        cand_cycle_log.push_back(cycle);
      end
      // Activity counts the enables of the cycle before
      if (last_take && activity_o < 2) begin
        error($sformatf("activity %0d after a taken trigger, which reads two table words",
                        activity_o));
      end
      if (last_idle && activity_o != '0) begin
        error($sformatf("activity %0d after an idle cycle", activity_o));
      end
      if (md_rsp_valid_i) rsp_cycles.push_back(cycle);
      last_take = qualify && !train_drop_o;
      last_idle = !busy_o && !qualify;
      if (qualify && !train_drop_o) begin
        takes_total++;
        trained[routed_i.demand.line] = 1'b1;
        owner_pc_hash <= routed_i.demand.pc_hash;
        owner_level   <= routed_i.route.eng[YD_ENG_TEMPORAL].level;
        walk_seen.delete();
        take_cycle = cycle;
      end
      if (train_drop_o) begin
        drops_total++;
      end
    end
  end

  // Log every parity report and take every armed flip as the register block
  // does, dropping the request at the edge that takes it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int t = 0; t < int'(ParTables); t++) begin
        if (par_error_o[t].valid) begin
          if (int'(par_error_o[t].table_id) != int'(YD_PAR_TEMPORAL_PREV) + t) begin
            error($sformatf("parity report in slot %0d names table %0d", t,
                            par_error_o[t].table_id));
          end
          if (!parity_window) begin
            error($sformatf("parity report of table %0d index %0d with no flip injected", t,
                            par_error_o[t].index));
          end
          par_reports.push_back('{t, int'(par_error_o[t].index), cycle});
        end
        if (par_inject_taken_o[t]) begin
          if (!par_inject_i[t]) error($sformatf("flip of table %0d taken while not armed", t));
          par_taken_count[t]++;
          par_taken_cycle[t] = cycle;
          par_inject_i[t] <= 1'b0;
        end
      end
    end
  end

  // Watch the engine for the events that the collision tests aim at
  bit watch_forward;
  bit watch_probe;
  int forwards_seen;
  int probes_met;

  always @(posedge clk_i) begin
    if (watch_forward && u_dut.rec_valid_q && u_dut.rec_first_q && u_dut.fwd_prev_q) begin
      forwards_seen++;
    end
    if (watch_probe && u_dut.u_walk.line_rd_o && u_dut.rec_alloc && u_dut.line_wr_en &&
        u_dut.line_wr_line == u_dut.u_walk.line_o) begin
      probes_met++;
    end
  end

  // Count the read requests of one metadata index as they transfer, and
  // keep the cycle of the first
  int watch_read_index;
  int watch_reads;
  longint watch_read_cycle;

  always @(posedge clk_i) begin
    if (rst_ni && md_req_valid_o && md_req_ready_i && !md_req_o.write &&
        int'(md_req_o.index) == watch_read_index) begin
      watch_reads++;
      if (watch_reads == 1) watch_read_cycle = cycle;
    end
  end

  // Delay the unexpected-response flag by the engine's response register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_bad_q <= 1'b0;
      rsp_sent_q <= 1'b0;
      rsp_inject_q <= 1'b0;
      rsp_real_q <= 1'b0;
    end else begin
      rsp_bad_q <= md_rsp_valid_i && rsp_bad;
      rsp_sent_q <= md_rsp_valid_i;
      rsp_inject_q <= md_rsp_valid_i && rsp_inject;
      rsp_real_q <= md_rsp_valid_i && rsp_real;
    end
  end

  // Drive one routed demand for a cycle
  task automatic drive(yd_pc_t pc, yd_line_t line, int degree, bit l2_hit = 1'b0,
                       bit first_use = 1'b0, bit train = 1'b1, int level = 2);
    yd_routed_t r;
    r = '0;
    r.demand.valid = 1'b1;
    r.demand.pc = pc;
    r.demand.pc_hash = pc_fold(pc);
    r.demand.line = line;
    r.demand.l2_hit = l2_hit;
    r.demand.first_use = first_use;
    r.route.eng[YD_ENG_TEMPORAL].train = train;
    r.route.eng[YD_ENG_TEMPORAL].degree = yd_degree_t'(degree);
    r.route.eng[YD_ENG_TEMPORAL].level = yd_level_t'(level);

    // Assign at the falling edge without delay, so that a drive that follows
    // at once replaces the clear and back-to-back demands are kept
    routed_i = r;
    @(negedge clk_i);
    routed_i = '0;
  endtask

  task automatic wait_idle(int limit = 20000);
    int n;
    n = 0;
    while ((busy_o || outstanding.size() != 0) && n < limit) begin
      @(negedge clk_i);
      n++;
    end
    if (n >= limit) begin
      error("engine did not go idle");
    end
    repeat (4) @(negedge clk_i);
  endtask

  // Reset, and send a response with the given tag in the first cycle after
  // it when the tag is not negative
  task automatic do_reset(int tag_after = -1);
    rst_ni <= 1'b0;
    routed_i <= '0;
    flush_active_i <= 1'b0;
    flush_i <= 1'b0;
    repeat (3) @(negedge clk_i);
    last_take = 1'b0;
    last_idle = 1'b0;
    outstanding.delete();
    foreach (awaiting_real[t]) begin
      awaiting_real[t] = 1'b0;
    end
    for (int i = 0; i < Indexes; i++) begin
      l2_written[i] = 1'b0;
    end
    trained.delete();
    for (int e = 0; e < Entries; e++) begin
      model_table[e] = '{default: '0};
    end
    model_meta.delete();
    model_written.delete();
    if (tag_after >= 0) begin
      @(posedge clk_i);
      forced_tag = tag_after;
      @(negedge clk_i);
    end
    rst_ni <= 1'b1;
    @(negedge clk_i);
  endtask

  // Model lookup of one trigger key
  function automatic bit model_lookup(key_t key, output yd_line_t successor);
    int unsigned index;
    logic [63:0] pair;
    index = key[11:0];
    successor = '0;
    if (!model_written.exists(index)) begin
      return 1'b0;
    end
    pair = model_meta[index][key[14:12]];
    successor = pair[49:0];
    return pair[63] && pair[62:50] == key[27:15];
  endfunction

  // Model one taken trigger, untimed, and return its candidates
  function automatic void model_trigger(yd_pc_t pc, yd_line_t line, int degree,
                                        ref yd_line_t cands[$]);
    int e;
    bit hit;
    key_t a_key;
    model_entry_t old;
    yd_line_t s;
    bit match;
    bit pred_valid;
    key_t pred;
    key_t end_key;
    int ahead;
    int budget;
    int unsigned visited[$];
    key_t x;
    key_t sk;
    e = int'(pc_fold(pc)) % Entries;
    a_key = key_of(line);
    old = model_table[e];
    plan_walks = 1'b0;
    plan_conflict = 1'b0;
    plan_entry = e;
    hit = old.valid && old.pc_tag == pc[35:0];
    cands.delete();

    // Record the pair into the metadata store
    if (hit && old.prev != a_key) begin
      int unsigned index;
      index = old.prev[11:0];
      if (!model_written.exists(index)) begin
        model_written[index] = 1'b1;
        for (int k = 0; k < 8; k++) begin
          model_meta[index][k] = '0;
        end
      end
      model_meta[index][old.prev[14:12]] = {1'b1, old.prev[27:15], line};
    end
    model_table[e].valid  = 1'b1;
    model_table[e].pc_tag = pc[35:0];
    model_table[e].prev   = a_key;
    if (!hit) begin
      model_table[e].walk_valid = 1'b0;
    end

    // Walk, ending before the first pair on a never-written index
    if (!model_written.exists(int'(a_key[11:0]))) begin
      return;
    end
    match = model_lookup(a_key, s);
    pred_valid = match;
    pred = key_of(s);
    visited.push_back(a_key[11:0]);
    if (hit && old.walk_valid && old.pred_valid && old.pred == a_key && old.ahead >= 2) begin
      budget  = degree - (old.ahead - 1);
      ahead   = old.ahead - 1;
      end_key = old.end_key;
      plan_resume = 1'b1;
      plan_start_end = end_key;
      plan_start_ahead = ahead;
      visited.push_back(end_key[11:0]);
      x = end_key;
      if (budget > 0) begin
        while (1) begin
          match = model_lookup(x, s);
          if (!match) break;
          sk = key_of(s);
          if (int'(sk[11:0]) inside {visited}) break;
          cands.push_back(s);
          end_key = key_of(s);
          ahead++;
          budget--;
          visited.push_back(end_key[11:0]);
          if (budget == 0) break;
          x = end_key;
        end
      end
    end else begin
      budget  = degree;
      ahead   = 0;
      end_key = a_key;
      plan_resume = 1'b0;
      plan_start_end = end_key;
      plan_start_ahead = 0;
      while (match) begin
        sk = key_of(s);
        if (int'(sk[11:0]) inside {visited}) break;
        cands.push_back(s);
        end_key = key_of(s);
        ahead++;
        budget--;
        visited.push_back(end_key[11:0]);
        if (budget == 0) break;
        match = model_lookup(end_key, s);
      end
    end
    plan_walks = 1'b1;
    plan_pred_valid = pred_valid;
    plan_pred = pred;

    // A record that allocates a line of a later lookup can cut the walk short
    if (hit && old.prev != a_key) begin
      if (plan_resume && old.end_key[5:0] == old.prev[5:0] && old.end_key[11:0] != old.prev[11:0]) begin
        plan_conflict = 1'b1;
      end
      foreach (cands[i]) begin
        sk = key_of(cands[i]);
        if (sk[5:0] == old.prev[5:0] && sk[11:0] != old.prev[11:0]) begin
          plan_conflict = 1'b1;
        end
      end
    end
    model_commit(cands.size(), cands);
  endfunction

  // Write the walk word as the walk leaves it after a number of pushes
  function automatic void model_commit(int pushed, yd_line_t cands[$]);
    int e;
    if (!plan_walks) return;
    e = plan_entry;
    model_table[e].walk_valid = 1'b1;
    model_table[e].pred_valid = plan_pred_valid;
    model_table[e].pred = plan_pred;
    model_table[e].end_key = (pushed > 0) ? key_of(cands[pushed-1]) : plan_start_end;
    model_table[e].ahead = plan_start_ahead + pushed;
  endfunction

  // Train one trigger far apart from the others and compare its walk
  task automatic exact_trigger(yd_pc_t pc, yd_line_t line, int degree, string name,
                               output int pushed);
    yd_line_t expect_cands[$];
    int first;
    model_trigger(pc, line, degree, expect_cands);
    first = cand_log.size();
    drive(pc, line, degree);
    wait_idle();
    pushed = cand_log.size() - first;
    if (pushed < expect_cands.size() && plan_conflict) begin
      cut_walks++;
      $display("[%0d] %s: walk cut after %0d of %0d candidates by the record stage's allocation",
               cycle, name, pushed, expect_cands.size());
    end else if (pushed != expect_cands.size()) begin
      error($sformatf("%s: %0d candidates, model expects %0d", name, pushed, expect_cands.size()));
    end
    if (pushed <= expect_cands.size()) begin
      model_commit(pushed, expect_cands);
      for (int i = 0; i < pushed; i++) begin
        if (cand_log[first+i] != expect_cands[i]) begin
          error($sformatf(
                "%s: candidate %0d is %h, model expects %h",
                name,
                i,
                cand_log[first+i],
                expect_cands[i]
                ));
        end
      end
    end
  endtask

  // Walk a linked list of random lines for several passes
  task automatic test_chain(int length, int passes, int degree, yd_pc_t pc);
    yd_line_t chain[$];
    int pushed;
    longint total;
    for (int i = 0; i < length; i++) begin
      chain.push_back({$urandom(), $urandom()} & {YD_LINE_W{1'b1}});
    end
    total = 0;
    for (int p = 0; p < passes; p++) begin
      foreach (chain[i]) begin
        exact_trigger(pc, chain[i], degree, $sformatf("chain pass %0d node %0d", p, i), pushed);
        total += pushed;
      end
      $display("[%0d] chain degree %0d pass %0d: %0d candidates so far", cycle, degree, p, total);
    end
  endtask

  // Trigger one demand whose line is cached and check its first candidate
  task automatic check_first_candidate(yd_pc_t pc, yd_line_t line, longint delay, string name);
    yd_line_t expect_cands[$];
    int first;
    longint routed_cycle;
    model_trigger(pc, line, 4, expect_cands);
    first = cand_log.size();
    drive(pc, line, 4);
    routed_cycle = take_cycle;
    wait_idle();
    if (cand_log.size() == first || expect_cands.size() == 0) begin
      error($sformatf("latency trigger after %s produced no candidate", name));
    end else begin
      $display("[%0d] first candidate %0d cycles after n+2, after a trigger of %s", cycle,
               cand_cycle_log[first] - routed_cycle, name);
      if (cand_cycle_log[first] - routed_cycle != delay) begin
        error($sformatf("first candidate after %s in n+%0d, expected n+%0d", name,
                        cand_cycle_log[first] - routed_cycle + 2, delay + 2));
      end
      if (cand_log[first] != expect_cands[0]) begin
        error("latency trigger's first candidate differs from the model");
      end
    end
  endtask

  // Measure the first candidate of a trigger whose line is cached
  task automatic test_first_candidate();
    yd_line_t a;
    yd_line_t b;
    yd_line_t c;
    int pushed;
    a = 50'h1_2345_6789_abcd;
    b = 50'h2_0000_0040_0001;
    c = 50'h0_7777_1234_0042;
    exact_trigger(64'h100, a, 4, "latency setup a", pushed);
    exact_trigger(64'h100, b, 4, "latency setup b", pushed);
    exact_trigger(64'h100, c, 4, "latency setup c", pushed);
    exact_trigger(64'h200, a, 4, "latency warm a", pushed);

    // A trigger of another training entry than the trigger before it, then
    // one of the same entry
    check_first_candidate(64'h301, a, 2, "another entry");
    check_first_candidate(64'h341, a, 2, "the same entry");
  endtask

  // Drive two routed demands in consecutive cycles
  task automatic drive_pair(yd_pc_t pc_a, yd_line_t line_a, yd_pc_t pc_b, yd_line_t line_b,
                            int degree);
    yd_routed_t r;
    r = '0;
    r.demand.valid = 1'b1;
    r.demand.pc = pc_a;
    r.demand.pc_hash = pc_fold(pc_a);
    r.demand.line = line_a;
    r.route.eng[YD_ENG_TEMPORAL].train = 1'b1;
    r.route.eng[YD_ENG_TEMPORAL].degree = yd_degree_t'(degree);
    r.route.eng[YD_ENG_TEMPORAL].level = yd_level_t'(2);
    routed_i <= r;
    @(negedge clk_i);
    r.demand.pc = pc_b;
    r.demand.pc_hash = pc_fold(pc_b);
    r.demand.line = line_b;
    routed_i <= r;
    @(negedge clk_i);
    routed_i <= '0;
  endtask

  // A walk that the next trigger ends in the cycle of its first read has not
  // read its first pair and pushes nothing
  task automatic test_cut_at_first_read();
    yd_line_t chain[4];
    yd_line_t expect_a[$];
    yd_line_t expect_b[$];
    int pushed;
    int first;
    int entry_a;
    bit reached;
    bit written;
    chain[0] = 50'h0_0000_0000_1234;
    chain[1] = 50'h0_0000_0000_2345;
    chain[2] = 50'h0_0000_0000_3456;
    chain[3] = 50'h0_0000_0000_4567;
    foreach (chain[i]) begin
      exact_trigger(64'h7000_0100, chain[i], 4, $sformatf("cut setup %0d", i), pushed);
    end
    exact_trigger(64'h7000_0200, chain[0], 4, "cut warm", pushed);

    // A starts a walk that would push chain[1], and B ends it one cycle later
    model_trigger(64'h7000_0300, chain[0], 4, expect_a);
    entry_a = plan_entry;
    model_table[entry_a].walk_valid = 1'b0;
    model_trigger(64'h7000_0400, chain[2], 4, expect_b);
    first = cand_log.size();
    reached = 1'b0;
    fork
      drive_pair(64'h7000_0300, chain[0], 64'h7000_0400, chain[2], 4);
      begin
        @(posedge clk_i);
        @(posedge clk_i);
        #1;
        reached = u_dut.take && u_dut.u_walk.state_q == 3'(4) && u_dut.u_walk.step0_q;
        written = u_dut.walk_wr_en;
      end
    join
    wait_idle();
    if (!reached) begin
      error("cut walk: the second trigger did not meet the first walk in its first read");
    end
    if (written) begin
      error("cut walk: the first walk wrote its walk word without reading its first pair");
    end
    if (expect_a.size() == 0 || expect_a[0] != chain[1]) begin
      error("cut walk: the setup does not give the first trigger a successor");
    end
    if (cand_log.size() - first != expect_b.size()) begin
      error($sformatf("cut walk: %0d candidates, only the second walk's %0d expected",
                      cand_log.size() - first, expect_b.size()));
    end
    for (int i = first; i < cand_log.size(); i++) begin
      if (i - first < expect_b.size() && cand_log[i] != expect_b[i-first]) begin
        error($sformatf("cut walk: candidate %0d is %h, model expects %h", i - first, cand_log[i],
                        expect_b[i-first]));
      end
    end
    $display("[%0d] cut walk: %0d candidates, all from the second trigger", cycle,
             cand_log.size() - first);
  endtask

  // A record that meets its pair line while the victim waits for its
  // write-back read waits until that read is made
  task automatic test_record_waits_write_back();
    yd_line_t x1;
    yd_line_t y1;
    yd_line_t m1;
    yd_line_t z1;
    yd_line_t p2;
    yd_line_t w2;
    yd_line_t p;
    yd_line_t a;
    yd_line_t cands[$];
    int pushed;
    int waited;
    int first;

    // Lines whose fold is their low 15 bits: x1 and p share cache line 1 and
    // slot 0, m1 and p2 share cache line 2
    x1 = 50'h0_0000_0000_0041;
    p  = 50'h0_0000_0000_0081;
    m1 = 50'h0_0000_0000_0042;
    p2 = 50'h0_0000_0000_0082;
    y1 = 50'h1_5555_0000_0000;
    z1 = 50'h2_6666_0000_0000;
    w2 = 50'h3_7777_0000_0000;
    a  = 50'h0_4444_0000_0000;

    // Make lines 1 and 2 dirty with the pairs of x1 and m1
    exact_trigger(64'h7100_0100, x1, 1, "write-back setup x1", pushed);
    exact_trigger(64'h7100_0100, y1, 1, "write-back setup y1", pushed);
    exact_trigger(64'h7100_0200, m1, 1, "write-back setup m1", pushed);
    exact_trigger(64'h7100_0200, z1, 1, "write-back setup z1", pushed);

    // Hold the port, and let line 2's write-back fill the request register
    ready_percent = 0;
    @(negedge clk_i);
    model_trigger(64'h7100_0300, p2, 1, cands);
    drive(64'h7100_0300, p2, 1);
    repeat (10) @(negedge clk_i);
    model_trigger(64'h7100_0300, w2, 1, cands);
    drive(64'h7100_0300, w2, 1);
    repeat (10) @(negedge clk_i);
    if (!(md_req_valid_o && md_req_o.write)) begin
      error("write-back wait: no write held in the request register");
    end

    // Record (p, a) into line 1, whose dirty victim x1 cannot start its read
    capture_index = 12'h041;
    captures = 0;
    model_trigger(64'h7100_0400, p, 1, cands);
    drive(64'h7100_0400, p, 1);
    repeat (10) @(negedge clk_i);
    model_trigger(64'h7100_0400, a, 1, cands);
    drive(64'h7100_0400, a, 1);
    waited = 0;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk_i);
      if (u_dut.rec_valid_q && !u_dut.rec_first_q && u_dut.rec_line_pending_same &&
          !u_dut.rec_mask_ok) begin
        waited++;
      end
    end
    $display("[%0d] write-back wait: the record met its line in the write-back read phase for %0d cycles",
             cycle, waited);
    if (waited == 0) begin
      error("write-back wait: the record never met its line in the write-back read phase");
    end
    ready_percent = 100;
    wait_idle();

    // The victim's write carries the pairs recorded for it and nothing else
    if (captures != 1) begin
      error($sformatf("write-back wait: %0d writes of index 041, one expected", captures));
    end else begin
      for (int k = 0; k < 8; k++) begin
        logic [63:0] expect_pair;
        expect_pair = model_meta[12'h041][k];
        if (captured_line[k*64+:64] != expect_pair) begin
          error($sformatf("write-back wait: slot %0d of index 041 is %h, model expects %h", k,
                          captured_line[k*64+:64], expect_pair));
        end
      end
    end
    capture_index = -1;

    // Both pairs are found again, the victim's from the L2
    first = cand_log.size();
    exact_trigger(64'h7100_0500, x1, 1, "write-back check x1", pushed);
    exact_trigger(64'h7100_0600, p, 1, "write-back check p", pushed);
    if (cand_log.size() - first != 2 || cand_log[first] != y1 || cand_log[first+1] != a) begin
      error("write-back wait: the recorded successors were not found again");
    end
  endtask

  // A record into the trigger's own slot lands ahead of the walk's first
  // read, so the pair that was in the slot before is not followed
  task automatic test_own_slot_record();
    yd_line_t t;
    yd_line_t p;
    yd_line_t u;
    int pushed;
    int first;
    int reached;
    bit watching;

    // p has t's fold with another tag, so both use index a37 and slot 5
    t = 50'h0_0000_0000_5a37;
    p = t ^ (50'd1 << 15) ^ (50'd1 << 30);
    u = 50'h0_0000_0000_1c9e;
    if (key_of(p) == key_of(t) || key_of(p)[14:0] != key_of(t)[14:0]) begin
      error("own slot: the setup lines do not share a fold");
    end

    // Record (t, u), which makes the line valid, then leave p as the prev
    exact_trigger(64'h7300_0100, t, 4, "own slot setup t", pushed);
    exact_trigger(64'h7300_0100, u, 4, "own slot setup u", pushed);
    exact_trigger(64'h7300_0240, p, 4, "own slot setup p", pushed);

    // t on p's PC records (p, t) into the slot that holds (t, u)
    reached = 0;
    watching = 1'b1;
    first = cand_log.size();
    fork
      exact_trigger(64'h7300_0240, t, 4, "own slot trigger", pushed);
      while (watching) begin
        @(negedge clk_i);
        #1;
        if (u_dut.u_walk.state_q == 3'(4) && u_dut.u_walk.step0_q && !u_dut.u_walk.spec_miss &&
            u_dut.u_walk.base_overwritten) begin
          reached++;
        end
      end
    join_any
    watching = 1'b0;
    @(negedge clk_i);
    $display("[%0d] own slot: %0d first reads after the record into the trigger's slot, %0d candidates",
             cycle, reached, cand_log.size() - first);
    if (reached == 0) begin
      error("own slot: the walk's first read never followed a record into its own slot");
    end
  endtask

  // A flush that starts while a walk reads a pair ends the walk early. Its
  // candidates are a prefix of the model's, and after the flush every
  // training entry is empty while the metadata stays.
  task automatic test_flush_in_walk_read();
    yd_line_t chain[5];
    yd_line_t expect_cands[$];
    int pushed;
    int first;
    int waited;
    bit reached;
    chain[0] = 50'h0_0000_0001_0c31;
    chain[1] = 50'h0_0000_0002_0d72;
    chain[2] = 50'h0_0000_0003_0eb3;
    chain[3] = 50'h0_0000_0004_0ff4;
    chain[4] = 50'h0_0000_0005_1135;
    foreach (chain[i]) begin
      exact_trigger(64'h7400_0100, chain[i], 4, $sformatf("flush setup %0d", i), pushed);
    end

    // Trigger chain[0] from a new PC and raise the flush in its first read
    model_trigger(64'h7400_0300, chain[0], 4, expect_cands);
    first = cand_log.size();
    drive(64'h7400_0300, chain[0], 4);
    reached = 1'b0;
    waited = 0;
    while (!reached && waited < 50) begin
      if (u_dut.u_walk.state_q == 3'(4)) begin
        reached = 1'b1;
        flush_active_i <= 1'b1;
      end
      @(negedge clk_i);
      waited++;
    end
    if (!reached) begin
      error("flush in walk read: the walk never reached a read");
      flush_active_i <= 1'b1;
    end
    wait_idle();
    flush_i <= 1'b1;
    @(negedge clk_i);
    flush_i <= 1'b0;
    flush_active_i <= 1'b0;
    @(negedge clk_i);
    pushed = cand_log.size() - first;
    $display("[%0d] flush in walk read: %0d of %0d candidates before the walk ended", cycle,
             pushed, expect_cands.size());
    if (expect_cands.size() == 0) begin
      error("flush in walk read: the setup gives the trigger no successor");
    end
    if (pushed > expect_cands.size()) begin
      error($sformatf("flush in walk read: %0d candidates, model allows at most %0d", pushed,
                      expect_cands.size()));
    end
    for (int i = 0; i < pushed && i < expect_cands.size(); i++) begin
      if (cand_log[first+i] != expect_cands[i]) begin
        error($sformatf("flush in walk read: candidate %0d is %h, model expects %h", i,
                        cand_log[first+i], expect_cands[i]));
      end
    end

    // The flush empties the training table and keeps the metadata
    for (int e = 0; e < Entries; e++) begin
      model_table[e] = '{default: '0};
    end
    exact_trigger(64'h7400_0100, chain[1], 4, "after flush, old PC", pushed);
    exact_trigger(64'h7400_0500, chain[0], 4, "after flush, new PC", pushed);
    if (pushed == 0) begin
      error("flush in walk read: the metadata did not survive the flush");
    end
  endtask

  // Record a pair whose line was never cached, right after reset, and wait
  // for the record stage to map the line
  task automatic wait_record_map(string name);
    yd_line_t a;
    yd_line_t b;
    int waited;
    bit reached;
    a = 50'h0_0000_0006_2a19;
    b = 50'h0_0000_0007_3b5a;
    do_reset();
    repeat (80) @(negedge clk_i);
    drive(64'h7500_0100, a, 4);
    wait_idle();
    drive(64'h7500_0100, b, 4);
    reached = u_dut.rec_valid_q && u_dut.rec_state_q == u_dut.RecMap;
    waited = 0;
    while (!reached && waited < 50) begin
      @(negedge clk_i);
      waited++;
      reached = u_dut.rec_valid_q && u_dut.rec_state_q == u_dut.RecMap;
    end
    if (!reached) begin
      error($sformatf("%s: the record stage never mapped its pair line", name));
    end
  endtask

  // Flush while the record stage maps a line, and reset in the cycle after
  // it, then check that a chain trained afterwards walks as the model does
  task automatic test_record_map_flush_reset();
    wait_record_map("flush in record map");
    flush_active_i <= 1'b1;
    @(negedge clk_i);
    wait_idle();
    flush_i <= 1'b1;
    @(negedge clk_i);
    flush_i <= 1'b0;
    flush_active_i <= 1'b0;
    @(negedge clk_i);
    $display("[%0d] flush while the record stage mapped a line", cycle);
    do_reset();
    test_chain(12, 2, 4, 64'h7500_0240);

    wait_record_map("reset in record map");
    @(negedge clk_i);
    $display("[%0d] reset in the cycle after the record stage mapped a line, %0d accesses outstanding",
             cycle, outstanding.size());
    do_reset();
    test_chain(12, 2, 4, 64'h7500_0340);
  endtask

  // Train a chain longer than the cache, so that later walks miss lines that
  // were written back
  task automatic train_long_chain(yd_pc_t pc, ref yd_line_t chain[$], input int passes);
    for (int pass = 0; pass < passes; pass++) begin
      foreach (chain[i]) begin
        drive(pc, chain[i], 8);
        repeat (3) @(negedge clk_i);
        trained[chain[i]] = 1'b1;
      end
    end
    wait_idle();
  endtask

  // Tell whether the engine is in the state a sweep event aims at
  function automatic bit sweep_state(int target);
    bit found;
    found = 1'b0;
    case (target)
      0: found = u_dut.u_walk.state_q == 3'(3);
      1: found = u_dut.u_walk.state_q == 3'(4);
      2: found = u_dut.rec_valid_q && u_dut.rec_state_q == u_dut.RecMap;
      3, 4, 5: begin
        for (int s = 0; s < MaxOutstanding; s++) begin
          if (u_dut.u_tracker.phase_q[s] == 3'(target == 3 ? 3 : target == 4 ? 5 : 1)) begin
            found = 1'b1;
          end
        end
      end
      default: found = 1'b0;
    endcase
    return found;
  endfunction

  // Start a flush or a reset while the walk misses or reads, while the record
  // stage maps a line, and while a tracker slot waits to request its read,
  // fills an empty line or waits for its write-back read. The candidates are checked by the monitors only,
  // because a flush may drop a pair that the model would record, and the
  // model is reset at the end.
  task automatic test_flush_reset_sweep();
    string names[6] = '{"walk miss", "walk read", "record map", "slot read request",
                        "slot empty fill", "slot write-back read"};
    yd_line_t chain[$];
    int met[string];
    yd_pc_t pc;
    pc = 64'h7600_0100;
    for (int i = 0; i < 120; i++) begin
      chain.push_back({$urandom(), $urandom()} & {YD_LINE_W{1'b1}});
    end
    do_reset();
    train_long_chain(pc, chain, 2);
    for (int round = 0; round < 6; round++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int target = 0; target < 6; target++) begin
          bit found;
          found = 1'b0;

          // Retry with other nodes until the state is met
          for (int attempt = 0; attempt < 8 && !found; attempt++) begin
            int node;
            int waited;
            node = $urandom_range(chain.size() - 2);
            drive(pc, chain[node], 8);
            repeat ($urandom_range(2)) @(negedge clk_i);
            drive(pc, chain[node+1], 8);
            waited = 0;
            found = sweep_state(target);
            while (!found && waited < 150) begin
              @(negedge clk_i);
              waited++;
              found = sweep_state(target);
            end
            if (!found) begin
              wait_idle();
            end
          end
          if (found) begin
            met[$sformatf("%s in %s", kind ? "reset" : "flush", names[target])]++;
          end
          if (kind == 0) begin
            flush_active_i <= 1'b1;
            @(negedge clk_i);
            wait_idle();
            flush_i <= 1'b1;
            @(negedge clk_i);
            flush_i <= 1'b0;
            flush_active_i <= 1'b0;
            @(negedge clk_i);
          end else begin
            // Let the state reach the next edge, then reset
            @(negedge clk_i);
            do_reset();
            repeat (70) @(negedge clk_i);
            train_long_chain(pc, chain, 2);
          end
        end
      end
    end
    foreach (met[name]) begin
      $display("[%0d] sweep: %0d events of %0d started with %s", cycle, met[name], 6, name);
    end
    do_reset();
  endtask

  // Count the reads the L2 model holds
  function automatic int reads_outstanding();
    int n;
    n = 0;
    foreach (outstanding[i]) n += !outstanding[i].write;
    return n;
  endfunction

  // With read responses held, training fills all eight tracker slots with
  // reads. Consecutive lines of the list use distinct cache lines.
  task automatic test_eight_reads();
    test_eight_reads_held();
    hold_reads = 1'b0;
    wait_idle();
  endtask

  // Give line i of the chain cache line i mod 64, so that no two lines
  // within 64 places share a cache line. Dropped triggers put the record
  // stage's previous line dozens of places behind the walk, and a shared
  // line there would hold the record stage on another index's pending line.
  // Without strict, fewer reads are accepted, because a random line can
  // meet another index's pending line and hold the record stage.
  task automatic test_eight_reads_held(bit strict = 1'b1);
    yd_line_t lines[$];
    int waited;
    for (int i = 0; i < 1024; i++) begin
      yd_line_t line;
      do begin
        line = {$urandom(), $urandom()} & {YD_LINE_W{1'b1}};
      end while (fold15(line) % 64 != i % 64);
      lines.push_back(line);
    end
    min_latency = 4;
    max_latency = 4;
    ready_percent = 100;
    foreach (lines[i]) begin
      drive(64'h7200_0100, lines[i], 3);
      repeat (3) @(negedge clk_i);
      trained[lines[i]] = 1'b1;
    end
    wait_idle();
    hold_reads = 1'b1;
    for (int i = 0; i < 400; i++) begin
      drive(64'h7200_0100, lines[i], 3);
    end
    waited = 0;
    while (reads_outstanding() < 8 && waited < 2000) begin
      @(negedge clk_i);
      waited++;
    end
    $display("[%0d] held reads: %0d outstanding after %0d cycles", cycle, reads_outstanding(), waited);
    if (strict && reads_outstanding() != 8) begin
      error($sformatf("%0d reads outstanding with responses held, expected 8", reads_outstanding()));
    end
  endtask

  // Two triggers on one training entry in consecutive cycles. The second
  // reads the entry in the cycle the first writes its prev word, so it must
  // see that word: its pair is recorded for the same PC and not for another
  // PC of the same entry.
  task automatic test_prev_forward();
    yd_line_t w;
    yd_line_t x;
    yd_line_t y;
    yd_line_t expect_cands[$];
    yd_pc_t pc;
    yd_pc_t owner;
    yd_pc_t other;
    int pushed;

    // The owner and the other PC fold onto pc's entry with other PC tags
    pc = 64'h7800_0140;
    owner = pc ^ (64'd1 << 11) ^ (64'd1 << 21);
    other = pc ^ (64'd1 << 10) ^ (64'd1 << 20);
    if (pc_fold(other) != pc_fold(pc) || pc_fold(owner) != pc_fold(pc) ||
        other[35:0] == pc[35:0] || owner[35:0] == pc[35:0]) begin
      error("prev forward: the three PCs do not share an entry");
    end
    for (int round = 0; round < 2; round++) begin
      yd_pc_t second;
      second = (round == 0) ? pc : other;
      w = 50'h0_0000_0011_0000 + 50'(round * 3);
      x = 50'h0_0000_0012_0001 + 50'(round * 3);
      y = 50'h0_0000_0013_0002 + 50'(round * 3);

      // The owner holds the entry, so x misses it, records nothing and
      // leaves the record stage free for y in the next cycle
      exact_trigger(owner, w, 4, "prev forward setup", pushed);
      model_trigger(pc, x, 4, expect_cands);
      model_trigger(second, y, 4, expect_cands);
      forwards_seen = 0;
      watch_forward = 1'b1;
      drive_pair(pc, x, second, y, 4);
      repeat (3) @(negedge clk_i);
      watch_forward = 1'b0;
      wait_idle();
      if (forwards_seen != 1) begin
        error($sformatf("prev forward: %0d forwarded prev words, one expected", forwards_seen));
      end

      // Walk from x on a fresh PC: y follows x only when the second trigger
      // shares the PC
      exact_trigger(64'h7800_0300 + 64'(round), x, 4, $sformatf("prev forward check %0d", round),
                    pushed);
      $display("[%0d] prev forward, %s PC: %0d candidates from x", cycle,
               round == 0 ? "same" : "another", pushed);
      if (pushed != (round == 0 ? 1 : 0)) begin
        error($sformatf("prev forward: %0d candidates from x, %0d expected", pushed,
                        round == 0 ? 1 : 0));
      end
    end
  endtask

  // A walk probe that reads a line state in the cycle in which the record
  // stage allocates that line. The line held the probed index at the start
  // of the cycle, so the speculative pair read stands and the walk goes on.
  task automatic test_probe_meets_allocation();
    yd_line_t a;
    yd_line_t s1;
    yd_line_t z;
    yd_line_t p;
    yd_line_t expect_cands[$];
    int pushed;
    int first;
    int met;

    // Lines whose fold is their low 15 bits: s1 and p share cache line 15
    // with indexes 115 and 215
    a  = 50'h0_0000_0000_0032;
    s1 = 50'h0_0000_0000_0115;
    z  = 50'h0_0000_0000_0047;
    p  = 50'h0_0000_0000_0215;
    do_reset();
    exact_trigger(64'h7900_0100, a, 4, "probe setup a", pushed);
    exact_trigger(64'h7900_0100, s1, 4, "probe setup s1", pushed);
    exact_trigger(64'h7900_0100, z, 4, "probe setup z", pushed);
    exact_trigger(64'h7900_0240, p, 4, "probe setup p", pushed);

    // a on p's PC records (p, a), which allocates line 15 while the walk
    // probes s1 there
    model_trigger(64'h7900_0240, a, 4, expect_cands);
    first = cand_log.size();
    probes_met = 0;
    watch_probe = 1'b1;
    drive(64'h7900_0240, a, 4);
    wait_idle();
    watch_probe = 1'b0;
    met = probes_met;
    pushed = cand_log.size() - first;
    $display("[%0d] probe meets allocation: %0d meetings, %0d candidates, model %0d", cycle, met,
             pushed, expect_cands.size());
    if (met != 1) begin
      error($sformatf("probe meets allocation: %0d probes met the allocation, one expected", met));
    end
    if (pushed != expect_cands.size() || expect_cands.size() != 2) begin
      error($sformatf("probe meets allocation: %0d candidates, model expects %0d", pushed,
                      expect_cands.size()));
    end
    for (int i = 0; i < pushed && i < expect_cands.size(); i++) begin
      if (cand_log[first+i] != expect_cands[i]) begin
        error($sformatf("probe meets allocation: candidate %0d is %h, model expects %h", i,
                        cand_log[first+i], expect_cands[i]));
      end
    end
    model_commit(pushed, expect_cands);
  endtask

  // Release eight held reads at once, so that a response arrives in every
  // cycle, and check that each one fills its line in the next cycle
  task automatic test_responses_every_cycle();
    int start;
    int fills;
    int run;
    int longest;
    longint last;
    rsp_cycles.delete();
    test_eight_reads_held();
    fills = 0;
    fork
      begin
        hold_reads = 1'b0;
        repeat (20) @(negedge clk_i);
      end
      for (int i = 0; i < 20; i++) begin
        @(posedge clk_i);
        #1;
        if (u_dut.rsp_fill) fills++;
      end
    join
    run = 0;
    longest = 0;
    last = -10;
    foreach (rsp_cycles[i]) begin
      run = (rsp_cycles[i] == last + 1) ? run + 1 : 1;
      last = rsp_cycles[i];
      if (run > longest) longest = run;
    end
    $display("[%0d] responses every cycle: %0d in a row, %0d fills", cycle, longest, fills);
    if (longest < 8) error($sformatf("only %0d responses in consecutive cycles", longest));
    if (fills != 8) error($sformatf("%0d fills from eight read responses", fills));
    wait_idle();
  endtask

  // Reset with eight reads outstanding, then send a response in the first
  // cycle after reset. No tag is outstanding, so it is dropped with a tag
  // error one cycle later, and the engine trains as usual afterwards.
  task automatic test_reset_then_response();
    longint errors_before;
    int pushed;
    test_eight_reads_held(1'b0);
    $display("[%0d] reset with %0d reads outstanding", cycle, reads_outstanding());
    if (reads_outstanding() < 4) error("reset then response: fewer than four reads outstanding");
    hold_reads = 1'b0;
    errors_before = tag_errors_seen;
    do_reset(3);
    if (!busy_o || !u_dut.rsp_valid_q) error("reset then response: the response was not registered");
    repeat (3) @(negedge clk_i);
    if (tag_errors_seen != errors_before + 1) begin
      error($sformatf("reset then response: %0d tag errors, one expected",
                      tag_errors_seen - errors_before));
    end
    repeat (80) @(negedge clk_i);
    test_chain(12, 2, 4, 64'h7a00_0240);
  endtask

  // Compare the parity reports logged since the last check with the expected
  // tables and indexes, in any order, and clear the log
  task automatic check_reports(string name, int tables[$], int indexes[$]);
    bit seen[$];
    foreach (tables[i]) seen.push_back(1'b0);
    if (par_reports.size() != tables.size()) begin
      error($sformatf("%s: %0d parity reports, %0d expected", name, par_reports.size(),
                      tables.size()));
    end
    foreach (par_reports[r]) begin
      bit found;
      found = 1'b0;
      foreach (tables[i]) begin
        if (!found && !seen[i] && tables[i] == par_reports[r].table_index &&
            indexes[i] == par_reports[r].index) begin
          seen[i] = 1'b1;
          found = 1'b1;
        end
      end
      $display("[%0d] %s: parity report of table %0d index %0d in cycle %0d", cycle, name,
               par_reports[r].table_index, par_reports[r].index, par_reports[r].cycle);
      if (!found) begin
        error($sformatf("%s: unexpected parity report of table %0d index %0d", name,
                        par_reports[r].table_index, par_reports[r].index));
      end
    end
    par_reports.delete();
  endtask

  // Flip the line state of line 1 and map row 1 as the sweep writes them
  // after reset. The first reads of both fail, the line and the row act as
  // not valid and empty, which is what they hold, and each is reported once.
  task automatic test_parity_sweep_words();
    yd_line_t x1;
    yd_line_t y1;
    int pushed;
    x1 = 50'h0_0000_0000_0041;
    y1 = 50'h0_0000_0000_0113;
    do_reset();
    par_reports.delete();
    parity_window = 1'b1;
    par_taken_count = '{default: 0};
    par_inject_i[ParLines] = 1'b1;
    par_inject_i[ParMap] = 1'b1;
    repeat (80) @(negedge clk_i);
    if (par_taken_count[ParLines] != 1 || par_taken_count[ParMap] != 1) begin
      error($sformatf("sweep words: %0d line and %0d map flips taken, one each expected",
                      par_taken_count[ParLines], par_taken_count[ParMap]));
    end
    exact_trigger(64'h7c00_0100, x1, 4, "sweep words x1", pushed);
    check_reports("sweep words", '{ParLines, ParMap}, '{1, 1});
    exact_trigger(64'h7c00_0100, y1, 4, "sweep words y1", pushed);
    exact_trigger(64'h7c00_0200, x1, 4, "sweep words check", pushed);
    if (pushed != 1) error($sformatf("sweep words: %0d candidates from x1, one expected", pushed));
    check_reports("sweep words after", '{}, '{});
    parity_window = 1'b0;
  endtask

  // Flip a prev word and then a walk word of one entry. The next trigger of
  // the entry counts it as a miss: it records no pair, walks fresh and
  // rewrites the word in its n+3. The report is registered, so it comes in
  // n+4.
  task automatic test_parity_training();
    yd_line_t chain[6];
    yd_line_t fresh_prev;
    yd_line_t fresh_walk;
    yd_pc_t pc;
    int pushed;
    int entry;
    int taken_before;
    chain[0] = 50'h0_0000_0000_0205;
    chain[1] = 50'h0_0000_0000_0316;
    chain[2] = 50'h0_0000_0000_0427;
    chain[3] = 50'h0_0000_0000_0538;
    chain[4] = 50'h0_0000_0000_0649;
    chain[5] = 50'h0_0000_0000_075a;
    fresh_prev = 50'h0_0000_0000_086b;
    fresh_walk = 50'h0_0000_0000_097c;
    pc = 64'h7d00_0140;
    for (int pass = 0; pass < 2; pass++) begin
      foreach (chain[i]) begin
        exact_trigger(pc, chain[i], 4, $sformatf("training setup %0d", i), pushed);
      end
    end
    parity_window = 1'b1;
    par_reports.delete();

    // The prev write of chain[0]'s trigger takes the flip in its n+3
    taken_before = par_taken_count[ParPrev];
    par_inject_i[ParPrev] = 1'b1;
    exact_trigger(pc, chain[0], 4, "prev flip", pushed);
    entry = plan_entry;
    if (par_taken_count[ParPrev] != taken_before + 1 ||
        par_taken_cycle[ParPrev] != take_cycle + 1) begin
      error("prev flip: not taken by the prev write in n+3 of the trigger");
    end
    model_table[entry].valid = 1'b0;
    exact_trigger(pc, fresh_prev, 4, "prev failing", pushed);
    if (par_reports.size() != 0 && par_reports[0].cycle != take_cycle + 2) begin
      error("prev failing: the report is not in n+4 of the trigger that read the word");
    end
    check_reports("prev failing", '{ParPrev}, '{entry});

    // The walk word written at the end of chain[2]'s walk takes the flip
    exact_trigger(pc, chain[1], 4, "walk setup", pushed);
    taken_before = par_taken_count[ParWalk];
    par_inject_i[ParWalk] = 1'b1;
    exact_trigger(pc, chain[2], 4, "walk flip", pushed);
    if (par_taken_count[ParWalk] != taken_before + 1) begin
      error("walk flip: not taken by the walk of the trigger");
    end
    model_table[entry].valid = 1'b0;
    exact_trigger(pc, fresh_walk, 4, "walk failing", pushed);
    if (par_reports.size() != 0 && par_reports[0].cycle != take_cycle + 2) begin
      error("walk failing: the report is not in n+4 of the trigger that read the word");
    end
    check_reports("walk failing", '{ParWalk}, '{entry});

    // Neither failing trigger recorded a pair, so the chain still walks
    exact_trigger(64'h7d00_0300, chain[0], 4, "training check 0", pushed);
    exact_trigger(64'h7d00_0301, chain[2], 4, "training check 2", pushed);
    exact_trigger(64'h7d00_0302, fresh_prev, 4, "training check prev", pushed);
    exact_trigger(64'h7d00_0303, fresh_walk, 4, "training check walk", pushed);
    check_reports("training after", '{}, '{});
    parity_window = 1'b0;
  endtask

  // Flip the pairs of a line as a read response fills it. The walk that
  // waited for the line gets no candidate from it, the line is dropped and
  // reported once, and the next walk reads the line from the L2 again.
  task automatic test_parity_pair_read();
    yd_line_t x1;
    yd_line_t y1;
    yd_line_t x2;
    yd_line_t z;
    yd_line_t cands[$];
    int pushed;
    int first;
    int entry;
    int reads_before;
    x1 = 50'h0_0000_0000_0041;
    y1 = 50'h0_0000_0000_0113;
    x2 = 50'h0_0000_0000_0081;
    z  = 50'h0_0000_0000_0125;
    do_reset();
    repeat (80) @(negedge clk_i);

    // Record (x1, y1) in line 1, then write it back for (x2, z)
    exact_trigger(64'h7e00_0100, x1, 4, "pair read setup x1", pushed);
    exact_trigger(64'h7e00_0100, y1, 4, "pair read setup y1", pushed);
    exact_trigger(64'h7e00_0200, x2, 4, "pair read setup x2", pushed);
    exact_trigger(64'h7e00_0200, z, 4, "pair read setup z", pushed);
    if (!l2_written[12'h041]) error("pair read: index 041 was not written back");

    parity_window = 1'b1;
    par_reports.delete();
    reads_before = reads_of.exists(12'h041) ? reads_of[12'h041] : 0;
    arm_read_index = 12'h041;
    model_trigger(64'h7e00_0300, x1, 4, cands);
    entry = plan_entry;
    if (cands.size() != 1 || cands[0] != y1) error("pair read: the model does not give y1");
    first = cand_log.size();
    drive(64'h7e00_0300, x1, 4);
    wait_idle();
    if (par_taken_count[ParSlots] == 0 || par_inject_i[ParSlots]) begin
      error("pair read: the fill did not take the flip");
    end
    if (cand_log.size() != first) begin
      error($sformatf("pair read: %0d candidates from a failing pair", cand_log.size() - first));
    end
    model_commit(0, cands);
    model_table[entry].pred_valid = 1'b0;
    check_reports("pair read", '{ParSlots}, '{1});

    // The dropped line is read again and gives its pair
    exact_trigger(64'h7e00_0400, x1, 4, "pair read again", pushed);
    if (reads_of[12'h041] != reads_before + 2) begin
      error($sformatf("pair read: index 041 read %0d times, two expected",
                      reads_of[12'h041] - reads_before));
    end
    check_reports("pair read after", '{}, '{});
    parity_window = 1'b0;
  endtask

  // Flip a pair recorded into a clean line, then evict the line. The
  // write-back read fails, so the victim goes to the L2 as an empty line and
  // is reported once.
  task automatic test_parity_write_back();
    yd_line_t x1;
    yd_line_t w;
    yd_line_t x3;
    yd_line_t z3;
    int pushed;
    int taken_before;
    x1 = 50'h0_0000_0000_0041;
    w  = 50'h0_0000_0000_0237;
    x3 = 50'h0_0000_0000_00c1;
    z3 = 50'h0_0000_0000_0348;

    // Line 1 holds index 041 clean, as the read of the test before left it
    exact_trigger(64'h7f00_0100, x1, 4, "write-back setup x1", pushed);
    parity_window = 1'b1;
    par_reports.delete();
    taken_before = par_taken_count[ParSlots];
    par_inject_i[ParSlots] = 1'b1;
    exact_trigger(64'h7f00_0100, w, 4, "write-back flip", pushed);
    if (par_taken_count[ParSlots] != taken_before + 1) begin
      error("write-back: the recorded pair did not take the flip");
    end
    check_reports("write-back flip", '{}, '{});

    // Take line 1 for index 0c1, which writes 041 back
    capture_index = 12'h041;
    captures = 0;
    exact_trigger(64'h7f00_0200, x3, 4, "write-back evict x3", pushed);
    exact_trigger(64'h7f00_0200, z3, 4, "write-back evict z3", pushed);
    if (captures != 1) begin
      error($sformatf("write-back: %0d writes of index 041, one expected", captures));
    end else if (captured_line != '0) begin
      error("write-back: the failing victim was written with pairs");
    end
    capture_index = -1;
    check_reports("write-back", '{ParSlots}, '{1});
    for (int k = 0; k < 8; k++) begin
      model_meta[12'h041][k] = '0;
    end
    exact_trigger(64'h7f00_0300, x1, 4, "write-back check", pushed);
    if (pushed != 0) error("write-back: a candidate from the emptied line");
    check_reports("write-back after", '{}, '{});
    parity_window = 1'b0;
  endtask

  // Leave a parity test of an unwritten index or a pending line, which may
  // have stopped early, with no read watched, no flip armed and no report
  // expected
  task automatic end_parity_test();
    hold_reads = 1'b0;
    wait_idle();
    par_inject_i = '0;
    par_reports.delete();
    watch_read_index = -1;
    capture_index = -1;
    parity_window = 1'b0;
  endtask

  // Wait for the engine to go idle and check that no read of the watched
  // index has been requested. A test stops at the first such read, because
  // the line it fills holds data the test did not write.
  task automatic check_no_read(string name, string step, output bit ok);
    wait_idle();
    ok = watch_reads == 0;
    if (!ok) begin
      error($sformatf("%s: index %03h read from the L2 in cycle %0d (%s), never written there",
                      name, watch_read_index, watch_read_cycle, step));
    end
  endtask

  // Index 041 was dropped from line 1 before it was ever written to the L2.
  // Make it miss again, by a walk of p and a record of (p, b), and check
  // that it is filled empty without a read: the walk of p ends at the clear
  // map bit, the record fills the line empty, a later walk of p finds b alone,
  // and the write-back of the line carries (p, b) and seven empty slots. Only
  // the write-back makes the index written, and the next walk reads it.
  task automatic check_refill_empty(string name, yd_pc_t pc, yd_line_t p, yd_line_t b);
    yd_line_t w;
    yd_line_t z;
    md_line_t expect_line;
    int first;
    bit ok;
    w = 50'h0_0000_0000_0081;
    z = 50'h0_0000_0000_0137;

    // A walk of p finds line 1 not valid and index 041 unwritten
    first = cand_log.size();
    drive(pc, p, 4);
    check_no_read(name, "walk of p after the drop", ok);
    if (!ok) return;
    if (cand_log.size() != first) begin
      error($sformatf("%s: %0d candidates from a walk of a dropped line", name,
                      cand_log.size() - first));
    end

    // The record of (p, b) allocates line 1 and fills it empty
    drive(pc, b, 4);
    check_no_read(name, "record of (p, b)", ok);
    if (!ok) return;
    first = cand_log.size();
    drive(pc + 64'h40, p, 4);
    check_no_read(name, "walk of p after the record of (p, b)", ok);
    if (!ok) return;
    if (cand_log.size() - first != 1 || cand_log[first] != b) begin
      error($sformatf("%s: %0d candidates from p after the record of (p, b), b alone expected",
                      name, cand_log.size() - first));
    end

    // Evict line 1 for index 081, which writes 041 back
    capture_index = 12'h041;
    captures = 0;
    expect_line = '0;
    expect_line[int'(fold15(p)[14:12])*64+:64] = {1'b1, tag13(p), b};
    drive(pc + 64'h80, w, 4);
    wait_idle();
    drive(pc + 64'h80, z, 4);
    check_no_read(name, "eviction of line 1", ok);
    if (!ok) return;
    if (captures != 1) begin
      error($sformatf("%s: %0d writes of index 041, one expected", name, captures));
    end else if (captured_line != expect_line) begin
      error($sformatf("%s: index 041 written back as %h, (p, b) and seven empty slots expected",
                      name, captured_line));
    end
    capture_index = -1;

    // Now written, index 041 is read once by the next walk of p
    first = cand_log.size();
    drive(pc + 64'hc0, p, 4);
    wait_idle();
    if (watch_reads != 1) begin
      error($sformatf("%s: index 041 read %0d times after its write-back, once expected", name,
                      watch_reads));
    end
    if (cand_log.size() - first != 1 || cand_log[first] != b) begin
      error($sformatf("%s: %0d candidates from p after the write-back, b alone expected", name,
                      cand_log.size() - first));
    end
    check_reports($sformatf("%s after", name), '{}, '{});
  endtask

  // Record (p, a) into line 1, which is allocated for index 041 and filled
  // empty, with the pair taking a flip. A walk of p drops the line and
  // reports it. The index was never written to the L2, so its next miss
  // fills it empty without a read.
  task automatic test_parity_pair_drop_unwritten();
    string name;
    yd_line_t p;
    yd_line_t a;
    yd_line_t b;
    int first;
    int taken_before;
    bit ok;
    name = "pair drop unwritten";
    p = 50'h0_0000_0000_0041;
    a = 50'h0_0000_0000_0113;
    b = 50'h0_0000_0000_0125;
    do_reset();
    repeat (80) @(negedge clk_i);
    parity_window = 1'b1;
    par_reports.delete();
    watch_read_index = 12'h041;
    watch_reads = 0;

    // The pair write of (p, a) takes the flip
    drive(64'h7e10_0100, p, 4);
    wait_idle();
    taken_before = par_taken_count[ParSlots];
    par_inject_i[ParSlots] = 1'b1;
    drive(64'h7e10_0100, a, 4);
    check_no_read(name, "record of (p, a)", ok);
    if (!ok) return;
    if (par_taken_count[ParSlots] != taken_before + 1 || par_inject_i[ParSlots]) begin
      error($sformatf("%s: the record of (p, a) did not take the pair flip", name));
    end
    check_reports($sformatf("%s flip", name), '{}, '{});

    // A walk of p reads the failing pair, pushes nothing and drops line 1
    first = cand_log.size();
    drive(64'h7e10_0200, p, 4);
    check_no_read(name, "walk of the failing pair", ok);
    if (!ok) return;
    if (cand_log.size() != first) begin
      error($sformatf("%s: %0d candidates from a failing pair", name, cand_log.size() - first));
    end
    check_reports(name, '{ParSlots}, '{1});

    check_refill_empty(name, 64'h7e10_0300, p, b);
  endtask

  // The same with the flip on the line state that the empty fill of line 1
  // writes. A walk of p reads the failing state, which drops the line.
  task automatic test_parity_line_drop_unwritten();
    string name;
    yd_line_t p;
    yd_line_t a;
    yd_line_t b;
    int first;
    int taken_before;
    int waited;
    longint alloc_cycle;
    bit ok;
    name = "line drop unwritten";
    p = 50'h0_0000_0000_0041;
    a = 50'h0_0000_0000_0113;
    b = 50'h0_0000_0000_0125;
    do_reset();
    repeat (80) @(negedge clk_i);
    parity_window = 1'b1;
    par_reports.delete();
    watch_read_index = 12'h041;
    watch_reads = 0;

    // Arm the flip after the allocation's state write, so that the empty
    // fill that makes line 1 valid takes it
    drive(64'h7e20_0100, p, 4);
    wait_idle();
    taken_before = par_taken_count[ParLines];
    drive(64'h7e20_0100, a, 4);
    waited = 0;
    alloc_cycle = -1;
    while (alloc_cycle < 0 && waited < 20) begin
      if (u_dut.rec_alloc && u_dut.line_wr_en && u_dut.line_wr_line == 6'd1) alloc_cycle = cycle;
      @(negedge clk_i);
      waited++;
    end
    if (alloc_cycle < 0) begin
      error($sformatf("%s: the record of (p, a) did not allocate line 1", name));
    end
    par_inject_i[ParLines] = 1'b1;
    check_no_read(name, "record of (p, a)", ok);
    if (!ok) return;
    if (par_taken_count[ParLines] != taken_before + 1 || par_inject_i[ParLines]) begin
      error($sformatf("%s: the fill of line 1 did not take the line-state flip", name));
    end else if (par_taken_cycle[ParLines] <= alloc_cycle) begin
      error($sformatf("%s: the flip was taken in cycle %0d, not after the allocation in %0d",
                      name, par_taken_cycle[ParLines], alloc_cycle));
    end
    check_reports($sformatf("%s flip", name), '{}, '{});

    // A walk of p reads the failing state, pushes nothing and drops line 1
    first = cand_log.size();
    drive(64'h7e20_0200, p, 4);
    check_no_read(name, "walk of the failing line state", ok);
    if (!ok) return;
    if (cand_log.size() != first) begin
      error($sformatf("%s: %0d candidates from a failing line", name, cand_log.size() - first));
    end
    check_reports(name, '{ParLines}, '{1});

    check_refill_empty(name, 64'h7e20_0300, p, b);
  endtask

  // The walk's allocation of line 1 for the written index 041 takes a
  // line-state flip, and its read response is held. A second walk reads
  // the pending line, gets the rebuilt pending state and waits, and the
  // line is rewritten with that state and reported once. When the response
  // comes, the fill completes the allocation and the waiting walk pushes y.
  task automatic test_parity_pending_rewrite();
    string name;
    yd_line_t x;
    yd_line_t y;
    yd_line_t w;
    yd_line_t z;
    int first;
    int taken_before;
    int waited;
    name = "pending rewrite";
    x = 50'h0_0000_0000_0041;
    y = 50'h0_0000_0000_0113;
    w = 50'h0_0000_0000_0081;
    z = 50'h0_0000_0000_0125;
    do_reset();
    repeat (80) @(negedge clk_i);
    parity_window = 1'b1;
    par_reports.delete();

    // Record (x, y) into line 1, then write index 041 back by recording
    // (w, z) into the same line
    drive(64'h7e30_0100, x, 4);
    wait_idle();
    drive(64'h7e30_0100, y, 4);
    wait_idle();
    drive(64'h7e30_0200, w, 4);
    wait_idle();
    drive(64'h7e30_0200, z, 4);
    wait_idle();
    if (!l2_written[12'h041]) error($sformatf("%s: index 041 was not written back", name));
    watch_read_index = 12'h041;
    watch_reads = 0;

    // A walk of x allocates line 1 with the flip, and its read is held
    hold_reads = 1'b1;
    taken_before = par_taken_count[ParLines];
    par_inject_i[ParLines] = 1'b1;
    first = cand_log.size();
    drive(64'h7e30_0300, x, 4);
    waited = 0;
    while (watch_reads == 0 && waited < 200) begin
      @(negedge clk_i);
      waited++;
    end
    repeat (5) @(negedge clk_i);
    if (watch_reads != 1 || reads_outstanding() != 1) begin
      error($sformatf("%s: %0d reads of index 041 and %0d reads held, one each expected", name,
                      watch_reads, reads_outstanding()));
    end
    if (par_taken_count[ParLines] != taken_before + 1 || par_inject_i[ParLines]) begin
      error($sformatf("%s: the allocation of line 1 did not take the line-state flip", name));
    end
    check_reports($sformatf("%s flip", name), '{}, '{});

    // A second walk of x reads the pending line while the read is held
    drive(64'h7e30_0400, x, 4);
    repeat (30) @(negedge clk_i);
    if (reads_outstanding() != 1) begin
      error($sformatf("%s: %0d reads held after the second walk, one expected", name,
                      reads_outstanding()));
    end
    if (!busy_o) error($sformatf("%s: the engine is idle with its read held", name));
    if (cand_log.size() != first) begin
      error($sformatf("%s: %0d candidates before the read response", name,
                      cand_log.size() - first));
    end
    check_reports(name, '{ParLines}, '{1});

    // Release the response: the fill completes the allocation and the
    // waiting walk pushes y
    hold_reads = 1'b0;
    wait_idle();
    if (watch_reads != 1) begin
      error($sformatf("%s: index 041 read %0d times, once expected", name, watch_reads));
    end
    if (cand_log.size() - first != 1 || cand_log[first] != y) begin
      error($sformatf("%s: %0d candidates after the response, y alone expected", name,
                      cand_log.size() - first));
    end

    // Line 1 holds index 041 valid, so the next walk finds y without a read
    first = cand_log.size();
    drive(64'h7e30_0500, x, 4);
    wait_idle();
    if (watch_reads != 1) error($sformatf("%s: index 041 read again after its fill", name));
    if (cand_log.size() - first != 1 || cand_log[first] != y) begin
      error($sformatf("%s: %0d candidates from the filled line, y alone expected", name,
                      cand_log.size() - first));
    end
    check_reports($sformatf("%s after", name), '{}, '{});
  endtask

  // Give a random line the metadata index asked for
  function automatic yd_line_t line_at_index(int unsigned index);
    yd_line_t line;
    logic [14:0] fold;
    line = {$urandom(), $urandom()} & {YD_LINE_W{1'b1}};
    fold = fold15(line);
    line[11:0] = line[11:0] ^ fold[11:0] ^ 12'(index);
    return line;
  endfunction

  // Train one PC with a demand every four cycles at a fixed metadata
  // latency. Demand n uses index n alone, so every record misses, and once
  // the first 64 records have made every cache line dirty, every victim is
  // written back. The taken rate is counted after a warm-up.
  task automatic test_rate_dirty(int latency);
    localparam int unsigned WarmDemands = 200;
    localparam int unsigned CountedDemands = 500;
    localparam int unsigned Spacing = 4;
    yd_pc_t pc;
    longint takes_before;
    longint drops_before;
    longint writes_before;
    longint cands_before;
    longint start_cycle;
    longint takes;
    longint drops;
    longint writes;
    longint cycles;
    real rate;
    real target;
    pc = 64'h8000_0140;
    do_reset();
    repeat (80) @(negedge clk_i);
    min_latency = latency;
    max_latency = latency;
    ready_percent = 100;
    cands_before = cands_total;
    for (int n = 0; n < int'(WarmDemands + CountedDemands); n++) begin
      if (n == int'(WarmDemands)) begin
        takes_before = takes_total;
        drops_before = drops_total;
        writes_before = writes_total;
        start_cycle = cycle;
      end
      drive(pc, line_at_index(n), 4);
      repeat (Spacing - 1) @(negedge clk_i);
    end
    takes = takes_total - takes_before;
    drops = drops_total - drops_before;
    writes = writes_total - writes_before;
    cycles = cycle - start_cycle;
    wait_idle();

    // Compare with the specification's rate for dirty victims
    rate = real'(takes) / real'(cycles);
    target = 1.0 / real'(Spacing);
    if (8.0 / real'(2 * latency + 7) < target) target = 8.0 / real'(2 * latency + 7);
    target = 0.9 * target;
    $display("[%0d] rate at M = %0d: %0d taken, %0d dropped, %0d write-backs in %0d cycles",
             cycle, latency, takes, drops, writes, cycles);
    $display("[%0d] rate at M = %0d: %0.4f triggers a cycle, %0.4f needed", cycle, latency, rate,
             target);
    if (takes + drops != longint'(CountedDemands)) begin
      error($sformatf("rate at M = %0d: %0d takes and drops for %0d demands", latency,
                      takes + drops, CountedDemands));
    end
    if (writes + longint'(MaxOutstanding) < takes) begin
      error($sformatf("rate at M = %0d: %0d write-backs for %0d records of dirty victims",
                      latency, writes, takes));
    end
    if (cands_total != cands_before) begin
      error($sformatf("rate at M = %0d: %0d candidates from walks of unwritten indexes", latency,
                      cands_total - cands_before));
    end
    if (rate < target) begin
      error($sformatf("rate at M = %0d: %0.4f triggers a cycle, at least %0.4f needed", latency,
                      rate, target));
    end
  endtask

  // Drive random demands of a few PCs for a number of cycles
  task automatic drive_random_demands(int cycles_total);
    yd_line_t pool[$];
    yd_pc_t pcs[8];
    int cursor[8];
    for (int i = 0; i < 200; i++) begin
      pool.push_back({$urandom(), $urandom()} & {YD_LINE_W{1'b1}});
    end
    foreach (pcs[i]) begin
      pcs[i] = yd_pc_t'({$urandom(), $urandom()});
      cursor[i] = $urandom_range(199);
    end
    for (int n = 0; n < cycles_total; n++) begin
      if ($urandom_range(99) < 60) begin
        int p;
        p = $urandom_range(7);
        cursor[p] = (cursor[p] + 1) % 200;
        drive(pcs[p], pool[cursor[p]], $urandom_range(9, 1));
      end else begin
        @(negedge clk_i);
      end
    end
  endtask

  // Send responses in the transfer cycle of the request with their tag. No
  // access with that tag is outstanding at the start of the cycle, so each
  // one is dropped with one tag error, and the request's own response is
  // used when it comes.
  task automatic test_same_cycle_response();
    longint errors_before;
    errors_before = tag_errors_seen;
    injected_total = 0;
    injected_writes = 0;
    injected_with_others = 0;
    real_taken = 0;
    injected_tags = '0;

    // Hold the read responses, so that reads pile up to eight while every
    // request meets a response of its own tag
    inject_with_request = 1'b1;
    inject_need_others = 1'b1;
    inject_percent = 100;
    test_eight_reads_held();
    inject_with_request = 1'b0;
    hold_reads = 1'b0;
    wait_idle();
    $display("[%0d] same cycle, reads held: %0d responses, %0d with others outstanding, %0d writes",
             cycle, injected_total, injected_with_others, injected_writes);

    // Random traffic at random latency with backpressure and write-backs
    min_latency = 1;
    max_latency = 30;
    ready_percent = 80;
    inject_percent = 30;
    inject_with_request = 1'b1;
    drive_random_demands(8000);
    inject_with_request = 1'b0;
    wait_idle();
    $display("[%0d] same cycle, random traffic: %0d responses with their request, %0d writes",
             cycle, injected_total, injected_writes);

    // Walk chains exactly as the model does while every request meets a
    // response of its tag, whose random data must never reach the cache
    do_reset();
    repeat (80) @(negedge clk_i);
    min_latency = 1;
    max_latency = 20;
    ready_percent = 100;
    inject_need_others = 1'b0;
    inject_percent = 100;
    inject_with_request = 1'b1;
    test_chain(40, 2, 4, 64'h7b00_0140);
    inject_with_request = 1'b0;
    wait_idle();

    $display("[%0d] same cycle: %0d responses (tags %b), %0d with others outstanding, %0d writes",
             cycle, injected_total, injected_tags, injected_with_others, injected_writes);
    $display("[%0d] same cycle: %0d tag errors, %0d own responses used later", cycle,
             tag_errors_seen - errors_before, real_taken);
    if (tag_errors_seen - errors_before != injected_total) begin
      error($sformatf("same cycle: %0d tag errors for %0d responses with their request",
                      tag_errors_seen - errors_before, injected_total));
    end
    if (real_taken != injected_total) begin
      error($sformatf("same cycle: %0d of %0d requests had their own response used",
                      real_taken, injected_total));
    end
    if ($countones(injected_tags) < 4) begin
      error($sformatf("same cycle: only %0d tags met a response with their request",
                      $countones(injected_tags)));
    end
    if (injected_with_others < 8) begin
      error($sformatf("same cycle: only %0d responses met other accesses outstanding",
                      injected_with_others));
    end
    if (injected_writes == 0 || injected_writes == injected_total) begin
      error($sformatf("same cycle: %0d of %0d requests were writes, both kinds needed",
                      injected_writes, injected_total));
    end
  endtask

  // Random traffic with back-to-back demands, flushes and a mid-traffic reset
  task automatic test_random(int cycles_total);
    yd_line_t pool[$];
    yd_pc_t pcs[8];
    int cursor[8];
    for (int i = 0; i < 200; i++) begin
      pool.push_back({$urandom(), $urandom()} & {YD_LINE_W{1'b1}});
    end
    foreach (pcs[i]) begin
      pcs[i] = yd_pc_t'({$urandom(), $urandom()});
      cursor[i] = $urandom_range(199);
    end
    for (int n = 0; n < cycles_total; n++) begin
      int r;
      r = $urandom_range(99);
      if (n == cycles_total / 2) begin
        $display("[%0d] reset in mid-traffic with %0d accesses outstanding", cycle,
                 outstanding.size());
        do_reset();
      end else if (r < 2 && n % 500 == 7) begin
        flush_active_i <= 1'b1;
        @(negedge clk_i);
        wait_idle();
        flush_i <= 1'b1;
        @(negedge clk_i);
        flush_i <= 1'b0;
        flush_active_i <= 1'b0;
        @(negedge clk_i);
      end else if (r < 60) begin
        int p;
        p = $urandom_range(7);
        cursor[p] = (cursor[p] + (($urandom_range(9) == 0) ? $urandom_range(5) : 1)) % 200;
        drive(pcs[p], pool[cursor[p]], $urandom_range(9, 1), $urandom_range(9) == 0, $urandom_range(
              3) == 0, $urandom_range(9) != 0, $urandom_range(5));
      end else begin
        @(negedge clk_i);
      end
    end
    wait_idle();
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    errors = 0;
    cands_total = 0;
    drops_total = 0;
    takes_total = 0;
    tag_errors_seen = 0;
    requests_total = 0;
    writes_total = 0;
    cut_walks = 0;
    hold_valid = 1'b0;
    capture_index = -1;
    captures = 0;
    inject_bad_tag = 1'b0;
    bad_tag_sent = 1'b0;
    inject_with_request = 1'b0;
    inject_need_others = 1'b1;
    inject_percent = 0;
    injected_tags = '0;
    hold_reads = 1'b0;
    forced_tag = -1;
    watch_forward = 1'b0;
    watch_probe = 1'b0;
    clock_force = 1'b0;
    gated_cycles = 0;
    clocked_cycles = 0;
    routed_i = '0;
    par_inject_i = '0;
    parity_window = 1'b0;
    arm_read_index = -1;
    watch_read_index = -1;
    watch_reads = 0;
    par_taken_count = '{default: 0};
    md_rsp_valid_i = 1'b0;
    md_rsp_i = '0;
    md_req_ready_i = 1'b1;
    rst_ni = 1'b0;
    flush_active_i = 1'b0;
    flush_i = 1'b0;

    // Fill the reserved ways with random data, as the L2 leaves them
    for (int i = 0; i < Indexes; i++) begin
      for (int w = 0; w < 16; w++) begin
        l2_data[i][w*32+:32] = $urandom();
      end
    end
    @(negedge clk_i);
    do_reset();

    $display("[%0d] chain tests at fixed latency without backpressure", cycle);
    min_latency   = 12;
    max_latency   = 12;
    ready_percent = 100;
    test_chain(40, 3, 4, 64'h4000_1000);
    test_chain(30, 3, 9, 64'h4000_2044);
    test_first_candidate();
    if (errors == 0) $display("PASS temporal_chain_exact");

    $display("[%0d] walk cut in the cycle of its first read", cycle);
    test_cut_at_first_read();
    if (errors == 0) $display("PASS temporal_cut_at_first_read");

    $display("[%0d] record meeting a line in its write-back read phase", cycle);
    test_record_waits_write_back();
    if (errors == 0) $display("PASS temporal_record_waits_write_back");

    $display("[%0d] chain tests at random latency with backpressure", cycle);
    min_latency   = 1;
    max_latency   = 40;
    ready_percent = 60;
    test_chain(50, 3, 6, 64'h4000_3088);
    $display("[%0d] %0d walks cut by a record allocation of a later lookup's line", cycle, cut_walks);
    if (errors == 0) $display("PASS temporal_chain_random_latency");

    $display("[%0d] eight reads outstanding", cycle);
    test_eight_reads();
    if (errors == 0) $display("PASS temporal_eight_reads");

    $display("[%0d] a response in every cycle with eight outstanding", cycle);
    min_latency   = 4;
    max_latency   = 4;
    ready_percent = 100;
    test_responses_every_cycle();
    if (errors == 0) $display("PASS temporal_responses_every_cycle");

    $display("[%0d] reset with reads outstanding and a response right after it", cycle);
    test_reset_then_response();
    if (errors == 0) $display("PASS temporal_reset_then_response");

    $display("[%0d] unexpected response tags", cycle);
    begin
      longint errors_before;
      errors_before  = tag_errors_seen;
      inject_bad_tag = 1'b1;
      bad_tag_sent   = 1'b0;
      drive(64'h5000_0000, 50'h3_0303_0303_0303, 4);
      repeat (20) @(negedge clk_i);
      inject_bad_tag = 1'b0;
      wait_idle();
      if (tag_errors_seen != errors_before + 1) begin
        error($sformatf(
              "%0d tag errors for one unexpected response", tag_errors_seen - errors_before));
      end
    end
    if (errors == 0) $display("PASS temporal_tag_error");

    $display("[%0d] responses in the transfer cycle of the request with their tag", cycle);
    test_same_cycle_response();
    if (errors == 0) $display("PASS temporal_rsp_same_cycle");

    $display("[%0d] back-to-back triggers of one training entry", cycle);
    test_prev_forward();
    if (errors == 0) $display("PASS temporal_prev_forward");

    $display("[%0d] walk probe in the cycle of a record allocation of its line", cycle);
    test_probe_meets_allocation();
    if (errors == 0) $display("PASS temporal_probe_meets_allocation");

    $display("[%0d] record into the trigger's own slot", cycle);
    min_latency   = 12;
    max_latency   = 12;
    ready_percent = 100;
    test_own_slot_record();
    if (errors == 0) $display("PASS temporal_own_slot_record");

    $display("[%0d] flush starting in a walk read", cycle);
    test_flush_in_walk_read();
    if (errors == 0) $display("PASS temporal_flush_in_walk_read");

    $display("[%0d] flush and reset while the record stage maps a line", cycle);
    test_record_map_flush_reset();
    if (errors == 0) $display("PASS temporal_record_map_flush_reset");

    $display("[%0d] flush and reset at every delay after a recorded trigger", cycle);
    min_latency   = 1;
    max_latency   = 30;
    ready_percent = 80;
    test_flush_reset_sweep();
    if (errors == 0) $display("PASS temporal_flush_reset_sweep");

    $display("[%0d] parity of the line states and the map after the sweep", cycle);
    min_latency   = 12;
    max_latency   = 12;
    ready_percent = 100;
    test_parity_sweep_words();
    if (errors == 0) $display("PASS temporal_parity_sweep_words");

    $display("[%0d] parity of the training words", cycle);
    test_parity_training();
    if (errors == 0) $display("PASS temporal_parity_training");

    $display("[%0d] parity of a pair read by a walk", cycle);
    test_parity_pair_read();
    if (errors == 0) $display("PASS temporal_parity_pair_read");

    $display("[%0d] parity of a victim's pairs in its write-back", cycle);
    test_parity_write_back();
    if (errors == 0) $display("PASS temporal_parity_write_back");

    $display("[%0d] a pair drop before the write-back of a line filled empty", cycle);
    test_parity_pair_drop_unwritten();
    end_parity_test();
    if (errors == 0) $display("PASS temporal_parity_pair_drop_unwritten");

    $display("[%0d] a line-state drop before the write-back of a line filled empty", cycle);
    test_parity_line_drop_unwritten();
    end_parity_test();
    if (errors == 0) $display("PASS temporal_parity_line_drop_unwritten");

    $display("[%0d] a pending line rewritten with its rebuilt state", cycle);
    test_parity_pending_rewrite();
    end_parity_test();
    if (errors == 0) $display("PASS temporal_parity_pending_rewrite");

    $display("[%0d] sustained training rate with dirty victims", cycle);
    foreach (RateLatencies[i]) begin
      test_rate_dirty(RateLatencies[i]);
    end
    if (errors == 0) $display("PASS temporal_rate_dirty");
    do_reset();
    repeat (80) @(negedge clk_i);

    $display("[%0d] random traffic, half of it with the clock forced on", cycle);
    min_latency   = 4;
    max_latency   = 4;
    ready_percent = 100;
    test_random(30000);
    clock_force = 1'b1;
    test_random(30000);
    clock_force = 1'b0;
    $display("[%0d] %0d takes, %0d drops, %0d candidates, %0d requests, %0d writes", cycle,
             takes_total, drops_total, cands_total, requests_total, writes_total);
    if (drops_total == 0) error("random traffic made no training drop");
    if (writes_total == 0) error("random traffic made no write-back");
    if (errors == 0) $display("PASS temporal_random");
    $display("[%0d] engine clock enabled in %0d cycles and gated in %0d", cycle, clocked_cycles,
             gated_cycles);
    if (gated_cycles == 0) error("the engine clock enable never went low");

    if (errors == 0) begin
      $display("PASS temporal_engine");
    end else begin
      $display("FAIL temporal_engine: %0d errors", errors);
      $fatal(1, "temporal_engine failed");
    end
    $finish;
  end

endmodule
