// Temporal correlation engine

`include "yd_assert.svh"

module yd_temporal_engine
  import yd_pkg::*;
(
    input logic clk_i,
    // The response check and the assertion macros sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the routed temporal fields, the demand and the PC hash are used
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_routed_t routed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       flush_active_i,
    input logic       flush_i,

    output logic         cand_valid_o,
    output yd_cand_t     cand_o,
    output logic         train_drop_o,
    output yd_activity_t activity_o,
    output logic         busy_o,

    output logic       md_req_valid_o,
    input  logic       md_req_ready_i,
    output yd_md_req_t md_req_o,
    input  logic       md_rsp_valid_i,
    input  yd_md_rsp_t md_rsp_i,
    output logic       md_tag_error_o
);

  // Geometry
  localparam int unsigned Lines = 64;
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned PairSlots = 8;
  localparam int unsigned PairSlotW = $clog2(PairSlots);
  localparam int unsigned Trackers = 8;
  localparam int unsigned WordW = 64;
  localparam int unsigned Entries = 64;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned FoldW = 15;
  localparam int unsigned PairTagW = 13;
  localparam int unsigned CacheTagW = YD_MD_INDEX_W - LineW;
  localparam int unsigned PcTagW = 36;
  localparam int unsigned AheadW = 4;
  localparam int unsigned BudgetW = 5;
  localparam int unsigned VisitDepth = 10;
  localparam int unsigned MapRows = 64;
  localparam int unsigned MapRowW = $clog2(MapRows);

  typedef logic [YD_MD_INDEX_W-1:0] md_index_t;
  typedef logic [LineW-1:0] line_index_t;
  typedef logic [PairSlotW-1:0] pair_slot_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [CacheTagW-1:0] cache_tag_t;
  typedef logic signed [BudgetW-1:0] budget_t;

  typedef struct packed {
    logic [PairTagW-1:0] tag;
    logic [FoldW-1:0]    fold;
  } key_t;

  typedef struct packed {
    logic                valid;
    logic [PairTagW-1:0] tag;
    yd_line_t            successor;
  } pair_t;

  typedef struct packed {
    logic [PcTagW-1:0] pc_tag;
    key_t              prev;
  } prev_word_t;

  typedef struct packed {
    logic [2:0]        zero;
    logic              pred_valid;
    key_t              pred;
    key_t              end_key;
    logic [AheadW-1:0] ahead;
  } walk_word_t;

  typedef enum logic {
    RecCheck,
    RecMap
  } rec_state_e;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkLookup,
    WalkMiss,
    WalkRead
  } walk_state_e;

  // Fold a line into its 28-bit key
  function automatic key_t line_key(yd_line_t line);
    key_t key;
    key.fold = line[14:0] ^ line[29:15] ^ line[44:30] ^ {10'd0, line[49:45]};
    key.tag  = line[12:0] ^ line[25:13] ^ line[38:26] ^ {2'd0, line[49:39]};
    return key;
  endfunction

  // Each helper reads only its own field of the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic md_index_t key_index(key_t key);
    return key.fold[YD_MD_INDEX_W-1:0];
  endfunction

  function automatic line_index_t key_line(key_t key);
    return key.fold[LineW-1:0];
  endfunction

  function automatic cache_tag_t key_cache_tag(key_t key);
    return key.fold[YD_MD_INDEX_W-1:LineW];
  endfunction

  function automatic pair_slot_t key_slot(key_t key);
    return key.fold[FoldW-1:YD_MD_INDEX_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Intake of the routed demand
  yd_eng_route_t                   route;
  logic                            qualify;
  logic                            take;
  key_t                            take_key;
  entry_t                          take_entry;
  logic          [     PcTagW-1:0] take_pc_tag;

  // Training table
  logic                            train_rd_en;
  logic          [      WordW-1:0] prev_rd_data;
  logic          [      WordW-1:0] walk_rd_data;
  prev_word_t                      prev_rd_word;
  logic                            prev_wr_en;
  prev_word_t                      prev_wr_word;
  logic                            walk_wr_en;
  walk_word_t                      walk_wr_word;
  logic          [    Entries-1:0] entry_valid_q;
  logic          [    Entries-1:0] walk_valid_q;
  logic                            fwd_prev_q;
  logic                            fwd_hit_q;
  logic                            fwd_walk_q;

  // Record stage
  logic                            rec_valid_q;
  logic                            rec_first_q;
  rec_state_e                      rec_state_q;
  entry_t                          rec_entry_q;
  logic          [     PcTagW-1:0] rec_pc_tag_q;
  yd_line_t                        rec_line_q;
  key_t                            rec_key_q;
  key_t                            rec_prev_q;
  key_t                            rec_prev;
  logic                            rec_entry_hit;
  logic                            rec_need_pair;
  key_t                            rec_target;
  line_index_t                     rec_line;
  logic                            rec_line_hit;
  logic                            rec_line_pending;
  logic                            rec_line_pending_same;
  logic                            rec_mask_ok;
  logic                            rec_done;
  logic                            rec_write;
  logic                            rec_mask;
  logic                            rec_map_read;
  logic                            rec_alloc;
  logic                            rec_to_map;
  logic                            rec_to_check;
  logic                            rec_in_map;
  pair_t                           rec_pair;

  // Metadata cache lines
  logic          [      Lines-1:0] line_valid_q;
  logic          [      Lines-1:0] line_dirty_q;
  logic          [      Lines-1:0] line_pending_q;
  cache_tag_t                      line_tag_q             [     Lines];
  cache_tag_t                      rec_line_tag;
  cache_tag_t                      walk_line_tag;

  // Cache macros
  logic          [  PairSlots-1:0] cache_rd_en;
  line_index_t                     cache_rd_addr;
  logic          [      WordW-1:0] cache_rd_data          [ PairSlots];
  logic          [  PairSlots-1:0] cache_wr_en;
  line_index_t                     cache_wr_addr          [ PairSlots];
  logic          [      WordW-1:0] cache_wr_data          [ PairSlots];
  logic          [      WordW-1:0] shared_word;

  // Written-line map
  logic                            map_rd_en;
  logic          [    MapRowW-1:0] map_rd_row;
  logic          [    MapRowW-1:0] map_rd_row_q;
  logic          [      WordW-1:0] map_rd_data;
  logic          [      WordW-1:0] map_row;
  logic                            map_wr_en;
  logic          [      WordW-1:0] map_wr_data;
  logic          [    MapRows-1:0] map_row_valid_q;

  // Allocation and tracker
  logic                            alloc;
  md_index_t                       alloc_index;
  line_index_t                     alloc_line;
  logic                            alloc_written;
  cache_tag_t                      alloc_victim_tag;
  logic                            alloc_victim_dirty;
  logic                            slot_free_any;
  logic                            wb_start;
  line_index_t                     wb_line;
  logic                            rsp_fill;
  logic                            fill;
  line_index_t                     fill_line;
  logic          [  PairSlots-1:0] fill_mask;
  logic                            fill_dirty;
  logic                            cancel;
  line_index_t                     cancel_line;
  logic          [YD_MD_TAG_W-1:0] req_tag;
  logic                            req_write;
  md_index_t                       req_index;
  logic                            tracker_busy;
  logic          [   Trackers-1:0] slot_busy;
  md_index_t                       slot_index             [  Trackers];

  // Walk
  walk_state_e                     walk_state_q;
  walk_state_e                     walk_state_d;
  walk_state_e                     walk_state;
  logic                            walk_step0_q;
  logic                            walk_step0_d;
  yd_pc_hash_t                     walk_pc_hash_q;
  yd_level_t                       walk_level_q;
  yd_degree_t                      walk_degree_q;
  key_t                            walk_x_q;
  key_t                            walk_x_d;
  key_t                            walk_x;
  logic                            walk_resume_q;
  logic                            walk_resume_d;
  budget_t                         walk_budget_q;
  budget_t                         walk_budget_d;
  logic                            walk_pred_valid_q;
  logic                            walk_pred_valid_d;
  key_t                            walk_pred_q;
  key_t                            walk_pred_d;
  key_t                            walk_end_q;
  key_t                            walk_end_d;
  logic          [     AheadW-1:0] walk_ahead_q;
  logic          [     AheadW-1:0] walk_ahead_d;
  md_index_t                       visit_q                [VisitDepth];
  md_index_t                       visit_d                [VisitDepth];
  logic          [ VisitDepth-1:0] visit_valid_q;
  logic          [ VisitDepth-1:0] visit_valid_d;
  line_index_t                     walk_line;
  logic                            walk_line_hit;
  logic                            walk_line_pending;
  logic                            walk_line_pending_same;
  logic                            walk_blocked;
  logic                            walk_read;
  logic                            walk_map_read;
  logic                            walk_alloc;
  logic                            walk_end;
  pair_t                           walk_pair;
  logic                            walk_match;
  key_t                            walk_succ_key;
  logic                            walk_push;
  logic                            walk_repeat;

  // Start values of a walk, taken from its entry in n+3
  logic                            init_now;
  // The zero field of the walk word is never read
  /* verilator lint_off UNUSEDSIGNAL */
  walk_word_t                      init_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            init_resume;
  budget_t                         base_budget;
  logic          [     AheadW-1:0] base_ahead;
  key_t                            base_end;
  logic                            base_resume;
  logic                            base_overwritten;
  logic                            walk_overwritten_q;
  logic                            walk_overwritten_d;
  logic                            walk_first_match;
  md_index_t                       base_visit             [VisitDepth];
  logic          [ VisitDepth-1:0] base_visit_valid;
  logic          [ VisitDepth-1:0] visit_first_free;

  // Candidate and activity
  logic                            cand_valid_q;
  yd_line_t                        cand_line_q;
  yd_activity_t                    activity_d;
  yd_activity_t                    activity_q;

  // Qualify and take the routed demand in n+2
  assign route = routed_i.route.eng[YD_ENG_TEMPORAL];
  assign qualify = routed_i.demand.valid && route.train &&
      (!routed_i.demand.l2_hit || routed_i.demand.first_use);
  assign take = qualify && (!rec_valid_q || rec_done);
  assign train_drop_o = qualify && !take;
  assign take_key = line_key(routed_i.demand.line);
  assign take_entry = routed_i.demand.pc_hash[EntryW-1:0];
  assign take_pc_tag = routed_i.demand.pc[PcTagW-1:0];
  assign train_rd_en = take;

  yd_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(WordW)
  ) u_prev_table (
      .clk_i    (clk_i),
      .rd_en_i  (train_rd_en),
      .rd_addr_i(take_entry),
      .rd_data_o(prev_rd_data),
      .wr_en_i  (prev_wr_en),
      .wr_addr_i(rec_entry_q),
      .wr_data_i(prev_wr_word)
  );

  yd_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(WordW)
  ) u_walk_table (
      .clk_i    (clk_i),
      .rd_en_i  (train_rd_en),
      .rd_addr_i(take_entry),
      .rd_data_o(walk_rd_data),
      .wr_en_i  (walk_wr_en),
      .wr_addr_i(rec_entry_q),
      .wr_data_i(walk_wr_word)
  );

  // A word written in the cycle it is read comes from the registers that
  // wrote it, because the macro's result for that read is not defined. The
  // prev word is written from the record registers and the walk word from the
  // walk registers, and neither changes before the reader's n+3.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_prev_q <= 1'b0;
      fwd_walk_q <= 1'b0;
    end else if (take) begin
      fwd_prev_q <= prev_wr_en && (rec_entry_q == take_entry);
      fwd_walk_q <= walk_wr_en && (rec_entry_q == take_entry);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      fwd_hit_q <= rec_pc_tag_q == take_pc_tag;
    end
  end

  assign prev_rd_word = prev_word_t'(prev_rd_data);
  assign rec_prev = fwd_prev_q ? rec_prev_q : prev_rd_word.prev;
  assign rec_entry_hit = fwd_prev_q ? fwd_hit_q :
      (entry_valid_q[rec_entry_q] && prev_rd_word.pc_tag == rec_pc_tag_q);

  // Write the prev word in the first record cycle
  assign prev_wr_en = rec_valid_q && rec_first_q;
  assign prev_wr_word = '{pc_tag: rec_pc_tag_q, prev: rec_key_q};

  // Look up the pair line of the record stage
  assign rec_need_pair = rec_first_q ? (rec_entry_hit && (rec_prev != rec_key_q)) : 1'b1;
  assign rec_target = rec_first_q ? rec_prev : rec_prev_q;
  assign rec_line = key_line(rec_target);
  assign rec_line_tag = line_tag_q[rec_line];
  assign rec_line_hit = line_valid_q[rec_line] && (rec_line_tag == key_cache_tag(rec_target));
  assign rec_line_pending = line_pending_q[rec_line];
  assign rec_line_pending_same = rec_line_pending && (rec_line_tag == key_cache_tag(rec_target));
  assign rec_in_map = rec_valid_q && (rec_state_q == RecMap);

  // Step the record stage
  always_comb begin
    rec_done = 1'b0;
    rec_write = 1'b0;
    rec_mask = 1'b0;
    rec_map_read = 1'b0;
    rec_alloc = 1'b0;
    rec_to_map = 1'b0;
    rec_to_check = 1'b0;
    if (rec_valid_q) begin
      if (rec_state_q == RecCheck) begin
        if (!rec_need_pair) begin
          rec_done = 1'b1;
        end else if (rec_line_hit) begin
          rec_write = !rsp_fill;
          rec_done  = !rsp_fill;
        end else if (rec_line_pending_same && rec_mask_ok) begin
          rec_write = !rsp_fill;
          rec_mask  = !rsp_fill;
          rec_done  = !rsp_fill;
        end else if (rec_line_pending) begin
          rec_done = 1'b0;
        end else if (flush_active_i) begin
          rec_done = 1'b1;
        end else if (slot_free_any) begin
          rec_map_read = 1'b1;
          rec_to_map   = 1'b1;
        end
      end else begin
        if (flush_active_i) begin
          rec_done = 1'b1;
        end else begin
          rec_to_check = 1'b1;
          rec_alloc = !rec_line_hit && !rec_line_pending && slot_free_any;
        end
      end
    end
  end

  assign rec_pair = '{valid: 1'b1, tag: rec_target.tag, successor: rec_line_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_first_q <= 1'b0;
      rec_state_q <= RecCheck;
    end else begin
      if (take) begin
        rec_valid_q <= 1'b1;
        rec_first_q <= 1'b1;
        rec_state_q <= RecCheck;
      end else begin
        rec_first_q <= 1'b0;
        if (rec_done) begin
          rec_valid_q <= 1'b0;
        end
        if (rec_to_map) begin
          rec_state_q <= RecMap;
        end else if (rec_to_check) begin
          rec_state_q <= RecCheck;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      rec_entry_q  <= take_entry;
      rec_pc_tag_q <= take_pc_tag;
      rec_line_q   <= routed_i.demand.line;
      rec_key_q    <= take_key;
      rec_prev_q   <= rec_key_q;
    end else if (rec_valid_q && rec_first_q) begin
      rec_prev_q <= rec_prev;
    end
  end

  // Set the entry valid bits, and clear them all on a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      walk_valid_q  <= '0;
    end else if (flush_i) begin
      entry_valid_q <= '0;
      walk_valid_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (walk_wr_en && rec_entry_q == entry_t'(e)) begin
          walk_valid_q[e] <= 1'b1;
        end else if (prev_wr_en && !rec_entry_hit && rec_entry_q == entry_t'(e)) begin
          walk_valid_q[e] <= 1'b0;
        end
        if (prev_wr_en && rec_entry_q == entry_t'(e)) begin
          entry_valid_q[e] <= 1'b1;
        end
      end
    end
  end

  // Read the written-line map for one miss a cycle. A read is never made in
  // the cycle of a map write, so it needs no forwarding.
  assign map_rd_en = rec_map_read || walk_map_read;
  assign map_rd_row = rec_map_read ? key_index(
      rec_target
  ) [YD_MD_INDEX_W-1:LineW] : key_index(
      walk_x
  ) [YD_MD_INDEX_W-1:LineW];

  yd_ram_1r1w #(
      .DEPTH(MapRows),
      .WIDTH(WordW)
  ) u_map (
      .clk_i    (clk_i),
      .rd_en_i  (map_rd_en),
      .rd_addr_i(map_rd_row),
      .rd_data_o(map_rd_data),
      .wr_en_i  (map_wr_en),
      .wr_addr_i(map_rd_row_q),
      .wr_data_i(map_wr_data)
  );

  always_ff @(posedge clk_i) begin
    if (map_rd_en) begin
      map_rd_row_q <= map_rd_row;
    end
  end

  assign map_row = map_row_valid_q[map_rd_row_q] ? map_rd_data : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_row_valid_q <= '0;
    end else begin
      for (int unsigned r = 0; r < MapRows; r++) begin
        if (map_wr_en && map_rd_row_q == MapRowW'(r)) begin
          map_row_valid_q[r] <= 1'b1;
        end
      end
    end
  end

  // Allocate one line a cycle, the record stage first
  assign walk_alloc = (walk_state_q == WalkMiss) && !take && map_row[key_line(
      walk_x_q
  )] && !walk_line_hit && !walk_line_pending && !flush_active_i && slot_free_any &&
      !(rec_write && rec_line == walk_line);
  assign alloc = rec_alloc || walk_alloc;
  assign alloc_index = rec_alloc ? key_index(rec_target) : key_index(walk_x);
  assign alloc_line = alloc_index[LineW-1:0];
  assign alloc_written = map_row[alloc_line];
  assign alloc_victim_tag = rec_alloc ? rec_line_tag : walk_line_tag;
  assign alloc_victim_dirty = line_valid_q[alloc_line] && line_dirty_q[alloc_line];
  assign map_wr_en = rec_alloc && !alloc_written;

  always_comb begin
    for (int unsigned b = 0; b < WordW; b++) begin
      map_wr_data[b] = map_row[b] || (alloc_line == line_index_t'(b));
    end
  end

  // Tracker slots and the request register
  yd_temporal_tracker #(
      .LineW    (LineW),
      .PairSlots(PairSlots),
      .Trackers (Trackers)
  ) u_tracker (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_active_i      (flush_active_i),
      .alloc_i             (alloc),
      .alloc_index_i       (alloc_index),
      .alloc_victim_tag_i  (alloc_victim_tag),
      .alloc_victim_dirty_i(alloc_victim_dirty),
      .alloc_written_i     (alloc_written),
      .free_any_o          (slot_free_any),
      .rec_index_i         (key_index(rec_target)),
      .rec_mask_ok_o       (rec_mask_ok),
      .mask_set_i          (rec_mask),
      .mask_bit_i          (key_slot(rec_target)),
      .rec_write_i         (rec_write),
      .wb_start_o          (wb_start),
      .wb_line_o           (wb_line),
      .rsp_fill_o          (rsp_fill),
      .fill_o              (fill),
      .fill_line_o         (fill_line),
      .fill_mask_o         (fill_mask),
      .fill_dirty_o        (fill_dirty),
      .cancel_o            (cancel),
      .cancel_line_o       (cancel_line),
      .md_req_valid_o      (md_req_valid_o),
      .md_req_ready_i      (md_req_ready_i),
      .req_tag_o           (req_tag),
      .req_write_o         (req_write),
      .req_index_o         (req_index),
      .md_rsp_valid_i      (md_rsp_valid_i),
      .md_rsp_tag_i        (md_rsp_i.tag),
      .md_tag_error_o      (md_tag_error_o),
      .busy_o              (tracker_busy),
      .slot_busy_o         (slot_busy),
      .slot_index_o        (slot_index)
  );

  // The write data is the macro output of the write-back read, which holds
  // because no macro is read while the request register holds a write
  always_comb begin
    md_req_o.tag   = req_tag;
    md_req_o.write = req_write;
    md_req_o.index = req_index;
    for (int unsigned k = 0; k < PairSlots; k++) begin
      md_req_o.wdata[k*WordW+:WordW] = (md_req_valid_o && req_write) ? cache_rd_data[k] : '0;
    end
  end

  // Update the cache line flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q   <= '0;
      line_dirty_q   <= '0;
      line_pending_q <= '0;
      for (int unsigned i = 0; i < Lines; i++) begin
        line_tag_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Lines; i++) begin
        if (rec_write && rec_line == line_index_t'(i)) begin
          line_dirty_q[i] <= 1'b1;
        end
        if (alloc && alloc_line == line_index_t'(i)) begin
          line_valid_q[i]   <= 1'b0;
          line_dirty_q[i]   <= 1'b0;
          line_pending_q[i] <= 1'b1;
          line_tag_q[i]     <= alloc_index[YD_MD_INDEX_W-1:LineW];
        end
        if (fill && fill_line == line_index_t'(i)) begin
          line_valid_q[i]   <= 1'b1;
          line_dirty_q[i]   <= fill_dirty;
          line_pending_q[i] <= 1'b0;
        end
        if (cancel && cancel_line == line_index_t'(i)) begin
          line_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // Drive the eight pair-slot macros, a fill ahead of a recorded pair. An
  // empty fill and a recorded pair share one word, so each macro chooses
  // between only two sources.
  assign shared_word = fill ? '0 : rec_pair;

  always_comb begin
    for (int unsigned k = 0; k < PairSlots; k++) begin
      cache_rd_en[k] = wb_start || (walk_read && key_slot(walk_x) == pair_slot_t'(k));
      cache_wr_en[k] = (fill && !fill_mask[k]) ||
          (rec_write && key_slot(rec_target) == pair_slot_t'(k));
      cache_wr_addr[k] = fill ? fill_line : rec_line;
      cache_wr_data[k] = rsp_fill ? md_rsp_i.rdata[k*WordW+:WordW] : shared_word;
    end
  end

  assign cache_rd_addr = wb_start ? wb_line : walk_line;

  for (genvar k = 0; k < PairSlots; k++) begin : g_slot
    yd_ram_1r1w #(
        .DEPTH(Lines),
        .WIDTH(WordW)
    ) u_slot (
        .clk_i    (clk_i),
        .rd_en_i  (cache_rd_en[k]),
        .rd_addr_i(cache_rd_addr),
        .rd_data_o(cache_rd_data[k]),
        .wr_en_i  (cache_wr_en[k]),
        .wr_addr_i(cache_wr_addr[k]),
        .wr_data_i(cache_wr_data[k])
    );
  end

  // Look up the walk's line, restarting with every taken trigger
  assign walk_state = take ? WalkLookup : walk_state_q;
  assign walk_x = take ? take_key : walk_x_q;
  assign walk_line = key_line(walk_x);
  assign walk_line_tag = line_tag_q[walk_line];
  assign walk_line_hit = line_valid_q[walk_line] && (walk_line_tag == key_cache_tag(walk_x));
  assign walk_line_pending = line_pending_q[walk_line];
  assign walk_line_pending_same = walk_line_pending && (walk_line_tag == key_cache_tag(walk_x));
  assign walk_blocked = wb_start || (md_req_valid_o && req_write) ||
      (rec_valid_q && rec_need_pair && rec_target.fold == walk_x.fold);

  // Take the start values from the entry in n+3
  assign init_now = rec_valid_q && rec_first_q && !take;
  assign init_word = fwd_walk_q ?
      '{
          zero: '0,
          pred_valid: walk_pred_valid_q,
          pred: walk_pred_q,
          end_key: walk_end_q,
          ahead: walk_ahead_q
      }
      : walk_word_t'(walk_rd_data);
  assign init_resume = rec_entry_hit && walk_valid_q[rec_entry_q] && init_word.pred_valid &&
      (init_word.pred == rec_key_q) && (init_word.ahead >= AheadW'(2));

  always_comb begin
    base_budget = walk_budget_q;
    base_ahead = walk_ahead_q;
    base_end = walk_end_q;
    base_resume = walk_resume_q;
    base_overwritten = walk_overwritten_q;
    base_visit = visit_q;
    base_visit_valid = visit_valid_q;
    if (init_now) begin
      base_resume = init_resume;
      base_overwritten = rec_need_pair && (rec_prev.fold == rec_key_q.fold);
      base_visit_valid = '0;
      base_visit[0] = key_index(rec_key_q);
      base_visit_valid[0] = 1'b1;
      if (init_resume) begin
        base_budget = budget_t'(walk_degree_q) - budget_t'(init_word.ahead) + budget_t'(1);
        base_ahead = init_word.ahead - 1'b1;
        base_end = init_word.end_key;
        base_visit[1] = key_index(init_word.end_key);
        base_visit_valid[1] = 1'b1;
      end else begin
        base_budget = budget_t'(walk_degree_q);
        base_ahead = '0;
        base_end = rec_key_q;
      end
    end
  end

  // Read the pair and check it against the visited indexes, which form a
  // prefix of the list
  assign walk_pair = pair_t'(cache_rd_data[key_slot(walk_x_q)]);
  assign walk_match = walk_pair.valid && (walk_pair.tag == walk_x_q.tag);
  assign walk_succ_key = line_key(walk_pair.successor);

  // The trigger's own record goes ahead of its first pair, so a pair recorded
  // into the trigger's slot hides the pair the first read returned
  assign walk_first_match = walk_match && !base_overwritten;

  always_comb begin
    visit_first_free[0] = 1'b1;
    for (int unsigned v = 1; v < VisitDepth; v++) begin
      visit_first_free[v] = base_visit_valid[v-1];
    end
  end

  always_comb begin
    walk_repeat = 1'b0;
    for (int unsigned v = 0; v < VisitDepth; v++) begin
      if (base_visit_valid[v] && base_visit[v] == key_index(walk_succ_key)) begin
        walk_repeat = 1'b1;
      end
    end
  end

  // Step the walk
  always_comb begin
    walk_state_d = walk_state;
    walk_step0_d = take ? 1'b1 : walk_step0_q;
    walk_x_d = walk_x;
    walk_resume_d = base_resume;
    walk_overwritten_d = base_overwritten;
    walk_budget_d = base_budget;
    walk_pred_valid_d = walk_pred_valid_q;
    walk_pred_d = walk_pred_q;
    walk_end_d = base_end;
    walk_ahead_d = base_ahead;
    visit_d = base_visit;
    visit_valid_d = base_visit_valid;
    walk_read = 1'b0;
    walk_map_read = 1'b0;
    walk_end = 1'b0;
    walk_push = 1'b0;
    unique case (walk_state)
      WalkLookup: begin
        if (walk_line_hit) begin
          if (!walk_blocked) begin
            walk_read = 1'b1;
            walk_state_d = WalkRead;
          end
        end else if (walk_line_pending_same) begin
          walk_state_d = WalkLookup;
        end else if (walk_line_pending || flush_active_i || !slot_free_any) begin
          walk_end = 1'b1;
        end else if (!rec_map_read && !rec_in_map) begin
          walk_map_read = 1'b1;
          walk_state_d  = WalkMiss;
        end
      end
      WalkMiss: begin
        if (!map_row[key_line(walk_x_q)]) begin
          walk_end = 1'b1;
        end else if (walk_line_hit || walk_line_pending || (rec_write && rec_line == walk_line)) begin
          walk_state_d = WalkLookup;
        end else if (flush_active_i || !slot_free_any) begin
          walk_end = 1'b1;
        end else begin
          walk_state_d = WalkLookup;
        end
      end
      WalkRead: begin
        walk_step0_d = 1'b0;
        if (walk_step0_q) begin
          walk_pred_valid_d = walk_first_match;
          walk_pred_d = walk_succ_key;
        end
        if (walk_step0_q && base_resume) begin
          if (base_budget <= 0) begin
            walk_end = 1'b1;
          end else begin
            walk_x_d = base_end;
            walk_state_d = WalkLookup;
          end
        end else if (!(walk_step0_q ? walk_first_match : walk_match) || walk_repeat) begin
          walk_end = 1'b1;
        end else begin
          walk_push = 1'b1;
          walk_end_d = walk_succ_key;
          walk_ahead_d = base_ahead + 1'b1;
          walk_budget_d = base_budget - 1'b1;
          for (int unsigned v = 0; v < VisitDepth; v++) begin
            if (!base_visit_valid[v] && visit_first_free[v]) begin
              visit_d[v] = key_index(walk_succ_key);
              visit_valid_d[v] = 1'b1;
            end
          end
          if (base_budget == budget_t'(1)) begin
            walk_end = 1'b1;
          end else begin
            walk_x_d = walk_succ_key;
            walk_state_d = WalkLookup;
          end
        end
      end
      default: begin
        walk_state_d = WalkIdle;
      end
    endcase
    if (walk_end) begin
      walk_state_d = WalkIdle;
    end
  end

  // Write the walk word when a walk ends after its first pair, or with the
  // registered values when a new trigger cuts it short
  always_comb begin
    walk_wr_en = 1'b0;
    walk_wr_word = '{
        zero: '0,
        pred_valid: walk_pred_valid_d,
        pred: walk_pred_d,
        end_key: walk_end_d,
        ahead: walk_ahead_d
    };
    if (take) begin
      walk_wr_en = (walk_state_q != WalkIdle) && !walk_step0_q;
      walk_wr_word = '{
          zero: '0,
          pred_valid: walk_pred_valid_q,
          pred: walk_pred_q,
          end_key: walk_end_q,
          ahead: walk_ahead_q
      };
    end else if (walk_end && !(walk_step0_q && walk_state_q != WalkRead)) begin
      walk_wr_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      walk_step0_q <= 1'b0;
    end else begin
      walk_state_q <= walk_state_d;
      walk_step0_q <= walk_step0_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      walk_pc_hash_q <= routed_i.demand.pc_hash;
      walk_level_q   <= route.level;
      walk_degree_q  <= route.degree;
    end
    walk_resume_q      <= walk_resume_d;
    walk_overwritten_q <= walk_overwritten_d;
    walk_budget_q      <= walk_budget_d;
    walk_pred_valid_q  <= walk_pred_valid_d;
    walk_pred_q        <= walk_pred_d;
    walk_end_q         <= walk_end_d;
    walk_ahead_q       <= walk_ahead_d;
    visit_q            <= visit_d;
    visit_valid_q      <= visit_valid_d;
    walk_x_q           <= walk_x_d;
  end

  // Register the pushed successor. The line register loads every cycle and is
  // read only while the candidate is valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= walk_push;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_line_q <= walk_pair.successor;
  end

  assign cand_valid_o = cand_valid_q;
  always_comb begin
    cand_o = '0;
    cand_o.trigger = cand_line_q;
    cand_o.offset = '0;
    cand_o.huge = 1'b0;
    cand_o.engine = YD_ENG_TEMPORAL;
    cand_o.pc_hash = walk_pc_hash_q;
    cand_o.level = walk_level_q;
  end

  // Count the macro enables of the cycle, reported in the next cycle
  always_comb begin
    activity_d = YD_ACT_W'(train_rd_en) + YD_ACT_W'(train_rd_en);
    activity_d = activity_d + YD_ACT_W'(prev_wr_en) + YD_ACT_W'(walk_wr_en);
    activity_d = activity_d + YD_ACT_W'(map_rd_en) + YD_ACT_W'(map_wr_en);
    for (int unsigned k = 0; k < PairSlots; k++) begin
      activity_d = activity_d + YD_ACT_W'(cache_rd_en[k]) + YD_ACT_W'(cache_wr_en[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_q <= '0;
    end else begin
      activity_q <= activity_d;
    end
  end

  assign activity_o = activity_q;

  // Report pending work of any kind
  assign busy_o = rec_valid_q || (walk_state_q != WalkIdle) || cand_valid_q || tracker_busy ||
      (activity_q != '0);

  // Every busy line is owned by one allocation
  `YD_ASSERT_NEVER(alloc_pending_line, alloc && line_pending_q[alloc_line])
  `YD_ASSERT_NEVER(two_allocs, rec_alloc && walk_alloc)
  `YD_ASSERT(fill_pending_line, fill |-> line_pending_q[fill_line] && !line_valid_q[fill_line])
  `YD_ASSERT(cancel_pending_line, cancel |-> line_pending_q[cancel_line])
  `YD_ASSERT_NEVER(pending_valid, |(line_pending_q & line_valid_q))
  `YD_ASSERT_NEVER(alloc_on_fill, alloc && fill && alloc_line == fill_line)

  // The map is never read and written in one cycle
  `YD_ASSERT_NEVER(map_read_conflict, rec_map_read && walk_map_read)
  `YD_ASSERT_NEVER(map_read_on_write, map_rd_en && map_wr_en)

  // Macro port sharing
  `YD_ASSERT_NEVER(write_conflict, rec_write && fill)
  `YD_ASSERT_NEVER(read_conflict, wb_start && walk_read)
  `YD_ASSERT_NEVER(read_while_write_held,
                   md_req_valid_o && req_write && !md_req_ready_i && |cache_rd_en)

  // A reserved line stays pending for its slot until the slot is freed
  for (genvar s = 0; s < Trackers; s++) begin : g_owner
    `YD_ASSERT(slot_owns_line,
               slot_busy[s] |-> line_pending_q[slot_index[s][LineW-1:0]] &&
               line_tag_q[slot_index[s][LineW-1:0]] == slot_index[s][YD_MD_INDEX_W-1:LineW])
  end

  // Requests
  `YD_ASSERT(req_tag_in_range, md_req_valid_o |-> md_req_o.tag < YD_MD_TAG_W'(Trackers))
  `YD_ASSERT(req_read_no_data, md_req_valid_o && !md_req_o.write |-> md_req_o.wdata == '0)

  // Training and candidates
  `YD_ASSERT_NEVER(drop_without_qualify, train_drop_o && !qualify)
  `YD_ASSERT(degree_in_range, take |-> route.degree <= yd_degree_t'(YD_MAX_DEGREE))
  `YD_ASSERT(cand_known, cand_valid_o |-> !$isunknown(cand_o))
  `YD_ASSERT(ahead_in_range, walk_wr_en |-> walk_wr_word.ahead <= AheadW'(YD_MAX_DEGREE))
  `YD_ASSERT(busy_with_activity, activity_o != '0 |-> busy_o)

  `YD_COVER(cover_resume, walk_state_q == WalkRead && walk_step0_q && base_resume)
  `YD_COVER(cover_mask_insert, rec_mask)
  `YD_COVER(cover_prev_forward, init_now && fwd_prev_q)
  `YD_COVER(cover_walk_forward, init_now && fwd_walk_q)
  `YD_COVER(cover_drop, train_drop_o)
  `YD_COVER(cover_own_slot_record, walk_state_q == WalkRead && walk_step0_q && base_overwritten)

endmodule
