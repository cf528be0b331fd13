// Yardarm-PF top testbench helpers

// The package carries the stride reference class, its arithmetic widens narrower
// fields, and some arguments are read in part
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

package yd_tb_pkg;
  import yd_pkg::*;

  // Observation record with the idle cycles that precede it
  typedef struct {
    int unsigned idle;
    yd_obs_t     obs;
  } yd_obs_item_t;

  // Record with the cycle it was valid on the port
  typedef struct {
    longint  cycle;
    yd_obs_t obs;
  } yd_obs_log_t;

  // Prefetch accepted on the issue port
  typedef struct {
    longint     cycle;
    yd_pf_req_t req;
  } yd_pf_log_t;

  // Settings of the random record generator
  typedef struct {
    int unsigned streams;  // active PCs, at most 64
    int unsigned idle_pct;  // chance of idle cycles before a record
    int unsigned idle_max;
    int unsigned repeat_pct;  // chance of repeating one of the last 32 lines
    int unsigned jump_pct;  // chance that a stream jumps to a new region
    int unsigned stride_max;  // largest stride drawn, in lines
    int unsigned huge_pct;
    int unsigned asid_permille;  // chance of a change of ASID
    int unsigned asids;  // distinct ASIDs drawn from
    int unsigned chains;  // streams, from stream 0 up, that replay a fixed list of lines
    int unsigned chain_len;  // lines in each list
  } yd_gen_cfg_t;

  function automatic yd_gen_cfg_t gen_cfg_default();
    yd_gen_cfg_t cfg;
    cfg.streams = 12;
    cfg.idle_pct = 30;
    cfg.idle_max = 4;
    cfg.repeat_pct = 5;
    cfg.jump_pct = 2;
    cfg.stride_max = 8;
    cfg.huge_pct = 10;
    cfg.asid_permille = 0;
    cfg.asids = 1;
    cfg.chains = 0;
    cfg.chain_len = 64;
    return cfg;
  endfunction

  // Seed the calling process from +SEED. Every process draws from its own generator, so
  // each one that calls $urandom seeds itself once, with its own salt.
  function automatic void seed_process(int unsigned salt);
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 32'd7919 + salt));
  endfunction

  // Build a PC whose folded hash is the given value; variants differ in PC[32:1]
  function automatic yd_pc_t pc_for_hash(yd_pc_hash_t pc_hash, int unsigned variant);
    yd_pc_t pc;
    pc = yd_pc_t'(pc_hash);
    pc[19:10] = 10'(variant);
    pc[29:20] = 10'(variant);
    return pc;
  endfunction

  function automatic yd_obs_t make_obs(yd_pc_t pc, yd_line_t line, logic [YD_ASID_W-1:0] asid,
                                       logic huge_page = 1'b0, yd_access_e access = YD_ACC_LOAD);
    yd_obs_t obs;
    obs = '0;
    obs.valid = 1'b1;
    obs.pc = pc;
    obs.line = line;
    obs.huge = huge_page;
    obs.access = access;
    obs.asid = asid;
    return obs;
  endfunction

  function automatic int unsigned page_line_bits(logic huge_page);
    return huge_page ? YD_PAGE_2M_LINE_BITS : YD_PAGE_4K_LINE_BITS;
  endfunction

  function automatic bit same_page(yd_line_t a, yd_line_t b, logic huge_page);
    return (a >> page_line_bits(huge_page)) == (b >> page_line_bits(huge_page));
  endfunction

  function automatic yd_line_t line_add(yd_line_t line, longint offset);
    return yd_line_t'(longint'(line) + offset);
  endfunction

  function automatic string state_text(yd_state_e state);
    if (state == YD_ST_UI) return "UI";
    if (state_is_ia(state)) return $sformatf("IA%0d", state_ia_level(state));
    if (state_is_ib(state)) return $sformatf("IB-%0d", state_ib_depth(state));
    return $sformatf("?%02h", state);
  endfunction

  // Stride entry of one PC, written from the training rules of the stride engine
  class yd_stride_ref;
    bit          valid;
    logic [31:0] tag;
    logic [15:0] last;
    int          stride;
    int          conf;
    int          generated;

    function new();
      valid = 1'b0;
    endfunction

    function void copy_from(yd_stride_ref other);
      valid = other.valid;
      tag = other.tag;
      last = other.last;
      stride = other.stride;
      conf = other.conf;
      generated = other.generated;
    endfunction

    // Train on one routed demand and return the offsets it generates, nearest
    // first. A dropped job generates nothing and keeps the generated count.
    function void train(yd_pc_t pc, yd_line_t line, logic huge_page, int unsigned degree,
                        ref longint offsets[$], input bit dropped = 1'b0);
      logic signed [15:0] delta;
      offsets.delete();
      if (!valid || tag != pc[31:0]) begin
        valid = 1'b1;
        tag = pc[31:0];
        last = line[15:0];
        stride = 0;
        conf = 0;
        generated = 0;
        return;
      end
      delta = line[15:0] - last;
      if (delta == 0) return;
      if (int'(delta) == stride) begin
        conf = conf < 3 ? conf + 1 : 3;
        generated = generated > 0 ? generated - 1 : 0;
      end else begin
        generated = 0;
        if (conf >= 2) begin
          conf--;
        end else if (delta <= 32 && delta >= -32) begin
          stride = int'(delta);
          conf   = 1;
        end else begin
          stride = 0;
          conf   = 0;
        end
      end
      last = line[15:0];
      if (conf < 2 || stride == 0 || dropped) return;
      for (int j = generated + 1; j <= int'(degree); j++) begin
        if (!same_page(line, line_add(line, longint'(j) * stride), huge_page)) break;
        offsets.push_back(longint'(j) * stride);
        generated = j;
      end
    endfunction
  endclass

endpackage

/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
