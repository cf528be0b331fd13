# Timing between the routed unit builds of yd_pf

set uncertainty 50.0
set wire_setup 100.0
set corners {WC BC}
set report [open $::env(YD_ASSEMBLE_REPORT) w]

# Read the libraries of both corners
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(YD_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}

# Read the manifest of unit builds
set units [list]
set manifest [open $::env(YD_ASSEMBLE_MANIFEST)]
foreach line [split [read $manifest] "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {[llength $line] != 5} {
    error "manifest line is not a module, an instance and three files: $line"
  }
  lappend units $line
}
close $manifest
puts $report "units [llength $units]"

# Link the routed units under the top
foreach unit $units {
  lassign $unit module instance netlist
  read_verilog $netlist
}
read_verilog $::env(YD_TOP_NETLIST)
link_design yd_pf

# Annotate the routed parasitics of every unit. The flow extracts one SPEF
# that serves both corners.
foreach unit $units {
  lassign $unit module instance netlist spef
  read_spef -path $instance $spef
}

# Count the drivers whose nets have no parasitics or only a unit's part of
# them. No SPEF covers the top level, so a net between units is annotated
# inside the units only.
sta::redirect_string_begin
report_parasitic_annotation
set text [sta::redirect_string_end]
foreach {kind pattern} {unannotated {Found (\d+) unannotated drivers} \
                          partial {Found (\d+) partially unannotated drivers}} {
  if {![regexp $pattern $text -> count]} {
    error "report_parasitic_annotation gave no $kind count:\n$text"
  }
  puts $report "parasitics $kind $count"
}

# Constrain the clock
create_clock -name clk -period 3125 [get_ports clk_i]
set_propagated_clock [all_clocks]
set_clock_uncertainty -setup $uncertainty [all_clocks]
set_clock_uncertainty -hold $uncertainty [all_clocks]
set_false_path -from [get_ports {rst_ni test_en_i}]
set sta_recovery_removal_checks_enabled 1
puts $report "uncertainty $uncertainty"
puts $report "wire_setup $wire_setup"

proc owner {name} {
  foreach unit $::units {
    set instance [lindex $unit 1]
    if {[string first "$instance/" $name] == 0} {
      return $instance
    }
  }
  return top
}

# Read the rising clock arrival at a pin, early and late
proc clock_arrival {pin corner} {
  sta::redirect_string_begin
  report_arrival $pin -scene $corner -digits 3
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\(clk \^\) r (\S+):(\S+) } $line -> early late]} {
      return [list $early $late]
    }
  }
  error "no rising clock arrival at [get_full_name $pin] in $corner:\n$text"
}

# Read the reference figures of each unit's sign-off report
set references [dict create]
foreach unit $units {
  lassign $unit module instance netlist spef reference_file
  set file [open $reference_file]
  set figures [dict create]
  foreach line [split [read $file] "\n"] {
    if {[regexp {^design (\S+)$} $line -> design]} {
      dict set figures design $design
    } elseif {[regexp {^reference_pin (\S+)$} $line -> pin]} {
      dict set figures pin $pin
    } elseif {[regexp {^reference_cell (\S+) (\S+)$} $line -> cell kind]} {
      dict set figures cell "$cell $kind"
    } elseif {[regexp {^insertion (\S+) (\S+) (\S+)$} $line -> corner early late]} {
      dict set figures $corner [list $early $late]
    } elseif {$line eq "end"} {
      dict set figures end 1
    } elseif {$line ne ""} {
      error "unparsed line in $reference_file: $line"
    }
  }
  close $file
  foreach key [concat design pin cell end $corners] {
    if {![dict exists $figures $key]} {
      error "no $key in $reference_file"
    }
  }
  if {[dict get $figures design] ne $module} {
    error "$reference_file is for [dict get $figures design], not $module"
  }
  set pin [get_pins -quiet "$instance/[dict get $figures pin]"]
  if {[llength $pin] != 1} {
    error "no pin $instance/[dict get $figures pin] in the assembled netlist"
  }
  dict set figures object $pin
  dict set references $instance $figures
}

# Read the clock arrival at every reference pin before any latency
foreach corner $corners {
  foreach instance [dict keys $references] {
    dict set before $instance $corner \
      [clock_arrival [dict get $references $instance object] $corner]
  }
}

# Line up the reference pins on the latest insertion delay of the unit
# reports, early and late apart, at each corner. Each latency is taken from
# the arrival here and not from the unit's report. Without a top-level SPEF
# the clk_i net is only partly annotated, and a unit's clock arrives here up
# to about 20 ps earlier than in its report.
foreach corner $corners {
  set target_early 0.0
  set target_late 0.0
  foreach instance [dict keys $references] {
    lassign [dict get $references $instance $corner] early late
    set target_early [expr {max($target_early, $early)}]
    set target_late [expr {max($target_late, $late)}]
  }
  foreach instance [dict keys $references] {
    lassign [dict get $before $instance $corner] early late
    dict set latency $instance $corner min [expr {$target_early - $early}]
    dict set latency $instance $corner max [expr {$target_late - $late}]
  }
  puts $report [format "target %s %.3f %.3f" $corner $target_early $target_late]
}

# Add the latency to the net arcs from clk_i into each unit. OpenSTA's
# assigned delay replaces the arc delay, so every arc's own delay from the
# routed parasitics is read first and the latency added to it.
sta::find_delays
set clock_pin [sta::get_port_pin [get_ports clk_i]]
set clock_arcs 0
set assignments [list]
set edges [list]
set iterator [[lindex [$clock_pin vertices] 0] out_edge_iterator]
while {[$iterator has_next]} {
  lappend edges [$iterator next]
}
$iterator finish
foreach edge $edges {
  set load [[$edge to] pin]
  set instance [owner [get_full_name $load]]
  if {![dict exists $latency $instance]} {
    continue
  }
  foreach corner $corners {
    set scene [sta::find_scene $corner]
    foreach min_max {min max} {
      foreach arc [$edge timing_arcs] {
        set delay [expr {[sta::time_sta_ui [$edge arc_delay $arc $scene $min_max]] \
          + [dict get $latency $instance $corner $min_max]}]
        lappend assignments [list $corner $min_max [$arc to_edge_name] $clock_pin $load $delay]
      }
    }
  }
  incr clock_arcs
}
foreach assignment $assignments {
  lassign $assignment corner min_max edge from to delay
  set_assigned_delay -net -scene $corner -$min_max -$edge -from $from -to $to $delay
}
puts $report "clock_arcs $clock_arcs"

# Check that every reference pin moved by its latency and now lines up
foreach corner $corners {
  foreach instance [dict keys $references] {
    set figures [dict get $references $instance]
    lassign [dict get $before $instance $corner] early_before late_before
    lassign [clock_arrival [dict get $figures object] $corner] early late
    lassign [dict get $figures $corner] unit_early unit_late
    puts $report [format \
      "reference %s %s unit %s %s latency %.3f %.3f before %s %s after %s %s" \
      $instance $corner $unit_early $unit_late \
      [dict get $latency $instance $corner min] [dict get $latency $instance $corner max] \
      $early_before $late_before $early $late]
  }
}

# Find the net arcs between units and add the setup allowance to each
sta::find_delays
set assignments [list]
set crossing_pins [list]
set crossing_arcs 0
set constant_pins 0
set pairs [dict create]
set iterator [sta::leaf_instance_iterator]
set drivers [list]
while {[$iterator has_next]} {
  set instance [$iterator next]
  set pins [$instance pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[$pin is_driver]} {
      lappend drivers $pin
    }
  }
  $pins finish
}
$iterator finish
foreach driver $drivers {
  set from_owner [owner [get_full_name $driver]]
  set vertex [lindex [$driver vertices] 0]
  if {$vertex eq "NULL" || $vertex eq ""} {
    continue
  }
  set kind [get_property [$driver instance] ref_name]
  set edges [list]
  set iterator [$vertex out_edge_iterator]
  while {[$iterator has_next]} {
    lappend edges [$iterator next]
  }
  $iterator finish
  foreach edge $edges {
    set load [[$edge to] pin]
    if {[$load is_top_level_port] || [owner [get_full_name $load]] eq $from_owner} {
      continue
    }
    if {[string match TIE* $kind]} {
      incr constant_pins
      continue
    }
    foreach corner $corners {
      set scene [sta::find_scene $corner]
      foreach arc [$edge timing_arcs] {
        set delay [expr {[sta::time_sta_ui [$edge arc_delay $arc $scene max]] + $wire_setup}]
        lappend assignments [list $corner [$arc to_edge_name] $driver $load $delay]
      }
    }
    lappend crossing_pins $load
    dict incr pairs "$from_owner [owner [get_full_name $load]]"
    incr crossing_arcs
  }
}
foreach assignment $assignments {
  lassign $assignment corner edge from to delay
  set_assigned_delay -net -scene $corner -max -$edge -from $from -to $to $delay
}
dict for {pair count} $pairs {
  puts $report "crossing [lindex $pair 0] [lindex $pair 1] $count"
}
puts $report "crossing_arcs $crossing_arcs"
puts $report "constant_pins $constant_pins"

# Time every path through a load pin between units. Paths wholly inside one
# unit do not pass such a pin and are left to the unit's own sign-off.
if {$crossing_arcs > 0} {
  foreach corner $corners {
    foreach {min_max check} {max setup min hold} {
      report_checks -through $crossing_pins -path_delay $min_max -scenes $corner \
        -fields {slew capacitance} -digits 2
      set ends [find_timing_paths -through $crossing_pins -path_delay $min_max \
        -scenes $corner -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      set failing 0
      set worst none
      set worst_end ""
      foreach end $ends {
        set slack [get_property $end slack]
        if {$slack < 0} {
          incr failing
        }
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
          set worst_end $end
        }
      }
      if {$worst eq "none"} {
        puts $report "paths $corner $check endpoints 0 failing 0 worst none"
        continue
      }
      set start [get_full_name [get_property $worst_end startpoint]]
      set stop [get_full_name [get_property $worst_end endpoint]]
      puts $report [format "paths %s %s endpoints %d failing %d worst %.3f from %s to %s" \
        $corner $check [llength $ends] $failing $worst $start $stop]
    }
  }
}

# Count the load pins between units that no path reaches
set untimed 0
foreach pin $crossing_pins {
  foreach property {slack_max slack_min} {
    set slack [get_property $pin $property]
    if {$slack eq "" || $slack eq "INF" || abs($slack) > 1e29} {
      incr untimed
      if {$untimed <= 20} {
        puts $report "untimed_pin [get_full_name $pin] $property"
      }
      break
    }
  }
}
puts $report "untimed_pins $untimed"
puts $report "end"
close $report
puts "assemble: figures written to $::env(YD_ASSEMBLE_REPORT)"
