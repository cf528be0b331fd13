// Sandbox and prefetch queue reference model

package yd_sbq_model_pkg;
  import yd_pkg::*;

  localparam int Banks = 2;
  localparam int Sets = 32;
  localparam int Ways = 4;
  localparam int QueueDepth = 32;

  typedef enum {
    FILTER_IDLE,
    FILTER_PASS,
    FILTER_DUPLICATE,
    FILTER_SET_PINNED
  } filter_result_e;

  // One sandbox entry as the contract describes it
  typedef struct {
    bit                   valid;
    bit                   used;
    bit                   pinned;
    bit [YD_SB_TAG_W-1:0] tag;
    yd_pc_hash_t          pc_hash;
    yd_engine_e           engine;
    longint               inserted_at;
    // Parity of the filter and confirmation copies flipped by an injection
    bit                   filter_bad;
    bit                   confirm_bad;
  } sb_entry_t;

  // Count named events for the coverage summary
  class event_log;
    int unsigned count[string];

    function void hit(string name);
      if (count.exists(name)) count[name]++;
      else count[name] = 1;
    endfunction

    function int unsigned get(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction
  endclass

  // Sandbox: filter at the compare of n+4, confirmation at the compare of
  // n+2. In one cycle the order is: the queue drop's invalidate when the
  // candidate is of the dropped line, the filter and its insert, the
  // invalidate otherwise, the unpin of the issue handshake, then the
  // confirmation.
  class sandbox_model;
    sb_entry_t entry[Banks][Sets][Ways];
    // Pseudo-LRU tree per set: which pair is older, and within each pair
    // whether the odd way is older
    bit older_pair_upper[Banks][Sets];
    bit older_odd[Banks][Sets][2];
    // Tree parity flipped by an injection, and the cycle of its last write
    bit tree_bad[Banks][Sets];
    longint tree_written_at[Banks][Sets];

    // Flips armed for the next insert, and the parity results of the cycle
    bit inject_ways;
    bit inject_tree;
    bit taken_ways;
    bit taken_tree;
    bit ways_report;
    int ways_report_index;
    bit tree_report;
    int tree_report_index;
    bit filter_scrubbed;
    // The unit registers its reports, so the port shows those of the
    // previous cycle
    bit ways_port_report;
    int ways_port_index;
    bit tree_port_report;
    int tree_port_index;
    bit scrubbed_way[Ways];

    // Requests registered at the end of the previous cycle
    bit demand_valid;
    yd_line_t demand_line;
    yd_pc_hash_t demand_pc_hash;
    bit filter_valid;
    yd_filter_req_t filter_req;
    yd_pc_engine_report_t confirm_report;

    // Results of the current cycle
    filter_result_e filter_result;
    yd_queue_entry_t survivor;
    yd_pc_engine_report_t confirm_next;
    bit inserted;
    int hit_bank;
    int hit_set;
    int hit_way;
    int confirm_hit_way;
    int insert_bank;
    int insert_set;
    int insert_way;
    sb_entry_t evicted;
    // Queue drop that this cycle's survivor caused
    bit dropped;
    yd_sb_loc_t dropped_loc;
    sb_entry_t dropped_entry;
    bit reused;
    // Releases that named an entry that is not pinned
    string error;
    // Entry replaced in the previous cycle, for coverage of stale macro words
    bit prev_evicted_valid;
    sb_entry_t prev_evicted;
    int prev_bank;
    int prev_set;

    event_log log;
    longint cycle;

    function new(event_log log);
      this.log = log;
      reset();
    endfunction

    function void reset();
      foreach (entry[b, s, w]) begin
        entry[b][s][w].valid  = 0;
        entry[b][s][w].used   = 0;
        entry[b][s][w].pinned = 0;
      end
      foreach (older_pair_upper[b, s]) begin
        older_pair_upper[b][s] = 0;
        older_odd[b][s][0] = 0;
        older_odd[b][s][1] = 0;
        tree_bad[b][s] = 0;
        tree_written_at[b][s] = -10;
      end
      inject_ways = 0;
      inject_tree = 0;
      taken_ways = 0;
      taken_tree = 0;
      ways_report = 0;
      tree_report = 0;
      ways_port_report = 0;
      tree_port_report = 0;
      demand_valid = 0;
      filter_valid = 0;
      confirm_report = '0;
      prev_evicted_valid = 0;
      inserted = 0;
      dropped = 0;
      reused = 0;
      error = "";
    endfunction

    static function int bank_of(yd_line_t line);
      return int'(line[0]);
    endfunction

    static function int set_of(yd_line_t line);
      return int'(line[5:1]);
    endfunction

    // Victim: lowest invalid way, else the tree's older side among unpinned
    // ways, or the first unpinned way when the tree fails
    function int choose_way(int b, int s, bit tree_fails = 0);
      bit pair_open[2];
      int pair;
      int first;
      for (int w = 0; w < Ways; w++) if (!entry[b][s][w].valid) return w;
      if (tree_fails) begin
        for (int w = 0; w < Ways; w++) if (!entry[b][s][w].pinned) return w;
      end
      pair_open[0] = !(entry[b][s][0].pinned && entry[b][s][1].pinned);
      pair_open[1] = !(entry[b][s][2].pinned && entry[b][s][3].pinned);
      pair = older_pair_upper[b][s] ? 1 : 0;
      if (!pair_open[pair]) pair = 1 - pair;
      first = 2 * pair + (older_odd[b][s][pair] ? 1 : 0);
      if (entry[b][s][first].pinned) first = first ^ 1;
      return first;
    endfunction

    static function bit names(yd_sb_loc_t loc, int b, int s, int w);
      return (w >= 0) && (int'(loc.bank) == b) && (int'(loc.set) == s) && (int'(loc.way) == w);
    endfunction

    // Invalidate the entry that the queue drops
    function void drop_entry(yd_sb_loc_t loc);
      if (!entry[loc.bank][loc.set][loc.way].pinned)
        error = "invalidate of an entry that is not pinned";
      dropped = 1;
      dropped_loc = loc;
      dropped_entry = entry[loc.bank][loc.set][loc.way];
      entry[loc.bank][loc.set][loc.way].valid  = 0;
      entry[loc.bank][loc.set][loc.way].pinned = 0;
    endfunction

    // Make the filled way the youngest on both tree levels
    function void touch(int b, int s, int w);
      older_pair_upper[b][s] = (w < 2);
      older_odd[b][s][w/2]   = (w % 2 == 0);
    endfunction

    // Filter compare of the candidate registered last cycle. A survivor drops
    // the queue's oldest entry at drop_loc when drop_armed is set.
    function void filter_cycle(bit drop_armed = 0, yd_sb_loc_t drop_loc = '0);
      int b, s;
      bit [YD_SB_TAG_W-1:0] tag;
      bit all_pinned;
      bit any_fail;
      bit all_valid;
      bit tree_fails;
      inserted = 0;
      dropped = 0;
      reused = 0;
      error = "";
      hit_way = -1;
      filter_result = FILTER_IDLE;
      taken_ways = 0;
      taken_tree = 0;
      ways_report = 0;
      tree_report = 0;
      filter_scrubbed = 0;
      foreach (scrubbed_way[w]) scrubbed_way[w] = 0;
      if (!filter_valid) return;
      b   = bank_of(filter_req.line);
      s   = set_of(filter_req.line);
      tag = sb_tag_fold(filter_req.line);
      for (int w = 0; w < Ways; w++) begin
        if (entry[b][s][w].valid && entry[b][s][w].tag == tag) hit_way = w;
      end
      hit_bank = b;
      hit_set  = s;

      // A valid way whose filter copy fails is a hit. An unpinned one is
      // invalidated and reported, and a pinned one is kept. The word written
      // in the previous cycle is compared from the insert register.
      any_fail = 0;
      for (int w = 0; w < Ways; w++) begin
        if (entry[b][s][w].valid && entry[b][s][w].filter_bad
            && (entry[b][s][w].inserted_at != cycle - 1)) begin
          any_fail = 1;
          if (entry[b][s][w].pinned) begin
            log.hit("way_fail_pinned");
          end else begin
            log.hit("way_fail_invalidated");
            entry[b][s][w].valid = 0;
            scrubbed_way[w] = 1;
            filter_scrubbed = 1;
            ways_report = 1;
            ways_report_index = b * Sets + s;
          end
        end
      end
      if (any_fail) begin
        filter_result = FILTER_DUPLICATE;
        return;
      end

      // The tree of a full set decides the victim, and a failing one gives
      // the first unpinned way
      all_valid = 1;
      for (int w = 0; w < Ways; w++) all_valid &= entry[b][s][w].valid;
      tree_fails = all_valid && tree_bad[b][s] && (tree_written_at[b][s] != cycle - 1);

      // A candidate of the line that its own survival drops sees the drop first
      if (drop_armed && names(drop_loc, b, s, hit_way)) begin
        log.hit("drop_meets_candidate");
        drop_entry(drop_loc);
        reused = 1;
        hit_way = -1;
      end

      if (hit_way >= 0) begin
        filter_result = FILTER_DUPLICATE;
        log.hit("filter_duplicate");
        if (cycle - entry[b][s][hit_way].inserted_at == 1) log.hit("duplicate_distance_1");
        if (cycle - entry[b][s][hit_way].inserted_at == 2) log.hit("duplicate_distance_2");
        if (cycle - entry[b][s][hit_way].inserted_at == 3) log.hit("duplicate_distance_3");
        if (!entry[b][s][hit_way].pinned) log.hit("duplicate_of_issued");
        return;
      end
      all_pinned = 1;
      for (int w = 0; w < Ways; w++) all_pinned &= entry[b][s][w].pinned;
      if (all_pinned) begin
        filter_result = FILTER_SET_PINNED;
        log.hit("filter_set_pinned");
        return;
      end
      insert_way = choose_way(b, s, tree_fails && !reused);
      insert_bank = b;
      insert_set = s;
      if (tree_fails) begin
        log.hit("tree_fail_rewritten");
        tree_report = 1;
        tree_report_index = b * Sets + s;
        older_pair_upper[b][s] = 0;
        older_odd[b][s][0] = 0;
        older_odd[b][s][1] = 0;
      end
      taken_ways = inject_ways;
      taken_tree = inject_tree;
      tree_bad[b][s] = inject_tree;
      tree_written_at[b][s] = cycle;
      if (reused && (insert_way != int'(drop_loc.way))) log.hit("drop_reuse_lower_way");
      evicted = entry[b][s][insert_way];
      if (evicted.valid) log.hit("insert_evicts");
      entry[b][s][insert_way].valid = 1;
      entry[b][s][insert_way].used = 0;
      entry[b][s][insert_way].pinned = 1;
      entry[b][s][insert_way].tag = tag;
      entry[b][s][insert_way].pc_hash = filter_req.pc_hash;
      entry[b][s][insert_way].engine = filter_req.engine;
      entry[b][s][insert_way].inserted_at = cycle;
      entry[b][s][insert_way].filter_bad = inject_ways;
      entry[b][s][insert_way].confirm_bad = inject_ways;
      touch(b, s, insert_way);
      inserted = 1;
      filter_result = FILTER_PASS;
      survivor.line = filter_req.line;
      survivor.engine = filter_req.engine;
      survivor.pc_hash = filter_req.pc_hash;
      survivor.level = filter_req.level;
      survivor.loc.bank = 1'(b);
      survivor.loc.set = 5'(s);
      survivor.loc.way = 2'(insert_way);
      if (drop_armed && !reused) drop_entry(drop_loc);
    endfunction

    // Confirmation compare of the demand registered last cycle, after the
    // insert, the queue drop and the unpin of this cycle's issue handshake
    function void confirm_cycle(bit unpin_valid = 0, yd_sb_loc_t unpin_loc = '0);
      int b, s;
      bit [YD_SB_TAG_W-1:0] tag;
      confirm_next = '0;
      confirm_hit_way = -1;
      if (unpin_valid) begin
        if (!entry[unpin_loc.bank][unpin_loc.set][unpin_loc.way].pinned)
          error = "unpin of an entry that is not pinned";
        entry[unpin_loc.bank][unpin_loc.set][unpin_loc.way].pinned = 0;
      end
      if (!demand_valid) return;
      b   = bank_of(demand_line);
      s   = set_of(demand_line);
      tag = sb_tag_fold(demand_line);

      // Coverage of demands that meet a queue drop of their entry
      if (dropped && int'(dropped_loc.bank) == b && int'(dropped_loc.set) == s
          && !dropped_entry.used && dropped_entry.tag == tag
          && dropped_entry.pc_hash == demand_pc_hash)
        log.hit("invalidate_meets_confirm");

      // Coverage of demands that meet an eviction
      if (inserted && insert_bank == b && insert_set == s && evicted.valid && !evicted.used
          && evicted.tag == tag && evicted.pc_hash == demand_pc_hash)
        log.hit("confirm_target_evicted_same_cycle");
      if (prev_evicted_valid && prev_bank == b && prev_set == s && !prev_evicted.used
          && prev_evicted.tag == tag && prev_evicted.pc_hash == demand_pc_hash)
        log.hit("confirm_target_evicted_last_cycle");

      for (int w = 0; w < Ways; w++) begin
        sb_entry_t e;
        e = entry[b][s][w];
        // A fresh way whose confirmation copy fails is a miss. It is marked
        // used and reported unless the filter reports in this cycle.
        if (e.valid && !e.used && e.confirm_bad && (e.inserted_at < cycle - 1)) begin
          if (!filter_scrubbed) begin
            log.hit("confirm_fail_used");
            entry[b][s][w].used = 1;
            ways_report = 1;
            ways_report_index = b * Sets + s;
          end else begin
            log.hit("confirm_fail_deferred");
          end
          continue;
        end
        if (e.valid && e.tag == tag && e.pc_hash == demand_pc_hash) begin
          if (e.used) begin
            log.hit("confirm_already_used");
            continue;
          end
          entry[b][s][w].used = 1;
          confirm_hit_way = w;
          if (e.inserted_at == cycle) log.hit("confirm_meets_insert");
          if (e.inserted_at == cycle - 1) log.hit("confirm_insert_distance_1");
          if (e.inserted_at == cycle - 2) log.hit("confirm_insert_distance_2");
          if (names(unpin_loc, b, s, w) && unpin_valid) log.hit("unpin_meets_confirm");
          if (e.pinned) begin
            log.hit("confirm_pinned_hit");
          end else begin
            log.hit("confirm_counted");
            confirm_next.valid   = 1;
            confirm_next.pc_hash = demand_pc_hash;
            confirm_next.engine  = e.engine;
          end
        end
      end
    endfunction

    // Register this cycle's requests and results
    function void advance(yd_demand_t demand, bit filter_valid_in, yd_filter_req_t filter_in);
      ways_port_report = ways_report;
      ways_port_index = ways_report_index;
      tree_port_report = tree_report;
      tree_port_index = tree_report_index;
      prev_evicted_valid = inserted && evicted.valid;
      prev_evicted = evicted;
      prev_bank = insert_bank;
      prev_set = insert_set;
      confirm_report = confirm_next;
      demand_valid = demand.valid;
      demand_line = demand.line;
      demand_pc_hash = demand.pc_hash;
      filter_valid = filter_valid_in;
      filter_req = filter_in;
      cycle++;
    endfunction

    function int pinned_count();
      int n = 0;
      foreach (entry[b, s, w]) if (entry[b][s][w].pinned) n++;
      return n;
    endfunction
  endclass

  // Prefetch queue: age-ordered list plus the output register. Each entry
  // also keeps its payload slot, its push cycle and whether its payload
  // parity was flipped.
  class queue_model;
    yd_queue_entry_t slots[$];
    int slot_of[$];
    longint pushed_at[$];
    bit bad[$];
    bit slot_used[QueueDepth];
    bit out_valid;
    yd_queue_entry_t out_entry;
    yd_fill_e out_fill;
    longint now;

    // Entry whose payload failed at its move, released in the next cycle
    bit failed;
    yd_queue_entry_t failed_entry;

    // Results of the current cycle
    bit issued;
    yd_queue_entry_t issued_entry;
    bit dropped;
    yd_queue_entry_t dropped_entry;
    bit inject_taken;
    bit payload_report;
    int payload_report_index;

    event_log log;

    function new(event_log log);
      this.log = log;
      reset();
    endfunction

    function void reset();
      slots.delete();
      slot_of.delete();
      pushed_at.delete();
      bad.delete();
      foreach (slot_used[i]) slot_used[i] = 0;
      out_valid = 0;
      failed = 0;
      issued = 0;
      dropped = 0;
      inject_taken = 0;
      payload_report = 0;
      now = 0;
    endfunction

    function void cycle(bit ready, bit [YD_CONGESTION_W-1:0] congestion,
                        bit [YD_CONGESTION_W-1:0] llc_threshold, bit push_valid,
                        yd_queue_entry_t push, bit inject = 0);
      int pick;
      int push_slot;
      bit full_at_start;
      issued = out_valid && ready;
      issued_entry = out_entry;
      dropped = 0;
      payload_report = 0;
      inject_taken = push_valid && inject;

      // Release the entry that failed in the last cycle
      if (failed) begin
        dropped = 1;
        dropped_entry = failed_entry;
        failed = 0;
        log.hit("queue_failed_release");
      end

      // A push takes the lowest slot free at the start of the cycle, or the
      // slot that leaves when the queue is full
      full_at_start = (slots.size() == QueueDepth);
      push_slot = -1;
      for (int i = QueueDepth - 1; i >= 0; i--) if (!slot_used[i]) push_slot = i;

      if (!out_valid || ready) begin
        if (slots.size() > 0) begin
          // Oldest entry of the highest level: a later slot wins only when higher
          pick = 0;
          for (int i = 1; i < slots.size(); i++) if (slots[i].level > slots[pick].level) pick = i;
          if (pick != 0) log.hit("queue_overtake");
          if (push_valid && slots.size() == QueueDepth) log.hit("queue_full_push_on_move");
          if (issued && push_valid && slots.size() == QueueDepth)
            log.hit("queue_full_push_on_issue");
          if (full_at_start) push_slot = slot_of[pick];
          slot_used[slot_of[pick]] = 0;
          // Only a push moved in the cycle after its push is forwarded from
          // the staging register. Every other move reads the payload files.
          if (bad[pick] && (pushed_at[pick] != now - 1)) begin
            log.hit("queue_payload_fail");
            if (out_valid) log.hit("queue_payload_fail_on_issue");
            failed = 1;
            failed_entry = slots[pick];
            payload_report = 1;
            payload_report_index = slot_of[pick];
            out_valid = 0;
          end else begin
            if (bad[pick]) log.hit("queue_bad_word_forwarded");
            out_entry = slots[pick];
            out_fill = (congestion >= llc_threshold) ? YD_FILL_LLC : YD_FILL_L2;
            if (out_fill == YD_FILL_LLC) log.hit("fill_llc");
            else log.hit("fill_l2");
            out_valid = 1;
          end
          slots.delete(pick);
          slot_of.delete(pick);
          pushed_at.delete(pick);
          bad.delete(pick);
        end else begin
          out_valid = 0;
        end
      end
      if (push_valid) begin
        if (slots.size() == QueueDepth) begin
          if (dropped) log.hit("queue_drop_meets_failed_release");
          dropped = 1;
          dropped_entry = slots.pop_front();
          push_slot = slot_of.pop_front();
          void'(pushed_at.pop_front());
          void'(bad.pop_front());
          log.hit("queue_drop");
        end
        slots.push_back(push);
        slot_of.push_back(push_slot);
        pushed_at.push_back(now);
        bad.push_back(inject);
        slot_used[push_slot] = 1;
      end
      now++;
      if (issued) log.hit("issued");
      if (out_valid && !ready && slots.size() == QueueDepth) log.hit("queue_full_backpressure");
    endfunction

    // A push in this cycle drops the oldest entry
    function bit drop_armed(bit ready);
      return (slots.size() == QueueDepth) && out_valid && !ready;
    endfunction

    function yd_sb_loc_t oldest_loc();
      return (slots.size() > 0) ? slots[0].loc : '0;
    endfunction

    // A failed entry still holds its sandbox way until its release
    function int occupancy();
      return slots.size() + (out_valid ? 1 : 0) + (failed ? 1 : 0);
    endfunction
  endclass

endpackage
