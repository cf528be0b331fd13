// Register-file upset, bound into every yd_ram_1r1w

// The flip and the bookkeeping are written with blocking assignments from
// clocked processes, and the word arithmetic widens narrower fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module yd_ram_upset
  import yd_pkg::*;
  import yd_upset_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46,
    parameter int unsigned ENTRY_WIDTH = WIDTH,
    parameter int unsigned STORED_WIDTH = WIDTH,
    parameter bit PARITY = 1'b0
) (
    input logic                     clk_i,
    input logic                     rd_en_i,
    input logic [$clog2(DEPTH)-1:0] rd_addr_i,
    input logic                     wr_en_i,
    input logic [$clog2(DEPTH)-1:0] wr_addr_i
);

  int unsigned file;
  bit written[DEPTH];
  bit read_since_write[DEPTH];

  initial begin
    foreach (written[a]) begin
      written[a] = 1'b0;
      read_since_write[a] = 1'b0;
    end
    if (PARITY) file = register_file($sformatf("%m"), DEPTH, WIDTH, ENTRY_WIDTH, STORED_WIDTH);
  end

  // Record the accesses of each edge
  always @(posedge clk_i) begin
    if (PARITY && tb_top.rst_n === 1'b1) begin
      if (wr_en_i === 1'b1 && !$isunknown(wr_addr_i)) begin
        written[wr_addr_i] = 1'b1;
        read_since_write[wr_addr_i] = 1'b0;
        note_access(file, 32'(wr_addr_i), tb_top.cycle);
      end
      if (rd_en_i === 1'b1 && !$isunknown(rd_addr_i)) begin
        read_since_write[rd_addr_i] = 1'b1;
        note_access(file, 32'(rd_addr_i), tb_top.cycle);
      end
    end
  end

  // Forget the written words and the open flips at a reset
  always @(negedge tb_top.rst_n) begin
    foreach (written[a]) written[a] = 1'b0;
    forget();
  end

  // A word may be flipped when it was written since reset, no flip of its
  // table and address is open, and no copy of it was read or written in the
  // last QuietCycles edges or is accessed in this cycle. The queue payload
  // and the waiting stride jobs are read once, ahead of their use, so their
  // words are flipped only before that read.
  function automatic bit may_flip(yd_par_table_e table_id, int unsigned address, longint now);
    if (!written[address] || is_open(table_id, address) || !quiet(table_id, address, now)) begin
      return 1'b0;
    end
    if (rd_en_i !== 1'b0 && 32'(rd_addr_i) == address) return 1'b0;
    if (wr_en_i !== 1'b0 && 32'(wr_addr_i) == address) return 1'b0;
    if ((table_id == YD_PAR_QUEUE_PAYLOAD || table_id == YD_PAR_STRIDE_WAIT) &&
        read_since_write[address]) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Choose a word and a bit in the middle of the cycle, after the design's
  // inputs have settled. The test flips it.
  always @(negedge tb_top.clk) begin
    #1ns;
    if (PARITY && state == UPSET_ASKED && ask_file == file) begin
      yd_par_table_e table_id;
      int unsigned   choices  [$];
      table_id = files[file].table_id;
      choices.delete();
      for (int a = 0; a < DEPTH; a++) if (may_flip(table_id, a, tb_top.cycle)) choices.push_back(a);
      if (choices.size() == 0) begin
        state = UPSET_DECLINED;
        declined++;
      end else begin
        chosen_address = choices[ask_draw%choices.size()];
        chosen_bit = ask_bit_draw % STORED_WIDTH;
        state = UPSET_CHOSEN;
      end
    end
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */

bind yd_ram_1r1w yd_ram_upset #(
    .DEPTH       (DEPTH),
    .WIDTH       (WIDTH),
    .ENTRY_WIDTH (ENTRY_WIDTH),
    .STORED_WIDTH(StoredW),
    .PARITY      (PARITY)
) u_upset (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i)
);
