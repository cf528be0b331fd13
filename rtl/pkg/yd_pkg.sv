// Yardarm-PF shared types

package yd_pkg;

  // Some figures below are named for the testbenches and for units not built yet.
  /* verilator lint_off UNUSEDPARAM */

  // Address and identifier widths
  localparam int unsigned YD_PC_W = 47;  // PC[47:1]
  localparam int unsigned YD_LINE_W = 50;  // PA[55:6]
  localparam int unsigned YD_ASID_W = 16;
  localparam int unsigned YD_PC_HASH_W = 10;
  localparam int unsigned YD_OFFSET_W = 10;  // signed line offset of a candidate
  localparam int unsigned YD_DEGREE_W = 4;
  localparam int unsigned YD_LEVEL_W = 3;
  localparam int unsigned YD_STATE_W = 5;
  localparam int unsigned YD_NUM_ENGINES = 4;
  localparam int unsigned YD_ENGINE_W = 2;

  // Degrees and levels
  localparam int unsigned YD_MAX_DEGREE = 9;
  localparam int unsigned YD_MAX_IA_LEVEL = 5;
  localparam int unsigned YD_MAX_IB_DEPTH = 8;

  // Page sizes in lines
  localparam int unsigned YD_PAGE_4K_LINE_BITS = 6;
  localparam int unsigned YD_PAGE_2M_LINE_BITS = 15;

  // Allocation and sample tables
  localparam int unsigned YD_ALLOC_SETS = 16;
  localparam int unsigned YD_ALLOC_WAYS = 4;
  localparam int unsigned YD_ALLOC_ENTRIES = YD_ALLOC_SETS * YD_ALLOC_WAYS;
  localparam int unsigned YD_ALLOC_SET_W = 4;
  localparam int unsigned YD_ALLOC_WAY_W = 2;
  localparam int unsigned YD_ALLOC_IDX_W = 6;
  localparam int unsigned YD_ALLOC_TAG_W = YD_PC_HASH_W - YD_ALLOC_SET_W;
  localparam int unsigned YD_COUNT_W = 8;  // issued and confirmed
  localparam int unsigned YD_EPOCH_W = 8;  // demand counter and epoch length
  localparam int unsigned YD_DEAD_W = 8;  // dead counter and threshold
  localparam int unsigned YD_THRESH_W = 9;  // PB and DB, 1/256 units
  localparam int unsigned YD_EVAL_QUEUE_DEPTH = 8;
  localparam int unsigned YD_MIN_EPOCH = 16;

  // Sandbox
  localparam int unsigned YD_SB_BANKS = 2;
  localparam int unsigned YD_SB_SETS = 32;
  localparam int unsigned YD_SB_WAYS = 4;
  localparam int unsigned YD_SB_SET_W = 5;
  localparam int unsigned YD_SB_WAY_W = 2;
  localparam int unsigned YD_SB_TAG_W = 34;
  localparam int unsigned YD_SB_DATA_W = YD_SB_TAG_W + YD_PC_HASH_W + YD_ENGINE_W;

  // Candidate path
  localparam int unsigned YD_CAND_FIFO_DEPTH = 4;
  localparam int unsigned YD_QUEUE_DEPTH = 32;
  localparam int unsigned YD_HISTORY_DEPTH = 16;

  // Metadata port
  localparam int unsigned YD_MD_TAG_W = 4;
  localparam int unsigned YD_MD_INDEX_W = 12;
  localparam int unsigned YD_MD_DATA_W = 512;

  // Congestion
  localparam int unsigned YD_CONGESTION_W = 2;
  localparam int unsigned YD_CONGESTION_LEVELS = 4;

  // Engine table accesses in one cycle, reads plus writes
  localparam int unsigned YD_ACT_W = 4;

  // Training drops of one engine in one cycle
  localparam int unsigned YD_DROP_W = 2;

  // Throttle window and feedback counts
  localparam int unsigned YD_WINDOW_W = 8;

  // Page cut of one cycle, the stream and the stride engine together
  localparam int unsigned YD_PAGE_CUT_MAX = 2 * YD_MAX_DEGREE;
  localparam int unsigned YD_PAGE_CUT_W = $clog2(YD_PAGE_CUT_MAX + 1);

  // Line step between generated candidates, 1 to 32
  localparam int unsigned YD_STEP_W = 6;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [YD_PC_W-1:0] yd_pc_t;
  typedef logic [YD_LINE_W-1:0] yd_line_t;
  typedef logic [YD_PC_HASH_W-1:0] yd_pc_hash_t;
  typedef logic [YD_DEGREE_W-1:0] yd_degree_t;
  typedef logic [YD_LEVEL_W-1:0] yd_level_t;
  typedef logic signed [YD_OFFSET_W-1:0] yd_offset_t;
  typedef logic [YD_ALLOC_IDX_W-1:0] yd_alloc_idx_t;
  typedef logic [YD_COUNT_W-1:0] yd_count_t;

  typedef enum logic [YD_ENGINE_W-1:0] {
    YD_ENG_STREAM   = 2'd0,
    YD_ENG_STRIDE   = 2'd1,
    YD_ENG_SPATIAL  = 2'd2,
    YD_ENG_TEMPORAL = 2'd3
  } yd_engine_e;

  typedef enum logic [1:0] {
    YD_ACC_LOAD   = 2'd0,
    YD_ACC_STORE  = 2'd1,
    YD_ACC_ATOMIC = 2'd2,
    YD_ACC_SWPF   = 2'd3
  } yd_access_e;

  typedef enum logic {
    YD_FILL_L2  = 1'b0,
    YD_FILL_LLC = 1'b1
  } yd_fill_e;

  // Engine state per PC. Bit 4 marks IB with its depth in [3:0], bits 4:3 = 01
  // mark IA with its level in [2:0], and zero is UI.
  typedef enum logic [YD_STATE_W-1:0] {
    YD_ST_UI  = 5'h00,
    YD_ST_IA0 = 5'h08,
    YD_ST_IA1 = 5'h09,
    YD_ST_IA2 = 5'h0a,
    YD_ST_IA3 = 5'h0b,
    YD_ST_IA4 = 5'h0c,
    YD_ST_IA5 = 5'h0d,
    YD_ST_IB0 = 5'h10,
    YD_ST_IB1 = 5'h11,
    YD_ST_IB2 = 5'h12,
    YD_ST_IB3 = 5'h13,
    YD_ST_IB4 = 5'h14,
    YD_ST_IB5 = 5'h15,
    YD_ST_IB6 = 5'h16,
    YD_ST_IB7 = 5'h17,
    YD_ST_IB8 = 5'h18
  } yd_state_e;

  typedef enum logic [1:0] {
    YD_VERDICT_NONE = 2'd0,
    YD_VERDICT_HIGH = 2'd1,
    YD_VERDICT_MID  = 2'd2,
    YD_VERDICT_LOW  = 2'd3
  } yd_verdict_e;

  // Observation port record
  typedef struct packed {
    logic                 valid;
    yd_pc_t               pc;
    yd_line_t             line;
    logic                 huge;
    yd_access_e access;
    logic                 l2_hit;
    logic                 first_use;
    logic [YD_ASID_W-1:0] asid;
  } yd_obs_t;

  // Demand leaving intake in cycle n+1
  typedef struct packed {
    logic               valid;
    yd_pc_t             pc;
    yd_pc_hash_t        pc_hash;
    yd_line_t           line;
    logic               huge;
    yd_access_e access;
    logic               l2_hit;
    logic               first_use;
  } yd_demand_t;

  // Routing identifier
  typedef struct packed {
    logic       train;
    yd_degree_t degree;
    yd_level_t  level;
  } yd_eng_route_t;

  typedef struct packed {yd_eng_route_t [YD_NUM_ENGINES-1:0] eng;} yd_route_t;

  // Routed demand seen by the engines in cycle n+2
  typedef struct packed {
    yd_demand_t    demand;
    yd_route_t     route;
    yd_alloc_idx_t entry;
  } yd_routed_t;

  // Engine candidate pushed into its merge FIFO
  typedef struct packed {
    yd_line_t    trigger;
    yd_offset_t  offset;
    logic        huge;
    yd_engine_e  engine;
    yd_pc_hash_t pc_hash;
    yd_level_t   level;
  } yd_cand_t;

  // Candidate picked by the merge for the sandbox filter
  typedef struct packed {
    yd_line_t    line;
    yd_engine_e  engine;
    yd_pc_hash_t pc_hash;
    yd_level_t   level;
  } yd_filter_req_t;

  // Sandbox location carried by a queue entry
  typedef struct packed {
    logic                   bank;
    logic [YD_SB_SET_W-1:0] set;
    logic [YD_SB_WAY_W-1:0] way;
  } yd_sb_loc_t;

  // Filter survivor and queue entry
  typedef struct packed {
    yd_line_t    line;
    yd_engine_e  engine;
    yd_pc_hash_t pc_hash;
    yd_level_t   level;
    yd_sb_loc_t  loc;
  } yd_queue_entry_t;

  // Prefetch issue port payload
  typedef struct packed {
    yd_line_t   line;
    yd_fill_e   fill;
    yd_engine_e engine;
  } yd_pf_req_t;

  // Sample table update reports
  typedef struct packed {
    logic        valid;
    yd_pc_hash_t pc_hash;
    yd_engine_e  engine;
  } yd_pc_engine_report_t;

  typedef struct packed {
    logic        valid;
    yd_pc_hash_t pc_hash;
  } yd_pc_report_t;

  // Demand into the sample table in cycle n+2
  typedef struct packed {
    logic          valid;
    yd_alloc_idx_t entry;
    yd_pc_hash_t   pc_hash;
    logic          has_ia;
  } yd_sample_demand_t;

  // Epoch snapshot queued for evaluation
  typedef struct packed {
    yd_alloc_idx_t entry;
    yd_pc_hash_t pc_hash;
    yd_count_t [YD_NUM_ENGINES-1:0] issued;
    yd_count_t [YD_NUM_ENGINES-1:0] confirmed;
  } yd_epoch_snap_t;

  // Evaluator verdicts for one entry
  typedef struct packed {
    logic                             valid;
    yd_alloc_idx_t                    entry;
    yd_pc_hash_t                      pc_hash;
    yd_verdict_e [YD_NUM_ENGINES-1:0] verdict;
  } yd_eval_result_t;

  // Dead reset of one entry
  typedef struct packed {
    logic          valid;
    yd_alloc_idx_t entry;
    yd_pc_hash_t   pc_hash;
  } yd_dead_reset_t;

  // Allocation state change seen by the reference model
  typedef enum logic [1:0] {
    YD_UPD_ALLOC = 2'd0,
    YD_UPD_EPOCH = 2'd1,
    YD_UPD_DEAD  = 2'd2
  } yd_update_cause_e;

  typedef struct packed {
    logic                           valid;
    yd_update_cause_e               cause;
    yd_alloc_idx_t                  entry;
    yd_pc_hash_t                    pc_hash;
    yd_state_e [YD_NUM_ENGINES-1:0] old_state;
    yd_state_e [YD_NUM_ENGINES-1:0] new_state;
  } yd_state_update_t;

  // Feedback events
  typedef struct packed {
    logic       valid;
    yd_engine_e engine;
    yd_line_t   line;
  } yd_feedback_t;

  // Metadata port
  typedef struct packed {
    logic [YD_MD_TAG_W-1:0]   tag;
    logic                     write;
    logic [YD_MD_INDEX_W-1:0] index;
    logic [YD_MD_DATA_W-1:0]  wdata;
  } yd_md_req_t;

  typedef struct packed {
    logic [YD_MD_TAG_W-1:0]  tag;
    logic [YD_MD_DATA_W-1:0] rdata;
  } yd_md_rsp_t;

  // Configuration from the register block
  typedef struct packed {
    logic [YD_NUM_ENGINES-1:0]             engine_en;
    logic                                  bypass;
    logic                                  flush_en;
    logic                                  clock_force;
    logic [YD_THRESH_W-1:0]                pb;
    logic [YD_THRESH_W-1:0]                db;
    yd_degree_t                            cons_degree;
    logic [YD_EPOCH_W-1:0]                 epoch_len;
    logic [YD_DEAD_W-1:0]                  dead_threshold;
    yd_degree_t [YD_CONGESTION_LEVELS-1:0] congestion_clamp;
    logic [YD_CONGESTION_W-1:0]            llc_threshold;
    logic [7:0]                            throttle_window;
    logic [7:0]                            throttle_unused;
  } yd_cfg_t;

  typedef logic [YD_ACT_W-1:0] yd_activity_t;
  typedef logic [YD_DROP_W-1:0] yd_drop_count_t;
  typedef logic [YD_PAGE_CUT_W-1:0] yd_page_cut_t;

  // Degree of a trigger split at its page edge
  typedef struct packed {
    yd_degree_t reach;
    yd_degree_t cut;
  } yd_page_clamp_t;

  // Throttle state readable through the registers
  typedef struct packed {
    yd_degree_t [YD_NUM_ENGINES-1:0]                  cap;
    logic [YD_NUM_ENGINES-1:0][YD_WINDOW_W-1:0] window_issued;
    logic [YD_NUM_ENGINES-1:0][YD_WINDOW_W-1:0] window_unused;
    logic [YD_NUM_ENGINES-1:0][YD_WINDOW_W-1:0] window_late;
  } yd_throttle_status_t;

  // Events for the counter block. Every field is valid in one cycle and
  // counts the events of that cycle exactly, so a field wider than one bit
  // is a count and a per-engine vector can carry several events at once.
  typedef struct packed {
    logic                                      record;
    logic                                      demand;
    logic                                      rec_suppressed;
    logic                                      rec_flush_drop;
    logic                                      alloc_miss;
    logic                                      dead_reset;
    logic                                      epoch_close;
    logic                                      epoch_postponed;
    yd_activity_t [YD_NUM_ENGINES-1:0]         activity;
    yd_drop_count_t [YD_NUM_ENGINES-1:0]       train_drop;
    logic [YD_NUM_ENGINES-1:0]                 fifo_drop;
    yd_page_cut_t                              page_drop;
    logic                                      filter_dup;
    logic                                      filter_pinned;
    logic [YD_NUM_ENGINES-1:0]                 queue_drop;
    logic [YD_NUM_ENGINES-1:0]                 issued;
    logic [YD_NUM_ENGINES-1:0]                 confirmed;
    logic [YD_NUM_ENGINES-1:0]                 fb_late;
    logic [YD_NUM_ENGINES-1:0]                 fb_unused;
    logic                                      md_tag_error;
  } yd_events_t;

  // Event strobes as the units drive them. The register block folds them
  // into yd_events_t.
  typedef struct packed {
    logic                              demand;
    logic                              suppressed;
    logic                              flush_drop;
    logic                              alloc_miss;
    logic                              dead_reset;
    logic                              epoch_close;
    logic                              epoch_postponed;
    yd_activity_t [YD_NUM_ENGINES-1:0] activity;
    logic [YD_NUM_ENGINES-1:0]         train_drop;
    logic                              update_drop;
    logic [YD_NUM_ENGINES-1:0]         fifo_drop;
    yd_page_cut_t                      page_drop;
    logic                              filter_dup;
    logic                              filter_pinned;
    logic [YD_NUM_ENGINES-1:0]         queue_drop;
    logic [YD_NUM_ENGINES-1:0]         issued;
    yd_pc_engine_report_t              confirm;
    logic [YD_NUM_ENGINES-1:0]         fb_late;
    logic [YD_NUM_ENGINES-1:0]         fb_unused;
  } yd_event_strobes_t;

  // Register file tables that report parity errors. Copies of one table,
  // such as the two allocation state files or the four sandbox ways, share
  // one value. Each unit owns a run of consecutive values.
  typedef enum logic [4:0] {
    YD_PAR_ALLOC_STATE     = 5'd0,
    YD_PAR_SAMPLE_COUNTS   = 5'd1,
    YD_PAR_DEMAND_STATE    = 5'd2,
    YD_PAR_SAMPLE_QUEUE    = 5'd3,
    YD_PAR_SANDBOX_WAYS    = 5'd4,
    YD_PAR_SANDBOX_PLRU    = 5'd5,
    YD_PAR_SPATIAL_WORDS   = 5'd6,
    YD_PAR_SPATIAL_PATTERN = 5'd7,
    YD_PAR_STREAM_WORDS    = 5'd8,
    YD_PAR_STRIDE_TABLE    = 5'd9,
    YD_PAR_STRIDE_WAIT     = 5'd10,
    YD_PAR_TEMPORAL_PREV   = 5'd11,
    YD_PAR_TEMPORAL_WALK   = 5'd12,
    YD_PAR_MD_LINES        = 5'd13,
    YD_PAR_MD_SLOTS        = 5'd14,
    YD_PAR_MD_MAP          = 5'd15,
    YD_PAR_QUEUE_PAYLOAD   = 5'd16,
    YD_PAR_QUEUE_RELEASE   = 5'd17,
    YD_PAR_EVENT_COUNTERS  = 5'd18
  } yd_par_table_e;

  localparam int unsigned YD_PAR_TABLES = 19;
  localparam int unsigned YD_PAR_TABLE_W = 5;
  localparam int unsigned YD_PAR_INDEX_W = 8;

  // Parity error of one table in one cycle, index = word address in its file
  typedef struct packed {
    logic                      valid;
    yd_par_table_e             table_id;
    logic [YD_PAR_INDEX_W-1:0] index;
  } yd_par_error_t;

  // One bit per table, bit index = yd_par_table_e
  typedef logic [YD_PAR_TABLES-1:0] yd_par_inject_t;
  typedef yd_par_error_t [YD_PAR_TABLES-1:0] yd_par_errors_t;

  // Reports and takes of the tables held outside the register block, which
  // are all but the event counters, the last table
  localparam int unsigned YD_PAR_UNIT_TABLES = YD_PAR_TABLES - 1;
  typedef logic [YD_PAR_UNIT_TABLES-1:0] yd_par_unit_inject_t;
  typedef yd_par_error_t [YD_PAR_UNIT_TABLES-1:0] yd_par_unit_errors_t;

  // State helpers. Each one reads only its own field of the state.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic state_is_ia(yd_state_e state);
    return state[4:3] == 2'b01;
  endfunction

  function automatic logic state_is_ib(yd_state_e state);
    return state[4];
  endfunction

  function automatic logic [2:0] state_ia_level(yd_state_e state);
    return state[2:0];
  endfunction

  function automatic logic [3:0] state_ib_depth(yd_state_e state);
    return state[3:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold PC[47:1] into ten bits
  function automatic yd_pc_hash_t pc_fold(yd_pc_t pc);
    logic [49:0] padded;
    padded = {3'b000, pc};
    return padded[9:0] ^ padded[19:10] ^ padded[29:20] ^ padded[39:30] ^ padded[49:40];
  endfunction

  // Fold a line into the sandbox tag
  // Bits [5:0] select the bank and set, so the tag leaves them out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [YD_SB_TAG_W-1:0] sb_tag_fold(yd_line_t line);
    return line[39:6] ^ {24'd0, line[49:40]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Clamp a trigger's degree to its page. The lines are line + j x step, or
  // line - j x step when down is set, for j = 1 to degree. The reach is the
  // last j inside the page, and the cut counts the j from base + 1 to degree
  // beyond it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic yd_page_clamp_t page_clamp(yd_line_t line, logic huge, logic down,
                                                logic [YD_STEP_W-1:0] step, yd_degree_t degree,
                                                yd_degree_t base);
    logic [YD_PAGE_4K_LINE_BITS-1:0] small_pos;
    logic [YD_PAGE_2M_LINE_BITS-1:0] huge_pos;
    logic [YD_PAGE_2M_LINE_BITS-1:0] room;
    logic [YD_PAGE_2M_LINE_BITS-1:0] distance;
    yd_degree_t                      floor;
    yd_page_clamp_t                  clamp;

    // Measure the room to the page edge
    small_pos = down ? line[YD_PAGE_4K_LINE_BITS-1:0] : ~line[YD_PAGE_4K_LINE_BITS-1:0];
    huge_pos = down ? line[YD_PAGE_2M_LINE_BITS-1:0] : ~line[YD_PAGE_2M_LINE_BITS-1:0];
    room = huge ? huge_pos : YD_PAGE_2M_LINE_BITS'(small_pos);

    // Find the last j that stays inside
    clamp.reach = '0;
    for (int unsigned j = 1; j <= YD_MAX_DEGREE; j++) begin
      distance = YD_PAGE_2M_LINE_BITS'(j) * YD_PAGE_2M_LINE_BITS'(step);
      if ((distance <= room) && (yd_degree_t'(j) <= degree)) begin
        clamp.reach = yd_degree_t'(j);
      end
    end

    // Count the lines cut above the base
    floor = (base > clamp.reach) ? base : clamp.reach;
    clamp.cut = (degree > floor) ? degree - floor : '0;
    return clamp;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
