// Yardarm-PF sample table

`include "yd_assert.svh"

module yd_sample_table
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the epoch length and dead threshold are read
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Demand and report ports
    input yd_sample_demand_t    demand_i,
    input logic                 alloc_i,
    input yd_pc_engine_report_t confirm_i,
    input yd_pc_report_t        filter_report_i,
    input yd_pc_engine_report_t issue_report_i,
    input logic                 flush_i,

    // Allocation table tags
    input logic [YD_ALLOC_ENTRIES-1:0]                     tag_valid_i,
    input logic [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag_i,

    // Evaluation queue
    input  logic           snap_ready_i,
    output logic           snap_valid_o,
    output yd_epoch_snap_t snap_o,

    // Dead reset and events
    output yd_dead_reset_t dead_reset_o,
    output logic           evt_epoch_close_o,
    output logic           evt_epoch_postponed_o,
    output logic           evt_dead_reset_o
);

  localparam int unsigned QueueDepth = YD_EVAL_QUEUE_DEPTH;
  localparam yd_count_t CountMax = '1;

  typedef logic [YD_ALLOC_WAYS-1:0] way_vec_t;
  typedef logic [YD_ALLOC_SET_W-1:0] set_idx_t;

  // Issued and confirmed of one engine, updated together
  typedef struct packed {
    yd_count_t issued;
    yd_count_t confirmed;
  } count_pair_t;

  // Result of a lookup by PC hash
  typedef struct packed {
    logic          hit;
    way_vec_t      way_hit;
    yd_alloc_idx_t entry;
  } lookup_t;

  // One read-modify-write lane of the counter store
  typedef struct packed {
    logic          write;
    yd_alloc_idx_t entry;
    yd_engine_e    engine;
    logic          inc_issued;
    logic          inc_confirmed;
    logic          cleared;
    logic          halve;
    count_pair_t   base;
    count_pair_t   result;
  } lane_t;

  localparam int unsigned LaneIssue = 0;
  localparam int unsigned LaneConfirm = 1;
  localparam int unsigned NumLanes = 2;

  // Find the entry holding a PC hash among the four ways of its set
  function automatic lookup_t lookup(logic valid, yd_pc_hash_t hash,
                                     logic [YD_ALLOC_ENTRIES-1:0] tag_valid,
                                     logic [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tags);
    lookup_t  result;
    set_idx_t set;
    set = hash[YD_ALLOC_SET_W-1:0];
    result = '0;
    for (int way = 0; way < YD_ALLOC_WAYS; way++) begin
      result.way_hit[way] = valid && tag_valid[{set, YD_ALLOC_WAY_W'(way)}] &&
          tags[{set, YD_ALLOC_WAY_W'(way)}] == hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W];
      if (result.way_hit[way]) begin
        result.entry = {set, YD_ALLOC_WAY_W'(way)};
      end
    end
    result.hit = |result.way_hit;
    return result;
  endfunction

  // Counter store. Issued and confirmed hold no reset because every entry is
  // cleared when the allocation table allocates it, as a RAM would be. Each
  // cycle reads one pair per lane and the demand entry's four pairs, and
  // writes the two lane pairs and the demand entry's clear.
  count_pair_t [YD_ALLOC_ENTRIES-1:0][YD_NUM_ENGINES-1:0] count_q;

  // Demand side state
  logic [YD_ALLOC_ENTRIES-1:0][YD_EPOCH_W-1:0] demand_count_q;
  logic [YD_ALLOC_ENTRIES-1:0][YD_DEAD_W-1:0] dead_count_q;
  logic [YD_ALLOC_ENTRIES-1:0] filter_flag_q;

  // Evaluation queue
  logic [QueueDepth-1:0] slot_valid_q;
  yd_epoch_snap_t [QueueDepth-1:0] slot_q;
  logic [QueueDepth-1:0][QueueDepth-1:0] older_q;

  lookup_t confirm_hit;
  lookup_t filter_hit;
  lookup_t issue_hit;
  lane_t [NumLanes-1:0] lane;

  logic demand_valid;
  yd_alloc_idx_t demand_entry;
  logic [YD_EPOCH_W-1:0] count_base;
  logic [YD_EPOCH_W:0] count_next;
  logic [YD_DEAD_W-1:0] dead_base;
  logic [YD_DEAD_W:0] dead_next;
  logic flag_seen;
  logic dead_fire;
  logic close_due;
  logic queue_full;
  logic close_push;
  logic close_postpone;
  logic entry_clear;
  count_pair_t [YD_NUM_ENGINES-1:0] snap_pairs;
  yd_epoch_snap_t snap_new;

  logic [QueueDepth-1:0] head_onehot;
  logic [QueueDepth-1:0] free_onehot;
  logic [QueueDepth-1:0] slot_discard;
  logic pop;

  // Look up the report ports
  always_comb begin
    confirm_hit = lookup(confirm_i.valid, confirm_i.pc_hash, tag_valid_i, tag_i);
    filter_hit  = lookup(filter_report_i.valid, filter_report_i.pc_hash, tag_valid_i, tag_i);
    issue_hit   = lookup(issue_report_i.valid, issue_report_i.pc_hash, tag_valid_i, tag_i);
  end

  // Decode the demand
  assign demand_valid = demand_i.valid;
  assign demand_entry = demand_i.entry;

  // Apply the allocation clear ahead of the demand
  assign count_base = alloc_i ? '0 : demand_count_q[demand_entry];
  assign dead_base = alloc_i ? '0 : dead_count_q[demand_entry];

  // Count a same-cycle filter report as arriving before the demand
  assign flag_seen = (!alloc_i && filter_flag_q[demand_entry]) ||
      (filter_hit.hit && filter_hit.entry == demand_entry);

  // Advance the dead counter
  assign dead_next = flag_seen ? '0 : {1'b0, dead_base} + 1'b1;
  assign dead_fire = demand_valid && demand_i.has_ia && dead_next >= {1'b0, cfg_i.dead_threshold};

  // Close the epoch
  assign count_next = {1'b0, count_base} + 1'b1;
  assign close_due = demand_valid && count_next >= {1'b0, cfg_i.epoch_len};
  assign queue_full = &slot_valid_q;
  assign close_push = close_due && !dead_fire && !queue_full;
  assign close_postpone = close_due && !dead_fire && queue_full;
  assign entry_clear = demand_valid && (alloc_i || dead_fire || close_push);

  // Read the snapshot as the entry stands at the start of the cycle
  assign snap_pairs = alloc_i ? '0 : count_q[demand_entry];

  always_comb begin
    snap_new = '0;
    snap_new.entry = demand_entry;
    snap_new.pc_hash = demand_i.pc_hash;
    for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
      snap_new.issued[engine] = snap_pairs[engine].issued;
      snap_new.confirmed[engine] = snap_pairs[engine].confirmed;
    end
  end

  // Form the issue and confirm lanes. A confirmation of the pair the issue
  // lane already writes is merged into that lane, so the two lanes never
  // write one pair.
  always_comb begin
    lane = '0;

    lane[LaneIssue].entry = issue_hit.entry;
    lane[LaneIssue].engine = issue_report_i.engine;
    lane[LaneIssue].inc_issued = issue_hit.hit;
    lane[LaneIssue].inc_confirmed = issue_hit.hit && confirm_hit.hit &&
        confirm_hit.entry == issue_hit.entry && confirm_i.engine == issue_report_i.engine;
    lane[LaneIssue].write = issue_hit.hit;

    lane[LaneConfirm].entry = confirm_hit.entry;
    lane[LaneConfirm].engine = confirm_i.engine;
    lane[LaneConfirm].inc_confirmed = confirm_hit.hit;
    lane[LaneConfirm].write = confirm_hit.hit && !lane[LaneIssue].inc_confirmed;

    // Read each lane pair from the ways of its set, then select the hit way
    for (int way = 0; way < YD_ALLOC_WAYS; way++) begin
      if (issue_hit.way_hit[way]) begin
        lane[LaneIssue].base = count_q[{
          issue_report_i.pc_hash[YD_ALLOC_SET_W-1:0], YD_ALLOC_WAY_W'(way)
        }][issue_report_i.engine];
      end
      if (confirm_hit.way_hit[way]) begin
        lane[LaneConfirm].base = count_q[{
          confirm_i.pc_hash[YD_ALLOC_SET_W-1:0], YD_ALLOC_WAY_W'(way)
        }][confirm_i.engine];
      end
    end

    // Halve both counters of the pair ahead of an increment that would overflow
    for (int l = 0; l < NumLanes; l++) begin
      lane[l].halve = (lane[l].inc_issued && lane[l].base.issued == CountMax) ||
          (lane[l].inc_confirmed && lane[l].base.confirmed == CountMax);
      lane[l].result = lane[l].halve ? count_pair_t'({lane[l].base.issued >> 1,
                                                       lane[l].base.confirmed >> 1})
                                     : lane[l].base;
      lane[l].result.issued = lane[l].result.issued + yd_count_t'(lane[l].inc_issued);
      lane[l].result.confirmed = lane[l].result.confirmed + yd_count_t'(lane[l].inc_confirmed);
    end

    // Restart a pair whose entry clears this cycle from its increments alone.
    // The clear is selected last because it waits for the dead counter.
    for (int l = 0; l < NumLanes; l++) begin
      lane[l].cleared = entry_clear && lane[l].entry == demand_entry;
      if (lane[l].cleared) begin
        lane[l].halve = 1'b0;
        lane[l].result.issued = yd_count_t'(lane[l].inc_issued);
        lane[l].result.confirmed = yd_count_t'(lane[l].inc_confirmed);
      end
    end
  end

  // Write the counter store
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < YD_ALLOC_ENTRIES; entry++) begin
      if (entry_clear && demand_entry == yd_alloc_idx_t'(entry)) begin
        count_q[entry] <= '0;
      end
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (lane[l].write) begin
        count_q[lane[l].entry][lane[l].engine] <= lane[l].result;
      end
    end
  end

  // Update the demand, dead and filter state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_count_q <= '0;
      dead_count_q   <= '0;
      filter_flag_q  <= '0;
    end else if (flush_i) begin
      demand_count_q <= '0;
      dead_count_q   <= '0;
      filter_flag_q  <= '0;
    end else begin
      if (filter_hit.hit) begin
        filter_flag_q[filter_hit.entry] <= 1'b1;
      end
      if (demand_valid) begin
        filter_flag_q[demand_entry] <= 1'b0;

        if (dead_fire || close_push) begin
          demand_count_q[demand_entry] <= '0;
        end else if (close_postpone) begin
          demand_count_q[demand_entry] <= cfg_i.epoch_len;
        end else begin
          demand_count_q[demand_entry] <= count_next[YD_EPOCH_W-1:0];
        end

        if (dead_fire) begin
          dead_count_q[demand_entry] <= '0;
        end else if (demand_i.has_ia) begin
          dead_count_q[demand_entry] <= dead_next[YD_DEAD_W-1:0];
        end else begin
          dead_count_q[demand_entry] <= dead_base;
        end
      end
    end
  end

  // Select the oldest snapshot and the lowest free slot
  always_comb begin
    head_onehot = '0;
    free_onehot = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      head_onehot[slot] = slot_valid_q[slot];
      for (int other = 0; other < QueueDepth; other++) begin
        if (other != slot && slot_valid_q[other] && older_q[other][slot]) begin
          head_onehot[slot] = 1'b0;
        end
      end
    end
    for (int slot = QueueDepth - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        free_onehot = '0;
        free_onehot[slot] = 1'b1;
      end
    end
  end

  always_comb begin
    snap_o = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (head_onehot[slot]) begin
        snap_o = slot_q[slot];
      end
    end
  end

  assign snap_valid_o = |slot_valid_q;
  assign pop = snap_valid_o && snap_ready_i;

  // Discard the queued snapshots of a dead entry
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      slot_discard[slot] = dead_fire && slot_q[slot].entry == demand_entry;
    end
  end

  // Update slot valid bits and ages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      older_q <= '0;
    end else begin
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if ((pop && head_onehot[slot]) || slot_discard[slot]) begin
          slot_valid_q[slot] <= 1'b0;
        end
        if (close_push && free_onehot[slot]) begin
          slot_valid_q[slot] <= 1'b1;
          for (int other = 0; other < QueueDepth; other++) begin
            older_q[slot][other] <= 1'b0;
            older_q[other][slot] <= other != slot;
          end
        end
      end
    end
  end

  // Write the snapshot into its slot
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (close_push && free_onehot[slot]) begin
        slot_q[slot] <= snap_new;
      end
    end
  end

  // Drive the dead reset and events
  assign dead_reset_o.valid = dead_fire;
  assign dead_reset_o.entry = demand_entry;
  assign dead_reset_o.pc_hash = demand_i.pc_hash;
  assign evt_epoch_close_o = close_push;
  assign evt_epoch_postponed_o = close_postpone;
  assign evt_dead_reset_o = dead_fire;

`ifndef SYNTHESIS
  // Stamp each snapshot with its arrival number for the order check
  logic [31:0] push_seq_q;
  logic [QueueDepth-1:0][31:0] slot_seq_q;
  logic [31:0] head_seq;
  logic [31:0] pop_seq_q;
  logic pop_seen_q;
  logic age_conflict;

  always_comb begin
    head_seq = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (head_onehot[slot]) begin
        head_seq = slot_seq_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
      slot_seq_q <= '0;
      pop_seq_q  <= '0;
      pop_seen_q <= 1'b0;
    end else begin
      if (close_push) begin
        push_seq_q <= push_seq_q + 1'b1;
        for (int slot = 0; slot < QueueDepth; slot++) begin
          if (free_onehot[slot]) begin
            slot_seq_q[slot] <= push_seq_q;
          end
        end
      end
      if (pop) begin
        pop_seq_q  <= head_seq;
        pop_seen_q <= 1'b1;
      end
    end
  end

  // Flag two valid slots whose ages disagree
  always_comb begin
    age_conflict = 1'b0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      for (int other = 0; other < QueueDepth; other++) begin
        if (other != slot && slot_valid_q[slot] && slot_valid_q[other] &&
            older_q[slot][other] == older_q[other][slot]) begin
          age_conflict = 1'b1;
        end
      end
    end
  end

  // Keep the entry of the last dead reset and of the last postponed close
  logic dead_seen_q;
  yd_alloc_idx_t dead_entry_q;
  yd_alloc_idx_t postponed_entry_q;
  logic [YD_EPOCH_W-1:0] postponed_length_q;
  logic [QueueDepth-1:0] dead_entry_slots;
  logic postponed_count_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_seen_q <= 1'b0;
      dead_entry_q <= '0;
      postponed_entry_q <= '0;
      postponed_length_q <= '0;
    end else begin
      dead_seen_q <= dead_fire;
      dead_entry_q <= demand_entry;
      postponed_entry_q <= demand_entry;
      postponed_length_q <= cfg_i.epoch_len;
    end
  end

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      dead_entry_slots[slot] = slot_valid_q[slot] && slot_q[slot].entry == dead_entry_q;
    end
  end

  assign postponed_count_held = demand_count_q[postponed_entry_q] == postponed_length_q;

  // Name the conditions the checks below refer to
  logic head_waits;
  logic lanes_collide;
  logic [NumLanes-1:0] halved_together;
  logic [NumLanes-1:0] counted_up;
  logic [NumLanes-1:0] restarted;

  assign head_waits = snap_valid_o && !snap_ready_i && !(dead_fire && snap_o.entry == demand_entry);
  assign lanes_collide = lane[LaneIssue].write && lane[LaneConfirm].write &&
      lane[LaneIssue].entry == lane[LaneConfirm].entry &&
      lane[LaneIssue].engine == lane[LaneConfirm].engine;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      halved_together[l] =
          lane[l].result.issued - yd_count_t'(lane[l].inc_issued) == lane[l].base.issued >> 1 &&
          lane[l].result.confirmed - yd_count_t'(lane[l].inc_confirmed) ==
          lane[l].base.confirmed >> 1;
      counted_up[l] = lane[l].result.issued >= lane[l].base.issued &&
          lane[l].result.confirmed >= lane[l].base.confirmed;
      restarted[l] = lane[l].result.issued == yd_count_t'(lane[l].inc_issued) &&
          lane[l].result.confirmed == yd_count_t'(lane[l].inc_confirmed);
    end
  end
`endif

  // Queue checks
  `YD_ASSERT_NEVER(queue_push_overflow, close_push && |(free_onehot & slot_valid_q))
  `YD_ASSERT(queue_push_has_slot, close_push |-> $onehot(free_onehot))
  `YD_ASSERT_ONEHOT0(queue_head_onehot, head_onehot)
  `YD_ASSERT(queue_head_present, snap_valid_o |-> $onehot(head_onehot))
  `YD_ASSERT_NEVER(queue_age_conflict, age_conflict)
  `YD_ASSERT(queue_order, pop && pop_seen_q |-> head_seq > pop_seq_q)
  `YD_ASSERT(queue_snap_stable, head_waits |=> snap_valid_o && $stable(snap_o))

  // Demand checks
  `YD_ASSERT_NEVER(dead_entry_left_queued, dead_seen_q && |dead_entry_slots)
  `YD_ASSERT(postpone_holds_count, close_postpone |=> postponed_count_held)

  // Lookup checks
  `YD_ASSERT_ONEHOT0(confirm_lookup_onehot, confirm_hit.way_hit)
  `YD_ASSERT_ONEHOT0(filter_lookup_onehot, filter_hit.way_hit)
  `YD_ASSERT_ONEHOT0(issue_lookup_onehot, issue_hit.way_hit)

  // Counter checks
  `YD_ASSERT_NEVER(lanes_same_pair, lanes_collide)
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane_checks
    `YD_ASSERT(halve_both, lane[l].write && lane[l].halve |-> halved_together[l])
    `YD_ASSERT(count_no_wrap, lane[l].write && !lane[l].cleared && !lane[l].halve |-> counted_up[l])
    `YD_ASSERT(clear_restarts, lane[l].write && lane[l].cleared |-> restarted[l])
    `YD_ASSERT_KNOWN(lane_result_known, lane[l].write ? lane[l].result : '0)
  end

  // Output checks
  `YD_ASSERT_KNOWN(snap_valid_known, snap_valid_o)
  `YD_ASSERT_KNOWN(snap_known, snap_valid_o ? snap_o : '0)
  `YD_ASSERT_KNOWN(dead_reset_valid_known, dead_reset_o.valid)
  `YD_ASSERT_KNOWN(dead_reset_known, dead_reset_o.valid ? dead_reset_o : '0)
  `YD_ASSERT_KNOWN(evt_known, {evt_epoch_postponed_o, evt_dead_reset_o})

  // Coverage
  `YD_COVER(cover_postpone, close_postpone)
  `YD_COVER(cover_dead_reset_full_queue, dead_fire && queue_full && |slot_discard)
  `YD_COVER(cover_halve_two_increments, lane[LaneIssue].halve && lane[LaneIssue].inc_confirmed)

endmodule
