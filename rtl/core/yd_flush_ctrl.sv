// ASID flush controller

`include "yd_assert.svh"

module yd_flush_ctrl
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                      flush_req_i,
    input logic [YD_NUM_ENGINES-1:0] engine_busy_i,
    input logic                      eval_busy_i,

    output logic flush_active_o,
    output logic flush_clear_o
);

  // Idle cycles in a row before the clear. Two cover the demand pipeline from
  // the intake to the engines, and two more cover an evaluation result, which
  // reaches the allocation table up to two cycles after eval_busy_i falls.
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);

  typedef enum logic [1:0] {
    FlushIdle  = 2'd0,
    FlushDrain = 2'd1,
    FlushClear = 2'd2
  } flush_state_e;

  flush_state_e              state_d;
  flush_state_e              state_q;
  logic         [QuietW-1:0] quiet_d;
  logic         [QuietW-1:0] quiet_q;
  logic                      all_idle;

  assign all_idle = (engine_busy_i == '0) && !eval_busy_i;

  // Step the flush sequence
  always_comb begin
    state_d = state_q;
    quiet_d = quiet_q;
    unique case (state_q)
      FlushIdle: begin
        quiet_d = '0;
        if (flush_req_i) begin
          state_d = FlushDrain;
        end
      end
      FlushDrain: begin
        if (!all_idle) begin
          quiet_d = '0;
        end else if (quiet_q == QuietW'(QuietCycles - 1)) begin
          state_d = FlushClear;
        end else begin
          quiet_d = quiet_q + 1'b1;
        end
      end
      FlushClear: begin
        quiet_d = '0;
        state_d = FlushIdle;
      end
      default: begin
        quiet_d = '0;
        state_d = FlushIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FlushIdle;
      quiet_q <= '0;
    end else begin
      state_q <= state_d;
      quiet_q <= quiet_d;
    end
  end

  assign flush_active_o = (state_q != FlushIdle);
  assign flush_clear_o  = (state_q == FlushClear);

  // Sequence checks
  `YD_ASSERT_KNOWN(state_known, state_q)
  `YD_ASSERT_KNOWN(inputs_known, {flush_req_i, engine_busy_i, eval_busy_i})
  `YD_ASSERT(state_legal, state_q inside {FlushIdle, FlushDrain, FlushClear})
  `YD_ASSERT_NEVER(request_while_active, flush_req_i && flush_active_o)
  `YD_ASSERT(request_starts_flush, flush_req_i |=> flush_active_o && !flush_clear_o)
  `YD_ASSERT(clear_inside_flush, flush_clear_o |-> flush_active_o)
  `YD_ASSERT(clear_one_cycle, flush_clear_o |=> !flush_clear_o && !flush_active_o)
  `YD_ASSERT(clear_after_quiet, flush_clear_o |-> $past(all_idle, 1) && $past(all_idle, 2) && $past
                              (all_idle, 3) && $past(all_idle, 4))
  `YD_ASSERT(clear_after_request, flush_clear_o |-> $past(flush_active_o, QuietCycles))
  `YD_ASSERT(active_until_clear, flush_active_o && !flush_clear_o |=> flush_active_o)
  `YD_COVER(cover_busy_during_drain, state_q == FlushDrain && !all_idle)
  `YD_COVER(cover_clear, flush_clear_o)

endmodule
