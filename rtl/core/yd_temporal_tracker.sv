// Temporal metadata tracker

`include "yd_assert.svh"

module yd_temporal_tracker
  import yd_pkg::*;
#(
    parameter int unsigned LineW = 6,
    parameter int unsigned PairSlots = 8,
    parameter int unsigned Trackers = 8
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic flush_active_i,
    input logic rec_active_i,
    input logic rec_in_map_i,
    input logic port_busy_i,

    input  logic                           alloc_i,
    input  logic [      YD_MD_INDEX_W-1:0] alloc_index_i,
    input  logic [YD_MD_INDEX_W-LineW-1:0] alloc_victim_tag_i,
    input  logic                           alloc_victim_dirty_i,
    input  logic                           alloc_written_i,
    output logic                           free_any_o,
    output logic [$clog2(Trackers)-1:0]    free_slot_o,

    output logic                     mark_pending_o,
    output logic [YD_MD_INDEX_W-1:0] mark_index_o,
    input  logic                     mark_step_i,
    input  logic                     mark_write_i,

    input  logic [$clog2(Trackers)-1:0] rec_slot_i,
    output logic                         rec_mask_ok_o,
    input  logic                         mask_set_i,
    input  logic [$clog2(PairSlots)-1:0] mask_bit_i,

    input  logic                 rec_write_i,
    output logic                 wb_start_o,
    output logic [    LineW-1:0] wb_line_o,
    output logic                 wb_capture_o,
    output logic                 rsp_fill_o,
    output logic                 fill_o,
    output logic [    LineW-1:0] fill_line_o,
    output logic [PairSlots-1:0] fill_mask_o,
    output logic                 fill_dirty_o,
    output logic [YD_MD_INDEX_W-LineW-1:0] fill_tag_o,
    output logic                 cancel_o,
    output logic [    LineW-1:0] cancel_line_o,

    output logic                     md_req_valid_o,
    input  logic                     md_req_ready_i,
    output logic [  YD_MD_TAG_W-1:0] req_tag_o,
    output logic                     req_write_o,
    output logic [YD_MD_INDEX_W-1:0] req_index_o,
    output logic                     req_empty_o,
    input  logic                     rsp_valid_i,
    input  logic [  YD_MD_TAG_W-1:0] rsp_tag_i,
    input  logic                     rsp_req_sent_i,
    input  logic [  YD_MD_TAG_W-1:0] rsp_req_tag_i,
    output logic                     md_tag_error_o,
    output logic                     busy_o,
    output logic [     Trackers-1:0] slot_busy_o,
    output logic [YD_MD_INDEX_W-1:0] slot_index_o  [Trackers]
);

  localparam int unsigned TrackerW = $clog2(Trackers);
  localparam int unsigned CacheTagW = YD_MD_INDEX_W - LineW;

  typedef logic [TrackerW-1:0] tracker_t;

  typedef enum logic [2:0] {
    SlotFree,
    SlotWbRead,
    SlotWbWait,
    SlotRdReq,
    SlotRdWait,
    SlotEmptyFill
  } slot_e;

  // Fields written at allocation, and the phase and mask of every slot
  typedef struct packed {
    logic [YD_MD_INDEX_W-1:0] index;
    logic [CacheTagW-1:0]     victim_tag;
    logic                     written;
  } slot_t;

  slot_t                        slot_q        [Trackers];
  slot_e                        phase_q       [Trackers];
  slot_e                        phase_d       [Trackers];
  logic     [    PairSlots-1:0] mask_q        [Trackers];
  logic     [    PairSlots-1:0] mask_d        [Trackers];
  logic                         tracker_clk;
  logic     [     Trackers-1:0] slot_en;
  logic     [     Trackers-1:0] slot_clk;
  logic     [     Trackers-1:0] mask_clk;
  logic     [     Trackers-1:0] mask_en;
  logic     [     Trackers-1:0] is_free;
  logic     [     Trackers-1:0] is_startable;
  logic     [     Trackers-1:0] is_empty_fill;
  logic     [     Trackers-1:0] is_cancel;
  logic                         mark_q;
  tracker_t                     mark_slot_q;
  logic     [YD_MD_INDEX_W-1:0] mark_index_q;
  logic     [     Trackers-1:0] is_marked;
  tracker_t                     free_slot;
  logic                         start;
  tracker_t                     start_slot;
  logic                         empty_any;
  tracker_t                     empty_slot;
  logic                         empty_fill;
  tracker_t                     cancel_slot;
  tracker_t                     line_slot;
  logic                         req_valid_q;
  logic                         wb_stage_q;
  logic                         req_write_q;
  tracker_t                     req_slot_q;
  logic     [YD_MD_INDEX_W-1:0] req_index_q;
  logic                         req_free;
  tracker_t                     rsp_slot;
  logic                         rsp_in_range;
  logic                         rsp_expected;
  logic                         rsp_ack;

  // Gate the flops that have no enable of their own
  yd_clock_gate u_tracker_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (tracker_clk)
  );

  // Classify every slot
  always_comb begin
    for (int unsigned s = 0; s < Trackers; s++) begin
      is_free[s] = phase_q[s] == SlotFree;
      is_marked[s] = mark_q && mark_slot_q == tracker_t'(s);
      is_startable[s] = (phase_q[s] == SlotWbRead && !rsp_fill_o) ||
          (phase_q[s] == SlotRdReq && !is_marked[s] && !flush_active_i);
      is_empty_fill[s] = phase_q[s] == SlotEmptyFill && !is_marked[s];
      is_cancel[s] = flush_active_i && phase_q[s] == SlotRdReq && !is_marked[s] && !fill_o &&
          !port_busy_i;
    end
  end

  // Pick the lowest slot of each kind
  always_comb begin
    free_slot   = '0;
    start_slot  = '0;
    empty_slot  = '0;
    cancel_slot = '0;
    for (int s = Trackers - 1; s >= 0; s--) begin
      if (is_free[s]) free_slot = tracker_t'(s);
      if (is_startable[s]) start_slot = tracker_t'(s);
      if (is_empty_fill[s]) empty_slot = tracker_t'(s);
      if (is_cancel[s]) cancel_slot = tracker_t'(s);
    end
  end

  // Start an access while the request register is empty, or transfers a
  // read. A write's data register clears in the empty cycle after the write,
  // so no read enters in the cycle a write transfers.
  assign free_any_o = |is_free;
  assign req_free = (!req_valid_q || (md_req_ready_i && !req_write_q)) && !wb_stage_q;
  assign start = req_free && |is_startable;
  assign wb_start_o = start && phase_q[start_slot] == SlotWbRead;
  assign wb_line_o = slot_q[start_slot].index[LineW-1:0];
  assign cancel_o = |is_cancel;
  assign free_slot_o = free_slot;
  assign rec_mask_ok_o = phase_q[rec_slot_i] != SlotWbRead;

  // Check the registered response tag against the accesses outstanding at
  // the start of its transfer cycle. A request still in the register, or
  // transferred in that cycle, leaves its slot waiting without an answer.
  assign rsp_slot = rsp_tag_i[TrackerW-1:0];
  assign rsp_in_range = rsp_tag_i < YD_MD_TAG_W'(Trackers);
  assign rsp_expected = rsp_in_range &&
      (phase_q[rsp_slot] == SlotWbWait || phase_q[rsp_slot] == SlotRdWait) &&
      !((req_valid_q || wb_stage_q) && req_slot_q == rsp_slot) &&
      !(rsp_req_sent_i && rsp_req_tag_i == rsp_tag_i);
  assign rsp_fill_o = rsp_valid_i && rsp_expected && phase_q[rsp_slot] == SlotRdWait;
  assign rsp_ack = rsp_valid_i && rsp_expected && phase_q[rsp_slot] == SlotWbWait;
  assign md_tag_error_o = rsp_valid_i && !rsp_expected;

  // Fill from the response, or an empty line when the macros and the mark
  // are free. An empty fill also lets the record stage's allocation go
  // first, because a fill in that cycle would hold the stage for one more
  // cycle, which costs a trigger at one dirty miss every four cycles.
  assign empty_any = |is_empty_fill;
  assign empty_fill = empty_any && !rsp_fill_o && !rec_write_i && !wb_start_o && !mark_step_i &&
      !rec_in_map_i;
  assign fill_o = rsp_fill_o || empty_fill;

  // Select one slot for the fill or the cancellation, which never meet
  assign line_slot = rsp_fill_o ? rsp_slot : empty_fill ? empty_slot : cancel_slot;
  assign fill_line_o = slot_q[line_slot].index[LineW-1:0];
  assign fill_tag_o = slot_q[line_slot].index[YD_MD_INDEX_W-1:LineW];
  assign fill_mask_o = mask_q[line_slot];
  assign fill_dirty_o = !rsp_fill_o || fill_mask_o != '0;
  assign cancel_line_o = fill_line_o;

  // Step every slot's phase
  always_comb begin
    for (int unsigned s = 0; s < Trackers; s++) begin
      phase_d[s] = phase_q[s];
      if (alloc_i && free_slot == tracker_t'(s)) begin
        if (alloc_victim_dirty_i) begin
          phase_d[s] = SlotWbRead;
        end else if (alloc_written_i) begin
          phase_d[s] = SlotRdReq;
        end else begin
          phase_d[s] = SlotEmptyFill;
        end
      end
      if (start && start_slot == tracker_t'(s)) begin
        phase_d[s] = (phase_q[s] == SlotWbRead) ? SlotWbWait : SlotRdWait;
      end
      if (rsp_ack && rsp_slot == tracker_t'(s)) begin
        phase_d[s] = slot_q[s].written ? SlotRdReq : SlotEmptyFill;
      end
      if ((rsp_fill_o && rsp_slot == tracker_t'(s)) ||
          (empty_fill && empty_slot == tracker_t'(s))) begin
        phase_d[s] = SlotFree;
      end
      if (cancel_o && cancel_slot == tracker_t'(s)) begin
        phase_d[s] = SlotFree;
      end
    end
  end

  always_ff @(posedge tracker_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Trackers; s++) begin
        phase_q[s] <= SlotFree;
      end
    end else begin
      for (int unsigned s = 0; s < Trackers; s++) begin
        phase_q[s] <= phase_d[s];
      end
    end
  end

  // Load the allocation fields of every free slot, so that the slot taken
  // holds them from its allocation on. The gate opens on the registered phase.
  for (genvar s = 0; s < Trackers; s++) begin : g_slot
    assign slot_en[s] = clk_en_i && is_free[s];

    yd_clock_gate u_slot_gate (
        .clk_i    (clk_i),
        .en_i     (slot_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (slot_clk[s])
    );

    slot_t fields_q;

    always_ff @(posedge slot_clk[s]) begin
      fields_q <= '{index: alloc_index_i, victim_tag: alloc_victim_tag_i, written: alloc_written_i};
    end

    assign slot_q[s] = fields_q;

    // Clear the mask while the slot is free, and mark the record stage's
    // pairs while its line is pending. The gate opens for every slot while
    // the record stage holds a trigger, because the slot of its line comes
    // from a table read.
    assign mask_en[s] = clk_en_i && (is_free[s] || rec_active_i);

    always_comb begin
      mask_d[s] = is_free[s] ? '0 : mask_q[s];
      if (mask_set_i && rec_slot_i == tracker_t'(s)) begin
        for (int unsigned k = 0; k < PairSlots; k++) begin
          if (mask_bit_i == k[$clog2(PairSlots)-1:0]) begin
            mask_d[s][k] = 1'b1;
          end
        end
      end
    end

    yd_clock_gate u_mask_gate (
        .clk_i    (clk_i),
        .en_i     (mask_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (mask_clk[s])
    );

    logic [PairSlots-1:0] marks_q;

    always_ff @(posedge mask_clk[s]) begin
      marks_q <= mask_d[s];
    end

    assign mask_q[s] = marks_q;

  end

  // Keep the mark of a dirty victim until its map bit is written. The slot
  // waits before its read, empty fill or cancellation, because its line
  // stops being pending then and the victim may be looked up again. No line
  // is allocated while a mark is pending, so one mark is enough.
  always_ff @(posedge tracker_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= 1'b0;
    end else if (alloc_i && alloc_victim_dirty_i) begin
      mark_q <= 1'b1;
    end else if (mark_write_i) begin
      mark_q <= 1'b0;
    end
  end

  always_ff @(posedge tracker_clk) begin
    if (alloc_i && alloc_victim_dirty_i) begin
      mark_slot_q  <= free_slot;
      mark_index_q <= {alloc_victim_tag_i, alloc_index_i[LineW-1:0]};
    end
  end

  assign mark_pending_o = mark_q;
  assign mark_index_o = mark_index_q;

  // Hold the request register until the transfer. A write enters it one
  // cycle after its start, once the cache has the victim's words registered.
  always_ff @(posedge tracker_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      wb_stage_q  <= 1'b0;
    end else begin
      wb_stage_q <= wb_start_o;
      if (wb_stage_q || (start && !wb_start_o)) begin
        req_valid_q <= 1'b1;
      end else if (md_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Load the request payload at a start. Its enable waits for the port's
  // ready, so the payload keeps hold multiplexers.
  always_ff @(posedge tracker_clk) begin
    if (start) begin
      req_slot_q  <= start_slot;
      req_write_q <= wb_start_o;
      req_index_q <= wb_start_o ? {slot_q[start_slot].victim_tag, wb_line_o} :
          slot_q[start_slot].index;
    end
  end

  assign wb_capture_o = wb_stage_q;
  assign req_empty_o = !req_valid_q;
  assign md_req_valid_o = req_valid_q;
  assign req_tag_o = YD_MD_TAG_W'(req_slot_q);
  assign req_write_o = req_write_q;
  assign req_index_o = req_index_q;
  assign busy_o = req_valid_q || !(&is_free);

  always_comb begin
    for (int unsigned s = 0; s < Trackers; s++) begin
      slot_busy_o[s]  = !is_free[s];
      slot_index_o[s] = slot_q[s].index;
    end
  end

`ifndef SYNTHESIS
  // Outstanding tags, kept for the assertions only
  logic [Trackers-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Trackers; s++) begin
        if (md_req_valid_o && md_req_ready_i && req_slot_q == tracker_t'(s)) begin
          outstanding_q[s] <= 1'b1;
        end else if ((rsp_fill_o || rsp_ack) && rsp_slot == tracker_t'(s)) begin
          outstanding_q[s] <= 1'b0;
        end
      end
    end
  end

  `YD_ASSERT_NEVER(tag_reused, md_req_valid_o && md_req_ready_i && outstanding_q[req_slot_q])
  `YD_ASSERT(answer_outstanding, rsp_fill_o || rsp_ack |-> outstanding_q[rsp_slot])
  for (genvar a = 0; a < Trackers; a++) begin : g_outstanding
    `YD_ASSERT(outstanding_owns_slot,
               outstanding_q[a] |-> phase_q[a] inside {SlotWbWait, SlotRdWait})
  end
`endif

  // Outstanding accesses have distinct indexes
  for (genvar a = 0; a < Trackers; a++) begin : g_distinct
    for (genvar b = a + 1; b < Trackers; b++) begin : g_pair
      `YD_ASSERT(index_distinct,
                 phase_q[a] != SlotFree && phase_q[b] != SlotFree |->
                 slot_q[a].index != slot_q[b].index)
    end
  end

  // Slots, requests and responses
  `YD_ASSERT_NEVER(alloc_without_slot, alloc_i && !free_any_o)
  `YD_ASSERT_NEVER(alloc_while_marked, alloc_i && mark_q)
  `YD_ASSERT_NEVER(mark_write_idle, mark_write_i && !mark_q)
  `YD_ASSERT(mark_on_busy_slot, mark_q |-> !is_free[mark_slot_q])
  `YD_ASSERT_NEVER(fill_and_record_write, fill_o && rec_write_i)
  `YD_ASSERT_NEVER(fill_and_cancel, fill_o && cancel_o)
  `YD_ASSERT(rsp_always_taken, rsp_valid_i |-> rsp_fill_o || rsp_ack || md_tag_error_o)
  `YD_ASSERT(mask_on_busy_slot, mask_set_i |-> !is_free[rec_slot_i])
  `YD_ASSERT(req_hold, md_req_valid_o && !md_req_ready_i |=> md_req_valid_o && $stable
                      ({req_tag_o, req_write_o, req_index_o}))
  `YD_ASSERT_KNOWN(req_valid_known, md_req_valid_o)
  `YD_ASSERT(req_no_read_in_flush, start && !wb_start_o |-> !flush_active_i)
  `YD_ASSERT(tag_of_slot, md_req_valid_o |-> phase_q[req_slot_q] inside {SlotWbWait, SlotRdWait})
  `YD_ASSERT(write_after_stage, wb_stage_q |-> !req_valid_q && phase_q[req_slot_q] == SlotWbWait &&
             req_write_q)
  `YD_ASSERT(write_enters, wb_stage_q |=> md_req_valid_o && req_write_o)

  // Check the gated slot fields and masks as one vector, because the
  // simulator shares one $past among the iterations of a generate loop
  localparam int unsigned SlotW = $bits(slot_t) + PairSlots;
  logic [Trackers*SlotW-1:0] slot_flat;
  logic [Trackers*SlotW-1:0] slot_open;
  always_comb begin
    for (int unsigned s = 0; s < Trackers; s++) begin
      slot_flat[s*SlotW+:SlotW] = {slot_q[s], mask_q[s]};
      slot_open[s*SlotW+:SlotW] = {{$bits(slot_t){slot_en[s]}}, {PairSlots{mask_en[s]}}};
    end
  end

  `YD_ASSERT(slot_hold, $past(rst_ni) |-> ((slot_flat ^ $past(slot_flat)) & ~$past(slot_open)) == '0)
  `YD_ASSERT(req_payload_hold, $past(rst_ni) && !$past(start) |-> $stable({req_slot_q, req_write_q, req_index_q}))
  localparam int unsigned PhaseW = $bits(slot_e);
  logic [Trackers*PhaseW-1:0] phase_flat;
  always_comb begin
    for (int unsigned s = 0; s < Trackers; s++) begin
      phase_flat[s*PhaseW+:PhaseW] = phase_q[s];
    end
  end

  `YD_ASSERT(tracker_hold, $past(rst_ni) && !$past(clk_en_i) |->
             $stable({phase_flat, req_valid_q, wb_stage_q, mark_q}))
  `YD_ASSERT(mark_hold, $past(rst_ni) && !$past(alloc_i && alloc_victim_dirty_i) |->
             $stable({mark_slot_q, mark_index_q}))

  `YD_COVER(cover_write_back, wb_start_o)
  `YD_COVER(cover_record_waits_write_back, !is_free[rec_slot_i] && phase_q[rec_slot_i] == SlotWbRead)
  `YD_COVER(cover_empty_fill, empty_fill)
  `YD_COVER(cover_mark_holds_empty_fill,
            empty_any && mark_step_i && !rsp_fill_o && !rec_write_i && !wb_start_o)
  `YD_COVER(cover_map_holds_empty_fill,
            empty_any && rec_in_map_i && !rsp_fill_o && !rec_write_i && !wb_start_o && !mark_step_i)
  `YD_COVER(cover_tag_error, md_tag_error_o)
  `YD_COVER(cover_cancel, cancel_o)
  `YD_COVER(cover_all_busy, &(~is_free))

endmodule
