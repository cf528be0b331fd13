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

  // Reserved event counter window
  localparam yd_reg_addr_t YD_REG_COUNTER_FIRST = 12'h100;
  localparam yd_reg_addr_t YD_REG_COUNTER_LAST = 12'h1FC;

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
  localparam yd_reg_data_t YD_REG_STATUS_RESET = {31'd0, YD_RST_MD_TAG_ERROR};

  // Implemented bits
  localparam yd_reg_data_t YD_REG_ID_MASK = 32'hFFFF_FFFF;
  localparam yd_reg_data_t YD_REG_CTRL_MASK = 32'h0000_007F;
  localparam yd_reg_data_t YD_REG_THRESH_MASK = 32'h01FF_01FF;
  localparam yd_reg_data_t YD_REG_DEGREE_MASK = 32'h0000_000F;
  localparam yd_reg_data_t YD_REG_EPOCH_MASK = 32'h0000_00FF;
  localparam yd_reg_data_t YD_REG_DEAD_MASK = 32'h0000_00FF;
  localparam yd_reg_data_t YD_REG_CONGESTION_MASK = 32'h0003_FFFF;
  localparam yd_reg_data_t YD_REG_THROTTLE_MASK = 32'h0000_FFFF;
  localparam yd_reg_data_t YD_REG_STATUS_MASK = 32'h0000_0001;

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
    YD_ACCESS_W1C = 2'd2
  } yd_reg_access_e;

  localparam int unsigned YD_REG_NUM = 9;

  localparam yd_reg_addr_t YD_REG_OFFSET_TABLE[YD_REG_NUM] = '{
      YD_REG_ID,
      YD_REG_CTRL,
      YD_REG_THRESH,
      YD_REG_DEGREE,
      YD_REG_EPOCH,
      YD_REG_DEAD,
      YD_REG_CONGESTION,
      YD_REG_THROTTLE,
      YD_REG_STATUS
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
      YD_REG_STATUS_RESET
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
      YD_REG_STATUS_MASK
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
      YD_ACCESS_W1C
  };

endpackage
/* verilator lint_on UNUSEDPARAM */
