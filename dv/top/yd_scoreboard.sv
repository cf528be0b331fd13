// Yardarm-PF top-level scoreboard

// Interface for the tests, reached as tb_top.u_scoreboard:
//   enable(on)               0 stops tracking and checking until the next reset, 1 resumes
//                            from the next reset (enabled at time 0)
//   set_no_backpressure(on)  1 promises pf_ready_i high whenever pf_valid_o is high, which
//                            is then checked; the issue stream is checked in both modes
//   reset_model()            clears the model; every reset does this as well
//   set_cfg(cfg)             replaces the mirrored configuration from the next cycle
//                            (optional, APB writes on the top's ports are mirrored)
//   inject(kind)             self-test: corrupts the next expectation of one check kind
//   report()                 prints checks and errors per kind, and the events seen
//   finish()                 ends the run: counts candidates still expected, evaluations
//                            without a result and an uncaught self-test, then prints report()
//   error_count()            calls finish() and returns the errors
//   check_engine(engine, on) switches the candidate, training drop and activity checks of
//                            one engine (on for stream, stride and spatial at time 0);
//                            temporal candidates are checked by the temporal checker, and
//                            the pushes of every engine feed the merge model in both modes
//   engine_checked(engine)   whether the checks of an engine are on
//   errors, checks           totals
//   met_lines                lines whose candidate met the queue drop of the same line
// Plusargs: +SB_INJECT=<kind> calls inject(kind) at time 0, +SB_VERBOSE prints every check,
// +SB_TRACE=<hash> prints the model's events of one PC hash

module yd_scoreboard
  import yd_pkg::*;
  import yd_model_pkg::*;
  import yd_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam longint EvalDeadline = 6;
  localparam int unsigned PrintLimit = 20;

  // Interface state takes its defaults at declaration, because a test can
  // call the interface from its own initial block before this one runs.
  /* verilator lint_off PROCASSINIT */

  // Check totals per kind
  int errors = 0;
  int checks = 0;
  int checks_by_kind[string];
  int errors_by_kind[string];
  int skipped_by_kind[string];
  string kinds[$] = '{
      "DEMAND",
      "ROUTE",
      "ALLOC",
      "DEAD",
      "EPOCH",
      "SNAP",
      "SNAP_COUNTS",
      "SNAP_READY",
      "CAND",
      "TRAIN_DROP",
      "STREAM_CAND",
      "STREAM_DROP",
      "SPATIAL_CAND",
      "SPATIAL_DROP",
      "SPATIAL_UPD_DROP",
      "ACTIVITY",
      "CAP",
      "CAND_PAGE",
      "PAGE_CUT",
      "MERGE_DROP",
      "PICK",
      "ISSUE",
      "FILL",
      "DUP",
      "MODE"
  };

  // Self-test injection
  string inject_kind = "";
  bit inject_armed = 1'b0;
  bit inject_used = 1'b0;
  bit inject_caught = 1'b0;
  bit verbose;
  bit trace_on;
  yd_pc_hash_t trace_hash;
  bit finished = 1'b0;

  // Modes
  bit enabled = 1'b1;
  bit resume_at_reset = 1'b0;
  bit no_backpressure = 1'b0;
  bit engine_on[NumEng] = '{1'b1, 1'b1, 1'b1, 1'b0};

  /* verilator lint_on PROCASSINIT */

  // Model
  yd_pf_model model;

  // Snapshot in the evaluator
  typedef struct {
    longint cycle;
    yd_epoch_snap_t snap;
    yd_cfg_t cfg;
    bit killed;
  } eval_t;

  longint cycle;
  int unsigned release_edges;
  bit active;

  // Feedback registered on entry, so an event taken in cycle t counts in t+1
  yd_feedback_t fb_unused_q;
  yd_feedback_t fb_late_q;
  bit counts_exact;
  bit snap_sync;

  eval_t evals[$];
  int unsigned events[string];
  longint unsigned activity_seen[NumEng];
  longint unsigned activity_expected[NumEng];
  longint unsigned drops_seen[NumEng];
  longint last_pop_cycle;
  int unsigned last_pop_entry;
  bit issued_alive[bit [39:0]];
  yd_line_t met_lines[$];

  initial begin
    string plusarg_kind;
    verbose = 1'b0;
    trace_on = 1'b0;
    trace_hash = '0;
    cycle = 0;
    release_edges = 0;
    active = 1'b0;
    counts_exact = 1'b1;
    snap_sync = 1'b1;
    reset_model();
    if ($value$plusargs("SB_INJECT=%s", plusarg_kind)) inject(plusarg_kind);
    verbose  = $test$plusargs("SB_VERBOSE");
    trace_on = $value$plusargs("SB_TRACE=%h", trace_hash);
  end

  // ---------------------------------------------------------------------
  // Interface
  // ---------------------------------------------------------------------

  function automatic void enable(bit on);
    if (!on) begin
      enabled = 1'b0;
      resume_at_reset = 1'b0;
    end else if (!enabled) begin
      resume_at_reset = 1'b1;
    end
  endfunction

  function automatic void set_no_backpressure(bit on);
    no_backpressure = on;
  endfunction

  function automatic void check_engine(yd_engine_e engine, bit on);
    if (engine == YD_ENG_TEMPORAL && on) begin
      $display("scoreboard: temporal candidates are checked by the temporal checker");
      return;
    end
    engine_on[engine] = on;
    $display("scoreboard: %s checks %s", engine.name(), on ? "on" : "off");
  endfunction

  function automatic bit engine_checked(yd_engine_e engine);
    return engine_on[engine];
  endfunction

  function automatic void set_cfg(yd_cfg_t value);
    model.cfg = value;
  endfunction

  function automatic void inject(string kind);
    inject_kind   = kind;
    inject_armed  = 1'b1;
    inject_used   = 1'b0;
    inject_caught = 1'b0;
    $display("scoreboard: self-test armed for %s", kind);
  endfunction

  // End of run: leftovers, the self-test outcome and the report, once
  function automatic void finish();
    if (finished) return;
    finished = 1'b1;
    final_checks();
    report();
  endfunction

  function automatic int error_count();
    finish();
    return errors;
  endfunction

  function automatic void reset_model();
    if (model == null) model = new();
    model.reset();
    evals.delete();
    last_pop_cycle = -100;
    last_pop_entry = 0;
    issued_alive.delete();
    counts_exact = 1'b1;
    snap_sync = 1'b1;
    for (int e = 0; e < NumEng; e++) begin
      activity_seen[e] = 0;
      activity_expected[e] = 0;
      drops_seen[e] = 0;
    end
  endfunction

  function automatic int kind_count(int counts[string], string kind);
    return counts.exists(kind) ? counts[kind] : 0;
  endfunction

  function automatic void report();
    $display("scoreboard report: %0d checks, %0d errors", checks, errors);
    foreach (kinds[i]) begin
      $display("  %-12s checks %8d  errors %4d  not predicted %6d", kinds[i], kind_count(
               checks_by_kind, kinds[i]), kind_count(errors_by_kind, kinds[i]), kind_count(
               skipped_by_kind, kinds[i]));
    end
    foreach (events[name]) $display("  events: %-34s %8d", name, events[name]);
    if (model.stride.outstanding() != 0) begin
      $display("  %0d expected stride candidates never seen", model.stride.outstanding());
    end
    for (int e = 0; e < NumEng; e++) begin
      $display("  engine %-18s checks %-3s training drops %0d, table activity %0d (model %0d)",
               engine_name(e), engine_on[e] ? "on" : "off", drops_seen[e], activity_seen[e],
               activity_expected[e]);
    end
    if (inject_kind != "") begin
      if (inject_caught) $display("  self-test %s: injected fault caught", inject_kind);
      else $display("  self-test %s: injected fault NOT caught", inject_kind);
    end
  endfunction

  // Count leftovers and an uncaught injection as errors at the end of the run
  function automatic void final_checks();
    if (active && enabled && engine_on[YD_ENG_STRIDE] && model.stride.outstanding() != 0) begin
      error("CAND", $sformatf(
            "%0d candidates outstanding at the end, next trigger %h offset %0d",
            model.stride.outstanding(),
            model.stride.out_valid ? model.stride.out_cand.trigger : model.stride.pending[0].trigger,
            model.stride.out_valid ? int'(model.stride.out_cand.offset) :
                int'(model.stride.pending[0].offset)
            ));
    end
    if (active && enabled && engine_on[YD_ENG_STREAM] && model.stream.outstanding() != 0) begin
      error("STREAM_CAND", $sformatf(
            "%0d stream candidates outstanding at the end", model.stream.outstanding()));
    end
    if (active && enabled && engine_on[YD_ENG_SPATIAL] && model.spatial.outstanding() != 0) begin
      error("SPATIAL_CAND", $sformatf(
            "%0d spatial candidates outstanding at the end", model.spatial.outstanding()));
    end
    for (int e = 0; e < NumEng; e++) begin
      if (!active || !enabled || !engine_on[e] || e == int'(YD_ENG_STRIDE)) continue;
      void'(check("ACTIVITY", activity_seen[e] == activity_expected[e], 1'b0, $sformatf(
                  "%s table activity %0d, model %0d",
                  engine_name(e),
                  activity_seen[e],
                  activity_expected[e])));
    end
    foreach (evals[i]) begin
      if (active && enabled && !evals[i].killed && cycle > evals[i].cycle + EvalDeadline &&
          model.alloc.holds(
              32'(evals[i].snap.entry), evals[i].snap.pc_hash
          )) begin
        error("EPOCH", $sformatf(
              "no result for the snapshot of entry %0d taken in cycle %0d",
              32'(evals[i].snap.entry),
              evals[i].cycle
              ));
      end
    end
    if (inject_kind != "" && !inject_caught) begin
      error(inject_kind,
            inject_used ? "self-test fault was not caught" : "self-test kind was never checked");
    end
  endfunction

  final finish();

  // ---------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------

  function automatic void error(string kind, string text);
    errors++;
    errors_by_kind[kind]++;
    if (errors_by_kind[kind] <= PrintLimit) $display("SB %s cycle %0d: %s", kind, cycle, text);
  endfunction

  // Returns 1 once when the self-test targets this kind
  function automatic bit take_injection(string kind);
    if (inject_armed && !inject_used && kind == inject_kind) begin
      inject_used = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit check(string kind, bit ok, bit injected, string text);
    checks++;
    checks_by_kind[kind]++;
    if (injected) begin
      if (!ok) begin
        inject_caught = 1'b1;
        $display("SB self-test %s cycle %0d caught: %s", kind, cycle, text);
      end
      return ok;
    end
    if (!ok) error(kind, text);
    else if (verbose) $display("SB ok %s cycle %0d", kind, cycle);
    return ok;
  endfunction

  function automatic void trace(yd_pc_hash_t pc_hash, string text);
    if (trace_on && pc_hash == trace_hash)
      $display("SB trace cycle %0d hash %h: %s", cycle, pc_hash, text);
  endfunction

  function automatic bit last_pop_killed();
    foreach (evals[i]) begin
      if (evals[i].cycle == last_pop_cycle) return evals[i].killed;
    end
    return 1'b0;
  endfunction

  function automatic void skip(string kind);
    skipped_by_kind[kind]++;
  endfunction

  // Skip the evaluation queue checks until the design's queue and the model's are both empty
  function automatic void lose_snap_sync();
    snap_sync = 1'b0;
    lose_count_sync();
  endfunction

  function automatic void lose_count_sync();
    if (counts_exact) $display("SB cycle %0d: counts no longer predicted until reset", cycle);
    counts_exact = 1'b0;
    model.sample.mark_all_inexact();
  endfunction

  // ---------------------------------------------------------------------
  // Text helpers
  // ---------------------------------------------------------------------

  // Messages print only some fields of the structs they are given
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic string route_text(yd_route_t routing);
    string text;
    text = "";
    for (int e = 0; e < NumEng; e++) begin
      text = {
        text,
        $sformatf("%0d/%0d/%0d", routing.eng[e].train, routing.eng[e].degree, routing.eng[e].level),
        e < NumEng - 1 ? " " : ""
      };
    end
    return text;
  endfunction

  function automatic string engine_name(int engine);
    yd_engine_e value;
    value = yd_engine_e'(engine);
    return value.name();
  endfunction

  function automatic string demand_text(yd_demand_t demand);
    return $sformatf("pc %h hash %h line %h", demand.pc, demand.pc_hash, demand.line);
  endfunction

  function automatic string cand_text(yd_cand_t cand);
    return $sformatf(
        "trigger %h offset %0d huge %0d hash %h level %0d",
        cand.trigger,
        int'(cand.offset),
        cand.huge,
        cand.pc_hash,
        cand.level
    );
  endfunction

  function automatic yd_states_t update_states(yd_state_e [NumEng-1:0] states);
    return unpack_states(states);
  endfunction

  function automatic string counts_text(int unsigned issued[NumEng],
                                        int unsigned confirmed[NumEng]);
    return $sformatf(
        "i %0d/%0d/%0d/%0d k %0d/%0d/%0d/%0d",
        issued[0],
        issued[1],
        issued[2],
        issued[3],
        confirmed[0],
        confirmed[1],
        confirmed[2],
        confirmed[3]
    );
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Per-cycle work, in the order the specification orders a cycle
  // ---------------------------------------------------------------------

  // Sandbox compares, queue and issue port of cycle t
  function automatic void sandbox_cycle(bit issue_valid, bit issue_ready, yd_pf_req_t request);
    bit accepted;
    bit injected;

    // Handshake, filter compare of the previous pick, then the confirmation
    model.sandbox_compare(issue_valid, issue_ready);
    if (model.now.filtered) begin
      trace(model.now.filter_req.pc_hash, $sformatf(
            "filter line %h -> %s loc %0d/%0d/%0d",
            model.now.filter_req.line,
            model.now.filter_kind.name(),
            model.now.loc.bank,
            model.now.loc.set,
            model.now.loc.way
            ));
    end
    if (model.now.evicted_valid) issued_alive.delete(model.now.evicted_key);
    if (model.now.filtered) events[{"filter ", model.now.filter_kind.name()}]++;
    if (model.now.met_drop) begin
      string name;
      name = {"filter meets the queue drop of its line, ", model.now.filter_kind.name()};
      events[name]++;
      met_lines.push_back(model.now.filter_req.line);
      if (events[name] == 1) $display("SB cycle %0d: first %s (line %h)", cycle, name,
                                       model.now.filter_req.line);
    end
    if (model.now.confirm_valid && model.now.confirm_kind != CONFIRM_MISS) begin
      events[{"confirmation ", model.now.confirm_kind.name()}]++;
      if (model.now.accepted && model.lookup_q.demand.line == model.now.issued.line) begin
        string name;
        name = {"confirmation in the handshake cycle of its line, ", model.now.confirm_kind.name()};
        events[name]++;
        if (events[name] == 1) $display("SB cycle %0d: first %s (line %h)", cycle, name,
                                         model.now.issued.line);
      end
    end
    if (model.now.confirm_valid && model.now.met_drop &&
        model.lookup_q.demand.line == model.now.filter_req.line) begin
      string name;
      name = {"confirmation in the cycle its line is inserted again, ",
              model.now.confirm_kind.name()};
      events[name]++;
      if (events[name] == 1) $display("SB cycle %0d: first %s (line %h)", cycle, name,
                                       model.now.filter_req.line);
    end
    if (model.now.confirm_valid) begin
      trace(model.lookup_q.demand.pc_hash, $sformatf(
            "confirm line %h -> %s", model.lookup_q.demand.line, model.now.confirm_kind.name()));
    end

    // Issue port against the output register
    if (no_backpressure && issue_valid) begin
      injected = take_injection("MODE");
      void'(check(
          "MODE",
          issue_ready ^ injected,
          injected,
          "pf_ready_i low under the no-backpressure promise"
      ));
    end
    if (check(
            "ISSUE",
            issue_valid == model.queue.out_valid,
            1'b0,
            $sformatf(
                "valid expected %0d seen %0d (expected line %h)",
                model.queue.out_valid,
                issue_valid,
                model.queue.out_entry.line)
        ) && issue_valid) begin
      yd_line_t expected_line;
      yd_fill_e expected_fill;
      injected = take_injection("ISSUE");
      expected_line = model.queue.out_entry.line ^ 50'(injected);
      if (!check(
              "ISSUE",
              request.line == expected_line && request.engine == model.queue.out_entry.engine,
              injected,
              $sformatf(
                  "expected line %h engine %0d, seen line %h engine %0d",
                  expected_line,
                  model.queue.out_entry.engine,
                  request.line,
                  request.engine)
          ) && !injected) begin
        lose_count_sync();
      end
      injected = take_injection("FILL");
      expected_fill = yd_fill_e'(model.queue.out_fill ^ injected);
      void'(check(
          "FILL",
          request.fill == expected_fill,
          injected,
          $sformatf(
              "line %h expected fill %0d seen %0d", request.line, expected_fill, request.fill)
      ));
    end else if (issue_valid != model.queue.out_valid) begin
      lose_count_sync();
    end

    // Accepted prefetch: a line is never issued twice while its sandbox entry lives
    accepted = issue_valid && issue_ready;
    if (accepted) begin
      bit [39:0] key;
      key = sandbox_key(request.line);
      injected = take_injection("DUP");
      void'(check(
          "DUP",
          !issued_alive.exists(
              key
          ) ^ injected,
          injected,
          $sformatf(
              "line %h issued again while its sandbox entry lives", request.line)
      ));
      issued_alive[key] = 1'b1;
    end

    // The queue's load, write and drop
    model.issue();
    if (model.now.accepted) begin
      trace(model.now.issued.pc_hash, $sformatf(
            "issue line %h loc %0d/%0d/%0d",
            model.now.issued.line,
            model.now.issued.loc.bank,
            model.now.issued.loc.set,
            model.now.issued.loc.way
            ));
    end
    if (model.now.dropped_valid) begin
      trace(model.now.dropped.pc_hash, $sformatf(
            "queue drop line %h engine %0d level %0d",
            model.now.dropped.line,
            model.now.dropped.engine,
            model.now.dropped.level
            ));
      issued_alive.delete(sandbox_key(model.now.dropped.line));
      events["queue drop"]++;
    end
    if (model.now.par_dropped_valid) begin
      trace(model.now.par_dropped.pc_hash, $sformatf(
            "queue parity drop line %h", model.now.par_dropped.line));
      events["queue drop for a failing payload"]++;
    end
    if (model.now.accepted) events["prefetch issued"]++;
  endfunction

  // Sample table of cycle t; runs after the sandbox and before the cycle's allocation
  function automatic yd_sample_out_t sample_cycle(bit snap_valid, bit snap_ready,
                                                  yd_epoch_snap_t snap);
    yd_sample_out_t out;
    bit expected_ready;
    bit pop;
    bit injected;

    // A failing queued row leaves the head before the offer
    model.sample_head();

    // Evaluator handshake pattern
    injected = take_injection("SNAP_READY");
    expected_ready = model.snap_ready() ^ injected;
    void'(check(
        "SNAP_READY",
        snap_ready == expected_ready,
        injected,
        $sformatf(
            "expected ready %0d seen %0d, last snapshot taken in cycle %0d (entry %0d%s)",
            expected_ready,
            snap_ready,
            last_pop_cycle,
            last_pop_entry,
            last_pop_killed() ? ", killed" : "")
    ));
    if (!snap_sync && !snap_valid && model.sample.queue.size() == 0) snap_sync = 1'b1;
    if (snap_sync) begin
      injected = take_injection("SNAP");
      if (!check(
              "SNAP",
              snap_valid == ((model.sample.queue.size() != 0) ^ injected),
              injected,
              $sformatf(
                  "expected snapshot valid %0d seen %0d",
                  (model.sample.queue.size() != 0) ^ injected,
                  snap_valid)
          ) && !injected) begin
        lose_snap_sync();
      end
    end else begin
      skip("SNAP");
    end
    pop = snap_valid && snap_ready && model.sample.queue.size() != 0;

    out = model.sample_step(pop);
    if (model.lookup_q.valid) begin
      trace(model.lookup_q.demand.pc_hash, $sformatf(
            "demand entry %0d has_ia %0d alloc %0d -> count %0d dead %0d%s%s%s",
            model.lookup_q.entry,
            model.lookup_q.has_ia,
            model.lookup_q.allocated,
            model.sample.demand_count[model.lookup_q.entry],
            model.sample.dead_count[model.lookup_q.entry],
            out.closed ? " close" : "",
            out.postponed ? " postponed" : "",
            out.dead ? " DEAD" : ""
            ));
    end

    // Snapshot handed to the evaluator
    if (snap_valid && snap_ready) begin
      eval_t eval;
      last_pop_cycle = cycle;
      last_pop_entry = 32'(snap.entry);
      model.eval_take(32'(snap.entry));
      if (out.popped && snap_sync) begin
        injected = take_injection("SNAP");
        if (!check(
                "SNAP",
                32'(snap.entry) == (out.snap.entry ^ 32'(injected)) &&
                    snap.pc_hash == out.snap.pc_hash,
                injected,
                $sformatf(
                    "expected entry %0d hash %h, seen entry %0d hash %h",
                    out.snap.entry,
                    out.snap.pc_hash,
                    32'(snap.entry),
                    snap.pc_hash)
            ) && !injected) begin
          lose_snap_sync();
        end
        if (out.snap.exact && counts_exact && snap_sync) begin
          bit same;
          injected = take_injection("SNAP_COUNTS");
          same = 1'b1;
          for (int e = 0; e < NumEng; e++) begin
            same &= snap.issued[e] == 8'(out.snap.issued[e] + ((e == 1 && injected) ? 1 : 0)) &&
                snap.confirmed[e] == 8'(out.snap.confirmed[e]);
          end
          if (!check(
                  "SNAP_COUNTS",
                  same,
                  injected,
                  $sformatf(
                      "entry %0d hash %h expected %s seen i %0d/%0d/%0d/%0d k %0d/%0d/%0d/%0d",
                      32'(snap.entry),
                      snap.pc_hash,
                      counts_text(
                          out.snap.issued, out.snap.confirmed
                      ),
                      snap.issued[0],
                      snap.issued[1],
                      snap.issued[2],
                      snap.issued[3],
                      snap.confirmed[0],
                      snap.confirmed[1],
                      snap.confirmed[2],
                      snap.confirmed[3])
              ) && !injected) begin
            lose_count_sync();
          end
        end else begin
          skip("SNAP_COUNTS");
        end
      end
      eval.cycle = cycle;
      eval.snap = snap;
      eval.cfg = model.cfg;
      eval.killed = 1'b0;
      evals.push_back(eval);
    end

    return out;
  endfunction

  // State updates of cycle t
  function automatic void update_cycle(yd_lookup_t lookup, yd_sample_out_t sample_out,
                                       yd_state_update_t updates[3]);
    bit injected;
    yd_states_t expected;
    int dead_entry;

    // Allocation of this cycle's lookup
    if (check(
            "ALLOC",
            updates[0].valid == (lookup.valid && lookup.allocated),
            1'b0,
            $sformatf(
                "%s: allocation expected %0d seen %0d",
                demand_text(
                    lookup.demand
                ),
                lookup.valid && lookup.allocated,
                updates[0].valid)
        ) && updates[0].valid) begin
      injected = take_injection("ALLOC");
      expected = lookup.victim_states;
      if (injected) expected[0] = YD_ST_IA5;
      if (!check(
              "ALLOC",
              updates[0].cause == YD_UPD_ALLOC && 32'(updates[0].entry) == lookup.entry &&
                 updates[0].pc_hash == lookup.demand.pc_hash &&
                 same_states(
                  update_states(updates[0].old_state), expected
              ) && updates[0].new_state == '0,
              injected,
              $sformatf(
                  "%s: expected entry %0d old %s, seen cause %0d entry %0d hash %h old %s new %s",
                  demand_text(
                      lookup.demand
                  ),
                  lookup.entry,
                  states_text(
                      expected
                  ),
                  updates[0].cause,
                  32'(updates[0].entry),
                  updates[0].pc_hash,
                  states_text(
                      update_states(updates[0].old_state)
                  ),
                  states_text(
                      update_states(updates[0].new_state)
                  ))
          ) && !injected) begin
        lose_count_sync();
      end
    end else if (updates[0].valid != (lookup.valid && lookup.allocated)) begin
      lose_count_sync();
    end

    // Dead reset of the demand counted this cycle, unless its entry was just allocated
    dead_entry = -1;
    if (model.dead_applies(sample_out, lookup)) dead_entry = model.lookup_q.entry;
    count_sample_events(lookup, sample_out, dead_entry);
    if (check(
            "DEAD",
            updates[2].valid == (dead_entry >= 0),
            1'b0,
            $sformatf(
                "dead reset expected %0d seen %0d (last demand %s entry %0d)",
                dead_entry >= 0,
                updates[2].valid,
                demand_text(
                    model.lookup_q.demand
                ),
                model.lookup_q.entry)
        )) begin
      if (updates[2].valid) begin
        injected = take_injection("DEAD");
        expected = model.alloc.states(dead_entry);
        if (injected) expected[1] = YD_ST_IB8;
        void'(check(
            "DEAD",
            updates[2].cause == YD_UPD_DEAD && 32'(updates[2].entry) == dead_entry &&
                    updates[2].pc_hash == model.lookup_q.demand.pc_hash &&
                    same_states(
                update_states(updates[2].old_state), expected
            ) && updates[2].new_state == '0,
            injected,
            $sformatf(
                "expected entry %0d hash %h old %s, seen entry %0d hash %h old %s new %s",
                dead_entry,
                model.lookup_q.demand.pc_hash,
                states_text(
                    expected
                ),
                32'(updates[2].entry),
                updates[2].pc_hash,
                states_text(
                    update_states(updates[2].old_state)
                ),
                states_text(
                    update_states(updates[2].new_state)
                ))
        ));
      end
    end else begin
      // Follow the design's dead reset so one divergence gives one error
      lose_count_sync();
      if (updates[2].valid) begin
        model.sample.clear_entry(32'(updates[2].entry));
        model.sample.drop_queued(32'(updates[2].entry));
      end else begin
        model.sample.undo_dead();
      end
    end

    // A dead reset drops the evaluations of its entry index, also when an
    // allocation of that entry hides it from the state monitor
    if (updates[2].valid) kill_evals(32'(updates[2].entry));
    else if (sample_out.dead && dead_entry < 0) kill_evals(model.lookup_q.entry);

    // Epoch result, matched to the evaluations in order
    epoch_check(lookup, dead_entry, updates[1]);

    // Apply the design's dead reset and epoch result after the lookup
    if (updates[2].valid && model.alloc.holds(32'(updates[2].entry), updates[2].pc_hash)) begin
      model.alloc.write_states(32'(updates[2].entry), all_ui());
    end
    if (updates[1].valid && model.alloc.holds(32'(updates[1].entry), updates[1].pc_hash)) begin
      model.alloc.write_states(32'(updates[1].entry), update_states(updates[1].new_state));
    end
  endfunction

  // Sample table events as the event counters count them
  function automatic void count_sample_events(yd_lookup_t lookup, yd_sample_out_t sample_out,
                                              int dead_entry);
    if (dead_entry >= 0) events["dead reset applied"]++;
    else if (sample_out.dead) events["dead reset lost to an allocation"]++;
    if (dead_entry >= 0 && lookup.valid && lookup.allocated &&
        lookup.entry / YD_ALLOC_WAYS == model.lookup_q.entry / YD_ALLOC_WAYS) begin
      events["dead reset beside an allocation in its set"]++;
    end
    if (sample_out.closed) events["epoch close"]++;
    if (sample_out.postponed) events["epoch postponed"]++;
  endfunction

  function automatic void kill_evals(int unsigned entry);
    if (model.eval_kill(entry)) events["evaluator freed by a dead reset"]++;
    foreach (evals[i]) begin
      if (32'(evals[i].snap.entry) == entry) evals[i].killed = 1'b1;
    end
  endfunction

  function automatic void epoch_check(yd_lookup_t lookup, int dead_entry, yd_state_update_t update);
    bit matched;
    bit injected;
    bit allowed;
    yd_states_t old_states;
    yd_states_t expected;
    yd_model_snap_t snap;

    // Drop evaluations past their deadline
    while (evals.size() != 0 && cycle > evals[0].cycle + EvalDeadline) begin
      void'(check(
          "EPOCH",
          evals[0].killed || !model.alloc.holds(
              32'(evals[0].snap.entry), evals[0].snap.pc_hash
          ),
          1'b0,
          $sformatf(
              "no result for the snapshot of entry %0d hash %h taken in cycle %0d",
              32'(evals[0].snap.entry),
              evals[0].snap.pc_hash,
              evals[0].cycle)
      ));
      void'(evals.pop_front());
    end
    if (!update.valid) return;

    // Results come in snapshot order; skip those that were dropped
    matched = 1'b0;
    while (evals.size() != 0 && !matched) begin
      if (!evals[0].killed && 32'(evals[0].snap.entry) == 32'(update.entry) &&
          evals[0].snap.pc_hash == update.pc_hash) begin
        matched = 1'b1;
      end else begin
        void'(check(
            "EPOCH",
            evals[0].killed || !model.alloc.holds(
                32'(evals[0].snap.entry), evals[0].snap.pc_hash
            ),
            1'b0,
            $sformatf(
                "result for entry %0d skips the snapshot of entry %0d hash %h",
                32'(update.entry),
                32'(evals[0].snap.entry),
                evals[0].snap.pc_hash)
        ));
        void'(evals.pop_front());
      end
    end
    allowed = matched && model.alloc.holds(32'(update.entry), update.pc_hash) &&
        !(lookup.valid && lookup.allocated && lookup.entry == 32'(update.entry)) &&
        dead_entry != int'(32'(update.entry));
    if (!check(
            "EPOCH",
            allowed && update.cause == YD_UPD_EPOCH,
            1'b0,
            $sformatf(
                "unexpected result for entry %0d hash %h (snapshot found %0d)",
                32'(update.entry),
                update.pc_hash,
                matched)
        )) begin
      if (matched) void'(evals.pop_front());
      return;
    end

    // Transition from the counts the design evaluated, with PB and DB as THRESH
    // held them in the cycle of the handover
    snap.entry   = 32'(evals[0].snap.entry);
    snap.pc_hash = evals[0].snap.pc_hash;
    for (int e = 0; e < NumEng; e++) begin
      snap.issued[e] = 32'(evals[0].snap.issued[e]);
      snap.confirmed[e] = 32'(evals[0].snap.confirmed[e]);
    end
    old_states = model.alloc.states(32'(update.entry));
    expected = next_states(old_states, evaluate(snap, evals[0].cfg));
    injected = take_injection("EPOCH");
    if (injected) expected[2] = YD_ST_IB7;
    void'(check(
        "EPOCH",
        same_states(
            update_states(update.old_state), old_states
        ) && same_states(
            update_states(update.new_state), expected
        ),
        injected,
        $sformatf(
            "entry %0d hash %h %s PB %0d DB %0d: expected %s -> %s, seen %s -> %s",
            32'(update.entry),
            update.pc_hash,
            counts_text(
                snap.issued, snap.confirmed
            ),
            evals[0].cfg.pb,
            evals[0].cfg.db,
            states_text(
                old_states
            ),
            states_text(
                expected
            ),
            states_text(
                update_states(update.old_state)
            ),
            states_text(
                update_states(update.new_state)
            ))
    ));
    void'(evals.pop_front());
  endfunction

  // Routed demand of cycle t and the stride training it starts
  function automatic void routed_cycle(yd_routed_t routed, bit train_drop);
    bit injected;
    bit training;
    bit job_failing;
    yd_route_t expected;
    yd_cand_t cands[$];
    longint unsigned stride_writes;

    if (!check(
            "DEMAND",
            routed.demand.valid == model.lookup_q.valid,
            1'b0,
            $sformatf(
                "routed demand expected %0d seen %0d (%s)",
                model.lookup_q.valid,
                routed.demand.valid,
                model.lookup_q.valid ? demand_text(
                    model.lookup_q.demand
                ) : demand_text(
                    routed.demand
                ))
        )) begin
      lose_count_sync();
    end
    if (routed.demand.valid && model.lookup_q.valid) begin
      injected = take_injection("DEMAND");
      void'(check(
          "DEMAND",
          routed.demand == model.lookup_q.demand &&
              32'(routed.entry) == (model.lookup_q.entry ^ 32'(injected)),
          injected,
          $sformatf(
              "expected %s entry %0d, seen %s entry %0d",
              demand_text(
                  model.lookup_q.demand
              ),
              model.lookup_q.entry,
              demand_text(
                  routed.demand
              ),
              routed.entry)
      ));
      injected = take_injection("ROUTE");
      expected = model.lookup_q.route;
      if (injected) expected.eng[YD_ENG_STRIDE].degree ^= 4'd1;
      void'(check(
          "ROUTE",
          routed.route == expected,
          injected,
          $sformatf(
              "%s: expected %s seen %s",
              demand_text(
                  model.lookup_q.demand
              ),
              route_text(
                  expected
              ),
              route_text(
                  routed.route
              ))
      ));
    end

    // Training drop predicted from the generation buffer. A failing waiting
    // job that leaves the buffer in this cycle also pulses train_drop_o, and
    // no training is dropped with it.
    if (!engine_on[YD_ENG_STRIDE]) return;
    job_failing = model.stride.head_fails();
    if (job_failing) events["stride job dropped for its parity"]++;
    training = routed.demand.valid && routed.route.eng[YD_ENG_STRIDE].train;
    if (training) begin
      bit predicted;
      int unsigned pushes;
      pushes = model.stride.trial(
          routed.demand,
          32'(routed.route.eng[YD_ENG_STRIDE].degree),
          routed.route.eng[YD_ENG_STRIDE].level
      );
      predicted = model.stride.drop_rule(pushes);
      if (predicted) events["training drop predicted"]++;
      if (train_drop) events["training drop seen"]++;
      injected = take_injection("TRAIN_DROP");
      void'(check(
          "TRAIN_DROP",
          train_drop == ((predicted || job_failing) ^ injected),
          injected,
          $sformatf(
              {"%s: drop expected %0d seen %0d (%0d candidates, %0d jobs, %0d left in the first, ",
               "failing waiting job %0d)"},
              demand_text(
                  routed.demand
              ),
              (predicted || job_failing) ^ injected,
              train_drop,
              pushes,
              model.stride.jobs.size(),
              model.stride.jobs.size() != 0 ? model.stride.jobs[0] : 0,
              job_failing)
      ));
    end else if (train_drop || job_failing) begin
      void'(check("TRAIN_DROP", train_drop == job_failing, 1'b0, job_failing ?
                  $sformatf("train_drop_o low while the waiting job of slot %0d fails",
                            model.stride.job_slot[0]) :
                  "train_drop_o high without a routed training or a failing waiting job"));
    end

    // Train the model on what the engine was given
    stride_writes = model.stride.writes;
    model.stride_train(routed, train_drop && !job_failing, cands);
    if (model.stride.writes != stride_writes) events["stride table write"]++;
    foreach (cands[i]) trace(cands[i].pc_hash, {"expect candidate ", cand_text(cands[i])});
  endfunction

  // Training drop of one engine against its drop rule
  function automatic void drop_check(string kind, yd_engine_e engine, yd_routed_t routed,
                                     bit train_drop, bit predicted, int unsigned pushes);
    bit injected;
    if (!(routed.demand.valid && routed.route.eng[engine].train)) begin
      if (train_drop) begin
        void'(check(kind, 1'b0, 1'b0, "train_drop_o high without a routed training demand"));
      end
      return;
    end
    if (predicted) events[{engine.name(), " training drop predicted"}]++;
    injected = take_injection(kind);
    void'(check(kind, train_drop == (predicted ^ injected), injected, $sformatf(
                "%s: drop expected %0d seen %0d (%0d candidates)",
                demand_text(routed.demand),
                predicted ^ injected,
                train_drop,
                pushes)));
  endfunction

  // Stream and spatial trainings of the routed demand of cycle t, and the
  // spatial pattern history of the cycle
  function automatic void engines_routed(yd_routed_t routed, bit stream_drop, bit spatial_drop,
                                         bit spatial_update_drop, bit flush);
    yd_cand_t cands[$];
    yd_spatial_update_t update;
    bit evicted;
    bit training;
    int unsigned pushes;
    bit injected;

    // Stream
    if (engine_on[YD_ENG_STREAM]) begin
      training = routed.demand.valid && routed.route.eng[YD_ENG_STREAM].train;
      pushes = training ? model.stream.trial(
          routed.demand,
          32'(routed.route.eng[YD_ENG_STREAM].degree),
          routed.route.eng[YD_ENG_STREAM].level
      ) : 0;
      drop_check("STREAM_DROP", YD_ENG_STREAM, routed, stream_drop,
                 training && model.stream.drop_rule(pushes), pushes);
      model.stream.last_kind = STREAM_NONE;
      model.stream_train(routed, stream_drop, cands);
      foreach (cands[i]) trace(cands[i].pc_hash, {"expect stream candidate ", cand_text(cands[i])});
      if (model.lookup_d.valid && model.lookup_d.route.eng[YD_ENG_STREAM].train) begin
        activity_expected[YD_ENG_STREAM]++;
      end
      if (model.stream.last_kind inside {STREAM_ALLOC, STREAM_MOVE}) begin
        activity_expected[YD_ENG_STREAM]++;
      end
      if (flush) model.stream.clear_trackers();
    end

    // Spatial
    if (engine_on[YD_ENG_SPATIAL]) begin
      training = routed.demand.valid && routed.route.eng[YD_ENG_SPATIAL].train;
      pushes = training ? model.spatial.trial(
          routed.demand,
          32'(routed.route.eng[YD_ENG_SPATIAL].degree),
          routed.route.eng[YD_ENG_SPATIAL].level
      ) : 0;
      drop_check("SPATIAL_DROP", YD_ENG_SPATIAL, routed, spatial_drop,
                 training && model.spatial.drop_rule(pushes), pushes);
      evicted = 1'b0;
      update.row = 0;
      update.footprint = '0;
      if (training && !spatial_drop) begin
        evicted = model.spatial.take(
            routed.demand,
            32'(routed.route.eng[YD_ENG_SPATIAL].degree),
            routed.route.eng[YD_ENG_SPATIAL].level,
            cands,
            update
        );
        foreach (cands[i]) begin
          trace(cands[i].pc_hash, {"expect spatial candidate ", cand_text(cands[i])});
        end
      end
      model.spatial.history_cycle(
          model.lookup_d.valid && model.lookup_d.route.eng[YD_ENG_SPATIAL].train,
          model.lookup_d.demand.line, model.lookup_d.demand.pc_hash, evicted, update, flush);
      activity_expected[YD_ENG_SPATIAL] += 64'(model.spatial.activity);
      if (model.spatial.update_drop || spatial_update_drop) begin
        injected = take_injection("SPATIAL_UPD_DROP");
        void'(check("SPATIAL_UPD_DROP", spatial_update_drop == (model.spatial.update_drop ^ injected),
                    injected, $sformatf(
                    "update drop expected %0d seen %0d (%0d updates buffered)",
                    model.spatial.update_drop ^ injected,
                    spatial_update_drop,
                    model.spatial.buffer.size())));
      end
      if (spatial_update_drop) events["spatial update drop seen"]++;
    end
  endfunction

  // One engine's push against its model
  function automatic void cand_check(string kind, bit cand_valid, yd_cand_t cand,
                                     bit expected_valid, yd_cand_t expected_cand);
    bit injected;
    yd_cand_t expected;
    if (!cand_valid && !expected_valid) return;
    if (check(kind, cand_valid == expected_valid, 1'b0,
              cand_valid ? $sformatf("unexpected candidate %s", cand_text(cand)) :
                  $sformatf("missing candidate %s", cand_text(expected_cand))) && cand_valid) begin
      injected = take_injection(kind);
      expected = expected_cand;
      if (injected) expected.offset += 10'sd1;
      void'(check(kind, cand == expected, injected, $sformatf(
                  "expected %s seen %s", cand_text(expected), cand_text(cand))));
    end
  endfunction

  // Pushes of cycle t into the merge, the merge's drops and its pick
  function automatic void cand_cycle(bit cand_valid[NumEng], yd_cand_t cand[NumEng],
                                     logic [NumEng-1:0] fifo_drop, yd_page_cut_t page_cut,
                                     bit filter_valid, yd_filter_req_t filter);
    yd_merge_kind_e kind[NumEng];
    bit injected;
    if (engine_on[YD_ENG_STREAM]) begin
      cand_check("STREAM_CAND", cand_valid[YD_ENG_STREAM], cand[YD_ENG_STREAM],
                 model.stream.out_valid, model.stream.out_cand);
    end
    if (engine_on[YD_ENG_STRIDE]) begin
      cand_check("CAND", cand_valid[YD_ENG_STRIDE], cand[YD_ENG_STRIDE], model.stride.out_valid,
                 model.stride.out_cand);
    end
    if (engine_on[YD_ENG_SPATIAL]) begin
      cand_check("SPATIAL_CAND", cand_valid[YD_ENG_SPATIAL], cand[YD_ENG_SPATIAL],
                 model.spatial.out_valid, model.spatial.out_cand);
    end

    // The merge has no page check, so every engine must keep its pushes in place
    for (int e = 0; e < NumEng; e++) begin
      if (!cand_valid[e]) continue;
      events[{engine_name(e), " candidate pushed"}]++;
      injected = take_injection("CAND_PAGE");
      void'(check("CAND_PAGE", cand_in_place(cand[e]) ^ injected, injected, $sformatf(
                  "%s candidate %s lies outside the trigger's page or region",
                  engine_name(e),
                  cand_text(cand[e]))));
    end

    // Page cuts of the trainings of the previous cycle
    page_cut_check(page_cut);

    // Every engine's push goes into the merge model, checked or not
    model.merge_step_all(cand_valid, cand, kind);
    for (int e = 0; e < NumEng; e++) begin
      if (kind[e] == MERGE_FIFO_DROP) events[{"merge ", kind[e].name(), " ", engine_name(e)}]++;
      void'(check("MERGE_DROP", fifo_drop[e] == (kind[e] == MERGE_FIFO_DROP), 1'b0, $sformatf(
                  "%s: FIFO drop %0d seen, model %s", engine_name(e), fifo_drop[e], kind[e].name())));
    end
    injected = take_injection("PICK");
    void'(check("PICK", filter_valid == model.pick_valid_q && (!filter_valid ||
                filter == (model.pick_q ^ yd_filter_req_t'(injected))), injected, $sformatf(
                "pick expected %0d line %h engine %0d level %0d, seen %0d line %h engine %0d level %0d",
                model.pick_valid_q,
                model.pick_q.line,
                model.pick_q.engine,
                model.pick_q.level,
                filter_valid,
                filter.line,
                filter.engine,
                filter.level)));
  endfunction

  // Sum of the stream and stride page cuts, one cycle after the trainings. The
  // stride part is known only while the stride checks are on, and the stream
  // part only while the stream checks are on.
  function automatic void page_cut_check(yd_page_cut_t page_cut);
    int unsigned expected;
    bit injected;
    if (!engine_on[YD_ENG_STREAM] || !engine_on[YD_ENG_STRIDE]) begin
      skip("PAGE_CUT");
      return;
    end
    expected = model.page_cut_expected();
    events["page cut lines"] += expected;
    events["page cut lines YD_ENG_STREAM"] += model.page_cut_q[YD_ENG_STREAM];
    events["page cut lines YD_ENG_STRIDE"] += model.page_cut_q[YD_ENG_STRIDE];
    if (expected == 0 && page_cut == '0) return;
    injected = take_injection("PAGE_CUT");
    if (injected) expected ^= 1;
    void'(check("PAGE_CUT", $isunknown(page_cut) == 1'b0 && 32'(page_cut) == expected, injected,
                $sformatf(
                "page cut expected %0d (stream %0d, stride %0d) seen %0d",
                expected,
                model.page_cut_q[YD_ENG_STREAM],
                model.page_cut_q[YD_ENG_STRIDE],
                page_cut)));
  endfunction

  // Degree caps of cycle t, used by the lookups of t. A disagreement turns the
  // model over to the design's caps for the rest of the run, so the routing
  // checks go on with the caps the design used.
  function automatic void caps_cycle(yd_degree_t [NumEng-1:0] caps);
    for (int e = 0; e < NumEng; e++) model.caps_in[e] = 32'(caps[e]);
    if (model.follow_caps) begin
      skip("CAP");
      return;
    end
    for (int e = 0; e < NumEng; e++) begin
      if (!check("CAP", 32'(caps[e]) == model.throttle.cap[e], 1'b0, $sformatf(
                 "%s degree cap expected %0d seen %0d (window %0d issued, %0d unused)",
                 engine_name(e),
                 model.throttle.cap[e],
                 caps[e],
                 model.throttle.issued[e],
                 model.throttle.unused[e]))) begin
        model.follow_caps = 1'b1;
        $display("SB cycle %0d: routing follows the design's degree caps from here", cycle);
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------

  // The model is stepped in program order inside this one process, so its
  // state is written with blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_edges = 0;
      active = 1'b0;
      fb_unused_q = '0;
      fb_late_q = '0;
      reset_model();
      if (resume_at_reset) begin
        enabled = 1'b1;
        resume_at_reset = 1'b0;
      end
    end else begin
      cycle++;
      if (release_edges < 2) begin
        // still in reset at the first two edges after release
        release_edges++;
        fb_unused_q = '0;
        fb_late_q = '0;
      end else if (enabled) begin
        yd_sample_out_t sample_out;
        yd_lookup_t lookup;
        yd_state_update_t updates[3];
        bit cand_valid[NumEng];
        yd_cand_t cand[NumEng];
        active = 1'b1;
        for (int x = 0; x < 3; x++) begin
          updates[x] = tb_top.u_dut.u_alloc_table.u_state_monitor.update_o[x];
        end

        // Sandbox and issue port first, because their reports reach the sample table
        // in the same cycle
        sandbox_cycle(tb_top.u_dut.pf_valid_o, tb_top.u_dut.pf_ready_i, tb_top.u_dut.pf_o);
        sample_out = sample_cycle(
          tb_top.u_dut.u_sample_table.snap_valid_o,
          tb_top.u_dut.u_sample_table.snap_ready_i,
          tb_top.u_dut.u_sample_table.snap_o
        );
        caps_cycle(tb_top.u_dut.u_alloc_table.degree_cap_i);
        model.flush_active = tb_top.u_dut.u_intake.flush_active_i === 1'b1;
        lookup = model.lookup();
        if (lookup.valid && model.alloc.par_miss) events["allocation entry failing its parity"]++;
        update_cycle(lookup, sample_out, updates);
        routed_cycle(tb_top.u_dut.u_alloc_table.routed_o,
                     tb_top.u_dut.u_stride_engine.train_drop_o);
        engines_routed(tb_top.u_dut.u_alloc_table.routed_o,
                       tb_top.u_dut.u_stream_engine.train_drop_o,
                       tb_top.u_dut.u_spatial_engine.train_drop_o,
                       tb_top.u_dut.u_spatial_engine.update_drop_o,
                       tb_top.u_dut.u_sample_table.flush_i === 1'b1);
        cand_valid[YD_ENG_STREAM] = tb_top.u_dut.u_stream_engine.cand_valid_o === 1'b1;
        cand_valid[YD_ENG_STRIDE] = tb_top.u_dut.u_stride_engine.cand_valid_o === 1'b1;
        cand_valid[YD_ENG_SPATIAL] = tb_top.u_dut.u_spatial_engine.cand_valid_o === 1'b1;
        cand_valid[YD_ENG_TEMPORAL] = tb_top.u_dut.u_temporal_engine.cand_valid_o === 1'b1;
        cand[YD_ENG_STREAM] = tb_top.u_dut.u_stream_engine.cand_o;
        cand[YD_ENG_STRIDE] = tb_top.u_dut.u_stride_engine.cand_o;
        cand[YD_ENG_SPATIAL] = tb_top.u_dut.u_spatial_engine.cand_o;
        cand[YD_ENG_TEMPORAL] = tb_top.u_dut.u_temporal_engine.cand_o;
        activity_seen[YD_ENG_STREAM] += 64'(tb_top.u_dut.u_stream_engine.activity_o);
        activity_seen[YD_ENG_SPATIAL] += 64'(tb_top.u_dut.u_spatial_engine.activity_o);
        activity_seen[YD_ENG_TEMPORAL] += 64'(tb_top.u_dut.u_temporal_engine.activity_o);
        activity_seen[YD_ENG_STRIDE] += 64'(tb_top.u_dut.u_stride_engine.activity_o);
        drops_seen[YD_ENG_STREAM] += 64'(tb_top.u_dut.u_stream_engine.train_drop_o === 1'b1);
        drops_seen[YD_ENG_STRIDE] += 64'(tb_top.u_dut.u_stride_engine.train_drop_o === 1'b1);
        drops_seen[YD_ENG_SPATIAL] += 64'(tb_top.u_dut.u_spatial_engine.train_drop_o === 1'b1);
        drops_seen[YD_ENG_TEMPORAL] += 64'(tb_top.u_dut.u_temporal_engine.train_drop_o === 1'b1);
        cand_cycle(cand_valid, cand, tb_top.u_dut.u_cand_merge.evt_fifo_drop_o,
                   tb_top.u_dut.u_cand_merge.evt_page_drop_o,
                   tb_top.u_dut.u_cand_merge.filter_valid_o === 1'b1,
                   tb_top.u_dut.u_cand_merge.filter_o);

        // Flush clear of the PC-keyed tables at the end of the cycle
        if (tb_top.u_dut.u_sample_table.flush_i === 1'b1) begin
          model.flush_clear();
          events["flush clear"]++;
        end

        // Throttle counts, then the registers for the next cycle
        model.throttle.step(model.cfg, model.now.accepted, model.now.issued.engine, fb_unused_q,
                            fb_late_q);
        fb_unused_q = tb_top.u_dut.fb_unused_i;
        fb_late_q = tb_top.u_dut.fb_late_i;
        model.end_cycle(tb_top.u_dut.obs_i, tb_top.u_dut.congestion_i);
        if (tb_top.u_apb.first_access() && tb_top.u_dut.pwrite_i) begin
          model.cfg = cfg_write(model.cfg, tb_top.u_dut.paddr_i, tb_top.u_dut.pwdata_i,
                                tb_top.u_dut.pstrb_i);

          // PARITY_INJECT arms or cancels a flip for the model's next write of the table
          if ({tb_top.u_dut.paddr_i[11:2], 2'b00} == YD_REG_PARITY_INJECT && tb_top.u_dut.pstrb_i[3]) begin
            model.parity.arm(32'(tb_top.u_dut.pwdata_i[4:0]), tb_top.u_dut.pwdata_i[31]);
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
