// Spatial engine unit testbench
// Plusargs: +SEED=<n> seeds the random phases (default 1).

module tb_spatial_engine;
  import yd_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned Entries = 32;
  localparam int unsigned Rows = 512;
  localparam int unsigned BufferDepth = 2;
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
    logic [15:0] tag;
    int          age;
    yd_pc_hash_t pc_hash;
    int          trigger;
    logic [31:0] footprint;
    // The last word write carried a parity flip, and the cycle of that
    // write tells whether a later training reads it from the macro
    bit          corrupt;
    longint      written;
  } model_entry_t;

  typedef struct {
    int          row;
    logic [31:0] footprint;
  } model_update_t;

  logic         clk_i;
  logic         gate_en;
  logic         force_clock;
  // Open the engine for every valid record, as the top does, or only for a
  // record with the spatial train bit
  logic         enable_on_record;
  logic         enable_on_record_next;
  logic         test_en;
  // Applied by step() with the inputs, so the gate state it records holds
  // until the next edge
  logic         force_clock_next;
  // Low from the start with no falling edge, as the synchronized reset can
  // be at the top, so reset flops behind gates must see a clock edge
  logic         rst_ni = 1'b0;
  yd_demand_t   demand_i;
  logic         lookup_train_i;
  yd_routed_t   routed_i;
  logic         flush_i;
  logic         cand_valid_o;
  yd_cand_t     cand_o;
  logic         train_drop_o;
  logic         update_drop_o;
  yd_activity_t activity_o;
  logic         busy_o;
  logic          [1:0] par_inject_i;
  logic          [1:0] par_inject_taken_o;
  yd_par_error_t [1:0] par_error_o;

  // Enable the engine as the top does, also in reset so that the engine sees
  // clock edges while it is held
  assign gate_en = (demand_i.valid && (enable_on_record || lookup_train_i)) ||
      (routed_i.demand.valid && routed_i.route.eng[YD_ENG_SPATIAL].train) || busy_o || flush_i ||
      force_clock || !rst_ni;

  yd_spatial_engine u_dut (
      .clk_i         (clk_i),
      .clk_en_i      (gate_en),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en),
      .demand_i      (demand_i),
      .lookup_train_i(lookup_train_i),
      .routed_i      (routed_i),
      .flush_i       (flush_i),
      .cand_valid_o  (cand_valid_o),
      .cand_o        (cand_o),
      .train_drop_o  (train_drop_o),
      .update_drop_o (update_drop_o),
      .activity_o        (activity_o),
      .busy_o            (busy_o),
      .par_inject_i      (par_inject_i),
      .par_inject_taken_o(par_inject_taken_o),
      .par_error_o       (par_error_o)
  );

  // Reference model state
  model_entry_t model_entry[Entries];
  bit model_row_valid[Rows];
  logic [63:0] model_row[Rows];
  model_update_t model_buffer[$];
  bit model_write_valid;
  int model_write_row;
  logic [63:0] model_write_data;
  logic [63:0] model_predict;
  bit model_cur_valid;
  yd_cand_t model_cur;
  int model_cur_offsets[$];
  bit model_wait_valid;
  yd_cand_t model_wait;
  int model_wait_offsets[$];
  stim_t routed_stim;

  // Parity state: rows whose last write carried a flip, row indices written
  // since reset or a flush, and what the model's cycle wrote and found
  bit model_row_corrupt[Rows];
  bit model_index_valid[Rows/4];
  bit model_write_fails;
  bit word_written;
  int word_entry;
  bit word_fails;
  bit row_written;
  bit row_filled;
  int row_written_row;
  bit row_fails;

  // Parity flips armed as the register block arms them, held until taken,
  // for the region words [0] and the pattern rows [1]. A row target arms the
  // row flip for the cycle in which that row is written.
  bit inject_armed[2];
  int row_target;
  int parity_rate;
  longint flips_taken[2];
  longint reports_seen[2];

  // Outputs of the last step, compared after an edge with the gate closed
  typedef struct packed {
    logic         cand_valid;
    yd_cand_t     cand;
    logic         train_drop;
    logic         update_drop;
    yd_activity_t activity;
    logic         busy;
  } outputs_t;

  outputs_t last_outputs;
  bit last_gate_closed;
  longint hold_checks;

  // Count the edges of gates whose enables stay low in reset
  int     scan_edges      [3];

  always @(posedge u_dut.u_wait_gate.clk_o) begin
    if (test_en) scan_edges[0]++;
  end

  always @(posedge u_dut.u_pattern.g_update[0].u_update_gate.clk_o) begin
    if (test_en) scan_edges[1]++;
  end

  always @(posedge u_dut.u_pattern.g_update[1].u_update_gate.clk_o) begin
    if (test_en) scan_edges[2]++;
  end

  // Count the edges of the plain flop gates with the engine closed
  longint closed_edges;

  always @(posedge u_dut.u_plain_gate.clk_o) begin
    if (!gate_en && !test_en) closed_edges++;
  end

  always @(posedge u_dut.u_pattern.u_plain_gate.clk_o) begin
    if (!gate_en && !test_en) closed_edges++;
  end

  // Scoreboard and statistics
  longint cycle;
  int errors;
  longint cands_seen;
  longint train_drops_seen;
  longint update_drops_seen;
  longint conflicts_seen;
  longint passes_seen;
  longint forwards_seen;
  longint record_only_cycles;
  int model_bank_writes[4];
  longint evictions_seen;
  longint gated_cycles;
  int offsets_seen[$];
  longint first_cand_cycle;
  longint lookup_cycle;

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
      if (!gate_en) gated_cycles++;
      if (enable_on_record && rst_ni && demand_i.valid && !lookup_train_i && !busy_o &&
          !force_clock && !flush_i &&
          !(routed_i.demand.valid && routed_i.route.eng[YD_ENG_SPATIAL].train)) begin
        record_only_cycles++;
      end
      if (cycle > longint'(MaxCycles)) begin
        $display("FAIL spatial_engine: watchdog expired after %0d cycles", cycle);
        $fatal(1, "spatial_engine watchdog");
      end
    end
  end

  task automatic error(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("FAIL spatial_engine: %0d errors, first shown above", errors);
      $fatal(1, "spatial_engine failed");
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

  function automatic stim_t demand(yd_pc_t pc, yd_line_t line, int degree = 9, int level = 1,
                                   bit huge = 1'b0);
    stim_t s;
    s = no_stim();
    s.valid = 1'b1;
    s.train = 1'b1;
    s.pc = pc;
    s.line = line;
    s.huge = huge;
    s.degree = yd_degree_t'(degree);
    s.level = yd_level_t'(level);
    return s;
  endfunction

  function automatic stim_t flush_stim();
    stim_t s;
    s = no_stim();
    s.flush = 1'b1;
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
    r.route.eng[YD_ENG_SPATIAL].train = s.valid && s.train;
    r.route.eng[YD_ENG_SPATIAL].degree = s.degree;
    r.route.eng[YD_ENG_SPATIAL].level = s.level;
    // Other engines' routes carry noise the engine must ignore
    r.route.eng[YD_ENG_STRIDE].train = 1'b1;
    r.route.eng[YD_ENG_STRIDE].degree = 4'd3;
    return r;
  endfunction

  // Line of a region number and an offset
  function automatic yd_line_t region_line(longint region, int offset);
    return yd_line_t'({45'(region), 5'(offset)});
  endfunction

  //--------------------------------------------------------------------------
  // Reference model, from the spatial engine section of the specification
  //--------------------------------------------------------------------------

  function automatic logic [15:0] model_tag(yd_line_t line);
    return line[20:5] ^ line[36:21] ^ {3'b000, line[49:37]};
  endfunction

  function automatic int model_row_of(yd_pc_hash_t h, int t);
    logic [8:0] p;
    p = h[8:0] ^ {h[9], 3'b000, 5'(t)};
    return int'(p);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < Entries; i++) begin
      model_entry[i].valid = 1'b0;
      model_entry[i].age   = Entries - 1 - i;
    end
    for (int r = 0; r < Rows; r++) begin
      model_row_valid[r] = 1'b0;
      model_row_corrupt[r] = 1'b0;
    end
    for (int i = 0; i < Rows / 4; i++) model_index_valid[i] = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      model_entry[i].corrupt = 1'b0;
      model_entry[i].written = -10;
    end
    inject_armed = '{1'b0, 1'b0};
    row_target = -1;
    model_buffer.delete();
    model_write_valid = 1'b0;
    model_write_fails = 1'b0;
    model_predict = '0;
    model_cur_valid = 1'b0;
    model_wait_valid = 1'b0;
    model_cur_offsets.delete();
    model_wait_offsets.delete();
    routed_stim = no_stim();
  endfunction

  function automatic int model_find(logic [15:0] tag);
    for (int i = 0; i < Entries; i++) begin
      if (model_entry[i].valid && model_entry[i].tag == tag) return i;
    end
    return -1;
  endfunction

  function automatic int model_oldest();
    for (int i = 0; i < Entries; i++) begin
      if (model_entry[i].age == Entries - 1) return i;
    end
    return -1;
  endfunction

  function automatic void model_touch(int e);
    int a;
    a = model_entry[e].age;
    for (int i = 0; i < Entries; i++) begin
      if (model_entry[i].age < a) model_entry[i].age++;
    end
    model_entry[e].age = 0;
  endfunction

  // Offsets of a prediction, nearest first, + before -, up to the degree
  function automatic void model_offsets(logic [63:0] row, int t, int degree, ref int offs[$]);
    offs.delete();
    for (int k = 1; k < 32; k++) begin
      if (t + k < 32 && row[2*(t+k)+1]) offs.push_back(k);
      if (t - k >= 0 && row[2*(t-k)+1]) offs.push_back(-k);
    end
    while (offs.size() > degree) void'(offs.pop_back());
  endfunction

  function automatic logic [63:0] model_update_row(logic [63:0] old, logic [31:0] footprint);
    logic [63:0] result;
    for (int i = 0; i < 32; i++) begin
      int c;
      c = int'(old[2*i+:2]);
      if (footprint[i]) c = (c == 3) ? 3 : c + 1;
      else c = (c == 0) ? 0 : c - 1;
      result[2*i+:2] = 2'(c);
    end
    return result;
  endfunction

  // Advance the model by one cycle and return the outputs it expects
  function automatic void model_cycle(stim_t lookup, stim_t train, bit flush, output bit cand_valid,
                                      output yd_cand_t cand, output bit train_drop,
                                      output bit update_drop, output int activity);
    bit arrive;
    model_update_t arrival;
    bit launch;
    yd_cand_t job;
    int job_offsets[$];
    bit predict_read;
    int predict_bank;
    logic [63:0] predict_next;
    bit from_buffer;
    bit arrival_read;
    int picked;
    model_update_t head;
    bit issue;
    bit next_write_valid;
    bit next_write_fails;
    int next_write_row;
    logic [63:0] next_write_data;
    int cur_left;

    activity = 0;
    train_drop = 1'b0;
    update_drop = 1'b0;
    word_written = 1'b0;
    word_entry = 0;
    word_fails = 1'b0;
    row_written = 1'b0;
    row_filled = 1'b0;
    row_written_row = 0;
    row_fails = 1'b0;
    arrive = 1'b0;
    launch = 1'b0;
    predict_read = 1'b0;
    predict_bank = 0;
    predict_next = model_predict;
    next_write_valid = 1'b0;
    next_write_fails = 1'b0;

    // Candidate of the job being pushed
    cand_valid = model_cur_valid;
    cand = model_cur;
    cur_left = model_cur_offsets.size();
    if (model_cur_valid) cand.offset = yd_offset_t'(model_cur_offsets[0]);

    // Training in n+2
    if (train.valid && train.train) begin
      int e;
      int t;
      t = int'(train.line[4:0]);
      e = model_find(model_tag(train.line));
      // A hit on a word read from the macro with a flip starts it afresh
      if (e >= 0 && model_entry[e].corrupt && model_entry[e].written < cycle - 1) begin
        model_touch(e);
        model_entry[e].pc_hash = pc_fold(train.pc);
        model_entry[e].trigger = t;
        model_entry[e].footprint = 32'd1 << t;
        word_fails = 1'b1;
        word_written = 1'b1;
        word_entry = e;
        activity++;
      end else if (e >= 0) begin
        model_touch(e);
        if (!model_entry[e].footprint[t]) begin
          model_entry[e].footprint[t] = 1'b1;
          word_written = 1'b1;
          word_entry = e;
          activity++;
        end
      end else begin
        model_offsets(model_predict, t, int'(train.degree), job_offsets);
        train_drop = (job_offsets.size() != 0) && model_cur_valid && (cur_left >= 2) &&
            model_wait_valid;
        if (!train_drop) begin
          e = model_oldest();
          // A victim read from the macro with a flip sends no update
          if (model_entry[e].valid && model_entry[e].corrupt &&
              model_entry[e].written < cycle - 1) begin
            word_fails = 1'b1;
          end else if (model_entry[e].valid) begin
            arrive = 1'b1;
            arrival.row = model_row_of(model_entry[e].pc_hash, model_entry[e].trigger);
            arrival.footprint = model_entry[e].footprint;
            evictions_seen++;
          end
          model_entry[e].valid = 1'b1;
          model_entry[e].tag = model_tag(train.line);
          model_entry[e].pc_hash = pc_fold(train.pc);
          model_entry[e].trigger = t;
          model_entry[e].footprint = 32'd1 << t;
          model_touch(e);
          word_written = 1'b1;
          word_entry = e;
          activity++;
          if (job_offsets.size() != 0) begin
            launch = 1'b1;
            job.trigger = train.line;
            job.offset = '0;
            job.huge = train.huge;
            job.engine = YD_ENG_SPATIAL;
            job.pc_hash = pc_fold(train.pc);
            job.level = train.level;
          end
        end
      end
    end

    // Lookup in n+1 on the table as the training left it, after a flush
    if (lookup.valid && lookup.train) begin
      activity++;
      if (flush || model_find(model_tag(lookup.line)) < 0) begin
        int r;
        r = model_row_of(pc_fold(lookup.pc), int'(lookup.line[4:0]));
        predict_read = 1'b1;
        predict_bank = r % 4;
        if (model_write_valid && model_write_row == r) forwards_seen++;
        predict_next = (model_row_valid[r] && !flush && !model_row_corrupt[r]) ? model_row[r] : '0;
        activity++;
      end
    end

    // Update read: the oldest free update, the arrival counting as youngest
    begin
      model_update_t contenders[$];
      contenders = model_buffer;
      if (arrive) contenders.push_back(arrival);
      picked = -1;
      foreach (contenders[i]) begin
        bit blocked;
        blocked = (predict_read && (contenders[i].row % 4 == predict_bank)) ||
            (model_write_valid && model_write_row == contenders[i].row);
        if (blocked) conflicts_seen++;
        if (!blocked && picked < 0) picked = i;
      end
      issue = picked >= 0;
      from_buffer = issue && (picked < model_buffer.size());
      if (issue) head = contenders[picked];
      if (picked >= 1) passes_seen++;
    end
    if (issue) begin
      logic [63:0] old;
      bit fails;
      activity++;
      // A row with a flip reads as zero, and its write reports
      fails = model_index_valid[head.row/4] && !flush && model_row_corrupt[head.row];
      old = (model_row_valid[head.row] && !flush && !fails) ? model_row[head.row] : '0;
      next_write_valid = !flush;
      next_write_row = head.row;
      next_write_data = model_update_row(old, head.footprint);
      next_write_fails = fails;
    end
    arrival_read = arrive && issue && !from_buffer;
    if (arrive && !issue && model_buffer.size() == BufferDepth) update_drop = 1'b1;
    if (from_buffer) model_buffer.delete(picked);
    if (arrive && !arrival_read && !update_drop) model_buffer.push_back(arrival);

    // Update write of this cycle
    if (model_write_valid) begin
      activity++;
      model_row[model_write_row] = model_write_data;
      model_bank_writes[model_write_row%4]++;
      model_row_valid[model_write_row] = 1'b1;
      // The first write of a row index also writes the other three rows
      row_written = 1'b1;
      row_filled = !model_index_valid[model_write_row/4];
      row_written_row = model_write_row;
      row_fails = model_write_fails;
      for (int b = 0; b < 4; b++) begin
        if (row_filled || b == model_write_row % 4) begin
          model_row_corrupt[model_write_row/4*4+b] = 1'b0;
        end
      end
      model_index_valid[model_write_row/4] = 1'b1;
    end
    model_write_valid = next_write_valid;
    model_write_fails = next_write_fails;
    model_write_row   = next_write_row;
    model_write_data  = next_write_data;

    // Flush at the end of the cycle
    if (flush) begin
      for (int i = 0; i < Entries; i++) model_entry[i].valid = 1'b0;
      for (int r = 0; r < Rows; r++) model_row_valid[r] = 1'b0;
      for (int i = 0; i < Rows / 4; i++) model_index_valid[i] = 1'b0;
      model_buffer.delete();
      model_write_valid = 1'b0;
    end

    // Generator: current job, then the waiting one, then a new one
    if (model_cur_valid) begin
      void'(model_cur_offsets.pop_front());
      if (cur_left >= 2) begin
        if (launch) begin
          model_wait_valid = 1'b1;
          model_wait = job;
          model_wait_offsets = job_offsets;
        end
      end else if (model_wait_valid) begin
        model_cur = model_wait;
        model_cur_offsets = model_wait_offsets;
        model_wait_valid = launch;
        model_wait = job;
        model_wait_offsets = job_offsets;
      end else begin
        model_cur_valid = launch;
        model_cur = job;
        model_cur_offsets = job_offsets;
      end
    end else begin
      model_cur_valid = launch;
      model_cur = job;
      model_cur_offsets = job_offsets;
    end

    model_predict = predict_next;
  endfunction

  function automatic bit model_holds_work();
    return model_cur_valid || model_wait_valid || (model_buffer.size() != 0) || model_write_valid;
  endfunction

  //--------------------------------------------------------------------------
  // Driver and checker
  //--------------------------------------------------------------------------

  task automatic step(stim_t s);
    bit exp_valid;
    yd_cand_t exp_cand;
    bit exp_train_drop;
    bit exp_update_drop;
    int exp_activity;
    bit had_work;
    @(negedge clk_i);

    // Check that an edge with the gate closed changed no output. The inputs
    // have not moved since the outputs were taken.
    if (last_gate_closed) begin
      hold_checks++;
      if (current_outputs() !== last_outputs) begin
        error($sformatf("outputs changed across a closed gate: %h, before %h", current_outputs(),
                        last_outputs));
      end
    end

    demand_i = to_demand(s);
    lookup_train_i = s.valid && s.train;
    routed_i = to_routed(routed_stim);
    flush_i = s.flush;
    force_clock = force_clock_next;
    enable_on_record = enable_on_record_next;
    if (row_target >= 0 && model_write_valid && model_write_row == row_target) begin
      inject_armed[1] = 1'b1;
      row_target = -1;
    end
    par_inject_i = {inject_armed[1], inject_armed[0]};
    #1;

    had_work = model_holds_work();
    model_cycle(s, routed_stim, s.flush, exp_valid, exp_cand, exp_train_drop, exp_update_drop,
                exp_activity);

    if (had_work && busy_o !== 1'b1) error("busy_o low while the model holds work");
    if (cand_valid_o !== exp_valid) begin
      error($sformatf("cand_valid_o %b, expected %b", cand_valid_o, exp_valid));
    end else if (exp_valid && cand_o !== exp_cand) begin
      error($sformatf(
            "cand_o trigger %h offset %0d level %0d hash %h, expected %h %0d %0d %h",
            cand_o.trigger,
            int'($signed(
                cand_o.offset
            )),
            cand_o.level,
            cand_o.pc_hash,
            exp_cand.trigger,
            int'($signed(
                exp_cand.offset
            )),
            exp_cand.level,
            exp_cand.pc_hash
            ));
    end
    if (train_drop_o !== exp_train_drop) begin
      error($sformatf("train_drop_o %b, expected %b", train_drop_o, exp_train_drop));
    end
    if (update_drop_o !== exp_update_drop) begin
      error($sformatf("update_drop_o %b, expected %b", update_drop_o, exp_update_drop));
    end
    if (int'(activity_o) !== exp_activity) begin
      error($sformatf("activity_o %0d, expected %0d", activity_o, exp_activity));
    end
    check_parity();

    if (cand_valid_o === 1'b1) begin
      cands_seen++;
      offsets_seen.push_back(int'($signed(cand_o.offset)));
      if (first_cand_cycle < 0) first_cand_cycle = cycle;
    end
    if (train_drop_o === 1'b1) train_drops_seen++;
    if (update_drop_o === 1'b1) update_drops_seen++;
    if (s.valid && s.train) lookup_cycle = cycle;
    routed_stim = s;
    last_outputs = current_outputs();
    last_gate_closed = !gate_en;
  endtask

  // Compare the flips taken and the reports with the model's cycle, and
  // mark the words and rows that the flips land on
  task automatic check_parity();
    if (par_inject_taken_o[0] !== (inject_armed[0] && word_written)) begin
      error($sformatf("word flip taken %b, expected %b", par_inject_taken_o[0],
                      inject_armed[0] && word_written));
    end
    if (word_written) begin
      model_entry[word_entry].corrupt = inject_armed[0];
      model_entry[word_entry].written = cycle;
    end
    if (inject_armed[0] && word_written) begin
      inject_armed[0] = 1'b0;
      flips_taken[0]++;
    end
    if (par_inject_taken_o[1] !== (inject_armed[1] && row_written)) begin
      error($sformatf("row flip taken %b, expected %b", par_inject_taken_o[1],
                      inject_armed[1] && row_written));
    end
    if (inject_armed[1] && row_written) begin
      for (int b = 0; b < 4; b++) begin
        if (row_filled || b == row_written_row % 4) model_row_corrupt[row_written_row/4*4+b] = 1'b1;
      end
      inject_armed[1] = 1'b0;
      flips_taken[1]++;
    end
    if (par_error_o[0].valid !== word_fails) begin
      error($sformatf("word parity report %b, expected %b", par_error_o[0].valid, word_fails));
    end else if (word_fails) begin
      reports_seen[0]++;
      if (par_error_o[0].table_id !== YD_PAR_SPATIAL_WORDS ||
          par_error_o[0].index !== YD_PAR_INDEX_W'(word_entry)) begin
        error($sformatf("word parity report names table %0d entry %0d, expected entry %0d",
                        par_error_o[0].table_id, par_error_o[0].index, word_entry));
      end
    end
    if (par_error_o[1].valid !== row_fails) begin
      error($sformatf("row parity report %b, expected %b", par_error_o[1].valid, row_fails));
    end else if (row_fails) begin
      reports_seen[1]++;
      if (par_error_o[1].table_id !== YD_PAR_SPATIAL_PATTERN ||
          par_error_o[1].index !== YD_PAR_INDEX_W'(row_written_row / 4)) begin
        error($sformatf("row parity report names table %0d index %0d, expected index %0d",
                        par_error_o[1].table_id, par_error_o[1].index, row_written_row / 4));
      end
    end
    if (parity_rate != 0 && !inject_armed[0] && !inject_armed[1] &&
        $urandom_range(0, parity_rate - 1) == 0) begin
      inject_armed[$urandom_range(0, 1)] = 1'b1;
    end
  endtask

  function automatic outputs_t current_outputs();
    outputs_t o;
    o.cand_valid = cand_valid_o;
    o.cand = cand_o;
    o.train_drop = train_drop_o;
    o.update_drop = update_drop_o;
    o.activity = activity_o;
    o.busy = busy_o;
    return o;
  endfunction

  task automatic idle(int n);
    repeat (n) step(no_stim());
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    idle(2);
    while ((model_holds_work() || busy_o) && guard < 200) begin
      idle(1);
      guard++;
    end
    if (busy_o) error("engine still busy after draining");
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk_i);
    last_gate_closed = 1'b0;
    rst_ni = 1'b0;
    demand_i = '0;
    lookup_train_i = 1'b0;
    routed_i = '0;
    flush_i = 1'b0;
    par_inject_i = '0;
    model_reset();
    repeat (cycles) begin
      @(negedge clk_i);
      if (cand_valid_o !== 1'b0 || busy_o !== 1'b0 || activity_o !== '0) begin
        error("outputs active during reset");
      end
    end

    // Drop a scan enable held through the reset together with it
    test_en = 1'b0;
    rst_ni  = 1'b1;
  endtask

  // Assert reset asynchronously between clock edges
  task automatic reset_mid(int cycles);
    @(posedge clk_i);
    #2;
    last_gate_closed = 1'b0;
    rst_ni = 1'b0;
    #1;
    if (cand_valid_o !== 1'b0 || busy_o !== 1'b0) error("outputs active as reset asserts");
    do_reset(cycles);
  endtask

  // Teach row (pc, trigger) a footprint twice so its counters reach 2. Each
  // pass allocates the region, touches the lines, then evicts it through 32
  // allocations of filler regions of another PC.
  task automatic teach(yd_pc_t pc, int trigger, int touched[$], longint region_base,
                       yd_pc_t filler_pc, int passes = 2);
    longint region;
    region = region_base;
    for (int pass = 0; pass < passes; pass++) begin
      step(demand(pc, region_line(region, trigger)));
      foreach (touched[i]) begin
        idle(1);
        step(demand(pc, region_line(region, touched[i])));
      end
      for (int f = 0; f < Entries; f++) begin
        idle(2);
        step(demand(filler_pc, region_line(region + 1000 + f, f % 32)));
      end
      region += 5000;
      drain();
    end
  endtask

  function automatic void clear_seen();
    offsets_seen.delete();
    first_cand_cycle = -1;
  endfunction

  function automatic string list_text(int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  //--------------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------------

  // Hold the scan enable through a reset. The wait slot and update slot gates
  // have no reset term, so only the scan enable opens them here. The engine is
  // not run with the scan enable high outside reset, because the gates of
  // the table and the recency order have no hold path and reload every cycle.
  task automatic test_scan_enable_in_reset();
    $display("[%0d] scan enable held through a reset", cycle);
    scan_edges = '{0, 0, 0};
    @(negedge clk_i);
    test_en = 1'b1;
    do_reset(8);
    foreach (scan_edges[i]) begin
      if (scan_edges[i] < 8) error($sformatf("gate %0d saw %0d edges under the scan enable", i,
                                             scan_edges[i]));
    end
    if (u_dut.wait_valid_q !== 1'b0 || u_dut.cur_valid_q !== 1'b0 ||
        u_dut.u_pattern.update_count_q !== '0) begin
      error("scan enable in reset left work behind");
    end
  endtask

  // Random RAM contents must not produce candidates before any update
  task automatic test_rows_after_reset();
    $display("[%0d] invalid rows right after reset", cycle);
    clear_seen();
    for (int i = 0; i < 40; i++) begin
      step(demand(47'h2000 + 47'(i * 77), region_line(100 + i, i % 32)));
    end
    drain();
    if (cands_seen != 0 || offsets_seen.size() != 0) begin
      error($sformatf("%0d candidates from never-written rows", offsets_seen.size()));
    end
  endtask

  // A learned footprint comes back nearest first, +k before -k, from n+3
  task automatic test_learn_and_order();
    yd_pc_t pc;
    int want[$];
    $display("[%0d] learned pattern, order and first candidate cycle", cycle);
    pc = 47'h0345_6780;
    teach(pc, 5, '{6, 7, 3, 12}, 20_000, 47'h0777_0000);

    clear_seen();
    step(demand(pc, region_line(30_000, 5), 9, 3));
    drain();
    want = '{1, 2, -2, 7};
    if (offsets_seen != want) begin
      error($sformatf("offsets%s, expected%s", list_text(offsets_seen), list_text(want)));
    end
    // demand_i is n+1, so n+3 is two cycles later
    if (first_cand_cycle != lookup_cycle + 2) begin
      error($sformatf("first candidate at %0d, lookup at %0d", first_cand_cycle, lookup_cycle));
    end

    clear_seen();
    step(demand(pc, region_line(30_001, 5), 2, 3));
    drain();
    want = '{1, 2};
    if (offsets_seen != want) begin
      error($sformatf("degree 2 offsets%s, expected%s", list_text(offsets_seen), list_text(want)));
    end
  endtask

  // Eviction updates count +1 for touched lines and -1 for the others, and
  // saturate at 0 and 3. Probe regions lie apart from every taught and filler
  // region, so each probe allocates. A probe is itself evicted later with only
  // its trigger touched, which the counts below include.
  task automatic test_eviction_counters();
    yd_pc_t pc;
    yd_pc_t filler;
    int none[$];
    int want[$];
    $display("[%0d] eviction updates and counter saturation", cycle);
    pc = 47'h0246_8ace;
    filler = 47'h0135_7000;
    none.delete();

    // Two touched passes give 2, one untouched pass takes lines 4 and 10 to 1
    teach(pc, 3, '{4, 10}, 200_000, filler, 2);
    teach(pc, 3, none, 220_000, filler, 1);
    clear_seen();
    step(demand(pc, region_line(300_000, 3), 9, 2));
    drain();
    if (offsets_seen.size() != 0) begin
      error($sformatf("counters at 1 gave offsets%s", list_text(offsets_seen)));
    end

    // The probe takes them to 0, three touched passes to 3 and one untouched to 2
    teach(pc, 3, '{4, 10}, 240_000, filler, 3);
    teach(pc, 3, none, 260_000, filler, 1);
    clear_seen();
    step(demand(pc, region_line(301_000, 3), 9, 2));
    drain();
    want = '{1, 7};
    if (offsets_seen != want) begin
      error(
          $sformatf(
          "saturated counters gave offsets%s, expected%s", list_text(offsets_seen), list_text(want)
          ));
    end
  endtask

  // A flush makes every row read as zero and empties the table
  task automatic test_flush_rows();
    yd_pc_t pc;
    $display("[%0d] rows invalid after a flush", cycle);
    pc = 47'h0345_6780;
    step(demand(pc, region_line(31_000, 5)));
    step(demand(pc, region_line(31_000, 9)));
    drain();
    step(flush_stim());
    clear_seen();
    step(demand(pc, region_line(31_001, 5)));
    step(demand(pc, region_line(31_000, 5)));
    drain();
    if (offsets_seen.size() != 0) begin
      error($sformatf("%0d candidates after a flush", offsets_seen.size()));
    end
    // Flush in the lookup cycle of a demand and in the training cycle of another
    step(demand(pc, region_line(31_002, 5)));
    step(flush_stim());
    step(demand(pc, region_line(31_003, 5)));
    begin
      stim_t s;
      s = demand(pc, region_line(31_003, 6));
      s.flush = 1'b1;
      step(s);
    end
    step(demand(pc, region_line(31_003, 7)));
    drain();
  endtask

  // The first write to a row index zeroes that index in the other banks.
  // Rows that share an index differ in the low two bits of the trigger, so
  // the three neighbours of a taught row must still read as empty.
  task automatic test_row_index_siblings();
    yd_pc_t pc;
    yd_pc_t filler;
    int row;
    $display("[%0d] rows that share a row index with a written row", cycle);
    pc = 47'h0511_2340;
    row = model_row_of(pc_fold(pc), 9);
    // Keep the filler's rows, which span one bit pattern of P[8:5], apart
    filler = 47'h0622_0000;
    while (model_row_of(pc_fold(filler), 0) / 32 == row / 32) filler += 47'h100;
    step(flush_stim());
    teach(pc, 9, '{10, 11, 14, 20}, 33_000, filler);
    for (int t = 8; t < 12; t++) begin
      int sibling;
      sibling = model_row_of(pc_fold(pc), t);
      if (t == 9) continue;
      if (sibling / 4 != row / 4 || sibling == row) error("sibling row outside the row index");
      if (model_row_valid[sibling]) begin
        error($sformatf("sibling row %0d written before its probe", sibling));
      end
      clear_seen();
      step(demand(pc, region_line(34_000 + t, t)));
      drain();
      if (offsets_seen.size() != 0) begin
        error($sformatf("%0d candidates from sibling row %0d", offsets_seen.size(), sibling));
      end
    end
    clear_seen();
    step(demand(pc, region_line(34_100, 9)));
    drain();
    if (offsets_seen.size() == 0) error("the taught row gave no candidate");
  endtask

  // Back-to-back demands of one region and of new regions
  task automatic test_back_to_back();
    yd_pc_t pc;
    yd_pc_t filler;
    int want[$];
    $display("[%0d] back-to-back demands", cycle);
    pc = 47'h0abc_d000;
    filler = 47'h0123_4000;
    // A region opened and touched in consecutive cycles, twice, then evicted
    for (int pass = 0; pass < 2; pass++) begin
      step(demand(pc, region_line(40_000 + pass, 10)));
      step(demand(pc, region_line(40_000 + pass, 11)));
      step(demand(pc, region_line(40_000 + pass, 10)));
      step(demand(pc, region_line(40_000 + pass, 8)));
      step(demand(pc, region_line(40_000 + pass, 11)));
      for (int f = 0; f < Entries; f++) begin
        idle(2);
        step(demand(filler, region_line(41_000 + pass * 100 + f, 0)));
      end
      drain();
    end
    clear_seen();
    step(demand(pc, region_line(42_000, 10), 9));
    step(demand(pc, region_line(42_000, 11), 9));
    step(demand(pc, region_line(42_001, 10), 9));
    step(demand(pc, region_line(42_002, 10), 9));
    drain();
    want = '{1, -2, 1, -2, 1, -2};
    if (offsets_seen != want) begin
      error($sformatf("offsets%s, expected%s", list_text(offsets_seen), list_text(want)));
    end
  endtask

  // Updates that meet prediction reads in their bank fill the buffer
  task automatic test_bank_conflicts();
    yd_pc_t pc_a;
    yd_pc_t pc_b;
    longint drops_before;
    longint conflicts_before;
    int bank_a;
    int bank_b;
    $display("[%0d] bank conflicts and buffer overflow", cycle);
    pc_a   = 47'h0000_1234;
    pc_b   = 47'h0000_5678;
    bank_a = model_row_of(pc_fold(pc_a), 0) % 4;
    bank_b = model_row_of(pc_fold(pc_b), 0) % 4;
    if (bank_a == bank_b) error("test PCs share a bank");

    // Distinct rows of bank A, evicted by back-to-back allocations in bank B
    for (int i = 0; i < Entries; i++) begin
      step(demand(pc_a, region_line(50_000 + i, 4 * (i % 8))));
      idle(2);
    end
    drain();
    drops_before = update_drops_seen;
    conflicts_before = conflicts_seen;
    for (int i = 0; i < Entries; i++) begin
      step(demand(pc_b, region_line(51_000 + i, 0)));
    end
    drain();
    if (update_drops_seen != drops_before) begin
      error("update dropped without a bank conflict");
    end

    // Same PC and offset every cycle: every update waits behind a prediction
    drops_before = update_drops_seen;
    conflicts_before = conflicts_seen;
    for (int i = 0; i < 3 * Entries; i++) begin
      step(demand(pc_b, region_line(52_000 + i, 0)));
    end
    drain();
    $display("[%0d] %0d conflicts, %0d updates dropped", cycle, conflicts_seen - conflicts_before,
             update_drops_seen - drops_before);
    if (conflicts_seen == conflicts_before) error("no bank conflict seen");
    if (update_drops_seen == drops_before) error("no update overflowed the buffer");

    // Conflicts every other cycle fill the buffer but it drains in the gaps
    for (int i = 0; i < Entries; i++) begin
      step(demand(pc_b, region_line(53_000 + i, 0)));
      idle(1);
    end
    drain();
  endtask

  // A column walk at a 2 KB pitch evicts a region on every record. With one
  // column every update meets the prediction read of its own bank and the
  // buffer overflows. Four columns on the four banks give three contenders in
  // three banks each cycle, of which a prediction read and a row write block
  // at most two, so no update is dropped once the walk is under way.
  task automatic test_column_walk();
    longint drops_before;
    longint passes_before;
    int writes_before[4];
    $display("[%0d] column walk on one bank, then on four", cycle);
    for (int i = 0; i < 100; i++) step(demand(47'(8), region_line(120_000 + i, 0)));
    if (model_buffer.size() != BufferDepth) error("one column left the buffer not full");
    if (update_drops_seen == 0) error("one column dropped no update");
    // The first 32 records of the walk still evict one-column entries, so
    // measure once their updates are through
    passes_before = passes_seen;
    for (int i = 0; i < 864; i++) begin
      if (i == 64) begin
        drops_before  = update_drops_seen;
        writes_before = model_bank_writes;
      end
      step(demand(47'(8 + i % 4), region_line(130_000 + 1000 * (i % 4) + i / 4, 0)));
    end
    drain();
    $display(
        "[%0d] four columns: %0d updates dropped, %0d passed a blocked update, bank writes %0d %0d %0d %0d",
        cycle, update_drops_seen - drops_before, passes_seen - passes_before,
        model_bank_writes[0] - writes_before[0], model_bank_writes[1] - writes_before[1],
        model_bank_writes[2] - writes_before[2], model_bank_writes[3] - writes_before[3]);
    if (update_drops_seen != drops_before) error("four columns dropped an update");
    if (passes_seen == passes_before) error("no update passed a blocked one");
    for (int b = 0; b < 4; b++) begin
      if (model_bank_writes[b] - writes_before[b] < 150) error($sformatf("bank %0d starved", b));
    end
  endtask

  // Jobs of a rich pattern arriving every cycle fill the generation buffer
  task automatic test_train_drop();
    yd_pc_t pc;
    int all[$];
    longint drops_before;
    $display("[%0d] generation buffer full", cycle);
    pc = 47'h0fed_c000;
    all.delete();
    for (int i = 0; i < 32; i++) if (i != 16) all.push_back(i);
    teach(pc, 16, all, 60_000, 47'h0bbb_0000);
    drops_before = train_drops_seen;
    clear_seen();
    for (int i = 0; i < 8; i++) step(demand(pc, region_line(61_000 + i, 16), 9));
    drain();
    if (train_drops_seen == drops_before) error("no training dropped");
    $display("[%0d] %0d candidates, %0d trainings dropped", cycle, offsets_seen.size(),
             train_drops_seen - drops_before);
  endtask

  // A prediction read of the row whose update writes in the same cycle must
  // see the row as it was before that write. The update of the evicted
  // region reads its row in the cycle after the evicting lookup and writes it
  // in the next, which is the lookup cycle of the probe.
  task automatic test_predict_during_write();
    yd_pc_t pc;
    yd_pc_t filler;
    int want[$];
    longint forwards_before;
    $display("[%0d] prediction read of a row written in the same cycle", cycle);
    pc = 47'h0471_5a00;
    filler = 47'h0c0f_f000;
    step(flush_stim());
    teach(pc, 12, '{13, 9, 20}, 400_000, filler);

    // Open the region whose eviction updates the taught row, then age it
    step(demand(pc, region_line(410_000, 12)));
    drain();
    for (int f = 0; f < Entries - 1; f++) begin
      idle(2);
      step(demand(filler, region_line(411_000 + f, f % 32)));
    end
    drain();
    if (model_entry[model_oldest()].tag != model_tag(region_line(410_000, 12))) begin
      error("the taught region is not the oldest entry");
    end

    // Evict it, let its update read, and probe the row in its write cycle
    forwards_before = forwards_seen;
    clear_seen();
    step(demand(filler, region_line(412_000, 0)));
    idle(1);
    step(demand(pc, region_line(413_000, 12), 9, 2));
    drain();
    forwards_before = forwards_seen - forwards_before;
    if (forwards_before != 1) begin
      error($sformatf("%0d prediction reads met their row's write", forwards_before));
    end

    // The counters of 13, 9 and 20 stood at 2 before the write
    want = '{1, -3, 8};
    if (offsets_seen != want) begin
      error($sformatf("offsets%s, expected%s", list_text(offsets_seen), list_text(want)));
    end
  endtask

  // The engine is closed while idle, opened for a record of any engine and
  // kept open while busy. Nothing changes while it is closed, and a record
  // that does not train the engine leaves it as it was.
  task automatic test_clock_enable();
    yd_pc_t pc;
    int want[$];
    longint closed_before;
    longint gated_before;
    $display("[%0d] engine enable closed while idle and opened by records", cycle);
    pc = 47'h0345_6780;
    enable_on_record_next = 1'b1;
    force_clock_next = 1'b0;
    teach(pc, 5, '{6, 7, 3, 12}, 520_000, 47'h0777_0000);

    // Idle with the engine closed
    closed_before = closed_edges;
    gated_before  = gated_cycles;
    idle(200);
    gated_before = gated_cycles - gated_before;
    if (gated_before < 199) begin
      error($sformatf("engine closed for only %0d of 200 idle cycles", gated_before));
    end
    if (closed_edges != closed_before) error("a plain gate pulsed with the engine closed");

    // Records for other engines open the engine and must change nothing
    for (int i = 0; i < 20; i++) begin
      stim_t s;
      s = demand(pc, region_line(500_000 + i, i));
      s.train = 1'b0;
      step(s);
      if (!gate_en) error("a valid record left the engine closed");
      if (busy_o) error("a record without training made the engine busy");
      if (i % 3 == 0) idle(7);
    end

    // A learned pattern after a long idle still starts in n+3
    idle(300);
    clear_seen();
    step(demand(pc, region_line(501_000, 5), 9, 3));
    drain();
    want = '{1, 2, -2, 7};
    if (offsets_seen != want) begin
      error($sformatf("offsets after idle%s, expected%s", list_text(offsets_seen), list_text(want)
            ));
    end
    if (first_cand_cycle != lookup_cycle + 2) begin
      error($sformatf("first candidate at %0d, lookup at %0d", first_cand_cycle, lookup_cycle));
    end

    // Demands with gaps of every length up to 40 cycles
    for (int gap = 0; gap <= 40; gap++) begin
      step(demand(pc, region_line(502_000 + gap / 4, (gap * 7) % 32)));
      idle(gap);
    end
    drain();
    if (closed_edges != closed_before) error("a plain gate pulsed with the engine closed");
  endtask

  //--------------------------------------------------------------------------
  // Parity
  //--------------------------------------------------------------------------

  task automatic expect_reports(longint reports_before, int table_id, int want, string what);
    if (reports_seen[table_id] - reports_before != longint'(want)) begin
      error($sformatf("%s: %0d parity reports, expected %0d", what,
                      reports_seen[table_id] - reports_before, want));
    end
  endtask

  // Evict every open region with allocations of a filler PC
  task automatic evict_all(yd_pc_t filler, longint region_base);
    for (int f = 0; f < Entries; f++) begin
      idle(2);
      step(demand(filler, region_line(region_base + f, f % 32)));
    end
    drain();
  endtask

  task automatic test_parity_words();
    yd_pc_t pc;
    yd_pc_t filler;
    longint reports_before;
    longint flips_before;
    int want[$];
    $display("[%0d] parity of the region words", cycle);
    pc = 47'h0d1e_5000;
    filler = 47'h0e2f_6000;
    step(flush_stim());

    // A hit on a flipped word starts the region afresh from the demand's
    // line, with no candidate, and its eviction teaches the row of that line
    reports_before = reports_seen[0];
    flips_before = flips_taken[0];
    inject_armed[0] = 1'b1;
    step(demand(pc, region_line(600_000, 5)));
    idle(3);
    if (flips_taken[0] == flips_before) error("the allocation did not take the armed flip");
    clear_seen();
    step(demand(pc, region_line(600_000, 9)));
    idle(1);
    step(demand(pc, region_line(600_000, 10)));
    idle(1);
    step(demand(pc, region_line(600_000, 12)));
    drain();
    expect_reports(reports_before, 0, 1, "hit on a flipped word");
    if (offsets_seen.size() != 0) error("a flipped word made candidates");
    evict_all(filler, 601_000);
    if (model_row_valid[model_row_of(pc_fold(pc), 5)]) error("the flipped trigger taught its row");
    if (!model_row_valid[model_row_of(pc_fold(pc), 9)]) error("the fresh trigger taught no row");

    // Two passes bring lines 4 and 6 of trigger 3 to 2. A third pass that
    // touches nothing would take them to 1, but its word is flipped, so its
    // eviction sends no update and the lines stay at 2.
    teach(pc, 3, '{4, 6}, 610_000, filler, 2);
    reports_before = reports_seen[0];
    inject_armed[0] = 1'b1;
    step(demand(pc, region_line(620_000, 3)));
    evict_all(filler, 621_000);
    expect_reports(reports_before, 0, 1, "evicted flipped word");
    clear_seen();
    step(demand(pc, region_line(630_000, 3), 9, 2));
    drain();
    want = '{1, 3};
    if (offsets_seen != want) begin
      error($sformatf("after a flipped victim offsets%s, expected%s", list_text(offsets_seen),
                      list_text(want)));
    end
  endtask

  task automatic test_parity_rows();
    yd_pc_t pc;
    yd_pc_t filler;
    longint reports_before;
    longint flips_before;
    $display("[%0d] parity of the pattern rows", cycle);
    pc = 47'h0f3a_7100;
    filler = 47'h0a4b_8200;
    step(flush_stim());

    // Flip the second of two updates that bring the row's counters to 2, so
    // its prediction reads as zero
    teach(pc, 12, '{13, 9, 20}, 700_000, filler, 1);
    flips_before = flips_taken[1];
    row_target = model_row_of(pc_fold(pc), 12);
    teach(pc, 12, '{13, 9, 20}, 705_000, filler, 1);
    if (flips_taken[1] == flips_before) error("the row update did not take the armed flip");
    row_target = -1;
    clear_seen();
    step(demand(pc, region_line(710_000, 12), 9, 2));
    drain();
    if (offsets_seen.size() != 0) error("a flipped row made candidates");

    // The next update, that of the probe, reads the row as zero, rewrites it
    // and reports
    reports_before = reports_seen[1];
    teach(pc, 12, '{13, 9, 20}, 720_000, filler, 1);
    expect_reports(reports_before, 1, 1, "update of a flipped row");
    teach(pc, 12, '{13, 9, 20}, 740_000, filler, 2);
    expect_reports(reports_before, 1, 1, "rewritten row");
  endtask

  //--------------------------------------------------------------------------
  // Random traffic
  //--------------------------------------------------------------------------

  task automatic test_random(int seed, int cycles, bit with_reset);
    yd_pc_t pcs[8];
    int rate;
    $display("[%0d] random traffic, seed %0d", cycle, seed);
    void'($urandom(seed));
    for (int i = 0; i < 8; i++) pcs[i] = 47'({$urandom(), $urandom()});
    rate = $urandom_range(30, 100);
    for (int c = 0; c < cycles; c++) begin
      stim_t s;
      s = no_stim();
      if ($urandom_range(0, 99) < rate) begin
        int p;
        longint region;
        p = $urandom_range(0, 7);
        // A pool of 48 regions keeps both hits and evictions frequent
        region = 70_000 + longint'($urandom_range(0, 47));
        s = demand(
            pcs[p],
            region_line(
                region, $urandom_range(0, 31)
            ),
            $urandom_range(
                1, 9
            ),
            $urandom_range(
                0, 6
            ),
            $urandom_range(
                0, 1)
        );
        s.train = $urandom_range(0, 15) != 0;
      end
      s.flush = $urandom_range(0, 999) == 0;
      step(s);
      if (c % 1000 == 999) begin
        rate = $urandom_range(30, 100);
        force_clock_next = $urandom_range(0, 3) == 0;
        enable_on_record_next = $urandom_range(0, 3) != 0;
      end
      if (with_reset && c % 7919 == 7918) begin
        reset_mid($urandom_range(1, 3));
      end
    end
    force_clock_next = 1'b0;
    enable_on_record_next = 1'b1;
    drain();
  endtask

  // Regions that follow a footprint per PC, so patterns are learned and
  // replayed, with noise lines and several regions open at once
  task automatic test_random_patterns(int seed, int cycles);
    yd_pc_t pcs[6];
    int triggers[6];
    int lines[6][$];
    int open_pc[4];
    longint open_region[4];
    int open_next[4];
    longint next_region;
    int rate;
    longint cands_before;
    $display("[%0d] random patterned traffic, seed %0d", cycle, seed);
    void'($urandom(seed));
    cands_before = cands_seen;
    for (int p = 0; p < 6; p++) begin
      pcs[p] = 47'({$urandom(), $urandom()});
      triggers[p] = $urandom_range(0, 31);
      lines[p].delete();
      repeat ($urandom_range(
          2, 12
      )) begin
        int l;
        l = $urandom_range(0, 31);
        if (l != triggers[p]) lines[p].push_back(l);
      end
    end
    next_region = 90_000;
    for (int o = 0; o < 4; o++) open_next[o] = -1;
    rate = $urandom_range(40, 100);
    for (int c = 0; c < cycles; c++) begin
      stim_t s;
      s = no_stim();
      if ($urandom_range(0, 99) < rate) begin
        int o;
        int l;
        o = $urandom_range(0, 3);
        if (open_next[o] < 0 || open_next[o] >= lines[open_pc[o]].size()) begin
          open_pc[o] = $urandom_range(0, 5);
          open_region[o] = next_region++;
          open_next[o] = 0;
          l = triggers[open_pc[o]];
        end else begin
          l = lines[open_pc[o]][open_next[o]];
          open_next[o]++;
          if ($urandom_range(0, 9) == 0) l = $urandom_range(0, 31);
        end
        s = demand(
            pcs[open_pc[o]],
            region_line(
                open_region[o], l
            ),
            $urandom_range(
                1, 9
            ),
            $urandom_range(
                0, 6
            ),
            $urandom_range(
                0, 1)
        );
      end
      s.flush = $urandom_range(0, 4999) == 0;
      step(s);
      if (c % 1000 == 999) begin
        rate = $urandom_range(40, 100);
        force_clock_next = $urandom_range(0, 3) == 0;
        enable_on_record_next = $urandom_range(0, 3) != 0;
      end
    end
    force_clock_next = 1'b0;
    enable_on_record_next = 1'b1;
    drain();
    $display("[%0d] %0d candidates from patterned traffic", cycle, cands_seen - cands_before);
    if (cands_seen == cands_before) error("patterned traffic produced no candidate");
  endtask

  //--------------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    errors = 0;
    cands_seen = 0;
    train_drops_seen = 0;
    update_drops_seen = 0;
    conflicts_seen = 0;
    passes_seen = 0;
    forwards_seen = 0;
    record_only_cycles = 0;
    closed_edges = 0;
    enable_on_record = 1'b1;
    enable_on_record_next = 1'b1;
    model_bank_writes = '{0, 0, 0, 0};
    evictions_seen = 0;
    gated_cycles = 0;
    hold_checks = 0;
    parity_rate = 0;
    flips_taken = '{0, 0};
    reports_seen = '{0, 0};
    last_gate_closed = 1'b0;
    force_clock = 1'b0;
    force_clock_next = 1'b0;
    test_en = 1'b0;
    rst_ni = 1'b0;
    demand_i = '0;
    lookup_train_i = 1'b0;
    routed_i = '0;
    flush_i = 1'b0;
    clear_seen();
    model_reset();
    do_reset(3);

    test_scan_enable_in_reset();
    test_rows_after_reset();
    test_learn_and_order();
    test_eviction_counters();
    test_flush_rows();
    test_row_index_siblings();
    test_back_to_back();
    test_bank_conflicts();
    test_column_walk();
    test_train_drop();
    test_predict_during_write();
    test_clock_enable();
    test_parity_words();
    test_parity_rows();

    // A demand in the first cycle after a reset in mid-traffic
    $display("[%0d] reset in mid-traffic", cycle);
    for (int i = 0; i < 6; i++) step(demand(47'h0345_6780, region_line(80_000 + i, 5)));
    reset_mid(2);
    step(demand(47'h0345_6780, region_line(80_100, 5)));
    drain();

    test_random(seed, 40_000, 1'b0);
    test_random(seed + 1000, 40_000, 1'b1);
    test_random_patterns(seed + 2000, 60_000);

    // Flip words and rows at random under patterned traffic
    parity_rate = 50;
    test_random_patterns(seed + 3000, 30_000);
    parity_rate = 0;
    inject_armed = '{1'b0, 1'b0};
    drain();

    $display("spatial_engine: %0d candidates, %0d training drops, %0d update drops,", cands_seen,
             train_drops_seen, update_drops_seen);
    $display(
        "spatial_engine: %0d evictions, %0d bank or row conflicts, %0d reads past a blocked update, %0d gated cycles",
        evictions_seen, conflicts_seen, passes_seen, gated_cycles);
    $display("spatial_engine: outputs held across %0d closed-gate edges", hold_checks);
    $display("spatial_engine: %0d prediction reads of a row in its write cycle", forwards_seen);
    $display("spatial_engine: %0d cycles open for a record without training", record_only_cycles);
    if (hold_checks == 0) error("no edge with the gate closed was checked");
    if (closed_edges != 0)
      error($sformatf("%0d plain gate edges with the engine closed", closed_edges));
    if (record_only_cycles == 0) error("no cycle was open for a record without training");
    $display("spatial_engine: parity flips taken %0d and %0d, reports %0d and %0d", flips_taken[0],
             flips_taken[1], reports_seen[0], reports_seen[1]);
    if (reports_seen[0] == 0 || reports_seen[1] == 0) error("a parity table never failed");
    if (errors != 0) begin
      $display("FAIL spatial_engine: %0d errors", errors);
      $fatal(1, "spatial_engine failed");
    end
    $display("PASS spatial_engine");
    $finish;
  end

endmodule
