// Temporal engine types

package yd_temporal_pkg;
  import yd_pkg::*;

  // Metadata cache geometry
  localparam int unsigned YD_TP_LINES = 64;
  localparam int unsigned YD_TP_LINE_W = $clog2(YD_TP_LINES);
  localparam int unsigned YD_TP_SLOTS = 8;
  localparam int unsigned YD_TP_SLOT_W = $clog2(YD_TP_SLOTS);
  localparam int unsigned YD_TP_TRACKERS = 8;
  localparam int unsigned YD_TP_WORD_W = 64;
  localparam int unsigned YD_TP_CACHE_TAG_W = YD_MD_INDEX_W - YD_TP_LINE_W;
  localparam int unsigned YD_TP_MAP_ROWS = 64;
  localparam int unsigned YD_TP_MAP_ROW_W = $clog2(YD_TP_MAP_ROWS);

  // Line hashes of the metadata format
  localparam int unsigned YD_TP_FOLD_W = 15;
  localparam int unsigned YD_TP_PAIR_TAG_W = 13;

  typedef logic [YD_MD_INDEX_W-1:0] yd_tp_index_t;
  typedef logic [YD_TP_LINE_W-1:0] yd_tp_line_t;
  typedef logic [YD_TP_SLOT_W-1:0] yd_tp_slot_t;
  typedef logic [YD_TP_CACHE_TAG_W-1:0] yd_tp_cache_tag_t;
  typedef logic [YD_TP_WORD_W-1:0] yd_tp_word_t;
  typedef logic [YD_TP_MAP_ROW_W-1:0] yd_tp_map_row_t;

  typedef struct packed {
    logic [YD_TP_PAIR_TAG_W-1:0] tag;
    logic [YD_TP_FOLD_W-1:0]     fold;
  } yd_tp_key_t;

  typedef struct packed {
    logic                        valid;
    logic [YD_TP_PAIR_TAG_W-1:0] tag;
    yd_line_t                    successor;
  } yd_tp_pair_t;

  // State of a cache line. Dirty is meaningful only while valid, the
  // tracker slot only while pending, and a pending line is never valid.
  typedef logic [$clog2(YD_TP_TRACKERS)-1:0] yd_tp_tracker_t;

  typedef struct packed {
    yd_tp_cache_tag_t tag;
    logic             valid;
    logic             pending;
    logic             dirty;
    yd_tp_tracker_t   slot;
  } yd_tp_line_state_t;

  // Walk word of a training entry, stored without its zero field
  localparam int unsigned YD_TP_AHEAD_W = 4;
  localparam int unsigned YD_TP_WALK_USED_W = 61;

  typedef struct packed {
    logic [2:0]               zero;
    logic                     pred_valid;
    yd_tp_key_t               pred;
    yd_tp_key_t               end_key;
    logic [YD_TP_AHEAD_W-1:0] ahead;
  } yd_tp_walk_word_t;

  // Parity tables of the engine, in the order of yd_par_table_e
  localparam int unsigned YD_TP_PAR_TABLES = 5;
  localparam int unsigned YD_TP_PAR_PREV = 0;
  localparam int unsigned YD_TP_PAR_WALK = 1;
  localparam int unsigned YD_TP_PAR_LINES = 2;
  localparam int unsigned YD_TP_PAR_SLOTS = 3;
  localparam int unsigned YD_TP_PAR_MAP = 4;

  typedef logic [YD_TP_PAR_TABLES-1:0] yd_tp_par_inject_t;
  typedef yd_par_error_t [YD_TP_PAR_TABLES-1:0] yd_tp_par_errors_t;

  // Fold a line into its 28-bit key
  function automatic yd_tp_key_t yd_tp_line_key(yd_line_t line);
    yd_tp_key_t key;
    key.fold = line[14:0] ^ line[29:15] ^ line[44:30] ^ {10'd0, line[49:45]};
    key.tag  = line[12:0] ^ line[25:13] ^ line[38:26] ^ {2'd0, line[49:39]};
    return key;
  endfunction

  // Each helper reads only its own field of the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic yd_tp_index_t yd_tp_key_index(yd_tp_key_t key);
    return key.fold[YD_MD_INDEX_W-1:0];
  endfunction

  function automatic yd_tp_line_t yd_tp_key_line(yd_tp_key_t key);
    return key.fold[YD_TP_LINE_W-1:0];
  endfunction

  function automatic yd_tp_cache_tag_t yd_tp_key_cache_tag(yd_tp_key_t key);
    return key.fold[YD_MD_INDEX_W-1:YD_TP_LINE_W];
  endfunction

  function automatic yd_tp_slot_t yd_tp_key_slot(yd_tp_key_t key);
    return key.fold[YD_TP_FOLD_W-1:YD_MD_INDEX_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
