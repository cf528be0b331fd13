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
    output logic                                      invalidate_valid_o,
    output yd_sb_loc_t                                invalidate_loc_o,
    output yd_pc_engine_report_t                      issue_report_o,
    output logic                 [YD_NUM_ENGINES-1:0] evt_queue_drop_o,
    output logic                 [YD_NUM_ENGINES-1:0] evt_issued_o
);

  localparam int unsigned NumLevels = 2 ** YD_LEVEL_W;

  typedef logic [DEPTH-1:0] slot_mask_t;

  // Inclusive prefix OR towards the young end, in log2 stages
  function automatic slot_mask_t prefix_or(slot_mask_t mask);
    slot_mask_t result;
    result = mask;
    for (int unsigned span = 1; span < DEPTH; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Entries in age order, slot 0 the oldest, occupied slots contiguous from 0
  yd_queue_entry_t                 entry_q            [DEPTH];
  yd_queue_entry_t                 entry_d            [DEPTH];
  slot_mask_t                      occupied_q;
  slot_mask_t                      occupied_d;

  // Output register
  logic                            out_valid_q;
  yd_queue_entry_t                 out_entry_q;
  yd_fill_e                        out_fill_q;

  // Selection
  slot_mask_t      [NumLevels-1:0] level_match;
  slot_mask_t      [NumLevels-1:0] level_first;
  logic            [NumLevels-1:0] level_present;
  logic            [NumLevels-1:0] level_top;
  slot_mask_t                      select;
  slot_mask_t                      select_and_younger;
  yd_queue_entry_t                 select_entry;

  // Movement
  logic                            handshake;
  logic                            out_load;
  logic                            take;
  logic                            drop;
  slot_mask_t                      shift;
  slot_mask_t                      occupied_kept;
  slot_mask_t                      push_slot;
  yd_fill_e                        fill;

  // Match every slot against every level and keep the oldest match of each
  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        level_match[level][slot] = occupied_q[slot] && (entry_q[slot].level == yd_level_t'(level));
      end
      level_first[level]   = level_match[level] & ~(prefix_or(level_match[level]) << 1);
      level_present[level] = |level_match[level];
    end
  end

  // Pick the highest level present
  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      level_top[level] = level_present[level] && !(|(level_present >> (level + 1)));
    end
  end

  always_comb begin
    select = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      select = select | (level_first[level] & {DEPTH{level_top[level]}});
    end
  end

  assign select_and_younger = prefix_or(select);

  always_comb begin
    select_entry = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      select_entry = select_entry | (entry_q[slot] & {$bits(yd_queue_entry_t) {select[slot]}});
    end
  end

  // Move an entry to the output register when it is empty or accepted
  assign handshake = out_valid_q && pf_ready_i;
  assign out_load = !out_valid_q || pf_ready_i;
  assign take = out_load && occupied_q[0];

  // Drop the oldest entry for a push into a queue still full after the move
  assign drop = push_valid_i && occupied_q[DEPTH-1] && !take;

  // Close the gap left by the entry that leaves, then append the push
  always_comb begin
    if (take) begin
      shift = select_and_younger;
    end else if (drop) begin
      shift = '1;
    end else begin
      shift = '0;
    end

    occupied_kept = (take || drop) ? (occupied_q >> 1) : occupied_q;
    push_slot = push_valid_i ? (~occupied_kept & {occupied_kept[DEPTH-2:0], 1'b1}) : '0;
    occupied_d = occupied_kept | push_slot;

    for (int unsigned slot = 0; slot < DEPTH - 1; slot++) begin
      if (push_slot[slot]) begin
        entry_d[slot] = push_i;
      end else if (shift[slot]) begin
        entry_d[slot] = entry_q[slot+1];
      end else begin
        entry_d[slot] = entry_q[slot];
      end
    end
    entry_d[DEPTH-1] = push_slot[DEPTH-1] ? push_i : entry_q[DEPTH-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else begin
      occupied_q <= occupied_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // Load the output register and fix its fill level
  assign fill = (congestion_i >= cfg_i.llc_threshold) ? YD_FILL_LLC : YD_FILL_L2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= occupied_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      out_entry_q <= select_entry;
      out_fill_q  <= fill;
    end
  end

  // Drive the issue port and the reports
  assign pf_valid_o = out_valid_q;
  assign pf_o = '{line: out_entry_q.line, fill: out_fill_q, engine: out_entry_q.engine};

  assign unpin_valid_o = handshake;
  assign unpin_loc_o = out_entry_q.loc;
  assign invalidate_valid_o = drop;
  assign invalidate_loc_o = entry_q[0].loc;
  assign issue_report_o = '{
          valid: handshake,
          pc_hash: out_entry_q.pc_hash,
          engine: out_entry_q.engine
      };

  always_comb begin
    for (int unsigned engine = 0; engine < YD_NUM_ENGINES; engine++) begin
      evt_issued_o[engine] = handshake && (out_entry_q.engine == yd_engine_e'(engine));
      evt_queue_drop_o[engine] = drop && (entry_q[0].engine == yd_engine_e'(engine));
    end
  end

  // The collapse and the push slot need two slots at least
  if (DEPTH < 2) begin : g_bad_depth
    $error("yd_pf_queue: DEPTH must be 2 or more");
  end

  // Payload holds until accepted
  `YD_ASSERT(pf_hold, pf_valid_o && !pf_ready_i |=> pf_valid_o && $stable(pf_o))
  `YD_ASSERT(out_entry_hold, pf_valid_o && !pf_ready_i |=> $stable(out_entry_q))

  // A new prefetch always comes from a queued entry
  `YD_ASSERT(load_from_entry, out_load |=> (pf_valid_o == $past(occupied_q[0])))
  `YD_ASSERT(select_one, occupied_q[0] |-> $onehot(select))
  `YD_ASSERT_NEVER(select_empty_slot, |(select & ~occupied_q))

  // Occupancy stays contiguous from slot 0 and never exceeds the depth
  `YD_ASSERT(occupied_contiguous, (occupied_q & (occupied_q + 1'b1)) == '0)
  `YD_ASSERT_NEVER(push_overflow, push_valid_i && (&occupied_kept))
  `YD_ASSERT_NEVER(take_and_drop, take && drop)

  // An accepted prefetch always frees a slot, so an issue never meets a drop
  `YD_ASSERT_NEVER(drop_on_issue, handshake && drop)

  // Releases come one at a time with their cause
  `YD_ASSERT(unpin_on_issue, unpin_valid_o |-> pf_valid_o)
  `YD_ASSERT(invalidate_on_push, invalidate_valid_o |-> push_valid_i && occupied_q[DEPTH-1])
  `YD_ASSERT_ONEHOT0(issued_onehot, evt_issued_o)
  `YD_ASSERT_ONEHOT0(drop_onehot, evt_queue_drop_o)

  // Inputs and outputs are known
  `YD_ASSERT_KNOWN(push_valid_known, push_valid_i)
  `YD_ASSERT_KNOWN(ready_known, pf_ready_i)
  `YD_ASSERT(push_known, push_valid_i |-> !$isunknown(push_i))
  `YD_ASSERT_KNOWN(pf_valid_known, pf_valid_o)
  `YD_ASSERT_KNOWN(unpin_valid_known, unpin_valid_o)
  `YD_ASSERT_KNOWN(invalidate_valid_known, invalidate_valid_o)
  `YD_ASSERT_KNOWN(issue_report_valid_known, issue_report_o.valid)
  `YD_ASSERT_KNOWN(issued_known, evt_issued_o)
  `YD_ASSERT_KNOWN(drop_known, evt_queue_drop_o)
  `YD_ASSERT(pf_known, pf_valid_o |-> !$isunknown(pf_o))
  `YD_ASSERT(unpin_loc_known, unpin_valid_o |-> !$isunknown(unpin_loc_o))
  `YD_ASSERT(invalidate_loc_known, invalidate_valid_o |-> !$isunknown(invalidate_loc_o))
  `YD_ASSERT(issue_report_known, issue_report_o.valid |-> !$isunknown(issue_report_o))

`ifndef SYNTHESIS

  // Check the pick by a plain scan: no occupied slot has a higher level, and
  // no older slot has the same level
  logic select_checked;

  always_comb begin
    select_checked = 1'b1;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (select[slot] && occupied_q[other]) begin
          if (entry_q[other].level > entry_q[slot].level) begin
            select_checked = 1'b0;
          end
          if ((other < slot) && (entry_q[other].level == entry_q[slot].level)) begin
            select_checked = 1'b0;
          end
        end
      end
    end
  end

  `YD_ASSERT(select_oldest_highest, select_checked)

`endif

  `YD_COVER(cover_drop, drop)
  `YD_COVER(cover_full_push_on_take, push_valid_i && occupied_q[DEPTH-1] && take)
  `YD_COVER(cover_overtake, take && !select[0])
  `YD_COVER(cover_backpressure, pf_valid_o && !pf_ready_i && occupied_q[DEPTH-1])
  `YD_COVER(cover_llc, take && (fill == YD_FILL_LLC))

endmodule
