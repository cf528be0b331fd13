  // Temporal engine model

  // ---------------------------------------------------------------------
  // Metadata line format
  // ---------------------------------------------------------------------

  localparam int unsigned MdSlots = 8;
  localparam int unsigned MdSlotW = 64;
  localparam int unsigned MdLines = 2 ** YD_MD_INDEX_W;
  localparam int unsigned TpEntries = 64;

  typedef logic [14:0] yd_md_fold_t;
  typedef logic [12:0] yd_md_tag_t;
  typedef logic [27:0] yd_md_key_t;

  function automatic yd_md_fold_t md_fold(yd_line_t line);
    return line[14:0] ^ line[29:15] ^ line[44:30] ^ {10'b0, line[49:45]};
  endfunction

  function automatic yd_md_tag_t md_tag(yd_line_t line);
    return line[12:0] ^ line[25:13] ^ line[38:26] ^ {2'b0, line[49:39]};
  endfunction

  function automatic yd_md_key_t md_key(yd_line_t line);
    return {md_tag(line), md_fold(line)};
  endfunction

  function automatic int unsigned key_index(yd_md_key_t key);
    return int'(key[11:0]);
  endfunction

  function automatic logic [MdSlotW-1:0] md_slot_word(yd_md_tag_t tag, yd_line_t successor);
    return {1'b1, tag, successor};
  endfunction

  // Problem with a written metadata line, or an empty string
  function automatic string md_line_problem(int unsigned index, logic [YD_MD_DATA_W-1:0] data);
    for (int s = 0; s < MdSlots; s++) begin
      logic [MdSlotW-1:0] word;
      word = data[s*MdSlotW+:MdSlotW];
      if (!word[63] && word != '0) begin
        return $sformatf("slot %0d is %h, neither empty nor valid", s, word);
      end
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------
  // Pair store, training table and walks
  // ---------------------------------------------------------------------

  // Pair slot as the engine should hold it; old is what it held before the latest record
  typedef struct {
    logic [MdSlotW-1:0] word;
    logic [MdSlotW-1:0] old;
    bit uncertain;
    longint recorded_at;
  } yd_tp_slot_t;

  // Training entry
  typedef struct {
    bit valid;
    logic [35:0] pc_tag;
    yd_md_key_t prev;
    bit walk_valid;
    bit pred_valid;
    yd_md_key_t pred;
    yd_md_key_t walk_end;
    int ahead;
  } yd_tp_entry_t;

  // Start of a walk from one possible state of its training entry
  typedef struct {
    bit resume;
    yd_md_key_t start_end;
    int start_ahead;
    yd_line_t lines[$];
  } yd_tp_start_t;

  // Walk of one trigger as the rules give it when nothing cuts it short
  typedef struct {
    bit started;
    yd_pc_hash_t pc_hash;
    yd_level_t level;
    int unsigned table_index;
    yd_line_t trigger;
    longint cycle;
    bit first_known;
    bit first_read_needed;
    bit resume;
    yd_line_t lines[$];
    yd_tp_start_t alts[$];
    bit pred_valid;
    yd_md_key_t pred;
    yd_md_key_t start_end;
    int start_ahead;
    int pushed;
    yd_line_t pushed_lines[$];
    bit open_tail;
  } yd_tp_walk_t;

  class yd_temporal_model;
    yd_tp_slot_t slots[yd_md_fold_t];
    bit mapped[MdLines];
    bit trained_line[yd_line_t];
    yd_tp_entry_t entries[TpEntries];

    // Entry states that walks which pushed nothing may have left instead of the one in entries
    yd_tp_entry_t alts[TpEntries][$];
    longint unsigned pairs_recorded;
    longint unsigned triggers;

    // Training words written with a flipped parity bit. A prev word is
    // written in the cycle after its trigger, and a walk word in the cycle
    // after a missing trigger (the zero word) or when a walk ends. A trigger
    // in the cycle of the write takes the word from its writer unchecked.
    yd_parity_model parity;
    longint now;
    bit prev_bad[TpEntries];
    longint prev_written[TpEntries];
    bit walk_bad[TpEntries];
    longint walk_written[TpEntries];
    int unsigned par_misses;

    // Metadata cache as far as the ports and the records show it: the index
    // each cache line holds (-1 when not known), whether it is clean, and the
    // words of every index as last written to the L2. Line states, pair
    // words and map rows written with a flipped parity bit fail at their
    // next read (see Register file parity, Written words and outcomes).
    // A map bit is set by the mark of a dirty victim, when the record stage's
    // allocation decides its write-back, or at the latest when the write
    // reaches the port; marked holds the victims marked at an allocation
    // whose write has not reached the port yet.
    int line_index[TpEntries];
    bit line_clean[TpEntries];
    logic [MdSlotW-1:0] l2_word[yd_md_fold_t];
    bit state_bad[TpEntries];
    bit pending_bad[TpEntries];
    bit map_bad[TpEntries];
    bit slot_bad[yd_md_fold_t];
    bit marked[int unsigned];
    int unsigned par_drops;
    int unsigned par_empty_writes;
    int unsigned par_rows_zeroed;

    function new();
      reset();
    endfunction

    function void reset();
      slots.delete();
      foreach (mapped[i]) mapped[i] = 1'b0;
      trained_line.delete();
      foreach (entries[i]) entries[i] = '{default: '0};
      foreach (alts[i]) alts[i].delete();
      pairs_recorded = 0;
      triggers = 0;
      now = 0;
      par_misses = 0;
      l2_word.delete();
      slot_bad.delete();
      marked.delete();
      par_drops = 0;
      par_empty_writes = 0;
      par_rows_zeroed = 0;
      foreach (line_index[i]) begin
        line_index[i] = -1;
        line_clean[i] = 1'b0;
        state_bad[i] = 1'b0;
        pending_bad[i] = 1'b0;
        map_bad[i] = 1'b0;
      end
      foreach (prev_bad[i]) begin
        prev_bad[i] = 1'b0;
        prev_written[i] = -100;
        walk_bad[i] = 1'b0;
        walk_written[i] = -100;
      end
    endfunction

    function bit take_flip(yd_par_table_e table_id);
      if (parity == null) return 1'b0;
      return parity.take(table_id);
    endfunction

    // Clear the valid and walk-valid bits of the training table, keep every pair
    function void flush();
      foreach (entries[i]) begin
        entries[i].valid = 1'b0;
        entries[i].walk_valid = 1'b0;
        alts[i].delete();
      end
    endfunction

    // Pairs recorded from a cycle on may be lost or kept by a flush that cancels reads
    function void flush_started(longint from_cycle);
      foreach (slots[f]) if (slots[f].recorded_at >= from_cycle) slots[f].uncertain = 1'b1;
    endfunction

    // Take the value a written line shows for a slot that a flush left open
    function void settle(yd_md_fold_t fold, logic [MdSlotW-1:0] word);
      slots[fold].word = word;
      slots[fold].old = word;
      slots[fold].uncertain = 1'b0;
    endfunction

    function logic [MdSlotW-1:0] slot_word(yd_md_fold_t fold);
      return slots.exists(fold) ? slots[fold].word : '0;
    endfunction

    // Successor of a key, or 0 when its slot does not match
    function bit lookup(yd_md_key_t key, output yd_line_t next);
      logic [MdSlotW-1:0] word;
      word = slot_word(key[14:0]);
      next = word[49:0];
      return word[63] && word[62:50] == key[27:15];
    endfunction

    // ---------------------------------------------------------------------
    // Metadata cache lines and their parity
    // ---------------------------------------------------------------------

    function bit cached(int unsigned index);
      return line_index[index%TpEntries] == int'(index);
    endfunction

    // Set the words of an index, as the engine now holds them
    function void set_index_words(int unsigned index, bit from_l2);
      for (int s = 0; s < MdSlots; s++) begin
        yd_md_fold_t fold;
        logic [MdSlotW-1:0] word;
        fold = {3'(s), 12'(index)};
        word = from_l2 && l2_word.exists(fold) ? l2_word[fold] : '0;
        if (slots.exists(fold) || word != '0) begin
          slots[fold].word = word;
          slots[fold].old = word;
          slots[fold].uncertain = 1'b0;
        end
        if (slot_bad.exists(fold)) slot_bad.delete(fold);
      end
    endfunction

    // Drop of a line without write-back: its index keeps only what the L2
    // holds, and nothing when its map bit is clear, because its next miss
    // then fills it empty
    function void drop_line(int unsigned line);
      if (line_index[line] >= 0) set_index_words(line_index[line], mapped[line_index[line]]);
      line_index[line] = -1;
      line_clean[line] = 1'b0;
      state_bad[line] = 1'b0;
      par_drops++;
    endfunction

    // A failing map row reads as zero and is rewritten. An index of the row
    // that is not cached is now allocated without a read, so its pairs are
    // gone. A cached one keeps its words until it leaves the cache, and so
    // does the victim whose mark rewrites the row (keep), because its
    // write-back carries them.
    function void zero_row(int unsigned row, int keep = -1);
      for (int k = 0; k < TpEntries; k++) begin
        int unsigned index;
        index = row * TpEntries + k;
        mapped[index] = 1'b0;
        if (!cached(index) && int'(index) != keep) set_index_words(index, 1'b0);
      end
      map_bad[row] = 1'b0;
      par_rows_zeroed++;
    endfunction

    // A map read of a row by the record stage or a walk: a failing row is
    // reported and rewritten as zeros, a map write that can take a flip
    function void read_map_row(int unsigned index);
      int unsigned row;
      row = index / TpEntries;
      if (!map_bad[row]) return;
      parity.report(YD_PAR_MD_MAP, row);
      zero_row(row);
      map_bad[row] = take_flip(YD_PAR_MD_MAP);
    endfunction

    // The mark of a dirty victim reads its row and writes it back with the
    // victim's bit set, or leaves it unwritten when the bit is already set.
    // A failing row reads as zero, is reported, and the mark's write
    // rewrites it.
    function void mark(int unsigned index);
      int unsigned row;
      row = index / TpEntries;
      if (map_bad[row]) begin
        parity.report(YD_PAR_MD_MAP, row);
        zero_row(row, int'(index));
      end
      if (!mapped[index]) begin
        map_bad[row] = take_flip(YD_PAR_MD_MAP);
        mapped[index] = 1'b1;
      end
    endfunction

    // A line-state read: a failing state drops the line. A failing pending
    // line is rebuilt as pending and keeps its reservation and its pairs.
    function void read_state(int unsigned index);
      int unsigned line;
      line = index % TpEntries;
      if (pending_bad[line]) begin
        parity.report(YD_PAR_MD_LINES, line);
        pending_bad[line] = 1'b0;
        return;
      end
      if (!state_bad[line]) return;
      parity.report(YD_PAR_MD_LINES, line);
      drop_line(line);
    endfunction

    // A pair read of a cached line by a walk: a failing word drops the line and does not match
    function bit read_pair_fails(yd_md_key_t key);
      int unsigned line;
      if (!cached(key_index(key)) || !slot_bad.exists(key[14:0])) return 1'b0;
      line = key_index(key) % TpEntries;
      parity.report(YD_PAR_MD_SLOTS, line);
      drop_line(line);
      return 1'b1;
    endfunction

    // The fill of a line allocated for an index writes its state. A test
    // that armed the flip after the allocation calls this, because the model
    // does not follow the fill's cycle.
    function void fill_flip(int unsigned index);
      state_bad[index%TpEntries] = take_flip(YD_PAR_MD_LINES);
    endfunction

    // The allocation of a line took the flip, and the line is still pending
    // at its next read. A test that holds the allocation's read calls this.
    function void pending_flip(int unsigned index);
      pending_bad[index%TpEntries] = take_flip(YD_PAR_MD_LINES);
    endfunction

    // Line allocated for an index, filled from the L2 (clean) or by the record stage (dirty)
    function void allocate(int unsigned index, bit from_read);
      int unsigned line;
      line = index % TpEntries;
      state_bad[line] = 1'b0;
      pending_bad[line] = 1'b0;
      for (int s = 0; s < MdSlots; s++) begin
        if (slot_bad.exists({3'(s), 12'(index)})) slot_bad.delete({3'(s), 12'(index)});
      end
      line_index[line] = int'(index);
      line_clean[line] = from_read;
    endfunction

    // A read request of an index at the port. It is a walk's allocation,
    // unless the line holds a dirty index not yet written back: the record
    // stage allocated that index after this read's allocation, which a line
    // allocated for another index would have written back first, so the
    // line keeps it.
    function void md_read(int unsigned index);
      int unsigned line;
      line = index % TpEntries;
      if (!cached(index) && !(line_index[line] >= 0 && !line_clean[line])) allocate(index, 1'b1);
    endfunction

    // A write-back at the port. Its mark was made at the allocation that
    // evicted it, or is made now when the model did not see that allocation
    // (a walk's). A victim whose write-back read fails is sent as an empty
    // line, so the L2 and the model hold no pair of it, and its mark still
    // sets its map bit.
    function void write_back(int unsigned index, output bit sent_empty);
      if (marked.exists(index)) marked.delete(index);
      else mark(index);
      sent_empty = 1'b0;
      for (int s = 0; s < MdSlots; s++) begin
        if (slot_bad.exists({3'(s), 12'(index)})) sent_empty = 1'b1;
      end
      if (sent_empty) begin
        parity.report(YD_PAR_MD_SLOTS, index % TpEntries);
        set_index_words(index, 1'b0);
        par_empty_writes++;
      end
    endfunction

    // The words a checked write carried are what the L2 now holds
    function void written_back(int unsigned index, logic [YD_MD_DATA_W-1:0] data);
      for (int s = 0; s < MdSlots; s++) l2_word[{3'(s), 12'(index)}] = data[s*MdSlotW+:MdSlotW];
      if (cached(index)) begin
        line_index[index%TpEntries] = -1;
        line_clean[index%TpEntries] = 1'b0;
      end

      // An index whose map bit was lost is allocated without a read from now on
      if (!mapped[index]) set_index_words(index, 1'b0);
    endfunction

    function void record(yd_md_key_t trigger_key, yd_line_t next, longint cycle);
      yd_tp_slot_t slot;
      int unsigned index;
      int unsigned line;
      index = key_index(trigger_key);
      line = index % TpEntries;

      // Line state and map reads of the record. An allocation whose victim
      // is dirty decides its write-back and marks it. A line allocated with
      // the map bit clear is filled empty and leaves the bit clear.
      read_state(index);
      if (cached(index)) begin
        if (line_clean[line]) state_bad[line] = take_flip(YD_PAR_MD_LINES);
      end else begin
        read_map_row(index);
        if (line_index[line] >= 0 && !line_clean[line]) begin
          mark(32'(line_index[line]));
          marked[32'(line_index[line])] = 1'b1;
        end
        allocate(index, 1'b0);
      end
      line_clean[line] = 1'b0;

      slot.old = slot_word(trigger_key[14:0]);
      slot.word = md_slot_word(trigger_key[27:15], next);
      slot.uncertain = 1'b0;
      slot.recorded_at = cycle;
      slots[trigger_key[14:0]] = slot;
      if (take_flip(YD_PAR_MD_SLOTS)) slot_bad[trigger_key[14:0]] = 1'b1;
      else if (slot_bad.exists(trigger_key[14:0])) slot_bad.delete(trigger_key[14:0]);
      pairs_recorded++;
    endfunction

    // A lookup can find the key's pair: its line is cached or mapped, and a
    // failing word ends the walk
    function bit findable(yd_md_key_t key);
      if (slot_bad.exists(key[14:0]) && cached(key_index(key))) return 1'b0;
      return mapped[key_index(key)] || cached(key_index(key));
    endfunction

    // Follow matching pairs from a key, pushing at most budget lines
    function void follow(yd_md_key_t from, yd_line_t first, bit first_valid, int budget,
                         bit excluded[int unsigned], ref yd_line_t lines[$]);
      yd_line_t next;
      bit matched;
      lines.delete();
      if (budget <= 0) return;
      if (first_valid) begin
        matched = 1'b1;
        next = first;
      end else begin
        matched = findable(from) && lookup(from, next);
      end
      while (matched) begin
        if (excluded.exists(key_index(md_key(next)))) return;
        lines.push_back(next);
        excluded[key_index(md_key(next))] = 1'b1;
        if (lines.size() >= budget) return;
        matched = findable(md_key(next)) && lookup(md_key(next), next);
      end
    endfunction

    // Start of a walk from a given entry state
    function void plan(yd_tp_entry_t entry, bit hit, yd_md_key_t key, yd_line_t first,
                       bit first_hit, bit first_known, int unsigned degree, output bit resume,
                       output yd_md_key_t start_end, output int start_ahead,
                       ref yd_line_t lines[$]);
      bit excluded[int unsigned];
      lines.delete();
      resume = hit && entry.walk_valid && entry.pred_valid && entry.pred == key &&
          entry.ahead >= 2;
      excluded[key_index(key)] = 1'b1;
      if (resume) begin
        start_end = entry.walk_end;
        start_ahead = entry.ahead - 1;
        excluded[key_index(entry.walk_end)] = 1'b1;
        if (first_known) begin
          follow(entry.walk_end, '0, 1'b0, int'(degree) - (entry.ahead - 1), excluded, lines);
        end
      end else begin
        start_end = key;
        start_ahead = 0;
        if (first_hit) follow(key, first, 1'b1, int'(degree), excluded, lines);
      end
    endfunction

    // Take one trigger: record its pair, update the prev word and plan its walk
    function yd_tp_walk_t trigger(yd_pc_t pc, yd_pc_hash_t pc_hash, yd_line_t line,
                                  int unsigned degree, yd_level_t level, longint cycle,
                                  output bit records_pair);
      yd_tp_walk_t walk;
      yd_tp_entry_t entry;
      int unsigned index;
      bit hit;
      yd_md_key_t key;
      yd_line_t first;
      bit first_hit;
      bit pair_failed;
      triggers++;
      index = pc_hash[5:0];
      entry = entries[index];
      key = md_key(line);
      hit = entry.valid && entry.pc_tag == pc[35:0];
      trained_line[line] = 1'b1;

      // A failing word of a valid entry makes the trigger a miss
      if (entry.valid) begin
        bit prev_fails;
        bit walk_fails;
        prev_fails = prev_bad[index] && cycle != prev_written[index];
        walk_fails = walk_bad[index] && cycle != walk_written[index];
        if (prev_fails) parity.report(YD_PAR_TEMPORAL_PREV, index);
        if (walk_fails) parity.report(YD_PAR_TEMPORAL_WALK, index);
        if (prev_fails || walk_fails) begin
          hit = 1'b0;
          par_misses++;
        end
      end

      // Record the pair of the previous trigger
      records_pair = hit && entry.prev != key;
      if (records_pair) record(entry.prev, line, cycle);

      walk.started = 1'b1;
      walk.pc_hash = pc_hash;
      walk.level = level;
      walk.table_index = index;
      walk.trigger = line;
      walk.cycle = cycle;
      walk.pushed = 0;
      walk.open_tail = 1'b0;
      walk.alts.delete();

      // The walk's probe reads the line state and the map row of the key,
      // and a cached line's pair word
      read_state(key_index(key));
      read_map_row(key_index(key));
      walk.first_known = mapped[key_index(key)] || cached(key_index(key));
      pair_failed = read_pair_fails(key);
      first_hit = walk.first_known && !pair_failed && lookup(key, first);
      walk.pred_valid = first_hit;
      walk.pred = first_hit ? md_key(first) : '0;

      // Resume or start afresh, from the entry as the last walk left it
      plan(entry, hit, key, first, first_hit, walk.first_known, degree, walk.resume,
           walk.start_end, walk.start_ahead, walk.lines);

      // A walk cut before its first pair read leaves an older walk word, so the starts
      // those words give are allowed too
      if (hit) begin
        foreach (alts[index][k]) begin
          yd_tp_start_t start;
          yd_line_t alt_lines[$];
          plan(alts[index][k], hit, key, first, first_hit, walk.first_known, degree, start.resume,
               start.start_end, start.start_ahead, alt_lines);
          start.lines = alt_lines;
          walk.alts.push_back(start);
        end
      end

      // Prev word, and the walk-valid bit of an entry that missed
      entry.valid = 1'b1;
      entry.pc_tag = pc[35:0];
      entry.prev = key;
      prev_bad[index] = take_flip(YD_PAR_TEMPORAL_PREV);
      prev_written[index] = cycle + 1;
      if (!hit) begin
        entry.walk_valid = 1'b0;
        alts[index].delete();
        walk_bad[index] = take_flip(YD_PAR_TEMPORAL_WALK);
        walk_written[index] = cycle + 1;
      end
      entries[index] = entry;
      return walk;
    endfunction

    // Take another start of a walk whose entry state was not known
    function void swap_start(ref yd_tp_walk_t walk, input int k);
      yd_tp_start_t start;
      yd_line_t lines[$];
      start = walk.alts[k];
      lines = walk.lines;
      walk.alts[k].resume = walk.resume;
      walk.alts[k].start_end = walk.start_end;
      walk.alts[k].start_ahead = walk.start_ahead;
      walk.alts[k].lines = lines;
      walk.resume = start.resume;
      walk.start_end = start.start_end;
      walk.start_ahead = start.start_ahead;
      walk.lines = start.lines;
    endfunction

    // End a walk that has not read its first pair: it writes nothing
    function void drop_walk(ref yd_tp_walk_t walk);
      walk.started = 1'b0;
    endfunction

    // End a walk after the lines it pushed: write its walk word. Whether a walk that pushed
    // nothing read its first pair depends on timing, so the word before it stays possible.
    function void end_walk(ref yd_tp_walk_t walk);
      yd_tp_entry_t entry;
      if (!walk.started) return;
      walk.started = 1'b0;
      entry = entries[walk.table_index];
      if (walk.pushed == 0 && !walk.first_known) return;
      if (walk.pushed == 0) begin
        alts[walk.table_index].push_back(entry);
        if (alts[walk.table_index].size() > 16) alts[walk.table_index].delete(1);
      end else begin
        alts[walk.table_index].delete();
      end
      walk_bad[walk.table_index] = take_flip(YD_PAR_TEMPORAL_WALK);
      walk_written[walk.table_index] = now;
      entry.walk_valid = 1'b1;
      entry.pred_valid = walk.pred_valid;
      entry.pred = walk.pred;
      entry.walk_end = walk.pushed == 0 ? walk.start_end : md_key(walk.pushed_lines[$]);
      entry.ahead = walk.pushed == 0 && !walk.resume ? 0 : walk.start_ahead + walk.pushed;
      entries[walk.table_index] = entry;
    endfunction
  endclass
