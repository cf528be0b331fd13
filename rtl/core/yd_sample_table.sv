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

    // Demand entry a cycle ahead, from the allocation lookup
    input logic          lookup_valid_i,
    input yd_alloc_idx_t lookup_entry_i,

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
  typedef logic [YD_NUM_ENGINES-1:0] engine_vec_t;

  // Issued and confirmed of one engine, updated together
  typedef struct packed {
    yd_count_t issued;
    yd_count_t confirmed;
  } count_pair_t;

  // Every pair of one entry, one register file word
  typedef count_pair_t [YD_NUM_ENGINES-1:0] count_word_t;

  localparam int unsigned CountWordW = $bits(count_word_t);

  // Demand and dead counters of one entry, kept in the low bits of a word of
  // the only register file geometry that has 64 rows
  typedef struct packed {
    logic [YD_EPOCH_W-1:0] demand_count;
    logic [YD_DEAD_W-1:0]  dead_count;
  } demand_state_t;

  localparam int unsigned StateWordW = 64;

  // Queued snapshot without its counts, which sit in a register file row per
  // slot
  typedef struct packed {
    yd_alloc_idx_t entry;
    yd_pc_hash_t   pc_hash;
  } slot_tag_t;

  typedef logic [$clog2(QueueDepth)-1:0] slot_idx_t;

  // Result of a lookup by PC hash
  typedef struct packed {
    logic          hit;
    way_vec_t      way_hit;
    yd_alloc_idx_t entry;
  } lookup_t;

  // One read-modify-write of an entry's counter word
  typedef struct packed {
    logic          valid;
    yd_alloc_idx_t entry;
    engine_vec_t   inc_issued;
    engine_vec_t   inc_confirmed;
  } lane_t;

  // Each lane writes its own bank, and each reader has a copy of both banks
  localparam int unsigned LaneIssue = 0;
  localparam int unsigned LaneConfirm = 1;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned ReaderSnap = NumLanes;
  localparam int unsigned NumReaders = NumLanes + 1;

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

  // Counter banks and their bookkeeping. The register files are not reset, so
  // every entry starts with its clear pending and reads as zero until written.
  logic [YD_ALLOC_ENTRIES-1:0] clear_pending_q;
  logic [YD_ALLOC_ENTRIES-1:0] latest_bank_q;
  logic [NumLanes-1:0] forward_valid_q;
  yd_alloc_idx_t [NumLanes-1:0] forward_entry_q;
  count_word_t [NumLanes-1:0] forward_word_q;

  // Demand side state. As with the counter banks, a set clear bit makes an
  // entry read as zero until its next write.
  logic [YD_ALLOC_ENTRIES-1:0] state_clear_q;
  logic state_forward_valid_q;
  yd_alloc_idx_t state_forward_entry_q;
  demand_state_t state_forward_q;
  logic [YD_ALLOC_ENTRIES-1:0] filter_flag_q;

  // Evaluation queue
  logic [QueueDepth-1:0] slot_valid_q;
  logic [QueueDepth-1:0] slot_valid_d;
  slot_tag_t [QueueDepth-1:0] slot_q;
  logic [QueueDepth-1:0][QueueDepth-1:0] older_q;
  logic [QueueDepth-1:0][QueueDepth-1:0] older_d;
  logic head_from_push_q;
  count_word_t push_word_q;

  lookup_t confirm_hit;
  lookup_t filter_hit;
  lookup_t issue_hit;
  logic lanes_merge;
  lane_t [NumLanes-1:0] lane;
  lane_t [NumLanes-1:0] lane_q;

  logic [NumReaders-1:0] read_en;
  yd_alloc_idx_t [NumReaders-1:0] read_entry;
  count_word_t [NumReaders-1:0][NumLanes-1:0] read_word;
  yd_alloc_idx_t [NumReaders-1:0] view_entry;
  logic [NumReaders-1:0] view_bank;
  logic [NumReaders-1:0] view_forward;
  count_word_t [NumReaders-1:0] view_word;
  engine_vec_t [NumLanes-1:0] halve;
  count_word_t [NumLanes-1:0] result_word;
  logic [NumLanes-1:0] write_en;

  logic demand_valid;
  yd_alloc_idx_t demand_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [StateWordW-1:0] state_read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  demand_state_t state_read;
  logic state_forward;
  demand_state_t state_view;
  demand_state_t state_write;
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
  count_word_t snap_word;
  slot_tag_t snap_new;

  logic [QueueDepth-1:0] head_onehot;
  logic [QueueDepth-1:0] free_onehot;
  logic [QueueDepth-1:0] slot_discard;
  logic [QueueDepth-1:0] slot_left;
  logic [QueueDepth-1:0] next_head_onehot;
  slot_idx_t free_slot;
  slot_idx_t next_head_slot;
  count_word_t slot_read_word;
  count_word_t head_word;
  slot_tag_t head_tag;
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

  // Read the demand and dead counters with the snapshot, a cycle ahead
  yd_ram_1r1w #(
      .DEPTH(YD_ALLOC_ENTRIES),
      .WIDTH(StateWordW)
  ) u_demand_state (
      .clk_i    (clk_i),
      .rd_en_i  (lookup_valid_i),
      .rd_addr_i(lookup_entry_i),
      .rd_data_o(state_read_word),
      .wr_en_i  (demand_valid),
      .wr_addr_i(demand_entry),
      .wr_data_i(StateWordW'(state_write))
  );

  // Forward last cycle's write past the register file
  assign state_read = state_read_word[$bits(demand_state_t)-1:0];
  assign state_forward = state_forward_valid_q && state_forward_entry_q == demand_entry;

  always_comb begin
    if (state_clear_q[demand_entry]) begin
      state_view = '0;
    end else if (state_forward) begin
      state_view = state_forward_q;
    end else begin
      state_view = state_read;
    end
  end

  // Apply the allocation clear ahead of the demand
  assign count_base = alloc_i ? '0 : state_view.demand_count;
  assign dead_base = alloc_i ? '0 : state_view.dead_count;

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

  // Form the lanes. A confirmation of the entry the issue lane already
  // updates is merged into that lane, so the two lanes never write one entry
  // in one cycle and each written word is complete.
  always_comb begin
    lane = '0;
    lanes_merge = issue_hit.hit && confirm_hit.hit && confirm_hit.entry == issue_hit.entry;

    lane[LaneIssue].valid = issue_hit.hit;
    lane[LaneIssue].entry = issue_hit.entry;
    lane[LaneIssue].inc_issued[issue_report_i.engine] = issue_hit.hit;
    lane[LaneIssue].inc_confirmed[confirm_i.engine] = lanes_merge;

    lane[LaneConfirm].valid = confirm_hit.hit && !lanes_merge;
    lane[LaneConfirm].entry = confirm_hit.entry;
    lane[LaneConfirm].inc_confirmed[confirm_i.engine] = confirm_hit.hit && !lanes_merge;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else begin
      lane_q <= lane;
    end
  end

  // Launch the reads. The snapshot read uses the allocation lookup of cycle
  // n+1, so its word arrives with the demand.
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      read_en[l] = lane[l].valid;
      read_entry[l] = lane[l].entry;
      view_entry[l] = lane_q[l].entry;
    end
    read_en[ReaderSnap] = lookup_valid_i;
    read_entry[ReaderSnap] = lookup_entry_i;
    view_entry[ReaderSnap] = demand_entry;
  end

  for (genvar reader = 0; reader < NumReaders; reader++) begin : gen_reader
    for (genvar bank = 0; bank < NumLanes; bank++) begin : gen_bank
      yd_ram_1r1w #(
          .DEPTH(YD_ALLOC_ENTRIES),
          .WIDTH(CountWordW)
      ) u_counts (
          .clk_i    (clk_i),
          .rd_en_i  (read_en[reader]),
          .rd_addr_i(read_entry[reader]),
          .rd_data_o(read_word[reader][bank]),
          .wr_en_i  (write_en[bank]),
          .wr_addr_i(lane_q[bank].entry),
          .wr_data_i(result_word[bank])
      );

      // Check that the last write reached every copy of its bank
      `YD_ASSERT(
          forward_matches_bank,
          forward_valid_q[bank] |-> u_counts.mem_q[forward_entry_q[bank]] == forward_word_q[bank])
    end
  end

  // Take each reader's word from the bank holding the entry's latest write.
  // The read returns the word before last cycle's write, so that write is
  // forwarded, and a pending clear overrides both.
  always_comb begin
    for (int reader = 0; reader < NumReaders; reader++) begin
      view_bank[reader] = latest_bank_q[view_entry[reader]];
      view_forward[reader] = forward_valid_q[view_bank[reader]] &&
          forward_entry_q[view_bank[reader]] == view_entry[reader];
      if (clear_pending_q[view_entry[reader]]) begin
        view_word[reader] = '0;
      end else if (view_forward[reader]) begin
        view_word[reader] = forward_word_q[view_bank[reader]];
      end else begin
        view_word[reader] = read_word[reader][view_bank[reader]];
      end
    end
  end

  // Halve both counters of a pair ahead of an increment that would overflow
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      write_en[l] = lane_q[l].valid;
      for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
        halve[l][engine] =
            (lane_q[l].inc_issued[engine] && view_word[l][engine].issued == CountMax) ||
            (lane_q[l].inc_confirmed[engine] && view_word[l][engine].confirmed == CountMax);
        result_word[l][engine] = view_word[l][engine];
        if (halve[l][engine]) begin
          result_word[l][engine].issued = view_word[l][engine].issued >> 1;
          result_word[l][engine].confirmed = view_word[l][engine].confirmed >> 1;
        end
        result_word[l][engine].issued =
            result_word[l][engine].issued + yd_count_t'(lane_q[l].inc_issued[engine]);
        result_word[l][engine].confirmed =
            result_word[l][engine].confirmed + yd_count_t'(lane_q[l].inc_confirmed[engine]);
      end
    end
  end

  // Record the latest bank, the forwarded write and the pending clears. A
  // clear in the cycle of a write to its entry wins, because that write holds
  // increments from before the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '1;
      latest_bank_q   <= '0;
      forward_valid_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        forward_valid_q[l] <= write_en[l];
        if (write_en[l]) begin
          clear_pending_q[lane_q[l].entry] <= 1'b0;
          latest_bank_q[lane_q[l].entry]   <= 1'(l);
        end
      end
      if (entry_clear) begin
        clear_pending_q[demand_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      forward_entry_q[l] <= lane_q[l].entry;
      forward_word_q[l]  <= result_word[l];
    end
  end

  // Take the snapshot as the entry stands at the start of the cycle, which
  // includes the lane write of this cycle
  always_comb begin
    snap_word = view_word[ReaderSnap];
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_q[l].valid && lane_q[l].entry == demand_entry) begin
        snap_word = result_word[l];
      end
    end
    if (alloc_i) begin
      snap_word = '0;
    end
  end

  assign snap_new.entry = demand_entry;
  assign snap_new.pc_hash = demand_i.pc_hash;

  // Form the demand's write of its counters
  always_comb begin
    if (dead_fire || close_push) begin
      state_write.demand_count = '0;
    end else if (close_postpone) begin
      state_write.demand_count = cfg_i.epoch_len;
    end else begin
      state_write.demand_count = count_next[YD_EPOCH_W-1:0];
    end

    if (dead_fire) begin
      state_write.dead_count = '0;
    end else if (demand_i.has_ia) begin
      state_write.dead_count = dead_next[YD_DEAD_W-1:0];
    end else begin
      state_write.dead_count = dead_base;
    end
  end

  // Update the filter flags and the demand state bookkeeping. A flush clears
  // every entry, including one written in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_clear_q <= '1;
      state_forward_valid_q <= 1'b0;
      filter_flag_q <= '0;
    end else begin
      state_forward_valid_q <= demand_valid;
      if (flush_i) begin
        state_clear_q <= '1;
        filter_flag_q <= '0;
      end else begin
        if (filter_hit.hit) begin
          filter_flag_q[filter_hit.entry] <= 1'b1;
        end
        if (demand_valid) begin
          filter_flag_q[demand_entry] <= 1'b0;
          state_clear_q[demand_entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    state_forward_entry_q <= demand_entry;
    state_forward_q <= state_write;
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

  // Encode the free slot for the counts write
  always_comb begin
    free_slot = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (free_onehot[slot]) begin
        free_slot = slot_idx_t'(slot);
      end
    end
  end

  assign snap_valid_o = |slot_valid_q;
  assign pop = snap_valid_o && snap_ready_i;

  // Discard the queued snapshots of a dead entry
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      slot_discard[slot] = dead_fire && slot_q[slot].entry == demand_entry;
      slot_left[slot] = slot_valid_q[slot] && !(pop && head_onehot[slot]) && !slot_discard[slot];
    end
  end

  // Update slot valid bits and ages
  always_comb begin
    slot_valid_d = slot_left;
    older_d = older_q;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (close_push && free_onehot[slot]) begin
        slot_valid_d[slot] = 1'b1;
        for (int other = 0; other < QueueDepth; other++) begin
          older_d[slot][other] = 1'b0;
          older_d[other][slot] = other != slot;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      older_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      older_q <= older_d;
    end
  end

  // Write the snapshot's entry and PC hash into its slot
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (close_push && free_onehot[slot]) begin
        slot_q[slot] <= snap_new;
      end
    end
  end

  // Find next cycle's head among the slots that stay. A push never becomes
  // the head while an older slot stays, so the pushed slot is left out.
  always_comb begin
    next_head_onehot = '0;
    next_head_slot = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      next_head_onehot[slot] = slot_left[slot];
      for (int other = 0; other < QueueDepth; other++) begin
        if (other != slot && slot_left[other] && older_q[other][slot]) begin
          next_head_onehot[slot] = 1'b0;
        end
      end
      if (next_head_onehot[slot]) begin
        next_head_slot = slot_idx_t'(slot);
      end
    end
  end

  // Read the next head's counts every cycle. A push into an emptied queue
  // writes the row that would be read, so its word is taken from a register.
  yd_ram_1r1w #(
      .DEPTH(YD_ALLOC_ENTRIES),
      .WIDTH(CountWordW)
  ) u_slot_counts (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(yd_alloc_idx_t'(next_head_slot)),
      .rd_data_o(slot_read_word),
      .wr_en_i  (close_push),
      .wr_addr_i(yd_alloc_idx_t'(free_slot)),
      .wr_data_i(snap_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_from_push_q <= 1'b0;
    end else begin
      head_from_push_q <= close_push && !(|slot_left);
    end
  end

  always_ff @(posedge clk_i) begin
    push_word_q <= snap_word;
  end

  // Drive the head snapshot
  always_comb begin
    head_tag = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (head_onehot[slot]) begin
        head_tag = slot_q[slot];
      end
    end
    head_word = head_from_push_q ? push_word_q : slot_read_word;

    snap_o = '0;
    snap_o.entry = head_tag.entry;
    snap_o.pc_hash = head_tag.pc_hash;
    for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
      snap_o.issued[engine] = head_word[engine].issued;
      snap_o.confirmed[engine] = head_word[engine].confirmed;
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
  logic [QueueDepth-1:0] dead_entry_slots;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_seen_q  <= 1'b0;
      dead_entry_q <= '0;
    end else begin
      dead_seen_q  <= dead_fire;
      dead_entry_q <= demand_entry;
    end
  end

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      dead_entry_slots[slot] = slot_valid_q[slot] && slot_q[slot].entry == dead_entry_q;
    end
  end

  // Follow the snapshot read from the lookup to the demand
  logic snap_read_valid_q;
  yd_alloc_idx_t snap_read_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_read_valid_q <= 1'b0;
      snap_read_entry_q <= '0;
    end else begin
      snap_read_valid_q <= lookup_valid_i;
      snap_read_entry_q <= lookup_entry_i;
    end
  end

  // Mirror the count words and the queued counts in flops, to check every
  // register file read and its forwarding against
  count_word_t [YD_ALLOC_ENTRIES-1:0] mirror_count_q;
  count_word_t [QueueDepth-1:0] mirror_slot_q;
  count_word_t mirror_head;
  logic [NumReaders-1:0] view_used;
  logic [NumReaders-1:0] view_mirrored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_count_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (write_en[l]) begin
          mirror_count_q[lane_q[l].entry] <= result_word[l];
        end
      end
      if (entry_clear) begin
        mirror_count_q[demand_entry] <= '0;
      end
      if (close_push) begin
        mirror_slot_q[free_slot] <= snap_word;
      end
    end
  end

  always_comb begin
    mirror_head = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (head_onehot[slot]) begin
        mirror_head = mirror_slot_q[slot];
      end
    end
    for (int reader = 0; reader < NumReaders; reader++) begin
      view_used[reader] = reader == ReaderSnap ? demand_valid : write_en[reader];
      view_mirrored[reader] = view_word[reader] == mirror_count_q[view_entry[reader]];
    end
  end

  // Name the conditions the checks below refer to
  logic head_waits;
  logic lanes_collide;
  logic [NumLanes-1:0] views_agree;
  logic [NumLanes-1:0][YD_NUM_ENGINES-1:0] halved_together;
  logic [NumLanes-1:0][YD_NUM_ENGINES-1:0] counted_up;
  logic [NumLanes-1:0] restarted;

  assign head_waits = snap_valid_o && !snap_ready_i && !(dead_fire && snap_o.entry == demand_entry);
  assign lanes_collide = write_en[LaneIssue] && write_en[LaneConfirm] &&
      lane_q[LaneIssue].entry == lane_q[LaneConfirm].entry;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      views_agree[l] = !(demand_valid && lane_q[l].valid && lane_q[l].entry == demand_entry) ||
          view_word[l] == view_word[ReaderSnap];
      restarted[l] = 1'b1;
      for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
        halved_together[l][engine] =
            result_word[l][engine].issued - yd_count_t'(lane_q[l].inc_issued[engine]) ==
            view_word[l][engine].issued >> 1 &&
            result_word[l][engine].confirmed - yd_count_t'(lane_q[l].inc_confirmed[engine]) ==
            view_word[l][engine].confirmed >> 1;
        counted_up[l][engine] = result_word[l][engine].issued >= view_word[l][engine].issued &&
            result_word[l][engine].confirmed >= view_word[l][engine].confirmed;
        if (result_word[l][engine].issued != yd_count_t'(lane_q[l].inc_issued[engine]) ||
            result_word[l][engine].confirmed != yd_count_t'(lane_q[l].inc_confirmed[engine])) begin
          restarted[l] = 1'b0;
        end
      end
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
  `YD_ASSERT(queue_head_counts, snap_valid_o |-> head_word == mirror_head)

  // Demand checks
  `YD_ASSERT_NEVER(dead_entry_left_queued, dead_seen_q && |dead_entry_slots)
  `YD_ASSERT(postpone_holds_count, close_postpone |-> state_write.demand_count == cfg_i.epoch_len)
  `YD_ASSERT(state_forward_matches_ram,
             state_forward_valid_q |-> u_demand_state.mem_q[state_forward_entry_q][$bits
             (demand_state_t)-1:0] == state_forward_q)
  `YD_ASSERT(flush_clears_state, flush_i |=> &state_clear_q)

  // Lookup checks
  `YD_ASSERT_ONEHOT0(confirm_lookup_onehot, confirm_hit.way_hit)
  `YD_ASSERT_ONEHOT0(filter_lookup_onehot, filter_hit.way_hit)
  `YD_ASSERT_ONEHOT0(issue_lookup_onehot, issue_hit.way_hit)

  // Counter checks
  `YD_ASSERT_NEVER(lanes_same_entry, lanes_collide)
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane_checks
    for (genvar engine = 0; engine < YD_NUM_ENGINES; engine++) begin : gen_engine_checks
      `YD_ASSERT(halve_both, write_en[l] && halve[l][engine] |-> halved_together[l][engine])
      `YD_ASSERT(count_no_wrap, write_en[l] && !halve[l][engine] |-> counted_up[l][engine])
    end
    `YD_ASSERT(clear_restarts, write_en[l] && clear_pending_q[lane_q[l].entry] |-> restarted[l])
    `YD_ASSERT_KNOWN(lane_result_known, write_en[l] ? result_word[l] : '0)
    `YD_ASSERT(view_matches_snapshot_copy, views_agree[l])
    `YD_ASSERT(write_ends_clear,
               write_en[l] && !(entry_clear && demand_entry == lane_q[l].entry)
               |=> !clear_pending_q[$past(
                   lane_q[l].entry
               )] && latest_bank_q[$past(
                   lane_q[l].entry
               )] == 1'(l))
  end
  `YD_ASSERT(clear_beats_write, entry_clear |=> clear_pending_q[$past(demand_entry)])
  for (genvar reader = 0; reader < NumReaders; reader++) begin : gen_reader_checks
    `YD_ASSERT(view_matches_mirror, view_used[reader] |-> view_mirrored[reader])
  end
  `YD_ASSERT(snapshot_read_follows,
             demand_valid |-> snap_read_valid_q && snap_read_entry_q == demand_entry)

  // Output checks
  `YD_ASSERT_KNOWN(snap_valid_known, snap_valid_o)
  `YD_ASSERT_KNOWN(snap_known, snap_valid_o ? snap_o : '0)
  `YD_ASSERT_KNOWN(dead_reset_valid_known, dead_reset_o.valid)
  `YD_ASSERT_KNOWN(dead_reset_known, dead_reset_o.valid ? dead_reset_o : '0)
  `YD_ASSERT_KNOWN(evt_known, {evt_epoch_postponed_o, evt_dead_reset_o})

  // Coverage
  `YD_COVER(cover_postpone, close_postpone)
  `YD_COVER(cover_dead_reset_full_queue, dead_fire && queue_full && |slot_discard)
  `YD_COVER(
      cover_halve_two_increments,
      write_en[LaneIssue] && |(halve[LaneIssue] & lane_q[LaneIssue].inc_issued & lane_q[LaneIssue].inc_confirmed))
  `YD_COVER(
      cover_snapshot_takes_lane,
      close_push && !alloc_i && |(write_en &{lane_q[LaneConfirm].entry == demand_entry, lane_q[LaneIssue].entry == demand_entry}))
  `YD_COVER(cover_snapshot_forwarded,
            close_push && !alloc_i && view_forward[ReaderSnap] && !clear_pending_q[demand_entry])
  `YD_COVER(
      cover_lane_forwarded,
      write_en[LaneConfirm] && view_forward[LaneConfirm] && !clear_pending_q[lane_q[LaneConfirm].entry])
  `YD_COVER(cover_clear_meets_write,
            entry_clear && write_en[LaneIssue] && lane_q[LaneIssue].entry == demand_entry)

endmodule
