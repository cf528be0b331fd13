// Register header against the register package

module tb_regs_header;

  import yd_pkg::*;
  import yd_reg_pkg::*;

  import "DPI-C" function int yd_header_reg_count();
  import "DPI-C" function string yd_header_reg_name(input int index);
  import "DPI-C" function int yd_header_reg_offset(input int index);
  import "DPI-C" function int yd_header_reg_reset(input int index);
  import "DPI-C" function int yd_header_reg_bits(input int index);
  import "DPI-C" function int yd_header_reg_access(input int index);
  import "DPI-C" function int yd_header_counter_count();
  import "DPI-C" function string yd_header_counter_name(input int index);
  import "DPI-C" function int yd_header_counter_index(input int index);
  import "DPI-C" function int yd_header_field_count();
  import "DPI-C" function string yd_header_field_name(input int index);
  import "DPI-C" function int yd_header_field_shift(input int index);
  import "DPI-C" function int yd_header_field_mask(input int index);
  import "DPI-C" function int yd_header_window(input int item);
  import "DPI-C" function int yd_header_throttle_state_offset(input int engine);
  import "DPI-C" function int yd_header_counter_lo_offset(input int counter);
  import "DPI-C" function int yd_header_counter_hi_offset(input int counter);
  import "DPI-C" function int yd_header_par_table(input int index);

  localparam int unsigned WatchdogCycles = 1000;

  // Package fields in the order of the header's field list
  typedef struct {
    string       name;
    int unsigned lsb;
    int unsigned width;
  } field_t;

  // Package counter indices by the header's names
  typedef struct {
    string       name;
    int unsigned index;
  } counter_t;

  logic        clk;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5ns clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_regs_header: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  task automatic check(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endtask

  function automatic int field_mask(int unsigned lsb, int unsigned width);
    return int'(((64'd1 << width) - 1) << lsb);
  endfunction

  function automatic string access_name(int access);
    case (access)
      int'(YD_ACCESS_RO): return "RO";
      int'(YD_ACCESS_RW): return "RW";
      int'(YD_ACCESS_W1C): return "W1C";
      int'(YD_ACCESS_WO): return "WO";
      default: return "unknown";
    endcase
  endfunction

  // Compare each package register with its one header entry
  task automatic check_registers();
    int header_count;
    int found;
    int match_index;
    header_count = yd_header_reg_count();
    $display("[tb_regs_header] header lists %0d registers, package lists %0d", header_count,
             YD_REG_NUM);
    check(header_count == int'(YD_REG_NUM), "register counts differ");

    for (int pkg_index = 0; pkg_index < int'(YD_REG_NUM); pkg_index++) begin
      found = 0;
      match_index = -1;
      for (int header_index = 0; header_index < header_count; header_index++) begin
        if (yd_header_reg_offset(header_index) == int'(YD_REG_OFFSET_TABLE[pkg_index])) begin
          found++;
          match_index = header_index;
        end
      end
      check(found == 1, $sformatf(
            "package register at %h found %0d times in the header",
            YD_REG_OFFSET_TABLE[pkg_index],
            found
            ));
      if (found == 1) begin
        $display("[tb_regs_header] %-16s offset %03h reset %08h bits %08h %s", yd_header_reg_name(
                 match_index), YD_REG_OFFSET_TABLE[pkg_index], YD_REG_RESET_TABLE[pkg_index],
                 YD_REG_MASK_TABLE[pkg_index], access_name(int'(YD_REG_ACCESS_TABLE[pkg_index])));
        check(yd_header_reg_reset(match_index) == int'(YD_REG_RESET_TABLE[pkg_index]), $sformatf(
              "%s reset: header %h, package %h",
              yd_header_reg_name(
                  match_index
              ),
              yd_header_reg_reset(
                  match_index
              ),
              YD_REG_RESET_TABLE[pkg_index]
              ));
        check(yd_header_reg_bits(match_index) == int'(YD_REG_MASK_TABLE[pkg_index]), $sformatf(
              "%s implemented bits: header %h, package %h",
              yd_header_reg_name(
                  match_index
              ),
              yd_header_reg_bits(
                  match_index
              ),
              YD_REG_MASK_TABLE[pkg_index]
              ));
        check(yd_header_reg_access(match_index) == int'(YD_REG_ACCESS_TABLE[pkg_index]), $sformatf(
              "%s access: header %s, package %s",
              yd_header_reg_name(
                  match_index
              ),
              access_name(
                  yd_header_reg_access(match_index)
              ),
              access_name(
                  int'(YD_REG_ACCESS_TABLE[pkg_index])
              )
              ));
      end
    end

    // Every header register once in the package, and no reset bit outside it
    for (int header_index = 0; header_index < header_count; header_index++) begin
      found = 0;
      for (int pkg_index = 0; pkg_index < int'(YD_REG_NUM); pkg_index++) begin
        if (yd_header_reg_offset(header_index) == int'(YD_REG_OFFSET_TABLE[pkg_index])) begin
          found++;
        end
      end
      check(found == 1, $sformatf(
            "header register %s at %h found %0d times in the package",
            yd_header_reg_name(
                header_index
            ),
            yd_header_reg_offset(
                header_index
            ),
            found
            ));
      check((yd_header_reg_reset(header_index) & ~yd_header_reg_bits(header_index)) == 0, $sformatf(
            "header register %s resets bits it does not implement", yd_header_reg_name(header_index)
            ));
    end

    // Per-engine offsets through the header's macro
    for (int engine = 0; engine < 4; engine++) begin
      check(yd_header_throttle_state_offset(engine) == int'(YD_REG_THROTTLE_STATE0) + 4 * engine,
            $sformatf("THROTTLE_STATE offset of engine %0d differs", engine));
    end
  endtask

  // Compare every field position and width
  task automatic check_fields();
    field_t fields[$];
    fields = '{
        '{"ID.VERSION", YD_ID_VERSION_LSB, YD_ID_VERSION_W},
        '{"ID.PRODUCT", YD_ID_PRODUCT_LSB, YD_ID_PRODUCT_W},
        '{"CTRL.ENGINE_EN", YD_CTRL_ENGINE_EN_LSB, YD_CTRL_ENGINE_EN_W},
        '{"CTRL.BYPASS", YD_CTRL_BYPASS_BIT, 1},
        '{"CTRL.FLUSH_EN", YD_CTRL_FLUSH_EN_BIT, 1},
        '{"CTRL.CLOCK_FORCE", YD_CTRL_CLOCK_FORCE_BIT, 1},
        '{"THRESH.PB", YD_THRESH_PB_LSB, YD_THRESH_FIELD_W},
        '{"THRESH.DB", YD_THRESH_DB_LSB, YD_THRESH_FIELD_W},
        '{"DEGREE.CONS", YD_DEGREE_CONS_LSB, YD_DEGREE_CONS_W},
        '{"EPOCH.LEN", YD_EPOCH_LEN_LSB, YD_EPOCH_LEN_W},
        '{"DEAD.THRESHOLD", YD_DEAD_THRESHOLD_LSB, YD_DEAD_THRESHOLD_W},
        '{"CONGESTION.CLAMP0", YD_CONGESTION_CLAMP_LSB, YD_CONGESTION_CLAMP_W},
        '{
            "CONGESTION.CLAMP1",
            YD_CONGESTION_CLAMP_LSB + YD_CONGESTION_CLAMP_W,
            YD_CONGESTION_CLAMP_W
        },
        '{
            "CONGESTION.CLAMP2",
            YD_CONGESTION_CLAMP_LSB + 2 * YD_CONGESTION_CLAMP_W,
            YD_CONGESTION_CLAMP_W
        },
        '{
            "CONGESTION.CLAMP3",
            YD_CONGESTION_CLAMP_LSB + 3 * YD_CONGESTION_CLAMP_W,
            YD_CONGESTION_CLAMP_W
        },
        '{"CONGESTION.LLC", YD_CONGESTION_LLC_LSB, YD_CONGESTION_LLC_W},
        '{"THROTTLE.WINDOW", YD_THROTTLE_WINDOW_LSB, YD_THROTTLE_WINDOW_W},
        '{"THROTTLE.UNUSED", YD_THROTTLE_UNUSED_LSB, YD_THROTTLE_UNUSED_W},
        '{"STATUS.MD_TAG_ERROR", YD_STATUS_MD_TAG_ERROR_BIT, 1},
        '{"STATUS.FLUSH_ACTIVE", YD_STATUS_FLUSH_ACTIVE_BIT, 1},
        '{"COUNTER_CTRL.CLEAR", YD_COUNTER_CTRL_CLEAR_BIT, 1},
        '{"PARITY_STATUS.TABLES", YD_PARITY_TABLES_LSB, YD_PARITY_TABLES_W},
        '{"PARITY_ERROR.INDEX", YD_PARITY_ERROR_INDEX_LSB, YD_PARITY_ERROR_INDEX_W},
        '{"PARITY_ERROR.TABLE", YD_PARITY_ERROR_TABLE_LSB, YD_PARITY_ERROR_TABLE_W},
        '{"PARITY_ERROR.COUNT", YD_PARITY_ERROR_COUNT_LSB, YD_PARITY_ERROR_COUNT_W},
        '{"PARITY_IRQ_EN.TABLES", YD_PARITY_TABLES_LSB, YD_PARITY_TABLES_W},
        '{"PARITY_INJECT.TABLE", YD_PARITY_INJECT_TABLE_LSB, YD_PARITY_INJECT_TABLE_W},
        '{"PARITY_INJECT.ARMED", YD_PARITY_INJECT_ARMED_BIT, 1},
        '{"THROTTLE_STATE.ISSUED", YD_THROTTLE_STATE_ISSUED_LSB, YD_THROTTLE_STATE_COUNT_W},
        '{"THROTTLE_STATE.UNUSED", YD_THROTTLE_STATE_UNUSED_LSB, YD_THROTTLE_STATE_COUNT_W},
        '{"THROTTLE_STATE.LATE", YD_THROTTLE_STATE_LATE_LSB, YD_THROTTLE_STATE_COUNT_W},
        '{"THROTTLE_STATE.CAP", YD_THROTTLE_STATE_CAP_LSB, YD_THROTTLE_STATE_CAP_W}
    };
    check(yd_header_field_count() == fields.size(), $sformatf(
          "header lists %0d fields, the check knows %0d", yd_header_field_count(), fields.size()));
    foreach (fields[i]) begin
      check(yd_header_field_name(i) == fields[i].name, $sformatf(
            "field %0d is %s in the header, %s here", i, yd_header_field_name(i), fields[i].name));
      check(yd_header_field_shift(i) == int'(fields[i].lsb), $sformatf(
            "%s shift: header %0d, package %0d",
            fields[i].name,
            yd_header_field_shift(
                i
            ),
            fields[i].lsb
            ));
      check(yd_header_field_mask(i) == field_mask(fields[i].lsb, fields[i].width), $sformatf(
            "%s mask: header %h, package %h",
            fields[i].name,
            yd_header_field_mask(
                i
            ),
            field_mask(
                fields[i].lsb, fields[i].width
            )
            ));
    end
  endtask

  // Compare the counter window, its access and every counter index
  task automatic check_counters();
    counter_t counters[$];
    counters = '{
        '{"RECORD", YD_CNT_RECORD},
        '{"DEMAND", YD_CNT_DEMAND},
        '{"SUPPRESSED", YD_CNT_SUPPRESSED},
        '{"FLUSH_DROP", YD_CNT_FLUSH_DROP},
        '{"ALLOC_MISS", YD_CNT_ALLOC_MISS},
        '{"DEAD_RESET", YD_CNT_DEAD_RESET},
        '{"EPOCH_CLOSE", YD_CNT_EPOCH_CLOSE},
        '{"EPOCH_POSTPONED", YD_CNT_EPOCH_POSTPONED},
        '{"ACTIVITY", YD_CNT_ACTIVITY},
        '{"TRAIN_DROP", YD_CNT_TRAIN_DROP},
        '{"ISSUED", YD_CNT_ISSUED},
        '{"CONFIRMED", YD_CNT_CONFIRMED},
        '{"FIFO_DROP", YD_CNT_FIFO_DROP},
        '{"PAGE_DROP", YD_CNT_PAGE_DROP},
        '{"FB_LATE", YD_CNT_FB_LATE},
        '{"FB_UNUSED", YD_CNT_FB_UNUSED},
        '{"FILTER_DUP", YD_CNT_FILTER_DUP},
        '{"FILTER_PINNED", YD_CNT_FILTER_PINNED},
        '{"QUEUE_DROP", YD_CNT_QUEUE_DROP},
        '{"MD_TAG_ERROR", YD_CNT_MD_TAG_ERROR}
    };
    check(yd_header_window(0) == int'(YD_REG_COUNTER_FIRST), "counter window start differs");
    check(yd_header_window(1) == int'(YD_REG_COUNTER_LAST), "counter window end differs");
    check(yd_header_window(2) == int'(YD_COUNTER_STRIDE), "counter stride differs");
    check(yd_header_window(3) == int'(YD_COUNTER_HI_OFFSET), "counter high-word offset differs");
    check(yd_header_window(4) == int'(YD_COUNTER_NUM), "counter number differs");
    check(yd_header_window(5) == int'(YD_COUNTER_W), "counter width differs");
    check(yd_header_window(6) == int'(YD_REG_COUNTER_LO_MASK), "counter low mask differs");
    check(yd_header_window(7) == int'(YD_REG_COUNTER_HI_MASK), "counter high mask differs");
    check(yd_header_window(8) == int'(YD_REG_COUNTER_RESET), "counter reset value differs");
    check(yd_header_window(9) == int'(YD_COUNTER_ACCESS), "counter access differs");
    check(int'(YD_REG_COUNTER_HI_MASK) == field_mask(0, YD_COUNTER_HI_W),
          "package high mask does not match the counter width");
    for (int counter = 0; counter < int'(YD_COUNTER_NUM); counter++) begin
      check(yd_header_counter_lo_offset(counter
            ) == int'(YD_REG_COUNTER_FIRST) + counter * int'(YD_COUNTER_STRIDE), $sformatf(
            "COUNTER_LO offset of counter %0d differs", counter));
      check(yd_header_counter_hi_offset(counter
            ) == int'(YD_REG_COUNTER_FIRST) + counter * int'(YD_COUNTER_STRIDE) +
                int'(YD_COUNTER_HI_OFFSET),
            $sformatf("COUNTER_HI offset of counter %0d differs", counter));
    end
    check(yd_header_counter_hi_offset(int'(YD_COUNTER_NUM) - 1) == int'(YD_REG_COUNTER_LAST),
          "last counter word is not the end of the window");

    check(yd_header_counter_count() == counters.size(), $sformatf(
          "header names %0d counter groups, the check knows %0d",
          yd_header_counter_count(),
          counters.size()
          ));
    foreach (counters[i]) begin
      check(yd_header_counter_name(i) == counters[i].name, $sformatf(
            "counter group %0d is %s in the header, %s here",
            i,
            yd_header_counter_name(
                i
            ),
            counters[i].name
            ));
      check(yd_header_counter_index(i) == int'(counters[i].index), $sformatf(
            "counter %s: header index %0d, package %0d",
            counters[i].name,
            yd_header_counter_index(
                i
            ),
            counters[i].index
            ));
    end
  endtask

  // Compare the parity table numbers with the package enum and its widths
  task automatic check_parity_tables();
    yd_par_table_e table_id;
    $display("[tb_regs_header] parity tables");
    check(yd_header_par_table(-1) == int'(YD_PAR_TABLES), "parity table number differs");
    check(YD_PARITY_TABLES_W == YD_PAR_TABLES, "status field width is not the table number");
    check(YD_PARITY_ERROR_TABLE_W == YD_PAR_TABLE_W && YD_PARITY_INJECT_TABLE_W == YD_PAR_TABLE_W,
          "table field width is not the enum width");
    check(YD_PARITY_ERROR_INDEX_W == YD_PAR_INDEX_W, "index field width differs from the report");
    table_id = table_id.first();
    for (int i = 0; i < int'(YD_PAR_TABLES); i++) begin
      check(yd_header_par_table(i) == int'(table_id), $sformatf(
            "parity table %0d is %0d in the header, %s = %0d in the package",
            i,
            yd_header_par_table(
                i
            ),
            table_id.name(),
            int'(table_id)
            ));
      table_id = table_id.next();
    end
    check(table_id.num() == YD_PAR_TABLES, "enum size differs from YD_PAR_TABLES");
    check(yd_header_par_table(int'(YD_PAR_TABLES)) == -1, "header lists an extra parity table");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    check_registers();
    check_fields();
    check_counters();
    check_parity_tables();
    $display("[tb_regs_header] %0d checks", checks);
    if (errors != 0) begin
      $display("FAIL tb_regs_header: %0d mismatches", errors);
      $fatal(1, "mismatch");
    end
    $display("PASS tb_regs_header");
    $finish;
  end

endmodule
