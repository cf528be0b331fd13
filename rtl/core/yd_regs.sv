// Yardarm-PF register block

`include "yd_assert.svh"

module yd_regs
  import yd_pkg::*;
  import yd_reg_pkg::*;
(
    input  logic               clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               psel_i,
    input  logic               penable_i,
    input  logic               pwrite_i,
    input  yd_reg_addr_t       paddr_i,
    input  yd_reg_data_t       pwdata_i,
    input  yd_reg_strb_t       pstrb_i,
    input  logic         [2:0] pprot_i,
    output logic               pready_o,
    output yd_reg_data_t       prdata_o,
    output logic               pslverr_o,
    input  logic               md_tag_error_i,
    input  logic               flush_active_i,
    input  yd_events_t         events_i,
    input  yd_throttle_status_t throttle_i,
    output yd_cfg_t            cfg_o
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

  yd_cfg_t      cfg_d;
  yd_cfg_t      cfg_q;
  logic         md_tag_error_d;
  logic         md_tag_error_q;

  yd_reg_addr_t reg_addr;
  logic         access;
  logic         reg_mapped;
  logic         reg_read_only;
  logic         reg_error;
  logic         write_en;
  yd_reg_data_t reg_image;
  yd_reg_data_t strobe_mask;
  yd_reg_data_t merged;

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

  // Select the addressed word
  assign reg_addr = {paddr_i[YD_APB_ADDR_W-1:2], 2'b00};
  assign access   = psel_i && penable_i;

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
      end
      // Reserved counter window and every other word
      default: begin
        reg_mapped = 1'b0;
      end
    endcase
  end

  assign reg_error = !reg_mapped || (pwrite_i && reg_read_only);
  assign write_en  = access && pwrite_i && !reg_error;

  // Merge byte lanes into the current image
  always_comb begin
    for (int lane = 0; lane < YD_APB_STRB_W; lane++) begin
      strobe_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  assign merged = (reg_image & ~strobe_mask) | (pwdata_i & strobe_mask);

  // Update fields, clamped after merging
  always_comb begin
    cfg_d = cfg_q;
    if (write_en) begin
      case (reg_addr)
        YD_REG_CTRL: begin
          cfg_d.engine_en   = merged[YD_CTRL_ENGINE_EN_LSB+:YD_CTRL_ENGINE_EN_W];
          cfg_d.bypass      = merged[YD_CTRL_BYPASS_BIT];
          cfg_d.flush_en    = merged[YD_CTRL_FLUSH_EN_BIT];
          cfg_d.clock_force = merged[YD_CTRL_CLOCK_FORCE_BIT];
        end
        YD_REG_THRESH: begin
          cfg_d.pb = clamp_thresh(merged[YD_THRESH_PB_LSB+:YD_THRESH_FIELD_W]);
          cfg_d.db = clamp_thresh(merged[YD_THRESH_DB_LSB+:YD_THRESH_FIELD_W]);
        end
        YD_REG_DEGREE: begin
          cfg_d.cons_degree =
              clamp_degree(merged[YD_DEGREE_CONS_LSB+:YD_DEGREE_CONS_W], DegreeMin, DegreeMax);
        end
        YD_REG_EPOCH: begin
          if (merged[YD_EPOCH_LEN_LSB+:YD_EPOCH_LEN_W] < EpochMin) begin
            cfg_d.epoch_len = EpochMin;
          end else begin
            cfg_d.epoch_len = merged[YD_EPOCH_LEN_LSB+:YD_EPOCH_LEN_W];
          end
        end
        YD_REG_DEAD: begin
          if (merged[YD_DEAD_THRESHOLD_LSB+:YD_DEAD_THRESHOLD_W] < DeadMin) begin
            cfg_d.dead_threshold = DeadMin;
          end else begin
            cfg_d.dead_threshold = merged[YD_DEAD_THRESHOLD_LSB+:YD_DEAD_THRESHOLD_W];
          end
        end
        YD_REG_CONGESTION: begin
          for (int level = 0; level < YD_CONGESTION_LEVELS; level++) begin
            cfg_d.congestion_clamp[level] = clamp_degree(
              merged[YD_CONGESTION_CLAMP_LSB+YD_CONGESTION_CLAMP_W*level+:YD_CONGESTION_CLAMP_W],
              ClampMin,
              ClampMax
            );
          end
          cfg_d.llc_threshold = merged[YD_CONGESTION_LLC_LSB+:YD_CONGESTION_LLC_W];
        end
        YD_REG_THROTTLE: begin
          cfg_d.throttle_window = merged[YD_THROTTLE_WINDOW_LSB+:YD_THROTTLE_WINDOW_W];
          cfg_d.throttle_unused = merged[YD_THROTTLE_UNUSED_LSB+:YD_THROTTLE_UNUSED_W];
        end
        default: begin
        end
      endcase
    end
  end

  // Set the sticky error after the clear, so a new error is never lost
  always_comb begin
    md_tag_error_d = md_tag_error_q;
    if (write_en && reg_addr == YD_REG_STATUS && pstrb_i[YD_STATUS_MD_TAG_ERROR_BIT/8] &&
        pwdata_i[YD_STATUS_MD_TAG_ERROR_BIT]) begin
      md_tag_error_d = 1'b0;
    end
    if (md_tag_error_i) begin
      md_tag_error_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q          <= CfgReset;
      md_tag_error_q <= YD_RST_MD_TAG_ERROR;
    end else begin
      cfg_q          <= cfg_d;
      md_tag_error_q <= md_tag_error_d;
    end
  end

  // Drive the APB response
  assign pready_o  = rst_ni;
  assign pslverr_o = access && pready_o && reg_error;
  assign prdata_o  = (pready_o && psel_i && !pwrite_i && !reg_error) ? reg_image : '0;
  assign cfg_o     = cfg_q;

  // PPROT and the byte offset inside the word carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // APB handshake
  `YD_ASSERT_KNOWN(ApbSelKnown, psel_i)
  `YD_ASSERT(ApbControlKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i}))
  `YD_ASSERT(ApbWriteKnown, psel_i && pwrite_i |-> !$isunknown(pstrb_i))
  `YD_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `YD_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `YD_ASSERT(ApbAccessEnds, psel_i && penable_i && pready_o |=> !penable_i)
  `YD_ASSERT(ApbAccessStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                              && $stable(pwdata_i) && $stable(pstrb_i))
  `YD_ASSERT(ApbReadyOutOfReset, pready_o)
  `YD_ASSERT_NEVER(ApbErrorOutsideAccess, pslverr_o && !access)
  `YD_ASSERT(ApbErrorReadsZero, pslverr_o && !pwrite_i |-> prdata_o == '0)

  // Stored limits
  `YD_ASSERT_KNOWN(CfgKnown, cfg_q)
  `YD_ASSERT(PbInRange, cfg_q.pb <= ThreshMax)
  `YD_ASSERT(DbInRange, cfg_q.db <= ThreshMax)
  `YD_ASSERT(DegreeInRange, cfg_q.cons_degree >= DegreeMin && cfg_q.cons_degree <= DegreeMax)
  `YD_ASSERT(EpochInRange, cfg_q.epoch_len >= EpochMin)
  `YD_ASSERT(DeadInRange, cfg_q.dead_threshold >= DeadMin)
  `YD_ASSERT(Clamp0InRange,
             cfg_q.congestion_clamp[0] >= ClampMin && cfg_q.congestion_clamp[0] <= ClampMax)
  `YD_ASSERT(Clamp1InRange,
             cfg_q.congestion_clamp[1] >= ClampMin && cfg_q.congestion_clamp[1] <= ClampMax)
  `YD_ASSERT(Clamp2InRange,
             cfg_q.congestion_clamp[2] >= ClampMin && cfg_q.congestion_clamp[2] <= ClampMax)
  `YD_ASSERT(Clamp3InRange,
             cfg_q.congestion_clamp[3] >= ClampMin && cfg_q.congestion_clamp[3] <= ClampMax)

endmodule
