// Temporal metadata cache and written-line map

`include "yd_assert.svh"

module yd_temporal_cache
  import yd_pkg::*;
  import yd_temporal_pkg::*;
#(
    parameter int unsigned ActivityW = 5
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,
    input logic test_en_i,

    // Line states, read by one reader a cycle and written once a cycle
    input  logic              line_rd_en_i,
    input  yd_tp_line_t       line_rd_line_i,
    output yd_tp_line_state_t line_rd_state_o,
    output logic              line_rd_error_o,
    input  logic              line_wr_en_i,
    input  yd_tp_line_t       line_wr_line_i,
    input  yd_tp_line_state_t line_wr_state_i,
    input  logic              line_wr_alloc_i,
    input  logic              line_inject_i,

    // Fills of the pair slots
    input logic         fill_i,
    input yd_tp_line_t  fill_line_i,
    input logic [7:0]   fill_mask_i,
    input logic         rsp_fill_i,
    input logic [YD_MD_DATA_W-1:0] rsp_data_i,

    // Pair slot macros
    input  logic        rec_write_i,
    input  yd_tp_line_t rec_line_i,
    input  yd_tp_slot_t rec_slot_i,
    input  yd_tp_pair_t rec_pair_i,
    input  logic        wb_start_i,
    input  yd_tp_line_t wb_line_i,
    input  logic        walk_read_i,
    input  yd_tp_line_t walk_line_i,
    input  yd_tp_slot_t walk_slot_i,
    output yd_tp_word_t rd_data_o    [YD_TP_SLOTS],
    output logic [YD_TP_SLOTS-1:0] rd_error_o,
    input  logic        slot_inject_i,
    output logic        slot_inject_taken_o,
    input  logic        wb_capture_i,
    output logic        wb_fail_o,
    input  logic        req_empty_i,
    output logic [YD_MD_DATA_W-1:0] wdata_o,

    // Written-line map, cleared a row a cycle after reset
    input  logic           map_clear_i,
    input  yd_tp_map_row_t map_clear_row_i,
    input  logic           map_rd_en_i,
    input  yd_tp_index_t   map_rd_index_i,
    input  logic           map_set_i,
    output logic           map_bit_o,
    input  logic           map_inject_i,
    output logic           map_inject_taken_o,
    output logic           map_error_o,
    output yd_tp_map_row_t map_error_row_o,
    output logic           map_fix_o,

    output logic [ActivityW-1:0] activity_o
);

  // Pair slot macros
  logic        [YD_TP_SLOTS-1:0] slot_rd_en;
  yd_tp_line_t                   slot_rd_addr;
  logic        [YD_TP_SLOTS-1:0] slot_wr_en;
  yd_tp_line_t                   slot_wr_addr;
  yd_tp_word_t                   slot_wr_data  [YD_TP_SLOTS];
  yd_tp_word_t                   shared_word;

  // Write data register
  logic                          cache_clk;
  logic                          wdata_clk;
  logic                          wdata_en;
  logic                          wdata_full_q;
  logic        [YD_MD_DATA_W-1:0] victim;
  logic        [YD_MD_DATA_W-1:0] wdata_q;

  // Written-line map and its parity
  yd_tp_index_t                  map_index_q;
  yd_tp_map_row_t                map_held_row;
  yd_tp_word_t                   map_row;
  yd_tp_word_t                   map_row_used;
  logic                          map_rd_error;
  logic                          map_wr_en;
  yd_tp_word_t                   map_wr_data;
  yd_tp_map_row_t                map_wr_row;
  logic                          map_check_q;
  logic                          map_fresh_q;
  logic                          map_told_q;
  logic                          map_bad;
  logic                          map_fix_q;
  yd_tp_map_row_t                map_fix_row_q;
  logic                          map_fix_same;
  logic                          map_fix_write;
  logic                          map_fix_done;
  logic                          map_new;
  logic                          map_set_error;
  logic                          wb_fail;

  // Gate the flops that have no enable of their own
  yd_clock_gate u_cache_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (cache_clk)
  );

  // Keep the tag, valid, pending and dirty bits of every line in a register
  // file. Its readers follow every later write to their line themselves.
  yd_ram_1r1w #(
      .DEPTH (YD_TP_LINES),
      .WIDTH ($bits(yd_tp_line_state_t)),
      .PARITY(1'b1)
  ) u_lines (
      .clk_i      (clk_i),
      .rd_en_i    (line_rd_en_i),
      .rd_addr_i  (line_rd_line_i),
      .rd_data_o  (line_rd_state_o),
      .rd_error_o (line_rd_error_o),
      .wr_en_i    (line_wr_en_i),
      .wr_addr_i  (line_wr_line_i),
      .wr_data_i  (line_wr_state_i),
      .wr_inject_i(line_inject_i && line_wr_en_i)
  );

  // Drive the eight pair-slot macros, a fill ahead of a recorded pair. An
  // empty fill clears only the valid bit of its slots, because the
  // write-back gates every slot by that bit.
  always_comb begin
    shared_word = rec_pair_i;
    shared_word[YD_TP_WORD_W-1] = !fill_i;
  end

  assign slot_rd_addr = wb_start_i ? wb_line_i : walk_line_i;
  assign slot_wr_addr = fill_i ? fill_line_i : rec_line_i;

  always_comb begin
    for (int unsigned k = 0; k < YD_TP_SLOTS; k++) begin
      slot_rd_en[k] = wb_start_i || (walk_read_i && walk_slot_i == yd_tp_slot_t'(k));
      slot_wr_en[k] = (fill_i && !fill_mask_i[k]) ||
          (rec_write_i && rec_slot_i == yd_tp_slot_t'(k));
      slot_wr_data[k] = rsp_fill_i ? rsp_data_i[k*YD_TP_WORD_W+:YD_TP_WORD_W] : shared_word;
    end
  end

  // Flip the parity of every slot file that the next write touches
  assign slot_inject_taken_o = slot_inject_i && (|slot_wr_en);

  for (genvar k = 0; k < YD_TP_SLOTS; k++) begin : g_slot
    yd_ram_1r1w #(
        .DEPTH (YD_TP_LINES),
        .WIDTH (YD_TP_WORD_W),
        .PARITY(1'b1)
    ) u_slot (
        .clk_i      (clk_i),
        .rd_en_i    (slot_rd_en[k]),
        .rd_addr_i  (slot_rd_addr),
        .rd_data_o  (rd_data_o[k]),
        .rd_error_o (rd_error_o[k]),
        .wr_en_i    (slot_wr_en[k]),
        .wr_addr_i  (slot_wr_addr),
        .wr_data_i  (slot_wr_data[k]),
        .wr_inject_i(slot_inject_i && slot_wr_en[k])
    );

    // Send a victim's slot only when it is valid and no slot of the victim
    // fails
    assign victim[k*YD_TP_WORD_W+:YD_TP_WORD_W] =
        (wb_capture_i && !wb_fail && rd_data_o[k][YD_TP_WORD_W-1]) ? rd_data_o[k] : '0;
  end

  // Every slot of a victim was written by its fill or a recorded pair, so
  // each flag of the write-back read acts. A failing victim goes out as an
  // empty line, because its index may be marked written without any earlier
  // write to the L2.
  assign wb_fail = wb_capture_i && (|rd_error_o);
  assign wb_fail_o = wb_fail;

  // Register the victim's words in the cycle after its read, and clear them
  // in the first empty cycle of the request register after the write. The
  // register holds while a request waits, and reads zero for every read.
  // It also clears after reset, whatever it held before.
  assign wdata_en = clk_en_i && req_empty_i && (wb_capture_i || wdata_full_q);

  always_ff @(posedge cache_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_full_q <= 1'b1;
    end else if (req_empty_i) begin
      wdata_full_q <= wb_capture_i;
    end
  end

  yd_clock_gate u_wdata_gate (
      .clk_i    (clk_i),
      .en_i     (wdata_en),
      .test_en_i(test_en_i),
      .clk_o    (wdata_clk)
  );

  always_ff @(posedge wdata_clk) begin
    wdata_q <= victim;
  end

  assign wdata_o = wdata_q;

  // Read the written-line map for one miss a cycle. A read is never made in
  // the cycle of a map write, so it needs no forwarding.
  yd_ram_1r1w #(
      .DEPTH (YD_TP_MAP_ROWS),
      .WIDTH (YD_TP_WORD_W),
      .PARITY(1'b1)
  ) u_map (
      .clk_i      (clk_i),
      .rd_en_i    (map_rd_en_i),
      .rd_addr_i  (map_rd_index_i[YD_MD_INDEX_W-1:YD_TP_LINE_W]),
      .rd_data_o  (map_row),
      .rd_error_o (map_rd_error),
      .wr_en_i    (map_wr_en),
      .wr_addr_i  (map_wr_row),
      .wr_data_i  (map_wr_data),
      .wr_inject_i(map_inject_i && map_wr_en)
  );

  assign map_inject_taken_o = map_inject_i && map_wr_en;

  always_ff @(posedge cache_clk) begin
    if (map_rd_en_i) begin
      map_index_q <= map_rd_index_i;
    end
  end

  assign map_held_row = map_index_q[YD_MD_INDEX_W-1:YD_TP_LINE_W];

  // Track the held map read. Every read comes after the sweep, so its flag
  // acts. The read stays held while the record stage waits in state MAP,
  // and told marks a held failure that has been reported.
  always_ff @(posedge cache_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      map_check_q <= 1'b0;
      map_fresh_q <= 1'b0;
      map_told_q  <= 1'b0;
    end else begin
      map_fresh_q <= map_rd_en_i;
      if (map_rd_en_i) begin
        map_check_q <= 1'b1;
        map_told_q  <= 1'b0;
      end else if ((map_set_i && map_set_error) ||
                   (map_fix_write && map_fix_row_q == map_held_row)) begin
        map_told_q <= 1'b1;
      end
    end
  end

  // A failing row reads as zero, so none of its lines counts as written
  assign map_bad = map_check_q && map_rd_error;
  assign map_fix_same = map_fix_q && map_fix_row_q == map_held_row;
  assign map_row_used = (map_bad || map_fix_same) ? '0 : map_row;
  assign map_new = map_fresh_q && map_bad && !map_fix_same;

  // Rewrite a failing row as zero in a cycle without another map access,
  // unless a set of a bit in the row rewrites it first
  assign map_fix_write = clk_en_i && map_fix_q && !map_clear_i && !map_set_i && !map_rd_en_i;
  assign map_set_error = (map_bad && !map_told_q) || map_fix_same;
  assign map_fix_done = map_fix_write || (map_set_i && map_fix_same);

  always_ff @(posedge cache_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      map_fix_q <= 1'b0;
    end else if (map_new && !map_set_i && (!map_fix_q || map_fix_done)) begin
      map_fix_q <= 1'b1;
    end else if (map_fix_done) begin
      map_fix_q <= 1'b0;
    end
  end

  always_ff @(posedge cache_clk) begin
    if (map_new && !map_set_i && (!map_fix_q || map_fix_done)) begin
      map_fix_row_q <= map_held_row;
    end
  end

  assign map_error_o = (map_set_i && map_set_error) || map_fix_write;
  assign map_error_row_o = map_fix_write ? map_fix_row_q : map_held_row;
  assign map_fix_o = map_fix_q;

  // Give the bit of the index just read, and set it in its row, clear a row
  // or rewrite a failing row
  assign map_wr_en = map_clear_i || map_set_i || map_fix_write;
  assign map_wr_row = map_clear_i ? map_clear_row_i : map_set_i ? map_held_row : map_fix_row_q;
  assign map_bit_o = map_row_used[map_index_q[YD_TP_LINE_W-1:0]];

  always_comb begin
    for (int unsigned b = 0; b < YD_TP_WORD_W; b++) begin
      map_wr_data[b] = map_set_i && !map_clear_i &&
          (map_row_used[b] || (map_index_q[YD_TP_LINE_W-1:0] == yd_tp_line_t'(b)));
    end
  end

`ifndef SYNTHESIS
  // Line states as written, kept for the assertions only. The sweep writes
  // every line before the first read that uses it.
  yd_tp_line_state_t      state_shadow_q[YD_TP_LINES];
  logic [YD_TP_LINES-1:0] state_known_q;
  yd_tp_line_state_t      read_expect_q;
  logic                   read_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_known_q <= '0;
      read_check_q  <= 1'b0;
    end else begin
      if (line_wr_en_i) begin
        state_known_q[line_wr_line_i] <= 1'b1;
      end
      read_check_q <= line_rd_en_i && state_known_q[line_rd_line_i] &&
          !(line_wr_en_i && line_wr_line_i == line_rd_line_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_wr_en_i) begin
      state_shadow_q[line_wr_line_i] <= line_wr_state_i;
    end
    if (line_rd_en_i) begin
      read_expect_q <= state_shadow_q[line_rd_line_i];
    end
  end

  `YD_ASSERT(line_read, read_check_q |-> line_rd_state_o == read_expect_q)
  `YD_ASSERT(fill_pending_line, fill_i |-> state_known_q[fill_line_i] &&
             state_shadow_q[fill_line_i].pending)
  `YD_ASSERT(record_owned_line, rec_write_i |-> state_known_q[rec_line_i] &&
             (state_shadow_q[rec_line_i].valid || state_shadow_q[rec_line_i].pending))
  `YD_ASSERT_NEVER(alloc_pending_line, line_wr_en_i && line_wr_alloc_i &&
                   state_known_q[line_wr_line_i] && state_shadow_q[line_wr_line_i].pending)
  `YD_ASSERT(alloc_writes_pending, line_wr_en_i && line_wr_alloc_i |-> line_wr_state_i.pending)
  `YD_ASSERT(rewrite_keeps_owner, line_wr_en_i && line_wr_state_i.pending && !line_wr_alloc_i |->
             state_known_q[line_wr_line_i] && state_shadow_q[line_wr_line_i].pending &&
             state_shadow_q[line_wr_line_i].tag == line_wr_state_i.tag &&
             state_shadow_q[line_wr_line_i].slot == line_wr_state_i.slot)
  `YD_ASSERT_NEVER(pending_valid, line_wr_en_i && line_wr_state_i.pending &&
                   line_wr_state_i.valid)
`endif

  // Write data
  `YD_ASSERT(wdata_hold, $past(rst_ni) && !$past(wdata_en) |-> $stable(wdata_q))
  `YD_ASSERT(wdata_capture_empty, wb_capture_i |-> req_empty_i)
  `YD_ASSERT(cache_hold, $past(rst_ni) && !$past(clk_en_i) |->
             $stable({wdata_full_q, map_index_q, map_check_q, map_fresh_q, map_told_q, map_fix_q}))

  // A failing victim sends no pair, and a failing map row marks no line
  `YD_ASSERT(failing_victim_empty, $past(wb_fail) && $past(req_empty_i) |-> wdata_q == '0)
  `YD_ASSERT_NEVER(failing_row_used, (map_bad || map_fix_same) && map_bit_o)
  `YD_ASSERT_NEVER(map_fix_in_clear, map_fix_q && map_clear_i)
  `YD_ASSERT(map_error_on_write, map_error_o |-> map_wr_en && !map_clear_i)
  `YD_ASSERT(map_error_row, map_error_o |-> map_error_row_o == map_wr_row)

  `YD_COVER(cover_map_fix_write, map_fix_write)

  // The macros are enabled only while the engine is clocked
  `YD_ASSERT_NEVER(macro_while_gated, !clk_en_i && (line_rd_en_i || line_wr_en_i || map_rd_en_i ||
                   map_wr_en || (|slot_rd_en) || (|slot_wr_en)))

  // Macro port sharing
  `YD_ASSERT_NEVER(write_conflict, rec_write_i && fill_i)
  `YD_ASSERT_NEVER(read_conflict, wb_start_i && walk_read_i)
  `YD_ASSERT_NEVER(map_read_on_write, map_rd_en_i && map_wr_en)
  `YD_ASSERT_NEVER(map_set_in_clear, map_clear_i && map_set_i)

  // Count the macro enables of the cycle. The clear after reset is left out,
  // because it is no table access of a demand, and a line write in the clear
  // is always the clear's own.
  always_comb begin
    activity_o = ActivityW'(line_rd_en_i) + ActivityW'(line_wr_en_i && !map_clear_i);
    activity_o = activity_o + ActivityW'(map_rd_en_i) + ActivityW'(map_set_i) +
        ActivityW'(map_fix_write);
    for (int unsigned k = 0; k < YD_TP_SLOTS; k++) begin
      activity_o = activity_o + ActivityW'(slot_rd_en[k]) + ActivityW'(slot_wr_en[k]);
    end
  end

endmodule
