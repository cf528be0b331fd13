// Yardarm-PF top-level testbench

// The monitor keeps its logs with blocking assignments in clocked processes, its
// cycle arithmetic widens narrower fields, and some struct locals are read in part
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// Plusargs: +TEST=<name> selects the test, +SEED=<n> seeds $urandom (default 1), +ENGINES=<hex>
// sets CTRL.ENGINE_EN after the reset of begin_test
module tb_top;
  import yd_pkg::*;
  import yd_reg_pkg::*;
  import yd_tb_pkg::*;

  localparam time ClockPeriod = 10ns;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Design ports
  yd_obs_t obs_raw;
  yd_obs_t obs;
  logic l2_hit;
  logic first_use;
  logic pf_valid;
  logic pf_ready;
  yd_pf_req_t pf;
  yd_feedback_t fb_unused;
  yd_feedback_t fb_late;
  logic md_req_valid;
  logic md_req_ready;
  yd_md_req_t md_req;
  logic md_rsp_valid;
  logic md_rsp_ready;
  yd_md_rsp_t md_rsp;
  logic [YD_CONGESTION_W-1:0] congestion;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic err_irq;

  // Merge the L2 model's bits into the record
  always_comb begin
    obs = obs_raw;
    obs.l2_hit = l2_hit;
    obs.first_use = first_use;
  end

  yd_pf u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .test_en_i     (1'b0),
      .obs_i         (obs),
      .pf_valid_o    (pf_valid),
      .pf_ready_i    (pf_ready),
      .pf_o          (pf),
      .fb_unused_i   (fb_unused),
      .fb_late_i     (fb_late),
      .md_req_valid_o(md_req_valid),
      .md_req_ready_i(md_req_ready),
      .md_req_o      (md_req),
      .md_rsp_valid_i(md_rsp_valid),
      .md_rsp_ready_o(md_rsp_ready),
      .md_rsp_i      (md_rsp),
      .congestion_i  (congestion),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .err_irq_o     (err_irq)
  );

  yd_scoreboard u_scoreboard (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  yd_temporal_checker u_temporal_checker (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Bus-functional models
  yd_obs_driver u_obs (
      .clk_i(clk),
      .obs_o(obs_raw)
  );

  yd_l2_model u_l2 (
      .clk_i      (clk),
      .obs_i      (obs_raw),
      .l2_hit_o   (l2_hit),
      .first_use_o(first_use),
      .pf_valid_i (pf_valid),
      .pf_ready_i (pf_ready),
      .pf_i       (pf),
      .fb_unused_o(fb_unused),
      .fb_late_o  (fb_late)
  );

  yd_issue_sink u_sink (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .pf_valid_i(pf_valid),
      .pf_i      (pf),
      .pf_ready_o(pf_ready)
  );

  yd_md_responder u_md (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .md_req_valid_i(md_req_valid),
      .md_req_ready_o(md_req_ready),
      .md_req_i      (md_req),
      .md_rsp_valid_o(md_rsp_valid),
      .md_rsp_ready_i(md_rsp_ready),
      .md_rsp_o      (md_rsp)
  );

  yd_congestion_driver u_congestion (
      .clk_i       (clk),
      .congestion_o(congestion)
  );

  yd_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  // Test control
  string test_name;
  longint watchdog_limit;
  longint test_start_cycle;
  logic [YD_ASID_W-1:0] asid_now;

  bit par_watch;

  initial begin
    test_start_cycle = 0;
    asid_now = 16'h0001;
    par_watch = 1'b0;
  end

  // Every call site inlines this, so it stays short; port-rule violations print when seen
  function automatic void fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "failed at cycle %0d", cycle);
  endfunction

  // Port-rule violations seen by the monitor; the run fails on them at its end
  int unsigned port_errors;
  string port_error_first;
  longint port_error_last;

  initial begin
    port_errors = 0;
    port_error_first = "";
    port_error_last = 0;
  end

  function automatic void port_error(string text);
    if (port_errors == 0) begin
      port_error_first = $sformatf("cycle %0d: %s", cycle, text);
      $display("port rule: %s", port_error_first);
    end
    port_errors++;
    port_error_last = cycle;
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // Report progress every 20,000 cycles
  always @(posedge clk) begin
    if (cycle != 0 && cycle % 20_000 == 0) begin
      $display("[%0d] progress: %0d records, %0d demands, %0d candidates, %0d prefetches", cycle,
               obs_log.size(), routed_log.size(), cand_log.size(), pf_log.size());
    end
  end

  // Fail the test when it runs past its cycle budget
  always @(posedge clk) begin
    if (cycle - test_start_cycle > watchdog_limit) begin
      fail($sformatf("watchdog, %0d cycles without finishing", watchdog_limit));
    end
  end

  // Reset as the block sees it: in reset until the second rising edge after release
  int unsigned release_edges;
  logic in_reset;
  longint reset_release_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end
  assign in_reset = release_edges < 2;

  // Observation logs, each entry stamped with the cycle it was seen in
  typedef struct {
    longint     cycle;
    yd_routed_t routed;
    logic       train_drop;
    logic [YD_NUM_ENGINES-1:0] drops;
  } routed_log_t;

  typedef struct {
    longint           cycle;
    yd_state_update_t update;
  } update_log_t;

  typedef struct {
    longint         cycle;
    yd_epoch_snap_t snap;
  } snap_log_t;

  typedef struct {
    longint   cycle;
    yd_cand_t cand;
  } cand_log_t;

  yd_obs_log_t obs_log[$];
  routed_log_t routed_log[$];
  update_log_t update_log[$];
  snap_log_t snap_log[$];
  cand_log_t cand_log[$];
  yd_pf_log_t pf_log[$];
  yd_pf_log_t pf_first_log[$];
  longint postponed_log[$];
  longint train_drop_log[$];
  cand_log_t engine_cand_log[YD_NUM_ENGINES][$];
  longint unsigned engine_drops[YD_NUM_ENGINES];
  longint unsigned spatial_update_drops;
  longint md_rsp_taken[$];
  typedef struct {
    longint      cycle;
    yd_pc_hash_t pc_hash;
  } report_log_t;
  report_log_t filter_report_log[$];
  typedef struct {
    longint      cycle;
    int unsigned lines;
  } page_cut_log_t;
  page_cut_log_t page_cut_log[$];
  longint unsigned page_drops;
  longint flush_req_log[$];
  longint flush_clear_log[$];

  // States per allocation entry as the state monitor rebuilds them
  yd_pc_hash_t entry_hash[YD_ALLOC_ENTRIES];
  bit entry_valid[YD_ALLOC_ENTRIES];
  yd_state_e entry_states[YD_ALLOC_ENTRIES][YD_NUM_ENGINES];

  // Congestion driven per cycle and LLC_THRESHOLD per write, for the fill check
  logic [YD_CONGESTION_W-1:0] congestion_seen[4];
  typedef struct {
    longint cycle;
    logic [YD_CONGESTION_W-1:0] value;
  } llc_change_t;
  llc_change_t llc_changes[$];
  bit pf_waiting;

  function automatic void clear_logs();
    obs_log.delete();
    routed_log.delete();
    update_log.delete();
    snap_log.delete();
    cand_log.delete();
    pf_log.delete();
    pf_first_log.delete();
    postponed_log.delete();
    train_drop_log.delete();
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      engine_cand_log[e].delete();
      engine_drops[e] = 0;
    end
    spatial_update_drops = 0;
    md_rsp_taken.delete();
    filter_report_log.delete();
    page_cut_log.delete();
    page_drops = 0;
    flush_req_log.delete();
    flush_clear_log.delete();
  endfunction

  function automatic void clear_entry_states();
    for (int e = 0; e < YD_ALLOC_ENTRIES; e++) begin
      entry_valid[e] = 1'b0;
      entry_hash[e]  = '0;
      for (int g = 0; g < YD_NUM_ENGINES; g++) entry_states[e][g] = YD_ST_UI;
    end
  endfunction

  function automatic logic [YD_CONGESTION_W-1:0] llc_threshold_at(longint load_cycle);
    logic [YD_CONGESTION_W-1:0] value;
    value = 2'd2;
    foreach (llc_changes[i]) if (llc_changes[i].cycle < load_cycle) value = llc_changes[i].value;
    return value;
  endfunction

  // Sample the ports and observation points at every rising edge
  logic [YD_NUM_ENGINES-1:0] drops_now;
  bit clock_started;

  initial clock_started = 1'b0;

  // Skip the reset check at the first rising edge of the run, because the output flops
  // without reset hold their power-on values until that edge loads them
  always @(posedge clk) begin
    if (in_reset) begin
      if (!clock_started && (pready !== 1'b0 || prdata !== '0 || pslverr !== 1'b0)) begin
        note($sformatf("before the first edge: pready %b prdata %h pslverr %b", pready, prdata,
                       pslverr));
      end
      if (clock_started && (pready !== 1'b0 || pf_valid !== 1'b0 || md_req_valid !== 1'b0 ||
          md_rsp_ready !== 1'b0 || prdata !== '0 || pslverr !== 1'b0)) begin
        port_error($sformatf(
                   {
                     "outputs not in their reset state during reset: pready %b pf_valid %b ",
                     "md_req_valid %b md_rsp_ready %b prdata %h pslverr %b"
                   },
                   pready,
                   pf_valid,
                   md_req_valid,
                   md_rsp_ready,
                   prdata,
                   pslverr
                   ));
      end
      if (clock_started && err_irq !== 1'b0) port_error($sformatf("err_irq_o %b during reset", err_irq));
      congestion_seen[2'(cycle)] = '0;
      pf_waiting = 1'b0;
    end else begin
      congestion_seen[2'(cycle)] = congestion;

      // Port rules that hold in every cycle outside reset
      if (md_rsp_ready !== 1'b1) port_error("md_rsp_ready_o low outside reset");

      // Outside the parity tests nothing injects a parity error, and a word
      // never written must not report one, so the interrupt and every status
      // bit stay low. The parity tests check both against their own model.
      if (!par_watch && (err_irq !== 1'b0 || u_dut.u_regs.status_q !== '0)) begin
        port_error($sformatf("parity error without injection: err_irq_o %b, status %h", err_irq,
                             u_dut.u_regs.status_q));
      end
      if ($isunknown(md_req_valid)) port_error("md_req_valid_o unknown");
      if ($isunknown(pf_valid) || (pf_valid && $isunknown(pf))) port_error("issue port unknown");
      if (pslverr === 1'b1 && !(psel && penable))
        port_error("pslverr_o high outside an access phase");
      if (prdata !== '0 && !(psel && !pwrite && reg_mapped(paddr))) begin
        port_error($sformatf("prdata_o %h outside a read of a mapped register", prdata));
      end

      // Records and metadata responses taken
      if (obs.valid === 1'b1) obs_log.push_back('{cycle: cycle, obs: obs});
      if (md_rsp_valid === 1'b1 && md_rsp_ready === 1'b1) md_rsp_taken.push_back(cycle);

      // Issue port: first valid cycle with its fill check, and handshakes
      if (pf_valid === 1'b1 && !pf_waiting) begin
        logic llc;
        pf_first_log.push_back('{cycle: cycle, req: pf});
        llc = congestion_seen[2'(cycle+2)] >= llc_threshold_at(cycle - 1);
        if (pf.fill != (llc ? YD_FILL_LLC : YD_FILL_L2)) begin
          port_error($sformatf(
                     "prefetch of line %h first valid in cycle %0d has fill %s, expected %s",
                     pf.line,
                     cycle,
                     pf.fill.name(),
                     llc ? "LLC" : "L2"
                     ));
        end
      end
      if (pf_valid === 1'b1 && pf_ready === 1'b1) pf_log.push_back('{cycle: cycle, req: pf});
      pf_waiting = pf_valid === 1'b1 && pf_ready !== 1'b1;

      // Observation points
      drops_now = engine_drop_now();
      if (u_dut.u_alloc_table.routed_o.demand.valid === 1'b1) begin
        routed_log.push_back('{cycle: cycle, routed: u_dut.u_alloc_table.routed_o,
                             train_drop: u_dut.u_stride_engine.train_drop_o,
                             drops: drops_now});
      end
      for (int e = 0; e < YD_NUM_ENGINES; e++) begin
        if (drops_now[e]) engine_drops[e]++;
        if (engine_push_now(e)) engine_cand_log[e].push_back('{cycle: cycle, cand: engine_cand_now(e)});
      end
      if (u_dut.u_spatial_engine.update_drop_o === 1'b1) spatial_update_drops++;
      if (u_dut.u_stride_engine.train_drop_o === 1'b1) train_drop_log.push_back(cycle);
      for (int x = 0; x < 3; x++) begin
        yd_state_update_t update;
        update = u_dut.u_alloc_table.u_state_monitor.update_o[x];
        if (update.valid === 1'b1) begin
          update_log.push_back('{cycle: cycle, update: update});
          entry_valid[update.entry] = 1'b1;
          entry_hash[update.entry]  = update.pc_hash;
          for (int g = 0; g < YD_NUM_ENGINES; g++)
          entry_states[update.entry][g] = update.new_state[g];
        end
      end
      if (u_dut.u_sample_table.snap_valid_o === 1'b1 && u_dut.u_sample_table.snap_ready_i === 1'b1) begin
        snap_log.push_back('{cycle: cycle, snap: u_dut.u_sample_table.snap_o});
      end
      if (u_dut.u_sample_table.evt_epoch_postponed_o === 1'b1) postponed_log.push_back(cycle);
      if (u_dut.u_stride_engine.cand_valid_o === 1'b1) begin
        cand_log.push_back('{cycle: cycle, cand: u_dut.u_stride_engine.cand_o});
      end
      if (u_dut.u_cand_merge.evt_page_drop_o !== '0) begin
        page_cut_log.push_back('{cycle: cycle, lines: 32'(u_dut.u_cand_merge.evt_page_drop_o)});
        page_drops += longint'(u_dut.u_cand_merge.evt_page_drop_o);
      end
      if (u_dut.u_intake.flush_req_o === 1'b1) flush_req_log.push_back(cycle);
      if (u_dut.u_stride_engine.flush_i === 1'b1) flush_clear_log.push_back(cycle);
      if (u_dut.u_sandbox.filter_report_o.valid === 1'b1) begin
        filter_report_log.push_back('{cycle: cycle,
                                    pc_hash: u_dut.u_sandbox.filter_report_o.pc_hash});
      end
    end
    clock_started = 1'b1;
  end

  // Engine ports by engine ID
  function automatic logic [YD_NUM_ENGINES-1:0] engine_drop_now();
    logic [YD_NUM_ENGINES-1:0] drops;
    drops[YD_ENG_STREAM] = u_dut.u_stream_engine.train_drop_o === 1'b1;
    drops[YD_ENG_STRIDE] = u_dut.u_stride_engine.train_drop_o === 1'b1;
    drops[YD_ENG_SPATIAL] = u_dut.u_spatial_engine.train_drop_o === 1'b1;
    drops[YD_ENG_TEMPORAL] = u_dut.u_temporal_engine.train_drop_o === 1'b1;
    return drops;
  endfunction

  function automatic bit engine_push_now(int engine);
    case (engine)
      YD_ENG_STREAM: return u_dut.u_stream_engine.cand_valid_o === 1'b1;
      YD_ENG_STRIDE: return u_dut.u_stride_engine.cand_valid_o === 1'b1;
      YD_ENG_SPATIAL: return u_dut.u_spatial_engine.cand_valid_o === 1'b1;
      default: return u_dut.u_temporal_engine.cand_valid_o === 1'b1;
    endcase
  endfunction

  function automatic yd_cand_t engine_cand_now(int engine);
    case (engine)
      YD_ENG_STREAM: return u_dut.u_stream_engine.cand_o;
      YD_ENG_STRIDE: return u_dut.u_stride_engine.cand_o;
      YD_ENG_SPATIAL: return u_dut.u_spatial_engine.cand_o;
      default: return u_dut.u_temporal_engine.cand_o;
    endcase
  endfunction

  // Training drops per engine beside a record count
  function automatic string drops_text();
    return $sformatf(
        "training drops: stream %0d, stride %0d, spatial %0d (pattern updates %0d), temporal %0d",
        engine_drops[YD_ENG_STREAM],
        engine_drops[YD_ENG_STRIDE],
        engine_drops[YD_ENG_SPATIAL],
        spatial_update_drops,
        engine_drops[YD_ENG_TEMPORAL]
    );
  endfunction

  // Assert reset away from a clock edge and release it; returns at the falling edge inside
  // the last cycle before R, so a caller can queue work for cycle R
  task automatic reset_assert(int unsigned cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_release();
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    @(negedge clk);
  endtask

  // Full reset; returns at the falling edge inside cycle R with logs cleared
  task automatic reset_block(int unsigned cycles = 4);
    reset_assert(cycles);
    clear_logs();
    clear_entry_states();
    llc_changes.delete();
    reset_release();
    @(negedge clk);
  endtask

  // Cycle R of the latest release
  function automatic longint reset_end_cycle();
    return reset_release_cycle + 2;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until the driver has sent everything, then let the pipeline settle
  task automatic wait_sent(int unsigned settle = 0);
    while (!u_obs.is_idle()) @(negedge clk);
    repeat (settle) @(negedge clk);
  endtask

  // APB transfers run in one server process, so the master's task is inlined once. A caller
  // posts a request and waits; the first cycle of the access phase is left in apb_done_cycle.
  typedef struct {
    bit           write;
    yd_reg_addr_t addr;
    logic [31:0]  wdata;
    logic [3:0]   strb;
    bit           align;
  } apb_request_t;

  apb_request_t apb_request;
  bit apb_busy;
  logic [31:0] apb_rdata;
  logic apb_err;
  bit apb_completed;
  longint apb_done_cycle;

  initial begin
    apb_busy = 1'b0;
    forever begin
      wait (apb_busy);
      u_apb.transfer(apb_request.write, apb_request.addr, apb_request.wdata, apb_request.strb,
                     apb_rdata, apb_err, apb_completed, apb_request.align);
      apb_done_cycle = u_apb.access_cycle;
      apb_busy = 1'b0;
    end
  end

  task automatic apb_transfer(input bit write, input yd_reg_addr_t addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                              output bit completed, input bit align = 1'b1);
    wait (!apb_busy);
    apb_request = '{write: write, addr: addr, wdata: wdata, strb: strb, align: align};
    apb_busy = 1'b1;
    wait (!apb_busy);
    rdata = apb_rdata;
    err = apb_err;
    completed = apb_completed;
  endtask

  task automatic apb_write(input yd_reg_addr_t addr, input logic [31:0] data, output logic err,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit completed;
    apb_transfer(1'b1, addr, data, strb, unused, err, completed);
    if (!completed) err = 1'b1;
  endtask

  task automatic apb_read(input yd_reg_addr_t addr, output logic [31:0] data, output logic err);
    bit completed;
    apb_transfer(1'b0, addr, '0, 4'h0, data, err, completed);
    if (!completed) err = 1'b1;
  endtask

  // Register access, failing on PSLVERR; returns at a falling edge
  task automatic reg_write(yd_reg_addr_t addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    logic err;
    apb_write(addr, data, err, strb);
    if (err) fail($sformatf("APB write of %h to %h failed", data, addr));
    if ({addr[11:2], 2'b00} == YD_REG_CONGESTION && strb[2]) begin
      llc_changes.push_back('{cycle: apb_done_cycle, value: data[17:16]});
    end
    @(negedge clk);
  endtask

  task automatic reg_read(yd_reg_addr_t addr, output logic [31:0] data);
    logic err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("APB read of %h failed", addr));
    @(negedge clk);
  endtask

  // Queue a record for a PC and line with the current ASID
  function automatic void send(yd_pc_t pc, yd_line_t line, int unsigned idle = 0,
                               logic huge = 1'b0);
    u_obs.push(make_obs(pc, line, asid_now, huge), idle);
  endfunction

  // Lookups over the logs
  function automatic int entry_of(yd_pc_hash_t pc_hash);
    for (int e = 0; e < YD_ALLOC_ENTRIES; e++) begin
      if (entry_valid[e] && entry_hash[e] == pc_hash) return e;
    end
    return -1;
  endfunction

  function automatic yd_state_e state_of(yd_pc_hash_t pc_hash, yd_engine_e engine);
    int e;
    e = entry_of(pc_hash);
    return e < 0 ? YD_ST_UI : entry_states[e][engine];
  endfunction

  function automatic int count_updates(yd_pc_hash_t pc_hash, yd_update_cause_e cause,
                                       longint from_cycle = 0);
    int count;
    count = 0;
    foreach (update_log[i]) begin
      if (update_log[i].cycle >= from_cycle && update_log[i].update.cause == cause &&
          update_log[i].update.pc_hash == pc_hash) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int count_demands(yd_pc_hash_t pc_hash, longint from_cycle = 0);
    int count;
    count = 0;
    foreach (routed_log[i]) begin
      if (routed_log[i].cycle >= from_cycle && routed_log[i].routed.demand.pc_hash == pc_hash) begin
        count++;
      end
    end
    return count;
  endfunction

  // Set the issue port's ready chance; full readiness is promised to the scoreboard a
  // cycle later, once ready has been drawn with it
  task automatic set_ready(int unsigned pct);
    u_scoreboard.set_no_backpressure(1'b0);
    u_sink.use_tokens = 1'b0;
    u_sink.ready_pct  = pct;
    if (pct >= 100) begin
      @(negedge clk);
      u_scoreboard.set_no_backpressure(1'b1);
    end
  endtask

  // Ready only while tokens are left
  function automatic void use_tokens(int unsigned count);
    u_scoreboard.set_no_backpressure(1'b0);
    u_sink.tokens = count;
    u_sink.use_tokens = 1'b1;
  endfunction

  // Start a test from reset with every model at its default
  task automatic begin_test(longint budget);
    seed_process(0);
    watchdog_limit   = budget;
    test_start_cycle = cycle;
    u_scoreboard.set_no_backpressure(1'b0);
    u_sink.ready_pct = 100;
    u_sink.use_tokens = 1'b0;
    u_sink.tokens = 0;
    u_congestion.set_level(0);
    u_obs.clear();
    u_l2.clear();
    asid_now = 16'h0001;
    reset_block();
    u_scoreboard.set_no_backpressure(1'b1);
    apply_engine_plusarg();
  endtask

  // Restrict the enabled engines with +ENGINES=<hex mask>, for tests whose hand-worked
  // expectations follow one engine
  task automatic apply_engine_plusarg();
    logic [YD_NUM_ENGINES-1:0] enables;
    if (!$value$plusargs("ENGINES=%h", enables)) return;
    reg_write(YD_REG_CTRL, {25'd0, 1'b0, 1'b1, 1'b0, enables});
    note($sformatf("engines enabled %b by plusarg", enables));
  endtask

  // Walk a stride with one PC in groups of one epoch until its stride state is IA of the
  // given level. EPOCH_LEN must be 16 and the PC's demand counter at an epoch boundary.
  task automatic train_to_ia(yd_pc_t pc, inout yd_line_t line, input int stride,
                             input int unsigned level, input int unsigned spacing = 8,
                             input int unsigned max_epochs = 14);
    yd_pc_hash_t pc_hash;
    yd_state_e   state;
    pc_hash = pc_fold(pc);
    for (int epoch = 0; epoch < max_epochs; epoch++) begin
      for (int d = 0; d < 16; d++) begin
        line = line_add(line, stride);
        send(pc, line, spacing - 1);
      end
      wait_sent(16);
      state = state_of(pc_hash, YD_ENG_STRIDE);
      if (state_is_ia(state) && state_ia_level(state) == 3'(level)) begin
        note($sformatf(
             "PC hash %h reached stride %s after %0d epochs", pc_hash, state_text(state), epoch + 1
             ));
        return;
      end
    end
    fail($sformatf(
         "PC hash %h did not reach stride IA%0d through %0d epochs (now %s)",
         pc_hash,
         level,
         max_epochs,
         state_text(
             state_of(pc_hash, YD_ENG_STRIDE)
         )
         ));
  endtask

  // Replay every routed demand through the stride training rules and compare the
  // candidates, in order, with those the engine pushed
  function automatic int check_stride_replay(string what);
    yd_stride_ref stride_table[128];
    yd_cand_t expected[$];
    longint offsets[$];
    int flushes_applied;
    flushes_applied = 0;
    foreach (routed_log[i]) begin
      yd_routed_t  routed;
      int unsigned index;

      // A flush clears every entry at the end of its cycle
      while (flushes_applied < flush_clear_log.size() &&
             flush_clear_log[flushes_applied] < routed_log[i].cycle) begin
        foreach (stride_table[s]) stride_table[s] = null;
        flushes_applied++;
      end
      routed = routed_log[i].routed;
      if (!routed.route.eng[YD_ENG_STRIDE].train) continue;
      index = routed.demand.pc_hash[6:0];
      if (stride_table[index] == null) stride_table[index] = new();
      stride_table[index].train(routed.demand.pc, routed.demand.line, routed.demand.huge,
                                routed.route.eng[YD_ENG_STRIDE].degree, offsets,
                                routed_log[i].train_drop);
      foreach (offsets[j]) begin
        yd_cand_t cand;
        cand.trigger = routed.demand.line;
        cand.offset = yd_offset_t'(offsets[j]);
        cand.huge = routed.demand.huge;
        cand.engine = YD_ENG_STRIDE;
        cand.pc_hash = routed.demand.pc_hash;
        cand.level = routed.route.eng[YD_ENG_STRIDE].level;
        expected.push_back(cand);
      end
    end
    for (int i = 0; i < expected.size() || i < cand_log.size(); i++) begin
      if (i >= cand_log.size()) begin
        fail($sformatf(
             "%s: stride engine pushed %0d candidates, training rules give %0d",
             what,
             cand_log.size(),
             expected.size()
             ));
      end
      if (i >= expected.size()) begin
        fail($sformatf(
             "%s: stride engine pushed %0d candidates, training rules give %0d",
             what,
             cand_log.size(),
             expected.size()
             ));
      end
      if (cand_log[i].cand != expected[i]) begin
        fail($sformatf(
             {
               "%s: candidate %0d in cycle %0d is trigger %h offset %0d level %0d ",
               "hash %h, training rules give trigger %h offset %0d level %0d hash %h"
             },
             what,
             i,
             cand_log[i].cycle,
             cand_log[i].cand.trigger,
             int'(cand_log[i].cand.offset),
             cand_log[i].cand.level,
             cand_log[i].cand.pc_hash,
             expected[i].trigger,
             int'(expected[i].offset),
             expected[i].level,
             expected[i].pc_hash
             ));
      end
    end
    return expected.size();
  endfunction

  // Every issued line must be a candidate's line
  function automatic void check_issued_from_candidates(string what);
    bit lines[yd_line_t];
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      foreach (engine_cand_log[e][i]) begin
        lines[line_add(engine_cand_log[e][i].cand.trigger,
                       longint'(engine_cand_log[e][i].cand.offset))] = 1'b1;
      end
    end
    foreach (pf_log[i]) begin
      if (!lines.exists(pf_log[i].req.line)) begin
        fail($sformatf(
             "%s: line %h issued in cycle %0d was never a candidate",
             what,
             pf_log[i].req.line,
             pf_log[i].cycle
             ));
      end
    end
  endfunction

  // Close the run: every shared checker must be clean
  task automatic finish_test();
    wait_cycles(20);
    if (port_errors != 0) begin
      fail($sformatf(
           "%0d port-rule violations up to cycle %0d, first at %s",
           port_errors,
           port_error_last,
           port_error_first
           ));
    end
    if (u_sink.errors != 0) fail($sformatf("issue sink: %s", u_sink.first_error));
    if (u_md.errors != 0) fail($sformatf("metadata responder: %s", u_md.first_error));
    if (u_apb.timeouts != 0) fail("an APB transfer never saw PREADY");
    if (u_apb.errors != 0) fail($sformatf("APB master: %s", u_apb.first_error));
    if (u_scoreboard.error_count() != 0) begin
      fail($sformatf("scoreboard reported %0d errors", u_scoreboard.error_count()));
    end
    if (u_temporal_checker.errors != 0) begin
      u_temporal_checker.report();
      fail($sformatf("temporal checker reported %0d errors", u_temporal_checker.errors));
    end
    $display("PASS %s", test_name);
    $finish;
  endtask

  // Register a test. A test file registers its own tests at its end, and a
  // name that no test claims fails the run.
  bit setup_done;
  bit test_matched = 1'b0;

  `define YD_TOP_TEST(NAME, TASK) \
  initial begin \
    wait (setup_done); \
    if (test_name == NAME) begin \
      test_matched = 1'b1; \
      TASK(); \
      finish_test(); \
    end \
  end

  `include "yd_tests_ports.sv"
  `include "yd_tests_policy.sv"
  `include "yd_tests_sample.sv"
  `include "yd_tests_queue.sv"
  `include "yd_tests_engines.sv"
  `include "yd_tests_temporal.sv"
  `include "yd_tests_system.sv"
  `include "yd_tests_traces.sv"
  `include "yd_tests_apb.sv"
  `include "yd_tests_release.sv"
  `include "yd_tests_parity.sv"
  `include "yd_tests_parity_tables.sv"
  `include "yd_tests_parity_late.sv"
  `include "yd_tests_parity_md.sv"
  `include "yd_tests_upsets.sv"

  // Read the plusargs, seed the generator and apply power-on reset; each test then runs in
  // its own process, which keeps the generated code of one test apart from the others

  initial begin
    int unsigned seed;
    setup_done = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);
    watchdog_limit = 400_000;

    // Power-on reset: a falling edge before the first clock edge, so every asynchronous
    // reset sees an event whatever the random initial value was
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    setup_done = 1'b1;
  end

  initial begin
    wait (setup_done);
    #1ns;
    if (!test_matched) fail($sformatf("unknown test %s", test_name));
  end

  `YD_TOP_TEST("top_smoke", test_smoke)
  `YD_TOP_TEST("top_random", test_random)
  `YD_TOP_TEST("top_reset_midtraffic", test_reset_midtraffic)
  `YD_TOP_TEST("top_first_cycle", test_first_cycle)
  `YD_TOP_TEST("top_regs", test_regs)
  `YD_TOP_TEST("top_md_unexpected_tag", test_md_unexpected_tag)
  `YD_TOP_TEST("top_throughput", test_throughput)
  `YD_TOP_TEST("top_latency", test_latency)
  `YD_TOP_TEST("top_o1_stride_steady", test_o1_stride_steady)
  `YD_TOP_TEST("top_o2_column_walk", test_o2_column_walk)
  `YD_TOP_TEST("top_o3_blocked_nine", test_o3_blocked_nine)
  `YD_TOP_TEST("top_o5_queue_overflow", test_o5_queue_overflow)
  `YD_TOP_TEST("top_l3_pinning_backpressure", test_l3_pinning_backpressure)
  `YD_TOP_TEST("top_l4_min_epoch", test_l4_min_epoch)
  `YD_TOP_TEST("top_b5_dead_full_queue", test_b5_dead_full_queue)
  `YD_TOP_TEST("top_confirm_on_insert", test_confirm_on_insert)
  `YD_TOP_TEST("top_sample_evicted", test_sample_evicted)
  `YD_TOP_TEST("top_counter_saturation", test_counter_saturation)
  `YD_TOP_TEST("top_page_edge", test_page_edge)
  `YD_TOP_TEST("top_page_cut", test_page_cut)
  `YD_TOP_TEST("top_dead_bursty", test_dead_bursty)
  `YD_TOP_TEST("top_late_confirm", test_late_confirm)
  `YD_TOP_TEST("top_copy_loop", test_copy_loop)
  `YD_TOP_TEST("top_close_same_cycle", test_close_same_cycle)

  `undef YD_TOP_TEST

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
