// Prefetch issue port sink

// The sink counts with blocking assignments in its clocked process
/* verilator lint_off BLKSEQ */

module yd_issue_sink
  import yd_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       pf_valid_i,
    input  yd_pf_req_t pf_i,
    output logic       pf_ready_o
);

  // Ready is drawn each cycle with this chance, or follows tokens when use_tokens is set
  int unsigned ready_pct;
  bit use_tokens;
  int unsigned tokens;

  longint unsigned accepted;
  int unsigned errors;
  string first_error;

  bit waiting;
  yd_pf_req_t waiting_req;

  initial begin
    ready_pct = 100;
    use_tokens = 1'b0;
    tokens = 0;
    accepted = 0;
    errors = 0;
    first_error = "";
    waiting = 1'b0;
    pf_ready_o = 1'b0;
  end

  function automatic void add_tokens(int unsigned count);
    tokens += count;
  endfunction

  function automatic void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("issue sink: %s", text);
  endfunction

  // Check that a presented prefetch holds until accepted, then draw ready for the next cycle
  bit seeded = 1'b0;

  always @(posedge clk_i) begin
    if (!seeded) begin
      yd_tb_pkg::seed_process(3);
      seeded = 1'b1;
    end
    if (rst_ni !== 1'b1) begin
      waiting <= 1'b0;
    end else begin
      if (waiting) begin
        if (pf_valid_i !== 1'b1) begin
          error($sformatf("prefetch of line %h withdrawn before it was accepted", waiting_req.line
                ));
        end else if (pf_i !== waiting_req) begin
          error($sformatf(
                "prefetch of line %h changed to line %h before it was accepted",
                waiting_req.line,
                pf_i.line
                ));
        end
      end
      if (pf_valid_i === 1'b1 && pf_ready_o === 1'b1) begin
        accepted++;
        if (use_tokens && tokens != 0) tokens--;
      end
      waiting <= pf_valid_i === 1'b1 && pf_ready_o !== 1'b1;
      waiting_req <= pf_i;
    end
    if (use_tokens) pf_ready_o <= tokens != 0;
    else pf_ready_o <= ($urandom % 100) < ready_pct;
  end

endmodule

/* verilator lint_on BLKSEQ */
