// L2 cache model for the observation and feedback ports

// The model updates its contents with blocking assignments in clocked processes,
// its int arithmetic widens narrower fields, and it reads only the line of a record
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module yd_l2_model
  import yd_pkg::*;
(
    input logic clk_i,

    // Record on its way to the observation port
    input  yd_obs_t obs_i,
    output logic    l2_hit_o,
    output logic    first_use_o,

    // Issue handshake, taken in as fills
    input logic       pf_valid_i,
    input logic       pf_ready_i,
    input yd_pf_req_t pf_i,

    // Feedback events
    output yd_feedback_t fb_unused_o,
    output yd_feedback_t fb_late_o
);

  // 1 MB, 8 ways of 64-byte lines; the two upper ways of every set hold metadata
  localparam int unsigned Sets = 2048;
  localparam int unsigned SetBits = 11;
  localparam int unsigned Ways = 8;
  localparam int unsigned MetadataWays = 2;
  localparam int unsigned DataWays = Ways - MetadataWays;
  localparam int unsigned TagW = YD_LINE_W - SetBits;

  typedef struct {
    yd_engine_e engine;
    longint     due;
    bit         late;
  } flight_t;

  logic [TagW-1:0] tag_q[Sets][DataWays];
  bit valid_q[Sets][DataWays];
  bit prefetched_q[Sets][DataWays];
  yd_engine_e engine_q[Sets][DataWays];
  int unsigned age_q[Sets][DataWays];

  flight_t flight[yd_line_t];
  yd_feedback_t unused_queue[$];
  yd_feedback_t late_queue[$];
  longint now;

  // Fill latency range and statistics
  int unsigned fill_min;
  int unsigned fill_max;
  longint unsigned demand_hits;
  longint unsigned demand_misses;
  longint unsigned first_uses;
  longint unsigned fills;
  longint unsigned unused_events;
  longint unsigned late_events;

  initial begin
    fill_min = 8;
    fill_max = 40;
    clear();
    l2_hit_o = 1'b0;
    first_use_o = 1'b0;
    fb_unused_o = '0;
    fb_late_o = '0;
    now = 0;
  end

  function automatic void clear();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < DataWays; w++) begin
        valid_q[s][w] = 1'b0;
        prefetched_q[s][w] = 1'b0;
        engine_q[s][w] = YD_ENG_STREAM;
        age_q[s][w] = w;
        tag_q[s][w] = '0;
      end
    end
    flight.delete();
    unused_queue.delete();
    late_queue.delete();
    demand_hits = 0;
    demand_misses = 0;
    first_uses = 0;
    fills = 0;
    unused_events = 0;
    late_events = 0;
  endfunction

  function automatic int find(yd_line_t line);
    int unsigned set;
    set = line[SetBits-1:0];
    for (int w = 0; w < DataWays; w++) begin
      if (valid_q[set][w] && tag_q[set][w] == line[YD_LINE_W-1:SetBits]) return w;
    end
    return -1;
  endfunction

  function automatic bit present(yd_line_t line);
    return find(line) >= 0;
  endfunction

  // Make a way the most recent of its set
  function automatic void touch(int unsigned set, int unsigned way);
    for (int w = 0; w < DataWays; w++) begin
      if (age_q[set][w] < age_q[set][way]) age_q[set][w]++;
    end
    age_q[set][way] = 0;
  endfunction

  // Place a line, evicting the least recent way; an unused prefetched victim is reported
  function automatic void insert(yd_line_t line, bit prefetched, yd_engine_e engine);
    int unsigned set;
    int victim;
    set = line[SetBits-1:0];
    victim = -1;
    for (int w = 0; w < DataWays; w++) begin
      if (!valid_q[set][w] && victim < 0) victim = w;
    end
    if (victim < 0) begin
      for (int w = 0; w < DataWays; w++) begin
        if (age_q[set][w] == DataWays - 1) victim = w;
      end
      if (prefetched_q[set][victim]) begin
        yd_feedback_t event_unused;
        event_unused.valid  = 1'b1;
        event_unused.engine = engine_q[set][victim];
        event_unused.line   = {tag_q[set][victim], SetBits'(set)};
        unused_queue.push_back(event_unused);
        unused_events++;
      end
    end
    valid_q[set][victim] = 1'b1;
    tag_q[set][victim] = line[YD_LINE_W-1:SetBits];
    prefetched_q[set][victim] = prefetched;
    engine_q[set][victim] = engine;
    touch(set, victim);
  endfunction

  // Payload of an idle feedback port
  function automatic yd_feedback_t noise();
    yd_feedback_t value;
    value = yd_feedback_t'({$urandom, $urandom});
    value.valid = 1'b0;
    return value;
  endfunction

  // Queue a feedback event from a test
  function automatic void inject_unused(yd_engine_e engine, yd_line_t line);
    yd_feedback_t event_unused;
    event_unused.valid  = 1'b1;
    event_unused.engine = engine;
    event_unused.line   = line;
    unused_queue.push_back(event_unused);
  endfunction

  function automatic void inject_late(yd_engine_e engine, yd_line_t line);
    yd_feedback_t event_late;
    event_late.valid  = 1'b1;
    event_late.engine = engine;
    event_late.line   = line;
    late_queue.push_back(event_late);
  endfunction

  // Look the record up halfway through its cycle, then update the contents
  always @(negedge clk_i) begin
    int way;
    int unsigned set;
    l2_hit_o = 1'b0;
    first_use_o = 1'b0;
    if (obs_i.valid === 1'b1) begin
      set = obs_i.line[SetBits-1:0];
      way = find(obs_i.line);
      if (way >= 0) begin
        l2_hit_o = 1'b1;
        demand_hits++;
        if (prefetched_q[set][way]) begin
          first_use_o = 1'b1;
          prefetched_q[set][way] = 1'b0;
          first_uses++;
        end
        touch(set, way);
      end else begin
        demand_misses++;
        if (flight.exists(obs_i.line) && !flight[obs_i.line].late) begin
          yd_feedback_t event_late;
          event_late.valid  = 1'b1;
          event_late.engine = flight[obs_i.line].engine;
          event_late.line   = obs_i.line;
          late_queue.push_back(event_late);
          flight[obs_i.line].late = 1'b1;
          late_events++;
        end
        insert(obs_i.line, 1'b0, YD_ENG_STREAM);
      end
    end
  end

  // Take in issued prefetches, complete due fills, drive one event per port and cycle
  bit seeded = 1'b0;

  always @(posedge clk_i) begin
    automatic yd_line_t done[$];
    if (!seeded) begin
      yd_tb_pkg::seed_process(4);
      seeded = 1'b1;
    end
    now++;
    if (pf_valid_i === 1'b1 && pf_ready_i === 1'b1 && pf_i.fill == YD_FILL_L2) begin
      if (!present(pf_i.line) && !flight.exists(pf_i.line)) begin
        flight[pf_i.line] = '{
            engine: pf_i.engine,
            due: now + fill_min + ($urandom % (fill_max - fill_min + 1)),
            late: 1'b0
        };
      end
    end
    foreach (flight[line]) begin
      if (flight[line].due <= now) done.push_back(line);
    end
    foreach (done[i]) begin
      if (!flight[done[i]].late && !present(done[i])) begin
        insert(done[i], 1'b1, flight[done[i]].engine);
        fills++;
      end
      flight.delete(done[i]);
    end
    fb_unused_o <= unused_queue.size() != 0 ? unused_queue.pop_front() : noise();
    fb_late_o   <= late_queue.size() != 0 ? late_queue.pop_front() : noise();
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
