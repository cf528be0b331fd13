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

  // Cycles of access phase before a transfer is given up, and whether a transfer holds its
  // phase through reset instead of dropping it
  int unsigned wait_limit;
  bit hold_in_reset;
  int unsigned timeouts;
  int unsigned aborts;
  int unsigned wait_cycles;

  initial begin
    wait_limit = 64;
    hold_in_reset = 1'b0;
    timeouts = 0;
    aborts = 0;
    wait_cycles = 0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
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
  // (unless hold_in_reset is set) or the wait limit cut the transfer short.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                          output bit completed, input bit align = 1'b1);
    int unsigned waited;
    completed = 1'b0;
    rdata = '0;
    err = 1'b0;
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

    // Access phase until PREADY
    penable_o <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (rst_ni !== 1'b1 && !hold_in_reset) begin
        aborts++;
        go_idle();
        return;
      end
      if (pready_i === 1'b1) begin
        rdata = prdata_i;
        err = pslverr_i;
        completed = 1'b1;
        wait_cycles = waited;
        go_idle();
        return;
      end
      waited++;
      if (waited >= wait_limit) begin
        timeouts++;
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
