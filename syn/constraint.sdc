# Yardarm-PF timing constraints, 320 MHz, times in ps

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk_i" && $name ne "rst_ni" && $name ne "test_en_i"} {
    lappend data_inputs $port
  }
}

# Budget a third of the cycle outside the block on every data port
set_input_delay -clock clk -max 1000 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# The reset reaches only the synchronizer's asynchronous pins, and the scan
# enable is static in functional mode.
set_false_path -from [get_ports rst_ni]
set_false_path -from [get_ports test_en_i]
