// Spatial engine model

localparam int unsigned SpatialEntries = 32;
localparam int unsigned SpatialRows = 512;
localparam int unsigned SpatialBufferDepth = 2;

typedef struct {
  int unsigned row;
  logic [31:0] footprint;
} yd_spatial_update_t;

// Candidate of the generation buffer with the job it belongs to
typedef struct {
  yd_cand_t cand;
  longint job;
} yd_spatial_slot_t;

class yd_spatial_model;
  // Accumulation table
  bit valid[SpatialEntries];
  logic [15:0] tag[SpatialEntries];
  int unsigned age[SpatialEntries];
  yd_pc_hash_t pc_hash[SpatialEntries];
  int unsigned trigger[SpatialEntries];
  logic [31:0] footprint[SpatialEntries];

  // Pattern history: row contents as written, and row valid flops
  logic [63:0] row[SpatialRows];
  bit row_valid[SpatialRows];

  // Conflict buffer and the write due in the next cycle
  yd_spatial_update_t buffer[$];
  bit write_valid;
  int unsigned write_row;
  logic [63:0] write_data;
  bit write_fails;

  // Prediction read of this cycle's lookup, used by its training next cycle
  bit predict_valid_d;
  logic [63:0] predict_d;
  bit predict_valid_q;
  logic [63:0] predict_q;

  // Generation buffer; out_job is the job of the candidate on the port
  yd_spatial_slot_t pending[$];
  bit out_valid;
  yd_cand_t out_cand;
  longint out_job;
  longint next_job;

  // Events of the current cycle
  bit update_drop;
  int unsigned activity;
  int unsigned updates_made;
  int unsigned updates_dropped;
  int unsigned bank_writes[4];

  // Region words written with a flipped parity bit, and the cycle of each
  // entry's latest word write. A training in the cycle after a write takes
  // the word from word_q, which is not checked.
  yd_parity_model parity;
  bit bad[SpatialEntries];
  longint written[SpatialEntries];
  longint now;
  int unsigned par_hits;
  int unsigned par_victims;

  // Pattern rows written with a flipped parity bit. The design keeps one
  // valid flop per row address across the four banks, and the first write
  // of an address zeroes the other three banks, which take the flip as well.
  bit row_bad[SpatialRows];
  bit address_filled[SpatialRows/4];
  int unsigned par_zero_predictions;
  int unsigned par_zero_updates;

  function new();
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < SpatialEntries; i++) begin
      valid[i] = 1'b0;
      tag[i] = '0;
      age[i] = SpatialEntries - 1 - i;
      pc_hash[i] = '0;
      trigger[i] = 0;
      footprint[i] = '0;
      bad[i] = 1'b0;
      written[i] = -100;
    end
    now = 0;
    par_hits = 0;
    par_victims = 0;
    for (int r = 0; r < SpatialRows; r++) begin
      row[r] = '0;
      row_valid[r] = 1'b0;
      row_bad[r] = 1'b0;
    end
    foreach (address_filled[a]) address_filled[a] = 1'b0;
    par_zero_predictions = 0;
    par_zero_updates = 0;
    buffer.delete();
    write_valid = 1'b0;
    write_row = 0;
    write_data = '0;
    write_fails = 1'b0;
    predict_valid_d = 1'b0;
    predict_d = '0;
    predict_valid_q = 1'b0;
    predict_q = '0;
    pending.delete();
    out_valid = 1'b0;
    out_cand = '0;
    out_job = -1;
    next_job = 0;
    update_drop = 1'b0;
    activity = 0;
    updates_made = 0;
    updates_dropped = 0;
    bank_writes = '{0, 0, 0, 0};
  endfunction

  function bit take_flip(yd_par_table_e table_id);
    if (parity == null) return 1'b0;
    return parity.take(table_id);
  endfunction

  function void write_word(int unsigned entry);
    bad[entry] = take_flip(YD_PAR_SPATIAL_WORDS);
    written[entry] = now;
  endfunction

  // A word read from the macro that fails
  function bit word_fails(int unsigned entry);
    return bad[entry] && now - written[entry] > 1;
  endfunction

  static function logic [15:0] region_tag(yd_line_t line);
    return line[20:5] ^ line[36:21] ^ {3'b000, line[49:37]};
  endfunction

  static function int unsigned pattern_index(yd_pc_hash_t hash, int unsigned offset);
    logic [8:0] index;
    index = hash[8:0] ^ {hash[9], 3'b000, 5'(offset)};
    return 32'(index);
  endfunction

  function int find(yd_line_t line);
    logic [15:0] line_tag;
    line_tag = region_tag(line);
    for (int i = 0; i < SpatialEntries; i++) begin
      if (valid[i] && tag[i] == line_tag) return i;
    end
    return -1;
  endfunction

  function void touch(int unsigned entry);
    for (int i = 0; i < SpatialEntries; i++) begin
      if (age[i] < age[entry]) age[i]++;
    end
    age[entry] = 0;
  endfunction

  function int unsigned victim();
    for (int i = 0; i < SpatialEntries; i++) begin
      if (age[i] == SpatialEntries - 1) return i;
    end
    return 0;
  endfunction

  // Lines of a prediction row, nearest first, above before below
  static function void predicted_offsets(logic [63:0] counters, int unsigned offset,
                                         int unsigned degree, ref int offsets[$]);
    offsets.delete();
    for (int distance = 1; distance < 32; distance++) begin
      for (int side = 0; side < 2; side++) begin
        int position;
        position = side == 0 ? int'(offset) + distance : int'(offset) - distance;
        if (position < 0 || position > 31) continue;
        if (counters[2*position+:2] < 2) continue;
        if (offsets.size() < int'(degree)) offsets.push_back(position - int'(offset));
      end
    end
  endfunction

  // Candidates of an allocation from the prediction of n+1
  function void allocation_cands(yd_demand_t demand, int unsigned degree, yd_level_t level,
                                 ref yd_cand_t cands[$]);
    int offsets[$];
    yd_cand_t cand;
    cands.delete();
    predicted_offsets(predict_valid_q ? predict_q : 64'd0, 32'(demand.line[4:0]), degree,
                      offsets);
    foreach (offsets[i]) begin
      cand.trigger = demand.line;
      cand.offset = yd_offset_t'(offsets[i]);
      cand.huge = demand.huge;
      cand.engine = YD_ENG_SPATIAL;
      cand.pc_hash = demand.pc_hash;
      cand.level = level;
      cands.push_back(cand);
    end
  endfunction

  // Candidates a routed training would push if taken
  function int unsigned trial(yd_demand_t demand, int unsigned degree, yd_level_t level);
    yd_cand_t cands[$];
    if (find(demand.line) >= 0) return 0;
    allocation_cands(demand, degree, level, cands);
    return cands.size();
  endfunction

  // Drop rule at the start of n+2: the job on the port has two or more
  // candidates left with that one counted, and another job waits
  function bit drop_rule(int unsigned pushes);
    int unsigned left;
    bit waiting;
    if (pushes == 0 || !out_valid) return 1'b0;
    left = 1;
    waiting = 1'b0;
    foreach (pending[i]) begin
      if (pending[i].job == out_job) left++;
      else waiting = 1'b1;
    end
    return left >= 2 && waiting;
  endfunction

  // Train a routed demand that was taken; an eviction hands back its update
  function bit take(yd_demand_t demand, int unsigned degree, yd_level_t level,
                    ref yd_cand_t cands[$], output yd_spatial_update_t update);
    int entry;
    int unsigned position;
    bit evicted;
    cands.delete();
    update.row = 0;
    update.footprint = '0;
    evicted = 1'b0;
    position = 32'(demand.line[4:0]);
    entry = find(demand.line);

    // Hit: mark the line in the footprint. A failing word is allocated
    // again in place with a fresh word, and no candidate comes from it.
    if (entry >= 0) begin
      touch(entry);
      if (word_fails(entry)) begin
        pc_hash[entry] = demand.pc_hash;
        trigger[entry] = position;
        footprint[entry] = '0;
        footprint[entry][position] = 1'b1;
        activity++;
        par_hits++;
        parity.report(YD_PAR_SPATIAL_WORDS, entry);
        write_word(entry);
        return 1'b0;
      end
      if (!footprint[entry][position]) begin
        footprint[entry][position] = 1'b1;
        activity++;
        write_word(entry);
      end
      return 1'b0;
    end

    // Miss: evict the oldest entry and allocate it. A victim whose word
    // fails sends no pattern update.
    entry = victim();
    if (valid[entry] && word_fails(entry)) begin
      par_victims++;
      parity.report(YD_PAR_SPATIAL_WORDS, entry);
    end else if (valid[entry]) begin
      update.row = pattern_index(pc_hash[entry], trigger[entry]);
      update.footprint = footprint[entry];
      evicted = 1'b1;
    end
    valid[entry] = 1'b1;
    tag[entry] = region_tag(demand.line);
    pc_hash[entry] = demand.pc_hash;
    trigger[entry] = position;
    footprint[entry] = '0;
    footprint[entry][position] = 1'b1;
    touch(entry);
    activity++;
    write_word(entry);
    allocation_cands(demand, degree, level, cands);
    foreach (cands[i]) pending.push_back('{cand: cands[i], job: next_job});
    if (cands.size() != 0) next_job++;
    return evicted;
  endfunction

  static function logic [63:0] updated_row(logic [63:0] old, logic [31:0] touched);
    logic [63:0] result;
    for (int i = 0; i < 32; i++) begin
      logic [1:0] counter;
      counter = old[2*i+:2];
      if (touched[i]) counter = counter == 2'd3 ? 2'd3 : counter + 2'd1;
      else counter = counter == 2'd0 ? 2'd0 : counter - 2'd1;
      result[2*i+:2] = counter;
    end
    return result;
  endfunction

  // An update waits while the prediction read uses its bank or its row is being written
  function bit update_blocked(int unsigned update_row, bit predict_read, int unsigned predict_bank);
    return (predict_read && predict_bank == update_row % 4) ||
        (write_valid && write_row == update_row);
  endfunction

  // Pattern history work of one cycle, after the cycle's training: the
  // lookup's prediction read, the update read, the buffer and the write
  function void history_cycle(bit lookup_valid, yd_line_t lookup_line, yd_pc_hash_t lookup_hash,
                              bit arriving, yd_spatial_update_t arrival, bit flush);
    bit predict_read;
    int unsigned predict_bank;
    bit reader_valid;
    bit reader_from_buffer;
    yd_spatial_update_t reader;
    int unsigned start_size;
    bit reads;
    update_drop = 1'b0;
    start_size = buffer.size();

    // Lookup of n+1 against the table the trainings left
    predict_read = 1'b0;
    predict_bank = 0;
    predict_valid_d = 1'b0;
    predict_d = '0;
    if (lookup_valid) begin
      activity++;
      if (flush || find(lookup_line) < 0) begin
        int unsigned index;
        index = pattern_index(lookup_hash, 32'(lookup_line[4:0]));
        predict_read = 1'b1;
        predict_bank = index % 4;
        predict_valid_d = !flush && row_valid[index];
        predict_d = row[index];
        if (!flush && address_filled[index/4] && row_bad[index]) begin
          predict_d = '0;
          par_zero_predictions++;
        end
        activity++;
      end
    end

    // The oldest update that is not blocked reads, the arriving one counted as the youngest
    reader_valid = 1'b0;
    reader_from_buffer = 1'b0;
    for (int i = 0; i < buffer.size() && !reader_valid; i++) begin
      if (!update_blocked(buffer[i].row, predict_read, predict_bank)) begin
        reader = buffer[i];
        reader_valid = 1'b1;
        reader_from_buffer = 1'b1;
        buffer.delete(i);
      end
    end
    if (!reader_valid && arriving && !update_blocked(arrival.row, predict_read, predict_bank)) begin
      reader = arrival;
      reader_valid = 1'b1;
    end
    reads = reader_valid;
    if (arriving) updates_made++;
    if (arriving && !(reads && !reader_from_buffer)) begin
      if (start_size >= SpatialBufferDepth && !reads) begin
        update_drop = 1'b1;
        updates_dropped++;
      end else begin
        buffer.push_back(arrival);
      end
    end

    // Write of the update read last cycle, then this cycle's read. A
    // failing update read is taken as zero and reported with its write.
    if (write_valid) begin
      bit flipped;
      flipped = parity != null && parity.take(YD_PAR_SPATIAL_PATTERN);
      if (write_fails) parity.report(YD_PAR_SPATIAL_PATTERN, write_row / 4);
      if (!address_filled[write_row/4]) begin
        for (int b = 0; b < 4; b++) row_bad[(write_row/4)*4+b] = flipped;
      end
      row_bad[write_row] = flipped;
      address_filled[write_row/4] = 1'b1;
      row[write_row] = write_data;
      row_valid[write_row] = 1'b1;
      bank_writes[write_row%4]++;
      activity++;
    end
    write_valid = 1'b0;
    write_fails = 1'b0;
    if (reads) begin
      activity++;
      write_valid = 1'b1;
      write_row = reader.row;
      write_fails = address_filled[reader.row/4] && row_bad[reader.row];
      if (write_fails) par_zero_updates++;
      write_data = updated_row((row_valid[reader.row] && !write_fails) ? row[reader.row] : 64'd0,
                               reader.footprint);
    end

    // Flush: tables and pending updates go, the reads above were still made
    if (flush) begin
      for (int i = 0; i < SpatialEntries; i++) begin
        valid[i] = 1'b0;
        bad[i] = 1'b0;
      end
      for (int r = 0; r < SpatialRows; r++) row_valid[r] = 1'b0;
      foreach (address_filled[a]) address_filled[a] = 1'b0;
      buffer.delete();
      write_valid = 1'b0;
      write_fails = 1'b0;
    end
  endfunction

  // Register the next candidate and the prediction at the end of the cycle
  function void end_cycle();
    yd_spatial_slot_t slot;
    now++;
    predict_valid_q = predict_valid_d;
    predict_q = predict_d;
    predict_valid_d = 1'b0;
    activity = 0;
    out_valid = pending.size() != 0;
    if (!out_valid) return;
    slot = pending.pop_front();
    out_cand = slot.cand;
    out_job = slot.job;
  endfunction

  function int unsigned outstanding();
    return pending.size() + 32'(out_valid);
  endfunction

  function int unsigned valid_rows();
    int unsigned count;
    count = 0;
    foreach (row_valid[r]) count += 32'(row_valid[r]);
    return count;
  endfunction
endclass
