// Temporal engine checker

// The checker keeps its model with blocking assignments in its clocked process, its
// arithmetic widens narrower fields, and it reads parts of the structs it samples
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module yd_temporal_checker
  import yd_pkg::*;
  import yd_model_pkg::*;
  import yd_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned Tags = 2 ** YD_MD_TAG_W;
  localparam int unsigned PrintLimit = 40;

  // Pairs recorded this many cycles before a flush starts can still be cancelled by it
  localparam longint FlushWindow = 400;

  // Switches, each on by default; complete asks every walk to run to its end
  /* verilator lint_off PROCASSINIT */
  bit check_cands = 1'b1;
  bit check_drops = 1'b1;
  bit check_port = 1'b1;
  bit check_writes = 1'b1;
  bit check_flush = 1'b1;
  bit check_complete = 1'b0;
  int unsigned complete_window = 400;
  /* verilator lint_on PROCASSINIT */

  yd_temporal_model model;
  yd_tp_walk_t walk;

  // Flips armed through PARITY_INJECT, taken at the model's writes of the training words
  yd_parity_model parity;

  typedef struct {
    longint     cycle;
    yd_pc_t     pc;
    yd_pc_hash_t pc_hash;
    yd_line_t   line;
    int unsigned degree;
    yd_level_t  level;
  } trigger_t;

  typedef struct {
    longint      cycle;
    yd_line_t    line;
    yd_pc_hash_t pc_hash;
  } cand_rec_t;

  // Last walk of each training entry that was taken as ended before its first pair read
  bit unread_valid[TpEntries];
  yd_tp_walk_t unread_walk[TpEntries];

  trigger_t pending[$];
  cand_rec_t cands[$];
  longint trigger_cycles[$];
  longint last_record_cycle;
  bit last_records_pair;
  trigger_t last_trigger;

  // Port state seen by the checker
  bit outstanding[Tags];
  int outstanding_index[Tags];
  bit written_since_reset[MdLines];
  bit req_valid_q;

  // The engine registers a response on entry, so its tag error shows one cycle after the
  // response is taken
  bit rsp_taken_q;
  yd_md_rsp_t rsp_q;
  bit expected_error_q;
  yd_md_req_t req_q;
  bit flush_active_q;
  longint flush_start;
  longint flush_starts[$];

  // Counts
  int unsigned errors;
  int unsigned checks;
  int errors_by_kind[string];
  int checks_by_kind[string];
  longint unsigned qualified;
  longint unsigned taken;
  longint unsigned drops;
  longint unsigned candidates;
  longint unsigned walks;
  longint unsigned walks_cut;
  longint unsigned walks_full;
  longint unsigned walks_unread;
  longint unsigned walks_unread_resumed;
  longint unsigned walks_settled;
  longint unsigned tag_errors;
  longint unsigned unexpected_taken;
  longint unsigned md_reads;
  longint unsigned md_writes;
  longint unsigned flushes;
  longint unsigned flush_cycles;
  longint unsigned writes_checked;
  longint cycle;
  int unsigned release_edges;

  initial begin
    model = new();
    parity = new();
    model.parity = parity;
    errors = 0;
    checks = 0;
    cycle = 0;
    release_edges = 0;
    clear_counts();
    restart();
  end

  function automatic void clear_counts();
    qualified = 0;
    taken = 0;
    drops = 0;
    candidates = 0;
    walks = 0;
    walks_cut = 0;
    walks_full = 0;
    walks_unread = 0;
    walks_unread_resumed = 0;
    walks_settled = 0;
    tag_errors = 0;
    unexpected_taken = 0;
    md_reads = 0;
    md_writes = 0;
    flushes = 0;
    flush_cycles = 0;
    flush_starts.delete();
    writes_checked = 0;
    cands.delete();
    trigger_cycles.delete();
  endfunction

  // Reset of the block: every table, slot and walk is gone
  function automatic void restart();
    model.reset();
    parity.reset();
    walk.started = 1'b0;
    pending.delete();
    last_records_pair = 1'b0;
    last_record_cycle = -1000;
    foreach (outstanding[t]) begin
      outstanding[t] = 1'b0;
      outstanding_index[t] = -1;
    end
    foreach (written_since_reset[i]) written_since_reset[i] = 1'b0;
    foreach (unread_valid[i]) unread_valid[i] = 1'b0;
    req_valid_q = 1'b0;
    req_q = '0;
    rsp_taken_q = 1'b0;
    rsp_q = '0;
    expected_error_q = 1'b0;
    flush_active_q = 1'b0;
    flush_start = 0;
  endfunction

  function automatic void error(string kind, string text);
    errors++;
    if (errors_by_kind.exists(kind)) errors_by_kind[kind]++;
    else errors_by_kind[kind] = 1;
    if (errors <= PrintLimit) $display("[%0d] temporal checker %s: %s", tb_top.cycle, kind, text);
  endfunction

  function automatic void count(string kind);
    checks++;
    if (checks_by_kind.exists(kind)) checks_by_kind[kind]++;
    else checks_by_kind[kind] = 1;
  endfunction

  function automatic int unsigned outstanding_count();
    int unsigned total;
    total = 0;
    foreach (outstanding[t]) total += outstanding[t];
    return total;
  endfunction

  function automatic string switches_text();
    return $sformatf("cands %0d drops %0d port %0d writes %0d flush %0d complete %0d",
                     check_cands, check_drops, check_port, check_writes, check_flush,
                     check_complete);
  endfunction

  function automatic void report();
    $display("temporal checker: %0d checks, %0d errors (switches: %s)", checks, errors,
             switches_text());
    foreach (checks_by_kind[kind]) begin
      $display("  %-10s checks %8d  errors %4d", kind, checks_by_kind[kind],
               errors_by_kind.exists(kind) ? errors_by_kind[kind] : 0);
    end
    foreach (errors_by_kind[kind]) begin
      if (!checks_by_kind.exists(kind)) $display("  %-10s errors %4d", kind, errors_by_kind[kind]);
    end
    $display("  qualified %0d, taken %0d, dropped %0d, candidates %0d", qualified, taken, drops,
             candidates);
    $display("  walks %0d (%0d full, %0d cut, %0d of them before the first pair read, %0d of those resumed), reads %0d, writes %0d (%0d checked)",
             walks, walks_full, walks_cut, walks_unread, walks_unread_resumed, md_reads, md_writes,
             writes_checked);
    $display("  flushes %0d, tag errors %0d, walks that settled a pair a flush left open %0d",
             flushes, tag_errors, walks_settled);
  endfunction

  // ---------------------------------------------------------------------
  // Walks
  // ---------------------------------------------------------------------

  // Close the running walk, judging whether it had to stop where it did. A walk that the
  // next trigger ends in the cycle after its own trigger, the cycle in which it would read
  // its first pair, has not read it and writes no walk word.
  function automatic void close_walk(longint next_cycle);
    if (!walk.started) return;
    walks++;
    if (walk.pushed == 0 && next_cycle == walk.cycle + 1) begin
      walks_unread++;
      walks_cut++;
      if (walk.resume) walks_unread_resumed++;
      unread_valid[walk.table_index] = 1'b1;
      unread_walk[walk.table_index] = walk;
      model.drop_walk(walk);
      return;
    end
    unread_valid[walk.table_index] = 1'b0;
    if (walk.pushed >= walk.lines.size()) walks_full++;
    else begin
      walks_cut++;
      if (check_complete && next_cycle - walk.cycle > complete_window) begin
        count("COMPLETE");
        error("COMPLETE", $sformatf(
              "walk of trigger %h (PC hash %h) pushed %0d of %0d successors with %0d cycles to run",
              walk.trigger, walk.pc_hash, walk.pushed, walk.lines.size(),
              next_cycle - walk.cycle));
      end else if (check_complete) begin
        count("COMPLETE");
      end
    end
    model.end_walk(walk);
  endfunction

  // Take a trigger whose walk can push from this cycle on
  function automatic void start_walk(trigger_t trigger);
    bit records_pair;
    close_walk(trigger.cycle);
    walk = model.trigger(trigger.pc, trigger.pc_hash, trigger.line, trigger.degree, trigger.level,
                         trigger.cycle, records_pair);
  endfunction

  // Explain a first candidate that disagrees with the rule for a walk cut before its first
  // pair read: show whether the walk word that a read would have written gives the line
  function automatic void unread_note(yd_line_t line);
    yd_tp_walk_t cut;
    yd_line_t next;
    bit resumed;
    cut = unread_walk[walk.table_index];
    resumed = cut.pred_valid && cut.pred == md_key(walk.trigger) &&
        model.lookup(cut.start_end, next) && next == line;
    $display("[%0d] temporal checker: the previous walk of entry %0d (trigger %h, cycle %0d) was ended by the next trigger in cycle %0d and taken as unread; %s",
             tb_top.cycle, walk.table_index, cut.trigger, cut.cycle, cut.cycle + 1,
             resumed ? "a resume from the walk word it would have written with its first pair read gives this candidate" :
             "the walk word it would have written does not explain this candidate either");
  endfunction

  // Whether the pair this walk step read is one a flush left open, whose old successor is
  // the line pushed. If so, the old value is taken as the one the design holds.
  function automatic bit uncertain_step(yd_line_t line);
    yd_md_key_t key;
    yd_md_fold_t fold;
    logic [MdSlotW-1:0] old;
    if (walk.pushed == 0) key = walk.resume ? walk.start_end : md_key(walk.trigger);
    else key = md_key(walk.pushed_lines[$]);
    fold = key[14:0];
    if (!model.slots.exists(fold) || !model.slots[fold].uncertain) return 1'b0;
    old = model.slots[fold].old;
    if (!(old[63] && old[62:50] == key[27:15] && old[49:0] == line)) return 1'b0;
    model.settle(fold, old);
    return 1'b1;
  endfunction

  // A candidate must be the next line of the running walk
  function automatic void check_candidate(yd_cand_t cand);
    yd_line_t line;
    line = cand.trigger;
    candidates++;
    cands.push_back('{cycle: tb_top.cycle, line: line, pc_hash: cand.pc_hash});
    if (!check_cands) return;
    count("CAND");
    if (cand.offset != 0 || cand.huge != 1'b0 || cand.engine != YD_ENG_TEMPORAL) begin
      error("CAND", $sformatf("candidate %h has offset %0d, huge %b, engine %0d", line,
                              cand.offset, cand.huge, cand.engine));
    end
    if (!model.trained_line.exists(line)) begin
      error("UNRECORDED", $sformatf("candidate %h is not a line the engine was trained on", line));
    end
    if (!walk.started) begin
      error("CAND", $sformatf("candidate %h with no walk running", line));
      return;
    end
    if (cand.pc_hash != walk.pc_hash || cand.level != walk.level) begin
      error("CAND", $sformatf("candidate %h carries PC hash %h level %0d, its walk has %h level %0d",
                              line, cand.pc_hash, cand.level, walk.pc_hash, walk.level));
    end

    // Another start applies when the entry's walk state was left open
    if (walk.pushed == 0 && (walk.lines.size() == 0 || walk.lines[0] != line)) begin
      foreach (walk.alts[k]) begin
        if (walk.alts[k].lines.size() != 0 && walk.alts[k].lines[0] == line) begin
          model.swap_start(walk, k);
          break;
        end
      end
    end

    // A pair that a flush may have cancelled can still hold its old successor in the
    // design; the line settles it, and the walk is then followed without a plan
    if (!walk.open_tail && (walk.pushed >= walk.lines.size() || walk.lines[walk.pushed] != line) &&
        uncertain_step(line)) begin
      walks_settled++;
      walk.open_tail = 1'b1;
    end
    if (walk.open_tail) begin
      walk.pushed++;
      walk.pushed_lines.push_back(line);
      walk.lines = walk.pushed_lines;
      return;
    end
    if (walk.pushed >= walk.lines.size() || walk.lines[walk.pushed] != line) begin
      if (walk.pushed == 0 && unread_valid[walk.table_index]) unread_note(line);
      error("CAND", $sformatf(
            "walk of trigger %h (PC hash %h, %s): candidate %0d is %h, the pairs give %s",
            walk.trigger, walk.pc_hash, walk.resume ? "resumed" : "fresh", walk.pushed, line,
            walk.pushed < walk.lines.size() ? $sformatf("%h", walk.lines[walk.pushed]) :
            $sformatf("no more than %0d", walk.lines.size())));
      walk.lines.delete();
      walk.pushed = 0;
      return;
    end
    walk.pushed++;
    walk.pushed_lines.push_back(line);
  endfunction

  // ---------------------------------------------------------------------
  // Metadata port
  // ---------------------------------------------------------------------

  // Check one written line against the pairs the model recorded
  function automatic void check_write(yd_md_req_t req);
    string problem;
    bit sent_empty;
    logic [YD_MD_DATA_W-1:0] held;

    // A victim with a failing word goes out as an empty line
    model.write_back(int'(req.index), sent_empty);
    if (sent_empty) begin
      count("EMPTY");
      if (req.wdata != '0) begin
        error("EMPTY", $sformatf("write of index %0d after a failing write-back read is not empty",
                                 req.index));
      end
    end
    count("FORMAT");
    problem = md_line_problem(req.index, req.wdata);
    if (problem != "") error("FORMAT", $sformatf("write of index %0d: %s", req.index, problem));
    if (!check_writes) begin
      for (int s = 0; s < MdSlots; s++) begin
        held[s*MdSlotW+:MdSlotW] = model.slot_word({3'(s), 12'(req.index)});
      end
      model.written_back(int'(req.index), held);
      return;
    end
    writes_checked++;
    for (int s = 0; s < MdSlots; s++) begin
      yd_md_fold_t fold;
      logic [MdSlotW-1:0] seen;
      logic [MdSlotW-1:0] expected;
      bit ok;
      fold = {3'(s), 12'(req.index)};
      seen = req.wdata[s*MdSlotW+:MdSlotW];
      expected = model.slot_word(fold);
      ok = seen == expected;
      if (model.slots.exists(fold)) begin
        // The latest record may still be on its way into the line
        if (last_records_pair && model.slots[fold].recorded_at == last_record_cycle) begin
          ok = ok || seen == model.slots[fold].old;
        end

        // A pair that a flush may have cancelled is settled by the line written back
        if (model.slots[fold].uncertain && (seen == expected || seen == model.slots[fold].old)) begin
          ok = 1'b1;
          model.settle(fold, seen);
        end
      end
      count("WRITE");
      if (!ok) begin
        error("WRITE", $sformatf(
              "write of index %0d slot %0d holds %h, the recorded pairs give %h (recorded in cycle %0d, flushes from %p)",
              req.index, s, seen, expected,
              model.slots.exists(fold) ? model.slots[fold].recorded_at : -1, flush_starts));
      end
      if (seen[63] && !model.trained_line.exists(seen[49:0])) begin
        error("UNRECORDED", $sformatf("write of index %0d slot %0d holds successor %h, never trained",
                                      req.index, s, seen[49:0]));
      end
      held[s*MdSlotW+:MdSlotW] = model.slot_word(fold);
    end
    model.written_back(int'(req.index), held);
  endfunction

  function automatic void port_cycle();
    bit rsp_taken;
    yd_md_rsp_t rsp;
    yd_md_req_t req;
    bit tag_error;
    req = tb_top.u_dut.md_req_o;
    rsp = tb_top.u_dut.md_rsp_i;
    rsp_taken = tb_top.u_dut.md_rsp_valid_i === 1'b1 && tb_top.u_dut.md_rsp_ready_o === 1'b1;
    tag_error = tb_top.u_dut.u_temporal_engine.md_tag_error_o === 1'b1;

    // Tag error of the response taken in the cycle before
    if (rsp_taken_q) begin
      if (check_port) begin
        count("TAG_ERROR");
        if (tag_error != expected_error_q) begin
          error("TAG_ERROR", $sformatf("response with tag %0d (%s) gives md_tag_error_o %b",
                                       rsp_q.tag, expected_error_q ? "not outstanding" :
                                       "outstanding", tag_error));
        end
      end
    end else if (tag_error && check_port) begin
      count("TAG_ERROR");
      error("TAG_ERROR", "md_tag_error_o high with no response taken in the cycle before");
    end
    if (tag_error) tag_errors++;

    // Responses taken
    rsp_taken_q = 1'b0;
    if (rsp_taken) begin
      expected_error_q = !outstanding[rsp.tag];
      rsp_taken_q = 1'b1;
      rsp_q = rsp;
      if (expected_error_q) unexpected_taken++;
      outstanding[rsp.tag] = 1'b0;
      outstanding_index[rsp.tag] = -1;
    end

    // A read may only enter the request register while no flush is active
    if (check_flush && tb_top.u_dut.md_req_valid_o === 1'b1 && !req.write &&
        !(req_valid_q && req_q == req) && flush_active_q) begin
      count("FLUSH");
      error("FLUSH", $sformatf("read of index %0d entered the request register during a flush",
                               req.index));
    end

    // Requests
    if (tb_top.u_dut.md_req_valid_o === 1'b1 && tb_top.u_dut.md_req_ready_i === 1'b1) begin
      if (check_port) begin
        count("REQUEST");
        if (req.tag >= 8) error("REQUEST", $sformatf("request with tag %0d", req.tag));
        if (outstanding[req.tag]) error("REQUEST", $sformatf("tag %0d reused while outstanding", req.tag));
        foreach (outstanding_index[t]) begin
          if (outstanding[t] && outstanding_index[t] == int'(req.index)) begin
            error("REQUEST", $sformatf("index %0d requested while outstanding on tag %0d", req.index, t));
          end
        end
        if (outstanding_count() >= 8) error("REQUEST", "a ninth access outstanding");
      end
      if (req.write) begin
        md_writes++;
        check_write(req);
        written_since_reset[req.index] = 1'b1;
      end else begin
        md_reads++;
        model.md_read(int'(req.index));
        if (check_port) begin
          count("READ");
          if (!written_since_reset[req.index]) begin
            error("READ", $sformatf("read of index %0d, never written since reset", req.index));
          end
          if (req.wdata != '0) error("READ", $sformatf("read of index %0d with nonzero wdata", req.index));
        end
      end
      outstanding[req.tag] = 1'b1;
      outstanding_index[req.tag] = int'(req.index);
    end
    req_valid_q = tb_top.u_dut.md_req_valid_o === 1'b1 && tb_top.u_dut.md_req_ready_i !== 1'b1;
    req_q = req;
  endfunction

  // ---------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_edges = 0;
      restart();
    end else begin
      cycle++;
      if (release_edges < 2) begin
        release_edges++;
      end else begin
        yd_routed_t routed;
        bit qualifies;
        bit drop;
        bit flush_active;
        routed = tb_top.u_dut.u_alloc_table.routed_o;
        drop = tb_top.u_dut.u_temporal_engine.train_drop_o === 1'b1;
        model.now = tb_top.cycle;
        parity.cycle = tb_top.cycle;
        flush_active = tb_top.u_dut.u_temporal_engine.flush_active_i === 1'b1;

        // Walks whose trigger is two cycles old take this cycle's candidate
        while (pending.size() != 0 && pending[0].cycle <= tb_top.cycle - 2) begin
          start_walk(pending.pop_front());
        end
        if (tb_top.u_dut.u_temporal_engine.cand_valid_o === 1'b1) begin
          check_candidate(tb_top.u_dut.u_temporal_engine.cand_o);
        end

        port_cycle();

        // Qualifying demands are taken or dropped in this cycle
        qualifies = routed.demand.valid === 1'b1 && routed.route.eng[YD_ENG_TEMPORAL].train &&
            (!routed.demand.l2_hit || routed.demand.first_use);
        if (qualifies) qualified++;
        if (drop) begin
          drops++;
          if (check_drops) begin
            count("DROP");
            if (!qualifies) error("DROP", "train_drop_o with no qualifying demand");
            else if (!last_records_pair) begin
              error("DROP", $sformatf(
                    {"demand of line %h dropped, but the trigger before it (line %h, PC %h, ",
                     "cycle %0d) records no pair"},
                    routed.demand.line, last_trigger.line, last_trigger.pc, last_trigger.cycle));
            end
          end
        end
        if (qualifies && !drop) begin
          trigger_t trigger;
          bit records_pair;
          yd_tp_entry_t entry;
          taken++;

          // Triggers still pending write the training table first
          while (pending.size() != 0) start_walk(pending.pop_front());
          trigger.cycle = tb_top.cycle;
          trigger.pc = routed.demand.pc;
          trigger.pc_hash = routed.demand.pc_hash;
          trigger.line = routed.demand.line;
          trigger.degree = routed.route.eng[YD_ENG_TEMPORAL].degree;
          trigger.level = routed.route.eng[YD_ENG_TEMPORAL].level;
          entry = model.entries[trigger.pc_hash[5:0]];
          last_records_pair = entry.valid && entry.pc_tag == trigger.pc[35:0] &&
              entry.prev != md_key(trigger.line);
          if (last_records_pair) last_record_cycle = tb_top.cycle;
          trigger_cycles.push_back(tb_top.cycle);
          last_trigger = trigger;

          // The new trigger ends the running walk at once
          close_walk(tb_top.cycle);
          pending.push_back(trigger);
        end

        // Flush: every access answered before the clear, then the PC-keyed state goes
        if (flush_active && !flush_active_q) begin
          flushes++;
          flush_start = tb_top.cycle;
          flush_starts.push_back(tb_top.cycle);

          // A trigger taken just before the flush may lose its pair, so record it first
          while (pending.size() != 0) start_walk(pending.pop_front());
          model.flush_started(tb_top.cycle - FlushWindow);
        end
        if (flush_active) flush_cycles++;
        if (tb_top.u_dut.u_temporal_engine.flush_i === 1'b1) begin
          if (check_flush) begin
            count("FLUSH");
            if (outstanding_count() != 0) begin
              error("FLUSH", $sformatf("flush clear with %0d metadata accesses outstanding",
                                       outstanding_count()));
            end
            if (tb_top.u_dut.md_req_valid_o === 1'b1) error("FLUSH", "flush clear with a request valid");
            if (walk.started || pending.size() != 0) begin
              while (pending.size() != 0) start_walk(pending.pop_front());
            end
          end
          close_walk(tb_top.cycle);
          model.flush();
        end
        flush_active_q = flush_active;

        // PARITY_INJECT arms or cancels a flip for the model's next write of the table
        if (tb_top.u_apb.first_access() && tb_top.u_dut.pwrite_i &&
            {tb_top.u_dut.paddr_i[11:2], 2'b00} == YD_REG_PARITY_INJECT && tb_top.u_dut.pstrb_i[3]) begin
          parity.arm(32'(tb_top.u_dut.pwdata_i[4:0]), tb_top.u_dut.pwdata_i[31]);
        end
      end
    end
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
