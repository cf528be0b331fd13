// Candidate sandbox

`include "yd_assert.svh"

module yd_sandbox
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset for their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the valid bit, line and PC hash of a demand are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_demand_t     demand_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           filter_valid_i,
    input yd_filter_req_t filter_i,
    input logic           unpin_valid_i,
    input yd_sb_loc_t     unpin_loc_i,
    // The invalidate of this cycle releases a failed pick, not a drop
    input logic           failed_release_i,
    input yd_sb_loc_t     invalidate_loc_i,
    // A survivor of this cycle makes the queue drop its oldest entry, which
    // invalidate_loc_i names
    input logic           drop_armed_i,

    output yd_pc_engine_report_t confirm_o,
    output yd_pc_report_t        filter_report_o,
    output logic                 survivor_valid_o,
    output yd_queue_entry_t      survivor_o,
    output logic                 evt_filter_dup_o,
    output logic                 evt_filter_pinned_o,

    // Parity of the ways (entry 0) and of the replacement trees (entry 1)
    input  logic          [1:0] par_inject_i,
    output logic          [1:0] par_inject_taken_o,
    output yd_par_error_t [1:0] par_error_o
);

  localparam int unsigned ParWays = 0;
  localparam int unsigned ParPlru = 1;
  localparam int unsigned ParTables = 2;

  typedef logic [YD_SB_TAG_W-1:0] tag_t;
  typedef logic [YD_SB_SET_W-1:0] set_t;
  typedef logic [YD_SB_WAY_W-1:0] way_t;
  typedef logic [YD_SB_WAYS-1:0] way_mask_t;

  // Word held by one way of the tag arrays
  typedef struct packed {
    tag_t        tag;
    yd_pc_hash_t pc_hash;
    yd_engine_e  engine;
  } word_t;

  // Tree pseudo-LRU of one set, each bit pointing towards the next victim
  typedef struct packed {
    logic upper_odd;  // way 3 rather than way 2
    logic lower_odd;  // way 1 rather than way 0
    logic upper;      // ways 2 and 3 rather than ways 0 and 1
  } plru_t;

  // Demand waiting for its confirmation compare
  typedef struct packed {
    logic        bank;
    set_t        set;
    tag_t        tag;
    yd_pc_hash_t pc_hash;
  } probe_t;

  // Insert written into the macros in the previous cycle
  typedef struct packed {
    logic  bank;
    set_t  set;
    way_t  way;
    word_t word;
    plru_t plru;
  } insert_t;

  // Pick the lowest invalid way, else the pseudo-LRU way among the unpinned ones
  function automatic way_t pick_victim(way_mask_t valid, way_mask_t pinned, plru_t plru);
    logic lower_open;
    logic upper_open;
    way_t victim;
    lower_open = !(pinned[0] && pinned[1]);
    upper_open = !(pinned[2] && pinned[3]);
    if (!valid[0]) begin
      victim = 2'd0;
    end else if (!valid[1]) begin
      victim = 2'd1;
    end else if (!valid[2]) begin
      victim = 2'd2;
    end else if (!valid[3]) begin
      victim = 2'd3;
    end else if (upper_open && (plru.upper || !lower_open)) begin
      victim = (pinned[2] || (plru.upper_odd && !pinned[3])) ? 2'd3 : 2'd2;
    end else begin
      victim = (pinned[0] || (plru.lower_odd && !pinned[1])) ? 2'd1 : 2'd0;
    end
    return victim;
  endfunction

  // First way that is not pinned, which a failing tree leaves as the victim
  function automatic way_t first_unpinned(way_mask_t pinned);
    way_t way;
    way = 2'd3;
    for (int w = YD_SB_WAYS - 1; w >= 0; w--) begin
      if (!pinned[w]) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

  // Point the tree away from the way just filled
  function automatic plru_t touch_plru(plru_t plru, way_t way);
    plru_t next;
    next = plru;
    next.upper = !way[1];
    if (way[1]) begin
      next.upper_odd = !way[0];
    end else begin
      next.lower_odd = !way[0];
    end
    return next;
  endfunction

  // Way state
  way_mask_t [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] valid_q, valid_d;
  // A way is fresh while it is valid and not yet used by a confirmation
  way_mask_t [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] fresh_q, fresh_d;
  way_mask_t [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] pin_q, pin_d;

  // A way is pinned while its pin and valid bits are both set. An invalidate
  // clears only the valid bit, which saves a term in every pin bit.
  way_mask_t [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] way_pinned;

  // Requests decoded to their set and way
  logic [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] unpin_set;
  logic [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] invalidate_set;
  logic                                   invalidate_now;
  logic [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] insert_set;
  logic [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] confirm_set;
  way_mask_t unpin_way;
  way_mask_t invalidate_way;
  way_mask_t victim_way;
  way_mask_t drop_way;
  logic [YD_SB_BANKS-1:0][YD_SB_SETS-1:0] filter_set_decoded;

  // Replacement tree port
  plru_t filter_plru;
  plru_t plru_read;
  plru_t plru_next;
  logic  plru_rd_error;
  logic  plru_fail;

  // Parity reports, registered
  yd_par_error_t [     ParTables-1:0] par_report;
  logic          [     ParTables-1:0] par_valid_q;
  logic          [YD_PAR_INDEX_W-1:0] par_index_q [ParTables];

  // Pipeline registers
  logic           confirm_valid_q;
  probe_t         confirm_q;
  logic           filter_valid_q;
  yd_filter_req_t filter_q;
  logic           insert_valid_q;
  insert_t        insert_q;
  yd_pc_engine_report_t confirm_report_q, confirm_report_d;

  // Macro ports, addressed by bank and set
  word_t                                        confirm_rd_data      [YD_SB_WAYS];
  word_t                                        filter_rd_data       [YD_SB_WAYS];
  way_mask_t                                    confirm_rd_error;
  way_mask_t                                    filter_rd_error;
  way_mask_t                                    write_en;
  way_mask_t                                    write_inject;
  word_t                                        write_word;

  // Filter compare
  logic                                         filter_bank;
  set_t                                         filter_set;
  tag_t                                         filter_tag;
  logic                                         filter_forward;
  logic                                         insert_tag_hit;
  way_mask_t                                    filter_forward_way;
  way_mask_t                                    filter_fail;
  way_mask_t                                    filter_scrub;
  way_mask_t                                    filter_set_valid;
  way_mask_t                                    filter_set_pinned;
  way_mask_t                                    filter_match;
  way_mask_t                                    filter_drop;
  logic                                         filter_reuse;
  logic                                         filter_hit;
  logic                                         filter_full;
  way_t                                         victim_kept;
  way_t                                         victim_reused;
  way_t                                         victim;
  logic                                         insert_valid;

  // Confirmation compare
  logic                                         confirm_forward;
  logic                                         insert_hits_probe;
  way_mask_t                                    confirm_unpin;
  way_mask_t                                    confirm_drop;
  way_mask_t                                    confirm_set_fresh;
  way_mask_t                                    confirm_set_pinned;
  logic                                         confirm_meets_insert;
  logic                                         insert_matches_probe;
  way_mask_t                                    confirm_fail;
  way_mask_t                                    confirm_filter_scrub;
  way_mask_t                                    confirm_scrub;
  way_mask_t                                    confirm_match;
  way_mask_t                                    confirm_pinned;
  yd_engine_e [ YD_SB_WAYS-1:0]                 confirm_engine;
  logic                                         confirm_count;

  // Register the demand for its compare in n+2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirm_valid_q <= 1'b0;
    end else begin
      confirm_valid_q <= demand_i.valid;
    end
  end

  // Load the probe every cycle. Its valid flop qualifies it, and a hold
  // multiplexer per bit would cost more than the toggling.
  always_ff @(posedge clk_i) begin
    confirm_q.bank <= demand_i.line[0];
    confirm_q.set <= demand_i.line[YD_SB_SET_W:1];
    confirm_q.tag <= sb_tag_fold(demand_i.line);
    confirm_q.pc_hash <= demand_i.pc_hash;
  end

  // Register the candidate for its compare in n+4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= 1'b0;
    end else begin
      filter_valid_q <= filter_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    filter_q <= filter_i;
  end

  // Hold the tag arrays of both banks, one copy per read port, with the bank
  // as the top address bit
  for (genvar way = 0; way < YD_SB_WAYS; way++) begin : g_way
    yd_ram_1r1w #(
        .DEPTH (YD_SB_BANKS * YD_SB_SETS),
        .WIDTH (YD_SB_DATA_W),
        .PARITY(1'b1)
    ) u_confirm_ram (
        .clk_i      (clk_i),
        .rd_en_i    (demand_i.valid),
        .rd_addr_i  ({demand_i.line[0], demand_i.line[YD_SB_SET_W:1]}),
        .rd_data_o  (confirm_rd_data[way]),
        .rd_error_o (confirm_rd_error[way]),
        .wr_en_i    (write_en[way]),
        .wr_addr_i  ({filter_bank, filter_set}),
        .wr_data_i  (write_word),
        .wr_inject_i(write_inject[way])
    );

    yd_ram_1r1w #(
        .DEPTH (YD_SB_BANKS * YD_SB_SETS),
        .WIDTH (YD_SB_DATA_W),
        .PARITY(1'b1)
    ) u_filter_ram (
        .clk_i      (clk_i),
        .rd_en_i    (filter_valid_i),
        .rd_addr_i  ({filter_i.line[0], filter_i.line[YD_SB_SET_W:1]}),
        .rd_data_o  (filter_rd_data[way]),
        .rd_error_o (filter_rd_error[way]),
        .wr_en_i    (write_en[way]),
        .wr_addr_i  ({filter_bank, filter_set}),
        .wr_data_i  (write_word),
        .wr_inject_i(write_inject[way])
    );
  end

  // Hold the replacement trees of both banks in one register file, read
  // beside the tag arrays. No reset is needed, because every bit of a set's
  // tree is written by the inserts that fill its four ways, and the tree is
  // read only when all four are valid.
  yd_ram_1r1w #(
      .DEPTH (YD_SB_BANKS * YD_SB_SETS),
      .WIDTH ($bits(plru_t)),
      .PARITY(1'b1)
  ) u_plru_ram (
      .clk_i      (clk_i),
      .rd_en_i    (filter_valid_i),
      .rd_addr_i  ({filter_i.line[0], filter_i.line[YD_SB_SET_W:1]}),
      .rd_data_o  (plru_read),
      .rd_error_o (plru_rd_error),
      .wr_en_i    (insert_valid),
      .wr_addr_i  ({filter_bank, filter_set}),
      .wr_data_i  (plru_next),
      .wr_inject_i(insert_valid && par_inject_i[ParPlru])
  );

  // Locate the candidate
  assign filter_bank = filter_q.line[0];
  assign filter_set = filter_q.line[YD_SB_SET_W:1];
  assign filter_tag = sb_tag_fold(filter_q.line);
  assign filter_set_valid = valid_q[filter_bank][filter_set];
  assign filter_set_pinned = pin_q[filter_bank][filter_set] & filter_set_valid;

  // Compare the insert of the previous cycle in place of the word it
  // overwrote. Its write shared a cycle with this read, which leaves the read
  // word of that way undefined.
  assign filter_forward = insert_valid_q && (insert_q.bank == filter_bank)
                          && (insert_q.set == filter_set);
  assign insert_tag_hit = (insert_q.word.tag == filter_tag);

  // A valid way whose read word fails has no tag to compare. It counts as a
  // hit, so that a line still queued under a failing way cannot pass again.
  always_comb begin
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      filter_forward_way[way] = filter_forward && (insert_q.way == way_t'(way));
      filter_fail[way] = filter_valid_q && filter_set_valid[way] && filter_rd_error[way]
                         && !filter_forward_way[way];
      if (filter_forward_way[way]) begin
        filter_match[way] = filter_set_valid[way] && insert_tag_hit;
      end else begin
        filter_match[way] = filter_set_valid[way] && !filter_rd_error[way]
                            && (filter_rd_data[way].tag == filter_tag);
      end
    end
  end

  // Invalidate an unpinned failing way. A pinned one stays valid until its
  // queue entry leaves, and a later compare invalidates it.
  assign filter_scrub = filter_fail & ~filter_set_pinned;

  // Find the way that a survivor of this cycle would make the queue drop.
  // That invalidate is ordered ahead of the compare of a candidate of the
  // same line, which then misses, finds its set not full and may take the
  // freed way. Its own push causes the drop.
  always_comb begin
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      drop_way[way] = (invalidate_loc_i.way == way_t'(way));
    end
  end

  assign filter_drop = {YD_SB_WAYS{drop_armed_i && (invalidate_loc_i.bank == filter_bank)
                                   && (invalidate_loc_i.set == filter_set)}} & drop_way;
  assign filter_reuse = |(filter_match & filter_drop);

  // Decide duplicate, full set or insert
  assign filter_hit = |(filter_match & ~filter_drop) || (|filter_fail);
  assign filter_full = (&filter_set_pinned) && !filter_reuse;

  // A failing tree of a full set is read as all zero, which makes the victim
  // the first unpinned way, and the insert then rewrites the whole tree
  assign plru_fail = filter_valid_q && plru_rd_error && (&filter_set_valid) && !filter_forward;
  assign filter_plru = filter_forward ? insert_q.plru : (plru_fail ? '0 : plru_read);
  assign victim_kept = pick_victim(filter_set_valid, filter_set_pinned, filter_plru);
  assign victim_reused = pick_victim(filter_set_valid & ~filter_drop, '0, filter_plru);
  assign victim = filter_reuse ? victim_reused : victim_kept;
  assign insert_valid = filter_valid_q && !filter_hit && !filter_full;
  assign plru_next = touch_plru(filter_plru, victim);

  // Write the survivor into both copies of its way
  assign write_word = '{tag: filter_tag, pc_hash: filter_q.pc_hash, engine: filter_q.engine};

  assign write_en = {YD_SB_WAYS{insert_valid}} & victim_way;
  assign write_inject = {YD_SB_WAYS{par_inject_i[ParWays]}} & write_en;

  // Keep the insert for the reads that were launched beside its write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= 1'b0;
    end else begin
      insert_valid_q <= insert_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    insert_q <= '{
        bank: filter_bank,
        set: filter_set,
        way: victim,
        word: write_word,
        plru: plru_next
    };
  end

  // Take a queue drop from the armed flag and this cycle's survivor, which
  // is exactly when the queue drops. Its invalidate would reach the
  // confirmation and the way state only after a round trip through the queue.
  assign invalidate_now = (drop_armed_i && insert_valid) || failed_release_i;

  // Apply the unpin of an issue handshake and the invalidate of a queue drop
  // ahead of the confirmation, so that the prefetch leaving in this cycle is
  // confirmed and the dropped entry is missed
  always_comb begin
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      confirm_unpin[way] = unpin_valid_i && (unpin_loc_i.bank == confirm_q.bank)
                           && (unpin_loc_i.set == confirm_q.set) && unpin_way[way];
      confirm_drop[way] = invalidate_now && (invalidate_loc_i.bank == confirm_q.bank)
                          && (invalidate_loc_i.set == confirm_q.set) && invalidate_way[way];
    end
  end

  // Locate the demand. A way that the filter invalidates for parity in this
  // cycle is ordered ahead of the compare, as a queue drop is.
  assign confirm_filter_scrub = filter_scrub & {YD_SB_WAYS{(filter_bank == confirm_q.bank)
                                                          && (filter_set == confirm_q.set)}};
  assign confirm_set_fresh = fresh_q[confirm_q.bank][confirm_q.set] & ~confirm_drop
                             & ~confirm_filter_scrub;
  // A hit needs a fresh way, which is valid, so the pin bit alone tells
  // whether it is pinned
  assign confirm_set_pinned = pin_q[confirm_q.bank][confirm_q.set] & ~confirm_unpin;
  assign confirm_forward = insert_valid_q && (insert_q.bank == confirm_q.bank)
                           && (insert_q.set == confirm_q.set);
  assign insert_hits_probe = (insert_q.word.tag == confirm_q.tag)
                             && (insert_q.word.pc_hash == confirm_q.pc_hash);

  // An insert of this cycle lands ahead of the confirmation, and after an
  // invalidate of the same way, so its way is compared as the new word:
  // valid, unused and pinned.
  assign confirm_meets_insert = insert_valid && (filter_bank == confirm_q.bank)
                                && (filter_set == confirm_q.set);
  assign insert_matches_probe = (filter_tag == confirm_q.tag)
                                && (filter_q.pc_hash == confirm_q.pc_hash);

  // A fresh way whose read word fails is a miss
  always_comb begin
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      confirm_fail[way] = 1'b0;
      if (confirm_meets_insert && (victim == way_t'(way))) begin
        confirm_match[way]  = confirm_valid_q && insert_matches_probe;
        confirm_pinned[way] = 1'b1;
        confirm_engine[way] = filter_q.engine;
      end else if (confirm_forward && (insert_q.way == way_t'(way))) begin
        confirm_match[way]  = confirm_valid_q && confirm_set_fresh[way] && insert_hits_probe;
        confirm_pinned[way] = confirm_set_pinned[way];
        confirm_engine[way] = insert_q.word.engine;
      end else begin
        confirm_fail[way] = confirm_valid_q && confirm_set_fresh[way] && confirm_rd_error[way];
        confirm_match[way] = confirm_valid_q && confirm_set_fresh[way] && !confirm_rd_error[way]
                             && (confirm_rd_data[way].tag == confirm_q.tag)
                             && (confirm_rd_data[way].pc_hash == confirm_q.pc_hash);
        confirm_pinned[way] = confirm_set_pinned[way];
        confirm_engine[way] = confirm_rd_data[way].engine;
      end
    end
  end

  // Mark a failing fresh way used, so that its copy is reported once and
  // never confirmed. The filter's report goes first, and a confirmation
  // failure that meets it is left for the next read of the way.
  assign confirm_scrub = confirm_fail & {YD_SB_WAYS{!(|filter_scrub)}};

  // Count only a prefetch that has already left on the issue port
  assign confirm_count = |(confirm_match & ~confirm_pinned);

  always_comb begin
    confirm_report_d = '0;
    confirm_report_d.valid = confirm_count;
    confirm_report_d.pc_hash = confirm_q.pc_hash;
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      if (confirm_match[way]) begin
        confirm_report_d.engine = confirm_engine[way];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirm_report_q <= '0;
    end else begin
      confirm_report_q <= confirm_report_d;
    end
  end

  // Decode the set of each request
  always_comb begin
    for (int unsigned bank = 0; bank < YD_SB_BANKS; bank++) begin
      for (int unsigned set = 0; set < YD_SB_SETS; set++) begin
        unpin_set[bank][set] = unpin_valid_i && (unpin_loc_i.bank == 1'(bank))
                               && (unpin_loc_i.set == set_t'(set));
        invalidate_set[bank][set] = invalidate_now && (invalidate_loc_i.bank == 1'(bank))
                                    && (invalidate_loc_i.set == set_t'(set));
        filter_set_decoded[bank][set] = filter_valid_q && (filter_bank == 1'(bank))
                                        && (filter_set == set_t'(set));
        insert_set[bank][set] = insert_valid && filter_set_decoded[bank][set];
        confirm_set[bank][set] = (confirm_q.bank == 1'(bank)) && (confirm_q.set == set_t'(set));
      end
    end
  end

  // Decode the way of each request
  always_comb begin
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      unpin_way[way] = (unpin_loc_i.way == way_t'(way));
      invalidate_way[way] = (invalidate_loc_i.way == way_t'(way));
      victim_way[way] = (victim == way_t'(way));
    end
  end

  // Update the way state. The insert lands after an invalidate of the same
  // way, and a confirmation hit after the insert. An unpin never names the
  // victim, which is unpinned. A parity invalidate comes with a filter hit,
  // which inserts nothing.
  always_comb begin
    for (int unsigned bank = 0; bank < YD_SB_BANKS; bank++) begin
      for (int unsigned set = 0; set < YD_SB_SETS; set++) begin
        way_mask_t insert_hit;
        way_mask_t invalidate_hit;
        way_mask_t confirm_hit;
        insert_hit = {YD_SB_WAYS{insert_set[bank][set]}} & victim_way;
        invalidate_hit = ({YD_SB_WAYS{invalidate_set[bank][set]}} & invalidate_way)
                         | ({YD_SB_WAYS{filter_set_decoded[bank][set]}} & filter_scrub);
        confirm_hit = {YD_SB_WAYS{confirm_set[bank][set]}} & (confirm_match | confirm_scrub);
        valid_d[bank][set] = insert_hit | (valid_q[bank][set] & ~invalidate_hit);
        pin_d[bank][set] = insert_hit
                           | (pin_q[bank][set] & ~({YD_SB_WAYS{unpin_set[bank][set]}} & unpin_way));
        fresh_d[bank][set] = (insert_hit | (fresh_q[bank][set] & ~invalidate_hit)) & ~confirm_hit;
      end
    end
  end

  assign way_pinned = pin_q & valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      fresh_q  <= '0;
      pin_q    <= '0;
    end else begin
      valid_q  <= valid_d;
      fresh_q  <= fresh_d;
      pin_q    <= pin_d;
    end
  end

  // Drive the outputs
  always_comb begin
    survivor_o.line = filter_q.line;
    survivor_o.engine = filter_q.engine;
    survivor_o.pc_hash = filter_q.pc_hash;
    survivor_o.level = filter_q.level;
    survivor_o.loc = '{bank: filter_bank, set: filter_set, way: victim};
  end

  assign survivor_valid_o = insert_valid;
  assign evt_filter_dup_o = filter_valid_q && filter_hit;
  assign evt_filter_pinned_o = filter_valid_q && !filter_hit && filter_full;
  assign filter_report_o = '{valid: filter_valid_q, pc_hash: filter_q.pc_hash};
  assign confirm_o = confirm_report_q;

  // Report each failing way word with the state change that retires it, and
  // a failing tree with the insert that rewrites it
  always_comb begin
    par_report = '0;
    par_report[ParWays].table_id = YD_PAR_SANDBOX_WAYS;
    par_report[ParPlru].table_id = YD_PAR_SANDBOX_PLRU;
    if (|filter_scrub) begin
      par_report[ParWays].valid = 1'b1;
      par_report[ParWays].index = YD_PAR_INDEX_W'({filter_bank, filter_set});
    end else if (|confirm_scrub) begin
      par_report[ParWays].valid = 1'b1;
      par_report[ParWays].index = YD_PAR_INDEX_W'({confirm_q.bank, confirm_q.set});
    end
    par_report[ParPlru].valid = insert_valid && plru_fail;
    par_report[ParPlru].index = YD_PAR_INDEX_W'({filter_bank, filter_set});
  end

  // Register the reports. The queue's drop reaches the confirmation's
  // report late in the cycle, and the count in yd_regs lies beyond it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_valid_q <= '0;
    end else begin
      for (int unsigned t = 0; t < ParTables; t++) begin
        par_valid_q[t] <= par_report[t].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < ParTables; t++) begin
      par_index_q[t] <= par_report[t].index;
    end
  end

  always_comb begin
    par_error_o = par_report;
    for (int unsigned t = 0; t < ParTables; t++) begin
      par_error_o[t].valid = par_valid_q[t];
      par_error_o[t].index = par_index_q[t];
    end
  end

  assign par_inject_taken_o[ParWays] = insert_valid && par_inject_i[ParWays];
  assign par_inject_taken_o[ParPlru] = insert_valid && par_inject_i[ParPlru];

  // Four ways under one three-bit tree
  if (YD_SB_WAYS != 4) begin : g_bad_ways
    $error("yd_sandbox: the pseudo-LRU tree is built for four ways");
  end

  // Each candidate at the filter has exactly one outcome and one report
  `YD_ASSERT(filter_outcome,
             filter_valid_q == (survivor_valid_o || evt_filter_dup_o || evt_filter_pinned_o))
  `YD_ASSERT_ONEHOT0(filter_outcome_onehot, {
                     survivor_valid_o, evt_filter_dup_o, evt_filter_pinned_o})
  `YD_ASSERT(filter_report_follows, filter_valid_i |=> filter_report_o.valid)
  `YD_ASSERT(filter_match_onehot, filter_valid_q |-> $onehot0(filter_match))

  // A confirmation report belongs to one demand and one way
  `YD_ASSERT(confirm_match_onehot, $onehot0(confirm_match))
  `YD_ASSERT(confirm_follows_demand, confirm_o.valid |-> $past(confirm_valid_q))

  // The victim is never pinned, except the way of the dropped line that the
  // candidate of that line takes again, and releases name pinned entries
  `YD_ASSERT(victim_unpinned,
             insert_valid |-> !filter_set_pinned[victim] || (filter_reuse && filter_drop[victim]))
  `YD_ASSERT(unpin_names_pinned,
             unpin_valid_i |-> way_pinned[unpin_loc_i.bank][unpin_loc_i.set][unpin_loc_i.way])
  `YD_ASSERT(
      invalidate_names_pinned,
      invalidate_now |-> way_pinned[invalidate_loc_i.bank][invalidate_loc_i.set][invalidate_loc_i.way])
  `YD_ASSERT_NEVER(release_same_entry,
                   unpin_valid_i && invalidate_now && (unpin_loc_i == invalidate_loc_i))
  `YD_ASSERT_NEVER(fresh_not_valid, |(fresh_q & ~valid_q))

  // The armed location is a pinned entry, and a failed release never meets
  // an armed drop. That the queue invalidates exactly when invalidate_now is
  // set is checked where both units are present.
  `YD_ASSERT_NEVER(failed_release_when_armed, failed_release_i && drop_armed_i)
  `YD_ASSERT(
      armed_names_pinned,
      drop_armed_i |-> way_pinned[invalidate_loc_i.bank][invalidate_loc_i.set][invalidate_loc_i.way])

  // A candidate of the line being dropped is new, passes, and takes an
  // invalid way
  `YD_ASSERT(reuse_passes, filter_valid_q && filter_reuse && !(|filter_fail) |->
                               survivor_valid_o && invalidate_now && !evt_filter_dup_o)
  `YD_ASSERT(reuse_takes_invalid_way,
             insert_valid && filter_reuse |-> !filter_set_valid[victim] || filter_drop[victim])

  // A hit on a way unpinned in this cycle counts, and a way invalidated in
  // this cycle is hit only as the new word of an insert
  `YD_ASSERT(unpinned_hit_counts, |(confirm_match & confirm_unpin) |-> confirm_count)
  `YD_ASSERT_NEVER(
      dropped_way_missed,
      |(confirm_match & confirm_drop & ~({YD_SB_WAYS{confirm_meets_insert}} & victim_way)))

  // A failing way word never lets a candidate pass or a demand confirm, an
  // unpinned one is invalidated and a pinned one is kept
  `YD_ASSERT_NEVER(failing_way_passes, |filter_fail && survivor_valid_o)
  `YD_ASSERT_NEVER(failing_word_confirms, |(confirm_match & confirm_fail))
  for (genvar way = 0; way < YD_SB_WAYS; way++) begin : g_parity_check
    `YD_ASSERT(failing_way_invalidated,
               filter_scrub[way] |=> !valid_q[$past(filter_bank)][$past(filter_set)][way])
    `YD_ASSERT(failing_pinned_way_kept,
               filter_fail[way] && filter_set_pinned[way]
               && !(invalidate_now && (invalidate_loc_i.bank == filter_bank)
                    && (invalidate_loc_i.set == filter_set) && (invalidate_loc_i.way == way_t'(way)))
               |=> valid_q[$past(filter_bank)][$past(filter_set)][way])
  end

  // A failing tree of a full set gives the first unpinned way
  `YD_ASSERT(failing_tree_victim, insert_valid && plru_fail && !filter_reuse
                                  |-> victim == first_unpinned(filter_set_pinned))

  // Reports and injections come with their own writes and state changes
  `YD_ASSERT(way_report_retires, par_report[ParWays].valid |-> (|filter_scrub) || (|confirm_scrub))
  `YD_ASSERT(plru_report_rewrites, par_report[ParPlru].valid |-> insert_valid)
  `YD_ASSERT(reports_registered, {par_error_o[ParWays].valid, par_error_o[ParPlru].valid} ==
                                 $past({par_report[ParWays].valid, par_report[ParPlru].valid}))
  `YD_ASSERT(inject_taken_when_armed, (par_inject_taken_o & ~par_inject_i) == '0)
  `YD_ASSERT_KNOWN(par_report_known,
                   {par_error_o[ParWays].valid, par_error_o[ParPlru].valid, par_inject_taken_o})

  // Outputs are known
  `YD_ASSERT_KNOWN(survivor_valid_known, survivor_valid_o)
  `YD_ASSERT_KNOWN(dup_known, evt_filter_dup_o)
  `YD_ASSERT_KNOWN(pinned_known, evt_filter_pinned_o)
  `YD_ASSERT_KNOWN(confirm_valid_known, confirm_o.valid)
  `YD_ASSERT_KNOWN(filter_report_valid_known, filter_report_o.valid)
  `YD_ASSERT(survivor_known, survivor_valid_o |-> !$isunknown(survivor_o))
  `YD_ASSERT(confirm_known, confirm_o.valid |-> !$isunknown(confirm_o))
  `YD_ASSERT(filter_report_known, filter_report_o.valid |-> !$isunknown(filter_report_o))

`ifndef SYNTHESIS

  // Track the architectural contents of the tag arrays
  word_t shadow_q[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
  word_t filter_word[YD_SB_WAYS];
  word_t confirm_word[YD_SB_WAYS];
  logic filter_word_current;
  logic confirm_word_current;
  logic tags_unique;
  way_mask_t confirm_set_valid;
  way_mask_t confirm_forward_way;

  assign confirm_set_valid = valid_q[confirm_q.bank][confirm_q.set];

  always_ff @(posedge clk_i) begin
    if (insert_valid) begin
      shadow_q[filter_bank][filter_set][victim] <= write_word;
    end
  end

  // Check the forwarded words of every valid way
  always_comb begin
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      filter_word[way] = (filter_forward && (insert_q.way == way_t'(way))) ?
          insert_q.word : filter_rd_data[way];
      confirm_forward_way[way] = confirm_forward && (insert_q.way == way_t'(way));
      confirm_word[way] = confirm_forward_way[way] ? insert_q.word : confirm_rd_data[way];
    end
    filter_word_current  = 1'b1;
    confirm_word_current = 1'b1;
    for (int unsigned way = 0; way < YD_SB_WAYS; way++) begin
      if (filter_set_valid[way] && !filter_fail[way]
          && (filter_word[way] != shadow_q[filter_bank][filter_set][way])) begin
        filter_word_current = 1'b0;
      end
      if (confirm_set_valid[way] && !(confirm_rd_error[way] && !confirm_forward_way[way])
          && (confirm_word[way] != shadow_q[confirm_q.bank][confirm_q.set][way])) begin
        confirm_word_current = 1'b0;
      end
    end
  end

  // Check that no set holds a valid tag twice
  always_comb begin
    tags_unique = 1'b1;
    for (int unsigned bank = 0; bank < YD_SB_BANKS; bank++) begin
      for (int unsigned set = 0; set < YD_SB_SETS; set++) begin
        for (int unsigned first = 0; first < YD_SB_WAYS; first++) begin
          for (int unsigned second = first + 1; second < YD_SB_WAYS; second++) begin
            if (valid_q[bank][set][first] && valid_q[bank][set][second]
                && (shadow_q[bank][set][first].tag == shadow_q[bank][set][second].tag)) begin
              tags_unique = 1'b0;
            end
          end
        end
      end
    end
  end

  // Note the reads that met the insert write of their own cycle
  way_mask_t filter_collided_q;
  way_mask_t confirm_collided_q;
  logic      plru_collided_q;
  logic      filter_read_on_insert;
  logic      confirm_read_on_insert;

  assign filter_read_on_insert = filter_valid_i
      && ({filter_i.line[0], filter_i.line[YD_SB_SET_W:1]} == {filter_bank, filter_set});
  assign confirm_read_on_insert = demand_i.valid
      && ({demand_i.line[0], demand_i.line[YD_SB_SET_W:1]} == {filter_bank, filter_set});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_collided_q  <= '0;
      confirm_collided_q <= '0;
      plru_collided_q    <= 1'b0;
    end else begin
      filter_collided_q  <= {YD_SB_WAYS{filter_read_on_insert}} & write_en;
      confirm_collided_q <= {YD_SB_WAYS{confirm_read_on_insert}} & write_en;
      plru_collided_q    <= filter_read_on_insert && insert_valid;
    end
  end

  // A read word that met a write is replaced by the insert register
  for (genvar way = 0; way < YD_SB_WAYS; way++) begin : g_collision_check
    `YD_ASSERT(filter_collision_forwarded,
               filter_valid_q && filter_collided_q[way] |->
                   filter_forward && (insert_q.way == way_t'(way)))
    `YD_ASSERT(confirm_collision_forwarded,
               confirm_valid_q && confirm_collided_q[way] |->
                   (confirm_forward && (insert_q.way == way_t'(way)))
                   || (confirm_meets_insert && (victim == way_t'(way))))
  end
  `YD_ASSERT(plru_collision_forwarded, filter_valid_q && plru_collided_q |-> filter_forward)

  `YD_ASSERT(filter_word_forwarded, filter_valid_q |-> filter_word_current)
  `YD_ASSERT(confirm_word_forwarded, confirm_valid_q |-> confirm_word_current)
  `YD_ASSERT(line_held_once, tags_unique)

`endif

  `YD_COVER(cover_pinned_hit_on_insert, |(confirm_match & confirm_pinned) && confirm_meets_insert)
  `YD_COVER(cover_confirm_forwarded, confirm_valid_q && confirm_forward)
  `YD_COVER(cover_filter_dup_forwarded,
            filter_valid_q && filter_forward && filter_match[insert_q.way])
  `YD_COVER(cover_confirm_count, confirm_count)
  `YD_COVER(cover_set_full, evt_filter_pinned_o)
  `YD_COVER(cover_invalidate, invalidate_now)
  `YD_COVER(cover_unpin_meets_confirm, |(confirm_match & confirm_unpin))
  `YD_COVER(cover_reuse, filter_valid_q && filter_reuse)
  `YD_COVER(cover_reuse_lower_way, filter_valid_q && filter_reuse && !filter_drop[victim])
  `YD_COVER(cover_failing_way_invalidated, |filter_scrub)
  `YD_COVER(cover_failing_way_pinned, |(filter_fail & filter_set_pinned))
  `YD_COVER(cover_failing_confirm_word, |confirm_scrub)
  `YD_COVER(cover_failing_tree_rewritten, par_error_o[ParPlru].valid)

endmodule
