// APB4 master

module yd_apb_master (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic        pready_i,
    input  logic [31:0] prdata_i,
    input  logic        pslverr_i
);

  localparam logic [11:0] CounterFirst = 12'h100;
  localparam logic [11:0] CounterLast = 12'h1FF;

  // Cycles of access phase before a transfer is given up, and whether a transfer holds its
  // phase through reset instead of dropping it
  int unsigned wait_limit;
  bit hold_in_reset;
  int unsigned timeouts;
  int unsigned aborts;
  int unsigned wait_cycles;

  // Wait-state and port-rule violations, kept for the end of the run
  int unsigned errors;
  string first_error;

  // Cycle count as the testbench keeps it, and the first access cycle and PREADY cycle of the
  // latest completed transfer
  longint cycle;
  longint access_cycle;
  longint ready_cycle;

  // Reset as the block sees it, released at the second rising edge
  int unsigned release_edges;
  logic in_reset;
  logic setup_or_reset_q;

  initial begin
    wait_limit = 64;
    hold_in_reset = 1'b0;
    timeouts = 0;
    aborts = 0;
    wait_cycles = 0;
    errors = 0;
    first_error = "";
    cycle = 0;
    access_cycle = -1;
    ready_cycle = -1;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end
  assign in_reset = release_edges < 2;

  function automatic void error(string text);
    if (errors == 0) begin
      first_error = $sformatf("cycle %0d: %s", cycle, text);
      $display("APB: %s", first_error);
    end
    errors++;
  endfunction

  // Wait states the slave must insert: two for a counter read, one for every other transfer
  function automatic int unsigned expected_waits(bit write, logic [11:0] addr);
    if (!write && addr >= CounterFirst && addr <= CounterLast) return 2;
    return 1;
  endfunction

  // First cycle of an access phase. Called from a clocked process at a rising edge, it tells
  // whether the cycle just ended was one. An access phase held through reset starts in the
  // first cycle after reset.
  function automatic bit first_access();
    return psel_o === 1'b1 && penable_o === 1'b1 && !in_reset && setup_or_reset_q;
  endfunction

  always @(posedge clk_i) begin
    setup_or_reset_q <= in_reset || (psel_o === 1'b1 && penable_o !== 1'b1);
  end

  // Check the slave outputs in every cycle outside reset
  always @(posedge clk_i) begin
    if (!in_reset) begin
      if (pready_i === 1'b1 && !(psel_o && penable_o)) error("pready_o high outside an access phase");
      if (pslverr_i === 1'b1 && pready_i !== 1'b1) error("pslverr_o high without pready_o");
      if (prdata_i !== '0 && !(pready_i === 1'b1 && pslverr_i !== 1'b1 && psel_o && penable_o &&
                               !pwrite_o)) begin
        error($sformatf("prdata_o %h outside the PREADY cycle of a read without error", prdata_i));
      end
      if ($isunknown({pready_i, pslverr_i})) error("pready_o or pslverr_o unknown");
    end
  end

  // Return the bus to idle with noise on the payload
  task automatic go_idle();
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    pwrite_o <= 1'($urandom);
    paddr_o <= 12'($urandom);
    pwdata_o <= $urandom;
    pstrb_o <= 4'($urandom);
    pprot_o <= 3'($urandom);
  endtask

  // One transfer. The setup phase starts at the next clock edge, or at the current one when
  // the caller has just woken on it and passes align = 0. Completed is clear when reset
  // (unless hold_in_reset is set) or the wait limit cut the transfer short. A transfer whose
  // PREADY comes earlier or later than its wait states is completed or waited for as the
  // protocol asks, and counted as an error. A caller that starts the next transfer at once
  // passes chain = 1, so the bus is not set idle in between: Verilator does not keep the order
  // of the two nonblocking writes of psel_o that a task call apart would make in one step.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                          output bit completed, input bit align = 1'b1, input bit chain = 1'b0);
    int unsigned waited;
    int unsigned expected;
    completed = 1'b0;
    rdata = '0;
    err = 1'b0;
    expected = expected_waits(write, addr);
    if (align) @(posedge clk_i);

    // Setup phase
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : $urandom;
    pstrb_o <= write ? strb : 4'b0000;
    pprot_o <= 3'($urandom);
    @(posedge clk_i);
    if (rst_ni !== 1'b1 && !hold_in_reset) begin
      aborts++;
      go_idle();
      return;
    end

    // Access phase until PREADY; cycles in reset do not count as waits
    penable_o <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (rst_ni !== 1'b1 && !hold_in_reset) begin
        aborts++;
        go_idle();
        return;
      end
      if (in_reset) begin
        waited = 0;
        continue;
      end
      if (pready_i === 1'b1) begin
        rdata = prdata_i;
        err = pslverr_i;
        completed = 1'b1;
        wait_cycles = waited;
        ready_cycle = cycle;
        access_cycle = cycle - longint'(waited);
        if (waited != expected) begin
          error($sformatf("%s of %h completed after %0d wait states, expected %0d",
                          write ? "write" : "read", addr, waited, expected));
        end
        if (!chain) go_idle();
        return;
      end
      waited++;
      if (waited >= wait_limit) begin
        timeouts++;
        error($sformatf("%s of %h saw no pready_o in %0d cycles", write ? "write" : "read", addr,
                        waited));
        go_idle();
        return;
      end
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic err,
                       input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit completed;
    transfer(1'b1, addr, data, strb, unused, err, completed);
    if (!completed) err = 1'b1;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    bit completed;
    transfer(1'b0, addr, '0, 4'h0, data, err, completed);
    if (!completed) err = 1'b1;
  endtask

endmodule
