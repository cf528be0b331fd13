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

    // Only the engine enables and CLOCK_FORCE are used here, and only the
    // valid bit and the train bits of the routed demand
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_cfg_t                         cfg_i,
    input yd_routed_t                      routed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            record_valid_i,
    input logic                            flush_req_i,
    input logic       [YD_NUM_ENGINES-1:0] engine_busy_i,
    input logic                            snap_valid_i,
    input logic                            snap_ready_i,

    output logic                      flush_active_o,
    output logic                      flush_clear_o,
    output logic [YD_NUM_ENGINES-1:0] engine_clk_en_o
);

  // Idle cycles in a row before the clear. Two cover the demand pipeline from
  // the intake to the engines, and two more cover an evaluation result, which
  // reaches the allocation table up to two cycles after eval_busy falls.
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
  logic                      eval_busy;
  logic                      all_idle;
  logic                      in_reset_q;

  // A snapshot waits for the evaluator or is inside it
  assign eval_busy = snap_valid_i || !snap_ready_i;
  assign all_idle  = (engine_busy_i == '0) && !eval_busy;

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

  // Mark the reset and the first cycle after it. The gates take this flop
  // rather than the reset net, so that the reset input reaches no output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  assign flush_active_o = (state_q != FlushIdle);
  assign flush_clear_o  = (state_q == FlushClear);

  // Enable each engine for a routed demand, for pending work, during a flush,
  // when forced, in reset and in the cycle after it. Every term is a flop or a shallow decode of
  // flops. The stream, stride and spatial engines read their tables in the
  // routing cycle, so they are also enabled for every registered record while
  // their CTRL.ENGINE_EN bit is set. The lookup's train bit, which needs the
  // same bit, drives only their read enable.
  always_comb begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      engine_clk_en_o[e] = (routed_i.demand.valid && routed_i.route.eng[e].train) ||
          engine_busy_i[e] || flush_active_o || flush_clear_o || cfg_i.clock_force || in_reset_q;
    end
    engine_clk_en_o[YD_ENG_STREAM] = engine_clk_en_o[YD_ENG_STREAM] ||
        (record_valid_i && cfg_i.engine_en[YD_ENG_STREAM]);
    engine_clk_en_o[YD_ENG_STRIDE] = engine_clk_en_o[YD_ENG_STRIDE] ||
        (record_valid_i && cfg_i.engine_en[YD_ENG_STRIDE]);
    engine_clk_en_o[YD_ENG_SPATIAL] = engine_clk_en_o[YD_ENG_SPATIAL] ||
        (record_valid_i && cfg_i.engine_en[YD_ENG_SPATIAL]);
  end

  // Sequence checks
  `YD_ASSERT_KNOWN(state_known, state_q)
  `YD_ASSERT_KNOWN(inputs_known, {flush_req_i, engine_busy_i, snap_valid_i, snap_ready_i})
  `YD_ASSERT(state_legal, state_q inside {FlushIdle, FlushDrain, FlushClear})
  `YD_ASSERT_NEVER(request_while_active, flush_req_i && flush_active_o)
  `YD_ASSERT(request_starts_flush, flush_req_i |=> flush_active_o && !flush_clear_o)
  `YD_ASSERT(clear_inside_flush, flush_clear_o |-> flush_active_o)
  `YD_ASSERT(clear_one_cycle, flush_clear_o |=> !flush_clear_o && !flush_active_o)
  `YD_ASSERT(clear_after_quiet, flush_clear_o |-> $past(all_idle, 1) && $past(all_idle, 2) && $past
                              (all_idle, 3) && $past(all_idle, 4))
  `YD_ASSERT(clear_after_request, flush_clear_o |-> $past(flush_active_o, QuietCycles))
  `YD_ASSERT(active_until_clear, flush_active_o && !flush_clear_o |=> flush_active_o)
  `YD_ASSERT(gates_open_after_reset, $rose(rst_ni) |-> engine_clk_en_o == '1)
  `YD_COVER(cover_busy_during_drain, state_q == FlushDrain && !all_idle)
  `YD_COVER(cover_clear, flush_clear_o)

endmodule
