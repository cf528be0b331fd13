// Sample table epoch and dead counters

`include "yd_assert.svh"

module yd_sample_epoch
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_en_i,
    // Only the epoch length and dead threshold are read
    /* verilator lint_off UNUSEDSIGNAL */
    input yd_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Demand entry a cycle ahead, then the demand itself
    input logic          lookup_valid_i,
    input yd_alloc_idx_t lookup_entry_i,
    input logic          demand_valid_i,
    input yd_alloc_idx_t demand_entry_i,
    input logic          has_ia_i,
    input logic          alloc_i,

    // Filter report found in the table
    input logic          filter_hit_i,
    input yd_alloc_idx_t filter_entry_i,
    input logic          flush_i,
    input logic          queue_full_i,

    // Entries whose allocation states were lost, cleared as at a dead reset
    input logic [YD_ALLOC_ENTRIES-1:0] state_lost_i,

    // Count words lost to parity, whose entries restart their epoch: a lane's
    // entry, the demand's snapshot and a queued snapshot's entry
    input logic          [1:0] lane_lost_i,
    input yd_alloc_idx_t [1:0] lane_lost_entry_i,
    input logic                snap_lost_i,
    input logic                restart_i,
    input yd_alloc_idx_t       restart_entry_i,

    // Epoch close and dead reset of the demand's entry
    output logic dead_fire_o,
    output logic close_push_o,
    output logic close_postpone_o,
    output logic entry_clear_o,

    // Parity of the demand and dead counters
    input  logic          par_inject_i,
    output logic          par_inject_taken_o,
    output yd_par_error_t par_error_o
);

  // Demand and dead counters of one entry. The wrapper places the 16 bits
  // and their parity bit in one 64 x 64 register file.
  typedef struct packed {
    logic [YD_EPOCH_W-1:0] demand_count;
    logic [YD_DEAD_W-1:0]  dead_count;
  } demand_state_t;

  localparam int unsigned StateWordW = $bits(demand_state_t);

  // The proofs run on one clock, so they read each clock gate as an enable of
  // the flops behind it. The simulation and synthesis builds gate the clock.
`ifdef YD_ONE_CLOCK
  localparam bit GateByEnable = 1'b1;
`else
  localparam bit GateByEnable = 1'b0;
`endif

  // A set clear bit makes an entry read as zero until its next write, and a
  // set restart bit does the same for its demand counter alone
  logic [YD_ALLOC_ENTRIES-1:0] state_clear_q;
  logic [YD_ALLOC_ENTRIES-1:0] state_clear_d;
  logic [YD_ALLOC_ENTRIES-1:0] epoch_restart_q;
  logic [YD_ALLOC_ENTRIES-1:0] epoch_restart_d;
  logic [YD_ALLOC_ENTRIES-1:0] filter_flag_d;
  logic state_forward_valid_q;
  yd_alloc_idx_t state_forward_entry_q;
  demand_state_t state_forward_q;
  logic [YD_ALLOC_ENTRIES-1:0] filter_flag_q;

  demand_state_t state_read;
  logic state_read_error;
  logic state_lost;
  logic epoch_restart;
  logic close_blocked;
  logic state_forward;
  demand_state_t state_view;
  demand_state_t state_write;
  logic [YD_EPOCH_W-1:0] count_base;
  logic [YD_EPOCH_W:0] count_kept;
  logic [YD_EPOCH_W:0] count_next;
  logic count_reached;
  logic [YD_DEAD_W-1:0] dead_base;
  logic [YD_DEAD_W:0] dead_next;
  logic flag_seen;
  logic dead_fire;
  logic close_due;
  logic close_push;
  logic close_postpone;
  logic forward_clk;

  // Read the demand and dead counters a cycle ahead
  yd_ram_1r1w #(
      .DEPTH (YD_ALLOC_ENTRIES),
      .WIDTH (StateWordW),
      .PARITY(1'b1)
  ) u_demand_state (
      .clk_i      (clk_i),
      .rd_en_i    (lookup_valid_i),
      .rd_addr_i  (lookup_entry_i),
      .rd_data_o  (state_read),
      .rd_error_o (state_read_error),
      .wr_en_i    (demand_valid_i),
      .wr_addr_i  (demand_entry_i),
      .wr_data_i  (state_write),
      .wr_inject_i(par_inject_i && demand_valid_i)
  );

  // Forward last cycle's write past the register file. A read word that
  // fails parity reads as zero, and an allocation makes no use of it.
  assign state_forward = state_forward_valid_q && state_forward_entry_q == demand_entry_i;
  assign state_lost = demand_valid_i && !alloc_i && !state_clear_q[demand_entry_i]
      && !state_forward && state_read_error;

  always_comb begin
    if (state_clear_q[demand_entry_i] || state_lost) begin
      state_view = '0;
    end else if (state_forward) begin
      state_view = state_forward_q;
    end else begin
      state_view = state_read;
    end
  end

  // Restart the epoch ahead of the demand when its entry's counts were lost,
  // earlier or by a lane in this cycle
  always_comb begin
    epoch_restart = epoch_restart_q[demand_entry_i] || snap_lost_i;
    for (int l = 0; l < 2; l++) begin
      if (lane_lost_i[l] && lane_lost_entry_i[l] == demand_entry_i) begin
        epoch_restart = 1'b1;
      end
    end
  end

  // Apply the allocation clear ahead of the demand
  assign count_base = alloc_i ? '0 : state_view.demand_count;
  assign dead_base = alloc_i ? '0 : state_view.dead_count;

  // Count a same-cycle filter report as arriving before the demand
  assign flag_seen = (!alloc_i && filter_flag_q[demand_entry_i]) ||
      (filter_hit_i && filter_entry_i == demand_entry_i);

  // Advance the dead counter
  assign dead_next = flag_seen ? '0 : {1'b0, dead_base} + 1'b1;
  assign dead_fire = demand_valid_i && has_ia_i && dead_next >= {1'b0, cfg_i.dead_threshold};

  // Close the epoch. No close is taken from a demand whose own snapshot or
  // counters failed parity.
  // A restart is found late, from the snapshot's parity, so it selects
  // between the compare of the kept count and that of a count of one rather
  // than feeding the adder.
  assign close_blocked = snap_lost_i || state_lost;
  assign count_kept = {1'b0, count_base} + 1'b1;
  assign count_next = epoch_restart ? (YD_EPOCH_W + 1)'(1) : count_kept;
  assign count_reached = epoch_restart ? (cfg_i.epoch_len <= YD_EPOCH_W'(1))
      : (count_kept >= {1'b0, cfg_i.epoch_len});
  assign close_due = demand_valid_i && !close_blocked && count_reached;
  assign close_push = close_due && !dead_fire && !queue_full_i;
  assign close_postpone = close_due && !dead_fire && queue_full_i;

  assign dead_fire_o = dead_fire;
  assign close_push_o = close_push;
  assign close_postpone_o = close_postpone;
  assign entry_clear_o = demand_valid_i && (alloc_i || dead_fire || close_push || close_blocked);

  // Form the demand's write of its counters
  always_comb begin
    if (dead_fire || close_push) begin
      state_write.demand_count = '0;
    end else if (close_postpone) begin
      state_write.demand_count = cfg_i.epoch_len;
    end else begin
      state_write.demand_count = count_next[YD_EPOCH_W-1:0];
    end

    if (dead_fire) begin
      state_write.dead_count = '0;
    end else if (has_ia_i) begin
      state_write.dead_count = dead_next[YD_DEAD_W-1:0];
    end else begin
      state_write.dead_count = dead_base;
    end
  end

  // Update the filter flags and the demand state bookkeeping. A flush clears
  // every entry, including one written in the same cycle, and so does a lost
  // allocation state for its entry. A demand write ends its entry's restart,
  // which it has taken, but a restart from the queue in the same cycle comes
  // after it.
  always_comb begin
    state_clear_d = state_clear_q;
    filter_flag_d = filter_flag_q;
    epoch_restart_d = epoch_restart_q;
    for (int l = 0; l < 2; l++) begin
      if (lane_lost_i[l]) begin
        epoch_restart_d[lane_lost_entry_i[l]] = 1'b1;
      end
    end
    if (filter_hit_i) begin
      filter_flag_d[filter_entry_i] = 1'b1;
    end
    if (demand_valid_i) begin
      filter_flag_d[demand_entry_i] = 1'b0;
      state_clear_d[demand_entry_i] = 1'b0;
      epoch_restart_d[demand_entry_i] = 1'b0;
    end
    if (restart_i) begin
      epoch_restart_d[restart_entry_i] = 1'b1;
    end
    state_clear_d = state_clear_d | state_lost_i;
    filter_flag_d = filter_flag_d & ~state_lost_i;
    if (flush_i) begin
      state_clear_d = '1;
      filter_flag_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_clear_q <= '1;
      epoch_restart_q <= '0;
      state_forward_valid_q <= 1'b0;
      filter_flag_q <= '0;
    end else begin
      state_forward_valid_q <= demand_valid_i;
      state_clear_q <= state_clear_d;
      epoch_restart_q <= epoch_restart_d;
      filter_flag_q <= filter_flag_d;
    end
  end

  // Report a failing word in the cycle of the demand that rewrites it
  always_comb begin
    par_error_o = '0;
    par_error_o.table_id = YD_PAR_DEMAND_STATE;
    par_error_o.valid = state_lost;
    par_error_o.index = YD_PAR_INDEX_W'(demand_entry_i);
  end

  assign par_inject_taken_o = par_inject_i && demand_valid_i;

  // Keep the forwarded write with each demand
  if (GateByEnable) begin : g_enable
    assign forward_clk = clk_i;
  end else begin : g_gate
    yd_clock_gate u_forward_gate (
        .clk_i    (clk_i),
        .en_i     (demand_valid_i),
        .test_en_i(test_en_i),
        .clk_o    (forward_clk)
    );
  end

  always_ff @(posedge forward_clk) begin
    if (!GateByEnable || demand_valid_i) begin
      state_forward_entry_q <= demand_entry_i;
      state_forward_q <= state_write;
    end
  end

`ifndef SYNTHESIS
  // Every entry without a pending clear passes parity while no flip is
  // injected and no stored bit is upset, which the proofs hold as an
  // invariant
  // Read by the formal wrappers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [YD_ALLOC_ENTRIES-1:0] state_parity_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int entry = 0; entry < YD_ALLOC_ENTRIES; entry++) begin
      state_parity_ok[entry] = state_clear_q[entry] || !(^u_demand_state.mem_q[entry]);
    end
  end

  // Closed gates hold their flops
  logic forward_open_q;
  demand_state_t forward_seen_q;

  always_ff @(posedge clk_i) begin
    forward_open_q <= demand_valid_i || test_en_i;
    forward_seen_q <= state_forward_q;
  end
`endif

  // Demand checks
  `YD_ASSERT(postpone_holds_count, close_postpone |-> state_write.demand_count == cfg_i.epoch_len)
  `YD_ASSERT(state_forward_matches_ram,
             state_forward_valid_q |-> u_demand_state.mem_q[state_forward_entry_q][StateWordW-1:0]
                 == state_forward_q)
  `YD_ASSERT(flush_clears_state, flush_i |=> &state_clear_q)
  `YD_ASSERT(forward_holds, !forward_open_q |-> state_forward_q == forward_seen_q)
  `YD_ASSERT_ONEHOT0(one_close_outcome, {dead_fire, close_push, close_postpone})

  // Parity outcomes. A demand whose counts or counters were lost closes no
  // epoch and restarts its counts.
  `YD_ASSERT(lost_closes_nothing, close_blocked |-> !close_push && !close_postpone && entry_clear_o)
  `YD_ASSERT(restart_counts_from_zero, demand_valid_i && epoch_restart |-> count_next == 1)
  `YD_ASSERT(lost_state_reads_zero, state_lost |-> state_view == '0)
  `YD_ASSERT(lost_allocation_clears, |state_lost_i |=> ($past(state_lost_i) & ~state_clear_q) == '0)
  `YD_ASSERT_KNOWN(parity_known, {par_error_o.valid, par_inject_taken_o})

  // Coverage
  `YD_COVER(cover_state_lost, state_lost)
  `YD_COVER(cover_epoch_restart, demand_valid_i && epoch_restart_q[demand_entry_i])
  `YD_COVER(cover_postpone, close_postpone)
  `YD_COVER(cover_filter_same_cycle, demand_valid_i && filter_hit_i && filter_entry_i == demand_entry_i)

endmodule
