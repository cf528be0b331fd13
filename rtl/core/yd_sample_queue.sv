// Sample table evaluation queue

`include "yd_assert.svh"

module yd_sample_queue
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_en_i,

    // Snapshot of a closed epoch, which comes only with a demand, and the
    // demand's allocation
    input logic                                demand_valid_i,
    input logic                                alloc_i,
    input logic                                push_i,
    input yd_alloc_idx_t                       push_entry_i,
    input yd_pc_hash_t                         push_pc_hash_i,
    input yd_count_t      [YD_NUM_ENGINES-1:0] push_issued_i,
    input yd_count_t      [YD_NUM_ENGINES-1:0] push_confirmed_i,

    // Dead reset, which discards the entry's queued snapshots
    input logic          discard_i,
    input yd_alloc_idx_t discard_entry_i,

    // Oldest snapshot to the evaluator
    input  logic           snap_ready_i,
    output logic           snap_valid_o,
    output yd_epoch_snap_t snap_o,
    output logic           full_o,

    // Entry whose queued counts failed parity while it still holds the PC of
    // the snapshot, so that its counts and epoch restart
    output logic          restart_o,
    output yd_alloc_idx_t restart_entry_o,

    // Parity of the queued counts
    input  logic          par_inject_i,
    output logic          par_inject_taken_o,
    output yd_par_error_t par_error_o
);

  localparam int unsigned QueueDepth = YD_EVAL_QUEUE_DEPTH;

  typedef logic [$clog2(QueueDepth)-1:0] slot_idx_t;

  // Counts of one snapshot, one register file row per slot
  typedef struct packed {
    yd_count_t [YD_NUM_ENGINES-1:0] issued;
    yd_count_t [YD_NUM_ENGINES-1:0] confirmed;
  } count_word_t;

  localparam int unsigned CountWordW = $bits(count_word_t);

  // Queued snapshot without its counts
  typedef struct packed {
    yd_alloc_idx_t entry;
    yd_pc_hash_t   pc_hash;
  } slot_tag_t;

  // The proofs run on one clock, so they read each clock gate as an enable of
  // the flops behind it. The simulation and synthesis builds gate the clock.
`ifdef YD_ONE_CLOCK
  localparam bit GateByEnable = 1'b1;
`else
  localparam bit GateByEnable = 1'b0;
`endif

  // Slot i is older than slot j, kept for i below j only. The order of a pair
  // is antisymmetric, so the other half is its complement.
  logic [QueueDepth-1:0][QueueDepth-1:0] before_q;
  logic [QueueDepth-1:0][QueueDepth-1:0] before_d;
  logic [QueueDepth-1:0][QueueDepth-1:0] older;

  logic [QueueDepth-1:0] slot_valid_q;
  logic [QueueDepth-1:0] slot_valid_d;
  logic [QueueDepth-1:0] slot_owned_q;
  logic [QueueDepth-1:0] slot_owned_d;
  logic [QueueDepth-1:0] slot_same_entry;
  slot_tag_t [QueueDepth-1:0] slot_q;
  logic head_from_push_q;
  count_word_t push_word;
  count_word_t push_word_q;

  logic [QueueDepth-1:0] head_onehot;
  logic [QueueDepth-1:0] free_onehot;
  logic [QueueDepth-1:0] slot_discard;
  logic [QueueDepth-1:0] slot_left;
  logic [QueueDepth-1:0] next_head_onehot;
  logic [QueueDepth-1:0] slot_write;
  logic [QueueDepth-1:0] slot_load;
  logic [QueueDepth-1:0] slot_clk;
  slot_idx_t free_slot;
  slot_idx_t next_head_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountWordW-1:0] slot_read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic slot_read_error;
  count_word_t head_word;
  slot_tag_t head_tag;
  slot_idx_t head_slot;
  logic head_lost;
  logic pop;
  logic push_clk;

  // Expand the stored half of the age order
  always_comb begin
    older = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      for (int other = 0; other < QueueDepth; other++) begin
        if (slot < other) begin
          older[slot][other] = before_q[slot][other];
        end else if (slot > other) begin
          older[slot][other] = !before_q[other][slot];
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
        if (other != slot && slot_valid_q[other] && older[other][slot]) begin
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

  // A head read from its row that fails parity is not offered and leaves the
  // queue. The row of a head that a push forwards is not read.
  assign head_lost = (|slot_valid_q) && !head_from_push_q && slot_read_error;
  assign snap_valid_o = (|slot_valid_q) && !head_lost;
  assign full_o = &slot_valid_q;
  assign pop = snap_valid_o && snap_ready_i;

  // Discard the queued snapshots of a dead entry
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      slot_same_entry[slot] = slot_q[slot].entry == discard_entry_i;
      slot_discard[slot] = discard_i && slot_same_entry[slot];
      slot_left[slot] = slot_valid_q[slot] && !((pop || head_lost) && head_onehot[slot])
          && !slot_discard[slot];
      slot_write[slot] = push_i && free_onehot[slot];
      slot_load[slot] = demand_valid_i && free_onehot[slot];
    end
  end

  // Update slot valid bits and ages. A pushed slot is younger than every other.
  always_comb begin
    slot_valid_d = slot_left | slot_write;
    before_d = before_q;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      for (int other = slot + 1; other < QueueDepth; other++) begin
        if (slot_write[slot]) begin
          before_d[slot][other] = 1'b0;
        end else if (slot_write[other]) begin
          before_d[slot][other] = 1'b1;
        end
      end
    end
  end

  // A slot holds its PC's entry from its push until an allocation gives the
  // entry another PC. The discard entry is the demand's.
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      slot_owned_d[slot] = slot_write[slot] || (slot_owned_q[slot]
          && !(demand_valid_i && alloc_i && slot_same_entry[slot]
               && slot_q[slot].pc_hash != push_pc_hash_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_owned_q <= '0;
      before_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_owned_q <= slot_owned_d;
      for (int slot = 0; slot < QueueDepth; slot++) begin
        for (int other = slot + 1; other < QueueDepth; other++) begin
          before_q[slot][other] <= before_d[slot][other];
        end
      end
    end
  end

  // Write the snapshot's entry and PC hash into its slot. The push comes from
  // a deep compare, so the gate opens for every demand and loads the free
  // slot, which is not read until a push makes it valid.
  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_slot
    if (GateByEnable) begin : g_enable
      assign slot_clk[slot] = clk_i;
    end else begin : g_gate
      yd_clock_gate u_slot_gate (
          .clk_i    (clk_i),
          .en_i     (slot_load[slot]),
          .test_en_i(test_en_i),
          .clk_o    (slot_clk[slot])
      );
    end

    slot_tag_t tag_q;

    always_ff @(posedge slot_clk[slot]) begin
      if (!GateByEnable || slot_load[slot]) begin
        tag_q.entry <= push_entry_i;
        tag_q.pc_hash <= push_pc_hash_i;
      end
    end

    assign slot_q[slot] = tag_q;
  end

  // Find next cycle's head among the slots that stay. A push never becomes
  // the head while an older slot stays, so the pushed slot is left out.
  always_comb begin
    next_head_onehot = '0;
    next_head_slot = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      next_head_onehot[slot] = slot_left[slot];
      for (int other = 0; other < QueueDepth; other++) begin
        if (other != slot && slot_left[other] && older[other][slot]) begin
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
  assign push_word.issued = push_issued_i;
  assign push_word.confirmed = push_confirmed_i;

  yd_ram_1r1w #(
      .DEPTH (YD_ALLOC_ENTRIES),
      .WIDTH (CountWordW),
      .PARITY(1'b1)
  ) u_slot_counts (
      .clk_i      (clk_i),
      .rd_en_i    (1'b1),
      .rd_addr_i  (yd_alloc_idx_t'(next_head_slot)),
      .rd_data_o  (slot_read_word),
      .rd_error_o (slot_read_error),
      .wr_en_i    (push_i),
      .wr_addr_i  (yd_alloc_idx_t'(free_slot)),
      .wr_data_i  (push_word),
      .wr_inject_i(par_inject_i && push_i)
  );

  assign par_inject_taken_o = par_inject_i && push_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_from_push_q <= 1'b0;
    end else begin
      head_from_push_q <= push_i && !(|slot_left);
    end
  end

  if (GateByEnable) begin : g_enable
    assign push_clk = clk_i;
  end else begin : g_gate
    yd_clock_gate u_push_gate (
        .clk_i    (clk_i),
        .en_i     (demand_valid_i),
        .test_en_i(test_en_i),
        .clk_o    (push_clk)
    );
  end

  // Load the counts with every demand. head_from_push_q marks a push.
  always_ff @(posedge push_clk) begin
    if (!GateByEnable || demand_valid_i) begin
      push_word_q <= push_word;
    end
  end

  // Drive the head snapshot
  always_comb begin
    head_tag  = '0;
    head_slot = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (head_onehot[slot]) begin
        head_tag  = slot_q[slot];
        head_slot = slot_idx_t'(slot);
      end
    end
    head_word = head_from_push_q ? push_word_q : count_word_t'(slot_read_word);

    snap_o = '0;
    snap_o.entry = head_tag.entry;
    snap_o.pc_hash = head_tag.pc_hash;
    snap_o.issued = head_word.issued;
    snap_o.confirmed = head_word.confirmed;
  end

  // Restart the lost head's entry if it still holds the PC, and report the
  // row once, in the cycle the slot leaves
  assign restart_o = head_lost && |(head_onehot & slot_owned_q);
  assign restart_entry_o = head_tag.entry;

  always_comb begin
    par_error_o = '0;
    par_error_o.table_id = YD_PAR_SAMPLE_QUEUE;
    par_error_o.valid = head_lost;
    par_error_o.index = YD_PAR_INDEX_W'(head_slot);
  end

`ifndef SYNTHESIS
  // Stamp each snapshot with its arrival number for the order check
  logic [31:0] push_seq_q;
  logic [QueueDepth-1:0][31:0] slot_seq_q;
  logic [31:0] head_seq;
  logic [31:0] pop_seq_q;
  logic pop_seen_q;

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
      if (push_i) begin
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

  // Keep the entry of the last discard
  logic discard_seen_q;
  yd_alloc_idx_t discard_entry_q;
  logic [QueueDepth-1:0] discard_entry_slots;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_seen_q  <= 1'b0;
      discard_entry_q <= '0;
    end else begin
      discard_seen_q  <= discard_i;
      discard_entry_q <= discard_entry_i;
    end
  end

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      discard_entry_slots[slot] = slot_valid_q[slot] && slot_q[slot].entry == discard_entry_q;
    end
  end

  // Mirror the queued counts in flops
  count_word_t [QueueDepth-1:0] mirror_slot_q;
  count_word_t mirror_head;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mirror_slot_q[free_slot] <= push_word;
    end
  end

  always_comb begin
    mirror_head = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (head_onehot[slot]) begin
        mirror_head = mirror_slot_q[slot];
      end
    end
  end

  logic head_waits;
  assign head_waits = snap_valid_o && !snap_ready_i && !(discard_i && snap_o.entry == discard_entry_i);

  // A waiting head that came from the push register is read from its row
  // next, so it can still be lost
  logic head_from_push_seen_q;

  always_ff @(posedge clk_i) begin
    head_from_push_seen_q <= head_from_push_q;
  end

  // Closed gates hold their flops
  logic [QueueDepth-1:0] slot_open_q;
  slot_tag_t [QueueDepth-1:0] slot_seen_q;
  logic push_open_q;
  count_word_t push_word_seen_q;

  always_ff @(posedge clk_i) begin
    slot_open_q <= slot_load | {QueueDepth{test_en_i}};
    slot_seen_q <= slot_q;
    push_open_q <= demand_valid_i || test_en_i;
    push_word_seen_q <= push_word_q;
  end
`endif

  // Queue checks
  `YD_ASSERT(push_with_demand, push_i |-> demand_valid_i)
  `YD_ASSERT(push_word_holds, !push_open_q |-> push_word_q == push_word_seen_q)
  `YD_ASSERT_NEVER(queue_push_overflow, push_i && |(free_onehot & slot_valid_q))
  `YD_ASSERT(queue_push_has_slot, push_i |-> $onehot(free_onehot))
  `YD_ASSERT_ONEHOT0(queue_head_onehot, head_onehot)
  `YD_ASSERT(queue_head_present, snap_valid_o |-> $onehot(head_onehot))
  `YD_ASSERT(queue_order, pop && pop_seen_q |-> head_seq > pop_seq_q)
  `YD_ASSERT(queue_snap_stable,
             head_waits |=> (snap_valid_o && $stable(snap_o)) || (head_lost && head_from_push_seen_q))
  `YD_ASSERT(queue_head_counts, snap_valid_o |-> head_word == mirror_head)
  `YD_ASSERT_NEVER(discarded_entry_left_queued, discard_seen_q && |discard_entry_slots)
  for (genvar slot = 0; slot < QueueDepth; slot++) begin : gen_slot_checks
    `YD_ASSERT(slot_holds, !slot_open_q[slot] |-> slot_q[slot] == slot_seen_q[slot])
  end

  // Parity outcomes. A lost head is never offered and always leaves.
  `YD_ASSERT(lost_head_leaves, head_lost |=> !slot_valid_q[$past(head_slot)])
  `YD_ASSERT(lost_head_not_offered, head_lost |-> !snap_valid_o && !pop)
  `YD_ASSERT(taken_with_push, par_inject_taken_o |-> push_i && par_inject_i)
  `YD_ASSERT_KNOWN(parity_known, {par_error_o.valid, par_inject_taken_o, restart_o})

  // Coverage
  `YD_COVER(cover_head_lost, head_lost)
  `YD_COVER(cover_head_lost_unowned, head_lost && !restart_o)
  `YD_COVER(cover_discard_full_queue, discard_i && full_o && |slot_discard)

endmodule
