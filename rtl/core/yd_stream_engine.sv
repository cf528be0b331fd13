// Stream engine

`include "yd_assert.svh"

module yd_stream_engine
  import yd_pkg::*;
(
    input logic clk_i,
    input logic clk_en_i,
    // The assertion macros also sample the reset for their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Scan mode opens the storage clock gates.
    input logic test_en_i,

    // The lookup in n+1 needs only the line and page size, and n+2 has no
    // use for the PC, the access fields or the allocation entry index
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_demand_t demand_i,
    input logic       lookup_train_i,
    input yd_routed_t routed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       flush_i,

    output logic         cand_valid_o,
    output yd_cand_t     cand_o,
    output logic         train_drop_o,
    output yd_degree_t   page_cut_o,
    output yd_activity_t activity_o,
    output logic         busy_o,

    // Parity of the tracker words
    input  logic          par_inject_i,
    output logic          par_inject_taken_o,
    output yd_par_error_t par_error_o
);

  // Engine clock of the flops that load on every engine cycle. The group
  // gates below also take the free clock, with clk_en_i in their enables, so
  // the tree has one gate level.
  logic engine_clk;

  yd_clock_gate u_engine_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (engine_clk)
  );

  // Tracker table geometry and word fields
  localparam int unsigned Trackers = 32;
  localparam int unsigned IndexW = $clog2(Trackers);
  localparam int unsigned TagW = 16;
  localparam int unsigned PosW = YD_PAGE_2M_LINE_BITS;
  localparam int unsigned DeltaW = PosW + 1;
  localparam int unsigned RunW = 2;
  localparam int unsigned AheadW = YD_DEGREE_W;
  localparam int unsigned WordW = PosW + RunW + 1 + AheadW;
  localparam int unsigned RegionW = YD_LINE_W - YD_PAGE_4K_LINE_BITS;
  localparam int unsigned FoldW = 3 * TagW;
  localparam logic [RunW-1:0] RunTrained = 2'd2;
  localparam yd_degree_t MaxDegree = yd_degree_t'(YD_MAX_DEGREE);

  // Generation buffer: one job being pushed plus the waiting jobs
  localparam int unsigned WaitDepth = 3;
  localparam int unsigned WaitPtrW = $clog2(WaitDepth);
  localparam int unsigned WaitCountW = $clog2(WaitDepth + 1);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [PosW-1:0] pos_t;

  typedef struct packed {
    pos_t              last;
    logic [RunW-1:0]   run;
    logic              down;
    logic [AheadW-1:0] ahead;
  } word_t;

  // A job's next is the distance of the candidate it pushes next, and its
  // last that of its final candidate.
  typedef struct packed {
    yd_line_t    trigger;
    logic        huge_page;
    yd_pc_hash_t pc_hash;
    yd_level_t   level;
    logic        down;
    yd_degree_t  last;
  } job_info_t;

  typedef struct packed {
    job_info_t  info;
    yd_degree_t next;
  } job_t;

  // Tracker flops
  logic           [  Trackers-1:0] valid_q;
  logic           [  Trackers-1:0] valid_d;
  logic           [  Trackers-1:0] huge_q;
  tag_t           [  Trackers-1:0] tag_q;
  logic           [  Trackers-1:0] tracker_load;
  logic           [  Trackers-1:0] tracker_gate_en;
  logic           [  Trackers-1:0] tracker_clk;
  logic           [  Trackers-1:0] victim_hot;
  logic           [  Trackers-1:0] victim_hot_q;
  logic           [  Trackers-1:0] victim_hot_d;
  index_t         [  Trackers-1:0] order_q;
  index_t         [  Trackers-1:0] order_d;
  logic           [  Trackers-1:0] order_match;
  logic           [  Trackers-1:0] order_shift;

  // Lookup stage (n+1)
  logic                            read_en;
  tag_t                            lookup_tag;
  logic           [  Trackers-1:0] lookup_match;
  logic                            lookup_hit;
  index_t                          lookup_index;
  logic                            read_q;
  logic                            lookup_hit_q;
  index_t                          lookup_index_q;
  logic           [     WordW-1:0] read_data;
  logic                            read_error;

  // Train stage (n+2)
  yd_eng_route_t                   route;
  logic                            train;
  yd_line_t                        line;
  logic                            huge_page;
  tag_t                            tag;
  pos_t                            pos;
  logic                            alloc_same;
  logic                            alloc_moved;
  logic                            hit;
  index_t                          hit_index;
  logic                            forward_new;
  logic                            forward_old;
  word_t                           word;
  logic                            word_fails;
  logic                            word_hit;
  logic                            any_invalid;
  index_t                          first_invalid;
  index_t                          victim;
  index_t                          select;

  // Move and frontier
  logic           [    DeltaW-1:0] delta;
  logic                            move;
  logic                            move_down;
  pos_t                            distance;
  logic                            continuing;
  logic           [      RunW-1:0] run_new;
  logic                            generate_ok;
  yd_degree_t                      base;
  yd_page_clamp_t                  clamp;
  yd_degree_t                      far_end;
  yd_degree_t                      page_cut_q;
  word_t                           word_new;

  // New job
  logic                            job_valid;
  job_t                            job;
  logic                            drop;
  logic                            take;
  logic                            launch;
  logic                            allocate;

  // Allocation seen by the next lookup
  logic                            alloc_valid_q;
  index_t                          alloc_index_q;
  logic                            same_region;
  logic                            same_region_q;

  // Word write and forwarding
  logic                            write_valid_q;
  index_t                          write_index_q;
  word_t                           write_word_q;
  logic                            write_error_q;
  logic                            word_inject;
  logic                            retire_valid_q;
  index_t                          retire_index_q;
  word_t                           retire_word_q;

  // Generator
  logic                            cur_valid_q;
  logic                            cur_valid_d;
  job_t                            cur_q;
  job_t                            cur_d;
  logic                            cur_last;
  job_info_t                       info_d;
  job_info_t                       info_q;
  logic                            info_load;
  logic                            info_gate_en;
  logic                            info_clk;
  yd_degree_t                      next_q;
  job_t           [ WaitDepth-1:0] wait_q;
  logic           [ WaitDepth-1:0] wait_load;
  logic           [ WaitDepth-1:0] wait_gate_en;
  logic           [ WaitDepth-1:0] wait_clk;
  logic           [  WaitPtrW-1:0] wait_head_q;
  logic           [  WaitPtrW-1:0] wait_tail_q;
  logic           [WaitCountW-1:0] wait_count_q;
  logic                            wait_empty;
  logic                            wait_full;
  logic                            wait_push;
  logic                            wait_pop;

  // Fold the region number of a line into its tag. The position bits are not
  // part of the region.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tag_t region_tag(yd_line_t addr, logic huge);
    logic [RegionW-1:0] region;
    logic [  FoldW-1:0] padded;
    region = huge ? RegionW'(addr[YD_LINE_W-1:YD_PAGE_2M_LINE_BITS]) :
        addr[YD_LINE_W-1:YD_PAGE_4K_LINE_BITS];
    padded = FoldW'(region);
    return padded[TagW-1:0] ^ padded[2*TagW-1:TagW] ^ padded[3*TagW-1:2*TagW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare every tag in n+1
  assign read_en = demand_i.valid && lookup_train_i;
  assign lookup_tag = region_tag(demand_i.line, demand_i.huge);

  always_comb begin
    for (int unsigned i = 0; i < Trackers; i++) begin
      lookup_match[i] = valid_q[i] && (huge_q[i] == demand_i.huge) && (tag_q[i] == lookup_tag);
    end
  end

  always_comb begin
    lookup_index = '0;
    for (int unsigned i = 0; i < Trackers; i++) begin
      lookup_index |= lookup_match[i] ? index_t'(i) : '0;
    end
  end

  assign lookup_hit  = |lookup_match;

  // Compare the region with the one that may be allocated in this cycle
  assign same_region = (lookup_tag == tag) && (demand_i.huge == huge_page);

  // Register the lookup, which a flush in the same cycle turns into a miss
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      lookup_hit_q <= 1'b0;
      same_region_q <= 1'b0;
      lookup_index_q <= '0;
    end else begin
      read_q <= read_en;
      lookup_hit_q <= read_en && lookup_hit && !flush_i;
      lookup_index_q <= lookup_index;
      same_region_q <= same_region;
    end
  end

  yd_ram_1r1w #(
      .DEPTH (Trackers),
      .WIDTH (WordW),
      .PARITY(1'b1)
  ) u_words (
      .clk_i      (clk_i),
      .rd_en_i    (read_en),
      .rd_addr_i  (lookup_index),
      .rd_data_o  (read_data),
      .rd_error_o (read_error),
      .wr_en_i    (write_valid_q),
      .wr_addr_i  (write_index_q),
      .wr_data_i  (write_word_q),
      .wr_inject_i(word_inject)
  );

  // Decode the routed demand in n+2
  assign route = routed_i.route.eng[YD_ENG_STREAM];
  assign train = routed_i.demand.valid && route.train;
  assign line = routed_i.demand.line;
  assign huge_page = routed_i.demand.huge;
  assign tag = region_tag(line, huge_page);
  assign pos = huge_page ? line[PosW-1:0] : PosW'(line[YD_PAGE_4K_LINE_BITS-1:0]);

  // Correct the hit for the allocation the n+1 compare missed
  assign alloc_same = alloc_valid_q && same_region_q;
  assign alloc_moved = alloc_valid_q && (alloc_index_q == lookup_index_q);
  assign hit = alloc_same || (lookup_hit_q && !alloc_moved);
  assign hit_index = alloc_same ? alloc_index_q : lookup_index_q;

  // Forward the two writes the RAM read could not see, the newer first
  assign forward_new = write_valid_q && (write_index_q == hit_index);
  assign forward_old = retire_valid_q && (retire_index_q == hit_index);

  always_comb begin
    if (forward_new) begin
      word = write_word_q;
    end else if (forward_old) begin
      word = retire_word_q;
    end else begin
      word = word_t'(read_data);
    end
  end

  // Take a hit whose macro word fails as a new allocation of the same
  // tracker. Its tag stays, and the fresh word rewrites the failing one.
  assign word_fails = hit && !forward_new && !forward_old && read_error;
  assign word_hit = hit && !word_fails;

  // Pick the victim, the lowest invalid tracker ahead of the LRU one
  assign any_invalid = !(&valid_q);

  always_comb begin
    first_invalid = '0;
    for (int i = Trackers - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        first_invalid = index_t'(i);
      end
    end
  end

  assign victim = any_invalid ? first_invalid : order_q[Trackers-1];
  assign select = hit ? hit_index : victim;

  // Measure the move against the last line
  assign delta = {1'b0, pos} - {1'b0, word.last};
  assign move = (delta != '0);
  assign move_down = delta[DeltaW-1];
  assign distance = move_down ? PosW'(-delta) : PosW'(delta);
  assign continuing = (word.run == RunTrained) && (word.down == move_down);

  always_comb begin
    if (word.run == '0) begin
      run_new = 2'd1;
    end else if (word.down == move_down) begin
      run_new = RunTrained;
    end else begin
      run_new = 2'd1;
    end
  end

  assign generate_ok = word_hit && move && (run_new == RunTrained);
  assign base = (continuing && (pos_t'(word.ahead) > distance)) ?
      word.ahead - yd_degree_t'(distance) : '0;

  // Stop the frontier at the page edge
  assign clamp = page_clamp(line, huge_page, move_down, YD_STEP_W'(1), route.degree, base);
  assign far_end = clamp.reach;

  // Build the trained word
  always_comb begin
    word_new = '0;
    word_new.last = pos;
    if (word_hit) begin
      word_new.run  = run_new;
      word_new.down = move_down;
      if (generate_ok) begin
        word_new.ahead = (far_end > base) ? far_end : base;
      end
    end
  end

  // Size the new job
  assign job_valid = train && generate_ok && (far_end > base);

  always_comb begin
    job.info.trigger = line;
    job.info.huge_page = huge_page;
    job.info.pc_hash = routed_i.demand.pc_hash;
    job.info.level = route.level;
    job.info.down = move_down;
    job.info.last = far_end;
    job.next = base + 1'b1;
  end

  // Drop a training whose job finds every buffer slot taken
  assign cur_last = cur_valid_q && (cur_q.next == cur_q.info.last);
  assign wait_empty = (wait_count_q == '0);
  assign wait_full = (wait_count_q == WaitCountW'(WaitDepth));
  assign drop = job_valid && cur_valid_q && !cur_last && wait_full;
  assign take = train && !drop;
  assign launch = job_valid && take;
  assign allocate = take && !hit;

  assign train_drop_o = train && drop;

  // Update valid bits on allocation and flush
  always_comb begin
    valid_d = valid_q;
    if (allocate) begin
      valid_d[select] = 1'b1;
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Keep the next victim one-hot in flops, so the tag gate enables need no
  // search of the valid bits or the order in their own cycle
  function automatic logic [Trackers-1:0] victim_of(logic [Trackers-1:0] valid, index_t lru);
    logic [Trackers-1:0] hot;
    hot = '0;
    if (!(&valid)) begin
      hot = ~valid & (valid + 1'b1);
    end else begin
      hot[lru] = 1'b1;
    end
    return hot;
  endfunction

  assign victim_hot_d = victim_of(valid_d, order_d[Trackers-1]);
  assign victim_hot = victim_hot_q;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_hot_q <= Trackers'(1);
    end else begin
      victim_hot_q <= victim_hot_d;
    end
  end

  // Clock each tracker's tag when it is the victim of an allocation. A drop
  // needs a hit, so an allocation is known from the routed demand and the
  // registered lookup.
  for (genvar i = 0; i < Trackers; i++) begin : g_tracker
    assign tracker_load[i] = train && !hit && victim_hot[i];
    assign tracker_gate_en[i] = clk_en_i && tracker_load[i];

    yd_clock_gate u_tracker_gate (
        .clk_i    (clk_i),
        .en_i     (tracker_gate_en[i]),
        .test_en_i(test_en_i),
        .clk_o    (tracker_clk[i])
    );

    logic huge_bit_q;
    tag_t tag_bits_q;

    always_ff @(posedge tracker_clk[i]) begin
      huge_bit_q <= huge_page;
      tag_bits_q <= tag;
    end

    assign huge_q[i] = huge_bit_q;
    assign tag_q[i]  = tag_bits_q;
  end

  // Find the used tracker in the recency order
  always_comb begin
    for (int unsigned k = 0; k < Trackers; k++) begin
      order_match[k] = (order_q[k] == select);
    end
  end

  // Move the trackers ahead of it back one place
  always_comb begin
    logic found;
    found = 1'b0;
    for (int unsigned k = 0; k < Trackers; k++) begin
      order_shift[k] = !found;
      found = found || order_match[k];
    end
  end

  always_comb begin
    order_d = order_q;
    if (take) begin
      order_d[0] = select;
      for (int unsigned k = 1; k < Trackers; k++) begin
        if (order_shift[k]) begin
          order_d[k] = order_q[k-1];
        end
      end
    end
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < Trackers; k++) begin
        order_q[k] <= index_t'(k);
      end
    end else begin
      order_q <= order_d;
    end
  end

  // Keep the allocation for the next lookup's correction
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= allocate && !flush_i;
    end
  end

  always_ff @(posedge engine_clk) begin
    alloc_index_q <= select;
  end

  // Register the word write for n+3
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q  <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      write_valid_q  <= take && (!word_hit || move);
      retire_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge engine_clk) begin
    write_index_q  <= select;
    write_word_q   <= word_new;
    write_error_q  <= word_fails;
    retire_index_q <= write_index_q;
    retire_word_q  <= write_word_q;
  end

  // Register the page cut with the first candidate
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      page_cut_q <= '0;
    end else begin
      page_cut_q <= (take && generate_ok) ? clamp.cut : '0;
    end
  end

  // Push one candidate a cycle, the current job ahead of a new one
  assign wait_pop  = cur_last && !wait_empty;
  assign wait_push = launch && cur_valid_q && !(cur_last && wait_empty);

  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_d = job;
    if (cur_valid_q) begin
      if (!cur_last) begin
        cur_d = cur_q;
        cur_d.next = cur_q.next + 1'b1;
      end else if (!wait_empty) begin
        cur_d = wait_q[wait_head_q];
      end else if (!launch) begin
        cur_valid_d = 1'b0;
      end
    end else begin
      cur_valid_d = launch;
    end
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else begin
      cur_valid_q <= cur_valid_d;
    end
  end

  // Clock the job fields only when a job can start. The enable comes from
  // registered state and the routed demand, so it settles early.
  assign info_load = (!cur_valid_q || cur_last) && (train || !wait_empty);
  assign info_d = (cur_valid_q && !wait_empty) ? wait_q[wait_head_q].info : job.info;

  assign info_gate_en = clk_en_i && info_load;

  yd_clock_gate u_info_gate (
      .clk_i    (clk_i),
      .en_i     (info_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (info_clk)
  );

  always_ff @(posedge info_clk) begin
    info_q <= info_d;
  end

  always_ff @(posedge engine_clk) begin
    next_q <= cur_d.next;
  end

  assign cur_q = '{info: info_q, next: next_q};

  // Queue waiting jobs in arrival order
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_head_q  <= '0;
      wait_tail_q  <= '0;
      wait_count_q <= '0;
    end else begin
      if (wait_push) begin
        wait_tail_q <= (wait_tail_q == WaitPtrW'(WaitDepth - 1)) ? '0 : wait_tail_q + 1'b1;
      end
      if (wait_pop) begin
        wait_head_q <= (wait_head_q == WaitPtrW'(WaitDepth - 1)) ? '0 : wait_head_q + 1'b1;
      end
      wait_count_q <= wait_count_q + WaitCountW'(wait_push) - WaitCountW'(wait_pop);
    end
  end

  // Clock each waiting slot when a training could push into it. The slot at
  // the tail is free unless the buffer is full, and a full buffer takes a
  // push only in the cycle it pops.
  for (genvar k = 0; k < WaitDepth; k++) begin : g_wait
    assign wait_load[k] = train && (wait_tail_q == WaitPtrW'(k)) && (!wait_full || cur_last);
    assign wait_gate_en[k] = clk_en_i && wait_load[k];

    yd_clock_gate u_wait_gate (
        .clk_i    (clk_i),
        .en_i     (wait_gate_en[k]),
        .test_en_i(test_en_i),
        .clk_o    (wait_clk[k])
    );

    job_t slot_q;

    always_ff @(posedge wait_clk[k]) begin
      slot_q <= job;
    end

    assign wait_q[k] = slot_q;
  end

  // Drive the candidate from the current job
  always_comb begin
    yd_offset_t distance_out;
    distance_out = yd_offset_t'(cur_q.next);
    cand_o.trigger = cur_q.info.trigger;
    cand_o.offset = cur_q.info.down ? -distance_out : distance_out;
    cand_o.huge = cur_q.info.huge_page;
    cand_o.engine = YD_ENG_STREAM;
    cand_o.pc_hash = cur_q.info.pc_hash;
    cand_o.level = cur_q.info.level;
  end

  assign cand_valid_o = cur_valid_q;
  assign page_cut_o = page_cut_q;

  // Count the lookup of n+1 and the word write of n+3
  assign activity_o = yd_activity_t'(read_en) + yd_activity_t'(write_valid_q);

  assign busy_o = read_q || alloc_valid_q || write_valid_q || retire_valid_q || cur_valid_q;

  // Flip the parity of the next word write while armed, and report a
  // failing word with its rewrite
  assign word_inject = par_inject_i && write_valid_q;
  assign par_inject_taken_o = word_inject;

  always_comb begin
    par_error_o = '0;
    par_error_o.valid = write_valid_q && write_error_q;
    par_error_o.table_id = YD_PAR_STREAM_WORDS;
    par_error_o.index = YD_PAR_INDEX_W'(write_index_q);
  end

`ifndef SYNTHESIS

  // Arm the hold checks from the second clock edge after reset, because the
  // first edge has no past sample
  logic hold_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_armed_q <= 1'b0;
    end else begin
      hold_armed_q <= 1'b1;
    end
  end

  // Only the trigger, offset and page size matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cand_in_page(yd_cand_t cand);
    yd_line_t target;
    target = cand.trigger + yd_line_t'($signed(cand.offset));
    if (cand.huge) begin
      return target[YD_LINE_W-1:YD_PAGE_2M_LINE_BITS] ==
          cand.trigger[YD_LINE_W-1:YD_PAGE_2M_LINE_BITS];
    end
    return target[YD_LINE_W-1:YD_PAGE_4K_LINE_BITS] ==
        cand.trigger[YD_LINE_W-1:YD_PAGE_4K_LINE_BITS];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Name what the idle and order checks compare
  logic engine_quiet;
  logic current_ok;

  assign engine_quiet = !cand_valid_o && !write_valid_q && (page_cut_o == '0);
  assign current_ok = (cur_q.next != '0) && (cur_q.next <= cur_q.info.last) &&
      (cur_q.info.last <= MaxDegree);

  // Measure the room to the page edge for the clamp checks
  pos_t room;

  always_comb begin
    if (move_down) begin
      room = pos;
    end else if (huge_page) begin
      room = PosW'(2 ** YD_PAGE_2M_LINE_BITS - 1) - pos;
    end else begin
      room = PosW'(2 ** YD_PAGE_4K_LINE_BITS - 1) - pos;
    end
  end

  // Check that the order stays a permutation and valid regions stay distinct
  logic order_unique;
  logic tags_unique;

  always_comb begin
    logic [Trackers-1:0] seen;
    seen = '0;
    for (int unsigned i = 0; i < Trackers; i++) begin
      seen[order_q[i]] = 1'b1;
    end
    order_unique = &seen;
  end

  always_comb begin
    tags_unique = 1'b1;
    for (int unsigned i = 0; i < Trackers; i++) begin
      for (int unsigned j = i + 1; j < Trackers; j++) begin
        if (valid_q[i] && valid_q[j] && (huge_q[i] == huge_q[j]) && (tag_q[i] == tag_q[j])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  // Note a lookup read that met a word write of the same tracker
  logic read_collided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_collided_q <= 1'b0;
    end else if (read_en) begin
      read_collided_q <= write_valid_q && (write_index_q == lookup_index);
    end
  end

  // Tag waiting jobs to check their order
  int unsigned wait_serial_q [WaitDepth];
  int unsigned push_serial_q;
  int unsigned pop_serial_q;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      push_serial_q <= 0;
      pop_serial_q  <= 0;
    end else begin
      if (wait_push) begin
        wait_serial_q[wait_tail_q] <= push_serial_q;
        push_serial_q <= push_serial_q + 1;
      end
      if (wait_pop) begin
        pop_serial_q <= pop_serial_q + 1;
      end
    end
  end

`endif

  // Lookup and training order
  `YD_ASSERT_ONEHOT0(OneMatch, lookup_match)
  `YD_ASSERT(train_after_read, train |-> read_q)
  `YD_ASSERT(degree_in_range, train |-> route.degree <= MaxDegree)
  `YD_ASSERT_NEVER(drop_without_train, train_drop_o && !train)
  `YD_ASSERT(forwarded_hit_valid, train && hit |-> valid_q[hit_index])

  // Table invariants
  `YD_ASSERT(order_is_permutation, order_unique)
  `YD_ASSERT(select_in_order, take |-> $onehot(order_match))
  `YD_ASSERT(valid_tags_distinct, tags_unique)
  `YD_ASSERT(ahead_in_range, train && word_hit |-> word.ahead <= MaxDegree)
  `YD_ASSERT(run_in_range, train && word_hit |-> word.run <= RunTrained)
  `YD_ASSERT(written_ahead_in_range, write_valid_q |-> write_word_q.ahead <= MaxDegree)
  `YD_ASSERT(base_within_room, train && generate_ok |-> pos_t'(base) <= room)
  `YD_ASSERT(reach_within_room, train && generate_ok |-> pos_t'(far_end) <= room)

  // Generation buffer
  `YD_ASSERT_NEVER(wait_overflow, wait_push && wait_full && !wait_pop)
  `YD_ASSERT_NEVER(wait_underflow, wait_pop && wait_empty)
  `YD_ASSERT(wait_fifo_order, wait_pop |-> wait_serial_q[wait_head_q] == pop_serial_q)
  `YD_ASSERT(wait_behind_current, !wait_empty |-> cur_valid_q)
  `YD_ASSERT(current_in_order, cur_valid_q |-> current_ok)
  `YD_ASSERT(job_size, launch |-> job.next <= job.info.last && job.info.last <= MaxDegree)

  // A read word that met a write is never used
  `YD_ASSERT(collided_word_forwarded,
             train && hit && (hit_index == lookup_index_q) && read_collided_q |->
                 forward_new || forward_old)

  // Engine clock enable covers every table access and every input that trains
  `YD_ASSERT(read_in_engine_clock, read_en |-> clk_en_i)
  `YD_ASSERT(write_in_engine_clock, write_valid_q |-> clk_en_i)
  `YD_ASSERT(train_in_engine_clock, train |-> clk_en_i)
  `YD_ASSERT(flush_in_engine_clock, flush_i |-> clk_en_i)

  // Gated storage holds while its gate is closed, and opens for every write
  `YD_ASSERT(engine_table_hold,
             hold_armed_q && !$past(clk_en_i || test_en_i) |->
                 $stable({valid_q, order_q, victim_hot_q, alloc_valid_q, alloc_index_q}))
  `YD_ASSERT(engine_pipe_hold,
             hold_armed_q && !$past(clk_en_i || test_en_i) |->
                 $stable({read_q, lookup_hit_q, lookup_index_q, same_region_q, write_valid_q,
                          write_index_q, write_word_q, write_error_q, retire_valid_q,
                          retire_index_q, retire_word_q}))
  `YD_ASSERT(engine_job_hold,
             hold_armed_q && !$past(clk_en_i || test_en_i) |->
                 $stable({page_cut_q, cur_valid_q, next_q, wait_head_q, wait_tail_q,
                          wait_count_q}))
  `YD_ASSERT(info_hold, hold_armed_q && !$past(info_gate_en || test_en_i) |-> $stable(info_q))
  `YD_ASSERT(info_load_covers, cur_valid_d |-> cur_d.info == (info_load ? info_d : info_q))
  `YD_ASSERT(allocate_early, allocate == (train && !hit))
  `YD_ASSERT(victim_hot_select, allocate |-> victim_hot == (Trackers'(1) << select))
  `YD_ASSERT(victim_hot_current, victim_hot_q == victim_of(valid_q, order_q[Trackers-1]))
  `YD_ASSERT(wait_push_loads, wait_push |-> wait_load[wait_tail_q])
  for (genvar i = 0; i < Trackers; i++) begin : g_tracker_check
    `YD_ASSERT(tracker_hold,
               hold_armed_q && !$past(tracker_gate_en[i] || test_en_i) |->
                   $stable({huge_q[i], tag_q[i]}))
  end
  for (genvar k = 0; k < WaitDepth; k++) begin : g_wait_check
    `YD_ASSERT(wait_hold,
               hold_armed_q && !$past(wait_gate_en[k] || test_en_i) |-> $stable(wait_q[k]))
    `YD_ASSERT(wait_load_free, wait_load[k] && !wait_push |-> !wait_full || wait_pop)
  end

  // Page cut
  `YD_ASSERT(page_cut_in_range, page_cut_o <= MaxDegree)
  `YD_ASSERT(page_cut_busy, page_cut_o != '0 |-> busy_o)

  // Nothing moves while the engine is idle. The flush controller relies on
  // this, because it counts quiet cycles of busy_o.
  `YD_ASSERT(idle_quiet, !busy_o && !$past(train) && !$past(train, 2) |-> engine_quiet)
  `YD_ASSERT(idle_stays, !busy_o && !read_en && !train |=> !busy_o && engine_quiet)

  // Candidate output
  `YD_ASSERT_KNOWN(cand_valid_known, cand_valid_o)
  `YD_ASSERT(cand_known, cand_valid_o |-> !$isunknown(cand_o))
  `YD_ASSERT(cand_offset_non_zero, cand_valid_o |-> cand_o.offset != '0)
  `YD_ASSERT(cand_within_page, cand_valid_o |-> cand_in_page(cand_o))
  `YD_ASSERT_KNOWN(activity_known, activity_o)
  `YD_ASSERT_KNOWN(busy_known, busy_o)

  // A failing word is never used and is rewritten
  `YD_ASSERT_NEVER(failed_word_generates, word_fails && generate_ok)
  `YD_ASSERT(failed_word_rewritten,
             train && word_fails |=> write_valid_q && write_error_q && (write_word_q.run == '0))
  `YD_ASSERT(report_with_write, par_error_o.valid |-> write_valid_q)
  `YD_ASSERT(taken_when_armed, par_inject_taken_o |-> par_inject_i)
  `YD_ASSERT_KNOWN(report_known, {par_error_o.valid, par_inject_taken_o})

  `YD_COVER(cover_word_fails, train && word_fails)
  `YD_COVER(cover_engine_gate_closed, !clk_en_i && (|valid_q))
  `YD_COVER(cover_collision_forwarded, train && hit && read_collided_q)
  `YD_COVER(cover_drop, train_drop_o)
  `YD_COVER(cover_wait_full, wait_full)
  `YD_COVER(cover_alloc_same, train && alloc_same)
  `YD_COVER(cover_alloc_moved, train && alloc_moved && lookup_hit_q && !alloc_same)
  `YD_COVER(cover_forward_new, train && hit && forward_new)
  `YD_COVER(cover_forward_old, train && hit && forward_old && !forward_new)

endmodule
