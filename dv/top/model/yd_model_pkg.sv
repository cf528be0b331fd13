// Yardarm-PF reference model

// The model takes whole port structs and plain integer indices, so parts of
// many arguments go unread, and one package holds every model class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package yd_model_pkg;
  import yd_pkg::*;

  localparam int unsigned NumEng = YD_NUM_ENGINES;
  localparam int unsigned NumEntries = YD_ALLOC_ENTRIES;
  localparam int unsigned StrideEntries = 128;
  localparam int unsigned MaxCount = 255;
  localparam int unsigned StrideJobs = 8;
  localparam int unsigned EvalIssueCycles = 3;
  localparam int unsigned SpatialRegionBits = 5;

  typedef yd_state_e yd_states_t[NumEng];
  typedef yd_verdict_e yd_verdicts_t[NumEng];

  // Snapshot held in the evaluation queue. Exact is cleared when a count
  // of the epoch depends on an ordering the specification leaves open.
  typedef struct {
    int unsigned entry;
    yd_pc_hash_t pc_hash;
    int unsigned issued[NumEng];
    int unsigned confirmed[NumEng];
    bit exact;
    int unsigned slot;
    bit bad;
    bit from_push;
    bit owner_kept;
    longint pushed;
  } yd_model_snap_t;

  // Outcome of an intake record
  typedef enum int {
    INTAKE_IDLE,
    INTAKE_DEMAND,
    INTAKE_SUPPRESSED,
    INTAKE_FLUSH_DROP
  } yd_intake_kind_e;

  typedef enum int {
    MERGE_IDLE,
    MERGE_PUSHED,
    MERGE_FIFO_DROP
  } yd_merge_kind_e;

  typedef enum int {
    FILTER_PASS,
    FILTER_DUP,
    FILTER_PINNED
  } yd_filter_kind_e;

  typedef enum int {
    CONFIRM_MISS,
    CONFIRM_PINNED,
    CONFIRM_COUNTED
  } yd_confirm_kind_e;

  // ---------------------------------------------------------------------
  // Configuration and register map
  // ---------------------------------------------------------------------

  function automatic yd_cfg_t cfg_reset_value();
    yd_cfg_t cfg;
    cfg = '0;
    cfg.engine_en = 4'hf;
    cfg.bypass = 1'b0;
    cfg.flush_en = 1'b1;
    cfg.clock_force = 1'b0;
    cfg.pb = 9'd192;
    cfg.db = 9'd13;
    cfg.cons_degree = 4'd3;
    cfg.epoch_len = 8'd100;
    cfg.dead_threshold = 8'd150;
    cfg.congestion_clamp[0] = 4'd9;
    cfg.congestion_clamp[1] = 4'd9;
    cfg.congestion_clamp[2] = 4'd6;
    cfg.congestion_clamp[3] = 4'd3;
    cfg.llc_threshold = 2'd2;
    cfg.throttle_window = 8'd64;
    cfg.throttle_unused = 8'd64;
    return cfg;
  endfunction

  function automatic int unsigned clamp_range(int unsigned value, int unsigned low,
                                              int unsigned high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Register image of the configuration, used for byte-strobe merging
  function automatic logic [31:0] cfg_read_word(yd_cfg_t cfg, logic [11:0] addr);
    logic [31:0] word;
    word = '0;
    case ({
      addr[11:2], 2'b00
    })
      12'h004: word = {25'd0, cfg.clock_force, cfg.flush_en, cfg.bypass, cfg.engine_en};
      12'h008: word = {7'd0, cfg.db, 7'd0, cfg.pb};
      12'h00c: word = {28'd0, cfg.cons_degree};
      12'h010: word = {24'd0, cfg.epoch_len};
      12'h014: word = {24'd0, cfg.dead_threshold};
      12'h018: begin
        word = {
          14'd0,
          cfg.llc_threshold,
          cfg.congestion_clamp[3],
          cfg.congestion_clamp[2],
          cfg.congestion_clamp[1],
          cfg.congestion_clamp[0]
        };
      end
      12'h01c: word = {16'd0, cfg.throttle_unused, cfg.throttle_window};
      default: word = '0;
    endcase
    return word;
  endfunction

  // Apply one APB write to the mirrored configuration
  function automatic yd_cfg_t cfg_write(yd_cfg_t cfg, logic [11:0] addr, logic [31:0] wdata,
                                        logic [3:0] strb);
    logic [31:0] word;
    word = cfg_read_word(cfg, addr);
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) word[8*b+:8] = wdata[8*b+:8];
    end
    case ({
      addr[11:2], 2'b00
    })
      12'h004: begin
        cfg.engine_en = word[3:0];
        cfg.bypass = word[4];
        cfg.flush_en = word[5];
        cfg.clock_force = word[6];
      end
      12'h008: begin
        cfg.pb = 9'(clamp_range(word[8:0], 0, 256));
        cfg.db = 9'(clamp_range(word[24:16], 0, 256));
      end
      12'h00c: cfg.cons_degree = 4'(clamp_range(word[3:0], 1, 9));
      12'h010: cfg.epoch_len = 8'(clamp_range(word[7:0], YD_MIN_EPOCH, 255));
      12'h014: cfg.dead_threshold = 8'(clamp_range(word[7:0], 1, 255));
      12'h018: begin
        for (int level = 0; level < 4; level++) begin
          cfg.congestion_clamp[level] = 4'(clamp_range(word[4*level+:4], 1, 9));
        end
        cfg.llc_threshold = word[17:16];
      end
      12'h01c: begin
        cfg.throttle_window = word[7:0];
        cfg.throttle_unused = word[15:8];
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // ---------------------------------------------------------------------
  // Hashes, pages and policy functions
  // ---------------------------------------------------------------------

  // Fold PC[47:1] into ten bits, five chunks of ten
  function automatic yd_pc_hash_t model_pc_hash(yd_pc_t pc);
    logic [49:0] bits;
    logic [ 9:0] hash;
    bits = 50'(pc);
    hash = '0;
    for (int chunk = 0; chunk < 5; chunk++) hash ^= bits[10*chunk+:10];
    return hash;
  endfunction

  // Fold line bits 49:40 onto the low end of line bits 39:6
  function automatic logic [YD_SB_TAG_W-1:0] model_sb_tag(yd_line_t line);
    logic [YD_SB_TAG_W-1:0] tag;
    tag = line[39:6];
    tag[9:0] ^= line[49:40];
    return tag;
  endfunction

  function automatic int unsigned page_bits(bit huge);
    return huge ? YD_PAGE_2M_LINE_BITS : YD_PAGE_4K_LINE_BITS;
  endfunction

  function automatic bit same_page(yd_line_t a, yd_line_t b, bit huge);
    return (a >> page_bits(huge)) == (b >> page_bits(huge));
  endfunction

  function automatic yd_line_t add_offset(yd_line_t line, longint offset);
    return yd_line_t'(longint'(line) + offset);
  endfunction

  function automatic bit is_ia(yd_state_e state);
    return state[4:3] == 2'b01;
  endfunction

  function automatic bit is_ib(yd_state_e state);
    return state[4];
  endfunction

  function automatic yd_state_e make_ia(int unsigned level);
    return yd_state_e'(5'h08 | 5'(level));
  endfunction

  function automatic yd_state_e make_ib(int unsigned depth);
    return yd_state_e'(5'h10 | 5'(depth));
  endfunction

  function automatic string state_name(yd_state_e state);
    if (state == YD_ST_UI) return "UI";
    if (is_ia(state)) return $sformatf("IA%0d", state[2:0]);
    if (is_ib(state)) return $sformatf("IB-%0d", state[3:0]);
    return $sformatf("?%02h", state);
  endfunction

  function automatic yd_states_t unpack_states(yd_state_e [NumEng-1:0] states);
    yd_states_t result;
    for (int e = 0; e < NumEng; e++) result[e] = states[e];
    return result;
  endfunction

  function automatic bit same_states(yd_states_t a, yd_states_t b);
    for (int e = 0; e < NumEng; e++) begin
      if (a[e] != b[e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic yd_states_t all_ui();
    yd_states_t result;
    for (int e = 0; e < NumEng; e++) result[e] = YD_ST_UI;
    return result;
  endfunction

  function automatic string states_text(yd_states_t states);
    return $sformatf(
        "[%s %s %s %s]",
        state_name(
            states[0]
        ),
        state_name(
            states[1]
        ),
        state_name(
            states[2]
        ),
        state_name(
            states[3]
        )
    );
  endfunction

  // Verdict with exact rational comparison, PB and DB in 1/256
  function automatic yd_verdict_e verdict(int unsigned issued, int unsigned confirmed,
                                          int unsigned pb, int unsigned db);
    longint unsigned scaled;
    scaled = 256 * longint'(confirmed);
    if (issued == 0) return YD_VERDICT_NONE;
    if (scaled >= longint'(pb) * issued) return YD_VERDICT_HIGH;
    if (scaled < longint'(db) * issued) return YD_VERDICT_LOW;
    return YD_VERDICT_MID;
  endfunction

  function automatic yd_verdicts_t evaluate(yd_model_snap_t snap, yd_cfg_t cfg);
    yd_verdicts_t verdicts;
    for (int e = 0; e < NumEng; e++) begin
      verdicts[e] = verdict(snap.issued[e], snap.confirmed[e], 32'(cfg.pb), 32'(cfg.db));
    end
    return verdicts;
  endfunction

  // Seven transition steps on one entry
  function automatic yd_states_t next_states(yd_states_t old_states, yd_verdicts_t verdicts);
    yd_states_t states;
    bit candidate[NumEng];
    bit unqualified[NumEng];
    bit other_active;
    bit any_ia;

    // Classify UI engines
    for (int e = 0; e < NumEng; e++) begin
      states[e] = old_states[e];
      candidate[e] = 1'b0;
      unqualified[e] = 1'b0;
      if (old_states[e] == YD_ST_UI) begin
        case (verdicts[e])
          YD_VERDICT_HIGH: candidate[e] = 1'b1;
          YD_VERDICT_LOW: states[e] = make_ib(YD_MAX_IB_DEPTH);
          default: unqualified[e] = 1'b1;
        endcase
      end
    end

    // Give way to the other engines over temporal
    other_active = 1'b0;
    for (int e = 0; e < NumEng; e++) begin
      if (e != int'(YD_ENG_TEMPORAL) && (candidate[e] || is_ia(old_states[e]))) begin
        other_active = 1'b1;
      end
    end
    if (candidate[YD_ENG_TEMPORAL] && other_active) begin
      candidate[YD_ENG_TEMPORAL]   = 1'b0;
      unqualified[YD_ENG_TEMPORAL] = 1'b1;
    end

    // Promote, move IA levels, walk IB depths
    for (int e = 0; e < NumEng; e++) begin
      if (candidate[e]) begin
        states[e] = YD_ST_IA0;
      end else if (is_ia(old_states[e])) begin
        int unsigned level;
        level = 32'(old_states[e][2:0]);
        case (verdicts[e])
          YD_VERDICT_HIGH: states[e] = make_ia(level < YD_MAX_IA_LEVEL ? level + 1 : level);
          YD_VERDICT_MID, YD_VERDICT_LOW: begin
            if (level == 0) begin
              states[e] = YD_ST_UI;
              unqualified[e] = 1'b1;
            end else begin
              states[e] = make_ia(level - 1);
            end
          end
          default: ;
        endcase
      end else if (is_ib(old_states[e]) && old_states[e][3:0] != 0) begin
        states[e] = make_ib(32'(old_states[e][3:0]) - 1);
      end
    end

    // Park or release the others
    any_ia = 1'b0;
    for (int e = 0; e < NumEng; e++) any_ia |= is_ia(states[e]);
    for (int e = 0; e < NumEng; e++) begin
      if (any_ia && states[e] == YD_ST_UI && unqualified[e]) states[e] = YD_ST_IB0;
      if (!any_ia && old_states[e] == YD_ST_IB0) states[e] = YD_ST_UI;
    end
    return states;
  endfunction

  function automatic int unsigned clamp_degree(int unsigned degree, int unsigned cap,
                                               int unsigned congestion_clamp);
    int unsigned value;
    value = degree;
    if (value > YD_MAX_DEGREE) value = YD_MAX_DEGREE;
    if (value > cap) value = cap;
    if (value > congestion_clamp) value = congestion_clamp;
    if (value < 1) value = 1;
    return value;
  endfunction

  // Routing identifier from the states at lookup
  function automatic yd_route_t route(yd_states_t states, yd_cfg_t cfg, int unsigned caps[NumEng],
                                      int unsigned congestion_clamp);
    yd_route_t result;
    result = '0;
    for (int e = 0; e < NumEng; e++) begin
      if (!cfg.engine_en[e]) begin
        result.eng[e] = '0;
      end else if (cfg.bypass || states[e] == YD_ST_UI) begin
        result.eng[e].train  = 1'b1;
        result.eng[e].degree = 4'(clamp_degree(cfg.cons_degree, caps[e], congestion_clamp));
        result.eng[e].level  = '0;
      end else if (is_ia(states[e])) begin
        result.eng[e].train = 1'b1;
        result.eng[e].degree = 4'(clamp_degree(32'(cfg.cons_degree) + 32'(states[e][2:0]) + 1,
                                               caps[e], congestion_clamp));
        result.eng[e].level = 3'(states[e][2:0] + 1);
      end else begin
        result.eng[e] = '0;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------
  // Parity flips and reports
  // ---------------------------------------------------------------------

  // A flip armed through PARITY_INJECT is taken by the model's next write of
  // its table. Each outcome that rewrites a failing word adds one report.
  class yd_parity_model;
    bit armed[YD_PAR_TABLES];
    int unsigned taken[YD_PAR_TABLES];
    yd_par_error_t reports[$];
    longint report_cycles[$];
    longint cycle;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (armed[t]) begin
        armed[t] = 1'b0;
        taken[t] = 0;
      end
      reports.delete();
      report_cycles.delete();
      cycle = 0;
    endfunction

    // Mirror of a PARITY_INJECT write with PSTRB[3]
    function void arm(int unsigned table_id, bit on);
      foreach (armed[t]) armed[t] = 1'b0;
      if (on && table_id < YD_PAR_TABLES) armed[table_id] = 1'b1;
    endfunction

    // Called at each write of a table; returns 1 when this write carries the flip
    function bit take(yd_par_table_e table_id);
      if (!armed[table_id]) return 1'b0;
      armed[table_id] = 1'b0;
      taken[table_id]++;
      return 1'b1;
    endfunction

    function void report(yd_par_table_e table_id, int unsigned index);
      yd_par_error_t entry;
      entry.valid = 1'b1;
      entry.table_id = table_id;
      entry.index = YD_PAR_INDEX_W'(index);
      reports.push_back(entry);
      report_cycles.push_back(cycle);
    endfunction

    function int unsigned reports_of(yd_par_table_e table_id);
      int unsigned count;
      count = 0;
      foreach (reports[i]) if (reports[i].table_id == table_id) count++;
      return count;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------

  class yd_intake_model;
    yd_line_t history[YD_HISTORY_DEPTH];
    bit history_valid[YD_HISTORY_DEPTH];
    bit asid_valid;
    logic [YD_ASID_W-1:0] asid;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (history[i]) begin
        history[i] = '0;
        history_valid[i] = 1'b0;
      end
      asid_valid = 1'b0;
      asid = '0;
    endfunction

    // Flush clear: the history goes, the current ASID stays
    function void flush();
      foreach (history_valid[i]) history_valid[i] = 1'b0;
    endfunction

    function void shift_in(yd_line_t line);
      for (int i = YD_HISTORY_DEPTH - 1; i > 0; i--) begin
        history[i] = history[i-1];
        history_valid[i] = history_valid[i-1];
      end
      history[0] = line;
      history_valid[0] = 1'b1;
    endfunction

    // Take one record; a demand comes back only for INTAKE_DEMAND
    function yd_intake_kind_e record(yd_obs_t obs, yd_cfg_t cfg, bit flush_active,
                                     output yd_demand_t demand);
      bit duplicate;
      demand = '0;
      if (!obs.valid) return INTAKE_IDLE;
      if (flush_active) return INTAKE_FLUSH_DROP;

      // Track the address space
      if (!asid_valid) begin
        asid_valid = 1'b1;
        asid = obs.asid;
      end else if (obs.asid != asid) begin
        asid = obs.asid;
        if (cfg.flush_en) return INTAKE_FLUSH_DROP;
      end

      // Suppress repeats of a recent line
      duplicate = 1'b0;
      for (int i = 0; i < YD_HISTORY_DEPTH; i++) begin
        if (history_valid[i] && history[i] == obs.line) duplicate = 1'b1;
      end
      shift_in(obs.line);
      if (duplicate) return INTAKE_SUPPRESSED;

      demand.valid = 1'b1;
      demand.pc = obs.pc;
      demand.pc_hash = model_pc_hash(obs.pc);
      demand.line = obs.line;
      demand.huge = obs.huge;
      demand.access = obs.access;
      demand.l2_hit = obs.l2_hit;
      demand.first_use = obs.first_use;
      return INTAKE_DEMAND;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Allocation table
  // ---------------------------------------------------------------------

  class yd_alloc_model;
    bit valid[NumEntries];
    logic [YD_ALLOC_TAG_W-1:0] tag[NumEntries];
    yd_state_e state[NumEntries][NumEng];
    // recency rank per way, 0 = most recent
    int unsigned rank[YD_ALLOC_SETS][YD_ALLOC_WAYS];

    // Entries whose state write took a flip, and whether the latest lookup hit one
    yd_parity_model parity;
    bit bad[NumEntries];
    bit par_miss;

    // Take a flip only when a parity model is attached. The unit test of the
    // model builds this class alone, without one.
    function bit take_flip(yd_par_table_e table_id);
      if (parity == null) return 1'b0;
      return parity.take(table_id);
    endfunction

    function new();
      reset();
    endfunction

    function void reset();
      par_miss = 1'b0;
      for (int i = 0; i < NumEntries; i++) begin
        valid[i] = 1'b0;
        tag[i]   = '0;
        bad[i]   = 1'b0;
        for (int e = 0; e < NumEng; e++) state[i][e] = YD_ST_UI;
      end
      for (int s = 0; s < YD_ALLOC_SETS; s++) begin
        for (int w = 0; w < YD_ALLOC_WAYS; w++) rank[s][w] = w;
      end
    endfunction

    function void touch(int unsigned set, int unsigned way);
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        if (rank[set][w] < rank[set][way]) rank[set][w]++;
      end
      rank[set][way] = 0;
    endfunction

    // Entry holding a PC hash, or -1
    function int find(yd_pc_hash_t pc_hash);
      int unsigned set;
      set = 32'(pc_hash[YD_ALLOC_SET_W-1:0]);
      for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
        if (valid[set*4+w] && tag[set*4+w] == pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W]) begin
          return set * 4 + w;
        end
      end
      return -1;
    endfunction

    function bit holds(int unsigned entry, yd_pc_hash_t pc_hash);
      return valid[entry] && entry / 4 == 32'(pc_hash[YD_ALLOC_SET_W-1:0]) &&
          tag[entry] == pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W];
    endfunction

    function yd_states_t states(int unsigned entry);
      yd_states_t result;
      for (int e = 0; e < NumEng; e++) result[e] = state[entry][e];
      return result;
    endfunction

    // Look a demand up, allocating on a miss. The states returned are the
    // ones the routing uses: the PC's own states on a hit, all UI on a miss.
    // The victim's states before allocation come back in victim_states.
    function void lookup(yd_pc_hash_t pc_hash, output int unsigned entry, output bit allocated,
                         output yd_states_t route_states, output yd_states_t victim_states);
      int hit;
      int unsigned set;
      int unsigned way;
      set = 32'(pc_hash[YD_ALLOC_SET_W-1:0]);
      hit = find(pc_hash);
      par_miss = 1'b0;

      // A failing entry is routed and rewritten as a miss allocation in place
      if (hit >= 0 && bad[hit]) begin
        entry = hit;
        allocated = 1'b1;
        victim_states = states(entry);
        for (int e = 0; e < NumEng; e++) state[entry][e] = YD_ST_UI;
        route_states = states(entry);
        bad[entry] = 1'b0;
        par_miss = 1'b1;
        parity.report(YD_PAR_ALLOC_STATE, set);
        touch(set, entry % 4);
        return;
      end
      if (hit >= 0) begin
        entry = hit;
        allocated = 1'b0;
        route_states = states(entry);
        victim_states = route_states;
        touch(set, entry % 4);
        return;
      end

      // Pick the lowest invalid way, else the least recent
      way = YD_ALLOC_WAYS;
      for (int w = YD_ALLOC_WAYS - 1; w >= 0; w--) begin
        if (!valid[set*4+w]) way = w;
      end
      if (way == YD_ALLOC_WAYS) begin
        for (int w = 0; w < YD_ALLOC_WAYS; w++) begin
          if (rank[set][w] == YD_ALLOC_WAYS - 1) way = w;
        end
      end
      entry = set * 4 + way;
      allocated = 1'b1;
      victim_states = states(entry);
      valid[entry] = 1'b1;
      bad[entry] = 1'b0;
      tag[entry] = pc_hash[YD_PC_HASH_W-1:YD_ALLOC_SET_W];
      for (int e = 0; e < NumEng; e++) state[entry][e] = YD_ST_UI;
      route_states = states(entry);
      touch(set, way);
    endfunction

    // Flush clear: every entry invalid with its states UI, ages kept
    function void flush();
      for (int i = 0; i < NumEntries; i++) begin
        valid[i] = 1'b0;
        bad[i] = 1'b0;
        for (int e = 0; e < NumEng; e++) state[i][e] = YD_ST_UI;
      end
    endfunction

    function void set_states(int unsigned entry, yd_states_t new_states);
      for (int e = 0; e < NumEng; e++) state[entry][e] = new_states[e];
    endfunction

    // An epoch result or dead reset written to the state copies. A word
    // written all UI sets the UI bit, so its flag never acts.
    function void write_states(int unsigned entry, yd_states_t new_states);
      bit flipped;
      set_states(entry, new_states);
      flipped = take_flip(YD_PAR_ALLOC_STATE);
      bad[entry] = flipped && !same_states(new_states, all_ui());
    endfunction

    function bit has_ia(int unsigned entry);
      for (int e = 0; e < NumEng; e++) begin
        if (is_ia(state[entry][e])) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Sample table and evaluation queue
  // ---------------------------------------------------------------------

  // Inputs of one sample table cycle
  typedef struct {
    bit demand_valid;
    int unsigned entry;
    yd_pc_hash_t pc_hash;
    bit has_ia;
    bit allocated;
    yd_pc_report_t filter;
    yd_pc_engine_report_t confirm;
    yd_pc_engine_report_t issue;
    bit pop;
  } yd_sample_in_t;

  // Results of one sample table cycle
  typedef struct {
    bit dead;
    bit closed;
    bit postponed;
    bit popped;
    yd_model_snap_t snap;
  } yd_sample_out_t;

  class yd_sample_model;
    yd_alloc_model alloc;
    int unsigned issued[NumEntries][NumEng];
    int unsigned confirmed[NumEntries][NumEng];
    int unsigned demand_count[NumEntries];
    int unsigned dead_count[NumEntries];
    bit filter_flag[NumEntries];
    bit exact[NumEntries];
    yd_model_snap_t queue[$];

    // State before the last step's dead reset
    bit undo_valid;
    int unsigned undo_entry;
    yd_model_snap_t undo_queue[$];
    int unsigned undo_issued[NumEng];
    int unsigned undo_confirmed[NumEng];
    int unsigned undo_demand_count;
    int unsigned undo_dead_count;
    bit undo_exact;

    // Demand state words written with a flipped parity bit, and the cycle of
    // each entry's latest demand write. A demand in the cycle after the write
    // takes the word from the forward register, which is not checked.
    yd_parity_model parity;
    bit state_bad[NumEntries];
    longint state_written[NumEntries];
    longint now;
    int unsigned par_state_restarts;

    // Count words: the report step of each entry's latest lane write, whether
    // it took a flip, the increments of that step, and a demand counter
    // restart due in a later step. A lane read two steps after the write, or
    // a snapshot three steps after it, finds the flipped word in its file.
    bit counts_bad[NumEntries];
    longint counts_written[NumEntries];
    int unsigned step_issued[NumEntries][NumEng];
    int unsigned step_confirmed[NumEntries][NumEng];
    longint restart_at[NumEntries];
    bit lane_failed[NumEntries];
    bit before_bad[NumEntries];
    longint before_written[NumEntries];
    int unsigned par_lane_restarts;
    int unsigned par_snapshot_restarts;

    // Queued snapshots dropped at the head, and the entry whose counts and
    // epoch restart after the demand of this step
    int unsigned par_heads_dropped;
    int queue_restart;

    function new(yd_alloc_model alloc_model);
      alloc = alloc_model;
      reset();
    endfunction

    function void clear_entry(int unsigned entry);
      for (int e = 0; e < NumEng; e++) begin
        issued[entry][e] = 0;
        confirmed[entry][e] = 0;
      end
      demand_count[entry] = 0;
      dead_count[entry] = 0;
      filter_flag[entry] = 1'b0;
      exact[entry] = 1'b1;
      clear_counts_word(entry);
      restart_at[entry] = -1;
    endfunction

    // A pending clear hides the stored count word; a lane write of this step
    // lands after the clear and keeps its flip
    function void clear_counts_word(int unsigned entry);
      if (counts_written[entry] != now) counts_bad[entry] = 1'b0;
    endfunction

    function void reset();
      now = 0;
      for (int i = 0; i < NumEntries; i++) begin
        counts_written[i] = -100;
        clear_entry(i);
        state_bad[i] = 1'b0;
        state_written[i] = -100;
        counts_bad[i] = 1'b0;
        lane_failed[i] = 1'b0;
      end
      queue.delete();
      undo_valid = 1'b0;
      par_state_restarts = 0;
      par_lane_restarts = 0;
      par_snapshot_restarts = 0;
      par_heads_dropped = 0;
      queue_restart = -1;
    endfunction

    function bit take_flip(yd_par_table_e table_id);
      if (parity == null) return 1'b0;
      return parity.take(table_id);
    endfunction

    // Bring back the state of the last step as if its dead reset had not fired
    function void undo_dead();
      if (!undo_valid) return;
      undo_valid = 1'b0;
      queue = undo_queue;
      for (int e = 0; e < NumEng; e++) begin
        issued[undo_entry][e] = undo_issued[e];
        confirmed[undo_entry][e] = undo_confirmed[e];
      end
      demand_count[undo_entry] = undo_demand_count;
      dead_count[undo_entry] = undo_dead_count;
      exact[undo_entry] = undo_exact;
    endfunction

    // Flush clear: demand and dead counters, filter flags and the evaluation
    // queue; the counts stay, because every later use follows an allocation
    function void flush();
      for (int i = 0; i < NumEntries; i++) begin
        demand_count[i] = 0;
        dead_count[i] = 0;
        filter_flag[i] = 1'b0;
        state_bad[i] = 1'b0;
      end
      queue.delete();
      undo_valid = 1'b0;
    endfunction

    function void drop_queued(int unsigned entry);
      for (int i = queue.size() - 1; i >= 0; i--) begin
        if (queue[i].entry == entry) queue.delete(i);
      end
    endfunction

    function void mark_inexact(int unsigned entry);
      exact[entry] = 1'b0;
    endfunction

    function void mark_all_inexact();
      for (int i = 0; i < NumEntries; i++) exact[i] = 1'b0;
      foreach (queue[i]) queue[i].exact = 1'b0;
    endfunction

    // Count one increment pair of an entry and engine, halving first on
    // overflow. The lane that counts it reads the entry's word and writes it
    // back in the next cycle; the first write of a step takes an armed flip.
    function void count(int unsigned entry, int unsigned engine, bit inc_issued, bit inc_confirmed);
      if (counts_written[entry] != now) begin
        before_bad[entry] = counts_bad[entry];
        before_written[entry] = counts_written[entry];
        for (int e = 0; e < NumEng; e++) begin
          step_issued[entry][e] = 0;
          step_confirmed[entry][e] = 0;
        end

        // A failing word restarts the counts from this step's increments and the epoch
        if (counts_bad[entry] && now - counts_written[entry] >= 2) begin
          for (int e = 0; e < NumEng; e++) begin
            issued[entry][e] = 0;
            confirmed[entry][e] = 0;
          end
          exact[entry] = 1'b1;
          restart_at[entry] = now + 1;
          lane_failed[entry] = 1'b1;
          par_lane_restarts++;
          parity.report(YD_PAR_SAMPLE_COUNTS, entry);
        end
        counts_written[entry] = now;
        counts_bad[entry] = take_flip(YD_PAR_SAMPLE_COUNTS);
      end
      if (inc_issued) step_issued[entry][engine]++;
      if (inc_confirmed) step_confirmed[entry][engine]++;
      if ((inc_issued && issued[entry][engine] == MaxCount) ||
          (inc_confirmed && confirmed[entry][engine] == MaxCount)) begin
        issued[entry][engine] >>= 1;
        confirmed[entry][engine] >>= 1;
      end
      if (inc_issued) issued[entry][engine]++;
      if (inc_confirmed) confirmed[entry][engine]++;
    endfunction

    // Lowest slot free at the start of the step
    function int unsigned free_slot();
      bit used[YD_EVAL_QUEUE_DEPTH];
      foreach (used[s]) used[s] = 1'b0;
      foreach (queue[i]) used[queue[i].slot] = 1'b1;
      for (int s = 0; s < YD_EVAL_QUEUE_DEPTH; s++) if (!used[s]) return s;
      return 0;
    endfunction

    // Head of the step, before it is offered. A failing row leaves unoffered,
    // unless the head was pushed into an emptied queue in the step before and
    // comes from the push register.
    function void head_check(longint step_cycle);
      yd_model_snap_t head;
      now = step_cycle;
      queue_restart = -1;
      if (queue.size() == 0 || !queue[0].bad) return;
      if (queue[0].from_push && now == queue[0].pushed + 1) return;
      head = queue.pop_front();
      par_heads_dropped++;
      parity.report(YD_PAR_SAMPLE_QUEUE, head.slot);
      if (head.owner_kept) queue_restart = int'(head.entry);
    endfunction

    // Counts and epoch of an entry restart after the demand of the step
    function void restart_counts(int unsigned entry);
      for (int e = 0; e < NumEng; e++) begin
        issued[entry][e] = counts_written[entry] == now ? step_issued[entry][e] : 0;
        confirmed[entry][e] = counts_written[entry] == now ? step_confirmed[entry][e] : 0;
      end
      demand_count[entry] = 0;
      exact[entry] = 1'b1;
      clear_counts_word(entry);
    endfunction

    // One cycle. Entries are found through the tags as they stand at the
    // start of the cycle, so call it before the cycle's allocation.
    function yd_sample_out_t step(yd_sample_in_t in, yd_cfg_t cfg);
      yd_sample_out_t out;
      out = step_body(in, cfg);
      if (queue_restart >= 0) restart_counts(32'(queue_restart));
      queue_restart = -1;
      foreach (lane_failed[i]) lane_failed[i] = 1'b0;
      return out;
    endfunction

    function yd_sample_out_t step_body(yd_sample_in_t in, yd_cfg_t cfg);
      yd_sample_out_t out;
      int unsigned start_size;
      int unsigned start_issued[NumEng];
      int unsigned start_confirmed[NumEng];
      bit inc_issued[NumEng];
      bit inc_confirmed[NumEng];
      int filter_entry;
      int issue_entry;
      int confirm_entry;
      bit state_fails;
      bit snap_fails;
      int unsigned slot;
      out.dead = 1'b0;
      out.closed = 1'b0;
      out.postponed = 1'b0;
      out.popped = 1'b0;
      out.snap.exact = 1'b0;
      start_size = queue.size();
      slot = free_slot();

      // Hand the oldest snapshot over
      if (in.pop && queue.size() != 0) begin
        out.snap   = queue.pop_front();
        out.popped = 1'b1;
      end

      // Clear on allocation, which also ends the claim of the entry's queued snapshots
      if (in.demand_valid && in.allocated) begin
        clear_entry(in.entry);
        foreach (queue[i]) if (queue[i].entry == in.entry) queue[i].owner_kept = 1'b0;
      end
      if (in.demand_valid) begin
        for (int e = 0; e < NumEng; e++) begin
          start_issued[e] = issued[in.entry][e];
          start_confirmed[e] = confirmed[in.entry][e];
          inc_issued[e] = 1'b0;
          inc_confirmed[e] = 1'b0;
        end
      end

      // Apply the reports
      filter_entry  = in.filter.valid ? alloc.find(in.filter.pc_hash) : -1;
      issue_entry   = in.issue.valid ? alloc.find(in.issue.pc_hash) : -1;
      confirm_entry = in.confirm.valid ? alloc.find(in.confirm.pc_hash) : -1;
      if (filter_entry >= 0) filter_flag[filter_entry] = 1'b1;
      if (issue_entry >= 0 && issue_entry == confirm_entry &&
          in.issue.engine == in.confirm.engine) begin
        count(issue_entry, 32'(in.issue.engine), 1'b1, 1'b1);
      end else begin
        if (issue_entry >= 0) count(issue_entry, 32'(in.issue.engine), 1'b1, 1'b0);
        if (confirm_entry >= 0) count(confirm_entry, 32'(in.confirm.engine), 1'b0, 1'b1);
      end
      if (in.demand_valid) begin
        for (int e = 0; e < NumEng; e++) begin
          inc_issued[e] = issue_entry == int'(in.entry) && int'(in.issue.engine) == e;
          inc_confirmed[e] = confirm_entry == int'(in.entry) && int'(in.confirm.engine) == e;
        end
      end
      if (!in.demand_valid) return out;

      // A restart of the epoch from a failing lane read of an earlier step
      if (restart_at[in.entry] >= 0 && now >= restart_at[in.entry]) demand_count[in.entry] = 0;
      restart_at[in.entry] = -1;

      // A failing demand state word reads as zero, takes no close and clears
      // the entry's counts as a close does
      state_fails = !in.allocated && state_bad[in.entry] && now - state_written[in.entry] >= 2;
      state_bad[in.entry] = 1'b0;
      if (state_fails) begin
        demand_count[in.entry] = 0;
        dead_count[in.entry] = 0;
        for (int e = 0; e < NumEng; e++) begin
          issued[in.entry][e] = 32'(inc_issued[e]);
          confirmed[in.entry][e] = 32'(inc_confirmed[e]);
        end
        exact[in.entry] = 1'b1;
        clear_counts_word(in.entry);
        par_state_restarts++;
        parity.report(YD_PAR_DEMAND_STATE, in.entry);
      end
      state_written[in.entry] = now;

      // A failing count word read for the snapshot: the demand counts from
      // zero, takes no close, and the counts clear as at a close. The
      // snapshot was read before a lane write of this step, and a lane that
      // failed on the entry in this step has already reported the table.
      if (counts_written[in.entry] == now) begin
        snap_fails = before_bad[in.entry] && now - before_written[in.entry] >= 3;
      end else begin
        snap_fails = counts_bad[in.entry] && now - counts_written[in.entry] >= 3;
      end
      snap_fails &= !in.allocated;
      if (snap_fails) begin
        demand_count[in.entry] = 0;
        for (int e = 0; e < NumEng; e++) begin
          issued[in.entry][e] = 32'(inc_issued[e]);
          confirmed[in.entry][e] = 32'(inc_confirmed[e]);
        end
        exact[in.entry] = 1'b1;
        clear_counts_word(in.entry);
        par_snapshot_restarts++;
        if (!lane_failed[in.entry]) parity.report(YD_PAR_SAMPLE_COUNTS, in.entry);
      end

      // Dead counter
      if (in.has_ia) begin
        if (filter_flag[in.entry]) begin
          dead_count[in.entry] = 0;
        end else begin
          if (dead_count[in.entry] < MaxCount) dead_count[in.entry]++;
          out.dead = dead_count[in.entry] >= cfg.dead_threshold;
        end
      end
      filter_flag[in.entry] = 1'b0;

      // Demand counter and epoch close
      if (demand_count[in.entry] < MaxCount) demand_count[in.entry]++;
      if (!state_fails && !snap_fails && demand_count[in.entry] >= cfg.epoch_len) begin
        if (start_size < YD_EVAL_QUEUE_DEPTH) begin
          yd_model_snap_t snap;
          snap.entry   = in.entry;
          snap.pc_hash = in.pc_hash;
          snap.exact   = exact[in.entry];
          snap.slot    = slot;
          snap.from_push = queue.size() == 0;
          snap.pushed  = now;
          snap.owner_kept = 1'b1;
          snap.bad     = take_flip(YD_PAR_SAMPLE_QUEUE);
          for (int e = 0; e < NumEng; e++) begin
            snap.issued[e] = start_issued[e];
            snap.confirmed[e] = start_confirmed[e];
            issued[in.entry][e] = 32'(inc_issued[e]);
            confirmed[in.entry][e] = 32'(inc_confirmed[e]);
          end
          queue.push_back(snap);
          demand_count[in.entry] = 0;
          exact[in.entry] = 1'b1;
          clear_counts_word(in.entry);
          out.closed = !out.dead;
        end else begin
          demand_count[in.entry] = 32'(cfg.epoch_len);
          out.postponed = !out.dead;
        end
      end

      // Dead reset clears the entry, its close and its queued snapshots.
      // The state without it is kept so that undo_dead() can bring it back.
      undo_valid = out.dead;
      if (out.dead) begin
        undo_entry = in.entry;
        undo_queue = queue;
        for (int e = 0; e < NumEng; e++) begin
          undo_issued[e] = issued[in.entry][e];
          undo_confirmed[e] = confirmed[in.entry][e];
        end
        undo_demand_count = demand_count[in.entry];
        undo_dead_count = dead_count[in.entry];
        undo_exact = exact[in.entry];
        clear_entry(in.entry);
        drop_queued(in.entry);

        // Same-cycle increments restart the cleared counts, as at a close
        for (int e = 0; e < NumEng; e++) begin
          issued[in.entry][e] = 32'(inc_issued[e]);
          confirmed[in.entry][e] = 32'(inc_confirmed[e]);
        end
      end

      // The demand writes its entry's state word
      state_bad[in.entry] = take_flip(YD_PAR_DEMAND_STATE);
      return out;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Stride engine
  // ---------------------------------------------------------------------

  class yd_stride_model;
    bit valid[StrideEntries];
    logic [31:0] tag[StrideEntries];
    logic [15:0] last[StrideEntries];
    int stride[StrideEntries];
    int unsigned confidence[StrideEntries];
    int unsigned generated[StrideEntries];

    // Generation buffer. jobs[0] is the job being pushed and counts its
    // candidates not yet registered; the registered candidate is out_cand.
    int unsigned jobs[$];
    yd_cand_t pending[$];
    bit out_valid;
    yd_cand_t out_cand;

    // Table writes: set by each training that writes its entry, counted for taken trainings
    bit wrote;
    longint unsigned writes;

    // Page cut of the latest training
    int unsigned cut;

    // Entries whose table write took a flip. For each job: whether its write
    // into the wait file took one, its slot and the cycle of its push. The
    // wait tail moves only on writes into the file. A trial leaves all of
    // them alone.
    yd_parity_model parity;
    bit bad[StrideEntries];
    bit job_bad[$];
    int unsigned job_slot[$];
    longint unsigned job_pushed[$];
    int unsigned wait_tail;
    longint unsigned now;
    bit trying;
    bit head_started;
    int unsigned par_jobs_dropped;

    function new();
      reset();
    endfunction

    function void reset();
      wrote  = 1'b0;
      writes = 0;
      cut = 0;
      trying = 1'b0;
      head_started = 1'b0;
      wait_tail = 0;
      now = 0;
      par_jobs_dropped = 0;
      job_bad.delete();
      job_slot.delete();
      job_pushed.delete();
      for (int i = 0; i < StrideEntries; i++) begin
        bad[i] = 1'b0;
        valid[i] = 1'b0;
        tag[i] = '0;
        last[i] = '0;
        stride[i] = 0;
        confidence[i] = 0;
        generated[i] = 0;
      end
      jobs.delete();
      pending.delete();
      out_valid = 1'b0;
      out_cand  = '0;
    endfunction

    function void flush();
      foreach (valid[i]) begin
        valid[i] = 1'b0;
        bad[i] = 1'b0;
      end
    endfunction

    function bit take_flip(yd_par_table_e table_id);
      if (parity == null || trying) return 1'b0;
      return parity.take(table_id);
    endfunction

    // Candidates a demand would push if it trained now; the table is left alone
    function int unsigned trial(yd_demand_t demand, int unsigned degree, yd_level_t level);
      int unsigned index;
      bit saved_valid;
      logic [31:0] saved_tag;
      logic [15:0] saved_last;
      int saved_stride;
      int unsigned saved_confidence;
      int unsigned saved_generated;
      int unsigned saved_cut;
      bit saved_bad;
      yd_cand_t cands[$];
      index = 32'(demand.pc_hash[6:0]);
      saved_cut = cut;
      saved_valid = valid[index];
      saved_tag = tag[index];
      saved_last = last[index];
      saved_stride = stride[index];
      saved_confidence = confidence[index];
      saved_generated = generated[index];
      saved_bad = bad[index];
      trying = 1'b1;
      train(demand, degree, level, cands);
      trying = 1'b0;
      bad[index] = saved_bad;
      valid[index] = saved_valid;
      tag[index] = saved_tag;
      last[index] = saved_last;
      stride[index] = saved_stride;
      confidence[index] = saved_confidence;
      generated[index] = saved_generated;
      cut = saved_cut;
      return cands.size();
    endfunction

    // The head leaves unloaded at the end of this cycle: it was read from the
    // wait file and fails. A job popped in the cycle after its push comes from
    // the bypass register and is not checked.
    function bit head_fails();
      return jobs.size() != 0 && !head_started && job_bad[0] && job_pushed[0] + 1 != now;
    endfunction

    // Drop rule at the start of a routed demand's n+2 cycle. A failing head
    // leaves the buffer in its cycle, so it never drops a training.
    function bit drop_rule(int unsigned pushes);
      if (head_fails()) return 1'b0;
      return pushes != 0 && jobs.size() == StrideJobs && jobs[0] >= 2;
    endfunction

    function bit would_drop(yd_demand_t demand, int unsigned degree, yd_level_t level);
      return drop_rule(trial(demand, degree, level));
    endfunction

    // Train a routed demand and queue its job, unless the job is dropped
    function void take(yd_demand_t demand, int unsigned degree, yd_level_t level,
                       ref yd_cand_t cands[$], input bit dropped = 1'b0);
      bit queued;
      bit flipped;
      cands.delete();
      train(demand, degree, level, cands, dropped);
      if (wrote) begin
        writes++;
        bad[32'(demand.pc_hash[6:0])] = take_flip(YD_PAR_STRIDE_TABLE);
      end
      if (cands.size() == 0) return;

      // Only a job that waits behind another is written into the wait file.
      // One that finds no job waiting and the output empty or on its last
      // candidate is loaded straight into the output.
      queued = head_started || jobs.size() != 0;
      flipped = 1'b0;
      if (queued) begin
        flipped = take_flip(YD_PAR_STRIDE_WAIT);
        job_slot.push_back(wait_tail);
        wait_tail = (wait_tail + 1) % StrideJobs;
      end else begin
        job_slot.push_back(0);
      end
      jobs.push_back(cands.size());
      job_bad.push_back(flipped);
      job_pushed.push_back(now);
      foreach (cands[i]) pending.push_back(cands[i]);
    endfunction

    function void pop_job();
      void'(jobs.pop_front());
      void'(job_bad.pop_front());
      void'(job_slot.pop_front());
      void'(job_pushed.pop_front());
    endfunction

    // Register the next candidate at the end of the cycle
    function void end_cycle();

      // Drop a failing head unloaded, which leaves the output empty for a cycle
      if (head_fails()) begin
        parity.report(YD_PAR_STRIDE_WAIT, job_slot[0]);
        par_jobs_dropped++;
        repeat (jobs[0]) void'(pending.pop_front());
        pop_job();
        out_valid = 1'b0;
        now++;
        return;
      end

      // Push the next candidate
      out_valid = jobs.size() != 0;
      if (out_valid) begin
        out_cand = pending.pop_front();
        head_started = 1'b1;
        jobs[0]--;
        if (jobs[0] == 0) begin
          head_started = 1'b0;
          pop_job();
        end
      end
      now++;
    endfunction

    // Candidates still to come, the registered one included
    function int unsigned outstanding();
      return pending.size() + 32'(out_valid);
    endfunction

    // Train on one routed demand and append its candidates in order. A dropped
    // job generates nothing and leaves the generated count at the base.
    function void train(yd_demand_t demand, int unsigned degree, yd_level_t level,
                        ref yd_cand_t cands[$], input bit dropped = 1'b0);
      int unsigned index;
      logic signed [15:0] delta16;
      int delta;
      int unsigned base;
      int unsigned reach;
      int unsigned covered;
      yd_cand_t cand;
      index = 32'(demand.pc_hash[6:0]);
      wrote = 1'b1;
      cut = 0;

      // A failing valid entry is taken as invalid, and the training claims it
      if (valid[index] && bad[index]) begin
        valid[index] = 1'b0;
        bad[index] = 1'b0;
        if (!trying) parity.report(YD_PAR_STRIDE_TABLE, index);
      end

      // Miss: claim the entry
      if (!valid[index] || tag[index] != demand.pc[31:0]) begin
        valid[index] = 1'b1;
        tag[index] = demand.pc[31:0];
        last[index] = demand.line[15:0];
        stride[index] = 0;
        confidence[index] = 0;
        generated[index] = 0;
        return;
      end

      // Hit: update stride and confidence
      delta16 = demand.line[15:0] - last[index];
      delta   = int'(delta16);
      if (delta == 0) begin
        wrote = 1'b0;
        return;
      end
      if (delta == stride[index]) begin
        if (confidence[index] < 3) confidence[index]++;
        if (generated[index] > 0) generated[index]--;
      end else begin
        generated[index] = 0;
        if (confidence[index] >= 2) begin
          confidence[index]--;
        end else if (delta >= -32 && delta <= 32) begin
          stride[index] = delta;
          confidence[index] = 1;
        end else begin
          stride[index] = 0;
          confidence[index] = 0;
        end
      end
      last[index] = demand.line[15:0];
      if (confidence[index] < 2 || stride[index] == 0) return;

      // Reach: the largest j up to the degree whose line stays in the trigger's page
      base  = generated[index];
      if (dropped) return;
      reach = 0;
      for (int unsigned j = 1; j <= degree; j++) begin
        if (same_page(add_offset(demand.line, longint'(j) * stride[index]), demand.line,
                      demand.huge)) begin
          reach = j;
        end
      end

      // Generate from the base up to the reach, nearest first
      for (int unsigned j = base + 1; j <= reach; j++) begin
        cand.trigger = demand.line;
        cand.offset = yd_offset_t'(int'(j) * stride[index]);
        cand.huge = demand.huge;
        cand.engine = YD_ENG_STRIDE;
        cand.pc_hash = demand.pc_hash;
        cand.level = level;
        cands.push_back(cand);
      end
      covered = reach > base ? reach : base;
      generated[index] = covered;
      cut = degree > covered ? degree - covered : 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Candidate merge
  // ---------------------------------------------------------------------

  // The merge keeps the page offset bits of the sum and the trigger's bits above them
  function automatic yd_line_t cand_line(yd_cand_t cand);
    yd_line_t sum;
    yd_line_t offset_mask;
    sum = add_offset(cand.trigger, longint'(cand.offset));
    offset_mask = (yd_line_t'(1) << page_bits(cand.huge)) - 1;
    return (cand.trigger & ~offset_mask) | (sum & offset_mask);
  endfunction

  // Engines keep their candidates where the merge relies on it: stream and stride
  // in the trigger's page, spatial in its 2 KB region, temporal on the trigger itself
  function automatic bit cand_in_place(yd_cand_t cand);
    yd_line_t line;
    line = add_offset(cand.trigger, longint'(cand.offset));
    case (cand.engine)
      YD_ENG_SPATIAL: return (line >> SpatialRegionBits) ==
          (cand.trigger >> SpatialRegionBits) && same_page(line, cand.trigger, cand.huge);
      YD_ENG_TEMPORAL: return cand.offset == '0;
      default: return same_page(line, cand.trigger, cand.huge);
    endcase
  endfunction

  class yd_merge_model;
    yd_filter_req_t fifo[NumEng][$];
    int unsigned last_grant;

    function new();
      reset();
    endfunction

    function void reset();
      for (int e = 0; e < NumEng; e++) fifo[e].delete();
      last_grant = 0;
    endfunction

    function yd_filter_req_t request(yd_cand_t cand);
      yd_filter_req_t req;
      req.line = cand_line(cand);
      req.engine = cand.engine;
      req.pc_hash = cand.pc_hash;
      req.level = cand.level;
      return req;
    endfunction

    // Highest level first, then the first engine after the last one picked
    function bit pick(output yd_filter_req_t req);
      int best;
      int best_level;
      best = -1;
      best_level = -1;
      req = '0;
      for (int step = 1; step <= NumEng; step++) begin
        int unsigned e;
        e = (last_grant + step) % NumEng;
        if (fifo[e].size() != 0 && int'(fifo[e][0].level) > best_level) begin
          best = e;
          best_level = 32'(fifo[e][0].level);
        end
      end
      if (best < 0) return 1'b0;
      req = fifo[best].pop_front();
      last_grant = best;
      return 1'b1;
    endfunction

    // One cycle: the arriving candidate, then the pick. A candidate that
    // finds its FIFO full gets in only if that FIFO's head is picked in the
    // same cycle.
    function bit step(bit cand_valid, yd_cand_t cand, output yd_merge_kind_e kind,
                      output yd_filter_req_t req);
      yd_filter_req_t arriving;
      bit held;
      bit picked;
      kind = MERGE_IDLE;
      held = 1'b0;
      arriving = request(cand);
      if (cand_valid) begin
        if (fifo[cand.engine].size() < YD_CAND_FIFO_DEPTH) begin
          fifo[cand.engine].push_back(arriving);
          kind = MERGE_PUSHED;
        end else begin
          held = 1'b1;
        end
      end
      picked = pick(req);
      if (held) begin
        if (picked && req.engine == cand.engine) begin
          fifo[cand.engine].push_back(arriving);
          kind = MERGE_PUSHED;
        end else begin
          kind = MERGE_FIFO_DROP;
        end
      end
      return picked;
    endfunction

    // One cycle with a push from every engine: arrivals, the pick, then the
    // arrivals that found their FIFO full and got in behind a picked head
    function bit step_all(bit cand_valid[NumEng], yd_cand_t cand[NumEng],
                          output yd_merge_kind_e kind[NumEng], output yd_filter_req_t req);
      yd_filter_req_t arriving[NumEng];
      bit held[NumEng];
      bit picked;
      for (int e = 0; e < NumEng; e++) begin
        kind[e] = MERGE_IDLE;
        held[e] = 1'b0;
        arriving[e] = request(cand[e]);
        if (!cand_valid[e]) continue;
        if (fifo[e].size() < YD_CAND_FIFO_DEPTH) begin
          fifo[e].push_back(arriving[e]);
          kind[e] = MERGE_PUSHED;
        end else begin
          held[e] = 1'b1;
        end
      end
      picked = pick(req);
      for (int e = 0; e < NumEng; e++) begin
        if (!held[e]) continue;
        if (picked && int'(last_grant) == e) begin
          fifo[e].push_back(arriving[e]);
          kind[e] = MERGE_PUSHED;
        end else begin
          kind[e] = MERGE_FIFO_DROP;
        end
      end
      return picked;
    endfunction

    function bit empty();
      for (int e = 0; e < NumEng; e++) begin
        if (fifo[e].size() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Sandbox
  // ---------------------------------------------------------------------

  class yd_sandbox_model;
    bit valid[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    bit used[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    bit pinned[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    logic [YD_SB_TAG_W-1:0] tag[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    yd_pc_hash_t pc_hash[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    yd_engine_e engine[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    // tree bits: [0] root, 1 points at ways 2-3; [1] ways 0-1, 1 points at
    // way 1; [2] ways 2-3, 1 points at way 3
    bit [2:0] plru[YD_SB_BANKS][YD_SB_SETS];
    // line identity {bank, set, tag} replaced by the latest insert
    bit evicted_valid;
    bit [39:0] evicted_key;
    bit met_drop;

    // Words written with a flipped parity bit: the filter and confirmation
    // copies of each way, and the trees
    yd_parity_model parity;
    bit way_bad[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    bit confirm_bad[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    bit tree_bad[YD_SB_BANKS][YD_SB_SETS];
    bit filter_reported;

    // Cycle of each insert, because a compare that takes the word from the
    // insert register sees no error
    longint cycle;
    longint inserted_at[YD_SB_BANKS][YD_SB_SETS][YD_SB_WAYS];
    longint tree_written_at[YD_SB_BANKS][YD_SB_SETS];
    bit tree_rule;
    int tree_rule_way;
    int tree_choice_way;
    int unsigned tree_pinned_drops;

    // Take a flip only when a parity model is attached. The unit test of the
    // model builds this class alone, without one.
    function bit take_flip(yd_par_table_e table_id);
      if (parity == null) return 1'b0;
      return parity.take(table_id);
    endfunction

    function new();
      reset();
    endfunction

    function void reset();
      tree_rule = 1'b0;
      tree_rule_way = -1;
      tree_choice_way = -1;
      filter_reported = 1'b0;
      cycle = 0;
      tree_pinned_drops = 0;
      for (int b = 0; b < YD_SB_BANKS; b++) begin
        for (int s = 0; s < YD_SB_SETS; s++) begin
          plru[b][s] = '0;
          tree_bad[b][s] = 1'b0;
          tree_written_at[b][s] = -2;
          for (int w = 0; w < YD_SB_WAYS; w++) begin
            way_bad[b][s][w] = 1'b0;
            confirm_bad[b][s][w] = 1'b0;
            inserted_at[b][s][w] = -2;
            valid[b][s][w] = 1'b0;
            used[b][s][w] = 1'b0;
            pinned[b][s][w] = 1'b0;
            tag[b][s][w] = '0;
            pc_hash[b][s][w] = '0;
            engine[b][s][w] = YD_ENG_STREAM;
          end
        end
      end
    endfunction

    // Point the tree away from a way
    function void touch(int unsigned bank, int unsigned set, int unsigned way);
      plru[bank][set][0] = way < 2;
      if (way < 2) plru[bank][set][1] = way == 0;
      else plru[bank][set][2] = way == 2;
    endfunction

    // Tree choice; a pinned side is skipped for the other one
    function int victim(int unsigned bank, int unsigned set);
      bit left_free;
      bit right_free;
      bit go_right;
      int unsigned base;
      bit pick_high;
      left_free  = !pinned[bank][set][0] || !pinned[bank][set][1];
      right_free = !pinned[bank][set][2] || !pinned[bank][set][3];
      if (!left_free && !right_free) return -1;
      go_right = plru[bank][set][0];
      if (go_right && !right_free) go_right = 1'b0;
      if (!go_right && !left_free) go_right = 1'b1;
      base = go_right ? 2 : 0;
      pick_high = go_right ? plru[bank][set][2] : plru[bank][set][1];
      if (pinned[bank][set][base+pick_high]) pick_high = !pick_high;
      return base + pick_high;
    endfunction

    // drop_armed and drop_loc give the queue drop that a push in this cycle
    // makes. A candidate of the dropped line sees that way invalid, which is
    // invalidated before its victim choice (met_drop). Any other candidate sees
    // it valid and pinned, and a survivor then invalidates it after its insert.
    function yd_filter_kind_e filter(yd_filter_req_t req, output yd_sb_loc_t loc,
                                     input bit drop_armed = 1'b0,
                                     input yd_sb_loc_t drop_loc = '0);
      int unsigned bank;
      int unsigned set;
      int way;
      logic [YD_SB_TAG_W-1:0] line_tag;
      bank = 32'(req.line[0]);
      set = 32'(req.line[5:1]);
      line_tag = model_sb_tag(req.line);
      loc = '0;
      evicted_valid = 1'b0;
      evicted_key = '0;
      met_drop = 1'b0;
      tree_rule = 1'b0;
      filter_reported = 1'b0;

      // A failing valid way counts as a hit, and an unpinned one is invalidated
      if (failing_ways(bank, set)) return FILTER_DUP;
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (valid[bank][set][w] && tag[bank][set][w] == line_tag) begin
          if (!(drop_armed && 32'(drop_loc.bank) == bank && 32'(drop_loc.set) == set &&
                int'(drop_loc.way) == w)) begin
            return FILTER_DUP;
          end
          met_drop = 1'b1;
        end
      end
      if (met_drop) invalidate(drop_loc);

      // Victim: lowest invalid way, else the tree choice among unpinned ways.
      // A failing tree reads as zero, which gives the first unpinned way, and
      // the insert rewrites it. With every way pinned the candidate is dropped
      // and the tree is left failing for its next read.
      way = -1;
      for (int w = YD_SB_WAYS - 1; w >= 0; w--) begin
        if (!valid[bank][set][w]) way = w;
      end
      if (way < 0 && tree_bad[bank][set] && tree_written_at[bank][set] != cycle - 1) begin
        tree_rule = 1'b1;
        tree_choice_way = victim(bank, set);
        for (int w = YD_SB_WAYS - 1; w >= 0; w--) begin
          if (!pinned[bank][set][w]) way = w;
        end
        tree_rule_way = way;
        if (way >= 0) begin
          plru[bank][set] = '0;
          tree_bad[bank][set] = 1'b0;
          parity.report(YD_PAR_SANDBOX_PLRU, bank * YD_SB_SETS + set);
        end else begin
          tree_pinned_drops++;
        end
      end else if (way < 0) begin
        way = victim(bank, set);
      end
      if (way < 0) return FILTER_PINNED;

      if (valid[bank][set][way]) begin
        evicted_valid = 1'b1;
        evicted_key   = {1'(bank), 5'(set), tag[bank][set][way]};
      end
      valid[bank][set][way] = 1'b1;
      used[bank][set][way] = 1'b0;
      pinned[bank][set][way] = 1'b1;
      tag[bank][set][way] = line_tag;
      pc_hash[bank][set][way] = req.pc_hash;
      engine[bank][set][way] = req.engine;
      touch(bank, set, way);
      way_bad[bank][set][way] = take_flip(YD_PAR_SANDBOX_WAYS);
      confirm_bad[bank][set][way] = way_bad[bank][set][way];
      tree_bad[bank][set] = take_flip(YD_PAR_SANDBOX_PLRU);
      inserted_at[bank][set][way] = cycle;
      tree_written_at[bank][set] = cycle;
      loc.bank = 1'(bank);
      loc.set  = 5'(set);
      loc.way  = 2'(way);

      // The push drops the oldest queue entry
      if (drop_armed && !met_drop) invalidate(drop_loc);
      return FILTER_PASS;
    endfunction

    function yd_confirm_kind_e confirm(yd_line_t line, yd_pc_hash_t demand_hash,
                                       output yd_engine_e hit_engine);
      int unsigned bank;
      int unsigned set;
      logic [YD_SB_TAG_W-1:0] line_tag;
      bank = 32'(line[0]);
      set = 32'(line[5:1]);
      line_tag = model_sb_tag(line);
      hit_engine = YD_ENG_STREAM;

      // A fresh way whose confirmation copy fails is a miss, pinned or not.
      // It is marked used and reported, unless the filter reported in this
      // cycle, which leaves it for a later read.
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (confirm_failing(bank, set, w)) begin
          if (!filter_reported) begin
            used[bank][set][w] = 1'b1;
            confirm_bad[bank][set][w] = 1'b0;
            parity.report(YD_PAR_SANDBOX_WAYS, bank * YD_SB_SETS + set);
          end
          continue;
        end
        if (valid[bank][set][w] && !used[bank][set][w] && tag[bank][set][w] == line_tag &&
            pc_hash[bank][set][w] == demand_hash) begin
          used[bank][set][w] = 1'b1;
          hit_engine = engine[bank][set][w];
          return pinned[bank][set][w] ? CONFIRM_PINNED : CONFIRM_COUNTED;
        end
      end
      return CONFIRM_MISS;
    endfunction

    function void unpin(yd_sb_loc_t loc);
      pinned[loc.bank][loc.set][loc.way] = 1'b0;
    endfunction

    function void invalidate(yd_sb_loc_t loc);
      valid[loc.bank][loc.set][loc.way]  = 1'b0;
      pinned[loc.bank][loc.set][loc.way] = 1'b0;
      way_bad[loc.bank][loc.set][loc.way] = 1'b0;
      confirm_bad[loc.bank][loc.set][loc.way] = 1'b0;
    endfunction

    // A stored bit of one copy of a way flipped by the testbench acts as a
    // flipped write of that copy. The filter copy is held while the way is
    // valid, the confirmation copy while it is also fresh.
    function void upset_way(int unsigned bank, int unsigned set, int unsigned way,
                            bit confirm_copy);
      if (!valid[bank][set][way]) return;
      if (!confirm_copy) way_bad[bank][set][way] = 1'b1;
      else if (!used[bank][set][way]) confirm_bad[bank][set][way] = 1'b1;
    endfunction

    // The confirmation copy acts while the way is fresh, and an insert of
    // this cycle or the last one comes from the insert register
    function bit confirm_failing(int unsigned bank, int unsigned set, int unsigned way);
      return valid[bank][set][way] && !used[bank][set][way] && confirm_bad[bank][set][way] &&
          inserted_at[bank][set][way] < cycle - 1;
    endfunction

    // Filter read of a set: tells whether a valid way fails, and invalidates
    // and reports the unpinned ones. A pinned failing way stays valid until
    // its queue entry leaves and is handled by the first read after that.
    // The insert of the last cycle comes from the insert register.
    function bit failing_ways(int unsigned bank, int unsigned set);
      bit seen;
      seen = 1'b0;
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (!valid[bank][set][w] || !way_bad[bank][set][w]) continue;
        if (inserted_at[bank][set][w] == cycle - 1) continue;
        seen = 1'b1;
        if (!pinned[bank][set][w]) begin
          valid[bank][set][w] = 1'b0;
          way_bad[bank][set][w] = 1'b0;
          confirm_bad[bank][set][w] = 1'b0;
          filter_reported = 1'b1;
          parity.report(YD_PAR_SANDBOX_WAYS, bank * YD_SB_SETS + set);
        end
      end
      return seen;
    endfunction

    function bit resident_pinned(yd_line_t line);
      int unsigned bank;
      int unsigned set;
      bank = 32'(line[0]);
      set  = 32'(line[5:1]);
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (valid[bank][set][w] && tag[bank][set][w] == model_sb_tag(line)) begin
          return pinned[bank][set][w];
        end
      end
      return 1'b0;
    endfunction

    function bit resident(yd_line_t line);
      int unsigned bank;
      int unsigned set;
      bank = 32'(line[0]);
      set  = 32'(line[5:1]);
      for (int w = 0; w < YD_SB_WAYS; w++) begin
        if (valid[bank][set][w] && tag[bank][set][w] == model_sb_tag(line)) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Prefetch queue, stepped once a cycle
  // ---------------------------------------------------------------------

  class yd_queue_model;
    yd_queue_entry_t entries[$];
    bit out_valid;
    yd_queue_entry_t out_entry;
    yd_fill_e out_fill;

    // Payload slot of each entry, and the entries whose payload write took a flip
    yd_parity_model parity;
    int unsigned slot[$];
    bit bad[$];
    bit slot_used[YD_QUEUE_DEPTH];
    bit par_dropped_valid;
    yd_queue_entry_t par_dropped;
    yd_line_t par_dropped_lines[$];

    // Take a flip only when a parity model is attached. The unit test of the
    // model builds this class alone, without one.
    function bit take_flip(yd_par_table_e table_id);
      if (parity == null) return 1'b0;
      return parity.take(table_id);
    endfunction

    function new();
      reset();
    endfunction

    function void reset();
      par_dropped_lines.delete();
      entries.delete();
      out_valid = 1'b0;
      out_entry = '0;
      out_fill  = YD_FILL_L2;
      slot.delete();
      bad.delete();
      foreach (slot_used[i]) slot_used[i] = 1'b0;
      par_dropped_valid = 1'b0;
      par_dropped = '0;
    endfunction

    function void remove(int index);
      slot_used[slot[index]] = 1'b0;
      entries.delete(index);
      slot.delete(index);
      bad.delete(index);
    endfunction

    // A stored bit of a payload slot flipped by the testbench acts as a
    // flipped write of the waiting entry that the slot holds. The entry is
    // taken by the slot when its line and PC hash match the flipped word,
    // else by that line and PC hash alone. Returns the model's slot of the
    // entry, or -1 when no waiting entry holds the word.
    function int upset(int unsigned index, yd_line_t line, yd_pc_hash_t pc_hash);
      foreach (entries[i]) begin
        if (slot[i] == index && entries[i].line == line && entries[i].pc_hash == pc_hash) begin
          bad[i] = 1'b1;
          return int'(index);
        end
      end
      foreach (entries[i]) begin
        if (entries[i].line == line && entries[i].pc_hash == pc_hash) begin
          bad[i] = 1'b1;
          return int'(slot[i]);
        end
      end
      return -1;
    endfunction

    // A push in this cycle would drop the oldest entry: the queue still
    // holds its full depth after the output register's load
    function bit push_drops(bit accepted);
      int unsigned staying;
      staying = entries.size();
      if ((!out_valid || accepted) && staying != 0) staying--;
      return staying >= YD_QUEUE_DEPTH;
    endfunction

    // One cycle: the handshake seen this cycle, the output register load,
    // then the push at the end of the cycle. Returns 1 when a push dropped
    // the oldest entry, which comes back in dropped.
    function bit cycle(bit accepted, bit push_valid, yd_queue_entry_t push, bit llc,
                       output yd_queue_entry_t dropped);
      bit drop;
      int unsigned free_slot;
      drop = 1'b0;
      dropped = '0;
      par_dropped_valid = 1'b0;
      if (accepted) out_valid = 1'b0;

      // Load the oldest entry of the highest level. An entry whose payload
      // fails is dropped instead, and the output register stays empty.
      if (!out_valid && entries.size() != 0) begin
        int best;
        best = 0;
        for (int i = 1; i < entries.size(); i++) begin
          if (entries[i].level > entries[best].level) best = i;
        end
        if (bad[best]) begin
          par_dropped_valid = 1'b1;
          par_dropped = entries[best];
          par_dropped_lines.push_back(entries[best].line);
          parity.report(YD_PAR_QUEUE_PAYLOAD, slot[best]);
        end else begin
          out_entry = entries[best];
          out_fill  = llc ? YD_FILL_LLC : YD_FILL_L2;
          out_valid = 1'b1;
        end
        remove(best);
      end

      // Write the survivor, dropping the oldest when full, into the lowest free slot
      if (push_valid) begin
        if (entries.size() >= YD_QUEUE_DEPTH) begin
          dropped = entries[0];
          remove(0);
          drop = 1'b1;
        end
        free_slot = YD_QUEUE_DEPTH;
        for (int i = YD_QUEUE_DEPTH - 1; i >= 0; i--) if (!slot_used[i]) free_slot = i;
        slot_used[free_slot] = 1'b1;
        entries.push_back(push);
        slot.push_back(free_slot);
        bad.push_back(take_flip(YD_PAR_QUEUE_PAYLOAD));
      end
      return drop;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Whole block, stepped once a cycle in phases
  // ---------------------------------------------------------------------

  // Demand looked up in n+1, routed in n+2
  typedef struct {
    bit valid;
    yd_demand_t demand;
    int unsigned entry;
    bit allocated;
    bit has_ia;
    yd_route_t route;
    yd_states_t victim_states;
  } yd_lookup_t;

  // Sandbox and queue work of one cycle
  typedef struct {
    bit filtered;
    yd_filter_req_t filter_req;
    yd_filter_kind_e filter_kind;
    yd_sb_loc_t loc;
    bit evicted_valid;
    bit [39:0] evicted_key;
    bit met_drop;
    bit drop_armed;
    yd_sb_loc_t drop_loc;
    bit confirm_valid;
    yd_confirm_kind_e confirm_kind;
    yd_pc_report_t filter_report;
    bit accepted;
    yd_queue_entry_t issued;
    yd_pc_engine_report_t issue_report;
    bit dropped_valid;
    yd_queue_entry_t dropped;
    bit par_dropped_valid;
    yd_queue_entry_t par_dropped;
  } yd_sandbox_step_t;

  function automatic yd_lookup_t no_lookup();
    yd_lookup_t result;
    result.valid = 1'b0;
    result.demand = '0;
    result.entry = 0;
    result.allocated = 1'b0;
    result.has_ia = 1'b0;
    result.route = '0;
    result.victim_states = all_ui();
    return result;
  endfunction

  function automatic yd_sandbox_step_t no_sandbox_step();
    yd_sandbox_step_t result;
    result.filtered = 1'b0;
    result.filter_req = '0;
    result.filter_kind = FILTER_PASS;
    result.loc = '0;
    result.evicted_valid = 1'b0;
    result.evicted_key = '0;
    result.met_drop = 1'b0;
    result.drop_armed = 1'b0;
    result.drop_loc = '0;
    result.confirm_valid = 1'b0;
    result.confirm_kind = CONFIRM_MISS;
    result.filter_report = '0;
    result.accepted = 1'b0;
    result.issued = '0;
    result.issue_report = '0;
    result.dropped_valid = 1'b0;
    result.dropped = '0;
    result.par_dropped_valid = 1'b0;
    result.par_dropped = '0;
    return result;
  endfunction

  function automatic bit [39:0] sandbox_key(yd_line_t line);
    return {line[0], line[5:1], model_sb_tag(line)};
  endfunction

  // Engine models kept in files of their own
  `include "yd_model_stream.svh"
  `include "yd_model_spatial.svh"
  `include "yd_model_temporal.svh"

  // ---------------------------------------------------------------------
  // Throttle
  // ---------------------------------------------------------------------

  // The cap moves at the end of the cycle whose issue closes a window, after
  // the feedback of that cycle is counted
  class yd_throttle_model;
    int unsigned cap[NumEng];
    int unsigned issued[NumEng];
    int unsigned unused[NumEng];
    int unsigned late[NumEng];

    function new();
      reset();
    endfunction

    function void reset();
      for (int e = 0; e < NumEng; e++) begin
        cap[e] = YD_MAX_DEGREE;
        issued[e] = 0;
        unused[e] = 0;
        late[e] = 0;
      end
    endfunction

    function void step(yd_cfg_t cfg, bit issue_valid, yd_engine_e issue_engine,
                       yd_feedback_t fb_unused, yd_feedback_t fb_late);
      int unsigned limit;

      // A window of zero turns the throttle off
      if (cfg.throttle_window == 0) begin
        reset();
        return;
      end
      if (fb_unused.valid && unused[fb_unused.engine] < 255) unused[fb_unused.engine]++;
      if (fb_late.valid && late[fb_late.engine] < 255) late[fb_late.engine]++;
      if (!issue_valid) return;
      issued[issue_engine]++;
      if (issued[issue_engine] < 32'(cfg.throttle_window)) return;
      // Compare with the window setting, which can be below the count after a write
      limit = 32'(cfg.throttle_unused) * 32'(cfg.throttle_window);
      if (256 * unused[issue_engine] > limit) begin
        if (cap[issue_engine] > 1) cap[issue_engine]--;
      end else if (512 * unused[issue_engine] < limit) begin
        if (cap[issue_engine] < YD_MAX_DEGREE) cap[issue_engine]++;
      end
      issued[issue_engine] = 0;
      unused[issue_engine] = 0;
      late[issue_engine] = 0;
    endfunction
  endclass

  // A cycle is stepped in this order: sandbox_compare, issue (after the
  // caller has checked the issue port against the output register as it
  // stood at the start of the cycle), sample, lookup, the state updates,
  // stride, merge, end_cycle. The caller passes in what it observed where a
  // rule follows the design (routed demands, the training drop, state updates).
  class yd_pf_model;
    yd_cfg_t cfg;
    yd_intake_model intake;
    yd_alloc_model alloc;
    yd_sample_model sample;
    yd_stride_model stride;
    yd_stream_model stream;
    yd_spatial_model spatial;
    yd_merge_model merge;
    yd_sandbox_model sandbox;
    yd_queue_model queue;
    yd_throttle_model throttle;
    yd_parity_model parity;

    // Degree caps the routing uses: the throttle model's, or the design's
    // when follow_caps is set
    bit follow_caps;
    int unsigned caps_in[NumEng];

    // Flush state as the design's controller drives it
    bit flush_active;

    longint cycle;
    yd_obs_t obs_q;
    logic [YD_CONGESTION_W-1:0] congestion_q;
    yd_lookup_t lookup_q;
    yd_lookup_t lookup_d;
    bit pick_valid_q;
    yd_filter_req_t pick_q;
    int unsigned page_cut_d[NumEng];
    int unsigned page_cut_q[NumEng];
    yd_pc_engine_report_t confirm_q;
    yd_pc_engine_report_t confirm_d;
    yd_sandbox_step_t now;

    // Evaluator: snap_ready is low up to and including busy_until
    longint eval_busy_until;
    int unsigned eval_entry;

    function new();
      intake  = new();
      alloc   = new();
      sample  = new(alloc);
      stride  = new();
      stream  = new();
      spatial = new();
      merge   = new();
      sandbox = new();
      queue   = new();
      throttle = new();
      parity  = new();
      alloc.parity = parity;
      stride.parity = parity;
      stream.parity = parity;
      spatial.parity = parity;
      sample.parity = parity;
      sandbox.parity = parity;
      queue.parity = parity;
      follow_caps = 1'b0;
      reset();
    endfunction

    function void reset();
      cfg = cfg_reset_value();
      intake.reset();
      alloc.reset();
      sample.reset();
      stride.reset();
      stream.reset();
      spatial.reset();
      merge.reset();
      sandbox.reset();
      queue.reset();
      throttle.reset();
      parity.reset();
      for (int e = 0; e < NumEng; e++) caps_in[e] = YD_MAX_DEGREE;
      cycle = 0;
      flush_active = 1'b0;
      obs_q = '0;
      congestion_q = '0;
      lookup_q = no_lookup();
      lookup_d = no_lookup();
      pick_valid_q = 1'b0;
      pick_q = '0;
      for (int e = 0; e < NumEng; e++) begin
        page_cut_d[e] = 0;
        page_cut_q[e] = 0;
      end
      confirm_q = '0;
      confirm_d = '0;
      now = no_sandbox_step();
      eval_busy_until = -1;
      eval_entry = 0;
    endfunction

    // Handshake, filter compare of last cycle's pick with the queue drop that
    // its push makes, the unpin, then the confirmation compare. The confirmation
    // sees the drop's invalidate, the insert and the unpin of the cycle.
    function void sandbox_compare(bit pf_valid, bit pf_ready);
      yd_engine_e engine;
      now = no_sandbox_step();
      sandbox.cycle = cycle;
      sandbox.filter_reported = 1'b0;
      now.accepted = pf_valid && pf_ready && queue.out_valid;
      if (now.accepted) begin
        now.issued = queue.out_entry;
        now.issue_report = '{
            valid: 1'b1,
            pc_hash: queue.out_entry.pc_hash,
            engine: queue.out_entry.engine
        };
      end
      now.drop_armed = queue.push_drops(now.accepted);
      if (now.drop_armed) now.drop_loc = queue.entries[0].loc;
      now.filtered = pick_valid_q;
      now.filter_req = pick_q;
      if (pick_valid_q) begin
        now.filter_kind   = sandbox.filter(pick_q, now.loc, now.drop_armed, now.drop_loc);
        now.evicted_valid = now.filter_kind == FILTER_PASS && sandbox.evicted_valid;
        now.evicted_key   = sandbox.evicted_key;
        now.met_drop      = sandbox.met_drop;
        now.filter_report = '{valid: 1'b1, pc_hash: pick_q.pc_hash};
      end
      if (now.accepted) sandbox.unpin(queue.out_entry.loc);
      confirm_d = '0;
      now.confirm_valid = lookup_q.valid;
      if (lookup_q.valid) begin
        now.confirm_kind = sandbox.confirm(lookup_q.demand.line, lookup_q.demand.pc_hash, engine);
        if (now.confirm_kind == CONFIRM_COUNTED) begin
          confirm_d = '{valid: 1'b1, pc_hash: lookup_q.demand.pc_hash, engine: engine};
        end
      end
    endfunction

    // The queue's load, write and drop of the handshake found by
    // sandbox_compare, whose filter has already invalidated the dropped way
    function void issue();
      yd_queue_entry_t survivor;
      bit llc;
      survivor.line = now.filter_req.line;
      survivor.engine = now.filter_req.engine;
      survivor.pc_hash = now.filter_req.pc_hash;
      survivor.level = now.filter_req.level;
      survivor.loc = now.loc;
      llc = congestion_q >= cfg.llc_threshold;
      now.dropped_valid = queue.cycle(now.accepted, now.filtered && now.filter_kind == FILTER_PASS,
                                      survivor, llc, now.dropped);

      // The location of an entry dropped for its payload is held in flops, so its way is freed
      now.par_dropped_valid = queue.par_dropped_valid;
      now.par_dropped = queue.par_dropped;
      if (queue.par_dropped_valid) sandbox.invalidate(queue.par_dropped.loc);
      if (now.dropped_valid != (now.drop_armed && now.filtered && now.filter_kind == FILTER_PASS) ||
          (now.dropped_valid && now.dropped.loc != now.drop_loc)) begin
        $fatal(1, "model: the queue dropped another entry than the filter invalidated");
      end
    endfunction

    function bit snap_ready();
      return cycle > eval_busy_until;
    endfunction

    // Queued snapshot at the head, checked before the cycle's offer
    function void sample_head();
      sample.head_check(cycle);
    endfunction

    // Sample table with the demand of n+2, last cycle's confirmation and this
    // cycle's filter and issue reports
    function yd_sample_out_t sample_step(bit pop);
      yd_sample_in_t in;
      in.demand_valid = lookup_q.valid;
      in.entry = lookup_q.entry;
      in.pc_hash = lookup_q.demand.pc_hash;
      in.has_ia = lookup_q.has_ia;
      in.allocated = lookup_q.allocated;
      in.filter = now.filter_report;
      in.confirm = confirm_q;
      in.issue = now.issue_report;
      in.pop = pop;
      sample.now = cycle;
      return sample.step(in, cfg);
    endfunction

    // A dead reset applies to its entry unless the lookup of the same cycle
    // allocates that entry, which wins. DEAD_RESET counts only applied ones.
    function bit dead_applies(yd_sample_out_t out, yd_lookup_t lookup);
      return out.dead && !(lookup.valid && lookup.allocated && lookup.entry == lookup_q.entry);
    endfunction

    // The evaluator takes a snapshot in this cycle
    function void eval_take(int unsigned entry);
      eval_busy_until = cycle + longint'(EvalIssueCycles);
      eval_entry = entry;
    endfunction

    // A dead reset of the entry held in the evaluator frees it at once
    function bit eval_kill(int unsigned entry);
      if (entry != eval_entry || cycle >= eval_busy_until) return 1'b0;
      eval_busy_until = cycle;
      return 1'b1;
    endfunction

    // Intake and allocation lookup of the record taken last cycle
    function yd_lookup_t lookup();
      yd_demand_t demand;
      yd_states_t route_states;
      int unsigned caps[NumEng];
      lookup_d = no_lookup();
      if (intake.record(obs_q, cfg, flush_active, demand) != INTAKE_DEMAND) return lookup_d;
      for (int e = 0; e < NumEng; e++) caps[e] = follow_caps ? caps_in[e] : throttle.cap[e];
      lookup_d.valid  = 1'b1;
      lookup_d.demand = demand;
      alloc.lookup(demand.pc_hash, lookup_d.entry, lookup_d.allocated, route_states,
                   lookup_d.victim_states);
      for (int e = 0; e < NumEng; e++) lookup_d.has_ia |= is_ia(route_states[e]);
      lookup_d.route = route(route_states, cfg, caps, 32'(cfg.congestion_clamp[congestion_q]));
      return lookup_d;
    endfunction

    // Routed demand of n+2: the predicted training drop
    function bit stride_drop_rule(yd_routed_t routed);
      if (!routed.demand.valid || !routed.route.eng[YD_ENG_STRIDE].train) return 1'b0;
      return stride.would_drop(
          routed.demand,
          32'(routed.route.eng[YD_ENG_STRIDE].degree),
          routed.route.eng[YD_ENG_STRIDE].level
      );
    endfunction

    // Routed demand of n+2 trained, its job generated unless dropped
    function void stride_train(yd_routed_t routed, bit dropped, ref yd_cand_t cands[$]);
      cands.delete();
      if (!routed.demand.valid || !routed.route.eng[YD_ENG_STRIDE].train) return;
      stride.take(routed.demand, 32'(routed.route.eng[YD_ENG_STRIDE].degree),
                  routed.route.eng[YD_ENG_STRIDE].level, cands, dropped);
      page_cut_d[YD_ENG_STRIDE] = stride.cut;
    endfunction

    // Candidate pushed this cycle into the merge, and the pick for next cycle's compare
    function yd_merge_kind_e merge_step(bit cand_valid, yd_cand_t cand);
      yd_merge_kind_e kind;
      pick_valid_q = merge.step(cand_valid, cand, kind, pick_q);
      return kind;
    endfunction

    // Pushes of all four engines in one cycle
    function void merge_step_all(bit cand_valid[NumEng], yd_cand_t cand[NumEng],
                                 output yd_merge_kind_e kind[NumEng]);
      pick_valid_q = merge.step_all(cand_valid, cand, kind, pick_q);
    endfunction

    // Routed demand of n+2 trained by the stream engine, unless dropped
    function void stream_train(yd_routed_t routed, bit dropped, ref yd_cand_t cands[$]);
      cands.delete();
      if (!routed.demand.valid || !routed.route.eng[YD_ENG_STREAM].train || dropped) return;
      stream.take(routed.demand, 32'(routed.route.eng[YD_ENG_STREAM].degree),
                  routed.route.eng[YD_ENG_STREAM].level, cands);
      page_cut_d[YD_ENG_STREAM] = stream.cut;
    endfunction

    // Page cut on the merge's count in the cycle after the training
    function int unsigned page_cut_expected();
      return page_cut_q[YD_ENG_STREAM] + page_cut_q[YD_ENG_STRIDE];
    endfunction

    // Flush clear at the end of the cycle: the PC-keyed tables of intake,
    // allocation, sample table and stride engine. The stream and spatial
    // models take the flush in their own cycle step.
    function void flush_clear();
      intake.flush();
      alloc.flush();
      sample.flush();
      stride.flush();
    endfunction

    // A stored bit flipped by the testbench in word index of a table, in the
    // given copy or way of the table. Returns 0 for a table whose outcome the
    // model does not follow.
    function bit upset(yd_par_table_e table_id, int unsigned index, int unsigned part);
      case (table_id)
        YD_PAR_STRIDE_TABLE: stride.bad[index] = 1'b1;
        YD_PAR_SANDBOX_WAYS: begin
          sandbox.upset_way(index / YD_SB_SETS, index % YD_SB_SETS, part / 2, part % 2 == 1);
        end
        YD_PAR_SANDBOX_PLRU: sandbox.tree_bad[index/YD_SB_SETS][index%YD_SB_SETS] = 1'b1;
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    // A stored bit flipped by the testbench in a payload slot that held this
    // line and PC hash. Returns the model's slot of the entry, or -1.
    function int upset_payload(int unsigned index,
                               logic [$bits(yd_line_t)+$bits(yd_pc_hash_t)-1:0] payload);
      return queue.upset(index, yd_line_t'(payload >> $bits(yd_pc_hash_t)), yd_pc_hash_t'(payload));
    endfunction

    // Registers at the clock edge
    function void end_cycle(yd_obs_t obs, logic [YD_CONGESTION_W-1:0] congestion);
      lookup_q = lookup_d;
      lookup_d = no_lookup();
      confirm_q = confirm_d;
      page_cut_q = page_cut_d;
      foreach (page_cut_d[e]) page_cut_d[e] = 0;
      obs_q = obs;
      congestion_q = congestion;
      stride.end_cycle();
      stream.end_cycle();
      spatial.end_cycle();
      cycle++;
      parity.cycle = cycle;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
