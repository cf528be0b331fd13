# Yardarm-PF timing constraints, 320 MHz, times in ps

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# Jitter shortens a setup check only. A hold check compares one edge, so it
# keeps a small margin for the skew that the routed tree adds to the estimate.
set clk_setup_uncertainty 50
set clk_hold_uncertainty 10
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks clk]

# Only yd_pf and the synchronizer built alone take the block's reset pin.
# Any other unit built alone takes its reset from the synchronizer's flop, so
# there the reset is timed as a data input.
set whole_block [expr {[llength [get_cells -quiet u_reset_sync*]] > 0}]
set block_reset [expr {$whole_block
  || ([info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "yd_reset_sync")}]

# Pick the reference sink of the port delays. The flops beyond the ports sit
# on a die-level tree balanced to this block's own insertion delay, so every
# port is timed from one sink of the block's own tree. The pick is made on
# the netlist before clock tree synthesis, and the flow writes the chosen pin
# into the constraints of every later step.
proc yd_reference_pin {whole_block} {
  if {$whole_block} {
    # Take the intake's record register, ungated and loaded every cycle from
    # obs_i. Synthesis renames its flops after the outputs they drive, so the
    # register is found by its D pins. In a netlist that keeps the units,
    # those pins are on the intake's own obs_i nets.
    set loads [get_pins -quiet -of_objects [get_nets -hierarchical obs_i*] \
      -filter "direction == input"]
    foreach pin $loads {
      set cell [get_cells -of_objects $pin]
      if {[get_name $pin] ne "D" || ![string match u_intake?* [get_full_name $cell]]} {
        continue
      }
      set clock_pin [get_pins -quiet -of_objects $cell -filter "name == CLK"]
      if {[llength $clock_pin] == 1 && [get_name [get_nets -of_objects $clock_pin]] eq "clk_i"} {
        return $clock_pin
      }
    }
    return ""
  }

  # Take the first flop by name on clk_i itself
  set flops [yd_flops_on [get_nets clk_i]]
  if {[llength $flops] > 0} {
    return [lindex $flops 0]
  }

  # Take the first flop by name behind the engine gate. The stride, stream
  # and spatial engines clock every flop from a gate, and the engine gate is
  # the one whose enable is the engine's own. The spatial engine names it
  # u_plain_gate, after the flops without a group enable.
  set gates [lmap cell [get_cells -quiet -hierarchical {*u_engine_gate* *u_plain_gate*}] {
    list [get_full_name $cell] $cell}]
  foreach gate [lsort -index 0 $gates] {
    set cell [lindex $gate 1]
    if {![string match ICG* [get_property $cell ref_name]]} {
      continue
    }
    set clock_pin [get_pins -quiet -of_objects $cell -filter "name == CLK"]
    set gated_pin [get_pins -quiet -of_objects $cell -filter "name == GCLK"]
    if {[llength $clock_pin] != 1 || [llength $gated_pin] != 1
        || [get_name [get_nets -of_objects $clock_pin]] ne "clk_i"} {
      continue
    }
    set flops [yd_flops_on [get_nets -of_objects $gated_pin]]
    if {[llength $flops] > 0} {
      return [lindex $flops 0]
    }
  }
  return ""
}

# List the CLK pins of the flops on a clock net, sorted by name
proc yd_flops_on {net} {
  set flops [list]
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]] && [get_name $pin] eq "CLK"} {
      lappend flops [list [get_full_name $pin] $pin]
    }
  }
  return [lmap flop [lsort -index 0 $flops] {lindex $flop 1}]
}

set reference_pin [yd_reference_pin $whole_block]
if {$reference_pin eq ""} {
  error "constraint.sdc: no reference sink for the port delays found on clk_i"
}
puts "constraint.sdc: port delays referenced to [get_full_name $reference_pin]"

set static_ports [list clk_i test_en_i]
if {$block_reset} {
  lappend static_ports rst_ni
}
set data_inputs [list]
foreach port [all_inputs] {
  if {[lsearch -exact $static_ports [get_name $port]] < 0} {
    lappend data_inputs $port
  }
}

# Budget a third of the cycle outside the block on every data port. The
# minimum input delay is a BC clock-to-Q of 32 ps and 3 ps of wire less 30 ps
# of skew between the die-level tree and this one. The minimum output delay
# is 3 ps of wire less a 13 ps hold and the same 30 ps.
set_input_delay -clock clk -reference_pin $reference_pin -max 1000 $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin -min 5 $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max 1000 [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min -40 [all_outputs]

# Port drive and load
# Every input but the clock is driven by a BUFx2, the buffer that the flow
# puts on a port of the sending side, at the library of each corner. Every
# output carries 18 fF at both corners, the input pin of such a buffer
# (0.6 fF) and 100 um of signal wire at the platform's 0.1733 fF/um. The
# length is half the edge of the block's die, from the block to the L2 or
# from a unit to its neighbour.
set port_driving_cell BUFx2_ASAP7_75t_R
set port_load 18
set driven_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell $port_driving_cell -pin Y $driven_inputs
set_load -min $port_load [all_outputs]
set_load -max $port_load [all_outputs]

# Port budget of a unit
# The ports between units take their delays from the block's own timing
# (make budget). The budget file comes after the delays above and replaces
# them port by port, so the ports of yd_pf keep 1,000 ps.
if {!$whole_block && [info exists ::env(YD_PORT_BUDGET)] && $::env(YD_PORT_BUDGET) ne ""} {
  puts "constraint.sdc: port budget from $::env(YD_PORT_BUDGET)"
  source $::env(YD_PORT_BUDGET)
}

# The block's reset pin reaches only the synchronizer's asynchronous clears
# and the scan bypass of its output. Its release is retimed by the
# synchronizer, whose output is timed to every flop (recovery and removal).
if {$block_reset} {
  set_false_path -from [get_ports rst_ni]
}

# The scan enable is held low in functional mode. It opens every clock gate
# (SE pin) and passes the reset pin around the synchronizer only in scan.
if {[llength [get_ports -quiet test_en_i]] > 0} {
  set_false_path -from [get_ports test_en_i]
}

# Clock gate enables
# Every ICG enable is timed against the clock at the gate's CLK pin by the
# cell's setup and hold arcs. The margin below applies to any gate that the
# tools infer on a clock net.
set_clock_gating_check -setup 50 -hold 20 [get_clocks clk]
