// Metadata port responder

// The responder keeps its bookkeeping with blocking assignments in its clocked
// process, its int arithmetic widens narrower fields, and tags are read in part
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module yd_md_responder
  import yd_pkg::*;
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

  typedef struct {
    yd_md_rsp_t rsp;
    longint     due;
    bit         injected;
  } pending_t;

  // Request ready chance, response latency range, and whether writes are answered
  int unsigned req_ready_pct;
  int unsigned latency_min;
  int unsigned latency_max;
  bit write_response;

  // Metadata held in the two reserved ways of every L2 set, by index
  logic [YD_MD_DATA_W-1:0] store[int unsigned];

  pending_t pending[$];
  bit outstanding[Tags];
  bit presenting;
  bit presenting_injected;
  bit req_waiting;
  yd_md_req_t req_waiting_value;
  longint now;

  longint unsigned requests;
  longint unsigned responses;
  longint unsigned injected_responses;
  int unsigned errors;
  string first_error;

  initial begin
    req_ready_pct = 70;
    latency_min = 2;
    latency_max = 30;
    write_response = 1'b1;
    requests = 0;
    responses = 0;
    injected_responses = 0;
    errors = 0;
    first_error = "";
    now = 0;
    store.delete();
    forget();
    md_req_ready_o = 1'b0;
    md_rsp_valid_o = 1'b0;
    md_rsp_o = '0;
  end

  // Drop every request in flight
  function automatic void forget();
    pending.delete();
    foreach (outstanding[t]) outstanding[t] = 1'b0;
    presenting = 1'b0;
    presenting_injected = 1'b0;
    req_waiting = 1'b0;
  endfunction

  function automatic void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("metadata responder: %s", text);
  endfunction

  function automatic int unsigned pending_count();
    return pending.size() + (presenting ? 1 : 0);
  endfunction

  // Queue a response whose tag no request holds; returns the tag or -1 when all are held
  function automatic int inject_unexpected(int unsigned delay = 0);
    int unsigned first;
    pending_t item;
    first = $urandom % Tags;
    for (int i = 0; i < Tags; i++) begin
      int unsigned tag;
      tag = (first + i) % Tags;
      if (!outstanding[tag] && !(presenting && md_rsp_o.tag == tag)) begin
        item.rsp.tag = YD_MD_TAG_W'(tag);
        item.rsp.rdata = {16{$urandom}};
        item.due = now + delay;
        item.injected = 1'b1;
        pending.push_front(item);
        return int'(tag);
      end
    end
    return -1;
  endfunction

  // Accept requests, keep their data, answer out of order after a random latency
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forget();
      md_req_ready_o <= 1'b0;
      md_rsp_valid_o <= 1'b0;
    end else begin
      now++;

      // Check the request side
      if (req_waiting && (md_req_valid_i !== 1'b1 || md_req_i !== req_waiting_value)) begin
        error("metadata request changed or withdrawn before it was accepted");
      end
      req_waiting = md_req_valid_i === 1'b1 && md_req_ready_o !== 1'b1;
      req_waiting_value = md_req_i;

      // Take a request in
      if (md_req_valid_i === 1'b1 && md_req_ready_o === 1'b1) begin
        pending_t item;
        requests++;
        if (outstanding[md_req_i.tag]) begin
          error($sformatf("request reuses tag %0d while it is outstanding", md_req_i.tag));
        end
        if (md_req_i.write) store[md_req_i.index] = md_req_i.wdata;
        if (!md_req_i.write || write_response) begin
          outstanding[md_req_i.tag] = 1'b1;
          item.rsp.tag = md_req_i.tag;
          item.rsp.rdata = md_req_i.write ?
              '0 : (store.exists(md_req_i.index) ? store[md_req_i.index] : '0);
          item.due = now + latency_min + ($urandom % (latency_max - latency_min + 1));
          item.injected = 1'b0;
          pending.push_back(item);
        end
      end

      // Retire the response taken this cycle
      if (presenting && md_rsp_ready_i === 1'b1) begin
        responses++;
        if (presenting_injected) injected_responses++;
        else outstanding[md_rsp_o.tag] = 1'b0;
        presenting = 1'b0;
      end

      // Present a due response, picked at random among the due ones
      if (!presenting) begin
        automatic int due[$];
        foreach (pending[i]) if (pending[i].due <= now) due.push_back(i);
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
      md_req_ready_o <= ($urandom % 100) < req_ready_pct;
    end
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
