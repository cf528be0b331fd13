// Register file test models for gate-level simulation
//
// These are test models of the ASAP7 fakeregfile macros, not RTL. Their ports
// follow the macros' Liberty pins, and their read timing follows the
// simulation model of yd_ram_1r1w: read data is registered one cycle after
// ren_in and held otherwise, and a read of the address written in the same
// cycle returns X. The platform's own Verilog of these macros is not
// used, because it ORs written data into the word, ignores the write mask and
// drives X on a cycle without a read.

`timescale 1ns / 10ps

module yd_regfile_model #(
    parameter integer WORDS = 32,
    parameter integer BITS = 46,
    parameter integer ADDR_BITS = 5,
    // Clock to read data, so that no flop races a gated clock in zero-delay simulation
    parameter real OUT_DELAY = 0.1
) (
    output reg [BITS-1:0] rdata_out,
    input [ADDR_BITS-1:0] raddr_in,
    input ren_in,
    input [BITS-1:0] wdata_in,
    input [ADDR_BITS-1:0] waddr_in,
    input wen_in,
    input [BITS-1:0] wmask_in,
    input rclk,
    input wclk
);

  reg [BITS-1:0] mem[0:WORDS-1];
  integer word;

  // Start every word and the read data at random data. A register file holds
  // arbitrary data at power-on, and the design masks a word it has not
  // written. Starting them at X instead would let the cell models turn a
  // masked word into X where a mask and its read bit meet again in the
  // netlist. The flops still start at X.
  function [BITS-1:0] random_word(input integer unused);
    integer part;
    begin
      random_word = {BITS{1'b0}};
      for (part = 0; part < BITS; part = part + 32) begin
        random_word = (random_word << 32) | $urandom;
      end
    end
  endfunction

  // Replace each unknown bit of a word by a random bit
  function [BITS-1:0] known(input [BITS-1:0] data);
    reg [BITS-1:0] noise;
    integer bit_index;
    begin
      noise = random_word(0);
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        known[bit_index] = (data[bit_index] === 1'b0 || data[bit_index] === 1'b1) ?
            data[bit_index] : noise[bit_index];
      end
    end
  endfunction

  initial begin
    rdata_out = random_word(0);
    for (word = 0; word < WORDS; word = word + 1) begin
      mem[word] = random_word(0);
    end
  end

  // Watch the block's reset, which the macros have no pin for. The testbench
  // named by YD_REGFILE_TB drives rst_ni and counts the reports in
  // regfile_errors.
  reg reset_seen = 1'b0;
  reg released = 1'b0;

  always @(`YD_REGFILE_TB.rst_ni) begin
    if (`YD_REGFILE_TB.rst_ni === 1'b0) reset_seen = 1'b1;
    if (`YD_REGFILE_TB.rst_ni === 1'b1 && reset_seen) released = 1'b1;
  end

  // Write the masked bits. Until the first reset release the flops hold X and
  // the design masks every word it has not written, so an unknown write leaves
  // random data. After release an unknown enable or address is reported and
  // leaves every word at X, and an unknown data bit is stored as X.
  always @(posedge wclk) begin
    if (released && wen_in !== 1'b0 && wen_in !== 1'b1) begin
      $error("%m: wen_in unknown at %0t after reset release", $time);
      `YD_REGFILE_TB.regfile_errors = `YD_REGFILE_TB.regfile_errors + 1;
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (released && wen_in === 1'b1 && ^waddr_in === 1'bx) begin
      $error("%m: waddr_in unknown at %0t after reset release", $time);
      `YD_REGFILE_TB.regfile_errors = `YD_REGFILE_TB.regfile_errors + 1;
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (released && wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && wen_in !== 1'b1 || wen_in === 1'b1 && ^waddr_in === 1'bx) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= random_word(0);
      end
    end else if (wen_in === 1'b1) begin
      mem[waddr_in] <= known((mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in));
    end
  end

  // Register the word on a read and hold it otherwise. A read of the address
  // written on the same edge gives X, because the macro views state no result.
  // An unknown enable or address gives random data until the first reset
  // release, and a report and X after it.
  always @(posedge rclk) begin
    if (released && ren_in !== 1'b0 && ren_in !== 1'b1) begin
      $error("%m: ren_in unknown at %0t after reset release", $time);
      `YD_REGFILE_TB.regfile_errors = `YD_REGFILE_TB.regfile_errors + 1;
      rdata_out <= #(OUT_DELAY) {BITS{1'bx}};
    end else if (released && ren_in === 1'b1 && ^raddr_in === 1'bx) begin
      $error("%m: raddr_in unknown at %0t after reset release", $time);
      `YD_REGFILE_TB.regfile_errors = `YD_REGFILE_TB.regfile_errors + 1;
      rdata_out <= #(OUT_DELAY) {BITS{1'bx}};
    end else if (ren_in !== 1'b0 && ren_in !== 1'b1 || ren_in === 1'b1 && ^raddr_in === 1'bx) begin
      rdata_out <= #(OUT_DELAY) random_word(0);
    end else if (ren_in === 1'b1 && wen_in !== 1'b0 && raddr_in === waddr_in) begin
      rdata_out <= #(OUT_DELAY) {BITS{1'bx}};
    end else if (ren_in === 1'b1) begin
      rdata_out <= #(OUT_DELAY) mem[raddr_in];
    end
  end

endmodule

module fakeregfile_32x46 (
    output [45:0] rdata_out,
    input [4:0] raddr_in,
    input ren_in,
    input [45:0] wdata_in,
    input [4:0] waddr_in,
    input wen_in,
    input [45:0] wmask_in,
    input rclk,
    input wclk
);

  yd_regfile_model #(
      .WORDS(32),
      .BITS(46),
      .ADDR_BITS(5)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in(raddr_in),
      .ren_in(ren_in),
      .wdata_in(wdata_in),
      .waddr_in(waddr_in),
      .wen_in(wen_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .wclk(wclk)
  );

endmodule

module fakeregfile_64x64 (
    output [63:0] rdata_out,
    input [5:0] raddr_in,
    input ren_in,
    input [63:0] wdata_in,
    input [5:0] waddr_in,
    input wen_in,
    input [63:0] wmask_in,
    input rclk,
    input wclk
);

  yd_regfile_model #(
      .WORDS(64),
      .BITS(64),
      .ADDR_BITS(6)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in(raddr_in),
      .ren_in(ren_in),
      .wdata_in(wdata_in),
      .waddr_in(waddr_in),
      .wen_in(wen_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .wclk(wclk)
  );

endmodule

module fakeregfile_128x64 (
    output [63:0] rdata_out,
    input [6:0] raddr_in,
    input ren_in,
    input [63:0] wdata_in,
    input [6:0] waddr_in,
    input wen_in,
    input [63:0] wmask_in,
    input rclk,
    input wclk
);

  yd_regfile_model #(
      .WORDS(128),
      .BITS(64),
      .ADDR_BITS(7)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in(raddr_in),
      .ren_in(ren_in),
      .wdata_in(wdata_in),
      .waddr_in(waddr_in),
      .wen_in(wen_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .wclk(wclk)
  );

endmodule
