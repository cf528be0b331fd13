// Yardarm-PF register map

// Not every user reads every constant of the map, so unused ones are expected
/* verilator lint_off UNUSEDPARAM */
package yd_reg_pkg;

  // APB widths
  localparam int unsigned YD_APB_ADDR_W = 12;
  localparam int unsigned YD_APB_DATA_W = 32;
  localparam int unsigned YD_APB_STRB_W = YD_APB_DATA_W / 8;

  typedef logic [YD_APB_ADDR_W-1:0] yd_reg_addr_t;
  typedef logic [YD_APB_DATA_W-1:0] yd_reg_data_t;
  typedef logic [YD_APB_STRB_W-1:0] yd_reg_strb_t;

  // APB request as registered on entry
  typedef struct packed {
    logic         sel;
    logic         enable;
    logic         write;
    yd_reg_addr_t addr;
    yd_reg_data_t wdata;
    yd_reg_strb_t strb;
  } yd_apb_req_t;

  // Register offsets
  localparam yd_reg_addr_t YD_REG_ID = 12'h000;
  localparam yd_reg_addr_t YD_REG_CTRL = 12'h004;
  localparam yd_reg_addr_t YD_REG_THRESH = 12'h008;
  localparam yd_reg_addr_t YD_REG_DEGREE = 12'h00C;
  localparam yd_reg_addr_t YD_REG_EPOCH = 12'h010;
  localparam yd_reg_addr_t YD_REG_DEAD = 12'h014;
  localparam yd_reg_addr_t YD_REG_CONGESTION = 12'h018;
  localparam yd_reg_addr_t YD_REG_THROTTLE = 12'h01C;
  localparam yd_reg_addr_t YD_REG_STATUS = 12'h020;
  localparam yd_reg_addr_t YD_REG_COUNTER_CTRL = 12'h024;
  localparam yd_reg_addr_t YD_REG_PARITY_STATUS = 12'h028;
  localparam yd_reg_addr_t YD_REG_PARITY_ERROR = 12'h02C;
  localparam yd_reg_addr_t YD_REG_PARITY_IRQ_EN = 12'h030;
  localparam yd_reg_addr_t YD_REG_PARITY_INJECT = 12'h034;
  localparam yd_reg_addr_t YD_REG_THROTTLE_STATE0 = 12'h040;
  localparam yd_reg_addr_t YD_REG_THROTTLE_STATE1 = 12'h044;
  localparam yd_reg_addr_t YD_REG_THROTTLE_STATE2 = 12'h048;
  localparam yd_reg_addr_t YD_REG_THROTTLE_STATE3 = 12'h04C;

  // Event counter window, COUNTER_LO[k] at FIRST + 8k and COUNTER_HI[k] 4 above
  localparam yd_reg_addr_t YD_REG_COUNTER_FIRST = 12'h100;
  localparam yd_reg_addr_t YD_REG_COUNTER_LAST = 12'h1FC;
  localparam int unsigned YD_COUNTER_NUM = 32;
  localparam int unsigned YD_COUNTER_W = 48;
  localparam int unsigned YD_COUNTER_INDEX_W = 5;
  localparam int unsigned YD_COUNTER_STRIDE = 8;
  localparam int unsigned YD_COUNTER_HI_OFFSET = 4;
  localparam int unsigned YD_COUNTER_HI_W = YD_COUNTER_W - YD_APB_DATA_W;

  // Event counter indices
  localparam int unsigned YD_CNT_RECORD = 0;
  localparam int unsigned YD_CNT_DEMAND = 1;
  localparam int unsigned YD_CNT_SUPPRESSED = 2;
  localparam int unsigned YD_CNT_FLUSH_DROP = 3;
  localparam int unsigned YD_CNT_ALLOC_MISS = 4;
  localparam int unsigned YD_CNT_DEAD_RESET = 5;
  localparam int unsigned YD_CNT_EPOCH_CLOSE = 6;
  localparam int unsigned YD_CNT_EPOCH_POSTPONED = 7;
  localparam int unsigned YD_CNT_ACTIVITY = 8;  // 8 to 11, one per engine
  localparam int unsigned YD_CNT_TRAIN_DROP = 12;  // 12 to 15
  localparam int unsigned YD_CNT_ISSUED = 16;  // 16 to 19
  localparam int unsigned YD_CNT_CONFIRMED = 20;  // 20 to 23
  localparam int unsigned YD_CNT_FIFO_DROP = 24;
  localparam int unsigned YD_CNT_PAGE_DROP = 25;
  localparam int unsigned YD_CNT_FB_LATE = 26;
  localparam int unsigned YD_CNT_FB_UNUSED = 27;
  localparam int unsigned YD_CNT_FILTER_DUP = 28;
  localparam int unsigned YD_CNT_FILTER_PINNED = 29;
  localparam int unsigned YD_CNT_QUEUE_DROP = 30;
  localparam int unsigned YD_CNT_MD_TAG_ERROR = 31;

  // ID fields
  localparam int unsigned YD_ID_VERSION_LSB = 0;
  localparam int unsigned YD_ID_VERSION_W = 16;
  localparam int unsigned YD_ID_PRODUCT_LSB = 16;
  localparam int unsigned YD_ID_PRODUCT_W = 16;
  localparam logic [YD_ID_VERSION_W-1:0] YD_ID_VERSION = 16'h0100;
  localparam logic [YD_ID_PRODUCT_W-1:0] YD_ID_PRODUCT = 16'h5944;

  // CTRL fields
  localparam int unsigned YD_CTRL_ENGINE_EN_LSB = 0;
  localparam int unsigned YD_CTRL_ENGINE_EN_W = 4;
  localparam int unsigned YD_CTRL_BYPASS_BIT = 4;
  localparam int unsigned YD_CTRL_FLUSH_EN_BIT = 5;
  localparam int unsigned YD_CTRL_CLOCK_FORCE_BIT = 6;

  // THRESH fields
  localparam int unsigned YD_THRESH_PB_LSB = 0;
  localparam int unsigned YD_THRESH_DB_LSB = 16;
  localparam int unsigned YD_THRESH_FIELD_W = 9;

  // DEGREE fields
  localparam int unsigned YD_DEGREE_CONS_LSB = 0;
  localparam int unsigned YD_DEGREE_CONS_W = 4;

  // EPOCH fields
  localparam int unsigned YD_EPOCH_LEN_LSB = 0;
  localparam int unsigned YD_EPOCH_LEN_W = 8;

  // DEAD fields
  localparam int unsigned YD_DEAD_THRESHOLD_LSB = 0;
  localparam int unsigned YD_DEAD_THRESHOLD_W = 8;

  // CONGESTION fields, clamp of level l at YD_CONGESTION_CLAMP_LSB + 4*l
  localparam int unsigned YD_CONGESTION_CLAMP_LSB = 0;
  localparam int unsigned YD_CONGESTION_CLAMP_W = 4;
  localparam int unsigned YD_CONGESTION_LLC_LSB = 16;
  localparam int unsigned YD_CONGESTION_LLC_W = 2;

  // THROTTLE fields
  localparam int unsigned YD_THROTTLE_WINDOW_LSB = 0;
  localparam int unsigned YD_THROTTLE_WINDOW_W = 8;
  localparam int unsigned YD_THROTTLE_UNUSED_LSB = 8;
  localparam int unsigned YD_THROTTLE_UNUSED_W = 8;

  // STATUS fields
  localparam int unsigned YD_STATUS_MD_TAG_ERROR_BIT = 0;
  localparam int unsigned YD_STATUS_FLUSH_ACTIVE_BIT = 1;

  // COUNTER_CTRL fields
  localparam int unsigned YD_COUNTER_CTRL_CLEAR_BIT = 0;

  // PARITY_STATUS and PARITY_IRQ_EN fields, bit t for table t of yd_par_table_e
  localparam int unsigned YD_PARITY_TABLES_LSB = 0;
  localparam int unsigned YD_PARITY_TABLES_W = 19;

  // PARITY_ERROR fields
  localparam int unsigned YD_PARITY_ERROR_INDEX_LSB = 0;
  localparam int unsigned YD_PARITY_ERROR_INDEX_W = 8;
  localparam int unsigned YD_PARITY_ERROR_TABLE_LSB = 8;
  localparam int unsigned YD_PARITY_ERROR_TABLE_W = 5;
  localparam int unsigned YD_PARITY_ERROR_COUNT_LSB = 16;
  localparam int unsigned YD_PARITY_ERROR_COUNT_W = 16;

  // PARITY_INJECT fields
  localparam int unsigned YD_PARITY_INJECT_TABLE_LSB = 0;
  localparam int unsigned YD_PARITY_INJECT_TABLE_W = 5;
  localparam int unsigned YD_PARITY_INJECT_ARMED_BIT = 31;

  // THROTTLE_STATE fields, one register per engine
  localparam int unsigned YD_THROTTLE_STATE_ISSUED_LSB = 0;
  localparam int unsigned YD_THROTTLE_STATE_UNUSED_LSB = 8;
  localparam int unsigned YD_THROTTLE_STATE_LATE_LSB = 16;
  localparam int unsigned YD_THROTTLE_STATE_COUNT_W = 8;
  localparam int unsigned YD_THROTTLE_STATE_CAP_LSB = 24;
  localparam int unsigned YD_THROTTLE_STATE_CAP_W = 4;

  // Field reset values
  localparam logic [YD_CTRL_ENGINE_EN_W-1:0] YD_RST_ENGINE_EN = 4'hF;
  localparam logic YD_RST_BYPASS = 1'b0;
  localparam logic YD_RST_FLUSH_EN = 1'b1;
  localparam logic YD_RST_CLOCK_FORCE = 1'b0;
  localparam logic [YD_THRESH_FIELD_W-1:0] YD_RST_PB = 9'd192;
  localparam logic [YD_THRESH_FIELD_W-1:0] YD_RST_DB = 9'd13;
  localparam logic [YD_DEGREE_CONS_W-1:0] YD_RST_CONS_DEGREE = 4'd3;
  localparam logic [YD_EPOCH_LEN_W-1:0] YD_RST_EPOCH_LEN = 8'd100;
  localparam logic [YD_DEAD_THRESHOLD_W-1:0] YD_RST_DEAD_THRESHOLD = 8'd150;
  localparam logic [YD_CONGESTION_CLAMP_W-1:0] YD_RST_CLAMP0 = 4'd9;
  localparam logic [YD_CONGESTION_CLAMP_W-1:0] YD_RST_CLAMP1 = 4'd9;
  localparam logic [YD_CONGESTION_CLAMP_W-1:0] YD_RST_CLAMP2 = 4'd6;
  localparam logic [YD_CONGESTION_CLAMP_W-1:0] YD_RST_CLAMP3 = 4'd3;
  localparam logic [YD_CONGESTION_LLC_W-1:0] YD_RST_LLC_THRESHOLD = 2'd2;
  localparam logic [YD_THROTTLE_WINDOW_W-1:0] YD_RST_THROTTLE_WINDOW = 8'd64;
  localparam logic [YD_THROTTLE_UNUSED_W-1:0] YD_RST_THROTTLE_UNUSED = 8'd64;
  localparam logic YD_RST_MD_TAG_ERROR = 1'b0;
  localparam logic YD_RST_FLUSH_ACTIVE = 1'b0;
  localparam logic [YD_THROTTLE_STATE_CAP_W-1:0] YD_RST_THROTTLE_CAP = 4'd9;
  localparam logic [YD_PARITY_TABLES_W-1:0] YD_RST_PARITY_IRQ_EN = 19'h7_FFFF;

  // Register reset values
  localparam yd_reg_data_t YD_REG_ID_RESET = {YD_ID_PRODUCT, YD_ID_VERSION};
  localparam yd_reg_data_t YD_REG_CTRL_RESET = {
    25'd0, YD_RST_CLOCK_FORCE, YD_RST_FLUSH_EN, YD_RST_BYPASS, YD_RST_ENGINE_EN
  };
  localparam yd_reg_data_t YD_REG_THRESH_RESET = {7'd0, YD_RST_DB, 7'd0, YD_RST_PB};
  localparam yd_reg_data_t YD_REG_DEGREE_RESET = {28'd0, YD_RST_CONS_DEGREE};
  localparam yd_reg_data_t YD_REG_EPOCH_RESET = {24'd0, YD_RST_EPOCH_LEN};
  localparam yd_reg_data_t YD_REG_DEAD_RESET = {24'd0, YD_RST_DEAD_THRESHOLD};
  localparam yd_reg_data_t YD_REG_CONGESTION_RESET = {
    14'd0, YD_RST_LLC_THRESHOLD, YD_RST_CLAMP3, YD_RST_CLAMP2, YD_RST_CLAMP1, YD_RST_CLAMP0
  };
  localparam yd_reg_data_t YD_REG_THROTTLE_RESET = {
    16'd0, YD_RST_THROTTLE_UNUSED, YD_RST_THROTTLE_WINDOW
  };
  localparam yd_reg_data_t YD_REG_STATUS_RESET = {30'd0, YD_RST_FLUSH_ACTIVE, YD_RST_MD_TAG_ERROR};
  localparam yd_reg_data_t YD_REG_COUNTER_CTRL_RESET = 32'd0;
  localparam yd_reg_data_t YD_REG_PARITY_STATUS_RESET = 32'd0;
  localparam yd_reg_data_t YD_REG_PARITY_ERROR_RESET = 32'd0;
  localparam yd_reg_data_t YD_REG_PARITY_IRQ_EN_RESET = {13'd0, YD_RST_PARITY_IRQ_EN};
  localparam yd_reg_data_t YD_REG_PARITY_INJECT_RESET = 32'd0;
  localparam yd_reg_data_t YD_REG_THROTTLE_STATE_RESET = {4'd0, YD_RST_THROTTLE_CAP, 24'd0};
  localparam yd_reg_data_t YD_REG_COUNTER_RESET = 32'd0;

  // Implemented bits
  localparam yd_reg_data_t YD_REG_ID_MASK = 32'hFFFF_FFFF;
  localparam yd_reg_data_t YD_REG_CTRL_MASK = 32'h0000_007F;
  localparam yd_reg_data_t YD_REG_THRESH_MASK = 32'h01FF_01FF;
  localparam yd_reg_data_t YD_REG_DEGREE_MASK = 32'h0000_000F;
  localparam yd_reg_data_t YD_REG_EPOCH_MASK = 32'h0000_00FF;
  localparam yd_reg_data_t YD_REG_DEAD_MASK = 32'h0000_00FF;
  localparam yd_reg_data_t YD_REG_CONGESTION_MASK = 32'h0003_FFFF;
  localparam yd_reg_data_t YD_REG_THROTTLE_MASK = 32'h0000_FFFF;
  localparam yd_reg_data_t YD_REG_STATUS_MASK = 32'h0000_0003;
  localparam yd_reg_data_t YD_REG_COUNTER_CTRL_MASK = 32'h0000_0001;
  localparam yd_reg_data_t YD_REG_PARITY_STATUS_MASK = 32'h0007_FFFF;
  localparam yd_reg_data_t YD_REG_PARITY_ERROR_MASK = 32'hFFFF_1FFF;
  localparam yd_reg_data_t YD_REG_PARITY_IRQ_EN_MASK = 32'h0007_FFFF;
  localparam yd_reg_data_t YD_REG_PARITY_INJECT_MASK = 32'h8000_001F;
  localparam yd_reg_data_t YD_REG_THROTTLE_STATE_MASK = 32'h0FFF_FFFF;
  localparam yd_reg_data_t YD_REG_COUNTER_LO_MASK = 32'hFFFF_FFFF;
  localparam yd_reg_data_t YD_REG_COUNTER_HI_MASK = 32'h0000_FFFF;

  // Clamping limits, applied after byte-lane merging
  localparam int unsigned YD_THRESH_MAX = 256;
  localparam int unsigned YD_DEGREE_MIN = 1;
  localparam int unsigned YD_DEGREE_MAX = 9;
  localparam int unsigned YD_EPOCH_LEN_MIN = 16;
  localparam int unsigned YD_DEAD_THRESHOLD_MIN = 1;
  localparam int unsigned YD_CLAMP_MIN = 1;
  localparam int unsigned YD_CLAMP_MAX = 9;

  // Register inventory
  typedef enum logic [1:0] {
    YD_ACCESS_RO  = 2'd0,
    YD_ACCESS_RW  = 2'd1,
    YD_ACCESS_W1C = 2'd2,
    YD_ACCESS_WO  = 2'd3
  } yd_reg_access_e;

  // Every register counter is RO and resets to zero
  localparam yd_reg_access_e YD_COUNTER_ACCESS = YD_ACCESS_RO;

  // Named registers, the counter window apart
  localparam int unsigned YD_REG_NUM = 18;

  localparam yd_reg_addr_t YD_REG_OFFSET_TABLE[YD_REG_NUM] = '{
      YD_REG_ID,
      YD_REG_CTRL,
      YD_REG_THRESH,
      YD_REG_DEGREE,
      YD_REG_EPOCH,
      YD_REG_DEAD,
      YD_REG_CONGESTION,
      YD_REG_THROTTLE,
      YD_REG_STATUS,
      YD_REG_COUNTER_CTRL,
      YD_REG_PARITY_STATUS,
      YD_REG_PARITY_ERROR,
      YD_REG_PARITY_IRQ_EN,
      YD_REG_PARITY_INJECT,
      YD_REG_THROTTLE_STATE0,
      YD_REG_THROTTLE_STATE1,
      YD_REG_THROTTLE_STATE2,
      YD_REG_THROTTLE_STATE3
  };

  localparam yd_reg_data_t YD_REG_RESET_TABLE[YD_REG_NUM] = '{
      YD_REG_ID_RESET,
      YD_REG_CTRL_RESET,
      YD_REG_THRESH_RESET,
      YD_REG_DEGREE_RESET,
      YD_REG_EPOCH_RESET,
      YD_REG_DEAD_RESET,
      YD_REG_CONGESTION_RESET,
      YD_REG_THROTTLE_RESET,
      YD_REG_STATUS_RESET,
      YD_REG_COUNTER_CTRL_RESET,
      YD_REG_PARITY_STATUS_RESET,
      YD_REG_PARITY_ERROR_RESET,
      YD_REG_PARITY_IRQ_EN_RESET,
      YD_REG_PARITY_INJECT_RESET,
      YD_REG_THROTTLE_STATE_RESET,
      YD_REG_THROTTLE_STATE_RESET,
      YD_REG_THROTTLE_STATE_RESET,
      YD_REG_THROTTLE_STATE_RESET
  };

  localparam yd_reg_data_t YD_REG_MASK_TABLE[YD_REG_NUM] = '{
      YD_REG_ID_MASK,
      YD_REG_CTRL_MASK,
      YD_REG_THRESH_MASK,
      YD_REG_DEGREE_MASK,
      YD_REG_EPOCH_MASK,
      YD_REG_DEAD_MASK,
      YD_REG_CONGESTION_MASK,
      YD_REG_THROTTLE_MASK,
      YD_REG_STATUS_MASK,
      YD_REG_COUNTER_CTRL_MASK,
      YD_REG_PARITY_STATUS_MASK,
      YD_REG_PARITY_ERROR_MASK,
      YD_REG_PARITY_IRQ_EN_MASK,
      YD_REG_PARITY_INJECT_MASK,
      YD_REG_THROTTLE_STATE_MASK,
      YD_REG_THROTTLE_STATE_MASK,
      YD_REG_THROTTLE_STATE_MASK,
      YD_REG_THROTTLE_STATE_MASK
  };

  localparam yd_reg_access_e YD_REG_ACCESS_TABLE[YD_REG_NUM] = '{
      YD_ACCESS_RO,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_W1C,
      YD_ACCESS_WO,
      YD_ACCESS_W1C,
      YD_ACCESS_RO,
      YD_ACCESS_RW,
      YD_ACCESS_RW,
      YD_ACCESS_RO,
      YD_ACCESS_RO,
      YD_ACCESS_RO,
      YD_ACCESS_RO
  };

endpackage
/* verilator lint_on UNUSEDPARAM */
