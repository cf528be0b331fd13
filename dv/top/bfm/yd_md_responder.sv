// Metadata port responder

// The responder keeps its bookkeeping with blocking assignments in its clocked
// process, its int arithmetic widens narrower fields, and tags are read in part
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module yd_md_responder
  import yd_pkg::*;
  import yd_model_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       md_req_valid_i,
    output logic       md_req_ready_o,
    input  yd_md_req_t md_req_i,

    output logic       md_rsp_valid_o,
    input  logic       md_rsp_ready_i,
    output yd_md_rsp_t md_rsp_o
);

  localparam int unsigned Tags = 2 ** YD_MD_TAG_W;
  localparam int unsigned Lines = 2 ** YD_MD_INDEX_W;
  localparam int unsigned MaxOutstanding = 8;

  typedef struct {
    yd_md_rsp_t rsp;
    longint     due;
    longint     order;
    bit         injected;
    bit         read;
  } pending_t;

  // Access with the cycle it was transferred in, kept for the checkers
  typedef struct {
    longint     cycle;
    yd_md_req_t req;
    bit         written_before;
  } access_t;

  // Knobs: request ready chance, latency range, order, every response or only read
  // responses held
  int unsigned req_ready_pct;
  int unsigned latency_min;
  int unsigned latency_max;
  bit in_order;
  bit hold_responses;
  bit hold_reads;
  bit check_format;

  // Same-cycle responses: with same_cycle_left above zero, a request that waits with ready low
  // is accepted in the next cycle together with a response of its own tag, which breaks the L2's
  // latency rule of one cycle or more. The request must find at least same_cycle_others
  // accesses outstanding, same_cycle_kind picks reads (1), writes (2) or either (0), and
  // same_cycle_pct is the chance taken for each such request.
  int unsigned same_cycle_left;
  int unsigned same_cycle_pct;
  int unsigned same_cycle_others;
  int unsigned same_cycle_kind;

  // Two reserved ways of every L2 set, never cleared by a reset
  logic [YD_MD_DATA_W-1:0] store[Lines];
  bit written[Lines];
  bit written_since_reset[Lines];

  pending_t pending[$];
  bit outstanding[Tags];
  bit outstanding_read[Tags];
  int outstanding_index[Tags];
  bit index_busy[Lines];
  bit presenting;
  bit presenting_injected;
  bit presenting_same_cycle;
  bit req_waiting;
  yd_md_req_t req_waiting_value;
  longint now;
  longint order_next;

  // Trigger keys and lines of every record seen on the observation port
  bit seen_key[logic [27:0]];
  bit seen_line[yd_line_t];

  access_t accesses[$];
  longint unsigned requests;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned responses;
  longint unsigned injected_responses;
  longint unsigned lost_at_reset;
  longint unsigned ready_low_cycles;
  int unsigned peak_outstanding;

  // Same-cycle responses taken, each with its request
  typedef struct {
    longint     cycle;
    yd_md_req_t req;
    int unsigned others;
  } same_cycle_t;
  same_cycle_t same_cycle_log[$];

  int unsigned errors;
  string first_error;

  initial begin
    req_ready_pct = 70;
    latency_min = 2;
    latency_max = 30;
    in_order = 1'b0;
    hold_responses = 1'b0;
    hold_reads = 1'b0;
    check_format = 1'b1;
    same_cycle_left = 0;
    same_cycle_pct = 100;
    same_cycle_others = 1;
    same_cycle_kind = 0;
    now = 0;
    order_next = 0;
    clear_stats();
    fill_random();
    forget();
    md_req_ready_o = 1'b0;
    md_rsp_valid_o = 1'b0;
    md_rsp_o = '0;
  end

  function automatic void clear_stats();
    accesses.delete();
    requests = 0;
    reads = 0;
    writes = 0;
    responses = 0;
    injected_responses = 0;
    lost_at_reset = 0;
    ready_low_cycles = 0;
    peak_outstanding = 0;
    same_cycle_log.delete();
    errors = 0;
    first_error = "";
  endfunction

  // Fill every metadata line with random data, as an L2 that never clears its arrays
  function automatic void fill_random();
    for (int i = 0; i < Lines; i++) begin
      for (int w = 0; w < YD_MD_DATA_W / 32; w++) store[i][w*32+:32] = $urandom;
      written[i] = 1'b0;
    end
  endfunction

  // Drop every request in flight
  function automatic void forget();
    pending.delete();
    foreach (outstanding[t]) begin
      outstanding[t] = 1'b0;
      outstanding_read[t] = 1'b0;
      outstanding_index[t] = -1;
    end
    foreach (index_busy[i]) index_busy[i] = 1'b0;
    foreach (written_since_reset[i]) written_since_reset[i] = 1'b0;
    presenting = 1'b0;
    presenting_injected = 1'b0;
    presenting_same_cycle = 1'b0;
    req_waiting = 1'b0;
  endfunction

  function automatic void error(string text);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", tb_top.cycle, text);
    errors++;
    if (errors <= 10) $display("[%0d] metadata responder: %s", tb_top.cycle, text);
  endfunction

  // Knob shortcuts for the tests
  function automatic void set_latency(int unsigned low, int unsigned high);
    latency_min = low < 1 ? 1 : low;
    latency_max = high < latency_min ? latency_min : high;
  endfunction

  function automatic void set_fixed(int unsigned latency);
    set_latency(latency, latency);
    in_order = 1'b1;
    req_ready_pct = 100;
  endfunction

  // Answer every access exactly cycles after its transfer, down to one cycle, in order and with
  // request ready always high. A response is picked at the edge its latency knob ends on and is
  // transferred in the next cycle, so the knob is one less than the latency at the port.
  function automatic void set_exact(int unsigned cycles);
    latency_min = cycles < 1 ? 0 : cycles - 1;
    latency_max = latency_min;
    in_order = 1'b1;
    req_ready_pct = 100;
  endfunction

  function automatic void set_defaults();
    req_ready_pct = 70;
    set_latency(2, 30);
    in_order = 1'b0;
    hold_responses = 1'b0;
    hold_reads = 1'b0;
    check_format = 1'b1;
    same_cycle_left = 0;
    same_cycle_pct = 100;
    same_cycle_others = 1;
    same_cycle_kind = 0;
  endfunction

  function automatic int unsigned pending_count();
    return pending.size() + (presenting ? 1 : 0);
  endfunction

  function automatic int unsigned outstanding_count();
    int unsigned count;
    count = 0;
    foreach (outstanding[t]) count += outstanding[t];
    return count;
  endfunction

  function automatic int unsigned reads_outstanding();
    int unsigned count;
    count = 0;
    foreach (outstanding_read[t]) count += outstanding[t] && outstanding_read[t];
    return count;
  endfunction

  function automatic bit is_outstanding(int unsigned tag);
    return outstanding[tag % Tags];
  endfunction

  // Queue a response with a given tag that no request holds; -1 when the tag is held
  function automatic int inject_tag(int unsigned tag, int unsigned delay = 0);
    pending_t item;
    tag = tag % Tags;
    if (outstanding[tag] || (presenting && md_rsp_o.tag == tag)) return -1;
    foreach (pending[i]) if (pending[i].rsp.tag == tag) return -1;
    item.rsp.tag = YD_MD_TAG_W'(tag);
    item.rsp.rdata = {16{$urandom}};
    item.due = now + delay;
    item.order = -1;
    item.injected = 1'b1;
    item.read = 1'b0;
    pending.push_front(item);
    return int'(tag);
  endfunction

  // Queue a response whose tag no request holds; returns the tag or -1 when all are held
  function automatic int inject_unexpected(int unsigned delay = 0);
    int unsigned first;
    first = $urandom % Tags;
    for (int i = 0; i < Tags; i++) begin
      if (inject_tag((first + i) % Tags, delay) >= 0) return int'((first + i) % Tags);
    end
    return -1;
  endfunction

  // Data of a same-cycle response to a read: the line as stored with every valid successor
  // moved to a line the block was never shown, so a walk that took it would push that line
  function automatic logic [YD_MD_DATA_W-1:0] poisoned_line(int unsigned index);
    logic [YD_MD_DATA_W-1:0] data;
    data = store[index];
    for (int s = 0; s < 8; s++) begin
      if (data[s*64+63]) data[s*64+:50] = data[s*64+:50] ^ 50'h2_a5a5_5a5a_c3c3;
    end
    return data;
  endfunction

  // Whether the request waiting at the port may be answered in its own transfer cycle
  function automatic bit same_cycle_due(yd_md_req_t req);
    if (same_cycle_left == 0 || !req_waiting || $isunknown(req.tag) || $isunknown(req.write)) begin
      return 1'b0;
    end
    if (same_cycle_kind == 1 && req.write) return 1'b0;
    if (same_cycle_kind == 2 && !req.write) return 1'b0;
    if (outstanding_count() < same_cycle_others) return 1'b0;
    return ($urandom % 100) < same_cycle_pct;
  endfunction

  // Fold a line into chunks of a given width, each chunk XORed in from bit 0 up
  function automatic logic [14:0] fold_line(yd_line_t line, int unsigned width);
    logic [14:0] result;
    result = '0;
    for (int base = 0; base < YD_LINE_W; base += width) begin
      logic [14:0] chunk;
      chunk = '0;
      for (int b = 0; b < int'(width) && base + b < YD_LINE_W; b++) chunk[b] = line[base+b];
      result ^= chunk;
    end
    return result;
  endfunction

  // Trigger key {tag, slot, index} of a line
  function automatic logic [27:0] trigger_key(yd_line_t line);
    return {13'(fold_line(line, 13)), fold_line(line, 15)};
  endfunction

  // Every valid slot must name a trigger and a successor that the block was shown
  function automatic void check_pairs(yd_md_req_t req);
    for (int s = 0; s < 8; s++) begin
      logic [63:0] word;
      logic [27:0] key;
      word = req.wdata[s*64+:64];
      if (!word[63]) continue;
      key = {word[62:50], 3'(s), req.index};
      if (!seen_key.exists(key)) begin
        error($sformatf("write to index %0d slot %0d has tag %h, which no observed line hashes to",
                        req.index, s, word[62:50]));
      end
      if (!seen_line.exists(word[49:0])) begin
        error($sformatf("write to index %0d slot %0d has successor %h, never observed", req.index,
                        s, word[49:0]));
      end
    end
  endfunction

  // Check one transferred request against the port rules and the metadata format
  function automatic void check_request(yd_md_req_t req);
    string problem;
    if ($isunknown(req.tag) || $isunknown(req.write) || $isunknown(req.index)) begin
      error($sformatf("request with unknown tag, write or index: %h", req[528:512]));
      return;
    end
    if (outstanding[req.tag]) begin
      error($sformatf("request reuses tag %0d while it is outstanding", req.tag));
    end
    if (index_busy[req.index]) begin
      error($sformatf("request to index %0d while another access to it is outstanding",
                      req.index));
    end
    if (outstanding_count() >= MaxOutstanding) begin
      error($sformatf("request with tag %0d makes %0d accesses outstanding", req.tag,
                      outstanding_count() + 1));
    end
    if (!req.write && !written_since_reset[req.index]) begin
      error($sformatf("read of index %0d, which has not been written since reset", req.index));
    end
    if (req.write) begin
      if ($isunknown(req.wdata)) error($sformatf("write to index %0d with unknown data", req.index));
      else if (check_format) begin
        problem = md_line_problem(req.index, req.wdata);
        if (problem != "") error($sformatf("write to index %0d: %s", req.index, problem));
        check_pairs(req);
      end
    end
  endfunction

  // Accept requests, keep their data, answer after a random latency
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (pending[i]) if (!pending[i].injected) lost_at_reset++;
      if (presenting && !presenting_injected) lost_at_reset++;
      forget();
      md_req_ready_o <= 1'b0;
      md_rsp_valid_o <= 1'b0;
    end else begin
      now++;

      // Note every line the block is shown
      if (tb_top.obs.valid === 1'b1) begin
        seen_line[tb_top.obs.line] = 1'b1;
        seen_key[trigger_key(tb_top.obs.line)] = 1'b1;
      end

      // Check the request side
      if (req_waiting && (md_req_valid_i !== 1'b1 || md_req_i !== req_waiting_value)) begin
        error("metadata request changed or withdrawn before it was accepted");
      end
      if (md_req_valid_i === 1'b1 && md_req_ready_o !== 1'b1) ready_low_cycles++;
      req_waiting = md_req_valid_i === 1'b1 && md_req_ready_o !== 1'b1;
      req_waiting_value = md_req_i;
      if ($isunknown(md_req_valid_i)) error("md_req_valid_o unknown");

      // Take a request in
      if (md_req_valid_i === 1'b1 && md_req_ready_o === 1'b1) begin
        pending_t item;
        access_t access;
        check_request(md_req_i);
        if (presenting_same_cycle) begin
          if (md_req_i.tag != md_rsp_o.tag) begin
            error($sformatf("same-cycle response with tag %0d, but the request taken has tag %0d",
                            md_rsp_o.tag, md_req_i.tag));
          end
          same_cycle_log.push_back('{cycle: tb_top.cycle, req: md_req_i,
                                     others: outstanding_count()});
        end
        requests++;
        access.cycle = tb_top.cycle;
        access.req = md_req_i;
        access.written_before = written[md_req_i.index];
        accesses.push_back(access);
        if (md_req_i.write) begin
          writes++;
          store[md_req_i.index] = md_req_i.wdata;
          written[md_req_i.index] = 1'b1;
          written_since_reset[md_req_i.index] = 1'b1;
        end else begin
          reads++;
        end

        // Answer every access after its latency
        outstanding[md_req_i.tag] = 1'b1;
        outstanding_read[md_req_i.tag] = !md_req_i.write;
        outstanding_index[md_req_i.tag] = int'(md_req_i.index);
        index_busy[md_req_i.index] = 1'b1;
        item.rsp.tag = md_req_i.tag;
        item.rsp.rdata = md_req_i.write ? {16{$urandom}} : store[md_req_i.index];
        item.due = now + latency_min + ($urandom % (latency_max - latency_min + 1));
        item.order = order_next++;
        item.injected = 1'b0;
        item.read = !md_req_i.write;
        pending.push_back(item);
        if (outstanding_count() > peak_outstanding) peak_outstanding = outstanding_count();
      end

      if (presenting_same_cycle && !(md_req_valid_i === 1'b1 && md_req_ready_o === 1'b1)) begin
        error($sformatf("same-cycle response with tag %0d, but no request was taken with it",
                        md_rsp_o.tag));
      end

      // Retire the response taken this cycle
      if (presenting && md_rsp_ready_i === 1'b1) begin
        responses++;
        if (presenting_injected) begin
          injected_responses++;
        end else begin
          outstanding[md_rsp_o.tag] = 1'b0;
          if (outstanding_index[md_rsp_o.tag] >= 0) index_busy[outstanding_index[md_rsp_o.tag]] = 1'b0;
          outstanding_index[md_rsp_o.tag] = -1;
        end
        presenting = 1'b0;
        presenting_same_cycle = 1'b0;
      end

      // Answer the waiting request in its own transfer cycle. Its payload holds while it
      // waits, so its tag is known one cycle ahead. The request is answered again later as usual.
      if (!presenting && !hold_responses && same_cycle_due(md_req_i)) begin
        yd_md_rsp_t rsp;
        rsp.tag = md_req_i.tag;
        rsp.rdata = md_req_i.write ? {16{$urandom}} : poisoned_line(int'(md_req_i.index));
        md_rsp_o <= rsp;
        presenting = 1'b1;
        presenting_injected = 1'b1;
        presenting_same_cycle = 1'b1;
        same_cycle_left--;
      end

      // Present a due response: the oldest in order mode, a random one otherwise. An
      // injected tag waits while a request holds it, so that it stays unexpected.
      if (!presenting && !hold_responses) begin
        automatic int due[$];
        foreach (pending[i]) begin
          if (pending[i].due > now || (hold_reads && pending[i].read)) continue;
          if (pending[i].injected && outstanding[pending[i].rsp.tag]) continue;
          due.push_back(i);
        end
        if (in_order && due.size() != 0) begin
          automatic int oldest = due[0];
          foreach (due[k]) begin
            if (pending[due[k]].injected ||
                (!pending[oldest].injected && pending[due[k]].order < pending[oldest].order))
              oldest = due[k];
          end
          due.delete();
          due.push_back(oldest);
        end
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom%due.size()];
          md_rsp_o <= pending[pick].rsp;
          presenting_injected = pending[pick].injected;
          pending.delete(pick);
          presenting = 1'b1;
        end else begin
          md_rsp_o <= yd_md_rsp_t'({17{$urandom}});
        end
      end
      md_rsp_valid_o <= presenting;

      // Take no request in the cycle of an injected response, so that no request can share its
      // tag. A same-cycle response is the exception and takes its request with it.
      begin
        bit ready;
        ready = ($urandom % 100) < req_ready_pct;
        if (presenting_same_cycle) md_req_ready_o <= 1'b1;
        else md_req_ready_o <= ready && !(presenting && presenting_injected);
      end
    end
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
