// PC stride engine

`include "yd_assert.svh"

module yd_stride_engine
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

    // The read in n+1 needs only the valid bit and the PC hash, and n+2 has no
    // use for the allocation entry index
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

    // Parity of the training entries [0] and the waiting jobs [1]
    input  logic          [1:0] par_inject_i,
    output logic          [1:0] par_inject_taken_o,
    output yd_par_error_t [1:0] par_error_o
);

  // Table geometry and entry fields
  localparam int unsigned Entries = 128;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned TagW = 32;
  localparam int unsigned LastW = 16;
  localparam int unsigned StrideW = 7;
  localparam int unsigned ConfW = 2;
  localparam int unsigned WordW = TagW + LastW + StrideW + ConfW + YD_DEGREE_W;
  localparam logic signed [LastW-1:0] DeltaMax = 16'sd32;
  localparam logic signed [StrideW-1:0] StrideMax = 7'sd32;
  localparam yd_degree_t MaxDegree = yd_degree_t'(YD_MAX_DEGREE);
  localparam logic [ConfW-1:0] ConfMax = 2'd3;
  localparam logic [ConfW-1:0] ConfGenerate = 2'd2;

  // Generation buffer: the job on the output plus the waiting jobs, which sit
  // in a register file of WaitSlots words. The buffer holds eight jobs, but
  // a job that ends on the output still counts until its last candidate has
  // left, so up to eight wait behind it.
  localparam int unsigned WaitDepth = 8;
  localparam int unsigned WaitSlots = 8;
  localparam int unsigned WaitPtrW = $clog2(WaitSlots);
  localparam int unsigned WaitCountW = $clog2(WaitDepth + 1);

  typedef logic [IndexW-1:0] index_t;
  typedef logic signed [StrideW-1:0] stride_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [LastW-1:0] last;
    stride_t          stride;
    logic [ConfW-1:0] conf;
    yd_degree_t       generated;
  } entry_t;

  // A job's offset is that of the candidate on the output, or of its first
  // candidate while it waits. Its remaining count leaves that candidate out
  // on the output and takes it in while the job waits.
  typedef struct packed {
    yd_line_t    trigger;
    logic        huge_page;
    yd_pc_hash_t pc_hash;
    yd_level_t   level;
    stride_t     stride;
  } job_info_t;

  typedef struct packed {
    job_info_t  info;
    yd_offset_t offset;
    yd_degree_t remaining;
  } job_t;

  // Read stage (n+1)
  logic                              read_en;
  logic                              read_collides;
  logic                              table_read;
  index_t                            read_index;
  logic                              read_q;
  index_t                            read_index_q;
  logic           [       WordW-1:0] read_data;
  logic                              read_error;

  // Evaluate stage (n+2)
  yd_eng_route_t                     route;
  logic                              train;
  index_t                            index;
  yd_line_t                          line;
  logic                              forward_new;
  logic                              forward_old;
  entry_t                            entry;
  logic                              entry_fails;
  logic                              hit;
  logic           [       LastW-1:0] delta;
  logic           [       LastW-1:0] stride_wide;
  logic                              delta_zero;
  logic                              delta_match;
  logic                              delta_small;
  entry_t                            entry_new;
  yd_degree_t                        generated_base;
  logic                              generate_ok;

  // Offsets and page clamp
  yd_offset_t     [ YD_MAX_DEGREE:0] step;
  logic                              stride_down;
  logic           [   YD_STEP_W-1:0] stride_size;
  yd_page_clamp_t                    clamp;
  yd_degree_t                        page_cut_q;

  // New job
  logic                              job_valid;
  logic                              generate_wanted;
  yd_degree_t                        job_count;
  yd_offset_t                        job_first;
  job_t                              job;
  logic                              drop;
  logic                              launch;

  // Table write and forwarding
  logic                              write_valid_q;
  index_t                            write_index_q;
  entry_t                            write_entry_q;
  logic                              write_error_q;
  logic                              table_inject;
  logic                              retire_valid_q;
  index_t                            retire_index_q;
  entry_t                            retire_entry_q;
  logic           [     Entries-1:0] entry_valid_q;
  logic           [     Entries-1:0] entry_valid_d;

  // Clock gates
  logic                              engine_clk;
  logic                              info_enable;
  logic                              progress_enable;
  logic                              bypass_enable;

  // Generator
  logic                              cur_valid_q;
  logic                              cur_valid_d;
  job_t                              cur_q;
  job_t                              cur_d;
  logic                              cur_done;
  logic                              info_load;
  logic                              info_clk;
  job_info_t                         info_d;
  job_info_t                         info_q;
  logic                              progress_load;
  logic                              progress_clk;
  yd_offset_t                        offset_q;
  yd_degree_t                        remaining_q;
  yd_offset_t                        cur_next_offset;

  // Waiting jobs
  logic           [    WaitPtrW-1:0] wait_head_q;
  logic           [    WaitPtrW-1:0] wait_head_d;
  logic           [    WaitPtrW-1:0] wait_tail_q;
  logic           [  WaitCountW-1:0] wait_count_q;
  logic                              wait_empty;
  logic                              buffer_full;
  logic                              wait_push;
  logic                              wait_pop;
  logic           [  WaitCountW-1:0] wait_after_pop;
  logic                              wait_read;
  logic           [$bits(job_t)-1:0] wait_data;
  logic                              wait_error;
  logic                              wait_head_fails;
  logic                              wait_drop;
  logic                              wait_inject;
  job_t                              wait_head;
  logic                              bypass_load;
  logic                              bypass_clk;
  logic                              bypass_valid_q;
  job_t                              bypass_q;

  // Open the engine clock for the flops without a group enable
  yd_clock_gate u_engine_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (engine_clk)
  );

  // Launch the table read in n+1
  assign read_en = demand_i.valid && lookup_train_i;
  assign read_index = demand_i.pc_hash[IndexW-1:0];

  // Skip the macro read of the entry written in this cycle. The training in
  // n+2 takes that entry from the retire register instead.
  assign read_collides = write_valid_q && (write_index_q == read_index);
  assign table_read = read_en && !read_collides;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_en;
    end
  end

  always_ff @(posedge engine_clk) begin
    read_index_q <= read_index;
  end

  yd_ram_1r1w #(
      .DEPTH (Entries),
      .WIDTH (WordW),
      .PARITY(1'b1)
  ) u_table (
      .clk_i      (clk_i),
      .rd_en_i    (table_read),
      .rd_addr_i  (read_index),
      .rd_data_o  (read_data),
      .rd_error_o (read_error),
      .wr_en_i    (write_valid_q),
      .wr_addr_i  (write_index_q),
      .wr_data_i  (write_entry_q),
      .wr_inject_i(table_inject)
  );

  // Decode the routed demand in n+2
  assign route = routed_i.route.eng[YD_ENG_STRIDE];
  assign train = routed_i.demand.valid && route.train;
  assign index = routed_i.demand.pc_hash[IndexW-1:0];
  assign line = routed_i.demand.line;

  // Forward the writes the macro read could not see. The write issued this
  // cycle is newer than the one issued last cycle, which is also the one a
  // skipped read would have returned.
  assign forward_new = write_valid_q && (write_index_q == index);
  assign forward_old = retire_valid_q && (retire_index_q == index);

  always_comb begin
    if (forward_new) begin
      entry = write_entry_q;
    end else if (forward_old) begin
      entry = retire_entry_q;
    end else begin
      entry = entry_t'(read_data);
    end
  end

  // Drop a valid entry whose macro word fails its parity check. The
  // demand then trains it as a miss, which rewrites it.
  assign entry_fails = entry_valid_q[index] && !forward_new && !forward_old && read_error;

  // Compare tag and stride
  assign hit = entry_valid_q[index] && !entry_fails && (entry.tag == routed_i.demand.pc[TagW-1:0]);
  assign delta = line[LastW-1:0] - entry.last;
  assign stride_wide = LastW'($signed(entry.stride));
  assign delta_zero = (delta == '0);
  assign delta_match = (delta == stride_wide);
  assign delta_small = ($signed(delta) >= -DeltaMax) && ($signed(delta) <= DeltaMax);

  // Train the entry
  always_comb begin
    entry_new = entry;
    entry_new.last = line[LastW-1:0];
    generated_base = '0;
    if (!hit) begin
      entry_new = '0;
      entry_new.tag = routed_i.demand.pc[TagW-1:0];
      entry_new.last = line[LastW-1:0];
    end else if (delta_match) begin
      entry_new.conf = (entry.conf == ConfMax) ? ConfMax : entry.conf + 1'b1;
      generated_base = (entry.generated == '0) ? '0 : entry.generated - 1'b1;
    end else if (entry.conf >= ConfGenerate) begin
      entry_new.conf = entry.conf - 1'b1;
    end else if (delta_small) begin
      entry_new.stride = stride_t'(delta);
      entry_new.conf   = 2'd1;
    end else begin
      entry_new.stride = '0;
      entry_new.conf   = '0;
    end
    entry_new.generated = launch ? clamp.reach : generated_base;
  end

  // Generation keeps the stored stride, because it needs a confidence of two
  assign generate_ok = hit && !delta_zero && (entry_new.conf >= ConfGenerate) &&
      (entry.stride != '0);

  // Form j x stride by shift and add
  always_comb begin
    yd_offset_t x1;
    x1 = yd_offset_t'($signed(entry.stride));
    step[0] = '0;
    step[1] = x1;
    step[2] = x1 <<< 1;
    step[3] = (x1 <<< 1) + x1;
    step[4] = x1 <<< 2;
    step[5] = (x1 <<< 2) + x1;
    step[6] = (x1 <<< 2) + (x1 <<< 1);
    step[7] = (x1 <<< 3) - x1;
    step[8] = x1 <<< 3;
    step[9] = (x1 <<< 3) + x1;
  end

  // Clamp the degree to the trigger's page
  assign stride_down = entry.stride[StrideW-1];
  assign stride_size = stride_down ? YD_STEP_W'(-entry.stride) : YD_STEP_W'(entry.stride);
  assign clamp = page_clamp(
      line, routed_i.demand.huge, stride_down, stride_size, route.degree, generated_base
  );

  // Size the new job
  assign generate_wanted = train && generate_ok;
  assign job_valid = generate_wanted && (clamp.reach > generated_base);
  assign job_count = clamp.reach - generated_base;
  assign job_first = step[generated_base+1'b1];

  always_comb begin
    job.info.trigger = line;
    job.info.huge_page = routed_i.demand.huge;
    job.info.pc_hash = routed_i.demand.pc_hash;
    job.info.level = route.level;
    job.info.stride = entry.stride;
    job.offset = job_first;
    job.remaining = job_count;
  end

  // Drop the job of a demand that finds every buffer slot taken. The job on
  // the output with two candidates after it and seven waiting fill the buffer,
  // and so do a job ending on the output and eight waiting, of which the head
  // has two or more candidates. The demand still trains and keeps its old
  // generated count, so its next demand regenerates the lines.
  assign cur_done = !cur_valid_q || (cur_q.remaining == '0);
  assign wait_empty = (wait_count_q == '0);
  assign buffer_full = (cur_valid_q && cur_q.remaining >= 2 &&
                      wait_count_q == WaitCountW'(WaitDepth - 1)) ||
      (cur_done && wait_count_q == WaitCountW'(WaitDepth) && !wait_head_fails &&
       wait_head.remaining >= 2);
  assign drop = job_valid && buffer_full;
  assign launch = job_valid && !buffer_full;

  // Count a waiting job dropped for its parity as a dropped job. The head
  // that fails leaves the buffer, so the same cycle never drops a training.
  assign train_drop_o = drop || wait_drop;

  // Register the table write for n+3
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q  <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      write_valid_q  <= train && !(hit && delta_zero);
      retire_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge engine_clk) begin
    write_index_q  <= index;
    write_entry_q  <= entry_new;
    write_error_q  <= entry_fails;
    retire_index_q <= write_index_q;
    retire_entry_q <= write_entry_q;
  end

  // Register the page cut with the first candidate
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      page_cut_q <= '0;
    end else begin
      page_cut_q <= (generate_wanted && !drop) ? clamp.cut : '0;
    end
  end

  // Set a valid bit on allocation, clear all on a flush
  always_comb begin
    entry_valid_d = entry_valid_q;
    if (train && !hit) begin
      entry_valid_d[index] = 1'b1;
    end
    if (flush_i) begin
      entry_valid_d = '0;
    end
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
    end
  end

  // Push one candidate a cycle, the current job ahead of a new one
  assign cur_next_offset = cur_q.offset + yd_offset_t'($signed(cur_q.info.stride));
  assign wait_pop = cur_done && !wait_empty;
  assign wait_push = launch && !(cur_done && wait_empty);

  always_comb begin
    cur_valid_d = 1'b1;
    cur_d = job;
    if (!cur_done) begin
      cur_d = cur_q;
      cur_d.offset = cur_next_offset;
    end else if (!wait_empty) begin
      cur_d = wait_head;
      cur_valid_d = !wait_head_fails;
    end else if (!launch) begin
      cur_valid_d = 1'b0;
    end
    cur_d.remaining = cur_d.remaining - 1'b1;
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else begin
      cur_valid_q <= cur_valid_d;
    end
  end

  // Clock the job fields when a job can start, and its progress while it runs
  // or can start. A job can also wait behind an empty output, after the head
  // before it failed its parity check. Both enables come from registered
  // state and the routed demand, so they settle early in the cycle.
  assign info_load = cur_done && (train || !wait_empty);
  assign progress_load = cur_valid_q || !wait_empty || train;
  assign info_enable = clk_en_i && info_load;
  assign progress_enable = clk_en_i && progress_load;

  yd_clock_gate u_info_gate (
      .clk_i    (clk_i),
      .en_i     (info_enable),
      .test_en_i(test_en_i),
      .clk_o    (info_clk)
  );

  yd_clock_gate u_progress_gate (
      .clk_i    (clk_i),
      .en_i     (progress_enable),
      .test_en_i(test_en_i),
      .clk_o    (progress_clk)
  );

  // Take the job fields from the head of the waiting jobs or the new job
  assign info_d = wait_empty ? job.info : wait_head.info;

  always_ff @(posedge info_clk) begin
    info_q <= info_d;
  end

  always_ff @(posedge progress_clk) begin
    offset_q    <= cur_d.offset;
    remaining_q <= cur_d.remaining;
  end

  assign cur_q = '{info: info_q, offset: offset_q, remaining: remaining_q};

  // Count the waiting jobs and move the pointers
  assign wait_head_d = wait_pop ? wait_head_q + 1'b1 : wait_head_q;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_head_q  <= '0;
      wait_tail_q  <= '0;
      wait_count_q <= '0;
    end else begin
      if (wait_push) begin
        wait_tail_q <= wait_tail_q + 1'b1;
      end
      wait_head_q  <= wait_head_d;
      wait_count_q <= wait_count_q + WaitCountW'(wait_push) - WaitCountW'(wait_pop);
    end
  end

  // Keep the waiting jobs in a register file and read the next head a cycle
  // ahead. The job that becomes the head on its push goes to a bypass
  // register instead, and the read is skipped, because its slot is the one
  // being written. No read is made either while no other job waits.
  assign wait_after_pop = wait_count_q - WaitCountW'(wait_pop);
  assign wait_read = (wait_after_pop != '0);

  yd_ram_1r1w #(
      .DEPTH (WaitSlots),
      .WIDTH ($bits(job_t)),
      .PARITY(1'b1)
  ) u_wait (
      .clk_i      (clk_i),
      .rd_en_i    (wait_read),
      .rd_addr_i  (wait_head_d),
      .rd_data_o  (wait_data),
      .rd_error_o (wait_error),
      .wr_en_i    (wait_push),
      .wr_addr_i  (wait_tail_q),
      .wr_data_i  (job),
      .wr_inject_i(wait_inject)
  );

  assign bypass_load   = train && (wait_empty || (wait_count_q == WaitCountW'(1) && cur_done));
  assign bypass_enable = clk_en_i && bypass_load;

  yd_clock_gate u_bypass_gate (
      .clk_i    (clk_i),
      .en_i     (bypass_enable),
      .test_en_i(test_en_i),
      .clk_o    (bypass_clk)
  );

  always_ff @(posedge bypass_clk) begin
    bypass_q <= job;
  end

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_valid_q <= 1'b0;
    end else begin
      bypass_valid_q <= wait_push && !wait_read;
    end
  end

  assign wait_head = bypass_valid_q ? bypass_q : job_t'(wait_data);

  // Drop a head read from the register file whose word fails. It is popped
  // without loading, so the output stays empty for a cycle.
  assign wait_head_fails = !bypass_valid_q && wait_error;
  assign wait_drop = wait_pop && wait_head_fails;

  // Flip the parity of the next write of each armed table
  assign table_inject = par_inject_i[0] && write_valid_q;
  assign wait_inject = par_inject_i[1] && wait_push;
  assign par_inject_taken_o = {wait_inject, table_inject};

  // Report a failing entry with its rewrite and a failing job with its drop
  always_comb begin
    par_error_o = '0;
    par_error_o[0].valid = write_valid_q && write_error_q;
    par_error_o[0].table_id = YD_PAR_STRIDE_TABLE;
    par_error_o[0].index = YD_PAR_INDEX_W'(write_index_q);
    par_error_o[1].valid = wait_drop;
    par_error_o[1].table_id = YD_PAR_STRIDE_WAIT;
    par_error_o[1].index = YD_PAR_INDEX_W'(wait_head_q);
  end

  // Drive the candidate from the job on the output
  always_comb begin
    cand_o.trigger = cur_q.info.trigger;
    cand_o.offset = cur_q.offset;
    cand_o.huge = cur_q.info.huge_page;
    cand_o.engine = YD_ENG_STRIDE;
    cand_o.pc_hash = cur_q.info.pc_hash;
    cand_o.level = cur_q.info.level;
  end

  assign cand_valid_o = cur_valid_q;
  assign page_cut_o = page_cut_q;

  // Count the read of n+1 and the write of n+3
  assign activity_o = yd_activity_t'(read_en) + yd_activity_t'(write_valid_q);
  assign busy_o = read_q || write_valid_q || cur_valid_q || !wait_empty;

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

  // Tag waiting jobs to check their order
  int unsigned wait_serial_q [WaitSlots];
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

  // Name what the idle and hold checks compare
  logic                                          engine_quiet;
  logic [$bits(offset_q)+$bits(remaining_q)-1:0] progress_bits;

  assign engine_quiet  = !cand_valid_o && !write_valid_q && (page_cut_o == '0);
  assign progress_bits = {offset_q, remaining_q};

  // Collect the flops on the engine clock
  localparam int unsigned EngineBits = Entries + 2 * (WordW + IndexW) + YD_DEGREE_W +
      2 * WaitPtrW + WaitCountW + 6;
  logic [EngineBits-1:0] engine_bits;

  assign engine_bits = {
    entry_valid_q,
    write_entry_q,
    write_error_q,
    retire_entry_q,
    write_index_q,
    retire_index_q,
    page_cut_q,
    wait_head_q,
    wait_tail_q,
    wait_count_q,
    read_q,
    write_valid_q,
    retire_valid_q,
    cur_valid_q,
    bypass_valid_q
  };

  // Keep a copy of each waiting job to check the register file read
  job_t wait_copy_q[WaitSlots];

  always_ff @(posedge engine_clk) begin
    if (wait_push) begin
      wait_copy_q[wait_tail_q] <= job;
    end
  end

`endif

  // Read and training order
  `YD_ASSERT(train_after_read, train |-> read_q && (read_index_q == index))
  `YD_ASSERT(degree_in_range, train |-> route.degree <= MaxDegree)
  `YD_ASSERT_NEVER(drop_without_train, drop && !train)

  // Entry invariants
  `YD_ASSERT(generated_in_range, train && hit |-> entry.generated <= MaxDegree)
  `YD_ASSERT(stride_in_range,
             train && hit |-> (entry.stride >= -StrideMax) && (entry.stride <= StrideMax))
  `YD_ASSERT(written_generated_in_range, write_valid_q |-> write_entry_q.generated <= MaxDegree)

  // Generation buffer
  `YD_ASSERT_NEVER(wait_overflow,
                   wait_push && (wait_count_q == WaitCountW'(WaitDepth)) && !wait_pop)
  `YD_ASSERT(eight_wait_behind_last, wait_count_q == WaitCountW'(WaitDepth) |-> cur_done)
  `YD_ASSERT_NEVER(wait_underflow, wait_pop && wait_empty)
  `YD_ASSERT(wait_fifo_order, wait_pop |-> wait_serial_q[wait_head_q] == pop_serial_q)
  `YD_ASSERT(wait_read_data, wait_pop && !wait_head_fails |-> wait_head == wait_copy_q[wait_head_q])
  `YD_ASSERT(wait_behind_current, !wait_empty |-> cur_valid_q || $past(wait_drop))
  `YD_ASSERT(current_in_range, cur_valid_q |-> cur_q.remaining < MaxDegree)
  `YD_ASSERT(job_size, launch |-> job_count != '0 && job_count <= MaxDegree)
  `YD_ASSERT(bypass_loaded, wait_push && (wait_count_q == WaitCountW'(wait_pop)) |-> bypass_load)

  // Gated storage holds while its gate is closed
  `YD_ASSERT(engine_hold, hold_armed_q && !$past(clk_en_i || test_en_i) |-> $stable(engine_bits))
  `YD_ASSERT(info_hold, hold_armed_q && !$past(info_enable || test_en_i) |-> $stable(info_q))
  `YD_ASSERT(progress_hold, hold_armed_q && !$past(progress_enable || test_en_i) |-> $stable
                            (progress_bits))
  `YD_ASSERT(bypass_hold, hold_armed_q && !$past(bypass_enable || test_en_i) |-> $stable(bypass_q))
  `YD_ASSERT(info_load_covers, cur_valid_d |-> cur_d.info == (info_enable ? info_d : info_q))
  `YD_ASSERT(
      progress_load_covers,
      cur_valid_d && !progress_enable |-> {cur_d.offset, cur_d.remaining} == {offset_q, remaining_q})

  // Register files and work only while the engine clock runs
  `YD_ASSERT_NEVER(busy_gated, busy_o && !clk_en_i)
  `YD_ASSERT_NEVER(train_gated, train && !clk_en_i)
  `YD_ASSERT_NEVER(table_enable_gated, (read_en || write_valid_q) && !clk_en_i)
  `YD_ASSERT_NEVER(wait_enable_gated, (wait_read || wait_push) && !clk_en_i)

  // No register file read meets a write of its own address
  `YD_ASSERT_NEVER(wait_collision, wait_read && wait_push && (wait_head_d == wait_tail_q))
  `YD_ASSERT(skipped_read_forwarded, read_en && read_collides |=> !train || forward_old)
  `YD_ASSERT(wait_read_used, wait_pop && !bypass_valid_q |-> $past(wait_read))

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
  `YD_ASSERT(cand_engine, cand_valid_o |-> cand_o.engine == YD_ENG_STRIDE)
  `YD_ASSERT(cand_offset_nonzero, cand_valid_o |-> cand_o.offset != '0)
  `YD_ASSERT(cand_within_page, cand_valid_o |-> cand_in_page(cand_o))
  `YD_ASSERT(cand_every_cycle, !cur_done |=> cand_valid_o)

  // A failing word is never used and is rewritten or dropped
  `YD_ASSERT_NEVER(failed_entry_used, entry_fails && (hit || generate_wanted))
  `YD_ASSERT(failed_entry_rewritten, train && entry_fails |=> write_valid_q && write_error_q)
  `YD_ASSERT(failed_job_not_loaded, wait_drop |=> !cand_valid_o)
  `YD_ASSERT_NEVER(failed_job_with_drop, wait_drop && drop)
  `YD_ASSERT_NEVER(failed_job_gated, wait_drop && !clk_en_i)
  `YD_ASSERT(report_with_write, par_error_o[0].valid |-> write_valid_q)
  `YD_ASSERT(taken_when_armed, (par_inject_taken_o & ~par_inject_i) == '0)
  `YD_ASSERT_KNOWN(report_known, {par_error_o[0].valid, par_error_o[1].valid, par_inject_taken_o})

  `YD_COVER(cover_entry_fails, train && entry_fails)
  `YD_COVER(cover_wait_drop, wait_drop)
  `YD_COVER(cover_wait_drop_with_launch, wait_drop && launch)
  `YD_COVER(cover_drop, train_drop_o)
  `YD_COVER(cover_buffer_full, buffer_full)
  `YD_COVER(cover_eight_waiting, wait_count_q == WaitCountW'(WaitDepth))
  `YD_COVER(cover_bypass, wait_pop && bypass_valid_q)
  `YD_COVER(cover_page_cut, page_cut_o != '0)
  `YD_COVER(cover_forward_new, train && forward_new)
  `YD_COVER(cover_forward_old, train && forward_old && !forward_new)
  `YD_COVER(cover_read_skipped, read_en && read_collides)
  `YD_COVER(cover_drop_then_train, train_drop_o ##2 train && forward_old && delta_match)

endmodule
