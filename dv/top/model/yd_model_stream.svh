// Stream engine model

localparam int unsigned StreamTrackers = 32;
localparam int unsigned StreamJobs = 4;

// Outcome of one stream training, for the tests and the trace
typedef enum int {
  STREAM_NONE,
  STREAM_ALLOC,
  STREAM_SAME,
  STREAM_MOVE
} yd_stream_kind_e;

class yd_stream_model;
  bit valid[StreamTrackers];
  bit huge[StreamTrackers];
  logic [15:0] tag[StreamTrackers];
  int unsigned rank[StreamTrackers];
  int unsigned last[StreamTrackers];
  int unsigned run[StreamTrackers];
  bit down[StreamTrackers];
  int unsigned ahead[StreamTrackers];

  // Generation buffer: candidates not yet registered with their job, and
  // the job of the candidate on the port
  yd_cand_t pending[$];
  longint pending_job[$];
  bit out_valid;
  yd_cand_t out_cand;
  longint out_job;
  longint next_job;

  // Tracker, outcome and page cut of the latest training
  int last_tracker;
  yd_stream_kind_e last_kind;
  int unsigned cut;

  // Trackers whose word write took a flip, and the cycle of each tracker's
  // latest word write. A training within two cycles of a write of its tracker
  // takes the word from the write or retire register, which is not checked.
  yd_parity_model parity;
  bit bad[StreamTrackers];
  longint written[StreamTrackers];
  longint now;
  bit trying;
  int unsigned par_rewrites;

  function new();
    reset();
  endfunction

  function void clear_trackers();
    for (int i = 0; i < StreamTrackers; i++) begin
      valid[i] = 1'b0;
      bad[i] = 1'b0;
    end
  endfunction

  // Take a flip only when a parity model is attached and the training is real
  function bit take_flip();
    if (parity == null || trying) return 1'b0;
    return parity.take(YD_PAR_STREAM_WORDS);
  endfunction

  // Word write of a training
  function void write_word(int unsigned tracker);
    if (trying) return;
    bad[tracker] = take_flip();
    written[tracker] = now;
  endfunction

  function void reset();
    for (int i = 0; i < StreamTrackers; i++) begin
      valid[i] = 1'b0;
      huge[i] = 1'b0;
      tag[i] = '0;
      rank[i] = i;
      last[i] = 0;
      run[i] = 0;
      down[i] = 1'b0;
      ahead[i] = 0;
      bad[i] = 1'b0;
      written[i] = -100;
    end
    now = 0;
    trying = 1'b0;
    par_rewrites = 0;
    pending.delete();
    pending_job.delete();
    out_valid = 1'b0;
    out_cand = '0;
    out_job = -1;
    next_job = 0;
    last_tracker = -1;
    last_kind = STREAM_NONE;
    cut = 0;
  endfunction

  // Region number folded into the 16-bit tag
  static function logic [15:0] region_tag(yd_line_t line, bit huge_page);
    logic [47:0] region;
    region = huge_page ? 48'(line[49:15]) : 48'(line[49:6]);
    return region[15:0] ^ region[31:16] ^ region[47:32];
  endfunction

  static function int unsigned position(yd_line_t line, bit huge_page);
    return huge_page ? 32'(line[14:0]) : 32'(line[5:0]);
  endfunction

  static function int unsigned region_lines(bit huge_page);
    return huge_page ? 32768 : 64;
  endfunction

  function int find(yd_line_t line, bit huge_page);
    logic [15:0] line_tag;
    line_tag = region_tag(line, huge_page);
    for (int i = 0; i < StreamTrackers; i++) begin
      if (valid[i] && tag[i] == line_tag && huge[i] == huge_page) return i;
    end
    return -1;
  endfunction

  function void touch(int unsigned tracker);
    for (int i = 0; i < StreamTrackers; i++) begin
      if (rank[i] < rank[tracker]) rank[i]++;
    end
    rank[tracker] = 0;
  endfunction

  function int unsigned victim();
    for (int i = 0; i < StreamTrackers; i++) begin
      if (!valid[i]) return i;
    end
    for (int i = 0; i < StreamTrackers; i++) begin
      if (rank[i] == StreamTrackers - 1) return i;
    end
    return 0;
  endfunction

  // Train one routed demand and append its candidates, nearest first
  function void train(yd_demand_t demand, int unsigned degree, yd_level_t level,
                      ref yd_cand_t cands[$]);
    int tracker;
    int unsigned p;
    int move;
    int unsigned distance;
    bit move_down;
    bit continuing;
    int unsigned base;
    int unsigned room;
    int unsigned far_end;
    yd_cand_t cand;
    cut = 0;
    p = position(demand.line, demand.huge);
    tracker = find(demand.line, demand.huge);

    // Miss: allocate and learn nothing yet
    if (tracker < 0) begin
      tracker = victim();
      valid[tracker] = 1'b1;
      huge[tracker] = demand.huge;
      tag[tracker] = region_tag(demand.line, demand.huge);
      last[tracker] = p;
      run[tracker] = 0;
      down[tracker] = 1'b0;
      ahead[tracker] = 0;
      touch(tracker);
      last_tracker = tracker;
      last_kind = STREAM_ALLOC;
      write_word(tracker);
      return;
    end

    // A failing word from the macro is allocated again in the same tracker
    if (bad[tracker] && now - written[tracker] > 2) begin
      last[tracker] = p;
      run[tracker] = 0;
      down[tracker] = 1'b0;
      ahead[tracker] = 0;
      touch(tracker);
      last_tracker = tracker;
      last_kind = STREAM_ALLOC;
      if (!trying) begin
        parity.report(YD_PAR_STREAM_WORDS, tracker);
        par_rewrites++;
      end
      write_word(tracker);
      return;
    end
    touch(tracker);
    last_tracker = tracker;
    move = int'(p) - int'(last[tracker]);
    if (move == 0) begin
      last_kind = STREAM_SAME;
      return;
    end
    last_kind = STREAM_MOVE;
    write_word(tracker);

    // Direction and run
    move_down = move < 0;
    distance = move_down ? -move : move;
    continuing = run[tracker] == 2 && down[tracker] == move_down;
    if (run[tracker] == 0) run[tracker] = 1;
    else if (down[tracker] == move_down) run[tracker] = run[tracker] < 2 ? run[tracker] + 1 : 2;
    else run[tracker] = 1;
    down[tracker] = move_down;
    last[tracker] = p;
    base = (continuing && ahead[tracker] > distance) ? ahead[tracker] - distance : 0;
    if (run[tracker] != 2) begin
      ahead[tracker] = 0;
      return;
    end

    // Frontier up to the degree or the region edge, and the lines the edge cuts
    room = move_down ? p : region_lines(demand.huge) - 1 - p;
    far_end = degree < room ? degree : room;
    cut = degree > base && degree > room ? degree - (base > room ? base : room) : 0;
    if (far_end <= base) begin
      ahead[tracker] = base;
      return;
    end
    for (int unsigned j = base + 1; j <= far_end; j++) begin
      cand.trigger = demand.line;
      cand.offset = yd_offset_t'(move_down ? -int'(j) : int'(j));
      cand.huge = demand.huge;
      cand.engine = YD_ENG_STREAM;
      cand.pc_hash = demand.pc_hash;
      cand.level = level;
      cands.push_back(cand);
    end
    ahead[tracker] = far_end;
  endfunction

  // Candidates a demand would push if it trained now; the trackers are left alone
  function int unsigned trial(yd_demand_t demand, int unsigned degree, yd_level_t level);
    bit saved_valid[StreamTrackers];
    bit saved_huge[StreamTrackers];
    logic [15:0] saved_tag[StreamTrackers];
    int unsigned saved_rank[StreamTrackers];
    int unsigned saved_last[StreamTrackers];
    int unsigned saved_run[StreamTrackers];
    bit saved_down[StreamTrackers];
    int unsigned saved_ahead[StreamTrackers];
    int saved_tracker;
    yd_stream_kind_e saved_kind;
    int unsigned saved_cut;
    yd_cand_t cands[$];
    saved_valid = valid;
    saved_huge = huge;
    saved_tag = tag;
    saved_rank = rank;
    saved_last = last;
    saved_run = run;
    saved_down = down;
    saved_ahead = ahead;
    saved_tracker = last_tracker;
    saved_kind = last_kind;
    saved_cut = cut;
    trying = 1'b1;
    train(demand, degree, level, cands);
    trying = 1'b0;
    valid = saved_valid;
    huge = saved_huge;
    tag = saved_tag;
    rank = saved_rank;
    last = saved_last;
    run = saved_run;
    down = saved_down;
    ahead = saved_ahead;
    last_tracker = saved_tracker;
    last_kind = saved_kind;
    cut = saved_cut;
    return cands.size();
  endfunction

  // Drop rule at the start of n+2. The job on the port counts that candidate
  // among those it has left, and every other job with candidates waits.
  function bit drop_rule(int unsigned pushes);
    int unsigned left;
    int unsigned waiting;
    longint seen_job;
    if (pushes == 0 || !out_valid) return 1'b0;
    left = 1;
    waiting = 0;
    seen_job = out_job;
    foreach (pending[i]) begin
      if (pending_job[i] == out_job) left++;
      else if (pending_job[i] != seen_job) begin
        waiting++;
        seen_job = pending_job[i];
      end
    end
    return left >= 2 && waiting == StreamJobs - 1;
  endfunction

  function int unsigned jobs_waiting();
    int unsigned waiting;
    longint seen_job;
    waiting = 0;
    seen_job = out_valid ? out_job : -1;
    foreach (pending[i]) begin
      if (pending_job[i] != seen_job) begin
        waiting++;
        seen_job = pending_job[i];
      end
    end
    return waiting;
  endfunction

  // Train a routed demand that was taken and queue its job
  function void take(yd_demand_t demand, int unsigned degree, yd_level_t level,
                     ref yd_cand_t cands[$]);
    cands.delete();
    train(demand, degree, level, cands);
    if (cands.size() == 0) return;
    foreach (cands[i]) begin
      pending.push_back(cands[i]);
      pending_job.push_back(next_job);
    end
    next_job++;
  endfunction

  // Register the next candidate at the end of the cycle
  function void end_cycle();
    now++;
    out_valid = pending.size() != 0;
    if (!out_valid) return;
    out_cand = pending.pop_front();
    out_job  = pending_job.pop_front();
  endfunction

  function int unsigned outstanding();
    return pending.size() + 32'(out_valid);
  endfunction

  function int unsigned valid_trackers();
    int unsigned count;
    count = 0;
    foreach (valid[i]) count += 32'(valid[i]);
    return count;
  endfunction
endclass
