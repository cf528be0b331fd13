# Yardarm-PF timing constraints, 320 MHz, times in ps

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# Jitter shortens a setup check only. A hold check compares one edge, so it
# keeps a small margin for the skew that the routed tree adds to the estimate.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The ports are timed against a virtual copy of the clock that stands for the
# flops on the other side of every port. Its early source latency must not
# exceed the shortest sink insertion delay of the block's own tree, and its
# late latency must not fall below the longest, at WC and at BC, or a port
# check would be optimistic. The figures are estimates for the whole block
# with one gate level. Alone, yd_epoch_eval with four gates on clk_i had
# sinks from 79 to 97 ps at BC and from 149 to 183 ps at WC after clock tree
# synthesis. The block's root tree spans a die eight times as wide, so its
# shortest sink at BC should not come below 80 ps, and at WC its longest is
# taken as up to 250 ps of root tree and 150 ps of gate and branch. The
# figures keep a margin on both sides, and syn/report_pnr.py fails a layout
# whose tree they do not bracket. A unit built alone has a smaller tree, so
# YD_IO_LATENCY_EARLY and YD_IO_LATENCY_LATE override the figures.
set io_latency_early 70
set io_latency_late 450
if {[info exists ::env(YD_IO_LATENCY_EARLY)]} {
  set io_latency_early $::env(YD_IO_LATENCY_EARLY)
}
if {[info exists ::env(YD_IO_LATENCY_LATE)]} {
  set io_latency_late $::env(YD_IO_LATENCY_LATE)
}
create_clock -name clk_io -period $clk_period
set_clock_latency -source -early $io_latency_early [get_clocks clk_io]
set_clock_latency -source -late $io_latency_late [get_clocks clk_io]
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 10 [get_clocks clk_io]

# Only yd_pf holds the reset synchronizer. A unit built alone takes its reset
# from that synchronizer's flop, so there the reset is timed as a data input.
set whole_block [expr {[llength [get_cells -quiet u_reset_sync*]] > 0}]

set static_ports [list clk_i test_en_i]
if {$whole_block} {
  lappend static_ports rst_ni
}
set data_inputs [list]
foreach port [all_inputs] {
  if {[lsearch -exact $static_ports [get_name $port]] < 0} {
    lappend data_inputs $port
  }
}

# Budget a third of the cycle outside the block on every data port
set_input_delay -clock clk_io -max 1000 $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -max 1000 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

# The block's reset pin reaches only the synchronizer's asynchronous clears
# and the scan bypass of its output. Its release is retimed by the
# synchronizer, whose output is timed to every flop (recovery and removal).
if {$whole_block} {
  set_false_path -from [get_ports rst_ni]
}

# The scan enable is held low in functional mode. It opens every clock gate
# (SE pin) and passes the reset pin around the synchronizer only in scan.
if {[llength [get_ports -quiet test_en_i]] > 0} {
  set_false_path -from [get_ports test_en_i]
}

# Clock gate enables
# Every ICG enable, from a flop or from a port, is timed against the clock at
# the gate's CLK pin by the cell's setup and hold arcs. The margin below
# applies to any gate that the tools infer on a clock net.
set_clock_gating_check -setup 50 -hold 20 [get_clocks clk]
