// Yardarm-PF top level

`include "yd_assert.svh"

module yd_pf
  import yd_pkg::*;
  import yd_temporal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Observation
    input yd_obs_t obs_i,

    // Prefetch issue
    output logic       pf_valid_o,
    input  logic       pf_ready_i,
    output yd_pf_req_t pf_o,

    // Feedback
    input yd_feedback_t fb_unused_i,
    input yd_feedback_t fb_late_i,

    // Metadata request and response
    output logic       md_req_valid_o,
    input  logic       md_req_ready_i,
    output yd_md_req_t md_req_o,
    input  logic       md_rsp_valid_i,
    // Driven by the synchronized reset, see below
    /* verilator lint_off SYNCASYNCNET */
    output logic       md_rsp_ready_o,
    /* verilator lint_on SYNCASYNCNET */
    input  yd_md_rsp_t md_rsp_i,

    // Congestion
    input logic [YD_CONGESTION_W-1:0] congestion_i,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Parity error interrupt
    output logic        err_irq_o
);

  // Parity table range of each unit with parity
  localparam int unsigned TemporalParFirst = int'(YD_PAR_TEMPORAL_PREV);
  localparam int unsigned TemporalParLast = int'(YD_PAR_MD_MAP);

  // The synchronized reset clears the flops and also drives the ready
  // outputs and the assertions' disable condition.
  /* verilator lint_off SYNCASYNCNET */
  logic                                                            rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                                                            rst_ready;
  yd_cfg_t                                                         cfg;
  logic                 [ YD_CONGESTION_W-1:0]                     congestion_level;
  yd_degree_t                                                      congestion_clamp;
  yd_degree_t           [  YD_NUM_ENGINES-1:0]                     degree_cap;
  yd_throttle_status_t                                             throttle_status;

  // Record path
  logic                                                            record_valid;
  yd_demand_t                                                      demand;
  logic                                                            flush_req;
  logic                                                            flush_active;
  logic                                                            flush_clear;
  // The temporal engine reads no table in the routing cycle and takes no
  // lookup train bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [                   YD_NUM_ENGINES-1:0]           lookup_train;
  /* verilator lint_on UNUSEDSIGNAL */
  yd_alloc_idx_t                                                   lookup_entry;
  yd_routed_t                                                      routed;
  yd_sample_demand_t                                               sample_demand;
  logic                                                            sample_alloc;
  logic                 [YD_ALLOC_ENTRIES-1:0]                     alloc_tag_valid;
  logic                 [YD_ALLOC_ENTRIES-1:0][YD_ALLOC_TAG_W-1:0] alloc_tag;
  logic                                                            snap_valid;
  logic                                                            snap_ready;
  yd_epoch_snap_t                                                  snap;
  yd_eval_result_t                                                 eval_result;
  yd_dead_reset_t                                                  dead_reset;
  logic                                                            eval_next_valid;
  yd_alloc_idx_t                                                   eval_next_entry;

  // Engines
  logic                 [  YD_NUM_ENGINES-1:0]                     engine_clk_en;
  logic                 [  YD_NUM_ENGINES-1:0]                     engine_busy;
  logic                 [  YD_NUM_ENGINES-1:0]                     engine_train_drop;
  yd_activity_t         [  YD_NUM_ENGINES-1:0]                     engine_activity;
  logic                                                            spatial_update_drop;

  // Candidate path
  logic                 [  YD_NUM_ENGINES-1:0]                     cand_valid;
  yd_cand_t             [  YD_NUM_ENGINES-1:0]                     cand;
  logic                                                            filter_valid;
  yd_filter_req_t                                                  filter_req;
  yd_pc_engine_report_t                                            confirm_report;
  yd_pc_report_t                                                   filter_report;
  yd_pc_engine_report_t                                            issue_report;
  logic                                                            survivor_valid;
  yd_queue_entry_t                                                 survivor;
  logic                                                            unpin_valid;
  yd_sb_loc_t                                                      unpin_loc;
  logic                                                            failed_release;
  yd_sb_loc_t                                                      invalidate_loc;
  logic                                                            drop_armed;
  logic                                                            md_tag_error;

  // Event strobes
  logic                                                            evt_suppressed;
  logic                                                            evt_flush_drop;
  logic                                                            evt_alloc_miss;
  logic                                                            evt_dead_reset;
  logic                                                            evt_epoch_close;
  logic                                                            evt_epoch_postponed;
  logic                 [  YD_NUM_ENGINES-1:0]                     evt_fifo_drop;
  yd_page_cut_t                                                    evt_page_drop;
  yd_degree_t                                                      stream_page_cut;
  yd_degree_t                                                      stride_page_cut;
  logic                                                            evt_filter_dup;
  logic                                                            evt_filter_pinned;
  logic                 [  YD_NUM_ENGINES-1:0]                     evt_queue_drop;
  logic                 [  YD_NUM_ENGINES-1:0]                     evt_issued;
  logic                 [  YD_NUM_ENGINES-1:0]                     evt_fb_unused;
  logic                 [  YD_NUM_ENGINES-1:0]                     evt_fb_late;
  yd_event_strobes_t                                               event_strobes;

  // The new ASID is taken by the intake itself, the merge's busy flag feeds
  // only the testbench, and the dead reset event counts the resets the
  // allocation table applies rather than every one the sample table fires
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [       YD_ASID_W-1:0]                     flush_asid;
  logic                                                            merge_busy;
  logic                                                            dead_fire;
  /* verilator lint_on UNUSEDSIGNAL */

  // Parity reports and injection requests, one entry per table. The
  // register block forms the event counters' entries itself, so the reports
  // and takes stop short of them.
  /* verilator lint_off UNUSEDSIGNAL */
  yd_par_inject_t                                                  par_inject;
  /* verilator lint_on UNUSEDSIGNAL */
  yd_par_unit_errors_t                                             par_error;
  yd_par_unit_inject_t                                             par_inject_taken;
  logic                 [YD_ALLOC_ENTRIES-1:0]                     alloc_state_lost;

  // Synchronize reset deassertion
  yd_reset_sync u_reset_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_n),
      .ready_o  (rst_ready)
  );

  // Register block
  yd_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .md_tag_error_i    (md_tag_error),
      .flush_active_i    (flush_active),
      .strobes_i         (event_strobes),
      .throttle_i        (throttle_status),
      .par_error_i       (par_error),
      .par_inject_taken_i(par_inject_taken),
      .par_inject_o      (par_inject),
      .err_irq_o         (err_irq_o),
      .cfg_o             (cfg)
  );

  // Congestion and feedback entry registers and the feedback throttle
  yd_throttle u_throttle (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .congestion_i      (congestion_i),
      .fb_unused_i       (fb_unused_i),
      .fb_late_i         (fb_late_i),
      .issued_i          (evt_issued),
      .congestion_o      (congestion_level),
      .congestion_clamp_o(congestion_clamp),
      .degree_cap_o      (degree_cap),
      .status_o          (throttle_status),
      .evt_fb_unused_o   (evt_fb_unused),
      .evt_fb_late_o     (evt_fb_late)
  );

  // ASID flush controller and engine enables
  yd_flush_ctrl u_flush_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .routed_i       (routed),
      .record_valid_i (record_valid),
      .flush_req_i    (flush_req),
      .engine_busy_i  (engine_busy),
      .snap_valid_i   (snap_valid),
      .snap_ready_i   (snap_ready),
      .flush_active_o (flush_active),
      .flush_clear_o  (flush_clear),
      .engine_clk_en_o(engine_clk_en)
  );

  // Intake
  yd_intake u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .test_en_i       (test_en_i),
      .obs_i           (obs_i),
      .cfg_i           (cfg),
      .flush_active_i  (flush_active),
      .flush_clear_i   (flush_clear),
      .record_valid_o  (record_valid),
      .demand_o        (demand),
      .flush_req_o     (flush_req),
      .flush_asid_o    (flush_asid),
      .evt_suppressed_o(evt_suppressed),
      .evt_flush_drop_o(evt_flush_drop)
  );

  // Allocation table. Its lookup reads the states of the set of the record on
  // the observation port a cycle ahead of the demand.
  yd_alloc_table u_alloc_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .cfg_i             (cfg),
      .next_valid_i      (obs_i.valid),
      .next_pc_i         (obs_i.pc),
      .demand_i          (demand),
      .degree_cap_i      (degree_cap),
      .congestion_clamp_i(congestion_clamp),
      .eval_next_valid_i (eval_next_valid),
      .eval_next_entry_i (eval_next_entry),
      .eval_result_i     (eval_result),
      .dead_reset_i      (dead_reset),
      .flush_i           (flush_clear),
      .lookup_train_o    (lookup_train),
      .lookup_entry_o    (lookup_entry),
      .routed_o          (routed),
      .sample_demand_o   (sample_demand),
      .sample_alloc_o    (sample_alloc),
      .tag_valid_o       (alloc_tag_valid),
      .tag_o             (alloc_tag),
      .evt_alloc_miss_o  (evt_alloc_miss),
      .evt_dead_reset_o  (evt_dead_reset),
      .state_lost_o      (alloc_state_lost),
      .par_inject_i      (par_inject[YD_PAR_ALLOC_STATE]),
      .par_inject_taken_o(par_inject_taken[YD_PAR_ALLOC_STATE]),
      .par_error_o       (par_error[YD_PAR_ALLOC_STATE])
  );

  // Sample table
  yd_sample_table u_sample_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .test_en_i            (test_en_i),
      .cfg_i                (cfg),
      .demand_i             (sample_demand),
      .alloc_i              (sample_alloc),
      .confirm_i            (confirm_report),
      .filter_report_i      (filter_report),
      .issue_report_i       (issue_report),
      .flush_i              (flush_clear),
      .lookup_valid_i       (demand.valid),
      .lookup_entry_i       (lookup_entry),
      .tag_valid_i          (alloc_tag_valid),
      .tag_i                (alloc_tag),
      .snap_ready_i         (snap_ready),
      .snap_valid_o         (snap_valid),
      .snap_o               (snap),
      .state_lost_i         (alloc_state_lost),
      .dead_reset_o         (dead_reset),
      .evt_epoch_close_o    (evt_epoch_close),
      .evt_epoch_postponed_o(evt_epoch_postponed),
      .evt_dead_reset_o     (dead_fire),
      .par_inject_i         (par_inject[YD_PAR_SAMPLE_QUEUE:YD_PAR_SAMPLE_COUNTS]),
      .par_inject_taken_o   (par_inject_taken[YD_PAR_SAMPLE_QUEUE:YD_PAR_SAMPLE_COUNTS]),
      .par_error_o          (par_error[YD_PAR_SAMPLE_QUEUE:YD_PAR_SAMPLE_COUNTS])
  );

  // Epoch evaluator
  yd_epoch_eval u_epoch_eval (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .test_en_i          (test_en_i),
      .cfg_i              (cfg),
      .snap_valid_i       (snap_valid),
      .snap_i             (snap),
      .kill_i             (dead_reset),
      .snap_ready_o       (snap_ready),
      .result_next_valid_o(eval_next_valid),
      .result_next_entry_o(eval_next_entry),
      .result_o           (eval_result)
  );

  // Stream engine
  yd_stream_engine u_stream_engine (
      .clk_i             (clk_i),
      .clk_en_i          (engine_clk_en[YD_ENG_STREAM]),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .demand_i          (demand),
      .lookup_train_i    (lookup_train[YD_ENG_STREAM]),
      .routed_i          (routed),
      .flush_i           (flush_clear),
      .cand_valid_o      (cand_valid[YD_ENG_STREAM]),
      .cand_o            (cand[YD_ENG_STREAM]),
      .train_drop_o      (engine_train_drop[YD_ENG_STREAM]),
      .page_cut_o        (stream_page_cut),
      .activity_o        (engine_activity[YD_ENG_STREAM]),
      .busy_o            (engine_busy[YD_ENG_STREAM]),
      .par_inject_i      (par_inject[YD_PAR_STREAM_WORDS]),
      .par_inject_taken_o(par_inject_taken[YD_PAR_STREAM_WORDS]),
      .par_error_o       (par_error[YD_PAR_STREAM_WORDS])
  );

  // Stride engine
  yd_stride_engine u_stride_engine (
      .clk_i             (clk_i),
      .clk_en_i          (engine_clk_en[YD_ENG_STRIDE]),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .demand_i          (demand),
      .lookup_train_i    (lookup_train[YD_ENG_STRIDE]),
      .routed_i          (routed),
      .flush_i           (flush_clear),
      .cand_valid_o      (cand_valid[YD_ENG_STRIDE]),
      .cand_o            (cand[YD_ENG_STRIDE]),
      .train_drop_o      (engine_train_drop[YD_ENG_STRIDE]),
      .page_cut_o        (stride_page_cut),
      .activity_o        (engine_activity[YD_ENG_STRIDE]),
      .busy_o            (engine_busy[YD_ENG_STRIDE]),
      .par_inject_i      (par_inject[YD_PAR_STRIDE_WAIT:YD_PAR_STRIDE_TABLE]),
      .par_inject_taken_o(par_inject_taken[YD_PAR_STRIDE_WAIT:YD_PAR_STRIDE_TABLE]),
      .par_error_o       (par_error[YD_PAR_STRIDE_WAIT:YD_PAR_STRIDE_TABLE])
  );

  // Spatial pattern engine
  yd_spatial_engine u_spatial_engine (
      .clk_i             (clk_i),
      .clk_en_i          (engine_clk_en[YD_ENG_SPATIAL]),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .demand_i          (demand),
      .lookup_train_i    (lookup_train[YD_ENG_SPATIAL]),
      .routed_i          (routed),
      .flush_i           (flush_clear),
      .cand_valid_o      (cand_valid[YD_ENG_SPATIAL]),
      .cand_o            (cand[YD_ENG_SPATIAL]),
      .train_drop_o      (engine_train_drop[YD_ENG_SPATIAL]),
      .update_drop_o     (spatial_update_drop),
      .activity_o        (engine_activity[YD_ENG_SPATIAL]),
      .busy_o            (engine_busy[YD_ENG_SPATIAL]),
      .par_inject_i      (par_inject[YD_PAR_SPATIAL_PATTERN:YD_PAR_SPATIAL_WORDS]),
      .par_inject_taken_o(par_inject_taken[YD_PAR_SPATIAL_PATTERN:YD_PAR_SPATIAL_WORDS]),
      .par_error_o       (par_error[YD_PAR_SPATIAL_PATTERN:YD_PAR_SPATIAL_WORDS])
  );

  // Temporal engine and metadata port
  yd_temporal_engine u_temporal_engine (
      .clk_i             (clk_i),
      .clk_en_i          (engine_clk_en[YD_ENG_TEMPORAL]),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .routed_i          (routed),
      .flush_active_i    (flush_active),
      .flush_i           (flush_clear),
      .cand_valid_o      (cand_valid[YD_ENG_TEMPORAL]),
      .cand_o            (cand[YD_ENG_TEMPORAL]),
      .train_drop_o      (engine_train_drop[YD_ENG_TEMPORAL]),
      .activity_o        (engine_activity[YD_ENG_TEMPORAL]),
      .busy_o            (engine_busy[YD_ENG_TEMPORAL]),
      .md_req_valid_o    (md_req_valid_o),
      .md_req_ready_i    (md_req_ready_i),
      .md_req_o          (md_req_o),
      .md_rsp_valid_i    (md_rsp_valid_i),
      .md_rsp_i          (md_rsp_i),
      .md_tag_error_o    (md_tag_error),
      .par_inject_i      (par_inject[TemporalParLast:TemporalParFirst]),
      .par_inject_taken_o(par_inject_taken[TemporalParLast:TemporalParFirst]),
      .par_error_o       (par_error[TemporalParLast:TemporalParFirst])
  );

  // Every metadata response has a reserved line, so the ready is the
  // synchronizer's output flop and rises in the first cycle out of reset.
  assign md_rsp_ready_o = rst_ready;

  // Candidate merge
  yd_cand_merge u_cand_merge (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .test_en_i        (test_en_i),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .stream_page_cut_i(stream_page_cut),
      .stride_page_cut_i(stride_page_cut),
      .filter_valid_o   (filter_valid),
      .filter_o         (filter_req),
      .evt_fifo_drop_o  (evt_fifo_drop),
      .evt_page_drop_o  (evt_page_drop),
      .busy_o           (merge_busy)
  );

  // Sandbox
  yd_sandbox u_sandbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .demand_i           (demand),
      .filter_valid_i     (filter_valid),
      .filter_i           (filter_req),
      .unpin_valid_i      (unpin_valid),
      .unpin_loc_i        (unpin_loc),
      .failed_release_i   (failed_release),
      .invalidate_loc_i   (invalidate_loc),
      .drop_armed_i       (drop_armed),
      .confirm_o          (confirm_report),
      .filter_report_o    (filter_report),
      .survivor_valid_o   (survivor_valid),
      .survivor_o         (survivor),
      .evt_filter_dup_o   (evt_filter_dup),
      .evt_filter_pinned_o(evt_filter_pinned),
      .par_inject_i       (par_inject[YD_PAR_SANDBOX_PLRU:YD_PAR_SANDBOX_WAYS]),
      .par_inject_taken_o (par_inject_taken[YD_PAR_SANDBOX_PLRU:YD_PAR_SANDBOX_WAYS]),
      .par_error_o        (par_error[YD_PAR_SANDBOX_PLRU:YD_PAR_SANDBOX_WAYS])
  );

  // Prefetch queue
  yd_pf_queue u_pf_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .cfg_i             (cfg),
      .congestion_i      (congestion_level),
      .push_valid_i      (survivor_valid),
      .push_i            (survivor),
      .pf_ready_i        (pf_ready_i),
      .pf_valid_o        (pf_valid_o),
      .pf_o              (pf_o),
      .unpin_valid_o     (unpin_valid),
      .unpin_loc_o       (unpin_loc),
      .failed_release_o  (failed_release),
      .invalidate_loc_o  (invalidate_loc),
      .drop_armed_o      (drop_armed),
      .issue_report_o    (issue_report),
      .evt_queue_drop_o  (evt_queue_drop),
      .evt_issued_o      (evt_issued),
      .par_inject_i      (par_inject[YD_PAR_QUEUE_RELEASE:YD_PAR_QUEUE_PAYLOAD]),
      .par_inject_taken_o(par_inject_taken[YD_PAR_QUEUE_RELEASE:YD_PAR_QUEUE_PAYLOAD]),
      .par_error_o       (par_error[YD_PAR_QUEUE_RELEASE:YD_PAR_QUEUE_PAYLOAD])
  );

  // Gather the event strobes for the counter block
  assign event_strobes.demand          = demand.valid;
  assign event_strobes.suppressed      = evt_suppressed;
  assign event_strobes.flush_drop      = evt_flush_drop;
  assign event_strobes.alloc_miss      = evt_alloc_miss;
  assign event_strobes.dead_reset      = evt_dead_reset;
  assign event_strobes.epoch_close     = evt_epoch_close;
  assign event_strobes.epoch_postponed = evt_epoch_postponed;
  assign event_strobes.activity        = engine_activity;
  assign event_strobes.train_drop      = engine_train_drop;
  assign event_strobes.update_drop     = spatial_update_drop;
  assign event_strobes.fifo_drop       = evt_fifo_drop;
  assign event_strobes.page_drop       = evt_page_drop;
  assign event_strobes.filter_dup      = evt_filter_dup;
  assign event_strobes.filter_pinned   = evt_filter_pinned;
  assign event_strobes.queue_drop      = evt_queue_drop;
  assign event_strobes.issued          = evt_issued;
  assign event_strobes.confirm         = confirm_report;
  assign event_strobes.fb_late         = evt_fb_late;
  assign event_strobes.fb_unused       = evt_fb_unused;

  // Interface checks
  `YD_ASSERT(pf_payload_stable, pf_valid_o && !pf_ready_i |=> pf_valid_o && $stable(pf_o), clk_i,
             rst_n)
  `YD_ASSERT_KNOWN(pf_valid_known, pf_valid_o, clk_i, rst_n)
  `YD_ASSERT_KNOWN(pready_known, pready_o, clk_i, rst_n)
  `YD_ASSERT_KNOWN(err_irq_known, err_irq_o, clk_i, rst_n)
  `YD_ASSERT(md_req_payload_stable,
             md_req_valid_o && !md_req_ready_i |=> md_req_valid_o && $stable(md_req_o), clk_i,
             rst_n)
  `YD_ASSERT_KNOWN(md_req_valid_known, md_req_valid_o, clk_i, rst_n)
  `YD_ASSERT(md_rsp_ready_high, md_rsp_ready_o, clk_i, rst_n)

  // Engines are idle while their clocks are stopped
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_gate_checks
    `YD_ASSERT_NEVER(gated_engine_candidate, !engine_clk_en[e] && cand_valid[e], clk_i, rst_n)
    `YD_ASSERT_NEVER(gated_engine_activity, !engine_clk_en[e] && engine_activity[e] != '0,
                     clk_i, rst_n)
    `YD_ASSERT_NEVER(gated_engine_drop, !engine_clk_en[e] && engine_train_drop[e], clk_i, rst_n)
  end
  // The lookup's train bit opens a table read only while the engine is enabled
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_lookup_checks
    if (e != int'(YD_ENG_TEMPORAL)) begin : g_read_in_routing
      `YD_ASSERT_NEVER(gated_engine_lookup,
                       !engine_clk_en[e] && demand.valid && lookup_train[e], clk_i, rst_n)
    end
  end
  // A disabled engine's gate closes once its work drains
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_disable_checks
    `YD_ASSERT_NEVER(disabled_idle_gate_open,
                     engine_clk_en[e] && !cfg.engine_en[e] && !engine_busy[e] &&
                     !(routed.demand.valid && routed.route.eng[e].train) && !flush_active &&
                     !flush_clear && !cfg.clock_force, clk_i, rst_n)
    `YD_COVER(cover_disabled_gate_closed, record_valid && !cfg.engine_en[e] && !engine_clk_en[e],
              clk_i, rst_n)
  end
  // A routed training of an engine that reads in the routing cycle follows a
  // cycle with its gate open, which loaded the engine's lookup registers
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_routed_checks
    if (e != int'(YD_ENG_TEMPORAL)) begin : g_read_in_routing
      `YD_ASSERT(routed_after_open_gate,
                 routed.demand.valid && routed.route.eng[e].train |-> $past(engine_clk_en[e]),
                 clk_i, rst_n)
    end
  end
  `YD_ASSERT_NEVER(gated_stream_page_cut,
                   !engine_clk_en[YD_ENG_STREAM] && stream_page_cut != '0, clk_i, rst_n)
  `YD_ASSERT_NEVER(gated_stride_page_cut,
                   !engine_clk_en[YD_ENG_STRIDE] && stride_page_cut != '0, clk_i, rst_n)

endmodule
