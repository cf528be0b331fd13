// Spatial pattern engine

`include "yd_assert.svh"

module yd_spatial_engine
  import yd_pkg::*;
(
    input logic clk_i,
    input logic clk_en_i,
    // The assertion macros also sample the reset for their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_en_i,

    // The lookup needs only the valid bit, PC hash and line of the demand, and
    // the training only the spatial route
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_demand_t demand_i,
    input logic       lookup_train_i,
    input yd_routed_t routed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       flush_i,

    output logic         cand_valid_o,
    output yd_cand_t     cand_o,
    output logic         train_drop_o,
    output logic         update_drop_o,
    output yd_activity_t activity_o,
    output logic         busy_o,

    // Parity of the region words [0] and the pattern rows [1]
    input  logic          [1:0] par_inject_i,
    output logic          [1:0] par_inject_taken_o,
    output yd_par_error_t [1:0] par_error_o
);

  // Accumulation table
  localparam int unsigned Entries = 32;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned TagW = 16;
  localparam int unsigned RegionLines = 32;
  localparam int unsigned LineW = $clog2(RegionLines);
  localparam int unsigned FootW = RegionLines - 1;
  localparam int unsigned WordW = 46;
  localparam logic [EntryW-1:0] AgeOldest = EntryW'(Entries - 1);

  // Pattern history
  localparam int unsigned Rows = 512;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned PatternW = 2 * RegionLines;

  // Generation order, +1, -1, +2, -2 and so on
  localparam int unsigned OrderW = 2 * FootW;
  localparam int unsigned OrderIdxW = $clog2(OrderW);

  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [LineW-1:0] line_pos_t;
  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    yd_pc_hash_t      pc_hash;
    line_pos_t        trigger;
    logic [FootW-1:0] footprint;
  } word_t;

  typedef struct packed {
    yd_line_t          trigger;
    logic              huge_page;
    yd_pc_hash_t       pc_hash;
    yd_level_t         level;
    yd_degree_t        left;
    logic [OrderW-1:0] order;
  } job_t;

  // Region tag of a line
  function automatic tag_t region_tag(logic [YD_LINE_W-1:LineW] region);
    return region[20:5] ^ region[36:21] ^ {3'b000, region[49:37]};
  endfunction

  // Pattern row of a PC hash and trigger offset
  function automatic row_t pattern_row(yd_pc_hash_t pc_hash, line_pos_t offset);
    return pc_hash[RowW-1:0] ^ {pc_hash[YD_PC_HASH_W-1], 3'b000, offset};
  endfunction

  // Check that the order names every entry once
  function automatic logic order_is_complete(entry_idx_t [Entries-1:0] order);
    logic [Entries-1:0] seen;
    seen = '0;
    for (int unsigned p = 0; p < Entries; p++) begin
      seen[order[p]] = 1'b1;
    end
    return &seen;
  endfunction

  // Footprint of all 32 lines from a word
  function automatic logic [RegionLines-1:0] expand_footprint(logic [FootW-1:0] footprint,
                                                              line_pos_t trigger);
    logic [RegionLines-1:0] below;
    logic [RegionLines-1:0] above;
    logic [RegionLines-1:0] full;
    below = {1'b0, footprint};
    above = {footprint, 1'b0};
    for (int unsigned i = 0; i < RegionLines; i++) begin
      if (i < 32'(trigger)) begin
        full[i] = below[i];
      end else if (i == 32'(trigger)) begin
        full[i] = 1'b1;
      end else begin
        full[i] = above[i];
      end
    end
    return full;
  endfunction

  // Accumulation table state
  logic          [      Entries-1:0]               entry_valid_q;
  tag_t          [      Entries-1:0]               entry_tag_q;
  logic          [      Entries-1:0]               entry_write;
  logic          [      Entries-1:0]               entry_clk_en;
  logic          [      Entries-1:0]               entry_clk;

  // Recency order, most recent entry first
  entry_idx_t    [      Entries-1:0]               order_q;
  logic          [      Entries-1:0]               order_match;
  logic          [      Entries-1:0]               order_at_or_after;
  logic          [      Entries-1:0]               order_write;
  logic          [      Entries-1:0]               order_clk_en;
  logic          [      Entries-1:0]               order_clk;

  // Lookup stage (n+1)
  logic                                            lookup;
  tag_t                                            lookup_tag;
  row_t                                            lookup_row;
  logic          [      Entries-1:0]               lookup_match;
  logic                                            lookup_hit;
  entry_idx_t                                      lookup_hit_entry;
  entry_idx_t                                      oldest_entry;
  entry_idx_t                                      next_oldest_entry;
  logic                                            touch_oldest;
  entry_idx_t                                      lookup_entry;
  logic                                            lookup_q;
  logic                                            hit_q;
  entry_idx_t                                      entry_q;
  tag_t                                            lookup_tag_q;
  line_pos_t                                       lookup_offset_q;

  // Accumulation words
  logic          [        WordW-1:0]               word_read_data;
  logic                                            word_read_error;
  logic                                            word_forward;
  logic                                            word_fails;
  logic                                            word_inject;
  word_t                                           word;
  logic                                            word_write;
  word_t                                           word_write_data;
  logic                                            word_write_q;
  entry_idx_t                                      word_entry_q;
  word_t                                           word_q;

  // Training stage (n+2)
  yd_eng_route_t                                   route;
  logic                                            train;
  yd_line_t                                        line;
  line_pos_t                                       offset;
  tag_t                                            train_tag;
  logic                                            take;
  logic                                            allocate;
  logic                                            evict;
  logic          [  RegionLines-1:0]               offset_onehot;
  logic          [        FootW-1:0]               footprint_bit;
  logic          [  RegionLines-1:0]               footprint_full;
  logic                                            footprint_set;
  entry_idx_t                                      touch_age;

  // Prediction
  logic          [     PatternW-1:0]               predict_data;
  logic          [  RegionLines-1:0]               predict_mask;
  logic          [2*RegionLines-1:0]               predict_shift;
  logic          [       OrderW-1:0]               predict_order;
  logic                                            makes_job;
  job_t                                            job;
  logic                                            launch;
  logic                                            drop;

  // Pattern update
  logic                                            arrive;
  row_t                                            arrive_row;
  logic                                            issue_on_hit;
  logic                                            issue_on_miss;
  logic                                            pattern_write;
  logic                                            pattern_busy;
  yd_activity_t                                    activity_base;

  // Generator
  logic                                            cur_valid_q;
  logic                                            cur_valid_d;
  job_t                                            cur_q;
  yd_line_t                                        cur_trigger_q;
  logic                                            cur_huge_q;
  yd_pc_hash_t                                     cur_pc_hash_q;
  yd_level_t                                       cur_level_q;
  yd_degree_t                                      cur_left_q;
  logic          [       OrderW-1:0]               cur_order_q;
  job_t                                            cur_d;
  logic                                            cur_load;
  logic                                            cur_clk_en;
  logic                                            cur_clk;
  logic                                            wait_valid_q;
  logic                                            wait_valid_d;
  job_t                                            wait_q;
  logic                                            wait_clk_en;
  logic                                            wait_clk;
  logic          [       OrderW-1:0]               cur_rest;
  logic          [       OrderW-1:0]               cur_lowest;
  logic          [    OrderIdxW-1:0]               cur_index;
  logic                                            cur_last;
  yd_offset_t                                      cur_offset;

  // Engine flops without a group enable
  logic plain_clk;

  yd_clock_gate u_plain_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (plain_clk)
  );

  // Take the oldest entry and the one behind it from the end of the order
  assign oldest_entry = order_q[Entries-1];
  assign next_oldest_entry = order_q[Entries-2];

  // Decode the routed demand in n+2
  assign route = routed_i.route.eng[YD_ENG_SPATIAL];
  assign train = routed_i.demand.valid && route.train;
  assign line = routed_i.demand.line;

  // Take the tag and offset of the training from its lookup, to keep the
  // routed inputs off the path into the drop decision
  assign offset = lookup_offset_q;
  assign train_tag = lookup_tag_q;

  // Look up the region in n+1 against the table as this cycle's training
  // leaves it. A flush in this cycle empties the table first.
  assign lookup = demand_i.valid && lookup_train_i;
  assign lookup_tag = region_tag(demand_i.line[YD_LINE_W-1:LineW]);
  assign lookup_row = pattern_row(demand_i.pc_hash, demand_i.line[LineW-1:0]);

  always_comb begin
    lookup_hit_entry = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      lookup_match[i] = entry_valid_q[i] && (entry_tag_q[i] == lookup_tag);
      if (allocate && (entry_q == entry_idx_t'(i))) begin
        lookup_match[i] = (train_tag == lookup_tag);
      end
      if (flush_i) begin
        lookup_match[i] = 1'b0;
      end
      if (lookup_match[i]) begin
        lookup_hit_entry = entry_idx_t'(i);
      end
    end
  end

  assign lookup_hit = |lookup_match;

  // Find the touched entry in the order. Its position is its age.
  always_comb begin
    touch_age = '0;
    for (int unsigned p = 0; p < Entries; p++) begin
      order_match[p] = (order_q[p] == entry_q);
      if (order_match[p]) begin
        touch_age = entry_idx_t'(p);
      end
    end
    order_at_or_after[Entries-1] = order_match[Entries-1];
    for (int p = int'(Entries) - 2; p >= 0; p--) begin
      order_at_or_after[p] = order_at_or_after[p+1] || order_match[p];
    end
  end

  // Pick the victim the order will name after this cycle's touch
  assign touch_oldest = take && order_match[Entries-1];
  assign lookup_entry = lookup_hit ? lookup_hit_entry :
      (touch_oldest ? next_oldest_entry : oldest_entry);

  always_ff @(posedge plain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= lookup;
    end
  end

  always_ff @(posedge plain_clk) begin
    hit_q <= lookup_hit;
    entry_q <= lookup_entry;
    lookup_tag_q <= lookup_tag;
    lookup_offset_q <= demand_i.line[LineW-1:0];
  end

  // Read the hit or victim word in n+1
  yd_ram_1r1w #(
      .DEPTH (Entries),
      .WIDTH (WordW),
      .PARITY(1'b1)
  ) u_words (
      .clk_i      (clk_i),
      .rd_en_i    (lookup),
      .rd_addr_i  (lookup_entry),
      .rd_data_o  (word_read_data),
      .rd_error_o (word_read_error),
      .wr_en_i    (word_write),
      .wr_addr_i  (entry_q),
      .wr_data_i  (word_write_data),
      .wr_inject_i(word_inject)
  );

  // Forward the word written in the cycle of the read
  assign word_forward = word_write_q && (word_entry_q == entry_q);
  assign word = word_forward ? word_q : word_t'(word_read_data);

  // A valid entry whose macro word fails is allocated again in place. A hit
  // starts a fresh word and makes no job, and a victim sends no update.
  assign word_fails = take && entry_valid_q[entry_q] && !word_forward && word_read_error;

  // Train in n+2 unless the generation buffer is full
  assign allocate = take && !hit_q;
  assign evict = allocate && entry_valid_q[entry_q];
  assign launch = take && makes_job;
  assign drop = makes_job && cur_valid_q && !cur_last && wait_valid_q;
  assign take = train && !drop;

  // Locate the demand's line in the footprint
  always_comb begin
    offset_onehot = '0;
    offset_onehot[offset] = 1'b1;
    for (int unsigned j = 0; j < FootW; j++) begin
      footprint_bit[j] = (j < 32'(word.trigger)) ? offset_onehot[j] : offset_onehot[j+1];
    end
  end

  assign footprint_full = expand_footprint(word.footprint, word.trigger);
  assign footprint_set  = |(footprint_full & offset_onehot);

  // Write a new footprint bit on a hit, a fresh word on an allocation
  always_comb begin
    word_write = 1'b0;
    word_write_data = word;
    if (allocate || word_fails) begin
      word_write = 1'b1;
      word_write_data.pc_hash = routed_i.demand.pc_hash;
      word_write_data.trigger = offset;
      word_write_data.footprint = '0;
    end else if (take && !footprint_set) begin
      word_write = 1'b1;
      word_write_data.footprint = word.footprint | footprint_bit;
    end
  end

  always_ff @(posedge plain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      word_write_q <= 1'b0;
    end else begin
      word_write_q <= word_write;
    end
  end

  always_ff @(posedge plain_clk) begin
    word_entry_q <= entry_q;
    word_q <= word_write_data;
  end

  // Clock each entry at its allocation and at a flush. A flush clears the
  // valid bit, which wins over an allocation in the same cycle, and leaves a
  // tag that is never compared. The gates of reset flops also open in reset,
  // so that the flops see a clock edge in reset even when the reset is low
  // from the start of simulation.
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic valid_q;
    tag_t tag_q;

    assign entry_write[i] = (allocate && (entry_q == entry_idx_t'(i))) || flush_i || !rst_ni;
    assign entry_clk_en[i] = clk_en_i && entry_write[i];

    yd_clock_gate u_entry_gate (
        .clk_i    (clk_i),
        .en_i     (entry_clk_en[i]),
        .test_en_i(test_en_i),
        .clk_o    (entry_clk[i])
    );

    always_ff @(posedge entry_clk[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= !flush_i;
      end
    end

    always_ff @(posedge entry_clk[i]) begin
      tag_q <= train_tag;
    end

    assign entry_valid_q[i] = valid_q;
    assign entry_tag_q[i]   = tag_q;

    `YD_ASSERT(entry_hold,
               !$past(entry_clk_en[i]) && !$past(test_en_i) |->
               {entry_valid_q[i], entry_tag_q[i]} == $past({entry_valid_q[i], entry_tag_q[i]}))
  end

  // Move the touched entry to the front. Every position up to its old one
  // takes the entry in front of it, so a position's gate opens exactly when
  // it changes and needs no hold multiplexer.
  for (genvar p = 0; p < Entries; p++) begin : g_order
    entry_idx_t position_q;

    assign order_write[p] = (take && order_at_or_after[p]) || !rst_ni;
    assign order_clk_en[p] = clk_en_i && order_write[p];

    yd_clock_gate u_order_gate (
        .clk_i    (clk_i),
        .en_i     (order_clk_en[p]),
        .test_en_i(test_en_i),
        .clk_o    (order_clk[p])
    );

    // Reset gives entry i the age 31 - i
    if (p == 0) begin : g_front
      always_ff @(posedge order_clk[p] or negedge rst_ni) begin
        if (!rst_ni) begin
          position_q <= AgeOldest;
        end else begin
          position_q <= entry_q;
        end
      end
    end else begin : g_behind
      always_ff @(posedge order_clk[p] or negedge rst_ni) begin
        if (!rst_ni) begin
          position_q <= AgeOldest - entry_idx_t'(p);
        end else begin
          position_q <= order_q[p-1];
        end
      end
    end

    assign order_q[p] = position_q;

    `YD_ASSERT(order_hold,
               !$past(order_clk_en[p]) && !$past(test_en_i) |-> order_q[p] == $past(order_q[p]))
  end

  // Take the lines whose counter is 2 or more, leaving out the trigger
  always_comb begin
    for (int unsigned i = 0; i < RegionLines; i++) begin
      predict_mask[i] = predict_data[2*i+1] && !offset_onehot[i];
    end
  end

  // Interleave the lines above and below the trigger, nearest first
  assign predict_shift = {predict_mask, {RegionLines{1'b0}}} >> offset;

  always_comb begin
    for (int unsigned k = 1; k <= FootW; k++) begin
      predict_order[2*(k-1)]   = predict_shift[RegionLines+k];
      predict_order[2*(k-1)+1] = predict_shift[RegionLines-k];
    end
  end

  // The order holds the same lines as the mask, so test the mask, which is
  // ready before the shift
  assign makes_job = train && !hit_q && (predict_mask != '0);

  always_comb begin
    job.trigger = line;
    job.huge_page = routed_i.demand.huge;
    job.pc_hash = routed_i.demand.pc_hash;
    job.level = route.level;
    job.left = route.degree;
    job.order = predict_order;
  end

  assign train_drop_o = train && drop;

  // Form the update of an evicted entry
  assign arrive = evict && !word_fails;
  assign arrive_row = pattern_row(word.pc_hash, word.trigger);

  // Read predictions and apply updates in the pattern history
  yd_spatial_pattern #(
      .Rows       (Rows),
      .RegionLines(RegionLines)
  ) u_pattern (
      .clk_i             (clk_i),
      .clk_en_i          (clk_en_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .flush_i           (flush_i),
      .lookup_i          (lookup),
      .lookup_hit_i      (lookup_hit),
      .lookup_row_i      (lookup_row),
      .arrive_i          (arrive),
      .arrive_row_i      (arrive_row),
      .arrive_footprint_i(footprint_full),
      .predict_data_o    (predict_data),
      .issue_on_hit_o    (issue_on_hit),
      .issue_on_miss_o   (issue_on_miss),
      .update_drop_o     (update_drop_o),
      .write_o           (pattern_write),
      .busy_o            (pattern_busy),
      .par_inject_i      (par_inject_i[1]),
      .par_inject_taken_o(par_inject_taken_o[1]),
      .par_error_o       (par_error_o[1])
  );

  // Flip the parity of the next word write while armed, and report a
  // failing word with its rewrite
  assign word_inject = par_inject_i[0] && word_write;
  assign par_inject_taken_o[0] = word_inject;

  always_comb begin
    par_error_o[0] = '0;
    par_error_o[0].valid = word_fails;
    par_error_o[0].table_id = YD_PAR_SPATIAL_WORDS;
    par_error_o[0].index = YD_PAR_INDEX_W'(entry_q);
  end

  // Push the lowest set bit of the current job's order each cycle
  assign cur_rest   = cur_q.order & (cur_q.order - 1'b1);
  assign cur_lowest = cur_q.order ^ cur_rest;
  assign cur_last   = cur_valid_q && ((cur_q.left == 1) || (cur_rest == '0));

  always_comb begin
    cur_index = '0;
    for (int unsigned j = 0; j < OrderW; j++) begin
      if (cur_lowest[j]) begin
        cur_index = OrderIdxW'(j);
      end
    end
  end

  always_comb begin
    yd_offset_t distance;
    distance   = yd_offset_t'(cur_index[OrderIdxW-1:1]) + 1'b1;
    cur_offset = cur_index[0] ? -distance : distance;
  end

  // Advance the current job, then the waiting one, then a new one
  assign cur_load = !cur_valid_q || cur_last;

  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_d = cur_q;
    wait_valid_d = wait_valid_q;
    if (!cur_load) begin
      cur_d.order = cur_rest;
      cur_d.left  = cur_q.left - 1'b1;
      if (launch) begin
        wait_valid_d = 1'b1;
      end
    end else if (cur_valid_q && wait_valid_q) begin
      cur_d = wait_q;
      wait_valid_d = launch;
    end else begin
      cur_valid_d = launch;
      cur_d = job;
    end
  end

  always_ff @(posedge plain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      wait_valid_q <= 1'b0;
    end else begin
      cur_valid_q  <= cur_valid_d;
      wait_valid_q <= wait_valid_d;
    end
  end

  // Clock the order and the count every cycle, the other job fields only
  // when a job is loaded
  assign cur_clk_en = clk_en_i && cur_load;

  yd_clock_gate u_cur_gate (
      .clk_i    (clk_i),
      .en_i     (cur_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (cur_clk)
  );

  always_ff @(posedge plain_clk) begin
    cur_left_q  <= cur_d.left;
    cur_order_q <= cur_d.order;
  end

  always_ff @(posedge cur_clk) begin
    cur_trigger_q <= cur_d.trigger;
    cur_huge_q    <= cur_d.huge_page;
    cur_pc_hash_q <= cur_d.pc_hash;
    cur_level_q   <= cur_d.level;
  end

  always_comb begin
    cur_q.trigger   = cur_trigger_q;
    cur_q.huge_page = cur_huge_q;
    cur_q.pc_hash   = cur_pc_hash_q;
    cur_q.level     = cur_level_q;
    cur_q.left      = cur_left_q;
    cur_q.order     = cur_order_q;
  end

  // Write the waiting job at each launch. A launch that does not wait leaves
  // the waiting slot invalid, so its contents are unused.
  assign wait_clk_en = clk_en_i && launch;

  yd_clock_gate u_wait_gate (
      .clk_i    (clk_i),
      .en_i     (wait_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (wait_clk)
  );

  always_ff @(posedge wait_clk) begin
    wait_q <= job;
  end

  // Drive the candidate from the current job
  assign cand_valid_o = cur_valid_q;

  always_comb begin
    cand_o.trigger = cur_q.trigger;
    cand_o.offset = cur_offset;
    cand_o.huge = cur_q.huge_page;
    cand_o.engine = YD_ENG_SPATIAL;
    cand_o.pc_hash = cur_q.pc_hash;
    cand_o.level = cur_q.level;
  end

  // Count table reads and writes. A prediction read and an update read never
  // share a bank, so the two read enables stand for the four bank reads. A
  // miss of a lookup adds its prediction read.
  assign activity_base = yd_activity_t'(lookup) + yd_activity_t'(word_write) +
      yd_activity_t'(pattern_write);
  assign activity_o = lookup_hit ? activity_base + yd_activity_t'(issue_on_hit) :
      activity_base + yd_activity_t'(lookup) + yd_activity_t'(issue_on_miss);

  assign busy_o = lookup_q || word_write_q || cur_valid_q || wait_valid_q ||
      pattern_busy;

  // The flush controller counts quiet cycles on busy_o. With busy_o low and no
  // lookup or training in this engine cycle or the one before, the engine
  // must present no candidate, access no table and move no pattern update.
  `YD_ASSERT(quiet_when_not_busy,
             !busy_o && !lookup && !$past(lookup) && !train && !$past(train) |->
             !cand_valid_o && (activity_o == '0) && !train_drop_o && !update_drop_o &&
             !arrive && !(lookup_hit ? issue_on_hit : issue_on_miss) && !pattern_write &&
             !word_write)

  // Plain flops hold while the engine is closed
  `YD_ASSERT(plain_hold,
             !$past(clk_en_i) && !$past(test_en_i) |->
             {lookup_q, hit_q, entry_q, lookup_tag_q, lookup_offset_q, word_write_q, word_entry_q,
              word_q, cur_valid_q, wait_valid_q, cur_left_q, cur_order_q} ==
             $past({lookup_q, hit_q, entry_q, lookup_tag_q, lookup_offset_q, word_write_q,
                    word_entry_q, word_q, cur_valid_q, wait_valid_q, cur_left_q, cur_order_q}))

  // The word table runs on the free clock, so it must stay idle while the
  // engine is closed
  `YD_ASSERT_NEVER(words_idle_when_closed, !clk_en_i && (lookup || word_write))

  // Lookup and training order
  `YD_ASSERT(train_after_lookup, train |-> lookup_q)
  `YD_ASSERT(train_same_line, train |-> line == $past(demand_i.line))
  `YD_ASSERT(train_same_hash, train |-> routed_i.demand.pc_hash == $past(demand_i.pc_hash))
  `YD_ASSERT(degree_in_range,
             train |-> (route.degree != '0) && (route.degree <= yd_degree_t'(YD_MAX_DEGREE)))
  `YD_ASSERT_NEVER(drop_without_train, train_drop_o && !train)
  `YD_ASSERT_NEVER(update_drop_without_evict, update_drop_o && !arrive)

  // Table invariants
  `YD_ASSERT_ONEHOT0(MatchOneHot, lookup_match)
  `YD_ASSERT(order_complete, order_is_complete(order_q))
  `YD_ASSERT(touched_entry_found, take |-> $onehot(order_match))
  `YD_ASSERT(hit_valid, train && hit_q |-> entry_valid_q[entry_q])
  `YD_ASSERT(victim_oldest, allocate |-> touch_age == AgeOldest)
  `YD_ASSERT(hit_word_known, take && hit_q |-> !$isunknown(word))
  `YD_ASSERT(evict_word_known, evict |-> !$isunknown(word))

  // Generation buffer
  `YD_ASSERT(cur_hold,
             !$past(cur_clk_en) && !$past(test_en_i) |->
             {cur_q.trigger, cur_q.huge_page, cur_q.pc_hash, cur_q.level} ==
             $past({cur_q.trigger, cur_q.huge_page, cur_q.pc_hash, cur_q.level}))
  `YD_ASSERT(wait_hold, !$past(wait_clk_en) && !$past(test_en_i) |-> wait_q == $past(wait_q))
  `YD_ASSERT(wait_behind_current, wait_valid_q |-> cur_valid_q)
  `YD_ASSERT(current_not_empty, cur_valid_q |-> (cur_q.order != '0) && (cur_q.left != '0))
  `YD_ASSERT(wait_not_empty, wait_valid_q |-> (wait_q.order != '0) && (wait_q.left != '0))
  `YD_ASSERT_NEVER(wait_overwrite, launch && wait_valid_q && cur_valid_q && !cur_last)

  // Candidate output
  `YD_ASSERT_KNOWN(cand_valid_known, cand_valid_o)
  `YD_ASSERT(cand_known, cand_valid_o |-> !$isunknown(cand_o))
  `YD_ASSERT(
      cand_in_region,
      cand_valid_o |-> (yd_offset_t'(cand_o.trigger[LineW-1:0]) + cand_o.offset) inside {[0 : RegionLines - 1]})
  `YD_ASSERT(cand_offset_non_zero, cand_valid_o |-> cand_o.offset != '0)
  `YD_ASSERT(activity_in_range, activity_o <= yd_activity_t'(5))

  // A failing word is never used and is rewritten fresh
  `YD_ASSERT(failed_word_rewritten,
             word_fails |-> word_write && (word_write_data.footprint == '0) &&
             (word_write_data.trigger == offset))
  `YD_ASSERT_NEVER(failed_word_sent, word_fails && arrive)
  `YD_ASSERT_NEVER(failed_hit_makes_job, word_fails && hit_q && makes_job)
  `YD_ASSERT(words_taken_when_armed, par_inject_taken_o[0] |-> par_inject_i[0])
  `YD_ASSERT_KNOWN(report_known, {par_error_o[0].valid, par_error_o[1].valid, par_inject_taken_o})

  `YD_COVER(cover_hit_word_fails, word_fails && hit_q)
  `YD_COVER(cover_victim_word_fails, word_fails && !hit_q)
  `YD_COVER(cover_drop, train_drop_o)
  `YD_COVER(cover_update_drop, update_drop_o)
  `YD_COVER(cover_word_forward, take && word_write_q && (word_entry_q == entry_q))

endmodule
