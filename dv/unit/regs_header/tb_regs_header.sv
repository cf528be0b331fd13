// Register header against the register package

module tb_regs_header;

  import yd_reg_pkg::*;

  import "DPI-C" function int yd_header_reg_count();
  import "DPI-C" function string yd_header_reg_name(input int index);
  import "DPI-C" function int yd_header_reg_offset(input int index);
  import "DPI-C" function int yd_header_reg_reset(input int index);
  import "DPI-C" function int yd_header_reg_bits(input int index);
  import "DPI-C" function int yd_header_counter_first();
  import "DPI-C" function int yd_header_counter_last();

  localparam int unsigned WatchdogCycles = 1000;

  logic        clk;
  int unsigned errors;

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
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endtask

  initial begin
    int header_count;
    int found;
    int match_index;
    errors = 0;
    header_count = yd_header_reg_count();
    $display("[tb_regs_header] header lists %0d registers, package lists %0d", header_count,
             YD_REG_NUM);
    check(header_count > 0, "header lists no registers");
    check(header_count == int'(YD_REG_NUM), "register counts differ");

    // Find every package register once in the header
    for (int pkg_index = 0; pkg_index < int'(YD_REG_NUM); pkg_index++) begin
      found = 0;
      match_index = -1;
      for (int header_index = 0; header_index < header_count; header_index++) begin
        if (yd_header_reg_offset(header_index) == int'(YD_REG_OFFSET_TABLE[pkg_index])) begin
          found++;
          match_index = header_index;
        end
      end
      if (found != 1) begin
        check(1'b0, $sformatf(
              "package register at %h found %0d times in the header",
              YD_REG_OFFSET_TABLE[pkg_index],
              found
              ));
      end else begin
        $display("[tb_regs_header] %-10s offset %03h reset %08h bits %08h", yd_header_reg_name(
                 match_index), YD_REG_OFFSET_TABLE[pkg_index], YD_REG_RESET_TABLE[pkg_index],
                 YD_REG_MASK_TABLE[pkg_index]);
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
      end
    end

    // Find every header register once in the package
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

    // Reserved counter window
    check(yd_header_counter_first() == int'(YD_REG_COUNTER_FIRST), "counter window start differs");
    check(yd_header_counter_last() == int'(YD_REG_COUNTER_LAST), "counter window end differs");

    if (errors != 0) begin
      $display("FAIL tb_regs_header: %0d mismatches", errors);
      $fatal(1, "mismatch");
    end
    $display("PASS tb_regs_header");
    $finish;
  end

endmodule
