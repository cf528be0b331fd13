# Sign-off figures of the routed block, run by the flow after its final report

set report_file $::env(REPORTS_DIR)/6_yd_signoff.rpt
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME)"

# Count cells and macros
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set std_cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] >= 0} {
    incr physical
  } else {
    incr std_cells
  }
}
puts $out "std_cells $std_cells"
puts $out "macros $macros"
puts $out "physical_cells $physical"

# Measure the die
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_width [expr {double([$die dx]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]
puts $out [format "die_um %.3f %.3f" $die_width $die_height]
puts $out [format "die_area_um2 %.1f" [expr {$die_width * $die_height}]]

# Count routed signal nets. A net with two or more pins and no wire is unrouted.
set routed 0
set unrouted 0
set unrouted_names [list]
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] ne "NULL"} {
    incr routed
  } else {
    incr unrouted
    if {[llength $unrouted_names] < 20} {
      lappend unrouted_names [$net getName]
    }
  }
}
puts $out "nets_routed $routed"
puts $out "nets_unrouted $unrouted"
foreach name $unrouted_names {
  puts $out "unrouted_net $name"
}
close $out

# Report slack per corner
set out [open $report_file a]
foreach corner $::env(CORNERS) {
  foreach {min_max label} {max setup min hold} {
    set worst [sta::worst_slack -$min_max -corner $corner]
    set total [sta::total_negative_slack -$min_max -corner $corner]
    puts $out [format "slack %s %s worst %.2f total %.2f" $corner $label $worst $total]
  }
}
close $out

# Count the timed paths to or from each pin and the worst slack among them
proc path_figures {out label direction pins} {
  foreach corner $::env(CORNERS) {
    foreach {min_max check} {max setup min hold} {
      set timed 0
      set worst none
      set untimed [list]
      foreach pin $pins {
        set paths [find_timing_paths $direction $pin -path_delay $min_max -corner $corner]
        set slack [expr {[llength $paths] ? [get_property [lindex $paths 0] slack] : ""}]
        if {$slack eq "" || $slack eq "INF"} {
          lappend untimed [get_full_name $pin]
          continue
        }
        incr timed
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      if {$worst ne "none"} {
        set worst [format "%.2f" $worst]
      }
      puts $out "${label}_$check $corner timed $timed worst $worst"
      foreach name [lrange $untimed 0 9] {
        puts $out "untimed_$label $check $corner $name"
      }
    }
  }
}

# Check the clock gate enables. Each pin is looked up alone, because
# get_pins drops escaped names such as g_history\[0\] from a list.
set enables [list]
foreach inst [$block getInsts] {
  if {[string match ICG* [[$inst getMaster] getName]]} {
    set pin [get_pins -quiet "[$inst getName]/ENA"]
    if {[llength $pin] != 1} {
      error "no ENA pin found for clock gate [$inst getName]"
    }
    lappend enables $pin
  }
}
set out [open $report_file a]
puts $out "clock_gates [llength $enables]"
path_figures $out clock_gate -to $enables

# Check every data port bit. The clock, the scan enable and, in yd_pf, the
# reset pin carry no port delays. An input bit that drives no pin, such as a
# configuration field that a unit built alone does not use, cannot be timed
# and is counted apart.
set static_ports [list clk_i test_en_i]
if {$::env(DESIGN_NAME) eq "yd_pf"} {
  lappend static_ports rst_ni
}
set data_inputs [list]
set unloaded [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {[lsearch -exact $static_ports $name] >= 0} {
    continue
  }
  set bterm [$block findBTerm $name]
  if {$bterm eq "NULL"} {
    error "no block terminal found for port $name"
  }
  set net [$bterm getNet]
  if {$net eq "NULL" || [llength [$net getITerms]] == 0} {
    lappend unloaded $name
  } else {
    lappend data_inputs $port
  }
}
puts $out "port_inputs [llength $data_inputs]"
puts $out "port_inputs_unloaded [llength $unloaded]"
foreach name $unloaded {
  puts $out "unloaded_input $name"
}
# An output bit driven by a tie cell is a constant, which has no path to time,
# and is counted apart
set data_outputs [list]
set constant [list]
foreach port [all_outputs] {
  set name [get_name $port]
  set bterm [$block findBTerm $name]
  if {$bterm eq "NULL"} {
    error "no block terminal found for port $name"
  }
  set net [$bterm getNet]
  set tied 0
  if {$net ne "NULL"} {
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]
          && [string match TIE* [[[$iterm getInst] getMaster] getName]]} {
        set tied 1
      }
    }
  }
  if {$tied} {
    lappend constant $name
  } else {
    lappend data_outputs $port
  }
}
puts $out "port_outputs [llength $data_outputs]"
puts $out "port_outputs_constant [llength $constant]"
foreach name $constant {
  puts $out "constant_output $name"
}
path_figures $out port_input -from $data_inputs
path_figures $out port_output -to $data_outputs
close $out

# Check the port drive and load. An input without a driving cell or input
# transition has a slew of zero at its port, and an output without a load has
# no external capacitance. Only the clock port is left ideal.
proc port_slew {corner port} {
  sta::redirect_string_begin
  report_slews -scenes $corner $port
  set text [sta::redirect_string_end]
  if {![regexp {\^ (\S+):(\S+) v (\S+):(\S+)\s*$} $text -> rise_min rise_max fall_min fall_max]} {
    error "report_slews gave no slew for [get_full_name $port] at $corner:\n$text"
  }
  return [tcl::mathfunc::min $rise_min $rise_max $fall_min $fall_max]
}

set driven_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend driven_inputs $port
  }
}
set sample_input [lindex [concat $data_inputs $driven_inputs] 0]
set out [open $report_file a]
foreach corner $::env(CORNERS) {
  set undriven [list]
  foreach port $driven_inputs {
    if {[port_slew $corner $port] <= 0} {
      lappend undriven [get_name $port]
    }
  }
  puts $out [format "port_drive %s inputs %d undriven %d sample %s slew %.2f" $corner \
    [llength $driven_inputs] [llength $undriven] [get_name $sample_input] \
    [port_slew $corner $sample_input]]
  foreach name [lrange $undriven 0 9] {
    puts $out "undriven_input $corner $name"
  }
}
proc port_load {port min_max} {
  expr {1e15 * ([sta::port_ext_pin_cap $port $min_max] + [sta::port_ext_wire_cap $port $min_max])}
}
set unloaded_outputs [list]
foreach port [all_outputs] {
  if {[port_load $port min] <= 0 || [port_load $port max] <= 0} {
    lappend unloaded_outputs [get_name $port]
  }
}
set sample_output [lindex [all_outputs] 0]
puts $out [format "port_load outputs %d unloaded %d sample %s min %.2f max %.2f" \
  [llength [all_outputs]] [llength $unloaded_outputs] [get_name $sample_output] \
  [port_load $sample_output min] [port_load $sample_output max]]
foreach name [lrange $unloaded_outputs 0 9] {
  puts $out "unloaded_output $name"
}

# Read the clock-to-data delay of every register file macro at each corner.
# The platform's Liberty files have one constant arc at the typical corner,
# so a macro timed from them has the same delay at both corners.
proc macro_delay {corner cell} {
  set clock_pin [get_pins -quiet -of_objects $cell -filter "name == rclk"]
  set data_pin [lindex [get_pins -quiet -of_objects $cell -filter "direction == output"] 0]
  if {[llength $clock_pin] != 1 || [llength $data_pin] != 1} {
    error "no rclk or data output pin found on macro [get_full_name $cell]"
  }
  sta::redirect_string_begin
  report_dcalc -scene $corner -from $clock_pin -to $data_pin -digits 4
  set text [sta::redirect_string_end]
  if {![regexp {Delay = (\S+)} $text -> delay]} {
    error "report_dcalc gave no delay for macro [get_full_name $cell] at $corner:\n$text"
  }
  return $delay
}

set macro_insts [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*"]
set same [list]
set delays [dict create]
foreach inst $macro_insts {
  foreach corner $::env(CORNERS) {
    dict set delays $corner [macro_delay $corner $inst]
  }
  if {[llength [lsort -unique -real [dict values $delays]]] != [llength $::env(CORNERS)]} {
    lappend same [get_full_name $inst]
  }
  if {$inst eq [lindex $macro_insts 0]} {
    set sample_delays $delays
  }
}
foreach corner $::env(CORNERS) {
  if {[llength $macro_insts] == 0} {
    puts $out "macro_arc $corner macros 0 same 0 sample none delay_ns none"
    continue
  }
  puts $out [format "macro_arc %s macros %d same %d sample %s delay_ns %.4f" $corner \
    [llength $macro_insts] [llength $same] [get_full_name [lindex $macro_insts 0]] \
    [dict get $sample_delays $corner]]
}
foreach name [lrange $same 0 9] {
  puts $out "typical_macro $name"
}
close $out

# Read the reference pin of the port delays back from the constraints in force
set sdc_copy [file join $::env(REPORTS_DIR) 6_yd_constraints.sdc]
write_sdc -no_timestamp $sdc_copy
set sdc_file [open $sdc_copy]
set sdc_text [read $sdc_file]
close $sdc_file
set reference_names [list]
foreach {- name} [regexp -all -inline -line \
  {^set_(?:input|output)_delay .* -reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text] {
  lappend reference_names $name
}
set reference_names [lsort -unique $reference_names]
set out [open $report_file a]
if {[llength $reference_names] == 0} {
  puts $out "reference_pin none"
}
foreach name $reference_names {
  puts $out "reference_pin $name"
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 1} {
    puts $out "reference_cell [get_full_name [$pin instance]] [get_property [$pin instance] ref_name]"
  }
}

# Measure the insertion delay of every sink of clk per corner, and the arrival
# at the reference pin. Only the rising edge is kept, because every flop and
# macro samples on it.
proc clock_tree_figures {corner reference} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 2
  if {[llength $reference] == 1} {
    report_arrival $reference -scene $corner -digits 2
  }
  set text [sta::redirect_string_end]
  set edge ""
  set figures [dict create]
  foreach line [split $text "\n"] {
    if {[regexp {^\(clk \^\) r (\S+):(\S+) } $line -> early late]} {
      dict set figures reference "$early $late"
      continue
    }
    if {[regexp {^(rise|fall) -> } $line -> edge]} {
      continue
    }
    if {$edge ne "rise"} {
      continue
    }
    if {[regexp {^\s*(\S+)\s{2,}network latency (\S+)$} $line -> delay pin]} {
      dict set figures min_sink $pin
    } elseif {[regexp {^\s*(\S+) network latency (\S+)$} $line -> delay pin]} {
      dict set figures max_sink $pin
    } elseif {[regexp {^\s*(\S+)\s+(\S+) source latency$} $line -> early late]} {
      dict set figures source "$early $late"
    } elseif {[regexp {^\s*(\S+)\s+(\S+) latency$} $line -> early late]} {
      dict set figures min $early
      dict set figures max $late
    } elseif {[regexp {^\s*(\S+) skew$} $line -> skew]} {
      dict set figures skew $skew
    }
  }
  foreach key {min max skew min_sink max_sink source} {
    if {![dict exists $figures $key]} {
      error "report_clock_latency gave no $key for clk at $corner:\n$text"
    }
  }
  if {[dict get $figures source] ne "0.00 0.00"} {
    error "clk has a source latency at $corner ([dict get $figures source])"
  }
  if {![dict exists $figures reference]} {
    dict set figures reference "none none"
  }
  return $figures
}

set reference ""
if {[llength $reference_names] == 1} {
  set reference [get_pins -quiet [lindex $reference_names 0]]
}
foreach corner $::env(CORNERS) {
  set tree [clock_tree_figures $corner $reference]
  puts $out [format "clock_tree %s min %s max %s skew %s min_sink %s max_sink %s reference %s" \
    $corner [dict get $tree min] [dict get $tree max] [dict get $tree skew] \
    [dict get $tree min_sink] [dict get $tree max_sink] [dict get $tree reference]]
}
puts $out "end"
close $out
puts "Sign-off figures written to $report_file"
