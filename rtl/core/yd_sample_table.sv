// Yardarm-PF sample table

`include "yd_assert.svh"

module yd_sample_table
  import yd_pkg::*;
#(
    localparam int unsigned ParTables = int'(YD_PAR_SAMPLE_QUEUE) - int'(YD_PAR_SAMPLE_COUNTS) + 1
) (
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Scan mode opens the clock gates. It reads low where it is not connected.
    input logic test_en_i = 1'b0,
    input yd_cfg_t cfg_i,

    // Demand and report ports
    input yd_sample_demand_t    demand_i,
    input logic                 alloc_i,
    input yd_pc_engine_report_t confirm_i,
    input yd_pc_report_t        filter_report_i,
    input yd_pc_engine_report_t issue_report_i,
    input logic                 flush_i,

    // Demand entry a cycle ahead, from the allocation lookup
    input logic          lookup_valid_i,
    input yd_alloc_idx_t lookup_entry_i,

    // Allocation table tags
    input logic [YD_ALLOC_ENTRIES-1:0]                     tag_valid_i,
    input logic [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] tag_i,

    // Evaluation queue
    input  logic           snap_ready_i,
    output logic           snap_valid_o,
    output yd_epoch_snap_t snap_o,

    // Entries whose allocation states were lost to a parity error, each
    // cleared as at a dead reset
    input logic [YD_ALLOC_ENTRIES-1:0] state_lost_i,

    // Dead reset and events
    output yd_dead_reset_t dead_reset_o,
    output logic           evt_epoch_close_o,
    output logic           evt_epoch_postponed_o,
    output logic           evt_dead_reset_o,

    // Parity of the sample counts, the demand and dead counters and the
    // queued counts, in the order of their table numbers
    input  logic          [ParTables-1:0] par_inject_i,
    output logic          [ParTables-1:0] par_inject_taken_o,
    output yd_par_error_t [ParTables-1:0] par_error_o
);

  logic                                issue_hit;
  yd_alloc_idx_t                       issue_entry;
  logic                                confirm_hit;
  yd_alloc_idx_t                       confirm_entry;
  logic                                filter_hit;
  yd_alloc_idx_t                       filter_entry;
  yd_count_t      [YD_NUM_ENGINES-1:0] snap_issued;
  yd_count_t      [YD_NUM_ENGINES-1:0] snap_confirmed;
  logic                                dead_fire;
  logic                                close_push;
  logic                                close_postpone;
  logic                                entry_clear;
  logic                                queue_full;
  logic           [               1:0] lane_lost;
  yd_alloc_idx_t  [               1:0] lane_lost_entry;
  logic                                snap_lost;
  logic                                queue_restart;
  yd_alloc_idx_t                       queue_restart_entry;

  localparam int unsigned ParCounts = 0;
  localparam int unsigned ParDemand = int'(YD_PAR_DEMAND_STATE) - int'(YD_PAR_SAMPLE_COUNTS);
  localparam int unsigned ParQueue = int'(YD_PAR_SAMPLE_QUEUE) - int'(YD_PAR_SAMPLE_COUNTS);

  // Find the reports' entries by PC hash
  yd_sample_lookup u_issue_lookup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (issue_report_i.valid),
      .hash_i     (issue_report_i.pc_hash),
      .tag_valid_i(tag_valid_i),
      .tag_i      (tag_i),
      .hit_o      (issue_hit),
      .entry_o    (issue_entry)
  );

  yd_sample_lookup u_confirm_lookup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (confirm_i.valid),
      .hash_i     (confirm_i.pc_hash),
      .tag_valid_i(tag_valid_i),
      .tag_i      (tag_i),
      .hit_o      (confirm_hit),
      .entry_o    (confirm_entry)
  );

  yd_sample_lookup u_filter_lookup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (filter_report_i.valid),
      .hash_i     (filter_report_i.pc_hash),
      .tag_valid_i(tag_valid_i),
      .tag_i      (tag_i),
      .hit_o      (filter_hit),
      .entry_o    (filter_entry)
  );

  // Count issued and confirmed prefetches per entry and engine
  yd_sample_counts u_counts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .issue_hit_i     (issue_hit),
      .issue_entry_i   (issue_entry),
      .issue_engine_i  (issue_report_i.engine),
      .confirm_hit_i   (confirm_hit),
      .confirm_entry_i (confirm_entry),
      .confirm_engine_i(confirm_i.engine),
      .lookup_valid_i  (lookup_valid_i),
      .lookup_entry_i  (lookup_entry_i),
      .demand_valid_i  (demand_i.valid),
      .demand_entry_i  (demand_i.entry),
      .alloc_i           (alloc_i),
      .entry_clear_i     (entry_clear),
      .state_lost_i      (state_lost_i),
      .restart_i         (queue_restart),
      .restart_entry_i   (queue_restart_entry),
      .snap_issued_o     (snap_issued),
      .snap_confirmed_o  (snap_confirmed),
      .lane_lost_o       (lane_lost),
      .lane_lost_entry_o (lane_lost_entry),
      .snap_lost_o       (snap_lost),
      .par_inject_i      (par_inject_i[ParCounts]),
      .par_inject_taken_o(par_inject_taken_o[ParCounts]),
      .par_error_o       (par_error_o[ParCounts])
  );

  // Count demands toward the epoch close and the dead reset
  yd_sample_epoch u_epoch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .cfg_i           (cfg_i),
      .lookup_valid_i  (lookup_valid_i),
      .lookup_entry_i  (lookup_entry_i),
      .demand_valid_i  (demand_i.valid),
      .demand_entry_i  (demand_i.entry),
      .has_ia_i        (demand_i.has_ia),
      .alloc_i         (alloc_i),
      .filter_hit_i    (filter_hit),
      .filter_entry_i  (filter_entry),
      .flush_i         (flush_i),
      .queue_full_i      (queue_full),
      .state_lost_i      (state_lost_i),
      .lane_lost_i       (lane_lost),
      .lane_lost_entry_i (lane_lost_entry),
      .snap_lost_i       (snap_lost),
      .restart_i         (queue_restart),
      .restart_entry_i   (queue_restart_entry),
      .dead_fire_o       (dead_fire),
      .close_push_o      (close_push),
      .close_postpone_o  (close_postpone),
      .entry_clear_o     (entry_clear),
      .par_inject_i      (par_inject_i[ParDemand]),
      .par_inject_taken_o(par_inject_taken_o[ParDemand]),
      .par_error_o       (par_error_o[ParDemand])
  );

  // Queue closed epochs for the evaluator
  yd_sample_queue u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .demand_valid_i  (demand_i.valid),
      .alloc_i         (alloc_i),
      .push_i          (close_push),
      .push_entry_i    (demand_i.entry),
      .push_pc_hash_i  (demand_i.pc_hash),
      .push_issued_i   (snap_issued),
      .push_confirmed_i(snap_confirmed),
      .discard_i       (dead_fire),
      .discard_entry_i (demand_i.entry),
      .snap_ready_i    (snap_ready_i),
      .snap_valid_o    (snap_valid_o),
      .snap_o            (snap_o),
      .full_o            (queue_full),
      .restart_o         (queue_restart),
      .restart_entry_o   (queue_restart_entry),
      .par_inject_i      (par_inject_i[ParQueue]),
      .par_inject_taken_o(par_inject_taken_o[ParQueue]),
      .par_error_o       (par_error_o[ParQueue])
  );

  // Drive the dead reset and events
  assign dead_reset_o.valid = dead_fire;
  assign dead_reset_o.entry = demand_i.entry;
  assign dead_reset_o.pc_hash = demand_i.pc_hash;
  assign evt_epoch_close_o = close_push;
  assign evt_epoch_postponed_o = close_postpone;
  assign evt_dead_reset_o = dead_fire;

  // Output checks
  `YD_ASSERT_KNOWN(snap_valid_known, snap_valid_o)
  `YD_ASSERT_KNOWN(snap_known, snap_valid_o ? snap_o : '0)
  `YD_ASSERT_KNOWN(dead_reset_valid_known, dead_reset_o.valid)
  `YD_ASSERT_KNOWN(dead_reset_known, dead_reset_o.valid ? dead_reset_o : '0)
  `YD_ASSERT_KNOWN(evt_known, {evt_epoch_postponed_o, evt_dead_reset_o})
  `YD_ASSERT(dead_reset_with_demand, dead_reset_o.valid |-> demand_i.valid)

  // Coverage
  `YD_COVER(cover_dead_reset_full_queue, dead_fire && queue_full)

endmodule
