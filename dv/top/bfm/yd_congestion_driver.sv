// Congestion level driver

// The driver draws its level with blocking assignments in its clocked process,
// and a level argument is read in part
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module yd_congestion_driver
  import yd_pkg::*;
(
    input  logic                       clk_i,
    output logic [YD_CONGESTION_W-1:0] congestion_o
);

  // A fixed level, or a new random level after a random number of cycles
  logic [YD_CONGESTION_W-1:0] level;
  bit random_mode;
  int unsigned hold_min;
  int unsigned hold_max;
  int unsigned hold_left;
  longint unsigned changes;

  initial begin
    level = '0;
    random_mode = 1'b0;
    hold_min = 20;
    hold_max = 400;
    hold_left = 0;
    changes = 0;
    congestion_o = '0;
  end

  function automatic void set_level(int unsigned value);
    random_mode = 1'b0;
    level = YD_CONGESTION_W'(value);
  endfunction

  function automatic void start_random(int unsigned min_cycles, int unsigned max_cycles);
    hold_min = min_cycles;
    hold_max = max_cycles;
    hold_left = 0;
    random_mode = 1'b1;
  endfunction

  bit seeded = 1'b0;

  always @(posedge clk_i) begin
    if (!seeded) begin
      yd_tb_pkg::seed_process(2);
      seeded = 1'b1;
    end
    if (random_mode) begin
      if (hold_left == 0) begin
        level = YD_CONGESTION_W'($urandom);
        hold_left = hold_min + ($urandom % (hold_max - hold_min + 1));
        changes++;
      end else begin
        hold_left--;
      end
    end
    congestion_o <= level;
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
