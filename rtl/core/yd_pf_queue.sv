// Prefetch queue

`include "yd_assert.svh"

module yd_pf_queue
  import yd_pkg::*;
#(
    // Smaller depths are for bounded proofs
    parameter int unsigned DEPTH = YD_QUEUE_DEPTH
) (
    input logic clk_i,
    // The assertion macros also sample the reset for their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_en_i,

    // Only the LLC threshold of the configuration is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [YD_CONGESTION_W-1:0] congestion_i,
    input logic                                  push_valid_i,
    input yd_queue_entry_t                       push_i,
    input logic                                  pf_ready_i,

    output logic                                      pf_valid_o,
    output yd_pf_req_t                                pf_o,
    output logic                                      unpin_valid_o,
    output yd_sb_loc_t                                unpin_loc_o,
    output logic                                      failed_release_o,
    output yd_sb_loc_t                                invalidate_loc_o,
    output logic                                      drop_armed_o,
    output yd_pc_engine_report_t                      issue_report_o,
    output logic                 [YD_NUM_ENGINES-1:0] evt_queue_drop_o,
    output logic                 [YD_NUM_ENGINES-1:0] evt_issued_o,

    // Parity of the payload (entry 0) and of the release copy (entry 1). The
    // release copy is held in flops, so its inject bit is never taken.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [1:0] par_inject_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [1:0] par_inject_taken_o,
    output yd_par_error_t [1:0] par_error_o
);

  localparam int unsigned ParPayload = 0;
  localparam int unsigned ParRelease = 1;
  localparam int unsigned NumLevels = 2 ** YD_LEVEL_W;
  localparam int unsigned SlotW = $clog2(DEPTH);
  localparam int unsigned RamDepth = 2 ** SlotW;
  localparam int unsigned WordW = $bits(yd_engine_e) + $bits(yd_sb_loc_t) + $bits(yd_line_t) +
      $bits(yd_pc_hash_t);
  // The low file keeps one column of its 46 for its parity bit
  localparam int unsigned LowW = YD_SB_DATA_W - 1;
  localparam int unsigned HighW = WordW - LowW;

  typedef logic [DEPTH-1:0] slot_mask_t;
  typedef logic [SlotW-1:0] slot_t;

  // Payload of one entry
  typedef struct packed {
    yd_line_t    line;
    yd_pc_hash_t pc_hash;
    yd_engine_e  engine;
    yd_sb_loc_t  loc;
  } payload_t;

  // Payload held in the register files, one word per slot. The engine and
  // location land in the high file, whose columns are otherwise unused.
  typedef struct packed {
    yd_engine_e  engine;
    yd_sb_loc_t  loc;
    yd_line_t    line;
    yd_pc_hash_t pc_hash;
  } word_t;

  // Age-ordered record of one queued entry
  typedef struct packed {
    yd_level_t level;
    slot_t     slot;
  } order_t;

  // Engine and location of each slot, also held in flops, so that a dropped
  // or failed entry releases its sandbox way whatever its word holds
  typedef struct packed {
    yd_engine_e engine;
    yd_sb_loc_t loc;
  } release_t;

  // Inclusive prefix OR towards the young end, in log2 stages
  function automatic slot_mask_t prefix_or(slot_mask_t mask);
    slot_mask_t result;
    result = mask;
    for (int unsigned span = 1; span < DEPTH; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Keep the lowest set bit
  function automatic slot_mask_t first_one(slot_mask_t mask);
    return mask & ~(prefix_or(mask) << 1);
  endfunction

  // Slot named by the one-hot position
  function automatic slot_t slot_of(slot_mask_t position, order_t order[DEPTH]);
    slot_t result;
    result = '0;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      result = result | (order[p].slot & {SlotW{position[p]}});
    end
    return result;
  endfunction

  // Age order, position 0 the oldest, occupied positions contiguous from 0
  order_t                     order_q              [DEPTH];
  order_t                     order_d              [DEPTH];
  slot_mask_t                 occupied_q;
  slot_mask_t                 occupied_d;
  slot_mask_t                 used_q;
  slot_mask_t                 used_d;

  // Payload of the next pick, staged from the push or read from the RAMs
  word_t                      staged_q;
  logic                       staged_push_q;
  release_t                   release_q            [DEPTH];
  logic                       release_write_q;
  slot_t                      release_write_slot_q;
  release_t                   release_write_data_q;
  slot_t                      release_slot;
  release_t                   slot_release;
  slot_t                      failed_slot_q;
  word_t                      ram_word;
  word_t                      pick_word;
  payload_t                   pick_payload;
  logic                       pick_fail;
  logic                       failed_q;
  logic                       invalidate_valid;

  // Output register
  logic                       out_valid_q;
  payload_t                   out_q;
  yd_fill_e                   out_fill_q;
  logic                       out_clk;

  // Selection of the pick and of the one after it
  slot_mask_t [NumLevels-1:0] level_match;
  logic       [NumLevels-1:0] level_present;
  logic       [NumLevels-1:0] level_top;
  logic       [NumLevels-1:0] level_second;
  yd_level_t                  top_level;
  yd_level_t                  second_level;
  slot_mask_t                 top_match;
  slot_mask_t                 second_match;
  slot_mask_t                 select;
  slot_mask_t                 top_rest;
  slot_mask_t                 runner_up;
  yd_level_t                  runner_up_level;
  slot_t                      select_slot;
  slot_t                      runner_up_slot;
  slot_mask_t                 select_and_younger;

  // Movement
  logic                       handshake;
  logic                       out_load;
  logic                       take;
  logic                       drop;
  logic                       next_from_runner_up;
  logic                       next_valid;
  yd_level_t                  next_level;
  slot_t                      next_slot;
  logic                       push_next;
  slot_t                      free_slot;
  slot_t                      push_slot;
  slot_mask_t                 freed;
  slot_mask_t                 shift;
  slot_mask_t                 occupied_kept;
  slot_mask_t                 push_position;
  order_t                     push_order;
  yd_fill_e                   fill;

  // RAM ports
  logic                       ram_rd_en;
  logic       [     LowW-1:0] ram_rd_low;
  logic       [    HighW-1:0] ram_rd_high;
  logic                       ram_rd_low_error;
  logic                       ram_rd_high_error;
  logic       [     LowW-1:0] ram_wr_low;
  logic       [    HighW-1:0] ram_wr_high;
  logic                       ram_inject;

  // Match every position against every level
  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      for (int unsigned p = 0; p < DEPTH; p++) begin
        level_match[level][p] = occupied_q[p] && (order_q[p].level == yd_level_t'(level));
      end
      level_present[level] = |level_match[level];
    end
  end

  // Find the highest and the second-highest level present
  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      level_top[level] = level_present[level] && !(|(level_present >> (level + 1)));
    end
    for (int unsigned level = 0; level < NumLevels; level++) begin
      level_second[level] = level_present[level] && !level_top[level]
          && !(|((level_present & ~level_top) >> (level + 1)));
    end
  end

  always_comb begin
    top_level    = '0;
    second_level = '0;
    top_match    = '0;
    second_match = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      top_level    = top_level | (yd_level_t'(level) & {YD_LEVEL_W{level_top[level]}});
      second_level = second_level | (yd_level_t'(level) & {YD_LEVEL_W{level_second[level]}});
      top_match    = top_match | (level_match[level] & {DEPTH{level_top[level]}});
      second_match = second_match | (level_match[level] & {DEPTH{level_second[level]}});
    end
  end

  // Pick the oldest entry of the highest level, and the entry that would
  // be picked with that one gone
  assign select = first_one(top_match);
  assign top_rest = top_match & ~select;
  assign runner_up = (|top_rest) ? first_one(top_rest) : first_one(second_match);
  assign runner_up_level = (|top_rest) ? top_level : second_level;
  assign select_slot = slot_of(select, order_q);
  assign runner_up_slot = slot_of(runner_up, order_q);
  assign select_and_younger = prefix_or(top_match);

  // Move the pick to the output register when it is empty or accepted
  assign handshake = out_valid_q && pf_ready_i;
  assign out_load = !out_valid_q || pf_ready_i;
  assign take = out_load && occupied_q[0];

  // Drop the oldest entry for a push into a queue still full after the move
  assign drop = push_valid_i && occupied_q[DEPTH-1] && !take;

  // Choose the next pick among the entries that stay. The pick leaves on a
  // take, and on a drop when it is also the oldest entry.
  assign next_from_runner_up = take || (drop && select[0]);
  assign next_valid = next_from_runner_up ? (|runner_up) : occupied_q[0];
  assign next_level = next_from_runner_up ? runner_up_level : top_level;
  assign next_slot = next_from_runner_up ? runner_up_slot : select_slot;

  // The push is the next pick only when it outranks every entry that stays,
  // because an older entry of its level goes first
  assign push_next = push_valid_i && (!next_valid || (push_i.level > next_level));

  // Read the next pick a cycle ahead, unless the push is staged instead
  assign ram_rd_en = next_valid && !push_next;

  // Find a slot for the push. A full queue reuses the slot that the take or
  // the drop frees in the same cycle.
  always_comb begin
    free_slot = '0;
    for (int p = DEPTH - 1; p >= 0; p--) begin
      if (!used_q[p]) begin
        free_slot = slot_t'(p);
      end
    end
  end

  assign push_slot = !occupied_q[DEPTH-1] ? free_slot : (take ? select_slot : order_q[0].slot);

  always_comb begin
    freed = '0;
    if (take) begin
      freed[select_slot] = 1'b1;
    end else if (drop) begin
      freed[order_q[0].slot] = 1'b1;
    end
    used_d = used_q & ~freed;
    if (push_valid_i) begin
      used_d[push_slot] = 1'b1;
    end
  end

  // Close the gap left by the entry that leaves, then append the push
  assign push_order = '{level: push_i.level, slot: push_slot};

  always_comb begin
    if (take) begin
      shift = select_and_younger;
    end else if (drop) begin
      shift = '1;
    end else begin
      shift = '0;
    end

    occupied_kept = (take || drop) ? (occupied_q >> 1) : occupied_q;
    push_position = push_valid_i ? (~occupied_kept & {occupied_kept[DEPTH-2:0], 1'b1}) : '0;
    occupied_d = occupied_kept | push_position;

    for (int unsigned p = 0; p < DEPTH - 1; p++) begin
      if (push_position[p]) begin
        order_d[p] = push_order;
      end else if (shift[p]) begin
        order_d[p] = order_q[p+1];
      end else begin
        order_d[p] = order_q[p];
      end
    end
    order_d[DEPTH-1] = push_position[DEPTH-1] ? push_order : order_q[DEPTH-1];
  end

  // Reset the order positions as well. The pick logic reads the level and
  // slot of every position, and the netlist does not keep the occupied mask
  // in front of them, so a free position that was never written spreads X.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '{default: '0};
      occupied_q    <= '0;
      used_q        <= '0;
      staged_push_q <= 1'b0;
      failed_q      <= 1'b0;
      failed_slot_q <= '0;
    end else begin
      order_q       <= order_d;
      occupied_q    <= occupied_d;
      used_q        <= used_d;
      staged_push_q <= push_next;
      failed_q      <= take && pick_fail;
      failed_slot_q <= select_slot;
    end
  end

  // Stage the push every cycle. It is used only when it is the next pick.
  always_ff @(posedge clk_i) begin
    staged_q <= '{
        engine: push_i.engine,
        loc: push_i.loc,
        line: push_i.line,
        pc_hash: push_i.pc_hash
    };
  end

  // Hold the push's engine, location and slot for a cycle. A gate enable
  // must settle early, and the push and its slot come late from the
  // sandbox's compare and from pf_ready_i, so each slot's row is written in
  // the cycle after its push.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_write_q <= 1'b0;
    end else begin
      release_write_q <= push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    release_write_slot_q <= push_slot;
    release_write_data_q <= '{engine: push_i.engine, loc: push_i.loc};
  end

  // Keep the engine and location of each slot in flops behind a gate per slot
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_release
    logic     row_open;
    logic     release_clk;
    release_t row_q;

    assign row_open = release_write_q && (release_write_slot_q == slot_t'(slot));

    yd_clock_gate u_release_gate (
        .clk_i    (clk_i),
        .en_i     (row_open),
        .test_en_i(test_en_i),
        .clk_o    (release_clk)
    );

    always_ff @(posedge release_clk) begin
      row_q <= release_write_data_q;
    end

    assign release_q[slot] = row_q;

`ifndef SYNTHESIS
    // Closed gate holds the row
    logic     row_open_q;
    release_t row_seen_q;

    always_ff @(posedge clk_i) begin
      row_open_q <= row_open || test_en_i;
      row_seen_q <= row_q;
    end

    `YD_ASSERT(release_row_holds, !row_open_q |-> row_q == row_seen_q)
`endif
  end

  // Read one slot's release a cycle, for the release of a failed entry in
  // the cycle after its take and of the oldest entry otherwise. The address
  // comes from flops, so that pf_ready_i does not reach the drop's location
  // on its way through the sandbox and back. A failed pick empties the output
  // register, so no drop falls in the next cycle. A push is written into its
  // row at the end of the cycle after it, so the failed entry's row still
  // holds it, and the oldest entry of a full queue was pushed two cycles ago
  // at least.
  assign release_slot = failed_q ? failed_slot_q : order_q[0].slot;
  assign slot_release = release_q[release_slot];

  // Keep the payload in two register files with parity
  assign {ram_wr_high, ram_wr_low} = word_t'{
          engine: push_i.engine,
          loc: push_i.loc,
          line: push_i.line,
          pc_hash: push_i.pc_hash
      };
  assign ram_inject = push_valid_i && par_inject_i[ParPayload];

  yd_ram_1r1w #(
      .DEPTH (RamDepth),
      .WIDTH (LowW),
      .PARITY(1'b1)
  ) u_payload_low (
      .clk_i      (clk_i),
      .rd_en_i    (ram_rd_en),
      .rd_addr_i  (next_slot),
      .rd_data_o  (ram_rd_low),
      .rd_error_o (ram_rd_low_error),
      .wr_en_i    (push_valid_i),
      .wr_addr_i  (push_slot),
      .wr_data_i  (ram_wr_low),
      .wr_inject_i(ram_inject)
  );

  yd_ram_1r1w #(
      .DEPTH (RamDepth),
      .WIDTH (HighW),
      .PARITY(1'b1)
  ) u_payload_high (
      .clk_i      (clk_i),
      .rd_en_i    (ram_rd_en),
      .rd_addr_i  (next_slot),
      .rd_data_o  (ram_rd_high),
      .rd_error_o (ram_rd_high_error),
      .wr_en_i    (push_valid_i),
      .wr_addr_i  (push_slot),
      .wr_data_i  (ram_wr_high),
      .wr_inject_i(ram_inject)
  );

  // A pick read from the files fails when either word does. The staged push
  // is forwarded from the write port and never fails.
  assign ram_word = {ram_rd_high, ram_rd_low};
  assign pick_word = staged_push_q ? staged_q : ram_word;
  assign pick_fail = !staged_push_q && (ram_rd_low_error || ram_rd_high_error);
  assign pick_payload = '{
          line: pick_word.line,
          pc_hash: pick_word.pc_hash,
          engine: pick_word.engine,
          loc: pick_word.loc
      };

  // Load the output register and fix its fill level
  assign fill = (congestion_i >= cfg_i.llc_threshold) ? YD_FILL_LLC : YD_FILL_L2;

  // A failing pick leaves the queue like a take, but the output register
  // stays empty, and its entry is released in the next cycle from the flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= occupied_q[0] && !pick_fail;
    end
  end

  // Clock the payload and fill level while an entry is held, and hold them
  // with a multiplexer otherwise. The issue port's ready decides the load,
  // and a block port must not reach a gate enable.
  yd_clock_gate u_out_gate (
      .clk_i    (clk_i),
      .en_i     (occupied_q[0]),
      .test_en_i(test_en_i),
      .clk_o    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (take && !pick_fail) begin
      out_q      <= pick_payload;
      out_fill_q <= fill;
    end
  end

  // Drive the issue port and the reports
  assign pf_valid_o = out_valid_q;
  assign pf_o = '{line: out_q.line, fill: out_fill_q, engine: out_q.engine};

  // A failed entry is released by an invalidate in the cycle after its take.
  // The output register is empty then, so the queue is not full after the
  // cycle's take and drops nothing, and no handshake unpins.
  assign unpin_valid_o = handshake;
  assign unpin_loc_o = out_q.loc;
  // The sandbox takes a drop from drop_armed_o and a failed release from
  // failed_release_o, so the invalidate itself is a signal of the checks
  assign invalidate_valid = drop || failed_q;
  assign failed_release_o = failed_q;
  assign invalidate_loc_o = slot_release.loc;
  assign drop_armed_o = occupied_q[DEPTH-1] && !take;
  assign issue_report_o = '{valid: handshake, pc_hash: out_q.pc_hash, engine: out_q.engine};

  always_comb begin
    for (int unsigned engine = 0; engine < YD_NUM_ENGINES; engine++) begin
      evt_issued_o[engine] = handshake && (out_q.engine == yd_engine_e'(engine));
      evt_queue_drop_o[engine] = (drop || failed_q) &&
          (slot_release.engine == yd_engine_e'(engine));
    end
  end

  // Report a failing payload word when its entry leaves. The release copy
  // is held in flops and has no word to fail.
  always_comb begin
    par_error_o = '0;
    par_error_o[ParPayload].table_id = YD_PAR_QUEUE_PAYLOAD;
    par_error_o[ParPayload].valid = take && pick_fail;
    par_error_o[ParPayload].index = YD_PAR_INDEX_W'(select_slot);
    par_error_o[ParRelease].table_id = YD_PAR_QUEUE_RELEASE;
  end

  assign par_inject_taken_o[ParPayload] = ram_inject;
  assign par_inject_taken_o[ParRelease] = 1'b0;

  // The collapse and the push position need two positions at least
  if (DEPTH < 2) begin : g_bad_depth
    $error("yd_pf_queue: DEPTH must be 2 or more");
  end

  // Payload holds until accepted
  `YD_ASSERT(pf_hold, pf_valid_o && !pf_ready_i |=> pf_valid_o && $stable(pf_o))
  `YD_ASSERT(out_hold, pf_valid_o && !pf_ready_i |=> $stable(out_q))
  `YD_ASSERT(out_gate_holds,
             !$past(occupied_q[0]) && !$past(test_en_i) |-> $stable({out_q, out_fill_q}))
  `YD_ASSERT(out_loads_only_on_take, !$past(take) |-> $stable({out_q, out_fill_q}))

  // A new prefetch always comes from a queued entry whose word passed
  `YD_ASSERT(load_from_entry,
             out_load |=> (pf_valid_o == ($past(occupied_q[0]) && !$past(pick_fail))))
  `YD_ASSERT(failed_word_not_issued, take && pick_fail |=> !pf_valid_o && failed_q)
  `YD_ASSERT(select_one, occupied_q[0] |-> $onehot(select))
  `YD_ASSERT_NEVER(select_empty_position, |(select & ~occupied_q))
  `YD_ASSERT_NEVER(runner_up_is_select, |(runner_up & select))

  // Occupancy stays contiguous from position 0 and never exceeds the depth
  `YD_ASSERT(occupied_contiguous, (occupied_q & (occupied_q + 1'b1)) == '0)
  `YD_ASSERT_NEVER(push_overflow, push_valid_i && (&occupied_kept))
  `YD_ASSERT_NEVER(take_and_drop, take && drop)

  // An accepted prefetch always frees a position, so an issue never meets a drop
  `YD_ASSERT_NEVER(drop_on_issue, handshake && drop)

  // The push never lands on a slot still in use or on the slot being read
  `YD_ASSERT_NEVER(push_on_used_slot, push_valid_i && used_q[push_slot] && !freed[push_slot])
  `YD_ASSERT_NEVER(read_write_same_slot, ram_rd_en && push_valid_i && (next_slot == push_slot))

  // The staged or read payload belongs to the pick of the next cycle
  `YD_ASSERT(staged_slot, push_next |=> occupied_q[0] && (select_slot == $past(push_slot)))
  `YD_ASSERT(read_slot, ram_rd_en |=> occupied_q[0] && (select_slot == $past(next_slot)))
  `YD_ASSERT(pick_prepared, occupied_q[0] && $past(rst_ni) |-> $past(ram_rd_en || push_next))

  // Releases come one at a time with their cause. The release of a failed
  // entry meets neither a drop nor a handshake.
  `YD_ASSERT(unpin_on_issue, unpin_valid_o |-> pf_valid_o)
  `YD_ASSERT(drop_on_push, drop |-> push_valid_i && occupied_q[DEPTH-1])
  `YD_ASSERT(invalidate_when_armed, drop == (push_valid_i && drop_armed_o))
  `YD_ASSERT_NEVER(failed_release_meets_drop, failed_q && (drop_armed_o || handshake))
  `YD_ASSERT(payload_report_on_take, par_error_o[ParPayload].valid |-> take && !staged_push_q)
  `YD_ASSERT(payload_inject_on_push, par_inject_taken_o[ParPayload] |-> par_inject_i[ParPayload])
  `YD_ASSERT_KNOWN(par_report_known, {par_error_o[ParPayload].valid, par_inject_taken_o})
  `YD_ASSERT(armed_loc_known, drop_armed_o |-> !$isunknown(invalidate_loc_o))
  `YD_ASSERT_NEVER(oldest_row_unwritten, occupied_q[DEPTH-1] && release_write_q &&
                   (release_write_slot_q == order_q[0].slot))
  `YD_ASSERT_ONEHOT0(issued_onehot, evt_issued_o)
  `YD_ASSERT_ONEHOT0(drop_onehot, evt_queue_drop_o)

  // Inputs and outputs are known
  `YD_ASSERT_KNOWN(push_valid_known, push_valid_i)
  `YD_ASSERT_KNOWN(ready_known, pf_ready_i)
  `YD_ASSERT(push_known, push_valid_i |-> !$isunknown(push_i))
  `YD_ASSERT_KNOWN(pf_valid_known, pf_valid_o)
  `YD_ASSERT_KNOWN(unpin_valid_known, unpin_valid_o)
  `YD_ASSERT_KNOWN(invalidate_valid_known, invalidate_valid)
  `YD_ASSERT_KNOWN(drop_armed_known, drop_armed_o)
  `YD_ASSERT_KNOWN(issue_report_valid_known, issue_report_o.valid)
  `YD_ASSERT_KNOWN(issued_known, evt_issued_o)
  `YD_ASSERT_KNOWN(drop_known, evt_queue_drop_o)
  `YD_ASSERT(pf_known, pf_valid_o |-> !$isunknown(pf_o))
  `YD_ASSERT(unpin_loc_known, unpin_valid_o |-> !$isunknown(unpin_loc_o))
  `YD_ASSERT(invalidate_loc_known, invalidate_valid |-> !$isunknown(invalidate_loc_o))
  `YD_ASSERT(issue_report_known, issue_report_o.valid |-> !$isunknown(issue_report_o))

`ifndef SYNTHESIS

  // Entries in age order as one view, built from the order flops and the
  // register file contents, for the checks below and the queue proofs
  // The view is read only by testbenches and proofs
  /* verilator lint_off UNUSEDSIGNAL */
  yd_queue_entry_t entry_q        [DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */
  word_t           slot_word      [DEPTH];
  release_t        slot_view      [DEPTH];
  slot_mask_t      used_by_order;
  logic            slots_unique;
  logic            pick_matches;
  logic            select_checked;
  logic            rows_match;
  slot_t           youngest_slot;
  release_t        failed_view_q;

  // Give each slot's release as it stands, with the write held from the
  // last cycle's push
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      slot_view[slot] = (release_write_q && (release_write_slot_q == slot_t'(slot))) ?
          release_write_data_q : release_q[slot];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < DEPTH; p++) begin
      slot_word[p] = {
        u_payload_high.mem_q[order_q[p].slot][HighW-1:0],
        u_payload_low.mem_q[order_q[p].slot][LowW-1:0]
      };
      entry_q[p] = '{
          line: slot_word[p].line,
          engine: slot_view[order_q[p].slot].engine,
          pc_hash: slot_word[p].pc_hash,
          level: order_q[p].level,
          loc: slot_view[order_q[p].slot].loc
      };
    end
  end

  // Check the slot bookkeeping: every held entry has a slot of its own, the
  // in-use mask names exactly those slots, a staged pick is the word of its
  // slot, and a pick read from the files is the whole stored word of its
  // slot, parity bits included
  always_comb begin
    used_by_order = '0;
    slots_unique  = 1'b1;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      if (occupied_q[p]) begin
        if (used_by_order[order_q[p].slot]) begin
          slots_unique = 1'b0;
        end
        used_by_order[order_q[p].slot] = 1'b1;
      end
    end
    if (!occupied_q[0]) begin
      pick_matches = 1'b1;
    end else if (staged_push_q) begin
      pick_matches = staged_q == {
        u_payload_high.mem_q[select_slot][HighW-1:0], u_payload_low.mem_q[select_slot][LowW-1:0]
      };
    end else begin
      pick_matches = (u_payload_high.rd_word_q == u_payload_high.mem_q[select_slot])
                     && (u_payload_low.rd_word_q == u_payload_low.mem_q[select_slot]);
    end
  end

  // Compare each held word's engine and location with its row, and find the
  // youngest entry's slot
  always_comb begin
    rows_match = 1'b1;
    youngest_slot = order_q[0].slot;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      if (occupied_q[p]) begin
        youngest_slot = order_q[p].slot;
        if ({slot_word[p].engine, slot_word[p].loc} != slot_view[order_q[p].slot]) begin
          rows_match = 1'b0;
        end
      end
    end
  end

  // Keep the row of a failed pick as the take saw it
  always_ff @(posedge clk_i) begin
    if (take && pick_fail) begin
      failed_view_q <= slot_view[select_slot];
    end
  end

  // These are immediate assertions so that the proofs read them as well. The
  // row checks let the induction start only from states where the register
  // files and the release rows agree, and where a pending row write belongs
  // to the youngest entry, so never to the oldest of a full queue.
  always_comb begin
    if (rst_ni) begin
      slots_consistent : assert (slots_unique && (used_by_order == used_q));
      pick_payload_ready : assert (pick_matches);
      armed_loc_oldest :
      assert (!drop_armed_o || (invalidate_loc_o == slot_view[order_q[0].slot].loc));
      pick_release_ready :
      assert (!take || pick_fail || ({pick_word.engine, pick_word.loc} == slot_view[select_slot]));
      word_rows_match : assert (rows_match);
      row_write_youngest :
      assert (!release_write_q || (occupied_q[0] && (release_write_slot_q == youngest_slot)));
      armed_release_oldest : assert (!drop_armed_o || (slot_release == slot_view[order_q[0].slot]));
      failed_release_taken : assert (!failed_q || (slot_release == failed_view_q));
    end
  end

  // Check the pick by a plain scan: no occupied position has a higher level,
  // and no older position has the same level
  always_comb begin
    select_checked = 1'b1;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (select[p] && occupied_q[other]) begin
          if (order_q[other].level > order_q[p].level) begin
            select_checked = 1'b0;
          end
          if ((other < p) && (order_q[other].level == order_q[p].level)) begin
            select_checked = 1'b0;
          end
        end
      end
    end
  end

  `YD_ASSERT(select_oldest_highest, select_checked)

`endif

  `YD_COVER(cover_out_gate_open_stalled, occupied_q[0] && out_valid_q && !pf_ready_i)
  `YD_COVER(cover_drop, drop)
  `YD_COVER(cover_full_push_on_take, push_valid_i && occupied_q[DEPTH-1] && take)
  `YD_COVER(cover_overtake, take && !select[0])
  `YD_COVER(cover_backpressure, pf_valid_o && !pf_ready_i && occupied_q[DEPTH-1])
  `YD_COVER(cover_llc, take && (fill == YD_FILL_LLC))
  `YD_COVER(cover_push_next_over_waiting, push_next && next_valid)
  `YD_COVER(cover_drop_of_pick, drop && select[0])
  `YD_COVER(cover_failed_pick, take && pick_fail)
  `YD_COVER(cover_failed_pick_after_stall, take && pick_fail && out_valid_q)

endmodule
