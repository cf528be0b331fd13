// Temporal successor walk

`include "yd_assert.svh"

module yd_temporal_walk
  import yd_pkg::*;
  import yd_temporal_pkg::*;
(
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,
    input logic test_en_i,

    // Qualifying demand and taken trigger in n+2
    input logic        qualify_i,
    input logic        take_i,
    input yd_tp_key_t  take_key_i,
    input yd_pc_hash_t take_pc_hash_i,
    input yd_level_t   take_level_i,
    input yd_degree_t  take_degree_i,

    // Start values from the training entry in n+3
    input  logic             init_load_i,
    input  logic             init_i,
    input  logic             init_resume_i,
    input  logic             init_overwritten_i,
    // Only the end key and ahead of the word set the start values
    /* verilator lint_off UNUSEDSIGNAL */
    input  yd_tp_walk_word_t init_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  yd_tp_key_t       trigger_key_i,
    output yd_tp_walk_word_t word_o,

    // Other users of the cache and the tracker
    input logic       flush_active_i,
    input logic       slot_free_i,
    input logic       rec_pair_pending_i,
    // Only the fold of the record stage's key is compared
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_tp_key_t rec_target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       rec_miss_busy_i,
    input logic       wb_start_i,

    // Cache lookup
    input  logic              sweep_i,
    input  logic              rec_reads_i,
    output yd_tp_line_t       line_o,
    output logic              line_rd_o,
    input  yd_tp_line_state_t line_state_i,
    output logic              line_fresh_o,
    output yd_tp_line_state_t line_now_o,
    input  logic              line_wr_en_i,
    input  yd_tp_line_t       line_wr_line_i,
    input  yd_tp_line_state_t line_wr_state_i,
    // Only the tag and valid bit of the replaced state are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  yd_tp_line_state_t line_wr_old_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              read_o,
    output yd_tp_slot_t       slot_o,
    input  yd_tp_word_t       rd_data_i      [YD_TP_SLOTS],
    input  logic [YD_TP_SLOTS-1:0] rd_error_i,

    // Line being dropped, and a pair read that fails
    input  logic        drop_i,
    input  yd_tp_line_t drop_line_i,
    output logic        pair_fail_o,
    output yd_tp_line_t pair_fail_line_o,

    // Misses
    output logic             map_read_o,
    input  logic             map_bit_i,
    input  logic             alloc_block_i,
    output logic             alloc_o,
    output yd_tp_index_t     alloc_index_o,
    output yd_tp_cache_tag_t victim_tag_o,
    output logic             victim_dirty_o,

    // Walk word, candidate and state
    output logic             wr_en_o,
    output yd_tp_walk_word_t wr_word_o,
    output logic             cand_valid_o,
    output yd_cand_t         cand_o,
    output logic             active_o
);

  localparam int unsigned BudgetW = 5;
  localparam int unsigned Pushes = YD_MAX_DEGREE - 1;
  localparam int unsigned CountW = $clog2(YD_MAX_DEGREE + 1);

  typedef logic signed [BudgetW-1:0] budget_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkProbe,
    WalkLookup,
    WalkMiss,
    WalkRead
  } walk_state_e;

  // State and trigger
  logic                            walk_clk;
  logic                            trigger_en;
  logic                            x_en;
  logic                            pred_en;
  logic                            end_en;
  logic                            resume_en;
  walk_state_e                     state_q;
  walk_state_e                     state_d;
  walk_state_e                     state;
  logic                            step0_q;
  logic                            step0_d;
  logic                            spec_q;
  yd_pc_hash_t                     pc_hash_q;
  yd_level_t                       level_q;
  yd_degree_t                      degree_q;
  logic                            trigger_clk;

  // Key and line state
  yd_tp_key_t                      x_q;
  yd_tp_key_t                      x_d;
  yd_tp_key_t                      x;
  logic                            x_clk;
  yd_tp_line_state_t               line_q;
  yd_tp_line_state_t               line_now;
  logic                            line_fresh_q;
  logic                            line_held_q;
  logic                            line_written;
  logic                            line_hit;
  logic                            probe_old_hit_q;
  logic                            probe_hit;
  logic                            line_pending_same;
  logic                            blocked;

  // Walk word and budget
  logic                            resume_q;
  logic                            resume_d;
  logic                            overwritten_q;
  logic                            overwritten_d;
  budget_t                         budget_q;
  budget_t                         budget_d;
  logic                            pred_valid_q;
  logic                            pred_valid_d;
  yd_tp_key_t                      pred_q;
  yd_tp_key_t                      pred_d;
  logic                            pred_clk;
  yd_tp_key_t                      end_q;
  yd_tp_key_t                      end_d;
  logic                            end_clk;
  logic          [YD_TP_AHEAD_W-1:0] ahead_q;
  logic          [YD_TP_AHEAD_W-1:0] ahead_d;
  logic                            base_resume;
  logic                            base_overwritten;
  budget_t                         base_budget;
  logic          [YD_TP_AHEAD_W-1:0] base_ahead;
  yd_tp_key_t                      base_end;
  yd_tp_index_t                    base_resume_index;

  // Visited indexes
  yd_tp_index_t                    resume_index_q;
  logic                            resume_clk;
  yd_tp_index_t                    pushed_q      [Pushes];
  logic          [       Pushes-1:0] pushed_clk;
  logic          [       Pushes-1:0] pushed_en;
  count_t                          count_q;
  count_t                          count_d;

  // Pair read
  yd_tp_pair_t                     pair;
  logic                            match;
  logic                            match_first;
  logic                            spec_miss;
  logic                            lookup;
  logic                            miss_now;
  logic                            map_ready_q;
  yd_tp_key_t                      succ_key;
  yd_tp_index_t                    succ_index;
  logic                            repeat_index;
  logic                            push;
  logic                            walk_end;
  logic                            cand_valid_q;
  yd_line_t                        cand_line_q;

  // Gate the flops that have no enable of their own
  yd_clock_gate u_walk_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (walk_clk)
  );

  // Take the walk's key, restarting with every taken trigger
  assign state = take_i ? WalkProbe : state_q;
  assign x = take_i ? take_key_i : x_q;
  assign line_o = yd_tp_key_line(x);
  assign slot_o = yd_tp_key_slot(x);

  // Follow the line state, read at the probe and replaced by every later
  // write to the line
  assign line_rd_o = (state == WalkProbe) && !rec_reads_i && !sweep_i;
  assign line_written = line_wr_en_i && line_wr_line_i == line_o;
  assign line_now = (line_fresh_q && !line_held_q) ? line_state_i : line_q;

  always_ff @(posedge walk_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_fresh_q <= 1'b0;
    end else begin
      line_fresh_q <= line_rd_o;
    end
  end

  // Keep whether the line held the key's index at the start of the probe
  // cycle when the line is also written in that cycle, because the read
  // word of that cycle is not defined
  always_ff @(posedge walk_clk) begin
    line_held_q     <= line_written;
    line_q          <= line_written ? line_wr_state_i : line_now;
    probe_old_hit_q <= line_wr_old_i.valid && line_wr_old_i.tag == yd_tp_key_cache_tag(x);
  end

  assign line_fresh_o = line_fresh_q;
  assign line_now_o = line_now;

  assign line_hit = line_now.valid && !(drop_i && drop_line_i == line_o) &&
      (line_now.tag == yd_tp_key_cache_tag(x));
  assign line_pending_same = line_now.pending && (line_now.tag == yd_tp_key_cache_tag(x));
  assign blocked = wb_start_i || (rec_pair_pending_i && rec_target_i.fold == x.fold);

  // Take the start values from the entry in n+3
  always_comb begin
    base_budget = budget_q;
    base_ahead = ahead_q;
    base_end = end_q;
    base_resume = resume_q;
    base_overwritten = overwritten_q;
    base_resume_index = resume_index_q;
    if (init_i) begin
      base_resume = init_resume_i;
      base_overwritten = init_overwritten_i;
      base_resume_index = yd_tp_key_index(init_word_i.end_key);
      if (init_resume_i) begin
        base_budget = budget_t'(degree_q) - budget_t'(init_word_i.ahead) + budget_t'(1);
        base_ahead = init_word_i.ahead - 1'b1;
        base_end = init_word_i.end_key;
      end else begin
        base_budget = budget_t'(degree_q);
        base_ahead = '0;
        base_end = trigger_key_i;
      end
    end
  end

  // Check the pair read against the trigger, the resumed end and the lines
  // pushed so far. A probe that missed read nothing.
  assign pair = yd_tp_pair_t'(rd_data_i[yd_tp_key_slot(x_q)]);
  assign match = pair.valid && (pair.tag == x_q.tag) && !pair_fail_o;
  assign succ_key = yd_tp_line_key(pair.successor);
  assign succ_index = yd_tp_key_index(succ_key);
  assign probe_hit = !(drop_i && drop_line_i == yd_tp_key_line(x_q)) &&
      (line_held_q ? probe_old_hit_q :
       (line_state_i.valid && line_state_i.tag == yd_tp_key_cache_tag(x_q)));
  assign spec_miss = spec_q && !probe_hit;
  assign lookup = (state == WalkLookup) || (state == WalkRead && spec_miss);

  // A pair read whose line held the key's index is used in its read cycle,
  // so its flag acts there. A failing pair does not match.
  assign pair_fail_o = state == WalkRead && !spec_miss && rd_error_i[yd_tp_key_slot(x_q)];
  assign pair_fail_line_o = yd_tp_key_line(x_q);

  // The trigger's own record goes ahead of its first pair, so a pair recorded
  // into the trigger's slot hides the pair the first read returned
  assign match_first = match && !base_overwritten;

  always_comb begin
    repeat_index = succ_index == yd_tp_key_index(trigger_key_i);
    if (base_resume && succ_index == base_resume_index) begin
      repeat_index = 1'b1;
    end
    for (int unsigned v = 0; v < Pushes; v++) begin
      if (count_t'(v) < count_q && pushed_q[v] == succ_index) begin
        repeat_index = 1'b1;
      end
    end
  end

  // Step the walk
  always_comb begin
    state_d = state;
    step0_d = take_i ? 1'b1 : step0_q;
    x_d = x;
    resume_d = base_resume;
    overwritten_d = base_overwritten;
    budget_d = base_budget;
    pred_valid_d = pred_valid_q;
    pred_d = pred_q;
    end_d = base_end;
    ahead_d = base_ahead;
    count_d = take_i ? '0 : count_q;
    read_o = 1'b0;
    map_read_o = 1'b0;
    miss_now = 1'b0;
    walk_end = 1'b0;
    push = 1'b0;
    // A probe that missed looks the line up in its read cycle
    if (lookup) begin
      state_d = WalkLookup;
      if (line_hit) begin
        if (!blocked) begin
          read_o  = 1'b1;
          state_d = WalkRead;
        end
      end else if (line_pending_same) begin
        state_d = WalkLookup;
      end else if (line_now.pending || flush_active_i || !slot_free_i) begin
        walk_end = 1'b1;
      end else if (map_ready_q) begin
        miss_now = 1'b1;
        walk_end = !map_bit_i;
      end else if (!rec_miss_busy_i) begin
        map_read_o = 1'b1;
        state_d = WalkMiss;
      end
    end else begin
      unique case (state)
      WalkProbe: begin
        map_read_o = !sweep_i && !rec_reads_i && !rec_miss_busy_i && !alloc_block_i;
        if (sweep_i) begin
          walk_end = 1'b1;
        end else if (rec_reads_i) begin
          state_d = WalkProbe;
        end else if (!blocked) begin
          read_o  = 1'b1;
          state_d = WalkRead;
        end else begin
          state_d = WalkLookup;
        end
      end
      WalkMiss: begin
        if (!map_bit_i) begin
          walk_end = 1'b1;
        end else if (line_hit || line_now.pending || alloc_block_i) begin
          state_d = WalkLookup;
        end else if (flush_active_i || !slot_free_i) begin
          walk_end = 1'b1;
        end else begin
          state_d = WalkLookup;
        end
      end
      WalkRead: begin
        begin
          step0_d = 1'b0;
          if (step0_q) begin
            pred_valid_d = match_first;
            pred_d = succ_key;
          end
          if (step0_q && base_resume) begin
            if (base_budget <= 0) begin
              walk_end = 1'b1;
            end else begin
              x_d = base_end;
              state_d = WalkProbe;
            end
          end else if (!(step0_q ? match_first : match) || repeat_index) begin
            walk_end = 1'b1;
          end else begin
            push = 1'b1;
            end_d = succ_key;
            ahead_d = base_ahead + 1'b1;
            budget_d = base_budget - 1'b1;
            count_d = count_q + 1'b1;
            if (base_budget == budget_t'(1)) begin
              walk_end = 1'b1;
            end else begin
              x_d = succ_key;
              state_d = WalkProbe;
            end
          end
        end
      end
      default: begin
        state_d = WalkIdle;
      end
      endcase
    end
    if (walk_end) begin
      state_d = WalkIdle;
    end
  end

  // Allocate the line of a miss whose map bit is set, after the record stage
  assign alloc_o = ((state_q == WalkMiss) || miss_now) && !take_i && map_bit_i && !line_hit &&
      !line_now.pending && !flush_active_i && slot_free_i && !alloc_block_i;

  // Read the map with a probe when the record stage leaves the miss unit
  // free, so that a line that misses can be allocated in the next cycle. The
  // read is left out in a cycle that writes a line state, which keeps the
  // cycle's macro enables within the activity count's 15.
  always_ff @(posedge walk_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      map_ready_q <= 1'b0;
    end else begin
      map_ready_q <= map_read_o && state == WalkProbe;
    end
  end
  assign alloc_index_o = yd_tp_key_index(x);
  assign victim_tag_o = line_now.tag;
  assign victim_dirty_o = line_now.valid && line_now.dirty;

  // Write the walk word when a walk ends after its first pair, or with the
  // registered values when a new trigger cuts it short. A walk cut in the
  // cycle of its first read has not read it, and a probe that missed has
  // read nothing.
  assign word_o = '{
          zero: '0,
          pred_valid: pred_valid_q,
          pred: pred_q,
          end_key: end_q,
          ahead: ahead_q
      };

  always_comb begin
    wr_en_o = 1'b0;
    wr_word_o = '{
        zero: '0,
        pred_valid: pred_valid_d,
        pred: pred_d,
        end_key: end_d,
        ahead: ahead_d
    };
    if (take_i) begin
      wr_en_o   = (state_q != WalkIdle) && !step0_q;
      wr_word_o = word_o;
    end else if (walk_end && (!step0_q || (state_q == WalkRead && !spec_miss))) begin
      wr_en_o = 1'b1;
    end
  end

  always_ff @(posedge walk_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      step0_q <= 1'b0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      step0_q <= step0_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge walk_clk) begin
    spec_q        <= state == WalkProbe;
    resume_q      <= resume_d;
    overwritten_q <= overwritten_d;
    budget_q      <= budget_d;
    ahead_q       <= ahead_d;
  end

  // Clock the trigger fields for a qualifying demand and load them at a
  // take. The take is too deep for a gate enable, so a dropped demand keeps
  // them by the hold multiplexer.
  assign trigger_en = clk_en_i && qualify_i;

  yd_clock_gate u_trigger_gate (
      .clk_i    (clk_i),
      .en_i     (trigger_en),
      .test_en_i(test_en_i),
      .clk_o    (trigger_clk)
  );

  always_ff @(posedge trigger_clk) begin
    if (take_i) begin
      pc_hash_q <= take_pc_hash_i;
      level_q   <= take_level_i;
      degree_q  <= take_degree_i;
    end
  end

  // Clock the key for a qualifying demand and after every read. The next
  // key holds the key unless a take or a read changes it.
  assign x_en = clk_en_i && (qualify_i || state_q == WalkRead);

  yd_clock_gate u_x_gate (
      .clk_i    (clk_i),
      .en_i     (x_en),
      .test_en_i(test_en_i),
      .clk_o    (x_clk)
  );

  always_ff @(posedge x_clk) begin
    x_q <= x_d;
  end

  // Clock the prediction in every first read
  assign pred_en = clk_en_i && state_q == WalkRead && step0_q;

  yd_clock_gate u_pred_gate (
      .clk_i    (clk_i),
      .en_i     (pred_en),
      .test_en_i(test_en_i),
      .clk_o    (pred_clk)
  );

  always_ff @(posedge pred_clk) begin
    pred_valid_q <= pred_valid_d;
    pred_q       <= pred_d;
  end

  // Clock the end key at the start values and after every read
  assign end_en = clk_en_i && (init_load_i || state_q == WalkRead);

  yd_clock_gate u_end_gate (
      .clk_i    (clk_i),
      .en_i     (end_en),
      .test_en_i(test_en_i),
      .clk_o    (end_clk)
  );

  always_ff @(posedge end_clk) begin
    end_q <= end_d;
  end

  // Clock the resumed end's index with the start values
  assign resume_en = clk_en_i && init_load_i;

  yd_clock_gate u_resume_gate (
      .clk_i    (clk_i),
      .en_i     (resume_en),
      .test_en_i(test_en_i),
      .clk_o    (resume_clk)
  );

  always_ff @(posedge resume_clk) begin
    resume_index_q <= base_resume_index;
  end

  // Clock each pushed index while it is the next free one. A read that does
  // not push leaves it past the count, where it is never compared.
  for (genvar v = 0; v < Pushes; v++) begin : g_pushed
    assign pushed_en[v] = clk_en_i && state_q == WalkRead && count_q == count_t'(v);

    yd_clock_gate u_pushed_gate (
        .clk_i    (clk_i),
        .en_i     (pushed_en[v]),
        .test_en_i(test_en_i),
        .clk_o    (pushed_clk[v])
    );

    yd_tp_index_t index_q;

    always_ff @(posedge pushed_clk[v]) begin
      index_q <= succ_index;
    end

    assign pushed_q[v] = index_q;
  end

  // Register the pushed successor. The line register loads every cycle and is
  // read only while the candidate is valid.
  always_ff @(posedge walk_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= push;
    end
  end

  always_ff @(posedge walk_clk) begin
    cand_line_q <= pair.successor;
  end

  assign cand_valid_o = cand_valid_q;
  always_comb begin
    cand_o = '0;
    cand_o.trigger = cand_line_q;
    cand_o.offset = '0;
    cand_o.huge = 1'b0;
    cand_o.engine = YD_ENG_TEMPORAL;
    cand_o.pc_hash = pc_hash_q;
    cand_o.level = level_q;
  end

  assign active_o = state_q != WalkIdle;

  // Gated groups hold while their gates are closed
  `YD_ASSERT(walk_hold, $past(rst_ni) && !$past(clk_en_i) |->
             $stable({state_q, step0_q, count_q, line_fresh_q, map_ready_q, cand_valid_q}))
  `YD_ASSERT(trigger_hold, $past(rst_ni) && !$past(trigger_en) |-> $stable({pc_hash_q, level_q, degree_q}))
  `YD_ASSERT(trigger_load, $past(rst_ni) && !$past(take_i) |-> $stable({pc_hash_q, level_q, degree_q}))
  `YD_ASSERT(x_hold, $past(rst_ni) && !$past(x_en) |-> $stable(x_q))
  `YD_ASSERT(x_load, $past(rst_ni) && !$past(take_i || state_q == WalkRead) |-> $stable(x_q))
  `YD_ASSERT(pred_hold, $past(rst_ni) && !$past(pred_en) |-> $stable({pred_valid_q, pred_q}))
  `YD_ASSERT(end_hold, $past(rst_ni) && !$past(end_en) |-> $stable(end_q))
  `YD_ASSERT(resume_hold, $past(rst_ni) && !$past(resume_en) |-> $stable(resume_index_q))

  // Check the pushed indexes as one vector, because the simulator shares one
  // $past among the iterations of a generate loop
  logic [Pushes*YD_MD_INDEX_W-1:0] pushed_flat;
  logic [Pushes*YD_MD_INDEX_W-1:0] pushed_open;
  always_comb begin
    for (int unsigned v = 0; v < Pushes; v++) begin
      pushed_flat[v*YD_MD_INDEX_W+:YD_MD_INDEX_W] = pushed_q[v];
      pushed_open[v*YD_MD_INDEX_W+:YD_MD_INDEX_W] = {YD_MD_INDEX_W{pushed_en[v]}};
    end
  end

  `YD_ASSERT(pushed_hold, $past(rst_ni) |-> ((pushed_flat ^ $past(pushed_flat)) & ~$past(pushed_open)) == '0)

  // A walk reads one pair at a time and pushes at most its degree
  `YD_ASSERT_NEVER(read_while_blocked, read_o && blocked)
  `YD_ASSERT_NEVER(failing_pair_pushed, pair_fail_o && (push || match))
  `YD_ASSERT_NEVER(dropped_line_read, read_o && drop_i && drop_line_i == line_o && state != WalkProbe)
  `YD_ASSERT(count_in_range, count_q <= count_t'(YD_MAX_DEGREE))
  `YD_ASSERT(push_before_last, push |-> count_q < count_t'(YD_MAX_DEGREE))
  `YD_ASSERT(cand_known, cand_valid_o |-> !$isunknown(cand_o))
  `YD_ASSERT(ahead_in_range, wr_en_o |-> wr_word_o.ahead <= YD_TP_AHEAD_W'(YD_MAX_DEGREE))
  `YD_ASSERT(degree_in_range, take_i |-> take_degree_i <= yd_degree_t'(YD_MAX_DEGREE))

  `YD_COVER(cover_pair_fail, pair_fail_o)
  `YD_COVER(cover_resume, state_q == WalkRead && step0_q && !spec_miss && base_resume)
  `YD_COVER(cover_spec_miss, state_q == WalkRead && spec_miss)
  `YD_COVER(cover_cut_at_first_read, take_i && state_q == WalkRead && step0_q)
  `YD_COVER(cover_own_slot_record, state_q == WalkRead && step0_q && !spec_miss && base_overwritten)

endmodule
