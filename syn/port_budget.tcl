# Port timing of the units of yd_pf at one corner

set corner $::env(YD_CORNER)
if {[llength $::env(YD_LIBS)] == 0} {
  puts "budget: no $corner libraries given in YD_LIBS"
  exit 1
}
foreach lib $::env(YD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(YD_NETLIST)
link_design yd_pf
read_sdc $::env(YD_SDC)

foreach name {clk_period clk_setup_uncertainty clk_hold_uncertainty} {
  if {![info exists ::$name]} {
    puts "budget: the constraints set no $name"
    exit 1
  }
}

# Leave the reset tree out as make synth does, because it is not buffered
# before placement. The reset ports of the units are then untimed.
# The synchronizer is a unit of its own or flattened into the top, so its
# leaf cells are found by name.
set sync_cells [list]
set iterator [sta::leaf_instance_iterator]
while {[$iterator has_next]} {
  set instance [$iterator next]
  if {[string match u_reset_sync* [get_full_name $instance]]} {
    lappend sync_cells $instance
  }
}
$iterator finish
if {[llength $sync_cells] == 0} {
  puts "budget: no reset synchronizer cells found"
  exit 1
}
set_false_path -from $sync_cells

# Time the block. This OpenSTA crashes on an arrival property read before
# the first full search.
puts "budget: timing yd_pf at the $corner corner with an ideal clock"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

proc finite {value} {
  expr {[string is double -strict $value] && abs($value) < 1e20}
}

# Take the worst figure over the rising and falling edges of the given pins.
# OpenSTA gives a pin its arrival and slack but no required time, so the
# setup required time of an edge is its arrival plus its setup slack. With
# one ideal clock every tag at a pin has the same required time, so this is
# the figure that report_required prints.
proc pin_figure {pins figure} {
  set values [list]
  foreach pin $pins {
    foreach edge {rise fall} {
      switch $figure {
        arrival_max {set value [get_property $pin arrival_max_$edge]}
        arrival_min {set value [get_property $pin arrival_min_$edge]}
        slack_min {set value [get_property $pin slack_min_$edge]}
        required_max {
          set value [get_property $pin arrival_max_$edge]
          set slack [get_property $pin slack_max_$edge]
          if {![finite $slack]} {
            continue
          }
          set value [expr {$value + $slack}]
        }
      }
      if {[finite $value]} {
        lappend values $value
      }
    }
  }
  if {[llength $values] == 0} {
    return "-"
  }
  set values [lsort -real $values]
  return [format %.1f [lindex $values [expr {$figure eq "arrival_max" ? "end" : 0}]]]
}

# Name the owner of a pin, a unit instance or the top
proc owner {name} {
  if {[regexp {^([^/]+)/} $name -> instance] && [dict exists $::units $instance]} {
    return $instance
  }
  return top
}

# Collect every pin of the flat net of a unit port. The hierarchical port
# pins have no timing vertex of their own, so the figures are read on the
# leaf pins. Wires have no delay before placement, so those carry the same
# arrival and required times as the port.
proc port_net {port_pin} {
  set net [dict create drivers {} loads {} block_port 0 unit_pins {}]
  set pins [$port_pin connected_pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    set name [get_full_name $pin]
    if {[$pin is_top_level_port]} {
      dict set net block_port 1
    } elseif {[$pin is_leaf]} {
      if {[$pin is_driver]} {
        dict lappend net drivers $pin
      }
      if {[$pin is_load]} {
        dict lappend net loads $pin
      }
    } elseif {[regexp {^[^/]+/[^/]+$} $name] && [dict exists $::units [owner $name]]} {
      dict lappend net unit_pins [list $name [get_property $pin direction]]
    }
  }
  $pins finish
  return $net
}

# Find the unit instances, every hierarchical cell of the top
set units [dict create]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    regsub {\$.*} [get_property $cell ref_name] {} module
    dict set units [get_full_name $cell] $module
  }
}
if {[dict size $units] == 0} {
  puts "budget: no unit instances in the netlist"
  exit 1
}

# Find the net arcs from a leaf driver in one owner to a leaf load in
# another. Tie cells are left out, as their nets are constants.
set crossings [list]
set crossing_drivers [dict create]
set iterator [sta::leaf_instance_iterator]
while {[$iterator has_next]} {
  set instance [$iterator next]
  if {[string match TIE* [get_property $instance ref_name]]} {
    continue
  }
  set pins [$instance pin_iterator]
  while {[$pins has_next]} {
    set driver [$pins next]
    if {![$driver is_driver]} {
      continue
    }
    set vertex [lindex [$driver vertices] 0]
    if {$vertex eq "NULL" || $vertex eq ""} {
      continue
    }
    set from_owner [owner [get_full_name $driver]]
    set edges [$vertex out_edge_iterator]
    while {[$edges has_next]} {
      set load [[[$edges next] to] pin]
      if {![$load is_top_level_port] && [owner [get_full_name $load]] ne $from_owner} {
        lappend crossings [list $driver $load]
        dict set crossing_drivers [get_full_name $driver] $driver
      }
    }
    $edges finish
  }
  $pins finish
}
$iterator finish
puts "budget: [llength $crossings] net arcs from [dict size $crossing_drivers] drivers cross\
  between units"
if {[llength $crossings] == 0} {
  puts "budget: no net arc between units found"
  exit 1
}

# Set the delay of every net arc between units
proc charge_crossings {delay} {
  foreach crossing $::crossings {
    lassign $crossing driver load
    set_assigned_delay -net -rise -fall -from $driver -to $load $delay
  }
}

# Charge every crossing at WC with the clock uncertainty between units, the
# wire and the reserve that a unit's layout may add to a segment. Start at
# 80 ps and lower the reserve in steps of 10 ps until no crossing driver has
# negative slack, and give up below zero.
proc worst_crossings {count} {
  set slacks [list]
  dict for {name pin} $::crossing_drivers {
    set worst ""
    foreach edge {rise fall} {
      set slack [get_property $pin slack_max_$edge]
      if {[finite $slack] && ($worst eq "" || $slack < $worst)} {
        set worst $slack
      }
    }
    if {$worst ne ""} {
      lappend slacks [list $name $worst]
    }
  }
  return [lrange [lsort -real -index 1 $slacks] 0 [expr {$count - 1}]]
}

set skew 50.0
set wire 100.0
set reserve [expr {$corner eq "WC" ? 80.0 : 0.0}]
if {$corner eq "WC"} {
  while {1} {
    set charge [expr {$skew + $wire + $reserve}]
    charge_crossings $charge
    report_worst_slack -max -digits 1
    set tightest [worst_crossings 10]
    set worst [lindex $tightest 0 1]
    puts [format "budget: reserve %.0f ps, charge %.0f ps per crossing, worst crossing slack\
      %.1f ps" $reserve $charge $worst]
    if {$worst >= 0} {
      break
    }
    foreach pair $tightest {
      puts [format "budget: tight %s %.1f ps" {*}$pair]
    }
    # Keep the full reserve where no reserve helps, because the nets short of
    # room then fail at any reserve and the other nets keep their room
    if {$reserve < 10} {
      puts "budget: even no reserve leaves negative slack between units, keeping 80 ps"
      set reserve 80.0
      set charge [expr {$skew + $wire + $reserve}]
      charge_crossings $charge
      break
    }
    set reserve [expr {$reserve - 10.0}]
  }
}

# Count the crossings on the paths into and out of every crossing driver.
# A delay far above the cycle on every crossing adds that delay once per
# crossing of the path with the most, so the arrival grows by it times the
# crossings before the pin and the required time falls by it times the
# crossings from the pin on, its own included. Every figure written is then
# read again with the charge alone.
set count_delay 100000.0
set counted [dict create]
if {$corner eq "WC"} {
  puts "budget: counting the crossings with $count_delay ps more on every crossing"
  charge_crossings [expr {$charge + $count_delay}]
  report_worst_slack -max -digits 1
  dict for {name pin} $crossing_drivers {
    dict set counted $name [list [pin_figure $pin arrival_max] [pin_figure $pin required_max]]
  }
  charge_crossings $charge
  report_worst_slack -max -digits 1
}

# Turn a figure of the counting run into a whole number of crossings, and
# stop where it is not close to one
proc crossing_count {difference pin} {
  set count [expr {$difference / $::count_delay}]
  if {abs($count - round($count)) > 0.25} {
    puts [format "budget: %.3f crossings counted at %s, not a whole number" $count $pin]
    exit 1
  }
  return [expr {round($count)}]
}

# Write one line for every port bit of every unit
set static_ports [list clk_i test_en_i]
set out [open $::env(YD_BUDGET_RAW) w]
puts $out "# corner $corner period $clk_period setup_uncertainty $clk_setup_uncertainty\
  hold_uncertainty $clk_hold_uncertainty skew $skew wire $wire reserve $reserve"
set lines 0
set rows [list]
dict for {instance module} $units {
  foreach port_pin [get_pins -of_objects [get_cells $instance]] {
    set port [$port_pin port_name]
    regsub {\[.*} $port {} base
    if {$base in $static_ports} {
      continue
    }
    set direction [get_property $port_pin direction]
    set pin_name [get_full_name $port_pin]
    set net [port_net $port_pin]
    set drivers [dict get $net drivers]
    set inside [list]
    set outside [list]
    foreach load [dict get $net loads] {
      if {[owner [get_full_name $load]] eq $instance} {
        lappend inside $load
      } else {
        lappend outside $load
      }
    }

    # Name the other end, the unit port pins of the other direction and the
    # top cells
    set far [list]
    foreach unit_pin [dict get $net unit_pins] {
      lassign $unit_pin name far_direction
      if {$far_direction ne $direction && [owner $name] ne $instance} {
        lappend far $name
      }
    }
    set far_pins [expr {$direction eq "input" ? $drivers : $outside}]
    foreach pin $far_pins {
      set name [get_full_name $pin]
      if {[owner $name] eq "top"} {
        lappend far "top:[get_full_name [get_cells -of_objects $pin]]"
      }
    }
    set driver [expr {[llength $drivers] == 1 ? [get_full_name [lindex $drivers 0]] : "-"}]

    # Sort the bit into its class
    set loads [expr {$direction eq "input" ? $inside : $outside}]
    if {[dict get $net block_port]} {
      set kind block_port
    } elseif {[llength $drivers] > 1} {
      set kind several_drivers
    } elseif {[llength $drivers] == 0
        || [sta::pin_sim_logic_value [lindex $drivers 0]] in {0 1}} {
      # A tie cell is often behind a buffer, which OpenSTA's own constant
      # propagation sees through
      set kind constant
    } elseif {[llength $loads] == 0} {
      set kind unloaded
    } else {
      set kind timed
    }

    # Read the figures of the port: the arrival and required time at the
    # net's driver, and the required time at the loads inside the unit for
    # an input
    set arrival_max [pin_figure $drivers arrival_max]
    set arrival_min [pin_figure $drivers arrival_min]
    set required_driver [pin_figure $drivers required_max]
    set required_loads [pin_figure $loads required_max]
    set hold_slack [pin_figure $loads slack_min]
    if {$kind eq "timed" && "-" in [list $arrival_max $arrival_min $required_driver \
        $required_loads $hold_slack]} {
      set kind [expr {$base in {rst_ni rst_no} ? "reset" : "untimed"}]
    }

    # Count the crossings before and after the driver, and take the share of
    # the slack that the driving side gets
    set before "-"
    set after "-"
    set fraction "-"
    if {$corner eq "WC" && $kind eq "timed" && [dict exists $counted $driver]} {
      lassign [dict get $counted $driver] arrival_counted required_counted
      if {"-" ni [list $arrival_counted $required_counted]} {
        set before [crossing_count [expr {$arrival_counted - $arrival_max}] $driver]
        set after [crossing_count [expr {$required_driver - $required_counted}] $driver]
        if {$before >= 0 && $after >= 1} {
          set fraction [format %.4f [expr {($before + 1.0) / ($before + 1 + $after)}]]
        }
      }
    }
    lappend rows [list [list $instance $module $port $direction $kind $driver \
      [expr {[llength $far] > 0 ? [join [lsort -unique $far] ,] : "-"}] \
      $arrival_max $arrival_min $required_driver $required_loads $hold_slack \
      $before $after $fraction] $drivers]
  }
}

# At BC, time the block again with a delay far above the cycle on every net
# arc between units. The earliest arrival left at a driver is then that of
# the paths that start in the driver's own unit and enter it through no port;
# "-" means every path to the driver enters its unit through a port.
set internal_delay 100000.0
if {$corner eq "BC"} {
  charge_crossings $internal_delay
  report_worst_slack -min -digits 1
}
foreach row $rows {
  lassign $row fields drivers
  set internal "-"
  if {$corner eq "BC"} {
    set internal [pin_figure $drivers arrival_min]
    if {$internal ne "-" && $internal >= $internal_delay / 2} {
      set internal "-"
    }
  }
  puts $out [join [concat $fields [list $internal]] "\t"]
  incr lines
}
close $out
puts "budget: $lines port bits of [dict size $units] unit instances written to $::env(YD_BUDGET_RAW)"
