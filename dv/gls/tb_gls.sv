// Gate-level testbench of yd_pf

`timescale 1ns / 10ps

module tb_gls;

  localparam int ClockPeriod = 10;
  localparam int Spacing = 16;
  localparam int Demands = 56;
  localparam int EpochLen = 16;
  localparam int ConsDegree = 3;
  localparam int ProficiencyBoundary = 128;
  localparam int DeficiencyBoundary = 13;
  localparam int MaxLines = 512;
  localparam int WatchdogCycles = 4000;

  // Register offsets and counter numbers of the interface specification
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegThresh = 12'h008;
  localparam logic [11:0] RegEpoch = 12'h010;
  localparam logic [11:0] RegCounterLo = 12'h100;
  localparam int CounterIssuedStride = 17;
  localparam int CounterConfirmedStride = 21;

  // Wait states of the interface specification
  localparam int RegWaitStates = 1;
  localparam int CounterWaitStates = 2;

  localparam logic [46:0] TestPc = 47'h0000_4bad_c0de;
  localparam logic [49:0] FirstLine = 50'h00_0010_0000;
  localparam logic [15:0] TestAsid = 16'h0001;

  logic clk;
  logic rst_ni;
  logic test_en_i;
  logic [118:0] obs_i;
  logic pf_valid_o;
  logic pf_ready_i;
  logic [52:0] pf_o;
  logic [52:0] fb_unused_i;
  logic [52:0] fb_late_i;
  logic md_req_valid_o;
  logic md_req_ready_i;
  logic [528:0] md_req_o;
  logic md_rsp_valid_i;
  logic md_rsp_ready_o;
  logic [515:0] md_rsp_i;
  logic [1:0] congestion_i;
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [11:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [3:0] pstrb_i;
  logic [2:0] pprot_i;
  logic pready_o;
  logic [31:0] prdata_o;
  logic pslverr_o;
  logic err_irq_o;

  yd_pf dut (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .test_en_i(test_en_i),
      .obs_i(obs_i),
      .pf_valid_o(pf_valid_o),
      .pf_ready_i(pf_ready_i),
      .pf_o(pf_o),
      .fb_unused_i(fb_unused_i),
      .fb_late_i(fb_late_i),
      .md_req_valid_o(md_req_valid_o),
      .md_req_ready_i(md_req_ready_i),
      .md_req_o(md_req_o),
      .md_rsp_valid_i(md_rsp_valid_i),
      .md_rsp_ready_o(md_rsp_ready_o),
      .md_rsp_i(md_rsp_i),
      .congestion_i(congestion_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .err_irq_o(err_irq_o)
  );

  // Clock and cycle count. Inputs are driven and outputs sampled at the falling
  // edge, so cycle c is the cycle that begins at rising edge c.
  int cycle;
  bit out_of_reset;

`ifdef YD_GATE
  // Unknown register file inputs after reset release, counted by the macro models
  int regfile_errors = 0;
`endif

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Expected prefetch lines and their issue cycles
  logic [49:0] expect_line[MaxLines];
  int expect_cycle[MaxLines];
  int expect_demand[MaxLines];
  int expect_count;
  int expect_next;
  int confirm_count;

  task automatic fail(input string what);
    $display("FAIL gls_stride_aggressive: %s (cycle %0d)", what, cycle);
    $fatal(1);
  endtask

  // Check the control outputs and the issue port every cycle
  logic [4:0] controls;
  assign controls = {pf_valid_o, md_req_valid_o, md_rsp_ready_o, pready_o, pslverr_o};

  always @(negedge clk) begin
    if (out_of_reset) begin
      if ((^controls) === 1'bx) begin
        fail($sformatf("control output unknown: pf_valid %b md_req_valid %b md_rsp_ready %b pready %b pslverr %b",
                       pf_valid_o, md_req_valid_o, md_rsp_ready_o, pready_o, pslverr_o));
      end
      if (md_req_valid_o) fail("metadata request with the temporal engine disabled");
      if (err_irq_o !== 1'b0) fail($sformatf("err_irq_o %b without a parity injection", err_irq_o));
      if (pready_o && !(psel_i && penable_i)) fail("PREADY high outside an access phase");
      if (pslverr_o && !pready_o) fail("PSLVERR high outside a PREADY cycle");
      if (prdata_o !== 32'd0 && !(pready_o && !pwrite_i && !pslverr_o)) begin
        fail($sformatf("PRDATA %h outside the PREADY cycle of a read", prdata_o));
      end
      if (expect_next < expect_count && expect_cycle[expect_next] < cycle) begin
        fail($sformatf("line %h of demand %0d missing or late, expected in cycle %0d",
                       expect_line[expect_next], expect_demand[expect_next],
                       expect_cycle[expect_next]));
      end
      if (pf_valid_o && pf_ready_i) begin
        if (expect_next >= expect_count) begin
          fail($sformatf("unexpected prefetch of line %h", pf_o[52:3]));
        end else if (pf_o[52:3] !== expect_line[expect_next]) begin
          fail($sformatf("prefetch of line %h out of order, expected line %h of demand %0d",
                         pf_o[52:3], expect_line[expect_next], expect_demand[expect_next]));
        end else if (cycle < expect_cycle[expect_next]) begin
          fail($sformatf("line %h of demand %0d early, expected in cycle %0d",
                         pf_o[52:3], expect_demand[expect_next], expect_cycle[expect_next]));
        end else if (pf_o[2:0] !== 3'b001) begin
          fail($sformatf("line %h with fill and engine %b, expected L2 fill from stride",
                         pf_o[52:3], pf_o[2:0]));
        end
        expect_next = expect_next + 1;
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("cycle watchdog expired");
  end

  // APB transfer, setup phase in one cycle and access phase until PREADY
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input int wait_states, output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = write ? data : 32'd0;
    pstrb_i = write ? 4'hf : 4'h0;
    #1;
    if (pready_o !== 1'b0) fail($sformatf("PREADY not low in the setup phase at 0x%h", addr));
    @(negedge clk);
    penable_i = 1'b1;

    // Hold the access phase until PREADY and count the wait states
    waited = 0;
    #1;
    while (pready_o !== 1'b1) begin
      if (pready_o !== 1'b0) fail($sformatf("PREADY unknown in the access phase at 0x%h", addr));
      waited++;
      if (waited > wait_states) begin
        fail($sformatf("no PREADY after %0d wait states at 0x%h", wait_states, addr));
      end
      @(negedge clk);
      #1;
    end
    if (waited != wait_states) begin
      fail($sformatf("%0d wait states at 0x%h, expected %0d", waited, addr, wait_states));
    end
    if (pslverr_o !== 1'b0) fail($sformatf("PSLVERR at 0x%h", addr));
    rdata = prdata_o;
    @(negedge clk);
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, RegWaitStates, unused);
    $display("gls: wrote 0x%h to 0x%h", data, addr);
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    apb_transfer(1'b0, addr, 32'd0, RegWaitStates, value);
    $display("gls: read 0x%h from 0x%h", value, addr);
    if (value !== expected) fail($sformatf("read 0x%h from 0x%h, expected 0x%h", value, addr, expected));
  endtask

  task automatic read_counter(input int index, output logic [47:0] value);
    logic [31:0] low;
    logic [31:0] high;
    apb_transfer(1'b0, RegCounterLo + 12'(8 * index), 32'd0, CounterWaitStates, low);
    apb_transfer(1'b0, RegCounterLo + 12'(8 * index + 4), 32'd0, CounterWaitStates, high);
    value = {high[15:0], low};
  endtask

  // Reference of the stride entry, the allocation state and the sample counts
  int entry_valid;
  logic [15:0] entry_last;
  int entry_stride;
  int entry_confidence;
  int entry_generated;
  int state_ia;
  int state_level;
  int state_blocked;
  int demand_counter;
  int epoch_start;
  int epochs;
  bit issued_used[MaxLines];

  function automatic int clamp_degree(input int degree);
    if (degree > 9) return 9;
    if (degree < 1) return 1;
    return degree;
  endfunction

  function automatic int issues_between(input int from, input int to);
    int total;
    total = 0;
    for (int i = 0; i < expect_count; i++) begin
      if (expect_cycle[i] >= from && expect_cycle[i] < to) total++;
    end
    return total;
  endfunction

  // Confirmation cycles (n+3 of the confirming demand)
  int confirm_cycle[MaxLines];

  function automatic int confirms_between(input int from, input int to);
    int total;
    total = 0;
    for (int i = 0; i < confirm_count; i++) begin
      if (confirm_cycle[i] >= from && confirm_cycle[i] < to) total++;
    end
    return total;
  endfunction

  // Apply the epoch evaluation of the stride engine (design specification, State updates)
  task automatic close_epoch(input int close_cycle, input int demand);
    int issued;
    int confirmed;
    string verdict;
    string state_text;
    issued = issues_between(epoch_start, close_cycle);
    confirmed = confirms_between(epoch_start, close_cycle);
    epoch_start = close_cycle;
    epochs++;
    if (issued == 0) verdict = "NONE";
    else if (256 * confirmed >= ProficiencyBoundary * issued) verdict = "HIGH";
    else if (256 * confirmed < DeficiencyBoundary * issued) verdict = "LOW";
    else verdict = "MID";
    if (state_blocked) begin
      // IB depth counts down and holds at 0
    end else if (!state_ia) begin
      if (verdict == "HIGH") begin
        state_ia = 1;
        state_level = 0;
      end else if (verdict == "LOW") begin
        state_blocked = 1;
      end
    end else if (verdict == "HIGH") begin
      state_level = state_level < 5 ? state_level + 1 : 5;
    end else if (verdict == "MID" || verdict == "LOW") begin
      if (state_level == 0) state_ia = 0;
      else state_level = state_level - 1;
    end
    if (state_blocked) state_text = "IB";
    else if (state_ia) state_text = $sformatf("IA %0d", state_level);
    else state_text = "UI";
    $display("gls: epoch %0d closes at demand %0d: issued %0d, confirmed %0d, %s, stride now %s",
             epochs, demand, issued, confirmed, verdict, state_text);
  endtask

  // Predict the prefetches of demand k + 1 taken in cycle n (design specification, Stride engine)
  task automatic predict_demand(input int k, input int n, input logic [49:0] line);
    int degree;
    int delta;
    int base;
    int last_j;
    int slot;
    logic [49:0] candidate;

    // Confirm a prefetch whose line this demand hits, unpinned by its issue before n+2
    for (int i = 0; i < expect_count; i++) begin
      if (expect_line[i] == line && !issued_used[i]) begin
        issued_used[i] = 1'b1;
        if (expect_cycle[i] < n + 2) begin
          confirm_cycle[confirm_count] = n + 3;
          confirm_count++;
        end
      end
    end

    // Route with the state as it stands in n+1
    if (state_blocked) degree = 0;
    else if (state_ia) degree = clamp_degree(ConsDegree + state_level + 1);
    else degree = clamp_degree(ConsDegree);

    // Train the entry
    if (degree > 0) begin
      if (!entry_valid) begin
        entry_valid = 1;
        entry_last = line[15:0];
        entry_stride = 0;
        entry_confidence = 0;
        entry_generated = 0;
      end else begin
        delta = int'($signed(line[15:0] - entry_last));
        if (delta != 0) begin
          if (delta == entry_stride) begin
            entry_confidence = entry_confidence < 3 ? entry_confidence + 1 : 3;
            entry_generated = entry_generated > 0 ? entry_generated - 1 : 0;
          end else begin
            entry_generated = 0;
            if (entry_confidence >= 2) begin
              entry_confidence--;
            end else if (delta >= -32 && delta <= 32) begin
              entry_stride = delta;
              entry_confidence = 1;
            end else begin
              entry_stride = 0;
              entry_confidence = 0;
            end
          end
          entry_last = line[15:0];

          // Generate new lines nearest first, first one issued in n+6
          base = entry_generated;
          last_j = base;
          slot = 0;
          if (entry_confidence >= 2 && entry_stride != 0) begin
            for (int j = base + 1; j <= degree; j++) begin
              candidate = line + 50'(j * entry_stride);
              if (candidate[49:15] != line[49:15]) break;
              expect_line[expect_count] = candidate;
              expect_cycle[expect_count] = n + 6 + slot;
              expect_demand[expect_count] = k + 1;
              expect_count++;
              slot++;
              last_j = j;
            end
          end
          entry_generated = last_j;
        end
      end
    end

    // Count the demand and close the epoch in n+2
    demand_counter++;
    if (demand_counter >= EpochLen) begin
      demand_counter = 0;
      close_epoch(n + 2, k + 1);
    end
  endtask

  // Stimulus
  logic [47:0] counter_value;
  logic [49:0] line;
  int release_cycle;
  int demand_cycle;

  initial begin
    out_of_reset = 1'b0;
    expect_count = 0;
    expect_next = 0;
    confirm_count = 0;
    entry_valid = 0;
    state_ia = 0;
    state_level = 0;
    state_blocked = 0;
    demand_counter = 0;
    epoch_start = 0;
    epochs = 0;
    for (int i = 0; i < MaxLines; i++) issued_used[i] = 1'b0;

    rst_ni = 1'b1;
    test_en_i = 1'b0;
    obs_i = '0;
    pf_ready_i = 1'b1;
    fb_unused_i = '0;
    fb_late_i = '0;
    md_req_ready_i = 1'b1;
    md_rsp_valid_i = 1'b0;
    md_rsp_i = '0;
    congestion_i = 2'd0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;

    // Run the netlist's clock before reset, to show that its flops start at X. The
    // RTL gets a falling reset edge before its first clock edge instead, because its
    // assertions hold only after reset.
`ifdef YD_GATE
    repeat (3) @(negedge clk);
    if ((^controls) !== 1'bx) fail("every control output known before reset, so flops did not start at X");
    $display("gls: control outputs before reset %b (flops start at X)", controls);
`else
    $assertoff;
    #1;
`endif

    // Assert reset away from a clock edge and check the outputs in reset
    rst_ni = 1'b0;
    repeat (4) @(negedge clk);
`ifndef YD_GATE
    $asserton;
`endif
    if (controls !== 5'b00000) fail($sformatf("control outputs %b in reset, expected all low", controls));

    // Release it. The first cycle after reset begins at the second rising edge.
    rst_ni = 1'b1;
    release_cycle = cycle;
    @(negedge clk);
    @(negedge clk);
    if (cycle != release_cycle + 2) fail("reset release not counted");
    out_of_reset = 1'b1;
    if (controls !== 5'b00100) fail($sformatf("control outputs %b in the first cycle after reset", controls));
    $display("gls: out of reset in cycle %0d, control outputs known", cycle);

    // Stride engine only, short epochs, proficiency boundary of one half
    reg_write(RegCtrl, 32'h0000_0022);
    reg_write(RegEpoch, 32'(EpochLen));
    reg_write(RegThresh, {7'd0, 9'(DeficiencyBoundary), 7'd0, 9'(ProficiencyBoundary)});

    // Read the settings back
    reg_check(RegCtrl, 32'h0000_0022);
    reg_check(RegEpoch, 32'(EpochLen));
    reg_check(RegThresh, {7'd0, 9'(DeficiencyBoundary), 7'd0, 9'(ProficiencyBoundary)});

    // Send one demand every Spacing cycles, stride +1 in a 2 MB page
    line = FirstLine;
    for (int k = 0; k < Demands; k++) begin
      @(negedge clk);
      demand_cycle = cycle;
      obs_i = {1'b1, TestPc, line, 1'b1, 2'd0, 1'b0, 1'b0, TestAsid};
      predict_demand(k, demand_cycle, line);
      @(negedge clk);
      obs_i = '0;
      repeat (Spacing - 2) @(negedge clk);
      line = line + 50'd1;
    end
    if (!state_ia || state_level < 2) fail("the reference did not reach IA 2, so the test is too short");

    // Wait for the last prefetch
    while (expect_next < expect_count) @(negedge clk);
    repeat (4) @(negedge clk);
    $display("gls: %0d prefetches issued in order at their cycles", expect_count);

    // Read two event counters
    read_counter(CounterIssuedStride, counter_value);
    $display("gls: ISSUED1 %0d, expected %0d", counter_value, expect_count);
    if (counter_value !== 48'(expect_count)) fail("ISSUED1 differs from the specification");
    read_counter(CounterConfirmedStride, counter_value);
    $display("gls: CONFIRMED1 %0d, expected %0d", counter_value, confirm_count);
    if (counter_value !== 48'(confirm_count)) fail("CONFIRMED1 differs from the specification");

`ifdef YD_GATE
    if (regfile_errors != 0) begin
      fail($sformatf("%0d unknown register file enables or addresses after reset release", regfile_errors));
    end
    $display("gls: every register file enable and address known after reset release");
`endif
    $display("PASS gls_stride_aggressive");
    $finish;
  end

endmodule
