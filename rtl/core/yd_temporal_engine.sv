// Temporal correlation engine

`include "yd_assert.svh"

module yd_temporal_engine
  import yd_pkg::*;
  import yd_temporal_pkg::*;
(
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,
    input logic test_en_i,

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
    output logic       md_tag_error_o,

    // Parity of the training table, the line states, the pairs and the map
    input  yd_tp_par_inject_t par_inject_i,
    output yd_tp_par_inject_t par_inject_taken_o,
    output yd_tp_par_errors_t par_error_o
);

  localparam int unsigned Entries = 64;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned PcTagW = 36;
  localparam int unsigned ActivityW = YD_ACT_W + 1;

  typedef logic [EntryW-1:0] entry_t;

  typedef struct packed {
    logic [PcTagW-1:0] pc_tag;
    yd_tp_key_t        prev;
  } prev_word_t;

  typedef enum logic {
    RecCheck,
    RecMap
  } rec_state_e;

  // Clocks and the registered response
  logic                                  engine_clk;
  logic                                  take_clk;
  logic                                  prev_clk;
  logic                                  rsp_valid_q;
  yd_md_rsp_t                            rsp_q;
  logic                                  rsp_req_sent_q;
  logic             [ YD_MD_TAG_W-1:0]   rsp_req_tag_q;

  // Intake of the routed demand
  yd_eng_route_t                         route;
  logic                                  qualify;
  logic                                  take;
  yd_tp_key_t                            take_key;
  entry_t                                take_entry;
  logic             [      PcTagW-1:0]   take_pc_tag;

  // Training table
  logic                                  train_rd_en;
  yd_tp_word_t                           prev_rd_data;
  logic        [YD_TP_WALK_USED_W-1:0]   walk_rd_data;
  logic                                  prev_rd_error;
  logic                                  walk_rd_error;
  logic                                  train_check;
  logic                                  prev_fail;
  logic                                  walk_fail;
  logic                                  entry_fail;
  prev_word_t                            prev_rd_word;
  logic                                  prev_wr_en;
  prev_word_t                            prev_wr_word;
  logic                                  walk_wr_en;
  yd_tp_walk_word_t                      walk_wr_word;
  logic                                  walk_clear;
  logic                                  walk_table_wr_en;
  // The zero field of the walk word is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  yd_tp_walk_word_t                      walk_table_wr_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  fwd_clear_q;
  logic                                  fwd_prev_q;
  logic                                  fwd_hit_q;
  logic                                  fwd_prev_now;
  logic             [     Entries-1:0]   entry_valid_q;
  logic                                  rec_entry_valid_q;
  logic                                  fwd_walk_q;

  // Record stage
  logic                                  rec_valid_q;
  logic                                  rec_first_q;
  rec_state_e                            rec_state_q;
  entry_t                                rec_entry_q;
  logic             [      PcTagW-1:0]   rec_pc_tag_q;
  yd_line_t                              rec_demand_q;
  yd_tp_key_t                            rec_key_q;
  yd_tp_key_t                            rec_prev_q;
  yd_tp_key_t                            rec_prev;
  logic                                  rec_entry_hit;
  logic                                  rec_need_pair;
  yd_tp_key_t                            rec_target;
  yd_tp_line_t                           rec_line;
  logic                                  rec_line_rd;
  logic                                  rec_known;
  logic                                  rec_checks;
  yd_tp_line_state_t                     known_q;
  yd_tp_line_state_t                     known_now;
  yd_tp_line_t                           known_line_q;
  logic                                  known_valid_q;
  logic                                  known_load;
  logic                                  known_written;
  logic                                  rec_line_written;
  yd_tp_line_state_t                     rec_line_q;
  yd_tp_line_state_t                     rec_line_now;
  logic                                  rec_line_fresh_q;
  logic                                  rec_line_held_q;
  logic                                  rec_line_hit;
  logic                                  rec_line_pending_same;
  logic                                  rec_state_write;
  logic                                  rec_mask_ok;
  logic                                  rec_done;
  logic                                  rec_write;
  logic                                  rec_mask;
  logic                                  rec_map_read;
  logic                                  rec_alloc;
  logic                                  rec_to_map;
  logic                                  rec_to_check;
  logic                                  rec_in_map;
  yd_tp_pair_t                           rec_pair;

  // Line states and the sweep after reset
  logic                                  sweep_q;
  yd_tp_line_t                           sweep_line_q;
  logic                                  line_rd_en;
  yd_tp_line_t                           line_rd_line;
  yd_tp_line_state_t                     line_rd_state;
  logic                                  line_wr_en;
  yd_tp_line_t                           line_wr_line;
  yd_tp_line_state_t                     line_wr_state;
  yd_tp_line_state_t                     line_wr_old;
  logic                                  alloc_block;

  // Line state and pair parity, and the line waiting for its drop
  yd_tp_line_state_t                     line_rd_stored;
  logic                                  line_rd_error;
  logic                                  line_check_q;
  yd_tp_line_t                           line_check_line_q;
  yd_tp_line_state_t                     line_check_rebuilt;
  logic                                  line_check_fix;
  logic                                  line_fail;
  logic             [ YD_TP_SLOTS-1:0]   slot_rd_error;
  logic                                  pair_fail;
  yd_tp_line_t                           pair_fail_line;
  logic                                  pair_new;
  logic                                  wb_fail;
  logic                                  new_fail;
  logic                                  new_pair;
  yd_tp_line_t                           new_line;
  logic                                  new_now;
  logic                                  fix_q;
  logic                                  fix_pair_q;
  yd_tp_line_t                           fix_line_q;
  yd_tp_line_state_t                     fix_rebuilt;
  logic                                  fix_write;
  logic                                  fix_done;
  logic                                  fix_load;
  logic                                  line_rewrite;
  logic                                  alloc_drop;
  logic                                  map_error;
  yd_tp_map_row_t                        map_error_row;
  logic                                  map_fix;
  yd_tp_line_t                           slot_error_line;
  yd_tp_par_errors_t                     par_report;
  logic              [YD_TP_PAR_TABLES-1:0] par_valid_q;
  logic              [  YD_PAR_INDEX_W-1:0] par_index_q      [YD_TP_PAR_TABLES];

  // Cache, map and tracker
  yd_tp_word_t                           cache_rd_data    [YD_TP_SLOTS];
  logic                                  map_rd_en;
  yd_tp_index_t                          map_rd_index;
  logic                                  map_bit;
  logic                                  map_set;
  logic                                  mark_pending;
  yd_tp_index_t                          mark_index;
  logic                                  mark_read;
  logic                                  mark_write;
  logic                                  mark_held_q;
  logic                                  map_busy;
  logic                                  mark_step;
  logic                                  line_wr_alloc;
  logic                                  alloc;
  yd_tp_index_t                          alloc_index;
  yd_tp_line_t                           alloc_line;
  logic                                  alloc_written;
  yd_tp_cache_tag_t                      alloc_victim_tag;
  logic                                  alloc_victim_dirty;
  logic                                  slot_free_any;
  yd_tp_tracker_t                        free_slot;
  logic                                  wb_start;
  yd_tp_line_t                           wb_line;
  logic                                  rsp_fill;
  logic                                  fill;
  yd_tp_line_t                           fill_line;
  logic             [ YD_TP_SLOTS-1:0]   fill_mask;
  logic                                  fill_dirty;
  yd_tp_cache_tag_t                      fill_tag;
  logic                                  cancel;
  yd_tp_line_t                           cancel_line;
  logic             [ YD_MD_TAG_W-1:0]   req_tag;
  logic                                  req_write;
  yd_tp_index_t                          req_index;
  logic                                  wb_capture;
  logic                                  req_empty;
  logic                                  tracker_busy;
  logic [YD_TP_TRACKERS-1:0]             slot_busy;
  yd_tp_index_t                          slot_index       [YD_TP_TRACKERS];
  logic             [   ActivityW-1:0]   cache_activity;

  // Walk
  logic                                  init_load;
  logic                                  init_now;
  // The zero field of the walk word is never read
  /* verilator lint_off UNUSEDSIGNAL */
  yd_tp_walk_word_t                      init_word;
  /* verilator lint_on UNUSEDSIGNAL */
  yd_tp_walk_word_t                      walk_word;
  logic                                  init_resume;
  logic                                  init_overwritten;
  yd_tp_line_t                           walk_line;
  logic                                  walk_line_rd;
  logic                                  walk_fresh;
  yd_tp_line_state_t                     walk_line_now;
  logic                                  walk_read;
  yd_tp_slot_t                           walk_slot;
  logic                                  walk_map_read;
  logic                                  walk_alloc;
  yd_tp_index_t                          walk_index;
  yd_tp_cache_tag_t                      walk_victim_tag;
  logic                                  walk_victim_dirty;
  logic                                  walk_active;

  // Activity
  logic             [   ActivityW-1:0]   activity_sum;
  yd_activity_t                          activity_q;

  // Gate the flops that have no enable of their own
  yd_clock_gate u_engine_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (engine_clk)
  );

  // Register the metadata response on the free clock. The payload loads in
  // every cycle and is read only while the registered valid is set.
  // Register beside it the tag of a request transferred in the same cycle.
  // That request is not yet outstanding for the response, which is judged a
  // cycle later, when the request already is.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q    <= 1'b0;
      rsp_req_sent_q <= 1'b0;
    end else begin
      rsp_valid_q    <= md_rsp_valid_i;
      rsp_req_sent_q <= md_req_valid_o && md_req_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q         <= md_rsp_i;
    rsp_req_tag_q <= md_req_o.tag;
  end

  // Qualify and take the routed demand in n+2
  assign route = routed_i.route.eng[YD_ENG_TEMPORAL];
  assign qualify = routed_i.demand.valid && route.train &&
      (!routed_i.demand.l2_hit || routed_i.demand.first_use);
  assign take = qualify && (!rec_valid_q || rec_done);
  assign train_drop_o = qualify && !take;
  assign take_key = yd_tp_line_key(routed_i.demand.line);
  assign take_entry = routed_i.demand.pc_hash[EntryW-1:0];
  assign take_pc_tag = routed_i.demand.pc[PcTagW-1:0];
  assign train_rd_en = take;

  yd_ram_1r1w #(
      .DEPTH (Entries),
      .WIDTH (YD_TP_WORD_W),
      .PARITY(1'b1)
  ) u_prev_table (
      .clk_i      (clk_i),
      .rd_en_i    (train_rd_en),
      .rd_addr_i  (take_entry),
      .rd_data_o  (prev_rd_data),
      .rd_error_o (prev_rd_error),
      .wr_en_i    (prev_wr_en),
      .wr_addr_i  (rec_entry_q),
      .wr_data_i  (prev_wr_word),
      .wr_inject_i(par_inject_i[YD_TP_PAR_PREV] && prev_wr_en)
  );

  // Store the walk word without its zero field, so that its parity bit
  // takes a spare column
  yd_ram_1r1w #(
      .DEPTH (Entries),
      .WIDTH (YD_TP_WALK_USED_W),
      .PARITY(1'b1)
  ) u_walk_table (
      .clk_i      (clk_i),
      .rd_en_i    (train_rd_en),
      .rd_addr_i  (take_entry),
      .rd_data_o  (walk_rd_data),
      .rd_error_o (walk_rd_error),
      .wr_en_i    (walk_table_wr_en),
      .wr_addr_i  (rec_entry_q),
      .wr_data_i  (walk_table_wr_word[YD_TP_WALK_USED_W-1:0]),
      .wr_inject_i(par_inject_i[YD_TP_PAR_WALK] && walk_table_wr_en)
  );

  assign par_inject_taken_o[YD_TP_PAR_PREV] = par_inject_i[YD_TP_PAR_PREV] && prev_wr_en;
  assign par_inject_taken_o[YD_TP_PAR_WALK] = par_inject_i[YD_TP_PAR_WALK] && walk_table_wr_en;

  // Check both words of a valid entry in n+3, unless the word was taken from
  // its writer. A failing entry counts as a miss, which rewrites its prev
  // word and its walk word in that cycle.
  assign train_check = rec_valid_q && rec_first_q && rec_entry_valid_q;
  assign prev_fail = train_check && !fwd_prev_q && prev_rd_error;
  assign walk_fail = train_check && !fwd_walk_q && walk_rd_error;
  assign entry_fail = prev_fail || walk_fail;

  // Take a walk word written in the cycle it is read from the walk registers
  // that wrote it, because the macro returns no defined word for that read.
  // Those registers do not change before the reader's n+3.
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_walk_q <= 1'b0;
      fwd_clear_q <= 1'b0;
    end else if (take) begin
      fwd_walk_q <= walk_table_wr_en && (rec_entry_q == take_entry);
      fwd_clear_q <= !walk_wr_en;
    end
  end

  // Clear the walk word of an entry that a new PC takes over, unless its walk
  // writes the word in the same cycle. A walk word is read only for an entry
  // that hits, so this replaces a walk-valid bit per entry.
  assign walk_clear = rec_valid_q && rec_first_q && !rec_entry_hit;
  assign walk_table_wr_en = walk_wr_en || walk_clear;
  assign walk_table_wr_word = walk_wr_en ? walk_wr_word : '0;

  // Write the prev word in n+3, because the read of n+2 needs the old word
  // of the same address. A trigger taken in that n+3 on the same entry gets
  // the new word from the write port: its PC tag compare is registered, and
  // its prev is the writer's key, held in the prev register.
  assign prev_wr_en = rec_valid_q && rec_first_q;
  assign prev_wr_word = '{pc_tag: rec_pc_tag_q, prev: rec_key_q};
  assign fwd_prev_now = prev_wr_en && rec_entry_q == take_entry;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_prev_q <= 1'b0;
    end else begin
      fwd_prev_q <= fwd_prev_now;
    end
  end

  always_ff @(posedge engine_clk) begin
    fwd_hit_q <= rec_pc_tag_q == take_pc_tag;
  end

  // Keep the prev key from n+3 on, or the writer's key for a forwarded read.
  // The writer's record stage ends in the cycle of that take.
  yd_clock_gate u_prev_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i && rec_first_q),
      .test_en_i(test_en_i),
      .clk_o    (prev_clk)
  );

  always_ff @(posedge prev_clk) begin
    rec_prev_q <= (take && fwd_prev_now) ? rec_key_q : rec_prev;
  end

  assign prev_rd_word = prev_word_t'(prev_rd_data);
  assign rec_prev = (rec_first_q && !fwd_prev_q) ? prev_rd_word.prev : rec_prev_q;
  assign rec_entry_hit = rec_entry_valid_q && !entry_fail &&
      (fwd_prev_q ? fwd_hit_q : prev_rd_word.pc_tag == rec_pc_tag_q);

  // Keep the state of the last trigger's own line, which its walk read in
  // n+2, and follow every write to it. The prev of a trigger is most often
  // the trigger before it, so the record stage then has its pair line's
  // state in n+3 without a read.
  assign known_load = rec_valid_q && rec_first_q && walk_fresh;
  assign known_written = line_wr_en && line_wr_line == known_line_q;
  assign known_now = known_load ? walk_line_now : known_q;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      known_valid_q <= 1'b0;
    end else if (rec_valid_q && rec_first_q) begin
      known_valid_q <= walk_fresh;
    end
  end

  always_ff @(posedge engine_clk) begin
    if (known_load) begin
      known_line_q <= yd_tp_key_line(rec_key_q);
    end
    if ((known_load && line_wr_en && line_wr_line == yd_tp_key_line(rec_key_q)) ||
        (!known_load && known_written)) begin
      known_q <= line_wr_state;
    end else begin
      known_q <= known_now;
    end
  end

  // Take the pair line's state from the last trigger's line when it is the
  // same line, or read it in the first record cycle. Read it again in every
  // cycle of the sweep, and follow every later write to it.
  assign rec_need_pair = rec_first_q ? (rec_entry_hit && (rec_prev != rec_key_q)) : 1'b1;
  assign rec_target = rec_prev;
  assign rec_line = yd_tp_key_line(rec_target);
  assign rec_known = rec_first_q && known_valid_q && known_line_q == rec_line;
  assign rec_checks = rec_valid_q && rec_need_pair && rec_state_q == RecCheck &&
      (!rec_first_q || rec_known);
  assign rec_line_rd = (rec_valid_q && rec_first_q && rec_need_pair && !rec_known) ||
      (rec_checks && sweep_q);
  assign rec_line_written = line_wr_en && line_wr_line == rec_line;
  assign rec_line_now = rec_known ? known_q :
      (rec_line_fresh_q && !rec_line_held_q) ? line_rd_state : rec_line_q;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_line_fresh_q <= 1'b0;
    end else begin
      rec_line_fresh_q <= rec_line_rd;
    end
  end

  always_ff @(posedge engine_clk) begin
    rec_line_held_q <= rec_line_written;
    rec_line_q      <= rec_line_written ? line_wr_state : rec_line_now;
  end

  assign rec_line_hit = rec_line_now.valid && !(fix_q && fix_line_q == rec_line) &&
      (rec_line_now.tag == yd_tp_key_cache_tag(rec_target));
  assign rec_line_pending_same = rec_line_now.pending &&
      (rec_line_now.tag == yd_tp_key_cache_tag(rec_target));
  assign rec_in_map = rec_valid_q && (rec_state_q == RecMap);

  // Step the record stage once its line state is known
  always_comb begin
    rec_done = 1'b0;
    rec_write = 1'b0;
    rec_mask = 1'b0;
    rec_map_read = 1'b0;
    rec_alloc = 1'b0;
    rec_to_map = 1'b0;
    rec_to_check = 1'b0;
    if (rec_valid_q) begin
      if (rec_first_q && !rec_checks) begin
        rec_done = !rec_need_pair;
      end else if (rec_state_q == RecCheck) begin
        if (sweep_q) begin
          rec_done = 1'b0;
        end else if (rec_line_hit) begin
          rec_write = !rsp_fill;
          rec_done  = !rsp_fill;
        end else if (rec_line_pending_same && rec_mask_ok) begin
          rec_write = !rsp_fill;
          rec_mask  = !rsp_fill;
          rec_done  = !rsp_fill;
        end else if (rec_line_now.pending) begin
          rec_done = 1'b0;
        end else if (flush_active_i) begin
          rec_done = 1'b1;
        end else if (slot_free_any && !mark_pending) begin
          rec_map_read = 1'b1;
          rec_to_map   = 1'b1;
        end
      end else begin
        if (flush_active_i) begin
          rec_done = 1'b1;
        end else if (!fill) begin
          rec_to_check = 1'b1;
          rec_alloc = !rec_line_hit && !rec_line_now.pending && slot_free_any && !mark_pending;
        end
      end
    end
  end

  assign rec_pair = '{valid: 1'b1, tag: rec_target.tag, successor: rec_demand_q};

  always_ff @(posedge engine_clk or negedge rst_ni) begin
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

  // Clock the trigger fields for a qualifying demand, and load them at a
  // take. The take waits for the record stage's completion, which is too
  // deep for a gate enable, so a dropped demand keeps them by the hold
  // multiplexer.
  yd_clock_gate u_take_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i && qualify),
      .test_en_i(test_en_i),
      .clk_o    (take_clk)
  );

  always_ff @(posedge take_clk) begin
    if (take) begin
      rec_entry_q       <= take_entry;
      rec_pc_tag_q      <= take_pc_tag;
      rec_demand_q      <= routed_i.demand.line;
      rec_key_q         <= take_key;
      rec_entry_valid_q <= entry_valid_q[take_entry];
    end
  end

  // Set the entry valid bits, and clear them all on a flush
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (flush_i) begin
      entry_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (take && take_entry == entry_t'(e)) begin
          entry_valid_q[e] <= 1'b1;
        end
      end
    end
  end

  // Read the written-line map for one mark or miss a cycle. A pending mark
  // keeps the record stage and the walk off the map.
  assign map_rd_en = mark_read || rec_map_read || walk_map_read;
  assign map_rd_index = mark_read ? mark_index :
      rec_map_read ? yd_tp_key_index(rec_target) : walk_index;

  // Set the map bit of a dirty victim, whose write-back is on its way. A
  // mark reads the row and holds the map until it writes the row back. Both
  // steps wait for a response fill and hold an empty fill back, which keeps
  // the macro enables within the activity count. The response fill is known
  // early, so the mark stays off the paths of the line state reads. A bit
  // already set is not written again.
  assign mark_step = mark_pending && !rsp_fill && (mark_held_q || !rec_in_map);
  assign mark_read = clk_en_i && mark_step && !mark_held_q;
  assign mark_write = clk_en_i && mark_step && mark_held_q;
  assign map_set = mark_write && !map_bit;
  assign map_busy = rec_map_read || rec_in_map || mark_pending;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_held_q <= 1'b0;
    end else if (mark_read) begin
      mark_held_q <= 1'b1;
    end else if (mark_write) begin
      mark_held_q <= 1'b0;
    end
  end

  // Allocate one line a cycle, the record stage first, in a cycle in which
  // no fill and no recorded pair changes a line state
  assign rec_state_write = rec_write && rec_line_now.valid && !rec_line_now.dirty;
  assign alloc_block = fill || rec_state_write;
  assign alloc = rec_alloc || walk_alloc;
  assign alloc_index = rec_alloc ? yd_tp_key_index(rec_target) : walk_index;
  assign alloc_line = alloc_index[YD_TP_LINE_W-1:0];
  assign alloc_written = map_bit;
  assign alloc_victim_tag = rec_alloc ? rec_line_now.tag : walk_victim_tag;
  assign alloc_victim_dirty = !alloc_drop &&
      (rec_alloc ? (rec_line_now.valid && rec_line_now.dirty) : walk_victim_dirty);

  // Clear every line state and map row, one a cycle, after reset
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_line_q <= '0;
    end else if (sweep_q) begin
      sweep_q      <= sweep_line_q != yd_tp_line_t'(YD_TP_LINES - 1);
      sweep_line_q <= sweep_line_q + 1'b1;
    end
  end

  // Read a line state for the record stage first, then for the walk
  assign line_rd_en = rec_line_rd || walk_line_rd;
  assign line_rd_line = rec_line_rd ? rec_line : walk_line;

  // Write one line state a cycle: the sweep, a fill, a recorded pair that
  // makes its line dirty, an allocation or a cancelled read
  always_comb begin
    line_wr_en = 1'b1;
    line_wr_line = cancel_line;
    line_wr_state = '{tag: fill_tag, valid: 1'b0, pending: 1'b0, dirty: 1'b0, slot: free_slot};
    if (sweep_q) begin
      line_wr_line = sweep_line_q;
    end else if (fill) begin
      line_wr_line = fill_line;
      line_wr_state = '{tag: fill_tag, valid: 1'b1, pending: 1'b0, dirty: fill_dirty, slot: free_slot};
    end else if (rec_state_write) begin
      line_wr_line = rec_line;
      line_wr_state = '{tag: yd_tp_key_cache_tag(rec_target), valid: 1'b1, pending: 1'b0,
                        dirty: 1'b1, slot: free_slot};
    end else if (alloc) begin
      line_wr_line = alloc_line;
      line_wr_state = '{tag: alloc_index[YD_MD_INDEX_W-1:YD_TP_LINE_W], valid: 1'b0,
                        pending: 1'b1, dirty: 1'b0, slot: free_slot};
    end else if (cancel) begin
      line_wr_en = 1'b1;
    end else if (fix_write) begin
      line_wr_line  = fix_line_q;
      line_wr_state = fix_rebuilt;
    end else begin
      line_wr_en = 1'b0;
    end
  end

  assign line_wr_alloc = alloc && !sweep_q && !fill && !rec_state_write;

  // Rebuild the state of a failing line from the tracker slots. A line is
  // pending exactly while a busy slot holds its index, so a pending line
  // keeps its reservation, and any other line is dropped as not valid
  // without write-back.
  always_comb begin
    line_check_rebuilt = '0;
    fix_rebuilt = '0;
    for (int unsigned s = 0; s < YD_TP_TRACKERS; s++) begin
      if (slot_busy[s] && slot_index[s][YD_TP_LINE_W-1:0] == line_check_line_q) begin
        line_check_rebuilt = '{tag: slot_index[s][YD_MD_INDEX_W-1:YD_TP_LINE_W], valid: 1'b0,
                               pending: 1'b1, dirty: 1'b0, slot: yd_tp_tracker_t'(s)};
      end
      if (slot_busy[s] && slot_index[s][YD_TP_LINE_W-1:0] == fix_line_q) begin
        fix_rebuilt = '{tag: slot_index[s][YD_MD_INDEX_W-1:YD_TP_LINE_W], valid: 1'b0,
                        pending: 1'b1, dirty: 1'b0, slot: yd_tp_tracker_t'(s)};
      end
    end
  end

  // Check a line state read in the cycle after it. Its flag acts once the
  // sweep has written the line, and not for a read of the line written in
  // the read cycle, whose readers take the write port's state.
  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_check_q <= 1'b0;
    end else begin
      line_check_q <= line_rd_en && (!sweep_q || line_rd_line < sweep_line_q) &&
          !(line_wr_en && line_wr_line == line_rd_line);
    end
  end

  always_ff @(posedge engine_clk) begin
    line_check_line_q <= line_rd_line;
  end

  // Give the readers the rebuilt state of a failing line, or of the line
  // waiting for its drop
  assign line_check_fix = fix_q && fix_line_q == line_check_line_q;
  assign line_fail = line_check_q && line_rd_error && !line_check_fix;
  assign line_rd_state = (line_check_q && (line_rd_error || line_check_fix)) ?
      line_check_rebuilt : line_rd_stored;

  // Take one new failing line a cycle, a walk's pair ahead of a line state
  assign pair_new = pair_fail && !(fix_q && fix_line_q == pair_fail_line);
  assign new_fail = pair_new || line_fail;
  assign new_pair = pair_new;
  assign new_line = pair_new ? pair_fail_line : line_check_line_q;

  // A line being dropped is never written back, and its state counts as
  // rewritten by any line write but a recorded pair's. A pair failure waits
  // while a failing victim takes the pair report of the cycle.
  assign alloc_drop = (fix_q && fix_line_q == alloc_line) || (new_fail && new_line == alloc_line);
  assign line_rewrite = line_wr_en && !rec_state_write;
  assign fix_done = fix_q && line_rewrite && line_wr_line == fix_line_q && !(fix_pair_q && wb_fail);
  assign new_now = new_fail && line_rewrite && line_wr_line == new_line && !(new_pair && wb_fail);
  assign fix_load = new_fail && !new_now && (!fix_q || fix_done);

  // Write the drop in a cycle without another line write and without a
  // write-back read or capture, which keeps the activity count in range
  assign fix_write = fix_q && !wb_start && !wb_capture;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_q <= 1'b0;
    end else if (fix_load) begin
      fix_q <= 1'b1;
    end else if (fix_done) begin
      fix_q <= 1'b0;
    end
  end

  always_ff @(posedge engine_clk) begin
    if (fix_load) begin
      fix_pair_q <= new_pair;
      fix_line_q <= new_line;
    end
  end

  assign par_inject_taken_o[YD_TP_PAR_LINES] = par_inject_i[YD_TP_PAR_LINES] && line_wr_en;

  // Report each failing word once, as it is rewritten. The request register
  // holds the victim's index in the cycle of a write-back capture.
  assign slot_error_line = wb_fail ? md_req_o.index[YD_TP_LINE_W-1:0] :
      (fix_done && fix_pair_q) ? fix_line_q : new_line;

  always_comb begin
    par_report = '0;
    par_report[YD_TP_PAR_PREV].table_id = YD_PAR_TEMPORAL_PREV;
    par_report[YD_TP_PAR_PREV].valid = prev_fail;
    par_report[YD_TP_PAR_PREV].index = YD_PAR_INDEX_W'(rec_entry_q);
    par_report[YD_TP_PAR_WALK].table_id = YD_PAR_TEMPORAL_WALK;
    par_report[YD_TP_PAR_WALK].valid = walk_fail;
    par_report[YD_TP_PAR_WALK].index = YD_PAR_INDEX_W'(rec_entry_q);
    par_report[YD_TP_PAR_LINES].table_id = YD_PAR_MD_LINES;
    par_report[YD_TP_PAR_LINES].valid = (fix_done && !fix_pair_q) || (new_now && !new_pair);
    par_report[YD_TP_PAR_LINES].index = YD_PAR_INDEX_W'((fix_done && !fix_pair_q) ? fix_line_q :
                                                         new_line);
    par_report[YD_TP_PAR_SLOTS].table_id = YD_PAR_MD_SLOTS;
    par_report[YD_TP_PAR_SLOTS].valid = wb_fail || (fix_done && fix_pair_q) ||
        (new_now && new_pair);
    par_report[YD_TP_PAR_SLOTS].index = YD_PAR_INDEX_W'(slot_error_line);
    par_report[YD_TP_PAR_MAP].table_id = YD_PAR_MD_MAP;
    par_report[YD_TP_PAR_MAP].valid = map_error;
    par_report[YD_TP_PAR_MAP].index = YD_PAR_INDEX_W'(map_error_row);
  end

  // Register the reports. The count in yd_regs would otherwise sit at the
  // end of the engine's paths from the metadata port, past the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_valid_q <= '0;
    end else begin
      for (int unsigned t = 0; t < YD_TP_PAR_TABLES; t++) begin
        par_valid_q[t] <= par_report[t].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < YD_TP_PAR_TABLES; t++) begin
      par_index_q[t] <= par_report[t].index;
    end
  end

  always_comb begin
    par_error_o = par_report;
    for (int unsigned t = 0; t < YD_TP_PAR_TABLES; t++) begin
      par_error_o[t].valid = par_valid_q[t];
      par_error_o[t].index = par_index_q[t];
    end
  end

  // Give the walk the state a record write replaces, for a probe that reads
  // the line in the same cycle. A fill or a cancellation replaces a pending
  // state, and the walk's own allocation never meets its probe.
  assign line_wr_old = (rec_state_write || rec_alloc) ? rec_line_now : '0;

  yd_temporal_cache #(
      .ActivityW(ActivityW)
  ) u_cache (
      .clk_i              (clk_i),
      .clk_en_i           (clk_en_i),
      .rst_ni             (rst_ni),
      .test_en_i          (test_en_i),
      .line_rd_en_i       (line_rd_en),
      .line_rd_line_i     (line_rd_line),
      .line_rd_state_o    (line_rd_stored),
      .line_rd_error_o    (line_rd_error),
      .line_wr_en_i       (line_wr_en),
      .line_wr_line_i     (line_wr_line),
      .line_wr_state_i    (line_wr_state),
      .line_wr_alloc_i    (line_wr_alloc),
      .line_inject_i      (par_inject_i[YD_TP_PAR_LINES]),
      .fill_i             (fill),
      .fill_line_i        (fill_line),
      .fill_mask_i        (fill_mask),
      .rsp_fill_i         (rsp_fill),
      .rsp_data_i         (rsp_q.rdata),
      .rec_write_i        (rec_write),
      .rec_line_i         (rec_line),
      .rec_slot_i         (yd_tp_key_slot(rec_target)),
      .rec_pair_i         (rec_pair),
      .wb_start_i         (wb_start),
      .wb_line_i          (wb_line),
      .walk_read_i        (walk_read),
      .walk_line_i        (walk_line),
      .walk_slot_i        (walk_slot),
      .rd_data_o          (cache_rd_data),
      .rd_error_o         (slot_rd_error),
      .slot_inject_i      (par_inject_i[YD_TP_PAR_SLOTS]),
      .slot_inject_taken_o(par_inject_taken_o[YD_TP_PAR_SLOTS]),
      .wb_capture_i       (wb_capture),
      .wb_fail_o          (wb_fail),
      .req_empty_i        (req_empty),
      .wdata_o            (md_req_o.wdata),
      .map_clear_i        (sweep_q),
      .map_clear_row_i    (sweep_line_q),
      .map_rd_en_i        (map_rd_en),
      .map_rd_index_i     (map_rd_index),
      .map_set_i          (map_set),
      .map_bit_o          (map_bit),
      .map_inject_i       (par_inject_i[YD_TP_PAR_MAP]),
      .map_inject_taken_o (par_inject_taken_o[YD_TP_PAR_MAP]),
      .map_error_o        (map_error),
      .map_error_row_o    (map_error_row),
      .map_fix_o          (map_fix),
      .activity_o         (cache_activity)
  );

  // Tracker slots and the request register
  yd_temporal_tracker #(
      .LineW    (YD_TP_LINE_W),
      .PairSlots(YD_TP_SLOTS),
      .Trackers (YD_TP_TRACKERS)
  ) u_tracker (
      .clk_i               (clk_i),
      .clk_en_i            (clk_en_i),
      .rst_ni              (rst_ni),
      .test_en_i           (test_en_i),
      .flush_active_i      (flush_active_i),
      .rec_active_i        (rec_valid_q),
      .rec_in_map_i        (rec_in_map),
      .port_busy_i         (rec_state_write),
      .alloc_i             (alloc),
      .alloc_index_i       (alloc_index),
      .alloc_victim_tag_i  (alloc_victim_tag),
      .alloc_victim_dirty_i(alloc_victim_dirty),
      .alloc_written_i     (alloc_written),
      .free_any_o          (slot_free_any),
      .free_slot_o         (free_slot),
      .mark_pending_o      (mark_pending),
      .mark_index_o        (mark_index),
      .mark_step_i         (mark_step),
      .mark_write_i        (mark_write),
      .rec_slot_i          (rec_line_now.slot),
      .rec_mask_ok_o       (rec_mask_ok),
      .mask_set_i          (rec_mask),
      .mask_bit_i          (yd_tp_key_slot(rec_target)),
      .rec_write_i         (rec_write),
      .wb_start_o          (wb_start),
      .wb_line_o           (wb_line),
      .wb_capture_o        (wb_capture),
      .rsp_fill_o          (rsp_fill),
      .fill_o              (fill),
      .fill_line_o         (fill_line),
      .fill_mask_o         (fill_mask),
      .fill_dirty_o        (fill_dirty),
      .fill_tag_o          (fill_tag),
      .cancel_o            (cancel),
      .cancel_line_o       (cancel_line),
      .md_req_valid_o      (md_req_valid_o),
      .md_req_ready_i      (md_req_ready_i),
      .req_tag_o           (req_tag),
      .req_write_o         (req_write),
      .req_index_o         (req_index),
      .req_empty_o         (req_empty),
      .rsp_valid_i         (rsp_valid_q),
      .rsp_tag_i           (rsp_q.tag),
      .rsp_req_sent_i      (rsp_req_sent_q),
      .rsp_req_tag_i       (rsp_req_tag_q),
      .md_tag_error_o      (md_tag_error_o),
      .busy_o              (tracker_busy),
      .slot_busy_o         (slot_busy),
      .slot_index_o        (slot_index)
  );

  assign md_req_o.tag   = req_tag;
  assign md_req_o.write = req_write;
  assign md_req_o.index = req_index;

  // Take the walk's start values from the entry in n+3
  assign init_load = rec_valid_q && rec_first_q;
  assign init_now = init_load && !take;
  assign init_word = !fwd_walk_q ? yd_tp_walk_word_t'({3'b000, walk_rd_data}) :
      fwd_clear_q ? '0 : walk_word;
  assign init_resume = rec_entry_hit && init_word.pred_valid &&
      (init_word.pred == rec_key_q) && (init_word.ahead >= YD_TP_AHEAD_W'(2));
  assign init_overwritten = rec_need_pair && (rec_prev.fold == rec_key_q.fold);

  yd_temporal_walk u_walk (
      .clk_i             (clk_i),
      .clk_en_i          (clk_en_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .qualify_i         (qualify),
      .take_i            (take),
      .take_key_i        (take_key),
      .take_pc_hash_i    (routed_i.demand.pc_hash),
      .take_level_i      (route.level),
      .take_degree_i     (route.degree),
      .init_load_i       (init_load),
      .init_i            (init_now),
      .init_resume_i     (init_resume),
      .init_overwritten_i(init_overwritten),
      .init_word_i       (init_word),
      .trigger_key_i     (rec_key_q),
      .word_o            (walk_word),
      .flush_active_i    (flush_active_i),
      .slot_free_i       (slot_free_any),
      .rec_pair_pending_i(rec_valid_q && rec_need_pair),
      .rec_target_i      (rec_target),
      .rec_miss_busy_i   (map_busy),
      .wb_start_i        (wb_start),
      .sweep_i           (sweep_q),
      .rec_reads_i       (rec_line_rd),
      .line_o            (walk_line),
      .line_rd_o         (walk_line_rd),
      .line_state_i      (line_rd_state),
      .line_fresh_o      (walk_fresh),
      .line_now_o        (walk_line_now),
      .line_wr_en_i      (line_wr_en),
      .line_wr_line_i    (line_wr_line),
      .line_wr_state_i   (line_wr_state),
      .line_wr_old_i     (line_wr_old),
      .read_o            (walk_read),
      .slot_o            (walk_slot),
      .rd_data_i         (cache_rd_data),
      .rd_error_i        (slot_rd_error),
      .drop_i            (fix_q),
      .drop_line_i       (fix_line_q),
      .pair_fail_o       (pair_fail),
      .pair_fail_line_o  (pair_fail_line),
      .map_read_o        (walk_map_read),
      .map_bit_i         (map_bit),
      .alloc_block_i     (alloc_block),
      .alloc_o           (walk_alloc),
      .alloc_index_o     (walk_index),
      .victim_tag_o      (walk_victim_tag),
      .victim_dirty_o    (walk_victim_dirty),
      .wr_en_o           (walk_wr_en),
      .wr_word_o         (walk_wr_word),
      .cand_valid_o      (cand_valid_o),
      .cand_o            (cand_o),
      .active_o          (walk_active)
  );

  // Count the macro enables of the cycle, reported in the next cycle
  assign activity_sum = ActivityW'(train_rd_en) + ActivityW'(train_rd_en) +
      ActivityW'(prev_wr_en) + ActivityW'(walk_table_wr_en) + cache_activity;

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_q <= '0;
    end else begin
      activity_q <= YD_ACT_W'(activity_sum);
    end
  end

  assign activity_o = activity_q;

  // Report pending work of any kind, including a response to take
  assign busy_o = rec_valid_q || walk_active || cand_valid_o || tracker_busy || sweep_q ||
      rsp_valid_q || (activity_q != '0) || fix_q || map_fix;

  // With busy_o low and no trigger taken in this cycle or the one before,
  // the engine shows no candidate, uses no table and sends no request. The
  // flush controller's quiet cycles rely on this.
  `YD_ASSERT(idle_is_quiet, !busy_o && !take && !$past(take) |->
             !cand_valid_o && activity_sum == '0 && !md_req_valid_o)

  // Gated groups hold while their gates are closed, and the trigger fields
  // also hold in a cycle without a take
  `YD_ASSERT(engine_hold, $past(rst_ni) && !$past(clk_en_i) |->
             $stable({rec_valid_q, rec_first_q, rec_state_q, sweep_q, sweep_line_q, entry_valid_q,
                      known_valid_q, rec_line_fresh_q, fwd_walk_q, fwd_clear_q, fwd_prev_q,
                      activity_q, line_check_q, fix_q, mark_held_q}))
  `YD_ASSERT(prev_hold, $past(rst_ni) && !$past(clk_en_i && rec_first_q) |-> $stable(rec_prev_q))
  `YD_ASSERT(take_hold, $past(rst_ni) && !$past(clk_en_i && qualify) |->
             $stable({rec_entry_q, rec_pc_tag_q, rec_demand_q, rec_key_q, rec_entry_valid_q}))
  `YD_ASSERT(take_load, $past(rst_ni) && !$past(take) |->
             $stable({rec_entry_q, rec_pc_tag_q, rec_demand_q, rec_key_q, rec_entry_valid_q}))

  // The engine is clocked whenever it uses a table or takes a response
  `YD_ASSERT_NEVER(table_while_gated, !clk_en_i && (train_rd_en || prev_wr_en || walk_table_wr_en))
  `YD_ASSERT(response_clocked, rsp_valid_q |-> clk_en_i)
  `YD_ASSERT(take_clocked, qualify |-> clk_en_i)

  // One allocation and one map read a cycle
  `YD_ASSERT_NEVER(two_allocs, rec_alloc && walk_alloc)
  `YD_ASSERT_NEVER(alloc_on_line_write, alloc && (fill || rec_state_write || cancel || sweep_q))
  `YD_ASSERT_NEVER(cancel_on_line_write, cancel && (fill || rec_state_write || sweep_q))
  `YD_ASSERT_NEVER(map_read_conflict, rec_map_read && walk_map_read)
  `YD_ASSERT_NEVER(map_read_in_mark, (rec_map_read || walk_map_read) && (mark_read || mark_held_q))
  `YD_ASSERT_NEVER(mark_in_sweep, mark_pending && sweep_q)
  `YD_ASSERT_NEVER(mark_on_fill, (mark_read || mark_write) && fill)
  `YD_ASSERT_NEVER(mark_held_idle, mark_held_q && !mark_pending)
  `YD_COVER(cover_mark_waits_fill, mark_held_q && rsp_fill)
  `YD_ASSERT_NEVER(start_while_write_held,
                   md_req_valid_o && req_write && !md_req_ready_i && wb_start)
  `YD_ASSERT(activity_fits, activity_sum < ActivityW'(2 ** YD_ACT_W))

  // A reserved line stays pending for its slot until the slot is freed
  for (genvar s = 0; s < YD_TP_TRACKERS; s++) begin : g_owner
    `YD_ASSERT_NEVER(slot_line_allocated,
                     slot_busy[s] && alloc && alloc_line == slot_index[s][YD_TP_LINE_W-1:0])
  end

  // A pair marked in a tracker slot belongs to the slot's line
  `YD_ASSERT(mask_slot_index, rec_mask |-> slot_index[rec_line_now.slot] == yd_tp_key_index(rec_target))

`ifndef SYNTHESIS
  // Tags outstanding at the port, kept for the assertions only. A response
  // is judged against the tags outstanding at the start of its transfer
  // cycle, so a request of its tag taken in that cycle does not answer it.
  logic [2**YD_MD_TAG_W-1:0] port_outstanding_q;
  logic                      rsp_was_outstanding_q;
  logic                      rsp_with_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_outstanding_q    <= '0;
      rsp_was_outstanding_q <= 1'b0;
    end else begin
      rsp_was_outstanding_q <= port_outstanding_q[md_rsp_i.tag];
      if (md_rsp_valid_i) begin
        port_outstanding_q[md_rsp_i.tag] <= 1'b0;
      end
      if (md_req_valid_o && md_req_ready_i) begin
        port_outstanding_q[md_req_o.tag] <= 1'b1;
      end
    end
  end

  assign rsp_with_request = md_rsp_valid_i && md_req_valid_o && md_req_ready_i &&
      md_rsp_i.tag == md_req_o.tag;

  // Indexes written at the port since reset. No index is read before its
  // first write.
  logic [2**YD_MD_INDEX_W-1:0] port_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_written_q <= '0;
    end else if (md_req_valid_o && md_req_ready_i && md_req_o.write) begin
      port_written_q[md_req_o.index] <= 1'b1;
    end
  end

  `YD_ASSERT(read_of_written_index, md_req_valid_o && !md_req_o.write |->
             port_written_q[md_req_o.index])
  `YD_ASSERT(rsp_judged_at_transfer, rsp_valid_q |-> md_tag_error_o == !rsp_was_outstanding_q)
  `YD_ASSERT(rsp_with_own_request, rsp_with_request |=> md_tag_error_o && !rsp_fill)
  `YD_COVER(cover_rsp_with_own_request, rsp_with_request)
`endif

  // Requests
  `YD_ASSERT(req_tag_in_range, md_req_valid_o |-> md_req_o.tag < YD_MD_TAG_W'(YD_TP_TRACKERS))
  `YD_ASSERT(req_read_no_data, md_req_valid_o && !md_req_o.write |-> md_req_o.wdata == '0)

  // Training
  `YD_ASSERT_NEVER(drop_without_qualify, train_drop_o && !qualify)
  `YD_ASSERT(busy_with_activity, activity_o != '0 |-> busy_o)

  // A failing training word gives no hit, no pair and no resumed walk
  `YD_ASSERT_NEVER(failing_entry_hit, entry_fail && (rec_entry_hit || init_resume))

  // A failing line state reaches no reader, and a line being dropped is
  // never hit and never written back
  `YD_ASSERT(failing_line_rebuilt, line_check_q && line_rd_error |-> !line_rd_state.valid)
  `YD_ASSERT_NEVER(dropped_line_hit, rec_checks && fix_q && fix_line_q == rec_line && rec_line_hit)
  `YD_ASSERT_NEVER(dropped_line_recorded, rec_state_write && fix_q && fix_line_q == rec_line)
  `YD_ASSERT_NEVER(dropped_line_written_back, alloc && alloc_drop && alloc_victim_dirty)
  `YD_ASSERT(drop_rebuilt_pending, fix_write && fix_rebuilt.pending |->
             slot_busy[fix_rebuilt.slot])

  // Reports name their own table, come with the clock and take a flip only
  // while it is armed
  for (genvar t = 0; t < YD_TP_PAR_TABLES; t++) begin : g_par
    `YD_ASSERT(report_table, par_report[t].valid |->
               par_report[t].table_id == yd_par_table_e'(int'(YD_PAR_TEMPORAL_PREV) + t))
    `YD_ASSERT(report_clocked, par_report[t].valid |-> clk_en_i)
    `YD_ASSERT(report_registered, par_error_o[t].valid == $past(par_report[t].valid))
    `YD_ASSERT(taken_when_armed, par_inject_taken_o[t] |-> par_inject_i[t])
  end
  `YD_ASSERT_KNOWN(reports_known, {par_report[0].valid, par_report[1].valid,
                                   par_report[2].valid, par_report[3].valid,
                                   par_report[4].valid, par_inject_taken_o})
  `YD_ASSERT(line_report_on_write, par_report[YD_TP_PAR_LINES].valid |-> line_rewrite)

  `YD_COVER(cover_entry_fail, entry_fail)
  `YD_COVER(cover_line_fail, line_fail)
  `YD_COVER(cover_line_drop_written, fix_done && !fix_pair_q)
  `YD_COVER(cover_pair_drop_written, fix_done && fix_pair_q)
  `YD_COVER(cover_write_back_fail, wb_fail)
  `YD_COVER(cover_mask_insert, rec_mask)
  `YD_COVER(cover_take_back_to_back, take && $past(take))
  `YD_COVER(cover_walk_forward, init_now && fwd_walk_q)
  `YD_COVER(cover_prev_forward, rec_valid_q && rec_first_q && fwd_prev_q)
  `YD_COVER(cover_drop, train_drop_o)
  `YD_COVER(cover_known_line_used, rec_valid_q && rec_first_q && rec_need_pair && rec_known)
  `YD_COVER(cover_record_follows_write, rec_valid_q && !rec_first_q && rec_line_written)
  `YD_COVER(cover_alloc_blocked, (rec_in_map || walk_active) && alloc_block && slot_free_any)

endmodule
