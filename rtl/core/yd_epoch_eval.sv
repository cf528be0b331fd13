// Yardarm-PF epoch evaluator

`include "yd_assert.svh"

module yd_epoch_eval
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Scan mode opens the clock gates. It reads low where it is not connected.
    input logic test_en_i = 1'b0,
    // Only the two thresholds are read
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snapshot from the evaluation queue
    input  logic           snap_valid_i,
    input  yd_epoch_snap_t snap_i,
    output logic           snap_ready_o,

    // Dead reset of an entry, matched by entry alone
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_dead_reset_t kill_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Verdicts, and the entry of next cycle's result a cycle ahead
    output logic            result_next_valid_o,
    output yd_alloc_idx_t   result_next_entry_o,
    output yd_eval_result_t result_o
);

  localparam int unsigned ProductW = YD_THRESH_W + YD_COUNT_W;
  localparam int unsigned LastEngine = YD_NUM_ENGINES - 1;

  typedef logic [ProductW-1:0] product_t;
  typedef logic [YD_ENGINE_W-1:0] engine_idx_t;

  // Thresholds of one evaluation
  typedef struct packed {
    logic [YD_THRESH_W-1:0] pb;
    logic [YD_THRESH_W-1:0] db;
  } thresh_t;

  // The proofs run on one clock, so they read each clock gate as an enable of
  // the flops behind it. The simulation and synthesis builds gate the clock.
`ifdef YD_ONE_CLOCK
  localparam bit GateByEnable = 1'b1;
`else
  localparam bit GateByEnable = 1'b0;
`endif

  // Stage 1 register: products of one engine
  typedef struct packed {
    logic          last;
    engine_idx_t   engine;
    yd_alloc_idx_t entry;
    yd_pc_hash_t   pc_hash;
    logic          none;
    product_t      confirmed_scaled;
    product_t      proficient;
    product_t      deficient;
  } product_stage_t;

  // Snapshot in evaluation
  logic busy_q;
  engine_idx_t engine_q;
  yd_epoch_snap_t snap_q;
  thresh_t thresh_q;

  product_stage_t product_d;
  product_stage_t product_q;
  logic product_valid_q;
  yd_verdict_e [YD_NUM_ENGINES-1:0] verdict_q;
  logic result_valid_q;
  yd_eval_result_t result_q;

  logic accept;
  logic kill_held;
  logic kill_product;
  logic kill_incoming;
  logic issue;
  yd_count_t issued;
  yd_count_t confirmed;
  yd_verdict_e verdict;
  logic result_fire;
  logic result_load;
  logic collect;

  // Gated clocks of the data registers, which have no reset
  logic snap_clk;
  logic product_clk;
  logic verdict_clk;
  logic result_clk;

  // Match the dead reset against each stage
  assign kill_held = kill_i.valid && kill_i.entry == snap_q.entry;
  assign kill_product = kill_i.valid && kill_i.entry == product_q.entry;
  assign kill_incoming = kill_i.valid && kill_i.entry == snap_i.entry;

  // Accept a snapshot as the last engine of the previous one issues
  assign snap_ready_o = !busy_q || engine_q == engine_idx_t'(LastEngine);
  assign accept = snap_valid_i && snap_ready_o;
  assign issue = busy_q && !kill_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      engine_q <= '0;
    end else begin
      if (accept) begin
        busy_q   <= !kill_incoming;
        engine_q <= '0;
      end else if (busy_q) begin
        busy_q   <= issue && engine_q != engine_idx_t'(LastEngine);
        engine_q <= engine_q + 1'b1;
      end
    end
  end

  // Take the snapshot with the thresholds of its take cycle, which every
  // engine's compare of this snapshot uses
  always_ff @(posedge snap_clk) begin
    if (!GateByEnable || accept) begin
      snap_q <= snap_i;
      thresh_q.pb <= cfg_i.pb;
      thresh_q.db <= cfg_i.db;
    end
  end

  // Stage 1: form both sides of each comparison
  assign issued = snap_q.issued[engine_q];
  assign confirmed = snap_q.confirmed[engine_q];

  always_comb begin
    product_d = '0;
    product_d.last = engine_q == engine_idx_t'(LastEngine);
    product_d.engine = engine_q;
    product_d.entry = snap_q.entry;
    product_d.pc_hash = snap_q.pc_hash;
    product_d.none = issued == '0;
    product_d.confirmed_scaled = product_t'({confirmed, 8'h00});
    product_d.proficient = product_t'(thresh_q.pb) * product_t'(issued);
    product_d.deficient = product_t'(thresh_q.db) * product_t'(issued);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= issue;
    end
  end

  // Load the products on every busy cycle. A dead reset only clears the
  // valid bit, because its entry compare is too deep for a gate enable.
  always_ff @(posedge product_clk) begin
    if (!GateByEnable || busy_q) begin
      product_q <= product_d;
    end
  end

  // Stage 2: compare and collect the verdicts
  always_comb begin
    if (product_q.none) begin
      verdict = YD_VERDICT_NONE;
    end else if (product_q.confirmed_scaled >= product_q.proficient) begin
      verdict = YD_VERDICT_HIGH;
    end else if (product_q.confirmed_scaled < product_q.deficient) begin
      verdict = YD_VERDICT_LOW;
    end else begin
      verdict = YD_VERDICT_MID;
    end
  end

  assign result_load = product_valid_q && product_q.last;
  assign result_fire = result_load && !kill_product;
  assign collect = product_valid_q && !product_q.last;

  always_ff @(posedge verdict_clk) begin
    if (!GateByEnable || collect) begin
      verdict_q[product_q.engine] <= verdict;
    end
  end

  // The result payload has no reset: it is read only behind its valid bit,
  // and it loads for a killed result too, so the gate needs no kill compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_fire;
    end
  end

  always_ff @(posedge result_clk) begin
    if (!GateByEnable || result_load) begin
      result_q.valid   <= 1'b1;
      result_q.entry   <= product_q.entry;
      result_q.pc_hash <= product_q.pc_hash;
      for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
        result_q.verdict[engine] <= engine == LastEngine ? verdict : verdict_q[engine];
      end
    end
  end

  always_comb begin
    result_o = result_q;
    result_o.valid = result_valid_q;
  end

  // Name the entry of next cycle's result, so the allocation table can read
  // its states ahead
  assign result_next_valid_o = result_fire;
  assign result_next_entry_o = product_q.entry;

  // Clock each data register group only when it loads
  if (GateByEnable) begin : g_enable
    assign snap_clk    = clk_i;
    assign product_clk = clk_i;
    assign verdict_clk = clk_i;
    assign result_clk  = clk_i;
  end else begin : g_gate
    yd_clock_gate u_snap_gate (
        .clk_i    (clk_i),
        .en_i     (accept),
        .test_en_i(test_en_i),
        .clk_o    (snap_clk)
    );
    yd_clock_gate u_product_gate (
        .clk_i    (clk_i),
        .en_i     (busy_q),
        .test_en_i(test_en_i),
        .clk_o    (product_clk)
    );
    yd_clock_gate u_verdict_gate (
        .clk_i    (clk_i),
        .en_i     (collect),
        .test_en_i(test_en_i),
        .clk_o    (verdict_clk)
    );
    yd_clock_gate u_result_gate (
        .clk_i    (clk_i),
        .en_i     (result_load),
        .test_en_i(test_en_i),
        .clk_o    (result_clk)
    );
  end

`ifndef SYNTHESIS
  // Name the conditions the checks below refer to
  logic last_issue;
  logic more_to_issue;
  logic products_zero;
  logic engine_follows;
  logic engine_next;
  engine_idx_t product_engine_q;

  assign last_issue = engine_q == engine_idx_t'(LastEngine);
  assign more_to_issue = busy_q && !kill_held && !last_issue;
  assign products_zero = product_q.proficient == '0 && product_q.deficient == '0;
  assign engine_follows = product_valid_q && !product_q.last && !kill_held;
  assign engine_next = product_q.engine == product_engine_q + 1'b1;

  // Keep the engine of the previous product for the order check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_engine_q <= '0;
    end else begin
      product_engine_q <= product_q.engine;
    end
  end

  // Arm the hold checks from the second clock edge after reset
  logic hold_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_armed_q <= 1'b0;
    end else begin
      hold_armed_q <= 1'b1;
    end
  end
`endif

  // Gated groups hold while their gates are closed
  `YD_ASSERT(snap_hold,
             hold_armed_q && !$past(accept || test_en_i) |-> $stable({snap_q, thresh_q}))
  `YD_ASSERT(product_hold, hold_armed_q && !$past(busy_q || test_en_i) |-> $stable(product_q))
  `YD_ASSERT(verdict_hold, hold_armed_q && !$past(collect || test_en_i) |-> $stable(verdict_q))
  `YD_ASSERT(result_hold,
             hold_armed_q && !$past(result_load || test_en_i) |->
                 $stable({result_q.entry, result_q.pc_hash, result_q.verdict}))

  // Pipeline checks
  `YD_ASSERT(engines_in_order, engine_follows |=> product_valid_q && engine_next)
  `YD_ASSERT(engine_advances, more_to_issue |=> busy_q && engine_q == $past(engine_q) + 1'b1)
  `YD_ASSERT(result_from_last_engine, result_o.valid |-> $past(product_valid_q && product_q.last))
  `YD_ASSERT(killed_result, product_valid_q && kill_product |=> !result_o.valid)
  `YD_ASSERT(none_has_zero_products, product_valid_q && product_q.none |-> products_zero)

  // Output checks
  `YD_ASSERT(thresh_from_take, accept |=> thresh_q == $past({cfg_i.pb, cfg_i.db}))
  `YD_ASSERT(result_named_ahead,
             result_o.valid |-> $past(result_next_valid_o) && $past(result_next_entry_o) == result_o.entry)

  // Output checks
  `YD_ASSERT_KNOWN(snap_ready_known, snap_ready_o)
  `YD_ASSERT_KNOWN(result_valid_known, result_o.valid)
  `YD_ASSERT_KNOWN(result_known, result_o.valid ? result_o : '0)

  // Coverage
  `YD_COVER(cover_killed_result_loaded, result_load && !result_fire)
  `YD_COVER(cover_back_to_back, accept && busy_q)
  `YD_COVER(cover_kill_in_flight, kill_held && busy_q)

endmodule
