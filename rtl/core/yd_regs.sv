// Yardarm-PF register block

`include "yd_assert.svh"

module yd_regs
  import yd_pkg::*;
  import yd_reg_pkg::*;
(
    input  logic                      clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      test_en_i,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  yd_reg_addr_t              paddr_i,
    input  yd_reg_data_t              pwdata_i,
    input  yd_reg_strb_t              pstrb_i,
    input  logic                [2:0] pprot_i,
    output logic                      pready_o,
    output yd_reg_data_t              prdata_o,
    output logic                      pslverr_o,
    input  logic                      md_tag_error_i,
    input  logic                      flush_active_i,
    // The PC hash of the confirmation is not counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  yd_event_strobes_t         strobes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  yd_throttle_status_t       throttle_i,
    // Every table but the event counters, whose entries are formed inside
    // the block
    input  yd_par_unit_errors_t       par_error_i,
    input  yd_par_unit_inject_t       par_inject_taken_i,
    output yd_par_inject_t            par_inject_o,
    output logic                      err_irq_o,
    output yd_cfg_t                   cfg_o
);

  // Configuration after reset
  localparam yd_cfg_t CfgReset = '{
      engine_en: YD_RST_ENGINE_EN,
      bypass: YD_RST_BYPASS,
      flush_en: YD_RST_FLUSH_EN,
      clock_force: YD_RST_CLOCK_FORCE,
      pb: YD_RST_PB,
      db: YD_RST_DB,
      cons_degree: YD_RST_CONS_DEGREE,
      epoch_len: YD_RST_EPOCH_LEN,
      dead_threshold: YD_RST_DEAD_THRESHOLD,
      congestion_clamp: {YD_RST_CLAMP3, YD_RST_CLAMP2, YD_RST_CLAMP1, YD_RST_CLAMP0},
      llc_threshold: YD_RST_LLC_THRESHOLD,
      throttle_window: YD_RST_THROTTLE_WINDOW,
      throttle_unused: YD_RST_THROTTLE_UNUSED
  };

  // Limits at field width
  localparam logic [YD_THRESH_FIELD_W-1:0] ThreshMax = YD_THRESH_FIELD_W'(YD_THRESH_MAX);
  localparam yd_degree_t DegreeMin = YD_DEGREE_W'(YD_DEGREE_MIN);
  localparam yd_degree_t DegreeMax = YD_DEGREE_W'(YD_DEGREE_MAX);
  localparam yd_degree_t ClampMin = YD_DEGREE_W'(YD_CLAMP_MIN);
  localparam yd_degree_t ClampMax = YD_DEGREE_W'(YD_CLAMP_MAX);
  localparam logic [YD_EPOCH_W-1:0] EpochMin = YD_EPOCH_W'(YD_EPOCH_LEN_MIN);
  localparam logic [YD_DEAD_W-1:0] DeadMin = YD_DEAD_W'(YD_DEAD_THRESHOLD_MIN);

  // Configuration words, each stored behind its own clock gate
  localparam int unsigned CfgCtrl = 0;
  localparam int unsigned CfgThresh = 1;
  localparam int unsigned CfgDegree = 2;
  localparam int unsigned CfgEpoch = 3;
  localparam int unsigned CfgDead = 4;
  localparam int unsigned CfgCongestion = 5;
  localparam int unsigned CfgThrottle = 6;
  localparam int unsigned CfgWords = 7;

  typedef struct packed {
    logic [YD_NUM_ENGINES-1:0] engine_en;
    logic                      bypass;
    logic                      flush_en;
    logic                      clock_force;
  } ctrl_t;

  typedef struct packed {
    logic [YD_THRESH_W-1:0] pb;
    logic [YD_THRESH_W-1:0] db;
  } thresh_t;

  typedef struct packed {
    yd_degree_t [YD_CONGESTION_LEVELS-1:0] congestion_clamp;
    logic [YD_CONGESTION_W-1:0]            llc_threshold;
  } congestion_t;

  typedef struct packed {
    logic [7:0] throttle_window;
    logic [7:0] throttle_unused;
  } throttle_t;

  yd_cfg_t                               cfg_d;
  yd_cfg_t                               cfg_q;
  logic         [          CfgWords-1:0] cfg_write;
  logic         [          CfgWords-1:0] cfg_gate_en;
  logic         [          CfgWords-1:0] cfg_clk;
  ctrl_t                                 ctrl_q;
  thresh_t                               thresh_q;
  yd_degree_t                            degree_q;
  logic         [        YD_EPOCH_W-1:0] epoch_q;
  logic         [         YD_DEAD_W-1:0] dead_q;
  congestion_t                           congestion_q;
  throttle_t                             throttle_q;
  logic                                  md_tag_error_d;
  logic                                  md_tag_error_q;

  // Bus side
  yd_apb_req_t                           bus_q;
  yd_reg_addr_t                          reg_addr;
  logic                                  start;
  logic                                  busy;
  logic                                  count_wait_q;
  logic                                  pready_q;
  logic                                  tail_q;
  logic                                  pslverr_q;
  yd_reg_data_t                          prdata_d;
  yd_reg_data_t                          prdata_q;
  logic                                  reg_mapped;
  logic                                  reg_read_only;
  logic                                  reg_error;
  logic                                  write_en;
  yd_reg_data_t                          reg_image;
  yd_reg_data_t                          strobe_mask;
  yd_reg_data_t                          merged;

  // Event counter signals
  yd_events_t                            events;
  logic                                  counter_space;
  logic         [YD_COUNTER_INDEX_W-1:0] counter_index;
  logic                                  counter_hi;
  logic                                  counter_read;
  logic                                  counter_clear;
  yd_reg_data_t                          counter_image;
  logic                                  counter_read_error;

  // Parity reporting
  localparam int unsigned CountW = YD_PARITY_ERROR_COUNT_W;
  localparam int unsigned HitsW = $clog2(YD_PAR_TABLES + 1);
  localparam logic [CountW-1:0] CountMax = '1;

  yd_par_errors_t                      par_errors;
  yd_par_inject_t                      par_taken;
  yd_par_inject_t                      par_hits;
  yd_par_error_t                       counter_par_error;
  logic                                counter_inject_taken;
  yd_par_inject_t                      status_clear;
  yd_par_inject_t                      status_kept;
  yd_par_inject_t                      status_d;
  yd_par_inject_t                      status_q;
  // The valid bit of the pick is implied by the hits
  /* verilator lint_off UNUSEDSIGNAL */
  yd_par_error_t                       first_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  yd_par_table_e                       first_table_d;
  yd_par_table_e                       first_table_q;
  logic           [YD_PAR_INDEX_W-1:0] first_index_d;
  logic           [YD_PAR_INDEX_W-1:0] first_index_q;
  logic           [         HitsW-1:0] hit_count;
  logic           [        CountW-1:0] count_base;
  logic           [          CountW:0] count_sum;
  logic           [        CountW-1:0] count_d;
  logic           [        CountW-1:0] count_q;
  yd_par_inject_t                      irq_en_d;
  yd_par_inject_t                      irq_en_q;
  logic                                err_irq_d;
  logic                                err_irq_q;
  logic           [YD_PAR_TABLE_W-1:0] inject_table_d;
  logic           [YD_PAR_TABLE_W-1:0] inject_table_q;
  logic                                inject_armed_d;
  logic                                inject_armed_q;
  logic                                inject_taken;

  // Clamp helpers
  function automatic logic [YD_THRESH_FIELD_W-1:0] clamp_thresh(
      logic [YD_THRESH_FIELD_W-1:0] value);
    return (value > ThreshMax) ? ThreshMax : value;
  endfunction

  function automatic yd_degree_t clamp_degree(yd_degree_t value, yd_degree_t low, yd_degree_t high);
    if (value < low) begin
      return low;
    end
    return (value > high) ? high : value;
  endfunction

  // Register the bus. These flops load in every cycle, reset included, and
  // take no reset, so that a setup phase in the last cycle of reset or an
  // access phase held through reset is seen in the first cycle after it.
  always_ff @(posedge clk_i) begin
    bus_q <= '{
        sel: psel_i,
        enable: penable_i,
        write: pwrite_i,
        addr: {paddr_i[YD_APB_ADDR_W-1:2], 2'b00},
        wdata: pwdata_i,
        strb: pstrb_i
    };
  end

  // Start a transfer at its registered setup phase. The response and the
  // registered copy of the last access phase keep the next start out.
  assign reg_addr = bus_q.addr;
  assign busy     = count_wait_q || pready_q || tail_q;
  assign start    = bus_q.sel && !busy;

  // Decode and form the read image
  always_comb begin
    reg_mapped    = 1'b1;
    reg_read_only = 1'b0;
    reg_image     = '0;
    case (reg_addr)
      YD_REG_ID: begin
        reg_image     = YD_REG_ID_RESET;
        reg_read_only = 1'b1;
      end
      YD_REG_CTRL: begin
        reg_image[YD_CTRL_ENGINE_EN_LSB+:YD_CTRL_ENGINE_EN_W] = cfg_q.engine_en;
        reg_image[YD_CTRL_BYPASS_BIT] = cfg_q.bypass;
        reg_image[YD_CTRL_FLUSH_EN_BIT] = cfg_q.flush_en;
        reg_image[YD_CTRL_CLOCK_FORCE_BIT] = cfg_q.clock_force;
      end
      YD_REG_THRESH: begin
        reg_image[YD_THRESH_PB_LSB+:YD_THRESH_FIELD_W] = cfg_q.pb;
        reg_image[YD_THRESH_DB_LSB+:YD_THRESH_FIELD_W] = cfg_q.db;
      end
      YD_REG_DEGREE: begin
        reg_image[YD_DEGREE_CONS_LSB+:YD_DEGREE_CONS_W] = cfg_q.cons_degree;
      end
      YD_REG_EPOCH: begin
        reg_image[YD_EPOCH_LEN_LSB+:YD_EPOCH_LEN_W] = cfg_q.epoch_len;
      end
      YD_REG_DEAD: begin
        reg_image[YD_DEAD_THRESHOLD_LSB+:YD_DEAD_THRESHOLD_W] = cfg_q.dead_threshold;
      end
      YD_REG_CONGESTION: begin
        reg_image[YD_CONGESTION_CLAMP_LSB+:YD_CONGESTION_CLAMP_W*YD_CONGESTION_LEVELS] =
            cfg_q.congestion_clamp;
        reg_image[YD_CONGESTION_LLC_LSB+:YD_CONGESTION_LLC_W] = cfg_q.llc_threshold;
      end
      YD_REG_THROTTLE: begin
        reg_image[YD_THROTTLE_WINDOW_LSB+:YD_THROTTLE_WINDOW_W] = cfg_q.throttle_window;
        reg_image[YD_THROTTLE_UNUSED_LSB+:YD_THROTTLE_UNUSED_W] = cfg_q.throttle_unused;
      end
      YD_REG_STATUS: begin
        reg_image[YD_STATUS_MD_TAG_ERROR_BIT] = md_tag_error_q;
        reg_image[YD_STATUS_FLUSH_ACTIVE_BIT] = flush_active_i;
      end
      YD_REG_COUNTER_CTRL: begin
      end
      YD_REG_PARITY_STATUS: begin
        reg_image[YD_PARITY_TABLES_LSB+:YD_PARITY_TABLES_W] = status_q;
      end
      YD_REG_PARITY_ERROR: begin
        reg_image[YD_PARITY_ERROR_INDEX_LSB+:YD_PARITY_ERROR_INDEX_W] = first_index_q;
        reg_image[YD_PARITY_ERROR_TABLE_LSB+:YD_PARITY_ERROR_TABLE_W] = first_table_q;
        reg_image[YD_PARITY_ERROR_COUNT_LSB+:YD_PARITY_ERROR_COUNT_W] = count_q;
        reg_read_only = 1'b1;
      end
      YD_REG_PARITY_IRQ_EN: begin
        reg_image[YD_PARITY_TABLES_LSB+:YD_PARITY_TABLES_W] = irq_en_q;
      end
      YD_REG_PARITY_INJECT: begin
        reg_image[YD_PARITY_INJECT_TABLE_LSB+:YD_PARITY_INJECT_TABLE_W] = inject_table_q;
        reg_image[YD_PARITY_INJECT_ARMED_BIT] = inject_armed_q;
      end
      YD_REG_THROTTLE_STATE0, YD_REG_THROTTLE_STATE1, YD_REG_THROTTLE_STATE2,
          YD_REG_THROTTLE_STATE3: begin
        for (int e = 0; e < YD_NUM_ENGINES; e++) begin
          if (reg_addr[3:2] == 2'(e)) begin
            reg_image[YD_THROTTLE_STATE_ISSUED_LSB+:YD_THROTTLE_STATE_COUNT_W] =
                throttle_i.window_issued[e];
            reg_image[YD_THROTTLE_STATE_UNUSED_LSB+:YD_THROTTLE_STATE_COUNT_W] =
                throttle_i.window_unused[e];
            reg_image[YD_THROTTLE_STATE_LATE_LSB+:YD_THROTTLE_STATE_COUNT_W] =
                throttle_i.window_late[e];
            reg_image[YD_THROTTLE_STATE_CAP_LSB+:YD_THROTTLE_STATE_CAP_W] = throttle_i.cap[e];
          end
        end
        reg_read_only = 1'b1;
      end
      default: begin
        reg_mapped    = counter_space;
        reg_read_only = counter_space;
      end
    endcase
  end

  assign reg_error = !reg_mapped || (bus_q.write && reg_read_only);
  assign write_en  = start && bus_q.write && !reg_error;

  // Merge byte lanes into the current image
  always_comb begin
    for (int lane = 0; lane < YD_APB_STRB_W; lane++) begin
      strobe_mask[8*lane+:8] = {8{bus_q.strb[lane]}};
    end
  end

  assign merged = (reg_image & ~strobe_mask) | (bus_q.wdata & strobe_mask);

  // Form every field from the merged word, clamped. Only the gate of the
  // written word opens, so the fields need no hold path.
  always_comb begin
    cfg_d.engine_en = merged[YD_CTRL_ENGINE_EN_LSB+:YD_CTRL_ENGINE_EN_W];
    cfg_d.bypass = merged[YD_CTRL_BYPASS_BIT];
    cfg_d.flush_en = merged[YD_CTRL_FLUSH_EN_BIT];
    cfg_d.clock_force = merged[YD_CTRL_CLOCK_FORCE_BIT];
    cfg_d.pb = clamp_thresh(merged[YD_THRESH_PB_LSB+:YD_THRESH_FIELD_W]);
    cfg_d.db = clamp_thresh(merged[YD_THRESH_DB_LSB+:YD_THRESH_FIELD_W]);
    cfg_d.cons_degree =
        clamp_degree(merged[YD_DEGREE_CONS_LSB+:YD_DEGREE_CONS_W], DegreeMin, DegreeMax);
    if (merged[YD_EPOCH_LEN_LSB+:YD_EPOCH_LEN_W] < EpochMin) begin
      cfg_d.epoch_len = EpochMin;
    end else begin
      cfg_d.epoch_len = merged[YD_EPOCH_LEN_LSB+:YD_EPOCH_LEN_W];
    end
    if (merged[YD_DEAD_THRESHOLD_LSB+:YD_DEAD_THRESHOLD_W] < DeadMin) begin
      cfg_d.dead_threshold = DeadMin;
    end else begin
      cfg_d.dead_threshold = merged[YD_DEAD_THRESHOLD_LSB+:YD_DEAD_THRESHOLD_W];
    end
    for (int level = 0; level < YD_CONGESTION_LEVELS; level++) begin
      cfg_d.congestion_clamp[level] = clamp_degree(
        merged[YD_CONGESTION_CLAMP_LSB+YD_CONGESTION_CLAMP_W*level+:YD_CONGESTION_CLAMP_W],
        ClampMin,
        ClampMax
      );
    end
    cfg_d.llc_threshold   = merged[YD_CONGESTION_LLC_LSB+:YD_CONGESTION_LLC_W];
    cfg_d.throttle_window = merged[YD_THROTTLE_WINDOW_LSB+:YD_THROTTLE_WINDOW_W];
    cfg_d.throttle_unused = merged[YD_THROTTLE_UNUSED_LSB+:YD_THROTTLE_UNUSED_W];
  end

  // Open the gate of a word in the start cycle of its write. Every
  // configuration word is mapped and writable, so the enable needs no error
  // decode. The gates also open during reset, so that a simulation that
  // starts in reset, with no reset edge, still loads the reset values at the
  // first clock edge.
  always_comb begin
    cfg_write = '0;
    if (start && bus_q.write) begin
      cfg_write[CfgCtrl] = (reg_addr == YD_REG_CTRL);
      cfg_write[CfgThresh] = (reg_addr == YD_REG_THRESH);
      cfg_write[CfgDegree] = (reg_addr == YD_REG_DEGREE);
      cfg_write[CfgEpoch] = (reg_addr == YD_REG_EPOCH);
      cfg_write[CfgDead] = (reg_addr == YD_REG_DEAD);
      cfg_write[CfgCongestion] = (reg_addr == YD_REG_CONGESTION);
      cfg_write[CfgThrottle] = (reg_addr == YD_REG_THROTTLE);
    end
  end

  assign cfg_gate_en = cfg_write | {CfgWords{!rst_ni}};

  for (genvar word = 0; word < CfgWords; word++) begin : g_cfg_gate
    yd_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (cfg_gate_en[word]),
        .test_en_i(test_en_i),
        .clk_o    (cfg_clk[word])
    );
  end

  // Store the words
  always_ff @(posedge cfg_clk[CfgCtrl] or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '{
          engine_en: CfgReset.engine_en,
          bypass: CfgReset.bypass,
          flush_en: CfgReset.flush_en,
          clock_force: CfgReset.clock_force
      };
    end else begin
      ctrl_q <= '{
          engine_en: cfg_d.engine_en,
          bypass: cfg_d.bypass,
          flush_en: cfg_d.flush_en,
          clock_force: cfg_d.clock_force
      };
    end
  end

  always_ff @(posedge cfg_clk[CfgThresh] or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_q <= '{pb: CfgReset.pb, db: CfgReset.db};
    end else begin
      thresh_q <= '{pb: cfg_d.pb, db: cfg_d.db};
    end
  end

  always_ff @(posedge cfg_clk[CfgDegree] or negedge rst_ni) begin
    if (!rst_ni) begin
      degree_q <= CfgReset.cons_degree;
    end else begin
      degree_q <= cfg_d.cons_degree;
    end
  end

  always_ff @(posedge cfg_clk[CfgEpoch] or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= CfgReset.epoch_len;
    end else begin
      epoch_q <= cfg_d.epoch_len;
    end
  end

  always_ff @(posedge cfg_clk[CfgDead] or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= CfgReset.dead_threshold;
    end else begin
      dead_q <= cfg_d.dead_threshold;
    end
  end

  always_ff @(posedge cfg_clk[CfgCongestion] or negedge rst_ni) begin
    if (!rst_ni) begin
      congestion_q <= '{
          congestion_clamp: CfgReset.congestion_clamp,
          llc_threshold: CfgReset.llc_threshold
      };
    end else begin
      congestion_q <= '{
          congestion_clamp: cfg_d.congestion_clamp,
          llc_threshold: cfg_d.llc_threshold
      };
    end
  end

  always_ff @(posedge cfg_clk[CfgThrottle] or negedge rst_ni) begin
    if (!rst_ni) begin
      throttle_q <= '{
          throttle_window: CfgReset.throttle_window,
          throttle_unused: CfgReset.throttle_unused
      };
    end else begin
      throttle_q <= '{
          throttle_window: cfg_d.throttle_window,
          throttle_unused: cfg_d.throttle_unused
      };
    end
  end

  // Gather the configuration
  always_comb begin
    cfg_q.engine_en        = ctrl_q.engine_en;
    cfg_q.bypass           = ctrl_q.bypass;
    cfg_q.flush_en         = ctrl_q.flush_en;
    cfg_q.clock_force      = ctrl_q.clock_force;
    cfg_q.pb               = thresh_q.pb;
    cfg_q.db               = thresh_q.db;
    cfg_q.cons_degree      = degree_q;
    cfg_q.epoch_len        = epoch_q;
    cfg_q.dead_threshold   = dead_q;
    cfg_q.congestion_clamp = congestion_q.congestion_clamp;
    cfg_q.llc_threshold    = congestion_q.llc_threshold;
    cfg_q.throttle_window  = throttle_q.throttle_window;
    cfg_q.throttle_unused  = throttle_q.throttle_unused;
  end

  // Set the sticky error after the clear, so a new error is never lost
  always_comb begin
    md_tag_error_d = md_tag_error_q;
    if (write_en && reg_addr == YD_REG_STATUS && bus_q.strb[YD_STATUS_MD_TAG_ERROR_BIT/8] &&
        bus_q.wdata[YD_STATUS_MD_TAG_ERROR_BIT]) begin
      md_tag_error_d = 1'b0;
    end
    if (md_tag_error_i) begin
      md_tag_error_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_tag_error_q <= YD_RST_MD_TAG_ERROR;
    end else begin
      md_tag_error_q <= md_tag_error_d;
    end
  end

  // Decode the counter window
  assign counter_space = (reg_addr >= YD_REG_COUNTER_FIRST) && (reg_addr <= YD_REG_COUNTER_LAST);
  assign counter_index = reg_addr[3+:YD_COUNTER_INDEX_W];
  assign counter_hi = reg_addr[2];
  assign counter_read = start && !bus_q.write && counter_space;
  assign counter_clear = write_en && (reg_addr == YD_REG_COUNTER_CTRL) &&
      bus_q.strb[YD_COUNTER_CTRL_CLEAR_BIT/8] && bus_q.wdata[YD_COUNTER_CTRL_CLEAR_BIT];

  // Collect the events of the cycle. A record ends as exactly one of a
  // demand, a suppression and a flush drop, and the spatial engine's training
  // drops include its dropped pattern updates.
  always_comb begin
    events = '0;
    events.record = strobes_i.demand || strobes_i.suppressed || strobes_i.flush_drop;
    events.demand = strobes_i.demand;
    events.rec_suppressed = strobes_i.suppressed;
    events.rec_flush_drop = strobes_i.flush_drop;
    events.alloc_miss = strobes_i.alloc_miss;
    events.dead_reset = strobes_i.dead_reset;
    events.epoch_close = strobes_i.epoch_close;
    events.epoch_postponed = strobes_i.epoch_postponed;
    events.activity = strobes_i.activity;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      events.train_drop[e] = YD_DROP_W'(strobes_i.train_drop[e]);
    end
    events.train_drop[YD_ENG_SPATIAL] = YD_DROP_W'(strobes_i.train_drop[YD_ENG_SPATIAL]) +
        YD_DROP_W'(strobes_i.update_drop);
    events.fifo_drop = strobes_i.fifo_drop;
    events.page_drop = strobes_i.page_drop;
    events.filter_dup = strobes_i.filter_dup;
    events.filter_pinned = strobes_i.filter_pinned;
    events.queue_drop = strobes_i.queue_drop;
    events.issued = strobes_i.issued;
    events.confirmed[strobes_i.confirm.engine] = strobes_i.confirm.valid;
    events.fb_late = strobes_i.fb_late;
    events.fb_unused = strobes_i.fb_unused;
    events.md_tag_error = md_tag_error_i;
  end

  // Count the events and read the counters
  yd_event_counters u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .events_i          (events),
      .read_i            (counter_read),
      .clear_i           (counter_clear),
      .index_i           (counter_index),
      .hi_i              (counter_hi),
      .image_o           (counter_image),
      .read_error_o      (counter_read_error),
      .par_inject_i      (par_inject_o[YD_PAR_EVENT_COUNTERS]),
      .par_inject_taken_o(counter_inject_taken),
      .par_error_o       (counter_par_error)
  );

  // Pick the read data of the response. A counter word that fails its
  // parity check answers with PSLVERR and zero data.
  always_comb begin
    prdata_d = '0;
    if (count_wait_q) begin
      prdata_d = counter_read_error ? '0 : counter_image;
    end else if (start && !bus_q.write && !reg_error && !counter_space) begin
      prdata_d = reg_image;
    end
  end

  // The counters' entries sit above those of every unit
  if (32'(YD_PAR_EVENT_COUNTERS) != YD_PAR_UNIT_TABLES) begin : g_bad_counter_table
    $error("yd_regs: the event counters must be the last parity table");
  end

  // Gather the parity reports and takes, the counters' own among them
  always_comb begin
    par_errors = {counter_par_error, par_error_i};
    par_taken  = {counter_inject_taken, par_inject_taken_i};
    for (int t = 0; t < YD_PAR_TABLES; t++) begin
      par_hits[t] = par_errors[t].valid;
    end
  end

  // Clear status bits written with one, then set the bits of this cycle
  always_comb begin
    status_clear = '0;
    if (write_en && reg_addr == YD_REG_PARITY_STATUS) begin
      status_clear = bus_q.wdata[YD_PARITY_TABLES_LSB+:YD_PARITY_TABLES_W] &
          strobe_mask[YD_PARITY_TABLES_LSB+:YD_PARITY_TABLES_W];
    end
  end

  assign status_kept = status_q & ~status_clear;
  assign status_d    = status_kept | par_hits;

  // Pick the lowest-numbered table among the errors of the cycle
  always_comb begin
    first_pick = '0;
    for (int t = YD_PAR_TABLES - 1; t >= 0; t--) begin
      if (par_hits[t]) begin
        first_pick = par_errors[t];
      end
    end
  end

  // Count the errors of the cycle
  always_comb begin
    hit_count = '0;
    for (int t = 0; t < YD_PAR_TABLES; t++) begin
      hit_count = hit_count + HitsW'(par_hits[t]);
    end
  end

  // The first error and the count describe the errors since the status was
  // last all clear, and read zero while it is
  always_comb begin
    if (status_kept != '0) begin
      first_table_d = first_table_q;
      first_index_d = first_index_q;
      count_base    = count_q;
    end else begin
      first_table_d = first_pick.table_id;
      first_index_d = first_pick.index;
      count_base    = '0;
    end
    count_sum = {1'b0, count_base} + (CountW + 1)'(hit_count);
    count_d   = count_sum[CountW] ? CountMax : count_sum[CountW-1:0];
  end

  // Take the interrupt enables
  assign irq_en_d = (write_en && reg_addr == YD_REG_PARITY_IRQ_EN) ?
      merged[YD_PARITY_TABLES_LSB+:YD_PARITY_TABLES_W] : irq_en_q;

  // Raise the interrupt in the same cycle as the status bit it reflects
  assign err_irq_d = |(status_d & irq_en_d);

  // Arm or cancel an injection. ARMED follows PWDATA when its byte is
  // written, so a write that arms again in the cycle of a take is kept. A
  // table number outside the list arms nothing.
  assign inject_taken = |(par_taken & par_inject_o);

  always_comb begin
    inject_table_d = inject_table_q;
    inject_armed_d = inject_armed_q && !inject_taken;
    if (write_en && reg_addr == YD_REG_PARITY_INJECT) begin
      inject_table_d = merged[YD_PARITY_INJECT_TABLE_LSB+:YD_PARITY_INJECT_TABLE_W];
      if (bus_q.strb[YD_PARITY_INJECT_ARMED_BIT/8]) begin
        inject_armed_d = bus_q.wdata[YD_PARITY_INJECT_ARMED_BIT];
      end
      inject_armed_d = inject_armed_d && (32'(inject_table_d) < YD_PAR_TABLES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q       <= '0;
      first_table_q  <= yd_par_table_e'('0);
      first_index_q  <= '0;
      count_q        <= '0;
      irq_en_q       <= YD_RST_PARITY_IRQ_EN;
      err_irq_q      <= 1'b0;
      inject_table_q <= '0;
      inject_armed_q <= 1'b0;
    end else begin
      status_q       <= status_d;
      first_table_q  <= first_table_d;
      first_index_q  <= first_index_d;
      count_q        <= count_d;
      irq_en_q       <= irq_en_d;
      err_irq_q      <= err_irq_d;
      inject_table_q <= inject_table_d;
      inject_armed_q <= inject_armed_d;
    end
  end

  // Request the flip of the armed table until its unit takes it
  always_comb begin
    par_inject_o = '0;
    if (inject_armed_q) begin
      par_inject_o[inject_table_q] = 1'b1;
    end
  end

  assign err_irq_o = err_irq_q;

  // Respond one cycle after the start, or two for a counter read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_wait_q <= 1'b0;
      pready_q     <= 1'b0;
      tail_q       <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
    end else begin
      count_wait_q <= counter_read;
      pready_q     <= (start && !counter_read) || count_wait_q;
      tail_q       <= pready_q;
      pslverr_q    <= (start && reg_error) || (count_wait_q && counter_read_error);
      prdata_q     <= prdata_d;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;
  assign cfg_o     = cfg_q;

  // PPROT and the byte offset inside the word carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0], bus_q.enable};

  // APB handshake
  `YD_ASSERT_KNOWN(apb_sel_known, psel_i)
  `YD_ASSERT(apb_control_known, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i}))
  `YD_ASSERT(apb_write_known, psel_i && pwrite_i |-> !$isunknown(pstrb_i))
  `YD_ASSERT(apb_enable_needs_select, penable_i |-> psel_i)
  `YD_ASSERT(apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `YD_ASSERT(apb_access_waits, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `YD_ASSERT(apb_access_ends, psel_i && penable_i && pready_o |=> !penable_i)
  `YD_ASSERT(apb_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                && $stable(pwdata_i) && $stable(pstrb_i))

  // Responses
  `YD_ASSERT(ready_in_access, pready_o |-> psel_i && penable_i)
  `YD_ASSERT(error_with_ready, pslverr_o |-> pready_o)
  `YD_ASSERT(data_with_ready, prdata_o != '0 |-> pready_o && !pslverr_o && !pwrite_i)
  `YD_ASSERT(start_at_setup, start && bus_q.enable |-> $past(!rst_ni))
  `YD_ASSERT(counter_read_waits_two, counter_read |=> !pready_o ##1 pready_o)
  `YD_ASSERT_ONEHOT0(one_phase, {count_wait_q, pready_q, tail_q})
  `YD_ASSERT_KNOWN(response_known, {pready_o, pslverr_o, prdata_o})

  // Parity reports and injection
  for (genvar t = 0; t < YD_PAR_TABLES; t++) begin : g_par_checks
    `YD_ASSERT(report_in_own_slot,
               par_errors[t].valid |-> par_errors[t].table_id == yd_par_table_e'(t))
    `YD_ASSERT(take_only_when_armed, par_taken[t] |-> par_inject_o[t])
  end
  `YD_ASSERT_KNOWN(par_hits_known, par_hits)
  `YD_ASSERT_KNOWN(err_irq_known, err_irq_o)
  `YD_ASSERT(err_irq_follows_status, err_irq_o == |(status_q & irq_en_q))
  `YD_ASSERT(
      error_record_cleared,
      status_q == '0 |-> count_q == '0 && first_index_q == '0 && first_table_q == yd_par_table_e'('0))
  `YD_ASSERT(count_with_status, status_q != '0 |-> count_q != '0)
  `YD_ASSERT_ONEHOT0(one_inject_request, par_inject_o)
  `YD_ASSERT(armed_table_known, inject_armed_q |-> 32'(inject_table_q) < YD_PAR_TABLES)
  `YD_COVER(cover_two_tables_at_once, $countones(par_hits) > 1)
  `YD_COVER(cover_count_saturated, count_q == CountMax)

  // Gated words hold while their gates are closed
  `YD_ASSERT(ctrl_holds, !$past(cfg_gate_en[CfgCtrl]) && !$past(test_en_i) |-> $stable(ctrl_q))
  `YD_ASSERT(thresh_holds, !$past(cfg_gate_en[CfgThresh]) && !$past(test_en_i) |-> $stable(thresh_q
                                                                                              ))
  `YD_ASSERT(degree_holds, !$past(cfg_gate_en[CfgDegree]) && !$past(test_en_i) |-> $stable(degree_q
                                                                                              ))
  `YD_ASSERT(epoch_holds, !$past(cfg_gate_en[CfgEpoch]) && !$past(test_en_i) |-> $stable(epoch_q))
  `YD_ASSERT(dead_holds, !$past(cfg_gate_en[CfgDead]) && !$past(test_en_i) |-> $stable(dead_q))
  `YD_ASSERT(congestion_holds, !$past(cfg_gate_en[CfgCongestion]) && !$past(test_en_i) |-> $stable
                               (congestion_q))
  `YD_ASSERT(throttle_holds, !$past(cfg_gate_en[CfgThrottle]) && !$past(test_en_i) |-> $stable
                             (throttle_q))
  `YD_ASSERT_ONEHOT0(one_word_written, cfg_write)

  // Stored limits
  `YD_ASSERT_KNOWN(cfg_known, cfg_q)
  `YD_ASSERT(pb_in_range, cfg_q.pb <= ThreshMax)
  `YD_ASSERT(db_in_range, cfg_q.db <= ThreshMax)
  `YD_ASSERT(degree_in_range, cfg_q.cons_degree >= DegreeMin && cfg_q.cons_degree <= DegreeMax)
  `YD_ASSERT(epoch_in_range, cfg_q.epoch_len >= EpochMin)
  `YD_ASSERT(dead_in_range, cfg_q.dead_threshold >= DeadMin)
  `YD_ASSERT(clamp0_in_range,
             cfg_q.congestion_clamp[0] >= ClampMin && cfg_q.congestion_clamp[0] <= ClampMax)
  `YD_ASSERT(clamp1_in_range,
             cfg_q.congestion_clamp[1] >= ClampMin && cfg_q.congestion_clamp[1] <= ClampMax)
  `YD_ASSERT(clamp2_in_range,
             cfg_q.congestion_clamp[2] >= ClampMin && cfg_q.congestion_clamp[2] <= ClampMax)
  `YD_ASSERT(clamp3_in_range,
             cfg_q.congestion_clamp[3] >= ClampMin && cfg_q.congestion_clamp[3] <= ClampMax)

endmodule
