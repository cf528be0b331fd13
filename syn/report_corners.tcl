# Sign-off figures of the routed block, run by the flow after its final report

set report_file $::env(REPORTS_DIR)/6_yd_signoff.rpt
set out [open $report_file w]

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

# Check the clock gate enables at every corner. Each pin is looked up alone,
# because get_pins drops escaped names such as g_history\[0\] from a list.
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
foreach corner $::env(CORNERS) {
  foreach {min_max label} {max setup min hold} {
    set timed 0
    set worst ""
    foreach pin $enables {
      set paths [find_timing_paths -to $pin -path_delay $min_max -corner $corner]
      if {[llength $paths] == 0} {
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      if {$slack eq "" || $slack eq "INF"} {
        continue
      }
      incr timed
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      set worst none
    } else {
      set worst [format "%.2f" $worst]
    }
    puts $out "clock_gate_$label $corner timed $timed worst $worst"
  }
}
close $out

# Measure the insertion delay of every sink of clk per corner. Only the
# rising edge is kept, because every flop and macro samples on it.
proc clock_tree_figures {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 2
  set text [sta::redirect_string_end]
  set edge ""
  set figures [dict create]
  foreach line [split $text "\n"] {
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
  return $figures
}

set out [open $report_file a]
foreach corner $::env(CORNERS) {
  set tree [clock_tree_figures $corner]
  puts $out [format "clock_tree %s min %s max %s skew %s min_sink %s max_sink %s" $corner \
    [dict get $tree min] [dict get $tree max] [dict get $tree skew] \
    [dict get $tree min_sink] [dict get $tree max_sink]]
}

# Read the port clock latencies back from the constraints in force
set sdc_copy [file join $::env(REPORTS_DIR) 6_yd_constraints.sdc]
write_sdc $sdc_copy
set sdc_file [open $sdc_copy]
set sdc_text [read $sdc_file]
close $sdc_file
set io_latency [dict create]
foreach line [split $sdc_text "\n"] {
  if {![regexp {^set_clock_latency .*-source .*\[get_clocks \{?clk_io\}?\]$} $line]} {
    continue
  }
  set kinds [list]
  set value ""
  foreach word [lrange [split $line] 1 end] {
    if {$word in {-early -late}} {
      lappend kinds [string range $word 1 end]
    } elseif {[string is double -strict $word]} {
      set value $word
    }
  }
  if {$kinds eq ""} {
    set kinds {early late}
  }
  foreach kind $kinds {
    dict set io_latency $kind $value
  }
}
foreach kind {early late} {
  if {[dict exists $io_latency $kind] && [dict get $io_latency $kind] ne ""} {
    puts $out [format "io_latency %s %.2f" $kind [dict get $io_latency $kind]]
  } else {
    puts $out "io_latency $kind none"
  }
}
puts $out "end"
close $out
puts "Sign-off figures written to $report_file"
